// Formal harness of the seed and tau chains with a table of every slot and its outcome per event.
module gpf_tau_formal
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = 3,
    parameter int unsigned Slots = 6,
    parameter int unsigned ReplayDelay = 12
) (
    input logic                  clk_i,
    input logic                  start_i,
    input logic     [CountW-1:0] emitted_i,
    input logic     [ WordW-1:0] word_i,
    input tap_evt_t              tap_evt_i,    // emitted replaced by emitted_i
    input tau_cfg_t              tau_cfg_i,
    input logic                  commit_now_i
);

  // Three events can be in flight, as in the instance, and an event's table
  // lives longer than three spacings, so the table has four banks.
  localparam int unsigned NumBanks = 4;
  localparam int unsigned MinPeriod = (Slots + 2 > 3 * NumPes) ? Slots + 2 : 3 * NumPes;
  localparam int unsigned HandOver = Slots + 3;  // seed PE 0 on seed_write_o
  localparam int unsigned CloseAge = ReplayDelay + Slots + 3;  // tau PE 0 on tau_close_o
  localparam int unsigned Life = ReplayDelay + Slots + 3 * NumPes + 1;  // record on evt_o
  localparam int unsigned AgeW = $clog2(Life + 2);
  localparam int unsigned PosW = $clog2(Slots + 1);
  localparam logic [TauPtW-1:0] PtMax = '1;
  localparam logic [TauIsoW-1:0] IsoMax = '1;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [PosW-1:0] pos_t;
  typedef logic [1:0] bank_t;

  // RESET, TAP AND SETTINGS
  logic       rst_ni;
  frame_tap_t tap;
  tap_evt_t   tap_evt;
  logic       in_first;
  logic       in_stream;
  pos_t       pos;
  tau_cfg_t   event_cfg;

  gpf_tap_formal #(
      .Slots    (Slots),
      .MinPeriod(MinPeriod),
      .cfg_t    (tau_cfg_t),
      .CfgReset (tau_cfg_default())
  ) u_tap (
      .clk_i       (clk_i),
      .start_i     (start_i),
      .emitted_i   (emitted_i),
      .word_i      (word_i),
      .tap_evt_i   (tap_evt_i),
      .cfg_i       (tau_cfg_i),
      .commit_now_i(commit_now_i),
      .rst_no      (rst_ni),
      .tap_o       (tap),
      .tap_evt_o   (tap_evt),
      .first_o     (in_first),
      .stream_o    (in_stream),
      .pos_o       (pos),
      .event_cfg_o (event_cfg)
  );

  // DESIGN
  logic      [   NumPes-1:0] seed_write;
  tau_seed_t [   NumPes-1:0] seed;
  tau_slot_t                 slot;
  tau_cfg_t                  slot_cfg;
  tau_evt_t                  slot_evt;
  tau_t                      tau;
  logic      [TauIndexW-1:0] tau_index;
  logic                      tau_close;
  tau_cfg_t                  tau_cfg;
  tau_evt_t                  evt;
  logic                      evt_valid;

  gpf_tau_seeds #(
      .NumPes     (NumPes),
      .Slots      (Slots),
      .ReplayDelay(ReplayDelay)
  ) u_seeds (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tap_i       (tap),
      .tap_evt_i   (tap_evt),
      .tau_cfg_i   (tau_cfg_i),
      .commit_now_i(commit_now_i),
      .seed_write_o(seed_write),
      .seed_o      (seed),
      .slot_o      (slot),
      .cfg_o       (slot_cfg),
      .evt_o       (slot_evt)
  );

  gpf_tau_chain #(
      .NumPes(NumPes),
      .Slots (Slots)
  ) u_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seed_write_i(seed_write),
      .seed_i      (seed),
      .slot_i      (slot),
      .cfg_i       (slot_cfg),
      .evt_i       (slot_evt),
      .tau_o       (tau),
      .tau_index_o (tau_index),
      .tau_close_o (tau_close),
      .cfg_o       (tau_cfg),
      .evt_o       (evt),
      .evt_valid_o (evt_valid)
  );

  // Decisions and cone results of every PE
  logic [NumPes-1:0]               seeding;
  logic [NumPes-1:0]               block;
  logic [NumPes-1:0]               far1;
  logic [NumPes-1:0][ConeDr2W-1:0] dr2_1;
  logic                            exit_seed;
  logic [NumPes-1:0]               take;
  logic [NumPes-1:0]               isolate;
  logic [NumPes-1:0]               far2;
  logic [NumPes-1:0][ConeDr2W-1:0] dr2_2;

  logic [NumPes-1:0][    EtaW-1:0] cone1_eta;  // cone test inputs of both passes
  logic [NumPes-1:0][    PhiW-1:0] cone1_phi;
  logic [NumPes-1:0][    EtaW-1:0] cone1_seed_eta;
  logic [NumPes-1:0][    PhiW-1:0] cone1_seed_phi;
  logic [NumPes-1:0][    EtaW-1:0] cone2_eta;
  logic [NumPes-1:0][    PhiW-1:0] cone2_phi;
  logic [NumPes-1:0][    EtaW-1:0] cone2_seed_eta;
  logic [NumPes-1:0][    PhiW-1:0] cone2_seed_phi;

  for (genvar j = 0; j < NumPes; j++) begin : g_observe
    assign cone1_eta[j]      = u_seeds.g_pe[j].u_pe.u_cone.eta_i;
    assign cone1_phi[j]      = u_seeds.g_pe[j].u_pe.u_cone.phi_i;
    assign cone1_seed_eta[j] = u_seeds.g_pe[j].u_pe.u_cone.seed_eta_i;
    assign cone1_seed_phi[j] = u_seeds.g_pe[j].u_pe.u_cone.seed_phi_i;
    assign cone2_eta[j]      = u_chain.g_pe[j].u_pe.u_cone.eta_i;
    assign cone2_phi[j]      = u_chain.g_pe[j].u_pe.u_cone.phi_i;
    assign cone2_seed_eta[j] = u_chain.g_pe[j].u_pe.u_cone.seed_eta_i;
    assign cone2_seed_phi[j] = u_chain.g_pe[j].u_pe.u_cone.seed_phi_i;
    assign seeding[j]        = u_seeds.g_pe[j].u_pe.seeding;
    assign block[j]          = u_seeds.g_pe[j].u_pe.block;
    assign far1[j]           = u_seeds.g_pe[j].u_pe.far;
    assign dr2_1[j]          = u_seeds.g_pe[j].u_pe.dr2;
    assign take[j]           = u_chain.g_pe[j].u_pe.take;
    assign isolate[j]        = u_chain.g_pe[j].u_pe.isolate;
    assign far2[j]           = u_chain.g_pe[j].u_pe.far;
    assign dr2_2[j]          = u_chain.g_pe[j].u_pe.dr2;
  end

  assign exit_seed = u_seeds.chain_seed[NumPes];

  // EVENT TABLE
  // Banks by event number mod 4 hold each event's slots, settings and the
  // outcome of every slot in both passes as the design decides it.
  bank_t                                             wb_q;  // bank of the next event
  bank_t                                             open_bank_q;
  logic                                              started_q;
  logic       [NumBanks-1:0]                         live_q;
  age_t       [NumBanks-1:0]                         age_q;  // 0 in the first slot's cycle
  tau_cfg_t   [NumBanks-1:0]                         cfg_q;
  tap_evt_t   [NumBanks-1:0]                         evt_q;
  logic       [NumBanks-1:0][ Slots-1:0]             valid_q;
  pid_e       [NumBanks-1:0][ Slots-1:0]             id_q;
  logic       [NumBanks-1:0][ Slots-1:0][OutPtW-1:0] pt_q;
  logic       [NumBanks-1:0][ Slots-1:0][  EtaW-1:0] eta_q;
  logic       [NumBanks-1:0][ Slots-1:0][  PhiW-1:0] phi_q;
  logic       [NumBanks-1:0][NumPes-1:0]             seed_made_q;
  pos_t       [NumBanks-1:0][NumPes-1:0]             seed_slot_q;
  logic       [NumBanks-1:0][ Slots-1:0]             seed_of_q;
  logic       [NumBanks-1:0][ Slots-1:0][NumPes-1:0] blocked_q;  // by the seed of PE j
  logic       [NumBanks-1:0][ Slots-1:0]             lost_q;
  logic       [NumBanks-1:0][ Slots-1:0][NumPes-1:0] taken_q;
  logic       [NumBanks-1:0][ Slots-1:0][NumPes-1:0] signal_q;  // in the signal cone of seed j
  logic       [NumBanks-1:0][ Slots-1:0][NumPes-1:0] isolated_q;
  bank_t                                             tap_bank;
  cand_word_t                                        tap_word;

  assign tap_bank = in_first ? wb_q : open_bank_q;
  assign tap_word = cand_word_t'(tap.word);

  function automatic bank_t next_bank(bank_t bank);
    return bank + 1'b1;
  endfunction

  // Slot position of a bank at a stage, and whether a slot of the bank is there
  function automatic pos_t at(age_t age, int offset);
    return PosW'(int'(age) - offset);
  endfunction

  function automatic logic holds(logic live, age_t age, int offset);
    return live && int'(age) >= offset && int'(age) < offset + int'(Slots);
  endfunction

  function automatic logic hadron(pid_e id);
    return id == PidHadronNeg || id == PidHadronPos;
  endfunction

  function automatic logic signal_id(pid_e id);
    return hadron(id) || id == PidPhoton || id == PidElectronNeg || id == PidElectronPos;
  endfunction

  // Spec outcome in terms of the table
  logic [NumBanks-1:0][Slots-1:0] candidate;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < Slots; s++) begin
        candidate[b][s] = valid_q[b][s] && hadron(id_q[b][s]) &&
            pt_q[b][s] >= cfg_q[b].seed_threshold;
      end
    end
  end

  // A candidate is still open for seeding at PE j when no earlier PE blocked
  // it and it seeded none
  function automatic logic open_at(logic cand, logic [NumPes-1:0] blocked, logic seed_of, int j);
    logic open;
    open = cand && !seed_of;
    for (int i = 0; i < NumPes; i++) if (i < j && blocked[i]) open = 1'b0;
    return open;
  endfunction

  // STAGE VIEW
  // Pass 1: slot s of a bank is in the first stage of seed PE j at age
  // s + 1 + 3j, in its cone stage at s + 3 + 3j, and leaves the chain at
  // s + 1 + 3 NumPes. Pass 2: slot s is on slot_o at ReplayDelay + s and in
  // the cone stage of tau PE j at ReplayDelay + s + 3 + 3j.
  logic [NumBanks-1:0][NumPes-1:0] seed_stage_at;
  logic [NumBanks-1:0][NumPes-1:0] block_stage_at;
  logic [NumBanks-1:0]             exit_at;
  logic [NumBanks-1:0][NumPes-1:0] hand_over_at;
  logic [NumBanks-1:0]             replay_at;
  logic [NumBanks-1:0][NumPes-1:0] tau_stage_at;
  logic [NumBanks-1:0][NumPes-1:0] close_at;
  logic [NumBanks-1:0]             record_at;
  logic [NumBanks-1:0]             evt_at;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int j = 0; j < NumPes; j++) begin
        seed_stage_at[b][j] = holds(live_q[b], age_q[b], 1 + 3 * j);
        block_stage_at[b][j] = holds(live_q[b], age_q[b], 3 + 3 * j);
        hand_over_at[b][j] = live_q[b] && int'(age_q[b]) == int'(HandOver) + 3 * j;
        tau_stage_at[b][j] = holds(live_q[b], age_q[b], int'(ReplayDelay) + 3 + 3 * j);
        close_at[b][j] = live_q[b] && int'(age_q[b]) == int'(CloseAge) + 3 * j;
      end
      exit_at[b]   = holds(live_q[b], age_q[b], 1 + 3 * NumPes);
      replay_at[b] = holds(live_q[b], age_q[b], int'(ReplayDelay));
      record_at[b] = live_q[b] && int'(age_q[b]) == int'(ReplayDelay + Slots - 1);
      evt_at[b]    = live_q[b] && age_q[b] == AgeW'(Life);
    end
  end

  // Tau of each PE so far, summed in slot order from the slots it took and
  // isolated, with saturation on every step as the spec's saturated sums
  // of non-negative pt allow
  tau_t [NumBanks-1:0][ NumPes-1:0] run_q;
  tau_t [NumBanks-1:0][ NumPes-1:0] expect_tau;
  logic [NumBanks-1:0][TauNumW-1:0] seed_count;
  logic [NumBanks-1:0][ CountW-1:0] lost_count;

  function automatic tau_t add_slot(tau_t tau, logic take, logic isolate, pid_e id,
                                    logic [OutPtW-1:0] pt);
    logic [TauPtW:0] pt_sum;
    logic [OutPtW:0] iso_sum;
    pt_sum  = (TauPtW + 1)'(tau.pt) + (TauPtW + 1)'(pt);
    iso_sum = (OutPtW + 1)'(tau.iso) + (OutPtW + 1)'(pt);
    if (take) begin
      tau.pt = pt_sum > (TauPtW + 1)'(PtMax) ? PtMax : TauPtW'(pt_sum);
      if (hadron(id)) tau.prongs = tau.prongs + 1'b1;
      else tau.strips = tau.strips + 1'b1;
      if (id == PidHadronPos) tau.charge = tau.charge + 1'b1;
      if (id == PidHadronNeg) tau.charge = tau.charge - 1'b1;
    end
    if (isolate) tau.iso = iso_sum > (OutPtW + 1)'(IsoMax) ? IsoMax : TauIsoW'(iso_sum);
    return tau;
  endfunction

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      seed_count[b] = '0;
      lost_count[b] = '0;
      for (int s = 0; s < Slots; s++) lost_count[b] = lost_count[b] + CountW'(lost_q[b][s]);
      for (int j = 0; j < NumPes; j++) begin
        seed_count[b] = seed_count[b] + TauNumW'(seed_made_q[b][j]);
        expect_tau[b][j] = '0;
        if (seed_made_q[b][j]) begin
          expect_tau[b][j]       = run_q[b][j];
          expect_tau[b][j].valid = 1'b1;
          expect_tau[b][j].eta   = eta_q[b][seed_slot_q[b][j]];
          expect_tau[b][j].phi   = phi_q[b][seed_slot_q[b][j]];
        end
      end
    end
  end

  // TABLE UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_q      <= '0;
      started_q <= 1'b0;
      live_q    <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[b]) age_q[b] <= age_q[b] + 1'b1;
        if (live_q[b] && age_q[b] == AgeW'(Life)) live_q[b] <= 1'b0;

        for (int j = 0; j < NumPes; j++) begin
          if (seed_stage_at[b][j] && seeding[j]) begin
            seed_made_q[b][j] <= 1'b1;
            seed_slot_q[b][j] <= at(age_q[b], 1 + 3 * j);
            seed_of_q[b][at(age_q[b], 1+3*j)] <= 1'b1;
          end
          if (block_stage_at[b][j] && block[j]) blocked_q[b][at(age_q[b], 3+3*j)][j] <= 1'b1;
          if (tau_stage_at[b][j]) begin
            pos_t s;
            s = at(age_q[b], int'(ReplayDelay) + 3 + 3 * j);
            run_q[b][j] <= add_slot(run_q[b][j], take[j], isolate[j], id_q[b][s], pt_q[b][s]);
            if (take[j]) taken_q[b][s][j] <= 1'b1;
            if (isolate[j]) isolated_q[b][s][j] <= 1'b1;
            signal_q[b][s][j] <= seed_made_q[b][j] && !far2[j]
                && dr2_2[j] <= ConeDr2W'(cfg_q[b].signal_dr2);
          end
        end
        if (exit_at[b] && exit_seed) lost_q[b][at(age_q[b], 1+3*NumPes)] <= 1'b1;
      end

      if (in_stream) begin
        valid_q[tap_bank][pos] <= tap.valid;
        id_q[tap_bank][pos]    <= tap_word.id;
        pt_q[tap_bank][pos]    <= tap_word.pt;
        eta_q[tap_bank][pos]   <= tap_word.eta;
        phi_q[tap_bank][pos]   <= tap_word.phi;
      end

      if (in_first) begin
        wb_q              <= next_bank(wb_q);
        open_bank_q       <= wb_q;
        started_q         <= 1'b1;
        live_q[wb_q]      <= 1'b1;
        age_q[wb_q]       <= AgeW'(1);
        cfg_q[wb_q]       <= event_cfg;
        evt_q[wb_q]       <= tap_evt;
        seed_made_q[wb_q] <= '0;
        seed_of_q[wb_q]   <= '0;
        blocked_q[wb_q]   <= '0;
        lost_q[wb_q]      <= '0;
        taken_q[wb_q]     <= '0;
        signal_q[wb_q]    <= '0;
        isolated_q[wb_q]  <= '0;
        run_q[wb_q]       <= '0;
      end
    end
  end

  // PASS 1 PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int j = 0; j < NumPes; j++) begin
        logic seed_here;
        logic block_here;
        seed_here  = 1'b0;
        block_here = 1'b0;
        for (int b = 0; b < NumBanks; b++) begin
          // an open candidate seeds the first empty PE it meets
          if (seed_stage_at[b][j]) begin
            pos_t s;
            s = at(age_q[b], 1 + 3 * j);
            seed_here = 1'b1;
            assert (seeding[j] == (open_at(
                candidate[b][s], blocked_q[b][s], seed_of_q[b][s], j
            ) && !seed_made_q[b][j]));
          end

          // an open candidate after the PE's seed is blocked in its signal cone
          if (block_stage_at[b][j]) begin
            pos_t s;
            s = at(age_q[b], 3 + 3 * j);
            block_here = 1'b1;
            assert (block[j] == (open_at(
                candidate[b][s], blocked_q[b][s], seed_of_q[b][s], j
            ) && seed_made_q[b][j] && seed_slot_q[b][j] < s && !far1[j] &&
                dr2_1[j] <= ConeDr2W'(cfg_q[b].signal_dr2)));
          end
        end
        if (!seed_here) assert (!seeding[j]);
        if (!block_here) assert (!block[j]);
      end

      // a candidate that leaves the last PE open is a lost seed
      for (int b = 0; b < NumBanks; b++) begin
        if (exit_at[b]) begin
          pos_t s;
          s = at(age_q[b], 1 + 3 * NumPes);
          assert (exit_seed == open_at(candidate[b][s], blocked_q[b][s], seed_of_q[b][s], NumPes));
        end
      end
      if (!(|exit_at)) assert (!exit_seed);

      // seeds handed over, the replay and the record of pass 1
      for (int j = 0; j < NumPes; j++) begin
        logic due;
        due = 1'b0;
        for (int b = 0; b < NumBanks; b++) due = due || hand_over_at[b][j];
        assert (seed_write[j] == due);
        for (int b = 0; b < NumBanks; b++) begin
          if (hand_over_at[b][j]) begin
            assert (seed[j].valid == seed_made_q[b][j]);
            if (seed_made_q[b][j]) begin
              assert (seed[j].eta == eta_q[b][seed_slot_q[b][j]]);
              assert (seed[j].phi == phi_q[b][seed_slot_q[b][j]]);
            end
          end
        end
      end
      assert (slot.active == |replay_at);
      for (int b = 0; b < NumBanks; b++) begin
        if (replay_at[b]) begin
          pos_t s;
          s = at(age_q[b], int'(ReplayDelay));
          assert (slot.first == (s == '0));
          assert (slot.last == (s == PosW'(Slots - 1)));
          assert (slot.valid == valid_q[b][s]);
          assert (slot.id == id_q[b][s]);
          assert (slot.pt == pt_q[b][s]);
          assert (slot.eta == eta_q[b][s]);
          assert (slot.phi == phi_q[b][s]);
          if (s == '0) assert (slot_cfg == cfg_q[b]);
        end
        if (record_at[b]) begin
          assert (slot_evt.tap == evt_q[b]);
          assert (slot_evt.seeds == seed_count[b]);
          assert (slot_evt.lost_seeds == lost_count[b]);
        end
      end
    end
  end

  // PASS 2 PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int j = 0; j < NumPes; j++) begin
        logic here;
        here = 1'b0;
        for (int b = 0; b < NumBanks; b++) begin
          if (tau_stage_at[b][j]) begin
            pos_t s;
            logic taken_before;
            logic in_signal;
            logic in_iso;
            s = at(age_q[b], int'(ReplayDelay) + 3 + 3 * j);
            here = 1'b1;
            taken_before = 1'b0;
            for (int i = 0; i < NumPes; i++) if (i < j && taken_q[b][s][i]) taken_before = 1'b1;
            in_signal = !far2[j] && dr2_2[j] <= ConeDr2W'(cfg_q[b].signal_dr2);
            in_iso = !far2[j] && dr2_2[j] <= ConeDr2W'(cfg_q[b].iso_dr2);

            // a valid signal slot joins the first seed whose signal cone holds it
            assert (take[j] == (valid_q[b][s] && signal_id(
                id_q[b][s]
            ) && !taken_before && seed_made_q[b][j] && in_signal));

            // every other valid slot in the isolation cone counts in the isolation
            assert (isolate[j] == (valid_q[b][s] && seed_made_q[b][j] && !take[j] && in_iso));
          end
        end
        if (!here) assert (!take[j] && !isolate[j]);
      end

      // taus, their settings and the event record on the outputs
      assert (tau_close == (|close_at));
      assert (evt_valid == (|evt_at));
      for (int b = 0; b < NumBanks; b++) begin
        for (int j = 0; j < NumPes; j++) begin
          if (close_at[b][j]) begin
            assert (tau_index == TauIndexW'(j));
            assert (tau == expect_tau[b][j]);
            assert (tau_cfg == cfg_q[b]);
          end
        end
        if (evt_at[b]) begin
          assert (evt.tap == evt_q[b]);
          assert (evt.seeds == seed_count[b]);
          assert (evt.lost_seeds == lost_count[b]);
        end
      end
    end
  end

  // SPEC PROPERTIES
  // With both passes done: every valid slot joins one signal at most, that
  // of the first seed whose signal cone holds it, each seed joins its own
  // tau, and no seed lies in an earlier seed's signal cone. The cones of
  // pass 2 must also agree with the blocks of pass 1.
  always_comb begin
    if (rst_ni) begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int s = 0; s < Slots; s++) begin
          if (live_q[b]) begin
            assert ((taken_q[b][s] & (taken_q[b][s] - 1'b1)) == '0);
            if (!valid_q[b][s]) assert (taken_q[b][s] == '0 && isolated_q[b][s] == '0);
          end
        end
        if (evt_at[b]) begin
          for (int s = 0; s < Slots; s++) begin
            logic [NumPes-1:0] first;
            logic found;
            found = 1'b0;
            first = '0;
            for (int j = 0; j < NumPes; j++) begin
              if (signal_q[b][s][j] && !found) begin
                first[j] = 1'b1;
                found = 1'b1;
              end
            end
            if (valid_q[b][s] && signal_id(id_q[b][s]))
              assert (taken_q[b][s] == first);
              else assert (taken_q[b][s] == '0);
            for (int j = 0; j < NumPes; j++) begin
              if (blocked_q[b][s][j]) assert (signal_q[b][s][j]);
            end
          end
          for (int j = 0; j < NumPes; j++) begin
            if (seed_made_q[b][j]) begin
              assert (taken_q[b][seed_slot_q[b][j]][j]);
              for (int i = 0; i < NumPes; i++) begin
                if (i < j) assert (!signal_q[b][seed_slot_q[b][j]][i]);
              end
            end
          end
        end
      end
    end
  end

  // CONE CONSISTENCY
  // The square registers of the cone tests are cut in the proof, so far and
  // dr2 stand for a free function of the positions (the cone task proves it
  // is the spec's dR2). Both passes compare the same slot with the same seed,
  // so pass 2 must see what pass 1 saw whenever its positions are the same.
  // A slot at its seed's own position is at dR2 0. The positions of both
  // passes are checked against the table.
  logic [NumBanks-1:0][ Slots-1:0][NumPes-1:0]               pass1_seen_q;
  logic [NumBanks-1:0][ Slots-1:0][NumPes-1:0]               pass1_far_q;
  logic [NumBanks-1:0][ Slots-1:0][NumPes-1:0][ConeDr2W-1:0] pass1_dr2_q;
  logic [  NumPes-1:0]                                       seed_inputs;
  logic [  NumPes-1:0]                                       tau_inputs;
  logic [         1:0][NumPes-1:0]                           tau_inputs_q;
  logic [         1:0][NumPes-1:0]                           tau_on_seed_q;  // slot at the seed

  always_comb begin
    for (int j = 0; j < NumPes; j++) begin
      seed_inputs[j] = 1'b0;
      tau_inputs[j]  = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (seed_stage_at[b][j]) begin
          pos_t s;
          pos_t k;
          s = at(age_q[b], 1 + 3 * j);
          k = seed_slot_q[b][j];
          seed_inputs[j] = cone1_eta[j] == eta_q[b][s]
              && cone1_phi[j] == phi_q[b][s]
              && cone1_seed_eta[j] == eta_q[b][k]
              && cone1_seed_phi[j] == phi_q[b][k];
        end
        if (holds(live_q[b], age_q[b], int'(ReplayDelay) + 1 + 3 * j)) begin
          pos_t s;
          pos_t k;
          s = at(age_q[b], int'(ReplayDelay) + 1 + 3 * j);
          k = seed_slot_q[b][j];
          tau_inputs[j] = cone2_eta[j] == eta_q[b][s]
              && cone2_phi[j] == phi_q[b][s]
              && cone2_seed_eta[j] == eta_q[b][k]
              && cone2_seed_phi[j] == phi_q[b][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tau_inputs_q <= {tau_inputs_q[0], tau_inputs};
    for (int j = 0; j < NumPes; j++) begin
      tau_on_seed_q[0][j] <= cone2_eta[j] == cone2_seed_eta[j] && cone2_phi[j] == cone2_seed_phi[j];
    end
    tau_on_seed_q[1] <= tau_on_seed_q[0];
    if (!rst_ni) begin
      tau_inputs_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (in_first && wb_q == bank_t'(b)) pass1_seen_q[b] <= '0;
        for (int j = 0; j < NumPes; j++) begin
          if (block_stage_at[b][j]) begin
            pos_t s;
            s = at(age_q[b], 3 + 3 * j);
            if (seed_made_q[b][j] && seed_slot_q[b][j] < s) begin
              pass1_seen_q[b][s][j] <= 1'b1;
              pass1_far_q[b][s][j]  <= far1[j];
              pass1_dr2_q[b][s][j]  <= dr2_1[j];
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int j = 0; j < NumPes; j++) begin
        for (int b = 0; b < NumBanks; b++) begin
          // a PE compares each slot after its seed with its own seed
          if (seed_stage_at[b][j] && seed_made_q[b][j] && seed_slot_q[b][j] < at(
                  age_q[b], 1 + 3 * j
              )) begin
            assert (seed_inputs[j]);
          end
          if (holds(live_q[b], age_q[b], int'(ReplayDelay) + 1 + 3 * j) && seed_made_q[b][j]) begin
            assert (tau_inputs[j]);
          end

          if (tau_stage_at[b][j] && tau_on_seed_q[1][j]) assume (!far2[j] && dr2_2[j] == '0);
          if (tau_stage_at[b][j]) begin
            pos_t s;
            s = at(age_q[b], int'(ReplayDelay) + 3 + 3 * j);
            if (pass1_seen_q[b][s][j] && tau_inputs_q[1][j]) begin
              assume (far2[j] == pass1_far_q[b][s][j]);
              if (!far2[j]) assume (dr2_2[j] == pass1_dr2_q[b][s][j]);
            end
          end
        end
      end
    end
  end

  // REACHED CASES
  logic [NumPes-1:0] take_at_limit;
  logic [NumPes-1:0] isolate_at_limit;
  logic              back_to_back;
  logic              blocked_seed;
  logic              shared_slot;  // taken by one tau, in another's isolation
  logic              third_prong;  // a take that makes three prongs

  always_comb begin
    back_to_back = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (in_first && live_q[b] && age_q[b] == AgeW'(MinPeriod)) back_to_back = 1'b1;
    end
    for (int j = 0; j < NumPes; j++) begin
      take_at_limit[j] = 1'b0;
      isolate_at_limit[j] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (tau_stage_at[b][j]) begin
          take_at_limit[j] = take[j] && dr2_2[j] == ConeDr2W'(cfg_q[b].signal_dr2);
          isolate_at_limit[j] = isolate[j] && dr2_2[j] == ConeDr2W'(cfg_q[b].iso_dr2);
        end
      end
    end
    blocked_seed = |block;
    third_prong  = 1'b0;
    for (int j = 0; j < NumPes; j++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (tau_stage_at[b][j] && take[j] && hadron(
                id_q[b][at(age_q[b], int'(ReplayDelay)+3+3*j)]
            ) && run_q[b][j].prongs == 6'd2) begin
          third_prong = 1'b1;
        end
      end
    end
    shared_slot = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < Slots; s++) begin
        if (live_q[b] && taken_q[b][s] != '0 && (isolated_q[b][s] & ~taken_q[b][s]) != '0) begin
          shared_slot = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (exit_seed);
      cover (seeding[NumPes-1]);
      cover (blocked_seed);
      cover (|take_at_limit);
      cover (|isolate_at_limit);
      cover (shared_slot);
      cover (back_to_back);
      cover (third_prong);
    end
  end

endmodule

// Cone test against the spec's dR2, with free positions in every cycle.
module gpf_cone_test_formal
  import gpf_pkg::*;
(
    input logic                   clk_i,
    input logic signed [EtaW-1:0] eta_i,
    input logic signed [PhiW-1:0] phi_i,
    input logic signed [EtaW-1:0] seed_eta_i,
    input logic signed [PhiW-1:0] seed_phi_i
);

  localparam int unsigned DiffW = 11;

  logic                far;
  logic [ConeDr2W-1:0] dr2;

  gpf_cone_test u_cone (
      .clk_i     (clk_i),
      .eta_i     (eta_i),
      .phi_i     (phi_i),
      .seed_eta_i(seed_eta_i),
      .seed_phi_i(seed_phi_i),
      .far_o     (far),
      .dr2_o     (dr2)
  );

  // Differences of the spec: phi wrapped into [-720, 720), both clamped to
  // [-256, 256]. A far pair has a dR2 of 65536 or more, above every limit.
  function automatic logic signed [DiffW-1:0] clamp(int diff);
    if (diff > 256) return DiffW'(256);
    if (diff < -256) return -DiffW'(256);
    return DiffW'(diff);
  endfunction

  logic signed [DiffW-1:0] deta;
  logic signed [DiffW-1:0] dphi;

  always_comb begin
    int phi_diff;
    phi_diff = int'(phi_i) - int'(seed_phi_i);
    if (phi_diff >= 720) phi_diff -= 1440;
    else if (phi_diff < -720) phi_diff += 1440;
    deta = clamp(int'(eta_i) - int'(seed_eta_i));
    dphi = clamp(phi_diff);
  end

  logic [1:0] seen_q = '0;
  logic signed [1:0][DiffW-1:0] deta_q;
  logic signed [1:0][DiffW-1:0] dphi_q;

  always_ff @(posedge clk_i) begin
    seen_q <= {seen_q[0], 1'b1};
    deta_q <= {deta_q[0], deta};
    dphi_q <= {dphi_q[0], dphi};
  end

  logic signed [ConeDr2W+1:0] eta_part;
  logic signed [ConeDr2W+1:0] phi_part;

  assign eta_part = $signed(deta_q[1]);
  assign phi_part = $signed(dphi_q[1]);

  always_comb begin
    if (seen_q[1]) begin
      assert (far == (eta_part == 256 || eta_part == -256 || phi_part == 256 || phi_part == -256));
      if (!far) assert ((ConeDr2W + 2)'(dr2) == eta_part * eta_part + phi_part * phi_part);
    end
  end

endmodule
