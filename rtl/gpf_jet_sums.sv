// Jet store, HT and missing HT of the jet lane, and frame words 1 to 18.
`include "gpf_assert.svh"

module gpf_jet_sums
  import gpf_pkg::*;
  import gpf_jet_trig_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  jet_t                     jet_i,
    input  logic     [JetIndexW-1:0] jet_index_i,
    input  logic                     jet_close_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  jet_cfg_t                 jet_cfg_i,      // HT fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  jet_evt_t                 evt_i,
    input  logic                     evt_valid_i,
    output logic                     frame_start_o,
    output jet_evt_t                 frame_evt_o,
    output logic     [    WordW-1:0] word_o,
    output logic                     word_valid_o
);

  localparam int unsigned StoreDepth = 2 * NumJets;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned LimitW = EtaW + 1;
  localparam int unsigned MagnitudeW = PhiW;
  localparam int unsigned MulW = JetPtW;
  localparam int unsigned ProductW = 2 * MulW;
  localparam int unsigned AccW = JetPtW + QuarterW + JetIndexW;  // signed, 16 products
  localparam int unsigned GainLowW = 16;  // x is split here for the gain product
  localparam int unsigned GainSumShift = CordicGainShift - GainLowW;
  localparam int unsigned GainSumW = ProductW - GainSumShift;
  localparam logic [GainLowW:0] GainRound = (GainLowW + 1)'(1) << (CordicGainShift - 1 - GainLowW);
  localparam logic [MagnitudeW-1:0] Quarter = MagnitudeW'(TrigQuarter);
  localparam logic [MagnitudeW-1:0] Half = MagnitudeW'(2 * TrigQuarter);
  localparam logic [JetIndexW-1:0] LastIndex = JetIndexW'(NumJets - 1);

  // CLOSE STAGE
  // The settings are valid only up to the last close, so the HT test is made
  // on the close itself.
  logic signed [LimitW-1:0] eta_wide;
  logic signed [LimitW-1:0] eta_limit;
  logic ht_in;
  logic bank_q;  // bank of the event whose jets close
  logic close_bank;

  assign eta_wide = LimitW'($signed(jet_i.eta));
  assign eta_limit = $signed(LimitW'(jet_cfg_i.ht_eta));
  assign ht_in = jet_i.valid && jet_i.pt >= jet_cfg_i.ht_threshold &&
      eta_wide <= eta_limit && eta_wide >= -eta_limit;
  assign close_bank = (jet_index_i == '0) ? !bank_q : bank_q;

  logic close_q;
  logic close_first_q;
  logic close_last_q;
  logic close_ht_q;
  logic [JetPtW-1:0] close_pt_q;
  logic signed [PhiW-1:0] close_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
      bank_q  <= 1'b0;
    end else begin
      close_q <= jet_close_i;
      if (jet_close_i) bank_q <= close_bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_first_q <= 1'b0;
      close_last_q  <= 1'b0;
      close_ht_q    <= 1'b0;
    end else if (jet_close_i) begin
      close_first_q <= jet_index_i == '0;
      close_last_q  <= jet_index_i == LastIndex;
      close_ht_q    <= ht_in;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jet_close_i) begin
      close_pt_q  <= jet_i.pt;
      close_phi_q <= jet_i.phi;
    end
  end

  // JET STORE
  // A jet is written in the cycle it closes, from the chain's output
  // registers. An empty PE is written as an idle word, so the frame reads the
  // jets and the idle words after them alike.
  jet_word_t store_word;
  logic store_read;
  logic [StoreAddrW-1:0] store_raddr;
  logic [WordW-1:0] store_rdata;

  always_comb begin
    store_word = '0;
    if (jet_i.valid) begin
      store_word.ht        = ht_in;
      store_word.saturated = jet_i.saturated;
      store_word.count     = jet_i.count;
      store_word.phi       = jet_i.phi;
      store_word.eta       = jet_i.eta;
      store_word.pt        = jet_i.pt;
    end
  end

  gpf_ram_1r1w #(
      .Depth(StoreDepth),
      .Width(WordW)
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (jet_close_i),
      .waddr_i({close_bank, jet_index_i}),
      .wdata_i(store_word),
      .re_i   (store_read),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  // HT
  logic [HtW-1:0] ht_sum;
  logic [JetNumW-1:0] ht_count;
  logic [HtW-1:0] ht_sum_q;
  logic [JetNumW-1:0] ht_count_q;
  logic [HtW-1:0] ht_q;
  logic [JetNumW-1:0] ht_jets_q;

  assign ht_sum   = (close_first_q ? '0 : ht_sum_q) + (close_ht_q ? HtW'(close_pt_q) : '0);
  assign ht_count = (close_first_q ? '0 : ht_count_q) + JetNumW'(close_ht_q);

  // The running sums are reset although an event's first close clears them,
  // because synthesis merges the clear into the adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_sum_q   <= '0;
      ht_count_q <= '0;
    end else if (close_q) begin
      ht_sum_q   <= ht_sum;
      ht_count_q <= ht_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_q && close_last_q) begin
      ht_q      <= ht_sum;
      ht_jets_q <= ht_count;
    end
  end

  // TABLE INDEXES
  // C = Q(a) or -Q(720 - a) and S = +-Q(|360 - a|) with a = |phi|. The sums
  // are kept negated, so a positive C or S is subtracted.
  logic [MagnitudeW-1:0] phi_magnitude;
  logic index_q;
  logic index_first_q;
  logic index_last_q;
  logic [JetPtW-1:0] index_pt_q;  // zero unless an HT jet
  logic [QuarterIndexW-1:0] cos_index_q;
  logic [QuarterIndexW-1:0] sin_index_q;
  logic cos_sub_q;
  logic sin_sub_q;

  assign phi_magnitude = close_phi_q[PhiW-1] ? MagnitudeW'(-close_phi_q) : MagnitudeW'(close_phi_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q       <= 1'b0;
      index_first_q <= 1'b0;
      index_last_q  <= 1'b0;
      cos_sub_q     <= 1'b0;
      sin_sub_q     <= 1'b0;
    end else begin
      index_q <= close_q;
      if (close_q) begin
        index_first_q <= close_first_q;
        index_last_q  <= close_last_q;
        cos_sub_q     <= phi_magnitude <= Quarter;
        sin_sub_q     <= !close_phi_q[PhiW-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_q) begin
      index_pt_q <= close_ht_q ? close_pt_q : '0;
      if (phi_magnitude <= Quarter) begin
        cos_index_q <= QuarterIndexW'(phi_magnitude);
        sin_index_q <= QuarterIndexW'(Quarter - phi_magnitude);
      end else begin
        cos_index_q <= QuarterIndexW'(Half - phi_magnitude);
        sin_index_q <= QuarterIndexW'(phi_magnitude - Quarter);
      end
    end
  end

  // TABLE LOOKUP
  // One table serves both axes, cosine in the first cycle and sine in the
  // next. The index registers hold for both because closes are 3 cycles apart.
  logic lookup_sin_q;
  logic quarter_valid_q;
  logic quarter_axis_q;  // 0 for x, 1 for y
  logic quarter_sub_q;
  logic quarter_first_q;
  logic quarter_last_q;
  logic [QuarterW-1:0] quarter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_sin_q    <= 1'b0;
      quarter_valid_q <= 1'b0;
      quarter_axis_q  <= 1'b0;
      quarter_sub_q   <= 1'b0;
      quarter_first_q <= 1'b0;
      quarter_last_q  <= 1'b0;
    end else begin
      lookup_sin_q    <= index_q;
      quarter_valid_q <= index_q || lookup_sin_q;
      quarter_axis_q  <= lookup_sin_q;
      quarter_sub_q   <= lookup_sin_q ? sin_sub_q : cos_sub_q;
      quarter_first_q <= index_first_q;
      quarter_last_q  <= index_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    quarter_q <= quarter_entry(lookup_sin_q ? sin_index_q : cos_index_q);
  end

  // CORDIC
  logic cordic_start_q;
  logic cordic_done;
  logic [MhtXyW-2:0] cordic_x;
  logic signed [PhiW-1:0] mht_phi;
  logic signed [MhtXyW-1:0] mht_x_q;
  logic signed [MhtXyW-1:0] mht_y_q;

  gpf_jet_cordic u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_start_q),
      .mht_x_i(mht_x_q),
      .mht_y_i(mht_y_q),
      .done_o (cordic_done),
      .x_o    (cordic_x),
      .phi_o  (mht_phi)
  );

  // GAIN SLOTS
  // The gain product of the CORDIC x takes the table multiplier in two cycles
  // that no jet uses, low half first. Closes are 3 cycles apart, so every
  // third cycle at least is free and the MHT is ready 7 cycles after the
  // CORDIC at worst.
  logic low_wait_q;
  logic high_wait_q;
  logic low_pending;
  logic gain_low_slot;
  logic gain_high_slot;

  assign low_pending    = cordic_done || low_wait_q;
  assign gain_low_slot  = low_pending && !quarter_valid_q;
  assign gain_high_slot = high_wait_q && !quarter_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_wait_q  <= 1'b0;
      high_wait_q <= 1'b0;
    end else begin
      low_wait_q  <= low_pending && quarter_valid_q;
      high_wait_q <= gain_low_slot || (high_wait_q && quarter_valid_q);
    end
  end

  // PRODUCT
  logic [MulW-1:0] mul_a;
  logic [MulW-1:0] mul_b;
  logic product_valid_q;
  logic product_low_q;  // low gain product
  logic product_high_q;  // high gain product
  logic product_axis_q;
  logic product_sub_q;
  logic product_first_q;
  logic product_last_q;
  logic [ProductW-1:0] product_q;

  always_comb begin
    mul_a = index_pt_q;
    mul_b = MulW'(quarter_q);
    if (gain_low_slot) mul_a = cordic_x[GainLowW-1:0];
    if (gain_high_slot) mul_a = MulW'(cordic_x[MhtXyW-2:GainLowW]);
    if (gain_low_slot || gain_high_slot) mul_b = MulW'(CordicGain);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_low_q   <= 1'b0;
      product_high_q  <= 1'b0;
      product_axis_q  <= 1'b0;
      product_sub_q   <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
    end else begin
      product_valid_q <= quarter_valid_q;
      product_low_q   <= gain_low_slot;
      product_high_q  <= gain_high_slot;
      product_axis_q  <= quarter_axis_q;
      product_sub_q   <= quarter_valid_q && quarter_sub_q;
      product_first_q <= quarter_first_q;
      product_last_q  <= quarter_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= mul_a * mul_b;
  end

  // MHT X AND Y
  // One adder serves both sums on alternate cycles and adds the two gain
  // products in a free cycle. The final sums are kept as MHX and MHY, and the
  // y sum of the last jet starts the CORDIC.
  logic signed [AccW-1:0] mht_x_sum_q;
  logic signed [AccW-1:0] mht_y_sum_q;
  logic signed [AccW-1:0] acc_base;
  logic [AccW-1:0] acc_term;
  logic signed [AccW-1:0] acc_sum;
  logic [GainLowW:0] gain_low_q;
  logic [GainSumW-1:0] gain_sum_q;
  logic gain_ready_q;
  logic [MhtW-1:0] mht;

  always_comb begin
    if (product_high_q) acc_base = AccW'(gain_low_q);
    else if (product_first_q) acc_base = '0;
    else if (product_axis_q) acc_base = mht_y_sum_q;
    else acc_base = mht_x_sum_q;
  end

  assign acc_term = product_sub_q ? ~AccW'(product_q) : AccW'(product_q);
  assign acc_sum = acc_base + $signed(acc_term) + AccW'(product_sub_q);
  assign mht = gain_sum_q[GainSumW-1:MhtW] != '0 ? '1 : gain_sum_q[MhtW-1:0];

  // The running sums and the low gain product feed the adder, so they are
  // reset: a clear merged into the adder must never meet an unknown value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mht_x_sum_q <= '0;
      mht_y_sum_q <= '0;
      gain_low_q  <= '0;
    end else begin
      if (product_valid_q && !product_axis_q) mht_x_sum_q <= acc_sum;
      if (product_valid_q && product_axis_q) mht_y_sum_q <= acc_sum;
      if (product_low_q) gain_low_q <= (GainLowW + 1)'(product_q[ProductW-1:GainLowW]) + GainRound;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q && product_last_q && !product_axis_q) begin
      mht_x_q <= MhtXyW'(acc_sum >>> MhtShift);
    end
    if (product_valid_q && product_last_q && product_axis_q) begin
      mht_y_q <= MhtXyW'(acc_sum >>> MhtShift);
    end
    if (product_high_q) gain_sum_q <= acc_sum[GainSumShift+:GainSumW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_start_q <= 1'b0;
      gain_ready_q   <= 1'b0;
    end else begin
      cordic_start_q <= product_valid_q && product_last_q && product_axis_q;
      gain_ready_q   <= product_high_q;
    end
  end

  // FRAME SEQUENCE
  // Steps count the cycles from the event record. The strobe and the first
  // read leave in the same step, so jet word 1 follows the strobe.
  localparam int unsigned StartStep = JetDecisionCycle - JetEventCycle - 1;
  localparam int unsigned JetStep = StartStep + 1;
  localparam int unsigned SumsStep = JetStep + NumJets;
  localparam int unsigned LastStep = SumsStep + 1;
  localparam int unsigned StepW = $clog2(LastStep + 1);

  logic [StepW-1:0] step_q;
  logic read_bank_q;
  logic [JetIndexW-1:0] read_index;
  jet_evt_t evt_q;

  assign store_read  = step_q >= StepW'(StartStep) && step_q < StepW'(SumsStep - 1);
  assign read_index  = JetIndexW'(step_q - StepW'(StartStep));
  assign store_raddr = {read_bank_q, read_index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= '0;
      read_bank_q <= 1'b0;
    end else if (evt_valid_i) begin
      step_q      <= StepW'(1);
      read_bank_q <= bank_q;
    end else if (step_q == StepW'(LastStep)) begin
      step_q <= '0;
    end else if (step_q != '0) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_valid_i) evt_q <= evt_i;
  end

  // OUTPUT REGISTERS
  jet_sums_word_t sums_word;
  jet_mht_word_t  mht_word;

  always_comb begin
    sums_word         = '0;
    sums_word.ht_jets = ht_jets_q;
    sums_word.mht_phi = mht_phi;
    sums_word.mht     = mht;
    sums_word.ht      = ht_q;
    mht_word.mht_y    = mht_y_q;
    mht_word.mht_x    = mht_x_q;
  end

  // Cleared at a clock edge, not at once, because the frame record and word reach
  // the capture frame buffers within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_start_o <= 1'b0;
      frame_evt_o   <= '0;
      word_o        <= '0;
      word_valid_o  <= 1'b0;
    end else begin
      frame_start_o <= step_q == StepW'(StartStep);
      if (step_q == StepW'(StartStep)) frame_evt_o <= evt_q;
      word_valid_o <= step_q >= StepW'(JetStep) && step_q <= StepW'(LastStep);
      if (step_q >= StepW'(JetStep) && step_q < StepW'(SumsStep)) word_o <= store_rdata;
      else if (step_q == StepW'(SumsStep)) word_o <= sums_word;
      else if (step_q == StepW'(LastStep)) word_o <= mht_word;
      else word_o <= '0;
    end
  end

  // SCHEDULE CHECKS
  // The records kept here feed assertions only.
  logic sums_ready_q;  // MHT not yet sent
  logic last_valid_q;  // previous close had a jet
  logic [JetIndexW-1:0] last_index_q;
  logic [JetNumW-1:0] jet_num_q;
  logic signed [LimitW-1:0] phi_wide;
  logic signed [LimitW-1:0] half_wide;

  assign phi_wide  = LimitW'($signed(jet_i.phi));
  assign half_wide = $signed(LimitW'(Half));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_ready_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_index_q <= LastIndex;
      jet_num_q    <= '0;
    end else begin
      if (gain_ready_q) sums_ready_q <= 1'b1;
      else if (step_q == StepW'(LastStep)) sums_ready_q <= 1'b0;
      if (jet_close_i) begin
        last_valid_q <= jet_i.valid;
        last_index_q <= jet_index_i;
        jet_num_q    <= (jet_index_i == '0 ? '0 : jet_num_q) + JetNumW'(jet_i.valid);
      end
    end
  end

  `GPF_ASSERT_INIT(StoreFitsMacro, StoreDepth <= 64 && StoreAddrW == JetIndexW + 1)
  `GPF_ASSERT(ClosesApart, !(jet_close_i && (close_q || index_q)))
  `GPF_ASSERT(CloseStageOnClose, close_q == $past(jet_close_i))
  `GPF_ASSERT(ClosesInOrder, !jet_close_i || jet_index_i == last_index_q + 1'b1)
  `GPF_ASSERT(JetsFillInOrder, !(jet_close_i && jet_i.valid && jet_index_i != '0 && !last_valid_q))
  `GPF_ASSERT(JetPhiInRange,
              !(jet_close_i && jet_i.valid) || (phi_wide >= -half_wide && phi_wide < half_wide))
  `GPF_ASSERT(EventAfterCloses, !evt_valid_i || last_index_q == LastIndex)
  `GPF_ASSERT(EventJetCount, !evt_valid_i || evt_i.jets == jet_num_q)
  `GPF_ASSERT(EventWhileIdle, !evt_valid_i || step_q == '0)
  `GPF_ASSERT(SumsReadyInTime, step_q != StepW'(SumsStep) || sums_ready_q)
  `GPF_ASSERT(GainOnceAFrame, !(gain_ready_q && sums_ready_q))
  `GPF_ASSERT_KNOWN(FrameStartKnown, frame_start_o)
  `GPF_ASSERT_KNOWN(WordValidKnown, word_valid_o)
  `GPF_COVER(EmptyEvent, evt_valid_i && evt_i.jets == '0)
  `GPF_COVER(FullEvent, evt_valid_i && evt_i.jets == JetNumW'(NumJets))
  `GPF_COVER(HtAllJets, close_q && close_last_q && ht_count == JetNumW'(NumJets))
  `GPF_COVER(EtaAtLimit, jet_close_i && ht_in && (eta_wide == eta_limit || eta_wide == -eta_limit))
  `GPF_COVER(PtAtThreshold, jet_close_i && ht_in && jet_i.pt == jet_cfg_i.ht_threshold)
  `GPF_COVER(GainLowWaits, low_wait_q)
  `GPF_COVER(GainHighWaits, high_wait_q && quarter_valid_q)

endmodule
