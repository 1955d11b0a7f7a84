// Formal harness of the slot allocator with free writes, clears and resets and a model of both store ends.
module gpf_store_slots_formal #(
    parameter int unsigned Capacity = 4
) (
    input logic                         clk_i,
    input logic                         reset_i,
    input logic [                  1:0] clear_i,
    input logic                         link_write_i,
    input logic                         link_parity_i,
    input logic [gpf_pkg::NumSides-1:0] side_write_i,
    input logic [gpf_pkg::NumSides-1:0] side_parity_i
);

  import gpf_pkg::NumSides;

  localparam int unsigned NumBanks = 2;
  localparam int unsigned SlotW = $clog2(Capacity);
  localparam int unsigned CountW = $clog2(Capacity + 1);
  localparam int unsigned TallyW = 6;  // received and discarded, wrapping
  localparam logic [1:0] SourceEmpty = 2'b00;
  localparam logic [1:0] SourceLink = 2'b01;

  typedef logic [CountW-1:0] count_t;
  typedef logic [TallyW-1:0] tally_t;

  // RESET
  // Reset is asserted in the first cycle and may be asserted again in any later cycle.
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  assign rst_ni = !init_q && !reset_i;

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
  // L and X of every bank, and the outcome of each write by the slot rule.
  count_t [NumBanks-1:0]                          link_count_q;
  count_t [NumBanks-1:0]                          exchange_count_q;
  count_t [NumBanks-1:0]                          link_count_d;
  count_t [NumBanks-1:0]                          exchange_count_d;
  count_t [NumBanks-1:0]                          link_after;  // L after the link write
  logic   [NumBanks-1:0]                          expect_lost;
  logic   [NumBanks-1:0][NumSides-1:0]            expect_store;
  logic   [NumBanks-1:0][NumSides-1:0][SlotW-1:0] expect_slot;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      int link_count;
      int exchange_count;

      link_count = int'(link_count_q[bank]);
      exchange_count = int'(exchange_count_q[bank]);
      expect_lost[bank] = link_to[bank] && link_count + exchange_count == Capacity;
      if (expect_lost[bank]) exchange_count--;
      if (link_to[bank]) link_count++;
      link_after[bank] = count_t'(link_count);

      for (int side = 0; side < NumSides; side++) begin
        expect_slot[bank][side]  = SlotW'(Capacity - 1 - exchange_count);
        expect_store[bank][side] = side_to[bank][side] && link_count + exchange_count < Capacity;
        if (expect_store[bank][side]) exchange_count++;
      end

      link_count_d[bank]     = count_t'(link_count);
      exchange_count_d[bank] = count_t'(exchange_count);
    end
  end

  // The receiver keeps at most Capacity link objects per event, and the unit
  // takes no write into a bank in the cycle of its clear.
  always_comb begin
    if (rst_ni) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (link_to[bank]) assume (link_count_q[bank] < count_t'(Capacity));
        if (clear_i[bank]) assume (!link_to[bank] && side_to[bank] == '0);
      end
    end
  end

  // DESIGN
  logic [   SlotW-1:0]                           link_slot;
  logic [NumSides-1:0][   SlotW-1:0]             side_slot;
  logic [NumSides-1:0]                           side_store;
  logic [NumSides-1:0]                           side_full;
  logic [NumSides-1:0]                           lost;
  logic [NumBanks-1:0][Capacity-1:0][       1:0] source;
  logic [NumBanks-1:0][NumSides-1:0][CountW-1:0] side_count;

  gpf_store_slots #(
      .Capacity(Capacity)
  ) u_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .link_write_i (link_write_i),
      .link_parity_i(link_parity_i),
      .side_write_i (side_write_i),
      .side_parity_i(side_parity_i),
      .link_slot_o  (link_slot),
      .side_slot_o  (side_slot),
      .side_store_o (side_store),
      .side_full_o  (side_full),
      .lost_o       (lost),
      .source_o     (source),
      .side_count_o (side_count)
  );

  // OBJECTS RECEIVED AND DISCARDED SINCE THE CLEAR
  // The tallies are counted from the ports and wrap together, so the balance
  // is checked modulo 64.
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
                tally_t'(side_full[side] && side_parity_i[side] == 1'(bank)) +
                tally_t'(lost[side] && link_parity_i == 1'(bank));
          end
        end
      end
    end
  end

  // Exchange slots held per side
  count_t [NumBanks-1:0][NumSides-1:0] held;

  always_comb begin
    held = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int slot = 0; slot < Capacity; slot++) begin
        if (source[bank][slot][1]) begin
          held[bank][source[bank][slot][0]] = held[bank][source[bank][slot][0]] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int side = 0; side < NumSides; side++) begin
          if (side_to[bank][side] && side_store[side]) begin
            // (a) one write per slot, and never an exchange write onto a link object
            if (link_to[bank]) assert (side_slot[side] != link_slot);
            assert (source[bank][side_slot[side]] != SourceLink);

            // (b) link slots below the link end stay untouched
            assert (count_t'(side_slot[side]) >= link_after[bank]);

            // (d) an exchange object takes the slot below the exchange end
            assert (side_slot[side] == expect_slot[bank][side]);
          end
        end
        if (side_to[bank][0] && side_to[bank][1] && side_store == 2'b11) begin
          assert (side_slot[0] != side_slot[1]);
        end

        // (b) link objects in arrival order from slot 0
        if (link_to[bank]) assert (count_t'(link_slot) == link_count_q[bank]);

        // (c) held plus discarded equals received, and the held counts are shown
        for (int side = 0; side < NumSides; side++) begin
          assert (tally_t'(held[bank][side]) + discarded_q[bank][side] == received_q[bank][side]);
          assert (side_count[bank][side] == held[bank][side]);
        end

        // (b, d) L link slots from the bottom, X exchange slots from the top
        assert (link_count_q[bank] + exchange_count_q[bank] <= count_t'(Capacity));
        for (int slot = 0; slot < Capacity; slot++) begin
          if (count_t'(slot) < link_count_q[bank]) begin
            assert (source[bank][slot] == SourceLink);
          end else if (slot >= Capacity - int'(exchange_count_q[bank])) begin
            assert (source[bank][slot][1]);
          end else begin
            assert (source[bank][slot] == SourceEmpty);
          end
        end
      end

      // links to the design state
      for (int bank = 0; bank < NumBanks; bank++) begin
        assert (u_slots.link_count_q[bank] == link_count_q[bank]);
        assert (u_slots.top_q[bank] == count_t'(Capacity) - exchange_count_q[bank]);
      end

      // (e) every write is stored or discarded by the slot rule
      for (int side = 0; side < NumSides; side++) begin
        assert (side_store[side] == expect_store[side_parity_i[side]][side]);
        assert (side_full[side] ==
                (side_to[side_parity_i[side]][side] && !expect_store[side_parity_i[side]][side]));
        assert (lost[side] == (expect_lost[link_parity_i] &&
                               source[link_parity_i][SlotW'(link_count_q[link_parity_i])] ==
                               {1'b1, 1'(side)}));
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        cover (link_count_q[bank] != '0 && exchange_count_q[bank] != '0 &&
               link_count_q[bank] + exchange_count_q[bank] == count_t'(Capacity));
        cover (link_to[bank] && expect_lost[bank] && side_to[bank] == 2'b11);
      end
      cover (lost[0]);
      cover (lost[1]);
      cover (side_full == 2'b11);
      cover (side_full == 2'b11 && side_parity_i[0] != side_parity_i[1]);
      cover (side_store == 2'b11 && side_parity_i[0] == side_parity_i[1] && link_write_i &&
             link_parity_i == side_parity_i[0]);
      cover (side_store[1] && side_full[0]);
    end
  end

endmodule
