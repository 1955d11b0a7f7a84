// Capture status, frame words, playback grid and buffer port commands against a model of the capture and playback rules, bound into gpf_spy.
module gpf_spy_checks
  import gpf_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Cadence = CadenceCycles,
    parameter int unsigned Depth = SpyDepth,
    parameter int unsigned BankStride = SpyBankStride,
    parameter int unsigned FrameSecond = SpyFrameSecond,
    parameter int unsigned MainWords = FrameWords,
    parameter int unsigned JetWords = JetFrameWords,
    parameter int unsigned TauWords = TauFrameWords,
    parameter int unsigned ImmediateWords = SpyImmediateWords,
    parameter int unsigned EndCount = SpyEndCycle - SpyMarkCycle,
    parameter int unsigned AbortCount = SpyAbortBusy
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             evt_start_i,
    input evt_ctx_t                         evt_ctx_i,
    input logic                             locked_i,
    input spy_ctrl_t                        ctrl_i,
    input spy_access_t                      access_i,
    input spy_status_t                      status_o,
    input spy_read_t                        read_o,
    input spy_cnt_t                         cnt_o,
    input spy_trigger_t                     trigger_o,
    input spy_mark_t                        mark_i,
    input spy_frame_t     [NumSpyLanes-1:0] frame_i,
    input spy_link_ctrl_t [      Links-1:0] link_ctrl_o,
    input spy_link_read_t [      Links-1:0] link_read_i,
    input logic           [      Links-1:0] link_discard_i
);

  `include "gpf_assert.svh"

  localparam int unsigned GridW = $clog2(Cadence);
  localparam int unsigned ImmediateCount = ImmediateWords + SpyTraceDelay;
  localparam int unsigned CountMax = (EndCount > AbortCount) ?
      ((EndCount > ImmediateCount) ? EndCount : ImmediateCount) :
      ((AbortCount > ImmediateCount) ? AbortCount : ImmediateCount);
  localparam int unsigned TimerCountW = $clog2(CountMax + 1);
  localparam int unsigned WordHalfW = 32;
  localparam int unsigned ReadDelay = SpyReadWaits - 1;  // access pulse to read_o.valid
  localparam logic [GridW-1:0] LastPhase = GridW'(Cadence - 1);
  localparam logic [GridW-1:0] DecisionPhase = GridW'(Cadence + 1 - SpyPlayLead);
  localparam logic [GridW-1:0] StartPhase = GridW'(PortToEvent);
  localparam int unsigned LaneWords[NumSpyLanes] = '{MainWords, MainWords, JetWords, TauWords};

  typedef logic [GridW-1:0] phase_t;

  `GPF_CHECK_RESET(check_rst_n)

  logic unused_ports;

  assign unused_ports = ^{evt_ctx_i.set, evt_ctx_i.commit, status_o.late, status_o.mode};

  function automatic phase_t next_phase(phase_t phase);
    return (phase == LastPhase) ? '0 : phase + 1'b1;
  endfunction

  function automatic logic [SpyAddrW-1:0] bank_word(logic bank, phase_t phase);
    return SpyAddrW'(32'(bank) * BankStride + 32'(phase));
  endfunction

  // CAPTURE MODEL
  // Status flops change at the edge that ends the strobe cycle, so a strobe
  // of an access in cycle C reads from C + 2. A stop counts only while BUSY is
  // 1 in the strobe cycle.
  logic                        armed_q;
  logic                        busy_q;
  logic                        marked_q;
  logic                        done_q;
  logic                        aborted_q;
  logic                        bank_q;
  logic      [        BxW-1:0] bx_q;
  spy_mode_e                   mode_q;
  logic      [        BxW-1:0] trigger_bx_q;
  logic      [   SpyMaskW-1:0] mask_q;
  logic      [TimerCountW-1:0] count_q;  // cycles left to the end of the capture or the abort
  logic      [NumSpyLanes-1:0] landed_q;
  logic      [NumSpyLanes-1:0] dropped_q;
  logic                        done_rise_q;
  logic                        stop;
  logic                        mark;
  logic                        frames_open;

  assign stop        = ctrl_i.stop && busy_q;
  assign mark        = mark_i.valid && armed_q && mode_q != SpyModeImmediate && !stop;
  assign frames_open = marked_q && !aborted_q && !done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b0;
      busy_q       <= 1'b0;
      marked_q     <= 1'b0;
      done_q       <= 1'b0;
      aborted_q    <= 1'b0;
      bank_q       <= 1'b0;
      bx_q         <= '0;
      mode_q       <= SpyModeImmediate;
      trigger_bx_q <= '0;
      mask_q       <= '0;
      count_q      <= '0;
      landed_q     <= '0;
      dropped_q    <= '0;
      done_rise_q  <= 1'b0;
    end else begin
      done_rise_q <= 1'b0;
      if (ctrl_i.arm) begin
        armed_q      <= 1'b1;
        busy_q       <= 1'b1;
        marked_q     <= 1'b0;
        done_q       <= 1'b0;
        aborted_q    <= 1'b0;
        bank_q       <= 1'b0;
        bx_q         <= '0;
        mode_q       <= ctrl_i.mode;
        trigger_bx_q <= ctrl_i.bx;
        mask_q       <= ctrl_i.mask;
        landed_q     <= '0;
        dropped_q    <= '0;
        count_q      <= (ctrl_i.mode == SpyModeImmediate) ? TimerCountW'(ImmediateCount - 1) : '0;
      end else if (stop) begin
        armed_q   <= 1'b0;
        aborted_q <= 1'b1;
        count_q   <= TimerCountW'(AbortCount - 2);
      end else begin
        if (count_q != '0) count_q <= count_q - 1'b1;
        if (mark) begin
          armed_q  <= 1'b0;
          marked_q <= 1'b1;
          bank_q   <= mark_i.parity;
          bx_q     <= mark_i.bx;
          count_q  <= TimerCountW'(EndCount - 1);
        end
        if (count_q == TimerCountW'(1)) begin
          armed_q <= 1'b0;
          busy_q  <= 1'b0;
          if (!aborted_q) begin
            done_q      <= 1'b1;
            done_rise_q <= 1'b1;
          end
        end
      end

      for (int lane = 0; lane < NumSpyLanes; lane++) begin
        if (frames_open && frame_i[lane].valid &&
            32'(frame_i[lane].index) == LaneWords[lane] - 1) begin
          landed_q[lane]  <= 1'b1;
          dropped_q[lane] <= !frame_i[lane].written;
        end
      end
    end
  end

  // ARMED BIT OF EACH EVENT
  // An event carries the armed bit when ARMED reads 1 in its evt_start cycle
  // in an event mode. A mark is accepted only for such an event, with ARMED
  // still 1 in the cycle before the mark.
  logic [1:0] carried_q;
  logic       armed_prev_q;
  logic       mark_ok_q;
  logic       marked_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carried_q     <= '0;
      armed_prev_q  <= 1'b0;
      mark_ok_q     <= 1'b0;
      marked_prev_q <= 1'b0;
    end else begin
      if (evt_start_i) begin
        carried_q[evt_ctx_i.parity] <= status_o.armed && mode_q != SpyModeImmediate;
      end
      armed_prev_q  <= status_o.armed;
      mark_ok_q     <= mark_i.valid && carried_q[mark_i.parity] && armed_prev_q && status_o.armed;
      marked_prev_q <= status_o.marked;
    end
  end

  // FRAME BUFFERS
  // A copy of both frame buffers, written with every frame word that the
  // capture takes. Words never written by a capture are not compared.
  localparam int unsigned NumFrameBuffers = 2;

  logic [NumFrameBuffers-1:0][Depth-1:0][WordW-1:0] frame_words_q;
  logic [NumFrameBuffers-1:0][Depth-1:0]            frame_known_q;

  initial frame_known_q = '0;

  function automatic int unsigned lane_buffer(int unsigned lane);
    return (lane == SpyLanePup || lane == SpyLaneTau) ? 1 : 0;
  endfunction

  function automatic int unsigned lane_base(int unsigned lane);
    return (lane == SpyLaneJet || lane == SpyLaneTau) ? FrameSecond : 0;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && frames_open) begin
      for (int lane = 0; lane < NumSpyLanes; lane++) begin
        if (frame_i[lane].valid && 32'(frame_i[lane].index) < LaneWords[lane]) begin
          frame_words_q[lane_buffer(
              lane
          )][lane_base(
              lane
          )+32'(frame_i[lane].index)] <= frame_i[lane].word;
          frame_known_q[lane_buffer(lane)][lane_base(lane)+32'(frame_i[lane].index)] <= 1'b1;
        end
      end
    end
  end

  // ACCESS PORT
  // A read samples the buffer in the cycle after its pulse and returns
  // ReadDelay cycles after the pulse. A link read is made through the link
  // buffer's port, whose word comes back two cycles after the port read.
  logic           [  ReadDelay:1] read_q;  // index i: pulse i cycles back
  spy_buffer_e    [  ReadDelay:1] read_buffer_q;
  logic           [  ReadDelay:1] read_half_q;
  logic           [ SpyAddrW-1:0] read_word_q;  // word of the pulse one cycle back
  logic                           frame_known_read_q;
  logic           [    WordW-1:0] frame_expect_q;
  logic                           link_known_q;
  spy_link_read_t                 link_expect_q;
  logic           [WordHalfW-1:0] held_q;
  logic                           write_q;
  spy_buffer_e                    write_buffer_q;
  logic           [ SpyAddrW-1:0] write_word_q;
  logic           [WordHalfW-1:0] write_data_q;
  spy_flags_t                     write_flags_q;
  logic           [WordHalfW-1:0] write_held_q;
  logic                           frame_read;
  logic                           frame_buffer;

  assign frame_read = read_q[1] && (read_buffer_q[1] == SpyBufFrameA ||
                                    read_buffer_q[1] == SpyBufFrameB);
  assign frame_buffer = read_buffer_q[1] == SpyBufFrameB;

  // Cleared at a clock edge, as the unit's read pulses are.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) read_q <= '0;
    else read_q <= {read_q[ReadDelay-1:1], access_i.read};
  end

  // A write pulse reaches the buffer also in reset. Reset clears the held half
  // one edge after it is seen, so a high half accepted at that edge still
  // takes it.
  logic reset_seen_n_q;

  always_ff @(posedge clk_i) begin
    reset_seen_n_q <= rst_ni;
    if (!reset_seen_n_q) begin
      held_q <= '0;
    end else if (access_i.write && 32'(access_i.buffer) < Links && !access_i.half) begin
      held_q <= access_i.data;
    end
    write_q <= access_i.write && 32'(access_i.buffer) < Links && access_i.half;
  end

  always_ff @(posedge clk_i) begin
    read_buffer_q <= {read_buffer_q[ReadDelay-1:1], access_i.buffer};
    read_half_q   <= {read_half_q[ReadDelay-1:1], access_i.half};
    read_word_q   <= access_i.word;
    if (frame_read) begin
      frame_known_read_q <= 32'(read_word_q) < Depth && frame_known_q[frame_buffer][read_word_q];
      frame_expect_q <= frame_words_q[frame_buffer][read_word_q];
    end
    link_known_q  <= 1'b0;
    link_expect_q <= '0;
    for (int link = 0; link < Links; link++) begin
      if (read_q[ReadDelay-1] && read_buffer_q[ReadDelay-1] == spy_buffer_e'(link)) begin
        link_known_q  <= 1'b1;
        link_expect_q <= link_read_i[link];
      end
    end
    write_buffer_q <= access_i.buffer;
    write_word_q   <= access_i.word;
    write_data_q   <= access_i.data;
    write_flags_q  <= access_i.flags;
    write_held_q   <= held_q;
  end

  logic                 read_frame_due;
  logic [WordHalfW-1:0] frame_half;
  logic [WordHalfW-1:0] link_half;

  assign read_frame_due = read_q[ReadDelay] && (read_buffer_q[ReadDelay] == SpyBufFrameA ||
                                                read_buffer_q[ReadDelay] == SpyBufFrameB);
  assign frame_half = read_half_q[ReadDelay] ? frame_expect_q[WordW-1:WordHalfW] :
      frame_expect_q[WordHalfW-1:0];
  assign link_half = read_half_q[ReadDelay] ? link_expect_q.data[WordW-1:WordHalfW] :
      link_expect_q.data[WordHalfW-1:0];

  // Port commands expected from the access pulses. They are checked in reset
  // too, where a write accepted before it still reaches the buffer, but only
  // from the third cycle after the first reset edge, because the words formed
  // at the first two edges take a held half from the random start.
  logic link_commands_ok;
  logic [1:0] commands_checked_q;

  initial commands_checked_q = '0;

  always @(posedge clk_i) commands_checked_q <= {commands_checked_q[0], gpf_reset_seen};

  always_comb begin
    link_commands_ok = 1'b1;
    for (int link = 0; link < Links; link++) begin
      logic read_here;
      logic write_here;
      read_here  = read_q[1] && read_buffer_q[1] == spy_buffer_e'(link);
      write_here = write_q && write_buffer_q == spy_buffer_e'(link);
      if (link_ctrl_o[link].apb_read != read_here) link_commands_ok = 1'b0;
      if (read_here && link_ctrl_o[link].read_word != read_word_q) link_commands_ok = 1'b0;
      if (link_ctrl_o[link].apb_write != write_here) link_commands_ok = 1'b0;
      if (write_here && (link_ctrl_o[link].write_word != write_word_q ||
                         link_ctrl_o[link].apb_data != {write_data_q, write_held_q} ||
                         link_ctrl_o[link].apb_flags != write_flags_q)) begin
        link_commands_ok = 1'b0;
      end
    end
  end

  // PLAYBACK MODEL
  // The timer's grid has port phase 2 in every evt_start cycle. A played
  // cadence is decided three cycles before its phase 0, on the played grid
  // while playback runs and on a grid of its own for an enable seen while the
  // timer hunts. Otherwise it is decided on the timer's grid while locked,
  // and on the grid last followed while the timer hunts. An enable seen after
  // a decision that stops playback, and up to the cycle after its last word,
  // waits for the first decision after that cadence. Words are read two
  // cycles ahead of the cycle that plays them.
  logic                      enable_q;
  logic                      grid_seen_q;  // an event has started since reset
  phase_t                    timer_phase_q;
  phase_t                    timer_phase;
  logic   [BxW-1:0]          event_bx_q;
  logic                      read_active_q;  // a played word is read in this cycle
  phase_t                    read_phase_q;
  logic                      read_bank_q;
  logic                      read_rewrite_q;
  logic   [BxW-1:0]          read_bx_q;
  logic   [    1:0]          stage_active_q;  // the reads of the two previous cycles
  phase_t [    1:0]          stage_phase_q;
  logic   [    1:0]          stage_bank_q;
  logic                      stage_rewrite_q;
  logic   [    1:0][BxW-1:0] stage_bx_q;
  logic                      running;
  logic                      kept;  // the played grid decides the next cadence
  logic                      ending_q;  // the last word of a stopped cadence played last cycle
  logic                      stopping;
  logic                      played_once_q;
  phase_t                    follow_phase_q;
  phase_t                    wait_phase;
  phase_t                    play_phase;
  phase_t                    grid_phase;
  logic                      own_start;
  logic                      decision;
  logic                      play;
  logic   [BxW-1:0]          play_bx;
  logic                      source;
  phase_t                    source_phase;
  logic                      on;
  logic                      status_bank_q;
  logic   [BxW-1:0]          status_bx_q;
  logic                      status_bank;
  logic   [BxW-1:0]          status_bx;
  logic                      counted_q;  // the cadence in play has been counted

  assign timer_phase = evt_start_i ? StartPhase : next_phase(timer_phase_q);
  assign source = stage_active_q[1];
  assign source_phase = stage_phase_q[1];
  assign running = read_active_q || source;
  assign kept = read_active_q || (source && source_phase <= DecisionPhase);
  assign stopping = (running && !kept) || ending_q;
  assign own_start = ctrl_i.play_enable && !enable_q && !locked_i && !kept && !stopping;
  assign wait_phase = locked_i ? timer_phase : follow_phase_q;
  assign play_phase = source ? source_phase : GridW'((32'(read_phase_q) + Cadence - 2) % Cadence);

  always_comb begin
    if (running) grid_phase = play_phase;
    else if (own_start) grid_phase = DecisionPhase;
    else grid_phase = wait_phase;
  end

  always_comb begin
    decision = 1'b0;
    play_bx  = bx_advance(event_bx_q);
    if (kept) begin
      decision = source && source_phase == DecisionPhase;
      play_bx  = bx_advance(stage_bx_q[1]);
    end else if (running) begin
      decision = 1'b0;
    end else if (own_start) begin
      decision = 1'b1;
      play_bx  = ctrl_i.play_bx;
    end else if (grid_seen_q || evt_start_i || played_once_q) begin
      decision = wait_phase == DecisionPhase;
    end
  end

  assign play = decision && ctrl_i.play_enable;
  assign on = ctrl_i.play_enable || play || running;
  assign status_bank = (source && source_phase == '0) ? stage_bank_q[1] : status_bank_q;
  assign status_bx = (source && source_phase == '0) ? stage_bx_q[1] : status_bx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      ending_q        <= 1'b0;
      played_once_q   <= 1'b0;
      follow_phase_q  <= '0;
      grid_seen_q     <= 1'b0;
      timer_phase_q   <= '0;
      event_bx_q      <= '0;
      read_active_q   <= 1'b0;
      read_phase_q    <= '0;
      read_bank_q     <= 1'b0;
      read_rewrite_q  <= 1'b0;
      read_bx_q       <= '0;
      stage_active_q  <= '0;
      stage_phase_q   <= '0;
      stage_bank_q    <= '0;
      stage_rewrite_q <= 1'b0;
      stage_bx_q      <= '0;
      status_bank_q   <= 1'b0;
      status_bx_q     <= '0;
      counted_q       <= 1'b0;
    end else begin
      enable_q       <= ctrl_i.play_enable;
      ending_q       <= source && source_phase == LastPhase && !read_active_q;
      played_once_q  <= played_once_q || source;
      follow_phase_q <= next_phase(grid_phase);
      grid_seen_q    <= grid_seen_q || evt_start_i;
      timer_phase_q  <= timer_phase;
      if (evt_start_i) event_bx_q <= evt_ctx_i.bx;

      if (play) begin
        read_active_q  <= 1'b1;
        read_phase_q   <= '0;
        read_bank_q    <= ctrl_i.play_bank;
        read_rewrite_q <= ctrl_i.play_rewrite;
        read_bx_q      <= play_bx;
      end else begin
        read_active_q <= read_active_q && read_phase_q != LastPhase;
        read_phase_q  <= next_phase(read_phase_q);
      end

      stage_active_q  <= {stage_active_q[0], read_active_q};
      stage_phase_q   <= {stage_phase_q[0], read_phase_q};
      stage_bank_q    <= {stage_bank_q[0], read_bank_q};
      stage_rewrite_q <= read_rewrite_q;
      stage_bx_q      <= {stage_bx_q[0], read_bx_q};

      status_bank_q   <= status_bank;
      status_bx_q     <= status_bx;
      if (source && source_phase == '0) counted_q <= cnt_o.played;
      else if (cnt_o.played) counted_q <= 1'b1;
    end
  end

  // PROPERTY TERMS
  logic source_prev_q;
  logic cadence_end_q;  // the previous cycle played the last phase of a cadence
  logic reads_ok;
  logic played_count_ok;
  logic [Links-1:0] discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_prev_q <= 1'b0;
      cadence_end_q <= 1'b0;
      discard_q     <= '0;
    end else begin
      source_prev_q <= status_o.play_source;
      cadence_end_q <= source && source_phase == LastPhase;
      discard_q     <= link_discard_i;
    end
  end


  always_comb begin
    reads_ok = 1'b1;
    for (int link = 0; link < Links; link++) begin
      if (link_ctrl_o[link].play_read != read_active_q) reads_ok = 1'b0;
      if (read_active_q && link_ctrl_o[link].read_word != bank_word(
              read_bank_q, read_phase_q
          )) begin
        reads_ok = 1'b0;
      end
      if (stage_active_q[0] && (link_ctrl_o[link].rewrite != stage_rewrite_q ||
                                link_ctrl_o[link].play_bx != stage_bx_q[0])) begin
        reads_ok = 1'b0;
      end
    end
  end

  assign played_count_ok = !cnt_o.played || (source && (source_phase == '0 || !counted_q));

  logic trace_apart;

  always_comb begin
    trace_apart = 1'b1;
    for (int link = 0; link < Links; link++) begin
      if (link_ctrl_o[link].trace_write && link_ctrl_o[link].apb_write) trace_apart = 1'b0;
    end
  end

  // ASSERTIONS
  // Capture status
  `GPF_ASSERT(CaptureArmed, status_o.armed == armed_q, clk_i, check_rst_n)
  `GPF_ASSERT(CaptureBusy, status_o.busy == busy_q, clk_i, check_rst_n)
  `GPF_ASSERT(CaptureMarked, status_o.marked == marked_q, clk_i, check_rst_n)
  `GPF_ASSERT(CaptureDone, status_o.done == done_q, clk_i, check_rst_n)
  `GPF_ASSERT(CaptureAborted, status_o.aborted == aborted_q, clk_i, check_rst_n)
  `GPF_ASSERT(CaptureEvent, status_o.bank == bank_q && status_o.bx == bx_q, clk_i, check_rst_n)
  `GPF_ASSERT(CaptureLanes, status_o.landed == landed_q && status_o.dropped == dropped_q, clk_i,
              check_rst_n)
  `GPF_ASSERT(CapturesCounted, cnt_o.captured == done_rise_q, clk_i, check_rst_n)
  `GPF_ASSERT(TriggerLive, trigger_o.live == (armed_q && mode_q != SpyModeImmediate), clk_i,
              check_rst_n)
  `GPF_ASSERT(
      TriggerTakenAtArm,
      !trigger_o.live || (trigger_o.mode == mode_q && trigger_o.bx == trigger_bx_q && trigger_o.mask == mask_q),
      clk_i, check_rst_n)
  `GPF_ASSERT(MarkOnlyArmedEvent, !status_o.marked || marked_prev_q || mark_ok_q, clk_i,
              check_rst_n)

  // Frame words and buffer accesses
  `GPF_ASSERT(FrameWordRead, !read_frame_due || !frame_known_read_q || read_o.data == frame_half,
              clk_i, check_rst_n)
  `GPF_ASSERT(
      LinkWordRead,
      !read_q[ReadDelay] || read_frame_due || !link_known_q || (read_o.data == link_half && read_o.flags == link_expect_q.flags),
      clk_i, check_rst_n)
  `GPF_ASSERT(FrameFlagsZero, !read_frame_due || read_o.flags == '0, clk_i, check_rst_n)
  `GPF_ASSERT(ReadOnTime, read_o.valid == read_q[ReadDelay], clk_i, check_rst_n)
  `GPF_ASSERT(LinkCommands, link_commands_ok, clk_i, commands_checked_q[1])
  `GPF_ASSERT(TraceApartFromAccess, trace_apart, clk_i, check_rst_n)

  // Playback
  `GPF_ASSERT(SourceOnGrid, status_o.play_source == source, clk_i, check_rst_n)
  `GPF_ASSERT(
      SourceAtCadenceStart,
      status_o.play_source == source_prev_q || (source && source_phase == '0) || cadence_end_q,
      clk_i, check_rst_n)
  `GPF_ASSERT(PlayReads, reads_ok, clk_i, check_rst_n)
  `GPF_ASSERT(PlayOn, (ctrl_i.play_enable || status_o.play_on) == on, clk_i, check_rst_n)
  `GPF_ASSERT(PlayStatus, status_o.play_bank == status_bank && status_o.play_bx == status_bx,
              clk_i, check_rst_n)
  `GPF_ASSERT(PlayedCounted, played_count_ok, clk_i, check_rst_n)
  `GPF_ASSERT(CadenceCounted, !(source && source_phase == LastPhase) || counted_q || cnt_o.played,
              clk_i, check_rst_n)
  `GPF_ASSERT(DiscardsCounted, cnt_o.discarded == NumLinks'(discard_q), clk_i, check_rst_n)

endmodule

// verilator lint_off DECLFILENAME
// Played words, access reads and the source mux of a link buffer against a copy of its words, bound into gpf_spy_link.
module gpf_spy_link_checks
  import gpf_pkg::*;
#(
    parameter int unsigned Cadence = CadenceCycles,
    parameter int unsigned Depth = SpyDepth,
    parameter int unsigned BankStride = SpyBankStride
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic           [WordW-1:0] port_tdata_i,
    input logic                       port_tvalid_i,
    input logic                       port_tlast_i,
    input logic                       port_tuser_i,
    input logic                       port_tready_i,
    input logic           [WordW-1:0] rx_tdata_o,
    input logic                       rx_tvalid_o,
    input logic                       rx_tlast_o,
    input logic                       rx_tuser_o,
    input spy_beat_t                  beat_i,
    input spy_link_ctrl_t             ctrl_i,
    input spy_link_read_t             read_o,
    input logic                       discard_o
);

  `include "gpf_assert.svh"

  localparam int unsigned OffsetW = $clog2(BankStride);

  `GPF_CHECK_RESET(check_rst_n)

  function automatic logic has_flags(logic [SpyAddrW-1:0] word);
    return {1'b0, word[OffsetW-1:0]} < (OffsetW + 1)'(Cadence);
  endfunction

  // COPY OF THE BUFFER
  // Words and flags survive reset, as in the buffer. A word is compared only
  // once it has been written after the first reset, because from a random
  // start the control flops can write before any reset.
  spy_beat_t             beat_q;
  spy_beat_t             write_beat;
  logic                  write;
  spy_beat_t [Depth-1:0] words_q;
  logic      [Depth-1:0] known_q;

  initial known_q = '0;

  assign write = ctrl_i.trace_write || ctrl_i.apb_write;
  assign write_beat = ctrl_i.apb_write ? {ctrl_i.apb_flags, ctrl_i.apb_data} : beat_q;

  always @(posedge clk_i) begin
    beat_q <= beat_i;
    if (gpf_reset_seen && write && 32'(ctrl_i.write_word) < Depth) begin
      words_q[ctrl_i.write_word].data  <= write_beat.data;
      words_q[ctrl_i.write_word].flags <= has_flags(ctrl_i.write_word) ? write_beat.flags : '0;
      known_q[ctrl_i.write_word]       <= 1'b1;
    end
  end

  // READ PIPELINE
  // The word is taken as the buffer holds it in the read cycle, and the
  // crossing number of a played tuser beat is rewritten one cycle later.
  logic      [1:0] play_q;
  logic      [1:0] access_q;
  logic      [1:0] known_read_q;
  spy_beat_t [1:0] expect_q;
  logic            played_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_q         <= '0;
      access_q       <= '0;
      played_taken_q <= 1'b0;
    end else begin
      play_q         <= {play_q[0], ctrl_i.play_read};
      access_q       <= {access_q[0], ctrl_i.apb_read};
      played_taken_q <= play_q[1] && port_tvalid_i && port_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (32'(ctrl_i.read_word) < Depth) begin
      known_read_q[0] <= known_q[ctrl_i.read_word];
      expect_q[0]     <= words_q[ctrl_i.read_word];
    end else begin
      known_read_q[0] <= 1'b0;
    end
    known_read_q[1] <= known_read_q[0];
    expect_q[1]     <= expect_q[0];
    if (play_q[0] && ctrl_i.rewrite && expect_q[0].flags.user) begin
      expect_q[1].data[BxW-1:0] <= ctrl_i.play_bx;
    end
  end

  // PROPERTY TERMS
  spy_beat_t rx_beat;
  spy_beat_t port_beat;

  assign rx_beat.flags.last    = rx_tlast_o;
  assign rx_beat.flags.user    = rx_tuser_o;
  assign rx_beat.flags.taken   = rx_tvalid_o;
  assign rx_beat.data          = rx_tdata_o;
  assign port_beat.flags.last  = port_tlast_i;
  assign port_beat.flags.user  = port_tuser_i;
  assign port_beat.flags.taken = port_tvalid_i;
  assign port_beat.data        = port_tdata_i;

  // ASSERTIONS
  `GPF_ASSERT(PlayedWord, !play_q[1] || !known_read_q[1] || rx_beat == expect_q[1], clk_i,
              check_rst_n)
  `GPF_ASSERT(PortPassed, play_q[1] || rx_beat == port_beat, clk_i, check_rst_n)
  `GPF_ASSERT(AccessWord,
              !access_q[1] || !known_read_q[1] || read_o == spy_link_read_t'(expect_q[1]), clk_i,
              check_rst_n)
  `GPF_ASSERT(DiscardOnPlayedBeat, discard_o == played_taken_q, clk_i, check_rst_n)

endmodule

bind gpf_spy gpf_spy_checks #(
    .Links         (Links),
    .Cadence       (Cadence),
    .Depth         (Depth),
    .BankStride    (BankStride),
    .FrameSecond   (FrameSecond),
    .MainWords     (MainWords),
    .JetWords      (JetWords),
    .TauWords      (TauWords),
    .ImmediateWords(ImmediateWords),
    .EndCount      (EndCount),
    .AbortCount    (AbortCount)
) u_checks (.*);

bind gpf_spy_link gpf_spy_link_checks #(
    .Cadence   (Cadence),
    .Depth     (Depth),
    .BankStride(BankStride)
) u_checks (.*);
