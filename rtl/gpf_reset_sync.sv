// Reset synchronizer that moves both edges of a reset onto clock edges.
module gpf_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "gpf_assert.svh"

  // No reset on the chain, because an asynchronous one would pass the assertion
  // of rst_ni straight to rst_no.
  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk_i) begin
    chain_q <= {chain_q[Stages-2:0], rst_ni};
  end

  assign rst_no = chain_q[Stages-1];

  // ASSERTIONS
  `GPF_ASSERT_INIT(TwoStagesAtLeast, Stages >= 2)

`ifndef SYNTHESIS
  // The chain holds random values until rst_ni has passed through it.
  logic [Stages:0] flushed_q;

  initial flushed_q = '0;

  always @(posedge clk_i) begin
    flushed_q <= {flushed_q[Stages-1:0], 1'b1};
  end

  // The chain only moves toward rst_ni: a changing output takes the value that
  // rst_ni had Stages edges earlier.
  `GPF_ASSERT(OutputFollowsInput, rst_no == $past(rst_no) || rst_no == $past(rst_ni, Stages),
              clk_i, flushed_q[Stages])
`endif

endmodule
