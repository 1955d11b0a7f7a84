// Capture and playback registers of the register block, with the SPY_DATA access sequence.
module gpf_regs_spy
  import gpf_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic        [11:0] paddr_i,
    input  logic               pwrite_i,
    input  logic        [31:0] pwdata_i,
    input  logic        [ 3:0] pstrb_i,
    input  logic               access_i,      // access cycle with pready_o high
    input  logic               write_ok_i,    // accepted write in this cycle
    input  logic               read_slot_i,   // a waited read can be requested in this cycle
    input  logic        [31:0] merged_i,      // strobed bytes of pwdata_i over the register
    output logic               hit_o,         // paddr_i is a capture or playback word
    output logic               read_only_o,
    output logic               refuse_o,
    output logic        [31:0] rdata_o,
    output logic               hold_o,        // pready_o low in the next cycle
    output logic               waiting_o,     // a SPY_DATA read waits in this cycle
    output spy_ctrl_t          spy_ctrl_o,
    output spy_access_t        spy_access_o,
    input  spy_status_t        spy_status_i,
    input  spy_read_t          spy_read_i
);

  `include "gpf_assert.svh"

  // ADDRESS MAP
  localparam logic [3:0] PageSpy = 4'h8;
  localparam logic [5:0] WordCaptureCtrl = 6'h00;
  localparam logic [5:0] WordCaptureBx = 6'h01;
  localparam logic [5:0] WordCaptureMask = 6'h02;
  localparam logic [5:0] WordCaptureStatus = 6'h03;
  localparam logic [5:0] WordPlaybackCtrl = 6'h04;
  localparam logic [5:0] WordPlaybackBx = 6'h05;
  localparam logic [5:0] WordPlaybackStatus = 6'h06;
  localparam logic [5:0] WordSpyAddr = 6'h08;
  localparam logic [5:0] WordSpyData = 6'h09;
  localparam logic [5:0] WordSpyFlags = 6'h0A;

  localparam int unsigned SpyBufferW = $bits(spy_buffer_e);
  localparam int unsigned SpyStepW = SpyAddrW + 1;  // {WORD, HALF}
  localparam int unsigned CtrlByte = 0;  // byte lane of ARM and ABORT
  localparam int unsigned BufferByte = 1;  // byte lane of BUFFER

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [25:0] zero_high;
    spy_mode_e   mode;
    logic [1:0]  zero_low;
    logic        abort_capture;
    logic        arm;
  } capture_ctrl_word_t;

  typedef struct packed {
    logic [BxW-1:0]         bx;
    logic [NumSpyLanes-1:0] dropped;
    logic [NumSpyLanes-1:0] landed;
    logic [1:0]             zero_high;
    spy_mode_e              mode;
    logic                   zero_low;
    logic                   bank;
    logic                   late;
    logic                   aborted;
    logic                   busy;
    logic                   done;
    logic                   marked;
    logic                   armed;
  } capture_status_word_t;

  typedef struct packed {
    logic [28:0] zero;
    logic        rewrite;
    logic        bank;
    logic        enable;
  } playback_ctrl_word_t;

  typedef struct packed {
    logic [3:0]     zero_high;
    logic [BxW-1:0] bx;
    logic [12:0]    zero_low;
    logic           bank;
    logic           source;
    logic           on;
  } playback_status_word_t;

  typedef struct packed {
    logic [20:0]           zero;
    logic [SpyBufferW-1:0] buffer;
    logic [SpyAddrW-1:0]   word;
    logic                  half;
  } spy_addr_word_t;

  localparam bit LayoutsFit = $bits(
      capture_ctrl_word_t
  ) == 32 && $bits(
      capture_status_word_t
  ) == 32 && $bits(
      playback_ctrl_word_t
  ) == 32 && $bits(
      playback_status_word_t
  ) == 32 && $bits(
      spy_addr_word_t
  ) == 32;

  logic [3:0] page;
  logic [5:0] word;
  logic ctrl_select;
  logic data_select;
  logic addr_select;
  logic flags_select;

  capture_ctrl_word_t ctrl_written;
  playback_ctrl_word_t play_written;
  spy_addr_word_t addr_written;
  capture_ctrl_word_t ctrl_data;
  spy_addr_word_t addr_data;
  logic [SpyBufferW-1:0] buffer_written;
  capture_status_word_t capture_status;
  playback_status_word_t playback_status;
  logic arm_written;
  logic abort_written;

  spy_mode_e mode_q;
  logic [BxW-1:0] capture_bx_q;
  logic [SpyMaskW-1:0] capture_mask_q;
  logic play_enable_q;
  logic play_bank_q;
  logic play_rewrite_q;
  logic [BxW-1:0] play_bx_q;
  logic arm_d;
  logic arm_q;
  logic stop_d;
  logic stop_q;

  spy_buffer_e buffer_q;
  logic [SpyBufferW+SpyStepW-1:0] place;  // {BUFFER, WORD, HALF}
  logic [SpyStepW-1:0] step_q;  // {WORD, HALF}
  spy_flags_t flags_q;
  logic link_buffer;
  logic read_request;
  logic read_done;
  logic data_write;
  logic [SpyReadWaits-1:0] wait_q;  // bit k in access cycle k of an accepted read
  logic last_q;  // the sixth access cycle, which returns the data
  logic [SpyReadWaits:0] read_stages;
  spy_access_t access_d;
  spy_access_t access_q;
  logic read_q;  // spy_access_o.read, the one reset field

  logic unused_bits;

  assign unused_bits = ^{
    paddr_i[1:0],
    pstrb_i[3:2],
    ctrl_written.zero_high,
    ctrl_written.zero_low,
    ctrl_written.abort_capture,
    ctrl_written.arm,
    play_written.zero,
    addr_written.zero,
    ctrl_data.zero_high,
    ctrl_data.mode,
    ctrl_data.zero_low,
    addr_data.zero,
    addr_data.word,
    addr_data.half
  };

  // DECODE
  assign page = paddr_i[11:8];
  assign word = paddr_i[7:2];
  assign ctrl_select = (page == PageSpy) && (word == WordCaptureCtrl);
  assign data_select = (page == PageSpy) && (word == WordSpyData);
  assign addr_select = (page == PageSpy) && (word == WordSpyAddr);
  assign flags_select = (page == PageSpy) && (word == WordSpyFlags);

  assign hit_o = (page == PageSpy) && (word inside {[WordCaptureCtrl : WordPlaybackStatus],
                                                    [WordSpyAddr : WordSpyFlags]});
  assign read_only_o = (page == PageSpy)
                       && (word == WordCaptureStatus || word == WordPlaybackStatus);

  assign ctrl_written = merged_i;
  assign play_written = merged_i;
  assign addr_written = merged_i;

  // The refusals take the strobed bytes straight from the bus, apart from the
  // read multiplexer, to keep the pslverr_o path short.
  assign ctrl_data = pwdata_i;
  assign addr_data = pwdata_i;
  assign arm_written = pstrb_i[CtrlByte] & ctrl_data.arm;
  assign abort_written = pstrb_i[CtrlByte] & ctrl_data.abort_capture;
  assign buffer_written = pstrb_i[BufferByte] ? addr_data.buffer : buffer_q;
  assign link_buffer = buffer_q inside {[SpyBufLink0 : SpyBufLink3]};

  // PLAYBACK ON
  // gpf_spy gives only the cadences in flight, and ENABLE is taken from its
  // own flop here, so ON follows a PLAYBACK_CTRL write in the next cycle,
  // which can be the setup cycle of a read.
  logic play_on;

  assign play_on = play_enable_q | spy_status_i.play_on;

  // REFUSALS
  // A SPY_DATA read is refused when it reaches its access phase without the
  // wait, so its pslverr_o and the request decision cannot disagree.
  always_comb begin
    refuse_o = 1'b0;
    if (data_select && !pwrite_i) refuse_o = !last_q;
    if (data_select && pwrite_i) begin
      refuse_o = !link_buffer | play_on | spy_status_i.armed;
    end
    if (addr_select && pwrite_i) begin
      refuse_o = !(buffer_written inside {[SpyBufLink0 : SpyBufFrameB]});
    end
    if (ctrl_select && pwrite_i) refuse_o = arm_written & !abort_written & spy_status_i.busy;
  end

  // READ
  assign capture_status = '{
          bx: spy_status_i.bx,
          dropped: spy_status_i.dropped,
          landed: spy_status_i.landed,
          mode: spy_status_i.mode,
          bank: spy_status_i.bank,
          late: spy_status_i.late,
          aborted: spy_status_i.aborted,
          busy: spy_status_i.busy,
          done: spy_status_i.done,
          marked: spy_status_i.marked,
          armed: spy_status_i.armed,
          default: '0
      };

  assign playback_status = '{
          bx: spy_status_i.play_bx,
          bank: spy_status_i.play_bank,
          source: spy_status_i.play_source,
          on: play_on,
          default: '0
      };

  always_comb begin
    rdata_o = '0;
    if (page == PageSpy) begin
      unique case (word)
        WordCaptureCtrl: rdata_o = capture_ctrl_word_t'{mode: mode_q, default: '0};
        WordCaptureBx: rdata_o = 32'(capture_bx_q);
        WordCaptureMask: rdata_o = 32'(capture_mask_q);
        WordCaptureStatus: rdata_o = capture_status;
        WordPlaybackCtrl: begin
          rdata_o = playback_ctrl_word_t'{
              rewrite: play_rewrite_q,
              bank: play_bank_q,
              enable: play_enable_q,
              default: '0
          };
        end
        WordPlaybackBx: rdata_o = 32'(play_bx_q);
        WordPlaybackStatus: rdata_o = playback_status;
        WordSpyAddr:
        rdata_o = spy_addr_word_t'{
            buffer: buffer_q,
            word: step_q[SpyStepW-1:1],
            half: step_q[0],
            default: '0
        };
        WordSpyData: rdata_o = last_q ? spy_read_i.data : '0;
        WordSpyFlags: rdata_o = 32'(flags_q);
        default: ;
      endcase
    end
  end

  // CAPTURE AND PLAYBACK REGISTERS
  assign arm_d  = write_ok_i & ctrl_select & arm_written & !abort_written;
  assign stop_d = write_ok_i & ctrl_select & abort_written;

  // Cleared at a clock edge, not at once, because these registers reach the
  // capture buffer writes within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= SpyModeNext;
      capture_bx_q <= '0;
      capture_mask_q <= '1;
      play_enable_q <= 1'b0;
      play_bank_q <= 1'b0;
      play_rewrite_q <= 1'b0;
      play_bx_q <= '0;
      arm_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      arm_q  <= arm_d;
      stop_q <= stop_d;
      if (write_ok_i && page == PageSpy) begin
        unique case (word)
          WordCaptureCtrl: mode_q <= ctrl_written.mode;
          WordCaptureBx: capture_bx_q <= merged_i[BxW-1:0];
          WordCaptureMask: capture_mask_q <= merged_i[SpyMaskW-1:0];
          WordPlaybackCtrl: begin
            play_enable_q  <= play_written.enable;
            play_bank_q    <= play_written.bank;
            play_rewrite_q <= play_written.rewrite;
          end
          WordPlaybackBx: play_bx_q <= merged_i[BxW-1:0];
          default: ;
        endcase
      end
    end
  end

  assign spy_ctrl_o = '{
          arm: arm_q,
          stop: stop_q,
          mode: mode_q,
          bx: capture_bx_q,
          mask: capture_mask_q,
          play_enable: play_enable_q,
          play_bank: play_bank_q,
          play_rewrite: play_rewrite_q,
          play_bx: play_bx_q
      };

  // SPY_DATA SEQUENCE
  // The request is taken where the window read takes its own, in the setup
  // phase or in the first cycle after reset, because pready_o comes from a
  // flop. A read that playback owns is left without a request and answers at
  // once with pslverr_o.
  assign read_request = read_slot_i & data_select & !(link_buffer & play_on);
  assign read_done = access_i & data_select & !pwrite_i & last_q;
  assign data_write = write_ok_i & data_select;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      last_q <= 1'b0;
    end else begin
      wait_q <= {wait_q[SpyReadWaits-2:0], read_request};
      last_q <= wait_q[SpyReadWaits-1];
    end
  end

  assign read_stages = {wait_q, last_q};
  assign place = {buffer_q, step_q};
  assign hold_o = read_request | (|wait_q[SpyReadWaits-2:0]);
  assign waiting_o = |wait_q;

  assign access_d = '{
          read: wait_q[0],
          write: data_write,
          buffer: buffer_q,
          word: step_q[SpyStepW-1:1],
          half: step_q[0],
          data: pwdata_i,
          flags: flags_q
      };

  // Only the read pulse is reset, at a clock edge as the registers above. An
  // accepted write must still reach the buffers, which keep their words, when
  // reset falls right after its access.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= access_d.read;
  end

  always_ff @(posedge clk_i) begin
    access_q <= access_d;
  end

  always_comb begin
    spy_access_o      = access_q;
    spy_access_o.read = read_q;
  end

  // BUFFER ADDRESS AND FLAGS
  // Cleared at a clock edge in reset, not at once, because access_q takes them
  // without a reset. A write accepted at the edge where rst_ni falls then
  // carries its old address and flags whole.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffer_q <= SpyBufLink0;
      step_q   <= '0;
      flags_q  <= '0;
    end else begin
      if (write_ok_i && addr_select) begin
        buffer_q <= spy_buffer_e'(addr_written.buffer);
        step_q   <= {addr_written.word, addr_written.half};
      end else if (read_done || data_write) begin
        step_q <= step_q + 1'b1;
      end
      if (write_ok_i && flags_select) begin
        flags_q <= merged_i[$bits(spy_flags_t)-1:0];
      end else if (read_done && link_buffer && !step_q[0]) begin
        flags_q <= spy_read_i.flags;
      end
    end
  end

  // ASSERTIONS
  `GPF_ASSERT_INIT(LayoutsFitWord, LayoutsFit)
  `GPF_ASSERT(SpyReadValidInSixth, spy_read_i.valid == last_q)
  // The formal tools do not take $onehot0.
  `GPF_ASSERT(SpyReadOneAtATime, (read_stages & (read_stages - 1'b1)) == '0)
  `GPF_ASSERT(SpyAccessOnePulse, !(read_q && access_q.write))
  `GPF_ASSERT(SpyReadPulseAfterRequest, read_q == $past(wait_q[0]))
  `GPF_ASSERT(SpyReadDoneInSixth, !last_q || (access_i && data_select && !pwrite_i))
  `GPF_ASSERT(SpyWaitHoldsAccess, !(|wait_q) || (!access_i && data_select && !pwrite_i))
  `GPF_ASSERT(SpyArmOrStop, !(arm_q && stop_q))
  `GPF_ASSERT(SpyBufferMapped, buffer_q inside {[SpyBufLink0 : SpyBufFrameB]})
  `GPF_ASSERT(SpyRefusedKeepsAddress, !$past(access_i && refuse_o) || place == $past(place))
  `GPF_ASSERT(SpyRefusedNoPulse, !$past(access_i && refuse_o) || !(arm_q || access_q.write))
  `GPF_ASSERT(SpyArmNotWhileBusy, !arm_d || !spy_status_i.busy)

endmodule
