// One tau of the tau chain, built around the seed of its holding register.
`include "gpf_assert.svh"

module gpf_tau_pe
  import gpf_pkg::*;
#(
    parameter int unsigned Slots = NumSlots
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 seed_write_i,
    input  tau_seed_t            seed_i,
    input  tau_slot_t            slot_i,
    input  logic                 taken_i,
    input  logic      [Dr2W-1:0] signal_dr2_i,  // the event's, with slot_i.first
    input  logic      [Dr2W-1:0] iso_dr2_i,
    output tau_slot_t            slot_o,
    output logic                 taken_o,
    output logic      [Dr2W-1:0] signal_dr2_o,
    output logic      [Dr2W-1:0] iso_dr2_o,
    output logic                 close_o,
    output tau_t                 tau_o
);

  localparam int unsigned PtSumW = TauPtW + 1;
  localparam int unsigned IsoSumW = OutPtW + 1;
  localparam logic [TauPtW-1:0] PtMax = '1;
  localparam logic [TauIsoW-1:0] IsoMax = '1;

  `GPF_ASSERT_INIT(SlotsFitCount, Slots >= 1 && Slots < 2 ** TauCountW)
  `GPF_ASSERT_INIT(SlotsFitCharge, Slots < 2 ** (TauChargeW - 1))
  `GPF_ASSERT_INIT(IsoBelowSlotPt, TauIsoW <= OutPtW)

  // SEED
  // The next event's seed arrives while this event is still in the PE, so
  // it waits in the holding register. Slot 0 is compared with the holding
  // register directly, and the working copy takes it for the other slots.
  tau_seed_t holding_q;
  tau_seed_t working_q;
  tau_seed_t seed;
  logic load_event;

  assign load_event = slot_i.active & slot_i.first;
  assign seed = load_event ? holding_q : working_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) holding_q <= '0;
    else if (seed_write_i) holding_q <= seed_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) working_q <= '0;
    else if (load_event) working_q <= holding_q;
  end

  // SETTINGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_dr2_o <= '0;
      iso_dr2_o    <= '0;
    end else if (load_event) begin
      signal_dr2_o <= signal_dr2_i;
      iso_dr2_o    <= iso_dr2_i;
    end
  end

  // CONE GEOMETRY
  logic far;
  logic [ConeDr2W-1:0] dr2;

  gpf_cone_test u_cone (
      .clk_i     (clk_i),
      .eta_i     (slot_i.eta),
      .phi_i     (slot_i.phi),
      .seed_eta_i(seed.eta),
      .seed_phi_i(seed.phi),
      .far_o     (far),
      .dr2_o     (dr2)
  );

  // DIFFERENCE STAGE
  logic diff_active_q;
  logic diff_first_q;
  logic diff_last_q;
  logic diff_valid_q;
  logic diff_taken_q;
  logic diff_compare_q;  // valid slot and a seed to compare with
  pid_e diff_id_q;
  logic [OutPtW-1:0] diff_pt_q;
  logic signed [EtaW-1:0] diff_eta_q;
  logic signed [PhiW-1:0] diff_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_active_q  <= 1'b0;
      diff_first_q   <= 1'b0;
      diff_last_q    <= 1'b0;
      diff_valid_q   <= 1'b0;
      diff_taken_q   <= 1'b0;
      diff_compare_q <= 1'b0;
    end else begin
      diff_active_q  <= slot_i.active;
      diff_first_q   <= slot_i.active & slot_i.first;
      diff_last_q    <= slot_i.active & slot_i.last;
      diff_valid_q   <= slot_i.active & slot_i.valid;
      diff_taken_q   <= slot_i.active & slot_i.valid & taken_i;
      diff_compare_q <= slot_i.active & slot_i.valid & seed.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_id_q  <= slot_i.id;
    diff_pt_q  <= slot_i.pt;
    diff_eta_q <= slot_i.eta;
    diff_phi_q <= slot_i.phi;
  end

  // SQUARE STAGE
  logic square_active_q;
  logic square_first_q;
  logic square_last_q;
  logic square_valid_q;
  logic square_taken_q;
  logic square_compare_q;
  pid_e square_id_q;
  logic [OutPtW-1:0] square_pt_q;
  logic signed [EtaW-1:0] square_eta_q;
  logic signed [PhiW-1:0] square_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_active_q  <= 1'b0;
      square_first_q   <= 1'b0;
      square_last_q    <= 1'b0;
      square_valid_q   <= 1'b0;
      square_taken_q   <= 1'b0;
      square_compare_q <= 1'b0;
    end else begin
      square_active_q  <= diff_active_q;
      square_first_q   <= diff_first_q;
      square_last_q    <= diff_last_q;
      square_valid_q   <= diff_valid_q;
      square_taken_q   <= diff_taken_q;
      square_compare_q <= diff_compare_q;
    end
  end

  always_ff @(posedge clk_i) begin
    square_id_q  <= diff_id_q;
    square_pt_q  <= diff_pt_q;
    square_eta_q <= diff_eta_q;
    square_phi_q <= diff_phi_q;
  end

  // CONE STAGE
  logic prong;
  logic strip;
  logic in_signal;
  logic in_iso;
  logic take;
  logic isolate;

  assign prong = square_id_q inside {PidHadronNeg, PidHadronPos};
  assign strip = square_id_q inside {PidPhoton, PidElectronNeg, PidElectronPos};
  assign in_signal = !far && dr2 <= ConeDr2W'(signal_dr2_o);
  assign in_iso = !far && dr2 <= ConeDr2W'(iso_dr2_o);
  assign take = square_compare_q & !square_taken_q & (prong | strip) & in_signal;
  assign isolate = square_compare_q & !take & in_iso;

  // SLOT TO THE NEXT PE
  logic out_active_q;
  logic out_first_q;
  logic out_last_q;
  logic out_valid_q;
  pid_e out_id_q;
  logic [OutPtW-1:0] out_pt_q;
  logic signed [EtaW-1:0] out_eta_q;
  logic signed [PhiW-1:0] out_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_active_q <= 1'b0;
      out_first_q  <= 1'b0;
      out_last_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      taken_o      <= 1'b0;
    end else begin
      out_active_q <= square_active_q;
      out_first_q  <= square_first_q;
      out_last_q   <= square_last_q;
      out_valid_q  <= square_valid_q;
      taken_o      <= square_taken_q | take;
    end
  end

  always_ff @(posedge clk_i) begin
    out_id_q  <= square_id_q;
    out_pt_q  <= square_pt_q;
    out_eta_q <= square_eta_q;
    out_phi_q <= square_phi_q;
  end

  always_comb begin
    slot_o.active = out_active_q;
    slot_o.first  = out_first_q;
    slot_o.last   = out_last_q;
    slot_o.valid  = out_valid_q;
    slot_o.id     = out_id_q;
    slot_o.phi    = out_phi_q;
    slot_o.eta    = out_eta_q;
    slot_o.pt     = out_pt_q;
  end

  // RUNNING SUMS
  // Both saturating sums are formed from every slot and only selected by
  // the cone compare, which keeps the adders off the compare path.
  logic [TauPtW-1:0] pt_q;
  logic [TauIsoW-1:0] iso_q;
  logic [TauCountW-1:0] prongs_q;
  logic [TauCountW-1:0] strips_q;
  logic signed [TauChargeW-1:0] charge_q;
  logic [PtSumW-1:0] signal_sum;
  logic [IsoSumW-1:0] iso_sum;
  logic [TauPtW-1:0] signal_pt;
  logic [TauIsoW-1:0] iso_pt;
  logic signed [TauChargeW-1:0] charge_step;
  logic [TauPtW-1:0] pt_next;
  logic [TauIsoW-1:0] iso_next;
  logic [TauCountW-1:0] prongs_next;
  logic [TauCountW-1:0] strips_next;
  logic signed [TauChargeW-1:0] charge_next;
  logic close;

  assign signal_sum = PtSumW'(pt_q) + PtSumW'(square_pt_q);
  assign iso_sum = IsoSumW'(iso_q) + IsoSumW'(square_pt_q);
  assign signal_pt = signal_sum[TauPtW] ? PtMax : signal_sum[TauPtW-1:0];
  assign iso_pt = iso_sum[IsoSumW-1:TauIsoW] != '0 ? IsoMax : iso_sum[TauIsoW-1:0];

  always_comb begin
    charge_step = '0;
    if (take && square_id_q == PidHadronPos) charge_step = TauChargeW'(1);
    else if (take && square_id_q == PidHadronNeg) charge_step = -TauChargeW'(1);
  end

  assign pt_next = take ? signal_pt : pt_q;
  assign iso_next = isolate ? iso_pt : iso_q;
  assign prongs_next = prongs_q + TauCountW'(take & prong);
  assign strips_next = strips_q + TauCountW'(take & strip);
  assign charge_next = charge_q + charge_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pt_q     <= '0;
      iso_q    <= '0;
      prongs_q <= '0;
      strips_q <= '0;
      charge_q <= '0;
    end else if (close) begin
      pt_q     <= '0;
      iso_q    <= '0;
      prongs_q <= '0;
      strips_q <= '0;
      charge_q <= '0;
    end else begin
      pt_q     <= pt_next;
      iso_q    <= iso_next;
      prongs_q <= prongs_next;
      strips_q <= strips_next;
      charge_q <= charge_next;
    end
  end

  // CLOSE
  // The tau leaves with the last slot's take, and the chain registers it.
  assign close   = square_active_q & square_last_q;
  assign close_o = close;

  always_comb begin
    tau_o = '0;
    if (close && working_q.valid) begin
      tau_o.valid  = 1'b1;
      tau_o.iso    = iso_next;
      tau_o.charge = charge_next;
      tau_o.strips = strips_next;
      tau_o.prongs = prongs_next;
      tau_o.phi    = working_q.phi;
      tau_o.eta    = working_q.eta;
      tau_o.pt     = pt_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)

  logic [TauCountW:0] members;
  logic signed [TauChargeW:0] charge_wide;
  logic signed [TauChargeW:0] prongs_wide;

  assign members = (TauCountW + 1)'(prongs_q) + (TauCountW + 1)'(strips_q);
  assign charge_wide = (TauChargeW + 1)'(charge_q);
  assign prongs_wide = (TauChargeW + 1)'(signed'({1'b0, prongs_q}));
`endif

  `GPF_ASSERT(TakeNeedsSeed, !take || working_q.valid, clk_i, check_rst_n)
  `GPF_ASSERT(MarkersInSlot, out_active_q || !(out_first_q || out_last_q || out_valid_q), clk_i,
              check_rst_n)
  `GPF_ASSERT(TakenOnlyValid, !taken_o || out_valid_q, clk_i, check_rst_n)
  `GPF_ASSERT(IsolateNeedsSeed, !isolate || working_q.valid, clk_i, check_rst_n)
  `GPF_ASSERT(CloseBeforeNextEvent, !close || !load_event, clk_i, check_rst_n)
  `GPF_ASSERT(HoldingNotOnFirst, !(seed_write_i && load_event), clk_i, check_rst_n)
  `GPF_ASSERT(MembersFitSlots, members <= (TauCountW + 1)'(Slots), clk_i, check_rst_n)
  `GPF_ASSERT(ChargeWithinProngs, charge_wide <= prongs_wide && -charge_wide <= prongs_wide, clk_i,
              check_rst_n)
  `GPF_ASSERT(ChargeParity, charge_q[0] == prongs_q[0], clk_i, check_rst_n)
  `GPF_ASSERT(EmptyHoldsNothing,
              working_q.valid || (pt_q == '0 && iso_q == '0 && members == '0 && charge_q == '0),
              clk_i, check_rst_n)

  // The formal tools do not take $isunknown
`ifndef FORMAL
  `GPF_ASSERT_KNOWN(TakeKnown, take, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(IsolateKnown, isolate, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(CloseKnown, close, clk_i, check_rst_n)
`endif

endmodule
