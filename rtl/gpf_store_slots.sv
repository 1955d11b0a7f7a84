// Slot allocator of one two-ended class store, link objects from the bottom and exchange objects from the top.
module gpf_store_slots
  import gpf_pkg::*;
#(
    parameter  int unsigned Capacity = 4,
    localparam int unsigned StoreSlotW    = (Capacity > 1) ? $clog2(Capacity) : 1,
    localparam int unsigned StoreCountW   = $clog2(Capacity + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0] clear_i,

    // WRITES OF THE CYCLE
    input logic                link_write_i,
    input logic                link_parity_i,
    input logic [NumSides-1:0] side_write_i,
    input logic [NumSides-1:0] side_parity_i,

    // SLOTS OF THE CYCLE
    output logic [StoreSlotW-1:0]                 link_slot_o,
    output logic [  NumSides-1:0][StoreSlotW-1:0] side_slot_o,
    output logic [  NumSides-1:0]                 side_store_o,
    output logic [  NumSides-1:0]                 side_full_o,
    output logic [  NumSides-1:0]                 lost_o,

    // BANK STATE
    output logic [1:0][Capacity-1:0][            1:0] source_o,
    output logic [1:0][NumSides-1:0][StoreCountW-1:0] side_count_o
);

  `include "gpf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam logic [1:0] SourceEmpty = 2'b00;
  localparam logic [1:0] SourceLink = 2'b01;

  typedef logic [StoreCountW-1:0] count_t;

  // Exchange codes carry the side in bit 0
  function automatic logic [1:0] side_source(logic side);
    return {1'b1, side};
  endfunction

  // BANK STATE
  count_t [NumBanks-1:0]                               link_count_q;  // L, the next link slot
  count_t [NumBanks-1:0]                               top_q;  // C - X, the lowest exchange slot
  count_t [NumBanks-1:0][NumSides-1:0]                 side_count_q;
  logic   [NumBanks-1:0][Capacity-1:0][           1:0] source_q;

  // SLOT RULE
  // Each bank applies the link write, then minus, then plus, each on the state
  // left by the one before.
  count_t [NumBanks-1:0]                               link_count_d;
  count_t [NumBanks-1:0]                               top_d;
  count_t [NumBanks-1:0][NumSides-1:0]                 side_count_d;
  logic   [NumBanks-1:0][Capacity-1:0][           1:0] source_d;
  logic   [NumBanks-1:0]                               bank_link;
  logic   [NumBanks-1:0][NumSides-1:0]                 bank_side;
  logic   [NumBanks-1:0][NumSides-1:0]                 bank_store;
  logic   [NumBanks-1:0][NumSides-1:0]                 bank_full;
  logic   [NumBanks-1:0][NumSides-1:0]                 bank_lost;
  logic   [NumBanks-1:0][NumSides-1:0][StoreSlotW-1:0] bank_side_slot;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      count_t link_count;
      count_t top;
      logic   taken;  // side of the lowest exchange slot

      link_count           = link_count_q[bank];
      top                  = top_q[bank];
      side_count_d[bank]   = side_count_q[bank];
      source_d[bank]       = source_q[bank];
      bank_link[bank]      = link_write_i && (link_parity_i == 1'(bank));
      bank_store[bank]     = '0;
      bank_full[bank]      = '0;
      bank_lost[bank]      = '0;
      bank_side_slot[bank] = '0;
      taken                = source_q[bank][StoreSlotW'(link_count)][0];

      if (bank_link[bank]) begin
        if (link_count == top) begin
          bank_lost[bank][taken] = 1'b1;
          side_count_d[bank][taken] = side_count_d[bank][taken] - 1'b1;
          top = top + 1'b1;
        end
        source_d[bank][StoreSlotW'(link_count)] = SourceLink;
        link_count = link_count + 1'b1;
      end

      for (int side = 0; side < NumSides; side++) begin
        bank_side[bank][side] = side_write_i[side] && (side_parity_i[side] == 1'(bank));
        if (bank_side[bank][side]) begin
          if (link_count != top) begin
            top = top - 1'b1;
            bank_store[bank][side] = 1'b1;
            bank_side_slot[bank][side] = StoreSlotW'(top);
            side_count_d[bank][side] = side_count_d[bank][side] + 1'b1;
            source_d[bank][StoreSlotW'(top)] = side_source(1'(side));
          end else begin
            bank_full[bank][side] = 1'b1;
          end
        end
      end

      link_count_d[bank] = link_count;
      top_d[bank]        = top;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q <= '0;
      top_q        <= {NumBanks{StoreCountW'(Capacity)}};
      side_count_q <= '0;
      source_q     <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (clear_i[bank]) begin
          link_count_q[bank] <= '0;
          top_q[bank]        <= StoreCountW'(Capacity);
          side_count_q[bank] <= '0;
          source_q[bank]     <= '0;
        end else begin
          link_count_q[bank] <= link_count_d[bank];
          top_q[bank]        <= top_d[bank];
          side_count_q[bank] <= side_count_d[bank];
          source_q[bank]     <= source_d[bank];
        end
      end
    end
  end

  // OUTPUTS
  always_comb begin
    link_slot_o  = StoreSlotW'(link_count_q[link_parity_i]);
    lost_o       = bank_lost[link_parity_i];
    side_slot_o  = '0;
    side_store_o = '0;
    side_full_o  = '0;
    for (int side = 0; side < NumSides; side++) begin
      side_slot_o[side]  = bank_side_slot[side_parity_i[side]][side];
      side_store_o[side] = bank_store[side_parity_i[side]][side];
      side_full_o[side]  = bank_full[side_parity_i[side]][side];
    end
  end

  assign source_o     = source_q;
  assign side_count_o = side_count_q;

  // ASSERTIONS
  `GPF_ASSERT_INIT(CapacityFits, Capacity >= 2 && Capacity < (1 << StoreCountW))

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_assert
    count_t                link_slots;
    count_t                exchange_slots;
    count_t [NumSides-1:0] side_slots;
    logic                  layout_ok;
    logic                  slot_clash;
    logic                  exchange_on_link;

    always_comb begin
      link_slots     = '0;
      exchange_slots = '0;
      side_slots     = '0;
      layout_ok      = 1'b1;
      for (int slot = 0; slot < Capacity; slot++) begin
        if (source_q[bank][slot] == SourceLink) link_slots = link_slots + 1'b1;
        if (source_q[bank][slot][1]) begin
          exchange_slots = exchange_slots + 1'b1;
          side_slots[source_q[bank][slot][0]] = side_slots[source_q[bank][slot][0]] + 1'b1;
        end
        if (StoreCountW'(slot) < link_count_q[bank]) begin
          layout_ok &= source_q[bank][slot] == SourceLink;
        end else if (StoreCountW'(slot) >= top_q[bank]) begin
          layout_ok &= source_q[bank][slot][1];
        end else begin
          layout_ok &= source_q[bank][slot] == SourceEmpty;
        end
      end
    end

    always_comb begin
      slot_clash       = 1'b0;
      exchange_on_link = 1'b0;
      for (int side = 0; side < NumSides; side++) begin
        if (bank_store[bank][side]) begin
          slot_clash |= bank_link[bank] &&
                        (bank_side_slot[bank][side] == StoreSlotW'(link_count_q[bank]));
          exchange_on_link |= source_q[bank][bank_side_slot[bank][side]] == SourceLink;
        end
      end
      slot_clash |= bank_store[bank][0] && bank_store[bank][1] &&
                    (bank_side_slot[bank][0] == bank_side_slot[bank][1]);
    end

    `GPF_ASSERT(LinkWithinCapacity, !bank_link[bank] || link_count_q[bank] < StoreCountW'(Capacity))
    `GPF_ASSERT(EndsDoNotCross,
                link_count_q[bank] <= top_q[bank] && top_q[bank] <= StoreCountW'(Capacity))
    `GPF_ASSERT(SourceLayout, layout_ok)
    `GPF_ASSERT(LinkCountIsSlots, link_slots == link_count_q[bank])
    `GPF_ASSERT(ExchangeCountIsSlots, exchange_slots == StoreCountW'(Capacity) - top_q[bank])
    `GPF_ASSERT(SideCountIsSlots, side_slots == side_count_q[bank])
    `GPF_ASSERT(OneWritePerSlot, !slot_clash)
    `GPF_ASSERT(ExchangeNotOnLink, !exchange_on_link)
    `GPF_ASSERT(NoWriteAtClear, !clear_i[bank] || !(bank_link[bank] || |bank_side[bank]))
  end

`ifndef FORMAL
  // The formal tools do not take $isunknown.
  `GPF_ASSERT_KNOWN(SourceKnown, source_o)
`endif

endmodule
