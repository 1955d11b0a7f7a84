// Forms output candidate words and sort keys, and picks the survivors of both output streams.
`include "gpf_assert.svh"

module gpf_packer
  import gpf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  slot_t                       slot_i,
    input  lane_t        [NumLanes-1:0] lane_i,
    input  evt_desc_t                   desc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        cfg_i,             // geometry and suppression fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  pup_cfg_t                    pup_cfg_i,
    input  logic                        commit_now_i,
    output slot_t                       slot_o,
    output sort_item_t   [NumLanes-1:0] item_o,
    output evt_desc_t                   desc_o,
    output logic         [NumLanes-1:0] pup_valid_o,       // PUPPI survivors of item_o
    output logic         [  CountW-1:0] pup_suppressed_o,
    output hist_record_t                hist_record_o
);

  localparam int unsigned SumEtaW = EtaW + 1;
  localparam int unsigned SumPhiW = PhiW + 1;
  localparam int unsigned SumZ0W = Z0W + 1;
  localparam int unsigned SetW = $bits(desc_i.set);
  localparam logic signed [SumPhiW-1:0] PhiHigh = SumPhiW'(PhiHalfTurn);
  localparam logic signed [SumPhiW-1:0] PhiLow = -SumPhiW'(PhiHalfTurn);
  localparam logic signed [SumPhiW-1:0] PhiStep = SumPhiW'(PhiTurn);
  localparam logic [OutPtW-1:0] OutPtMax = '1;
  localparam logic [7:0] OutWeightMax = '1;
  localparam int unsigned PvCountW = $clog2(NumCharged + 1);
  localparam cfg_t CfgReset = cfg_default();
  localparam pup_cfg_t PupCfgReset = pup_cfg_default();

  // ACTIVE CONFIGURATION
  logic in_first;
  logic load;
  logic signed [EtaW-1:0] center_eta_q;
  logic signed [PhiW-1:0] center_phi_q;
  logic chs_enable_q;
  logic [WeightW-1:0] weight_threshold_q;
  logic [NumClasses-1:0][OutPtW-1:0] pt_threshold_q;
  pup_cfg_t pup_cfg_q;

  assign in_first = slot_i.active & slot_i.first;
  assign load = commit_now_i | (in_first & desc_i.commit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      center_eta_q       <= CfgReset.center_eta;
      center_phi_q       <= CfgReset.center_phi;
      chs_enable_q       <= CfgReset.chs_enable;
      weight_threshold_q <= CfgReset.weight_threshold;
      pt_threshold_q     <= CfgReset.pt_threshold;
      pup_cfg_q          <= PupCfgReset;
    end else if (load) begin
      center_eta_q       <= cfg_i.center_eta;
      center_phi_q       <= cfg_i.center_phi;
      chs_enable_q       <= cfg_i.chs_enable;
      weight_threshold_q <= cfg_i.weight_threshold;
      pt_threshold_q     <= cfg_i.pt_threshold;
      pup_cfg_q          <= pup_cfg_i;
    end
  end

  // The first slot of the token's event already uses the new geometry.
  logic signed [EtaW-1:0] center_eta;
  logic signed [PhiW-1:0] center_phi;

  assign center_eta = load ? cfg_i.center_eta : center_eta_q;
  assign center_phi = load ? cfg_i.center_phi : center_phi_q;

  // DESCRIPTOR
  evt_desc_t desc_q;

  // The built count grows over the window and is final on its last slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_q <= '0;
    else if (in_first) desc_q <= desc_i;
    else if (slot_i.active) desc_q.built <= desc_i.built;
  end

  // SUMS
  slot_t sum_slot_q;
  lane_t [NumLanes-1:0] sum_lane_q;
  logic [PtW-1:0] sum_pt_q[NumLanes];
  logic signed [SumEtaW-1:0] sum_eta_q[NumLanes];
  logic signed [SumPhiW-1:0] sum_phi_q[NumLanes];
  logic signed [Z0W-1:0] sum_z0_q[NumLanes];
  logic [PtW:0] pt_round[NumLanes];
  logic signed [SumZ0W-1:0] z0_round[NumLanes];

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      pt_round[l] = (PtW + 1)'(lane_i[l].cand.pt) + 1'b1;
      z0_round[l] = SumZ0W'($signed(lane_i[l].cand.z0)) + SumZ0W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_slot_q <= '0;
      sum_lane_q <= '0;
      for (int l = 0; l < NumLanes; l++) begin
        sum_pt_q[l]  <= '0;
        sum_eta_q[l] <= '0;
        sum_phi_q[l] <= '0;
        sum_z0_q[l]  <= '0;
      end
    end else begin
      sum_slot_q <= slot_i;
      for (int l = 0; l < NumLanes; l++) begin
        sum_lane_q[l].valid <= slot_i.active & lane_i[l].valid;
        sum_lane_q[l].cand <= lane_i[l].cand;
        sum_pt_q[l] <= pt_round[l][PtW:1];
        sum_eta_q[l] <= SumEtaW'($signed(lane_i[l].cand.eta)) + SumEtaW'(center_eta);
        sum_phi_q[l] <= SumPhiW'($signed(lane_i[l].cand.phi)) + SumPhiW'(center_phi);
        sum_z0_q[l] <= z0_round[l][SumZ0W-1:1];
      end
    end
  end

  // LIMITS
  slot_t lim_slot_q;
  lane_t [NumLanes-1:0] lim_lane_q;
  logic [OutPtW-1:0] lim_pt_q[NumLanes];
  logic signed [EtaW-1:0] lim_eta_q[NumLanes];
  logic signed [PhiW-1:0] lim_phi_q[NumLanes];
  logic signed [OutZ0W-1:0] lim_z0_q[NumLanes];
  logic [7:0] lim_weight_q[NumLanes];
  logic [OutPtW-1:0] pt_limited[NumLanes];
  logic signed [EtaW-1:0] eta_limited[NumLanes];
  logic signed [SumPhiW-1:0] phi_wrapped[NumLanes];
  logic signed [OutZ0W-1:0] z0_limited[NumLanes];
  logic [7:0] weight_limited[NumLanes];

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      pt_limited[l] = |sum_pt_q[l][PtW-1:OutPtW] ? OutPtMax : sum_pt_q[l][OutPtW-1:0];

      if (sum_eta_q[l][SumEtaW-1] == sum_eta_q[l][EtaW-1]) eta_limited[l] = sum_eta_q[l][EtaW-1:0];
      else eta_limited[l] = {sum_eta_q[l][SumEtaW-1], {(EtaW - 1) {~sum_eta_q[l][SumEtaW-1]}}};

      if (sum_phi_q[l] >= PhiHigh) phi_wrapped[l] = sum_phi_q[l] - PhiStep;
      else if (sum_phi_q[l] < PhiLow) phi_wrapped[l] = sum_phi_q[l] + PhiStep;
      else phi_wrapped[l] = sum_phi_q[l];

      if (sum_z0_q[l][Z0W-1:OutZ0W-1] == '0 || sum_z0_q[l][Z0W-1:OutZ0W-1] == '1) begin
        z0_limited[l] = sum_z0_q[l][OutZ0W-1:0];
      end else begin
        z0_limited[l] = {sum_z0_q[l][Z0W-1], {(OutZ0W - 1) {~sum_z0_q[l][Z0W-1]}}};
      end

      weight_limited[l] = sum_lane_q[l].cand.weight[WeightW-1] ? OutWeightMax
                                                                : sum_lane_q[l].cand.weight[7:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lim_slot_q <= '0;
      lim_lane_q <= '0;
      for (int l = 0; l < NumLanes; l++) begin
        lim_pt_q[l]     <= '0;
        lim_eta_q[l]    <= '0;
        lim_phi_q[l]    <= '0;
        lim_z0_q[l]     <= '0;
        lim_weight_q[l] <= '0;
      end
    end else begin
      lim_slot_q <= sum_slot_q;
      lim_lane_q <= sum_lane_q;
      for (int l = 0; l < NumLanes; l++) begin
        lim_pt_q[l]     <= pt_limited[l];
        lim_eta_q[l]    <= eta_limited[l];
        lim_phi_q[l]    <= phi_wrapped[l][PhiW-1:0];
        lim_z0_q[l]     <= z0_limited[l];
        lim_weight_q[l] <= weight_limited[l];
      end
    end
  end

  // SUPPRESSION AND WORDS
  slot_t sel_slot_q;
  sort_item_t [NumLanes-1:0] sel_item_q;
  logic [NumLanes-1:0] sel_suppressed_q;
  logic [NumLanes-1:0] sel_pup_valid_q;
  logic [NumLanes-1:0] sel_pup_suppressed_q;
  logic sel_pv_q;
  sort_item_t [NumLanes-1:0] item;
  logic [NumLanes-1:0] suppress;
  logic [NumLanes-1:0] pup_keep;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      pf_cand_t cand;  // pt, position and z0 come from the limit stage
      /* verilator lint_on UNUSEDSIGNAL */
      logic charged;
      charged_type_t charged_bits;
      neutral_type_t neutral_bits;

      cand = lim_lane_q[l].cand;
      charged = cand.id >= PidHadronNeg;

      charged_bits = '0;
      charged_bits.pv = cand.pv;
      charged_bits.quality = cand.quality;
      charged_bits.d0 = cand.d0;
      charged_bits.z0 = lim_z0_q[l];

      neutral_bits = '0;
      neutral_bits.quality = cand.quality;
      neutral_bits.weight = lim_weight_q[l];

      suppress[l] = lim_pt_q[l] == '0 || lim_pt_q[l] < pt_threshold_q[pt_class(cand.id)] ||
          (charged && chs_enable_q && !cand.pv) || (!charged && cand.weight < weight_threshold_q);

      // Charged candidates off the primary vertex never enter the PUPPI stream.
      pup_keep[l] = lim_pt_q[l] != '0 && lim_pt_q[l] >= pup_cfg_q.pt_threshold[pt_class(cand.id)] &&
          (charged ? cand.pv : cand.weight >= pup_cfg_q.weight_threshold);

      item[l].valid = lim_lane_q[l].valid & ~suppress[l];
      item[l].key = {lim_pt_q[l], ~cand.id, ~cand.index};
      item[l].word.type_bits = charged ? TypeW'(charged_bits) : TypeW'(neutral_bits);
      item[l].word.id = cand.id;
      item[l].word.phi = lim_phi_q[l];
      item[l].word.eta = lim_eta_q[l];
      item[l].word.pt = lim_pt_q[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_slot_q           <= '0;
      sel_item_q           <= '0;
      sel_suppressed_q     <= '0;
      sel_pup_valid_q      <= '0;
      sel_pup_suppressed_q <= '0;
      sel_pv_q             <= 1'b0;
    end else begin
      sel_slot_q <= lim_slot_q;
      sel_item_q <= item;
      sel_pv_q <= lim_lane_q[0].valid && lim_lane_q[0].cand.id >= PidHadronNeg &&
          lim_lane_q[0].cand.pv;
      for (int l = 0; l < NumLanes; l++) begin
        sel_suppressed_q[l]     <= lim_lane_q[l].valid & suppress[l];
        sel_pup_valid_q[l]      <= lim_lane_q[l].valid & pup_keep[l];
        sel_pup_suppressed_q[l] <= lim_lane_q[l].valid & ~pup_keep[l];
      end
    end
  end

  // OUTPUT REGISTERS
  logic [CountW-1:0] suppressed_slot;
  logic [CountW-1:0] pup_suppressed_slot;
  evt_desc_t desc_next;
  logic [CountW-1:0] pup_suppressed_next;

  always_comb begin
    suppressed_slot = '0;
    pup_suppressed_slot = '0;
    for (int l = 0; l < NumLanes; l++) begin
      suppressed_slot += CountW'(sel_suppressed_q[l]);
      pup_suppressed_slot += CountW'(sel_pup_suppressed_q[l]);
    end
    desc_next = desc_o;
    if (sel_slot_q.first) begin
      desc_next = desc_q;
      desc_next.suppressed = suppressed_slot;
    end else begin
      desc_next.built = desc_q.built;
      desc_next.suppressed = desc_o.suppressed + suppressed_slot;
    end
    pup_suppressed_next = (sel_slot_q.first ? '0 : pup_suppressed_o) + pup_suppressed_slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o           <= '0;
      item_o           <= '0;
      desc_o           <= '0;
      pup_valid_o      <= '0;
      pup_suppressed_o <= '0;
    end else begin
      slot_o      <= sel_slot_q;
      item_o      <= sel_item_q;
      pup_valid_o <= sel_pup_valid_q;
      if (sel_slot_q.active) begin
        desc_o           <= desc_next;
        pup_suppressed_o <= pup_suppressed_next;
      end
    end
  end

  // PRIMARY VERTEX COUNT
  logic [PvCountW-1:0] pv_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pv_count_q <= '0;
    end else if (sel_slot_q.active) begin
      pv_count_q <= (sel_slot_q.first ? '0 : pv_count_q) + PvCountW'(sel_pv_q);
    end
  end

  // HISTOGRAM RECORD
  // No value can reach 255 (72 candidates, 128 objects of a class at most), so
  // none is saturated.
  hist_record_t record;
  hist_record_t record_q;

  always_comb begin
    record = '0;
    if (slot_o.active && slot_o.last) begin
      record.valid                = 1'b1;
      record.value[HistTracks]    = desc_o.objects[LinkTrk];
      record.value[HistHadronic]  = desc_o.objects[LinkHad];
      record.value[HistEm]        = desc_o.objects[LinkEm];
      record.value[HistMuons]     = desc_o.objects[LinkMu];
      record.value[HistBuilt]     = HistValueW'(desc_o.built);
      record.value[HistMainKept]  = HistValueW'(desc_o.built - desc_o.suppressed);
      record.value[HistPupKept]   = HistValueW'(desc_o.built - pup_suppressed_o);
      record.value[HistPvCharged] = HistValueW'(pv_count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) record_q <= '0;
    else record_q <= record;
  end

  assign hist_record_o = record_q;

  // ASSERTIONS
  `GPF_ASSERT(InSetInRange, slot_i.active |-> desc_i.set < SetW'(NumSets))
  `GPF_ASSERT_STREAM(In, slot_i, WindowSlots - 1)
  `GPF_ASSERT(ChargedSlotsOnly,
              slot_i.active && lane_i[0].valid |-> slot_i.slot < SlotW'(NumTracks))
  `GPF_ASSERT_STREAM(Out, slot_o, WindowSlots - 1)
  `GPF_ASSERT(ItemsInSlot, |{item_o[0].valid, item_o[1].valid} |-> slot_o.active)
  `GPF_ASSERT(SuppressedBounded, desc_o.suppressed <= CountW'(NumLanes * WindowSlots))
  `GPF_ASSERT(BuiltBounded, desc_o.built <= CountW'(NumCand))
  `GPF_ASSERT(SuppressedWithinBuilt,
              slot_o.active && slot_o.last |-> desc_o.suppressed <= desc_o.built)
  `GPF_ASSERT(PupItemsInSlot, pup_valid_o != '0 |-> slot_o.active)
  `GPF_ASSERT(PupSuppressedBounded, pup_suppressed_o <= CountW'(NumLanes * WindowSlots))
  `GPF_ASSERT(PupSuppressedWithinBuilt,
              slot_o.active && slot_o.last |-> pup_suppressed_o <= desc_o.built)
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_checks
    `GPF_ASSERT(KeyPt, item_o[l].valid |-> item_o[l].key[KeyW-1-:OutPtW] == item_o[l].word.pt)
    `GPF_ASSERT(KeyId, item_o[l].valid |-> item_o[l].key[IndexW+:IdW] == ~item_o[l].word.id)
    `GPF_ASSERT(SurvivorHasPt, item_o[l].valid |-> item_o[l].word.pt != '0)
    `GPF_ASSERT(PupSurvivorHasPt, pup_valid_o[l] |-> item_o[l].word.pt != '0)
    `GPF_ASSERT(PupKeyPt, pup_valid_o[l] |-> item_o[l].key[KeyW-1-:OutPtW] == item_o[l].word.pt)
`ifndef SYNTHESIS
    logic signed [PhiW-1:0] phi;
    /* verilator lint_off UNUSEDSIGNAL */
    charged_type_t charged_bits;  // pv only
    /* verilator lint_on UNUSEDSIGNAL */

    assign phi = item_o[l].word.phi;
    assign charged_bits = item_o[l].word.type_bits;
`endif

    `GPF_ASSERT(PupChargedFromPv,
                pup_valid_o[l] && item_o[l].word.id >= PidHadronNeg |-> charged_bits.pv)

    `GPF_ASSERT(PhiInTurn,
                item_o[l].valid || pup_valid_o[l] |-> phi >= -PhiW'(PhiHalfTurn) &&
                phi < PhiW'(PhiHalfTurn))
  end

  // Histogram record
`ifndef SYNTHESIS
  logic recorded_q;  // record of the current output event given

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) recorded_q <= 1'b0;
    else if (slot_o.active && slot_o.first) recorded_q <= 1'b0;
    else if (record_q.valid) recorded_q <= 1'b1;
  end
`endif

  `GPF_ASSERT_INIT(RecordFits, NumCand < (1 << HistValueW) && CountW <= HistValueW)
  `GPF_ASSERT(RecordAfterLastSlot, record_q.valid == $past(slot_o.active && slot_o.last))
  `GPF_ASSERT(OneRecordPerEvent, !(record_q.valid && recorded_q))
  `GPF_ASSERT(RecordZeroWhenIdle, !record_q.valid |-> record_q.value == '0)
  `GPF_ASSERT(PvBounded, pv_count_q <= PvCountW'(NumCharged))
  `GPF_ASSERT(PvWithinBuilt, slot_o.active && slot_o.last |-> CountW'(pv_count_q) <= desc_o.built)
  `GPF_ASSERT(RecordBuiltBounded, record_q.value[HistBuilt] <= HistValueW'(NumCand))
  `GPF_ASSERT(RecordMainWithinBuilt, record_q.value[HistMainKept] <= record_q.value[HistBuilt])
  `GPF_ASSERT(RecordPupWithinBuilt, record_q.value[HistPupKept] <= record_q.value[HistBuilt])
  `GPF_ASSERT_KNOWN(SlotKnown, slot_o)
  `GPF_ASSERT_KNOWN(ItemValidKnown, {item_o[0].valid, item_o[1].valid, pup_valid_o})
  `GPF_ASSERT_KNOWN(RecordKnown, hist_record_o)

endmodule
