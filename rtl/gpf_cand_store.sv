// Candidate word store, written per lane and window slot, read back by input index.
`include "gpf_assert.svh"

module gpf_cand_store
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [    SlotW-1:0] write_slot_i,
    input logic       [ NumLanes-1:0] write_valid_i,
    input cand_word_t [ NumLanes-1:0] write_word_i,
    input logic       [EventSetW-1:0] write_set_i,

    input  logic                 read_i,
    input  logic [   IndexW-1:0] read_index_i,
    input  logic [EventSetW-1:0] read_set_i,
    output logic [    WordW-1:0] word_o
);

  localparam int unsigned Depth = NumSets * WindowSlots;
  localparam int unsigned AddrW = $clog2(Depth);

  `GPF_ASSERT_INIT(LanesFit, NumLanes == 2 && NumCharged <= WindowSlots)

  // One copy per event number mod 3, because an entry written in event cycle
  // 180 + s is read as late as cycle 295.
  function automatic logic [AddrW-1:0] entry(logic [EventSetW-1:0] set, logic [SlotW-1:0] slot);
    return AddrW'(set) * AddrW'(WindowSlots) + AddrW'(slot);
  endfunction

  // WRITE
  logic [AddrW-1:0] write_addr;

  assign write_addr = entry(write_set_i, write_slot_i);

  // READ
  logic                           read_lane;
  logic [   SlotW-1:0]            read_slot;
  logic [   AddrW-1:0]            read_addr;
  logic [NumLanes-1:0]            read_enable;
  logic [NumLanes-1:0][WordW-1:0] read_data;
  logic                           read_q;
  logic                           read_lane_q;
  logic [   WordW-1:0]            word_q;

  assign read_lane = read_index_i >= IndexW'(NumCharged);
  assign read_slot = read_lane ? SlotW'(read_index_i - IndexW'(NumCharged)) : SlotW'(read_index_i);
  assign read_addr = entry(read_set_i, read_slot);
  assign read_enable = {read_i && read_lane, read_i && !read_lane};

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    gpf_ram_1r1w #(
        .Depth(Depth),
        .Width(WordW)
    ) u_words (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write_valid_i[lane]),
        .waddr_i(write_addr),
        .wdata_i(write_word_i[lane]),
        .re_i   (read_enable[lane]),
        .raddr_i(read_addr),
        .rdata_o(read_data[lane])
    );
  end

  // OUTPUT REGISTER
  // A cycle without a read gives an idle word, which the frame uses for
  // slots past the emitted count.
  // Cleared at a clock edge, not at once, because the word reaches the capture
  // frame buffers within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_lane_q <= 1'b0;
      word_q      <= '0;
    end else begin
      read_q      <= read_i;
      read_lane_q <= read_lane;
      word_q      <= read_q ? read_data[read_lane_q] : '0;
    end
  end

  assign word_o = word_q;

  // CHECKS
  `GPF_ASSERT(WriteSlotInWindow, write_valid_i == '0 || write_slot_i < SlotW'(WindowSlots))
  `GPF_ASSERT(ChargedSlotsOnly, !write_valid_i[0] || write_slot_i < SlotW'(NumCharged))
  `GPF_ASSERT(WriteSetInRange, write_valid_i == '0 || write_set_i < EventSetW'(NumSets))
  `GPF_ASSERT(ReadIndexInRange, !read_i || read_index_i < IndexW'(NumCand))
  `GPF_ASSERT(ReadSetInRange, !read_i || read_set_i < EventSetW'(NumSets))
  `GPF_ASSERT(ReadOtherEvent, !(read_i && write_valid_i != '0) || read_set_i != write_set_i)

endmodule
