// Formal harness of one link receiver with free beats and resets and a contract cadence.
module gpf_link_rx_formal #(
    parameter int unsigned Capacity  = gpf_pkg::NumTracks,
    parameter bit          HasVertex = 1'b0
) (
    input logic                                   clk_i,
    input logic                                   reset_i,
    input logic              [gpf_pkg::WordW-1:0] tdata_i,
    input logic                                   tvalid_i,
    input logic                                   tlast_i,
    input logic                                   tuser_i,
    input logic                                   start_i,
    input gpf_pkg::evt_ctx_t                      ctx_i
);

  import gpf_pkg::*;

  localparam int unsigned AgeW = 7;
  localparam logic [AgeW-1:0] AgeIdle = AgeW'(CloseCycle + 1);  // no strobe left
  localparam int unsigned CountW = 8;
  localparam int unsigned AnnounceW = CountW + 1;

  // RESET
  // Reset is asserted in the first two cycles and may be asserted again in any
  // later cycle, each time for at least two cycles, as the interface asks of
  // rst_ni. Stage B and the open event clear at a clock edge, so after a single
  // reset cycle the object register would still show a beat from before it.
  logic [1:0] init_q = 2'b11;
  logic       reset_q = 1'b0;
  logic       rst_ni;
  logic       out_of_reset_q;

  always_ff @(posedge clk_i) begin
    init_q         <= {1'b0, init_q[1]};
    reset_q        <= reset_i;
    out_of_reset_q <= rst_ni;
  end

  assign rst_ni = !init_q[0] && !reset_i && !reset_q;

  // STREAM SOURCE
  // A beat offered and not taken is held unchanged until it is taken.
  logic             tready;
  logic             stall_q;
  logic [WordW-1:0] stall_data_q;
  logic             stall_last_q;
  logic             stall_user_q;

  always_ff @(posedge clk_i) begin
    stall_q      <= rst_ni && tvalid_i && !tready;
    stall_data_q <= tdata_i;
    stall_last_q <= tlast_i;
    stall_user_q <= tuser_i;
  end

  always_comb begin
    if (rst_ni && stall_q) begin
      assume (tvalid_i && tdata_i == stall_data_q && tlast_i == stall_last_q &&
              tuser_i == stall_user_q);
    end
  end

  // CADENCE
  // The start is decided one cycle ahead, as in the timer, and needs 48 cycles since the
  // previous start. Ages count event cycles per parity and stop after the close.
  logic     [     1:0][AgeW-1:0] age_q;
  logic                          next_parity_q;
  logic                          start_q;
  evt_ctx_t                      ctx_q;
  logic                          decide;
  logic     [AgeW-1:0]           latest_age;

  assign latest_age = age_q[ctx_q.parity];
  assign decide     = rst_ni && start_i && (latest_age >= AgeW'(CadenceCycles - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q         <= {2{AgeIdle}};
      next_parity_q <= 1'b0;
      start_q       <= 1'b0;
      ctx_q         <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (decide && next_parity_q == 1'(parity)) age_q[parity] <= '0;
        else if (age_q[parity] != AgeIdle) age_q[parity] <= age_q[parity] + 1'b1;
      end
      start_q <= decide;
      if (decide) begin
        ctx_q         <= ctx_i;
        ctx_q.parity  <= next_parity_q;
        next_parity_q <= !next_parity_q;
      end
    end
  end

  // The timer strobes have an asynchronous reset.
  logic     evt_start;
  evt_ctx_t evt_ctx;
  logic     window;
  logic     late;
  logic     window_end;
  logic     close;
  logic     close_parity;

  assign evt_start = rst_ni && start_q;
  assign evt_ctx = rst_ni ? ctx_q : '0;
  assign window = rst_ni && latest_age < AgeW'(HeaderWindow);
  assign late = rst_ni && latest_age >= AgeW'(HeaderWindow) && latest_age < AgeW'(CadenceCycles);
  assign window_end = rst_ni && latest_age == AgeW'(WindowEndCycle);
  assign close = rst_ni && (age_q[0] == AgeW'(CloseCycle) || age_q[1] == AgeW'(CloseCycle));
  assign close_parity = rst_ni && age_q[1] == AgeW'(CloseCycle);

  // DESIGN
  logic                    hdr_valid;
  logic        [  BxW-1:0] hdr_bx;
  logic                    obj_valid;
  logic                    obj_vertex;
  logic                    obj_parity;
  logic        [WordW-1:0] obj_data;
  logic                    hdr_accept;
  link_flags_t [      1:0] flags;
  rx_cnt_t                 cnt;
  spy_beat_t               beat;

  gpf_link_rx #(
      .Capacity (Capacity),
      .HasVertex(HasVertex)
  ) u_link_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tdata_i       (tdata_i),
      .tvalid_i      (tvalid_i),
      .tready_o      (tready),
      .tlast_i       (tlast_i),
      .tuser_i       (tuser_i),
      .hdr_valid_o   (hdr_valid),
      .hdr_bx_o      (hdr_bx),
      .evt_start_i   (evt_start),
      .evt_ctx_i     (evt_ctx),
      .window_i      (window),
      .late_i        (late),
      .window_end_i  (window_end),
      .close_i       (close),
      .close_parity_i(close_parity),
      .obj_valid_o   (obj_valid),
      .obj_vertex_o  (obj_vertex),
      .obj_parity_o  (obj_parity),
      .obj_data_o    (obj_data),
      .hdr_accept_o  (hdr_accept),
      .flags_o       (flags),
      .cnt_o         (cnt),
      .beat_o        (beat)
  );

  // BEAT DELAY
  // A beat taken at the port is handled two cycles later, in the event cycle of its phase.
  logic             a_valid_q;
  logic             a_last_q;
  logic             a_user_q;
  logic [WordW-1:0] a_data_q;
  logic             b_valid_q;
  logic             b_last_q;
  logic             b_user_q;
  logic [WordW-1:0] b_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      a_valid_q <= tvalid_i && tready;
      b_valid_q <= a_valid_q;
    end
    a_last_q <= tlast_i;
    a_user_q <= tuser_i;
    a_data_q <= tdata_i;
    b_last_q <= a_last_q;
    b_user_q <= a_user_q;
    b_data_q <= a_data_q;
  end

  // The input stages hold the port bits of untaken cycles too, once two edges
  // have passed out of reset.
  logic settled_q;

  always_ff @(posedge clk_i) begin
    settled_q <= rst_ni && out_of_reset_q;
  end

  // RECEIVER MODEL
  logic                        have_q;  // header taken for the latest event
  logic                        open_q;
  logic                        owner_q;  // parity of the open event
  logic        [   CountW-1:0] count_q;
  logic        [   CountW-1:0] beats_q;  // object beats of the open event so far
  link_flags_t [          1:0] flags_q;

  logic                        header;
  logic                        object;
  logic        [      BxW-1:0] header_bx;
  logic        [   CountW-1:0] header_count;
  logic                        in_window;
  logic                        in_late;
  logic                        have;
  logic                        closing;
  logic                        cut;
  logic                        open_now;
  logic                        accept;
  logic                        refuse;
  logic                        within_count;
  logic                        keep;
  logic                        extra;
  logic                        ends;
  logic                        short;
  logic                        discard;
  logic        [AnnounceW-1:0] announced;
  logic        [AnnounceW-1:0] header_announced;
  link_flags_t [          1:0] flags_base;
  link_flags_t [          1:0] flags_set;
  link_flags_t [          1:0] flags_rise;

  assign header           = b_valid_q && b_user_q;
  assign object           = b_valid_q && !b_user_q;
  assign header_bx        = b_data_q[11:0];
  assign header_count     = b_data_q[23:16];
  assign header_announced = AnnounceW'(header_count) + AnnounceW'(HasVertex);
  assign announced        = AnnounceW'(count_q) + AnnounceW'(HasVertex);

  assign in_window        = latest_age < AgeW'(HeaderWindow);
  assign in_late          = latest_age >= AgeW'(HeaderWindow) && latest_age < AgeW'(CadenceCycles);
  assign have             = have_q && !evt_start;
  assign closing          = open_q && age_q[owner_q] == AgeW'(CloseCycle);
  assign cut              = open_q && !closing && header;
  assign open_now         = open_q && !closing && !header;
  assign accept           = header && in_window && !have;
  assign refuse           = header && !accept;

  // Muon beat 0 is the vertex, beat n >= 1 is muon n - 1.
  always_comb begin
    if (HasVertex) begin
      within_count = beats_q == '0 || (beats_q <= count_q && beats_q <= CountW'(Capacity));
    end else begin
      within_count = beats_q < count_q && beats_q < CountW'(Capacity);
    end
  end

  assign keep    = object && open_now && within_count;
  assign extra   = object && open_now && !within_count;
  assign ends    = object && open_now && b_last_q;
  assign short   = AnnounceW'(beats_q) + 1'b1 < announced;
  assign discard = refuse || (object && !open_now);

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      logic latest;
      logic owner;
      latest = evt_ctx.parity == 1'(parity);
      owner = owner_q == 1'(parity);

      flags_base[parity] = (evt_start && latest) ? '0 : flags_q[parity];

      flags_set[parity].bx_mismatch = latest && accept && header_bx != evt_ctx.bx;
      flags_set[parity].truncated = (owner && (closing || cut || (ends && short))) ||
                                    (latest && accept && b_last_q && header_announced != '0);
      flags_set[parity].overlong = owner && extra;
      flags_set[parity].missing = latest && window_end && !have_q;
      flags_set[parity].framing = latest && refuse && (in_window || in_late);

      flags_rise[parity] = flags_set[parity] & ~flags_base[parity];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      have_q  <= 1'b0;
      open_q  <= 1'b0;
      owner_q <= 1'b0;
      count_q <= '0;
      beats_q <= '0;
      flags_q <= '0;
    end else begin
      have_q <= have || accept;
      if (accept) begin
        open_q  <= !b_last_q;
        owner_q <= evt_ctx.parity;
        count_q <= header_count;
        beats_q <= '0;
      end else if (closing || cut || ends) begin
        open_q <= 1'b0;
      end else if (object && open_now) begin
        beats_q <= beats_q + 1'b1;
      end
      flags_q <= flags_base | flags_set;
    end
  end

  // Expected outputs, one cycle after the beat
  logic                    keep_q;
  logic                    vertex_q;
  logic                    keep_parity_q;
  logic        [WordW-1:0] keep_data_q;
  logic                    accept_q;
  logic                    accept_parity_q;
  logic                    discard_q;
  logic                    extra_q;
  link_flags_t             rise_q;
  logic        [      1:0] truncations;
  logic        [      1:0] truncations_total;
  logic                    truncations_owed_q;  // second truncation of one cycle, counted next
  logic                    truncation_count_q;

  assign truncations       = 2'(flags_rise[0].truncated) + 2'(flags_rise[1].truncated);
  assign truncations_total = truncations + 2'(truncations_owed_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      keep_q             <= 1'b0;
      vertex_q           <= 1'b0;
      accept_q           <= 1'b0;
      discard_q          <= 1'b0;
      extra_q            <= 1'b0;
      rise_q             <= '0;
      truncations_owed_q <= 1'b0;
      truncation_count_q <= 1'b0;
    end else begin
      keep_q             <= keep;
      vertex_q           <= keep && HasVertex && beats_q == '0;
      accept_q           <= accept;
      discard_q          <= discard;
      extra_q            <= extra;
      rise_q             <= flags_rise[0] | flags_rise[1];
      truncations_owed_q <= truncations_total > 2'd1;
      truncation_count_q <= truncations_total != '0;
    end
    keep_parity_q   <= owner_q;
    keep_data_q     <= b_data_q;
    accept_parity_q <= evt_ctx.parity;
  end

  // Events seen downstream, from the outputs alone
  logic [1:0] delivered_q;
  logic       vertex_due_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delivered_q  <= '0;
      vertex_due_q <= 1'b0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (hdr_accept && accept_parity_q == 1'(parity)) delivered_q[parity] <= 1'b1;
        else if (evt_start && evt_ctx.parity == 1'(parity)) delivered_q[parity] <= 1'b0;
      end
      if (hdr_accept) vertex_due_q <= 1'b1;
      else if (obj_valid) vertex_due_q <= 1'b0;
    end
  end

  // PROPERTIES
  always_comb begin
    // tready low in reset and in the first cycle after it, then high
    assert (tready == (rst_ni && out_of_reset_q));

    if (rst_ni) begin
      // header view for the timer
      assert (hdr_valid == (a_valid_q && a_user_q));
      if (hdr_valid) assert (hdr_bx == a_data_q[BxW-1:0]);

      // objects and headers delivered
      assert (obj_valid == keep_q);
      assert (obj_vertex == vertex_q);
      if (obj_valid) assert (obj_parity == keep_parity_q && obj_data == keep_data_q);
      assert (hdr_accept == accept_q);

      // capture beat, the port two cycles before
      assert (beat.flags.taken == b_valid_q);
      if (settled_q) begin
        assert (beat.flags.user == b_user_q && beat.flags.last == b_last_q);
        assert (beat.data == b_data_q);
      end

      // every delivered event starts at a header, on the muon link with the vertex
      if (obj_valid) assert (delivered_q[obj_parity]);
      if (obj_valid && HasVertex) assert (obj_vertex == vertex_due_q);

      // flags and counter increments
      assert (flags == flags_q);
      assert (cnt.bx_mismatch == rise_q.bx_mismatch);
      assert (cnt.overlong == rise_q.overlong);
      assert (cnt.missing == rise_q.missing);
      assert (cnt.framing == rise_q.framing);
      assert (cnt.truncated == truncation_count_q);
      assert (cnt.discarded == discard_q);
      assert (cnt.overflow == extra_q);
      assert (truncations_total < 2'd3);

      // model invariants
      assert (age_q[0] <= AgeIdle && age_q[1] <= AgeIdle);
      assert (start_q == (latest_age == '0));
      if (next_parity_q == ctx_q.parity) assert (age_q == {2{AgeIdle}});
      assert (age_q[!ctx_q.parity] == AgeIdle ||
              age_q[!ctx_q.parity] >= latest_age + AgeW'(CadenceCycles));
      if (open_q) assert (age_q[owner_q] <= AgeW'(CloseCycle) && beats_q < age_q[owner_q]);
      if (open_q && owner_q == ctx_q.parity) assert (have_q);
      if (truncations_owed_q) assert (have_q && latest_age >= 1 && latest_age <= HeaderWindow);
      if (open_q && hdr_accept) assert (accept_parity_q == owner_q);
      if (open_q && !hdr_accept) begin
        assert (delivered_q[owner_q]);
        if (HasVertex) assert (vertex_due_q == (beats_q == '0 || (beats_q == 1 && obj_valid)));
      end

      // links to the design state
      assert (u_link_rx.ready_q == out_of_reset_q);
      assert (u_link_rx.stage_a_valid_q == a_valid_q);
      assert (u_link_rx.stage_b_valid_q == b_valid_q);
      if (a_valid_q) begin
        assert (u_link_rx.stage_a_user_q == a_user_q && u_link_rx.stage_a_last_q == a_last_q);
        assert (u_link_rx.stage_a_data_q == a_data_q);
      end
      if (b_valid_q) begin
        assert (u_link_rx.stage_b_user_q == b_user_q && u_link_rx.stage_b_last_q == b_last_q);
        assert (u_link_rx.stage_b_data_q == b_data_q);
      end
      assert (u_link_rx.have_header_q == have_q);
      assert (u_link_rx.open_q == open_q);
      if (open_q) begin
        assert (u_link_rx.open_parity_q == owner_q);
        assert (u_link_rx.count_q == count_q && u_link_rx.beat_q == beats_q);
      end
      assert (u_link_rx.truncated_held_q == truncations_owed_q);
      assert (u_link_rx.truncation_owed_q == truncations_owed_q);
      assert (u_link_rx.counted_q.truncated == truncation_count_q);
      assert (u_link_rx.accept_parity_q == accept_parity_q);
      assert (u_link_rx.delivered_q == delivered_q && u_link_rx.vertex_due_q == vertex_due_q);
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni) begin
      cover (keep && beats_q == CountW'(Capacity - 1 + HasVertex));
      cover (extra && beats_q < count_q);
      cover (flags_rise[0].bx_mismatch || flags_rise[1].bx_mismatch);
      cover (closing);
      cover (cut);
      cover (ends && short);
      cover (accept && b_last_q && header_announced != '0);
      cover (truncations == 2'd2);
      cover (flags_rise[0].missing || flags_rise[1].missing);
      cover (refuse && in_window);
      cover (refuse && in_late);
      cover (refuse && !in_window && !in_late && have_q);
      cover (flags_rise[0].overlong || flags_rise[1].overlong);
    end
  end

endmodule
