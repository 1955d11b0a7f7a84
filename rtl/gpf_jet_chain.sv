// Seeded-cone jets of the PUPPI tap in a systolic chain of seed elements.
`include "gpf_assert.svh"

module gpf_jet_chain
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = NumJets,
    parameter int unsigned Slots  = NumSlots
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  frame_tap_t                 tap_i,
    input  tap_evt_t                   tap_evt_i,     // with tap_i.first
    input  jet_cfg_t                   jet_cfg_i,     // shadow settings
    input  logic                       commit_now_i,
    output jet_t                       jet_o,
    output logic       [JetIndexW-1:0] jet_index_o,
    output logic                       jet_close_o,
    output jet_cfg_t                   jet_cfg_o,
    output jet_evt_t                   evt_o,
    output logic                       evt_valid_o
);

  localparam jet_cfg_t CfgReset = jet_cfg_default();

  `GPF_ASSERT_INIT(PesFitIndex, NumPes >= 1 && NumPes <= 2 ** JetIndexW)
  `GPF_ASSERT_INIT(PesFitCount, NumPes < 2 ** JetNumW)
  `GPF_ASSERT_INIT(SlotsFitCount, Slots >= 1 && Slots < 2 ** CountW)

  // SETTINGS
  // The event takes the shadow in the cycle of its first slot when it holds
  // the token. A commit_now_i in that cycle loads the active copy only after
  // the event has taken the copy from before.
  logic tap_first;
  logic take_shadow;
  jet_cfg_t active_q;
  jet_cfg_t event_cfg;

  assign tap_first   = tap_i.active & tap_i.first;
  assign take_shadow = tap_first & tap_evt_i.commit;
  assign event_cfg   = take_shadow ? jet_cfg_i : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= CfgReset;
    else if (commit_now_i || take_shadow) active_q <= jet_cfg_i;
  end

  // EVENT COPY AT THE FIRST SLOT
  jet_cfg_t event_cfg_q;
  tap_evt_t tap_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_cfg_q <= CfgReset;
      tap_evt_q   <= '0;
    end else if (tap_first) begin
      event_cfg_q <= event_cfg;
      tap_evt_q   <= tap_evt_i;
    end
  end

  // INPUT STAGE
  cand_word_t tap_word;
  logic in_active_q;
  logic in_first_q;
  logic in_last_q;
  logic in_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cand_word_t in_word_q;  // pt, eta and phi only
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_word = cand_word_t'(tap_i.word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_active_q <= 1'b0;
      in_first_q  <= 1'b0;
      in_last_q   <= 1'b0;
      in_valid_q  <= 1'b0;
    end else begin
      in_active_q <= tap_i.active;
      in_first_q  <= tap_i.active & tap_i.first;
      in_last_q   <= tap_i.active & tap_i.last;
      in_valid_q  <= tap_i.active & tap_i.valid;
    end
  end

  always_ff @(posedge clk_i) in_word_q <= tap_word;

  // SEED ELEMENTS
  logic [NumPes:0] chain_active;
  logic [NumPes:0] chain_first;
  logic [NumPes:0] chain_last;
  logic [NumPes:0] chain_valid;
  logic [NumPes:0][OutPtW-1:0] chain_pt;
  logic [NumPes:0][OutPtW-1:0] chain_seed_threshold;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPes:0][EtaW-1:0] chain_eta;  // the last element's position and cone go nowhere
  logic [NumPes:0][PhiW-1:0] chain_phi;
  logic [NumPes:0][Dr2W-1:0] chain_cone_dr2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPes-1:0] pe_close;
  jet_t [NumPes-1:0] pe_jet;

  assign chain_active[0]         = in_active_q;
  assign chain_first[0]          = in_first_q;
  assign chain_last[0]           = in_last_q;
  assign chain_valid[0]          = in_valid_q;
  assign chain_pt[0]             = in_word_q.pt;
  assign chain_eta[0]            = in_word_q.eta;
  assign chain_phi[0]            = in_word_q.phi;
  assign chain_seed_threshold[0] = event_cfg_q.seed_threshold;
  assign chain_cone_dr2[0]       = event_cfg_q.cone_dr2;

  for (genvar j = 0; j < NumPes; j++) begin : g_pe
    gpf_jet_pe u_pe (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cand_active_i   (chain_active[j]),
        .cand_first_i    (chain_first[j]),
        .cand_last_i     (chain_last[j]),
        .cand_valid_i    (chain_valid[j]),
        .cand_pt_i       (chain_pt[j]),
        .cand_eta_i      (chain_eta[j]),
        .cand_phi_i      (chain_phi[j]),
        .seed_threshold_i(chain_seed_threshold[j]),
        .cone_dr2_i      (chain_cone_dr2[j]),
        .cand_active_o   (chain_active[j+1]),
        .cand_first_o    (chain_first[j+1]),
        .cand_last_o     (chain_last[j+1]),
        .cand_valid_o    (chain_valid[j+1]),
        .cand_pt_o       (chain_pt[j+1]),
        .cand_eta_o      (chain_eta[j+1]),
        .cand_phi_o      (chain_phi[j+1]),
        .seed_threshold_o(chain_seed_threshold[j+1]),
        .cone_dr2_o      (chain_cone_dr2[j+1]),
        .close_o         (pe_close[j]),
        .jet_o           (pe_jet[j])
    );
  end

  // JET OUTPUT
  // Elements close three cycles apart, so at most one close_o is high and
  // the jets merge in an OR.
  jet_t jet_merged;
  logic [JetIndexW-1:0] index_merged;
  logic close_any;

  always_comb begin
    jet_merged   = '0;
    index_merged = '0;
    for (int j = 0; j < NumPes; j++) begin
      jet_merged = jet_merged | pe_jet[j];
      if (pe_close[j]) index_merged = index_merged | JetIndexW'(j);
    end
  end

  assign close_any = |pe_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_o       <= '0;
      jet_index_o <= '0;
      jet_close_o <= 1'b0;
    end else begin
      jet_o       <= jet_merged;
      jet_index_o <= index_merged;
      jet_close_o <= close_any;
    end
  end

  // EVENT AT THE FIRST CLOSE
  // The first element closes before the next event's first slot can replace
  // the copy taken at the first slot, and the last element closes before the
  // next event's first close.
  tap_evt_t closing_evt_q;
  logic [JetNumW-1:0] jets_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_cfg_o     <= CfgReset;
      closing_evt_q <= '0;
      jets_q        <= '0;
    end else begin
      if (pe_close[0]) begin
        jet_cfg_o     <= event_cfg_q;
        closing_evt_q <= tap_evt_q;
      end
      if (pe_close[0]) jets_q <= JetNumW'(jet_merged.valid);
      else if (close_any) jets_q <= jets_q + JetNumW'(jet_merged.valid);
    end
  end

  // LEFTOVER COUNTS
  logic out_active;
  logic out_first;
  logic out_last;
  logic out_lost;
  logic [CountW-1:0] unclustered_q;
  logic [CountW-1:0] lost_seeds_q;
  logic [CountW-1:0] unclustered_next;
  logic [CountW-1:0] lost_seeds_next;

  assign out_active = chain_active[NumPes];
  assign out_first = out_active & chain_first[NumPes];
  assign out_last = out_active & chain_last[NumPes];
  assign out_lost = chain_valid[NumPes] & chain_pt[NumPes] >= chain_seed_threshold[NumPes];
  assign unclustered_next = (out_first ? '0 : unclustered_q) + CountW'(chain_valid[NumPes]);
  assign lost_seeds_next = (out_first ? '0 : lost_seeds_q) + CountW'(out_lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unclustered_q <= '0;
      lost_seeds_q  <= '0;
    end else if (out_active) begin
      unclustered_q <= unclustered_next;
      lost_seeds_q  <= lost_seeds_next;
    end
  end

  // EVENT RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o       <= '0;
      evt_valid_o <= 1'b0;
    end else begin
      evt_valid_o <= out_last;
      if (out_last) begin
        evt_o.tap         <= closing_evt_q;
        evt_o.jets        <= jets_q;
        evt_o.unclustered <= unclustered_next;
        evt_o.lost_seeds  <= lost_seeds_next;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)
`endif

  // Slots leave the chain in whole events, a first slot at the start of
  // every run of active slots and a last slot at its end.
  `GPF_ASSERT(OutputStartsWithFirst, !(out_active && !$past(out_active)) || out_first, clk_i,
              check_rst_n)
  `GPF_ASSERT(OutputEndsWithLast, !(!out_active && $past(out_active)) || $past(out_last), clk_i,
              check_rst_n)
  `GPF_ASSERT(OneClose, (pe_close & (pe_close - 1'b1)) == '0, clk_i, check_rst_n)
  `GPF_ASSERT(ValidInSlot, !chain_valid[NumPes] || out_active, clk_i, check_rst_n)
  `GPF_ASSERT(LostOnlyWhenFull,
              !evt_valid_o || evt_o.lost_seeds == '0 || evt_o.jets == JetNumW'(NumPes), clk_i,
              check_rst_n)
  `GPF_ASSERT(JetsInRange, jets_q <= JetNumW'(NumPes), clk_i, check_rst_n)
  `GPF_ASSERT(JetOnlyOnClose, jet_close_o || jet_o == '0, clk_i, check_rst_n)

  // The formal tools do not take $isunknown
`ifndef FORMAL
  `GPF_ASSERT_KNOWN(TapKnown, {tap_i.active, tap_i.first, tap_i.last, tap_i.valid}, clk_i,
                    check_rst_n)
  `GPF_ASSERT_KNOWN(CloseKnown, pe_close, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(EvtValidKnown, evt_valid_o, clk_i, check_rst_n)
`endif

endmodule
