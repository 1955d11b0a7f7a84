// Counter bank of the register block with its decode and read multiplexer.
module gpf_regs_counters
  import gpf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic         [        11:0] paddr_i,
    input  logic                        clear_i,
    input  logic                        apb_error_i,      // access answered with pslverr_o
    input  rx_cnt_t      [NumLinks-1:0] rx_cnt_i,
    input  region_cnt_t  [NumLinks-1:0] region_cnt_i,
    input  event_cnt_t                  event_cnt_i,
    input  event_cnt_t                  pup_event_cnt_i,
    input  halo_rx_cnt_t [NumSides-1:0] halo_rx_cnt_i,
    input  halo_cnt_t                   halo_cnt_i,
    input  jet_cnt_t                    jet_cnt_i,
    input  tau_cnt_t                    tau_cnt_i,
    input  spy_cnt_t                    spy_cnt_i,
    output logic                        hit_o,            // paddr_i is a counter word
    output logic         [        31:0] rdata_o
);

  `include "gpf_assert.svh"

  localparam int unsigned CounterW = 32;

  // ADDRESS MAP
  localparam logic [3:0] PageLink = 4'h2;
  localparam logic [3:0] PageEvent = 4'h3;
  localparam int unsigned PageWords = 64;

  // Counter index is the word offset within its block
  localparam int unsigned NumLinkCounters = 9;
  localparam int unsigned CntBxMismatch = 0;
  localparam int unsigned CntTruncated = 1;
  localparam int unsigned CntOverlong = 2;
  localparam int unsigned CntMissing = 3;
  localparam int unsigned CntFraming = 4;
  localparam int unsigned CntDiscarded = 5;
  localparam int unsigned CntAccepted = 6;
  localparam int unsigned CntOutside = 7;
  localparam int unsigned CntOverflow = 8;

  localparam int unsigned WordEventFirst = 'h00;  // 0x300
  localparam int unsigned NumEventCounters = 15;
  localparam int unsigned CntEvents = 0;
  localparam int unsigned CntFrames = 1;
  localparam int unsigned CntFramesDropped = 2;
  localparam int unsigned CntLockLost = 3;
  localparam int unsigned CntVertexMissing = 4;
  localparam int unsigned CntApbErrors = 5;
  localparam int unsigned CntCandBuilt = 6;
  localparam int unsigned CntCandSuppressed = 7;
  localparam int unsigned CntCandTruncated = 8;
  localparam int unsigned CntCandEmitted = 9;
  localparam int unsigned CntPupFrames = 10;
  localparam int unsigned CntPupFramesDropped = 11;
  localparam int unsigned CntPupCandEmitted = 12;
  localparam int unsigned CntPupCandTruncated = 13;
  localparam int unsigned CntPupCandSuppressed = 14;

  localparam int unsigned WordHaloFirst = 'h10;  // 0x340
  localparam int unsigned NumHaloCounters = 8;
  localparam int unsigned HaloIncW = HaloStoredW;
  localparam int unsigned CntMinusFlagged = 0;  // the plus side follows at + SideStride
  localparam int unsigned CntMinusStored = 1;
  localparam int unsigned CntMinusDiscarded = 2;
  localparam int unsigned SideStride = 3;
  localparam int unsigned CntHaloSent = 6;
  localparam int unsigned CntHaloLate = 7;

  localparam int unsigned WordJetFirst = 'h18;  // 0x360
  localparam int unsigned NumJetCounters = 5;
  localparam int unsigned CntJetFrames = 0;
  localparam int unsigned CntJetFramesDropped = 1;
  localparam int unsigned CntJetJets = 2;
  localparam int unsigned CntJetUnclustered = 3;
  localparam int unsigned CntJetLostSeeds = 4;

  localparam int unsigned WordTauFirst = 'h1D;  // 0x374
  localparam int unsigned NumTauCounters = 5;
  localparam int unsigned CntTauFrames = 0;
  localparam int unsigned CntTauFramesDropped = 1;
  localparam int unsigned CntTauTaus = 2;
  localparam int unsigned CntTauIsolated = 3;
  localparam int unsigned CntTauLostSeeds = 4;

  localparam int unsigned WordSpyFirst = 'h22;  // 0x388
  localparam int unsigned NumSpyCounters = 2 + NumLinks;
  localparam int unsigned CntCaptures = 0;
  localparam int unsigned CntPlayCadences = 1;
  localparam int unsigned CntPlayDiscarded = 2;  // link n at + n

  localparam bit GroupsFit = WordEventFirst + NumEventCounters <= WordHaloFirst
                             && WordHaloFirst + NumHaloCounters <= WordJetFirst
                             && WordJetFirst + NumJetCounters <= WordTauFirst
                             && WordTauFirst + NumTauCounters <= WordSpyFirst
                             && WordSpyFirst + NumSpyCounters <= PageWords;

  logic [3:0] page;
  logic [5:0] word;
  logic [1:0] block;
  logic [3:0] entry;
  logic link_counter;
  logic event_counter;

  logic [NumLinks-1:0][NumLinkCounters-1:0] link_inc;
  logic [NumLinks-1:0][NumLinkCounters-1:0][CounterW-1:0] link_count;
  logic [NumEventCounters-1:0][CountW-1:0] event_inc;
  logic [NumEventCounters-1:0][CounterW-1:0] event_count;
  logic [NumHaloCounters-1:0][HaloIncW-1:0] halo_inc;
  logic [NumHaloCounters-1:0][CounterW-1:0] halo_count;
  logic [NumJetCounters-1:0][CountW-1:0] jet_inc;
  logic [NumJetCounters-1:0][CounterW-1:0] jet_count;
  logic [NumTauCounters-1:0][CountW-1:0] tau_inc;
  logic [NumTauCounters-1:0][CounterW-1:0] tau_count;
  logic [NumSpyCounters-1:0] spy_inc;
  logic [NumSpyCounters-1:0][CounterW-1:0] spy_count;

  logic [PageWords-1:0] page_mapped;
  logic [PageWords-1:0][CounterW-1:0] page_count;

  logic unused_paddr;
  logic unused_pup_cnt;

  assign unused_paddr = ^paddr_i[1:0];
  assign unused_pup_cnt = ^{
    pup_event_cnt_i.events,
    pup_event_cnt_i.lock_lost,
    pup_event_cnt_i.vertex_missing,
    pup_event_cnt_i.built
  };

  // DECODE
  assign page = paddr_i[11:8];
  assign word = paddr_i[7:2];
  assign block = paddr_i[7:6];
  assign entry = paddr_i[5:2];

  assign link_counter = (page == PageLink) && (32'(entry) < NumLinkCounters);
  assign event_counter = (page == PageEvent) && page_mapped[word];
  assign hit_o = link_counter | event_counter;

  // LINK COUNTERS
  for (genvar n = 0; n < NumLinks; n++) begin : gen_link
    assign link_inc[n][CntBxMismatch] = rx_cnt_i[n].bx_mismatch;
    assign link_inc[n][CntTruncated] = rx_cnt_i[n].truncated;
    assign link_inc[n][CntOverlong] = rx_cnt_i[n].overlong;
    assign link_inc[n][CntMissing] = rx_cnt_i[n].missing;
    assign link_inc[n][CntFraming] = rx_cnt_i[n].framing;
    assign link_inc[n][CntDiscarded] = rx_cnt_i[n].discarded;
    assign link_inc[n][CntAccepted] = region_cnt_i[n].accepted;
    assign link_inc[n][CntOutside] = region_cnt_i[n].outside;
    assign link_inc[n][CntOverflow] = rx_cnt_i[n].overflow;

    for (genvar c = 0; c < NumLinkCounters; c++) begin : gen_counter
      gpf_counter #(
          .Width(CounterW),
          .IncW (1)
      ) u_counter (
          .clk_i,
          .rst_ni,
          .clear_i,
          .inc_i  (link_inc[n][c]),
          .count_o(link_count[n][c])
      );
    end
  end

  // EVENT COUNTERS
  assign event_inc[CntEvents] = CountW'(event_cnt_i.events);
  assign event_inc[CntFrames] = CountW'(event_cnt_i.frame_written);
  assign event_inc[CntFramesDropped] = CountW'(event_cnt_i.frame_dropped);
  assign event_inc[CntLockLost] = CountW'(event_cnt_i.lock_lost);
  assign event_inc[CntVertexMissing] = CountW'(event_cnt_i.vertex_missing);
  assign event_inc[CntApbErrors] = CountW'(apb_error_i);
  assign event_inc[CntCandBuilt] = event_cnt_i.built;
  assign event_inc[CntCandSuppressed] = event_cnt_i.suppressed;
  assign event_inc[CntCandTruncated] = event_cnt_i.truncated;
  assign event_inc[CntCandEmitted] = event_cnt_i.emitted;
  assign event_inc[CntPupFrames] = CountW'(pup_event_cnt_i.frame_written);
  assign event_inc[CntPupFramesDropped] = CountW'(pup_event_cnt_i.frame_dropped);
  assign event_inc[CntPupCandEmitted] = pup_event_cnt_i.emitted;
  assign event_inc[CntPupCandTruncated] = pup_event_cnt_i.truncated;
  assign event_inc[CntPupCandSuppressed] = pup_event_cnt_i.suppressed;

  for (genvar c = 0; c < NumEventCounters; c++) begin : gen_event
    gpf_counter #(
        .Width(CounterW),
        .IncW (CountW)
    ) u_counter (
        .clk_i,
        .rst_ni,
        .clear_i,
        .inc_i  (event_inc[c]),
        .count_o(event_count[c])
    );
  end

  // HALO COUNTERS
  // A side's discarded objects are the receive unit's and those the stores lost.
  for (genvar side = 0; side < NumSides; side++) begin : gen_side
    localparam int unsigned Base = side * SideStride;

    assign halo_inc[Base+CntMinusFlagged] = HaloIncW'(halo_rx_cnt_i[side].flagged);
    assign halo_inc[Base+CntMinusStored] = HaloIncW'(halo_cnt_i.stored[side]);
    assign halo_inc[Base+CntMinusDiscarded] = HaloIncW'(halo_rx_cnt_i[side].discarded)
                                              + HaloIncW'(halo_cnt_i.lost[side]);
  end

  assign halo_inc[CntHaloSent] = HaloIncW'(halo_cnt_i.sent);
  assign halo_inc[CntHaloLate] = HaloIncW'(halo_cnt_i.late);

  for (genvar c = 0; c < NumHaloCounters; c++) begin : gen_halo
    gpf_counter #(
        .Width(CounterW),
        .IncW (HaloIncW)
    ) u_counter (
        .clk_i,
        .rst_ni,
        .clear_i,
        .inc_i  (halo_inc[c]),
        .count_o(halo_count[c])
    );
  end

  // JET COUNTERS
  assign jet_inc[CntJetFrames] = CountW'(jet_cnt_i.frame_written);
  assign jet_inc[CntJetFramesDropped] = CountW'(jet_cnt_i.frame_dropped);
  assign jet_inc[CntJetJets] = CountW'(jet_cnt_i.jets);
  assign jet_inc[CntJetUnclustered] = jet_cnt_i.unclustered;
  assign jet_inc[CntJetLostSeeds] = jet_cnt_i.lost_seeds;

  for (genvar c = 0; c < NumJetCounters; c++) begin : gen_jet
    gpf_counter #(
        .Width(CounterW),
        .IncW (CountW)
    ) u_counter (
        .clk_i,
        .rst_ni,
        .clear_i,
        .inc_i  (jet_inc[c]),
        .count_o(jet_count[c])
    );
  end

  // TAU COUNTERS
  assign tau_inc[CntTauFrames] = CountW'(tau_cnt_i.frame_written);
  assign tau_inc[CntTauFramesDropped] = CountW'(tau_cnt_i.frame_dropped);
  assign tau_inc[CntTauTaus] = CountW'(tau_cnt_i.taus);
  assign tau_inc[CntTauIsolated] = CountW'(tau_cnt_i.isolated);
  assign tau_inc[CntTauLostSeeds] = tau_cnt_i.lost_seeds;

  for (genvar c = 0; c < NumTauCounters; c++) begin : gen_tau
    gpf_counter #(
        .Width(CounterW),
        .IncW (CountW)
    ) u_counter (
        .clk_i,
        .rst_ni,
        .clear_i,
        .inc_i  (tau_inc[c]),
        .count_o(tau_count[c])
    );
  end

  // CAPTURE AND PLAYBACK COUNTERS
  assign spy_inc[CntCaptures] = spy_cnt_i.captured;
  assign spy_inc[CntPlayCadences] = spy_cnt_i.played;
  for (genvar n = 0; n < NumLinks; n++) begin : gen_discarded
    assign spy_inc[CntPlayDiscarded+n] = spy_cnt_i.discarded[n];
  end

  for (genvar c = 0; c < NumSpyCounters; c++) begin : gen_spy
    gpf_counter #(
        .Width(CounterW),
        .IncW (1)
    ) u_counter (
        .clk_i,
        .rst_ni,
        .clear_i,
        .inc_i  (spy_inc[c]),
        .count_o(spy_count[c])
    );
  end

  // EVENT PAGE
  // The groups are laid out as one table of the page's 64 words, so the read
  // is a single select on the word address.
  for (genvar w = 0; w < PageWords; w++) begin : gen_page
    if (w >= WordEventFirst && w < WordEventFirst + NumEventCounters) begin : gen_event_word
      assign page_mapped[w] = 1'b1;
      assign page_count[w]  = event_count[w-WordEventFirst];
    end else if (w >= WordHaloFirst && w < WordHaloFirst + NumHaloCounters) begin : gen_halo_word
      assign page_mapped[w] = 1'b1;
      assign page_count[w]  = halo_count[w-WordHaloFirst];
    end else if (w >= WordJetFirst && w < WordJetFirst + NumJetCounters) begin : gen_jet_word
      assign page_mapped[w] = 1'b1;
      assign page_count[w]  = jet_count[w-WordJetFirst];
    end else if (w >= WordTauFirst && w < WordTauFirst + NumTauCounters) begin : gen_tau_word
      assign page_mapped[w] = 1'b1;
      assign page_count[w]  = tau_count[w-WordTauFirst];
    end else if (w >= WordSpyFirst && w < WordSpyFirst + NumSpyCounters) begin : gen_spy_word
      assign page_mapped[w] = 1'b1;
      assign page_count[w]  = spy_count[w-WordSpyFirst];
    end else begin : gen_hole
      assign page_mapped[w] = 1'b0;
      assign page_count[w]  = '0;
    end
  end

  // READ
  always_comb begin
    rdata_o = '0;
    if (link_counter) rdata_o = link_count[block][entry];
    else if (event_counter) rdata_o = page_count[word];
  end

  // ASSERTIONS
  `GPF_ASSERT_INIT(GroupsApart, GroupsFit)

endmodule
