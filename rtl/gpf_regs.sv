// APB4 register block with the configuration shadow, the commit token and the counters.
module gpf_regs
  import gpf_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // APB4 slave
    input  logic         [                11:0] paddr_i,
    input  logic                                psel_i,
    input  logic                                penable_i,
    input  logic                                pwrite_i,
    input  logic         [                31:0] pwdata_i,
    input  logic         [                 3:0] pstrb_i,
    input  logic         [                 2:0] pprot_i,
    output logic                                pready_o,
    output logic         [                31:0] prdata_o,
    output logic                                pslverr_o,
    // configuration and commit
    output cfg_t                                cfg_o,
    output pup_cfg_t                            pup_cfg_o,
    output logic                                commit_pending_o,
    input  logic                                commit_take_i,
    output logic                                commit_now_o,
    input  logic                                evt_start_i,
    input  logic                                frame_done_i,
    input  logic                                frame_commit_i,
    // status and counter increments
    input  logic                                locked_i,
    input  logic         [             BxW-1:0] expected_bx_i,
    input  rx_cnt_t      [        NumLinks-1:0] rx_cnt_i,
    input  region_cnt_t  [        NumLinks-1:0] region_cnt_i,
    input  event_cnt_t                          event_cnt_i,
    input  event_cnt_t                          pup_event_cnt_i,
    // halo exchange
    output halo_cfg_t                           halo_cfg_o,
    input  halo_rx_cnt_t [        NumSides-1:0] halo_rx_cnt_i,
    input  halo_cnt_t                           halo_cnt_i,
    // jet lane
    output jet_cfg_t                            jet_cfg_o,
    input  jet_cnt_t                            jet_cnt_i,
    // tau lane
    output tau_cfg_t                            tau_cfg_o,
    input  tau_cnt_t                            tau_cnt_i,
    // occupancy histograms
    output logic                                hist_swap_o,
    output hist_widths_t                        hist_widths_o,
    output logic                                hist_read_o,
    output logic         [ $clog2(NumHist)-1:0] hist_read_hist_o,
    output logic         [$clog2(HistBins)-1:0] hist_read_bin_o,
    input  logic         [        HistBinW-1:0] hist_read_data_i,
    input  logic                                hist_pending_i,
    input  hist_widths_t                        hist_frozen_widths_i,
    input  logic         [      HistEventW-1:0] hist_frozen_events_i,
    // link capture and playback
    output spy_ctrl_t                           spy_ctrl_o,
    output spy_access_t                         spy_access_o,
    input  spy_status_t                         spy_status_i,
    input  spy_read_t                           spy_read_i,
    input  spy_cnt_t                            spy_cnt_i
);

  `include "gpf_assert.svh"

  localparam int unsigned InFlightW = 4;
  localparam logic [31:0] IdValue = 32'h4750_4643;
  localparam logic [31:0] VersionValue = 32'h0001_0600;

  // ADDRESS MAP
  // Pages are paddr_i[11:8], words within a page are paddr_i[7:2].
  localparam logic [3:0] PageControl = 4'h0;
  localparam logic [3:0] PageResolution = 4'h1;
  localparam logic [3:0] PageLink = 4'h2;
  localparam logic [3:0] PageEvent = 4'h3;
  localparam logic [1:0] WindowQuarter = 2'b01;  // paddr_i[11:10], pages 4 to 7
  localparam logic [3:0] PageSpy = 4'h8;
  localparam int unsigned HistIndexW = $clog2(NumHist);
  localparam int unsigned BinIndexW = $clog2(HistBins);
  localparam int unsigned WindowBinLsb = 2;
  localparam int unsigned WindowHistLsb = WindowBinLsb + BinIndexW;
  localparam int unsigned HistStatusWidthsLsb = 16;
  localparam int unsigned HistWidthsW = $bits(hist_widths_t);

  localparam logic [5:0] WordId = 6'h00;
  localparam logic [5:0] WordVersion = 6'h01;
  localparam logic [5:0] WordCtrl = 6'h02;
  localparam logic [5:0] WordCommit = 6'h03;
  localparam logic [5:0] WordStatus = 6'h04;
  localparam logic [5:0] WordExpectedBx = 6'h05;
  localparam logic [5:0] WordHistCtrl = 6'h06;
  localparam logic [5:0] WordHistWidths = 6'h07;
  localparam logic [5:0] WordHistStatus = 6'h08;
  localparam logic [5:0] WordHistEvents = 6'h09;
  localparam logic [5:0] WordRegionCenter = 6'h10;
  localparam logic [5:0] WordRegionCore = 6'h11;
  localparam logic [5:0] WordRegionHalo = 6'h12;
  localparam logic [5:0] WordSuppress = 6'h13;
  localparam logic [5:0] WordThrHadron = 6'h14;  // THR_* in class order to 0x18
  localparam logic [5:0] WordBandEdge01 = 6'h19;
  localparam logic [5:0] WordBandEdge2 = 6'h1A;
  localparam logic [5:0] WordDzCut01 = 6'h1B;
  localparam logic [5:0] WordDzCut23 = 6'h1C;
  localparam logic [5:0] WordHadDr2 = 6'h1D;
  localparam logic [5:0] WordEmDr2 = 6'h1E;
  localparam logic [5:0] WordMuDr2 = 6'h1F;
  localparam logic [5:0] WordEleTag = 6'h20;
  localparam logic [5:0] WordResK = 6'h21;
  localparam logic [5:0] WordPuppiR2 = 6'h22;
  localparam logic [5:0] WordHaloCtrl = 6'h23;
  localparam logic [5:0] WordPupSuppress = 6'h2C;
  localparam logic [5:0] WordPupThrHadron = 6'h2D;  // PUP_THR_* in class order to 0x31
  localparam logic [5:0] WordJetSeed = 6'h32;
  localparam logic [5:0] WordJetCone = 6'h33;
  localparam logic [5:0] WordJetHt = 6'h34;
  localparam logic [5:0] WordTauSeed = 6'h35;
  localparam logic [5:0] WordTauCone = 6'h36;
  localparam logic [5:0] WordTauIso = 6'h37;
  localparam logic [5:0] WordShadowFirst = WordRegionCenter;
  localparam logic [5:0] WordShadowLast = WordTauIso;
  localparam logic [3:0] GroupMedian = 4'h9;  // words 0x24 to 0x27
  localparam logic [3:0] GroupRms = 4'hA;  // words 0x28 to 0x2B
  localparam logic [1:0] BlockHadRes = 2'd0;
  localparam logic [1:0] BlockEmRes = 2'd1;

  function automatic logic [31:0] merge_bytes(logic [31:0] old_word, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  logic [3:0] page;
  logic [5:0] word;
  logic [1:0] block;
  logic [3:0] entry;

  logic pready_q;
  logic access;
  logic control_word;
  logic thr_word;
  logic pup_thr_word;
  logic [5:0] thr_offset;
  logic [5:0] pup_thr_offset;
  logic [2:0] thr_class;
  logic [2:0] pup_thr_class;
  logic counter_word;
  logic mapped;
  logic read_only;
  logic guarded;  // refused while COMMIT_BUSY
  logic shadow;
  logic error;
  logic write_ok;
  logic ctrl_select;
  logic commit_select;
  logic counter_clear;
  logic commit_write;
  logic hist_ctrl_select;
  logic hist_widths_select;
  logic window;
  logic [31:0] read_data;
  logic [31:0] counter_data;
  logic [31:0] merged;

  cfg_t cfg_d;
  cfg_t cfg_q;
  cfg_t cfg_written;
  pup_cfg_t pup_cfg_d;
  pup_cfg_t pup_cfg_q;
  pup_cfg_t pup_cfg_written;
  halo_cfg_t halo_cfg_d;
  halo_cfg_t halo_cfg_q;
  halo_cfg_t halo_cfg_written;
  jet_cfg_t jet_cfg_d;
  jet_cfg_t jet_cfg_q;
  jet_cfg_t jet_cfg_written;
  tau_cfg_t tau_cfg_d;
  tau_cfg_t tau_cfg_q;
  tau_cfg_t tau_cfg_written;

  logic pending_d;
  logic pending_q;
  logic busy_d;
  logic busy_q;
  logic commit_now_d;
  logic commit_now_q;
  logic event_active;
  logic [InFlightW-1:0] in_flight_d;
  logic [InFlightW-1:0] in_flight_q;

  logic read_slot;
  logic window_request;
  logic hist_read_q;
  logic window_wait_q;
  logic [HistIndexW-1:0] read_hist_q;
  logic [BinIndexW-1:0] read_bin_q;
  logic hist_swap_d;
  logic hist_swap_q;
  hist_widths_t hist_widths_d;
  hist_widths_t hist_widths_q;

  logic spy_hit;
  logic spy_read_only;
  logic spy_refuse;
  logic spy_hold;
  logic spy_waiting;
  logic [31:0] spy_data;

  logic unused_apb;

  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  // APB RESPONSE
  // Window and SPY_DATA reads are caught in their setup phase, so the pready
  // flop is already low in the first access cycle. An access phase that was
  // already running when reset was released is caught in its first cycle,
  // pready low from reset, and waits one cycle more.
  assign read_slot = psel_i & !pwrite_i
                     & (!penable_i | (!pready_q & !hist_read_q & !window_wait_q & !spy_waiting));
  assign window_request = read_slot & window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      hist_read_q <= 1'b0;
      window_wait_q <= 1'b0;
    end else begin
      pready_q <= !(window_request | hist_read_q | spy_hold);
      hist_read_q <= window_request;
      window_wait_q <= hist_read_q;
    end
  end

  assign page = paddr_i[11:8];
  assign word = paddr_i[7:2];
  assign block = paddr_i[7:6];
  assign entry = paddr_i[5:2];

  assign access = psel_i & penable_i & pready_q;
  assign error = !mapped | (pwrite_i & read_only) | (pwrite_i & guarded & busy_q) | spy_refuse;
  assign write_ok = access & pwrite_i & !error;

  assign ctrl_select = (page == PageControl) && (word == WordCtrl);
  assign commit_select = (page == PageControl) && (word == WordCommit);
  assign counter_clear = write_ok & ctrl_select & pstrb_i[0] & pwdata_i[0];
  assign commit_write = write_ok & commit_select & pstrb_i[0] & pwdata_i[0];
  assign hist_ctrl_select = (page == PageControl) && (word == WordHistCtrl);
  assign hist_widths_select = (page == PageControl) && (word == WordHistWidths);

  assign pready_o = pready_q;
  assign pslverr_o = access & error;
  assign prdata_o = (access && !pwrite_i) ? read_data : '0;

  // DECODE
  assign control_word = (page == PageControl) && (word <= WordHistEvents);
  assign window = paddr_i[11:10] == WindowQuarter;
  assign thr_offset = word - WordThrHadron;
  assign pup_thr_offset = word - WordPupThrHadron;
  assign thr_class = 3'(thr_offset);
  assign pup_thr_class = 3'(pup_thr_offset);
  assign thr_word = (word >= WordThrHadron) && (32'(thr_offset) < NumClasses);
  assign pup_thr_word = (word >= WordPupThrHadron) && (32'(pup_thr_offset) < NumClasses);
  assign shadow = ((page == PageControl) && (word >= WordShadowFirst) && (word <= WordShadowLast))
                  || ((page == PageResolution) && (block == BlockHadRes || block == BlockEmRes));
  assign mapped = control_word | shadow | counter_word | window | spy_hit;
  assign read_only = (control_word && !ctrl_select && !commit_select && !hist_ctrl_select
                      && !hist_widths_select) | counter_word | window | spy_read_only;
  assign guarded = shadow | commit_select;

  // READ
  always_comb begin
    read_data = '0;
    unique case (page)
      PageControl: begin
        unique case (word)
          WordId: read_data = IdValue;
          WordVersion: read_data = VersionValue;
          WordStatus: read_data = {29'd0, pending_q, busy_q, locked_i};
          WordExpectedBx: read_data = 32'(expected_bx_i);
          WordHistWidths: read_data = 32'(hist_widths_q);
          WordHistStatus: begin
            read_data[HistStatusWidthsLsb+:HistWidthsW] = hist_frozen_widths_i;
            read_data[0] = hist_swap_q | hist_pending_i;
          end
          WordHistEvents: read_data = hist_frozen_events_i;
          WordRegionCenter: read_data = {5'd0, cfg_q.center_phi, 4'd0, cfg_q.center_eta};
          WordRegionCore: read_data = {7'd0, cfg_q.core_phi_half, 7'd0, cfg_q.core_eta_half};
          WordRegionHalo: read_data = {7'd0, cfg_q.halo_phi, 7'd0, cfg_q.halo_eta};
          WordSuppress: read_data = {7'd0, cfg_q.weight_threshold, 15'd0, cfg_q.chs_enable};
          WordBandEdge01: read_data = {5'd0, cfg_q.band_edge[1], 5'd0, cfg_q.band_edge[0]};
          WordBandEdge2: read_data = {21'd0, cfg_q.band_edge[2]};
          WordDzCut01: read_data = {6'd0, cfg_q.dz_cut[1], 6'd0, cfg_q.dz_cut[0]};
          WordDzCut23: read_data = {6'd0, cfg_q.dz_cut[3], 6'd0, cfg_q.dz_cut[2]};
          WordHadDr2: read_data = {16'd0, cfg_q.had_dr2_max};
          WordEmDr2: read_data = {16'd0, cfg_q.em_dr2_max};
          WordMuDr2: read_data = {16'd0, cfg_q.mu_dr2_max};
          WordEleTag: read_data = {16'd0, cfg_q.ele_ep_tolerance, 4'd0, cfg_q.ele_quality_min};
          WordResK: read_data = {24'd0, cfg_q.res_k};
          WordPuppiR2: read_data = {cfg_q.r0_sq, cfg_q.rmin_sq};
          WordHaloCtrl: read_data = {29'd0, halo_cfg_q};
          WordPupSuppress: read_data = {7'd0, pup_cfg_q.weight_threshold, 16'd0};
          WordJetSeed: read_data = {18'd0, jet_cfg_q.seed_threshold};
          WordJetCone: read_data = {16'd0, jet_cfg_q.cone_dr2};
          WordJetHt: read_data = {5'd0, jet_cfg_q.ht_eta, jet_cfg_q.ht_threshold};
          WordTauSeed: read_data = {18'd0, tau_cfg_q.seed_threshold};
          WordTauCone: read_data = {tau_cfg_q.iso_dr2, tau_cfg_q.signal_dr2};
          WordTauIso: read_data = {24'd0, tau_cfg_q.rel_iso};
          default: begin
            if (thr_word) read_data = {18'd0, cfg_q.pt_threshold[thr_class]};
            else if (pup_thr_word) read_data = {18'd0, pup_cfg_q.pt_threshold[pup_thr_class]};
            else if (word[5:2] == GroupMedian) read_data = {16'd0, cfg_q.median[word[1:0]]};
            else if (word[5:2] == GroupRms) read_data = {16'd0, cfg_q.rms[word[1:0]]};
          end
        endcase
      end
      PageResolution: begin
        if (block == BlockHadRes) read_data = {16'd0, cfg_q.had_res[entry]};
        else if (block == BlockEmRes) read_data = {16'd0, cfg_q.em_res[entry]};
      end
      PageLink, PageEvent: read_data = counter_data;
      PageSpy: read_data = spy_data;
      default: begin
        if (window) read_data = hist_read_data_i;
      end
    endcase
  end

  // SHADOW MERGE
  // Bytes without a strobe keep the current register value.
  assign merged = merge_bytes(read_data, pwdata_i, pstrb_i);

  always_comb begin
    cfg_written = cfg_q;
    pup_cfg_written = pup_cfg_q;
    halo_cfg_written = halo_cfg_q;
    jet_cfg_written = jet_cfg_q;
    tau_cfg_written = tau_cfg_q;
    if (page == PageResolution) begin
      if (block == BlockHadRes) cfg_written.had_res[entry] = merged[15:0];
      else cfg_written.em_res[entry] = merged[15:0];
    end else begin
      unique case (word)
        WordRegionCenter: begin
          cfg_written.center_eta = merged[11:0];
          cfg_written.center_phi = merged[26:16];
        end
        WordRegionCore: begin
          cfg_written.core_eta_half = merged[8:0];
          cfg_written.core_phi_half = merged[24:16];
        end
        WordRegionHalo: begin
          cfg_written.halo_eta = merged[8:0];
          cfg_written.halo_phi = merged[24:16];
        end
        WordSuppress: begin
          cfg_written.chs_enable = merged[0];
          cfg_written.weight_threshold = merged[24:16];
        end
        WordBandEdge01: begin
          cfg_written.band_edge[0] = merged[10:0];
          cfg_written.band_edge[1] = merged[26:16];
        end
        WordBandEdge2: cfg_written.band_edge[2] = merged[10:0];
        WordDzCut01: begin
          cfg_written.dz_cut[0] = merged[9:0];
          cfg_written.dz_cut[1] = merged[25:16];
        end
        WordDzCut23: begin
          cfg_written.dz_cut[2] = merged[9:0];
          cfg_written.dz_cut[3] = merged[25:16];
        end
        WordHadDr2: cfg_written.had_dr2_max = merged[15:0];
        WordEmDr2: cfg_written.em_dr2_max = merged[15:0];
        WordMuDr2: cfg_written.mu_dr2_max = merged[15:0];
        WordEleTag: begin
          cfg_written.ele_quality_min  = merged[3:0];
          cfg_written.ele_ep_tolerance = merged[15:8];
        end
        WordResK: cfg_written.res_k = merged[7:0];
        WordPuppiR2: begin
          cfg_written.rmin_sq = merged[15:0];
          cfg_written.r0_sq   = merged[31:16];
        end
        WordHaloCtrl: halo_cfg_written = merged[2:0];
        WordPupSuppress: pup_cfg_written.weight_threshold = merged[24:16];
        WordJetSeed: jet_cfg_written.seed_threshold = merged[13:0];
        WordJetCone: jet_cfg_written.cone_dr2 = merged[15:0];
        WordJetHt: begin
          jet_cfg_written.ht_threshold = merged[15:0];
          jet_cfg_written.ht_eta = merged[26:16];
        end
        WordTauSeed: tau_cfg_written.seed_threshold = merged[13:0];
        WordTauCone: begin
          tau_cfg_written.signal_dr2 = merged[15:0];
          tau_cfg_written.iso_dr2 = merged[31:16];
        end
        WordTauIso: tau_cfg_written.rel_iso = merged[7:0];
        default: begin
          if (thr_word) cfg_written.pt_threshold[thr_class] = merged[13:0];
          else if (pup_thr_word) pup_cfg_written.pt_threshold[pup_thr_class] = merged[13:0];
          else if (word[5:2] == GroupMedian) cfg_written.median[word[1:0]] = merged[15:0];
          else if (word[5:2] == GroupRms) cfg_written.rms[word[1:0]] = merged[15:0];
        end
      endcase
    end
  end

  // SHADOW
  assign cfg_d = (write_ok && shadow) ? cfg_written : cfg_q;
  assign pup_cfg_d = (write_ok && shadow) ? pup_cfg_written : pup_cfg_q;
  assign halo_cfg_d = (write_ok && shadow) ? halo_cfg_written : halo_cfg_q;
  assign jet_cfg_d = (write_ok && shadow) ? jet_cfg_written : jet_cfg_q;
  assign tau_cfg_d = (write_ok && shadow) ? tau_cfg_written : tau_cfg_q;

  // The settings and commit_now_q are cleared at a clock edge, not at once,
  // because the geometry and the send enable reach the exchange output group
  // within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= cfg_default();
      pup_cfg_q <= pup_cfg_default();
      halo_cfg_q <= halo_cfg_default();
      jet_cfg_q <= jet_cfg_default();
      tau_cfg_q <= tau_cfg_default();
    end else begin
      cfg_q <= cfg_d;
      pup_cfg_q <= pup_cfg_d;
      halo_cfg_q <= halo_cfg_d;
      jet_cfg_q <= jet_cfg_d;
      tau_cfg_q <= tau_cfg_d;
    end
  end

  assign cfg_o = cfg_q;
  assign pup_cfg_o = pup_cfg_q;
  assign halo_cfg_o = halo_cfg_q;
  assign jet_cfg_o = jet_cfg_q;
  assign tau_cfg_o = tau_cfg_q;

  // COMMIT TOKEN
  // An event that starts in the decision cycle is counted as in flight, so
  // commit_now never lands inside an event that did not take the token.
  assign event_active = (in_flight_q != '0) | evt_start_i;

  always_comb begin
    pending_d = pending_q;
    busy_d = busy_q;
    commit_now_d = pending_q & ~event_active & ~commit_take_i;

    if (commit_take_i) begin
      pending_d = 1'b0;
    end
    if (frame_done_i && frame_commit_i) begin
      busy_d = 1'b0;
    end
    if (commit_now_d) begin
      pending_d = 1'b0;
      busy_d = 1'b0;
    end
    if (commit_write) begin
      pending_d = 1'b1;
      busy_d = 1'b1;
    end
  end

  always_comb begin
    in_flight_d = in_flight_q;
    if (evt_start_i && !frame_done_i) begin
      in_flight_d = in_flight_q + 1'b1;
    end else if (!evt_start_i && frame_done_i) begin
      in_flight_d = in_flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      busy_q <= 1'b0;
      in_flight_q <= '0;
    end else begin
      pending_q <= pending_d;
      busy_q <= busy_d;
      in_flight_q <= in_flight_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) commit_now_q <= 1'b0;
    else commit_now_q <= commit_now_d;
  end

  assign commit_pending_o = pending_q;
  assign commit_now_o = commit_now_q;

  // HISTOGRAM CONTROL
  assign hist_swap_d = write_ok & hist_ctrl_select & pstrb_i[0] & pwdata_i[0];
  assign hist_widths_d = (write_ok && hist_widths_select) ? merged[HistWidthsW-1:0] : hist_widths_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_swap_q <= 1'b0;
      hist_widths_q <= HistWidthsReset;
      read_hist_q <= '0;
      read_bin_q <= '0;
    end else begin
      hist_swap_q   <= hist_swap_d;
      hist_widths_q <= hist_widths_d;
      if (window_request) begin
        read_hist_q <= paddr_i[WindowHistLsb+:HistIndexW];
        read_bin_q  <= paddr_i[WindowBinLsb+:BinIndexW];
      end
    end
  end

  assign hist_swap_o = hist_swap_q;
  assign hist_widths_o = hist_widths_q;
  assign hist_read_o = hist_read_q;
  assign hist_read_hist_o = read_hist_q;
  assign hist_read_bin_o = read_bin_q;

  // LINK CAPTURE AND PLAYBACK
  gpf_regs_spy u_spy (
      .clk_i,
      .rst_ni,
      .paddr_i,
      .pwrite_i,
      .pwdata_i,
      .pstrb_i,
      .access_i   (access),
      .write_ok_i (write_ok),
      .read_slot_i(read_slot),
      .merged_i   (merged),
      .hit_o      (spy_hit),
      .read_only_o(spy_read_only),
      .refuse_o   (spy_refuse),
      .rdata_o    (spy_data),
      .hold_o     (spy_hold),
      .waiting_o  (spy_waiting),
      .spy_ctrl_o,
      .spy_access_o,
      .spy_status_i,
      .spy_read_i
  );

  // COUNTERS
  gpf_regs_counters u_counters (
      .clk_i,
      .rst_ni,
      .paddr_i,
      .clear_i    (counter_clear),
      .apb_error_i(pslverr_o),
      .rx_cnt_i,
      .region_cnt_i,
      .event_cnt_i,
      .pup_event_cnt_i,
      .halo_rx_cnt_i,
      .halo_cnt_i,
      .jet_cnt_i,
      .tau_cnt_i,
      .spy_cnt_i,
      .hit_o      (counter_word),
      .rdata_o    (counter_data)
  );

  // ASSERTIONS
  // penable_i alone is legal, because a bus shares PENABLE among its completers. A
  // requester reset together with the block may drop its transfer, so the hold
  // through the wait states is checked from the second cycle out of reset.
  `GPF_ASSERT(ApbAccessAfterSetup, !(psel_i && penable_i) || ($past(psel_i) && (!$past(penable_i)
              || !$past(pready_o))))
  `GPF_ASSERT(ApbAccessHeld, !$past(rst_ni && psel_i && !(penable_i && pready_o))
              || (psel_i && penable_i))
  `GPF_ASSERT(ApbStableInAccess, !(psel_i && penable_i) || (paddr_i == $past(paddr_i)
              && pwrite_i == $past(pwrite_i) && pprot_i == $past(pprot_i)))
  `GPF_ASSERT(ApbDataStableInAccess, !(psel_i && penable_i && pwrite_i) || ($past(pwdata_i)
              == pwdata_i && $past(pstrb_i) == pstrb_i))
  `GPF_ASSERT(ApbEnableDropsAfterAccess, !$past(psel_i && penable_i && pready_o) || !penable_i)
  `GPF_ASSERT(ReadyOutOfReset, !$past(rst_ni)
              || pready_o || hist_read_q || window_wait_q || spy_waiting)
  `GPF_ASSERT(
      WindowReadWaits,
      !(hist_read_q || window_wait_q) || (!pready_o && psel_i && penable_i && !pwrite_i && window))
  `GPF_ASSERT(WindowDataAfterWait, !(access && !pwrite_i && window) || $past(window_wait_q))
  `GPF_ASSERT(ErrorOnlyInAccess, !pslverr_o || (psel_i && penable_i && pready_o))
  `GPF_ASSERT(GuardedWriteRefused, !(access && pwrite_i && guarded && busy_q) || pslverr_o)

`ifndef SYNTHESIS
  // The settings change only by a write or at an edge at which rst_ni is low.
  logic reset_q;
  logic shadow_open_q;
  logic settings_at_reset;

  always_ff @(posedge clk_i) begin
    reset_q       <= !rst_ni;
    shadow_open_q <= !rst_ni || (write_ok && shadow);
  end

  assign settings_at_reset = {cfg_q, pup_cfg_q, halo_cfg_q, jet_cfg_q, tau_cfg_q} == {
    cfg_default(), pup_cfg_default(), halo_cfg_default(), jet_cfg_default(), tau_cfg_default()
  };
