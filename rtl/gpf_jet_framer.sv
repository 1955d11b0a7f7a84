// Jet frame builder with CRC, two-frame output buffer and jet lane.
`include "gpf_assert.svh"

module gpf_jet_framer #(
    parameter int unsigned FrameWords = gpf_pkg::JetFrameWords,
    parameter logic [7:0] HeaderTag = gpf_pkg::JetHeaderTag,
    parameter logic [7:0] TrailerTag = gpf_pkg::JetTrailerTag
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              frame_start_i,
    // The commit token and the PUPPI written bit of the record are not read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input gpf_pkg::jet_evt_t frame_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [gpf_pkg::WordW-1:0] word_i,
    input logic                      word_valid_i,

    output logic [gpf_pkg::WordW-1:0] jet_tdata_o,
    output logic                      jet_tvalid_o,
    input  logic                      jet_tready_i,
    output logic                      jet_tlast_o,

    output gpf_pkg::jet_cnt_t cnt_o
);

  import gpf_pkg::WordW;
  import gpf_pkg::CrcW;
  import gpf_pkg::jet_header_t;
  import gpf_pkg::jet_trailer_t;
  import gpf_pkg::jet_cnt_t;
  import gpf_pkg::SideMinus;
  import gpf_pkg::SidePlus;
  import gpf_crc_pkg::crc_step64;
  import gpf_crc_pkg::crc_step32;

  localparam int unsigned BufferWords = 2 * FrameWords;
  localparam int unsigned BufAddrW = $clog2(BufferWords);
  localparam int unsigned BacklogW = $clog2(BufferWords + 1);
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned OutCredits = 3;  // output register, two skid entries
  localparam logic [WordIndexW-1:0] LastWord = WordIndexW'(FrameWords - 1);

  `GPF_ASSERT_INIT(FrameFits, FrameWords >= 3)

  // DECISION
  logic        [BacklogW-1:0] backlog_q;  // words of written frames not yet transferred
  logic                       write_ok;
  logic                       drop_pending_q;
  jet_header_t                header;

  assign write_ok = backlog_q <= BacklogW'(FrameWords);

  always_comb begin
    header             = '0;
    header.tag         = HeaderTag;
    header.halo_plus   = frame_evt_i.tap.halo[SidePlus];
    header.halo_minus  = frame_evt_i.tap.halo[SideMinus];
    header.dropped     = drop_pending_q;
    header.vtx_missing = frame_evt_i.tap.vtx_missing;
    header.flags       = frame_evt_i.tap.flags;
    header.pup_emitted = frame_evt_i.tap.emitted;
    header.lost_seed   = frame_evt_i.lost_seeds != '0;
    header.jets        = frame_evt_i.jets;
    header.bx          = frame_evt_i.tap.bx;
  end

  // FRAME SEQUENCE
  // The record is held until the next strobe, so the trailer reads its
  // counts from the port.
  logic                          seq_q;
  logic         [WordIndexW-1:0] word_q;
  logic                          write_q;
  logic         [      CrcW-1:0] crc_q;
  logic                          seq_end;
  logic                          body_word;
  jet_trailer_t                  trailer;
  logic         [      CrcW-1:0] trailer_low;

  assign seq_end = seq_q && word_q == LastWord;
  assign body_word = seq_q && !seq_end;

  assign trailer_low = {TrailerTag, 8'h00, 8'(frame_evt_i.lost_seeds), 8'(frame_evt_i.unclustered)};

  always_comb begin
    trailer = jet_trailer_t'({~crc_step32(crc_q, trailer_low), trailer_low});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q          <= 1'b0;
      word_q         <= '0;
      write_q        <= 1'b0;
      drop_pending_q <= 1'b0;
      crc_q          <= '1;
    end else begin
      if (frame_start_i) begin
        seq_q          <= 1'b1;
        word_q         <= WordIndexW'(1);
        write_q        <= write_ok;
        drop_pending_q <= !write_ok;
        crc_q          <= crc_step64('1, header);
      end else if (seq_q) begin
        seq_q  <= !seq_end;
        word_q <= word_q + 1'b1;
        if (body_word) crc_q <= crc_step64(crc_q, word_i);
      end
    end
  end

  // OUTPUT BUFFER WRITE
  logic                buf_we;
  logic [BufAddrW-1:0] buf_waddr_q;
  logic [   WordW-1:0] buf_wdata;

  assign buf_we = (frame_start_i && write_ok) || (seq_q && write_q);

  always_comb begin
    if (frame_start_i) buf_wdata = header;
    else if (seq_end) buf_wdata = trailer;
    else buf_wdata = word_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_waddr_q <= '0;
    end else if (buf_we) begin
      buf_waddr_q <= (buf_waddr_q == BufAddrW'(BufferWords - 1)) ? '0 : buf_waddr_q + 1'b1;
    end
  end

  // OUTPUT BUFFER READ
  logic                  buf_re;
  logic [  BufAddrW-1:0] buf_raddr_q;
  logic [     WordW-1:0] buf_rdata;
  logic [  BacklogW-1:0] avail_q;  // words written and not yet read
  logic [WordIndexW-1:0] read_word_q;
  logic                  inflight_q;
  logic                  inflight_last_q;
  logic [           1:0] skid_count_q;
  logic                  out_valid_q;

  assign buf_re = avail_q != '0 &&
      (3'(out_valid_q) + 3'(skid_count_q) + 3'(inflight_q)) < 3'(OutCredits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_raddr_q     <= '0;
      avail_q         <= '0;
      read_word_q     <= '0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      avail_q    <= avail_q + BacklogW'(buf_we) - BacklogW'(buf_re);
      inflight_q <= buf_re;
      if (buf_re) begin
        buf_raddr_q     <= (buf_raddr_q == BufAddrW'(BufferWords - 1)) ? '0 : buf_raddr_q + 1'b1;
        read_word_q     <= (read_word_q == LastWord) ? '0 : read_word_q + 1'b1;
        inflight_last_q <= read_word_q == LastWord;
      end
    end
  end

  gpf_ram_1r1w #(
      .Depth(BufferWords),
      .Width(WordW)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buf_we),
      .waddr_i(buf_waddr_q),
      .wdata_i(buf_wdata),
      .re_i   (buf_re),
      .raddr_i(buf_raddr_q),
      .rdata_o(buf_rdata)
  );

  // OUTPUT REGISTER AND SKID
  logic             pop;
  logic             load_out;
  logic [WordW-1:0] out_data_q;
  logic             out_last_q;
  logic [WordW-1:0] skid_data_q  [2];
  logic [      1:0] skid_last_q;

  logic             out_valid_d;
  logic [WordW-1:0] out_data_d;
  logic             out_last_d;
  logic [      1:0] skid_count_d;
  logic [WordW-1:0] skid_data_d  [2];
  logic [      1:0] skid_last_d;

  assign pop      = out_valid_q && jet_tready_i;
  assign load_out = !out_valid_q || pop;

  always_comb begin
    out_valid_d  = out_valid_q;
    out_data_d   = out_data_q;
    out_last_d   = out_last_q;
    skid_count_d = skid_count_q;
    skid_data_d  = skid_data_q;
    skid_last_d  = skid_last_q;

    if (load_out) begin
      if (skid_count_q != '0) begin
        out_valid_d    = 1'b1;
        out_data_d     = skid_data_q[0];
        out_last_d     = skid_last_q[0];
        skid_data_d[0] = skid_data_q[1];
        skid_last_d[0] = skid_last_q[1];
        skid_count_d   = skid_count_q - 1'b1;
      end else begin
        out_valid_d = inflight_q;
        out_data_d  = buf_rdata;
        out_last_d  = inflight_last_q;
      end
    end

    if (inflight_q && !(load_out && skid_count_q == '0)) begin
      skid_data_d[skid_count_d[0]] = buf_rdata;
      skid_last_d[skid_count_d[0]] = inflight_last_q;
      skid_count_d                 = skid_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      skid_count_q <= '0;
      skid_last_q  <= '0;
    end else begin
      out_valid_q  <= out_valid_d;
      out_last_q   <= out_last_d;
      skid_count_q <= skid_count_d;
      skid_last_q  <= skid_last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q  <= out_data_d;
    skid_data_q <= skid_data_d;
  end

  assign jet_tdata_o  = out_data_q;
  assign jet_tvalid_o = out_valid_q;
  assign jet_tlast_o  = out_last_q;

  // BACKLOG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      backlog_q <= backlog_q + ((frame_start_i && write_ok) ? BacklogW'(FrameWords) : '0)
          - BacklogW'(pop);
    end
  end

  // COUNTERS
  jet_cnt_t cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= '0;
      if (frame_start_i) begin
        cnt_q.frame_written <= write_ok;
        cnt_q.frame_dropped <= !write_ok;
        cnt_q.jets          <= frame_evt_i.jets;
        cnt_q.unclustered   <= frame_evt_i.unclustered;
        cnt_q.lost_seeds    <= frame_evt_i.lost_seeds;
      end
    end
  end

  assign cnt_o = cnt_q;

  // CHECKS
`ifndef SYNTHESIS
  function automatic logic [WordIndexW-1:0] word_after(logic [WordIndexW-1:0] word,
                                                       int unsigned step);
    return WordIndexW'((int'(word) + step) % FrameWords);
  endfunction

  // Word positions on the lane and in the buffer, write delay, stall history
  logic [WordIndexW-1:0] lane_word_q;
  logic [WordIndexW-1:0] write_word_q;
  logic [           2:0] write_line_q;
  logic                  stalled_q;
  logic [  BacklogW-1:0] read_words;  // read from the buffer, not yet accepted
  logic [  BacklogW-1:0] unwritten_words;  // of the frame being written
  int                    buffer_span;
  logic                  inflight_on_last;
  logic                  skid_first_on_last;
  logic                  skid_second_on_last;

  assign read_words = BacklogW'(inflight_q) + BacklogW'(skid_count_q) + BacklogW'(out_valid_q);
  assign unwritten_words = (seq_q && write_q) ? BacklogW'(FrameWords) - BacklogW'(word_q) : '0;
  assign buffer_span = (int'(buf_waddr_q) + BufferWords - int'(buf_raddr_q)) % BufferWords;
  assign inflight_on_last = word_after(lane_word_q, int'(read_words) - 1) == LastWord;
  assign skid_first_on_last = word_after(lane_word_q, 1) == LastWord;
  assign skid_second_on_last = word_after(lane_word_q, 2) == LastWord;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_word_q  <= '0;
      write_word_q <= '0;
      write_line_q <= '0;
      stalled_q    <= 1'b0;
    end else begin
      if (pop) begin
        lane_word_q <= (lane_word_q == LastWord) ? '0 : lane_word_q + 1'b1;
      end
      if (buf_we) begin
        write_word_q <= (write_word_q == LastWord) ? '0 : write_word_q + 1'b1;
      end
      write_line_q <= {write_line_q[1:0], buf_we};
      if (jet_tvalid_o && !jet_tready_i) stalled_q <= 1'b1;
    end
  end
`endif

  `GPF_ASSERT(WordsOnSchedule, word_valid_i == body_word)
  `GPF_ASSERT(RecordHeld, !seq_q || frame_evt_i == $past(frame_evt_i))
  `GPF_ASSERT(LaneHeld, !$past(jet_tvalid_o && !jet_tready_i)
              || (jet_tvalid_o && jet_tdata_o == $past(jet_tdata_o) && jet_tlast_o == $past
              (jet_tlast_o)))
  `GPF_ASSERT(BacklogBound, backlog_q <= BacklogW'(BufferWords))
  `GPF_ASSERT(AvailBound, avail_q <= backlog_q)
  `GPF_ASSERT(CreditBound, (3'(out_valid_q) + 3'(skid_count_q) + 3'(inflight_q)) <= 3'(OutCredits))
  `GPF_ASSERT(NoOverwrite, !buf_we || avail_q < BacklogW'(BufferWords))
  `GPF_ASSERT(OneFrameAtATime, !frame_start_i || !seq_q)
  `GPF_ASSERT(WriteWhole, !buf_we || frame_start_i == (write_word_q == '0))
  `GPF_ASSERT(DecideOnFrameEnd, !frame_start_i || write_word_q == '0)
  `GPF_ASSERT(LaneLastOnTrailer, !jet_tvalid_o || jet_tlast_o == (lane_word_q == LastWord))
  `GPF_ASSERT(LaneHeaderTag,
              !(jet_tvalid_o && lane_word_q == '0) || jet_tdata_o[WordW-1-:8] == HeaderTag)
  `GPF_ASSERT(LaneTrailerTag, !(jet_tvalid_o && jet_tlast_o) || jet_tdata_o[31:24] == TrailerTag)

  // Output path bookkeeping
  `GPF_ASSERT(AddressRange, int'(buf_waddr_q) < BufferWords && int'(buf_raddr_q) < BufferWords)
  `GPF_ASSERT(WordRange,
              read_word_q <= LastWord && lane_word_q <= LastWord && write_word_q <= LastWord)
  `GPF_ASSERT(PathCount, backlog_q == avail_q + read_words + unwritten_words)
  `GPF_ASSERT(SkidBehindOutput, skid_count_q == '0 || (out_valid_q && skid_count_q <= 2'd2))
  `GPF_ASSERT(ReadPosition, read_word_q == word_after(lane_word_q, int'(read_words)))
  `GPF_ASSERT(WritePosition, write_word_q == word_after(read_word_q, int'(avail_q)))
  `GPF_ASSERT(ReadAddress, read_word_q == WordIndexW'(int'(buf_raddr_q) % FrameWords))
  `GPF_ASSERT(WriteAddress, write_word_q == WordIndexW'(int'(buf_waddr_q) % FrameWords))
  `GPF_ASSERT(BufferSpan, buffer_span == int'(avail_q) % BufferWords)
  `GPF_ASSERT(InflightLast, !inflight_q || inflight_last_q == inflight_on_last)
  `GPF_ASSERT(SkidFirstLast, skid_count_q == '0 || skid_last_q[0] == skid_first_on_last)
  `GPF_ASSERT(SkidSecondLast, skid_count_q < 2'd2 || skid_last_q[1] == skid_second_on_last)
  `GPF_ASSERT(SequenceWord, !seq_q || (word_q != '0 && word_q <= LastWord))
  `GPF_ASSERT(SequenceWrite, !(seq_q && write_q) || write_word_q == word_q)
  `GPF_ASSERT(SequenceIdle, seq_q || write_word_q == '0)

  // With the lane ready since reset, every buffer write is on the lane three cycles later.
  `GPF_ASSERT(ReadyLaneDelay, stalled_q || jet_tvalid_o == write_line_q[2])
`ifndef FORMAL
  // The formal tools do not take $isunknown.
  `GPF_ASSERT_KNOWN(LaneControlKnown, {jet_tvalid_o, jet_tlast_o})
  `GPF_ASSERT_KNOWN(LaneDataKnown, jet_tvalid_o ? jet_tdata_o : '0)
  `GPF_ASSERT_KNOWN(StartKnown, frame_start_i)
`endif

endmodule
