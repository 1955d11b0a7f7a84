// One seed element of the tau seed chain, with the signal cone that blocks later seeds.
`include "gpf_assert.svh"

module gpf_tau_seed_pe
  import gpf_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   cand_active_i,
    input  logic                   cand_first_i,
    input  logic                   cand_last_i,
    input  logic                   cand_seed_i,    // seed candidate, not blocked, not a seed
    input  logic signed [EtaW-1:0] cand_eta_i,
    input  logic signed [PhiW-1:0] cand_phi_i,
    input  logic        [Dr2W-1:0] signal_dr2_i,   // the event's, with cand_first_i
    output logic                   cand_active_o,
    output logic                   cand_first_o,
    output logic                   cand_last_o,
    output logic                   cand_seed_o,
    output logic signed [EtaW-1:0] cand_eta_o,
    output logic signed [PhiW-1:0] cand_phi_o,
    output logic        [Dr2W-1:0] signal_dr2_o,
    output logic                   close_o,
    output tau_seed_t              seed_o
);

  // SETTINGS
  logic load_settings;

  assign load_settings = cand_active_i & cand_first_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) signal_dr2_o <= '0;
    else if (load_settings) signal_dr2_o <= signal_dr2_i;
  end

  // SEED STAGE
  // The first candidate that reaches an empty element becomes its seed. Every
  // later candidate of the event is compared with it and leaves blocked when
  // the seed's signal cone holds it.
  logic seeded_q;
  logic signed [EtaW-1:0] seed_eta_q;
  logic signed [PhiW-1:0] seed_phi_q;
  logic seeding;
  logic close;

  assign seeding = cand_active_i & cand_seed_i & !seeded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q   <= 1'b0;
      seed_eta_q <= '0;
      seed_phi_q <= '0;
    end else if (seeding) begin
      seeded_q   <= 1'b1;
      seed_eta_q <= cand_eta_i;
      seed_phi_q <= cand_phi_i;
    end else if (close) begin
      seeded_q <= 1'b0;
    end
  end

  // CONE TEST
  logic far;
  logic [ConeDr2W-1:0] dr2;

  gpf_cone_test u_cone (
      .clk_i     (clk_i),
      .eta_i     (cand_eta_i),
      .phi_i     (cand_phi_i),
      .seed_eta_i(seed_eta_q),
      .seed_phi_i(seed_phi_q),
      .far_o     (far),
      .dr2_o     (dr2)
  );

  // DIFFERENCE STAGE
  // A candidate that passes a full element is compared, and one that meets an
  // empty element has just become its seed, so one bit serves for both.
  logic diff_active_q;
  logic diff_first_q;
  logic diff_last_q;
  logic diff_compare_q;  // candidate that meets this element's seed
  logic signed [EtaW-1:0] diff_eta_q;
  logic signed [PhiW-1:0] diff_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_active_q  <= 1'b0;
      diff_first_q   <= 1'b0;
      diff_last_q    <= 1'b0;
      diff_compare_q <= 1'b0;
    end else begin
      diff_active_q  <= cand_active_i;
      diff_first_q   <= cand_active_i & cand_first_i;
      diff_last_q    <= cand_active_i & cand_last_i;
      diff_compare_q <= cand_active_i & cand_seed_i & seeded_q;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_eta_q <= cand_eta_i;
    diff_phi_q <= cand_phi_i;
  end

  // SQUARE STAGE
  logic square_active_q;
  logic square_first_q;
  logic square_last_q;
  logic square_compare_q;
  logic signed [EtaW-1:0] square_eta_q;
  logic signed [PhiW-1:0] square_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_active_q  <= 1'b0;
      square_first_q   <= 1'b0;
      square_last_q    <= 1'b0;
      square_compare_q <= 1'b0;
    end else begin
      square_active_q  <= diff_active_q;
      square_first_q   <= diff_first_q;
      square_last_q    <= diff_last_q;
      square_compare_q <= diff_compare_q;
    end
  end

  always_ff @(posedge clk_i) begin
    square_eta_q <= diff_eta_q;
    square_phi_q <= diff_phi_q;
  end

  // CONE STAGE
  logic in_signal;
  logic block;

  assign in_signal = !far & dr2 <= ConeDr2W'(signal_dr2_o);
  assign block = square_compare_q & in_signal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_active_o <= 1'b0;
      cand_first_o  <= 1'b0;
      cand_last_o   <= 1'b0;
      cand_seed_o   <= 1'b0;
    end else begin
      cand_active_o <= square_active_q;
      cand_first_o  <= square_first_q;
      cand_last_o   <= square_last_q;
      cand_seed_o   <= square_compare_q & !block;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_eta_o <= square_eta_q;
    cand_phi_o <= square_phi_q;
  end

  // CLOSE
  // The element hands its seed over as the last slot leaves the cone stage,
  // and is empty for the next event's first slot. The chain registers close_o
  // and seed_o.
  assign close   = square_active_q & square_last_q;
  assign close_o = close;

  always_comb begin
    seed_o = '0;
    if (close && seeded_q) begin
      seed_o.valid = 1'b1;
      seed_o.eta   = seed_eta_q;
      seed_o.phi   = seed_phi_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)

  // dR2 of the spec from the positions of the cone stage, squared after the clamp
  function automatic logic [JetDr2W-1:0] spec_dr2(int eta, int phi, int seed_eta, int seed_phi);
    int deta;
    int dphi;
    deta = eta - seed_eta;
    dphi = phi - seed_phi;
    if (dphi >= PhiHalfTurn) dphi -= PhiTurn;
    else if (dphi < -PhiHalfTurn) dphi += PhiTurn;
    if (deta > JetDiffClamp) deta = JetDiffClamp;
    if (deta < -JetDiffClamp) deta = -JetDiffClamp;
    if (dphi > JetDiffClamp) dphi = JetDiffClamp;
    if (dphi < -JetDiffClamp) dphi = -JetDiffClamp;
    return JetDr2W'(deta * deta + dphi * dphi);
  endfunction

  logic spec_in_signal;

  assign spec_in_signal = spec_dr2(
      int'(square_eta_q), int'(square_phi_q), int'(seed_eta_q), int'(seed_phi_q)
  ) <= JetDr2W'(signal_dr2_o);
`endif

  `GPF_ASSERT(CompareNeedsSeed, !square_compare_q || seeded_q, clk_i, check_rst_n)
  `GPF_ASSERT(MarkersInSlot, square_active_q || !(square_first_q || square_last_q), clk_i,
              check_rst_n)
  `GPF_ASSERT(CloseBeforeNextEvent, !close || !cand_active_i, clk_i, check_rst_n)
  `GPF_ASSERT(SeedOnlyOnClose, close || seed_o == '0, clk_i, check_rst_n)

  // The formal tools do not take $isunknown, and the proofs check the block
  // against their own distance.
`ifndef FORMAL
  `GPF_ASSERT(BlockInSignalCone, !square_compare_q || block == spec_in_signal, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(SeedingKnown, seeding, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(BlockKnown, block, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(CloseKnown, close, clk_i, check_rst_n)
`endif

endmodule
