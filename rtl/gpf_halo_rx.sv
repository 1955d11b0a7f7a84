// Receive unit of one side of the halo exchange.
module gpf_halo_rx
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // INPUT GROUP
    input halo_group_t halo_i,

    // CADENCE
    input logic     evt_start_i,
    input evt_ctx_t evt_ctx_i,

    // CONFIGURATION
    input cfg_t cfg_i,
    input logic rx_enable_i,
    input logic commit_now_i,

    // OBJECTS AND FLAGS
    output halo_obj_t    [NumLinks-1:0] obj_o,
    output logic                        flag_valid_o,
    output logic                        flag_o,
    output halo_rx_cnt_t                cnt_o
);

  `include "gpf_assert.svh"

  localparam int unsigned CycleW = PhaseW;
  localparam logic [CycleW-1:0] CycleIdle = '1;  // no event, or past its report
  localparam int unsigned LocateDelay = 2;
  localparam int unsigned LaneCountW = $clog2(NumLinks + 1);

  typedef logic [CycleW-1:0] cycle_t;

  // INPUT REGISTER
  logic                           in_active_q;
  logic [NumLinks-1:0]            in_valid_q;
  logic [     BxW-1:0]            in_bx_q;
  logic [NumLinks-1:0][WordW-1:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_active_q <= 1'b0;
      in_valid_q  <= '0;
    end else begin
      in_active_q <= halo_i.active;
      for (int lane = 0; lane < NumLinks; lane++) begin
        in_valid_q[lane] <= halo_i.lane[lane].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_bx_q <= halo_i.bx;
    for (int lane = 0; lane < NumLinks; lane++) begin
      in_data_q[lane] <= halo_i.lane[lane].data;
    end
  end

  // WINDOW STAGE REGISTER
  logic                           win_active_q;
  logic                           win_active_prev_q;
  logic [NumLinks-1:0]            win_valid_q;
  logic [     BxW-1:0]            win_bx_q;
  logic [NumLinks-1:0][WordW-1:0] win_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_active_q      <= 1'b0;
      win_active_prev_q <= 1'b0;
      win_valid_q       <= '0;
    end else begin
      win_active_q      <= in_active_q;
      win_active_prev_q <= win_active_q;
      win_valid_q       <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    win_bx_q   <= in_bx_q;
    win_data_q <= in_data_q;
  end

  // EVENT CONTEXT
  // The window stage already holds the phase-0 beat in event cycle 0, so the
  // context of the starting event is bypassed from the cadence in that cycle.
  logic             enable_held_q;
  logic             enable_q;
  logic   [BxW-1:0] bx_q;
  logic             parity_q;
  cycle_t           cycle_q;
  logic             live_q;  // started and not yet closed
  logic             enable;
  logic   [BxW-1:0] bx;
  logic             parity;
  cycle_t           cycle;
  logic             finish;

  assign enable = evt_start_i ? (evt_ctx_i.commit ? rx_enable_i : enable_held_q) : enable_q;
  assign bx     = evt_start_i ? evt_ctx_i.bx : bx_q;
  assign parity = evt_start_i ? evt_ctx_i.parity : parity_q;
  assign cycle  = evt_start_i ? '0 : cycle_q;
  assign finish = live_q && (evt_start_i || cycle_q == cycle_t'(HaloCloseCycle));

  logic unused_ctx;
  assign unused_ctx = ^evt_ctx_i.set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_held_q <= 1'b0;
      enable_q      <= 1'b0;
      bx_q          <= '0;
      parity_q      <= 1'b0;
      cycle_q       <= CycleIdle;
      live_q        <= 1'b0;
    end else begin
      if ((evt_start_i && evt_ctx_i.commit) || commit_now_i) begin
        enable_held_q <= rx_enable_i;
      end
      enable_q <= enable;
      bx_q     <= bx;
      parity_q <= parity;
      if (evt_start_i) begin
        cycle_q <= cycle_t'(1);
      end else if (cycle_q != CycleIdle) begin
        cycle_q <= cycle_q + 1'b1;
      end
      live_q <= evt_start_i || (live_q && !finish);
    end
  end

  // WINDOW
  logic   rise_seen_q;
  logic   open_q;
  logic   flag_q;
  cycle_t rise_cycle_q;
  logic   rise_seen;
  logic   open_held;
  logic   flag_held;
  logic   rise;
  logic   first_rise;
  logic   opened;
  logic   mismatch;
  logic   fall;
  logic   short;
  logic   open_cycle;

  // Event k closes at event cycle 48, which is also the start of event k+1.
  assign rise_seen = rise_seen_q && !evt_start_i;
  assign open_held = open_q && !evt_start_i && (cycle_q != cycle_t'(HaloCloseCycle));
  assign flag_held = flag_q && !evt_start_i;

  assign rise = win_active_q && !win_active_prev_q;
  assign first_rise = enable && rise && !rise_seen && (cycle <= cycle_t'(HaloWindowLast));
  assign opened = first_rise && (win_bx_q == bx);
  assign mismatch = first_rise && (win_bx_q != bx);
  assign fall = open_held && !win_active_q;
  assign short = fall && ((cycle - rise_cycle_q) < cycle_t'(HaloActiveCycles));
  assign open_cycle = opened || (open_held && win_active_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_seen_q  <= 1'b0;
      open_q       <= 1'b0;
      flag_q       <= 1'b0;
      rise_cycle_q <= '0;
    end else begin
      rise_seen_q <= rise_seen || first_rise;
      open_q      <= open_cycle;
      flag_q      <= flag_held || mismatch || short;
      if (first_rise) rise_cycle_q <= cycle;
    end
  end

  // BEATS
  logic [NumLinks-1:0] pass;
  logic [NumLinks-1:0] refused;

  assign pass    = win_valid_q & {NumLinks{open_cycle}};
  assign refused = win_valid_q & {NumLinks{enable && !open_cycle}};

  // OBJECT REGISTER
  logic [NumLinks-1:0]            obj_valid_q;
  logic                           obj_parity_q;
  logic [NumLinks-1:0][WordW-1:0] obj_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obj_valid_q <= '0;
    end else begin
      obj_valid_q <= pass;
    end
  end

  always_ff @(posedge clk_i) begin
    obj_parity_q <= parity;
    obj_data_q   <= win_data_q;
  end

  // Window discards wait for the located beats of the same port cycle, so one
  // cycle never counts more than four beats.
  logic [LocateDelay:0][NumLinks-1:0] refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      refused_q <= {refused_q[LocateDelay-1:0], refused};
    end
  end

  // LOCATE
  logic                            load;
  logic [NumLinks-1:0]             loc_valid;
  logic [NumLinks-1:0]             loc_parity;
  logic [NumLinks-1:0][ WordW-1:0] loc_word;
  logic [NumLinks-1:0][LocalW-1:0] loc_eta;
  logic [NumLinks-1:0][LocalW-1:0] loc_phi;
  logic [NumLinks-1:0]             loc_inside;
  logic [NumLinks-1:0]             loc_core;
  logic [NumLinks-1:0]             unused_vertex;
  logic [NumLinks-1:0]             unused_send;

  assign load = (evt_start_i && evt_ctx_i.commit) || commit_now_i;

  for (genvar lane = 0; lane < NumLinks; lane++) begin : gen_locate
    gpf_regionizer_locate u_locate (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .load_i         (load),
        .center_eta_i   (cfg_i.center_eta),
        .center_phi_i   (cfg_i.center_phi),
        .core_eta_half_i(cfg_i.core_eta_half),
        .core_phi_half_i(cfg_i.core_phi_half),
        .halo_eta_i     (cfg_i.halo_eta),
        .halo_phi_i     (cfg_i.halo_phi),
        .halo_cfg_i     ('0),
        .valid_i        (obj_valid_q[lane]),
        .vertex_i       (1'b0),
        .parity_i       (obj_parity_q),
        .word_i         (obj_data_q[lane]),
        .send_o         (unused_send[lane]),
        .valid_o        (loc_valid[lane]),
        .vertex_o       (unused_vertex[lane]),
        .parity_o       (loc_parity[lane]),
        .word_o         (loc_word[lane]),
        .eta_o          (loc_eta[lane]),
        .phi_o          (loc_phi[lane]),
        .inside_o       (loc_inside[lane]),
        .core_o         (loc_core[lane])
    );
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, unused_send, unused_vertex};

  // OBJECTS
  logic [NumLinks-1:0] keep;
  logic [NumLinks-1:0] located_out;

  assign keep        = loc_valid & loc_inside & ~loc_core;
  assign located_out = loc_valid & ~(loc_inside & ~loc_core);

  always_comb begin
    for (int lane = 0; lane < NumLinks; lane++) begin
      obj_o[lane].valid  = keep[lane];
      obj_o[lane].parity = loc_parity[lane];
      obj_o[lane].eta    = loc_eta[lane];
      obj_o[lane].phi    = loc_phi[lane];
      obj_o[lane].word   = loc_word[lane];
    end
  end

  // FLAG REPORT AND COUNTERS
  logic                          report_q;
  logic                          report_flag_q;
  logic         [LaneCountW-1:0] discarded;
  halo_rx_cnt_t                  cnt_d;

  always_comb begin
    discarded = '0;
    for (int lane = 0; lane < NumLinks; lane++) begin
      discarded += LaneCountW'(refused_q[LocateDelay][lane] || located_out[lane]);
    end
  end

  always_comb begin
    cnt_d           = '0;
    cnt_d.flagged   = report_q && report_flag_q;
    cnt_d.discarded = HaloSentW'(discarded);
  end

  // The closing event still owns enable_q and flag_q in its closing cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q      <= 1'b0;
      report_flag_q <= 1'b0;
      flag_valid_o  <= 1'b0;
      flag_o        <= 1'b0;
      cnt_o         <= '0;
    end else begin
      report_q      <= finish;
      report_flag_q <= enable_q && (flag_q || !rise_seen_q);
      flag_valid_o  <= report_q;
      flag_o        <= report_q && report_flag_q;
      cnt_o         <= cnt_d;
    end
  end

  // ASSERTIONS
  `GPF_ASSERT_INIT(CycleFitsReport, HaloFlagCycle < (1 << CycleW) - 1)
  `GPF_ASSERT_INIT(CountFits, NumLinks < (1 << HaloSentW))
  `GPF_ASSERT(StartAfterClose, !evt_start_i || !live_q || cycle_q == cycle_t'(HaloCloseCycle))
  `GPF_ASSERT(OpenOnlyEnabled, !open_q || (enable_q && rise_seen_q))
  `GPF_ASSERT(OpenInsideEvent, !open_q || (live_q && cycle_q <= cycle_t'(HaloCloseCycle)))
  `GPF_ASSERT(PassOrRefuse, (pass & refused) == '0)
  `GPF_ASSERT(DisabledQuiet, enable || (pass == '0 && refused == '0 && !first_rise))
  `GPF_ASSERT(KeepOrDiscard, (keep & located_out) == '0)
  `GPF_ASSERT(DiscardOnce, (refused_q[LocateDelay] & loc_valid) == '0)
  `GPF_ASSERT(FlagWithReport, !flag_o || flag_valid_o)
  `GPF_ASSERT(FlaggedCounted, cnt_o.flagged == flag_o)

  `GPF_COVER(OpenedAtWindowEnd, opened && cycle == cycle_t'(HaloWindowLast))
  `GPF_COVER(RiseAfterWindow, enable && rise && !rise_seen && cycle == cycle_t'(HaloWindowLast + 1))
  `GPF_COVER(BxMismatch, mismatch)
  `GPF_COVER(ClosedShort, short)
  `GPF_COVER(ClosedByCount, open_q && !evt_start_i && cycle_q == cycle_t'(HaloCloseCycle))
  `GPF_COVER(FourDiscarded, discarded == LaneCountW'(NumLinks))
  `GPF_COVER(FlagReported, flag_valid_o && flag_o)

`ifndef FORMAL
  `GPF_ASSERT_KNOWN(OutputsKnown, {keep, flag_valid_o, flag_o, cnt_o})
`endif

endmodule
