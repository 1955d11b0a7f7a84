// Links every track of the stream to its nearest hadronic cluster in a systolic array.
`include "gpf_assert.svh"

module gpf_had_linker
  import gpf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  slot_t                       trk_slot_i,
    input  logic                        trk_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  local_track_t                trk_i,         // eta and phi only
    input  evt_desc_t                   desc_i,        // token only
    input  cfg_t                        cfg_i,         // had_dr2_max only
    input  local_cluster_t [NumHad-1:0] had_i,         // eta and phi only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [NumHad-1:0] had_valid_i,
    input  logic                        commit_now_i,
    output slot_t                       res_slot_o,
    output had_link_t                   res_o
);

  // Each element registers the track, then dR2, then the running best, and
  // the best leaves the last element one cycle behind its track.
  localparam int unsigned Latency = HadLinkCycle - TrackStreamCycle;
  localparam int unsigned ArrayLatency = NumHad + 2;
  localparam int unsigned LinkPad = Latency - ArrayLatency - 1;
  localparam int unsigned SlotPad = Latency - NumHad - 1;
  localparam cfg_t CfgReset = cfg_default();

  `GPF_ASSERT_INIT(LatencyFits, Latency >= ArrayLatency + 1)

  // ACTIVE LIMIT
  logic trk_first;
  logic load;
  logic [Dr2W-1:0] limit_q;
  logic [Dr2W-1:0] limit;

  assign trk_first = trk_slot_i.active & trk_slot_i.first;
  assign load = commit_now_i | (trk_first & desc_i.commit);
  assign limit = load ? cfg_i.had_dr2_max : limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) limit_q <= CfgReset.had_dr2_max;
    else if (load) limit_q <= limit;
  end

  // ENTRY LIMIT
  // Every track takes the limit in force as it enters, delayed two cycles to
  // meet element 0's dR2 as the starting best. A token thus switches the limit
  // exactly at its event, while older tracks still finish with their own.
  logic [1:0][Dr2W-1:0] entry_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) entry_limit_q <= '0;
    else entry_limit_q <= {entry_limit_q[0], limit};
  end

  // PROCESSING ELEMENTS
  slot_t [NumHad:0] chain_slot;
  had_link_t [NumHad:0] chain_link;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumHad:0] chain_valid;  // the last element's track and dR2 go nowhere
  logic [NumHad:0][LocalW-1:0] chain_eta;
  logic [NumHad:0][LocalW-1:0] chain_phi;
  logic [NumHad:0][Dr2W-1:0] chain_dr2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chain_slot[0]  = trk_slot_i;
  assign chain_valid[0] = trk_valid_i;
  assign chain_eta[0]   = trk_i.eta;
  assign chain_phi[0]   = trk_i.phi;
  assign chain_dr2[0]   = entry_limit_q[1];
  assign chain_link[0]  = '0;

  for (genvar j = 0; j < NumHad; j++) begin : g_pe
    gpf_had_linker_pe #(
        .Index(j)
    ) u_pe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .trk_slot_i (chain_slot[j]),
        .trk_valid_i(chain_valid[j]),
        .trk_eta_i  (chain_eta[j]),
        .trk_phi_i  (chain_phi[j]),
        .best_dr2_i (chain_dr2[j]),
        .best_link_i(chain_link[j]),
        .had_i      (had_i[j]),
        .had_valid_i(had_valid_i[j]),
        .trk_slot_o (chain_slot[j+1]),
        .trk_valid_o(chain_valid[j+1]),
        .trk_eta_o  (chain_eta[j+1]),
        .trk_phi_o  (chain_phi[j+1]),
        .best_dr2_o (chain_dr2[j+1]),
        .best_link_o(chain_link[j+1])
    );
  end

  // OUTPUT ALIGNMENT
  slot_t [SlotPad:0] slot_pipe_q;
  had_link_t [LinkPad:0] link_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_pipe_q <= '0;
      link_pipe_q <= '0;
    end else begin
      slot_pipe_q[0] <= chain_slot[NumHad];
      link_pipe_q[0] <= chain_link[NumHad];
      for (int k = 1; k <= SlotPad; k++) slot_pipe_q[k] <= slot_pipe_q[k-1];
      for (int k = 1; k <= LinkPad; k++) link_pipe_q[k] <= link_pipe_q[k-1];
    end
  end

  assign res_slot_o = slot_pipe_q[SlotPad];
  assign res_o = link_pipe_q[LinkPad];

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)
`endif

  `GPF_ASSERT_STREAM(Trk, trk_slot_i, NumTracks - 1, clk_i, check_rst_n)
  `GPF_ASSERT_STREAM(Res, res_slot_o, NumTracks - 1, clk_i, check_rst_n)
  `GPF_ASSERT(LinkedInSlot, res_o.linked |-> res_slot_o.active, clk_i, check_rst_n)
  `GPF_ASSERT(LinkedClusterInRange, res_o.linked |-> res_o.cluster < HadSlotW'(NumHad), clk_i,
              check_rst_n)
  `GPF_ASSERT(UnlinkedAtZero, !res_o.linked |-> res_o.cluster == '0, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(ResSlotKnown, res_slot_o, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(ResKnown, res_o, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(LoadKnown, load, clk_i, check_rst_n)

endmodule
