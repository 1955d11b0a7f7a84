// Jet frame builder with CRC, two-frame output buffer and jet lane.
`include "gpf_assert.svh"

module gpf_jet_framer
  import gpf_pkg::*;
#(
    // These hide the package constants of the same names, which belong to
    // the main and PUPPI lanes.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned FrameWords = JetFrameWords,
    parameter logic [7:0] HeaderTag = JetHeaderTag,
    parameter logic [7:0] TrailerTag = JetTrailerTag
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     frame_start_i,
    // The commit token and the PUPPI written bit of the record are not read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_evt_t frame_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [WordW-1:0] word_i,
    input logic             word_valid_i,

    output logic [WordW-1:0] jet_tdata_o,
    output logic             jet_tvalid_o,
    input  logic             jet_tready_i,
    output logic             jet_tlast_o,

    output jet_cnt_t cnt_o,

    output spy_frame_t spy_o  // words of the marked event's frame
);

  localparam int unsigned WordIndexW = $clog2(FrameWords);

  `GPF_ASSERT_INIT(FrameFits, FrameWords >= 3)

  // FRAME
  // The record is held until the next strobe, so the trailer reads its
  // counts from the port.
  logic                         write_ok;
  logic                         dropped;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [WordIndexW-1:0] frame_word;  // the sums unit sends the words in order
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         body_word;
  jet_header_t                  header;
  logic        [      CrcW-1:0] trailer_low;

  always_comb begin
    header             = '0;
    header.tag         = HeaderTag;
    header.halo_plus   = frame_evt_i.tap.halo[SidePlus];
    header.halo_minus  = frame_evt_i.tap.halo[SideMinus];
    header.dropped     = dropped;
    header.vtx_missing = frame_evt_i.tap.vtx_missing;
    header.flags       = frame_evt_i.tap.flags;
    header.pup_emitted = frame_evt_i.tap.emitted;
    header.lost_seed   = frame_evt_i.lost_seeds != '0;
    header.jets        = frame_evt_i.jets;
    header.bx          = frame_evt_i.tap.bx;
  end

  assign trailer_low = {TrailerTag, 8'h00, 8'(frame_evt_i.lost_seeds), 8'(frame_evt_i.unclustered)};

  gpf_frame_buffer #(
      .FrameWords(FrameWords),
      .HeaderTag (HeaderTag),
      .TrailerTag(TrailerTag)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (frame_start_i),
      .header_i     (header),
      .word_i       (word_i),
      .trailer_low_i(trailer_low),
      .write_ok_o   (write_ok),
      .dropped_o    (dropped),
      .word_o       (frame_word),
      .body_o       (body_word),
      .tdata_o      (jet_tdata_o),
      .tvalid_o     (jet_tvalid_o),
      .tready_i     (jet_tready_i),
      .tlast_o      (jet_tlast_o),
      .capture_i    (frame_evt_i.tap.capture),
      .spy_o        (spy_o)
  );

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
  `GPF_ASSERT(RecordHeld, !(body_word || $past(body_word)) || frame_evt_i == $past(frame_evt_i))
`ifndef FORMAL
  `GPF_ASSERT_KNOWN(StartKnown, frame_start_i)
`endif

endmodule
