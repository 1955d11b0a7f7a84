// Testbench top with the capture unit and one link unit per link, wired as in the top level.
module tb_spy
  import gpf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              evt_start_i,
    input  evt_ctx_t                          evt_ctx_i,
    input  logic                              locked_i,
    input  logic         [      NumLinks-1:0] rx_kept_i,
    input  logic         [      NumLinks-1:0] rx_overflow_i,
    input  logic         [      NumLinks-1:0] rx_parity_i,
    input  spy_beat_t    [      NumLinks-1:0] beat_i,
    input  spy_ctrl_t                         ctrl_i,
    input  spy_access_t                       access_i,
    output spy_status_t                       status_o,
    output spy_read_t                         read_o,
    output spy_cnt_t                          cnt_o,
    output spy_trigger_t                      trigger_o,
    input  spy_mark_t                         mark_i,
    input  spy_frame_t   [   NumSpyLanes-1:0] frame_i,
    input  logic         [      NumLinks-1:0] port_tvalid_i,
    input  logic         [      NumLinks-1:0] port_tlast_i,
    input  logic         [      NumLinks-1:0] port_tuser_i,
    input  logic         [      NumLinks-1:0] port_tready_i,
    input  logic         [NumLinks*WordW-1:0] port_tdata_i,
    output logic         [      NumLinks-1:0] rx_tvalid_o,
    output logic         [      NumLinks-1:0] rx_tlast_o,
    output logic         [      NumLinks-1:0] rx_tuser_o,
    output logic         [NumLinks*WordW-1:0] rx_tdata_o,
    output logic         [      NumLinks-1:0] discard_o
);

  // With random initial state the first evaluation can show a clock edge
  // before the testbench has driven any input, so the units see reset from
  // time zero until the testbench asserts it.
  logic reset_seen;
  logic rst_n;

  initial reset_seen = 1'b0;

  always @(negedge rst_ni) reset_seen <= 1'b1;

  assign rst_n = rst_ni & reset_seen;

  // CAPTURE UNIT
  spy_link_ctrl_t [NumLinks-1:0] link_ctrl;
  spy_link_read_t [NumLinks-1:0] link_read;

  gpf_spy u_spy (
      .clk_i,
      .rst_ni        (rst_n),
      .evt_start_i,
      .evt_ctx_i,
      .locked_i,
      .rx_kept_i,
      .rx_overflow_i,
      .rx_parity_i,
      .ctrl_i,
      .access_i,
      .status_o,
      .read_o,
      .cnt_o,
      .trigger_o,
      .mark_i,
      .frame_i,
      .link_ctrl_o   (link_ctrl),
      .link_read_i   (link_read),
      .link_discard_i(discard_o)
  );

  // LINK UNITS
  for (genvar n = 0; n < NumLinks; n++) begin : g_link
    gpf_spy_link u_link (
        .clk_i,
        .rst_ni       (rst_n),
        .port_tdata_i (port_tdata_i[n*WordW+:WordW]),
        .port_tvalid_i(port_tvalid_i[n]),
        .port_tlast_i (port_tlast_i[n]),
        .port_tuser_i (port_tuser_i[n]),
        .port_tready_i(port_tready_i[n]),
        .rx_tdata_o   (rx_tdata_o[n*WordW+:WordW]),
        .rx_tvalid_o  (rx_tvalid_o[n]),
        .rx_tlast_o   (rx_tlast_o[n]),
        .rx_tuser_o   (rx_tuser_o[n]),
        .beat_i       (beat_i[n]),
        .ctrl_i       (link_ctrl[n]),
        .read_o       (link_read[n]),
        .discard_o    (discard_o[n])
    );
  end

endmodule
