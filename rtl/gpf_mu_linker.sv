// Links every muon to one track.
`include "gpf_assert.svh"

module gpf_mu_linker
  import gpf_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  slot_t                    trk_slot_i,
    input  logic                     trk_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  local_track_t             trk_i,         // position only
    input  evt_desc_t                desc_i,        // token only
    input  local_muon_t  [NumMu-1:0] mu_i,          // position only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumMu-1:0] mu_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     cfg_i,         // mu_dr2_max only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     commit_now_i,
    output logic                     done_o,
    output mu_link_t     [NumMu-1:0] link_o
);

  // ACTIVE CONFIGURATION
  logic load;
  logic [Dr2W-1:0] dr2_max_q;

  assign load = commit_now_i | (trk_slot_i.active & trk_slot_i.first & desc_i.commit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dr2_max_q <= cfg_default().mu_dr2_max;
    else if (load) dr2_max_q <= cfg_i.mu_dr2_max;
  end

  // MUONS
  logic [NumMu-1:0][LocalW-1:0] mu_eta;
  logic [NumMu-1:0][LocalW-1:0] mu_phi;

  always_comb begin
    for (int i = 0; i < NumMu; i++) begin
      mu_eta[i] = mu_i[i].eta;
      mu_phi[i] = mu_i[i].phi;
    end
  end

  // LINKING AND CLAIMS
  logic [NumMu-1:0] linked;
  logic [NumMu-1:0][TrkSlotW-1:0] track;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumMu-1:0] tag;
  /* verilator lint_on UNUSEDSIGNAL */

  gpf_track_claim #(
      .NumObjects(NumMu),
      .DoneDelay (LinkFinalCycle - TrackStreamCycle)
  ) u_claim (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trk_slot_i (trk_slot_i),
      .trk_valid_i(trk_valid_i),
      .trk_eta_i  (trk_i.eta),
      .trk_phi_i  (trk_i.phi),
      .tag_low_i  ('0),
      .tag_high_i ('0),
      .obj_valid_i(mu_valid_i),
      .obj_eta_i  (mu_eta),
      .obj_phi_i  (mu_phi),
      .obj_value_i('0),
      .obj_tag_i  ('0),
      .dr2_max_i  (dr2_max_q),
      .done_o     (done_o),
      .linked_o   (linked),
      .track_o    (track),
      .tag_o      (tag)
  );

  always_comb begin
    for (int i = 0; i < NumMu; i++) begin
      link_o[i].linked = linked[i];
      link_o[i].track  = track[i];
    end
  end

  // ASSERTIONS
  `GPF_CHECK_RESET(check_rst_n)

  `GPF_ASSERT(TagUnused, tag == '0, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(LinkKnown, link_o, clk_i, check_rst_n)

endmodule
