// Bank content, reads and swaps of the histograms against a model of both banks, bound into gpf_hist.
module gpf_hist_checks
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
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     record_valid_i,
    input logic [NumHistograms-1:0][    ValueW-1:0] record_value_i,
    input logic                                     swap_req_i,
    input logic [NumHistograms-1:0][HistWidthW-1:0] widths_i,
    input logic                                     read_req_i,
    input logic [   HistIndexW-1:0]                 read_hist_i,
    input logic [    BinIndexW-1:0]                 read_bin_i,
    input logic [         BinW-1:0]                 read_data_o,
    input logic                                     pending_o,
    input logic [NumHistograms-1:0][HistWidthW-1:0] frozen_widths_o,
    input logic [       EventW-1:0]                 frozen_events_o
);

  `include "gpf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned AgeW = $clog2(NumHistograms + 2);
  localparam int unsigned SumW = BinW + BinIndexW + 1;
  localparam logic [BinW-1:0] BinMax = '1;
  localparam logic [EventW-1:0] EventMax = '1;

  typedef logic [NumHistograms-1:0][HistWidthW-1:0] widths_t;
  typedef logic [NumHistograms-1:0][NumBins-1:0][BinW-1:0] bank_bins_t;

  localparam widths_t WidthsReset = HistWidthsReset[NumHistograms-1:0];

  `GPF_CHECK_RESET(check_rst_n)

  function automatic logic [BinIndexW-1:0] value_bin(logic [ValueW-1:0] value,
                                                     logic [HistWidthW-1:0] width);
    int unsigned shifted;
    shifted = 32'(value) >> width;
    return (shifted > NumBins - 1) ? BinIndexW'(NumBins - 1) : BinIndexW'(shifted);
  endfunction

  // SWAP RULE
  // A request, new or waiting, is made in the first cycle without an update,
  // the record cycle counting as one.
  logic [AgeW-1:0] age_q;  // cycles since the record while its update runs
  logic            busy;
  logic            pending_q;
  logic            swap;

  assign busy = age_q != '0;
  assign swap = (pending_q || swap_req_i) && !busy && !record_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q     <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= (pending_q || swap_req_i) && !swap;
      if (record_valid_i) age_q <= AgeW'(1);
      else if (busy) age_q <= (32'(age_q) == NumHistograms) ? '0 : age_q + 1'b1;
    end
  end

  // MODEL OF BOTH BANKS
  // A record is added whole at the end of its cycle. Only the frozen bank is
  // compared, and it never holds an update in flight.
  bank_bins_t [     NumBanks-1:0]                bins_q;
  logic       [     NumBanks-1:0][   EventW-1:0] events_q;
  widths_t    [     NumBanks-1:0]                widths_q;
  logic       [     NumBanks-1:0]                lost_q;  // a record met a saturated count
  logic                                          live_q;
  logic       [NumHistograms-1:0][BinIndexW-1:0] record_bin;
  logic                                          record_lost;

  always_comb begin
    record_lost = events_q[live_q] == EventMax;
    for (int h = 0; h < NumHistograms; h++) begin
      record_bin[h] = value_bin(record_value_i[h], widths_q[live_q][h]);
      if (bins_q[live_q][h][record_bin[h]] == BinMax) record_lost = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q   <= '0;
      events_q <= '0;
      widths_q <= {WidthsReset, WidthsReset};
      lost_q   <= '0;
      live_q   <= 1'b0;
    end else begin
      if (swap) begin
        live_q            <= !live_q;
        bins_q[!live_q]   <= '0;
        events_q[!live_q] <= '0;
        widths_q[!live_q] <= widths_i;
        lost_q[!live_q]   <= 1'b0;
      end
      if (record_valid_i) begin
        for (int h = 0; h < NumHistograms; h++) begin
          if (bins_q[live_q][h][record_bin[h]] != BinMax) begin
            bins_q[live_q][h][record_bin[h]] <= bins_q[live_q][h][record_bin[h]] + 1'b1;
          end
        end
        if (events_q[live_q] != EventMax) begin
          events_q[live_q] <= events_q[live_q] + 1'b1;
        end
        if (record_lost) lost_q[live_q] <= 1'b1;
      end
    end
  end

  // READS
  // A read sees the bank frozen in its request cycle. Its value also counts
  // towards the bin sums unless a swap comes before the data.
  logic                       read_known;
  logic [1:0]                 read_q;
  logic [1:0]                 read_kept_q;
  logic [1:0][      BinW-1:0] read_expect_q;
  logic [1:0][HistIndexW-1:0] read_hist_q;
  logic [1:0][ BinIndexW-1:0] read_bin_q;

  assign read_known = read_req_i && 32'(read_hist_i) < NumHistograms;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      read_kept_q <= '0;
    end else begin
      read_q      <= {read_q[0], read_known};
      read_kept_q <= {read_kept_q[0] && !swap, read_known && !swap};
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_known) read_expect_q[0] <= bins_q[!live_q][read_hist_i][read_bin_i];
    read_expect_q[1] <= read_expect_q[0];
    read_hist_q      <= {read_hist_q[0], read_hist_i};
    read_bin_q       <= {read_bin_q[0], read_bin_i};
  end

  // BINS READ SINCE THE SWAP
  bank_bins_t                                  read_value_q;
  logic       [NumHistograms-1:0][NumBins-1:0] read_seen_q;
  logic                                        read_back;

  assign read_back = read_q[1] && read_kept_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_seen_q <= '0;
    end else if (swap) begin
      read_seen_q <= '0;
    end else if (read_back) begin
      read_seen_q[read_hist_q[1]][read_bin_q[1]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_back) read_value_q[read_hist_q[1]][read_bin_q[1]] <= read_data_o;
  end

  // PORT HISTORY
  // A record in the first cycle after an update keeps a waiting swap off for
  // another update, which the port contract allows. The bound is waived for
  // the rest of such a wait.
  logic                 swap_q;
  logic                 busy_q;
  logic                 update_q;  // an update was in flight, its record cycle included
  logic                 pending_prev_q;
  logic    [EventW-1:0] events_prev_q;
  widths_t              widths_prev_q;
  logic    [  AgeW-1:0] wait_q;  // cycles pending_o has been high in a row
  logic                 chained;
  logic                 chained_q;  // a chained record met the waiting swap

  assign chained = record_valid_i && busy_q && !busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_q         <= 1'b1;
      busy_q         <= 1'b0;
      update_q       <= 1'b0;
      pending_prev_q <= 1'b0;
      wait_q         <= '0;
      chained_q      <= 1'b0;
    end else begin
      swap_q         <= swap;
      busy_q         <= busy;
      update_q       <= busy || record_valid_i;
      pending_prev_q <= pending_o;
      chained_q      <= pending_o && (chained_q || chained);
      if (!pending_o) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    events_prev_q <= frozen_events_o;
    widths_prev_q <= frozen_widths_o;
  end

  // PROPERTY TERMS
  logic frozen_changed;
  logic read_held;
  logic sums_match;

  assign frozen_changed = frozen_events_o != events_prev_q || frozen_widths_o != widths_prev_q;
  assign read_held = !(read_back && read_seen_q[read_hist_q[1]][read_bin_q[1]]) ||
      read_data_o == read_value_q[read_hist_q[1]][read_bin_q[1]];

  always_comb begin
    sums_match = 1'b1;
    for (int h = 0; h < NumHistograms; h++) begin
      logic [SumW-1:0] sum;
      sum = '0;
      for (int b = 0; b < NumBins; b++) sum += SumW'(read_value_q[h][b]);
      if (read_seen_q[h] == '1 && !lost_q[!live_q]) sums_match &= sum == SumW'(frozen_events_o);
    end
  end

  // ASSERTIONS
  `GPF_ASSERT(ReadFrozenBin, !read_q[1] || read_data_o == read_expect_q[1], clk_i, check_rst_n)
  `GPF_ASSERT(FrozenEventCount, frozen_events_o == events_q[!live_q], clk_i, check_rst_n)
  `GPF_ASSERT(FrozenWidths, frozen_widths_o == widths_q[!live_q], clk_i, check_rst_n)
  `GPF_ASSERT(FrozenHeld, (swap_q || !frozen_changed) && read_held, clk_i, check_rst_n)
  `GPF_ASSERT(BinsSumToEvents, sums_match, clk_i, check_rst_n)
  `GPF_ASSERT(SwapOnRule, pending_o == pending_q, clk_i, check_rst_n)
  `GPF_ASSERT(SwapWithinBound, !pending_o || 32'(wait_q) <= NumHistograms || chained_q, clk_i,
              check_rst_n)
  `GPF_ASSERT(NoSwapInUpdate, !update_q || !(frozen_changed || (pending_prev_q && !pending_o)),
              clk_i, check_rst_n)

endmodule

bind gpf_hist gpf_hist_checks #(
    .NumHistograms(NumHistograms),
    .NumBins      (NumBins),
    .ValueW       (ValueW),
    .BinW         (BinW),
    .EventW       (EventW)
) u_checks (.*);
