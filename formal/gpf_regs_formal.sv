// Formal harness of the register block with a model of the commit token and of one active copy.
module gpf_regs_formal #(
    parameter int unsigned MaxInFlight = 6
) (
    input logic                                          clk_i,
    input logic                  [                 11:0] paddr_i,
    input logic                                          psel_i,
    input logic                                          penable_i,
    input logic                                          pwrite_i,
    input logic                  [                 31:0] pwdata_i,
    input logic                  [                  3:0] pstrb_i,
    input logic                  [                  2:0] pprot_i,
    input logic                                          decide_i,
    input logic                                          done_i,
    input logic                                          locked_i,
    input logic                  [     gpf_pkg::BxW-1:0] expected_bx_i,
    input gpf_pkg::rx_cnt_t      [gpf_pkg::NumLinks-1:0] rx_cnt_i,
    input gpf_pkg::region_cnt_t  [gpf_pkg::NumLinks-1:0] region_cnt_i,
    input gpf_pkg::event_cnt_t                           event_cnt_i,
    input gpf_pkg::event_cnt_t                           pup_event_cnt_i,
    input gpf_pkg::halo_rx_cnt_t [gpf_pkg::NumSides-1:0] halo_rx_cnt_i,
    input gpf_pkg::halo_cnt_t                            halo_cnt_i,
    input gpf_pkg::jet_cnt_t                             jet_cnt_i,
    input gpf_pkg::tau_cnt_t                             tau_cnt_i,
    input logic                  [                 31:0] hist_read_data_i,
    input logic                                          hist_pending_i,
    input gpf_pkg::hist_widths_t                         hist_frozen_widths_i,
    input logic                  [                 31:0] hist_frozen_events_i,
    input gpf_pkg::spy_status_t                          spy_status_i,
    input logic                  [                 31:0] spy_read_data_i,
    input gpf_pkg::spy_flags_t                           spy_read_flags_i,
    input gpf_pkg::spy_cnt_t                             spy_cnt_i
);

  import gpf_pkg::cfg_t;
  import gpf_pkg::cfg_default;
  import gpf_pkg::pup_cfg_t;
  import gpf_pkg::pup_cfg_default;
  import gpf_pkg::halo_cfg_t;
  import gpf_pkg::halo_cfg_default;
  import gpf_pkg::jet_cfg_t;
  import gpf_pkg::jet_cfg_default;
  import gpf_pkg::tau_cfg_t;
  import gpf_pkg::tau_cfg_default;
  import gpf_pkg::hist_widths_t;
  import gpf_pkg::HistWidthsReset;
  import gpf_pkg::spy_ctrl_t;
  import gpf_pkg::spy_access_t;
  import gpf_pkg::spy_read_t;

  // Every settings port, compared as one
  typedef struct packed {
    cfg_t      main;
    pup_cfg_t  pup;
    halo_cfg_t halo;
    jet_cfg_t  jet;
    tau_cfg_t  tau;
  } settings_t;

  localparam settings_t SettingsDefault = {
    cfg_default(), pup_cfg_default(), halo_cfg_default(), jet_cfg_default(), tau_cfg_default()
  };

  localparam int unsigned CountW = $clog2(MaxInFlight + 1);

  // RESET
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  assign rst_ni = !init_q;

  // APB MASTER
  // Setup, then access phases until pready. The address, direction and
  // protection are held from setup to the end of the access, data and strobes
  // only in a write. penable_i can be high without psel_i, as on a bus that
  // shares it, but drops after an access of this block.
  logic        psel_q;
  logic        penable_q;
  logic        pready_q;
  logic        pwrite_q;
  logic [11:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;
  logic [ 2:0] pprot_q;
  logic        pready;

  always_ff @(posedge clk_i) begin
    psel_q    <= psel_i;
    penable_q <= penable_i;
    pready_q  <= pready;
    pwrite_q  <= pwrite_i;
    paddr_q   <= paddr_i;
    pwdata_q  <= pwdata_i;
    pstrb_q   <= pstrb_i;
    pprot_q   <= pprot_i;
  end

  always_comb begin
    if (!rst_ni) assume (!psel_i);
    if (psel_q && (!penable_q || !pready_q)) begin
      assume (psel_i && penable_i);
    end
    if (psel_q && penable_q && pready_q) assume (!penable_i);
    if (psel_i && penable_i) begin
      assume (psel_q && (!penable_q || !pready_q));
      assume (paddr_i == paddr_q && pwrite_i == pwrite_q && pprot_i == pprot_q);
      if (pwrite_i) assume (pwdata_i == pwdata_q && pstrb_i == pstrb_q);
    end
  end

  // CADENCE
  // The cadence decides a start in event cycle -1 and takes the token then if
  // a commit is pending. Frames are decided in start order, and at most
  // MaxInFlight events are in flight.
  logic              pending;
  logic              decide;
  logic              take;
  logic              evt_start_q;
  logic              token_start_q;
  logic              frame_done;
  logic              frame_commit;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              token_valid_q;
  logic [CountW-1:0] token_pos_q;

  assign decide       = rst_ni && decide_i && 32'(count_q) + 32'(evt_start_q) < MaxInFlight;
  assign take         = decide && pending;
  assign frame_done   = rst_ni && done_i && count_q != '0;
  assign frame_commit = frame_done && token_valid_q && token_pos_q == '0;
  assign count_d      = count_q + CountW'(evt_start_q) - CountW'(frame_done);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_start_q   <= 1'b0;
      token_start_q <= 1'b0;
      count_q       <= '0;
      token_valid_q <= 1'b0;
      token_pos_q   <= '0;
    end else begin
      evt_start_q   <= decide;
      token_start_q <= take;
      count_q       <= count_d;
      if (evt_start_q && token_start_q) begin
        token_valid_q <= 1'b1;
        token_pos_q   <= count_q - CountW'(frame_done);
      end else if (frame_commit) begin
        token_valid_q <= 1'b0;
      end else if (frame_done && token_valid_q) begin
        token_pos_q <= token_pos_q - 1'b1;
      end
    end
  end

  // DESIGN
  logic pslverr;
  logic [31:0] prdata;
  cfg_t main_cfg;
  pup_cfg_t pup_cfg;
  halo_cfg_t halo_cfg;
  jet_cfg_t jet_cfg;
  tau_cfg_t tau_cfg;
  settings_t cfg;
  logic commit_now;
  logic hist_swap;
  hist_widths_t hist_widths;
  logic hist_read;
  logic [2:0] hist_read_hist;
  logic [4:0] hist_read_bin;
  spy_ctrl_t spy_ctrl;
  spy_access_t spy_access;
  spy_read_t spy_read;

  assign cfg = {main_cfg, pup_cfg, halo_cfg, jet_cfg, tau_cfg};

  gpf_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .cfg_o           (main_cfg),
      .pup_cfg_o       (pup_cfg),
      .commit_pending_o(pending),
      .commit_take_i   (take),
      .commit_now_o    (commit_now),
      .evt_start_i     (evt_start_q),
      .frame_done_i    (frame_done),
      .frame_commit_i  (frame_commit),
      .locked_i        (locked_i),
      .expected_bx_i   (expected_bx_i),
      .rx_cnt_i        (rx_cnt_i),
      .region_cnt_i    (region_cnt_i),
      .event_cnt_i     (event_cnt_i),
      .pup_event_cnt_i (pup_event_cnt_i),
      .halo_cfg_o      (halo_cfg),
      .halo_rx_cnt_i   (halo_rx_cnt_i),
      .halo_cnt_i      (halo_cnt_i),
      .jet_cfg_o       (jet_cfg),
      .jet_cnt_i       (jet_cnt_i),
      .tau_cfg_o       (tau_cfg),
      .tau_cnt_i       (tau_cnt_i),
      .hist_swap_o     (hist_swap),
      .hist_widths_o   (hist_widths),
      .hist_read_o     (hist_read),
      .hist_read_hist_o(hist_read_hist),
      .hist_read_bin_o (hist_read_bin),
      .hist_read_data_i,
      .hist_pending_i,
      .hist_frozen_widths_i,
      .hist_frozen_events_i,
      .spy_ctrl_o      (spy_ctrl),
      .spy_access_o    (spy_access),
      .spy_status_i    (spy_status_i),
      .spy_read_i      (spy_read),
      .spy_cnt_i       (spy_cnt_i)
  );

  // GPF_SPY READ PORT
  // The read pulse of access cycle 1 is answered in access cycle 5 with free
  // data and flags.
  logic [3:0] spy_pipe_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) spy_pipe_q <= '0;
    else spy_pipe_q <= {spy_pipe_q[2:0], spy_access.read};
  end

  assign spy_read = '{valid: spy_pipe_q[3], data: spy_read_data_i, flags: spy_read_flags_i};

  // ADDRESS DECODE
  // Typed in from the register map, apart from the design's own decode.
  logic [3:0] page;
  logic [5:0] word;
  logic       access;
  logic       write;
  logic       commit_word;
  logic       shadow_word;
  logic       status_read;
  logic       commit_write;

  assign page = paddr_i[11:8];
  assign word = paddr_i[7:2];
  assign access = rst_ni && psel_i && penable_i && pready;
  assign write = access && pwrite_i;

  assign commit_word = page == 4'h0 && word == 6'h03;
  assign shadow_word = (page == 4'h0 && word >= 6'h10 && word <= 6'h37) || (page == 4'h1 && word <= 6'h1F);
  assign status_read = access && !pwrite_i && page == 4'h0 && word == 6'h04;

  // HISTOGRAM REGISTERS
  // HIST_CTRL, HIST_WIDTHS, HIST_STATUS and HIST_EVENTS at words 6 to 9 of page
  // 0, the window at 0x400 to 0x7FC. A window read waits two cycles.
  logic        hist_ctrl_word;
  logic        hist_widths_word;
  logic        hist_status_word;
  logic        hist_events_word;
  logic        window_word;
  logic        window_read;
  logic        swap_write;
  logic        swap_q;
  logic [ 2:0] waited_q;  // earlier cycles of this access phase, saturating
  logic [15:0] widths_q;

  assign hist_ctrl_word = page == 4'h0 && word == 6'h06;
  assign hist_widths_word = page == 4'h0 && word == 6'h07;
  assign hist_status_word = page == 4'h0 && word == 6'h08;
  assign hist_events_word = page == 4'h0 && word == 6'h09;
  assign window_word = paddr_i[11:10] == 2'b01;
  assign window_read = rst_ni && psel_i && penable_i && !pwrite_i && window_word;

  // SPY_DATA
  // At 0x824. An accepted read waits five cycles, a refused one answers at once.
  logic spy_data_word;
  logic spy_data_read;

  assign spy_data_word = page == 4'h8 && word == 6'h09;
  assign spy_data_read = rst_ni && psel_i && penable_i && !pwrite_i && spy_data_word;
  assign swap_write = write && hist_ctrl_word && pstrb_i[0] && pwdata_i[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      swap_q   <= 1'b0;
      waited_q <= '0;
      widths_q <= HistWidthsReset;
    end else begin
      swap_q <= swap_write;
      if (psel_i && penable_i && !pready) waited_q <= waited_q + 3'(waited_q != 3'd7);
      else waited_q <= '0;
      if (write && hist_widths_word) begin
        for (int b = 0; b < 2; b++) begin
          if (pstrb_i[b]) widths_q[8*b+:8] <= pwdata_i[8*b+:8];
        end
      end
    end
  end

  // COMMIT MODEL
  // A commit is open from its COMMIT write until a start takes it or it applies
  // at once, and the token's event is in flight until its frame decision.
  logic busy;
  logic open_q;
  logic now_q;
  logic apply_now;

  assign busy         = open_q || token_start_q || token_valid_q;
  assign commit_write = write && commit_word && pstrb_i[0] && pwdata_i[0] && !busy;
  assign apply_now    = open_q && !take && count_q == '0 && !evt_start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      now_q  <= 1'b0;
    end else begin
      open_q <= commit_write || (open_q && !take && !apply_now);
      now_q  <= apply_now;
    end
  end

  // SHADOW SNAPSHOTS
  // The snapshot of the latest COMMIT write, the one before it, and the age of
  // the latest in cycles, saturating at 2.
  settings_t snap_q;
  settings_t prev_snap_q;
  logic [1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snap_q      <= SettingsDefault;
      prev_snap_q <= SettingsDefault;
      age_q       <= 2'd2;
    end else if (commit_write) begin
      snap_q      <= cfg;
      prev_snap_q <= snap_q;
      age_q       <= 2'd1;
    end else if (age_q != 2'd2) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ACTIVE COPY
  // Loaded at the start of the token's event and by the immediate commit, as
  // every unit does at its own stage.
  settings_t active_q;
  settings_t event_cfg;
  settings_t expected_cfg;

  assign event_cfg    = token_start_q ? cfg : active_q;
  assign expected_cfg = age_q == 2'd2 ? snap_q : prev_snap_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= SettingsDefault;
    end else if (commit_now || (evt_start_q && token_start_q)) begin
      active_q <= cfg;
    end
  end

  // PREVIOUS CYCLE
  settings_t cfg_prev_q;
  logic write_q;
  logic write_busy_q;

  // The settings clear at the edge that samples rst_ni low, so the first cycle
  // after reset is compared with their reset values.
  always_ff @(posedge clk_i) begin
    cfg_prev_q   <= rst_ni ? cfg : SettingsDefault;
    write_q      <= write;
    write_busy_q <= write && busy;
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // status and token handshake follow the model
      assert (pending == open_q);
      assert (u_regs.busy_q == busy);
      assert (commit_now == now_q);
      if (status_read) assert (prdata[2:1] == {open_q, busy});

      // refused while busy, accepted otherwise
      if (write && (shadow_word || commit_word)) assert (pslverr == busy);

      // the shadow changes only by a write outside busy
      if (!write_q || write_busy_q) assert (cfg == cfg_prev_q);

      // the shadow holds the committed set until the switch is done
      if (busy) assert (cfg == snap_q);

      // whole set at the switch, and only with no event in flight
      if (evt_start_q && token_start_q) assert (cfg == snap_q);
      if (commit_now) begin
        assert (cfg == snap_q);
        assert (count_q == '0 && !evt_start_q);
      end

      // every event runs with the latest commit at or before its phase 0
      if (evt_start_q) assert (event_cfg == expected_cfg);

      // links to the model state
      if (!busy && !commit_now) assert (active_q == snap_q);
      if (open_q || commit_now) assert (active_q == prev_snap_q);
      if (open_q) assert (!token_valid_q);
      if (token_valid_q) assert (active_q == snap_q && token_pos_q < count_q);
      if (token_start_q) assert (evt_start_q && !token_valid_q && !open_q);
      assert (age_q != 2'd1 || open_q);
      assert (u_regs.in_flight_q == 4'(count_q));
      assert (u_regs.pending_q == open_q);
      assert (u_regs.commit_now_q == now_q);

      // window reads wait two cycles, accepted SPY_DATA reads five, every other access none
      if (psel_i && penable_i && !spy_data_read) begin
        assert (pready == (!window_read || waited_q >= 3'd2));
      end
      if (spy_data_read && pready) begin
        assert (waited_q == 3'd5 || waited_q == 3'd0);
        assert (pslverr == (waited_q == 3'd0));
        if (waited_q == 3'd5) assert (prdata == spy_read_data_i);
      end
      if (spy_data_read && !pready) assert (waited_q < 3'd5);
      assert (u_regs.u_spy.wait_q == ((spy_data_read && !pready) ? 5'(1) << waited_q : 5'd0));
      assert (u_regs.u_spy.last_q == (spy_data_read && waited_q == 3'd5));
      assert ({spy_pipe_q, spy_access.read} == {u_regs.u_spy.last_q, u_regs.u_spy.wait_q[4:1]});
      assert (hist_read == (window_read && waited_q == 2'd0));
      if (hist_read) assert (hist_read_hist == paddr_i[9:7] && hist_read_bin == paddr_i[6:2]);
      if (access && window_read) assert (prdata == hist_read_data_i && !pslverr);
      if (write && window_word) assert (pslverr);
      assert (u_regs.window_wait_q == (window_read && waited_q == 3'd1));

      // histogram control, never refused
      if (write && (hist_ctrl_word || hist_widths_word)) assert (!pslverr);
      if (write && (hist_status_word || hist_events_word)) assert (pslverr);
      assert (hist_swap == swap_q);
      assert (hist_widths == widths_q);
      if (access && !pwrite_i) begin
        if (hist_ctrl_word) assert (prdata == '0);
        if (hist_widths_word) assert (prdata == {16'd0, widths_q});
        if (hist_status_word) begin
          assert (prdata == {hist_frozen_widths_i, 15'd0, swap_q || hist_pending_i});
        end
        if (hist_events_word) assert (prdata == hist_frozen_events_i);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (commit_now && commit_write);
      cover (evt_start_q && token_start_q && count_q != '0 && cfg != active_q);
      cover (evt_start_q && open_q && age_q == 2'd1);
      cover (frame_commit && evt_start_q);
      cover (token_valid_q && count_q == CountW'(MaxInFlight));
      cover (write && shadow_word && busy && pstrb_i != '0);
      cover (write_q && !write_busy_q && cfg != cfg_prev_q);
      cover (status_read && open_q);
      cover (access && window_read && busy);
      cover (swap_write && busy);
      cover (write && hist_widths_word && busy && pstrb_i[1:0] == 2'b01);
      cover (access && spy_data_read && !pslverr && busy);
      cover (spy_data_read && !pready && pwdata_i != pwdata_q);
      cover (window_read && !pready && pwdata_i != pwdata_q);
      cover (penable_i && !psel_i);
    end
  end

endmodule
