// Testbench top that drives the regionizer geometry as separate fields.
module tb_regionizer
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CADENCE
    input logic     evt_start_i,
    input evt_ctx_t evt_ctx_i,
    input logic     settle_i,
    input logic     swap_i,
    input logic     swap_parity_i,

    // RECEIVERS
    input logic        [NumLinks-1:0]            obj_valid_i,
    input logic        [NumLinks-1:0]            obj_vertex_i,
    input logic        [NumLinks-1:0]            obj_parity_i,
    input logic        [NumLinks-1:0][WordW-1:0] obj_data_i,
    input logic        [NumLinks-1:0]            hdr_accept_i,
    input link_flags_t [NumLinks-1:0][      1:0] link_flags_i,

    // SHADOW GEOMETRY
    input logic signed [ EtaW-1:0] center_eta_i,
    input logic signed [ PhiW-1:0] center_phi_i,
    input logic        [HalfW-1:0] core_eta_half_i,
    input logic        [HalfW-1:0] core_phi_half_i,
    input logic        [HalfW-1:0] halo_eta_i,
    input logic        [HalfW-1:0] halo_phi_i,
    input logic                    commit_now_i,

    // EXCHANGE
    input halo_cfg_t                                halo_cfg_i,
    input halo_obj_t   [NumSides-1:0][NumLinks-1:0] xobj_i,
    input logic                                     rx_path_i,   // objects from the receive units
    input halo_group_t [NumSides-1:0]               halo_i,

    // TRACK STREAM
    output slot_t        trk_slot_o,
    output logic         trk_valid_o,
    output local_track_t trk_o,
    output evt_desc_t    desc_o,

    // READ SIDE
    output local_cluster_t [NumHad-1:0] had_o,
    output logic           [NumHad-1:0] had_valid_o,
    output local_cluster_t [ NumEm-1:0] em_o,
    output logic           [ NumEm-1:0] em_valid_o,
    output local_muon_t    [ NumMu-1:0] mu_o,
    output logic           [ NumMu-1:0] mu_valid_o,
    output logic signed    [   Z0W-1:0] vtx_z0_o,
    output logic                        vtx_valid_o,

    // COUNTERS
    output region_cnt_t [NumLinks-1:0] cnt_o,
    output logic                       vertex_missing_o,

    // EXCHANGE OUTPUTS
    output halo_group_t halo_o,
    output halo_cnt_t   halo_cnt_o,

    // CAPTURE
    input  spy_trigger_t capture_i,
    output spy_mark_t    mark_o
);

  // Random initial values can show a clock edge at time zero. The unit is held
  // in reset by this bit until the testbench clears it while rst_ni is low.
  logic reset_hold = 1'b1;
  logic unit_rst_n;

  assign unit_rst_n = rst_ni && !reset_hold;

  // The receive units drive the exchange objects from reset flops. The raw
  // inputs are random at time zero and would write the side track RAMs.
  halo_obj_t [NumSides-1:0][NumLinks-1:0] xobj;
  halo_obj_t [NumSides-1:0][NumLinks-1:0] rx_obj;

  assign xobj = !unit_rst_n ? '0 : rx_path_i ? rx_obj : xobj_i;

  cfg_t cfg;

  always_comb begin
    cfg               = cfg_default();
    cfg.center_eta    = center_eta_i;
    cfg.center_phi    = center_phi_i;
    cfg.core_eta_half = core_eta_half_i;
    cfg.core_phi_half = core_phi_half_i;
    cfg.halo_eta      = halo_eta_i;
    cfg.halo_phi      = halo_phi_i;
  end

  // RECEIVE UNITS
  logic         [NumSides-1:0] rx_enable;
  logic         [NumSides-1:0] unused_flag_valid;
  logic         [NumSides-1:0] unused_flag;
  halo_rx_cnt_t [NumSides-1:0] unused_rx_cnt;

  assign rx_enable = {halo_cfg_i.rx_plus, halo_cfg_i.rx_minus};

  for (genvar side = 0; side < NumSides; side++) begin : gen_rx
    gpf_halo_rx u_rx (
        .clk_i       (clk_i),
        .rst_ni      (unit_rst_n),
        .halo_i      (halo_i[side]),
        .evt_start_i (evt_start_i),
        .evt_ctx_i   (evt_ctx_i),
        .cfg_i       (cfg),
        .rx_enable_i (rx_enable[side]),
        .commit_now_i(commit_now_i),
        .obj_o       (rx_obj[side]),
        .flag_valid_o(unused_flag_valid[side]),
        .flag_o      (unused_flag[side]),
        .cnt_o       (unused_rx_cnt[side])
    );
  end

  // The two units wired as in the top level
  located_t        [NumLinks-1:0] located;
  halo_send_cnt_t                 halo_send_cnt;
  halo_store_cnt_t                halo_store_cnt;

  gpf_regionizer u_dut (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n),
      .evt_start_i (evt_start_i),
      .evt_ctx_i   (evt_ctx_i),
      .settle_i    (settle_i),
      .obj_valid_i (obj_valid_i),
      .obj_vertex_i(obj_vertex_i),
      .obj_parity_i(obj_parity_i),
      .obj_data_i  (obj_data_i),
      .hdr_accept_i(hdr_accept_i),
      .cfg_i       (cfg),
      .halo_cfg_i  (halo_cfg_i),
      .commit_now_i(commit_now_i),
      .located_o   (located),
      .halo_o      (halo_o),
      .cnt_o       (cnt_o),
      .halo_cnt_o  (halo_send_cnt)
  );

  gpf_region_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .evt_start_i     (evt_start_i),
      .evt_ctx_i       (evt_ctx_i),
      .swap_i          (swap_i),
      .swap_parity_i   (swap_parity_i),
      .located_i       (located),
      .link_flags_i    (link_flags_i),
      .xobj_i          (xobj),
      .trk_slot_o      (trk_slot_o),
      .trk_valid_o     (trk_valid_o),
      .trk_o           (trk_o),
      .desc_o          (desc_o),
      .had_o           (had_o),
      .had_valid_o     (had_valid_o),
      .em_o            (em_o),
      .em_valid_o      (em_valid_o),
      .mu_o            (mu_o),
      .mu_valid_o      (mu_valid_o),
      .vtx_z0_o        (vtx_z0_o),
      .vtx_valid_o     (vtx_valid_o),
      .vertex_missing_o(vertex_missing_o),
      .halo_cnt_o      (halo_store_cnt),
      .capture_i       (capture_i),
      .mark_o          (mark_o)
  );

  always_comb begin
    halo_cnt_o.sent   = halo_send_cnt.sent;
    halo_cnt_o.late   = halo_send_cnt.late;
    halo_cnt_o.stored = halo_store_cnt.stored;
    halo_cnt_o.lost   = halo_store_cnt.lost;
  end

endmodule
