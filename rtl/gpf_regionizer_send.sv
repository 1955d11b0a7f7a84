// Send tap that copies the link objects of the phi send band to the output group, and its send counters.
module gpf_regionizer_send
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CADENCE
    input logic     evt_start_i,
    input evt_ctx_t evt_ctx_i,

    // CONFIGURATION
    input halo_cfg_t halo_cfg_i,
    input logic      commit_now_i,

    // LINK OBJECTS AT THE LOCATE INPUTS
    input logic [NumLinks-1:0]            obj_valid_i,
    input logic [NumLinks-1:0]            obj_vertex_i,
    input logic [NumLinks-1:0]            obj_parity_i,
    input logic [NumLinks-1:0][WordW-1:0] obj_data_i,
    input logic [NumLinks-1:0]            send_i,

    // OUTPUT GROUP AND COUNTS
    output halo_group_t    halo_o,
    output halo_send_cnt_t halo_cnt_o
);

  `include "gpf_assert.svh"

  localparam int unsigned CycleW = $clog2(HaloActiveCycles + 1);

  // RESET
  // Every flop that feeds the output register is reset from the synchronizer
  // or not at all, and the flops in front of those, here and in the units
  // that drive the object inputs, are cleared at a clock edge, so that
  // nothing the group takes at the first two edges after rst_ni falls has
  // changed between edges. live_q takes rst_ni at every edge and clears the
  // active bit, and with it the whole group, one edge later.
  logic sync_rst_n;
  logic live_q;

  gpf_reset_sync #(
      .Stages(2)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(sync_rst_n)
  );

  always_ff @(posedge clk_i) begin
    live_q <= rst_ni;
  end

  // EVENT STATE
  // Event cycles 1 to 40 at the locate inputs are port phases 0 to 39. The
  // crossing number follows the context while the window is closed.
  logic              window_q;
  logic [CycleW-1:0] cycle_q;
  logic              parity_q;
  logic [   BxW-1:0] bx_q;
  logic              send_enable_q;

  always_ff @(posedge clk_i) begin
    if (!sync_rst_n) begin
      window_q <= 1'b0;
      cycle_q  <= '0;
      parity_q <= 1'b0;
      bx_q     <= '0;
    end else begin
      if (!window_q) bx_q <= evt_ctx_i.bx;
      if (evt_start_i) begin
        window_q <= 1'b1;
        cycle_q  <= CycleW'(1);
        parity_q <= evt_ctx_i.parity;
      end else if (window_q) begin
        cycle_q <= cycle_q + 1'b1;
        if (cycle_q == CycleW'(HaloActiveCycles)) window_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sync_rst_n) begin
      send_enable_q <= halo_cfg_default().send;
    end else if (commit_now_i || (evt_start_i && evt_ctx_i.commit)) begin
      send_enable_q <= halo_cfg_i.send;
    end
  end

  // SEND DECISION
  logic                active;
  logic [NumLinks-1:0] candidate;
  logic [NumLinks-1:0] sent;
  logic [NumLinks-1:0] late;

  assign active = window_q && send_enable_q && live_q;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_lane
    assign candidate[link] = obj_valid_i[link] && !obj_vertex_i[link] && send_i[link];
    assign sent[link] = active && candidate[link] && (obj_parity_i[link] == parity_q);
    assign late[link] = candidate[link] && !sent[link];
  end

  function automatic logic [HaloSentW-1:0] population(logic [NumLinks-1:0] bits);
    logic [HaloSentW-1:0] sum;
    sum = '0;
    for (int link = 0; link < NumLinks; link++) sum += HaloSentW'(bits[link]);
    return sum;
  endfunction

  // OUTPUT REGISTER
  // No reset of its own, the group is cleared through the active bit.
  halo_group_t    halo_q;
  halo_send_cnt_t cnt_q;

  always_ff @(posedge clk_i) begin
    halo_q.active <= active;
    halo_q.bx     <= active ? bx_q : '0;
    for (int link = 0; link < NumLinks; link++) begin
      halo_q.lane[link].valid <= sent[link];
      halo_q.lane[link].data  <= sent[link] ? obj_data_i[link] : '0;
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q.sent <= population(sent);
      cnt_q.late <= population(late);
    end
  end

  logic unused_fields;
  assign unused_fields = ^{evt_ctx_i.set, halo_cfg_i.rx_minus, halo_cfg_i.rx_plus};

  assign halo_o = halo_q;
  assign halo_cnt_o = cnt_q;

  // ASSERTIONS
  `GPF_ASSERT(
      LaneOnlyWhileActive,
      halo_o.active || !(|{halo_o.lane[0].valid, halo_o.lane[1].valid, halo_o.lane[2].valid, halo_o.lane[3].valid}))
  `GPF_ASSERT(StartWithWindowClosed, !evt_start_i || !window_q)
  `GPF_ASSERT(WindowWithinEvent,
              !window_q || (cycle_q >= CycleW'(1) && cycle_q <= CycleW'(HaloActiveCycles)))
  `GPF_ASSERT_KNOWN(GroupKnown, {halo_o.active, halo_o.lane[0].valid, halo_o.lane[1].valid,
                                 halo_o.lane[2].valid, halo_o.lane[3].valid})

endmodule
