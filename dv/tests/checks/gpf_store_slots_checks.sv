// Slots, sources and side counts of a slot allocator against a model of both store ends, bound into gpf_store_slots.
module gpf_store_slots_checks
  import gpf_pkg::*;
#(
    parameter int unsigned Capacity = 4,
    localparam int unsigned StoreSlotW = (Capacity > 1) ? $clog2(Capacity) : 1,
    localparam int unsigned StoreCountW = $clog2(Capacity + 1)
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic [           1:0]                                  clear_i,
    input logic                                                   link_write_i,
    input logic                                                   link_parity_i,
    input logic [  NumSides-1:0]                                  side_write_i,
    input logic [  NumSides-1:0]                                  side_parity_i,
    input logic [StoreSlotW-1:0]                                  link_slot_o,
    input logic [  NumSides-1:0][StoreSlotW-1:0]                  side_slot_o,
    input logic [  NumSides-1:0]                                  side_store_o,
    input logic [  NumSides-1:0]                                  side_full_o,
    input logic [  NumSides-1:0]                                  lost_o,
    input logic [           1:0][  Capacity-1:0][            1:0] source_o,
    input logic [           1:0][  NumSides-1:0][StoreCountW-1:0] side_count_o
);

  `include "gpf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned TallyW = 8;  // received and discarded, wrapping
  localparam logic [1:0] SourceEmpty = 2'b00;
  localparam logic [1:0] SourceLink = 2'b01;

  typedef logic [StoreCountW-1:0] count_t;
  typedef logic [TallyW-1:0] tally_t;

  `GPF_CHECK_RESET(check_rst_n)

  // WRITES PER BANK
  logic [NumBanks-1:0]               link_to;
  logic [NumBanks-1:0][NumSides-1:0] side_to;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      link_to[bank] = link_write_i && link_parity_i == 1'(bank);
      for (int side = 0; side < NumSides; side++) begin
        side_to[bank][side] = side_write_i[side] && side_parity_i[side] == 1'(bank);
      end
    end
  end

  // MODEL OF THE STORE ENDS
  count_t [NumBanks-1:0]                               link_count_q;  // L
  count_t [NumBanks-1:0]                               exchange_count_q;  // X
  count_t [NumBanks-1:0]                               link_count_d;
  count_t [NumBanks-1:0]                               exchange_count_d;
  count_t [NumBanks-1:0]                               link_after;
  logic   [NumBanks-1:0]                               expect_lost;
  logic   [NumBanks-1:0][NumSides-1:0]                 expect_store;
  logic   [NumBanks-1:0][NumSides-1:0][StoreSlotW-1:0] expect_slot;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      int link_count;
      int exchange_count;

      link_count = int'(link_count_q[bank]);
      exchange_count = int'(exchange_count_q[bank]);
      expect_lost[bank] = link_to[bank] && link_count + exchange_count == Capacity;
      if (expect_lost[bank]) exchange_count--;
      if (link_to[bank] && link_count < Capacity) link_count++;
      link_after[bank] = count_t'(link_count);

      for (int side = 0; side < NumSides; side++) begin
        expect_slot[bank][side]  = StoreSlotW'(Capacity - 1 - exchange_count);
        expect_store[bank][side] = side_to[bank][side] && link_count + exchange_count < Capacity;
        if (expect_store[bank][side]) exchange_count++;
      end

      link_count_d[bank]     = count_t'(link_count);
      exchange_count_d[bank] = count_t'(exchange_count);
    end
  end

  // OBJECTS RECEIVED AND DISCARDED SINCE THE CLEAR
  tally_t [NumBanks-1:0][NumSides-1:0] received_q;
  tally_t [NumBanks-1:0][NumSides-1:0] discarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q     <= '0;
      exchange_count_q <= '0;
      received_q       <= '0;
      discarded_q      <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (clear_i[bank]) begin
          link_count_q[bank]     <= '0;
          exchange_count_q[bank] <= '0;
          received_q[bank]       <= '0;
          discarded_q[bank]      <= '0;
        end else begin
          link_count_q[bank]     <= link_count_d[bank];
          exchange_count_q[bank] <= exchange_count_d[bank];
          for (int side = 0; side < NumSides; side++) begin
            received_q[bank][side] <= received_q[bank][side] + tally_t'(side_to[bank][side]);
            discarded_q[bank][side] <= discarded_q[bank][side] +
                tally_t'(side_full_o[side] && side_parity_i[side] == 1'(bank)) +
                tally_t'(lost_o[side] && link_parity_i == 1'(bank));
          end
        end
      end
    end
  end

  // PROPERTY TERMS
  logic [NumBanks-1:0] slots_distinct;  // (a)
  logic [NumBanks-1:0] exchange_off_link;  // (a)
  logic [NumBanks-1:0] link_in_order;  // (b)
  logic [NumBanks-1:0] link_slots_held;  // (b)
  logic [NumBanks-1:0] side_balance;  // (c)
  logic [NumBanks-1:0] side_count_held;  // (c)
  logic [NumBanks-1:0] source_ends;  // (d)
  logic [NumBanks-1:0] exchange_from_top;  // (d)
  logic                write_outcome;  // (e)

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      count_t [NumSides-1:0] held;

      slots_distinct[bank] = 1'b1;
      link_in_order[bank] = !link_to[bank] || count_t'(link_slot_o) == link_count_q[bank];
      exchange_off_link[bank] = 1'b1;
      exchange_from_top[bank] = 1'b1;
      for (int side = 0; side < NumSides; side++) begin
        if (side_to[bank][side] && side_store_o[side]) begin
          if (link_to[bank]) slots_distinct[bank] &= side_slot_o[side] != link_slot_o;
          exchange_off_link[bank] &= source_o[bank][side_slot_o[side]] != SourceLink;
          link_in_order[bank] &= count_t'(side_slot_o[side]) >= link_after[bank];
          exchange_from_top[bank] &= side_slot_o[side] == expect_slot[bank][side];
        end
      end
      if (side_to[bank] == 2'b11 && side_store_o == 2'b11) begin
        slots_distinct[bank] &= side_slot_o[0] != side_slot_o[1];
      end

      held = '0;
      link_slots_held[bank] = 1'b1;
      source_ends[bank] = link_count_q[bank] + exchange_count_q[bank] <= count_t'(Capacity);
      for (int slot = 0; slot < Capacity; slot++) begin
        if (source_o[bank][slot][1]) begin
          held[source_o[bank][slot][0]] = held[source_o[bank][slot][0]] + 1'b1;
        end
        if (count_t'(slot) < link_count_q[bank]) begin
          link_slots_held[bank] &= source_o[bank][slot] == SourceLink;
        end else if (slot >= Capacity - int'(exchange_count_q[bank])) begin
          source_ends[bank] &= source_o[bank][slot][1];
        end else begin
          source_ends[bank] &= source_o[bank][slot] == SourceEmpty;
        end
      end

      side_balance[bank] = 1'b1;
      side_count_held[bank] = 1'b1;
      for (int side = 0; side < NumSides; side++) begin
        side_balance[bank] &= tally_t'(held[side]) + discarded_q[bank][side] ==
            received_q[bank][side];
        side_count_held[bank] &= side_count_o[bank][side] == held[side];
      end
    end

    write_outcome = 1'b1;
    for (int side = 0; side < NumSides; side++) begin
      write_outcome &= side_store_o[side] == expect_store[side_parity_i[side]][side];
      write_outcome &= side_full_o[side] == (side_to[side_parity_i[side]][side] &&
                                             !expect_store[side_parity_i[side]][side]);
      write_outcome &= lost_o[side] == (expect_lost[link_parity_i] &&
          source_o[link_parity_i][StoreSlotW'(link_count_q[link_parity_i])] == {1'b1, 1'(side)});
    end
  end

  // ASSERTIONS
  `GPF_ASSERT(WriteSlotsDistinct, &slots_distinct, clk_i, check_rst_n)
  `GPF_ASSERT(ExchangeOffLink, &exchange_off_link, clk_i, check_rst_n)
  `GPF_ASSERT(LinkInArrivalOrder, &link_in_order, clk_i, check_rst_n)
  `GPF_ASSERT(LinkSlotsHeld, &link_slots_held, clk_i, check_rst_n)
  `GPF_ASSERT(SideBalance, &side_balance, clk_i, check_rst_n)
  `GPF_ASSERT(SideCountHeld, &side_count_held, clk_i, check_rst_n)
  `GPF_ASSERT(SourceEnds, &source_ends, clk_i, check_rst_n)
  `GPF_ASSERT(ExchangeFromTop, &exchange_from_top, clk_i, check_rst_n)
  `GPF_ASSERT(WriteOutcome, write_outcome, clk_i, check_rst_n)

endmodule

bind gpf_store_slots gpf_store_slots_checks #(.Capacity(Capacity)) u_checks (.*);
