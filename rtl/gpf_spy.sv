// Capture and playback control, with the two frame buffers and the access port.
`include "gpf_assert.svh"

module gpf_spy
  import gpf_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Cadence = CadenceCycles,
    parameter int unsigned Depth = SpyDepth,  // words of every buffer
    parameter int unsigned BankStride = SpyBankStride,
    parameter int unsigned FrameSecond = SpyFrameSecond,  // first word of the jet and tau frames
    parameter int unsigned MainWords = FrameWords,  // main and PUPPI frames
    parameter int unsigned JetWords = JetFrameWords,
    parameter int unsigned TauWords = TauFrameWords,
    parameter int unsigned ImmediateWords = SpyImmediateWords,
    parameter int unsigned LateFirst = CadenceCycles,  // phases of late object beats
    parameter int unsigned LateLast = CloseCycle - 1,
    parameter int unsigned EndCount = SpyEndCycle - SpyMarkCycle,  // DONE from mark + EndCount
    parameter int unsigned AbortCount = SpyAbortBusy  // BUSY 0 from abort access + AbortCount
) (
    input logic clk_i,
    input logic rst_ni,

    // cadence timer
    input logic     evt_start_i,
    input evt_ctx_t evt_ctx_i,
    input logic     locked_i,

    // receivers, for the late bit
    input logic [Links-1:0] rx_kept_i,
    input logic [Links-1:0] rx_overflow_i,
    input logic [Links-1:0] rx_parity_i,

    // register block
    input  spy_ctrl_t   ctrl_i,
    input  spy_access_t access_i,
    output spy_status_t status_o,
    output spy_read_t   read_o,
    output spy_cnt_t    cnt_o,

    // region store and framers
    output spy_trigger_t                   trigger_o,
    input  spy_mark_t                      mark_i,
    input  spy_frame_t   [NumSpyLanes-1:0] frame_i,

    // link buffers
    output spy_link_ctrl_t [Links-1:0] link_ctrl_o,
    input  spy_link_read_t [Links-1:0] link_read_i,
    input  logic           [Links-1:0] link_discard_i
);

  localparam int unsigned OffsetW = $clog2(BankStride);
  localparam int unsigned RamAddrW = $clog2(Depth);
  localparam int unsigned GridW = $clog2(Cadence);
  localparam int unsigned AgeW = $clog2(LateLast + 3);
  localparam int unsigned TimerW = $clog2(((EndCount > AbortCount) ? EndCount : AbortCount) + 1);
  localparam int unsigned LeadW = SpyTraceDelay - 1;  // arm to the first immediate write
  localparam int unsigned WordHalfW = 32;
  localparam logic [GridW-1:0] LastPhase = GridW'(Cadence - 1);
  localparam logic [GridW-1:0] DecisionPhase = GridW'(Cadence - SpyPlayLead + 1);
  localparam logic [GridW-1:0] StartPhase = GridW'(PortToEvent);
  localparam logic [OffsetW-1:0] LastOffset = OffsetW'(Cadence - 1);
  localparam logic [OffsetW-1:0] ImmediateLast = OffsetW'(ImmediateWords - 1);
  localparam logic [AgeW-1:0] LateAgeFirst = AgeW'(LateFirst + 1);  // kept flags follow by one
  localparam logic [AgeW-1:0] LateAgeLast = AgeW'(LateLast + 1);
  localparam int unsigned LaneWords[NumSpyLanes] = '{MainWords, MainWords, JetWords, TauWords};

  `GPF_ASSERT_INIT(LinksFit, Links >= 1 && Links <= NumLinks)
  `GPF_ASSERT_INIT(BanksFit, Cadence >= 4 && BankStride >= Cadence && BankStride == 2 ** OffsetW)
  `GPF_ASSERT_INIT(DepthFits, Depth == 2 * BankStride && Depth <= 2 ** SpyAddrW)
  `GPF_ASSERT_INIT(FirstFramesFit, MainWords <= FrameSecond && MainWords <= 2 ** SpyFrameIndexW)
  `GPF_ASSERT_INIT(SecondFramesFit,
                   FrameSecond + JetWords <= Depth && FrameSecond + TauWords <= Depth)
  `GPF_ASSERT_INIT(ImmediateFits, ImmediateWords >= 1 && ImmediateWords <= Cadence)
  `GPF_ASSERT_INIT(LateFits, LateFirst <= LateLast && LateLast + 2 < 2 ** AgeW)
  `GPF_ASSERT_INIT(CountsFit, EndCount >= 3 && AbortCount >= 4)

  // The crossing number and the parity are the only context fields used here.
  logic unused_ctx;

  assign unused_ctx = ^{evt_ctx_i.set, evt_ctx_i.commit};

  // CAPTURE STATE
  // The capture, trace, playback and access state is cleared at a clock edge,
  // not at once, because it reaches the buffer writes within two flop stages.
  logic                        armed_q;
  logic                        live_q;  // armed in an event mode
  logic                        marked_q;
  logic                        done_q;
  logic                        busy_q;
  logic                        aborted_q;
  logic                        late_q;
  logic                        bank_q;
  spy_mode_e                   mode_q;
  logic      [        BxW-1:0] trigger_bx_q;
  logic      [   SpyMaskW-1:0] mask_q;
  logic      [        BxW-1:0] captured_bx_q;
  logic      [NumSpyLanes-1:0] landed_q;
  logic      [NumSpyLanes-1:0] dropped_q;
  logic      [     TimerW-1:0] timer_q;
  logic                        captured_q;
  logic                        immediate;
  logic                        abort;
  logic                        mark;
  logic                        fire;
  logic                        frames_open_d;
  logic                        frames_open_q;  // marked, busy and not aborted

  // A stop only counts while BUSY is 1. An abort accessed in the very cycle
  // whose edge ends the capture arrives after the end and is dropped.
  assign immediate = armed_q && mode_q == SpyModeImmediate;
  assign abort = ctrl_i.stop && busy_q;
  assign mark = mark_i.valid && live_q && !abort;
  assign fire = timer_q == TimerW'(1);

  // LATE BEATS
  // Each parity keeps the age of its latest event and whether an object beat
  // was taken into it in phases LateFirst to LateLast.
  logic [1:0][AgeW-1:0] age_q;
  logic [1:0]           late_seen_q;
  logic [1:0]           armed_bit_q;  // the event carried the armed bit
  logic [1:0]           taken;

  always_comb begin
    taken = '0;
    for (int link = 0; link < Links; link++) begin
      if (rx_kept_i[link] || rx_overflow_i[link]) taken[rx_parity_i[link]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q       <= '1;
      late_seen_q <= '0;
      armed_bit_q <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (evt_start_i && evt_ctx_i.parity == 1'(parity)) begin
          age_q[parity]       <= AgeW'(1);
          late_seen_q[parity] <= 1'b0;
          armed_bit_q[parity] <= live_q;
        end else begin
          if (age_q[parity] != '1) age_q[parity] <= age_q[parity] + 1'b1;
          if (taken[parity] && age_q[parity] >= LateAgeFirst && age_q[parity] <= LateAgeLast) begin
            late_seen_q[parity] <= 1'b1;
          end
        end
      end
    end
  end

  // TRACE
  // The pointer names the word written in this cycle. Every event start
  // restarts it at word 0 of the bank of the event's parity, except while an
  // immediate capture owns it.
  logic [  LeadW-1:0] lead_q;
  logic               start_immediate;
  logic               trace_on_q;
  logic               trace_on_d;
  logic               trace_bank_q;
  logic               trace_bank_d;
  logic [OffsetW-1:0] trace_offset_q;
  logic [OffsetW-1:0] trace_offset_d;
  logic               immediate_end;

  assign start_immediate = lead_q[LeadW-1];
  assign immediate_end   = trace_on_q && immediate && trace_offset_q == ImmediateLast;

  always_comb begin
    trace_bank_d   = trace_bank_q;
    trace_offset_d = trace_offset_q + 1'b1;
    if (start_immediate) begin
      trace_bank_d   = 1'b0;
      trace_offset_d = '0;
    end else if (evt_start_i && !immediate) begin
      trace_bank_d   = evt_ctx_i.parity;
      trace_offset_d = '0;
    end else if (trace_offset_q == LastOffset) begin
      trace_bank_d   = !trace_bank_q;
      trace_offset_d = '0;
    end
  end

  always_comb begin
    trace_on_d = trace_on_q;
    if (start_immediate || (evt_start_i && live_q)) trace_on_d = 1'b1;
    if (immediate_end || mark || abort) trace_on_d = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lead_q         <= '0;
      trace_on_q     <= 1'b0;
      trace_bank_q   <= 1'b0;
      trace_offset_q <= '0;
    end else begin
      lead_q <= {lead_q[LeadW-2:0], ctrl_i.arm && ctrl_i.mode == SpyModeImmediate};
      if (abort) lead_q <= '0;
      trace_on_q     <= trace_on_d;
      trace_bank_q   <= trace_bank_d;
      trace_offset_q <= trace_offset_d;
    end
  end

  // The frame window is one flop, so that at a reset edge the frame writes
  // see a single enable take its clear, never a mix of marked, busy and
  // aborted that opens the window.
  assign frames_open_d = !ctrl_i.arm && !abort && (marked_q || mark) && busy_q && !aborted_q &&
      !(immediate_end || fire);

  // CAPTURE STATUS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      live_q        <= 1'b0;
      marked_q      <= 1'b0;
      done_q        <= 1'b0;
      busy_q        <= 1'b0;
      aborted_q     <= 1'b0;
      late_q        <= 1'b0;
      bank_q        <= 1'b0;
      mode_q        <= SpyModeImmediate;
      trigger_bx_q  <= '0;
      mask_q        <= '0;
      captured_bx_q <= '0;
      landed_q      <= '0;
      dropped_q     <= '0;
      timer_q       <= '0;
      captured_q    <= 1'b0;
      frames_open_q <= 1'b0;
    end else begin
      captured_q    <= 1'b0;
      frames_open_q <= frames_open_d;
      if (timer_q != '0) timer_q <= timer_q - 1'b1;

      if (ctrl_i.arm) begin
        armed_q       <= 1'b1;
        live_q        <= ctrl_i.mode != SpyModeImmediate;
        marked_q      <= 1'b0;
        done_q        <= 1'b0;
        busy_q        <= 1'b1;
        aborted_q     <= 1'b0;
        late_q        <= 1'b0;
        bank_q        <= 1'b0;
        mode_q        <= ctrl_i.mode;
        trigger_bx_q  <= ctrl_i.bx;
        mask_q        <= ctrl_i.mask;
        captured_bx_q <= '0;
        landed_q      <= '0;
        dropped_q     <= '0;
      end else if (abort) begin
        armed_q   <= 1'b0;
        live_q    <= 1'b0;
        aborted_q <= 1'b1;
        timer_q   <= TimerW'(AbortCount - 2);
      end else begin
        if (mark) begin
          armed_q       <= 1'b0;
          live_q        <= 1'b0;
          marked_q      <= 1'b1;
          bank_q        <= mark_i.parity;
          captured_bx_q <= mark_i.bx;
          late_q        <= late_seen_q[mark_i.parity];
          timer_q       <= TimerW'(EndCount - 1);
        end

        if (immediate_end || (fire && !aborted_q)) begin
          armed_q    <= 1'b0;
          done_q     <= 1'b1;
          captured_q <= 1'b1;
        end
        if (immediate_end || fire) busy_q <= 1'b0;
      end

      // A frame's last word can meet the abort, and still lands.
      for (int lane = 0; lane < NumSpyLanes; lane++) begin
        if (frames_open_q && frame_i[lane].valid &&
            frame_i[lane].index == SpyFrameIndexW'(LaneWords[lane] - 1)) begin
          landed_q[lane]  <= 1'b1;
          dropped_q[lane] <= !frame_i[lane].written;
        end
      end
    end
  end

  // PLAYBACK GRID
  // The grid follows the timer's event starts until a cadence is played, and
  // then runs on its own. An enable seen while the timer hunts starts a grid
  // at once, with its decision in this cycle.
  logic                enable_q;
  logic [   GridW-1:0] phase_q;
  logic [   GridW-1:0] phase;
  logic [   GridW-1:0] timer_phase_q;
  logic [   GridW-1:0] timer_phase;
  logic                play_read_q;
  logic [SpyAddrW-1:0] read_word_q;  // link buffer read, played or accessed
  logic                play_stage_q;
  logic                source_q;
  logic                running;
  logic                own_start;
  logic                play;
  logic [     BxW-1:0] play_bx;
  logic [     BxW-1:0] event_next_bx_q;  // latest started event's crossing, advanced
  logic                decided_bank_q;
  logic                decided_rewrite_q;
  logic [     BxW-1:0] decided_bx_q;
  logic                bank_stage_q;
  logic                rewrite_q;
  logic [     BxW-1:0] play_bx_q;
  logic                status_bank_q;
  logic [     BxW-1:0] status_bx_q;
  logic                on_q;
  logic                ran_q;  // a cadence was in flight in the previous cycle
  logic [         1:0] first_q;  // phase 0 of a played cadence ahead
  logic                played_q;

  assign running = play_read_q || play_stage_q || source_q;
  // An enable that rises in the last played cycle belongs to that playback,
  // so it continues on the playback's grid rather than starting a new one.
  assign own_start = ctrl_i.play_enable && !enable_q && !locked_i && !running && !ran_q;

  // The timer's grid follows every event start, also those that fall while
  // playback runs on a grid of its own. A locked start after such a playback
  // must find the timer's latest phase 0, not the playback's.
  assign timer_phase = evt_start_i ? StartPhase : timer_phase_q;

  always_comb begin
    phase = phase_q;
    if (own_start) phase = DecisionPhase;
    else if (!running && locked_i) phase = timer_phase;
  end

  assign play = phase == DecisionPhase && ctrl_i.play_enable;

  always_comb begin
    if (own_start) play_bx = ctrl_i.play_bx;
    else if (play_read_q) play_bx = bx_advance(decided_bx_q);
    else play_bx = event_next_bx_q;
  end

  // PLAYBACK READS
  logic play_read_d;

  assign play_read_d = play || (play_read_q && read_word_q[OffsetW-1:0] != LastOffset);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q          <= 1'b0;
      event_next_bx_q   <= '0;
      phase_q           <= '0;
      timer_phase_q     <= '0;
      play_read_q       <= 1'b0;
      play_stage_q      <= 1'b0;
      source_q          <= 1'b0;
      decided_bank_q    <= 1'b0;
      decided_rewrite_q <= 1'b0;
      decided_bx_q      <= '0;
      bank_stage_q      <= 1'b0;
      rewrite_q         <= 1'b0;
      play_bx_q         <= '0;
      status_bank_q     <= 1'b0;
      status_bx_q       <= '0;
      on_q              <= 1'b0;
      ran_q             <= 1'b0;
      first_q           <= '0;
      played_q          <= 1'b0;
    end else begin
      enable_q        <= ctrl_i.play_enable;
      event_next_bx_q <= bx_advance(evt_ctx_i.bx);
      phase_q         <= (phase == LastPhase) ? '0 : phase + 1'b1;
      timer_phase_q   <= (timer_phase == LastPhase) ? '0 : timer_phase + 1'b1;
      play_read_q     <= play_read_d;
      play_stage_q    <= play_read_q;
      source_q        <= play_stage_q;

      if (play) begin
        decided_bank_q    <= ctrl_i.play_bank;
        decided_rewrite_q <= ctrl_i.play_rewrite;
        decided_bx_q      <= play_bx;
      end

      bank_stage_q  <= decided_bank_q;
      rewrite_q     <= decided_rewrite_q;
      play_bx_q     <= decided_bx_q;
      status_bank_q <= bank_stage_q;
      status_bx_q   <= play_bx_q;

      // ON without ENABLE, which the register block adds from its own flop
      on_q          <= play_read_d || play_read_q || play_stage_q;
      ran_q         <= running;
      first_q       <= {first_q[0], play};
      played_q      <= first_q[1];
    end
  end

  // ACCESS PORT
  // Reads sample the buffers in the cycle after the access pulse and return
  // SpyReadWaits - 1 cycles after it.
  localparam int unsigned ReadStages = SpyReadWaits - 2;

  logic                         held_write;
  logic                         word_write;
  logic                         access_link;
  logic        [ WordHalfW-1:0] held_q;
  logic                         reset_seen_n_q;  // rst_ni one edge late
  logic        [     Links-1:0] apb_write_q;
  logic        [     Links-1:0] apb_read_q;
  logic                         trace_write_q;
  logic        [  SpyAddrW-1:0] write_word_q;
  logic        [     WordW-1:0] apb_data_q;
  spy_flags_t                   apb_flags_q;
  logic        [           2:0] played_ago_q;  // source of the last three cycles, newest first
  logic        [ReadStages-1:0] read_pending_q;
  spy_buffer_e                  read_buffer_q;
  logic                         read_half_q;
  logic        [  SpyAddrW-1:0] frame_word_q;
  logic                         frame_read_a;
  logic                         frame_read_b;

  assign access_link = {1'b0, access_i.buffer} < 4'(Links);
  assign held_write  = access_i.write && access_link && !access_i.half;
  assign word_write  = access_i.write && access_link && access_i.half;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      apb_read_q     <= '0;
      trace_write_q  <= 1'b0;
      read_word_q    <= '0;
      played_ago_q   <= '0;
      read_pending_q <= '0;
      read_buffer_q  <= SpyBufLink0;
      read_half_q    <= 1'b0;
      frame_word_q   <= '0;
    end else begin
      played_ago_q  <= {played_ago_q[1:0], source_q};
      trace_write_q <= trace_on_d && !played_ago_q[1];

      for (int link = 0; link < Links; link++) begin
        apb_read_q[link] <= access_i.read && access_i.buffer == spy_buffer_e'(link);
      end

      // The played read doubles as the playback word pointer.
      if (play) begin
        read_word_q <= SpyAddrW'({ctrl_i.play_bank, OffsetW'(0)});
      end else if (play_read_q) begin
        read_word_q <= read_word_q + 1'b1;
      end else if (access_i.read && access_link) begin
        read_word_q <= access_i.word;
      end

      read_pending_q <= {read_pending_q[ReadStages-2:0], access_i.read};
      if (access_i.read) begin
        read_buffer_q <= access_i.buffer;
        read_half_q   <= access_i.half;
        frame_word_q  <= access_i.word;
      end
    end
  end

  // An accepted write lands in the link buffer whatever reset follows it, so
  // the write path has no reset. The held half is cleared one edge after
  // rst_ni is seen low, so that a high half accepted at the edge where rst_ni
  // falls still takes it.
  always_ff @(posedge clk_i) begin
    reset_seen_n_q <= rst_ni;

    if (!reset_seen_n_q) held_q <= '0;
    else if (held_write) held_q <= access_i.data;

    for (int link = 0; link < Links; link++) begin
      apb_write_q[link] <= word_write && access_i.buffer == spy_buffer_e'(link);
    end

    if (word_write) write_word_q <= access_i.word;
    else write_word_q <= SpyAddrW'({trace_bank_d, trace_offset_d});

    if (word_write) begin
      apb_data_q  <= {access_i.data, held_q};
      apb_flags_q <= access_i.flags;
    end
  end

  for (genvar link = 0; link < Links; link++) begin : g_link_ctrl
    assign link_ctrl_o[link].trace_write = trace_write_q;
    assign link_ctrl_o[link].apb_write   = apb_write_q[link];
    assign link_ctrl_o[link].write_word  = write_word_q;
    assign link_ctrl_o[link].apb_data    = apb_data_q;
    assign link_ctrl_o[link].apb_flags   = apb_flags_q;
    assign link_ctrl_o[link].play_read   = play_read_q;
    assign link_ctrl_o[link].apb_read    = apb_read_q[link];
    assign link_ctrl_o[link].read_word   = read_word_q;
    assign link_ctrl_o[link].rewrite     = rewrite_q;
    assign link_ctrl_o[link].play_bx     = play_bx_q;
  end

  // FRAME BUFFERS
  logic                frame_write_a;
  logic                frame_write_b;
  logic [SpyAddrW-1:0] frame_addr_a;
  logic [SpyAddrW-1:0] frame_addr_b;
  logic [   WordW-1:0] frame_data_a;
  logic [   WordW-1:0] frame_data_b;
  logic [   WordW-1:0] frame_rdata_a;
  logic [   WordW-1:0] frame_rdata_b;

  assign frame_write_a = frames_open_q && (frame_i[SpyLaneMain].valid || frame_i[SpyLaneJet].valid);
  assign frame_write_b = frames_open_q && (frame_i[SpyLanePup].valid || frame_i[SpyLaneTau].valid);
  assign frame_addr_a = frame_i[SpyLaneMain].valid ? SpyAddrW'(frame_i[SpyLaneMain].index) :
      SpyAddrW'(FrameSecond) + SpyAddrW'(frame_i[SpyLaneJet].index);
  assign frame_addr_b = frame_i[SpyLanePup].valid ? SpyAddrW'(frame_i[SpyLanePup].index) :
      SpyAddrW'(FrameSecond) + SpyAddrW'(frame_i[SpyLaneTau].index);
  assign frame_data_a = frame_i[SpyLaneMain].valid ? frame_i[SpyLaneMain].word :
      frame_i[SpyLaneJet].word;
  assign frame_data_b = frame_i[SpyLanePup].valid ? frame_i[SpyLanePup].word :
      frame_i[SpyLaneTau].word;

  assign frame_read_a = read_pending_q[0] && read_buffer_q == SpyBufFrameA;
  assign frame_read_b = read_pending_q[0] && read_buffer_q == SpyBufFrameB;

  gpf_ram_1r1w #(
      .Depth(Depth),
      .Width(WordW),
      .AddrW(RamAddrW)
  ) u_frame_a (
      .clk_i,
      .rst_ni,
      .we_i   (frame_write_a),
      .waddr_i(RamAddrW'(frame_addr_a)),
      .wdata_i(frame_data_a),
      .re_i   (frame_read_a),
      .raddr_i(RamAddrW'(frame_word_q)),
      .rdata_o(frame_rdata_a)
  );

  gpf_ram_1r1w #(
      .Depth(Depth),
      .Width(WordW),
      .AddrW(RamAddrW)
  ) u_frame_b (
      .clk_i,
      .rst_ni,
      .we_i   (frame_write_b),
      .waddr_i(RamAddrW'(frame_addr_b)),
      .wdata_i(frame_data_b),
      .re_i   (frame_read_b),
      .raddr_i(RamAddrW'(frame_word_q)),
      .rdata_o(frame_rdata_b)
  );

  // READ RETURN
  logic           [    WordW-1:0] frame_word;
  logic           [WordHalfW-1:0] frame_half_q;
  spy_link_read_t                 link_word;
  logic           [WordHalfW-1:0] link_half;
  logic                           read_link;

  assign frame_word = (read_buffer_q == SpyBufFrameA) ? frame_rdata_a : frame_rdata_b;
  assign read_link  = {1'b0, read_buffer_q} < 4'(Links);

  always_comb begin
    link_word = '0;
    for (int link = 0; link < Links; link++) begin
      if (read_buffer_q == spy_buffer_e'(link)) link_word = link_read_i[link];
    end
  end

  assign link_half = read_half_q ? link_word.data[WordW-1:WordHalfW] :
      link_word.data[WordHalfW-1:0];

  always_ff @(posedge clk_i) begin
    frame_half_q <= read_half_q ? frame_word[WordW-1:WordHalfW] : frame_word[WordHalfW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_o <= '0;
    end else begin
      read_o.valid <= read_pending_q[ReadStages-1];
      if (read_link) begin
        read_o.data  <= link_half;
        read_o.flags <= link_word.flags;
      end else begin
        read_o.data  <= frame_half_q;
        read_o.flags <= '0;
      end
    end
  end

  // COUNTS
  logic [Links-1:0] discarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) discarded_q <= '0;
    else discarded_q <= link_discard_i;
  end

  assign cnt_o.captured  = captured_q;
  assign cnt_o.played    = played_q;
  assign cnt_o.discarded = NumLinks'(discarded_q);

  // STATUS AND TRIGGER
  always_comb begin
    status_o             = '0;
    status_o.armed       = armed_q;
    status_o.marked      = marked_q;
    status_o.done        = done_q;
    status_o.busy        = busy_q;
    status_o.aborted     = aborted_q;
    status_o.late        = late_q;
    status_o.bank        = bank_q;
    status_o.mode        = mode_q;
    status_o.landed      = landed_q;
    status_o.dropped     = dropped_q;
    status_o.bx          = captured_bx_q;
    status_o.play_on     = on_q;
    status_o.play_source = source_q;
    status_o.play_bank   = status_bank_q;
    status_o.play_bx     = status_bx_q;
  end

  assign trigger_o.live = live_q;
  assign trigger_o.mode = mode_q;
  assign trigger_o.bx   = trigger_bx_q;
  assign trigger_o.mask = mask_q;

  // CHECKS
  // Written without implications, so that the proofs can read them.
`ifndef SYNTHESIS
  logic [        TimerW:0] mark_age_q;  // cycles since the accepted mark, saturating
  logic                    done_prev_q;
  logic                    live_prev_q;
  logic                    source_prev_q;
  logic [SpyReadWaits-2:0] read_age_q;
  logic                    done_rise;
  logic                    at_end_count;
  logic                    frame_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_prev_q   <= 1'b0;
      live_prev_q   <= 1'b0;
      source_prev_q <= 1'b0;
      read_age_q    <= '0;
    end else begin
      done_prev_q   <= done_q;
      live_prev_q   <= live_q;
      source_prev_q <= source_q;
      read_age_q    <= {read_age_q[SpyReadWaits-3:0], access_i.read};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mark_age_q <= '0;
    else if (mark) mark_age_q <= (TimerW + 1)'(1);
    else if (ctrl_i.arm) mark_age_q <= '0;
    else if (mark_age_q != '0 && mark_age_q != '1) mark_age_q <= mark_age_q + 1'b1;
  end

  assign done_rise = done_q && !done_prev_q && mode_q != SpyModeImmediate;
  assign at_end_count = marked_q && !aborted_q && mark_age_q == (TimerW + 1)'(EndCount);
  assign frame_any = frame_i[SpyLaneMain].valid || frame_i[SpyLanePup].valid ||
                     frame_i[SpyLaneJet].valid || frame_i[SpyLaneTau].valid;
