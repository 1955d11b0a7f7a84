// Shadow and event configuration against the content at the COMMIT write, bound into gpf_regs.
module gpf_regs_checks
  import gpf_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic      [11:0] paddr_i,
    input logic             psel_i,
    input logic             penable_i,
    input logic             pwrite_i,
    input logic      [31:0] pwdata_i,
    input logic      [ 3:0] pstrb_i,
    input logic             pready_o,
    input logic      [31:0] prdata_o,
    input logic             pslverr_o,
    input cfg_t             cfg_o,
    input halo_cfg_t        halo_cfg_o,
    input jet_cfg_t         jet_cfg_o,
    input tau_cfg_t         tau_cfg_o,
    input logic             commit_pending_o,
    input logic             commit_take_i,
    input logic             commit_now_o,
    input logic             evt_start_i,
    input logic             frame_done_i,
    input logic             frame_commit_i
);

  `include "gpf_assert.svh"

  localparam logic [9:0] CommitWord = 10'h003;  // COMMIT at 0x00C
  localparam logic [9:0] StatusWord = 10'h004;  // STATUS at 0x010
  localparam int unsigned StatusBusyBit = 1;
  localparam int unsigned InFlightW = 4;
  localparam logic [1:0] AgeSettled = 2'd2;

  // Shadows that the units load with the token
  typedef struct packed {
    cfg_t      main;
    halo_cfg_t halo;
    jet_cfg_t  jet;
    tau_cfg_t  tau;
  } settings_t;

  localparam settings_t SettingsDefault = {
    cfg_default(), halo_cfg_default(), jet_cfg_default(), tau_cfg_default()
  };

  settings_t shadow;

  assign shadow = {cfg_o, halo_cfg_o, jet_cfg_o, tau_cfg_o};

  logic unused_bits;

  assign unused_bits = ^{paddr_i[1:0], pwdata_i[31:1], pstrb_i[3:1], prdata_o[31:2], prdata_o[0]};

  `GPF_CHECK_RESET(check_rst_n)

  // COMMIT RULES
  // Kept apart from the state of the block, so that a COMMIT write the block
  // ignores still opens a commit here.
  logic                 commit_write;
  logic                 apply_now;
  logic                 open_q;  // waiting for a token
  logic                 busy_q;
  logic                 now_q;
  logic [InFlightW-1:0] in_flight_q;

  assign commit_write = psel_i && penable_i && pready_o && pwrite_i && paddr_i[11:2] == CommitWord &&
                        pstrb_i[0] && pwdata_i[0] && !busy_q;

  // An event is in flight from its evt_start_i to its frame_done_i, both
  // cycles included. A take stands for a start that has not come yet.
  assign apply_now = open_q && !commit_take_i && in_flight_q == '0 && !evt_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      busy_q      <= 1'b0;
      now_q       <= 1'b0;
      in_flight_q <= '0;
    end else begin
      open_q      <= commit_write || (open_q && !commit_take_i && !apply_now);
      busy_q      <= commit_write || (busy_q && !(frame_done_i && frame_commit_i) && !apply_now);
      now_q       <= apply_now;
      in_flight_q <= in_flight_q + InFlightW'(evt_start_i) - InFlightW'(frame_done_i);
    end
  end

  // ACCESSES AGAINST THE COMMIT
  // Guarded words are the S registers of the map (0x040 to 0x0DC and the
  // resolution tables at 0x100 to 0x17C) and COMMIT.
  logic guarded_write;
  logic status_read;
  logic write_q;  // COMMIT write in the previous cycle
  logic pending_q;

  assign guarded_write = psel_i && penable_i && pready_o && pwrite_i &&
                         paddr_i[11:2] inside {CommitWord, [10'h010 : 10'h037], [10'h040 : 10'h05F]};
  assign status_read = psel_i && penable_i && pready_o && !pwrite_i && paddr_i[11:2] == StatusWord;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q   <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      write_q   <= commit_write;
      pending_q <= commit_pending_o;
    end
  end

  // CONTENT AT THE COMMIT WRITES
  // The latest and the one before it, with the age of the latest in cycles up
  // to AgeSettled.
  settings_t committed_q;
  settings_t previous_q;
  logic [1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= SettingsDefault;
      previous_q  <= SettingsDefault;
      age_q       <= AgeSettled;
    end else if (commit_write) begin
      committed_q <= shadow;
      previous_q  <= committed_q;
      age_q       <= 2'd1;
    end else if (age_q != AgeSettled) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ACTIVE COPY
  // Loaded as every unit loads its own, at the start of the event after a
  // take and on commit_now_o.
  logic      token_q;
  logic      token_start;
  settings_t active_q;
  settings_t event_cfg;
  settings_t expected_cfg;

  assign token_start  = evt_start_i && token_q;
  assign event_cfg    = token_start ? shadow : active_q;
  assign expected_cfg = age_q == AgeSettled ? committed_q : previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q  <= 1'b0;
      active_q <= SettingsDefault;
    end else begin
      token_q <= commit_take_i || (token_q && !evt_start_i);
      if (commit_now_o || token_start) active_q <= shadow;
    end
  end

  // HISTOGRAM ACCESSES
  // HIST_CTRL (0x018) and HIST_WIDTHS (0x01C) are never refused. A window read
  // (0x400 to 0x7FC) waits two cycles, counted from an access phase whose setup
  // phase was seen out of reset.
  localparam logic [9:0] HistCtrlWord = 10'h006;
  localparam logic [9:0] HistWidthsWord = 10'h007;

  logic       hist_write;
  logic       window_read;
  logic       setup_seen_q;
  logic [2:0] waited_q;  // saturating

  assign hist_write = psel_i && penable_i && pready_o && pwrite_i &&
                      paddr_i[11:2] inside {HistCtrlWord, HistWidthsWord};
  assign window_read = psel_i && penable_i && !pwrite_i && paddr_i[11:10] == 2'b01;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_seen_q <= 1'b0;
      waited_q     <= '0;
    end else begin
      setup_seen_q <= (psel_i && !penable_i) || (setup_seen_q && psel_i && penable_i && !pready_o);
      if (psel_i && penable_i && !pready_o) waited_q <= waited_q + 3'(waited_q != 3'd7);
      else waited_q <= '0;
    end
  end

  // BUFFER ACCESS
  // An accepted SPY_DATA read (0x824) waits five cycles. A refused one answers
  // at once with pslverr_o.
  localparam logic [9:0] SpyDataWord = 10'h209;
  localparam logic [2:0] SpyReadWaits = 3'd5;

  logic spy_read;
  logic spy_answer_ok;

  assign spy_read = psel_i && penable_i && !pwrite_i && paddr_i[11:2] == SpyDataWord;
  assign spy_answer_ok = (waited_q == SpyReadWaits && !pslverr_o) || (waited_q == '0 && pslverr_o);

  // ASSERTIONS
  `GPF_ASSERT(HistControlAccepted, !hist_write || !pslverr_o, clk_i, check_rst_n)
  `GPF_ASSERT(WindowReadWaitsTwo, !(window_read && setup_seen_q) || pready_o == (waited_q >= 3'd2),
              clk_i, check_rst_n)
  `GPF_ASSERT(SpyReadWaitsFive, !(spy_read && setup_seen_q && pready_o) || spy_answer_ok, clk_i,
              check_rst_n)
  `GPF_ASSERT(SpyReadNotEarly, !(spy_read && setup_seen_q && !pready_o) || waited_q < SpyReadWaits,
              clk_i, check_rst_n)
  `GPF_ASSERT(ShadowAtCommit, !(busy_q || now_q || commit_now_o) || shadow == committed_q, clk_i,
              check_rst_n)
  `GPF_ASSERT(EventConfigAtStart, !evt_start_i || event_cfg == expected_cfg, clk_i, check_rst_n)
  `GPF_ASSERT(CommitNowWhenIdle, !now_q || commit_now_o, clk_i, check_rst_n)
  `GPF_ASSERT(PendingAfterCommit, !commit_pending_o || pending_q || write_q, clk_i, check_rst_n)
  `GPF_ASSERT(BusyAfterCommit, !(status_read && prdata_o[StatusBusyBit]) || busy_q, clk_i,
              check_rst_n)
  `GPF_ASSERT(GuardedWriteAccepted, !(guarded_write && !busy_q) || !pslverr_o, clk_i, check_rst_n)

endmodule

bind gpf_regs gpf_regs_checks u_checks (.*);
