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
  localparam int unsigned BacklogW = $clog2(BufferWords + 1);
  localparam int unsigned WordIndexW = $clog2(FrameWords);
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

  // OUTPUT BUFFER
  logic                buf_we;
  logic [   WordW-1:0] buf_wdata;
  logic [BacklogW-1:0] unwritten_words;  // of the frame being written
  logic                pop;

  assign buf_we = (frame_start_i && write_ok) || (seq_q && write_q);
  assign unwritten_words = (seq_q && write_q) ? BacklogW'(FrameWords) - BacklogW'(word_q) : '0;
  assign pop = jet_tvalid_o && jet_tready_i;

  always_comb begin
    if (frame_start_i) buf_wdata = header;
    else if (seq_end) buf_wdata = trailer;
    else buf_wdata = word_i;
  end

  gpf_frame_buffer #(
      .FrameWords(FrameWords),
      .HeaderTag (HeaderTag),
      .TrailerTag(TrailerTag)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .we_i       (buf_we),
      .wdata_i    (buf_wdata),
      .backlog_i  (backlog_q),
      .unwritten_i(unwritten_words),
      .tdata_o    (jet_tdata_o),
      .tvalid_o   (jet_tvalid_o),
      .tready_i   (jet_tready_i),
      .tlast_o    (jet_tlast_o)
  );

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
  `GPF_ASSERT(WordsOnSchedule, word_valid_i == body_word)
  `GPF_ASSERT(RecordHeld, !seq_q || frame_evt_i == $past(frame_evt_i))
  `GPF_ASSERT(OneFrameAtATime, !frame_start_i || !seq_q)
  `GPF_ASSERT(WriteWhole, !buf_we || frame_start_i == (unwritten_words == '0))
  `GPF_ASSERT(SequenceWord, !seq_q || (word_q != '0 && word_q <= LastWord))
`ifndef FORMAL
  `GPF_ASSERT_KNOWN(StartKnown, frame_start_i)
`endif

endmodule
