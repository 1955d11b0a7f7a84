// Vectoring CORDIC for the magnitude and angle of the missing HT.
`include "gpf_assert.svh"

module gpf_jet_cordic
  import gpf_pkg::*;
  import gpf_jet_trig_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [MhtXyW-1:0] mht_x_i,
    input  logic signed [MhtXyW-1:0] mht_y_i,
    output logic                     done_o,   // x_o final, held until the next vector
    output logic        [MhtXyW-2:0] x_o,      // magnitude times the CORDIC gain
    output logic signed [  PhiW-1:0] phi_o     // final two cycles after done_o
);

  localparam int unsigned Last = CordicIterations - 1;
  localparam int unsigned IterationW = $clog2(CordicIterations);
  localparam int unsigned TurnW = PhiW + 1;
  localparam logic signed [CordicAngleW-1:0] QuarterTurn = CordicAngleW'(CordicQuarterTurn);
  localparam logic signed [CordicAngleW-1:0] AngleRound = CordicAngleW'(1) << (CordicAngleFracW - 1);
  localparam logic signed [TurnW-1:0] HalfTurn = TurnW'(720);
  localparam logic signed [TurnW-1:0] FullTurn = TurnW'(1440);

  // ITERATIONS
  // One stage runs the iterations in turn, because a vector comes at most
  // once every 48 cycles. The quadrant fold takes the first cycle as an
  // iteration with shift 0 and the x and y terms of the sums masked, which
  // turns a vector with negative x by a quarter turn either way. A vector with
  // x >= 0 is held in that cycle.
  logic busy_q;
  logic fold_q;
  logic done_q;
  logic [IterationW-1:0] iteration_q;
  logic signed [MhtXyW-1:0] x_q;
  logic signed [MhtXyW-1:0] y_q;
  logic signed [CordicAngleW-1:0] z_q;
  logic signed [MhtXyW-1:0] x_term;
  logic signed [MhtXyW-1:0] y_term;
  logic signed [MhtXyW-1:0] x_shift;
  logic signed [MhtXyW-1:0] y_shift;
  logic signed [CordicAngleW-1:0] angle;
  logic step;

  assign x_term  = fold_q ? '0 : x_q;
  assign y_term  = fold_q ? '0 : y_q;
  assign x_shift = x_q >>> iteration_q;
  assign y_shift = y_q >>> iteration_q;
  assign angle   = fold_q ? QuarterTurn : CordicAngleW'(CordicAngle[iteration_q]);
  assign step    = busy_q && !(fold_q && !x_q[MhtXyW-1]);

  // The vector is reset because x_q also feeds the gain multiplier's input
  // multiplexer, which must never see an unknown value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
    end else if (valid_i) begin
      x_q <= mht_x_i;
      y_q <= mht_y_i;
      z_q <= AngleRound;
    end else if (step) begin
      if (!y_q[MhtXyW-1]) begin
        x_q <= x_term + y_shift;
        y_q <= y_term - x_shift;
        z_q <= z_q + angle;
      end else begin
        x_q <= x_term - y_shift;
        y_q <= y_term + x_shift;
        z_q <= z_q - angle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      fold_q      <= 1'b0;
      done_q      <= 1'b0;
      iteration_q <= '0;
    end else begin
      done_q <= busy_q && !fold_q && iteration_q == IterationW'(Last);
      if (valid_i) begin
        busy_q      <= 1'b1;
        fold_q      <= 1'b1;
        iteration_q <= '0;
      end else if (fold_q) begin
        fold_q <= 1'b0;
      end else if (busy_q) begin
        busy_q      <= iteration_q != IterationW'(Last);
        iteration_q <= iteration_q + 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign x_o    = x_q[MhtXyW-2:0];

  // ANGLE
  // z starts at the rounding constant of the angle, so the final z only needs
  // the shift.
  logic signed [TurnW-1:0] turn_q;

  always_ff @(posedge clk_i) begin
    turn_q <= TurnW'(z_q >>> CordicAngleFracW);
    if (turn_q >= HalfTurn) phi_o <= PhiW'(turn_q - FullTurn);
    else if (turn_q < -HalfTurn) phi_o <= PhiW'(turn_q + FullTurn);
    else phi_o <= PhiW'(turn_q);
  end

  // ASSERTIONS
  logic [1:0] fold_cover;  // 1 turned up, 2 turned down

  assign fold_cover = {x_q[MhtXyW-1] & y_q[MhtXyW-1], x_q[MhtXyW-1] & !y_q[MhtXyW-1]};

  `GPF_ASSERT(VectorWhileIdle, !(valid_i && busy_q))
  `GPF_ASSERT(FoldWhileBusy, !fold_q || busy_q)
  `GPF_ASSERT(MagnitudeNeverNegative, !((busy_q && !fold_q) || done_q) || !x_q[MhtXyW-1])
  `GPF_COVER(FoldUp, fold_q && fold_cover == 2'b01)
  `GPF_COVER(FoldDown, fold_q && fold_cover == 2'b10)
  `GPF_COVER(FoldNone, fold_q && fold_cover == 2'b00)

endmodule
