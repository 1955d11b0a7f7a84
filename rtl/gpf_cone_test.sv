// Three-stage dR2 of a slot and a seed, shared by the cone elements.
`include "gpf_assert.svh"

module gpf_cone_test
  import gpf_pkg::*;
(
    input  logic                       clk_i,
    input  logic signed [    EtaW-1:0] eta_i,
    input  logic signed [    PhiW-1:0] phi_i,
    input  logic signed [    EtaW-1:0] seed_eta_i,
    input  logic signed [    PhiW-1:0] seed_phi_i,
    output logic                       far_o,       // two cycles after the positions
    output logic        [ConeDr2W-1:0] dr2_o        // with far_o, meaningless when far
);

  localparam int unsigned EtaDiffW = EtaW + 1;
  localparam int unsigned PhiDiffW = PhiW + 1;
  localparam int unsigned NearW = JetDiffW - 2;  // magnitude bits below the clamp
  localparam int unsigned SquareW = 2 * NearW;

  `GPF_ASSERT_INIT(ClampIsPowerOfTwo, JetDiffClamp == 2 ** NearW)
  `GPF_ASSERT_INIT(ClampAboveCone, JetDiffClamp * JetDiffClamp >= 2 ** Dr2W)
  `GPF_ASSERT_INIT(NearFitsDr2, SquareW + 1 == ConeDr2W && ConeDr2W <= JetDr2W)

  // DIFFERENCE STAGE
  // A difference of 256 or more clamps to a square of 65536, above every
  // 16-bit cone limit, so such a pair is far and the others are squared from
  // 8-bit magnitudes. The cone decision is the same as with the clamped dR2.
  logic signed [EtaDiffW-1:0] eta_diff;
  logic signed [PhiDiffW-1:0] phi_diff;
  logic signed [PhiDiffW-1:0] phi_wrapped;
  logic [EtaDiffW-1:0] eta_mag;
  logic [PhiDiffW-1:0] phi_mag;
  logic far;

  assign eta_diff = EtaDiffW'(eta_i) - EtaDiffW'(seed_eta_i);
  assign phi_diff = PhiDiffW'(phi_i) - PhiDiffW'(seed_phi_i);

  always_comb begin
    phi_wrapped = phi_diff;
    if (phi_diff >= PhiDiffW'(PhiHalfTurn)) phi_wrapped = phi_diff - PhiDiffW'(PhiTurn);
    else if (phi_diff < -PhiDiffW'(PhiHalfTurn)) phi_wrapped = phi_diff + PhiDiffW'(PhiTurn);
  end

  assign eta_mag = eta_diff < 0 ? EtaDiffW'(-eta_diff) : EtaDiffW'(eta_diff);
  assign phi_mag = phi_wrapped < 0 ? PhiDiffW'(-phi_wrapped) : PhiDiffW'(phi_wrapped);
  assign far = eta_mag[EtaDiffW-1:NearW] != '0 || phi_mag[PhiDiffW-1:NearW] != '0;

  logic diff_far_q;
  logic [NearW-1:0] diff_eta_mag_q;
  logic [NearW-1:0] diff_phi_mag_q;

  always_ff @(posedge clk_i) begin
    diff_far_q     <= far;
    diff_eta_mag_q <= eta_mag[NearW-1:0];
    diff_phi_mag_q <= phi_mag[NearW-1:0];
  end

  // SQUARE STAGE
  // A square takes half of a multiplier's partial products.
  function automatic logic [SquareW-1:0] square(logic [NearW-1:0] value);
    logic [SquareW-1:0] sum;
    sum = '0;
    for (int i = 0; i < NearW; i++) begin
      sum = sum + (SquareW'(value[i]) << (2 * i));
      for (int k = i + 1; k < NearW; k++) begin
        sum = sum + (SquareW'(value[i] & value[k]) << (i + k + 1));
      end
    end
    return sum;
  endfunction

  logic square_far_q;
  logic [SquareW-1:0] square_eta_sq_q;
  logic [SquareW-1:0] square_phi_sq_q;

  always_ff @(posedge clk_i) begin
    square_far_q    <= diff_far_q;
    square_eta_sq_q <= square(diff_eta_mag_q);
    square_phi_sq_q <= square(diff_phi_mag_q);
  end

  // CONE STAGE
  assign far_o = square_far_q;
  assign dr2_o = ConeDr2W'(square_eta_sq_q) + ConeDr2W'(square_phi_sq_q);

endmodule
