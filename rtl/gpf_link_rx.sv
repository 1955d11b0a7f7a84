// Link receiver that frames one input link into events and keeps their objects.
`include "gpf_assert.svh"

module gpf_link_rx
  import gpf_pkg::*;
#(
    parameter int unsigned Capacity  = NumTracks,
    parameter bit          HasVertex = 1'b0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // link
    input  logic        [WordW-1:0] tdata_i,
    input  logic                    tvalid_i,
    output logic                    tready_o,
    input  logic                    tlast_i,
    input  logic                    tuser_i,
    // header view for the cadence
    output logic                    hdr_valid_o,
    output logic        [  BxW-1:0] hdr_bx_o,
    // cadence strobes
    input  logic                    evt_start_i,
    input  evt_ctx_t                evt_ctx_i,
    input  logic                    window_i,
    input  logic                    late_i,
    input  logic                    window_end_i,
    input  logic                    close_i,
    input  logic                    close_parity_i,
    // objects and results
    output logic                    obj_valid_o,
    output logic                    obj_vertex_o,
    output logic                    obj_parity_o,
    output logic        [WordW-1:0] obj_data_o,
    output logic                    hdr_accept_o,
    output link_flags_t [      1:0] flags_o,
    output rx_cnt_t                 cnt_o,
    // capture
    output spy_beat_t               beat_o
);

  localparam int unsigned HeaderCountW = 8;  // header count field
  localparam int unsigned AnnounceW = HeaderCountW + 1;  // count + 1 on the muon link

  // INPUT STAGES
  logic             ready_q;
  logic             stage_a_valid_q;
  logic             stage_a_user_q;
  logic             stage_a_last_q;
  logic [WordW-1:0] stage_a_data_q;
  logic             stage_b_valid_q;
  logic             stage_b_user_q;
  logic             stage_b_last_q;
  logic [WordW-1:0] stage_b_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q         <= 1'b0;
      stage_a_valid_q <= 1'b0;
      stage_a_user_q  <= 1'b0;
      stage_a_last_q  <= 1'b0;
    end else begin
      ready_q         <= 1'b1;
      stage_a_valid_q <= tvalid_i && ready_q;
      stage_a_user_q  <= tuser_i;
      stage_a_last_q  <= tlast_i;
    end
  end

  // Stage B, the open event and hdr_accept_o are cleared at a clock edge, not
  // at once, because they reach the exchange output group and the link buffer
  // flags within two flop stages, and those must not change between edges.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_b_valid_q <= 1'b0;
      stage_b_user_q  <= 1'b0;
      stage_b_last_q  <= 1'b0;
    end else begin
      stage_b_valid_q <= stage_a_valid_q;
      stage_b_user_q  <= stage_a_user_q;
      stage_b_last_q  <= stage_a_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_a_data_q <= tdata_i;
    stage_b_data_q <= stage_a_data_q;
  end

  assign tready_o    = ready_q;
  assign hdr_valid_o = stage_a_valid_q && stage_a_user_q;
  assign hdr_bx_o    = stage_a_data_q[BxW-1:0];

  // BEAT CLASSES
  // Only bx and count of the header and only bx and parity of the context are used here.
  logic         unused_fields;
  link_header_t header_word;
  logic         header;
  logic         object;

  assign header_word = link_header_t'(stage_b_data_q);
  assign header = stage_b_valid_q && stage_b_user_q;
  assign object = stage_b_valid_q && !stage_b_user_q;

  assign unused_fields = ^{header_word.reserved, header_word.spare, evt_ctx_i.set,
                           evt_ctx_i.commit};

  // OPEN EVENT
  logic                    open_q;
  logic                    open_parity_q;
  logic [HeaderCountW-1:0] count_q;
  logic [HeaderCountW-1:0] beat_q;
  logic                    have_header_q;  // header accepted for the latest event
  logic                    have_header;
  logic                    cut;
  logic                    open_live;

  // A close at cycle 60 and any header end the open event before the beat is handled.
  assign cut         = open_q && (header || (close_i && (close_parity_i == open_parity_q)));
  assign open_live   = open_q && !cut;
  assign have_header = have_header_q && !evt_start_i;

  // HEADERS
  logic                 accept;
  logic                 refuse;
  logic                 framing;
  logic [AnnounceW-1:0] announced_new;

  assign accept        = header && window_i && !have_header;
  assign refuse        = header && !accept;
  assign framing       = refuse && (window_i || late_i);
  assign announced_new = AnnounceW'(header_word.count) + AnnounceW'(HasVertex);

  // OBJECTS
  logic                 kept;
  logic                 extra;
  logic                 last_beat;
  logic                 incomplete;
  logic                 discard;
  logic [AnnounceW-1:0] announced;

  always_comb begin
    kept = 1'b0;
    if (object && open_live) begin
      if (HasVertex) begin
        kept = (beat_q == '0) || ((beat_q <= count_q) && (beat_q <= HeaderCountW'(Capacity)));
      end else begin
        kept = (beat_q < count_q) && (beat_q < HeaderCountW'(Capacity));
      end
    end
  end

  assign announced  = AnnounceW'(count_q) + AnnounceW'(HasVertex);
  assign extra      = object && open_live && !kept;
  assign last_beat  = object && open_live && stage_b_last_q;
  assign incomplete = (AnnounceW'(beat_q) + 1'b1) < announced;
  assign discard    = refuse || (object && !open_live);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_parity_q <= 1'b0;
      count_q       <= '0;
      beat_q        <= '0;
      have_header_q <= 1'b0;
    end else begin
      if (accept) begin
        open_q        <= !stage_b_last_q;
        open_parity_q <= evt_ctx_i.parity;
        count_q       <= header_word.count;
        beat_q        <= '0;
      end else if (cut || last_beat) begin
        open_q <= 1'b0;
      end else if (object && open_live) begin
        beat_q <= beat_q + 1'b1;
      end
      have_header_q <= have_header || accept;
    end
  end

  // FLAGS
  link_flags_t [1:0] flags_q;
  link_flags_t [1:0] flags_base;
  link_flags_t [1:0] flags_set;
  link_flags_t [1:0] flags_fresh;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      logic latest;
      logic owner;
      latest = evt_ctx_i.parity == 1'(parity);
      owner = open_parity_q == 1'(parity);

      flags_base[parity] = (evt_start_i && latest) ? '0 : flags_q[parity];

      flags_set[parity].bx_mismatch = latest && accept && (header_word.bx != evt_ctx_i.bx);
      flags_set[parity].truncated = (owner && (cut || (last_beat && incomplete))) ||
                                    (latest && accept && stage_b_last_q && (announced_new != '0));
      flags_set[parity].overlong = owner && extra;
      flags_set[parity].missing = latest && window_end_i && !have_header_q;
      flags_set[parity].framing = latest && framing;

      flags_fresh[parity] = flags_set[parity] & ~flags_base[parity];
    end
  end

  // COUNTERS
  // A header with tlast can truncate its own event while it cuts the previous one. The
  // second truncation is counted one cycle later, because the increment is one bit wide.
  logic    truncated_held_q;
  rx_cnt_t cnt_d;

  always_comb begin
    cnt_d             = '0;
    cnt_d.bx_mismatch = |{flags_fresh[1].bx_mismatch, flags_fresh[0].bx_mismatch};
    cnt_d.truncated   = |{flags_fresh[1].truncated, flags_fresh[0].truncated, truncated_held_q};
    cnt_d.overlong    = |{flags_fresh[1].overlong, flags_fresh[0].overlong};
    cnt_d.missing     = |{flags_fresh[1].missing, flags_fresh[0].missing};
    cnt_d.framing     = |{flags_fresh[1].framing, flags_fresh[0].framing};
    cnt_d.discarded   = discard;
    cnt_d.overflow    = extra;
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q          <= '0;
      truncated_held_q <= 1'b0;
      cnt_o            <= '0;
    end else begin
      flags_q          <= flags_base | flags_set;
      truncated_held_q <= flags_fresh[1].truncated && flags_fresh[0].truncated;
      cnt_o            <= cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) hdr_accept_o <= 1'b0;
    else hdr_accept_o <= accept;
  end

  // OBJECT REGISTER
  // No reset, because the object feeds the exchange output register. The
  // state that forms kept is cleared at the first or second edge after rst_ni
  // falls, so the register is clear from the third.
  always_ff @(posedge clk_i) begin
    obj_valid_o  <= kept;
    obj_vertex_o <= HasVertex && kept && (beat_q == '0);
    obj_parity_o <= open_parity_q;
    obj_data_o   <= stage_b_data_q;
  end

  assign flags_o = flags_q;

  // CAPTURE BEAT
  assign beat_o = '{
          flags: '{last: stage_b_last_q, user: stage_b_user_q, taken: stage_b_valid_q},
          data: stage_b_data_q
      };

  // CHECKS
  `GPF_CHECK_RESET(check_rst_n)

