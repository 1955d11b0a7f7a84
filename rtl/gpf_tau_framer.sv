// Tau words, two-bank tau store and frame builder of the tau lane.
`include "gpf_assert.svh"

module gpf_tau_framer
  import gpf_pkg::*;
#(
    // These three hide the package constants of the same names, which belong
    // to the PUPPI lane.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned FrameWords = TauFrameWords,
    parameter logic [7:0] HeaderTag = TauHeaderTag,
    parameter logic [7:0] TrailerTag = TauTrailerTag,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned NumPes = NumTaus,
    parameter int unsigned DecisionDelay = TauDecisionCycle - TauEventCycle
) (
    input logic clk_i,
    input logic rst_ni,

    input tau_t                     tau_i,
    input logic     [TauIndexW-1:0] tau_index_i,
    input logic                     tau_close_i,
    // Only rel_iso of the settings, and neither the commit token nor the
    // PUPPI written bit of the record, is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input tau_cfg_t                 cfg_i,
    input tau_evt_t                 evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     evt_valid_i,

    output logic [WordW-1:0] tau_tdata_o,
    output logic             tau_tvalid_o,
    input  logic             tau_tready_i,
    output logic             tau_tlast_o,

    output tau_cnt_t cnt_o,

    output spy_frame_t spy_o  // words of the marked event's frame
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned WordIndexW = $clog2(FrameWords);
  localparam int unsigned ProductW = TauPtW + TauRelIsoW;
  localparam logic [TauCountW-1:0] CountMax = TauCountW'(2 ** TauFieldW - 1);
  localparam logic signed [TauChargeW-1:0] ChargeMax = TauChargeW'(2 ** (TauFieldW - 1) - 1);
  localparam logic signed [TauChargeW-1:0] ChargeMin = -TauChargeW'(2 ** (TauFieldW - 1));
  localparam logic [TauIndexW-1:0] LastIndex = TauIndexW'(NumPes - 1);

  `GPF_ASSERT_INIT(FrameFits, FrameWords == NumPes + 2)
  `GPF_ASSERT_INIT(IndexFits, NumPes >= 2 && NumPes <= 2 ** TauIndexW && NumPes < 2 ** TauNumW)
  `GPF_ASSERT_INIT(DecisionAfterEvent, DecisionDelay >= 1)
  `GPF_ASSERT_INIT(HeaderOnSchedule, TauDecisionCycle + 3 + PortToEvent == TauHeaderPortCycle)

  // TAU WORD
  // The isolation product is taken on the close, while cfg_i still holds the
  // closing event's rel_iso. One multiplier serves every PE, since the closes
  // come one at a time.
  tau_word_t                close_word;
  tau_mode_e                close_mode;
  logic      [ProductW-1:0] close_product;
  logic                     close_bank;
  logic                     bank_q;  // bank of the event whose taus close

  assign close_product = ProductW'(tau_i.pt) * ProductW'(cfg_i.rel_iso);
  assign close_bank    = (tau_index_i == '0) ? !bank_q : bank_q;

  always_comb begin
    if (tau_i.prongs == 1 && tau_i.strips == 0) close_mode = TauModeOneProng;
    else if (tau_i.prongs == 1) close_mode = TauModeOneProngStrip;
    else if (tau_i.prongs == 3) close_mode = TauModeThreeProng;
    else close_mode = TauModeOther;
  end

  always_comb begin
    close_word = '0;
    if (tau_i.valid) begin
      close_word.iso  = tau_i.iso;
      close_word.mode = close_mode;
      close_word.pt   = tau_i.pt;
      close_word.eta  = tau_i.eta;
      close_word.phi  = tau_i.phi;

      if (tau_i.strips > CountMax) close_word.strips = TauFieldW'(CountMax);
      else close_word.strips = TauFieldW'(tau_i.strips);

      if (tau_i.prongs > CountMax) close_word.prongs = TauFieldW'(CountMax);
      else close_word.prongs = TauFieldW'(tau_i.prongs);

      if (tau_i.charge > ChargeMax) close_word.charge = TauFieldW'(ChargeMax);
      else if (tau_i.charge < ChargeMin) close_word.charge = TauFieldW'(ChargeMin);
      else close_word.charge = TauFieldW'(tau_i.charge);
    end
  end

  // ISOLATION STAGE
  logic                      word_write_q;
  logic                      word_seeded_q;
  logic                      word_bank_q;
  logic      [TauIndexW-1:0] word_index_q;
  tau_word_t                 word_q;
  logic      [ ProductW-1:0] product_q;
  logic      [TauIsoW+8-1:0] iso_scaled;
  logic                      isolated;
  tau_word_t                 stored_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_write_q  <= 1'b0;
      word_seeded_q <= 1'b0;
      word_bank_q   <= 1'b0;
      word_index_q  <= '0;
      bank_q        <= 1'b0;
    end else begin
      word_write_q <= tau_close_i;
      if (tau_close_i) begin
        word_seeded_q <= tau_i.valid;
        word_bank_q   <= close_bank;
        word_index_q  <= tau_index_i;
        bank_q        <= close_bank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tau_close_i) begin
      word_q    <= close_word;
      product_q <= close_product;
    end
  end

  assign iso_scaled = {word_q.iso, 8'h00};
  assign isolated   = word_seeded_q && ProductW'(iso_scaled) <= product_q;

  always_comb begin
    stored_word          = word_q;
    stored_word.isolated = isolated;
  end

  // TAU STORE
  // The store holds data only. Every PE closes in every event, so a bank is
  // rewritten whole before its frame reads it.
  tau_word_t [NumBanks-1:0][ NumPes-1:0] store_q;
  logic      [NumBanks-1:0][TauNumW-1:0] isolated_count_q;

  always_ff @(posedge clk_i) begin
    if (word_write_q) begin
      store_q[word_bank_q][word_index_q] <= stored_word;
    end
  end

  // Cleared at a clock edge, not at once, because the isolated counts and the
  // event record reach the capture frame buffers within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      isolated_count_q <= '0;
    end else if (word_write_q) begin
      if (word_index_q == '0) isolated_count_q[word_bank_q] <= TauNumW'(isolated);
      else isolated_count_q[word_bank_q] <= isolated_count_q[word_bank_q] + TauNumW'(isolated);
    end
  end

  // EVENT RECORD AND DECISION STROBE
  tau_evt_t                     evt_q;
  logic                         read_bank_q;
  logic     [DecisionDelay-1:0] strobe_q;
  logic                         decide;

  assign decide = strobe_q[DecisionDelay-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q       <= '0;
      read_bank_q <= 1'b0;
      strobe_q    <= '0;
    end else begin
      if (evt_valid_i) begin
        evt_q       <= evt_i;
        read_bank_q <= bank_q;
      end
      strobe_q <= DecisionDelay'({strobe_q, evt_valid_i});
    end
  end

  // FRAME
  logic                         write_ok;
  logic                         dropped;
  logic        [WordIndexW-1:0] frame_word;
  logic                         body_word;
  tau_header_t                  header;
  logic        [      CrcW-1:0] trailer_low;
  logic                         read_next;
  logic        [ TauIndexW-1:0] read_index;
  logic        [     WordW-1:0] body_q;  // tau word of the next frame word

  always_comb begin
    header             = '0;
    header.tag         = HeaderTag;
    header.halo_plus   = evt_q.tap.halo[SidePlus];
    header.halo_minus  = evt_q.tap.halo[SideMinus];
    header.dropped     = dropped;
    header.vtx_missing = evt_q.tap.vtx_missing;
    header.flags       = evt_q.tap.flags;
    header.pup_emitted = evt_q.tap.emitted;
    header.lost_seed   = evt_q.lost_seeds != '0;
    header.isolated    = isolated_count_q[read_bank_q];
    header.taus        = evt_q.seeds;
    header.bx          = evt_q.tap.bx;
  end

  assign trailer_low = {TrailerTag, 16'h0000, 8'(evt_q.lost_seeds)};

  // Tau words are read one cycle ahead of their frame word, so the store's
  // read multiplexer and the CRC sit in different stages.
  assign read_next   = decide || (body_word && int'(frame_word) < NumPes);
  assign read_index  = decide ? '0 : TauIndexW'(frame_word);

  always_ff @(posedge clk_i) begin
    body_q <= read_next ? store_q[read_bank_q][read_index] : '0;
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
      .word_i       (body_q),
      .trailer_low_i(trailer_low),
      .write_ok_o   (write_ok),
      .dropped_o    (dropped),
      .word_o       (frame_word),
      .body_o       (body_word),
      .tdata_o      (tau_tdata_o),
      .tvalid_o     (tau_tvalid_o),
      .tready_i     (tau_tready_i),
      .tlast_o      (tau_tlast_o),
      .capture_i    (evt_q.tap.capture),
      .spy_o        (spy_o)
  );

  // COUNTERS
  tau_cnt_t cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= '0;
      if (decide) begin
        cnt_q.frame_written <= write_ok;
        cnt_q.frame_dropped <= !write_ok;
        cnt_q.taus          <= evt_q.seeds;
        cnt_q.isolated      <= isolated_count_q[read_bank_q];
        cnt_q.lost_seeds    <= evt_q.lost_seeds;
      end
    end
  end

  assign cnt_o = cnt_q;

  // CHECKS
`ifndef SYNTHESIS
  // Closes seen in the current event, and which PEs of each bank were
  // written and held a seed
  logic [TauIndexW-1:0]             next_index_q;
  logic                             event_closed_q;
  logic [ NumBanks-1:0][NumPes-1:0] written_q;
  logic [ NumBanks-1:0][NumPes-1:0] seeded_q;
  logic [   NumPes-1:0]             read_seeded;
  logic                             seeds_in_order;
  int                               seed_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q   <= '0;
      event_closed_q <= 1'b0;
      written_q      <= '0;
      seeded_q       <= '0;
    end else begin
      if (tau_close_i) begin
        next_index_q   <= (tau_index_i == LastIndex) ? '0 : tau_index_i + 1'b1;
        event_closed_q <= tau_index_i == LastIndex;
      end else if (evt_valid_i) begin
        event_closed_q <= 1'b0;
      end
      if (word_write_q) begin
        if (word_index_q == '0) begin
          written_q[word_bank_q] <= NumPes'(1);
          seeded_q[word_bank_q]  <= NumPes'(word_seeded_q);
        end else begin
          written_q[word_bank_q][word_index_q] <= 1'b1;
          seeded_q[word_bank_q][word_index_q]  <= word_seeded_q;
        end
      end
    end
  end

  assign read_seeded = seeded_q[read_bank_q];

  always_comb begin
    seed_count     = 0;
    seeds_in_order = 1'b1;
    for (int i = 0; i < NumPes; i++) begin
      seed_count += int'(read_seeded[i]);
      if (i > 0 && read_seeded[i] && !read_seeded[i-1]) seeds_in_order = 1'b0;
    end
  end
`endif

  // The read bank is the bank written last until the next event's taus close
`ifndef SYNTHESIS
  logic closed_since_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) closed_since_record_q <= 1'b0;
    else if (evt_valid_i) closed_since_record_q <= 1'b0;
    else if (tau_close_i) closed_since_record_q <= 1'b1;
  end
`endif

  `GPF_ASSERT(ReadBankFollowsWrite, closed_since_record_q || read_bank_q == bank_q)
  `GPF_ASSERT(ClosesInOrder, !tau_close_i || tau_index_i == next_index_q)
  `GPF_ASSERT(SeededTauHasProng, !(tau_close_i && tau_i.valid) || tau_i.prongs != '0)
  `GPF_ASSERT(EventAfterCloses, !evt_valid_i || (event_closed_q && !tau_close_i))
  `GPF_ASSERT(EventWhileIdle, !evt_valid_i || (strobe_q == '0 && !body_word))
  `GPF_ASSERT(ReadBankWhole, !decide || written_q[read_bank_q] == '1)
  `GPF_ASSERT(ReadBankHeld,
              !(word_write_q && word_bank_q == read_bank_q && (strobe_q != '0 || body_word)))
  `GPF_ASSERT(TauCountAgrees, !decide || seed_count == int'(evt_q.seeds))
  `GPF_ASSERT(TausInSeedOrder, !decide || seeds_in_order)
`ifndef FORMAL
  `GPF_ASSERT_KNOWN(CloseKnown, {tau_close_i, evt_valid_i})
`endif

endmodule
