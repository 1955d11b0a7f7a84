// Testbench top with the four cone slices feeding the PUPPI weight unit.
module tb_puppi
  import gpf_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  slot_t                                       trk_slot_i,
    input  logic                                        trk_valid_i,
    input  local_track_t                                trk_i,
    input  evt_desc_t                                   trk_desc_i,
    input  logic         [  NumSets-1:0][NumTracks-1:0] pv_i,
    input  slot_t                                       slot_i,
    input  lane_t        [ NumLanes-1:0]                lane_i,
    input  evt_desc_t                                   desc_i,
    input  cfg_t                                        cfg_i,
    input  logic                                        commit_now_i,
    output logic         [NumSlices-1:0][ConePartW-1:0] part_o,
    output slot_t                                       slot_o,
    output lane_t        [ NumLanes-1:0]                lane_o,
    output evt_desc_t                                   desc_o
);

  // CONE SLICES
  for (genvar s = 0; s < NumSlices; s++) begin : g_cone
    gpf_puppi_cone u_puppi_cone (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .slice_i       (SliceW'(s)),
        .trk_slot_i    (trk_slot_i),
        .trk_valid_i   (trk_valid_i),
        .trk_i         (trk_i),
        .desc_i        (trk_desc_i),
        .pv_i          (pv_i),
        .slot_i        (slot_i),
        .neutral_i     (lane_i[1]),
        .neutral_desc_i(desc_i),
        .cfg_i         (cfg_i),
        .commit_now_i  (commit_now_i),
        .part_o        (part_o[s])
    );
  end

  // WEIGHT UNIT
  gpf_puppi_weight u_puppi_weight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot_i),
      .lane_i      (lane_i),
      .desc_i      (desc_i),
      .pv_i        (pv_i),
      .part_i      (part_o),
      .cfg_i       (cfg_i),
      .commit_now_i(commit_now_i),
      .slot_o      (slot_o),
      .lane_o      (lane_o),
      .desc_o      (desc_o)
  );

endmodule
