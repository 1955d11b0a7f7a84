// Magnitude and angle of the missing HT vector by a pipelined CORDIC.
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
    output logic                     valid_o,
    output logic        [  MhtW-1:0] mht_o,
    output logic signed [  PhiW-1:0] phi_o
);

  localparam int unsigned Last = CordicIterations;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = MhtXyW - 1 - LowW;  // x is never negative
  localparam int unsigned LowProductW = LowW + 16;
  localparam int unsigned GainSumW = HighW + 16 + 1;
  localparam int unsigned SumShift = CordicGainShift - LowW;
  localparam int unsigned TurnW = PhiW + 1;
  localparam logic [LowProductW-1:0] GainRound = LowProductW'(1) << (CordicGainShift - 1);
  localparam logic signed [CordicAngleW-1:0] AngleRound = CordicAngleW'(1) << (CordicAngleFracW - 1);
  localparam logic signed [TurnW-1:0] HalfTurn = TurnW'(720);
  localparam logic signed [TurnW-1:0] FullTurn = TurnW'(1440);
  localparam logic [MhtW-1:0] MhtMax = '1;

  // QUADRANT FOLD
  // Vectors with a negative x are turned by a quarter turn either way, so
  // every vector enters the iterations with x >= 0.
  logic [Last+2:0] valid_q;
  logic signed [MhtXyW-1:0] x_q[Last+1];
  logic signed [MhtXyW-1:0] y_q[Last+1];
  logic signed [CordicAngleW-1:0] z_q[Last+1];
  logic [1:0] fold_q;  // cover only, 1 turned up, 2 turned down

  always_ff @(posedge clk_i) begin
    if (!mht_x_i[MhtXyW-1]) begin
      x_q[0] <= mht_x_i;
      y_q[0] <= mht_y_i;
      z_q[0] <= '0;
    end else if (!mht_y_i[MhtXyW-1]) begin
      x_q[0] <= mht_y_i;
      y_q[0] <= -mht_x_i;
      z_q[0] <= CordicAngleW'(CordicQuarterTurn);
    end else begin
      x_q[0] <= -mht_y_i;
      y_q[0] <= mht_x_i;
      z_q[0] <= -CordicAngleW'(CordicQuarterTurn);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      fold_q  <= '0;
    end else begin
      valid_q <= {valid_q[Last+1:0], valid_i};
      if (valid_i)
        fold_q <= {mht_x_i[MhtXyW-1] & mht_y_i[MhtXyW-1], mht_x_i[MhtXyW-1] & !mht_y_i[MhtXyW-1]};
    end
  end

  // ITERATIONS
  for (genvar i = 0; i < Last; i++) begin : g_iteration
    logic signed [MhtXyW-1:0] x_shift;
    logic signed [MhtXyW-1:0] y_shift;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_ff @(posedge clk_i) begin
      if (!y_q[i][MhtXyW-1]) begin
        x_q[i+1] <= x_q[i] + y_shift;
        y_q[i+1] <= y_q[i] - x_shift;
        z_q[i+1] <= z_q[i] + CordicAngleW'(CordicAngle[i]);
      end else begin
        x_q[i+1] <= x_q[i] - y_shift;
        y_q[i+1] <= y_q[i] + x_shift;
        z_q[i+1] <= z_q[i] - CordicAngleW'(CordicAngle[i]);
      end
    end
  end

  // GAIN AND ANGLE
  // The gain product is split at bit 16 of x. The low half takes the rounding
  // constant, and only its bits from 16 up reach the high half, which cannot
  // change the result because the sum is shifted by 24.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LowProductW-1:0] gain_low;  // bits below 2^16 dropped
  logic [GainSumW-1:0] gain_sum;  // bits below 2^8 dropped
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LowW-1:0] gain_low_q;
  logic [HighW-1:0] gain_high_q;
  logic [GainSumW-SumShift-1:0] gain_sum_q;
  logic signed [CordicAngleW-1:0] angle_rounded;
  logic signed [TurnW-1:0] turn_q;
  logic signed [TurnW-1:0] turn_wrapped_q;

  assign gain_low = LowProductW'(x_q[Last][LowW-1:0]) * LowProductW'(CordicGain) + GainRound;
  assign gain_sum = GainSumW'(gain_high_q) * GainSumW'(CordicGain) + GainSumW'(gain_low_q);
  assign angle_rounded = z_q[Last] + AngleRound;

  always_ff @(posedge clk_i) begin
    gain_low_q <= gain_low[LowProductW-1:LowW];
    gain_high_q <= x_q[Last][MhtXyW-2:LowW];
    turn_q <= TurnW'(angle_rounded >>> CordicAngleFracW);
    gain_sum_q <= gain_sum[GainSumW-1:SumShift];
    if (turn_q >= HalfTurn) turn_wrapped_q <= turn_q - FullTurn;
    else if (turn_q < -HalfTurn) turn_wrapped_q <= turn_q + FullTurn;
    else turn_wrapped_q <= turn_q;
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      mht_o   <= '0;
      phi_o   <= '0;
    end else begin
      valid_o <= valid_q[Last+2];
      if (valid_q[Last+2]) begin
        mht_o <= gain_sum_q[GainSumW-SumShift-1:MhtW] != '0 ? MhtMax : gain_sum_q[MhtW-1:0];
        phi_o <= turn_wrapped_q[PhiW-1:0];
      end
    end
  end

  // ASSERTIONS
  `GPF_ASSERT_INIT(GainSplitFits, CordicGainShift > LowW && GainSumW > SumShift + MhtW)
  `GPF_ASSERT(FoldLeavesXPositive, !valid_q[0] || !x_q[0][MhtXyW-1])
  `GPF_ASSERT(MagnitudeNeverNegative, !valid_q[Last] || !x_q[Last][MhtXyW-1])
  `GPF_ASSERT(AngleWrapped,
              !valid_q[Last+2] || (turn_wrapped_q >= -HalfTurn && turn_wrapped_q < HalfTurn))
  `GPF_COVER(FoldUp, valid_q[0] && fold_q == 2'b01)
  `GPF_COVER(FoldDown, valid_q[0] && fold_q == 2'b10)
  `GPF_COVER(MhtSaturated, valid_q[Last+2] && gain_sum_q[GainSumW-SumShift-1:MhtW] != '0)

endmodule
