// Occupancy histograms in two RAM banks, one live for the updates and one frozen for APB reads.
`include "gpf_assert.svh"

module gpf_hist
  import gpf_pkg::*;
#(
    parameter int unsigned NumHistograms = NumHist,
    parameter int unsigned NumBins = HistBins,
    parameter int unsigned ValueW = HistValueW,
    parameter int unsigned BinW = HistBinW,
    parameter int unsigned EventW = HistEventW,
    localparam int unsigned HistIndexW = $clog2(NumHistograms),
    localparam int unsigned BinIndexW = $clog2(NumBins)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 record_valid_i,
    input logic [NumHistograms-1:0][ValueW-1:0] record_value_i,

    input logic                                     swap_req_i,
    input logic [NumHistograms-1:0][HistWidthW-1:0] widths_i,
    input logic                                     read_req_i,
    input logic [   HistIndexW-1:0]                 read_hist_i,
    input logic [    BinIndexW-1:0]                 read_bin_i,

    output logic [         BinW-1:0]                 read_data_o,
    output logic                                     pending_o,
    output logic [NumHistograms-1:0][HistWidthW-1:0] frozen_widths_o,
    output logic [       EventW-1:0]                 frozen_events_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned Depth = NumHistograms * NumBins / 2;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RamW = 2 * BinW;
  localparam logic [BinIndexW-1:0] TopBin = BinIndexW'(NumBins - 1);
  localparam logic [HistIndexW-1:0] LastHist = HistIndexW'(NumHistograms - 1);
  localparam logic [NumHistograms-1:0][HistWidthW-1:0] WidthsReset =
      HistWidthsReset[NumHistograms-1:0];

  `GPF_ASSERT_INIT(HistogramsFit, NumHistograms >= 2 && NumHistograms <= NumHist)
  `GPF_ASSERT_INIT(BinsPairUp, NumBins >= 4 && NumBins == 2 ** BinIndexW)
  `GPF_ASSERT_INIT(AddressFits, AddrW == HistIndexW + BinIndexW - 1)
  `GPF_ASSERT_INIT(CountsFit, BinW >= 1 && EventW >= 1 && ValueW >= 1 && ValueW <= 32)
  `GPF_ASSERT_INIT(UpdateWindow, NumHistograms != NumHist || NumHistograms + 1 == HistUpdateCycles)

  function automatic logic [BinIndexW-1:0] bin_of(logic [ValueW-1:0] value,
                                                  logic [HistWidthW-1:0] width);
    logic [ValueW-1:0] shifted;
    logic [BinIndexW-1:0] bin;
    shifted = value >> width;
    if (32'(shifted) >= NumBins - 1) bin = TopBin;
    else bin = BinIndexW'(shifted);
    return bin;
  endfunction

  // BANK ROLES
  logic                                     live_bank_q;
  logic                                     frozen_bank;
  logic [NumHistograms-1:0][HistWidthW-1:0] live_widths_q;
  logic [NumHistograms-1:0][HistWidthW-1:0] frozen_widths_q;
  logic [       EventW-1:0]                 live_events_q;
  logic [       EventW-1:0]                 frozen_events_q;
  logic [     NumBanks-1:0][     Depth-1:0] valid_q;  // word counted since the bank went live

  assign frozen_bank = !live_bank_q;

  // RECORD BINS
  logic [NumHistograms-1:0][BinIndexW-1:0] record_bin;

  always_comb begin
    for (int h = 0; h < NumHistograms; h++) begin
      record_bin[h] = bin_of(record_value_i[h], live_widths_q[h]);
    end
  end

  // UPDATE READS
  // Histogram 0 is read in the record cycle straight from the record. The
  // other bins wait in a shift register, next one first.
  logic                                    issue;
  logic [   HistIndexW-1:0]                issue_hist;
  logic [    BinIndexW-1:0]                issue_bin;
  logic [        AddrW-1:0]                issue_addr;
  logic                                    issue_more_q;
  logic [   HistIndexW-1:0]                issue_hist_q;
  logic [NumHistograms-2:0][BinIndexW-1:0] bins_q;

  assign issue      = record_valid_i || issue_more_q;
  assign issue_hist = record_valid_i ? '0 : issue_hist_q;
  assign issue_bin  = record_valid_i ? record_bin[0] : bins_q[0];
  assign issue_addr = {issue_hist, issue_bin[BinIndexW-1:1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_more_q <= 1'b0;
      issue_hist_q <= '0;
    end else if (record_valid_i) begin
      issue_more_q <= 1'b1;
      issue_hist_q <= HistIndexW'(1);
    end else if (issue_more_q) begin
      issue_more_q <= issue_hist_q != LastHist;
      issue_hist_q <= issue_hist_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_valid_i) begin
      for (int h = 0; h < NumHistograms - 1; h++) bins_q[h] <= record_bin[h+1];
    end else if (issue_more_q) begin
      for (int h = 0; h + 2 < NumHistograms; h++) bins_q[h] <= bins_q[h+1];
    end
  end

  // UPDATE WRITES
  // A word whose valid bit is clear still holds the counts of an earlier
  // fill, so both halves are taken as zero and written back.
  logic                          write_q;
  logic [   AddrW-1:0]           write_addr_q;
  logic                          write_upper_q;  // odd bin, upper half of the word
  logic [NumBanks-1:0][RamW-1:0] bank_rdata;
  logic [    RamW-1:0]           live_word;
  logic [    BinW-1:0]           old_count;
  logic [      BinW:0]           count_sum;
  logic [    BinW-1:0]           new_count;
  logic [    RamW-1:0]           write_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= 1'b0;
      write_addr_q  <= '0;
      write_upper_q <= 1'b0;
    end else begin
      write_q <= issue;
      if (issue) begin
        write_addr_q  <= issue_addr;
        write_upper_q <= issue_bin[0];
      end
    end
  end

  assign live_word = valid_q[live_bank_q][write_addr_q] ? bank_rdata[live_bank_q] : '0;
  assign old_count = write_upper_q ? live_word[RamW-1:BinW] : live_word[BinW-1:0];
  assign count_sum = {1'b0, old_count} + 1'b1;
  assign new_count = count_sum[BinW] ? old_count : count_sum[BinW-1:0];
  assign write_word = write_upper_q ? {new_count, live_word[BinW-1:0]}
                                    : {live_word[RamW-1:BinW], new_count};

  // SWAP
  // A request that meets an update waits for the cycle after it, so an
  // event never spans both banks.
  logic in_flight;
  logic swap;
  logic pending_q;

  assign in_flight = record_valid_i || issue_more_q || write_q;
  assign swap      = (swap_req_i || pending_q) && !in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      live_bank_q     <= 1'b0;
      live_widths_q   <= WidthsReset;
      frozen_widths_q <= WidthsReset;
      live_events_q   <= '0;
      frozen_events_q <= '0;
    end else begin
      pending_q <= (swap_req_i || pending_q) && in_flight;
      if (swap) begin
        live_bank_q     <= frozen_bank;
        live_widths_q   <= widths_i;
        frozen_widths_q <= live_widths_q;
        live_events_q   <= '0;
        frozen_events_q <= live_events_q;
      end else if (record_valid_i && live_events_q != '1) begin
        live_events_q <= live_events_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (swap) valid_q[frozen_bank] <= '0;
      if (write_q) valid_q[live_bank_q][write_addr_q] <= 1'b1;
    end
  end

  // WINDOW READS
  logic [AddrW-1:0] read_addr;
  logic             read_return_q;  // RAM data of the read in this cycle
  logic             read_bank_q;
  logic             read_upper_q;
  logic             read_word_valid_q;
  logic [ RamW-1:0] read_word;
  logic [ BinW-1:0] read_data_q;

  assign read_addr = {read_hist_i, read_bin_i[BinIndexW-1:1]};
  assign read_word = bank_rdata[read_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_return_q     <= 1'b0;
      read_bank_q       <= 1'b0;
      read_upper_q      <= 1'b0;
      read_word_valid_q <= 1'b0;
      read_data_q       <= '0;
    end else begin
      read_return_q <= read_req_i;
      if (read_req_i) begin
        read_bank_q       <= frozen_bank;
        read_upper_q      <= read_bin_i[0];
        read_word_valid_q <= valid_q[frozen_bank][read_addr];
      end
      if (read_return_q) begin
        if (!read_word_valid_q) read_data_q <= '0;
        else if (read_upper_q) read_data_q <= read_word[RamW-1:BinW];
        else read_data_q <= read_word[BinW-1:0];
      end
    end
  end

  // BANK RAMS
  // The live bank's read port serves only the updates and the frozen bank's
  // only the window reads.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic             bank_live;
    logic             bank_we;
    logic             bank_re;
    logic [AddrW-1:0] bank_raddr;

    assign bank_live  = live_bank_q == 1'(bank);
    assign bank_we    = write_q && bank_live;
    assign bank_re    = bank_live ? issue : read_req_i;
    assign bank_raddr = bank_live ? issue_addr : read_addr;

    gpf_ram_1r1w #(
        .Depth(Depth),
        .Width(RamW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we),
        .waddr_i(write_addr_q),
        .wdata_i(write_word),
        .re_i   (bank_re),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[bank])
    );
  end

  // OUTPUTS
  assign read_data_o     = read_data_q;
  assign pending_o       = pending_q;
  assign frozen_widths_o = frozen_widths_q;
  assign frozen_events_o = frozen_events_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)

  // Bank of the update in flight, and the count state one cycle back
  logic                                     update_bank_q;
  logic                                     swapped_q;
  logic [NumHistograms-1:0][HistWidthW-1:0] frozen_widths_prev_q;
  logic [       EventW-1:0]                 frozen_events_prev_q;
  logic [       EventW-1:0]                 live_events_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_bank_q        <= 1'b0;
      swapped_q            <= 1'b0;
      frozen_widths_prev_q <= WidthsReset;
      frozen_events_prev_q <= '0;
      live_events_prev_q   <= '0;
    end else begin
      if (record_valid_i) update_bank_q <= live_bank_q;
      swapped_q            <= swap;
      frozen_widths_prev_q <= frozen_widths_q;
      frozen_events_prev_q <= frozen_events_q;
      live_events_prev_q   <= live_events_q;
    end
  end
`endif

  `GPF_ASSERT(NoRecordInUpdate, !record_valid_i || !(issue_more_q || write_q), clk_i, check_rst_n)
  `GPF_ASSERT(SwapOutsideUpdate, !swap || !in_flight, clk_i, check_rst_n)
  `GPF_ASSERT(LiveBankHeldInUpdate, !(issue_more_q || write_q) || live_bank_q == update_bank_q,
              clk_i, check_rst_n)
  `GPF_ASSERT(OpsInOrder, !issue_more_q || issue_hist_q != '0, clk_i, check_rst_n)
  `GPF_ASSERT(WaitOnlyForUpdate, !pending_q || in_flight || swap, clk_i, check_rst_n)
  `GPF_ASSERT(ReadBankNotWritten, !(write_q && read_return_q && read_bank_q == live_bank_q), clk_i,
              check_rst_n)
  `GPF_ASSERT(
      FrozenBankHeld,
      swapped_q || (frozen_events_q == frozen_events_prev_q && frozen_widths_q == frozen_widths_prev_q),
      clk_i, check_rst_n)
  `GPF_ASSERT(LiveEventsCount, swapped_q || live_events_q >= live_events_prev_q, clk_i, check_rst_n)
  `GPF_ASSERT(UpdateAddrInRange, !issue || {1'b0, issue_addr} < (AddrW + 1)'(Depth), clk_i,
              check_rst_n)
  `GPF_ASSERT(WriteAddrInRange, !write_q || {1'b0, write_addr_q} < (AddrW + 1)'(Depth), clk_i,
              check_rst_n)
  `GPF_ASSERT(ReadAddrInRange, !read_req_i || {1'b0, read_addr} < (AddrW + 1)'(Depth), clk_i,
              check_rst_n)

  // The formal tools do not take $isunknown
`ifndef FORMAL
  `GPF_ASSERT_KNOWN(ControlKnown, {record_valid_i, swap_req_i, read_req_i}, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(OutputsKnown, {read_data_o, pending_o, frozen_widths_o, frozen_events_o},
                    clk_i, check_rst_n)
`endif

endmodule
