// Functional cover points of the correlator, bound into gpf_top.
module gpf_top_cover
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [WordW-1:0] out_tdata_o,
    input logic             out_tvalid_o,
    input logic             out_tready_i,
    input logic             out_tlast_o,

    input logic [WordW-1:0] pup_tdata_o,
    input logic             pup_tvalid_o,
    input logic             pup_tready_i,
    input logic             pup_tlast_o,

    input logic [WordW-1:0] jet_tdata_o,
    input logic             jet_tvalid_o,
    input logic             jet_tready_i,
    input logic             jet_tlast_o,

    input logic [WordW-1:0] tau_tdata_o,
    input logic             tau_tvalid_o,
    input logic             tau_tready_i,
    input logic             tau_tlast_o,

    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic        pslverr_o,
    input logic        pready_o,
    input logic [11:0] paddr_i,
    input logic [31:0] prdata_o,
    input logic [31:0] pwdata_i,

    input logic [NumLinks-1:0] hdr_valid,
    input logic                locked,
    input logic                lock_lost,
    input logic                commit_pending,
    input logic                commit_take,
    input logic                commit_now,
    input cfg_t                cfg,

    input rx_cnt_t     [NumLinks-1:0] rx_cnt,
    input region_cnt_t [NumLinks-1:0] region_cnt,
    input logic                       vertex_missing,

    input slot_t        trk_slot,
    input logic         trk_valid,
    input local_track_t trk,

    input slot_t                  had_link_slot,
    input had_link_t              had_link,
    input logic                   em_done,
    input em_link_t   [NumEm-1:0] em_link,
    input mu_link_t   [NumMu-1:0] mu_link,
    input event_cnt_t             frame_cnt,

    input slot_t                     pack_slot,
    input sort_item_t [NumLanes-1:0] pack_item,
    input logic       [NumLanes-1:0] pack_pup_valid,
    input event_cnt_t                pup_frame_cnt,

    input logic     evt_start,
    input evt_ctx_t evt_ctx,

    input halo_cfg_t halo_cfg,
    input halo_cnt_t halo_cnt,

    input logic [WordW-1:0] trk_tdata_i,
    input logic [WordW-1:0] had_tdata_i,
    input logic [WordW-1:0] em_tdata_i,
    input logic [WordW-1:0] mu_tdata_i,
    input logic             trk_tvalid_i,
    input logic             trk_tready_o,
    input logic             trk_tuser_i,
    input logic             had_tvalid_i,
    input logic             had_tready_o,
    input logic             had_tuser_i,
    input logic             em_tvalid_i,
    input logic             em_tready_o,
    input logic             em_tuser_i,
    input logic             mu_tvalid_i,
    input logic             mu_tready_o,
    input logic             mu_tuser_i,

    input logic             halo_active_o,
    input logic             halo_trk_valid_o,
    input logic             halo_had_valid_o,
    input logic             halo_em_valid_o,
    input logic             halo_mu_valid_o,
    input logic             halo_minus_active_i,
    input logic [  BxW-1:0] halo_minus_bx_i,
    input logic             halo_minus_trk_valid_i,
    input logic [WordW-1:0] halo_minus_trk_data_i,
    input logic             halo_minus_had_valid_i,
    input logic [WordW-1:0] halo_minus_had_data_i,
    input logic             halo_minus_em_valid_i,
    input logic [WordW-1:0] halo_minus_em_data_i,
    input logic             halo_minus_mu_valid_i,
    input logic [WordW-1:0] halo_minus_mu_data_i,
    input logic             halo_plus_active_i,
    input logic [  BxW-1:0] halo_plus_bx_i,
    input logic             halo_plus_trk_valid_i,
    input logic [WordW-1:0] halo_plus_trk_data_i,
    input logic             halo_plus_had_valid_i,
    input logic [WordW-1:0] halo_plus_had_data_i,
    input logic             halo_plus_em_valid_i,
    input logic [WordW-1:0] halo_plus_em_data_i,
    input logic             halo_plus_mu_valid_i,
    input logic [WordW-1:0] halo_plus_mu_data_i
);

  `include "gpf_assert.svh"

  localparam int unsigned HadLinkDelay = HadLinkCycle - TrackStreamCycle;
  localparam int unsigned ConeStage = ConeOutCycle - ArbiterOutCycle;
  localparam int unsigned MedianStage = ConeStage + 7;
  localparam int unsigned RatioStage = PuppiOutCycle - ArbiterOutCycle - 7;
  localparam logic [OutPtW-1:0] OutPtMax = '1;
  localparam logic [PtW-1:0] PtMax = '1;
  localparam int unsigned LinkCounters = 9;  // per link in gpf_regs
  localparam int unsigned EventCounters = 10;

  // OUTPUT LANE
  logic                                   out_transfer;
  logic          [$clog2(FrameWords)-1:0] out_word_q;
  logic                                   header_word;
  logic                                   slot_word;
  frame_header_t                          header;
  cand_word_t                             cand_word;

  assign out_transfer = out_tvalid_o && out_tready_i;
  assign header_word = out_transfer && out_word_q == '0;
  assign slot_word = out_transfer && out_word_q != '0 && !out_tlast_o && out_tdata_o != '0;
  assign header = frame_header_t'(out_tdata_o);
  assign cand_word = cand_word_t'(out_tdata_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_word_q <= '0;
    end else if (out_transfer) begin
      out_word_q <= out_tlast_o ? '0 : out_word_q + 1'b1;
    end
  end

  `GPF_COVER(EmittedNeutralHadron, slot_word && cand_word.id == PidNeutralHadron)
  `GPF_COVER(EmittedPhoton, slot_word && cand_word.id == PidPhoton)
  `GPF_COVER(EmittedNegativeHadron, slot_word && cand_word.id == PidHadronNeg)
  `GPF_COVER(EmittedPositiveHadron, slot_word && cand_word.id == PidHadronPos)
  `GPF_COVER(EmittedElectron, slot_word && cand_word.id == PidElectronNeg)
  `GPF_COVER(EmittedPositron, slot_word && cand_word.id == PidElectronPos)
  `GPF_COVER(EmittedNegativeMuon, slot_word && cand_word.id == PidMuonNeg)
  `GPF_COVER(EmittedPositiveMuon, slot_word && cand_word.id == PidMuonPos)
  `GPF_COVER(EmittedSaturatedPt, slot_word && cand_word.pt == OutPtMax)
  `GPF_COVER(FrameWithoutCandidates, header_word && header.emitted == '0)
  `GPF_COVER(FrameWithAllSlots, header_word && header.emitted == CountW'(NumSlots))
  `GPF_COVER(FrameFlaggedAfterDrop, header_word && header.dropped)

  // OUTPUT BUFFER
  logic decision_at_limit;
  logic decision_past_limit;

  assign decision_at_limit   = u_framer.decide && int'(u_framer.u_out.backlog_q) == FrameWords;
  assign decision_past_limit = u_framer.decide && int'(u_framer.u_out.backlog_q) == FrameWords + 1;

  `GPF_COVER(FrameDropped, frame_cnt.frame_dropped)
  `GPF_COVER(FrameWrittenWithBufferAtLimit, decision_at_limit)
  `GPF_COVER(FrameDroppedWithBufferPastLimit, decision_past_limit)

  // A written frame with every slot taken and candidates left over
  logic main_truncated;

  assign main_truncated = frame_cnt.frame_written && frame_cnt.emitted == CountW'(NumSlots)
      && frame_cnt.truncated != '0;

  `GPF_COVER(MainTruncated, main_truncated)

  // PUPPI LANE
  logic                                   pup_transfer;
  logic          [$clog2(FrameWords)-1:0] pup_word_q;
  frame_header_t                          pup_header;
  logic                                   pup_truncated;

  assign pup_transfer = pup_tvalid_o && pup_tready_i;
  assign pup_header = frame_header_t'(pup_tdata_o);
  assign pup_truncated = pup_frame_cnt.frame_written && pup_frame_cnt.emitted == CountW'(NumSlots)
      && pup_frame_cnt.truncated != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pup_word_q <= '0;
    end else if (pup_transfer) begin
      pup_word_q <= pup_tlast_o ? '0 : pup_word_q + 1'b1;
    end
  end

  `GPF_COVER(PupFrameDropped, pup_frame_cnt.frame_dropped)
  `GPF_COVER(PupFrameFlaggedAfterDrop, pup_transfer && pup_word_q == '0 && pup_header.dropped)
  `GPF_COVER(PupTruncated, pup_truncated)

  // JET LANE
  logic                                      jet_transfer;
  logic          [$clog2(JetFrameWords)-1:0] jet_word_q;
  logic                                      jet_header_word;
  logic                                      jet_slot_word;
  logic                                      jet_axes_word;
  jet_header_t                               jet_header;
  jet_word_t                                 jet_word;
  jet_mht_word_t                             jet_axes;
  logic                                      mht_x_negative;
  logic                                      mht_y_negative;

  assign jet_transfer = jet_tvalid_o && jet_tready_i;
  assign jet_header_word = jet_transfer && jet_word_q == '0;
  assign jet_slot_word = jet_transfer && jet_word_q != '0 && int'(jet_word_q) <= NumJets
      && jet_tdata_o != '0;
  assign jet_axes_word = jet_transfer && int'(jet_word_q) == JetFrameWords - 2;
  assign jet_header = jet_header_t'(jet_tdata_o);
  assign jet_word = jet_word_t'(jet_tdata_o);
  assign jet_axes = jet_mht_word_t'(jet_tdata_o);
  assign mht_x_negative = jet_axes.mht_x[MhtXyW-1];
  assign mht_y_negative = jet_axes.mht_y[MhtXyW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_word_q <= '0;
    end else if (jet_transfer) begin
      jet_word_q <= jet_tlast_o ? '0 : jet_word_q + 1'b1;
    end
  end

  `GPF_COVER(JetFrameWithoutJets, jet_header_word && jet_header.jets == '0)
  `GPF_COVER(JetFrameWithOneJet, jet_header_word && int'(jet_header.jets) == 1)
  `GPF_COVER(JetFrameWithEightJets, jet_header_word && int'(jet_header.jets) == 8)
  `GPF_COVER(JetFrameWithAllJets, jet_header_word && int'(jet_header.jets) == NumJets)
  `GPF_COVER(JetLostSeed, jet_header_word && jet_header.lost_seed)
  `GPF_COVER(JetFrameFlaggedAfterDrop, jet_header_word && jet_header.dropped)
  `GPF_COVER(JetPtSaturated, jet_slot_word && jet_word.saturated)
  `GPF_COVER(JetOfAllSlots, jet_slot_word && int'(jet_word.count) == NumSlots)

  // Inside the jet units
  logic [NumJets-1:0] cone_limit_take;

  for (genvar pe = 0; pe < NumJets; pe++) begin : g_cone_limit
    assign cone_limit_take[pe] = u_jet_chain.g_pe[pe].u_pe.take
        && 32'(u_jet_chain.g_pe[pe].u_pe.dr2) == 32'(u_jet_chain.g_pe[pe].u_pe.cone_dr2_o);
  end

  `GPF_COVER(JetConeLimitTaken, cone_limit_take != '0)
  `GPF_COVER(JetFrameDropped, u_jet_framer.frame_start_i && !u_jet_framer.write_ok)
  `GPF_COVER(
      JetsOfDroppedPuppiFrame,
      u_jet_framer.frame_start_i && !u_jet_framer.frame_evt_i.tap.written && u_jet_framer.frame_evt_i.jets != '0)

  // Quadrant fold of the CORDIC, read from the signs of MHX and MHY
  `GPF_COVER(MhtFoldNone, jet_axes_word && !mht_x_negative && jet_tdata_o != '0)
  `GPF_COVER(MhtFoldPlusQuarter, jet_axes_word && mht_x_negative && !mht_y_negative)
  `GPF_COVER(MhtFoldMinusQuarter, jet_axes_word && mht_x_negative && mht_y_negative)

  // TAU LANE
  localparam logic [11:0] TauDroppedAddr = 12'h378;  // TAU_FRAMES_DROPPED
  localparam logic signed [TauFieldW-1:0] ChargeHigh = {1'b0, {(TauFieldW - 1) {1'b1}}};
  localparam logic signed [TauFieldW-1:0] ChargeLow = {1'b1, {(TauFieldW - 1) {1'b0}}};

  logic                                    tau_transfer;
  logic        [$clog2(TauFrameWords)-1:0] tau_word_q;
  logic                                    tau_header_word;
  logic                                    tau_slot_word;
  tau_header_t                             tau_header;
  tau_word_t                               tau_word;
  logic                                    charge_parity_differs;
  logic                                    tau_drop_read;

  assign tau_transfer = tau_tvalid_o && tau_tready_i;
  assign tau_header_word = tau_transfer && tau_word_q == '0;
  assign tau_slot_word = tau_transfer && tau_word_q != '0 && int'(tau_word_q) <= NumTaus
      && tau_tdata_o != '0;
  assign tau_header = tau_header_t'(tau_tdata_o);
  assign tau_word = tau_word_t'(tau_tdata_o);
  assign charge_parity_differs = tau_word.prongs[0] != tau_word.charge[0];
  assign tau_drop_read = psel_i && penable_i && !pwrite_i && paddr_i == TauDroppedAddr
      && prdata_o != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_word_q <= '0;
    end else if (tau_transfer) begin
      tau_word_q <= tau_tlast_o ? '0 : tau_word_q + 1'b1;
    end
  end

  `GPF_COVER(TauFrameWithoutTaus, tau_header_word && tau_header.taus == '0)
  `GPF_COVER(TauFrameWithOneTau, tau_header_word && int'(tau_header.taus) == 1)
  `GPF_COVER(TauFrameWithAllTaus, tau_header_word && int'(tau_header.taus) == NumTaus)
  `GPF_COVER(TauLostSeed, tau_header_word && tau_header.lost_seed)
  `GPF_COVER(TauFrameFlaggedAfterDrop, tau_header_word && tau_header.dropped)
  `GPF_COVER(TauFramesDroppedRead, tau_drop_read)
  `GPF_COVER(TauOneProng, tau_slot_word && tau_word.mode == TauModeOneProng)
  `GPF_COVER(TauOneProngStrip, tau_slot_word && tau_word.mode == TauModeOneProngStrip)
  `GPF_COVER(TauThreeProngs, tau_slot_word && tau_word.mode == TauModeThreeProng)
  `GPF_COVER(TauOtherMode, tau_slot_word && tau_word.mode == TauModeOther)
  `GPF_COVER(TauIsolated, tau_slot_word && tau_word.isolated)
  `GPF_COVER(TauNotIsolated, tau_slot_word && !tau_word.isolated)

  // A field at its limit may also be an exact value
  `GPF_COVER(TauPtSaturated, tau_slot_word && tau_word.pt == '1)
  `GPF_COVER(TauIsoSaturated, tau_slot_word && tau_word.iso == '1)
  `GPF_COVER(TauProngsSaturated, tau_slot_word && tau_word.prongs == '1)
  `GPF_COVER(TauStripsSaturated, tau_slot_word && tau_word.strips == '1)

  // Below seven prongs the charge has the parity of the prong count unless it was clamped
  `GPF_COVER(
      TauChargeClampedHigh,
      tau_slot_word && tau_word.prongs != '1 && tau_word.charge == ChargeHigh && charge_parity_differs)
  `GPF_COVER(
      TauChargeClampedLow,
      tau_slot_word && tau_word.prongs != '1 && tau_word.charge == ChargeLow && charge_parity_differs)

  // STREAM SELECTIONS
  logic [NumLanes-1:0] main_kept;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_main_kept
    assign main_kept[lane] = pack_item[lane].valid;
  end

  `GPF_COVER(KeptOnlyByPuppi, pack_slot.active && (pack_pup_valid & ~main_kept) != '0)
  `GPF_COVER(KeptOnlyByMain, pack_slot.active && (main_kept & ~pack_pup_valid) != '0)

  // LINK ERRORS
  `GPF_COVER(TrackCrossingMismatch, rx_cnt[LinkTrk].bx_mismatch)
  `GPF_COVER(TrackTruncated, rx_cnt[LinkTrk].truncated)
  `GPF_COVER(TrackOverlong, rx_cnt[LinkTrk].overlong)
  `GPF_COVER(TrackMissing, rx_cnt[LinkTrk].missing)
  `GPF_COVER(TrackFraming, rx_cnt[LinkTrk].framing)

  `GPF_COVER(HadronicCrossingMismatch, rx_cnt[LinkHad].bx_mismatch)
  `GPF_COVER(HadronicTruncated, rx_cnt[LinkHad].truncated)
  `GPF_COVER(HadronicOverlong, rx_cnt[LinkHad].overlong)
  `GPF_COVER(HadronicMissing, rx_cnt[LinkHad].missing)
  `GPF_COVER(HadronicFraming, rx_cnt[LinkHad].framing)

  `GPF_COVER(EmCrossingMismatch, rx_cnt[LinkEm].bx_mismatch)
  `GPF_COVER(EmTruncated, rx_cnt[LinkEm].truncated)
  `GPF_COVER(EmOverlong, rx_cnt[LinkEm].overlong)
  `GPF_COVER(EmMissing, rx_cnt[LinkEm].missing)
  `GPF_COVER(EmFraming, rx_cnt[LinkEm].framing)

  `GPF_COVER(MuonCrossingMismatch, rx_cnt[LinkMu].bx_mismatch)
  `GPF_COVER(MuonTruncated, rx_cnt[LinkMu].truncated)
  `GPF_COVER(MuonOverlong, rx_cnt[LinkMu].overlong)
  `GPF_COVER(MuonMissing, rx_cnt[LinkMu].missing)
  `GPF_COVER(MuonFraming, rx_cnt[LinkMu].framing)

  `GPF_COVER(VertexMissing, vertex_missing)
  `GPF_COVER(ObjectOutsideRegion, |region_cnt)

  // CADENCE
  logic lock_lost_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_lost_seen_q <= 1'b0;
    end else if (lock_lost) begin
      lock_lost_seen_q <= 1'b1;
    end
  end

  `GPF_COVER(LockAcquired, $rose(locked) && !lock_lost_seen_q)
  `GPF_COVER(LockLostByMisses, u_cadence.lose && u_cadence.miss_last)
  `GPF_COVER(LockLostByEarlyHeaders, u_cadence.lose && u_cadence.early_last)
  `GPF_COVER(LockLostWithEventsInFlight, lock_lost && u_regs.in_flight_q != '0)
  `GPF_COVER(LockRegained, $rose(locked) && lock_lost_seen_q)
  `GPF_COVER(HeadersOnSeveralLinksWhileHunting, !locked && $countones(hdr_valid) > 1)

  // REGION
  logic [NumLinks-1:0] wrap_plus_q;
  logic [NumLinks-1:0] wrap_minus_q;
  logic [NumLinks-1:0] inside_plus;
  logic [NumLinks-1:0] inside_minus;

  for (genvar link = 0; link < NumLinks; link++) begin : g_wrap
    logic valid;
    logic signed [PhiW:0] phi_diff;
    logic placed;

    assign valid = u_regionizer.gen_locate[link].u_locate.valid_i;
    assign phi_diff = u_regionizer.gen_locate[link].u_locate.phi_diff;
    assign placed = u_regionizer.gen_locate[link].u_locate.s1_valid_q
        && u_regionizer.gen_locate[link].u_locate.in_region;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wrap_plus_q[link]  <= 1'b0;
        wrap_minus_q[link] <= 1'b0;
      end else begin
        wrap_plus_q[link]  <= valid && int'(phi_diff) >= PhiHalfTurn;
        wrap_minus_q[link] <= valid && int'(phi_diff) < -PhiHalfTurn;
      end
    end

    assign inside_plus[link]  = wrap_plus_q[link] && placed;
    assign inside_minus[link] = wrap_minus_q[link] && placed;
  end

  `GPF_COVER(PhiWrapAtPlusPi, |inside_plus)
  `GPF_COVER(PhiWrapAtMinusPi, |inside_minus)

  // HADRONIC LINKS
  // The track of a link result left the stream HadLinkDelay cycles earlier
  slot_t [HadLinkDelay-1:0] stream_slot_q;
  logic  [HadLinkDelay-1:0] stream_halo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_slot_q <= '0;
      stream_halo_q <= '0;
    end else begin
      stream_slot_q <= {stream_slot_q[HadLinkDelay-2:0], trk_slot};
      stream_halo_q <= {stream_halo_q[HadLinkDelay-2:0], trk_valid && !trk.core};
    end
  end

  slot_t linked_slot;
  logic  halo_track_linked;

  assign linked_slot = stream_slot_q[HadLinkDelay-1];
  assign halo_track_linked = had_link_slot.active && had_link.linked && linked_slot.active
      && stream_halo_q[HadLinkDelay-1] && linked_slot.slot == had_link_slot.slot;

  `GPF_COVER(HaloTrackLinked, halo_track_linked)

  // EM AND MUON CLAIMS
  logic em_claim_tie;
  logic muon_electron_shared;

  always_comb begin
    em_claim_tie = 1'b0;
    for (int i = 0; i < NumEm; i++) begin
      for (int j = i + 1; j < NumEm; j++) begin
        if (u_em_linker.u_claim.best_linked_q[i] && u_em_linker.u_claim.best_linked_q[j]
            && u_em_linker.u_claim.best_slot_q[i] == u_em_linker.u_claim.best_slot_q[j]
            && u_em_linker.u_claim.best_dr2_q[i] == u_em_linker.u_claim.best_dr2_q[j]) begin
          em_claim_tie = 1'b1;
        end
      end
    end
  end

  always_comb begin
    muon_electron_shared = 1'b0;
    for (int e = 0; e < NumEm; e++) begin
      for (int m = 0; m < NumMu; m++) begin
        if (em_link[e].linked && em_link[e].ele_ok && mu_link[m].linked
            && em_link[e].track == mu_link[m].track) begin
          muon_electron_shared = 1'b1;
        end
      end
    end
  end

  `GPF_COVER(EmClaimTie, u_em_linker.u_claim.claim_q && em_claim_tie)
  `GPF_COVER(TrackClaimedByMuonAndElectron, em_done && muon_electron_shared)

  // ELECTRON TAG LIMITS
  // The track pt and pt * tolerance reach the claim broadcast three cycles
  // after the EM linker input. A pair is at the E/p limit when
  // |pt_em - pt_track| * 16 equals pt_track * tolerance, which the window
  // edges alone do not show once the margin is rounded down or an edge clips.
  localparam int unsigned ProductW = PtW + $bits(cfg.ele_ep_tolerance);
  localparam int unsigned BroadcastDelay = 3;

  logic [BroadcastDelay-1:0][      PtW-1:0] ep_pt_q;
  logic [BroadcastDelay-1:0][ ProductW-1:0] ep_product_q;
  logic [         NumEm-1:0]                ep_limit;
  logic [         NumEm-1:0]                ep_limit_diff_q;
  logic [         NumEm-1:0]                ep_limit_square_q;
  logic [         NumEm-1:0][NumTracks-1:0] ep_limit_slot_q;  // per cluster and track slot
  logic [         NumEm-1:0]                quality_minimum_q;

  always_comb begin
    for (int i = 0; i < NumEm; i++) begin
      logic [PtW-1:0] distance;

      distance = u_em_linker.u_claim.obj_value_q[i] >= ep_pt_q[BroadcastDelay-1]
          ? u_em_linker.u_claim.obj_value_q[i] - ep_pt_q[BroadcastDelay-1]
          : ep_pt_q[BroadcastDelay-1] - u_em_linker.u_claim.obj_value_q[i];
      ep_limit[i] = (ProductW'(distance) << 4) == ep_product_q[BroadcastDelay-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ep_pt_q           <= '0;
      ep_product_q      <= '0;
      ep_limit_diff_q   <= '0;
      ep_limit_square_q <= '0;
      ep_limit_slot_q   <= '0;
      quality_minimum_q <= '0;
    end else begin
      ep_pt_q <= {ep_pt_q[BroadcastDelay-2:0], u_em_linker.trk_i.pt};
      ep_product_q <= {
        ep_product_q[BroadcastDelay-2:0],
        ProductW'(u_em_linker.trk_i.pt) * ProductW'(u_em_linker.tolerance)
      };
      ep_limit_diff_q <= ep_limit;
      ep_limit_square_q <= ep_limit_diff_q;
      if (u_em_linker.u_claim.square_step_q.active) begin
        for (int i = 0; i < NumEm; i++) begin
          ep_limit_slot_q[i][u_em_linker.u_claim.square_step_q.slot] <= ep_limit_square_q[i];
        end
      end
      if (u_em_linker.u_claim.trk_first) begin
        for (int i = 0; i < NumEm; i++) begin
          quality_minimum_q[i] <= u_em_linker.em_valid_i[i] && u_em_linker.em_i[i].core
              && u_em_linker.em_i[i].quality == u_em_linker.quality_min_q;
        end
      end
    end
  end

  // Links the claim step keeps, in the cycle their electron tags load
  logic ep_kept_at_limit;
  logic quality_kept_at_minimum;

  always_comb begin
    ep_kept_at_limit = 1'b0;
    quality_kept_at_minimum = 1'b0;
    for (int i = 0; i < NumEm; i++) begin
      if (u_em_linker.u_claim.keep[i]
          && ep_limit_slot_q[i][u_em_linker.u_claim.best_slot_q[i]]) begin
        ep_kept_at_limit = 1'b1;
      end
      if (u_em_linker.u_claim.keep[i] && quality_minimum_q[i]) quality_kept_at_minimum = 1'b1;
    end
  end

  `GPF_COVER(EpAtLimitInLinkRange, u_em_linker.u_claim.result_load_q && ep_kept_at_limit)
  `GPF_COVER(QualityAtMinimum, u_em_linker.u_claim.result_load_q && quality_kept_at_minimum)

  // TRACK SUMS AND NEUTRALS
  // A sum is clipped when the sum before the pair plus the pair's additions
  // passes PtMax, which a sum of exactly PtMax does not.
  logic track_sum_clipped;

  always_comb begin
    track_sum_clipped = 1'b0;
    for (int h = 0; h < NumHad; h++) begin
      logic [PtW+1:0] unclipped;

      unclipped = u_pf_arbiter.u_sums.sum_first_q ? '0 : (PtW + 2)'(u_pf_arbiter.u_sums.sum_q[h]);
      for (int k = 0; k < 2; k++) begin
        if (u_pf_arbiter.u_sums.sum_had_hit_q[k][h]) begin
          unclipped += (PtW + 2)'(u_pf_arbiter.u_sums.sum_contribution_q[k]);
        end
      end
      if (unclipped > (PtW + 2)'(PtMax)) track_sum_clipped = 1'b1;
    end
  end

  logic remainder_at_cut;

  assign remainder_at_cut = u_pf_arbiter.u_neutral.cut_slot_q.active
      && u_pf_arbiter.u_neutral.cut_entry_q.usable && !u_pf_arbiter.u_neutral.electron
      && u_pf_arbiter.u_neutral.positive
      && int'({u_pf_arbiter.u_neutral.remainder, 4'b0000})
      == int'(u_pf_arbiter.u_neutral.cut_threshold_q);

  `GPF_COVER(TrackSumSaturated, u_pf_arbiter.u_sums.sum_active_q && track_sum_clipped)
  `GPF_COVER(RemainderAtResolutionCut, remainder_at_cut)

  // PUPPI CONES
  logic [NumSlices-1:0][LanesPerSlice-1:0] lane_at_inner;
  logic [NumSlices-1:0][LanesPerSlice-1:0] lane_at_outer;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    for (genvar lane = 0; lane < LanesPerSlice; lane++) begin : g_lane
      assign lane_at_inner[slice][lane] = g_cone[slice].u_puppi_cone.lead_cone_q[lane]
          && g_cone[slice].u_puppi_cone.lead_dr2_q[lane] == g_cone[slice].u_puppi_cone.inner_q;
      assign lane_at_outer[slice][lane] = g_cone[slice].u_puppi_cone.lead_cone_q[lane]
          && g_cone[slice].u_puppi_cone.lead_dr2_q[lane] == g_cone[slice].u_puppi_cone.outer_q;
    end
  end

  `GPF_COVER(ConeLaneAtInnerLimit, |lane_at_inner)
  `GPF_COVER(ConeLaneAtOuterLimit, |lane_at_outer)

  // PUPPI WEIGHTS
  logic cone_empty;
  logic alpha_at_median;
  logic rms_zero;
  logic ratio_beyond_table;

  assign cone_empty = u_puppi_weight.stage_q[ConeStage+6].valid
      && u_puppi_weight.empty_q[ConeStage+6];
  assign alpha_at_median = u_puppi_weight.stage_q[MedianStage-1].valid
      && !u_puppi_weight.empty_q[ConeStage+6] && u_puppi_weight.excess == '0;
  assign rms_zero = u_puppi_weight.stage_q[RatioStage-1].valid
      && u_puppi_weight.above_q[RatioStage-1] && u_puppi_weight.flat;
  assign ratio_beyond_table = u_puppi_weight.stage_q[RatioStage+1].valid
      && u_puppi_weight.above_late_q[RatioStage+1] && !u_puppi_weight.full_q[RatioStage+1]
      && (u_puppi_weight.index_full >> TableIndexW) != '0;

  `GPF_COVER(ConeWithoutPvTrack, cone_empty)
  `GPF_COVER(AlphaAtMedian, alpha_at_median)
  `GPF_COVER(RmsZeroAboveMedian, rms_zero)
  `GPF_COVER(RatioBeyondTable, ratio_beyond_table)

  // ZERO SUPPRESSION
  pf_cand_t neutral_cand;
  pf_cand_t charged_cand;
  logic     neutral_passes_pt;

  assign neutral_cand = u_packer.lim_lane_q[1].cand;
  assign charged_cand = u_packer.lim_lane_q[0].cand;
  assign neutral_passes_pt = u_packer.lim_pt_q[1] != '0
      && u_packer.lim_pt_q[1] >= u_packer.pt_threshold_q[pt_class(
      neutral_cand.id
  )];

  logic neutral_cut_by_weight;
  logic charged_off_vertex;
  logic charged_below_threshold;

  assign neutral_cut_by_weight = u_packer.lim_lane_q[1].valid && neutral_passes_pt
      && neutral_cand.weight < u_packer.weight_threshold_q;
  assign charged_off_vertex = u_packer.lim_lane_q[0].valid && u_packer.chs_enable_q
      && !charged_cand.pv;
  assign charged_below_threshold = u_packer.lim_lane_q[0].valid && u_packer.lim_pt_q[0] != '0
      && u_packer.lim_pt_q[0] < u_packer.pt_threshold_q[pt_class(
      charged_cand.id
  )];

  `GPF_COVER(NeutralCutByWeight, neutral_cut_by_weight)
  `GPF_COVER(ChargedCutOffVertex, charged_off_vertex)
  `GPF_COVER(CandidateBelowThreshold, charged_below_threshold)

  // TRUNCATION
  // Keys of one event are distinct, so a key is dropped from the insertion
  // bank exactly when it ranks below the new last slot of a full bank.
  localparam int unsigned Last = NumSlots - 1;

  logic [KeyW-1:0]           dropped_max_d;
  logic                      dropped_seen_d;
  logic [KeyW-1:0]           dropped_max_q;
  logic                      dropped_seen_q;
  logic [     3:0]           drop_valid;
  logic [     3:0][KeyW-1:0] drop_key;

  assign drop_valid = {
    u_sorter.live[Last], u_sorter.live[Last-1], u_sorter.hi_valid_q, u_sorter.lo_valid_q
  };
  assign drop_key = {
    u_sorter.key_q[Last], u_sorter.key_q[Last-1], u_sorter.hi_key_q, u_sorter.lo_key_q
  };

  always_comb begin
    dropped_max_d  = u_sorter.first_q ? '0 : dropped_max_q;
    dropped_seen_d = u_sorter.first_q ? 1'b0 : dropped_seen_q;
    for (int k = 0; k < 4; k++) begin
      if (drop_valid[k] && u_sorter.bank_valid_d[Last] && drop_key[k] < u_sorter.bank_key_d[Last]
          && (!dropped_seen_d || drop_key[k] > dropped_max_d)) begin
        dropped_max_d  = drop_key[k];
        dropped_seen_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_max_q  <= '0;
      dropped_seen_q <= 1'b0;
    end else begin
      dropped_max_q  <= dropped_max_d;
      dropped_seen_q <= dropped_seen_d;
    end
  end

  logic truncation_tie;

  assign truncation_tie = u_sorter.copy_q && u_sorter.valid_q[Last] && dropped_seen_q
      && dropped_max_q[KeyW-1-:OutPtW] == u_sorter.key_q[Last][KeyW-1-:OutPtW];

  `GPF_COVER(TruncationTieAtCut, truncation_tie)

  // REGISTERS
  logic counter_saturated;
  logic counter_increment;

  always_comb begin
    counter_saturated = 1'b0;
    counter_increment = 1'b0;
    for (int n = 0; n < NumLinks; n++) begin
      for (int c = 0; c < LinkCounters; c++) begin
        if (u_regs.u_counters.link_inc[n][c]) counter_increment = 1'b1;
        if (u_regs.u_counters.link_inc[n][c] && u_regs.u_counters.link_count[n][c] == '1)
          counter_saturated = 1'b1;
      end
    end
    for (int c = 0; c < EventCounters; c++) begin
      if (u_regs.u_counters.event_inc[c] != '0) counter_increment = 1'b1;
      if (u_regs.u_counters.event_inc[c] != '0
          && 33'(u_regs.u_counters.event_count[c]) + 33'(u_regs.u_counters.event_inc[c]) > 33'hFFFF_FFFF) begin
        counter_saturated = 1'b1;
      end
    end
  end

  `GPF_COVER(CounterSaturated, counter_saturated && !u_regs.counter_clear)
  `GPF_COVER(ClearMeetsIncrement, u_regs.counter_clear && counter_increment)
  `GPF_COVER(CommitInPhaseZeroCycle, commit_take && $rose(commit_pending))
  `GPF_COVER(CommitWithNothingInFlight, commit_now)
  logic refused_while_busy;
  logic unmapped_access;

  assign refused_while_busy = psel_i && penable_i && pwrite_i && pslverr_o && u_regs.guarded
      && u_regs.busy_q;
  assign unmapped_access = psel_i && penable_i && pslverr_o && !u_regs.mapped;

  `GPF_COVER(WriteRefusedWhileBusy, refused_while_busy)
  `GPF_COVER(UnmappedAccess, unmapped_access)

  // COMMITS UNDER TRAFFIC
  // Active copy of the settings, to see which groups a taken token changes
  cfg_t active_q;
  logic take_in_traffic;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= cfg_default();
    end else if (commit_take || commit_now) begin
      active_q <= cfg;
    end
  end

  assign take_in_traffic = commit_take && u_regs.in_flight_q != '0;

  logic [12:0] group_changed;  // one bit per table or limit group

  assign group_changed = {
    {cfg.center_eta, cfg.center_phi, cfg.core_eta_half, cfg.core_phi_half, cfg.halo_eta,
     cfg.halo_phi} != {active_q.center_eta, active_q.center_phi, active_q.core_eta_half,
     active_q.core_phi_half, active_q.halo_eta, active_q.halo_phi},
    {cfg.chs_enable, cfg.weight_threshold} != {active_q.chs_enable, active_q.weight_threshold},
    cfg.pt_threshold != active_q.pt_threshold,
    cfg.band_edge != active_q.band_edge,
    cfg.dz_cut != active_q.dz_cut,
    {cfg.had_dr2_max, cfg.em_dr2_max, cfg.mu_dr2_max} != {active_q.had_dr2_max,
     active_q.em_dr2_max, active_q.mu_dr2_max},
    {cfg.ele_quality_min, cfg.ele_ep_tolerance} != {active_q.ele_quality_min,
     active_q.ele_ep_tolerance},
    cfg.res_k != active_q.res_k,
    cfg.had_res != active_q.had_res,
    cfg.em_res != active_q.em_res,
    {cfg.rmin_sq, cfg.r0_sq} != {active_q.rmin_sq, active_q.r0_sq},
    cfg.median != active_q.median,
    cfg.rms != active_q.rms
  };

  `GPF_COVER(CommitSwitchesRegion, take_in_traffic && group_changed[12])
  `GPF_COVER(CommitSwitchesSuppression, take_in_traffic && group_changed[11])
  `GPF_COVER(CommitSwitchesPtThresholds, take_in_traffic && group_changed[10])
  `GPF_COVER(CommitSwitchesBandEdges, take_in_traffic && group_changed[9])
  `GPF_COVER(CommitSwitchesDzCuts, take_in_traffic && group_changed[8])
  `GPF_COVER(CommitSwitchesLinkLimits, take_in_traffic && group_changed[7])
  `GPF_COVER(CommitSwitchesElectronTag, take_in_traffic && group_changed[6])
  `GPF_COVER(CommitSwitchesResolutionScale, take_in_traffic && group_changed[5])
  `GPF_COVER(CommitSwitchesHadronicResolution, take_in_traffic && group_changed[4])
  `GPF_COVER(CommitSwitchesEmResolution, take_in_traffic && group_changed[3])
  `GPF_COVER(CommitSwitchesConeLimits, take_in_traffic && group_changed[2])
  `GPF_COVER(CommitSwitchesPuppiMedian, take_in_traffic && group_changed[1])
  `GPF_COVER(CommitSwitchesPuppiRms, take_in_traffic && group_changed[0])

  // HALO EXCHANGE
  // The cadence raises evt_start two cycles after the phase-0 beat is on the
  // ports, so the input groups are delayed by two cycles to line up their
  // phase with the event cycle. Sides are written out one by one, because the
  // cover points of a loop are merged into one count.
  localparam int unsigned PortDelay = 2;
  localparam int unsigned Depth = PortDelay + 2;
  localparam int unsigned CycleW = 8;
  localparam logic [CycleW-1:0] CycleMax = '1;

  logic [NumSides-1:0]                          side_active;
  logic [NumSides-1:0][     BxW-1:0]            side_bx;
  logic [NumSides-1:0][NumLinks-1:0]            side_valid;
  logic [NumSides-1:0][NumLinks-1:0][WordW-1:0] side_data;
  logic [   Depth-1:0][NumSides-1:0]            side_active_q;  // n + 1 cycles ago
  logic [   Depth-1:0][NumSides-1:0][  BxW-1:0] side_bx_q;
  logic [   Depth-1:0][NumSides-1:0]            side_lane_q;
  logic [NumSides-1:0][  CycleW-1:0]            run_q;  // cycles since the port rise
  logic [  CycleW-1:0]                          event_cycle_q;
  logic [  CycleW-1:0]                          event_cycle;
  logic [     BxW-1:0]                          expected_bx_q;
  logic [NumSides-1:0]                          rise_seen_q;  // in phases 0 to 8
  logic [NumSides-1:0]                          port_rise;
  logic [NumSides-1:0]                          port_fall;
  logic [NumSides-1:0]                          phase_rise;  // rise at the phase of event_cycle
  logic                                         events_seen_q;

  assign side_active = {halo_plus_active_i, halo_minus_active_i};
  assign side_bx = {halo_plus_bx_i, halo_minus_bx_i};
  assign side_valid = {
    {halo_plus_mu_valid_i, halo_plus_em_valid_i, halo_plus_had_valid_i, halo_plus_trk_valid_i},
    {halo_minus_mu_valid_i, halo_minus_em_valid_i, halo_minus_had_valid_i, halo_minus_trk_valid_i}
  };
  assign side_data = {
    {halo_plus_mu_data_i, halo_plus_em_data_i, halo_plus_had_data_i, halo_plus_trk_data_i},
    {halo_minus_mu_data_i, halo_minus_em_data_i, halo_minus_had_data_i, halo_minus_trk_data_i}
  };
  assign event_cycle = evt_start ? '0 : event_cycle_q;
  assign port_rise = side_active & ~side_active_q[0];
  assign port_fall = ~side_active & side_active_q[0];
  assign phase_rise = side_active_q[PortDelay-1] & ~side_active_q[PortDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_active_q <= '0;
      side_bx_q     <= '0;
      side_lane_q   <= '0;
      run_q         <= '0;
      event_cycle_q <= CycleMax;
      expected_bx_q <= '0;
      rise_seen_q   <= '0;
      events_seen_q <= 1'b0;
    end else begin
      side_active_q <= {side_active_q[Depth-2:0], side_active};
      side_bx_q <= {side_bx_q[Depth-2:0], side_bx};
      side_lane_q <= {
        side_lane_q[Depth-2:0], {side_valid[SidePlus] != '0, side_valid[SideMinus] != '0}
      };
      event_cycle_q <= event_cycle == CycleMax ? CycleMax : event_cycle + 1'b1;
      if (evt_start) begin
        expected_bx_q <= evt_ctx.bx;
        events_seen_q <= 1'b1;
      end
      for (int side = 0; side < NumSides; side++) begin
        if (port_rise[side]) run_q[side] <= CycleW'(1);
        else if (side_active[side] && run_q[side] != CycleMax) run_q[side] <= run_q[side] + 1'b1;
        if (evt_start) rise_seen_q[side] <= phase_rise[side];
        else if (event_cycle <= CycleW'(HaloWindowLast) && phase_rise[side])
          rise_seen_q[side] <= 1'b1;
      end
    end
  end

  // Rise of the active bit by the receiver's phase
  logic [NumSides-1:0] rise_at_phase0;
  logic [NumSides-1:0] rise_at_last_open;
  logic [NumSides-1:0] rise_after_window;
  logic [NumSides-1:0] rise_before_phase0;

  assign rise_at_phase0 = {NumSides{evt_start}} & phase_rise;
  assign rise_at_last_open = {NumSides{event_cycle == CycleW'(HaloWindowLast)}} & phase_rise;
  assign rise_after_window = {NumSides{event_cycle == CycleW'(HaloWindowLast + 1)}} & phase_rise;
  assign rise_before_phase0 = {NumSides{evt_start}} & side_active_q[PortDelay] & ~side_active_q[PortDelay+1];

  `GPF_COVER(HaloMinusRiseAtPhase0, rise_at_phase0[SideMinus])
  `GPF_COVER(HaloMinusRiseAtPhase8, rise_at_last_open[SideMinus])
  `GPF_COVER(HaloMinusRiseAtPhase9, rise_after_window[SideMinus])
  `GPF_COVER(HaloMinusRiseBeforePhase0, rise_before_phase0[SideMinus])
  `GPF_COVER(HaloPlusRiseAtPhase0, rise_at_phase0[SidePlus])
  `GPF_COVER(HaloPlusRiseAtPhase8, rise_at_last_open[SidePlus])
  `GPF_COVER(HaloPlusRiseAtPhase9, rise_after_window[SidePlus])
  `GPF_COVER(HaloPlusRiseBeforePhase0, rise_before_phase0[SidePlus])

  // Window outcomes seen at the ports
  logic [NumSides-1:0] window_without_rise;
  logic [NumSides-1:0] crossing_mismatch;
  logic [NumSides-1:0] cut_short;

  assign window_without_rise = {NumSides{events_seen_q && event_cycle == CycleW'(HaloWindowLast + 1)}}
      & ~rise_seen_q;
  always_comb begin
    for (int side = 0; side < NumSides; side++) begin
      crossing_mismatch[side] = phase_rise[side] && event_cycle <= CycleW'(HaloWindowLast)
          && (evt_start || !rise_seen_q[side]) && side_bx_q[PortDelay-1][side] != (evt_start ? evt_ctx.bx : expected_bx_q);
    end
  end
  always_comb begin
    for (int side = 0; side < NumSides; side++) begin
      cut_short[side] = port_fall[side] && run_q[side] < CycleW'(HaloActiveCycles);
    end
  end

  `GPF_COVER(HaloMinusWithoutRise, window_without_rise[SideMinus])
  `GPF_COVER(HaloMinusCrossingMismatch, crossing_mismatch[SideMinus])
  `GPF_COVER(HaloMinusActiveCutShort, cut_short[SideMinus])
  `GPF_COVER(HaloPlusWithoutRise, window_without_rise[SidePlus])
  `GPF_COVER(HaloPlusCrossingMismatch, crossing_mismatch[SidePlus])
  `GPF_COVER(HaloPlusActiveCutShort, cut_short[SidePlus])
  `GPF_COVER(HaloMinusFlaggedFrame, header_word && header.halo_minus)
  `GPF_COVER(HaloPlusFlaggedFrame, header_word && header.halo_plus)

  // A leading neighbour's first object at phase 1, the earliest a sender can send after its rise at phase 0
  logic [NumSides-1:0] early_object;

  assign early_object = {NumSides{event_cycle == CycleW'(1)}} & side_lane_q[PortDelay-1]
      & side_active_q[PortDelay] & ~side_active_q[PortDelay+1];

  `GPF_COVER(HaloMinusObjectAtPhase1, early_object[SideMinus])
  `GPF_COVER(HaloPlusObjectAtPhase1, early_object[SidePlus])

  // One link object and both exchange objects of one class in one port cycle
  logic [NumLinks-1:0] link_object;
  logic                three_writes;

  assign link_object = {
    mu_tvalid_i && mu_tready_o && !mu_tuser_i,
    em_tvalid_i && em_tready_o && !em_tuser_i,
    had_tvalid_i && had_tready_o && !had_tuser_i,
    trk_tvalid_i && trk_tready_o && !trk_tuser_i
  };
  assign three_writes = (link_object & side_valid[SideMinus] & side_valid[SidePlus]) != '0;

  `GPF_COVER(HaloThreeWritesOneCycle, three_writes)

  // Objects placed by the active geometry, as the receiver does
  typedef struct packed {
    logic placed;
    logic core;
    logic minus_halo;  // local phi below the core
    logic plus_halo;  // local phi above the core
    logic wrapped_down;
    logic wrapped_up;
  } place_t;

  function automatic place_t place_word(logic [WordW-1:0] word, cfg_t geometry);
    place_t place;
    int eta;
    int phi_diff;
    int phi;
    int eta_half;
    int phi_half;

    eta = int'($signed(word[27:16])) - int'(geometry.center_eta);
    phi_diff = int'($signed(word[38:28])) - int'(geometry.center_phi);
    phi = phi_diff >= PhiHalfTurn ? phi_diff - PhiTurn
        : phi_diff < -PhiHalfTurn ? phi_diff + PhiTurn : phi_diff;
    eta_half = int'(geometry.core_eta_half) + int'(geometry.halo_eta);
    phi_half = int'(geometry.core_phi_half) + int'(geometry.halo_phi);
    place.placed = eta >= -eta_half && eta < eta_half && phi >= -phi_half && phi < phi_half
        && eta >= -512 && eta <= 511 && phi >= -512 && phi <= 511;
    place.core = place.placed && eta >= -int'(geometry.core_eta_half)
        && eta < int'(geometry.core_eta_half) && phi >= -int'(geometry.core_phi_half)
        && phi < int'(geometry.core_phi_half);
    place.minus_halo = place.placed && phi < -int'(geometry.core_phi_half);
    place.plus_halo = place.placed && phi >= int'(geometry.core_phi_half);
    place.wrapped_down = place.placed && phi_diff >= PhiHalfTurn;
    place.wrapped_up = place.placed && phi_diff < -PhiHalfTurn;
    return place;
  endfunction

  logic [NumSides-1:0][NumLinks-1:0] object_core;
  logic [NumSides-1:0][NumLinks-1:0] object_outside;
  logic [NumSides-1:0][NumLinks-1:0] object_wrapped_down;
  logic [NumSides-1:0][NumLinks-1:0] object_wrapped_up;

  always_comb begin
    for (int side = 0; side < NumSides; side++) begin
      for (int lane = 0; lane < NumLinks; lane++) begin
        place_t place;

        place = place_word(side_data[side][lane], active_q);
        object_outside[side][lane] = side_valid[side][lane] && !place.placed;
        object_core[side][lane] = side_valid[side][lane] && place.core;
        object_wrapped_down[side][lane] = side_valid[side][lane] && place.wrapped_down;
        object_wrapped_up[side][lane] = side_valid[side][lane] && place.wrapped_up;
      end
    end
  end

  logic in_window;

  assign in_window = (side_active & rise_seen_q) != '0;

  `GPF_COVER(HaloObjectInCore, in_window && object_core != '0)
  `GPF_COVER(HaloObjectOutsideRegion, in_window && object_outside != '0)
  `GPF_COVER(HaloObjectWrappedFromPlusPi, object_wrapped_down != '0)
  `GPF_COVER(HaloObjectWrappedFromMinusPi, object_wrapped_up != '0)

  // Traffic of the exchange around other cases
  logic exchange_busy;

  assign exchange_busy = side_active != '0;

  logic output_lane_valid;
  logic hadronic_alone_missing;

  assign output_lane_valid = halo_trk_valid_o || halo_had_valid_o || halo_em_valid_o
      || halo_mu_valid_o;
  assign hadronic_alone_missing = rx_cnt[LinkHad].missing && !rx_cnt[LinkTrk].missing
      && !rx_cnt[LinkEm].missing && !rx_cnt[LinkMu].missing;

  `GPF_COVER(CommitSwitchesRegionWithExchange,
             take_in_traffic && group_changed[12] && exchange_busy)
  `GPF_COVER(HadronicMissingWithExchange, hadronic_alone_missing && exchange_busy)
  `GPF_COVER(HaloFullTraffic,
             link_object == '1 && side_active == '1 && halo_active_o && output_lane_valid)

  // Enables of the exchange, switched as the geometry is
  halo_cfg_t halo_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halo_active_q <= halo_cfg_default();
    end else if (commit_take || commit_now) begin
      halo_active_q <= halo_cfg;
    end
  end

  logic receive_disabled;
  logic receive_enabled;

  assign receive_disabled = (halo_active_q.rx_minus && !halo_cfg.rx_minus)
      || (halo_active_q.rx_plus && !halo_cfg.rx_plus);
  assign receive_enabled = (!halo_active_q.rx_minus && halo_cfg.rx_minus)
      || (!halo_active_q.rx_plus && halo_cfg.rx_plus);

  `GPF_COVER(CommitDisablesReceiveSide, take_in_traffic && receive_disabled)
  `GPF_COVER(CommitEnablesReceiveSide, take_in_traffic && receive_enabled)
  `GPF_COVER(CommitSwitchesSendEnable, take_in_traffic && halo_active_q.send != halo_cfg.send)

  // Link object beats in the phi halo of an enabled side
  logic [NumLinks-1:0][WordW-1:0] link_data;
  logic                           link_in_enabled_halo;

  assign link_data = {mu_tdata_i, em_tdata_i, had_tdata_i, trk_tdata_i};

  always_comb begin
    link_in_enabled_halo = 1'b0;
    // The muon link is left out, because its vertex word carries no position
    for (int link = 0; link < LinkMu; link++) begin
      place_t place;

      place = place_word(link_data[link], active_q);
      if (link_object[link] && ((halo_active_q.rx_minus && place.minus_halo)
          || (halo_active_q.rx_plus && place.plus_halo))) begin
        link_in_enabled_halo = 1'b1;
      end
    end
  end

  `GPF_COVER(LinkObjectInEnabledHalo, link_in_enabled_halo)
  `GPF_COVER(HaloLateBeatCounted, halo_cnt.late != '0)
  `GPF_COVER(HaloStoreLoss, halo_cnt.lost != '0)

  // Reset of this instance while a side is open and its own group is sending. These two flops
  // have no reset, because they carry the state across it, and start from their initial values.
  logic open_now;
  logic open_before_q = 1'b0;
  logic reset_while_open_q = 1'b0;

  assign open_now = rst_ni && (side_active & rise_seen_q) != '0 && halo_active_o;

  always_ff @(posedge clk_i) begin
    open_before_q <= open_now;
    if (!rst_ni) reset_while_open_q <= reset_while_open_q || open_before_q;
    else reset_while_open_q <= 1'b0;
  end

  `GPF_COVER(HaloResetWhileSideOpen, reset_while_open_q)

  // OCCUPANCY HISTOGRAMS
  // Taken at the ports of u_hist and its roles. An update is in flight from the record cycle R
  // to R + 8.
  localparam int unsigned HistUpdateLast = HistUpdateCycles - 1;
  localparam int unsigned HistAgeW = $clog2(HistUpdateLast + 1);

  logic [HistAgeW-1:0] hist_age_q;  // cycles since the record, 0 when idle
  logic                hist_in_update;
  logic                hist_last_update_cycle;
  logic                hist_live_bank_q;
  logic                hist_swapped;  // in S + 1
  logic [ NumHist-1:0] hist_top_bin;
  logic [         3:0] hist_width_used;
  logic                hist_pending_q;
  logic                hist_read_q;

  assign hist_in_update = u_hist.record_valid_i || hist_age_q != '0;
  assign hist_last_update_cycle = 32'(hist_age_q) == HistUpdateLast;
  assign hist_swapped = u_hist.live_bank_q != hist_live_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_age_q       <= '0;
      hist_live_bank_q <= 1'b0;
      hist_pending_q   <= 1'b0;
      hist_read_q      <= 1'b0;
    end else begin
      if (u_hist.record_valid_i) hist_age_q <= HistAgeW'(1);
      else if (hist_last_update_cycle) hist_age_q <= '0;
      else if (hist_age_q != '0) hist_age_q <= hist_age_q + 1'b1;
      hist_live_bank_q <= u_hist.live_bank_q;
      hist_pending_q   <= u_hist.pending_o;
      hist_read_q      <= u_hist.read_req_i;
    end
  end

  always_comb begin
    hist_width_used = '0;
    for (int h = 0; h < NumHist; h++) begin
      hist_width_used[u_hist.live_widths_q[h]] = 1'b1;
    end
  end

  for (genvar h = 0; h < NumHist; h++) begin : g_hist_top
    assign hist_top_bin[h] = u_hist.record_valid_i
        && (32'(u_hist.record_value_i[h]) >> u_hist.live_widths_q[h]) >= HistBins - 1;
  end

  // A bank made live with each width, one point per width
  `GPF_COVER(HistLiveAtWidth0, hist_swapped && hist_width_used[0])
  `GPF_COVER(HistLiveAtWidth1, hist_swapped && hist_width_used[1])
  `GPF_COVER(HistLiveAtWidth2, hist_swapped && hist_width_used[2])
  `GPF_COVER(HistLiveAtWidth3, hist_swapped && hist_width_used[3])

  // A record adding to bin 31, one point per histogram
  `GPF_COVER(HistTopBinTracks, hist_top_bin[0])
  `GPF_COVER(HistTopBinHadronic, hist_top_bin[1])
  `GPF_COVER(HistTopBinEm, hist_top_bin[2])
  `GPF_COVER(HistTopBinMuons, hist_top_bin[3])
  `GPF_COVER(HistTopBinBuilt, hist_top_bin[4])
  `GPF_COVER(HistTopBinMainSurvivors, hist_top_bin[5])
  `GPF_COVER(HistTopBinPuppiSurvivors, hist_top_bin[6])
  `GPF_COVER(HistTopBinPvCharged, hist_top_bin[7])

  // Swap requests against the update and a waiting swap
  `GPF_COVER(HistSwapInRecordCycle, u_hist.swap_req_i && u_hist.record_valid_i)
  `GPF_COVER(HistSwapInLastUpdateCycle, u_hist.swap_req_i && hist_last_update_cycle)
  `GPF_COVER(HistSwapWaitsForUpdate, u_hist.pending_o && !hist_pending_q)
  `GPF_COVER(HistWaitingRequestAbsorbed, u_hist.swap_req_i && u_hist.pending_o)
  `GPF_COVER(HistRequestAfterSwapCycle, u_hist.swap_req_i && hist_pending_q && !u_hist.pending_o)
  `GPF_COVER(HistWindowReadInSwapCycle, hist_read_q && hist_pending_q && !u_hist.pending_o)

  `GPF_COVER(HistWindowWriteRefused,
             psel_i && penable_i && pready_o && pwrite_i && paddr_i[11:10] == 2'b01 && pslverr_o)

  // Reset of this instance in the middle of an update. As for the exchange above, these two flops
  // have no reset and start from their initial values.
  logic hist_update_before_q = 1'b0;
  logic hist_reset_in_update_q = 1'b0;

  always_ff @(posedge clk_i) begin
    hist_update_before_q <= rst_ni && hist_in_update;
    if (!rst_ni) hist_reset_in_update_q <= hist_reset_in_update_q || hist_update_before_q;
    else hist_reset_in_update_q <= 1'b0;
  end

  `GPF_COVER(HistResetInUpdate, hist_reset_in_update_q)

  // LINK CAPTURE AND PLAYBACK
  // Taken at the APB port alone. The buffer that SPY_ADDR selects is followed from its accepted
  // writes, and the lock from the latest STATUS read, so a test reads STATUS before it enables
  // playback.
  localparam logic [9:0] StatusWord = 10'h004;
  localparam logic [9:0] CaptureCtrlWord = 10'h200;
  localparam logic [9:0] CaptureStatusWord = 10'h203;
  localparam logic [9:0] PlaybackCtrlWord = 10'h204;
  localparam logic [9:0] SpyAddrWord = 10'h208;
  localparam logic [9:0] SpyDataWord = 10'h209;

  logic       apb_end;
  logic       apb_accepted;
  logic       apb_refused;
  logic [2:0] spy_buffer_q;
  logic       spy_link;
  logic       locked_read_q;
  logic       playback_enable_q;
  logic       arm_write;
  logic       status_read;
  logic       playback_start;

  assign apb_end = psel_i && penable_i && pready_o;
  assign apb_accepted = apb_end && !pslverr_o;
  assign apb_refused = apb_end && pslverr_o;
  assign spy_link = spy_buffer_q < 3'd4;
  assign arm_write = pwrite_i && paddr_i[11:2] == CaptureCtrlWord && pwdata_i[0] && !pwdata_i[1];
  assign status_read = apb_accepted && !pwrite_i && paddr_i[11:2] == CaptureStatusWord;
  assign playback_start = apb_accepted && pwrite_i && paddr_i[11:2] == PlaybackCtrlWord
      && pwdata_i[0] && !playback_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_buffer_q      <= '0;
      locked_read_q     <= 1'b0;
      playback_enable_q <= 1'b0;
    end else if (apb_accepted) begin
      if (pwrite_i && paddr_i[11:2] == SpyAddrWord) spy_buffer_q <= pwdata_i[10:8];
      if (!pwrite_i && paddr_i[11:2] == StatusWord) locked_read_q <= prdata_o[0];
      if (pwrite_i && paddr_i[11:2] == PlaybackCtrlWord) playback_enable_q <= pwdata_i[0];
    end
  end

  `GPF_COVER(CaptureArmImmediate, apb_accepted && arm_write && pwdata_i[5:4] == 2'd0)
  `GPF_COVER(CaptureArmNextEvent, apb_accepted && arm_write && pwdata_i[5:4] == 2'd1)
  `GPF_COVER(CaptureArmCrossing, apb_accepted && arm_write && pwdata_i[5:4] == 2'd2)
  `GPF_COVER(CaptureArmError, apb_accepted && arm_write && pwdata_i[5:4] == 2'd3)

  // Refusals, one point per kind
  `GPF_COVER(CaptureArmRefused, apb_refused && arm_write)
  `GPF_COVER(SpyLinkReadRefused,
             apb_refused && !pwrite_i && paddr_i[11:2] == SpyDataWord && spy_link)
  `GPF_COVER(SpyLinkWriteRefused,
             apb_refused && pwrite_i && paddr_i[11:2] == SpyDataWord && spy_link)
  `GPF_COVER(SpyFrameWriteRefused,
             apb_refused && pwrite_i && paddr_i[11:2] == SpyDataWord && !spy_link)
  `GPF_COVER(SpyAddrRefused, apb_refused && pwrite_i && paddr_i[11:2] == SpyAddrWord)

  `GPF_COVER(CaptureLateRead, status_read && prdata_o[5])
  `GPF_COVER(CaptureFrameDroppedRead, status_read && prdata_o[19:16] != '0)
  `GPF_COVER(CaptureAbortAfterMarkRead, status_read && prdata_o[1] && prdata_o[4])

  `GPF_COVER(PlaybackStartLocked, playback_start && locked_read_q)
  `GPF_COVER(PlaybackStartUnlocked, playback_start && !locked_read_q)

endmodule

bind gpf_top gpf_top_cover u_cover (.*);
