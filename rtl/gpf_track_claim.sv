// Finds the nearest track of every object and settles tracks that several objects claim.
`include "gpf_assert.svh"

module gpf_track_claim
  import gpf_pkg::*;
#(
    parameter int unsigned NumObjects = NumMu,
    parameter int unsigned NumTrackSlots = NumTracks,
    parameter int unsigned TrackW = $clog2(NumTrackSlots),
    parameter int unsigned PositionW = LocalW,
    parameter int unsigned LimitW = Dr2W,  // even
    parameter int unsigned EventCycles = CadenceCycles,  // least slot 0 to slot 0 spacing
    parameter int unsigned DoneDelay = LinkFinalCycle - TrackStreamCycle,  // cycles from slot 0 to done_o
    parameter bit TagWindow = 1'b0  // tag pairs by the value window
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  slot_t                                 trk_slot_i,
    input  logic                                  trk_valid_i,
    input  logic  [ PositionW-1:0]                trk_eta_i,
    input  logic  [ PositionW-1:0]                trk_phi_i,
    input  logic  [       PtW-1:0]                tag_low_i,    // object values that tag the pair
    input  logic  [       PtW-1:0]                tag_high_i,
    input  logic  [NumObjects-1:0]                obj_valid_i,
    input  logic  [NumObjects-1:0][PositionW-1:0] obj_eta_i,
    input  logic  [NumObjects-1:0][PositionW-1:0] obj_phi_i,
    input  logic  [NumObjects-1:0][      PtW-1:0] obj_value_i,
    input  logic  [NumObjects-1:0]                obj_tag_i,    // object can be tagged
    input  logic  [    LimitW-1:0]                dr2_max_i,
    output logic                                  done_o,
    output logic  [NumObjects-1:0]                linked_o,
    output logic  [NumObjects-1:0][   TrackW-1:0] track_o,
    output logic  [NumObjects-1:0]                tag_o
);

  localparam int unsigned DiffW = PositionW + 1;
  localparam int unsigned OffsetW = LimitW / 2;
  localparam int unsigned SquareW = 2 * OffsetW;
  localparam int unsigned SumW = LimitW + 1;

  // Broadcast, difference and square stages, the best-track update and the
  // claim compare lie between the last slot and the result load.
  localparam int unsigned ResultCycle = NumTrackSlots - 1 + 5;
  localparam int unsigned HoldCycles = DoneDelay - ResultCycle - 2;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  typedef struct packed {
    logic              active;
    logic              first;
    logic              last;
    logic [TrackW-1:0] slot;
  } step_t;

  // OBJECTS
  logic trk_first;
  logic [NumObjects-1:0] obj_valid_q;
  logic [NumObjects-1:0][PositionW-1:0] obj_eta_q;
  logic [NumObjects-1:0][PositionW-1:0] obj_phi_q;
  logic [NumObjects-1:0][PtW-1:0] obj_value_q;
  logic [NumObjects-1:0] obj_tag_q;

  assign trk_first = trk_slot_i.active & trk_slot_i.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obj_valid_q <= '0;
      obj_eta_q   <= '0;
      obj_phi_q   <= '0;
      obj_value_q <= '0;
      obj_tag_q   <= '0;
    end else if (trk_first) begin
      obj_valid_q <= obj_valid_i;
      obj_eta_q   <= obj_eta_i;
      obj_phi_q   <= obj_phi_i;
      obj_value_q <= obj_value_i;
      obj_tag_q   <= obj_tag_i;
    end
  end

  // TRACK BROADCAST
  step_t broadcast_step_q;
  logic broadcast_valid_q;
  logic [PositionW-1:0] broadcast_eta_q;
  logic [PositionW-1:0] broadcast_phi_q;
  logic [PtW-1:0] broadcast_low_q;
  logic [PtW-1:0] broadcast_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_step_q  <= '0;
      broadcast_valid_q <= 1'b0;
      broadcast_eta_q   <= '0;
      broadcast_phi_q   <= '0;
      broadcast_low_q   <= '0;
      broadcast_high_q  <= '0;
    end else begin
      broadcast_step_q.active <= trk_slot_i.active;
      broadcast_step_q.first  <= trk_slot_i.first;
      broadcast_step_q.last   <= trk_slot_i.last;
      broadcast_step_q.slot   <= trk_slot_i.slot[TrackW-1:0];
      broadcast_valid_q       <= trk_slot_i.active & trk_valid_i;
      broadcast_eta_q         <= trk_eta_i;
      broadcast_phi_q         <= trk_phi_i;
      broadcast_low_q         <= tag_low_i;
      broadcast_high_q        <= tag_high_i;
    end
  end

  // DIFFERENCES
  // A difference of 2^OffsetW or more squares past every LimitW-bit limit, so
  // only the low OffsetW bits are squared and a flag drops the pair.
  logic [NumObjects-1:0][DiffW-1:0] eta_diff;
  logic [NumObjects-1:0][DiffW-1:0] phi_diff;
  logic [NumObjects-1:0][DiffW-1:0] eta_abs;
  logic [NumObjects-1:0][DiffW-1:0] phi_abs;

  always_comb begin
    for (int i = 0; i < NumObjects; i++) begin
      eta_diff[i] = DiffW'($signed(obj_eta_q[i])) - DiffW'($signed(broadcast_eta_q));
      phi_diff[i] = DiffW'($signed(obj_phi_q[i])) - DiffW'($signed(broadcast_phi_q));
      eta_abs[i]  = eta_diff[i][DiffW-1] ? DiffW'(-$signed(eta_diff[i])) : eta_diff[i];
      phi_abs[i]  = phi_diff[i][DiffW-1] ? DiffW'(-$signed(phi_diff[i])) : phi_diff[i];
    end
  end

  step_t diff_step_q;
  logic [NumObjects-1:0] diff_near_q;
  logic [NumObjects-1:0] diff_inside_q;
  logic [NumObjects-1:0][OffsetW-1:0] eta_offset_q;
  logic [NumObjects-1:0][OffsetW-1:0] phi_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_step_q   <= '0;
      diff_near_q   <= '0;
      diff_inside_q <= '0;
      eta_offset_q  <= '0;
      phi_offset_q  <= '0;
    end else begin
      diff_step_q <= broadcast_step_q;
      for (int i = 0; i < NumObjects; i++) begin
        diff_near_q[i] <= broadcast_valid_q && obj_valid_q[i]
            && eta_abs[i][DiffW-1:OffsetW] == '0 && phi_abs[i][DiffW-1:OffsetW] == '0;
        diff_inside_q[i] <= TagWindow
            && obj_value_q[i] >= broadcast_low_q && obj_value_q[i] <= broadcast_high_q;
        eta_offset_q[i] <= eta_abs[i][OffsetW-1:0];
        phi_offset_q[i] <= phi_abs[i][OffsetW-1:0];
      end
    end
  end

  // SQUARES
  logic [NumObjects-1:0][SquareW-1:0] eta_square;
  logic [NumObjects-1:0][SquareW-1:0] phi_square;

  always_comb begin
    for (int i = 0; i < NumObjects; i++) begin
      eta_square[i] = SquareW'(eta_offset_q[i]) * SquareW'(eta_offset_q[i]);
      phi_square[i] = SquareW'(phi_offset_q[i]) * SquareW'(phi_offset_q[i]);
    end
  end

  step_t square_step_q;
  logic [NumObjects-1:0] square_near_q;
  logic [NumObjects-1:0] square_inside_q;
  logic [NumObjects-1:0][SumW-1:0] square_dr2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_step_q   <= '0;
      square_near_q   <= '0;
      square_inside_q <= '0;
      square_dr2_q    <= '0;
    end else begin
      square_step_q   <= diff_step_q;
      square_near_q   <= diff_near_q;
      square_inside_q <= diff_inside_q;
      for (int i = 0; i < NumObjects; i++) begin
        square_dr2_q[i] <= SumW'(eta_square[i]) + SumW'(phi_square[i]);
      end
    end
  end

  // BEST TRACK
  // A later slot replaces the best only when strictly nearer, which keeps the
  // lower slot on ties. Slot 0 reloads every PE, so no event sees another.
  logic [NumObjects-1:0] meet;
  logic [NumObjects-1:0] nearer;
  logic [NumObjects-1:0] best_linked_q;
  logic [NumObjects-1:0] best_inside_q;
  logic [NumObjects-1:0][LimitW-1:0] best_dr2_q;
  logic [NumObjects-1:0][TrackW-1:0] best_slot_q;

  always_comb begin
    for (int i = 0; i < NumObjects; i++) begin
      meet[i]   = square_near_q[i] && square_dr2_q[i] < SumW'(dr2_max_i);
      nearer[i] = !best_linked_q[i] || square_dr2_q[i] < SumW'(best_dr2_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_linked_q <= '0;
      best_inside_q <= '0;
      best_dr2_q    <= '0;
      best_slot_q   <= '0;
    end else if (square_step_q.active) begin
      for (int i = 0; i < NumObjects; i++) begin
        if (square_step_q.first || (meet[i] && nearer[i])) begin
          best_linked_q[i] <= meet[i];
          best_inside_q[i] <= square_inside_q[i];
          best_dr2_q[i]    <= square_dr2_q[i][LimitW-1:0];
          best_slot_q[i]   <= square_step_q.slot;
        end
      end
    end
  end

  // CLAIM COMPARE
  // beaten[i][j] is set when object j keeps the track that object i also holds.
  logic [NumObjects-1:0][NumObjects-1:0] beaten;
  logic [NumObjects-1:0][NumObjects-1:0] beaten_q;
  logic claim_q;

  always_comb begin
    beaten = '0;
    for (int i = 0; i < NumObjects; i++) begin
      for (int j = i + 1; j < NumObjects; j++) begin
        if (best_linked_q[i] && best_linked_q[j] && best_slot_q[i] == best_slot_q[j]) begin
          if (best_dr2_q[j] < best_dr2_q[i]) beaten[i][j] = 1'b1;
          else beaten[j][i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beaten_q <= '0;
      claim_q  <= 1'b0;
    end else begin
      beaten_q <= beaten;
      claim_q  <= square_step_q.active & square_step_q.last;
    end
  end

  // CLAIM RESULT
  logic result_load_q;
  logic [NumObjects-1:0] keep;
  logic [NumObjects-1:0] result_linked_q;
  logic [NumObjects-1:0] result_tag_q;
  logic [NumObjects-1:0][TrackW-1:0] result_track_q;

  always_comb begin
    for (int i = 0; i < NumObjects; i++) begin
      keep[i] = best_linked_q[i] && beaten_q[i] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_load_q   <= 1'b0;
      result_linked_q <= '0;
      result_tag_q    <= '0;
      result_track_q  <= '0;
    end else begin
      result_load_q <= claim_q;
      if (result_load_q) begin
        result_linked_q <= keep;
        result_tag_q    <= keep & best_inside_q & obj_tag_q;
        for (int i = 0; i < NumObjects; i++) begin
          result_track_q[i] <= keep[i] ? best_slot_q[i] : '0;
        end
      end
    end
  end

  // OUTPUT TIMER
  logic armed_q;
  logic [HoldW-1:0] hold_q;
  logic publish;

  assign publish = armed_q && hold_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      hold_q  <= '0;
    end else if (result_load_q) begin
      armed_q <= 1'b1;
      hold_q  <= HoldW'(HoldCycles);
    end else if (publish) begin
      armed_q <= 1'b0;
    end else if (armed_q) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o   <= 1'b0;
      linked_o <= '0;
      track_o  <= '0;
      tag_o    <= '0;
    end else begin
      done_o <= publish;
      if (publish) begin
        linked_o <= result_linked_q;
        track_o  <= result_track_q;
        tag_o    <= result_tag_q;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)
  logic [DoneDelay-1:0] first_line_q;  // slot 0 seen n + 1 cycles ago
  logic [NumTrackSlots-1:0] stored_q;  // slots of the event that hold a track
  logic [NumObjects-1:0] keep_stored;
  logic shared_track;
  logic [NumObjects-1:0] unlinked_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_line_q <= '0;
      stored_q     <= '0;
    end else begin
      first_line_q <= {first_line_q[DoneDelay-2:0], trk_first};
      if (broadcast_step_q.active) stored_q[broadcast_step_q.slot] <= broadcast_valid_q;
    end
  end

  always_comb begin
    shared_track = 1'b0;
    for (int i = 0; i < NumObjects; i++) begin
      keep_stored[i]   = !keep[i] || stored_q[best_slot_q[i]];
      unlinked_zero[i] = linked_o[i] || track_o[i] == '0;
      for (int j = i + 1; j < NumObjects; j++) begin
        if (linked_o[i] && linked_o[j] && track_o[i] == track_o[j]) shared_track = 1'b1;
      end
    end
  end

  // Best track against the step before
  logic step_active_q;
  logic step_first_q;
  logic [TrackW-1:0] step_slot_q;
  logic [NumObjects-1:0] step_met_q;
  logic [NumObjects-1:0][SumW-1:0] step_dr2_q;
  logic [NumObjects-1:0] prior_linked_q;
  logic [NumObjects-1:0][LimitW-1:0] prior_dr2_q;
  logic [NumObjects-1:0][TrackW-1:0] prior_slot_q;
  logic [NumObjects-1:0] took_step;
  logic [NumObjects-1:0] held_prior;
  logic [NumObjects-1:0] best_from_step;
  logic [NumObjects-1:0] best_covers_step;
  logic [NumObjects-1:0] best_no_worse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_active_q  <= 1'b0;
      step_first_q   <= 1'b0;
      step_slot_q    <= '0;
      step_met_q     <= '0;
      step_dr2_q     <= '0;
      prior_linked_q <= '0;
      prior_dr2_q    <= '0;
      prior_slot_q   <= '0;
    end else begin
      step_active_q  <= square_step_q.active;
      step_first_q   <= square_step_q.first;
      step_slot_q    <= square_step_q.slot;
      step_met_q     <= meet;
      step_dr2_q     <= square_dr2_q;
      prior_linked_q <= best_linked_q;
      prior_dr2_q    <= best_dr2_q;
      prior_slot_q   <= best_slot_q;
    end
  end

  always_comb begin
    for (int i = 0; i < NumObjects; i++) begin
      took_step[i] = best_linked_q[i] == step_met_q[i] && best_slot_q[i] == step_slot_q
          && (!step_met_q[i] || SumW'(best_dr2_q[i]) == step_dr2_q[i]);
      held_prior[i] = best_linked_q[i] == prior_linked_q[i] && best_slot_q[i] == prior_slot_q[i]
          && best_dr2_q[i] == prior_dr2_q[i];
      if (step_first_q) best_from_step[i] = took_step[i];
      else best_from_step[i] = held_prior[i] || (took_step[i] && step_met_q[i]);
      best_covers_step[i] = !step_met_q[i] || (best_linked_q[i]
          && (SumW'(best_dr2_q[i]) < step_dr2_q[i]
          || (SumW'(best_dr2_q[i]) == step_dr2_q[i] && best_slot_q[i] <= step_slot_q)));
      best_no_worse[i] = !prior_linked_q[i] || (best_linked_q[i]
          && (best_dr2_q[i] < prior_dr2_q[i]
          || (best_dr2_q[i] == prior_dr2_q[i] && best_slot_q[i] == prior_slot_q[i])));
    end
  end

  // Claim rule restated per object
  logic [NumObjects-1:0] claim_lost;  // a nearer object, or an equal lower one, holds the track

  always_comb begin
    claim_lost = '0;
    for (int i = 0; i < NumObjects; i++) begin
      for (int j = 0; j < NumObjects; j++) begin
        if (j != i && best_linked_q[j] && best_slot_q[j] == best_slot_q[i]
            && (best_dr2_q[j] < best_dr2_q[i] || (best_dr2_q[j] == best_dr2_q[i] && j < i))) begin
          claim_lost[i] = 1'b1;
        end
      end
    end
  end
`endif

  `GPF_ASSERT_INIT(DoneAfterResult, DoneDelay >= ResultCycle + 2)
  `GPF_ASSERT_INIT(DoneBeforeNextResult, DoneDelay <= ResultCycle + EventCycles)
  `GPF_ASSERT_INIT(LimitFitsSquares, SumW > SquareW)
  `GPF_ASSERT_INIT(LimitEven, SquareW == LimitW)
  `GPF_ASSERT_INIT(OffsetInDifference, DiffW > OffsetW)
  `GPF_ASSERT_INIT(TrackFitsSlot, TrackW <= SlotW && NumTrackSlots <= 2 ** TrackW)
  `GPF_ASSERT_INIT(HoldAtLeastOne, HoldCycles >= 1)
  `GPF_ASSERT_INIT(ReloadAfterResult, EventCycles >= ResultCycle && EventCycles <= DoneDelay + 1)

  // The stream macro and the known checks are out of reach of the formal reader
