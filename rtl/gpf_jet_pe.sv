// One seed of the jet chain, with its cone test and the running jet.
`include "gpf_assert.svh"

module gpf_jet_pe
  import gpf_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     cand_active_i,
    input  logic                     cand_first_i,
    input  logic                     cand_last_i,
    input  logic                     cand_valid_i,
    input  logic        [OutPtW-1:0] cand_pt_i,
    input  logic signed [  EtaW-1:0] cand_eta_i,
    input  logic signed [  PhiW-1:0] cand_phi_i,
    input  logic        [OutPtW-1:0] seed_threshold_i,  // the event's, with cand_first_i
    input  logic        [  Dr2W-1:0] cone_dr2_i,
    output logic                     cand_active_o,
    output logic                     cand_first_o,
    output logic                     cand_last_o,
    output logic                     cand_valid_o,
    output logic        [OutPtW-1:0] cand_pt_o,
    output logic signed [  EtaW-1:0] cand_eta_o,
    output logic signed [  PhiW-1:0] cand_phi_o,
    output logic        [OutPtW-1:0] seed_threshold_o,
    output logic        [  Dr2W-1:0] cone_dr2_o,
    output logic                     close_o,
    output jet_t                     jet_o
);

  localparam int unsigned PtSumW = JetPtW + 1;
  localparam logic [JetPtW-1:0] PtMax = '1;

  // SETTINGS
  // Each element keeps the settings of the event in its stages and hands
  // them to the next element, which takes them with the first slot.
  logic load_settings;
  logic [OutPtW-1:0] seed_threshold;

  assign load_settings  = cand_active_i & cand_first_i;
  assign seed_threshold = load_settings ? seed_threshold_i : seed_threshold_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_threshold_o <= '0;
      cone_dr2_o       <= '0;
    end else if (load_settings) begin
      seed_threshold_o <= seed_threshold_i;
      cone_dr2_o       <= cone_dr2_i;
    end
  end

  // SEED STAGE
  // A seed is stored at this stage, so the next slot's differences already
  // see it, and no slot of the event before the seed can be taken because
  // each slot carries whether the seed existed when it passed here.
  logic seeded_q;
  logic signed [EtaW-1:0] seed_eta_q;
  logic signed [PhiW-1:0] seed_phi_q;
  logic seeding;
  logic close;

  assign seeding = cand_active_i & cand_valid_i & !seeded_q & cand_pt_i >= seed_threshold;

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
  // The distance to the seed takes the three stages beside the slot, and far
  // and dr2 belong to the slot in the cone stage.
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

  logic diff_active_q;
  logic diff_first_q;
  logic diff_last_q;
  logic diff_valid_q;  // still unclaimed, not the seed
  logic diff_compare_q;  // the seed was there when the slot passed
  logic [OutPtW-1:0] diff_pt_q;
  logic signed [EtaW-1:0] diff_eta_q;
  logic signed [PhiW-1:0] diff_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_active_q  <= 1'b0;
      diff_first_q   <= 1'b0;
      diff_last_q    <= 1'b0;
      diff_valid_q   <= 1'b0;
      diff_compare_q <= 1'b0;
    end else begin
      diff_active_q  <= cand_active_i;
      diff_first_q   <= cand_active_i & cand_first_i;
      diff_last_q    <= cand_active_i & cand_last_i;
      diff_valid_q   <= cand_active_i & cand_valid_i & !seeding;
      diff_compare_q <= cand_active_i & cand_valid_i & seeded_q;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_pt_q  <= cand_pt_i;
    diff_eta_q <= cand_eta_i;
    diff_phi_q <= cand_phi_i;
  end

  // SQUARE STAGE
  logic square_active_q;
  logic square_first_q;
  logic square_last_q;
  logic square_valid_q;
  logic square_compare_q;
  logic [OutPtW-1:0] square_pt_q;
  logic signed [EtaW-1:0] square_eta_q;
  logic signed [PhiW-1:0] square_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_active_q  <= 1'b0;
      square_first_q   <= 1'b0;
      square_last_q    <= 1'b0;
      square_valid_q   <= 1'b0;
      square_compare_q <= 1'b0;
    end else begin
      square_active_q  <= diff_active_q;
      square_first_q   <= diff_first_q;
      square_last_q    <= diff_last_q;
      square_valid_q   <= diff_valid_q;
      square_compare_q <= diff_compare_q;
    end
  end

  always_ff @(posedge clk_i) begin
    square_pt_q  <= diff_pt_q;
    square_eta_q <= diff_eta_q;
    square_phi_q <= diff_phi_q;
  end

  // CONE STAGE
  logic take;

  assign take = square_compare_q & !far & dr2 <= ConeDr2W'(cone_dr2_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_active_o <= 1'b0;
      cand_first_o  <= 1'b0;
      cand_last_o   <= 1'b0;
      cand_valid_o  <= 1'b0;
    end else begin
      cand_active_o <= square_active_q;
      cand_first_o  <= square_first_q;
      cand_last_o   <= square_last_q;
      cand_valid_o  <= square_valid_q & !take;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_pt_o  <= square_pt_q;
    cand_eta_o <= square_eta_q;
    cand_phi_o <= square_phi_q;
  end

  // RUNNING JET
  // The seed loads the jet in the seed stage and members add in the cone
  // stage. The two never meet in one cycle, because a slot two behind the seed
  // passed while the element was empty and is not compared.
  logic [JetPtW-1:0] pt_q;
  logic [JetCountW-1:0] count_q;
  logic saturated_q;
  logic [PtSumW-1:0] pt_sum;
  logic [JetPtW-1:0] pt_next;
  logic [JetCountW-1:0] count_next;
  logic saturated_next;

  assign pt_sum = PtSumW'(pt_q) + PtSumW'(square_pt_q);
  assign pt_next = !take ? pt_q : pt_sum[JetPtW] ? PtMax : pt_sum[JetPtW-1:0];
  assign count_next = take ? count_q + 1'b1 : count_q;
  assign saturated_next = saturated_q | (take & pt_sum[JetPtW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pt_q        <= '0;
      count_q     <= '0;
      saturated_q <= 1'b0;
    end else if (seeding) begin
      pt_q        <= JetPtW'(cand_pt_i);
      count_q     <= JetCountW'(1);
      saturated_q <= 1'b0;
    end else if (close) begin
      pt_q        <= '0;
      count_q     <= '0;
      saturated_q <= 1'b0;
    end else begin
      pt_q        <= pt_next;
      count_q     <= count_next;
      saturated_q <= saturated_next;
    end
  end

  // CLOSE
  // The jet leaves with the last slot's take included, as that slot leaves
  // the cone stage, and the element is empty again for the next first slot.
  // close_o and jet_o are not registered here. The chain registers them.
  assign close   = square_active_q & square_last_q;
  assign close_o = close;

  always_comb begin
    jet_o = '0;
    if (close && seeded_q) begin
      jet_o.valid     = 1'b1;
      jet_o.saturated = saturated_next;
      jet_o.count     = count_next;
      jet_o.phi       = seed_phi_q;
      jet_o.eta       = seed_eta_q;
      jet_o.pt        = pt_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)

  // dR2 of the spec from the positions of the cone stage, squared after the clamp
  function automatic logic [JetDr2W-1:0] spec_dr2(int eta, int phi, int seed_eta, int seed_phi);
    int deta;
    int dphi;
    logic signed [JetDiffW-1:0] eta_part;
    logic signed [JetDiffW-1:0] phi_part;
    deta = eta - seed_eta;
    dphi = phi - seed_phi;
    if (dphi >= PhiHalfTurn) dphi -= PhiTurn;
    else if (dphi < -PhiHalfTurn) dphi += PhiTurn;
    if (deta > JetDiffClamp) deta = JetDiffClamp;
    if (deta < -JetDiffClamp) deta = -JetDiffClamp;
    if (dphi > JetDiffClamp) dphi = JetDiffClamp;
    if (dphi < -JetDiffClamp) dphi = -JetDiffClamp;
    eta_part = JetDiffW'(deta);
    phi_part = JetDiffW'(dphi);
    return JetDr2W'(eta_part * eta_part) + JetDr2W'(phi_part * phi_part);
  endfunction

  logic in_cone;

  assign in_cone = spec_dr2(
      int'(square_eta_q), int'(square_phi_q), int'(seed_eta_q), int'(seed_phi_q)
  ) <= JetDr2W'(cone_dr2_o);
`endif

  `GPF_ASSERT(SeedNotWithTake, !(seeding && take), clk_i, check_rst_n)
  `GPF_ASSERT(TakeNeedsSeed, !take || seeded_q, clk_i, check_rst_n)
  `GPF_ASSERT(CloseBeforeNextEvent, !close || !cand_active_i, clk_i, check_rst_n)
  `GPF_ASSERT(CountFits, count_q <= JetCountW'(NumSlots), clk_i, check_rst_n)
  `GPF_ASSERT(EmptyHoldsNothing, seeded_q || (pt_q == '0 && count_q == '0 && !saturated_q), clk_i,
              check_rst_n)

  // The formal tools do not take $isunknown. The cone task of the proof
  // compares dr2 with the spec instead of TakeInCone, which would make every
  // task prove two square circuits equal.
`ifndef FORMAL
  `GPF_ASSERT(TakeInCone, !square_valid_q || take == (square_compare_q && in_cone), clk_i,
              check_rst_n)
  `GPF_ASSERT_KNOWN(SeedingKnown, seeding, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(TakeKnown, take, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(CloseKnown, close, clk_i, check_rst_n)
`endif

endmodule
