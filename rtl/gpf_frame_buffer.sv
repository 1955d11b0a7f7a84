// Frame sequence, CRC and two-frame output buffer, shared by the framers.
`include "gpf_assert.svh"

module gpf_frame_buffer #(
    parameter int unsigned FrameWords = gpf_pkg::FrameWords,
    parameter logic [7:0] HeaderTag = gpf_pkg::HeaderTag,  // lane checks only
    parameter logic [7:0] TrailerTag = gpf_pkg::TrailerTag,
    parameter int unsigned WordIndexW = $clog2(FrameWords)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,       // decision, with the header
    input logic [gpf_pkg::WordW-1:0] header_i,
    input logic [gpf_pkg::WordW-1:0] word_i,        // taken while body_o is high
    input logic [ gpf_pkg::CrcW-1:0] trailer_low_i, // taken in the trailer cycle

    output logic                  write_ok_o,  // frame of start_i written, not dropped
    output logic                  dropped_o,   // dropped flag for the next header
    output logic [WordIndexW-1:0] word_o,      // frame word of the cycle, 1 to the trailer
    output logic                  body_o,

    output logic [gpf_pkg::WordW-1:0] tdata_o,
    output logic                      tvalid_o,
    input  logic                      tready_i,
    output logic                      tlast_o,

    input  logic                capture_i,  // the frame belongs to the marked event
    output gpf_pkg::spy_frame_t spy_o       // its words as formed, written or dropped
);

  import gpf_pkg::WordW;
  import gpf_pkg::CrcW;
  import gpf_crc_pkg::crc_step64;
  import gpf_crc_pkg::crc_step32;

  localparam int unsigned BufferWords = 2 * FrameWords;
  localparam int unsigned BacklogW = $clog2(BufferWords + 1);
  localparam int unsigned BufAddrW = $clog2(BufferWords);
  localparam int unsigned OutCredits = 3;  // output register, two skid entries
  localparam logic [WordIndexW-1:0] LastWord = WordIndexW'(FrameWords - 1);

  `GPF_ASSERT_INIT(FrameFits, FrameWords >= 3 && WordIndexW == $clog2(FrameWords))
  `GPF_ASSERT_INIT(IndexFits, WordIndexW <= gpf_pkg::SpyFrameIndexW)

  // DECISION
  logic [BacklogW-1:0] backlog_q;  // words of written frames not yet transferred
  logic                write_ok;
  logic                drop_pending_q;

  assign write_ok = backlog_q <= BacklogW'(FrameWords);

  // FRAME SEQUENCE
  logic                  seq_q;
  logic [WordIndexW-1:0] word_q;
  logic                  write_q;
  logic [      CrcW-1:0] crc_q;
  logic                  seq_end;
  logic                  body_word;
  logic [     WordW-1:0] trailer;

  assign seq_end   = seq_q && word_q == LastWord;
  assign body_word = seq_q && !seq_end;
  assign trailer   = {~crc_step32(crc_q, trailer_low_i), trailer_low_i};

  // Cleared at a clock edge, not at once, because the sequence and the backlog
  // reach the capture frame buffers through the formed word within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_q          <= 1'b0;
      word_q         <= '0;
      write_q        <= 1'b0;
      drop_pending_q <= 1'b0;
      crc_q          <= '1;
    end else begin
      if (start_i) begin
        seq_q          <= 1'b1;
        word_q         <= WordIndexW'(1);
        write_q        <= write_ok;
        drop_pending_q <= !write_ok;
        crc_q          <= crc_step64('1, header_i);
      end else if (seq_q) begin
        seq_q  <= !seq_end;
        word_q <= word_q + 1'b1;
        if (body_word) crc_q <= crc_step64(crc_q, word_i);
      end
    end
  end

  assign write_ok_o = write_ok;
  assign dropped_o  = drop_pending_q;
  assign word_o     = word_q;
  assign body_o     = body_word;

  // BUFFER WRITE
  logic                buf_we;
  logic [   WordW-1:0] buf_wdata;
  logic [BacklogW-1:0] unwritten_words;  // of the frame being written
  logic [BufAddrW-1:0] buf_waddr_q;

  assign buf_we = (start_i && write_ok) || (seq_q && write_q);
  assign unwritten_words = (seq_q && write_q) ? BacklogW'(FrameWords) - BacklogW'(word_q) : '0;

  always_comb begin
    if (start_i) buf_wdata = header_i;
    else if (seq_end) buf_wdata = trailer;
    else buf_wdata = word_i;
  end

  // CAPTURE TAP
  // Only the valid bit, the capture frame buffer's write enable, is cleared.
  // A clear of the index or the word could take effect in part at a reset
  // edge and move or split the word written there.
  gpf_pkg::spy_frame_t form;
  gpf_pkg::spy_frame_t spy_d;
  logic                spy_valid_q;
  gpf_pkg::spy_frame_t spy_data_q;

  assign form.valid   = start_i || seq_q;
  assign form.written = start_i ? write_ok : write_q;
  assign form.index   = start_i ? '0 : gpf_pkg::SpyFrameIndexW'(word_q);
  assign form.word    = buf_wdata;
  assign spy_d        = (form.valid && capture_i) ? form : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) spy_valid_q <= 1'b0;
    else spy_valid_q <= spy_d.valid;
  end

  always_ff @(posedge clk_i) begin
    spy_data_q <= spy_d;
  end

  always_comb begin
    spy_o       = spy_data_q;
    spy_o.valid = spy_valid_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_waddr_q <= '0;
    end else if (buf_we) begin
      buf_waddr_q <= (buf_waddr_q == BufAddrW'(BufferWords - 1)) ? '0 : buf_waddr_q + 1'b1;
    end
  end

  // READ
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

  assign pop      = out_valid_q && tready_i;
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

  assign tdata_o  = out_data_q;
  assign tvalid_o = out_valid_q;
  assign tlast_o  = out_last_q;

  // BACKLOG
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      backlog_q <= backlog_q + ((start_i && write_ok) ? BacklogW'(FrameWords) : '0) - BacklogW'(pop);
    end
  end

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
  int                    buffer_span;
  logic                  inflight_on_last;
  logic                  skid_first_on_last;
  logic                  skid_second_on_last;
  logic [WordIndexW-1:0] pending_word;

  assign read_words = BacklogW'(inflight_q) + BacklogW'(skid_count_q) + BacklogW'(out_valid_q);
  assign buffer_span = (int'(buf_waddr_q) + BufferWords - int'(buf_raddr_q)) % BufferWords;
  assign inflight_on_last = word_after(lane_word_q, int'(read_words) - 1) == LastWord;
  assign skid_first_on_last = word_after(lane_word_q, 1) == LastWord;
  assign skid_second_on_last = word_after(lane_word_q, 2) == LastWord;
  assign pending_word = (unwritten_words == '0) ? '0 : WordIndexW'(FrameWords - int'(unwritten_words));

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
      if (tvalid_o && !tready_i) stalled_q <= 1'b1;
    end
  end
`endif

  `GPF_ASSERT(LaneHeld, !$past(tvalid_o && !tready_i) || (tvalid_o && tdata_o == $past(tdata_o)
              && tlast_o == $past(tlast_o)))
  `GPF_ASSERT(BacklogBound, backlog_q <= BacklogW'(BufferWords))
  `GPF_ASSERT(AvailBound, avail_q <= backlog_q)
  `GPF_ASSERT(CreditBound, (3'(out_valid_q) + 3'(skid_count_q) + 3'(inflight_q)) <= 3'(OutCredits))
  `GPF_ASSERT(NoOverwrite, !buf_we || avail_q < BacklogW'(BufferWords))
  `GPF_ASSERT(LaneLastOnTrailer, !tvalid_o || tlast_o == (lane_word_q == LastWord))
  `GPF_ASSERT(LaneHeaderTag, !(tvalid_o && lane_word_q == '0) || tdata_o[WordW-1-:8] == HeaderTag)
  `GPF_ASSERT(LaneTrailerTag, !(tvalid_o && tlast_o) || tdata_o[31:24] == TrailerTag)

  // Frame sequence
  `GPF_ASSERT(OneFrameAtATime, !start_i || !seq_q)
  `GPF_ASSERT(SequenceWord, !seq_q || (word_q != '0 && word_q <= LastWord))
  `GPF_ASSERT(WriteWhole, !buf_we || start_i == (unwritten_words == '0))
  `GPF_ASSERT(DecideOnFrameEnd, !start_i || unwritten_words == '0)
  `GPF_ASSERT(FormedIsWritten, buf_we == (form.valid && form.written))
  `GPF_ASSERT(SpyFrameWhole, !(spy_o.valid && spy_o.index != '0) || ($past(spy_o.valid)
              && spy_o.index == $past(spy_o.index) + 1'b1))

  // Bookkeeping
  `GPF_ASSERT(AddressRange, int'(buf_waddr_q) < BufferWords && int'(buf_raddr_q) < BufferWords)
  `GPF_ASSERT(WordRange,
              read_word_q <= LastWord && lane_word_q <= LastWord && write_word_q <= LastWord)
  `GPF_ASSERT(UnwrittenRange, unwritten_words < BacklogW'(FrameWords))
  `GPF_ASSERT(PathCount, backlog_q == avail_q + read_words + unwritten_words)
  `GPF_ASSERT(SkidBehindOutput, skid_count_q == '0 || (out_valid_q && skid_count_q <= 2'd2))
  `GPF_ASSERT(ReadPosition, read_word_q == word_after(lane_word_q, int'(read_words)))
  `GPF_ASSERT(WritePosition, write_word_q == word_after(read_word_q, int'(avail_q)))
  `GPF_ASSERT(WritePending, write_word_q == pending_word)
  `GPF_ASSERT(ReadAddress, read_word_q == WordIndexW'(int'(buf_raddr_q) % FrameWords))
  `GPF_ASSERT(WriteAddress, write_word_q == WordIndexW'(int'(buf_waddr_q) % FrameWords))
  `GPF_ASSERT(BufferSpan, buffer_span == int'(avail_q) % BufferWords)
  `GPF_ASSERT(InflightLast, !inflight_q || inflight_last_q == inflight_on_last)
  `GPF_ASSERT(SkidFirstLast, skid_count_q == '0 || skid_last_q[0] == skid_first_on_last)
  `GPF_ASSERT(SkidSecondLast, skid_count_q < 2'd2 || skid_last_q[1] == skid_second_on_last)

  // With the lane ready since reset, every write is on the lane three cycles later.
  `GPF_ASSERT(ReadyLaneDelay, stalled_q || tvalid_o == write_line_q[2])
`ifndef FORMAL
  // The formal tools do not take $isunknown.
  `GPF_ASSERT_KNOWN(LaneControlKnown, {tvalid_o, tlast_o})
  `GPF_ASSERT_KNOWN(LaneDataKnown, tvalid_o ? tdata_o : '0)
`endif

`ifndef SYNTHESIS
  // READY LANE
  `GPF_ASSERT(ReadyLaneSkidEmpty, stalled_q || skid_count_q == '0)
  `GPF_ASSERT(ReadyLaneAvail, stalled_q || avail_q == BacklogW'(write_line_q[0]))

  // TAGS ON THE WAY TO THE LANE
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_holds(logic [WordIndexW-1:0] word, logic [WordW-1:0] data);
    if (word == '0) return data[WordW-1-:8] == HeaderTag;
    if (word == LastWord) return data[31:24] == TrailerTag;
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic waiting(int unsigned addr, logic [BufAddrW-1:0] raddr,
                                   logic [BacklogW-1:0] avail);
    int unsigned distance;
    distance = (addr >= int'(raddr)) ? addr - int'(raddr) : addr + BufferWords - int'(raddr);
    return distance < int'(avail);
  endfunction

  logic [WordIndexW-1:0] read_register_word;
  logic [WordIndexW-1:0] skid_first_word;
  logic [WordIndexW-1:0] skid_second_word;

  assign read_register_word = word_after(read_word_q, FrameWords - 1);
  assign skid_first_word = word_after(lane_word_q, 1);
  assign skid_second_word = word_after(lane_word_q, 2);

  `GPF_ASSERT(ReadRegisterTag, !inflight_q || tag_holds(read_register_word, buf_rdata))
  `GPF_ASSERT(SkidFirstTag, skid_count_q == '0 || tag_holds(skid_first_word, skid_data_q[0]))
  `GPF_ASSERT(SkidSecondTag, skid_count_q < 2'd2 || tag_holds(skid_second_word, skid_data_q[1]))

  // The macro build has no behavioural array, so the reference copy of the
  // wrapper, which the macro read data is checked against, is read instead.
  for (genvar frame = 0; frame < 2; frame++) begin : gen_buffer_tags
    localparam int unsigned HeaderAddr = frame * FrameWords;
    localparam int unsigned TrailerAddr = HeaderAddr + FrameWords - 1;

    logic [7:0] header_tag;
    logic [7:0] trailer_tag;
    logic       header_waiting;
    logic       trailer_waiting;

`ifdef GPF_MACRO_RAM
    assign header_tag  = u_buffer.shadow_q[HeaderAddr][WordW-1-:8];
    assign trailer_tag = u_buffer.shadow_q[TrailerAddr][31:24];
`else
    assign header_tag  = u_buffer.mem_q[HeaderAddr][WordW-1-:8];
    assign trailer_tag = u_buffer.mem_q[TrailerAddr][31:24];
`endif
    assign header_waiting  = waiting(HeaderAddr, buf_raddr_q, avail_q);
    assign trailer_waiting = waiting(TrailerAddr, buf_raddr_q, avail_q);

    `GPF_ASSERT(HeaderWaitingTag, !header_waiting || header_tag == HeaderTag)
    `GPF_ASSERT(TrailerWaitingTag, !trailer_waiting || trailer_tag == TrailerTag)
  end
`endif

endmodule
