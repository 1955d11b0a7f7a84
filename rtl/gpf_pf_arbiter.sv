// Keeps three events of tracks and places the charged and neutral candidates in the window.
`include "gpf_assert.svh"

module gpf_pf_arbiter
  import gpf_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  slot_t                         trk_slot_i,
    input  logic                          trk_valid_i,
    input  local_track_t                  trk_i,
    input  evt_desc_t                     desc_i,
    input  slot_t                         had_slot_i,
    input  had_link_t                     had_link_i,
    input  logic                          em_done_i,
    input  em_link_t       [   NumEm-1:0] em_link_i,
    input  logic                          mu_done_i,
    input  mu_link_t       [   NumMu-1:0] mu_link_i,
    input  local_cluster_t [  NumHad-1:0] had_i,
    input  logic           [  NumHad-1:0] had_valid_i,
    input  local_cluster_t [   NumEm-1:0] em_i,
    input  logic           [   NumEm-1:0] em_valid_i,
    input  cfg_t                          cfg_i,
    input  logic                          commit_now_i,
    output slot_t                         slot_o,
    output lane_t          [NumLanes-1:0] lane_o,
    output evt_desc_t                     desc_o
);

  localparam int unsigned CopyDepth = NumSets * NumTracks;
  localparam int unsigned AddrW = $clog2(CopyDepth);
  localparam int unsigned SetW = $bits(desc_i.set);
  localparam int unsigned TrackW = $bits(local_track_t);

  // The window timer, the read sequencer, the RAM read and the output register
  // each take one cycle, so the timer is armed with the window offset minus four.
  localparam int unsigned StartDelay = ArbiterOutCycle - TrackStreamCycle - 4;
  localparam int unsigned DelayW = $clog2(StartDelay + 1);
  localparam int unsigned SumsLead = ArbiterOutCycle - SumsCycle + 1;  // pair 0 read in 125
  localparam int unsigned NeutralLead = 2;  // lane 1 reads its copy two cycles ahead of lane 0

  // TRACK COPY
  logic [SetW-1:0] wr_set;
  logic [TrkSlotW-1:0] wr_slot;
  logic trk_first;
  logic trk_take;

  assign wr_set = desc_i.set;
  assign wr_slot = trk_slot_i.slot[TrkSlotW-1:0];
  assign trk_first = trk_slot_i.active & trk_slot_i.first;
  assign trk_take = trk_valid_i & trk_i.core;

  logic rd_read;
  logic [AddrW-1:0] rd_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WordW-1:0] rd_data;  // core bit and padding not read back
  /* verilator lint_on UNUSEDSIGNAL */

  gpf_ram_1r1w #(
      .Depth(CopyDepth),
      .Width(WordW)
  ) u_track_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (trk_slot_i.active),
      .waddr_i({wr_set, wr_slot}),
      .wdata_i(WordW'(trk_i)),
      .re_i   (rd_read),
      .raddr_i(rd_addr),
      .rdata_o(rd_data)
  );

  // SLOT BITS AND DESCRIPTORS
  logic [NumSets-1:0][NumTracks-1:0] valid_q;
  logic [NumSets-1:0][NumTracks-1:0] core_q;
  evt_desc_t [NumSets-1:0] desc_q;
  evt_desc_t desc_first;

  always_comb begin
    desc_first = desc_i;
    desc_first.built = CountW'(trk_take);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      core_q  <= '0;
      desc_q  <= '0;
    end else if (trk_slot_i.active) begin
      valid_q[wr_set][wr_slot] <= trk_valid_i;
      core_q[wr_set][wr_slot]  <= trk_i.core;
      if (trk_slot_i.first) begin
        desc_q[wr_set] <= desc_first;
      end else begin
        desc_q[wr_set].built <= desc_q[wr_set].built + CountW'(trk_take);
      end
    end
  end

  // WINDOW TIMERS
  logic [NumSets-1:0] armed_q;
  logic [NumSets-1:0][DelayW-1:0] delay_q;
  logic start;
  logic [SetW-1:0] start_set;
  logic sums_start;
  logic neutral_start;
  logic [SetW-1:0] neutral_set;

  always_comb begin
    start = 1'b0;
    start_set = '0;
    sums_start = 1'b0;
    neutral_start = 1'b0;
    neutral_set = '0;
    for (int s = 0; s < NumSets; s++) begin
      if (armed_q[s] && delay_q[s] == '0) begin
        start = 1'b1;
        start_set = SetW'(s);
      end
      if (armed_q[s] && delay_q[s] == DelayW'(SumsLead)) sums_start = 1'b1;
      if (armed_q[s] && delay_q[s] == DelayW'(NeutralLead)) begin
        neutral_start = 1'b1;
        neutral_set   = SetW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      delay_q <= '0;
    end else begin
      for (int s = 0; s < NumSets; s++) begin
        if (trk_first && wr_set == SetW'(s)) begin
          armed_q[s] <= 1'b1;
          delay_q[s] <= DelayW'(StartDelay);
        end else if (armed_q[s]) begin
          if (delay_q[s] == '0) armed_q[s] <= 1'b0;
          else delay_q[s] <= delay_q[s] - 1'b1;
        end
      end
    end
  end

  // READ SEQUENCER
  logic rd_active_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [SetW-1:0] rd_set_q;
  logic rd_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_slot_q   <= '0;
      rd_set_q    <= '0;
    end else if (start) begin
      rd_active_q <= 1'b1;
      rd_slot_q   <= '0;
      rd_set_q    <= start_set;
    end else if (rd_active_q) begin
      if (rd_slot_q == SlotW'(WindowSlots - 1)) rd_active_q <= 1'b0;
      rd_slot_q <= rd_slot_q + 1'b1;
    end
  end

  assign rd_read = rd_active_q && rd_slot_q < SlotW'(NumTracks);
  assign rd_addr = {rd_set_q, rd_slot_q[TrkSlotW-1:0]};
  assign rd_take = rd_read
      && valid_q[rd_set_q][rd_slot_q[TrkSlotW-1:0]]
      && core_q[rd_set_q][rd_slot_q[TrkSlotW-1:0]];

  // READ DATA STAGE
  slot_t read_slot_q;
  logic read_take_q;
  logic [SetW-1:0] read_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      read_take_q <= 1'b0;
      read_set_q  <= '0;
    end else begin
      read_slot_q.active <= rd_active_q;
      read_slot_q.first  <= rd_active_q && rd_slot_q == '0;
      read_slot_q.last   <= rd_active_q && rd_slot_q == SlotW'(WindowSlots - 1);
      read_slot_q.slot   <= rd_slot_q;
      read_take_q        <= rd_take;
      read_set_q         <= rd_set_q;
    end
  end

  // TRACK SUMS
  logic [NumTracks-1:0] muon_track;
  logic [NumTracks-1:0] electron_track;
  logic [NumHad-1:0][PtW-1:0] had_sum;
  logic [NumEm-1:0][PtW-1:0] em_taken;
  logic [NumEm-1:0] em_electron;

  gpf_pf_sums u_sums (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .trk_slot_i      (trk_slot_i),
      .trk_valid_i     (trk_valid_i),
      .trk_pt_i        (trk_i.pt),
      .em_i            (em_i),
      .had_slot_i      (had_slot_i),
      .had_link_i      (had_link_i),
      .em_done_i       (em_done_i),
      .em_link_i       (em_link_i),
      .mu_done_i       (mu_done_i),
      .mu_link_i       (mu_link_i),
      .start_i         (sums_start),
      .muon_track_o    (muon_track),
      .electron_track_o(electron_track),
      .had_sum_o       (had_sum),
      .em_taken_o      (em_taken),
      .electron_o      (em_electron)
  );

  // NEUTRAL CANDIDATES
  // The resolution settings load when the token's event starts its neutral
  // pipeline, not at its track slot 0, because the next event passes slot 0
  // before this window ends. The shadow is frozen from the commit until the
  // token's frame decision, so both points see the same values.
  logic  neutral_load;
  slot_t neutral_slot;
  lane_t neutral;

  assign neutral_load = commit_now_i | (neutral_start & desc_q[neutral_set].commit);

  gpf_pf_neutral u_neutral (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trk_slot_i (trk_slot_i),
      .trk_set_i  (wr_set),
      .had_i      (had_i),
      .had_valid_i(had_valid_i),
      .em_i       (em_i),
      .em_valid_i (em_valid_i),
      .cfg_i      (cfg_i),
      .load_i     (neutral_load),
      .start_i    (neutral_start),
      .start_set_i(neutral_set),
      .had_sum_i  (had_sum),
      .em_taken_i (em_taken),
      .electron_i (em_electron),
      .slot_o     (neutral_slot),
      .lane_o     (neutral)
  );

  // CHARGED CANDIDATE
  /* verilator lint_off UNUSEDSIGNAL */
  local_track_t track;  // core comes from the slot bits
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TrkSlotW-1:0] read_track;
  pf_cand_t charged;

  assign track = local_track_t'(rd_data[TrackW-1:0]);
  assign read_track = read_slot_q.slot[TrkSlotW-1:0];

  always_comb begin
    charged     = '0;
    charged.pt  = track.pt;
    charged.eta = track.eta;
    charged.phi = track.phi;
    if (muon_track[read_track]) charged.id = track.charge ? PidMuonPos : PidMuonNeg;
    else if (electron_track[read_track])
      charged.id = track.charge ? PidElectronPos : PidElectronNeg;
    else charged.id = track.charge ? PidHadronPos : PidHadronNeg;
    charged.index   = IndexW'(read_slot_q.slot);
    charged.z0      = track.z0;
    charged.d0      = track.d0;
    charged.quality = track.quality;
  end

  // OUTPUT REGISTERS
  // The built count starts from the charged count of the stream and adds the
  // neutrals as they pass, so it is final on the last window slot.
  evt_desc_t desc_next;

  always_comb begin
    desc_next = desc_o;
    if (read_slot_q.active && read_slot_q.first) begin
      desc_next = desc_q[read_set_q];
      desc_next.built = desc_q[read_set_q].built + CountW'(neutral.valid);
    end else if (read_slot_q.active) begin
      desc_next.built = desc_o.built + CountW'(neutral.valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o <= '0;
      lane_o <= '0;
      desc_o <= '0;
    end else begin
      slot_o <= read_slot_q;
      lane_o[0].valid <= read_take_q;
      lane_o[0].cand <= read_take_q ? charged : '0;
      lane_o[1] <= neutral;
      desc_o <= desc_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic token_waiting;  // a token event has passed slot 0 and not loaded its settings

  always_comb begin
    token_waiting = 1'b0;
    for (int s = 0; s < NumSets; s++) begin
      if (armed_q[s] && desc_q[s].commit && delay_q[s] > DelayW'(NeutralLead)) token_waiting = 1'b1;
    end
  end
`endif

  `GPF_ASSERT(TrkSetInRange, trk_slot_i.active |-> desc_i.set < SetW'(NumSets))
  `GPF_ASSERT_STREAM(Trk, trk_slot_i, NumTracks - 1)
  `GPF_ASSERT(WindowsApart, start |-> !rd_active_q)
  `GPF_ASSERT_STREAM(Out, slot_o, WindowSlots - 1)
  `GPF_ASSERT(OutValidInSlot, lane_o[0].valid |-> slot_o.active)
  `GPF_ASSERT(ChargedSlotsOnly, lane_o[0].valid |-> slot_o.slot < SlotW'(NumTracks))
  `GPF_ASSERT(ChargedIds, lane_o[0].valid |-> lane_o[0].cand.id >= PidHadronNeg)
  `GPF_ASSERT(NeutralValidInSlot, lane_o[1].valid |-> slot_o.active)
  `GPF_ASSERT(NeutralIds, lane_o[1].valid |-> lane_o[1].cand.id <= PidPhoton)
  `GPF_ASSERT(
      NeutralIndex,
      lane_o[1].valid |-> lane_o[1].cand.index == IndexW'(HadIndexBase) + IndexW'(slot_o.slot))
  `GPF_ASSERT(
      PhotonsAfterHadrons,
      lane_o[1].valid |-> (lane_o[1].cand.id == PidPhoton) == (slot_o.slot >= SlotW'(NumHad)))
  `GPF_ASSERT(LanesAligned, neutral_slot == read_slot_q)
  `GPF_ASSERT(SumsBeforeWindow, sums_start |-> !start && !neutral_start)
  `GPF_ASSERT(SettingsHeldForToken, token_waiting |-> $stable(cfg_i.res_k) && $stable
                                    (cfg_i.had_res) && $stable(cfg_i.em_res))
  `GPF_ASSERT(BuiltBounded, desc_o.built <= CountW'(NumCand))
  `GPF_ASSERT_KNOWN(SlotKnown, slot_o)
  `GPF_ASSERT_KNOWN(ValidKnown, {lane_o[0].valid, lane_o[1].valid})
  `GPF_ASSERT_KNOWN(BuiltKnown, desc_o.built)

endmodule
