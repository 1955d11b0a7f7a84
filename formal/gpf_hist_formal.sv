// Formal harness of the histogram banks with free records, reads and swap requests, on the model of the bound checker.
module gpf_hist_formal #(
    parameter int unsigned NumHistograms = 2,
    parameter int unsigned NumBins = 4,
    parameter int unsigned ValueW = 4,
    parameter int unsigned BinW = 3,
    parameter int unsigned EventW = 3,
    parameter int unsigned RecordGap = NumHistograms + 2,
    localparam int unsigned HistIndexW = $clog2(NumHistograms),
    localparam int unsigned BinIndexW = $clog2(NumBins)
) (
    input logic                                              clk_i,
    input logic                                              reset_i,
    input logic                                              record_i,
    input logic [NumHistograms-1:0][             ValueW-1:0] value_i,
    input logic                                              swap_req_i,
    input logic [NumHistograms-1:0][gpf_pkg::HistWidthW-1:0] widths_i,
    input logic                                              read_req_i,
    input logic [   HistIndexW-1:0]                          read_hist_i,
    input logic [    BinIndexW-1:0]                          read_bin_i
);

  import gpf_pkg::HistWidthW;

  localparam int unsigned NumBanks = 2;
  localparam int unsigned Depth = NumHistograms * NumBins / 2;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RamW = 2 * BinW;
  localparam int unsigned AgeW = $clog2(NumHistograms + 2);
  localparam int unsigned GapW = $clog2(RecordGap + 1);
  localparam int unsigned SumW = BinW + BinIndexW + 1;
  localparam logic [BinW-1:0] BinMax = '1;
  localparam logic [EventW-1:0] EventMax = '1;

  typedef logic [NumHistograms-1:0][HistWidthW-1:0] widths_t;
  typedef logic [NumHistograms-1:0][NumBins-1:0][BinW-1:0] bank_bins_t;

  // RESET
  // Reset is asserted in the first cycle and may be asserted again in any later cycle.
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  assign rst_ni = !init_q && !reset_i;

  // RECORD SPACING
  logic [GapW-1:0] gap_q;  // cycles since the latest record, saturating

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gap_q <= GapW'(RecordGap);
    else if (record_i) gap_q <= '0;
    else if (gap_q < GapW'(RecordGap)) gap_q <= gap_q + 1'b1;
  end

  always_comb if (rst_ni && record_i) assume (gap_q >= GapW'(RecordGap - 1));

  always_comb if (rst_ni && read_req_i) assume (32'(read_hist_i) < NumHistograms);

  function automatic logic [AddrW-1:0] word_of(int unsigned hist, int unsigned bin);
    return AddrW'(hist * (NumBins / 2) + bin / 2);
  endfunction

  // DESIGN
  logic    [  BinW-1:0] read_data;
  logic                 pending;
  widths_t              frozen_widths;
  logic    [EventW-1:0] frozen_events;

  gpf_hist #(
      .NumHistograms(NumHistograms),
      .NumBins      (NumBins),
      .ValueW       (ValueW),
      .BinW         (BinW),
      .EventW       (EventW)
  ) u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (record_i),
      .record_value_i (value_i),
      .swap_req_i     (swap_req_i),
      .widths_i       (widths_i),
      .read_req_i     (read_req_i),
      .read_hist_i    (read_hist_i),
      .read_bin_i     (read_bin_i),
      .read_data_o    (read_data),
      .pending_o      (pending),
      .frozen_widths_o(frozen_widths),
      .frozen_events_o(frozen_events)
  );

  // MODEL OF BOTH BANKS
  // The model, the swap rule, the read pipeline and the swap history are those
  // of gpf_hist_checks, bound into u_hist as in simulation, so its assertions
  // are proved here too. A record is added whole at the end of its first
  // cycle, and the update then runs for NumHistograms more cycles.
  bank_bins_t [     NumBanks-1:0]                bins_q;
  logic       [     NumBanks-1:0][   EventW-1:0] events_q;
  widths_t    [     NumBanks-1:0]                widths_q;
  logic       [     NumBanks-1:0]                lost_q;  // a count saturated
  logic                                          live_q;
  logic                                          pending_q;
  logic       [         AgeW-1:0]                age_q;
  logic                                          busy;
  logic                                          swap;
  logic       [NumHistograms-1:0][BinIndexW-1:0] record_bin;

  assign bins_q     = u_hist.u_checks.bins_q;
  assign events_q   = u_hist.u_checks.events_q;
  assign widths_q   = u_hist.u_checks.widths_q;
  assign lost_q     = u_hist.u_checks.lost_q;
  assign live_q     = u_hist.u_checks.live_q;
  assign pending_q  = u_hist.u_checks.pending_q;
  assign age_q      = u_hist.u_checks.age_q;
  assign busy       = u_hist.u_checks.busy;
  assign swap       = u_hist.u_checks.swap;
  assign record_bin = u_hist.u_checks.record_bin;

  // UPDATE IN FLIGHT
  logic                                    update_bank_q;
  logic [NumHistograms-1:0][BinIndexW-1:0] update_bin_q;
  logic [NumHistograms-1:0]                update_adds_q;  // bin was below its maximum
  logic [NumHistograms-1:0]                record_adds;

  always_comb begin
    for (int h = 0; h < NumHistograms; h++) begin
      record_adds[h] = bins_q[live_q][h][record_bin[h]] != BinMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_bank_q <= 1'b0;
      update_bin_q  <= '0;
      update_adds_q <= '0;
    end else if (record_i) begin
      update_bank_q <= live_q;
      update_bin_q  <= record_bin;
      update_adds_q <= record_adds;
    end
  end

  // Bins the model holds and the update in flight has not written yet
  function automatic logic [BinW-1:0] model_bin(int unsigned bank, int unsigned hist,
                                                int unsigned bin);
    logic waiting;
    waiting = busy && update_bank_q == 1'(bank) && hist + 1 >= 32'(age_q) &&
        update_bin_q[hist] == BinIndexW'(bin) && update_adds_q[hist];
    return bins_q[bank][hist][bin] - BinW'(waiting);
  endfunction

  // Bank content as the design holds it, a word without its valid bit reading zero
  logic       [NumBanks-1:0][Depth-1:0][RamW-1:0] ram_word;
  logic       [NumBanks-1:0][ RamW-1:0]           ram_rdata;
  bank_bins_t [NumBanks-1:0]                      design_bins;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar addr = 0; addr < Depth; addr++) begin : g_word
      assign ram_word[bank][addr] = u_hist.gen_bank[bank].u_ram.mem_q[addr];
    end
    assign ram_rdata[bank] = u_hist.gen_bank[bank].u_ram.rdata_q;
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < NumHistograms; h++) begin
        for (int k = 0; k < NumBins; k++) begin
          logic [AddrW-1:0] addr;
          addr = word_of(h, k);
          design_bins[b][h][k] = !u_hist.valid_q[b][addr] ? '0 :
              (k % 2 == 1) ? ram_word[b][addr][RamW-1:BinW] : ram_word[b][addr][BinW-1:0];
        end
      end
    end
  end

  // READS AND SWAP HISTORY
  // A record that follows an update at once keeps a waiting swap off for
  // another update. This needs RecordGap = NumHistograms + 1, and the bound
  // is then waived for the rest of that wait.
  logic       [     1:0]           read_q;
  logic       [     1:0][BinW-1:0] read_expect_q;
  logic                            swap_q;
  logic                            frozen_bank_q;
  bank_bins_t                      frozen_bins_q;  // design content of the frozen bank one cycle back
  logic       [EventW-1:0]         frozen_events_q;
  widths_t                         frozen_widths_q;
  logic       [  AgeW-1:0]         wait_q;  // cycles pending_o has been high in a row
  logic                            chained;
  logic                            chained_q;  // a chained record met the waiting swap

  assign read_q          = u_hist.u_checks.read_q;
  assign read_expect_q   = u_hist.u_checks.read_expect_q;
  assign swap_q          = u_hist.u_checks.swap_q;
  assign frozen_events_q = u_hist.u_checks.events_prev_q;
  assign frozen_widths_q = u_hist.u_checks.widths_prev_q;
  assign wait_q          = u_hist.u_checks.wait_q;
  assign chained         = u_hist.u_checks.chained;
  assign chained_q       = u_hist.u_checks.chained_q;

  always_ff @(posedge clk_i) begin
    frozen_bank_q <= !u_hist.live_bank_q;
    frozen_bins_q <= design_bins[!u_hist.live_bank_q];
  end

  // PROPERTIES
  function automatic logic [SumW-1:0] hist_sum(bank_bins_t bank, int unsigned hist);
    logic [SumW-1:0] sum;
    sum = '0;
    for (int k = 0; k < NumBins; k++) sum += SumW'(bank[hist][k]);
    return sum;
  endfunction

  always_comb begin
    if (rst_ni) begin
      // (1) every record adds one to one bin per histogram and to the count, in the live bank
      for (int b = 0; b < NumBanks; b++) begin
        for (int h = 0; h < NumHistograms; h++) begin
          for (int k = 0; k < NumBins; k++) assert (design_bins[b][h][k] == model_bin(b, h, k));
        end
      end
      assert (u_hist.live_events_q == events_q[live_q]);
      assert (frozen_events == events_q[!live_q]);
      if (u_hist.write_q) begin
        assert (u_hist.live_bank_q == update_bank_q);
        assert (u_hist.write_addr_q == word_of(age_q - 1, update_bin_q[age_q-1]));
        assert (u_hist.write_upper_q == update_bin_q[age_q-1][0]);
      end

      // (2) reads see the model's frozen bank, which changes only at a swap
      if (read_q[1]) assert (read_data == read_expect_q[1]);
      if (!swap_q) begin
        assert (!u_hist.live_bank_q == frozen_bank_q);
        assert (design_bins[!u_hist.live_bank_q] == frozen_bins_q);
        assert (frozen_events == frozen_events_q);
        assert (frozen_widths == frozen_widths_q);
      end

      // (3) the bins of each histogram sum to the event count while nothing saturated
      for (int b = 0; b < NumBanks; b++) begin
        for (int h = 0; h < NumHistograms; h++) begin
          if (!lost_q[b] && !(busy && update_bank_q == 1'(b) && h + 1 >= 32'(age_q))) begin
            assert (hist_sum(design_bins[b], h) == SumW'(b == 32'(u_hist.live_bank_q) ?
                u_hist.live_events_q : u_hist.frozen_events_q));
          end
        end
      end

      // (4) swaps by the rule, never inside an update, and within the bound
      assert (u_hist.swap == swap);
      assert (pending == pending_q);
      if (u_hist.swap) assert (!busy);
      assert (!pending || 32'(wait_q) < NumHistograms + 1 || chained_q);

      // widths of both banks
      assert (frozen_widths == widths_q[!live_q]);
      assert (u_hist.live_widths_q == widths_q[live_q]);

      // links to the design state
      assert (u_hist.live_bank_q == live_q);
      if (pending_q && busy && !chained_q) assert (wait_q < age_q);
      assert (32'(age_q) <= NumHistograms);
      if (busy)
        assert (32'(gap_q) + 1 == 32'(age_q));
        else assert (32'(gap_q) >= NumHistograms);
      assert (u_hist.write_q == busy);
      assert (u_hist.issue_more_q == (busy && 32'(age_q) < NumHistograms));
      for (int h = 0; h < NumHistograms; h++) begin
        if (busy && h + 1 >= 32'(age_q)) begin
          assert (update_adds_q[h] ? bins_q[update_bank_q][h][update_bin_q[h]] != '0 :
                                     bins_q[update_bank_q][h][update_bin_q[h]] == BinMax);
        end
      end
      if (busy && 32'(age_q) < NumHistograms) begin
        assert (32'(u_hist.issue_hist_q) == 32'(age_q));
        for (int h = 0; h + 1 < NumHistograms; h++) begin
          if (h + 32'(age_q) < NumHistograms) assert (u_hist.bins_q[h] == update_bin_q[h+age_q]);
        end
      end
      if (u_hist.write_q) begin
        assert (ram_rdata[live_q] == ram_word[live_q][u_hist.write_addr_q]);
      end
      if (read_q[0]) begin
        assert (u_hist.read_bank_q == !live_q || swap_q);
        assert (read_expect_q[0] == (!u_hist.read_word_valid_q ? '0 : u_hist.read_upper_q ?
            ram_rdata[u_hist.read_bank_q][RamW-1:BinW] : ram_rdata[u_hist.read_bank_q][BinW-1:0]));
      end

      // the model's own sums
      for (int b = 0; b < NumBanks; b++) begin
        for (int h = 0; h < NumHistograms; h++) begin
          if (!lost_q[b]) assert (hist_sum(bins_q[b], h) == SumW'(events_q[b]));
        end
      end

      // the checker's reads in flight and since the swap hold the model's frozen bins
      for (int i = 0; i < 2; i++) begin
        if (read_q[i] && u_hist.u_checks.read_kept_q[i]) begin
          assert (read_expect_q[i] ==
                  bins_q[!live_q][u_hist.u_checks.read_hist_q[i]][u_hist.u_checks.read_bin_q[i]]);
        end
      end
      for (int h = 0; h < NumHistograms; h++) begin
        for (int k = 0; k < NumBins; k++) begin
          if (u_hist.u_checks.read_seen_q[h][k]) begin
            assert (u_hist.u_checks.read_value_q[h][k] == bins_q[!live_q][h][k]);
          end
        end
      end
    end
  end

  // REACHED CASES
  // The tight tasks cover only what the wider record spacing cannot reach
  if (RecordGap > NumHistograms + 1) begin : g_spaced
    always_comb begin
      if (rst_ni) begin
        cover (swap_req_i && !pending_q && busy);
        cover (swap_req_i && !pending_q && record_i);
        cover (swap && pending_q && 32'(wait_q) == NumHistograms);
        cover (swap_req_i && pending_q);
        cover (swap_req_i && pending_q && swap);
        cover (record_i && record_adds != '1);
        cover (record_i && events_q[live_q] == EventMax);
        cover (read_req_i && swap);
        cover (read_q[1] && read_expect_q[1] == BinMax);
        cover (record_i && swap_q && events_q[!live_q] != '0);
        cover (!swap_q && !lost_q[!live_q] && events_q[!live_q] >= EventW'(3));
        cover (!lost_q[live_q] && events_q[live_q] == EventMax);
      end
    end
  end else begin : g_chained
    always_comb begin
      if (rst_ni) begin
        cover (chained && pending && 32'(wait_q) == NumHistograms);
        cover (swap && chained_q);
        cover (record_i && swap_q && events_q[!live_q] != '0);
      end
    end
  end

endmodule
