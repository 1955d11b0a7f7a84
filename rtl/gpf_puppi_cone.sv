// PUPPI cone sum of one slice of eight PV track lanes for every neutral.
`include "gpf_assert.svh"

module gpf_puppi_cone
  import gpf_pkg::*;
  import gpf_puppi_tables_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic         [   SliceW-1:0]                slice_i,         // tied off per instance
    input  logic                                        trk_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                       trk_slot_i,
    input  local_track_t                                trk_i,           // pt, eta and phi only
    input  evt_desc_t                                   desc_i,          // set only
    input  logic         [  NumSets-1:0][NumTracks-1:0] pv_i,            // lanes of slice_i only
    input  slot_t                                       slot_i,
    input  lane_t                                       neutral_i,       // eta and phi only
    input  evt_desc_t                                   neutral_desc_i,  // set and token only
    input  cfg_t                                        cfg_i,           // cone radii only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        commit_now_i,
    output logic         [ConePartW-1:0]                part_o
);

  localparam int unsigned Lanes = LanesPerSlice;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned SetW = $bits(desc_i.set);
  localparam int unsigned DiffW = LocalW + 1;
  localparam int unsigned Pt2W = 2 * PtW;
  localparam int unsigned ProductW = Pt2MantW + RecipW;
  localparam int unsigned TermPad = ConeTermW - ProductW;
  localparam int unsigned ShiftW = $clog2(ConeTermW);
  localparam int unsigned Quad = ConeTermW + 1;
  localparam int unsigned Pair = ConeTermW + 2;
  localparam int unsigned Depth = ConeOutCycle - ArbiterOutCycle;
  localparam cfg_t CfgReset = cfg_default();

  typedef struct packed {
    logic signed [LocalW-1:0] eta;
    logic signed [LocalW-1:0] phi;
    logic [Pt2MantW-1:0]      mant;   // pt^2 from its leading one
    logic [Pt2ExpW-1:0]       zeros;  // leading zeros of pt^2 in 32 bits
  } lane_data_t;

  function automatic logic [4:0] leading_zeros32(logic [31:0] value);
    logic [4:0] count;
    count = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) count = 5'(31 - b);
    end
    return count;
  endfunction

  function automatic logic [3:0] leading_zeros16(logic [15:0] value);
    logic [3:0] count;
    count = '0;
    for (int b = 0; b < 16; b++) begin
      if (value[b]) count = 4'(15 - b);
    end
    return count;
  endfunction

  // ACTIVE CONFIGURATION
  logic neutral_first;
  logic load;
  logic [Dr2W-1:0] inner_q;
  logic [Dr2W-1:0] outer_q;

  assign neutral_first = slot_i.active & slot_i.first;
  assign load = commit_now_i | (neutral_first & neutral_desc_i.commit);

  // The lower limit is stored as max(rmin_sq, 1), so dR2 = 0 never enters.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_q <= (CfgReset.rmin_sq == '0) ? Dr2W'(1) : CfgReset.rmin_sq;
      outer_q <= CfgReset.r0_sq;
    end else if (load) begin
      inner_q <= (cfg_i.rmin_sq == '0) ? Dr2W'(1) : cfg_i.rmin_sq;
      outer_q <= cfg_i.r0_sq;
    end
  end

  // TRACK WRITE PIPELINE
  logic trk_here;
  logic write_q;
  logic write_live_q;
  logic [LaneW-1:0] write_lane_q;
  logic [SetW-1:0] write_set_q;
  logic signed [LocalW-1:0] write_eta_q;
  logic signed [LocalW-1:0] write_phi_q;
  logic [Pt2W-1:0] write_pt2_q;
  logic store_q;
  logic store_live_q;
  logic [LaneW-1:0] store_lane_q;
  logic [SetW-1:0] store_set_q;
  logic signed [LocalW-1:0] store_eta_q;
  logic signed [LocalW-1:0] store_phi_q;
  logic [Pt2W-1:0] store_pt2_q;
  logic [Pt2ExpW-1:0] store_zeros_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Pt2W-1:0] store_norm;  // twelve bits from the leading one used
  /* verilator lint_on UNUSEDSIGNAL */

  assign trk_here = trk_slot_i.active && trk_slot_i.slot[SlotW-1:LaneW] == (SlotW - LaneW)'(slice_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_live_q <= 1'b0;
      write_lane_q <= '0;
      write_set_q  <= '0;
      store_q      <= 1'b0;
      store_live_q <= 1'b0;
      store_lane_q <= '0;
      store_set_q  <= '0;
    end else begin
      write_q      <= trk_here;
      write_live_q <= trk_valid_i && trk_i.pt != '0;
      write_lane_q <= trk_slot_i.slot[LaneW-1:0];
      write_set_q  <= desc_i.set;
      store_q      <= write_q;
      store_live_q <= write_live_q;
      store_lane_q <= write_lane_q;
      store_set_q  <= write_set_q;
    end
  end

  always_ff @(posedge clk_i) begin
    write_eta_q   <= trk_i.eta;
    write_phi_q   <= trk_i.phi;
    write_pt2_q   <= trk_i.pt * trk_i.pt;

    store_eta_q   <= write_eta_q;
    store_phi_q   <= write_phi_q;
    store_pt2_q   <= write_pt2_q;
    store_zeros_q <= leading_zeros32(write_pt2_q);
  end

  assign store_norm = store_pt2_q << store_zeros_q;

  // LANE SETS
  // A lane is live when its slot holds a track of nonzero pt, so an empty
  // slot or a pt of 0 adds nothing whatever its PV flag.
  logic [NumSets-1:0][Lanes-1:0] live_q;
  lane_data_t lane_q[NumSets][Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= '0;
    else if (store_q) live_q[store_set_q][store_lane_q] <= store_live_q;
  end

  always_ff @(posedge clk_i) begin
    if (store_q) begin
      lane_q[store_set_q][store_lane_q].eta   <= store_eta_q;
      lane_q[store_set_q][store_lane_q].phi   <= store_phi_q;
      lane_q[store_set_q][store_lane_q].mant  <= store_norm[Pt2W-1-:Pt2MantW];
      lane_q[store_set_q][store_lane_q].zeros <= store_zeros_q;
    end
  end

  // NEUTRAL CONTROL PIPELINE
  // Index n holds the neutral that entered n cycles ago.
  logic [4:1] valid_q;
  logic [7:1][SetW-1:0] set_q;
  logic signed [LocalW-1:0] neutral_eta_q;
  logic signed [LocalW-1:0] neutral_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      set_q   <= '0;
    end else begin
      valid_q <= {valid_q[3:1], slot_i.active & neutral_i.valid};
      set_q   <= {set_q[6:1], neutral_desc_i.set};
    end
  end

  always_ff @(posedge clk_i) begin
    neutral_eta_q <= neutral_i.cand.eta;
    neutral_phi_q <= neutral_i.cand.phi;
  end

  // DIFFERENCES
  // Both local values lie in [-512, 511], so each magnitude fits ten bits.
  logic signed [DiffW-1:0] eta_diff[Lanes];
  logic signed [DiffW-1:0] phi_diff[Lanes];
  logic [LocalW-1:0] eta_dist_q[Lanes];
  logic [LocalW-1:0] phi_dist_q[Lanes];

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      eta_diff[j] = DiffW'(neutral_eta_q) - DiffW'(lane_q[set_q[1]][j].eta);
      phi_diff[j] = DiffW'(neutral_phi_q) - DiffW'(lane_q[set_q[1]][j].phi);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      eta_dist_q[j] <= LocalW'(eta_diff[j] < 0 ? -eta_diff[j] : eta_diff[j]);
      phi_dist_q[j] <= LocalW'(phi_diff[j] < 0 ? -phi_diff[j] : phi_diff[j]);
    end
  end

  // SQUARES
  logic [2*LocalW-1:0] eta_square_q[Lanes];
  logic [2*LocalW-1:0] phi_square_q[Lanes];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      eta_square_q[j] <= eta_dist_q[j] * eta_dist_q[j];
      phi_square_q[j] <= phi_dist_q[j] * phi_dist_q[j];
    end
  end

  // DISTANCE
  logic [Dr2FullW-1:0] dr2_q[Lanes];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      dr2_q[j] <= Dr2FullW'(eta_square_q[j]) + Dr2FullW'(phi_square_q[j]);
    end
  end

  // CONE LIMITS AND LEADING ONE
  // In the cone dR2 is at most r0_sq, so only its low 16 bits go on.
  logic [SetW-1:0] limit_set;
  logic [Lanes-1:0] lead_cone_q;
  logic [Dr2W-1:0] lead_dr2_q[Lanes];
  logic [3:0] lead_zeros_q[Lanes];

  assign limit_set = set_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_cone_q <= '0;
    end else begin
      for (int j = 0; j < Lanes; j++) begin
        lead_cone_q[j] <= valid_q[4] && live_q[limit_set][j] &&
            pv_i[limit_set][{slice_i, LaneW'(j)}] && dr2_q[j] >= Dr2FullW'(inner_q) &&
            dr2_q[j] <= Dr2FullW'(outer_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      lead_dr2_q[j]   <= dr2_q[j][Dr2W-1:0];
      lead_zeros_q[j] <= leading_zeros16(dr2_q[j][Dr2W-1:0]);
    end
  end

  // MANTISSA AND TERM SHIFT
  // The term is (pm * RECIP[m]) placed at the top of 48 bits and shifted right
  // by 26 - (pe - e - 5) = (31 - pe) + e, which covers both signs of the shift.
  logic [SetW-1:0] norm_set;
  logic [Dr2W-1:0] dr2_norm[Lanes];
  logic [Lanes-1:0] norm_cone_q;
  logic [TableIndexW-1:0] mant_q[Lanes];
  logic [ShiftW-1:0] shift_q[Lanes];

  assign norm_set = set_q[5];

  always_comb begin
    for (int j = 0; j < Lanes; j++) dr2_norm[j] = lead_dr2_q[j] << lead_zeros_q[j];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) norm_cone_q <= '0;
    else norm_cone_q <= lead_cone_q;
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      mant_q[j] <= dr2_norm[j][Dr2W-2-:TableIndexW];
      shift_q[j] <= ShiftW'(lane_q[norm_set][j].zeros) + ShiftW'(Dr2W - 1) -
          ShiftW'(lead_zeros_q[j]);
    end
  end

  // RECIPROCAL
  logic [Lanes-1:0] recip_cone_q;
  logic [RecipW-1:0] recip_q[Lanes];
  logic [ShiftW-1:0] recip_shift_q[Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) recip_cone_q <= '0;
    else recip_cone_q <= norm_cone_q;
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      recip_q[j]       <= recip_entry(mant_q[j]);
      recip_shift_q[j] <= shift_q[j];
    end
  end

  // PRODUCT
  logic [SetW-1:0] product_set;
  logic [Lanes-1:0] product_cone_q;
  logic [ProductW-1:0] product_q[Lanes];
  logic [ShiftW-1:0] product_shift_q[Lanes];

  assign product_set = set_q[7];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) product_cone_q <= '0;
    else product_cone_q <= recip_cone_q;
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      product_q[j]       <= lane_q[product_set][j].mant * recip_q[j];
      product_shift_q[j] <= recip_shift_q[j];
    end
  end

  // TERMS
  logic [ConeTermW-1:0] term_q[Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < Lanes; j++) term_q[j] <= '0;
    end else begin
      for (int j = 0; j < Lanes; j++) begin
        term_q[j] <= product_cone_q[j] ? {product_q[j], TermPad'(0)} >> product_shift_q[j] : '0;
      end
    end
  end

  // ADDER TREE
  logic [Quad-1:0] quad_q[Lanes/2];
  logic [Pair-1:0] pair_q[Lanes/4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < Lanes / 2; j++) quad_q[j] <= '0;
      for (int j = 0; j < Lanes / 4; j++) pair_q[j] <= '0;
      part_o <= '0;
    end else begin
      for (int j = 0; j < Lanes / 2; j++) begin
        quad_q[j] <= Quad'(term_q[2*j]) + Quad'(term_q[2*j+1]);
      end
      for (int j = 0; j < Lanes / 4; j++) begin
        pair_q[j] <= Pair'(quad_q[2*j]) + Pair'(quad_q[2*j+1]);
      end
      part_o <= ConePartW'(pair_q[0]) + ConePartW'(pair_q[1]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic trk_more;  // another track slot follows
  logic neutral_more;  // another neutral slot follows

  assign trk_more = trk_slot_i.active && !trk_slot_i.last;
  assign neutral_more = slot_i.active && !slot_i.last;
`endif

  `GPF_ASSERT_INIT(SlicesFillSlots, NumSlices * Lanes == NumTracks && SliceW + LaneW == TrkSlotW)
  `GPF_ASSERT_INIT(EightLanes, Lanes == 8)
  `GPF_ASSERT_INIT(TermFits, ProductW + TermPad == ConeTermW)
  `GPF_ASSERT_INIT(DepthMatches, Depth == 12)
  `GPF_ASSERT(TrkSetInRange, trk_slot_i.active |-> desc_i.set < SetW'(NumSets))
  `GPF_ASSERT(TrkSlotBounded, trk_slot_i.active |-> trk_slot_i.slot < SlotW'(NumTracks))
  `GPF_ASSERT(TrkSlotsCount, trk_more |=> trk_slot_i.slot == $past(trk_slot_i.slot) + 1'b1)
  `GPF_ASSERT(NeutralSetInRange, slot_i.active |-> neutral_desc_i.set < SetW'(NumSets))
  `GPF_ASSERT(NeutralSlotsCount, neutral_more |=> slot_i.slot == $past(slot_i.slot) + 1'b1)
  `GPF_ASSERT(NeutralInSlot, neutral_i.valid |-> slot_i.active)
  `GPF_ASSERT(NeutralFirstAtZero, neutral_first |-> slot_i.slot == '0)
  `GPF_ASSERT(LimitsSettled, load |-> valid_q[3:1] == '0)
  `GPF_ASSERT_KNOWN(PartKnown, part_o)
  `GPF_ASSERT(SliceSteady, $stable(slice_i))

  for (genvar j = 0; j < Lanes; j++) begin : g_lane_checks
    `GPF_ASSERT(ShiftInRange, norm_cone_q[j] |-> shift_q[j] <= ShiftW'(ConeTermW - 2))
  end

endmodule
