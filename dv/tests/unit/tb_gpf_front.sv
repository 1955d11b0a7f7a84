// Testbench top with the cadence timer and the four link receivers as at the top level.
module tb_gpf_front
  import gpf_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic        [NumLinks-1:0][WordW-1:0] tdata_i,
    input  logic        [NumLinks-1:0]            tvalid_i,
    output logic        [NumLinks-1:0]            tready_o,
    input  logic        [NumLinks-1:0]            tlast_i,
    input  logic        [NumLinks-1:0]            tuser_i,
    input  logic                                  commit_pending_i,
    output logic                                  commit_take_o,
    output logic                                  locked_o,
    output logic        [     BxW-1:0]            expected_bx_o,
    output logic                                  evt_start_o,
    output evt_ctx_t                              evt_ctx_o,
    output logic                                  window_o,
    output logic                                  late_o,
    output logic                                  window_end_o,
    output logic                                  settle_o,
    output logic                                  close_o,
    output logic                                  close_parity_o,
    output logic                                  swap_o,
    output logic                                  swap_parity_o,
    output logic                                  lock_lost_o,
    output logic        [NumLinks-1:0]            obj_valid_o,
    output logic        [NumLinks-1:0]            obj_vertex_o,
    output logic        [NumLinks-1:0]            obj_parity_o,
    output logic        [NumLinks-1:0][WordW-1:0] obj_data_o,
    output logic        [NumLinks-1:0]            hdr_accept_o,
    output link_flags_t [NumLinks-1:0][      1:0] flags_o,
    output rx_cnt_t     [NumLinks-1:0]            cnt_o,
    output spy_beat_t   [NumLinks-1:0]            beat_o
);

  localparam int unsigned LinkCapacity[NumLinks] = '{NumTracks, NumHad, NumEm, NumMu};

  // Random initial inputs can show a clock edge at time 0, so the units stay in reset until
  // the testbench writes hold_release.
  logic hold_release;
  // The assertions use the gated reset in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial hold_release = 1'b0;
  assign rst_n = rst_ni && hold_release;

  logic [NumLinks-1:0]          hdr_valid;
  logic [NumLinks-1:0][BxW-1:0] hdr_bx;

  gpf_cadence u_cadence (
      .clk_i,
      .rst_ni     (rst_n),
      .hdr_valid_i(hdr_valid),
      .hdr_bx_i   (hdr_bx),
      .commit_pending_i,
      .commit_take_o,
      .locked_o,
      .expected_bx_o,
      .evt_start_o,
      .evt_ctx_o,
      .window_o,
      .late_o,
      .window_end_o,
      .settle_o,
      .close_o,
      .close_parity_o,
      .swap_o,
      .swap_parity_o,
      .lock_lost_o
  );

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    gpf_link_rx #(
        .Capacity (LinkCapacity[link]),
        .HasVertex(link == LinkMu)
    ) u_link_rx (
        .clk_i,
        .rst_ni        (rst_n),
        .tdata_i       (tdata_i[link]),
        .tvalid_i      (tvalid_i[link]),
        .tready_o      (tready_o[link]),
        .tlast_i       (tlast_i[link]),
        .tuser_i       (tuser_i[link]),
        .hdr_valid_o   (hdr_valid[link]),
        .hdr_bx_o      (hdr_bx[link]),
        .evt_start_i   (evt_start_o),
        .evt_ctx_i     (evt_ctx_o),
        .window_i      (window_o),
        .late_i        (late_o),
        .window_end_i  (window_end_o),
        .close_i       (close_o),
        .close_parity_i(close_parity_o),
        .obj_valid_o   (obj_valid_o[link]),
        .obj_vertex_o  (obj_vertex_o[link]),
        .obj_parity_o  (obj_parity_o[link]),
        .obj_data_o    (obj_data_o[link]),
        .hdr_accept_o  (hdr_accept_o[link]),
        .flags_o       (flags_o[link]),
        .cnt_o         (cnt_o[link]),
        .beat_o        (beat_o[link])
    );
  end

endmodule
