// Reciprocals of the four band RMS values by restoring division, one quotient bit a cycle.
`include "gpf_assert.svh"

module gpf_puppi_recip
  import gpf_pkg::*;
#(
    parameter int unsigned RmsW  = 16,
    parameter int unsigned InvW  = RmsW + 1,
    parameter int unsigned LeadW = $clog2(RmsW)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic [NumBands-1:0][ RmsW-1:0] rms_i,
    output logic                           busy_o,
    output logic [NumBands-1:0][ InvW-1:0] inv_o,    // floor(2^(L + 16) / rms)
    output logic [NumBands-1:0][LeadW-1:0] lead_o,   // L = floor(log2(rms))
    output logic [NumBands-1:0]            zero_o    // rms is 0
);

  localparam int unsigned StepW = $clog2(InvW + 1);

  function automatic logic [LeadW-1:0] log2_floor(logic [RmsW-1:0] value);
    logic [LeadW-1:0] lead;
    lead = '0;
    for (int b = 0; b < RmsW; b++) begin
      if (value[b]) lead = LeadW'(b);
    end
    return lead;
  endfunction

  // With the divisor normalized to [2^15, 2^16), the quotient is
  // floor(2^31 / divisor). The dividend bits above the quotient give the
  // starting remainder of 2^14, and the bits below are all zero.
  localparam logic [RmsW-1:0] FirstRemainder = RmsW'(1) << (RmsW - 2);

  // NORMALIZED DIVISORS
  logic [NumBands-1:0][LeadW-1:0] lead;

  always_comb begin
    for (int b = 0; b < NumBands; b++) lead[b] = log2_floor(rms_i[b]);
  end

  // SEQUENCE
  logic [StepW-1:0] steps_q;
  logic [NumBands-1:0][RmsW-1:0] divisor_q;
  logic [NumBands-1:0][RmsW-1:0] remainder_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o  <= 1'b0;
      steps_q <= '0;
    end else if (start_i) begin
      busy_o  <= 1'b1;
      steps_q <= StepW'(InvW);
    end else if (busy_o) begin
      busy_o  <= steps_q != StepW'(1);
      steps_q <= steps_q - 1'b1;
    end
  end

  // QUOTIENT BITS
  logic [NumBands-1:0][RmsW:0] trial;

  always_comb begin
    for (int b = 0; b < NumBands; b++) trial[b] = {remainder_q[b], 1'b0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divisor_q   <= '0;
      remainder_q <= '0;
      inv_o       <= '0;
      lead_o      <= '0;
      zero_o      <= '0;
    end else if (start_i) begin
      for (int b = 0; b < NumBands; b++) begin
        divisor_q[b]   <= rms_i[b] << (LeadW'(RmsW - 1) - lead[b]);
        remainder_q[b] <= FirstRemainder;
        inv_o[b]       <= '0;
        lead_o[b]      <= lead[b];
        zero_o[b]      <= rms_i[b] == '0;
      end
    end else if (busy_o) begin
      for (int b = 0; b < NumBands; b++) begin
        if (trial[b] >= (RmsW + 1)'(divisor_q[b])) begin
          remainder_q[b] <= RmsW'(trial[b] - (RmsW + 1)'(divisor_q[b]));
          inv_o[b]       <= {inv_o[b][InvW-2:0], 1'b1};
        end else begin
          remainder_q[b] <= RmsW'(trial[b]);
          inv_o[b]       <= {inv_o[b][InvW-2:0], 1'b0};
        end
      end
    end
  end

  // ASSERTIONS
  `GPF_ASSERT_INIT(QuotientWidth, InvW == RmsW + 1)
  // Two commits applied at once can come a few cycles apart, so a start may
  // meet a running division. It starts over on the newer divisors.
  `GPF_ASSERT(StartRestarts, start_i |=> busy_o && steps_q == StepW'(InvW))
  `GPF_ASSERT_KNOWN(BusyKnown, busy_o)

  for (genvar b = 0; b < NumBands; b++) begin : g_band_checks
    `GPF_ASSERT(RemainderBelowDivisor, busy_o && !zero_o[b] |-> remainder_q[b] < divisor_q[b])
  end

endmodule