`endif

  `GPF_ASSERT(ShadowHeldWhileBusy, !$past(busy_q) || cfg_q == $past(cfg_q))
  `GPF_ASSERT(ShadowOnlyByWrite, shadow_open_q || cfg_q == $past(cfg_q))
  `GPF_ASSERT(PupShadowHeldWhileBusy, !$past(busy_q) || pup_cfg_q == $past(pup_cfg_q))
  `GPF_ASSERT(PupShadowOnlyByWrite, shadow_open_q || pup_cfg_q == $past(pup_cfg_q))
  `GPF_ASSERT(HaloShadowHeldWhileBusy, !$past(busy_q) || halo_cfg_q == $past(halo_cfg_q))
  `GPF_ASSERT(HaloShadowOnlyByWrite, shadow_open_q || halo_cfg_q == $past(halo_cfg_q))
  `GPF_ASSERT(JetShadowHeldWhileBusy, !$past(busy_q) || jet_cfg_q == $past(jet_cfg_q))
  `GPF_ASSERT(JetShadowOnlyByWrite, shadow_open_q || jet_cfg_q == $past(jet_cfg_q))
  `GPF_ASSERT(TauShadowHeldWhileBusy, !$past(busy_q) || tau_cfg_q == $past(tau_cfg_q))
  `GPF_ASSERT(TauShadowOnlyByWrite, shadow_open_q || tau_cfg_q == $past(tau_cfg_q))
  `GPF_ASSERT(SettingsReset, !reset_q || settings_at_reset)
  `GPF_ASSERT(PendingImpliesBusy, !pending_q || busy_q)
  `GPF_ASSERT(CommitSetsBusy, !$past(commit_write) || (pending_q && busy_q))
  `GPF_ASSERT(PendingHeld, !$past(pending_q) || pending_q || $past(commit_take_i) || commit_now_o)
  `GPF_ASSERT(BusyHeld, !$past(busy_q) || busy_q || $past(frame_done_i && frame_commit_i)
              || commit_now_o)
  `GPF_ASSERT(CommitNowFromPending, !commit_now_o || ($past(pending_q) && !pending_q && !busy_q))
  `GPF_ASSERT(CommitNowIdle, !commit_now_o || (in_flight_q == '0 && !evt_start_i))
  `GPF_ASSERT(TakeOnlyWhenPending, !commit_take_i || pending_q)
  `GPF_ASSERT(TokenFrameOnlyWhenBusy, !(frame_done_i && frame_commit_i) || (busy_q && !pending_q))
  `GPF_ASSERT(InFlightNoUnderflow, !(frame_done_i && !evt_start_i) || in_flight_q != '0)
  `GPF_ASSERT(InFlightNoOverflow, !(evt_start_i && !frame_done_i) || in_flight_q != '1)
`ifndef FORMAL
  // The formal tools do not take $isunknown.
  `GPF_ASSERT_KNOWN(ResponseKnown, {pready_o, pslverr_o, prdata_o})
`endif

endmodule
