// Reset, PUPPI framer tap and active settings of the chain harnesses.
module gpf_tap_formal
  import gpf_pkg::*;
#(
    parameter int unsigned Slots = 6,
    parameter int unsigned MinPeriod = 8,  // least spacing of two first slots
    parameter type cfg_t = jet_cfg_t,
    parameter cfg_t CfgReset = '0,
    localparam int unsigned PosW = $clog2(Slots + 1),
    localparam int unsigned SinceW = $clog2(MinPeriod + 1)
) (
    input logic clk_i,
    input logic start_i,
    input logic [CountW-1:0] emitted_i,
    input logic [WordW-1:0] word_i,
    input tap_evt_t tap_evt_i,  // emitted replaced by emitted_i
    input cfg_t cfg_i,
    input logic commit_now_i,

    output logic rst_no,
    output frame_tap_t tap_o,
    output tap_evt_t tap_evt_o,
    output logic first_o,
    output logic stream_o,
    output logic [PosW-1:0] pos_o,

    output logic open_q_o,  // tap state, for the invariants of a harness
    output logic [PosW-1:0] pos_q_o,
    output logic [SinceW-1:0] since_q_o,
    output logic [CountW-1:0] emitted_q_o,

    output cfg_t active_q_o,
    output cfg_t event_cfg_o  // settings of an event that starts now
);

  // RESET
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  assign rst_ni = !init_q;
  assign rst_no = rst_ni;

  // TAP
  // Every event gives Slots slot cycles, and the next first slot follows the
  // previous one by MinPeriod cycles or more.
  logic              open_q;
  logic [  PosW-1:0] pos_q;
  logic [SinceW-1:0] since_q;
  logic [CountW-1:0] emitted_q;
  logic              in_first;
  logic              in_stream;
  logic [  PosW-1:0] pos;
  logic              in_last;
  logic [CountW-1:0] emitted;

  assign in_first = rst_ni && start_i && !open_q && since_q >= SinceW'(MinPeriod);
  assign in_stream = in_first || open_q;
  assign pos = in_first ? '0 : pos_q;
  assign in_last = in_stream && pos == PosW'(Slots - 1);
  assign emitted = in_first ? emitted_i : emitted_q;

  always_comb begin
    tap_o             = '0;
    tap_o.active      = in_stream;
    tap_o.first       = in_first;
    tap_o.last        = in_last;
    tap_o.valid       = in_stream && CountW'(pos) < emitted;
    tap_o.word        = tap_o.valid ? word_i : '0;
    tap_evt_o         = tap_evt_i;
    tap_evt_o.emitted = emitted_i;
  end

  always_comb assume (emitted_i <= CountW'(Slots));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      pos_q     <= '0;
      since_q   <= SinceW'(MinPeriod);
      emitted_q <= '0;
    end else begin
      open_q <= in_stream && !in_last;
      pos_q  <= pos + 1'b1;
      if (in_first) begin
        since_q   <= SinceW'(1);
        emitted_q <= emitted_i;
      end else if (since_q < SinceW'(MinPeriod)) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  assign first_o     = in_first;
  assign stream_o    = in_stream;
  assign pos_o       = pos;
  assign open_q_o    = open_q;
  assign pos_q_o     = pos_q;
  assign since_q_o   = since_q;
  assign emitted_q_o = emitted_q;

  // SETTINGS
  logic take_shadow;
  cfg_t active_q;

  assign take_shadow = in_first && tap_evt_i.commit;
  assign event_cfg_o = take_shadow ? cfg_i : active_q;
  assign active_q_o  = active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) active_q <= CfgReset;
    else if (commit_now_i || take_shadow) active_q <= cfg_i;
  end

endmodule
