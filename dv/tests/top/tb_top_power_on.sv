// Top-level wrapper that holds the block in reset from time zero.
module tb_top_power_on
  import gpf_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WordW-1:0] trk_tdata_i,
    input  logic             trk_tvalid_i,
    output logic             trk_tready_o,
    input  logic             trk_tlast_i,
    input  logic             trk_tuser_i,
    input  logic [WordW-1:0] had_tdata_i,
    input  logic             had_tvalid_i,
    output logic             had_tready_o,
    input  logic             had_tlast_i,
    input  logic             had_tuser_i,
    input  logic [WordW-1:0] em_tdata_i,
    input  logic             em_tvalid_i,
    output logic             em_tready_o,
    input  logic             em_tlast_i,
    input  logic             em_tuser_i,
    input  logic [WordW-1:0] mu_tdata_i,
    input  logic             mu_tvalid_i,
    output logic             mu_tready_o,
    input  logic             mu_tlast_i,
    input  logic             mu_tuser_i,
    output logic [WordW-1:0] out_tdata_o,
    output logic             out_tvalid_o,
    input  logic             out_tready_i,
    output logic             out_tlast_o,
    output logic [WordW-1:0] pup_tdata_o,
    output logic             pup_tvalid_o,
    input  logic             pup_tready_i,
    output logic             pup_tlast_o,
    input  logic [     11:0] paddr_i,
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [     31:0] pwdata_i,
    input  logic [      3:0] pstrb_i,
    input  logic [      2:0] pprot_i,
    output logic             pready_o,
    output logic [     31:0] prdata_o,
    output logic             pslverr_o
);

  // With random initial state the simulator can see a clock edge at time zero,
  // before the testbench drives rst_ni. A power-on hold that starts set keeps
  // the block in reset until the testbench has pulled rst_ni low once, as a
  // power-on reset would on silicon.
  logic power_on_q = 1'b1;
  logic block_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) power_on_q <= 1'b0;
  end

  assign block_rst_n = rst_ni && !power_on_q;

  gpf_top u_top (
      .clk_i,
      .rst_ni(block_rst_n),
      .trk_tdata_i,
      .trk_tvalid_i,
      .trk_tready_o,
      .trk_tlast_i,
      .trk_tuser_i,
      .had_tdata_i,
      .had_tvalid_i,
      .had_tready_o,
      .had_tlast_i,
      .had_tuser_i,
      .em_tdata_i,
      .em_tvalid_i,
      .em_tready_o,
      .em_tlast_i,
      .em_tuser_i,
      .mu_tdata_i,
      .mu_tvalid_i,
      .mu_tready_o,
      .mu_tlast_i,
      .mu_tuser_i,
      .out_tdata_o,
      .out_tvalid_o,
      .out_tready_i,
      .out_tlast_o,
      .pup_tdata_o,
      .pup_tvalid_o,
      .pup_tready_i,
      .pup_tlast_o,
      .paddr_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .pready_o,
      .prdata_o,
      .pslverr_o
  );

endmodule