`ifndef FORMAL
  `GPF_ASSERT_STREAM(Trk, trk_slot_i, NumTrackSlots - 1, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(DoneKnown, done_o, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(LinksKnown, {linked_o, track_o, tag_o}, clk_i, check_rst_n)
`endif
  `GPF_ASSERT(EventsApart, !trk_first || first_line_q[EventCycles-2:0] == '0, clk_i, check_rst_n)
  `GPF_ASSERT(
      ResultBeforeReload,
      !result_load_q || !(broadcast_step_q.active || diff_step_q.active || square_step_q.active),
      clk_i, check_rst_n)
  `GPF_ASSERT(BestFromStep, !step_active_q || best_from_step == '1, clk_i, check_rst_n)
  `GPF_ASSERT(BestCoversStep, !step_active_q || best_covers_step == '1, clk_i, check_rst_n)
  `GPF_ASSERT(BestNoWorse, !step_active_q || step_first_q || best_no_worse == '1, clk_i,
              check_rst_n)
  `GPF_ASSERT(KeepUnlessBeaten, !result_load_q || keep == (best_linked_q & ~claim_lost), clk_i,
              check_rst_n)
  `GPF_ASSERT(KeptTrackStored, !result_load_q || keep_stored == '1, clk_i, check_rst_n)
  `GPF_ASSERT(OneObjectPerTrack, !shared_track, clk_i, check_rst_n)
  `GPF_ASSERT(UnlinkedTrackZero, unlinked_zero == '1, clk_i, check_rst_n)
  `GPF_ASSERT(TagOnlyLinked, (tag_o & ~linked_o) == '0, clk_i, check_rst_n)
  `GPF_ASSERT(DoneAfterFirst, done_o == first_line_q[DoneDelay-1], clk_i, check_rst_n)
  `GPF_ASSERT(TimerFree, !result_load_q || !armed_q, clk_i, check_rst_n)

endmodule
