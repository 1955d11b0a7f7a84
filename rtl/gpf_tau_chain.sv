// Hadronic taus of the replayed slot stream in a systolic chain of tau PEs.
`include "gpf_assert.svh"

module gpf_tau_chain
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = NumTaus,
    parameter int unsigned Slots  = NumSlots
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic      [   NumPes-1:0] seed_write_i,
    input  tau_seed_t [   NumPes-1:0] seed_i,
    input  tau_slot_t                 slot_i,
    input  tau_cfg_t                  cfg_i,         // with slot_i.first
    input  tau_evt_t                  evt_i,         // with slot_i.last
    output tau_t                      tau_o,
    output logic      [TauIndexW-1:0] tau_index_o,
    output logic                      tau_close_o,
    output tau_cfg_t                  cfg_o,
    output tau_evt_t                  evt_o,
    output logic                      evt_valid_o
);

  localparam tau_cfg_t CfgReset = tau_cfg_default();

  `GPF_ASSERT_INIT(PesFitIndex, NumPes >= 1 && NumPes <= 2 ** TauIndexW)
  `GPF_ASSERT_INIT(SlotsFitCount, Slots >= 1 && Slots < 2 ** CountW)

  // EVENT COPY AT THE FIRST AND LAST SLOT
  logic slot_first;
  logic slot_last;
  tau_cfg_t event_cfg_q;
  tau_evt_t event_evt_q;

  assign slot_first = slot_i.active & slot_i.first;
  assign slot_last  = slot_i.active & slot_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) event_cfg_q <= CfgReset;
    else if (slot_first) event_cfg_q <= cfg_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) event_evt_q <= '0;
    else if (slot_last) event_evt_q <= evt_i;
  end

  // INPUT STAGE
  logic in_active_q;
  logic in_first_q;
  logic in_last_q;
  logic in_valid_q;
  pid_e in_id_q;
  logic [OutPtW-1:0] in_pt_q;
  logic signed [EtaW-1:0] in_eta_q;
  logic signed [PhiW-1:0] in_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_active_q <= 1'b0;
      in_first_q  <= 1'b0;
      in_last_q   <= 1'b0;
      in_valid_q  <= 1'b0;
    end else begin
      in_active_q <= slot_i.active;
      in_first_q  <= slot_first;
      in_last_q   <= slot_last;
      in_valid_q  <= slot_i.active & slot_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    in_id_q  <= slot_i.id;
    in_pt_q  <= slot_i.pt;
    in_eta_q <= slot_i.eta;
    in_phi_q <= slot_i.phi;
  end

  // TAU PES
  tau_slot_t [NumPes:0] chain_slot;
  logic [NumPes:0] chain_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPes:0][Dr2W-1:0] chain_signal_dr2;  // the last PE's settings go nowhere
  logic [NumPes:0][Dr2W-1:0] chain_iso_dr2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPes-1:0] pe_close;
  tau_t [NumPes-1:0] pe_tau;

  always_comb begin
    chain_slot[0].active = in_active_q;
    chain_slot[0].first  = in_first_q;
    chain_slot[0].last   = in_last_q;
    chain_slot[0].valid  = in_valid_q;
    chain_slot[0].id     = in_id_q;
    chain_slot[0].phi    = in_phi_q;
    chain_slot[0].eta    = in_eta_q;
    chain_slot[0].pt     = in_pt_q;
  end

  assign chain_taken[0]      = 1'b0;
  assign chain_signal_dr2[0] = event_cfg_q.signal_dr2;
  assign chain_iso_dr2[0]    = event_cfg_q.iso_dr2;

  for (genvar j = 0; j < NumPes; j++) begin : g_pe
    gpf_tau_pe #(
        .Slots(Slots)
    ) u_pe (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .seed_write_i(seed_write_i[j]),
        .seed_i      (seed_i[j]),
        .slot_i      (chain_slot[j]),
        .taken_i     (chain_taken[j]),
        .signal_dr2_i(chain_signal_dr2[j]),
        .iso_dr2_i   (chain_iso_dr2[j]),
        .slot_o      (chain_slot[j+1]),
        .taken_o     (chain_taken[j+1]),
        .signal_dr2_o(chain_signal_dr2[j+1]),
        .iso_dr2_o   (chain_iso_dr2[j+1]),
        .close_o     (pe_close[j]),
        .tau_o       (pe_tau[j])
    );
  end

  // TAU OUTPUT
  // PEs close three cycles apart, so at most one close_o is high and the
  // taus merge in an OR.
  tau_t tau_merged;
  logic [TauIndexW-1:0] index_merged;
  logic close_any;

  always_comb begin
    tau_merged   = '0;
    index_merged = '0;
    for (int j = 0; j < NumPes; j++) begin
      tau_merged = tau_merged | pe_tau[j];
      if (pe_close[j]) index_merged = index_merged | TauIndexW'(j);
    end
  end

  assign close_any = |pe_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_o       <= '0;
      tau_index_o <= '0;
      tau_close_o <= 1'b0;
    end else begin
      tau_o       <= tau_merged;
      tau_index_o <= index_merged;
      tau_close_o <= close_any;
    end
  end

  // EVENT AT THE FIRST CLOSE
  // The settings and the record move on when PE 0 closes, no later than the
  // cycle in which the next event's first slot is on slot_i. The record
  // needs this second register because events can follow each other by
  // 3 * NumPes cycles, less than the 3 * NumPes + 1 from the last slot to
  // evt_o.
  tau_evt_t closing_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_o         <= CfgReset;
      closing_evt_q <= '0;
    end else if (pe_close[0]) begin
      cfg_o         <= event_cfg_q;
      closing_evt_q <= event_evt_q;
    end
  end

  // EVENT RECORD
  logic out_active;
  logic out_first;
  logic out_last;

  assign out_active = chain_slot[NumPes].active;
  assign out_first  = out_active & chain_slot[NumPes].first;
  assign out_last   = out_active & chain_slot[NumPes].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o       <= '0;
      evt_valid_o <= 1'b0;
    end else begin
      evt_valid_o <= out_last;
      if (out_last) evt_o <= closing_evt_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `GPF_CHECK_RESET(check_rst_n)

  // Every slot a PE takes leaves the last PE with its taken bit set, and
  // counts once in the prongs or strips of one tau of the event.
  logic [CountW-1:0] taken_q;
  logic [CountW-1:0] members_q;
  logic [CountW-1:0] taken_next;
  logic record_pending_q;

  assign taken_next = (out_first ? '0 : taken_q) + CountW'(out_active & chain_taken[NumPes]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q          <= '0;
      members_q        <= '0;
      record_pending_q <= 1'b0;
    end else begin
      if (out_active) taken_q <= taken_next;
      if (pe_close[0]) members_q <= CountW'(tau_merged.prongs) + CountW'(tau_merged.strips);
      else if (close_any)
        members_q <= members_q + CountW'(tau_merged.prongs) + CountW'(tau_merged.strips);
      if (pe_close[0]) record_pending_q <= 1'b1;
      else if (out_last) record_pending_q <= 1'b0;
    end
  end
`endif

  // Slots enter and leave the chain in whole events
  `GPF_ASSERT(InputStartsWithFirst, !(slot_i.active && !$past(slot_i.active)) || slot_i.first,
              clk_i, check_rst_n)
  `GPF_ASSERT(InputEndsWithLast, !(!slot_i.active && $past(slot_i.active)) || $past(slot_i.last),
              clk_i, check_rst_n)
  `GPF_ASSERT(OutputStartsWithFirst, !(out_active && !$past(out_active)) || out_first, clk_i,
              check_rst_n)
  `GPF_ASSERT(OutputEndsWithLast, !(!out_active && $past(out_active)) || $past(out_last), clk_i,
              check_rst_n)
  `GPF_ASSERT(OneClose, (pe_close & (pe_close - 1'b1)) == '0, clk_i, check_rst_n)
  `GPF_ASSERT(TauOnlyOnClose, tau_close_o || tau_o == '0, clk_i, check_rst_n)
  `GPF_ASSERT(TakenOnce, !out_last || taken_next == members_q, clk_i, check_rst_n)
  `GPF_ASSERT(RecordHeld, !(pe_close[0] && record_pending_q && !out_last), clk_i, check_rst_n)

  // The formal tools do not take $isunknown
`ifndef FORMAL
  `GPF_ASSERT_KNOWN(SlotKnown, {slot_i.active, slot_i.first, slot_i.last, slot_i.valid}, clk_i,
                    check_rst_n)
  `GPF_ASSERT_KNOWN(SeedWriteKnown, seed_write_i, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(CloseKnown, pe_close, clk_i, check_rst_n)
  `GPF_ASSERT_KNOWN(EvtValidKnown, evt_valid_o, clk_i, check_rst_n)
`endif

endmodule
