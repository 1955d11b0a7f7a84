// Testbench top that chains the arbiter, the vertex association and the weight unit.
module tb_charged_path
  import gpf_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  slot_t                                        trk_slot_i,
    input  logic                                         trk_valid_i,
    input  local_track_t                                 trk_i,
    input  evt_desc_t                                    desc_i,
    input  slot_t                                        had_slot_i,
    input  had_link_t                                    had_link_i,
    input  logic                                         em_done_i,
    input  em_link_t       [   NumEm-1:0]                em_link_i,
    input  logic                                         mu_done_i,
    input  mu_link_t       [   NumMu-1:0]                mu_link_i,
    input  local_cluster_t [  NumHad-1:0]                had_i,
    input  logic           [  NumHad-1:0]                had_valid_i,
    input  local_cluster_t [   NumEm-1:0]                em_i,
    input  logic           [   NumEm-1:0]                em_valid_i,
    input  logic signed    [     Z0W-1:0]                vtx_z0_i,
    input  logic                                         vtx_valid_i,
    input  cfg_t                                         cfg_i,
    input  logic                                         commit_now_i,
    output slot_t                                        arb_slot_o,
    output lane_t          [NumLanes-1:0]                arb_lane_o,
    output evt_desc_t                                    arb_desc_o,
    output logic           [ NumSets-1:0][NumTracks-1:0] pv_o,
    output slot_t                                        weight_slot_o,
    output lane_t          [NumLanes-1:0]                weight_lane_o,
    output evt_desc_t                                    weight_desc_o
);

  gpf_puppi_vertex u_puppi_vertex (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trk_slot_i  (trk_slot_i),
      .trk_valid_i (trk_valid_i),
      .trk_i       (trk_i),
      .desc_i      (desc_i),
      .vtx_z0_i    (vtx_z0_i),
      .vtx_valid_i (vtx_valid_i),
      .cfg_i       (cfg_i),
      .commit_now_i(commit_now_i),
      .pv_o        (pv_o)
  );

  gpf_pf_arbiter u_pf_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trk_slot_i  (trk_slot_i),
      .trk_valid_i (trk_valid_i),
      .trk_i       (trk_i),
      .desc_i      (desc_i),
      .had_slot_i  (had_slot_i),
      .had_link_i  (had_link_i),
      .em_done_i   (em_done_i),
      .em_link_i   (em_link_i),
      .mu_done_i   (mu_done_i),
      .mu_link_i   (mu_link_i),
      .had_i       (had_i),
      .had_valid_i (had_valid_i),
      .em_i        (em_i),
      .em_valid_i  (em_valid_i),
      .cfg_i       (cfg_i),
      .commit_now_i(commit_now_i),
      .slot_o      (arb_slot_o),
      .lane_o      (arb_lane_o),
      .desc_o      (arb_desc_o)
  );

  gpf_puppi_weight u_puppi_weight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (arb_slot_o),
      .lane_i      (arb_lane_o),
      .desc_i      (arb_desc_o),
      .pv_i        (pv_o),
      .part_i      ('0),
      .cfg_i       (cfg_i),
      .commit_now_i(commit_now_i),
      .slot_o      (weight_slot_o),
      .lane_o      (weight_lane_o),
      .desc_o      (weight_desc_o)
  );

endmodule
