// Tap rules, schedule, settings and shadow clustering of the jet chain, bound into gpf_jet_chain.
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
    input jet_t                       jet_o,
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

  // SHADOW CLUSTERING
  // Every event has its own seeds, taken in slot order from the tap.
  localparam int unsigned SeedW = $clog2(NumPes + 1);
  localparam int unsigned SumW = $clog2(Slots * (2 ** OutPtW - 1) + 1);
  localparam int FullTurn = 1440;
  localparam int DiffClamp = 256;
  localparam int unsigned PtMax = 65535;

  typedef struct packed {
    logic signed [EtaW-1:0] eta;
    logic signed [PhiW-1:0] phi;
    logic [JetCountW-1:0]   count;
    logic [SumW-1:0]        pt_sum;  // not saturated
  } shadow_jet_t;

  function automatic int clamp_diff(int diff);
    if (diff > DiffClamp) return DiffClamp;
    if (diff < -DiffClamp) return -DiffClamp;
    return diff;
  endfunction

  function automatic int dr2(logic signed [EtaW-1:0] eta, logic signed [PhiW-1:0] phi,
                             logic signed [EtaW-1:0] seed_eta, logic signed [PhiW-1:0] seed_phi);
    int deta;
    int dphi;
    deta = int'(eta) - int'(seed_eta);
    dphi = int'(phi) - int'(seed_phi);
    if (dphi >= FullTurn / 2) dphi -= FullTurn;
    else if (dphi < -FullTurn / 2) dphi += FullTurn;
    deta = clamp_diff(deta);
    dphi = clamp_diff(dphi);
    return deta * deta + dphi * dphi;
  endfunction

  logic [OutPtW-1:0] cand_pt;
  logic signed [EtaW-1:0] cand_eta;
  logic signed [PhiW-1:0] cand_phi;
  logic slot_valid;
  shadow_jet_t [NumPes-1:0] slot_row;
  logic [SeedW-1:0] slot_seeds;  // seeds made before this slot
  logic [OutPtW-1:0] slot_threshold;
  logic [Dr2W-1:0] slot_cone;
  logic [NumPes-1:0] slot_in_cone;
  logic slot_above;  // pt at or above the seed threshold
  logic slot_joins;
  logic slot_seed;
  logic [JetIndexW-1:0] slot_jet;
  shadow_jet_t slot_update;
  shadow_jet_t [NumBanks-1:0][NumPes-1:0] shadow_q;
  logic [NumBanks-1:0][SeedW-1:0] seeds_q;
  logic [NumBanks-1:0][CountW-1:0] unclustered_q;
  logic [NumBanks-1:0][CountW-1:0] lost_q;

  assign cand_pt    = tap_i.word[13:0];
  assign cand_eta   = tap_i.word[25:14];
  assign cand_phi   = tap_i.word[36:26];
  assign slot_valid = tap_i.active && tap_i.valid;
  assign slot_threshold = tap_first ? event_cfg.seed_threshold : cfg_q[tap_bank].seed_threshold;
  assign slot_cone = tap_first ? event_cfg.cone_dr2 : cfg_q[tap_bank].cone_dr2;

  always_comb begin
    slot_row   = shadow_q[tap_bank];
    slot_seeds = tap_first ? '0 : seeds_q[tap_bank];
    slot_above = cand_pt >= slot_threshold;

    // First seed whose cone holds the candidate
    slot_joins = 1'b0;
    slot_jet   = '0;
    for (int j = 0; j < NumPes; j++) begin
      slot_in_cone[j] = SeedW'(j) < slot_seeds &&
          dr2(cand_eta, cand_phi, slot_row[j].eta, slot_row[j].phi) <= int'(slot_cone);
      if (slot_in_cone[j] && !slot_joins) begin
        slot_joins = 1'b1;
        slot_jet   = JetIndexW'(j);
      end
    end

    // Otherwise a new seed while one is free
    slot_seed = !slot_joins && slot_above && slot_seeds < SeedW'(NumPes);
    if (slot_joins) begin
      slot_update = slot_row[slot_jet];
      slot_update.count = slot_update.count + 1'b1;
      slot_update.pt_sum = slot_update.pt_sum + SumW'(cand_pt);
    end else begin
      slot_jet = JetIndexW'(slot_seeds);
      slot_update = '{
          eta: cand_eta,
          phi: cand_phi,
          count: JetCountW'(1),
          pt_sum: SumW'(cand_pt)
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeds_q       <= '0;
      unclustered_q <= '0;
      lost_q        <= '0;
    end else begin
      if (tap_first) begin
        seeds_q[tap_bank]       <= '0;
        unclustered_q[tap_bank] <= '0;
        lost_q[tap_bank]        <= '0;
      end
      if (slot_valid && (slot_joins || slot_seed)) shadow_q[tap_bank][slot_jet] <= slot_update;
      if (slot_valid && slot_seed) seeds_q[tap_bank] <= slot_seeds + 1'b1;
      if (slot_valid && !slot_joins && !slot_seed) begin
        unclustered_q[tap_bank] <= (tap_first ? '0 : unclustered_q[tap_bank]) + 1'b1;
        lost_q[tap_bank]        <= (tap_first ? '0 : lost_q[tap_bank]) + CountW'(slot_above);
      end
    end
  end

  // Closing jet and event record of the shadow
  logic close_now;
  logic close_bank;
  logic [JetIndexW-1:0] close_jet;
  logic close_valid;
  shadow_jet_t close_shadow;
  logic close_saturated;
  logic [JetPtW-1:0] close_pt;
  logic record_bank;

  assign close_now       = |close_due;
  assign close_bank      = !close_due[0];
  assign close_jet       = close_index[close_bank];
  assign close_valid     = SeedW'(close_jet) < seeds_q[close_bank];
  assign close_shadow    = shadow_q[close_bank][close_jet];
  assign close_saturated = close_shadow.pt_sum > SumW'(PtMax);
  assign close_pt        = close_saturated ? JetPtW'(PtMax) : JetPtW'(close_shadow.pt_sum);
  assign record_bank     = !record_due[0];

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

  // SHADOW RULES
  `GPF_ASSERT(ShadowJetValid, !close_now || jet_o.valid == close_valid, clk_i, check_rst_n)
  `GPF_ASSERT(
      ShadowJetSeed,
      !(close_now && close_valid) || (jet_o.eta == close_shadow.eta && jet_o.phi == close_shadow.phi),
      clk_i, check_rst_n)
  `GPF_ASSERT(ShadowJetCount, !(close_now && close_valid) || jet_o.count == close_shadow.count,
              clk_i, check_rst_n)
  `GPF_ASSERT(ShadowJetPt, !(close_now && close_valid) || jet_o.pt == close_pt, clk_i, check_rst_n)
  `GPF_ASSERT(ShadowJetSaturated, !(close_now && close_valid) || jet_o.saturated == close_saturated,
              clk_i, check_rst_n)
  `GPF_ASSERT(ShadowRecordJets, !(|record_due) || evt_o.jets == JetNumW'(seeds_q[record_bank]),
              clk_i, check_rst_n)
  `GPF_ASSERT(ShadowUnclustered, !(|record_due) || evt_o.unclustered == unclustered_q[record_bank],
              clk_i, check_rst_n)
  `GPF_ASSERT(ShadowLostSeeds, !(|record_due) || evt_o.lost_seeds == lost_q[record_bank], clk_i,
              check_rst_n)

endmodule

bind gpf_jet_chain gpf_jet_chain_checks #(
    .NumPes(NumPes),
    .Slots (Slots)
) u_checks (.*);
