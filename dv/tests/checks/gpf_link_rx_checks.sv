// Header view and object data of the link receiver against its input port, bound into gpf_link_rx.
module gpf_link_rx_checks
  import gpf_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic     [WordW-1:0] tdata_i,
    input logic                 tvalid_i,
    input logic                 tready_o,
    input logic                 tuser_i,
    input logic                 hdr_valid_o,
    input logic     [  BxW-1:0] hdr_bx_o,
    input evt_ctx_t             evt_ctx_i,
    input logic                 obj_valid_o,
    input logic                 obj_parity_o,
    input logic     [WordW-1:0] obj_data_o,
    input logic                 hdr_accept_o
);

  `include "gpf_assert.svh"

  localparam int unsigned ObjectDelay = 3;  // port to obj_data_o

  logic unused_fields;

  assign unused_fields = ^{evt_ctx_i.bx, evt_ctx_i.set, evt_ctx_i.commit};

  `GPF_CHECK_RESET(check_rst_n)

  // PORT HISTORY
  logic                              taken_q;
  logic                              taken_user_q;
  logic [        BxW-1:0]            taken_bx_q;
  logic [ObjectDelay-1:0][WordW-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= tvalid_i && tready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    taken_user_q <= tuser_i;
    taken_bx_q   <= tdata_i[BxW-1:0];
    word_q       <= {word_q[ObjectDelay-2:0], tdata_i};
  end

  // EVENT OF THE KEPT OBJECTS
  // hdr_accept_o follows the accepted header by one cycle, so the parity is
  // taken from the context of the cycle before it.
  logic context_parity_q;
  logic event_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_parity_q <= 1'b0;
      event_parity_q   <= 1'b0;
    end else begin
      context_parity_q <= evt_ctx_i.parity;
      if (hdr_accept_o) event_parity_q <= context_parity_q;
    end
  end

  // ASSERTIONS
  `GPF_ASSERT(HeaderView,
              hdr_valid_o == (taken_q && taken_user_q) && (!hdr_valid_o || hdr_bx_o == taken_bx_q),
              clk_i, check_rst_n)
  `GPF_ASSERT(
      ObjectData,
      !obj_valid_o || (obj_parity_o == event_parity_q && obj_data_o == word_q[ObjectDelay-1]),
      clk_i, check_rst_n)

endmodule

bind gpf_link_rx gpf_link_rx_checks u_checks (.*);