`ifndef SYNTHESIS
  // Receiver rules restated on the stage-B beat
  logic                 rule_first_header;
  logic                 rule_closing;
  logic                 rule_open;
  logic                 rule_in_range;
  logic [AnnounceW-1:0] rule_announced;
  logic [          2:0] beat_classes;

  assign rule_first_header = header && window_i && !(have_header_q && !evt_start_i);
  assign rule_closing = open_q && close_i && (close_parity_i == open_parity_q);
  assign rule_open = open_q && !rule_closing && !header;
  assign rule_announced = AnnounceW'(count_q) + AnnounceW'(HasVertex);
  assign rule_in_range = (AnnounceW'(beat_q) < rule_announced) &&
                         (AnnounceW'(beat_q) < AnnounceW'(Capacity + HasVertex));
  assign beat_classes = 3'(accept) + 3'(refuse) + 3'(kept) + 3'(extra) + 3'(object && !open_live);

  // Rules of the previous cycle, registered in the same way as the flag rules below
  logic       kept_rule_q;
  logic       header_rule_q;
  logic       discard_rule_q;
  logic       overflow_rule_q;

  // Headers delivered per parity, and the vertex due after each
  logic       accept_parity_q;
  logic [1:0] delivered_q;
  logic       vertex_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_rule_q     <= 1'b0;
      header_rule_q   <= 1'b0;
      discard_rule_q  <= 1'b0;
      overflow_rule_q <= 1'b0;
      accept_parity_q <= 1'b0;
      delivered_q     <= '0;
      vertex_due_q    <= 1'b0;
    end else begin
      kept_rule_q     <= object && rule_open && rule_in_range;
      header_rule_q   <= rule_first_header;
      discard_rule_q  <= (header && !rule_first_header) || (object && !rule_open);
      overflow_rule_q <= object && rule_open && !rule_in_range;
      accept_parity_q <= evt_ctx_i.parity;
      for (int parity = 0; parity < 2; parity++) begin
        if (hdr_accept_o && accept_parity_q == 1'(parity)) begin
          delivered_q[parity] <= 1'b1;
        end else if (evt_start_i && evt_ctx_i.parity == 1'(parity)) begin
          delivered_q[parity] <= 1'b0;
        end
      end
      if (hdr_accept_o) vertex_due_q <= 1'b1;
      else if (obj_valid_o) vertex_due_q <= 1'b0;
    end
  end

  // Each flag holds until its parity restarts and is set exactly by its rule. The expected
  // flags are registered, because Verilator takes $past inside a generate loop from the
  // first iteration, so parity 1 would be checked against the rule of parity 0.
  link_flags_t [1:0] rule_rise;

  for (genvar parity = 0; parity < 2; parity++) begin : g_flag_rules
    logic        latest;
    logic        owner;
    logic        clear;
    link_flags_t held;
    link_flags_t rule;
    link_flags_t expected_q;

    assign latest = evt_ctx_i.parity == 1'(parity);
    assign owner = open_parity_q == 1'(parity);
    assign clear = evt_start_i && latest;
    assign held = clear ? '0 : flags_o[parity];

    assign rule.bx_mismatch = latest && rule_first_header && (header_word.bx != evt_ctx_i.bx);
    assign rule.truncated = (owner && (rule_closing || (open_q && header) ||
                                       (object && rule_open && stage_b_last_q &&
                                        (AnnounceW'(beat_q) + 1'b1 < rule_announced)))) ||
                            (latest && rule_first_header && stage_b_last_q &&
                             (AnnounceW'(header_word.count) + AnnounceW'(HasVertex) != '0));
    assign rule.overlong = owner && object && rule_open && !rule_in_range;
    assign rule.missing = latest && window_end_i && !have_header_q;
    assign rule.framing = latest && header && !rule_first_header && (window_i || late_i);

    assign rule_rise[parity] = rule & ~held;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) expected_q <= '0;
      else expected_q <= held | rule;
    end

    `GPF_ASSERT(FlagRule, flags_o[parity] == expected_q, clk_i, check_rst_n)
  end

  // Flag counts, once per event, a second truncation of one cycle one cycle later
  link_flags_t       counted;
  link_flags_t       counted_q;
  logic        [1:0] truncations;
  logic              truncation_owed_q;

  assign counted = {
    cnt_o.framing, cnt_o.missing, cnt_o.overlong, cnt_o.truncated, cnt_o.bx_mismatch
  };
  assign truncations = 2'(rule_rise[0].truncated) + 2'(rule_rise[1].truncated) +
                       2'(truncation_owed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q         <= '0;
      truncation_owed_q <= 1'b0;
    end else begin
      counted_q           <= rule_rise[0] | rule_rise[1];
      counted_q.truncated <= truncations != '0;
      truncation_owed_q   <= truncations > 2'd1;
    end
  end

  `GPF_ASSERT(FlagCounted, counted == counted_q, clk_i, check_rst_n)
  `GPF_ASSERT(TruncationsOwed, truncations < 2'd3)
  `GPF_ASSERT(BeatCounted, {cnt_o.discarded, cnt_o.overflow} == {discard_rule_q, overflow_rule_q},
              clk_i, check_rst_n)
`endif

  // ASSERTIONS
  `GPF_ASSERT_INIT(CapacityFits, Capacity > 0 && Capacity < (1 << HeaderCountW))
  `GPF_ASSERT(TreadyLowInReset, rst_ni || !gpf_reset_seen || !tready_o, clk_i, 1'b1)
  `GPF_ASSERT(TreadyAfterReset, tready_o == $past(rst_ni), clk_i, check_rst_n)
  `GPF_ASSERT(TreadyHeld, !$past(tready_o) || tready_o, clk_i, check_rst_n)
  `GPF_ASSERT(BeatOneClass, !stage_b_valid_q || beat_classes == 3'd1)
  `GPF_ASSERT(StrobesExclusive, !(window_i && late_i))
  `GPF_ASSERT(OpenBeforeClose, !open_q || beat_q < HeaderCountW'(CloseCycle))
  `GPF_ASSERT(TruncatedHeldOnce,
              !truncated_held_q || !(flags_fresh[1].truncated && flags_fresh[0].truncated))
  `GPF_ASSERT(KeptRule, obj_valid_o == kept_rule_q, clk_i, check_rst_n)
  `GPF_ASSERT(HeaderRule, hdr_accept_o == header_rule_q, clk_i, check_rst_n)
  `GPF_ASSERT(ObjectAfterHeader, !obj_valid_o || delivered_q[obj_parity_o])
  `GPF_ASSERT(VertexFirst, !obj_valid_o || obj_vertex_o == (HasVertex && vertex_due_q))
  if (HasVertex) begin : g_vertex_check
    `GPF_ASSERT(VertexKept, !obj_vertex_o || obj_valid_o)
  end else begin : g_no_vertex_check
    `GPF_ASSERT(NoVertex, !obj_vertex_o)
  end
  `GPF_ASSERT(ObjectOrHeader, !(obj_valid_o && hdr_accept_o))
  `GPF_ASSERT(DiscardOrOverflow, !(cnt_o.discarded && cnt_o.overflow))
  `GPF_ASSERT(FramingCounted, !cnt_o.framing || flags_o[0].framing || flags_o[1].framing)
  `GPF_ASSERT(MissingCounted, !cnt_o.missing || flags_o[0].missing || flags_o[1].missing)

`ifndef FORMAL
  // The formal tools do not take $isunknown.
  `GPF_ASSERT_KNOWN(OutputsKnown, {obj_valid_o, hdr_accept_o, flags_o, cnt_o, tready_o})
`endif

endmodule
