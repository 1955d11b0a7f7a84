// Testbench top that keeps the register block in reset until the testbench first drives reset.
module tb_regs
  import gpf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic         [        11:0] paddr_i,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic         [        31:0] pwdata_i,
    input  logic         [         3:0] pstrb_i,
    input  logic         [         2:0] pprot_i,
    output logic                        pready_o,
    output logic         [        31:0] prdata_o,
    output logic                        pslverr_o,
    output cfg_t                        cfg_o,
    output pup_cfg_t                    pup_cfg_o,
    output logic                        commit_pending_o,
    input  logic                        commit_take_i,
    output logic                        commit_now_o,
    input  logic                        evt_start_i,
    input  logic                        frame_done_i,
    input  logic                        frame_commit_i,
    input  logic                        locked_i,
    input  logic         [     BxW-1:0] expected_bx_i,
    input  rx_cnt_t      [NumLinks-1:0] rx_cnt_i,
    input  region_cnt_t  [NumLinks-1:0] region_cnt_i,
    input  event_cnt_t                  event_cnt_i,
    input  event_cnt_t                  pup_event_cnt_i,
    output halo_cfg_t                   halo_cfg_o,
    input  halo_rx_cnt_t [NumSides-1:0] halo_rx_cnt_i,
    input  halo_cnt_t                   halo_cnt_i,
    output jet_cfg_t                    jet_cfg_o,
    input  jet_cnt_t                    jet_cnt_i,
    output tau_cfg_t                    tau_cfg_o,
    input  tau_cnt_t                    tau_cnt_i,
    output logic                        hist_swap_o,
    output hist_widths_t                hist_widths_o,
    output logic                        hist_read_o,
    output logic         [         2:0] hist_read_hist_o,
    output logic         [         4:0] hist_read_bin_o,
    input  logic         [        31:0] hist_read_data_i,
    input  logic                        hist_pending_i,
    input  hist_widths_t                hist_frozen_widths_i,
    input  logic         [        31:0] hist_frozen_events_i
);

  // With random initial state the first evaluation can show a clock edge
  // before the testbench has driven any input, so the block sees reset from
  // time zero until the testbench asserts it.
  logic armed;

  initial armed = 1'b0;

  always @(negedge rst_ni) armed <= 1'b1;

  gpf_regs u_regs (
      .clk_i,
      .rst_ni(rst_ni & armed),
      .paddr_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .cfg_o,
      .pup_cfg_o,
      .commit_pending_o,
      .commit_take_i,
      .commit_now_o,
      .evt_start_i,
      .frame_done_i,
      .frame_commit_i,
      .locked_i,
      .expected_bx_i,
      .rx_cnt_i,
      .region_cnt_i,
      .event_cnt_i,
      .pup_event_cnt_i,
      .halo_cfg_o,
      .halo_rx_cnt_i,
      .halo_cnt_i,
      .jet_cfg_o,
      .jet_cnt_i,
      .tau_cfg_o,
      .tau_cnt_i,
      .hist_swap_o,
      .hist_widths_o,
      .hist_read_o,
      .hist_read_hist_o,
      .hist_read_bin_o,
      .hist_read_data_i,
      .hist_pending_i,
      .hist_frozen_widths_i,
      .hist_frozen_events_i
  );

endmodule