`endif

  `GPF_ASSERT(ArmWhileIdle, !ctrl_i.arm || !busy_q)
  `GPF_ASSERT(FrameWindow, frames_open_q == (marked_q && busy_q && !aborted_q))
  `GPF_ASSERT(ArmWithoutStop, !(ctrl_i.arm && ctrl_i.stop))
  `GPF_ASSERT(MarkCarriesArmedBit, !mark_i.valid || armed_bit_q[mark_i.parity])
  `GPF_ASSERT(MarkWhileLive, !mark_i.valid || (live_prev_q && !marked_q))
  `GPF_ASSERT(MarkedEventMode, !mark || mode_q != SpyModeImmediate)
  `GPF_ASSERT(DoneAtEndCount, !done_rise || at_end_count)
  `GPF_ASSERT(EndCountGivesDone, !at_end_count || done_q)
  `GPF_ASSERT(BusyWhileArmed, !armed_q || busy_q)
  `GPF_ASSERT(LiveOnlyArmed, !live_q || (armed_q && mode_q != SpyModeImmediate))
  `GPF_ASSERT(TraceWhileCapturing, !trace_write_q || (busy_q && !aborted_q && !done_q))
  `GPF_ASSERT(TraceSkipsPlayed, !trace_write_q || !played_ago_q[2])
  `GPF_ASSERT(FrameWordsWhileMarked, !frame_any || (busy_q && (marked_q || aborted_q)))
  `GPF_ASSERT(FrameWriteWhileCapturing,
              !(frame_write_a || frame_write_b) || (marked_q && busy_q && !aborted_q && !done_q))
  `GPF_ASSERT(FrameAOneLane, !(frame_i[SpyLaneMain].valid && frame_i[SpyLaneJet].valid))
  `GPF_ASSERT(FrameBOneLane, !(frame_i[SpyLanePup].valid && frame_i[SpyLaneTau].valid))
  `GPF_ASSERT(LinkWritePortShared, !(trace_write_q && |apb_write_q))
  `GPF_ASSERT(LinkReadPortShared, !(play_read_q && |apb_read_q))
  `GPF_ASSERT(LinkReadsOutsidePlayback, !(|apb_read_q) || !on_q)
  `GPF_ASSERT(LinkWritesIdle, !(|apb_write_q) || (!on_q && !armed_q))
  `GPF_ASSERT(OneReadAtATime, !access_i.read || (read_age_q == '0 && !read_o.valid))
  `GPF_ASSERT(ReadReturns, read_o.valid == read_age_q[SpyReadWaits-2])
  `GPF_ASSERT(AccessReadOrWrite, !(access_i.read && access_i.write))
  `GPF_ASSERT(SourceAtPhaseZero, source_q == source_prev_q || phase_q == '0)
  `GPF_ASSERT(PlayOnlyWhenOn, !(play_read_q || source_q) || on_q)
  `GPF_ASSERT(DiscardOnlyPlayed, !(|link_discard_i) || source_prev_q)

`ifndef FORMAL
  // The formal tools do not take $isunknown.
  `GPF_ASSERT_KNOWN(ControlKnown, {ctrl_i.arm, ctrl_i.stop, ctrl_i.play_enable, access_i.read,
                                   access_i.write, mark_i.valid, evt_start_i, locked_i})
  `GPF_ASSERT_KNOWN(OutputsKnown, {status_o, read_o.valid, cnt_o, trigger_o.live})
`endif

endmodule
