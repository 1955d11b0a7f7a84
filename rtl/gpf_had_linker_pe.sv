// One processing element of the hadronic linker, holding one cluster slot.
`include "gpf_assert.svh"

module gpf_had_linker_pe
  import gpf_pkg::*;
#(
    parameter int unsigned Index = 0  // cluster slot held by this element
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  slot_t                       trk_slot_i,
    input  logic                        trk_valid_i,
    input  logic signed    [LocalW-1:0] trk_eta_i,
    input  logic signed    [LocalW-1:0] trk_phi_i,
    input  logic           [  Dr2W-1:0] best_dr2_i,
    input  had_link_t                   best_link_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  local_cluster_t              had_i,        // eta and phi only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        had_valid_i,
    output slot_t                       trk_slot_o,
    output logic                        trk_valid_o,
    output logic signed    [LocalW-1:0] trk_eta_o,
    output logic signed    [LocalW-1:0] trk_phi_o,
    output logic           [  Dr2W-1:0] best_dr2_o,
    output had_link_t                   best_link_o
);

  localparam int unsigned DeltaW = LocalW + 1;
  localparam int unsigned MagW = Dr2W / 2;
  localparam int unsigned SumW = Dr2W + 1;

  `GPF_ASSERT_INIT(IndexInRange, Index < NumHad)
  `GPF_ASSERT_INIT(LimitWidthEven, Dr2W % 2 == 0)
  `GPF_ASSERT_INIT(MagnitudeFitsDelta, MagW < DeltaW)

  // TRACK STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_slot_o  <= '0;
      trk_valid_o <= 1'b0;
      trk_eta_o   <= '0;
      trk_phi_o   <= '0;
    end else begin
      trk_slot_o  <= trk_slot_i;
      trk_valid_o <= trk_slot_i.active & trk_valid_i;
      trk_eta_o   <= trk_eta_i;
      trk_phi_o   <= trk_phi_i;
    end
  end

  // CLUSTER LOAD
  // Every event reloads the cluster, an empty slot included, so nothing of
  // the previous event survives its first track.
  logic load;
  logic cluster_valid_q;
  logic signed [LocalW-1:0] cluster_eta_q;
  logic signed [LocalW-1:0] cluster_phi_q;

  assign load = trk_slot_i.active & trk_slot_i.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cluster_valid_q <= 1'b0;
      cluster_eta_q   <= '0;
      cluster_phi_q   <= '0;
    end else if (load) begin
      cluster_valid_q <= had_valid_i;
      cluster_eta_q   <= had_i.eta;
      cluster_phi_q   <= had_i.phi;
    end
  end

  // DISTANCE
  // Only a dR2 below 2^Dr2W can meet a limit, so a pair with a difference of
  // 2^(Dr2W/2) or more in size is far, and the other differences are squared
  // from Dr2W/2 bits. The link is the same as with the full dR2.
  // The squares are summed from their partial products in one adder tree,
  // because a square needs only half of a multiplier's products.
  function automatic logic [SumW-1:0] square_sum(logic [MagW-1:0] a, logic [MagW-1:0] b);
    logic [SumW-1:0] sum;
    sum = '0;
    for (int i = 0; i < MagW; i++) begin
      sum = sum + (SumW'(a[i]) << (2 * i)) + (SumW'(b[i]) << (2 * i));
      for (int k = i + 1; k < MagW; k++) begin
        sum = sum + (SumW'(a[i] & a[k]) << (i + k + 1)) + (SumW'(b[i] & b[k]) << (i + k + 1));
      end
    end
    return sum;
  endfunction

  logic signed [DeltaW-1:0] delta_eta;
  logic signed [DeltaW-1:0] delta_phi;
  logic [DeltaW-1:0] abs_eta;
  logic [DeltaW-1:0] abs_phi;
  logic [SumW-1:0] dr2;
  logic far;

  assign delta_eta = DeltaW'(trk_eta_o) - DeltaW'(cluster_eta_q);
  assign delta_phi = DeltaW'(trk_phi_o) - DeltaW'(cluster_phi_q);
  assign abs_eta = delta_eta < 0 ? DeltaW'(-delta_eta) : DeltaW'(delta_eta);
  assign abs_phi = delta_phi < 0 ? DeltaW'(-delta_phi) : DeltaW'(delta_phi);
  assign dr2 = square_sum(abs_eta[MagW-1:0], abs_phi[MagW-1:0]);
  assign far = !(trk_valid_o && cluster_valid_q) || abs_eta[DeltaW-1:MagW] != '0
      || abs_phi[DeltaW-1:MagW] != '0 || dr2[Dr2W];

  logic far_q;
  logic [Dr2W-1:0] dr2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_q <= 1'b1;
      dr2_q <= '0;
    end else begin
      far_q <= far;
      dr2_q <= dr2[Dr2W-1:0];
    end
  end

  // RUNNING BEST
  // The running best enters one cycle behind the track, in step with dr2_q.
  // It starts at the event limit, so one strict compare applies the limit,
  // keeps the best and gives the lower slot on ties.
  logic take;

  assign take = !far_q && dr2_q < best_dr2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_dr2_o  <= '0;
      best_link_o <= '0;
    end else if (take) begin
      best_dr2_o          <= dr2_q;
      best_link_o.linked  <= 1'b1;
      best_link_o.cluster <= HadSlotW'(Index);
    end else begin
      best_dr2_o  <= best_dr2_i;
      best_link_o <= best_link_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)
`endif

  `GPF_ASSERT(TakeNeedsBoth, take |-> $past(trk_valid_o && cluster_valid_q), clk_i, check_rst_n)
  `GPF_ASSERT(LinkBelowIndex, best_link_o.linked |-> best_link_o.cluster <= HadSlotW'(Index),
              clk_i, check_rst_n)
  `GPF_ASSERT(UnlinkedAtZero, !best_link_o.linked |-> best_link_o.cluster == '0, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(LoadKnown, load, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(ClusterValidKnown, load ? had_valid_i : 1'b0, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(TakeKnown, take, clk_i, check_rst_n)

endmodule
