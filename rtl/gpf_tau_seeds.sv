// Tau seeds of the PUPPI tap, and the replay of the tap slots for the tau chain.
`include "gpf_assert.svh"

module gpf_tau_seeds
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes      = NumTaus,
    parameter int unsigned Slots       = NumSlots,
    parameter int unsigned ReplayDelay = TauReplayDelay  // R, pass 2 slot s R cycles after pass 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  frame_tap_t              tap_i,
    input  tap_evt_t                tap_evt_i,     // with tap_i.first
    input  tau_cfg_t                tau_cfg_i,     // shadow settings
    input  logic                    commit_now_i,
    output logic       [NumPes-1:0] seed_write_o,
    output tau_seed_t  [NumPes-1:0] seed_o,        // with seed_write_o[j]
    output tau_slot_t               slot_o,        // pass 2
    output tau_cfg_t                cfg_o,         // from slot_o.first to the next one
    output tau_evt_t                evt_o          // from slot_o.last to the next one
);

  localparam tau_cfg_t CfgReset = tau_cfg_default();
  localparam int unsigned NumBanks = 2;
  localparam int unsigned MinPeriod = (Slots + 2 > 3 * NumPes) ? Slots + 2 : 3 * NumPes;
  localparam int unsigned PosW = (Slots > 2) ? $clog2(Slots) : 1;  // slot in a bank
  localparam int unsigned RamDepth = NumBanks * 2 ** PosW;
  localparam int unsigned RamAddrW = PosW + 1;
  localparam int unsigned RamWidth = 64;
  localparam int unsigned WaitW = $clog2(ReplayDelay);

  `GPF_ASSERT_INIT(PesFitIndex, NumPes >= 1 && NumPes <= 2 ** TauIndexW)
  `GPF_ASSERT_INIT(PesFitCount, NumPes < 2 ** TauNumW)
  `GPF_ASSERT_INIT(SlotsFitStore, Slots >= 2 && Slots < 2 ** CountW && RamDepth <= 128)
  `GPF_ASSERT_INIT(ReplayFitsWord, TauReplayW <= RamWidth)
  // The tau PE must hold the seed before pass 2's first slot reaches it.
  `GPF_ASSERT_INIT(ReplayAfterSeeds, ReplayDelay >= Slots + 3)
  // The seed and lost-seed counts must be in their bank before evt_o loads.
  `GPF_ASSERT_INIT(ReplayAfterCounts, ReplayDelay >= 3 * NumPes + 3)
  // Event k + 2 may take the bank of event k only after evt_o has loaded it.
  `GPF_ASSERT_INIT(BankRule, ReplayDelay + Slots <= 2 * MinPeriod + 2)

  // SETTINGS
  // The event takes the shadow in the cycle of its first slot when it holds
  // the token. A commit_now_i in that cycle loads the active copy only after
  // the event has taken the copy from before.
  logic tap_first;
  logic take_shadow;
  tau_cfg_t active_q;
  tau_cfg_t event_cfg;

  assign tap_first   = tap_i.active & tap_i.first;
  assign take_shadow = tap_first & tap_evt_i.commit;
  assign event_cfg   = take_shadow ? tau_cfg_i : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= CfgReset;
    else if (commit_now_i || take_shadow) active_q <= tau_cfg_i;
  end

  // Pass 1 needs the seed threshold and the signal cone of the event
  logic [OutPtW-1:0] event_threshold_q;
  logic [  Dr2W-1:0] event_signal_dr2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_threshold_q  <= CfgReset.seed_threshold;
      event_signal_dr2_q <= CfgReset.signal_dr2;
    end else if (tap_first) begin
      event_threshold_q  <= event_cfg.seed_threshold;
      event_signal_dr2_q <= event_cfg.signal_dr2;
    end
  end

  // TAP POSITION AND BANK
  // Event n uses bank n mod 2 of the replay store and of the records.
  logic next_bank_q;
  logic tap_bank;
  logic [PosW-1:0] tap_pos_q;
  logic [PosW-1:0] tap_pos;

  assign tap_bank = tap_first ? next_bank_q : !next_bank_q;
  assign tap_pos  = tap_first ? '0 : tap_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_bank_q <= 1'b0;
      tap_pos_q   <= '0;
    end else begin
      if (tap_first) next_bank_q <= !next_bank_q;
      if (tap_i.active) tap_pos_q <= tap_pos + 1'b1;
    end
  end

  // INPUT STAGE
  // A slot is a seed candidate once, here, with the event's threshold. The
  // elements only pass the candidate bit on or clear it.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_word_t tap_word;  // type bits unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OutPtW-1:0] seed_threshold;
  logic tap_seed;

  assign tap_word = cand_word_t'(tap_i.word);
  assign seed_threshold = tap_first ? event_cfg.seed_threshold : event_threshold_q;
  assign tap_seed = tap_i.active & tap_i.valid & (tap_word.id == PidHadronNeg ||
      tap_word.id == PidHadronPos) & tap_word.pt >= seed_threshold;

  logic in_active_q;
  logic in_first_q;
  logic in_last_q;
  logic in_seed_q;
  logic signed [PhiW-1:0] in_phi_q;
  logic signed [EtaW-1:0] in_eta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_active_q <= 1'b0;
      in_first_q  <= 1'b0;
      in_last_q   <= 1'b0;
      in_seed_q   <= 1'b0;
    end else begin
      in_active_q <= tap_i.active;
      in_first_q  <= tap_first;
      in_last_q   <= tap_i.active & tap_i.last;
      in_seed_q   <= tap_seed;
    end
  end

  always_ff @(posedge clk_i) begin
    in_phi_q <= tap_word.phi;
    in_eta_q <= tap_word.eta;
  end

  // REPLAY STORE
  // Slot s of bank b sits at b * 2^PosW + s. Pass 2 of an event reads its
  // bank while the next event writes the other one. The store is written
  // from the tap and not from the input stage, because a flop that drives
  // only a macro pin misses the macro's hold time on an ideal clock.
  logic ram_we;
  logic [RamAddrW-1:0] ram_waddr;
  logic [RamWidth-1:0] ram_wdata;
  logic ram_re;
  logic [RamAddrW-1:0] ram_raddr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RamWidth-1:0] ram_rdata;  // padding unused
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_we = tap_i.active;
  assign ram_waddr = {tap_bank, tap_pos};
  assign ram_wdata = RamWidth'({tap_i.valid, tap_word.id, tap_word.phi, tap_word.eta, tap_word.pt});

  gpf_ram_1r1w #(
      .Depth(RamDepth),
      .Width(RamWidth)
  ) u_replay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // SEED ELEMENTS
  logic [NumPes:0] chain_active;
  logic [NumPes:0] chain_first;
  logic [NumPes:0] chain_last;
  logic [NumPes:0] chain_seed;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPes:0][EtaW-1:0] chain_eta;  // the last element's position and cone go nowhere
  logic [NumPes:0][PhiW-1:0] chain_phi;
  logic [NumPes:0][Dr2W-1:0] chain_signal_dr2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPes-1:0] pe_close;
  tau_seed_t [NumPes-1:0] pe_seed;

  assign chain_active[0]     = in_active_q;
  assign chain_first[0]      = in_first_q;
  assign chain_last[0]       = in_last_q;
  assign chain_seed[0]       = in_seed_q;
  assign chain_eta[0]        = in_eta_q;
  assign chain_phi[0]        = in_phi_q;
  assign chain_signal_dr2[0] = event_signal_dr2_q;

  for (genvar j = 0; j < NumPes; j++) begin : g_pe
    gpf_tau_seed_pe u_pe (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cand_active_i(chain_active[j]),
        .cand_first_i (chain_first[j]),
        .cand_last_i  (chain_last[j]),
        .cand_seed_i  (chain_seed[j]),
        .cand_eta_i   (chain_eta[j]),
        .cand_phi_i   (chain_phi[j]),
        .signal_dr2_i (chain_signal_dr2[j]),
        .cand_active_o(chain_active[j+1]),
        .cand_first_o (chain_first[j+1]),
        .cand_last_o  (chain_last[j+1]),
        .cand_seed_o  (chain_seed[j+1]),
        .cand_eta_o   (chain_eta[j+1]),
        .cand_phi_o   (chain_phi[j+1]),
        .signal_dr2_o (chain_signal_dr2[j+1]),
        .close_o      (pe_close[j]),
        .seed_o       (pe_seed[j])
    );
  end

  // SEED OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_write_o <= '0;
      seed_o       <= '0;
    end else begin
      seed_write_o <= pe_close;
      for (int j = 0; j < NumPes; j++) begin
        if (pe_close[j]) seed_o[j] <= pe_seed[j];
      end
    end
  end

  // SEED AND LOST-SEED COUNTS
  // Elements close in order three cycles apart, and the last one closes the
  // cycle before the event's last slot leaves the chain, so both counts are
  // final as that slot leaves. They go to the bank the event leaves by.
  logic seed_closing;
  logic [TauNumW-1:0] seeds_q;
  logic out_active;
  logic out_first;
  logic out_last;
  logic [CountW-1:0] lost_q;
  logic [CountW-1:0] lost_next;
  logic out_bank_q;

  always_comb begin
    seed_closing = 1'b0;
    for (int j = 0; j < NumPes; j++) seed_closing = seed_closing | pe_seed[j].valid;
  end

  assign out_active = chain_active[NumPes];
  assign out_first  = out_active & chain_first[NumPes];
  assign out_last   = out_active & chain_last[NumPes];
  assign lost_next  = (out_first ? '0 : lost_q) + CountW'(chain_seed[NumPes]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeds_q    <= '0;
      lost_q     <= '0;
      out_bank_q <= 1'b0;
    end else begin
      if (pe_close[0]) seeds_q <= TauNumW'(seed_closing);
      else if (|pe_close) seeds_q <= seeds_q + TauNumW'(seed_closing);
      if (out_active) lost_q <= lost_next;
      if (out_last) out_bank_q <= !out_bank_q;
    end
  end

  // EVENT RECORDS
  // The settings and tap record go in at the first slot of pass 1, the counts
  // as pass 1 leaves the chain.
  tau_cfg_t [NumBanks-1:0] bank_cfg_q;
  tap_evt_t [NumBanks-1:0] bank_tap_q;
  logic [NumBanks-1:0][TauNumW-1:0] bank_seeds_q;
  logic [NumBanks-1:0][CountW-1:0] bank_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_cfg_q   <= {NumBanks{CfgReset}};
      bank_tap_q   <= '0;
      bank_seeds_q <= '0;
      bank_lost_q  <= '0;
    end else begin
      if (tap_first) begin
        bank_cfg_q[next_bank_q] <= event_cfg;
        bank_tap_q[next_bank_q] <= tap_evt_i;
      end
      if (out_last) begin
        bank_seeds_q[out_bank_q] <= seeds_q;
        bank_lost_q[out_bank_q]  <= lost_next;
      end
    end
  end

  // REPLAY TIMERS
  // Each bank counts down from its first slot to the read of slot 0, R - 2
  // cycles later. Two timers are needed when R - 2 is longer than an event.
  logic [NumBanks-1:0] armed_q;
  logic [NumBanks-1:0][WaitW-1:0] wait_q;
  logic [NumBanks-1:0] fire;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) fire[b] = armed_q[b] & wait_q[b] == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      wait_q  <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (tap_first && next_bank_q == 1'(b)) begin
          armed_q[b] <= 1'b1;
          wait_q[b]  <= WaitW'(ReplayDelay - 3);
        end else if (fire[b]) begin
          armed_q[b] <= 1'b0;
        end else if (armed_q[b]) begin
          wait_q[b] <= wait_q[b] - 1'b1;
        end
      end
    end
  end

  // REPLAY READ
  logic read_start;
  logic reading_q;
  logic read_bank_q;
  logic [PosW-1:0] read_pos_q;
  logic read_bank;
  logic [PosW-1:0] read_pos;
  logic read_end;

  assign read_start = |fire;
  assign ram_re     = read_start | reading_q;
  assign read_bank  = read_start ? fire[1] : read_bank_q;
  assign read_pos   = read_start ? '0 : read_pos_q;
  assign read_end   = read_pos == PosW'(Slots - 1);
  assign ram_raddr  = {read_bank, read_pos};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q   <= 1'b0;
      read_bank_q <= 1'b0;
      read_pos_q  <= '0;
    end else if (ram_re) begin
      reading_q   <= !read_end;
      read_bank_q <= read_bank;
      read_pos_q  <= read_pos + 1'b1;
    end
  end

  logic rd_active_q;
  logic rd_first_q;
  logic rd_last_q;
  logic rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_first_q  <= 1'b0;
      rd_last_q   <= 1'b0;
      rd_bank_q   <= 1'b0;
    end else begin
      rd_active_q <= ram_re;
      rd_first_q  <= read_start;
      rd_last_q   <= ram_re & read_end;
      rd_bank_q   <= read_bank;
    end
  end

  // PASS 2 OUTPUT
  // The macro's read data is undefined after a cycle without a read, so the
  // payload is cleared between events.
  logic rd_valid;
  pid_e rd_id;
  logic signed [PhiW-1:0] rd_phi;
  logic signed [EtaW-1:0] rd_eta;
  logic [OutPtW-1:0] rd_pt;

  assign {rd_valid, rd_id, rd_phi, rd_eta, rd_pt} = ram_rdata[TauReplayW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o <= '0;
    end else begin
      slot_o <= '0;
      if (rd_active_q) begin
        slot_o.active <= 1'b1;
        slot_o.first  <= rd_first_q;
        slot_o.last   <= rd_last_q;
        slot_o.valid  <= rd_valid;
        slot_o.id     <= rd_id;
        slot_o.phi    <= rd_phi;
        slot_o.eta    <= rd_eta;
        slot_o.pt     <= rd_pt;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_o <= CfgReset;
      evt_o <= '0;
    end else begin
      if (rd_first_q) cfg_o <= bank_cfg_q[rd_bank_q];
      if (rd_last_q) begin
        evt_o.tap        <= bank_tap_q[rd_bank_q];
        evt_o.seeds      <= bank_seeds_q[rd_bank_q];
        evt_o.lost_seeds <= bank_lost_q[rd_bank_q];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)

  // Tap in whole events of Slots slots, first slots at least MinPeriod apart
  localparam int unsigned SinceW = $clog2(MinPeriod + 1);

  logic tap_open_q;
  logic [SinceW-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_open_q <= 1'b0;
      since_q    <= SinceW'(MinPeriod);
    end else begin
      if (tap_i.active) tap_open_q <= !tap_i.last;
      if (tap_first) since_q <= SinceW'(1);
      else if (since_q < SinceW'(MinPeriod)) since_q <= since_q + 1'b1;
    end
  end

  // Bank of an event busy from its first slot until evt_o takes its record
  logic [NumBanks-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (tap_first && next_bank_q == 1'(b)) busy_q[b] <= 1'b1;
        else if (rd_last_q && rd_bank_q == 1'(b)) busy_q[b] <= 1'b0;
      end
    end
  end

  // Pass 2 is pass 1 delayed by R cycles, markers and payload alike
  tau_slot_t tap_slot;
  tau_slot_t delay_q  [ReplayDelay];

  always_comb begin
    tap_slot = '0;
    if (tap_i.active) begin
      tap_slot.active = 1'b1;
      tap_slot.first  = tap_i.first;
      tap_slot.last   = tap_i.last;
      tap_slot.valid  = tap_i.valid;
      tap_slot.id     = tap_word.id;
      tap_slot.phi    = tap_word.phi;
      tap_slot.eta    = tap_word.eta;
      tap_slot.pt     = tap_word.pt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ReplayDelay; i++) delay_q[i] <= '0;
    end else begin
      delay_q[0] <= tap_slot;
      for (int i = 1; i < ReplayDelay; i++) delay_q[i] <= delay_q[i-1];
    end
  end
`endif

  `GPF_ASSERT(TapSlotsFollow, tap_i.active == (tap_first || tap_open_q), clk_i, check_rst_n)
  `GPF_ASSERT(TapLastAtEnd, !tap_i.active || tap_i.last == (tap_pos == PosW'(Slots - 1)), clk_i,
              check_rst_n)
  `GPF_ASSERT(TapEventsApart, !tap_first || since_q >= SinceW'(MinPeriod), clk_i, check_rst_n)
  `GPF_ASSERT(BankFree,
              !tap_first || !busy_q[next_bank_q] || (rd_last_q && rd_bank_q == next_bank_q), clk_i,
              check_rst_n)
  `GPF_ASSERT(OneTimer, !(fire[0] && fire[1]), clk_i, check_rst_n)
  `GPF_ASSERT(OneReplay, !(read_start && reading_q), clk_i, check_rst_n)
  `GPF_ASSERT(ReplayIsTap, slot_o == delay_q[ReplayDelay-1], clk_i, check_rst_n)
  `GPF_ASSERT(OneClose, (pe_close & (pe_close - 1'b1)) == '0, clk_i, check_rst_n)
  `GPF_ASSERT(SeedOnlyWhenActive, !chain_seed[NumPes] || out_active, clk_i, check_rst_n)
  `GPF_ASSERT(SeedsInRange, seeds_q <= TauNumW'(NumPes), clk_i, check_rst_n)
  `GPF_ASSERT(LostOnlyWhenFull, !out_last || lost_next == '0 || seeds_q == TauNumW'(NumPes), clk_i,
              check_rst_n)
  `GPF_ASSERT(OutputStartsWithFirst, !(out_active && !$past(out_active)) || out_first, clk_i,
              check_rst_n)
  `GPF_ASSERT(OutputEndsWithLast, !(!out_active && $past(out_active)) || $past(out_last), clk_i,
              check_rst_n)

  // SEED ORDER
  // Every seed that closes lies outside the signal cone of each earlier seed
  // of its event, and the elements fill in order. The distance here is the
  // spec's, with clamped differences.
`ifndef SYNTHESIS
`ifndef FORMAL
  function automatic int spec_dr2(int eta, int phi, int seed_eta, int seed_phi);
    int deta;
    int dphi;
    deta = eta - seed_eta;
    dphi = phi - seed_phi;
    if (dphi >= PhiHalfTurn) dphi -= PhiTurn;
    else if (dphi < -PhiHalfTurn) dphi += PhiTurn;
    if (deta > JetDiffClamp) deta = JetDiffClamp;
    if (deta < -JetDiffClamp) deta = -JetDiffClamp;
    if (dphi > JetDiffClamp) dphi = JetDiffClamp;
    if (dphi < -JetDiffClamp) dphi = -JetDiffClamp;
    return deta * deta + dphi * dphi;
  endfunction

  logic close_bank_q;  // bank of the event whose seeds close
  tau_seed_t [NumPes-1:0] closed_q;
  logic close_bank;
  tau_seed_t closing;
  logic seed_apart;
  logic seed_in_order;

  assign close_bank = pe_close[0] ? !close_bank_q : close_bank_q;

  always_comb begin
    closing = '0;
    for (int j = 0; j < NumPes; j++) closing = closing | pe_seed[j];
    seed_apart = 1'b1;
    seed_in_order = 1'b1;
    for (int j = 0; j < NumPes; j++) begin
      if (pe_close[j] && closing.valid) begin
        for (int i = 0; i < j; i++) begin
          if (!closed_q[i].valid) seed_in_order = 1'b0;
          else if (spec_dr2(
                  int'(closing.eta), int'(closing.phi), int'(closed_q[i].eta), int'(closed_q[i].phi)
              ) <= int'(bank_cfg_q[close_bank].signal_dr2))
            seed_apart = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_bank_q <= 1'b1;
      closed_q     <= '0;
    end else begin
      if (pe_close[0]) close_bank_q <= !close_bank_q;
      for (int j = 0; j < NumPes; j++) begin
        if (pe_close[j]) closed_q[j] <= pe_seed[j];
      end
    end
  end

  `GPF_ASSERT(SeedOutsideEarlierCones, seed_apart, clk_i, check_rst_n)
  `GPF_ASSERT(SeedsFillInOrder, seed_in_order, clk_i, check_rst_n)

  `GPF_ASSERT_KNOWN(TapKnown, {tap_i.active, tap_i.first, tap_i.last, tap_i.valid}, clk_i,
                    check_rst_n)
  `GPF_ASSERT_KNOWN(CloseKnown, pe_close, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(ReplayMarksKnown, {slot_o.active, slot_o.first, slot_o.last, slot_o.valid},
                    clk_i, check_rst_n)
`endif
`endif

endmodule
