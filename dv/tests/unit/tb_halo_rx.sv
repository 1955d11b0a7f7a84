// Testbench top that drives the receive unit with flat geometry fields.
module tb_halo_rx
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // INPUT GROUP
    input logic                           halo_active_i,
    input logic [     BxW-1:0]            halo_bx_i,
    input logic [NumLinks-1:0]            halo_valid_i,
    input logic [NumLinks-1:0][WordW-1:0] halo_data_i,

    // CADENCE
    input logic     evt_start_i,
    input evt_ctx_t evt_ctx_i,

    // SHADOW SETTINGS
    input logic signed [ EtaW-1:0] center_eta_i,
    input logic signed [ PhiW-1:0] center_phi_i,
    input logic        [HalfW-1:0] core_eta_half_i,
    input logic        [HalfW-1:0] core_phi_half_i,
    input logic        [HalfW-1:0] halo_eta_i,
    input logic        [HalfW-1:0] halo_phi_i,
    input logic                    rx_enable_i,
    input logic                    commit_now_i,

    // RESULTS
    output halo_obj_t    [NumLinks-1:0] obj_o,
    output logic                        flag_valid_o,
    output logic                        flag_o,
    output halo_rx_cnt_t                cnt_o
);

  // Random initial values can show a clock edge at time zero. The unit is held
  // in reset by this bit until the testbench clears it while rst_ni is low.
  logic reset_hold = 1'b1;
  logic unit_rst_n;

  assign unit_rst_n = rst_ni && !reset_hold;

  halo_group_t group;
  cfg_t        cfg;

  always_comb begin
    group.active = halo_active_i;
    group.bx     = halo_bx_i;
    for (int lane = 0; lane < NumLinks; lane++) begin
      group.lane[lane].valid = halo_valid_i[lane];
      group.lane[lane].data  = halo_data_i[lane];
    end
  end

  always_comb begin
    cfg               = cfg_default();
    cfg.center_eta    = center_eta_i;
    cfg.center_phi    = center_phi_i;
    cfg.core_eta_half = core_eta_half_i;
    cfg.core_phi_half = core_phi_half_i;
    cfg.halo_eta      = halo_eta_i;
    cfg.halo_phi      = halo_phi_i;
  end

  gpf_halo_rx u_dut (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n),
      .halo_i      (group),
      .evt_start_i (evt_start_i),
      .evt_ctx_i   (evt_ctx_i),
      .cfg_i       (cfg),
      .rx_enable_i (rx_enable_i),
      .commit_now_i(commit_now_i),
      .obj_o       (obj_o),
      .flag_valid_o(flag_valid_o),
      .flag_o      (flag_o),
      .cnt_o       (cnt_o)
  );

endmodule
