// Cadence timer that finds the event grid and drives the event strobes.
`include "gpf_assert.svh"

module gpf_cadence
  import gpf_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic     [NumLinks-1:0]          hdr_valid_i,
    input  logic     [NumLinks-1:0][BxW-1:0] hdr_bx_i,
    input  logic                             commit_pending_i,
    output logic                             commit_take_o,
    output logic                             locked_o,
    output logic     [     BxW-1:0]          expected_bx_o,
    output logic                             evt_start_o,
    output evt_ctx_t                         evt_ctx_o,
    output logic                             window_o,
    output logic                             late_o,
    output logic                             window_end_o,
    output logic                             settle_o,
    output logic                             close_o,
    output logic                             close_parity_o,
    output logic                             swap_o,
    output logic                             swap_parity_o,
    output logic                             lock_lost_o
);

  localparam int unsigned AgeW = 7;
  localparam logic [AgeW-1:0] AgeIdle = AgeW'(SwapCycle + 1);  // no strobe left
  localparam int unsigned QuietW = 4;
  localparam int unsigned RunW = 2;
  localparam int unsigned SetW = 2;

  // STARTUP
  // The link tready flops rise at the first edge after reset and stage A follows one cycle
  // later. Mirror both here, so the quiet count starts with the first cycle that could carry
  // a beat.
  logic ready_q;
  logic ready_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      ready_seen_q <= 1'b0;
    end else begin
      ready_q      <= 1'b1;
      ready_seen_q <= ready_q;
    end
  end

  // HEADER VIEW
  logic           hdr_any;
  logic [BxW-1:0] hdr_bx;  // lowest-numbered link wins

  assign hdr_any = |hdr_valid_i;

  always_comb begin
    hdr_bx = hdr_bx_i[NumLinks-1];
    for (int link = NumLinks - 2; link >= 0; link--) begin
      if (hdr_valid_i[link]) hdr_bx = hdr_bx_i[link];
    end
  end

  // QUIET RULE
  logic [QuietW-1:0] quiet_q;
  logic [QuietW-1:0] quiet_d;
  logic              leading;

  assign leading = hdr_any && (quiet_q == QuietW'(QuietCycles));

  always_comb begin
    quiet_d = quiet_q;
    if (!ready_seen_q || hdr_any) begin
      quiet_d = '0;
    end else if (quiet_q != QuietW'(QuietCycles)) begin
      quiet_d = quiet_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= '0;
    else quiet_q <= quiet_d;
  end

  // EVENT AGES
  // One age counter per parity, counted in event cycles from evt_start. Two events are in
  // flight at most until swap, and the counters keep running after a loss of lock.
  logic     [     1:0][AgeW-1:0] age_q;
  logic     [     1:0][AgeW-1:0] age_d;
  logic                          locked_q;
  evt_ctx_t                      ctx_q;
  logic     [AgeW-1:0]           latest_age;
  logic                          at_phase0;
  logic                          in_early;

  // The stage-A beat is one phase ahead of the event cycle.
  assign latest_age = age_q[ctx_q.parity];
  assign at_phase0 = locked_q && (latest_age == AgeW'(CadenceCycles - 1));
  assign in_early   = (latest_age >= AgeW'(EarlyPhaseFirst - 1)) &&
                      (latest_age <= AgeW'(CadenceCycles - 2));

  // LOCKED GRID
  logic            early_q;
  logic [RunW-1:0] miss_run_q;
  logic [RunW-1:0] early_run_q;
  logic            miss_last;
  logic            early_last;
  logic            lose;

  assign miss_last  = !hdr_any && (miss_run_q == RunW'(LockLossEvents - 1));
  assign early_last = early_q && (early_run_q == RunW'(LockLossEvents - 1));
  assign lose       = at_phase0 && (miss_last || early_last);

  // HUNTING
  logic              candidate_valid_q;
  logic [PhaseW-1:0] candidate_age_q;
  logic [   BxW-1:0] candidate_bx_q;  // already advanced by one event
  logic              confirm;

  assign confirm = !locked_q && leading && candidate_valid_q &&
                   (candidate_age_q == PhaseW'(CadenceCycles)) && (hdr_bx == candidate_bx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
      candidate_age_q   <= '0;
      candidate_bx_q    <= '0;
    end else if (locked_q || confirm) begin
      candidate_valid_q <= 1'b0;
    end else if (leading) begin
      candidate_valid_q <= 1'b1;
      candidate_age_q   <= PhaseW'(1);
      candidate_bx_q    <= bx_advance(hdr_bx);
    end else if (candidate_age_q == PhaseW'(CadenceCycles)) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_age_q <= candidate_age_q + 1'b1;
    end
  end

  // EVENT START
  logic            start;
  logic            next_parity_q;
  logic [SetW-1:0] next_set_q;

  assign start         = (at_phase0 && !lose) || confirm;
  assign commit_take_o = start && commit_pending_i;  // combinational, needed in event cycle -1

  // Cleared at a clock edge, not at once, because the lock reaches the link
  // buffer writes within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      early_q       <= 1'b0;
      miss_run_q    <= '0;
      early_run_q   <= '0;
      next_parity_q <= 1'b0;
      next_set_q    <= '0;
    end else begin
      if (confirm) begin
        locked_q    <= 1'b1;
        early_q     <= 1'b0;
        miss_run_q  <= '0;
        early_run_q <= '0;
      end else if (at_phase0) begin
        early_q     <= 1'b0;
        miss_run_q  <= hdr_any ? '0 : miss_run_q + 1'b1;
        early_run_q <= early_q ? early_run_q + 1'b1 : '0;
        if (lose) locked_q <= 1'b0;
      end else if (locked_q && hdr_any && in_early) begin
        early_q <= 1'b1;
      end

      if (start) begin
        next_parity_q <= !next_parity_q;
        next_set_q    <= (next_set_q == SetW'(NumSets - 1)) ? '0 : next_set_q + 1'b1;
      end
    end
  end

  // EVENT CONTEXT
  // No asynchronous reset, because the send tap copies the crossing number to
  // the exchange output group, which must not see rst_ni between clock edges.
  // The context is cleared while ready_q is low instead.
  always_ff @(posedge clk_i) begin
    if (!ready_q) begin
      ctx_q <= '0;
    end else if (start) begin
      ctx_q.bx     <= confirm ? hdr_bx : bx_advance(ctx_q.bx);
      ctx_q.parity <= next_parity_q;
      ctx_q.set    <= next_set_q;
      ctx_q.commit <= commit_pending_i;
    end
  end

  // STROBES
  logic latest_parity_d;
  logic [AgeW-1:0] latest_age_d;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      if (start && (next_parity_q == 1'(parity))) begin
        age_d[parity] = '0;
      end else if (age_q[parity] != AgeIdle) begin
        age_d[parity] = age_q[parity] + 1'b1;
      end else begin
        age_d[parity] = age_q[parity];
      end
    end
  end

  assign latest_parity_d = start ? next_parity_q : ctx_q.parity;
  assign latest_age_d    = age_d[latest_parity_d];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q         <= {2{AgeIdle}};
      window_o      <= 1'b0;
      late_o        <= 1'b0;
      window_end_o  <= 1'b0;
      settle_o      <= 1'b0;
      swap_o        <= 1'b0;
      swap_parity_o <= 1'b0;
      lock_lost_o   <= 1'b0;
    end else begin
      age_q <= age_d;
      window_o <= latest_age_d < AgeW'(HeaderWindow);
      late_o <= (latest_age_d >= AgeW'(HeaderWindow)) && (latest_age_d < AgeW'(CadenceCycles));
      window_end_o <= latest_age_d == AgeW'(WindowEndCycle);
      settle_o <= latest_age_d == AgeW'(SettleCycle);
      swap_o <= (age_d[0] == AgeW'(SwapCycle)) || (age_d[1] == AgeW'(SwapCycle));
      swap_parity_o <= age_d[1] == AgeW'(SwapCycle);
      lock_lost_o <= lose;
    end
  end

  // Cleared at a clock edge, not at once, because these strobes reach the
  // exchange output group and the link buffer writes within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_start_o    <= 1'b0;
      close_o        <= 1'b0;
      close_parity_o <= 1'b0;
    end else begin
      evt_start_o    <= start;
      close_o        <= (age_d[0] == AgeW'(CloseCycle)) || (age_d[1] == AgeW'(CloseCycle));
      close_parity_o <= age_d[1] == AgeW'(CloseCycle);
    end
  end

  assign locked_o      = locked_q;
  assign evt_ctx_o     = ctx_q;
  assign expected_bx_o = ctx_q.bx;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [AgeW-1:0] start_gap_q;  // cycles since the previous evt_start, saturating

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_gap_q <= '1;
    else if (evt_start_o) start_gap_q <= AgeW'(1);
    else if (start_gap_q != '1) start_gap_q <= start_gap_q + 1'b1;
  end
`endif

  `GPF_ASSERT(StartSpacing, evt_start_o |-> start_gap_q >= AgeW'(CadenceCycles))
  `GPF_ASSERT(StartNeedsLock, evt_start_o |-> locked_o && window_o)
  `GPF_ASSERT(LockOnLeadingHeader, evt_start_o && !$past(locked_q) |-> $past(leading))
  `GPF_ASSERT(WindowLateExclusive, !(window_o && late_o))
  `GPF_ASSERT(WindowEndAfterWindow, window_end_o |-> $past(window_o) && late_o)
  `GPF_ASSERT(StrobesExclusive, $onehot0({evt_start_o, window_end_o, settle_o, swap_o}))
  `GPF_ASSERT(CloseSwapExclusive, !(close_o && swap_o))
  `GPF_ASSERT(LossPulse, lock_lost_o |-> !locked_o && !evt_start_o && !$past(lock_lost_o))
  `GPF_ASSERT(CommitTakeStarts, commit_take_o |=> evt_start_o && evt_ctx_o.commit)
  `GPF_ASSERT(HuntOrLock, !(locked_q && candidate_valid_q))
  `GPF_ASSERT(CandidateAge, candidate_valid_q |-> candidate_age_q <= PhaseW'(CadenceCycles))
  `GPF_ASSERT(SetInRange, evt_ctx_o.set < SetW'(NumSets))
  `GPF_ASSERT_KNOWN(StrobesKnown, {evt_start_o, window_o, late_o, close_o, swap_o, locked_o})

endmodule
