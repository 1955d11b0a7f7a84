// Formal harness of the jet framer with a cadence grid and free records and words.
module gpf_jet_framer_formal #(
    parameter int unsigned FrameWords = 6,
    parameter int unsigned Cadence = 8,
    parameter bit Backpressure = 1'b0,
    parameter logic [7:0] HeaderTag = gpf_pkg::JetHeaderTag,
    parameter logic [7:0] TrailerTag = gpf_pkg::JetTrailerTag
) (
    input logic                                   clk_i,
    input logic                                   event_i,
    input gpf_pkg::jet_evt_t                      evt_i,
    input logic              [gpf_pkg::WordW-1:0] word_i,
    input logic                                   ready_i
);

  import gpf_pkg::WordW;

  localparam int unsigned PhaseW = $clog2(Cadence);
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned WordsW = $clog2(2 * FrameWords + 1);
  localparam int unsigned LaneDelay = 3;  // decision to header on the lane
  localparam int unsigned HistoryLen = LaneDelay + FrameWords - 1;
  localparam int unsigned DroppedBit = 53;

  // RESET
  // Reset is held for the two cycles that the interface asks of rst_ni. The
  // frame sequence clears at a clock edge, so after a single reset cycle
  // RecordHeld would read its random start through $past.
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
  // Bit i is set when a frame started i + 1 cycles ago.
  logic [HistoryLen-1:0] history_q;
  logic                  body;
  logic                  in_frame;

  assign body     = |history_q[FrameWords-3:0];
  assign in_frame = |history_q[FrameWords-2:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) history_q <= '0;
    else history_q <= {history_q[HistoryLen-2:0], start};
  end

  // RECORD
  // The record is held from its strobe to the next one.
  gpf_pkg::jet_evt_t evt_q;
  gpf_pkg::jet_evt_t evt;

  assign evt = start ? evt_i : evt_q;

  always_ff @(posedge clk_i) evt_q <= evt;

  // DESIGN
  logic                          ready;
  logic              [WordW-1:0] tdata;
  logic                          tvalid;
  logic                          tlast;
  gpf_pkg::jet_cnt_t             cnt;
  gpf_pkg::spy_frame_t           spy;

  assign ready = Backpressure ? ready_i : 1'b1;

  gpf_jet_framer #(
      .FrameWords(FrameWords),
      .HeaderTag (HeaderTag),
      .TrailerTag(TrailerTag)
  ) u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_start_i(start),
      .frame_evt_i  (evt),
      .word_i       (word_i),
      .word_valid_i (body),
      .jet_tdata_o  (tdata),
      .jet_tvalid_o (tvalid),
      .jet_tready_i (ready),
      .jet_tlast_o  (tlast),
      .cnt_o        (cnt),
      .spy_o        (spy)
  );

  // FRAME MODEL
  // Words written and not yet accepted decide between writing and dropping.
  logic                  accept;
  logic [    WordsW-1:0] words_q;
  logic                  write;
  logic                  write_q;
  logic                  dropped_q;
  logic                  frame_write;
  logic [WordIndexW-1:0] lane_word_q;

  assign accept      = tvalid && ready;
  assign write       = words_q <= WordsW'(FrameWords);
  assign frame_write = (start && write) || (in_frame && write_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      words_q     <= '0;
      write_q     <= 1'b0;
      dropped_q   <= 1'b0;
      lane_word_q <= '0;
    end else begin
      words_q <= words_q + ((start && write) ? WordsW'(FrameWords) : '0) - WordsW'(accept);
      if (start) begin
        write_q   <= write;
        dropped_q <= !write;
      end
      if (accept) begin
        lane_word_q <= (lane_word_q == WordIndexW'(FrameWords - 1)) ? '0 : lane_word_q + 1'b1;
      end
    end
  end

  // CAPTURE MODEL
  // Each formed word reaches the tap one cycle later when the record held
  // while it formed carries the capture bit.
  logic [WordW-1:0] formed_q;
  logic             spy_busy;

  assign spy_busy = |history_q[FrameWords-1:0];

  always_ff @(posedge clk_i) formed_q <= u_framer.u_out.buf_wdata;

  // PROPERTIES
  logic             stall_q;
  logic             frame_write_q;
  logic [WordW-1:0] tdata_q;
  logic             tlast_q;
  logic             lane_header;
  logic             lane_trailer;
  logic             lane_busy;

  always_ff @(posedge clk_i) begin
    stall_q <= rst_ni && tvalid && !ready;
    frame_write_q <= rst_ni && frame_write;
    tdata_q <= tdata;
    tlast_q <= tlast;
  end

  assign lane_header  = history_q[LaneDelay-1];
  assign lane_trailer = history_q[HistoryLen-1];
  assign lane_busy    = |history_q[LaneDelay-1+:FrameWords];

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
      if (history_q[0]) begin
        assert (cnt.frame_written == write_q && cnt.frame_dropped == !write_q);
      end else begin
        assert (cnt == '0);
      end
      if (accept) assert (words_q != '0);
      assert (words_q <= WordsW'(2 * FrameWords));

      // capture tap
      assert (spy.valid == (spy_busy && evt_q.tap.capture));
      if (!spy.valid) assert (spy == '0);
      if (spy.valid) begin
        assert (spy.written == write_q && spy.word == formed_q);
        for (int i = 0; i < FrameWords; i++) begin
          if (history_q[i]) assert (spy.index == gpf_pkg::SpyFrameIndexW'(i));
        end
      end

      // dropped flag of the next frame written
      if (start) assert (u_framer.u_out.buf_wdata[DroppedBit] == dropped_q);

      // strobes only on the grid
      for (int i = 0; i < HistoryLen; i++) begin
        if (history_q[i]) assert (phase_q == PhaseW'((i + 1) % Cadence));
      end

      // links to the design state
      assert (u_framer.u_out.seq_q == in_frame);
      for (int i = 0; i < FrameWords - 1; i++) begin
        if (history_q[i]) assert (u_framer.u_out.word_q == WordIndexW'(i + 1));
      end
      if (in_frame) assert (u_framer.u_out.write_q == write_q);
      assert (u_framer.u_out.drop_pending_q == dropped_q);
      assert (words_q == WordsW'(u_framer.u_out.backlog_q));
      assert (lane_word_q == u_framer.u_out.lane_word_q);

      // one frame per cadence while the lane has not stalled
      if (!Backpressure || !u_framer.u_out.stalled_q) begin
        assert (tvalid == lane_busy);
        assert (!tvalid || tlast == lane_trailer);
        assert (!lane_header || lane_word_q == '0);
        assert (!start || write);
        assert (u_framer.u_out.skid_count_q == '0);
        assert (u_framer.u_out.avail_q == WordsW'(frame_write_q));
      end
    end
  end

  if (Cadence < FrameWords || FrameWords < 3) begin : gen_cadence_check
    $error("cadence shorter than a frame, or a frame without a body word");
  end

endmodule
