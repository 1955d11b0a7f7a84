// Replay, seeding, tau and frame shadows of the tau stage, bound into its three units.
module gpf_tau_seeds_checks
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = NumTaus,
    parameter int unsigned Slots = NumSlots,
    parameter int unsigned ReplayDelay = TauReplayDelay
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input frame_tap_t              tap_i,
    input tap_evt_t                tap_evt_i,
    input tau_cfg_t                tau_cfg_i,
    input logic                    commit_now_i,
    input logic       [NumPes-1:0] seed_write_o,
    input tau_seed_t  [NumPes-1:0] seed_o,
    input tau_slot_t               slot_o,
    input tau_cfg_t                cfg_o,
    input tau_evt_t                evt_o
);

  `include "gpf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned HandOverAge = Slots + 3;  // seed PE 0 hands over, PE j 3j later
  localparam int unsigned RecordAge = ReplayDelay + Slots - 1;  // pass 2's last slot
  localparam int unsigned LastHandOver = HandOverAge + 3 * (NumPes - 1);
  localparam int unsigned Life = (RecordAge > LastHandOver) ? RecordAge : LastHandOver;
  localparam int unsigned AgeW = $clog2(Life + 2);
  localparam int unsigned PosW = $clog2(Slots + 1);
  localparam int unsigned SeedW = $clog2(NumPes + 1);
  localparam int FullTurn = 1440;
  localparam int DiffClamp = 256;

  typedef logic [AgeW-1:0] age_t;

  `GPF_CHECK_RESET(check_rst_n)

  // TAP POSITION
  logic tap_first;
  logic [PosW-1:0] pos_q;
  logic [PosW-1:0] tap_pos;

  assign tap_first = tap_i.active && tap_i.first;
  assign tap_pos   = tap_first ? '0 : pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pos_q <= '0;
    else if (tap_i.active) pos_q <= tap_pos + 1'b1;
  end

  // SETTINGS
  tau_cfg_t active_q;
  tau_cfg_t event_cfg;
  logic take_shadow;

  assign take_shadow = tap_first && tap_evt_i.commit;
  assign event_cfg   = take_shadow ? tau_cfg_i : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= tau_cfg_default();
    else if (commit_now_i || take_shadow) active_q <= tau_cfg_i;
  end

  // SEED SHADOW
  // The valid slots are taken in slot order from the tap: a seed candidate
  // in the signal cone of an earlier seed is blocked, otherwise it is the
  // next seed while a PE is free, and lost after that.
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

  logic wb_q;
  logic [NumBanks-1:0] live_q;
  age_t [NumBanks-1:0] age_q;
  tau_cfg_t [NumBanks-1:0] cfg_q;
  tap_evt_t [NumBanks-1:0] evt_q;
  tau_slot_t [NumBanks-1:0][Slots-1:0] slot_q;
  tau_seed_t [NumBanks-1:0][NumPes-1:0] shadow_q;
  tau_seed_t [NumBanks-1:0][NumPes-1:0] handed_q;  // seeds as seed_o gave them
  logic [NumBanks-1:0][SeedW-1:0] seeds_q;
  logic [NumBanks-1:0][CountW-1:0] lost_q;
  logic tap_bank;

  cand_word_t tap_word;
  tau_slot_t tap_slot;
  tau_cfg_t slot_cfg;
  logic [SeedW-1:0] slot_seeds;  // seeds made before this slot
  logic slot_candidate;
  logic slot_blocked;
  logic slot_seed;
  logic slot_lost;

  assign tap_bank   = tap_first ? wb_q : !wb_q;
  assign tap_word   = cand_word_t'(tap_i.word);
  assign slot_cfg   = tap_first ? event_cfg : cfg_q[tap_bank];
  assign slot_seeds = tap_first ? '0 : seeds_q[tap_bank];

  always_comb begin
    tap_slot = '0;
    tap_slot.active = 1'b1;
    tap_slot.first = tap_first;
    tap_slot.last = tap_i.last;
    tap_slot.valid = tap_i.valid;
    tap_slot.id = tap_word.id;
    tap_slot.phi = tap_word.phi;
    tap_slot.eta = tap_word.eta;
    tap_slot.pt = tap_word.pt;

    slot_candidate = tap_i.active && tap_i.valid
        && (tap_word.id == PidHadronNeg || tap_word.id == PidHadronPos)
        && tap_word.pt >= slot_cfg.seed_threshold;
    slot_blocked = 1'b0;
    for (int i = 0; i < NumPes; i++) begin
      if (SeedW'(i) < slot_seeds && dr2(
              tap_word.eta, tap_word.phi, shadow_q[tap_bank][i].eta, shadow_q[tap_bank][i].phi
          ) <= int'(slot_cfg.signal_dr2)) begin
        slot_blocked = slot_candidate;
      end
    end
    slot_seed = slot_candidate && !slot_blocked && slot_seeds < SeedW'(NumPes);
    slot_lost = slot_candidate && !slot_blocked && slot_seeds >= SeedW'(NumPes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q    <= 1'b0;
      live_q  <= '0;
      age_q   <= '0;
      seeds_q <= '0;
      lost_q  <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[b]) age_q[b] <= age_q[b] + 1'b1;
        if (live_q[b] && age_q[b] == AgeW'(Life)) live_q[b] <= 1'b0;
      end
      if (tap_i.active) begin
        slot_q[tap_bank][tap_pos] <= tap_slot;
        if (slot_seed)
          shadow_q[tap_bank][slot_seeds] <= '{valid: 1'b1, phi: tap_word.phi, eta: tap_word.eta};
        seeds_q[tap_bank] <= slot_seeds + SeedW'(slot_seed);
        lost_q[tap_bank]  <= (tap_first ? '0 : lost_q[tap_bank]) + CountW'(slot_lost);
      end
      if (tap_first) begin
        wb_q         <= !wb_q;
        live_q[wb_q] <= 1'b1;
        age_q[wb_q]  <= AgeW'(1);
        cfg_q[wb_q]  <= event_cfg;
        evt_q[wb_q]  <= tap_evt_i;
      end
      for (int b = 0; b < NumBanks; b++) begin
        for (int j = 0; j < NumPes; j++) begin
          if (seed_write_o[j] && live_q[b] && int'(age_q[b]) == int'(HandOverAge) + 3 * j) begin
            handed_q[b][j] <= seed_o[j];
          end
        end
      end
    end
  end

  // SCHEDULE
  // Slot s of an event is on the tap at age s, its seed PE j hands over at
  // HandOverAge + 3j, and pass 2 gives slot s at ReplayDelay + s with the
  // settings at slot 0 and the record at the last slot.
  logic [NumBanks-1:0][NumPes-1:0] hand_over_due;
  logic [NumBanks-1:0] replay_due;
  logic [NumBanks-1:0] record_due;
  tau_slot_t replay_slot;
  tau_cfg_t replay_cfg;
  tap_evt_t record_tap;
  logic [SeedW-1:0] record_seeds;
  logic [CountW-1:0] record_lost;

  always_comb begin
    replay_slot  = '0;
    replay_cfg   = '0;
    record_tap   = '0;
    record_seeds = '0;
    record_lost  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int j = 0; j < NumPes; j++) begin
        hand_over_due[b][j] = live_q[b] && int'(age_q[b]) == int'(HandOverAge) + 3 * j;
      end
      replay_due[b] = live_q[b] && int'(age_q[b]) >= int'(ReplayDelay)
          && int'(age_q[b]) < int'(ReplayDelay + Slots);
      record_due[b] = live_q[b] && int'(age_q[b]) == int'(RecordAge);
      if (replay_due[b]) begin
        replay_slot = slot_q[b][int'(age_q[b])-int'(ReplayDelay)];
        replay_cfg  = cfg_q[b];
      end
      if (record_due[b]) begin
        record_tap   = evt_q[b];
        record_seeds = seeds_q[b];
        record_lost  = lost_q[b];
      end
    end
  end

  // Seed of each PE at its hand-over, and the signal cones of the seeds
  // handed over before it
  logic [NumPes-1:0] hand_over;
  logic [NumPes-1:0] seed_valid;
  logic [NumPes-1:0] seed_expected;
  logic [NumPes-1:0] seed_position;
  logic [NumPes-1:0] seed_apart;

  always_comb begin
    for (int j = 0; j < NumPes; j++) begin
      logic b;
      hand_over[j] = hand_over_due[0][j] || hand_over_due[1][j];
      b = hand_over_due[1][j];
      seed_valid[j] = seed_o[j].valid;
      seed_expected[j] = SeedW'(j) < seeds_q[b];
      seed_position[j] = seed_o[j].eta == shadow_q[b][j].eta && seed_o[j].phi == shadow_q[b][j].phi;
      seed_apart[j] = 1'b1;
      for (int i = 0; i < j; i++) begin
        if (handed_q[b][i].valid && dr2(
                seed_o[j].eta, seed_o[j].phi, handed_q[b][i].eta, handed_q[b][i].phi
            ) <= int'(cfg_q[b].signal_dr2)) begin
          seed_apart[j] = 1'b0;
        end
      end
    end
  end

  // SEED RULES
  `GPF_ASSERT(HandOverOnSchedule, seed_write_o == hand_over, clk_i, check_rst_n)
  `GPF_ASSERT(ShadowSeedValid, (seed_write_o & (seed_valid ^ seed_expected)) == '0, clk_i,
              check_rst_n)
  `GPF_ASSERT(ShadowSeedPosition, (seed_write_o & seed_expected & ~seed_position) == '0, clk_i,
              check_rst_n)
  `GPF_ASSERT(SeedOutsideEarlierCones, (seed_write_o & seed_valid & ~seed_apart) == '0, clk_i,
              check_rst_n)

  // REPLAY AND RECORD RULES
  `GPF_ASSERT(ReplayOnSchedule, slot_o.active == |replay_due, clk_i, check_rst_n)
  `GPF_ASSERT(ReplaySlot, !slot_o.active || slot_o == replay_slot, clk_i, check_rst_n)
  `GPF_ASSERT(ConfigWithFirst, !(slot_o.active && slot_o.first) || cfg_o == replay_cfg, clk_i,
              check_rst_n)
  `GPF_ASSERT(RecordTap, !(|record_due) || evt_o.tap == record_tap, clk_i, check_rst_n)
  `GPF_ASSERT(ShadowSeedCount, !(|record_due) || evt_o.seeds == TauNumW'(record_seeds), clk_i,
              check_rst_n)
  `GPF_ASSERT(ShadowLostSeeds, !(|record_due) || evt_o.lost_seeds == record_lost, clk_i,
              check_rst_n)

  // COVER POINTS
  // Written out one by one, because Verilator merges the points of a loop.
  logic record_now;

  assign record_now = |record_due;

  `GPF_COVER(TauSeeds0, record_now && 32'(record_seeds) == 0, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds1, record_now && 32'(record_seeds) == 1, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds2, record_now && 32'(record_seeds) == 2, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds3, record_now && 32'(record_seeds) == 3, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds4, record_now && 32'(record_seeds) == 4, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds5, record_now && 32'(record_seeds) == 5, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds6, record_now && 32'(record_seeds) == 6, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds7, record_now && 32'(record_seeds) == 7, clk_i, check_rst_n)
  `GPF_COVER(TauSeeds8, record_now && 32'(record_seeds) == 8, clk_i, check_rst_n)
  `GPF_COVER(TauLostSeed, record_now && record_lost != '0, clk_i, check_rst_n)
  `GPF_COVER(TauBlockedSeed, slot_blocked, clk_i, check_rst_n)

endmodule

module gpf_tau_chain_checks
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = NumTaus,
    parameter int unsigned Slots  = NumSlots
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic      [   NumPes-1:0] seed_write_i,
    input tau_seed_t [   NumPes-1:0] seed_i,
    input tau_slot_t                 slot_i,
    input tau_cfg_t                  cfg_i,
    input tau_evt_t                  evt_i,
    input tau_t                      tau_o,
    input logic      [TauIndexW-1:0] tau_index_o,
    input logic                      tau_close_o,
    input tau_cfg_t                  cfg_o,
    input tau_evt_t                  evt_o,
    input logic                      evt_valid_o
);

  `include "gpf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned CloseAge = Slots + 3;  // tau PE 0 on tau_o, in cycles after slot 0
  localparam int unsigned Life = Slots + 3 * NumPes + 1;  // event record on evt_o
  localparam int unsigned AgeW = $clog2(Life + 2);
  localparam int unsigned PosW = $clog2(Slots + 1);
  localparam int unsigned TallyW = CountW + 1;
  localparam int FullTurn = 1440;
  localparam int DiffClamp = 256;
  localparam int PtMax = 65535;
  localparam int IsoMax = 8191;

  typedef logic [AgeW-1:0] age_t;

  `GPF_CHECK_RESET(check_rst_n)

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

  function automatic logic signal_id(pid_e id);
    return id inside {PidHadronNeg, PidHadronPos, PidPhoton, PidElectronNeg, PidElectronPos};
  endfunction

  // PASS 2 POSITION
  logic slot_first;
  logic [PosW-1:0] pos_q;
  logic [PosW-1:0] slot_pos;

  assign slot_first = slot_i.active && slot_i.first;
  assign slot_pos   = slot_first ? '0 : pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pos_q <= '0;
    else if (slot_i.active) pos_q <= slot_pos + 1'b1;
  end

  // EVENTS IN FLIGHT
  // Two events at most, by parity. Every event keeps its slots, settings,
  // record and the seed of every tau PE, which is the holding register's
  // content when the first slot is in the PE's first stage.
  tau_seed_t [NumPes-1:0] holding_q;
  logic wb_q;
  logic [NumBanks-1:0] live_q;
  age_t [NumBanks-1:0] age_q;
  tau_cfg_t [NumBanks-1:0] cfg_q;
  tau_evt_t [NumBanks-1:0] evt_q;
  tau_slot_t [NumBanks-1:0][Slots-1:0] slot_q;
  tau_seed_t [NumBanks-1:0][NumPes-1:0] seed_q;
  logic [NumBanks-1:0][TallyW-1:0] members_q;
  logic slot_bank;
  logic [NumBanks-1:0] close_due;
  logic [NumBanks-1:0][TauIndexW-1:0] close_index;
  logic [NumBanks-1:0] record_due;

  assign slot_bank = slot_first ? wb_q : !wb_q;

  // Tau PE j on tau_o at age CloseAge + 3j, event record at Life

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      int offset;
      offset = int'(age_q[b]) - int'(CloseAge);
      close_due[b] = live_q[b] && offset >= 0 && offset % 3 == 0 && offset / 3 < int'(NumPes);
      close_index[b] = close_due[b] ? TauIndexW'(offset / 3) : '0;
      record_due[b] = live_q[b] && age_q[b] == AgeW'(Life);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q <= '0;
      wb_q      <= 1'b0;
      live_q    <= '0;
      age_q     <= '0;
    end else begin
      for (int j = 0; j < NumPes; j++) begin
        if (seed_write_i[j]) holding_q[j] <= seed_i[j];
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[b]) age_q[b] <= age_q[b] + 1'b1;
        if (live_q[b] && age_q[b] == AgeW'(Life)) live_q[b] <= 1'b0;
        for (int j = 0; j < NumPes; j++) begin
          if (live_q[b] && int'(age_q[b]) == 1 + 3 * j) seed_q[b][j] <= holding_q[j];
        end
        if (tau_close_o && close_due[b]) begin
          members_q[b] <= members_q[b] + TallyW'(tau_o.prongs) + TallyW'(tau_o.strips);
        end
      end
      if (slot_i.active) begin
        slot_q[slot_bank][slot_pos] <= slot_i;
        if (slot_i.last) evt_q[slot_bank] <= evt_i;
      end
      if (slot_first) begin
        wb_q            <= !wb_q;
        live_q[wb_q]    <= 1'b1;
        age_q[wb_q]     <= AgeW'(1);
        cfg_q[wb_q]     <= cfg_i;
        members_q[wb_q] <= '0;
      end
    end
  end

  // TAU SHADOW
  // Every valid slot with a signal id joins the first seed whose signal cone
  // holds it. The closing PE's tau sums its own members, and its isolation
  // every other valid slot in its isolation cone.
  logic close_now;
  logic close_bank;
  int close_pe;
  tau_cfg_t close_cfg;
  tau_seed_t close_seed;
  int expect_pt;
  int expect_iso;
  int expect_prongs;
  int expect_strips;
  int expect_charge;
  int expect_joined;  // slots of the event that join any signal
  logic member_on_limit;
  logic iso_on_limit;
  logic iso_of_other;

  assign close_now  = |close_due;
  assign close_bank = !close_due[0];
  assign close_pe   = int'(close_index[close_bank]);
  assign close_cfg  = cfg_q[close_bank];
  assign close_seed = seed_q[close_bank][close_pe];

  always_comb begin
    expect_pt       = 0;
    expect_iso      = 0;
    expect_prongs   = 0;
    expect_strips   = 0;
    expect_charge   = 0;
    expect_joined   = 0;
    member_on_limit = 1'b0;
    iso_on_limit    = 1'b0;
    iso_of_other    = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      tau_slot_t slot;
      int joined;
      int distance;
      slot   = slot_q[close_bank][s];
      joined = -1;
      if (slot.valid && signal_id(slot.id)) begin
        for (int i = 0; i < NumPes; i++) begin
          tau_seed_t seed;
          seed = seed_q[close_bank][i];
          if (joined < 0 && seed.valid && dr2(
                  slot.eta, slot.phi, seed.eta, seed.phi
              ) <= int'(close_cfg.signal_dr2)) begin
            joined = i;
          end
        end
      end
      if (joined >= 0) expect_joined++;
      distance = dr2(slot.eta, slot.phi, close_seed.eta, close_seed.phi);
      if (slot.valid && close_seed.valid) begin
        if (joined == close_pe) begin
          expect_pt += int'(slot.pt);
          if (slot.id inside {PidHadronNeg, PidHadronPos}) expect_prongs++;
          else expect_strips++;
          if (slot.id == PidHadronPos) expect_charge++;
          if (slot.id == PidHadronNeg) expect_charge--;
          if (distance == int'(close_cfg.signal_dr2)) member_on_limit = 1'b1;
        end else if (distance <= int'(close_cfg.iso_dr2)) begin
          expect_iso += int'(slot.pt);
          if (distance == int'(close_cfg.iso_dr2)) iso_on_limit = 1'b1;
          if (joined >= 0) iso_of_other = 1'b1;
        end
      end
    end
    if (expect_pt > PtMax) expect_pt = PtMax;
    if (expect_iso > IsoMax) expect_iso = IsoMax;
  end

  logic close_valid;
  logic record_now;
  logic record_bank;

  assign close_valid = close_now && close_seed.valid;
  assign record_now  = |record_due;
  assign record_bank = !record_due[0];

  // OUTPUT RULES
  `GPF_ASSERT(CloseOnSchedule, tau_close_o == close_now, clk_i, check_rst_n)
  `GPF_ASSERT(CloseIndex, !tau_close_o || tau_index_o == TauIndexW'(close_pe), clk_i, check_rst_n)
  `GPF_ASSERT(CloseSettings, !tau_close_o || cfg_o == close_cfg, clk_i, check_rst_n)
  `GPF_ASSERT(TauOnlyOnClose, tau_close_o || tau_o == '0, clk_i, check_rst_n)
  `GPF_ASSERT(SeedJoinsOwnTau, !(tau_close_o && tau_o.valid) || tau_o.prongs != '0, clk_i,
              check_rst_n)
  `GPF_ASSERT(RecordOnSchedule, evt_valid_o == record_now, clk_i, check_rst_n)
  `GPF_ASSERT(RecordBody, !evt_valid_o || evt_o == evt_q[record_bank], clk_i, check_rst_n)

  // Every signal slot joins one tau at most, so the members of all taus add
  // up to the slots that join a signal
  `GPF_ASSERT(SignalMembersOnce, !evt_valid_o || int'(members_q[record_bank]) == shadow_joined(
              record_bank), clk_i, check_rst_n)

  function automatic int shadow_joined(logic bank);
    int count;
    count = 0;
    for (int s = 0; s < Slots; s++) begin
      tau_slot_t slot;
      slot = slot_q[bank][s];
      if (slot.valid && signal_id(slot.id)) begin
        logic joins;
        joins = 1'b0;
        for (int i = 0; i < NumPes; i++) begin
          if (seed_q[bank][i].valid && dr2(
                  slot.eta, slot.phi, seed_q[bank][i].eta, seed_q[bank][i].phi
              ) <= int'(cfg_q[bank].signal_dr2)) begin
            joins = 1'b1;
          end
        end
        count += int'(joins);
      end
    end
    return count;
  endfunction

  // SHADOW RULES
  `GPF_ASSERT(ShadowTauValid, !close_now || tau_o.valid == close_seed.valid, clk_i, check_rst_n)
  `GPF_ASSERT(ShadowTauSeed,
              !close_valid || (tau_o.eta == close_seed.eta && tau_o.phi == close_seed.phi), clk_i,
              check_rst_n)
  `GPF_ASSERT(ShadowTauPt, !close_valid || int'(tau_o.pt) == expect_pt, clk_i, check_rst_n)
  `GPF_ASSERT(ShadowTauProngs, !close_valid || int'(tau_o.prongs) == expect_prongs, clk_i,
              check_rst_n)
  `GPF_ASSERT(ShadowTauStrips, !close_valid || int'(tau_o.strips) == expect_strips, clk_i,
              check_rst_n)
  `GPF_ASSERT(ShadowTauCharge, !close_valid || int'(tau_o.charge) == expect_charge, clk_i,
              check_rst_n)
  `GPF_ASSERT(ShadowTauIso, !close_valid || int'(tau_o.iso) == expect_iso, clk_i, check_rst_n)
  // COVER POINTS
  logic [1:0] close_mode;

  always_comb begin
    if (expect_prongs == 1 && expect_strips == 0) close_mode = TauModeOneProng;
    else if (expect_prongs == 1) close_mode = TauModeOneProngStrip;
    else if (expect_prongs == 3) close_mode = TauModeThreeProng;
    else close_mode = TauModeOther;
  end

  `GPF_COVER(TauTakeOnSignalLimit, close_valid && member_on_limit, clk_i, check_rst_n)
  `GPF_COVER(TauIsoOnLimit, close_valid && iso_on_limit, clk_i, check_rst_n)
  `GPF_COVER(TauIsoOfOtherTau, close_valid && iso_of_other, clk_i, check_rst_n)
  `GPF_COVER(TauModeOneProngOut, close_valid && close_mode == TauModeOneProng, clk_i, check_rst_n)
  `GPF_COVER(TauModeOneProngStripOut, close_valid && close_mode == TauModeOneProngStrip, clk_i,
             check_rst_n)
  `GPF_COVER(TauModeThreeProngOut, close_valid && close_mode == TauModeThreeProng, clk_i,
             check_rst_n)
  `GPF_COVER(TauModeOtherOut, close_valid && close_mode == TauModeOther, clk_i, check_rst_n)

endmodule

module gpf_tau_framer_checks
  import gpf_pkg::*;
#(
    parameter int unsigned FrameWords = TauFrameWords,
    parameter logic [7:0] HeaderTag = TauHeaderTag,
    parameter logic [7:0] TrailerTag = TauTrailerTag,
    parameter int unsigned NumPes = NumTaus,
    parameter int unsigned DecisionDelay = TauDecisionCycle - TauEventCycle
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input tau_t                     tau_i,
    input logic     [TauIndexW-1:0] tau_index_i,
    input logic                     tau_close_i,
    input tau_cfg_t                 cfg_i,
    input tau_evt_t                 evt_i,
    input logic                     evt_valid_i,
    input logic     [    WordW-1:0] tau_tdata_o,
    input logic                     tau_tvalid_o,
    input logic                     tau_tready_i,
    input logic                     tau_tlast_o,
    input tau_cnt_t                 cnt_o
);

  `include "gpf_assert.svh"

  localparam int unsigned QueueDepth = 4;  // written frames not yet through the lane
  localparam int unsigned WordsW = $clog2(2 * FrameWords + 1);
  localparam int unsigned PosW = $clog2(FrameWords);

  `GPF_CHECK_RESET(check_rst_n)

  function automatic tau_word_t tau_word(tau_t value, logic [TauRelIsoW-1:0] rel_iso);
    tau_word_t word;
    word = '0;
    if (value.valid) begin
      word.iso = value.iso;
      word.isolated = int'(value.iso) * 256 <= int'(value.pt) * int'(rel_iso);
      if (value.prongs == 1 && value.strips == 0) word.mode = TauModeOneProng;
      else if (value.prongs == 1) word.mode = TauModeOneProngStrip;
      else if (value.prongs == 3) word.mode = TauModeThreeProng;
      else word.mode = TauModeOther;
      word.strips = (value.strips > 7) ? 3'd7 : TauFieldW'(value.strips);
      if (value.charge > 3) word.charge = 3'sd3;
      else if (value.charge < -4) word.charge = -3'sd4;
      else word.charge = TauFieldW'(value.charge);
      word.prongs = (value.prongs > 7) ? 3'd7 : TauFieldW'(value.prongs);
      word.phi = value.phi;
      word.eta = value.eta;
      word.pt = value.pt;
    end
    return word;
  endfunction

  // TAU WORDS BY EVENT PARITY
  // Every event closes PE 0 first, which opens the other bank.
  logic close_bank_q;
  logic close_bank;
  logic frame_bank_q;
  tau_word_t [1:0][NumPes-1:0] words_q;
  logic [1:0][TauNumW-1:0] isolated_q;
  tau_word_t close_word;
  tau_evt_t evt_q;

  assign close_bank = (tau_index_i == '0) ? !close_bank_q : close_bank_q;
  assign close_word = tau_word(tau_i, cfg_i.rel_iso);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_bank_q <= 1'b0;
      frame_bank_q <= 1'b0;
      isolated_q   <= '0;
    end else begin
      if (tau_close_i) begin
        close_bank_q <= close_bank;
        words_q[close_bank][tau_index_i] <= close_word;
        isolated_q[close_bank] <= ((tau_index_i == '0) ? '0 : isolated_q[close_bank])
            + TauNumW'(close_word.isolated);
      end
      if (evt_valid_i) begin
        evt_q        <= evt_i;
        frame_bank_q <= close_bank_q;
      end
    end
  end

  // DECISION
  // The frame is written when the words of earlier frames not yet on the
  // lane are at most one frame.
  logic [DecisionDelay:0] strobe_q;
  logic decide;
  logic [WordsW-1:0] backlog_q;
  logic write;
  logic write_q;
  logic dropped_q;
  logic accept;
  tau_header_t header;

  assign decide = strobe_q[DecisionDelay-1];
  assign write  = backlog_q <= WordsW'(FrameWords);
  assign accept = tau_tvalid_o && tau_tready_i;

  always_comb begin
    header             = '0;
    header.tag         = HeaderTag;
    header.halo_plus   = evt_q.tap.halo[SidePlus];
    header.halo_minus  = evt_q.tap.halo[SideMinus];
    header.dropped     = dropped_q;
    header.vtx_missing = evt_q.tap.vtx_missing;
    header.flags       = evt_q.tap.flags;
    header.pup_emitted = evt_q.tap.emitted;
    header.lost_seed   = evt_q.lost_seeds != '0;
    header.isolated    = isolated_q[frame_bank_q];
    header.taus        = evt_q.seeds;
    header.bx          = evt_q.tap.bx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q  <= '0;
      backlog_q <= '0;
      write_q   <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      strobe_q  <= {strobe_q[DecisionDelay-1:0], evt_valid_i};
      backlog_q <= backlog_q + ((decide && write) ? WordsW'(FrameWords) : '0) - WordsW'(accept);
      if (decide) begin
        write_q   <= write;
        dropped_q <= !write;
      end
    end
  end

  // FRAMES ON THE LANE
  logic [WordW-1:0] frame_q[QueueDepth][FrameWords];
  logic [$clog2(QueueDepth)-1:0] head_q;
  logic [$clog2(QueueDepth)-1:0] tail_q;
  logic [PosW-1:0] lane_pos_q;
  logic [WordW-1:0] lane_expected;

  assign lane_expected = frame_q[head_q][lane_pos_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      lane_pos_q <= '0;
    end else begin
      if (decide && write) begin
        frame_q[tail_q][0] <= WordW'(header);
        for (int j = 0; j < NumPes; j++) frame_q[tail_q][j+1] <= WordW'(words_q[frame_bank_q][j]);
        frame_q[tail_q][FrameWords-1] <= WordW'({TrailerTag, 16'h0000, 8'(evt_q.lost_seeds)});
        tail_q <= tail_q + 1'b1;
      end
      if (accept) begin
        lane_pos_q <= (lane_pos_q == PosW'(FrameWords - 1)) ? '0 : lane_pos_q + 1'b1;
        if (lane_pos_q == PosW'(FrameWords - 1)) head_q <= head_q + 1'b1;
      end
    end
  end

  logic lane_header;
  logic lane_trailer;

  assign lane_header  = accept && lane_pos_q == '0;
  assign lane_trailer = accept && lane_pos_q == PosW'(FrameWords - 1);

  `GPF_ASSERT(DecisionOnSchedule,
              (cnt_o.frame_written || cnt_o.frame_dropped) == strobe_q[DecisionDelay], clk_i,
              check_rst_n)
  `GPF_ASSERT(WriteByBacklog, !strobe_q[DecisionDelay] || cnt_o.frame_written == write_q, clk_i,
              check_rst_n)
  `GPF_ASSERT(
      DecisionCounts,
      !strobe_q[DecisionDelay] || (cnt_o.taus == evt_q.seeds && cnt_o.isolated == isolated_q[frame_bank_q] && cnt_o.lost_seeds == evt_q.lost_seeds),
      clk_i, check_rst_n)
  `GPF_ASSERT(LaneHeader, !lane_header || (head_q != tail_q && tau_tdata_o == lane_expected),
              clk_i, check_rst_n)
  `GPF_ASSERT(LaneTauWord,
              !(accept && !lane_header && !lane_trailer) || tau_tdata_o == lane_expected, clk_i,
              check_rst_n)
  `GPF_ASSERT(LaneTrailer, !lane_trailer || tau_tdata_o[31:0] == lane_expected[31:0], clk_i,
              check_rst_n)

endmodule

bind gpf_tau_seeds gpf_tau_seeds_checks #(
    .NumPes(NumPes),
    .Slots(Slots),
    .ReplayDelay(ReplayDelay)
) u_checks (.*);

bind gpf_tau_chain gpf_tau_chain_checks #(
    .NumPes(NumPes),
    .Slots (Slots)
) u_checks (.*);

bind gpf_tau_framer gpf_tau_framer_checks #(
    .FrameWords(FrameWords),
    .HeaderTag(HeaderTag),
    .TrailerTag(TrailerTag),
    .NumPes(NumPes),
    .DecisionDelay(DecisionDelay)
) u_checks (.*);
