// Formal harness of the framer with a cadence grid, a sorter drain and a free word store.
module gpf_framer_formal #(
    parameter int unsigned FrameWords = 6,
    parameter int unsigned Slots = 4,
    parameter int unsigned CountW = 3,
    parameter int unsigned ReadLatency = 2,
    parameter int unsigned DecisionDelay = 4,
    parameter int unsigned Cadence = 6,
    parameter bit Backpressure = 1'b0,
    parameter logic [7:0] HeaderTag = gpf_pkg::HeaderTag,
    parameter logic [7:0] TrailerTag = gpf_pkg::TrailerTag
) (
    input logic                                       clk_i,
    input logic                                       event_i,
    input logic               [           CountW-1:0] kept_i,
    input logic               [           CountW-1:0] truncated_i,
    input logic               [  gpf_pkg::IndexW-1:0] index_i,
    input logic                                       desc_valid_i,
    input gpf_pkg::evt_desc_t                         desc_i,
    input logic               [  gpf_pkg::CountW-1:0] suppressed_i,
    input logic               [   gpf_pkg::WordW-1:0] word_i,
    input logic                                       ready_i,
    input logic               [gpf_pkg::NumSides-1:0] flags_i,
    input logic                                       flags_valid_i
);

  import gpf_pkg::WordW;
  import gpf_pkg::NumSides;

  localparam int unsigned PhaseW = $clog2(Cadence);
  localparam int unsigned SlotCountW = $clog2(Slots + 1);
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned WordsW = $clog2(2 * FrameWords + 1);
  localparam int unsigned DelayW = $clog2(DecisionDelay + 1);
  localparam int unsigned LaneDelay = 3;  // decision to header on the lane
  localparam int unsigned HistoryLen = DecisionDelay + LaneDelay + FrameWords - 1;
  localparam int unsigned FlagDepth = 4;
  localparam int unsigned FlagCountW = $clog2(FlagDepth + 1);
  localparam int unsigned HaloMinusBit = 54;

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

  // SORTER DRAIN
  logic [SlotCountW-1:0] slot_q;
  logic [    CountW-1:0] kept_q;
  logic [    CountW-1:0] kept;
  logic [SlotCountW-1:0] slot;
  logic                  drain_active;
  logic                  drain_valid;

  assign kept         = start ? kept_i : kept_q;
  assign slot         = start ? '0 : slot_q;
  assign drain_active = start || slot_q < SlotCountW'(Slots);
  assign drain_valid  = drain_active && SlotCountW'(kept) > slot;

  always_comb begin
    if (start) assume (kept_i <= CountW'(Slots));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_q <= SlotCountW'(Slots);
      kept_q <= '0;
    end else begin
      kept_q <= kept;
      if (drain_active) slot_q <= slot + 1'b1;
    end
  end

  // EVENT HISTORY
  // Bit i is set when an event started i + 1 cycles ago.
  logic [HistoryLen-1:0] history_q;
  logic                  decision;
  logic                  decision_q;
  logic                  pending;

  assign decision = history_q[DecisionDelay-1];
  assign pending  = |history_q[DecisionDelay-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      history_q  <= '0;
      decision_q <= 1'b0;
    end else begin
      history_q  <= {history_q[HistoryLen-2:0], start};
      decision_q <= decision;
    end
  end

  // HALO FLAGS
  // Reports come in event order, each before the descriptor of its event, and
  // at most four wait. A queue of the harness keeps them apart from the design.
  logic                                flags_push;
  logic                                flags_pop;
  logic [FlagCountW-1:0]               flags_count_q;
  logic [ FlagDepth-1:0][NumSides-1:0] flags_queue_q;
  logic [  NumSides-1:0]               frame_flags_q;
  logic                                desc_valid;

  // The descriptor of the next event arrives after the decision, with its flags reported.
  assign desc_valid = desc_valid_i && !pending && rst_ni && flags_count_q != '0;
  assign flags_push = rst_ni && flags_valid_i && flags_count_q < FlagCountW'(FlagDepth);
  assign flags_pop  = desc_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flags_count_q <= '0;
      frame_flags_q <= '0;
    end else begin
      flags_count_q <= flags_count_q + FlagCountW'(flags_push) - FlagCountW'(flags_pop);
      if (flags_pop) frame_flags_q <= flags_queue_q[0];
      for (int i = 0; i < FlagDepth; i++) begin
        if (flags_push && 32'(flags_count_q) - 32'(flags_pop) == i) begin
          flags_queue_q[i] <= flags_i;
        end else if (flags_pop) begin
          flags_queue_q[i] <= (i + 1 < FlagDepth) ? flags_queue_q[(i+1)%FlagDepth] : '0;
        end
      end
    end
  end

  // WORD STORE
  // Free data with the read latency, and the zero word after a cycle without a read.
  logic                   word_read;
  logic [ReadLatency-1:0] reads_q;
  logic [      WordW-1:0] word;

  assign word = reads_q[ReadLatency-1] ? word_i : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reads_q <= '0;
    else reads_q <= {reads_q[ReadLatency-2:0], word_read};
  end

  // DESIGN
  logic                                         ready;
  logic                [   gpf_pkg::IndexW-1:0] word_index;
  logic                [gpf_pkg::EventSetW-1:0] word_set;
  logic                [             WordW-1:0] tdata;
  logic                                         tvalid;
  logic                                         tlast;
  logic                                         frame_done;
  logic                                         frame_commit;
  gpf_pkg::event_cnt_t                          cnt;
  gpf_pkg::spy_frame_t                          spy;

  assign ready = Backpressure ? ready_i : 1'b1;

  gpf_framer #(
      .FrameWords   (FrameWords),
      .Slots        (Slots),
      .CountW       (CountW),
      .ReadLatency  (ReadLatency),
      .DecisionDelay(DecisionDelay),
      .HeaderTag    (HeaderTag),
      .TrailerTag   (TrailerTag)
  ) u_framer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .drain_first_i     (start),
      .drain_active_i    (drain_active),
      .drain_valid_i     (drain_valid),
      .drain_index_i     (index_i),
      .drain_kept_i      (kept),
      .drain_truncated_i (truncated_i),
      .desc_valid_i      (desc_valid),
      .desc_i            (desc_i),
      .suppressed_i      (suppressed_i),
      .halo_flags_i      (flags_i),
      .halo_flags_valid_i(flags_push),
      .word_read_o       (word_read),
      .word_index_o      (word_index),
      .word_set_o        (word_set),
      .word_i            (word),
      .out_tdata_o       (tdata),
      .out_tvalid_o      (tvalid),
      .out_tready_i      (ready),
      .out_tlast_o       (tlast),
      .frame_done_o      (frame_done),
      .frame_commit_o    (frame_commit),
      .cnt_o             (cnt),
      .spy_o             (spy)
  );

  // FRAME MODEL
  // Words written and not yet accepted decide between writing and dropping.
  logic                  accept;
  logic [    WordsW-1:0] words_q;
  logic                  write;
  logic                  write_q;
  logic                  frame_write;
  logic [WordIndexW-1:0] lane_word_q;

  assign accept      = tvalid && ready;
  assign write       = words_q <= WordsW'(FrameWords);
  assign frame_write = (decision && write) || (|history_q[DecisionDelay+:FrameWords-1] && write_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      words_q     <= '0;
      write_q     <= 1'b0;
      lane_word_q <= '0;
    end else begin
      words_q <= words_q + ((decision && write) ? WordsW'(FrameWords) : '0) - WordsW'(accept);
      if (decision) write_q <= write;
      if (accept) begin
        lane_word_q <= (lane_word_q == WordIndexW'(FrameWords - 1)) ? '0 : lane_word_q + 1'b1;
      end
    end
  end

  // CAPTURE MODEL
  // A frame carries the capture bit of the descriptor held at its decision,
  // and each formed word reaches the tap one cycle later.
  logic             desc_capture_q;
  logic             frame_capture_q;
  logic [WordW-1:0] formed_q;
  logic             spy_busy;

  assign spy_busy = |history_q[DecisionDelay+:FrameWords];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_capture_q  <= 1'b0;
      frame_capture_q <= 1'b0;
    end else begin
      if (desc_valid) desc_capture_q <= desc_i.capture;
      if (decision) frame_capture_q <= desc_capture_q;
    end
    formed_q <= u_framer.u_out.buf_wdata;
  end

  // PROPERTIES
  logic             stall_q;
  logic [WordW-1:0] tdata_q;
  logic             tlast_q;
  logic             lane_header;
  logic             lane_trailer;
  logic             lane_busy;

  always_ff @(posedge clk_i) begin
    stall_q <= rst_ni && tvalid && !ready;
    tdata_q <= tdata;
    tlast_q <= tlast;
  end

  assign lane_header  = history_q[DecisionDelay+LaneDelay-1];
  assign lane_trailer = history_q[HistoryLen-1];
  assign lane_busy    = |history_q[DecisionDelay+LaneDelay-1+:FrameWords];

  always_comb begin
    if (rst_ni) begin
      // lane held until accepted
      if (stall_q) assert (tvalid && tdata == tdata_q && tlast == tlast_q);

      // whole frames on the lane
      if (tvalid) begin
        assert (tlast == (lane_word_q == WordIndexW'(FrameWords - 1)));
        if (lane_word_q == '0) assert (tdata[WordW-1-:8] == HeaderTag);
        if (tlast) assert (tdata[31:24] == TrailerTag);
      end

      // written or dropped whole, and no word beyond those written
      assert (u_framer.u_out.buf_we == frame_write);
      assert (frame_done == decision_q);
      if (decision_q) assert (cnt.frame_written == write_q && cnt.frame_dropped == !write_q);
      if (accept) assert (words_q != '0);
      assert (words_q <= WordsW'(2 * FrameWords));

      // capture tap
      assert (spy.valid == (spy_busy && frame_capture_q));
      if (!spy.valid) assert (spy == '0);
      if (spy.valid) begin
        assert (spy.written == write_q && spy.word == formed_q);
        for (int i = 0; i < FrameWords; i++) begin
          if (history_q[DecisionDelay+i]) assert (spy.index == gpf_pkg::SpyFrameIndexW'(i));
        end
      end

      // header flags from the oldest report, and the queue as reported
      if (u_framer.decide) begin
        assert (u_framer.u_out.buf_wdata[HaloMinusBit+:NumSides] == frame_flags_q);
      end
      assert (u_framer.flag_count_q == flags_count_q);
      assert (flags_count_q <= FlagCountW'(FlagDepth));
      for (int i = 0; i < FlagDepth; i++) begin
        if (i < flags_count_q) assert (u_framer.flag_queue_q[i] == flags_queue_q[i]);
      end
      assert (u_framer.frame_flags_q == frame_flags_q);

      // links to the design state
      assert (u_framer.decide == decision);
      assert (u_framer.decide_pending_q == pending);
      for (int i = 0; i < DecisionDelay; i++) begin
        if (history_q[i]) assert (u_framer.decide_delay_q == DelayW'(DecisionDelay - 1 - i));
      end
      assert (u_framer.u_out.seq_q == |history_q[DecisionDelay+:FrameWords-1]);
      for (int i = 1; i < FrameWords; i++) begin
        if (history_q[DecisionDelay-1+i]) assert (u_framer.u_out.word_q == WordIndexW'(i));
      end
      if (u_framer.u_out.seq_q) assert (u_framer.u_out.write_q == write_q);
      assert (words_q == WordsW'(u_framer.u_out.backlog_q));
      assert (lane_word_q == u_framer.u_out.lane_word_q);
      assert (u_framer.desc_q.capture == desc_capture_q);
      assert (u_framer.frame_capture_q == frame_capture_q);

      // one frame per cadence with the lane ready
      if (!Backpressure) begin
        assert (tvalid == lane_busy);
        assert (!tvalid || tlast == lane_trailer);
        assert (!lane_header || lane_word_q == '0);
        assert (!decision || write);
      end
    end
  end

  if (Cadence < FrameWords || Cadence < DecisionDelay) begin : gen_cadence_check
    $error("cadence shorter than a frame or the decision delay");
  end

endmodule
