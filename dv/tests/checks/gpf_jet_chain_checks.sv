// Tap rules, output schedule, settings and slot accounting of the jet chain, bound into gpf_jet_chain.
module gpf_jet_chain_checks
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = NumJets,
    parameter int unsigned Slots  = NumSlots
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input frame_tap_t                 tap_i,
    input tap_evt_t                   tap_evt_i,
    input jet_cfg_t                   jet_cfg_i,
    input logic                       commit_now_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_t                       jet_o,         // valid and count only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [JetIndexW-1:0] jet_index_o,
    input logic                       jet_close_o,
    input jet_cfg_t                   jet_cfg_o,
    input jet_evt_t                   evt_o,
    input logic                       evt_valid_o
);

  `include "gpf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned MinPeriod = (Slots + 2 > 3 * NumPes) ? Slots + 2 : 3 * NumPes;
  localparam int unsigned CloseAge = Slots + 3;  // first jet on jet_o, in cycles after slot 0
  localparam int unsigned Life = Slots + 3 * NumPes + 1;  // event record on evt_o
  localparam int unsigned AgeW = $clog2(Life + 2);
  localparam int unsigned SinceW = $clog2(MinPeriod + 1);
  localparam int unsigned PosW = $clog2(Slots + 1);
  localparam int unsigned TallyW = CountW + JetCountW;

  typedef logic [AgeW-1:0] age_t;

  `GPF_CHECK_RESET(check_rst_n)

  // TAP POSITION
  logic tap_first;
  logic [PosW-1:0] pos_q;
  logic open_q;
  logic [SinceW-1:0] since_q;
  logic [CountW-1:0] emitted_q;
  logic [CountW-1:0] emitted;

  assign tap_first = tap_i.active && tap_i.first;
  assign emitted   = tap_first ? tap_evt_i.emitted : emitted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q     <= '0;
      open_q    <= 1'b0;
      since_q   <= SinceW'(MinPeriod);
      emitted_q <= '0;
    end else begin
      if (tap_i.active) begin
        pos_q  <= tap_first ? PosW'(1) : pos_q + 1'b1;
        open_q <= !tap_i.last;
      end
      if (tap_first) begin
        since_q   <= SinceW'(1);
        emitted_q <= tap_evt_i.emitted;
      end else if (since_q < SinceW'(MinPeriod)) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  `GPF_ASSERT(TapSlotsFollow, tap_i.active == (tap_first || open_q), clk_i, check_rst_n)
  `GPF_ASSERT(TapLastAtEnd,
              !tap_i.active || tap_i.last == ((tap_first ? '0 : pos_q) == PosW'(Slots - 1)), clk_i,
              check_rst_n)
  `GPF_ASSERT(TapEventsApart, !tap_first || since_q >= SinceW'(MinPeriod), clk_i, check_rst_n)
  `GPF_ASSERT(TapValidBelowEmitted,
              !tap_i.active || tap_i.valid == (CountW'(tap_first ? '0 : pos_q) < emitted), clk_i,
              check_rst_n)
  `GPF_ASSERT(TapWordZero, tap_i.valid || tap_i.word == '0, clk_i, check_rst_n)

  // SETTINGS
  jet_cfg_t active_q;
  jet_cfg_t event_cfg;
  logic take_shadow;

  assign take_shadow = tap_first && tap_evt_i.commit;
  assign event_cfg   = take_shadow ? jet_cfg_i : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= jet_cfg_default();
    else if (commit_now_i || take_shadow) active_q <= jet_cfg_i;
  end

  // EVENTS IN FLIGHT
  // Two events at most, by parity. Every event keeps its settings, its tap
  // record and its valid slot count, and counts the constituents of its jets.
  logic wb_q;
  logic [NumBanks-1:0] live_q;
  age_t [NumBanks-1:0] age_q;
  jet_cfg_t [NumBanks-1:0] cfg_q;
  tap_evt_t [NumBanks-1:0] evt_q;
  logic [NumBanks-1:0][CountW-1:0] valid_count_q;
  logic [NumBanks-1:0][TallyW-1:0] members_q;
  logic [NumBanks-1:0][JetNumW-1:0] jets_q;
  logic [NumBanks-1:0] gap_q;  // an invalid jet came before
  logic tap_bank;
  logic [NumBanks-1:0] close_due;
  logic [NumBanks-1:0][JetIndexW-1:0] close_index;
  logic [NumBanks-1:0] record_due;

  assign tap_bank = tap_first ? wb_q : !wb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q   <= 1'b0;
      live_q <= '0;
      age_q  <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[b]) age_q[b] <= age_q[b] + 1'b1;
        if (live_q[b] && age_q[b] == AgeW'(Life)) live_q[b] <= 1'b0;
        if (jet_close_o && close_due[b]) begin
          members_q[b] <= members_q[b] + TallyW'(jet_o.count);
          jets_q[b]    <= jets_q[b] + JetNumW'(jet_o.valid);
          if (!jet_o.valid) gap_q[b] <= 1'b1;
        end
      end
      if (tap_i.active && tap_i.valid) begin
        valid_count_q[tap_bank] <= (tap_first ? '0 : valid_count_q[tap_bank]) + 1'b1;
      end else if (tap_first) begin
        valid_count_q[tap_bank] <= '0;
      end
      if (tap_first) begin
        wb_q            <= !wb_q;
        live_q[wb_q]    <= 1'b1;
        age_q[wb_q]     <= AgeW'(1);
        cfg_q[wb_q]     <= event_cfg;
        evt_q[wb_q]     <= tap_evt_i;
        members_q[wb_q] <= '0;
        jets_q[wb_q]    <= '0;
        gap_q[wb_q]     <= 1'b0;
      end
    end
  end

  // Jet of element j on jet_o at age CloseAge + 3j, event record at Life

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      int offset;
      offset = int'(age_q[b]) - int'(CloseAge);
      close_due[b] = live_q[b] && offset >= 0 && offset % 3 == 0 && offset / 3 < int'(NumPes);
      close_index[b] = close_due[b] ? JetIndexW'(offset / 3) : '0;
      record_due[b] = live_q[b] && age_q[b] == AgeW'(Life);
    end
  end

  // OUTPUT RULES
  `GPF_ASSERT(CloseOnSchedule, jet_close_o == |close_due, clk_i, check_rst_n)
  `GPF_ASSERT(CloseIndex, !jet_close_o || jet_index_o == (close_index[0] | close_index[1]), clk_i,
              check_rst_n)
  `GPF_ASSERT(CloseSettings, !jet_close_o || jet_cfg_o == (close_due[0] ? cfg_q[0] : cfg_q[1]),
              clk_i, check_rst_n)
  `GPF_ASSERT(SeedsInOrder, !(jet_close_o && jet_o.valid) || !(close_due[0] ? gap_q[0] : gap_q[1]),
              clk_i, check_rst_n)
  `GPF_ASSERT(JetCountAtLeastSeed, !jet_o.valid || jet_o.count != '0, clk_i, check_rst_n)
  `GPF_ASSERT(RecordOnSchedule, evt_valid_o == |record_due, clk_i, check_rst_n)
  `GPF_ASSERT(RecordTap, !evt_valid_o || evt_o.tap == (record_due[0] ? evt_q[0] : evt_q[1]), clk_i,
              check_rst_n)
  `GPF_ASSERT(RecordJets, !evt_valid_o || evt_o.jets == (record_due[0] ? jets_q[0] : jets_q[1]),
              clk_i, check_rst_n)

  // Every valid slot is a constituent of one jet or unclustered, never both or neither
  `GPF_ASSERT(
      EverySlotOnce,
      !evt_valid_o || TallyW'(evt_o.unclustered) + (record_due[0] ? members_q[0] : members_q[1]) == TallyW'(record_due[0] ? valid_count_q[0] : valid_count_q[1]),
      clk_i, check_rst_n)
  `GPF_ASSERT(LostSeedsUnclustered, !evt_valid_o || evt_o.lost_seeds <= evt_o.unclustered, clk_i,
              check_rst_n)

endmodule

bind gpf_jet_chain gpf_jet_chain_checks #(
    .NumPes(NumPes),
    .Slots (Slots)
) u_checks (.*);
