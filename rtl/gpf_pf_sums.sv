// Forms the hadronic track sums, the EM subtraction and the track tags of one event.
`include "gpf_assert.svh"

module gpf_pf_sums
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t trk_slot_i,  // first flag not used
    input logic trk_valid_i,
    input logic [PtW-1:0] trk_pt_i,
    input local_cluster_t [NumEm-1:0] em_i,
    input slot_t had_slot_i,  // first and last flags not used
    /* verilator lint_on UNUSEDSIGNAL */
    input had_link_t had_link_i,
    input logic em_done_i,
    input em_link_t [NumEm-1:0] em_link_i,
    input logic mu_done_i,
    input mu_link_t [NumMu-1:0] mu_link_i,
    input logic start_i,  // pair 0 is read next cycle
    output logic [NumTracks-1:0] muon_track_o,
    output logic [NumTracks-1:0] electron_track_o,
    output logic [NumHad-1:0][PtW-1:0] had_sum_o,
    output logic [NumEm-1:0][PtW-1:0] em_taken_o,
    output logic [NumEm-1:0] electron_o
);

  localparam int unsigned NumPairs = NumTracks / 2;
  localparam int unsigned PairW = $clog2(NumPairs);
  localparam int unsigned LinkDelay = HadLinkCycle - TrackStreamCycle;
  localparam logic [PtW-1:0] PtMax = '1;

  typedef struct packed {
    logic [PtW-1:0]      pt;
    logic [HadSlotW-1:0] cluster;
  } track_entry_t;

  // PT DELAY LINE
  // Each track pt waits here for the hadronic link of its slot.
  logic [LinkDelay-1:0][PtW-1:0] pt_line_q;

  always_ff @(posedge clk_i) begin
    pt_line_q[0] <= trk_valid_i ? trk_pt_i : '0;
    for (int i = 1; i < LinkDelay; i++) pt_line_q[i] <= pt_line_q[i-1];
  end

  // TRACK COPY
  logic [NumTracks-1:0] linked_q;
  track_entry_t [NumTracks-1:0] track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) linked_q <= '0;
    else if (had_slot_i.active) linked_q[had_slot_i.slot[TrkSlotW-1:0]] <= had_link_i.linked;
  end

  always_ff @(posedge clk_i) begin
    if (had_slot_i.active) begin
      track_q[had_slot_i.slot[TrkSlotW-1:0]] <= '{
          pt: pt_line_q[LinkDelay-1],
          cluster: had_link_i.cluster
      };
    end
  end

  // EM PT COPY
  // Taken on the last track slot, the last cycle the read side holds this event.
  logic [NumEm-1:0][PtW-1:0] em_pt_q;

  always_ff @(posedge clk_i) begin
    if (trk_slot_i.active && trk_slot_i.last) begin
      for (int e = 0; e < NumEm; e++) em_pt_q[e] <= em_i[e].pt;
    end
  end

  // PAIR SEQUENCER
  logic read_active_q;
  logic [PairW-1:0] read_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_pair_q   <= '0;
    end else if (start_i) begin
      read_active_q <= 1'b1;
      read_pair_q   <= '0;
    end else if (read_active_q) begin
      if (read_pair_q == PairW'(NumPairs - 1)) read_active_q <= 1'b0;
      read_pair_q <= read_pair_q + 1'b1;
    end
  end

  // PAIR READ
  logic look_active_q;
  logic [PairW-1:0] look_pair_q;
  logic [1:0] look_linked_q;
  track_entry_t [1:0] look_track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_active_q <= 1'b0;
      look_pair_q   <= '0;
      look_linked_q <= '0;
    end else begin
      look_active_q <= read_active_q;
      look_pair_q   <= read_pair_q;
      for (int i = 0; i < 2; i++) look_linked_q[i] <= linked_q[{read_pair_q, 1'(i)}];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 2; i++) look_track_q[i] <= track_q[{read_pair_q, 1'(i)}];
  end

  // LINK LOOKUP
  logic [1:0] muon;
  logic [1:0] electron;
  logic [1:0][NumEm-1:0] em_hit;
  logic [1:0][PtW-1:0] contribution;
  logic [1:0][PtW-1:0] em_take;
  logic [1:0][NumHad-1:0] had_hit;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic [TrkSlotW-1:0] track;
      logic em_linked;
      logic ele_ok;
      logic [PtW-1:0] pt;
      logic [PtW-1:0] pt_em;

      track = {look_pair_q, 1'(i)};
      pt = look_track_q[i].pt;

      muon[i] = 1'b0;
      for (int m = 0; m < NumMu; m++) begin
        if (mu_link_i[m].linked && mu_link_i[m].track == track) muon[i] = 1'b1;
      end

      em_linked = 1'b0;
      ele_ok = 1'b0;
      pt_em = '0;
      for (int e = 0; e < NumEm; e++) begin
        em_hit[i][e] = em_link_i[e].linked && em_link_i[e].track == track;
        em_linked = em_linked | em_hit[i][e];
        ele_ok = ele_ok | (em_hit[i][e] & em_link_i[e].ele_ok);
        pt_em = pt_em | (em_hit[i][e] ? em_pt_q[e] : '0);
      end
      electron[i] = em_linked & ele_ok & ~muon[i];

      // A muon track keeps its EM cluster whole, and an electron track adds nothing
      if (muon[i] || electron[i]) contribution[i] = '0;
      else if (em_linked) contribution[i] = (pt > pt_em) ? pt - pt_em : '0;
      else contribution[i] = pt;
      em_take[i] = (em_linked && !muon[i]) ? ((pt < pt_em) ? pt : pt_em) : '0;

      for (int h = 0; h < NumHad; h++) begin
        had_hit[i][h] = look_linked_q[i] && look_track_q[i].cluster == HadSlotW'(h);
      end
    end
  end

  logic sum_active_q;
  logic sum_first_q;
  logic sum_last_q;
  logic [PairW-1:0] sum_pair_q;
  logic [1:0] sum_muon_q;
  logic [1:0] sum_electron_q;
  logic [1:0][NumEm-1:0] sum_em_hit_q;
  logic [1:0][PtW-1:0] sum_contribution_q;
  logic [1:0][PtW-1:0] sum_em_take_q;
  logic [1:0][NumHad-1:0] sum_had_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_active_q   <= 1'b0;
      sum_first_q    <= 1'b0;
      sum_last_q     <= 1'b0;
      sum_pair_q     <= '0;
      sum_muon_q     <= '0;
      sum_electron_q <= '0;
      sum_em_hit_q   <= '0;
      sum_had_hit_q  <= '0;
    end else begin
      sum_active_q   <= look_active_q;
      sum_first_q    <= look_active_q && look_pair_q == '0;
      sum_last_q     <= look_active_q && look_pair_q == PairW'(NumPairs - 1);
      sum_pair_q     <= look_pair_q;
      sum_muon_q     <= muon;
      sum_electron_q <= electron;
      sum_em_hit_q   <= em_hit;
      sum_had_hit_q  <= had_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_contribution_q <= contribution;
    sum_em_take_q      <= em_take;
  end

  // HADRONIC SUMS
  logic [PtW:0] pair_total;
  logic [NumHad-1:0][PtW-1:0] sum_q;
  logic [NumHad-1:0][PtW-1:0] sum_d;

  assign pair_total = sum_contribution_q[0] + sum_contribution_q[1];

  always_comb begin
    for (int h = 0; h < NumHad; h++) begin
      logic [  PtW:0] add;
      logic [PtW+1:0] total;

      unique case ({
        sum_had_hit_q[1][h], sum_had_hit_q[0][h]
      })
        2'b01:   add = {1'b0, sum_contribution_q[0]};
        2'b10:   add = {1'b0, sum_contribution_q[1]};
        2'b11:   add = pair_total;
        default: add = '0;
      endcase
      total = (sum_first_q ? '0 : {2'b00, sum_q[h]}) + {1'b0, add};
      sum_d[h] = (total > {2'b00, PtMax}) ? PtMax : total[PtW-1:0];
    end
  end

  // The sums are reset although an event's first pair clears them, because
  // synthesis merges that clear into the adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sum_q <= '0;
    else if (sum_active_q) sum_q <= sum_d;
  end

  // EM SUBTRACTION
  logic [NumEm-1:0][PtW-1:0] em_taken_q;
  logic [NumEm-1:0] em_electron_q;
  logic [NumEm-1:0][PtW-1:0] em_taken_d;
  logic [NumEm-1:0] em_electron_d;

  always_comb begin
    for (int e = 0; e < NumEm; e++) begin
      em_taken_d[e] = sum_first_q ? '0 : em_taken_q[e];
      em_electron_d[e] = sum_first_q ? 1'b0 : em_electron_q[e];
      for (int i = 0; i < 2; i++) begin
        if (sum_em_hit_q[i][e]) begin
          em_taken_d[e] = sum_em_take_q[i];
          em_electron_d[e] = sum_electron_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) em_electron_q <= '0;
    else if (sum_active_q) em_electron_q <= em_electron_d;
  end

  always_ff @(posedge clk_i) begin
    if (sum_active_q) em_taken_q <= em_taken_d;
  end

  // The next event rewrites the EM registers while this event's photons are
  // still in the window, so the window reads a copy taken on the last pair.
  logic [NumEm-1:0][PtW-1:0] window_taken_q;
  logic [NumEm-1:0] window_electron_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_electron_q <= '0;
    else if (sum_active_q && sum_last_q) window_electron_q <= em_electron_d;
  end

  always_ff @(posedge clk_i) begin
    if (sum_active_q && sum_last_q) window_taken_q <= em_taken_d;
  end

  // TRACK TAGS
  logic [NumTracks-1:0] muon_q;
  logic [NumTracks-1:0] electron_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      muon_q     <= '0;
      electron_q <= '0;
    end else if (sum_active_q) begin
      for (int i = 0; i < 2; i++) begin
        muon_q[{sum_pair_q, 1'(i)}]     <= sum_muon_q[i];
        electron_q[{sum_pair_q, 1'(i)}] <= sum_electron_q[i];
      end
    end
  end

  assign muon_track_o     = muon_q;
  assign electron_track_o = electron_q;
  assign had_sum_o        = sum_q;
  assign em_taken_o       = window_taken_q;
  assign electron_o       = window_electron_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LinkDelay-1:0] line_active_q;
  logic [LinkDelay-1:0][SlotW-1:0] line_slot_q;
  logic [NumMu-1:0][NumMu-1:0] mu_twice;
  logic [NumEm-1:0][NumEm-1:0] em_twice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_active_q <= '0;
      line_slot_q   <= '0;
    end else begin
      line_active_q <= {line_active_q[LinkDelay-2:0], trk_slot_i.active};
      line_slot_q   <= {line_slot_q[LinkDelay-2:0], trk_slot_i.slot};
    end
  end

  always_comb begin
    mu_twice = '0;
    em_twice = '0;
    for (int a = 0; a < NumMu; a++) begin
      for (int b = a + 1; b < NumMu; b++) begin
        mu_twice[a][b] = mu_link_i[a].linked && mu_link_i[b].linked
            && mu_link_i[a].track == mu_link_i[b].track;
      end
    end
    for (int a = 0; a < NumEm; a++) begin
      for (int b = a + 1; b < NumEm; b++) begin
        em_twice[a][b] = em_link_i[a].linked && em_link_i[b].linked
            && em_link_i[a].track == em_link_i[b].track;
      end
    end
  end
`endif

  `GPF_ASSERT(
      HadLinkFollowsTrack,
      had_slot_i.active |-> line_active_q[LinkDelay-1] && had_slot_i.slot == line_slot_q[LinkDelay-1])
  `GPF_ASSERT(HadLinkInRange,
              had_slot_i.active && had_link_i.linked |-> had_link_i.cluster < HadSlotW'(NumHad))
  `GPF_ASSERT(OneSumPassAtATime, start_i |-> !read_active_q && !look_active_q)
  `GPF_ASSERT(LinksFinalAtLookup, look_active_q && look_pair_q == '0 |-> em_done_i && mu_done_i)
  `GPF_ASSERT(LinksHeldThroughLookup, look_active_q && look_pair_q != '0 |-> $stable(em_link_i)
                                      && $stable(mu_link_i))
  `GPF_ASSERT(MuonTrackClaimedOnce, look_active_q |-> mu_twice == '0)
  `GPF_ASSERT(EmTrackClaimedOnce, look_active_q |-> em_twice == '0)
  `GPF_ASSERT(EmHitOncePerPair, sum_active_q |-> (sum_em_hit_q[0] & sum_em_hit_q[1]) == '0)

endmodule
