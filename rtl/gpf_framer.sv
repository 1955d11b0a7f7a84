// Frame builder with CRC, two-frame output buffer and output lane.
`include "gpf_assert.svh"

module gpf_framer
  import gpf_pkg::*;
#(
    // These hide the package constants of the same names, so a package value
    // is named in full where it is meant.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned FrameWords = gpf_pkg::FrameWords,
    parameter int unsigned CountW = gpf_pkg::CountW,
    parameter logic [7:0] HeaderTag = gpf_pkg::HeaderTag,
    parameter logic [7:0] TrailerTag = gpf_pkg::TrailerTag,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned Slots = NumSlots,
    parameter int unsigned ReadLatency = 2,  // word_read_o to word_i
    parameter bit TapEnable = 1'b0,
    // The header is written three cycles before it is on the lane: write,
    // buffer read and output register.
    parameter int unsigned DecisionDelay =
        gpf_pkg::FrameHeaderPortCycle - gpf_pkg::PortToEvent - 3 - gpf_pkg::SorterDrainCycle
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            drain_first_i,
    input logic                            drain_active_i,
    input logic                            drain_valid_i,
    input logic      [         IndexW-1:0] drain_index_i,
    input logic      [         CountW-1:0] drain_kept_i,
    input logic      [         CountW-1:0] drain_truncated_i,
    input logic                            desc_valid_i,
    // Each stream brings its own suppressed count on suppressed_i.
    /* verilator lint_off UNUSEDSIGNAL */
    input evt_desc_t                       desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [gpf_pkg::CountW-1:0] suppressed_i,

    input logic [NumSides-1:0] halo_flags_i,
    input logic                halo_flags_valid_i,

    output logic                 word_read_o,
    output logic [   IndexW-1:0] word_index_o,
    output logic [EventSetW-1:0] word_set_o,
    input  logic [    WordW-1:0] word_i,

    output logic [WordW-1:0] out_tdata_o,
    output logic             out_tvalid_o,
    input  logic             out_tready_i,
    output logic             out_tlast_o,

    output logic       frame_done_o,
    output logic       frame_commit_o,
    output event_cnt_t cnt_o,

    output frame_tap_t tap_o,
    output tap_evt_t   tap_evt_o,

    output spy_frame_t spy_o  // words of a frame of the marked event
);

  localparam int unsigned LineStages = DecisionDelay + 1 - ReadLatency;
  localparam int unsigned SlotCountW = $clog2(Slots + 1);
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned DelayW = $clog2(DecisionDelay + 1);
  localparam int unsigned FlagDepth = 4;  // events from a flag report to their descriptor
  localparam int unsigned FlagIndexW = $clog2(FlagDepth);
  localparam int unsigned FlagCountW = $clog2(FlagDepth + 1);

  `GPF_ASSERT_INIT(FrameFits, FrameWords == Slots + 2 && Slots >= 2)
  `GPF_ASSERT_INIT(DecisionDelayFits, DecisionDelay >= ReadLatency && ReadLatency >= 1)
  `GPF_ASSERT_INIT(CountFits, CountW <= 7)

  // DESCRIPTOR AND DRAIN CAPTURE
  // The class counts of the descriptor go to the histograms, not into the frame.
  /* verilator lint_off UNUSEDSIGNAL */
  evt_desc_t                  desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    CountW-1:0] kept_q;
  logic      [    CountW-1:0] truncated_q;
  logic      [SlotCountW-1:0] drain_slot_q;
  logic      [ EventSetW-1:0] drain_set_q;
  logic                       decide_pending_q;
  logic      [    DelayW-1:0] decide_delay_q;
  logic                       decide;

  assign decide = decide_pending_q && decide_delay_q == '0;

  // Cleared at a clock edge, not at once, because the descriptor, the flag queue,
  // the trailer counts and the capture bit reach the capture frame buffers within
  // two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_q           <= '0;
      kept_q           <= '0;
      truncated_q      <= '0;
      drain_slot_q     <= '0;
      drain_set_q      <= '0;
      decide_pending_q <= 1'b0;
      decide_delay_q   <= '0;
    end else begin
      if (desc_valid_i) begin
        desc_q            <= desc_i;
        desc_q.suppressed <= suppressed_i;
      end

      if (drain_first_i) begin
        drain_set_q      <= desc_q.set;
        kept_q           <= drain_kept_i;
        truncated_q      <= drain_truncated_i;
        decide_pending_q <= 1'b1;
        decide_delay_q   <= DelayW'(DecisionDelay - 1);
      end else if (decide) begin
        decide_pending_q <= 1'b0;
      end else if (decide_pending_q) begin
        decide_delay_q <= decide_delay_q - 1'b1;
      end

      if (drain_active_i) begin
        drain_slot_q <= (drain_first_i ? '0 : drain_slot_q) + 1'b1;
      end
    end
  end

  // HALO FLAG QUEUE
  // Each event reports its flags in event order long before its descriptor.
  // The descriptor takes the oldest entry, for a written and a dropped frame.
  logic [ FlagDepth-1:0][NumSides-1:0] flag_queue_q;
  logic [ FlagDepth-1:0][NumSides-1:0] flag_queue_d;
  logic [FlagCountW-1:0]               flag_count_q;
  logic [FlagCountW-1:0]               flag_count_d;
  logic                                flag_full;
  logic                                flag_empty;
  logic [  NumSides-1:0]               frame_flags_q;

  assign flag_full  = flag_count_q == FlagCountW'(FlagDepth);
  assign flag_empty = flag_count_q == '0;

  always_comb begin
    flag_queue_d = flag_queue_q;
    flag_count_d = flag_count_q;
    if (desc_valid_i && !flag_empty) begin
      for (int i = 0; i < FlagDepth - 1; i++) flag_queue_d[i] = flag_queue_q[i+1];
      flag_count_d = flag_count_d - 1'b1;
    end
    if (halo_flags_valid_i && flag_count_d != FlagCountW'(FlagDepth)) begin
      flag_queue_d[FlagIndexW'(flag_count_d)] = halo_flags_i;
      flag_count_d = flag_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flag_queue_q  <= '0;
      flag_count_q  <= '0;
      frame_flags_q <= '0;
    end else begin
      flag_queue_q <= flag_queue_d;
      flag_count_q <= flag_count_d;
      if (desc_valid_i) frame_flags_q <= flag_empty ? '0 : flag_queue_q[0];
    end
  end

  // INDEX LINE
  // Drained indices wait here, so that the word of slot s comes back from the
  // word store s + 1 cycles after the decision. Until the decision the output
  // buffer may still hold unsent words of earlier frames.
  logic                                 line_in_read;
  logic [ EventSetW-1:0]                line_in_set;
  logic [LineStages-1:0]                line_read_q;
  logic [LineStages-1:0][   IndexW-1:0] line_index_q;
  logic [LineStages-1:0][EventSetW-1:0] line_set_q;

  assign line_in_read = drain_active_i && drain_valid_i;
  assign line_in_set  = drain_first_i ? desc_q.set : drain_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_read_q  <= '0;
      line_index_q <= '0;
      line_set_q   <= '0;
    end else begin
      line_read_q[0]  <= line_in_read;
      line_index_q[0] <= drain_index_i;
      line_set_q[0]   <= line_in_set;
      for (int i = 1; i < LineStages; i++) begin
        line_read_q[i]  <= line_read_q[i-1];
        line_index_q[i] <= line_index_q[i-1];
        line_set_q[i]   <= line_set_q[i-1];
      end
    end
  end

  assign word_read_o  = line_read_q[LineStages-1];
  assign word_index_o = line_index_q[LineStages-1];
  assign word_set_o   = line_set_q[LineStages-1];

  // FRAME
  logic                                write_ok;
  logic                                dropped;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     WordIndexW-1:0] frame_word;  // read by the slot tap only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                slot_word;
  frame_header_t                       header;
  logic          [           CrcW-1:0] trailer_low;
  logic          [         CountW-1:0] frame_truncated_q;
  logic          [gpf_pkg::CountW-1:0] frame_suppressed_q;

  always_comb begin
    header             = '0;
    header.tag         = HeaderTag;
    header.halo_plus   = frame_flags_q[SidePlus];
    header.halo_minus  = frame_flags_q[SideMinus];
    header.dropped     = dropped;
    header.vtx_missing = desc_q.vtx_missing;
    header.flags       = desc_q.flags;
    header.emitted     = gpf_pkg::CountW'(kept_q);
    header.built       = desc_q.built;
    header.bx          = desc_q.bx;
  end

  // The trailer counts are taken at the decision, because the next drain
  // overwrites truncated_q before the trailer.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_truncated_q  <= '0;
      frame_suppressed_q <= '0;
    end else if (decide) begin
      frame_truncated_q  <= truncated_q;
      frame_suppressed_q <= desc_q.suppressed;
    end
  end

  assign trailer_low = {TrailerTag, 8'h00, 8'(frame_truncated_q), 8'(frame_suppressed_q)};

  // CAPTURE TAP
  // The capture bit is kept from the decision, because the next descriptor
  // can replace desc_q while the frame is still being formed.
  logic frame_capture_q;
  logic form_capture;

  assign form_capture = decide ? desc_q.capture : frame_capture_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) frame_capture_q <= 1'b0;
    else if (decide) frame_capture_q <= desc_q.capture;
  end

  gpf_frame_buffer #(
      .FrameWords(FrameWords),
      .HeaderTag (HeaderTag),
      .TrailerTag(TrailerTag)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (decide),
      .header_i     (header),
      .word_i       (word_i),
      .trailer_low_i(trailer_low),
      .write_ok_o   (write_ok),
      .dropped_o    (dropped),
      .word_o       (frame_word),
      .body_o       (slot_word),
      .tdata_o      (out_tdata_o),
      .tvalid_o     (out_tvalid_o),
      .tready_i     (out_tready_i),
      .tlast_o      (out_tlast_o),
      .capture_i    (form_capture),
      .spy_o        (spy_o)
  );

  // FRAME DONE AND COUNTERS
  // Every frame reports at its decision, written or dropped. The framer reads
  // no setting, so the commit token may leave here.
  logic       done_q;
  logic       commit_q;
  event_cnt_t cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= 1'b0;
      commit_q <= 1'b0;
      cnt_q    <= '0;
    end else begin
      done_q   <= 1'b0;
      commit_q <= 1'b0;
      cnt_q    <= '0;
      if (decide) begin
        done_q              <= 1'b1;
        commit_q            <= desc_q.commit;
        cnt_q.frame_written <= write_ok;
        cnt_q.frame_dropped <= !write_ok;
        cnt_q.built         <= desc_q.built;
        cnt_q.suppressed    <= desc_q.suppressed;
        cnt_q.truncated     <= gpf_pkg::CountW'(truncated_q);
        cnt_q.emitted       <= gpf_pkg::CountW'(kept_q);
      end
    end
  end

  assign frame_done_o   = done_q;
  assign frame_commit_o = commit_q;
  assign cnt_o          = cnt_q;

  // SLOT TAP
  // The event fields and the emitted count are taken at the decision, because
  // the next drain and descriptor overwrite kept_q and desc_q before the last slot.
  if (TapEnable) begin : gen_tap
    frame_tap_t tap_q;
    tap_evt_t   tap_evt_q;
    logic       tap_valid;

    assign tap_valid = slot_word && int'(frame_word) <= int'(tap_evt_q.emitted);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tap_q     <= '0;
        tap_evt_q <= '0;
      end else begin
        if (decide) begin
          tap_evt_q.bx          <= desc_q.bx;
          tap_evt_q.flags       <= desc_q.flags;
          tap_evt_q.vtx_missing <= desc_q.vtx_missing;
          tap_evt_q.halo        <= frame_flags_q;
          tap_evt_q.commit      <= desc_q.commit;
          tap_evt_q.capture     <= desc_q.capture;
          tap_evt_q.written     <= write_ok;
          tap_evt_q.emitted     <= gpf_pkg::CountW'(kept_q);
        end
        tap_q.active <= slot_word;
        tap_q.first  <= slot_word && frame_word == WordIndexW'(1);
        tap_q.last   <= slot_word && frame_word == WordIndexW'(Slots);
        tap_q.valid  <= tap_valid;
        tap_q.word   <= tap_valid ? word_i : '0;
      end
    end

    assign tap_o     = tap_q;
    assign tap_evt_o = tap_evt_q;
  end else begin : gen_no_tap
    assign tap_o     = '0;
    assign tap_evt_o = '0;
  end

  // CHECKS
`ifndef SYNTHESIS
  // Reads in flight to the word store
  logic [ReadLatency-1:0] reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q[0] <= word_read_o;
      for (int i = 1; i < ReadLatency; i++) reads_q[i] <= reads_q[i-1];
    end
  end
`endif

  `GPF_ASSERT(IdleWordZero, !slot_word || reads_q[ReadLatency-1] || word_i == '0)
  `GPF_ASSERT(ReadOnlyForSlots, !reads_q[ReadLatency-1] || slot_word)
  `GPF_ASSERT(FlagQueueNoOverflow, !(halo_flags_valid_i && flag_full && !desc_valid_i))
  `GPF_ASSERT(FlagQueueNoUnderflow, !(desc_valid_i && flag_empty))
  `GPF_ASSERT(DescHeldToDecision, !(desc_valid_i && decide_pending_q))
  `GPF_ASSERT(DrainWithinSlots,
              !drain_active_i || drain_first_i || drain_slot_q < SlotCountW'(Slots))
  `GPF_ASSERT(FirstBeforeDecision, !(drain_first_i && decide_pending_q && !decide))

endmodule
