// Weights the arbiter lanes and holds them for the PUPPI depth.
`include "gpf_assert.svh"

module gpf_puppi_weight
  import gpf_pkg::*;
  import gpf_puppi_tables_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  slot_t                                    slot_i,
    input  lane_t     [ NumLanes-1:0]                lane_i,
    input  evt_desc_t                                desc_i,
    input  logic      [  NumSets-1:0][NumTracks-1:0] pv_i,
    input  logic      [NumSlices-1:0][ConePartW-1:0] part_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                     cfg_i,         // band and weight fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     commit_now_i,
    output slot_t                                    slot_o,
    output lane_t     [ NumLanes-1:0]                lane_o,
    output evt_desc_t                                desc_o
);

  localparam int unsigned Depth = PuppiOutCycle - ArbiterOutCycle;
  localparam int unsigned SetW = $bits(desc_i.set);
  localparam int unsigned LanesW = NumLanes * $bits(lane_t);
  localparam int unsigned NumBanks = (LanesW + WordW - 1) / WordW;
  localparam int unsigned AddrW = $clog2(WindowSlots);
  localparam logic [WeightW-1:0] FullWeight = WeightW'(256);

  // The timer, the read sequencer, the RAM read and the output register each
  // take one cycle, so the timer is armed with the depth minus four.
  localparam int unsigned StartDelay = Depth - 4;
  localparam int unsigned DelayW = $clog2(StartDelay + 1);

  // CHARGED WEIGHTS
  logic in_first;
  logic pv;
  lane_t [NumLanes-1:0] lane_weighted;

  assign in_first = slot_i.active & slot_i.first;
  assign pv = pv_i[desc_i.set][lane_i[0].cand.index[TrkSlotW-1:0]];

  always_comb begin
    lane_weighted = lane_i;
    lane_weighted[0].cand.pv = pv;
    lane_weighted[0].cand.weight = pv ? FullWeight : '0;
  end

  // DELAY BUFFER
  // Slot s of event k is read 30 cycles after it is written and is rewritten
  // by event k+1 48 cycles after, so one window of entries is enough.
  logic rd_active_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [NumBanks*WordW-1:0] wr_word;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks*WordW-1:0] rd_word;  // padding above the lanes
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_word = (NumBanks * WordW)'(lane_weighted);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    gpf_ram_1r1w #(
        .Depth(WindowSlots),
        .Width(WordW)
    ) u_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (slot_i.active),
        .waddr_i(slot_i.slot[AddrW-1:0]),
        .wdata_i(wr_word[b*WordW+:WordW]),
        .re_i   (rd_active_q),
        .raddr_i(rd_slot_q[AddrW-1:0]),
        .rdata_o(rd_word[b*WordW+:WordW])
    );
  end

  // OUTPUT TIMER
  logic armed_q;
  logic [DelayW-1:0] delay_q;
  logic start;

  assign start = armed_q && delay_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      delay_q <= '0;
    end else if (in_first) begin
      armed_q <= 1'b1;
      delay_q <= DelayW'(StartDelay);
    end else if (armed_q) begin
      if (delay_q == '0) armed_q <= 1'b0;
      else delay_q <= delay_q - 1'b1;
    end
  end

  // READ SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_slot_q   <= '0;
    end else if (start) begin
      rd_active_q <= 1'b1;
      rd_slot_q   <= '0;
    end else if (rd_active_q) begin
      if (rd_slot_q == SlotW'(WindowSlots - 1)) rd_active_q <= 1'b0;
      rd_slot_q <= rd_slot_q + 1'b1;
    end
  end

  slot_t read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
    end else begin
      read_slot_q.active <= rd_active_q;
      read_slot_q.first  <= rd_active_q && rd_slot_q == '0;
      read_slot_q.last   <= rd_active_q && rd_slot_q == SlotW'(WindowSlots - 1);
      read_slot_q.slot   <= rd_slot_q;
    end
  end

  // DESCRIPTOR
  // The built count is final only on the last window slot.
  evt_desc_t desc_q;
  logic [CountW-1:0] built_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q  <= '0;
      built_q <= '0;
    end else begin
      if (in_first) desc_q <= desc_i;
      if (slot_i.active && slot_i.last) built_q <= desc_i.built;
    end
  end

  // NEUTRAL CONFIGURATION
  // Band limits switch as the token's first slot enters. The median and the
  // reciprocal RMS are held as a next copy and switch when that slot reaches
  // the stage that uses them, so the previous event finishes on the old ones.
  localparam int unsigned BandW = $clog2(NumBands);
  localparam int unsigned RmsW = 16;
  localparam int unsigned InvW = RmsW + 1;
  localparam int unsigned LeadW = $clog2(RmsW);
  localparam cfg_t CfgReset = cfg_default();

  // Reset values of the reciprocal copy, evaluated at elaboration only
  function automatic logic [NumBands-1:0][InvW-1:0] inv_reset(logic [NumBands-1:0][RmsW-1:0] rms);
    logic [NumBands-1:0][InvW-1:0] inv;
    for (int band = 0; band < NumBands; band++) begin
      int unsigned lead = 0;
      for (int b = 0; b < RmsW; b++) begin
        if (rms[band][b]) lead = b;
      end
      inv[band] = (rms[band] == '0) ? '0 : InvW'((64'(1) << (lead + RmsW)) / 64'(rms[band]));
    end
    return inv;
  endfunction

  function automatic logic [NumBands-1:0][LeadW-1:0] lead_reset(logic [NumBands-1:0][RmsW-1:0] rms);
    logic [NumBands-1:0][LeadW-1:0] lead;
    lead = '0;
    for (int band = 0; band < NumBands; band++) begin
      for (int b = 0; b < RmsW; b++) begin
        if (rms[band][b]) lead[band] = LeadW'(b);
      end
    end
    return lead;
  endfunction

  function automatic logic [NumBands-1:0] flat_reset(logic [NumBands-1:0][RmsW-1:0] rms);
    logic [NumBands-1:0] flat;
    for (int band = 0; band < NumBands; band++) flat[band] = rms[band] == '0;
    return flat;
  endfunction

  localparam logic [NumBands-1:0][InvW-1:0] InvReset = inv_reset(CfgReset.rms);
  localparam logic [NumBands-1:0][LeadW-1:0] LeadReset = lead_reset(CfgReset.rms);
  localparam logic [NumBands-1:0] FlatReset = flat_reset(CfgReset.rms);

  logic load;
  logic signed [EtaW-1:0] center_eta_q;
  logic [NumBands-2:0][BandEdgeW-1:0] band_edge_q;
  logic [NumBands-1:0][RmsW-1:0] median_next_q;

  assign load = commit_now_i | (in_first & desc_i.commit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      center_eta_q  <= CfgReset.center_eta;
      band_edge_q   <= CfgReset.band_edge;
      median_next_q <= CfgReset.median;
    end else if (load) begin
      center_eta_q  <= cfg_i.center_eta;
      band_edge_q   <= cfg_i.band_edge;
      median_next_q <= cfg_i.median;
    end
  end

  logic recip_busy;
  logic [NumBands-1:0][InvW-1:0] recip_inv;
  logic [NumBands-1:0][LeadW-1:0] recip_lead;
  logic [NumBands-1:0] recip_zero;

  gpf_puppi_recip #(
      .RmsW(RmsW)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(load),
      .rms_i  (cfg_i.rms),
      .busy_o (recip_busy),
      .inv_o  (recip_inv),
      .lead_o (recip_lead),
      .zero_o (recip_zero)
  );

  // NEUTRAL STAGES
  // Stage n holds the neutral that entered n cycles ago. The cone partial
  // sums of a slot arrive with it at stage ConeStage.
  localparam int unsigned ConeStage = ConeOutCycle - ArbiterOutCycle;
  localparam int unsigned MedianStage = ConeStage + 7;
  localparam int unsigned LastStage = Depth - 1;
  localparam int unsigned RatioStage = LastStage - 6;
  localparam int unsigned GlobalW = EtaW + 1;
  localparam int unsigned PairSumW = ConePartW + 1;
  localparam int unsigned ZerosW = $clog2(ConeSumW);
  localparam int unsigned ExpTermW = 22;
  localparam int unsigned AlphaSumW = 24;
  localparam int unsigned ExcessW = AlphaW + 1;
  localparam int unsigned RatioW = 2 * RmsW;
  localparam int unsigned ScaledW = PtW + WeightW;
  localparam logic signed [AlphaSumW-1:0] AlphaBias = AlphaSumW'(AlphaOffsetQ16 + 128);

  typedef struct packed {
    logic             valid;
    logic             token;      // first slot of an event with the commit token
    logic [BandW-1:0] band;
    logic [PtW-1:0]   remainder;
  } neutral_t;

  function automatic logic [ZerosW-1:0] leading_zeros(logic [ConeSumW-1:0] value);
    logic [ZerosW-1:0] count;
    count = '0;
    for (int b = 0; b < ConeSumW; b++) begin
      if (value[b]) count = ZerosW'(ConeSumW - 1 - b);
    end
    return count;
  endfunction

  neutral_t stage_q[1:LastStage];

  // GLOBAL ETA AND BAND
  logic signed [LocalW-1:0] eta_q;
  logic signed [GlobalW-1:0] global_q;
  logic [GlobalW-1:0] magnitude_q;
  logic [BandW-1:0] band;

  always_comb begin
    if (magnitude_q < GlobalW'(band_edge_q[0])) band = 2'd0;
    else if (magnitude_q < GlobalW'(band_edge_q[1])) band = 2'd1;
    else if (magnitude_q < GlobalW'(band_edge_q[2])) band = 2'd2;
    else band = 2'd3;
  end

  always_ff @(posedge clk_i) begin
    eta_q       <= lane_i[1].cand.eta;
    global_q    <= GlobalW'(eta_q) + GlobalW'(center_eta_q);
    magnitude_q <= global_q < 0 ? GlobalW'(-global_q) : GlobalW'(global_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 1; n <= LastStage; n++) stage_q[n] <= '0;
    end else begin
      stage_q[1].valid     <= slot_i.active & lane_i[1].valid;
      stage_q[1].token     <= in_first & desc_i.commit;
      stage_q[1].band      <= '0;
      stage_q[1].remainder <= lane_i[1].cand.pt;
      for (int n = 2; n <= LastStage; n++) stage_q[n] <= stage_q[n-1];
      stage_q[4].band <= band;
    end
  end

  // CONE SUM
  logic [PairSumW-1:0] half_q[2];
  logic [ConeSumW-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    half_q[0] <= PairSumW'(part_i[0]) + PairSumW'(part_i[1]);
    half_q[1] <= PairSumW'(part_i[2]) + PairSumW'(part_i[3]);
    sum_q     <= ConeSumW'(half_q[0]) + ConeSumW'(half_q[1]);
  end

  // LOG OF THE SUM
  logic [ConeSumW-1:0] lead_sum_q;
  logic [ZerosW-1:0] lead_zeros_q;
  logic [TableIndexW-1:0] fraction_q;
  logic [ZerosW-1:0] exponent_q;
  logic [LnW-1:0] ln_q;
  logic [ExpTermW-1:0] exp_term_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ConeSumW-1:0] sum_norm;  // nine bits below the leading one used
  logic signed [AlphaSumW-1:0] alpha_sum;  // bits below 2^8 dropped
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AlphaW-1:0] alpha_q;
  logic [ConeStage+6:ConeStage+3] empty_q;  // no PV track in the cone

  assign sum_norm  = lead_sum_q << lead_zeros_q;
  assign alpha_sum = AlphaSumW'(exp_term_q) + AlphaSumW'(ln_q) + AlphaBias;

  always_ff @(posedge clk_i) begin
    lead_sum_q   <= sum_q;
    lead_zeros_q <= leading_zeros(sum_q);
    fraction_q   <= sum_norm[ConeSumW-2-:TableIndexW];
    exponent_q   <= ZerosW'(ConeSumW - 1) - lead_zeros_q;
    ln_q         <= ln_entry(fraction_q);
    exp_term_q   <= ExpTermW'(exponent_q) * ExpTermW'(LnTwoQ16);
    alpha_q      <= alpha_sum[AlphaW+7:8];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= '0;
    end else begin
      empty_q[ConeStage+3] <= sum_q == '0;
      empty_q[ConeStage+4] <= empty_q[ConeStage+3];
      empty_q[ConeStage+5] <= empty_q[ConeStage+4];
      empty_q[ConeStage+6] <= empty_q[ConeStage+5];
    end
  end

  // MEDIAN
  logic median_take;
  logic [NumBands-1:0][RmsW-1:0] median_q;
  logic [NumBands-1:0][RmsW-1:0] median_use;
  logic signed [ExcessW-1:0] excess;

  assign median_take = stage_q[MedianStage-1].token;
  assign median_use = median_take ? median_next_q : median_q;
  assign excess = ExcessW'(alpha_q) - ExcessW'($signed(median_use[stage_q[MedianStage-1].band]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) median_q <= CfgReset.median;
    else if (commit_now_i) median_q <= cfg_i.median;
    else if (median_take) median_q <= median_next_q;
  end

  // The slot waits here for the reciprocal sequence of its event, which
  // starts as the token's first slot enters the unit.
  logic [RatioStage-1:MedianStage] above_q;  // alpha above the median, sum nonzero
  logic [RmsW-1:0] excess_q[MedianStage:RatioStage-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else begin
      above_q[MedianStage] <= !empty_q[ConeStage+6] && !excess[ExcessW-1] && excess != '0;
      for (int n = MedianStage + 1; n < RatioStage; n++) above_q[n] <= above_q[n-1];
    end
  end

  always_ff @(posedge clk_i) begin
    excess_q[MedianStage] <= excess[RmsW-1:0];
    for (int n = MedianStage + 1; n < RatioStage; n++) excess_q[n] <= excess_q[n-1];
  end

  // RECIPROCAL RMS
  logic ratio_take;
  logic apply_q;  // an immediate commit waits for its sequence
  logic [NumBands-1:0][InvW-1:0] inv_q;
  logic [NumBands-1:0][LeadW-1:0] lead_q;
  logic [NumBands-1:0] flat_q;
  logic [InvW-1:0] inv;
  logic [LeadW-1:0] lead;
  logic flat;
  logic [BandW-1:0] ratio_band;

  assign ratio_take = stage_q[RatioStage-1].token;
  assign ratio_band = stage_q[RatioStage-1].band;
  assign inv = ratio_take ? recip_inv[ratio_band] : inv_q[ratio_band];
  assign lead = ratio_take ? recip_lead[ratio_band] : lead_q[ratio_band];
  assign flat = ratio_take ? recip_zero[ratio_band] : flat_q[ratio_band];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
      inv_q   <= InvReset;
      lead_q  <= LeadReset;
      flat_q  <= FlatReset;
    end else begin
      if (commit_now_i) apply_q <= 1'b1;
      else if (!recip_busy) apply_q <= 1'b0;
      if ((apply_q && !recip_busy) || ratio_take) begin
        inv_q  <= recip_inv;
        lead_q <= recip_lead;
        flat_q <= recip_zero;
      end
    end
  end

  // PROBABILITY INDEX
  logic [RatioW-1:0] ratio_q;
  logic [LeadW-1:0] ratio_lead_q;
  logic [LeadW-1:0] index_lead_q;
  logic [RatioW:0] rounded_q;
  logic [RatioW:0] index_full;
  logic [TableIndexW-1:0] index_q;
  logic [WeightW-1:0] prob_q;
  logic [RatioStage+3:RatioStage] above_late_q;
  logic [RatioStage+3:RatioStage] full_q;  // weight 256 by rms = 0 or i >= 512

  assign index_full = rounded_q >> (32'(index_lead_q) + TableIndexW);

  // An inv of exactly 2^16 (rms a power of two) leaves the low bits zero, so
  // the 16x16 multiply of the low bits is replaced by a shift.
  always_ff @(posedge clk_i) begin
    ratio_q      <= inv[InvW-1] ? {excess_q[RatioStage-1], RmsW'(0)} :
        excess_q[RatioStage-1] * inv[InvW-2:0];
    ratio_lead_q <= lead;
    rounded_q <= (RatioW + 1)'(ratio_q) + ((RatioW + 1)'(1) << (ratio_lead_q + 8));
    index_lead_q <= ratio_lead_q;
    index_q <= index_full[TableIndexW-1:0];
    prob_q <= prob_entry(index_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_late_q <= '0;
      full_q       <= '0;
    end else begin
      above_late_q[RatioStage] <= above_q[RatioStage-1];
      full_q[RatioStage]       <= flat;
      for (int n = RatioStage + 1; n <= RatioStage + 3; n++) begin
        above_late_q[n] <= above_late_q[n-1];
        full_q[n]       <= full_q[n-1];
      end
      full_q[RatioStage+2] <= full_q[RatioStage+1] || index_full[RatioW:TableIndexW] != '0;
    end
  end

  // WEIGHT AND WEIGHTED PT
  logic [WeightW-1:0] weight_q;
  logic [WeightW-1:0] scaled_weight_q;
  logic [WeightW-1:0] out_weight_q;
  logic [ScaledW-1:0] scaled_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ScaledW:0] out_rounded;  // bits 23:8 used
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PtW-1:0] out_pt_q;

  assign out_rounded = (ScaledW + 1)'(scaled_q) + (ScaledW + 1)'(128);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q        <= '0;
      scaled_weight_q <= '0;
      out_weight_q    <= '0;
      scaled_q        <= '0;
      out_pt_q        <= '0;
    end else begin
      if (!above_late_q[RatioStage+3]) weight_q <= '0;
      else if (full_q[RatioStage+3]) weight_q <= FullWeight;
      else weight_q <= prob_q;
      scaled_weight_q <= weight_q;
      scaled_q        <= stage_q[LastStage-2].remainder * weight_q;
      out_weight_q    <= scaled_weight_q;
      out_pt_q        <= out_rounded[PtW+7:8];
    end
  end

  // OUTPUT REGISTERS
  lane_t [NumLanes-1:0] lane_read;

  assign lane_read = rd_word[LanesW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o <= '0;
      lane_o <= '0;
      desc_o <= '0;
    end else begin
      slot_o <= read_slot_q;
      for (int l = 0; l < NumLanes; l++) begin
        lane_o[l].valid <= read_slot_q.active & lane_read[l].valid;
        lane_o[l].cand  <= lane_read[l].cand;
      end
      lane_o[1].cand.pt     <= out_pt_q;
      lane_o[1].cand.weight <= out_weight_q;
      if (read_slot_q.active && read_slot_q.first) desc_o <= desc_q;
      if (read_slot_q.active && read_slot_q.last) desc_o.built <= built_q;
    end
  end

  // ASSERTIONS
  `GPF_ASSERT_INIT(BufferFits, NumBanks * WordW >= LanesW)
  `GPF_ASSERT(InSetInRange, slot_i.active |-> desc_i.set < SetW'(NumSets))
  `GPF_ASSERT_STREAM(In, slot_i, WindowSlots - 1)
  `GPF_ASSERT(ChargedSlotsOnly,
              slot_i.active && lane_i[0].valid |-> slot_i.slot < SlotW'(NumTracks))
  `GPF_ASSERT(OneEventInFlight, in_first |-> !armed_q)
  `GPF_ASSERT(WindowsApart, start |-> !rd_active_q)
  `GPF_ASSERT_STREAM(Out, slot_o, WindowSlots - 1)
  `GPF_ASSERT_KNOWN(SlotKnown, slot_o)
  `GPF_ASSERT_INIT(StagesFit, RatioStage > MedianStage + 1)
  `GPF_ASSERT(RecipDone, ratio_take |-> !recip_busy)
  `GPF_ASSERT(NeutralAligned, read_slot_q.active |-> stage_q[LastStage].valid == lane_read[1].valid)
  `GPF_ASSERT(NeutralOnLane1, slot_i.active && lane_i[1].valid |-> lane_i[1].cand.pv == 1'b0)
  `GPF_ASSERT_KNOWN(WeightKnown, {out_pt_q, out_weight_q})

endmodule
