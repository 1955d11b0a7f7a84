// Formal harness of the tau framer with free taus and records on a cadence grid.
module gpf_tau_framer_formal #(
    parameter int unsigned NumPes = 2,
    parameter int unsigned Cadence = 8,
    parameter bit Backpressure = 1'b0,
    parameter int unsigned DecisionDelay = gpf_pkg::TauDecisionCycle - gpf_pkg::TauEventCycle
) (
    input logic                                        clk_i,
    input logic                                        event_i,
    input logic              [   gpf_pkg::TauNumW-1:0] seeds_i,
    input gpf_pkg::tau_t                               tau_i,
    input logic              [gpf_pkg::TauRelIsoW-1:0] rel_iso_i,
    input gpf_pkg::tau_evt_t                           evt_i,
    input logic                                        ready_i
);

  import gpf_pkg::*;

  localparam int unsigned FrameWords = NumPes + 2;
  localparam int unsigned PhaseW = $clog2(Cadence);
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned WordsW = $clog2(2 * FrameWords + 1);
  localparam int unsigned LastClose = 3 * (NumPes - 1);  // closes 3 cycles apart
  localparam int unsigned EventDelay = LastClose + 1;  // record after the last close
  localparam int unsigned DecideDelay = EventDelay + DecisionDelay;
  localparam int unsigned LaneDelay = 3;  // decision to header on the lane
  localparam int unsigned HistoryLen = DecideDelay + LaneDelay + FrameWords - 1;
  localparam logic [TauCountW-1:0] CountMax = 7;

  // RESET
  // Reset is held for the two cycles that the interface asks of rst_ni. The
  // capture tap's word has no reset and is cleared by the first edge.
  logic [1:0] init_q = 2'b11;
  logic       rst_ni;

  always_ff @(posedge clk_i) init_q <= {1'b0, init_q[1]};

  assign rst_ni = !init_q[0];

  // CADENCE GRID
  // An event may start on every grid slot or skip it, as after a lock loss.
  logic [PhaseW-1:0] phase_q;
  logic              start;

  assign start = rst_ni && phase_q == '0 && event_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) phase_q <= '0;
    else phase_q <= (phase_q == PhaseW'(Cadence - 1)) ? '0 : phase_q + 1'b1;
  end

  // EVENT HISTORY
  // Bit i is set when an event started i + 1 cycles ago. The start is the
  // close of tau PE 0.
  logic [HistoryLen-1:0] history_q;
  logic [  HistoryLen:0] timeline;  // bit i: an event started i cycles ago
  logic [    NumPes-1:0] close_at;
  logic                  evt_at;
  logic                  decide_at;
  logic                  in_frame;

  assign timeline = {history_q, start};

  always_comb begin
    for (int j = 0; j < NumPes; j++) close_at[j] = timeline[3*j];
  end

  assign evt_at    = history_q[EventDelay-1];
  assign decide_at = history_q[DecideDelay-1];
  assign in_frame  = |history_q[DecideDelay+:FrameWords-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) history_q <= '0;
    else history_q <= {history_q[HistoryLen-2:0], start};
  end

  // CLOSES AND RECORD
  // Every PE closes in every event, the seeded ones first, and the settings
  // and record are held from close 0 and from the record strobe.
  logic [TauNumW-1:0] seeds_q;
  logic [TauNumW-1:0] seeds;
  logic [TauRelIsoW-1:0] rel_iso_q;
  logic [TauIndexW-1:0] close_index;
  logic close;
  tau_t tau;
  tau_cfg_t cfg;
  tau_evt_t evt;

  always_comb assume (seeds_i <= TauNumW'(NumPes));

  // A seeded tau holds its seed, a charged hadron
  always_comb if (close && tau.valid) assume (tau_i.prongs != '0);

  assign seeds = start ? seeds_i : seeds_q;
  assign close = |close_at;

  always_comb begin
    close_index = '0;
    for (int j = 0; j < NumPes; j++) if (close_at[j]) close_index = TauIndexW'(j);
    tau = '0;
    if (close) begin
      tau       = tau_i;
      tau.valid = TauNumW'(close_index) < seeds;
      if (!tau.valid) tau = '0;
    end
    cfg         = '0;
    cfg.rel_iso = start ? rel_iso_i : rel_iso_q;
    evt         = evt_i;
    evt.seeds   = seeds_q;
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      seeds_q   <= seeds_i;
      rel_iso_q <= rel_iso_i;
    end
  end

  // DESIGN
  logic                   ready;
  logic       [WordW-1:0] tdata;
  logic                   tvalid;
  logic                   tlast;
  tau_cnt_t               cnt;
  spy_frame_t             spy;

  assign ready = Backpressure ? ready_i : 1'b1;

  gpf_tau_framer #(
      .NumPes       (NumPes),
      .FrameWords   (FrameWords),
      .DecisionDelay(DecisionDelay)
  ) u_framer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tau_i       (tau),
      .tau_index_i (close_index),
      .tau_close_i (close),
      .cfg_i       (cfg),
      .evt_i       (evt),
      .evt_valid_i (evt_at),
      .tau_tdata_o (tdata),
      .tau_tvalid_o(tvalid),
      .tau_tready_i(ready),
      .tau_tlast_o (tlast),
      .cnt_o       (cnt),
      .spy_o       (spy)
  );

  // EXPECTED WORDS
  // The word of every close and the record of the event whose frame is
  // formed, by event parity.
  function automatic tau_word_t tau_word(tau_t value, logic [TauRelIsoW-1:0] rel_iso);
    tau_word_t word;
    word = '0;
    if (value.valid) begin
      word.iso = value.iso;
      word.isolated = 24'(value.iso) * 24'd256 <= 24'(value.pt) * 24'(rel_iso);
      if (value.prongs == 1 && value.strips == 0) word.mode = TauModeOneProng;
      else if (value.prongs == 1) word.mode = TauModeOneProngStrip;
      else if (value.prongs == 3) word.mode = TauModeThreeProng;
      else word.mode = TauModeOther;
      word.strips = (value.strips > CountMax) ? 3'd7 : TauFieldW'(value.strips);
      if (value.charge > 3) word.charge = 3'sd3;
      else if (value.charge < -4) word.charge = -3'sd4;
      else word.charge = TauFieldW'(value.charge);
      word.prongs = (value.prongs > CountMax) ? 3'd7 : TauFieldW'(value.prongs);
      word.phi = value.phi;
      word.eta = value.eta;
      word.pt = value.pt;
    end
    return word;
  endfunction

  logic                         close_bank_q;  // parity of the event whose taus close
  logic                         close_bank;
  tau_word_t [1:0][ NumPes-1:0] words_q;
  tau_evt_t  [1:0]              evt_q;
  logic                         frame_bank_q;
  logic      [1:0][TauNumW-1:0] isolated_q;

  assign close_bank = start ? !close_bank_q : close_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      close_bank_q <= 1'b0;
      frame_bank_q <= 1'b0;
    end else begin
      if (start) close_bank_q <= !close_bank_q;
      if (close) begin
        words_q[close_bank][close_index] <= tau_word(tau, cfg.rel_iso);
        if (close_index == '0)
          isolated_q[close_bank] <= TauNumW'(tau_word(tau, cfg.rel_iso).isolated);
        else
          isolated_q[close_bank] <= isolated_q[close_bank] + TauNumW'(tau_word(
              tau, cfg.rel_iso
          ).isolated);
      end
      if (evt_at) begin
        evt_q[close_bank] <= evt;
        frame_bank_q      <= close_bank;
      end
    end
  end

  // FRAME MODEL
  // Words written and not yet accepted decide between writing and dropping.
  logic                  accept;
  logic [    WordsW-1:0] words_in_q;
  logic                  write;
  logic                  write_q;
  logic                  dropped_q;
  logic                  frame_write;
  logic [WordIndexW-1:0] lane_word_q;

  assign accept      = tvalid && ready;
  assign write       = words_in_q <= WordsW'(FrameWords);
  assign frame_write = (decide_at && write) || (in_frame && write_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      words_in_q  <= '0;
      write_q     <= 1'b0;
      dropped_q   <= 1'b0;
      lane_word_q <= '0;
    end else begin
      words_in_q <= words_in_q + ((decide_at && write) ? WordsW'(FrameWords) : '0)
          - WordsW'(accept);
      if (decide_at) begin
        write_q   <= write;
        dropped_q <= !write;
      end
      if (accept) begin
        lane_word_q <= (lane_word_q == WordIndexW'(FrameWords - 1)) ? '0 : lane_word_q + 1'b1;
      end
    end
  end

  // Frame word in each cycle of the sequence
  logic [WordIndexW-1:0] frame_word;

  always_comb begin
    frame_word = '0;
    for (int k = 1; k < FrameWords; k++) begin
      if (history_q[DecideDelay-1+k]) frame_word = WordIndexW'(k);
    end
  end

  // CAPTURE MODEL
  // Each formed word reaches the tap one cycle later when the record of its
  // frame carries the capture bit. The next record can arrive with the
  // trailer, so the bit is taken as the word forms.
  logic             spy_capture_q;
  logic [WordW-1:0] formed_q;
  logic             spy_busy;

  assign spy_busy = |history_q[DecideDelay+:FrameWords];

  always_ff @(posedge clk_i) begin
    spy_capture_q <= evt_q[frame_bank_q].tap.capture;
    formed_q      <= u_framer.u_out.buf_wdata;
  end

  // PROPERTIES
  logic                    stall_q;
  logic                    frame_write_q;
  logic        [WordW-1:0] tdata_q;
  logic                    tlast_q;
  logic                    lane_header;
  logic                    lane_trailer;
  logic                    lane_busy;
  tau_header_t             header;
  tau_evt_t                frame_evt;
  logic        [WordW-1:0] buf_wdata;

  always_ff @(posedge clk_i) begin
    stall_q <= rst_ni && tvalid && !ready;
    frame_write_q <= rst_ni && frame_write;
    tdata_q <= tdata;
    tlast_q <= tlast;
  end

  assign lane_header  = history_q[DecideDelay-1+LaneDelay];
  assign lane_trailer = history_q[HistoryLen-1];
  assign lane_busy    = |history_q[DecideDelay-1+LaneDelay+:FrameWords];
  assign frame_evt    = evt_q[frame_bank_q];
  assign buf_wdata    = u_framer.u_out.buf_wdata;

  always_comb begin
    header             = '0;
    header.tag         = TauHeaderTag;
    header.halo_plus   = frame_evt.tap.halo[SidePlus];
    header.halo_minus  = frame_evt.tap.halo[SideMinus];
    header.dropped     = dropped_q;
    header.vtx_missing = frame_evt.tap.vtx_missing;
    header.flags       = frame_evt.tap.flags;
    header.pup_emitted = frame_evt.tap.emitted;
    header.lost_seed   = frame_evt.lost_seeds != '0;
    header.isolated    = isolated_q[frame_bank_q];
    header.taus        = frame_evt.seeds;
    header.bx          = frame_evt.tap.bx;
  end

  always_comb begin
    if (rst_ni) begin
      // lane held until accepted
      if (stall_q) assert (tvalid && tdata == tdata_q && tlast == tlast_q);

      // whole frames on the lane
      if (tvalid) begin
        assert (tlast == (lane_word_q == WordIndexW'(FrameWords - 1)));
        if (lane_word_q == '0) assert (tdata[WordW-1-:8] == TauHeaderTag);
        if (tlast) assert (tdata[31:24] == TauTrailerTag);
      end

      // decision a fixed delay after the record, written or dropped whole,
      // and no word beyond those written
      assert (u_framer.decide == decide_at);
      assert (u_framer.u_out.buf_we == frame_write);
      if (history_q[DecideDelay]) begin
        assert (cnt.frame_written == write_q && cnt.frame_dropped == !write_q);
        assert (cnt.taus == frame_evt.seeds);
        assert (cnt.isolated == isolated_q[frame_bank_q]);
        assert (cnt.lost_seeds == frame_evt.lost_seeds);
      end else begin
        assert (cnt == '0);
      end
      if (accept) assert (words_in_q != '0);
      assert (words_in_q <= WordsW'(2 * FrameWords));

      // header, taus in seed order and the trailer's own fields
      if (frame_write) begin
        if (decide_at)
          assert (buf_wdata == WordW'(header));
          else if (frame_word == WordIndexW'(FrameWords - 1)) begin
            assert (buf_wdata[31:0] == {TauTrailerTag, 16'h0000, 8'(frame_evt.lost_seeds)});
          end else begin
            assert (buf_wdata == WordW'(words_q[frame_bank_q][frame_word-1]));
          end
      end

      // capture tap
      assert (spy.valid == (spy_busy && spy_capture_q));
      if (!spy.valid) assert (spy == '0);
      if (spy.valid) begin
        assert (spy.written == write_q && spy.word == formed_q);
        for (int i = 0; i < FrameWords; i++) begin
          if (history_q[DecideDelay+i]) assert (spy.index == SpyFrameIndexW'(i));
        end
      end

      // strobes only on the grid
      for (int i = 0; i < HistoryLen; i++) begin
        if (history_q[i]) assert (phase_q == PhaseW'((i + 1) % Cadence));
      end

      // links to the design state
      assert (u_framer.u_out.seq_q == in_frame);
      for (int k = 1; k < FrameWords; k++) begin
        if (history_q[DecideDelay-1+k]) assert (u_framer.u_out.word_q == WordIndexW'(k));
      end
      if (in_frame) assert (u_framer.u_out.write_q == write_q);
      assert (u_framer.u_out.drop_pending_q == dropped_q);
      assert (words_in_q == WordsW'(u_framer.u_out.backlog_q));
      assert (lane_word_q == u_framer.u_out.lane_word_q);

      // one frame per cadence while the lane has not stalled
      if (!Backpressure || !u_framer.u_out.stalled_q) begin
        assert (tvalid == lane_busy);
        assert (!tvalid || tlast == lane_trailer);
        assert (!lane_header || lane_word_q == '0);
        assert (!decide_at || write);
        assert (u_framer.u_out.skid_count_q == '0);
        assert (u_framer.u_out.avail_q == WordsW'(frame_write_q));
      end
    end
  end

  // LINKS TO THE TAU STORE
  // The word pipeline, the store, the counts and the record of the framer
  // equal the harness's, which lets the induction close.
  logic                                  close_q;
  logic                                  last_bank_q;
  logic      [TauIndexW-1:0]             last_index_q;
  tau_word_t                             last_word_q;
  logic                                  last_valid_q;
  logic      [          1:0][NumPes-1:0] filled_q;  // word written since reset
  logic      [          1:0][NumPes-1:0] seeded_q;
  logic      [          1:0][NumPes-1:0] written_q;  // words of the latest event of the bank
  logic                                  evt_seen_q;
  logic                                  started_q;
  logic                                  pending;  // started, record not yet out
  logic      [TauIndexW-1:0]             next_index;
  logic                                  closed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      close_q    <= 1'b0;
      filled_q   <= '0;
      seeded_q   <= '0;
      written_q  <= '0;
      evt_seen_q <= 1'b0;
      started_q  <= 1'b0;
    end else begin
      close_q <= close;
      if (start) started_q <= 1'b1;
      if (close) begin
        last_bank_q  <= close_bank;
        last_index_q <= close_index;
        last_word_q  <= tau_word(tau, cfg.rel_iso);
        last_valid_q <= tau.valid;
      end
      if (close_q) begin
        filled_q[last_bank_q][last_index_q] <= 1'b1;
        if (last_index_q == '0) begin
          written_q[last_bank_q] <= NumPes'(1);
          seeded_q[last_bank_q]  <= NumPes'(last_valid_q);
        end else begin
          written_q[last_bank_q][last_index_q] <= 1'b1;
          seeded_q[last_bank_q][last_index_q]  <= last_valid_q;
        end
      end
      if (evt_at) evt_seen_q <= 1'b1;
    end
  end

  assign pending = |history_q[EventDelay-1:0];

  always_comb begin
    next_index = '0;
    closed     = 1'b0;
    for (int j = 0; j < NumPes - 1; j++)
    if (timeline[3*j+1+:3] != '0) next_index = TauIndexW'(j + 1);
    for (int i = 3 * (NumPes - 1) + 1; i <= EventDelay; i++) if (timeline[i]) closed = 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_framer.next_index_q == next_index);
      assert (u_framer.event_closed_q == closed);
      assert (u_framer.bank_q == close_bank_q);
      assert (u_framer.word_write_q == close_q);
      if (close_q) begin
        assert (u_framer.word_bank_q == last_bank_q);
        assert (u_framer.word_index_q == last_index_q);
        assert (u_framer.word_seeded_q == last_valid_q);
        assert (u_framer.stored_word == last_word_q);
      end
      assert (u_framer.written_q == written_q);
      assert (u_framer.seeded_q == seeded_q);
      for (int b = 0; b < 2; b++) begin
        for (int j = 0; j < NumPes; j++) begin
          if (filled_q[b][j] && !(close_q && last_bank_q == 1'(b) && last_index_q == TauIndexW'(j))) begin
            assert (u_framer.store_q[b][j] == words_q[b][j]);
          end
        end
        if (filled_q[b][0] && !(close_q && last_bank_q == 1'(b))) begin
          assert (u_framer.isolated_count_q[b] == isolated_q[b]);
        end
        for (int j = 0; j < NumPes; j++) begin
          if (written_q[b][j] && !(close_q && last_bank_q == 1'(b) && last_index_q == TauIndexW'(j)))
            assert (seeded_q[b][j] == (words_q[b][j].prongs != '0));
        end
      end
      for (int i = 0; i < DecisionDelay; i++) begin
        assert (u_framer.strobe_q[i] == history_q[EventDelay+i]);
      end
      // words of the event whose taus close, and of the event before
      begin
        int recent;
        recent = -1;
        for (int i = LastClose + 1; i >= 2; i--) if (timeline[i]) recent = i;
        for (int b = 0; b < 2; b++) begin
          for (int j = 0; j < NumPes; j++) begin
            if (written_q[b][j]) assert (filled_q[b][j]);
            if (j > 0 && filled_q[b][j]) assert (filled_q[b][j-1]);
            if (j > 0 && seeded_q[b][j]) assert (seeded_q[b][j-1]);
            if (started_q && close_bank_q == 1'(b) && !timeline[1] && (recent < 0 || recent >= 3 * j + 2))
              assert (seeded_q[b][j] == (TauNumW'(j) < seeds_q));
            if (seeded_q[b][j]) assert (written_q[b][j]);
            if (recent >= 0 && close_bank_q == 1'(b)) begin
              assert (written_q[b][j] == (recent >= 3 * j + 2));
            end else if (filled_q[b][0]) begin
              assert (written_q[b][j]);
            end
          end
        end
      end
      if (started_q && !pending) assert (evt_seen_q && frame_bank_q == close_bank_q);
      if (started_q) assert (seeds_q <= TauNumW'(NumPes));
      if (|history_q[HistoryLen-1:EventDelay]) assert (evt_seen_q);
      if (pending && evt_seen_q) assert (frame_bank_q == !close_bank_q);
      if (!started_q) assert (!evt_seen_q && history_q == '0 && filled_q == '0 && !close_q);
      if (evt_seen_q) begin
        assert (u_framer.evt_q == frame_evt);
        assert (u_framer.read_bank_q == frame_bank_q);
        assert (written_q[frame_bank_q] == '1);
        if (frame_bank_q == close_bank_q) assert (frame_evt.seeds == seeds_q);
        assert (TauNumW'($countones(seeded_q[frame_bank_q])) == frame_evt.seeds);
      end
      if (frame_word != '0 && int'(frame_word) <= int'(NumPes)) begin
        assert (u_framer.body_q == WordW'(words_q[frame_bank_q][frame_word-1]));
      end
    end
  end

  if (Cadence < FrameWords + DecisionDelay || Cadence < 3 * NumPes) begin : gen_cadence_check
    $error("cadence shorter than a frame or than the closes of an event");
  end

endmodule
