// Formal harness of the jet chain with a table of every slot and its outcome per event.
module gpf_jet_chain_formal
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = 4,
    parameter int unsigned Slots = 6,
    parameter bit ConeCheck = 1'b0  // compare dr2 of every cone stage with the spec
) (
    input logic                  clk_i,
    input logic                  start_i,
    input logic     [CountW-1:0] emitted_i,
    input logic     [ WordW-1:0] word_i,
    input tap_evt_t              tap_evt_i,    // emitted replaced by emitted_i
    input jet_cfg_t              jet_cfg_i,
    input logic                  commit_now_i
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned MinPeriod = (Slots + 2 > 3 * NumPes) ? Slots + 2 : 3 * NumPes;
  localparam int unsigned Life = Slots + 3 * NumPes + 1;  // age of the event record on evt_o
  localparam int unsigned AgeW = $clog2(Life + 2);
  localparam int unsigned PosW = $clog2(Slots + 1);
  localparam int unsigned SinceW = $clog2(MinPeriod + 1);
  localparam int unsigned SumW = JetPtW + 4;
  localparam logic [JetPtW-1:0] PtMax = '1;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [PosW-1:0] pos_t;

  // RESET, TAP AND SETTINGS
  logic                    rst_ni;
  frame_tap_t              tap;
  tap_evt_t                tap_evt;
  logic                    in_first;
  logic                    in_stream;
  pos_t                    pos;
  logic                    open_q;
  pos_t                    pos_q;
  logic       [SinceW-1:0] since_q;
  logic       [CountW-1:0] emitted_q;
  jet_cfg_t                active_q;
  jet_cfg_t                event_cfg;

  gpf_tap_formal #(
      .Slots    (Slots),
      .MinPeriod(MinPeriod),
      .cfg_t    (jet_cfg_t),
      .CfgReset (jet_cfg_default())
  ) u_tap (
      .clk_i       (clk_i),
      .start_i     (start_i),
      .emitted_i   (emitted_i),
      .word_i      (word_i),
      .tap_evt_i   (tap_evt_i),
      .cfg_i       (jet_cfg_i),
      .commit_now_i(commit_now_i),
      .rst_no      (rst_ni),
      .tap_o       (tap),
      .tap_evt_o   (tap_evt),
      .first_o     (in_first),
      .stream_o    (in_stream),
      .pos_o       (pos),
      .open_q_o    (open_q),
      .pos_q_o     (pos_q),
      .since_q_o   (since_q),
      .emitted_q_o (emitted_q),
      .active_q_o  (active_q),
      .event_cfg_o (event_cfg)
  );

  // DESIGN
  jet_t                     jet;
  logic     [JetIndexW-1:0] jet_index;
  logic                     jet_close;
  jet_cfg_t                 jet_cfg;
  jet_evt_t                 evt;
  logic                     evt_valid;

  gpf_jet_chain #(
      .NumPes(NumPes),
      .Slots (Slots)
  ) u_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tap_i       (tap),
      .tap_evt_i   (tap_evt),
      .jet_cfg_i   (jet_cfg_i),
      .commit_now_i(commit_now_i),
      .jet_o       (jet),
      .jet_index_o (jet_index),
      .jet_close_o (jet_close),
      .jet_cfg_o   (jet_cfg),
      .evt_o       (evt),
      .evt_valid_o (evt_valid)
  );

  logic [NumPes-1:0]                seeding;
  logic [NumPes-1:0]                take;
  logic [NumPes-1:0]                seeded;
  logic [NumPes-1:0][     EtaW-1:0] seed_eta;
  logic [NumPes-1:0][     PhiW-1:0] seed_phi;
  logic [NumPes-1:0][   JetPtW-1:0] jet_pt;
  logic [NumPes-1:0][JetCountW-1:0] jet_count;
  logic [NumPes-1:0]                jet_saturated;
  logic [  NumPes:0]                stage_active;
  logic [  NumPes:0]                stage_first;
  logic [  NumPes:0]                stage_last;
  logic [  NumPes:0]                stage_valid;
  logic [  NumPes:0][   OutPtW-1:0] stage_pt;
  logic [  NumPes:0][     EtaW-1:0] stage_eta;
  logic [  NumPes:0][     PhiW-1:0] stage_phi;
  logic [  NumPes:0][   OutPtW-1:0] stage_threshold;
  logic [  NumPes:0][     Dr2W-1:0] stage_cone;

  logic [NumPes-1:0][  JetDr2W-2:0] dr2;
  logic [NumPes-1:0]                square_far;
  logic [NumPes-1:0]                square_compare;
  logic [NumPes-1:0][     EtaW-1:0] square_eta;
  logic [NumPes-1:0][     PhiW-1:0] square_phi;

  for (genvar j = 0; j < NumPes; j++) begin : g_observe
    assign seeding[j]        = u_chain.g_pe[j].u_pe.seeding;
    assign take[j]           = u_chain.g_pe[j].u_pe.take;
    assign seeded[j]         = u_chain.g_pe[j].u_pe.seeded_q;
    assign seed_eta[j]       = u_chain.g_pe[j].u_pe.seed_eta_q;
    assign seed_phi[j]       = u_chain.g_pe[j].u_pe.seed_phi_q;
    assign jet_pt[j]         = u_chain.g_pe[j].u_pe.pt_q;
    assign jet_count[j]      = u_chain.g_pe[j].u_pe.count_q;
    assign jet_saturated[j]  = u_chain.g_pe[j].u_pe.saturated_q;
    assign dr2[j]            = u_chain.g_pe[j].u_pe.dr2;
    assign square_far[j]     = u_chain.g_pe[j].u_pe.far;
    assign square_compare[j] = u_chain.g_pe[j].u_pe.square_compare_q;
    assign square_eta[j]     = u_chain.g_pe[j].u_pe.square_eta_q;
    assign square_phi[j]     = u_chain.g_pe[j].u_pe.square_phi_q;
  end

  assign stage_active    = u_chain.chain_active;
  assign stage_first     = u_chain.chain_first;
  assign stage_last      = u_chain.chain_last;
  assign stage_valid     = u_chain.chain_valid;
  assign stage_pt        = u_chain.chain_pt;
  assign stage_eta       = u_chain.chain_eta;
  assign stage_phi       = u_chain.chain_phi;
  assign stage_threshold = u_chain.chain_seed_threshold;
  assign stage_cone      = u_chain.chain_cone_dr2;

  // EVENT TABLE
  // Two banks by event parity hold each event's slots, settings and the
  // outcome of every slot as the design decides it.
  logic                                              wb_q;  // bank of the next event
  logic                                              started_q;
  logic       [NumBanks-1:0]                         live_q;
  age_t       [NumBanks-1:0]                         age_q;  // 0 in the first slot's cycle
  jet_cfg_t   [NumBanks-1:0]                         cfg_q;
  tap_evt_t   [NumBanks-1:0]                         evt_q;
  logic       [NumBanks-1:0][ Slots-1:0]             valid_q;
  logic       [NumBanks-1:0][ Slots-1:0][OutPtW-1:0] pt_q;
  logic       [NumBanks-1:0][ Slots-1:0][  EtaW-1:0] eta_q;
  logic       [NumBanks-1:0][ Slots-1:0][  PhiW-1:0] phi_q;
  logic       [NumBanks-1:0][NumPes-1:0]             seed_made_q;
  pos_t       [NumBanks-1:0][NumPes-1:0]             seed_slot_q;
  logic       [NumBanks-1:0][ Slots-1:0]             seed_of_q;
  logic       [NumBanks-1:0][ Slots-1:0][NumPes-1:0] taken_q;
  logic       [NumBanks-1:0][ Slots-1:0]             unclustered_q;
  logic                                              tap_bank;
  logic                                              last_bank;
  cand_word_t                                        tap_word;

  assign tap_bank  = in_first ? wb_q : !wb_q;
  assign last_bank = !wb_q;
  assign tap_word  = cand_word_t'(tap.word);

  // Slot position of a bank at a stage, and whether a slot of the bank is there
  function automatic pos_t at(age_t age, int offset);
    return PosW'(int'(age) - offset);
  endfunction

  function automatic logic holds(logic live, age_t age, int offset);
    return live && int'(age) >= offset && int'(age) < offset + int'(Slots);
  endfunction

  function automatic logic open_slot(logic seed_of, logic [NumPes-1:0] taken, logic unclustered);
    return !seed_of && taken == '0 && !unclustered;
  endfunction

  // Clamped differences of the spec
  function automatic logic [JetDiffW-1:0] eta_part(logic [EtaW-1:0] eta, logic [EtaW-1:0] seed);
    logic signed [EtaW:0] deta;
    deta = $signed({eta[EtaW-1], eta}) - $signed({seed[EtaW-1], seed});
    if (deta > 256) return JetDiffW'(256);
    if (deta < -256) return -JetDiffW'(256);
    return JetDiffW'(deta);
  endfunction

  function automatic logic [JetDiffW-1:0] phi_part(logic [PhiW-1:0] phi, logic [PhiW-1:0] seed);
    logic signed [PhiW+1:0] dphi;
    dphi = $signed({{2{phi[PhiW-1]}}, phi}) - $signed({{2{seed[PhiW-1]}}, seed});
    if (dphi >= 720) dphi = dphi - 1440;
    else if (dphi < -720) dphi = dphi + 1440;
    if (dphi > 256) return JetDiffW'(256);
    if (dphi < -256) return -JetDiffW'(256);
    return JetDiffW'(dphi);
  endfunction

  function automatic logic [JetDr2W-1:0] square(logic [JetDiffW-1:0] part);
    logic signed [JetDiffW-1:0] value;
    value = part;
    return JetDr2W'(value * value);
  endfunction

  function automatic logic [JetDiffW-3:0] magnitude(logic [JetDiffW-1:0] part);
    logic signed [JetDiffW-1:0] value;
    value = part;
    return value < 0 ? (JetDiffW - 2)'(-value) : (JetDiffW - 2)'(value);
  endfunction

  function automatic logic clamped(logic [JetDiffW-1:0] eta, logic [JetDiffW-1:0] phi);
    return eta == JetDiffW'(256) || eta == -JetDiffW'(256) || phi == JetDiffW'(256)
        || phi == -JetDiffW'(256);
  endfunction

  // STAGE VIEW
  // Slot s of a bank is at the input of element j at age s + 1 + 3j, in its
  // cone stage at s + 3 + 3j and leaves the chain at s + 1 + 3 NumPes.
  logic [NumBanks-1:0][  NumPes:0] in_at;
  logic [NumBanks-1:0][NumPes-1:0] cone_at;
  logic [NumBanks-1:0][NumPes-1:0] owner;
  logic [NumBanks-1:0][NumPes-1:0] close_seen;
  logic [NumBanks-1:0]             evt_seen;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int j = 0; j <= NumPes; j++) in_at[b][j] = holds(live_q[b], age_q[b], 1 + 3 * j);
      for (int j = 0; j < NumPes; j++) begin
        cone_at[b][j] = holds(live_q[b], age_q[b], 3 + 3 * j);
        owner[b][j] = live_q[b] && int'(age_q[b]) >= 1 + 3 * j
            && int'(age_q[b]) <= int'(Slots) + 2 + 3 * j;
        close_seen[b][j] = live_q[b] && int'(age_q[b]) == int'(Slots) + 3 + 3 * j;
      end
      evt_seen[b] = live_q[b] && age_q[b] == AgeW'(Life);
    end
  end

  // Cone test of the slot in each cone stage, against the element's seed.
  // The test takes the far flag and dr2 of the element, and the cone task
  // shows that they give the dR2 of the spec for the slot and the seed.
  logic [NumPes-1:0] cone_bank;
  logic [NumPes-1:0] cone_any;
  logic [NumPes-1:0] has_seed;
  logic [NumPes-1:0] in_cone;
  logic [NumPes-1:0] cone_open;

  always_comb begin
    for (int j = 0; j < NumPes; j++) begin
      pos_t slot;
      pos_t seed_slot;
      cone_any[j] = cone_at[0][j] || cone_at[1][j];
      cone_bank[j] = cone_at[1][j];
      slot = at(age_q[cone_bank[j]], 3 + 3 * j);
      seed_slot = seed_slot_q[cone_bank[j]][j];
      has_seed[j] = seed_made_q[cone_bank[j]][j] && seed_slot < slot;
      in_cone[j] = !square_far[j] && JetDr2W'(dr2[j]) <= JetDr2W'(cfg_q[cone_bank[j]].cone_dr2);
      cone_open[j] = valid_q[cone_bank[j]][slot] && open_slot(
        seed_of_q[cone_bank[j]][slot],
        taken_q[cone_bank[j]][slot],
        unclustered_q[cone_bank[j]][slot]
      );
    end
  end

  // Jet of each element so far, from the slots given to it
  logic [NumBanks-1:0][NumPes-1:0][     SumW-1:0] sum;
  logic [NumBanks-1:0][NumPes-1:0][JetCountW-1:0] count;
  jet_t [NumBanks-1:0][NumPes-1:0]                expect_jet;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int j = 0; j < NumPes; j++) begin
        sum[b][j]   = '0;
        count[b][j] = '0;
        for (int s = 0; s < Slots; s++) begin
          if ((seed_made_q[b][j] && seed_slot_q[b][j] == PosW'(s)) || taken_q[b][s][j]) begin
            sum[b][j]   = sum[b][j] + SumW'(pt_q[b][s]);
            count[b][j] = count[b][j] + 1'b1;
          end
        end
        expect_jet[b][j] = '0;
        if (seed_made_q[b][j]) begin
          expect_jet[b][j].valid     = 1'b1;
          expect_jet[b][j].saturated = sum[b][j] > SumW'(PtMax);
          expect_jet[b][j].count     = count[b][j];
          expect_jet[b][j].phi       = phi_q[b][seed_slot_q[b][j]];
          expect_jet[b][j].eta       = eta_q[b][seed_slot_q[b][j]];
          expect_jet[b][j].pt        = sum[b][j] > SumW'(PtMax) ? PtMax : JetPtW'(sum[b][j]);
        end
      end
    end
  end

  // Event counts so far
  logic [NumBanks-1:0][JetNumW-1:0] jets_closed;
  logic [NumBanks-1:0][JetNumW-1:0] jets_made;
  logic [NumBanks-1:0][ CountW-1:0] left_count;
  logic [NumBanks-1:0][ CountW-1:0] lost_count;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      jets_closed[b] = '0;
      jets_made[b]   = '0;
      left_count[b]  = '0;
      lost_count[b]  = '0;
      for (int j = 0; j < NumPes; j++) begin
        if (seed_made_q[b][j]) jets_made[b] = jets_made[b] + 1'b1;
        if (seed_made_q[b][j] && int'(age_q[b]) >= int'(Slots) + 3 + 3 * j) begin
          jets_closed[b] = jets_closed[b] + 1'b1;
        end
      end
      for (int s = 0; s < Slots; s++) begin
        if (unclustered_q[b][s]) begin
          left_count[b] = left_count[b] + 1'b1;
          if (pt_q[b][s] >= cfg_q[b].seed_threshold) lost_count[b] = lost_count[b] + 1'b1;
        end
      end
    end
  end

  // TABLE UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_q      <= 1'b0;
      started_q <= 1'b0;
      live_q    <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[b]) age_q[b] <= age_q[b] + 1'b1;
        if (live_q[b] && age_q[b] == AgeW'(Life)) live_q[b] <= 1'b0;

        for (int j = 0; j < NumPes; j++) begin
          if (in_at[b][j] && seeding[j]) begin
            seed_made_q[b][j] <= 1'b1;
            seed_slot_q[b][j] <= at(age_q[b], 1 + 3 * j);
            seed_of_q[b][at(age_q[b], 1+3*j)] <= 1'b1;
          end
          if (cone_at[b][j] && take[j]) taken_q[b][at(age_q[b], 3+3*j)][j] <= 1'b1;
        end
        if (in_at[b][NumPes] && stage_valid[NumPes]) begin
          unclustered_q[b][at(age_q[b], 1+3*NumPes)] <= 1'b1;
        end
      end

      if (in_stream) begin
        valid_q[tap_bank][pos] <= tap.valid;
        pt_q[tap_bank][pos]    <= tap_word.pt;
        eta_q[tap_bank][pos]   <= tap_word.eta;
        phi_q[tap_bank][pos]   <= tap_word.phi;
      end

      if (in_first) begin
        wb_q                <= !wb_q;
        started_q           <= 1'b1;
        live_q[wb_q]        <= 1'b1;
        age_q[wb_q]         <= AgeW'(1);
        cfg_q[wb_q]         <= event_cfg;
        evt_q[wb_q]         <= tap_evt;
        seed_made_q[wb_q]   <= '0;
        seed_of_q[wb_q]     <= '0;
        taken_q[wb_q]       <= '0;
        unclustered_q[wb_q] <= '0;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int j = 0; j < NumPes; j++) begin
        for (int b = 0; b < NumBanks; b++) begin
          // a slot becomes the seed of the first empty element it meets, at or above the threshold
          if (in_at[b][j]) begin
            pos_t slot;
            slot = at(age_q[b], 1 + 3 * j);
            assert (seeding[j] == (valid_q[b][slot] && open_slot(
                seed_of_q[b][slot], taken_q[b][slot], unclustered_q[b][slot]
            ) && !seed_made_q[b][j] && pt_q[b][slot] >= cfg_q[b].seed_threshold));
            if (j > 0) assert (!seeding[j] || seed_made_q[b][j-1]);
          end
        end

        // a slot joins the element holding the first seed whose cone holds it
        if (cone_any[j])
          assert (take[j] == (cone_open[j] && has_seed[j] && in_cone[j]));
          else assert (!take[j]);
      end

      // every valid slot is exactly one of seed, member of one jet or unclustered
      for (int b = 0; b < NumBanks; b++) begin
        if (evt_seen[b]) begin
          for (int s = 0; s < Slots; s++) begin
            logic [NumPes+1:0] outcome;
            outcome = {seed_of_q[b][s], unclustered_q[b][s], taken_q[b][s]};
            if (valid_q[b][s])
              assert (outcome != '0 && (outcome & (outcome - 1'b1)) == '0);
              else assert (outcome == '0);
          end
        end
      end

      // jets, their settings and the event record on the outputs
      assert (jet_close == |close_seen);
      assert (evt_valid == |evt_seen);
      for (int b = 0; b < NumBanks; b++) begin
        for (int j = 0; j < NumPes; j++) begin
          if (close_seen[b][j]) begin
            assert (jet_index == JetIndexW'(j));
            assert (jet == expect_jet[b][j]);
            assert (jet_cfg == cfg_q[b]);
          end
        end
        if (evt_seen[b]) begin
          assert (evt.tap == evt_q[b]);
          assert (evt.jets == jets_made[b]);
          assert (evt.unclustered == left_count[b]);
          assert (evt.lost_seeds == lost_count[b]);
        end
      end
    end
  end

  // CONE DISTANCE
  // Every compared slot is far exactly when a clamped difference of the spec
  // reaches 256, and otherwise dr2 is the spec's dR2 of the slot and the seed
  // it met. A far pair has a dR2 of 65536 or more, above every cone_dr2.
  logic [NumPes-1:0]               diff_compare;
  logic [NumPes-1:0][    EtaW-1:0] diff_eta;
  logic [NumPes-1:0][    PhiW-1:0] diff_phi;
  logic [NumPes-1:0]               diff_far;
  logic [NumPes-1:0][JetDiffW-3:0] diff_eta_mag;
  logic [NumPes-1:0][JetDiffW-3:0] diff_phi_mag;

  for (genvar j = 0; j < NumPes; j++) begin : g_observe_cone
    assign diff_compare[j] = u_chain.g_pe[j].u_pe.diff_compare_q;
    assign diff_eta[j]     = u_chain.g_pe[j].u_pe.diff_eta_q;
    assign diff_phi[j]     = u_chain.g_pe[j].u_pe.diff_phi_q;
    assign diff_far[j]     = u_chain.g_pe[j].u_pe.u_cone.diff_far_q;
    assign diff_eta_mag[j] = u_chain.g_pe[j].u_pe.u_cone.diff_eta_mag_q;
    assign diff_phi_mag[j] = u_chain.g_pe[j].u_pe.u_cone.diff_phi_mag_q;
  end

  always_comb begin
    if (rst_ni && ConeCheck) begin
      for (int j = 0; j < NumPes; j++) begin
        if (diff_compare[j]) begin
          assert (diff_far[j] == clamped(
              eta_part(diff_eta[j], seed_eta[j]), phi_part(diff_phi[j], seed_phi[j])
          ));
          if (!diff_far[j]) begin
            assert (diff_eta_mag[j] == magnitude(eta_part(diff_eta[j], seed_eta[j])));
            assert (diff_phi_mag[j] == magnitude(phi_part(diff_phi[j], seed_phi[j])));
          end
        end
        if (square_compare[j]) begin
          assert (square_eta[j] == eta_q[cone_bank[j]][at(age_q[cone_bank[j]], 3+3*j)]);
          assert (square_phi[j] == phi_q[cone_bank[j]][at(age_q[cone_bank[j]], 3+3*j)]);
          assert (square_far[j] == clamped(
              eta_part(square_eta[j], seed_eta[j]), phi_part(square_phi[j], seed_phi[j])
          ));
          if (!square_far[j]) begin
            assert (JetDr2W'(dr2[j]) == square(eta_part(square_eta[j], seed_eta[j])) +
                    square(phi_part(square_phi[j], seed_phi[j])));
          end
        end
      end
    end
  end

  // REACHED CASES
  logic back_to_back;  // the next first slot at the least spacing
  logic commit_now_at_first;
  logic [NumPes-1:0] take_after_seed;
  logic [NumPes-1:0] take_at_limit;

  assign back_to_back = in_first && live_q[last_bank] && age_q[last_bank] == AgeW'(MinPeriod);
  assign commit_now_at_first = in_first && commit_now_i && !tap_evt_i.commit && jet_cfg_i != active_q;

  always_comb begin
    for (int j = 0; j < NumPes; j++) begin
      take_after_seed[j] = take[j] &&
          seed_slot_q[cone_bank[j]][j] + 1'b1 == at(age_q[cone_bank[j]], 3 + 3 * j);
      take_at_limit[j] = take[j] && JetDr2W'(dr2[j]) == JetDr2W'(cfg_q[cone_bank[j]].cone_dr2);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (evt_valid && evt.lost_seeds != '0);
      cover (jet_close && jet.saturated);
      cover (|take_at_limit);
      cover (|take_after_seed);
      cover (commit_now_at_first);
      cover (back_to_back);
      cover (evt_valid && evt.jets == JetNumW'(NumPes) && evt.unclustered != '0);
    end
  end

  // INNER STAGES
  // Markers, outcome bits and words of the difference stage (offset 2) and
  // the square stage (offset 3) of every element.
  logic [1:0][NumPes-1:0] inner_active;
  logic [1:0][NumPes-1:0] inner_first;
  logic [1:0][NumPes-1:0] inner_last;
  logic [1:0][NumPes-1:0] inner_valid;
  logic [1:0][NumPes-1:0] inner_compare;
  logic [1:0][NumPes-1:0][OutPtW-1:0] inner_pt;
  logic [1:0][NumPes-1:0][EtaW-1:0] inner_eta;
  logic [1:0][NumPes-1:0][PhiW-1:0] inner_phi;

  for (genvar j = 0; j < NumPes; j++) begin : g_observe_inner
    assign inner_active[0][j]  = u_chain.g_pe[j].u_pe.diff_active_q;
    assign inner_first[0][j]   = u_chain.g_pe[j].u_pe.diff_first_q;
    assign inner_last[0][j]    = u_chain.g_pe[j].u_pe.diff_last_q;
    assign inner_valid[0][j]   = u_chain.g_pe[j].u_pe.diff_valid_q;
    assign inner_compare[0][j] = u_chain.g_pe[j].u_pe.diff_compare_q;
    assign inner_pt[0][j]      = u_chain.g_pe[j].u_pe.diff_pt_q;
    assign inner_eta[0][j]     = u_chain.g_pe[j].u_pe.diff_eta_q;
    assign inner_phi[0][j]     = u_chain.g_pe[j].u_pe.diff_phi_q;
    assign inner_active[1][j]  = u_chain.g_pe[j].u_pe.square_active_q;
    assign inner_first[1][j]   = u_chain.g_pe[j].u_pe.square_first_q;
    assign inner_last[1][j]    = u_chain.g_pe[j].u_pe.square_last_q;
    assign inner_valid[1][j]   = u_chain.g_pe[j].u_pe.square_valid_q;
    assign inner_compare[1][j] = u_chain.g_pe[j].u_pe.square_compare_q;
    assign inner_pt[1][j]      = u_chain.g_pe[j].u_pe.square_pt_q;
    assign inner_eta[1][j]     = u_chain.g_pe[j].u_pe.square_eta_q;
    assign inner_phi[1][j]     = u_chain.g_pe[j].u_pe.square_phi_q;
  end

  always_comb begin
    if (rst_ni) begin
      for (int stage = 0; stage < 2; stage++) begin
        for (int j = 0; j < NumPes; j++) begin
          logic here;
          here = 1'b0;
          for (int b = 0; b < NumBanks; b++) begin
            if (holds(live_q[b], age_q[b], 2 + stage + 3 * j)) begin
              pos_t slot;
              logic seed_before;
              here = 1'b1;
              slot = at(age_q[b], 2 + stage + 3 * j);
              seed_before = seed_made_q[b][j] && seed_slot_q[b][j] < slot;
              assert (inner_first[stage][j] == (slot == '0));
              assert (inner_last[stage][j] == (slot == PosW'(Slots - 1)));
              assert (inner_valid[stage][j] == (valid_q[b][slot] && taken_q[b][slot] == '0
                  && !seed_of_q[b][slot]));
              assert (inner_compare[stage][j] == (inner_valid[stage][j] && seed_before));
              assert (inner_pt[stage][j] == pt_q[b][slot]);
              assert (inner_eta[stage][j] == eta_q[b][slot]);
              assert (inner_phi[stage][j] == phi_q[b][slot]);
            end
          end
          assert (inner_active[stage][j] == here);
          if (!here) assert (!inner_valid[stage][j] && !inner_compare[stage][j]);
        end
      end
    end
  end

  // LINKS TO THE CHAIN STATE
  // The slots in the chain, the element state and the counts equal the
  // table, which lets the induction close.
  always_comb begin
    if (rst_ni) begin
      assert (u_chain.active_q == active_q);
      if (started_q) begin
        assert (u_chain.event_cfg_q == cfg_q[last_bank]);
        assert (u_chain.tap_evt_q == evt_q[last_bank]);
      end

      for (int j = 0; j <= NumPes; j++) begin
        assert (stage_active[j] == (in_at[0][j] || in_at[1][j]));
        for (int b = 0; b < NumBanks; b++) begin
          if (in_at[b][j]) begin
            pos_t slot;
            slot = at(age_q[b], 1 + 3 * j);
            assert (stage_first[j] == (slot == '0));
            assert (stage_last[j] == (slot == PosW'(Slots - 1)));
            assert (stage_valid[j] == (valid_q[b][slot] && open_slot(
                seed_of_q[b][slot], taken_q[b][slot], unclustered_q[b][slot]
            )));
            assert (stage_pt[j] == pt_q[b][slot]);
            assert (stage_eta[j] == eta_q[b][slot]);
            assert (stage_phi[j] == phi_q[b][slot]);
            assert (stage_threshold[j] == cfg_q[b].seed_threshold);
            assert (stage_cone[j] == cfg_q[b].cone_dr2);
          end
        end
      end

      for (int j = 0; j < NumPes; j++) begin
        if (!(owner[0][j] || owner[1][j])) assert (!seeded[j]);
        for (int b = 0; b < NumBanks; b++) begin
          if (owner[b][j]) begin
            assert (seeded[j] == seed_made_q[b][j]);
            if (seed_made_q[b][j]) begin
              assert (seed_eta[j] == eta_q[b][seed_slot_q[b][j]]);
              assert (seed_phi[j] == phi_q[b][seed_slot_q[b][j]]);
              assert (jet_pt[j] == expect_jet[b][j].pt);
              assert (jet_count[j] == expect_jet[b][j].count);
              assert (jet_saturated[j] == expect_jet[b][j].saturated);
            end
            if (int'(age_q[b]) >= 2 + 3 * j) begin
              assert (stage_threshold[j+1] == cfg_q[b].seed_threshold);
              assert (stage_cone[j+1] == cfg_q[b].cone_dr2);
            end
          end
        end
      end

      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[b] && int'(age_q[b]) >= int'(Slots) + 3 && int'(age_q[b]) <= int'(Life)) begin
          assert (jet_cfg == cfg_q[b]);
          assert (u_chain.closing_evt_q == evt_q[b]);
          assert (u_chain.jets_q == jets_closed[b]);
        end
        if (live_q[b] && int'(age_q[b]) >= 2 + 3 * NumPes && int'(age_q[b]) <= int'(Life)) begin
          assert (u_chain.unclustered_q == left_count[b]);
          assert (u_chain.lost_seeds_q == lost_count[b]);
        end
      end
    end
  end

  // TABLE INVARIANTS
  always_comb begin
    if (rst_ni) begin
      if (open_q) assert (live_q[last_bank] && age_q[last_bank] == AgeW'(pos_q));
      if (open_q) assert (emitted_q == evt_q[last_bank].emitted);
      if (live_q[last_bank] && age_q[last_bank] < AgeW'(MinPeriod)) begin
        assert (since_q == SinceW'(age_q[last_bank]));
      end
      if (live_q[last_bank] && age_q[last_bank] >= AgeW'(MinPeriod)) begin
        assert (since_q == SinceW'(MinPeriod));
      end
      if (live_q[last_bank]) assert (age_q[last_bank] >= AgeW'(1));
      if (live_q[last_bank] && age_q[last_bank] >= AgeW'(Slots)) assert (!open_q);
      if (live_q[last_bank] && age_q[last_bank] < AgeW'(Slots)) assert (open_q);
      if (live_q[wb_q]) begin
        assert (live_q[last_bank] && age_q[wb_q] >= age_q[last_bank] + AgeW'(MinPeriod));
      end
      if (!started_q) assert (live_q == '0);
      if (started_q && !live_q[last_bank]) assert (since_q == SinceW'(MinPeriod));

      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[b]) begin
          assert (age_q[b] >= AgeW'(1) && age_q[b] <= AgeW'(Life));
          for (int s = 0; s < Slots; s++) begin
            if (int'(age_q[b]) > s) begin
              assert (valid_q[b][s] == (CountW'(s) < evt_q[b].emitted));
              if (!valid_q[b][s])
                assert (pt_q[b][s] == '0 && eta_q[b][s] == '0 && phi_q[b][s] == '0);
            end
            if (int'(age_q[b]) <= s + 1) assert (!seed_of_q[b][s]);
            if (int'(age_q[b]) <= s + 1 + 3 * NumPes) assert (!unclustered_q[b][s]);
            if (int'(age_q[b]) > s + 1 + 3 * NumPes && valid_q[b][s]) begin
              assert (seed_of_q[b][s] || taken_q[b][s] != '0 || unclustered_q[b][s]);
            end
            if (!valid_q[b][s])
              assert (!seed_of_q[b][s] && taken_q[b][s] == '0 && !unclustered_q[b][s]);
            for (int j = 0; j < NumPes; j++) begin
              if (int'(age_q[b]) <= s + 3 + 3 * j) assert (!taken_q[b][s][j]);
              if (taken_q[b][s][j]) assert (seed_made_q[b][j] && seed_slot_q[b][j] < PosW'(s));
            end
            assert ((taken_q[b][s] & (taken_q[b][s] - 1'b1)) == '0);
            assert (!(seed_of_q[b][s] && taken_q[b][s] != '0));
            assert (!(unclustered_q[b][s] && (seed_of_q[b][s] || taken_q[b][s] != '0)));
          end
          assert (evt_q[b].emitted <= CountW'(Slots));

          // a slot at or above the threshold finds every element it passed
          // seeded by itself or an earlier slot, unless an element before took it
          for (int s = 0; s < Slots; s++) begin
            logic given;
            given = 1'b0;
            for (int i = 0; i < NumPes; i++) begin
              if (valid_q[b][s] && pt_q[b][s] >= cfg_q[b].seed_threshold
                  && int'(age_q[b]) > s + 1 + 3 * i && !given) begin
                assert (seed_made_q[b][i] && seed_slot_q[b][i] <= PosW'(s));
              end
              if (taken_q[b][s][i] || (seed_made_q[b][i] && seed_slot_q[b][i] == PosW'(s))) begin
                given = 1'b1;
              end
            end
          end
          for (int s = 0; s < Slots; s++) begin
            if (unclustered_q[b][s] && pt_q[b][s] >= cfg_q[b].seed_threshold) begin
              assert (seed_made_q[b][NumPes-1] && seed_slot_q[b][NumPes-1] < PosW'(s));
            end
          end
          for (int j = 0; j < NumPes; j++) begin
            if (seed_made_q[b][j]) begin
              assert (seed_slot_q[b][j] < PosW'(Slots));
              assert (int'(age_q[b]) > int'(seed_slot_q[b][j]) + 1 + 3 * j);
              assert (seed_of_q[b][seed_slot_q[b][j]]);
              if (j > 0) assert (seed_made_q[b][j-1] && seed_slot_q[b][j-1] < seed_slot_q[b][j]);
            end
          end
          for (int s = 0; s < Slots; s++) begin
            if (seed_of_q[b][s]) begin
              logic found;
              found = 1'b0;
              for (int j = 0; j < NumPes; j++) begin
                if (seed_made_q[b][j] && seed_slot_q[b][j] == PosW'(s)) found = 1'b1;
              end
              assert (found);
            end
          end
        end
      end
    end
  end

endmodule
