// Formal harness of the track claim with a table of every object and track pair.
module gpf_track_claim_formal #(
    parameter int unsigned NumObjects = 4,
    parameter int unsigned NumTrackSlots = 8,
    parameter int unsigned PositionW = 4,
    parameter int unsigned LimitW = 6,
    parameter int unsigned EventCycles = 12,
    parameter int unsigned DoneDelay = 15,
    parameter bit TagWindow = 1'b1
) (
    input logic                                                clk_i,
    input logic                                                start_i,
    input gpf_pkg::slot_t                                      idle_slot_i,  // marks off the stream
    input logic                                                trk_valid_i,
    input logic           [   PositionW-1:0]                   trk_eta_i,
    input logic           [   PositionW-1:0]                   trk_phi_i,
    input logic           [gpf_pkg::PtW-1:0]                   tag_low_i,
    input logic           [gpf_pkg::PtW-1:0]                   tag_high_i,
    input logic           [  NumObjects-1:0]                   obj_valid_i,
    input logic           [  NumObjects-1:0][   PositionW-1:0] obj_eta_i,
    input logic           [  NumObjects-1:0][   PositionW-1:0] obj_phi_i,
    input logic           [  NumObjects-1:0][gpf_pkg::PtW-1:0] obj_value_i,
    input logic           [  NumObjects-1:0]                   obj_tag_i,
    input logic           [      LimitW-1:0]                   dr2_max_i
);

  import gpf_pkg::SlotW;

  localparam int unsigned TrackW = $clog2(NumTrackSlots);
  localparam int unsigned DistW = 2 * PositionW + 1;  // full dR squared of two local positions
  localparam int unsigned SinceW = $clog2(EventCycles + 1);
  localparam int unsigned LimitUseLast = NumTrackSlots + 2;  // square stage of the last slot

  // RESET
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  assign rst_ni = !init_q;

  // TRACK STREAM
  // Slot 0 may follow the previous slot 0 by EventCycles or any later cycle.
  logic                        open_q;
  logic           [TrackW-1:0] pos_q;
  logic           [SinceW-1:0] since_q;
  logic                        in_first;
  logic                        in_stream;
  logic           [TrackW-1:0] pos;
  logic                        in_last;
  gpf_pkg::slot_t              trk_slot;

  assign in_first  = rst_ni && start_i && !open_q && since_q == SinceW'(EventCycles);
  assign in_stream = in_first || open_q;
  assign pos       = in_first ? '0 : pos_q;
  assign in_last   = in_stream && pos == TrackW'(NumTrackSlots - 1);

  always_comb begin
    if (in_stream) begin
      trk_slot.active = 1'b1;
      trk_slot.first  = in_first;
      trk_slot.last   = in_last;
      trk_slot.slot   = SlotW'(pos);
    end else begin
      trk_slot        = idle_slot_i;
      trk_slot.active = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      pos_q   <= '0;
      since_q <= SinceW'(EventCycles);
    end else begin
      open_q <= in_stream && !in_last;
      pos_q  <= pos + 1'b1;
      if (in_first) since_q <= SinceW'(1);
      else if (since_q < SinceW'(EventCycles)) since_q <= since_q + 1'b1;
    end
  end

  // LIMIT
  // The limit changes only between events, as the immediate commit does.
  logic [LimitW-1:0] limit_q;
  logic [LimitW-1:0] limit;
  logic              limit_held;

  assign limit      = in_first ? dr2_max_i : limit_q;
  assign limit_held = since_q >= SinceW'(1) && since_q <= SinceW'(LimitUseLast);

  always_ff @(posedge clk_i) begin
    if (in_first) limit_q <= dr2_max_i;
  end

  always_comb begin
    if (rst_ni && limit_held) assume (dr2_max_i == limit_q);
  end

  // PAIR TABLE
  // Distance and limit test of every pair of the event, from the full
  // differences of the local positions.
  logic [NumObjects-1:0]                               obj_valid_q;
  logic [NumObjects-1:0][    PositionW-1:0]            obj_eta_q;
  logic [NumObjects-1:0][    PositionW-1:0]            obj_phi_q;
  logic [NumObjects-1:0]                               obj_valid;
  logic [NumObjects-1:0][    PositionW-1:0]            obj_eta;
  logic [NumObjects-1:0][    PositionW-1:0]            obj_phi;
  logic [NumObjects-1:0]                               pair_met;
  logic [NumObjects-1:0][        DistW-1:0]            pair_dist;
  logic [NumObjects-1:0][NumTrackSlots-1:0]            met_q;
  logic [NumObjects-1:0][NumTrackSlots-1:0][DistW-1:0] dist_q;

  assign obj_valid = in_first ? obj_valid_i : obj_valid_q;
  assign obj_eta   = in_first ? obj_eta_i : obj_eta_q;
  assign obj_phi   = in_first ? obj_phi_i : obj_phi_q;

  always_comb begin
    for (int i = 0; i < NumObjects; i++) begin
      logic signed [PositionW:0] eta_diff;
      logic signed [PositionW:0] phi_diff;
      eta_diff = $signed({obj_eta[i][PositionW-1], obj_eta[i]}) -
          $signed({trk_eta_i[PositionW-1], trk_eta_i});
      phi_diff = $signed({obj_phi[i][PositionW-1], obj_phi[i]}) -
          $signed({trk_phi_i[PositionW-1], trk_phi_i});
      pair_dist[i] = DistW'(eta_diff * eta_diff) + DistW'(phi_diff * phi_diff);
      pair_met[i] = obj_valid[i] && trk_valid_i && pair_dist[i] < DistW'(limit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      obj_valid_q <= '0;
      obj_eta_q   <= '0;
      obj_phi_q   <= '0;
    end else if (in_first) begin
      obj_valid_q <= obj_valid_i;
      obj_eta_q   <= obj_eta_i;
      obj_phi_q   <= obj_phi_i;
    end
    if (in_stream) begin
      for (int i = 0; i < NumObjects; i++) begin
        met_q[i][pos]  <= pair_met[i];
        dist_q[i][pos] <= pair_dist[i];
      end
    end
  end

  // BEST TRACKS
  // Smallest distance that meets the limit, the lower track slot on ties.
  logic [NumObjects-1:0]             found;
  logic [NumObjects-1:0][TrackW-1:0] best;
  logic [NumObjects-1:0][ DistW-1:0] best_dist;

  always_comb begin
    for (int i = 0; i < NumObjects; i++) begin
      found[i]     = 1'b0;
      best[i]      = '0;
      best_dist[i] = '0;
      for (int s = 0; s < NumTrackSlots; s++) begin
        if (met_q[i][s] && (!found[i] || dist_q[i][s] < best_dist[i])) begin
          found[i]     = 1'b1;
          best[i]      = TrackW'(s);
          best_dist[i] = dist_q[i][s];
        end
      end
    end
  end

  // The next event writes the table before done_o, so the best tracks are
  // kept from the cycle after the last slot.
  logic                              table_done_q;
  logic [NumObjects-1:0]             found_q;
  logic [NumObjects-1:0][TrackW-1:0] best_q;
  logic [NumObjects-1:0][ DistW-1:0] best_dist_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) table_done_q <= 1'b0;
    else table_done_q <= in_last;
    if (table_done_q) begin
      found_q     <= found;
      best_q      <= best;
      best_dist_q <= best_dist;
    end
  end

  // Object i loses its best track to a nearer object, or to an equal one in a lower slot
  logic [NumObjects-1:0] beaten;

  always_comb begin
    beaten = '0;
    for (int i = 0; i < NumObjects; i++) begin
      for (int j = 0; j < NumObjects; j++) begin
        if (j != i && found_q[i] && found_q[j] && best_q[j] == best_q[i]
            && (best_dist_q[j] < best_dist_q[i] || (best_dist_q[j] == best_dist_q[i] && j < i))) begin
          beaten[i] = 1'b1;
        end
      end
    end
  end

  // DESIGN
  logic                              done;
  logic [NumObjects-1:0]             linked;
  logic [NumObjects-1:0][TrackW-1:0] track;
  logic [NumObjects-1:0]             tag;

  gpf_track_claim #(
      .NumObjects   (NumObjects),
      .NumTrackSlots(NumTrackSlots),
      .TrackW       (TrackW),
      .PositionW    (PositionW),
      .LimitW       (LimitW),
      .EventCycles  (EventCycles),
      .DoneDelay    (DoneDelay),
      .TagWindow    (TagWindow)
  ) u_claim (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trk_slot_i (trk_slot),
      .trk_valid_i(trk_valid_i),
      .trk_eta_i  (trk_eta_i),
      .trk_phi_i  (trk_phi_i),
      .tag_low_i  (tag_low_i),
      .tag_high_i (tag_high_i),
      .obj_valid_i(obj_valid_i),
      .obj_eta_i  (obj_eta_i),
      .obj_phi_i  (obj_phi_i),
      .obj_value_i(obj_value_i),
      .obj_tag_i  (obj_tag_i),
      .dr2_max_i  (dr2_max_i),
      .done_o     (done),
      .linked_o   (linked),
      .track_o    (track),
      .tag_o      (tag)
  );

  // LINKS TO THE CLAIM STATE
  // The objects, every pair at the square stage and the best tracks at the
  // result load equal the table, which lets the induction close.
  logic [gpf_pkg::SlotW-1:0] square_slot;

  assign square_slot = gpf_pkg::SlotW'(u_claim.square_step_q.slot);

  always_comb begin
    if (rst_ni) begin
      assert (u_claim.obj_valid_q == obj_valid_q);
      assert (u_claim.obj_eta_q == obj_eta_q);
      assert (u_claim.obj_phi_q == obj_phi_q);

      if (u_claim.square_step_q.active) begin
        for (int i = 0; i < NumObjects; i++) begin
          assert (u_claim.meet[i] == met_q[i][square_slot]);
          if (met_q[i][square_slot]) begin
            assert (DistW'(u_claim.square_dr2_q[i]) == dist_q[i][square_slot]);
          end
        end
      end

      if (u_claim.result_load_q) begin
        assert (u_claim.best_linked_q == found_q);
        assert (u_claim.keep == (found_q & ~beaten));
        for (int i = 0; i < NumObjects; i++) begin
          if (found_q[i]) begin
            assert (u_claim.best_slot_q[i] == best_q[i]);
            assert (DistW'(u_claim.best_dr2_q[i]) == best_dist_q[i]);
          end
        end
      end
    end
  end

  // PROPERTIES
  logic [ DoneDelay-1:0]             due_q;  // slot 0 seen n + 1 cycles ago
  logic                              checked_q;
  logic [NumObjects-1:0]             linked_q;
  logic [NumObjects-1:0][TrackW-1:0] track_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      due_q     <= '0;
      checked_q <= 1'b0;
    end else begin
      due_q     <= {due_q[DoneDelay-2:0], in_first};
      checked_q <= 1'b1;
    end
    linked_q <= linked;
    track_q  <= track;
  end

  always_comb begin
    if (rst_ni) begin
      // result timing, held between results
      assert (done == due_q[DoneDelay-1]);
      if (checked_q && !done) assert (linked == linked_q && track == track_q);

      for (int i = 0; i < NumObjects; i++) begin
        // an unlinked object shows track 0
        if (!linked[i]) assert (track[i] == '0);

        // no track kept by two objects
        for (int j = i + 1; j < NumObjects; j++) begin
          if (linked[i] && linked[j]) assert (track[i] != track[j]);
        end
      end

      if (done) begin
        for (int i = 0; i < NumObjects; i++) begin
          // an object keeps its best track unless beaten, and never takes another
          if (found_q[i] && !beaten[i]) assert (linked[i] && track[i] == best_q[i]);
          if (beaten[i] || !found_q[i]) assert (!linked[i]);

          // contested track lost by the farther object, the higher slot on ties
          for (int j = i + 1; j < NumObjects; j++) begin
            if (found_q[i] && found_q[j] && best_q[i] == best_q[j]) begin
              if (best_dist_q[i] <= best_dist_q[j]) begin
                assert (!linked[j]);
              end else begin
                assert (!linked[i]);
              end
            end
          end
        end
      end
    end
  end

endmodule
