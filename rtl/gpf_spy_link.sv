// Link buffer of one link, with the source mux in front of its receiver.
`include "gpf_assert.svh"

module gpf_spy_link
  import gpf_pkg::*;
#(
    parameter int unsigned Cadence = CadenceCycles,  // words per bank
    parameter int unsigned Depth = SpyDepth,
    parameter int unsigned BankStride = SpyBankStride
) (
    input logic clk_i,
    input logic rst_ni,

    // link port
    input logic [WordW-1:0] port_tdata_i,
    input logic             port_tvalid_i,
    input logic             port_tlast_i,
    input logic             port_tuser_i,
    input logic             port_tready_i,  // the receiver's tready, for the discard count

    // to the receiver's input registers
    output logic [WordW-1:0] rx_tdata_o,
    output logic             rx_tvalid_o,
    output logic             rx_tlast_o,
    output logic             rx_tuser_o,

    input spy_beat_t beat_i,  // stage B of the receiver

    input  spy_link_ctrl_t ctrl_i,
    output spy_link_read_t read_o,
    output logic           discard_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned FlagWords = NumBanks * Cadence;
  localparam int unsigned FlagIndexW = $clog2(FlagWords);
  localparam int unsigned OffsetW = $clog2(BankStride);
  localparam int unsigned RamAddrW = $clog2(Depth);

  `GPF_ASSERT_INIT(BanksFit, Cadence >= 2 && BankStride >= Cadence && BankStride == 2 ** OffsetW)
  `GPF_ASSERT_INIT(DepthFits, Depth == NumBanks * BankStride && Depth <= 2 ** SpyAddrW)

  // FLAG SLOTS
  // Words past Cadence in a bank have no flags and read them as 0.
  function automatic logic has_flags(logic [OffsetW-1:0] offset);
    return {1'b0, offset} < (OffsetW + 1)'(Cadence);
  endfunction

  function automatic logic [FlagIndexW-1:0] flag_index(logic [SpyAddrW-1:0] word);
    logic [FlagIndexW-1:0] offset;
    offset = FlagIndexW'(word[OffsetW-1:0]);
    return word[OffsetW] ? offset + FlagIndexW'(Cadence) : offset;
  endfunction

  // WRITE PORT
  spy_beat_t                  beat_q;  // port beat of three cycles ago
  spy_beat_t                  write_beat;
  logic                       write;
  logic       [ RamAddrW-1:0] write_address;
  spy_flags_t [FlagWords-1:0] flags_q;

  always_ff @(posedge clk_i) begin
    beat_q <= beat_i;
  end

  assign write = ctrl_i.trace_write || ctrl_i.apb_write;
  assign write_beat = ctrl_i.apb_write ? {ctrl_i.apb_flags, ctrl_i.apb_data} : beat_q;

  // The register file asks 50 ps of hold on its address pins, more than the
  // clock-to-output of the unreset flop in gpf_spy that drives them, so the
  // address passes a gate on the write enable first.
  assign write_address = write ? RamAddrW'(ctrl_i.write_word) : '0;

  always_ff @(posedge clk_i) begin
    if (write && has_flags(ctrl_i.write_word[OffsetW-1:0])) begin
      flags_q[flag_index(ctrl_i.write_word)] <= write_beat.flags;
    end
  end

  // READ PORT
  logic                   read;
  spy_flags_t             read_flags;
  logic       [WordW-1:0] ram_rdata;

  assign read = ctrl_i.play_read || ctrl_i.apb_read;
  assign read_flags = has_flags(
      ctrl_i.read_word[OffsetW-1:0]
  ) ? flags_q[flag_index(
      ctrl_i.read_word
  )] : '0;

  gpf_ram_1r1w #(
      .Depth(Depth),
      .Width(WordW),
      .AddrW(RamAddrW)
  ) u_buffer (
      .clk_i,
      .rst_ni,
      .we_i   (write),
      .waddr_i(write_address),
      .wdata_i(write_beat.data),
      .re_i   (read),
      .raddr_i(RamAddrW'(ctrl_i.read_word)),
      .rdata_o(ram_rdata)
  );

  // PLAYED WORD
  // One register serves the played beat and the access read, because the two
  // never share a cycle. It loads every cycle, and only the cycles that follow
  // a read use it.
  logic                   play_stage_q;
  logic                   select_q;
  spy_flags_t             read_flags_q;
  logic       [WordW-1:0] word_d;
  spy_flags_t             word_flags_q;
  logic       [WordW-1:0] word_q;

  always_comb begin
    word_d = ram_rdata;
    if (play_stage_q && ctrl_i.rewrite && read_flags_q.user) word_d[BxW-1:0] = ctrl_i.play_bx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_stage_q <= 1'b0;
      select_q     <= 1'b0;
    end else begin
      play_stage_q <= ctrl_i.play_read;
      select_q     <= play_stage_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_flags_q <= read_flags;
    word_flags_q <= read_flags_q;
    word_q       <= word_d;
  end

  assign read_o.flags = word_flags_q;
  assign read_o.data  = word_q;

  // SOURCE MUX
  assign rx_tdata_o   = select_q ? word_q : port_tdata_i;
  assign rx_tvalid_o  = select_q ? word_flags_q.taken : port_tvalid_i;
  assign rx_tlast_o   = select_q ? word_flags_q.last : port_tlast_i;
  assign rx_tuser_o   = select_q ? word_flags_q.user : port_tuser_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) discard_o <= 1'b0;
    else discard_o <= select_q && port_tvalid_i && port_tready_i;
  end

  // CHECKS
  // Written without implications, so that the proofs can read them.
`ifndef SYNTHESIS
  logic [OffsetW-1:0] read_offset_q;
  logic [OffsetW-1:0] played_offset;
  logic [OffsetW-1:0] played_offset_prev_q;
  logic               select_prev_q;
  logic               source_rise;
  logic               source_fall;
  logic               source_held;
  logic               offset_steps;

  always_ff @(posedge clk_i) begin
    read_offset_q        <= ctrl_i.read_word[OffsetW-1:0];
    played_offset        <= read_offset_q;
    played_offset_prev_q <= played_offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) select_prev_q <= 1'b0;
    else select_prev_q <= select_q;
  end

  assign source_rise = select_q && !select_prev_q;
  assign source_fall = !select_q && select_prev_q;
  assign source_held = select_q && select_prev_q;
  assign offset_steps = (played_offset == played_offset_prev_q + 1'b1) ||
                        (played_offset == '0 && played_offset_prev_q == OffsetW'(Cadence - 1));
`endif

  `GPF_ASSERT(WritePortShared, !(ctrl_i.trace_write && ctrl_i.apb_write))
  `GPF_ASSERT(ReadPortShared, !(ctrl_i.play_read && ctrl_i.apb_read))
  `GPF_ASSERT(WriteWordInRange, !write || {1'b0, ctrl_i.write_word} < (SpyAddrW + 1)'(Depth))
  `GPF_ASSERT(ReadWordInRange, !read || {1'b0, ctrl_i.read_word} < (SpyAddrW + 1)'(Depth))
  `GPF_ASSERT(PlayedWordHasFlags, !select_q || played_offset < OffsetW'(Cadence))
  `GPF_ASSERT(SourceOnAtPhaseZero, !source_rise || played_offset == '0)
  `GPF_ASSERT(SourceOffAfterLastPhase,
              !source_fall || played_offset_prev_q == OffsetW'(Cadence - 1))
  `GPF_ASSERT(PlayedWordsFollow, !source_held || offset_steps)

`ifndef FORMAL
  // The formal tools do not take $isunknown.
  `GPF_ASSERT_KNOWN(ControlKnown, {ctrl_i.trace_write, ctrl_i.apb_write, ctrl_i.play_read,
                                   ctrl_i.apb_read})
  `GPF_ASSERT_KNOWN(OutputsKnown, {select_q, discard_o})
`endif

endmodule
