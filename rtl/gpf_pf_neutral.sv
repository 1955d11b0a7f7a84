// Keeps three events of clusters and builds the neutral hadrons and photons of lane 1.
`include "gpf_assert.svh"

module gpf_pf_neutral
  import gpf_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                   trk_slot_i,   // first and last flags not used
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [EventSetW-1:0]          trk_set_i,
    input  local_cluster_t [   NumHad-1:0]          had_i,
    input  logic           [   NumHad-1:0]          had_valid_i,
    input  local_cluster_t [    NumEm-1:0]          em_i,
    input  logic           [    NumEm-1:0]          em_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                    cfg_i,        // resolution settings only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    load_i,
    input  logic                                    start_i,      // slot 0 is read next cycle
    input  logic           [EventSetW-1:0]          start_set_i,
    input  logic           [   NumHad-1:0][PtW-1:0] had_sum_i,
    input  logic           [    NumEm-1:0][PtW-1:0] em_taken_i,
    input  logic           [    NumEm-1:0]          electron_i,
    output slot_t                                   slot_o,       // slot of the candidate below
    output lane_t                                   lane_o
);

  localparam int unsigned HadAddrW = EventSetW + TrkSlotW;
  localparam int unsigned EmAddrW = EventSetW + EmSlotW;
  localparam int unsigned HadDepth = NumSets * (1 << TrkSlotW);
  localparam int unsigned EmDepth = NumSets * NumEm;
  localparam int unsigned BinW = $clog2(ResBins);
  localparam int unsigned ResW = 16;
  localparam int unsigned ThresholdW = 8 + ResW;
  localparam int unsigned PtShiftBin = 6;  // pt >> 6 picks the resolution bin
  localparam cfg_t CfgReset = cfg_default();

  typedef struct packed {
    logic                     usable;   // core and stored
    logic [QualW-1:0]         quality;
    logic signed [LocalW-1:0] phi;
    logic signed [LocalW-1:0] eta;
    logic [PtW-1:0]           pt;
  } cluster_entry_t;

  localparam int unsigned EntryW = $bits(cluster_entry_t);

  // CLUSTER COPY
  // Slot s of the track stream writes hadronic and EM cluster s of the read
  // side into the set of the event. The entry goes to the RAM through the
  // select without a register, because a flop straight into the macro data
  // pins misses its hold time.
  logic had_we;
  logic em_we;
  logic [TrkSlotW-1:0] wr_slot;
  cluster_entry_t had_wdata;
  cluster_entry_t em_wdata;

  assign wr_slot = trk_slot_i.slot[TrkSlotW-1:0];
  assign had_we  = trk_slot_i.active && trk_slot_i.slot < SlotW'(NumHad);
  assign em_we   = trk_slot_i.active && trk_slot_i.slot < SlotW'(NumEm);

  always_comb begin
    had_wdata = '0;
    em_wdata  = '0;
    for (int h = 0; h < NumHad; h++) begin
      if (wr_slot == TrkSlotW'(h)) begin
        had_wdata = '{
            usable: had_valid_i[h] & had_i[h].core,
            quality: had_i[h].quality,
            phi: had_i[h].phi,
            eta: had_i[h].eta,
            pt: had_i[h].pt
        };
      end
    end
    for (int e = 0; e < NumEm; e++) begin
      if (wr_slot[EmSlotW-1:0] == EmSlotW'(e)) begin
        em_wdata = '{
            usable: em_valid_i[e] & em_i[e].core,
            quality: em_i[e].quality,
            phi: em_i[e].phi,
            eta: em_i[e].eta,
            pt: em_i[e].pt
        };
      end
    end
  end

  logic had_re;
  logic em_re;
  logic [HadAddrW-1:0] had_raddr;
  logic [EmAddrW-1:0] em_raddr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WordW-1:0] had_rdata;  // padding above the entry
  logic [WordW-1:0] em_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  gpf_ram_1r1w #(
      .Depth(HadDepth),
      .Width(WordW)
  ) u_had_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (had_we),
      .waddr_i({trk_set_i, wr_slot}),
      .wdata_i(WordW'(had_wdata)),
      .re_i   (had_re),
      .raddr_i(had_raddr),
      .rdata_o(had_rdata)
  );

  gpf_ram_1r1w #(
      .Depth(EmDepth),
      .Width(WordW)
  ) u_em_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (em_we),
      .waddr_i({trk_set_i, wr_slot[EmSlotW-1:0]}),
      .wdata_i(WordW'(em_wdata)),
      .re_i   (em_re),
      .raddr_i(em_raddr),
      .rdata_o(em_rdata)
  );

  // ACTIVE SETTINGS
  logic [7:0] res_k_q;
  logic [ResBins-1:0][ResW-1:0] had_res_q;
  logic [ResBins-1:0][ResW-1:0] em_res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_k_q   <= CfgReset.res_k;
      had_res_q <= CfgReset.had_res;
      em_res_q  <= CfgReset.em_res;
    end else if (load_i) begin
      res_k_q   <= cfg_i.res_k;
      had_res_q <= cfg_i.had_res;
      em_res_q  <= cfg_i.em_res;
    end
  end

  // SLOT SEQUENCER
  logic read_active_q;
  logic [SlotW-1:0] read_slot_q;
  logic [EventSetW-1:0] read_set_q;
  logic read_em;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_slot_q   <= '0;
      read_set_q    <= '0;
    end else if (start_i) begin
      read_active_q <= 1'b1;
      read_slot_q   <= '0;
      read_set_q    <= start_set_i;
    end else if (read_active_q) begin
      if (read_slot_q == SlotW'(WindowSlots - 1)) read_active_q <= 1'b0;
      read_slot_q <= read_slot_q + 1'b1;
    end
  end

  assign read_em   = read_slot_q >= SlotW'(NumHad);
  assign had_re    = read_active_q && !read_em;
  assign em_re     = read_active_q && read_em;
  assign had_raddr = {read_set_q, read_slot_q[TrkSlotW-1:0]};
  assign em_raddr  = {read_set_q, EmSlotW'(read_slot_q - SlotW'(NumHad))};

  // RESOLUTION LOOKUP
  slot_t look_slot_q;
  logic look_em_q;
  cluster_entry_t look_entry;
  logic [BinW-1:0] look_bin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_slot_q <= '0;
      look_em_q   <= 1'b0;
    end else begin
      look_slot_q.active <= read_active_q;
      look_slot_q.first  <= read_active_q && read_slot_q == '0;
      look_slot_q.last   <= read_active_q && read_slot_q == SlotW'(WindowSlots - 1);
      look_slot_q.slot   <= read_slot_q;
      look_em_q          <= read_em;
    end
  end

  assign look_entry = look_em_q ? cluster_entry_t'(em_rdata[EntryW-1:0])
                                : cluster_entry_t'(had_rdata[EntryW-1:0]);
  assign look_bin = (look_entry.pt >> PtShiftBin) >= PtW'(ResBins - 1)
      ? BinW'(ResBins - 1) : look_entry.pt[PtShiftBin+:BinW];

  slot_t scale_slot_q;
  logic scale_em_q;
  cluster_entry_t scale_entry_q;
  logic [ResW-1:0] scale_res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_slot_q <= '0;
      scale_em_q   <= 1'b0;
    end else begin
      scale_slot_q <= look_slot_q;
      scale_em_q   <= look_em_q;
    end
  end

  always_ff @(posedge clk_i) begin
    scale_entry_q <= look_entry;
    scale_res_q   <= look_em_q ? em_res_q[look_bin] : had_res_q[look_bin];
  end

  // THRESHOLD
  slot_t cut_slot_q;
  logic cut_em_q;
  cluster_entry_t cut_entry_q;
  logic [ThresholdW-1:0] cut_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_slot_q <= '0;
      cut_em_q   <= 1'b0;
    end else begin
      cut_slot_q <= scale_slot_q;
      cut_em_q   <= scale_em_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cut_entry_q     <= scale_entry_q;
    cut_threshold_q <= res_k_q * scale_res_q;
  end

  // REMAINDER AND CUT
  // The last track pair lands in the sums in the cycle before slot 0 is cut,
  // so the sum is selected here and not registered ahead.
  logic [TrkSlotW-1:0] had_index;
  logic [EmSlotW-1:0] em_index;
  logic [PtW-1:0] taken;
  logic [PtW:0] difference;
  logic [PtW-1:0] remainder;
  logic positive;
  logic electron;
  logic pass;
  pf_cand_t cand;

  assign had_index = cut_slot_q.slot[TrkSlotW-1:0];
  assign em_index = EmSlotW'(cut_slot_q.slot - SlotW'(NumHad));
  assign taken = cut_em_q ? em_taken_i[em_index] : had_sum_i[had_index];
  assign electron = cut_em_q & electron_i[em_index];
  assign difference = {1'b0, cut_entry_q.pt} - {1'b0, taken};
  assign positive = !difference[PtW] && difference[PtW-1:0] != '0;
  assign remainder = positive ? difference[PtW-1:0] : '0;
  assign pass = cut_slot_q.active && cut_entry_q.usable && !electron && positive
      && ThresholdW'({remainder, 4'b0000}) > cut_threshold_q;

  always_comb begin
    cand         = '0;
    cand.pt      = remainder;
    cand.eta     = cut_entry_q.eta;
    cand.phi     = cut_entry_q.phi;
    cand.id      = cut_em_q ? PidPhoton : PidNeutralHadron;
    cand.index   = IndexW'(HadIndexBase) + IndexW'(cut_slot_q.slot);
    cand.quality = cut_entry_q.quality;
  end

  assign slot_o = cut_slot_q;
  assign lane_o = '{valid: pass, cand: pass ? cand : '0};

  // ASSERTIONS
  `GPF_ASSERT_INIT(HadCopyFits, HadDepth <= 128 && EntryW <= WordW)
  `GPF_ASSERT(TrkSetInRange, trk_slot_i.active |-> trk_set_i < EventSetW'(NumSets))
  `GPF_ASSERT(StartSetInRange, start_i |-> start_set_i < EventSetW'(NumSets))
  `GPF_ASSERT(OneWindowAtATime, start_i |-> !read_active_q)
  `GPF_ASSERT(CutOnlyInSlot, pass |-> cut_slot_q.active)
  `GPF_ASSERT(PhotonSlotsOnly, cut_slot_q.active && cut_em_q |-> cut_slot_q.slot >= SlotW'(NumHad))
  `GPF_ASSERT(RemainderBelowPt, pass |-> remainder <= cut_entry_q.pt)
  `GPF_ASSERT(EmIndexInRange,
              cut_slot_q.active && cut_em_q |-> cut_slot_q.slot < SlotW'(WindowSlots))
  `GPF_ASSERT_KNOWN(PassKnown, pass)

endmodule
