// Event banks of the local and exchange objects, with the read side and the track stream.
module gpf_region_store
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CADENCE
    input logic     evt_start_i,
    input evt_ctx_t evt_ctx_i,
    input logic     swap_i,
    input logic     swap_parity_i,

    // LOCATED OBJECTS
    input located_t    [NumLinks-1:0]      located_i,
    input link_flags_t [NumLinks-1:0][1:0] link_flags_i,

    // EXCHANGE RECEIVERS
    input halo_obj_t [NumSides-1:0][NumLinks-1:0] xobj_i,

    // TRACK STREAM
    output slot_t        trk_slot_o,
    output logic         trk_valid_o,
    output local_track_t trk_o,
    output evt_desc_t    desc_o,

    // READ SIDE
    output local_cluster_t [NumHad-1:0] had_o,
    output logic           [NumHad-1:0] had_valid_o,
    output local_cluster_t [ NumEm-1:0] em_o,
    output logic           [ NumEm-1:0] em_valid_o,
    output local_muon_t    [ NumMu-1:0] mu_o,
    output logic           [ NumMu-1:0] mu_valid_o,
    output logic signed    [   Z0W-1:0] vtx_z0_o,
    output logic                        vtx_valid_o,

    // COUNTERS
    output logic            vertex_missing_o,
    output halo_store_cnt_t halo_cnt_o,

    // CAPTURE
    input  spy_trigger_t capture_i,
    output spy_mark_t    mark_o
);

  `include "gpf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned StoreCountW = $clog2(NumTracks + 1);
  localparam int unsigned StoreSlotW = $clog2(NumTracks);
  localparam int unsigned AgeW = $clog2(SwapCycle);
  localparam int unsigned SelectCycle = SwapCycle - 1;
  localparam int unsigned TrkDepth = NumBanks * NumTracks;
  localparam int unsigned TrkAddrW = $clog2(TrkDepth);
  localparam int unsigned TrackW = $bits(local_track_t);
  localparam int unsigned ClusterW = $bits(local_cluster_t);
  localparam int unsigned MuonW = $bits(local_muon_t);
  localparam int unsigned Capacity[NumLinks] = '{NumTracks, NumHad, NumEm, NumMu};
  localparam logic [1:0] SourceEmpty = 2'b00;
  localparam logic [1:0] SourceMinus = 2'b10;
  localparam logic [1:0] SourcePlus = 2'b11;

  typedef logic [StoreCountW-1:0] store_count_t;
  typedef logic [StoreSlotW-1:0] store_slot_t;

  // EVENT CONTEXT
  evt_ctx_t [NumBanks-1:0] ctx_q;
  logic     [NumBanks-1:0] armed_q;  // capture live at the event's start

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q   <= '0;
      armed_q <= '0;
    end else if (evt_start_i) begin
      ctx_q[evt_ctx_i.parity]   <= evt_ctx_i;
      armed_q[evt_ctx_i.parity] <= capture_i.live;
    end
  end

  // LINK OBJECTS
  logic [NumLinks-1:0] loc_valid;
  logic [NumLinks-1:0] loc_vertex;
  logic [NumLinks-1:0] loc_parity;
  logic [NumLinks-1:0] loc_inside;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_link
    assign loc_valid[link]  = located_i[link].valid;
    assign loc_vertex[link] = located_i[link].vertex;
    assign loc_parity[link] = located_i[link].parity;
    assign loc_inside[link] = located_i[link].in_region;
  end

  // STORE ENTRIES
  // Writer 0 is the link, writers 1 and 2 are the minus and plus sides. An
  // exchange object is never in the core.
  localparam int unsigned NumWriters = 1 + NumSides;

  logic           [NumWriters-1:0][NumLinks-1:0][ WordW-1:0] entry_word;
  logic signed    [NumWriters-1:0][NumLinks-1:0][LocalW-1:0] entry_eta;
  logic signed    [NumWriters-1:0][NumLinks-1:0][LocalW-1:0] entry_phi;
  logic           [NumWriters-1:0][NumLinks-1:0]             entry_core;
  local_track_t   [NumWriters-1:0]                           trk_entry;
  local_cluster_t [NumWriters-1:0]                           had_entry;
  local_cluster_t [NumWriters-1:0]                           em_entry;
  local_muon_t    [NumWriters-1:0]                           mu_entry;
  vertex_word_t                                              vtx_word;

  assign vtx_word = vertex_word_t'(located_i[LinkMu].word);

  for (genvar link = 0; link < NumLinks; link++) begin : gen_entry_link
    assign entry_word[0][link] = located_i[link].word;
    assign entry_eta[0][link]  = located_i[link].eta;
    assign entry_phi[0][link]  = located_i[link].phi;
    assign entry_core[0][link] = located_i[link].core;
    for (genvar side = 0; side < NumSides; side++) begin : gen_side
      assign entry_word[1+side][link] = xobj_i[side][link].word;
      assign entry_eta[1+side][link]  = xobj_i[side][link].eta;
      assign entry_phi[1+side][link]  = xobj_i[side][link].phi;
      assign entry_core[1+side][link] = 1'b0;
    end
  end

  for (genvar writer = 0; writer < NumWriters; writer++) begin : gen_entry
    track_word_t   trk_word;
    cluster_word_t had_word;
    cluster_word_t em_word;
    muon_word_t    mu_word;

    assign trk_word = track_word_t'(entry_word[writer][LinkTrk]);
    assign had_word = cluster_word_t'(entry_word[writer][LinkHad]);
    assign em_word = cluster_word_t'(entry_word[writer][LinkEm]);
    assign mu_word = muon_word_t'(entry_word[writer][LinkMu]);

    assign trk_entry[writer] = '{
            charge: trk_word.charge,
            quality: trk_word.quality,
            d0: trk_word.d0,
            z0: trk_word.z0,
            core: entry_core[writer][LinkTrk],
            phi: entry_phi[writer][LinkTrk],
            eta: entry_eta[writer][LinkTrk],
            pt: trk_word.pt
        };
    assign had_entry[writer] = '{
            quality: had_word.quality,
            core: entry_core[writer][LinkHad],
            phi: entry_phi[writer][LinkHad],
            eta: entry_eta[writer][LinkHad],
            pt: had_word.pt
        };
    assign em_entry[writer] = '{
            quality: em_word.quality,
            core: entry_core[writer][LinkEm],
            phi: entry_phi[writer][LinkEm],
            eta: entry_eta[writer][LinkEm],
            pt: em_word.pt
        };
    assign mu_entry[writer] = '{
            quality: mu_word.quality,
            charge: mu_word.charge,
            core: entry_core[writer][LinkMu],
            phi: entry_phi[writer][LinkMu],
            eta: entry_eta[writer][LinkMu],
            pt: mu_word.pt
        };

    logic unused_word;
    assign unused_word = ^{trk_word, had_word, em_word, mu_word};
  end

  // SLOT ALLOCATION
  // Slots, sources and counts of the smaller stores are widened to the track
  // store, and the slots past a store's capacity read empty.
  logic         [NumLinks-1:0]                                   object;
  logic         [NumLinks-1:0]                                   link_write;
  logic         [NumLinks-1:0]                                   link_parity;
  store_slot_t  [NumLinks-1:0]                                   link_slot;
  store_slot_t  [NumLinks-1:0][NumSides-1:0]                     side_slot;
  logic         [NumLinks-1:0][NumSides-1:0]                     side_write;
  logic         [NumLinks-1:0][NumSides-1:0]                     side_parity;
  logic         [NumLinks-1:0][NumSides-1:0]                     side_store;
  logic         [NumLinks-1:0][NumSides-1:0]                     side_full;
  logic         [NumLinks-1:0][NumSides-1:0]                     side_lost;
  logic         [NumLinks-1:0][NumBanks-1:0][NumTracks-1:0][1:0] source;
  store_count_t [NumLinks-1:0][NumBanks-1:0][ NumSides-1:0]      side_count;
  logic         [NumBanks-1:0]                                   clear;

  assign object = loc_valid & ~loc_vertex;
  assign link_write = object & loc_inside;
  assign link_parity = loc_parity;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_clear
    assign clear[bank] = evt_start_i && (evt_ctx_i.parity == 1'(bank));
  end

  for (genvar link = 0; link < NumLinks; link++) begin : gen_slots
    localparam int unsigned Slots = Capacity[link];
    localparam int unsigned ClassSlotW = $clog2(Slots);
    localparam int unsigned ClassCountW = $clog2(Slots + 1);

    logic [ClassSlotW-1:0]                                  store_link_slot;
    logic [  NumSides-1:0][ClassSlotW-1:0]                  store_side_slot;
    logic [  NumBanks-1:0][     Slots-1:0][            1:0] store_source;
    logic [  NumBanks-1:0][  NumSides-1:0][ClassCountW-1:0] store_side_count;

    for (genvar side = 0; side < NumSides; side++) begin : gen_side
      assign side_write[link][side]  = xobj_i[side][link].valid;
      assign side_parity[link][side] = xobj_i[side][link].parity;
    end

    gpf_store_slots #(
        .Capacity(Slots)
    ) u_slots (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear),
        .link_write_i (link_write[link]),
        .link_parity_i(link_parity[link]),
        .side_write_i (side_write[link]),
        .side_parity_i(side_parity[link]),
        .link_slot_o  (store_link_slot),
        .side_slot_o  (store_side_slot),
        .side_store_o (side_store[link]),
        .side_full_o  (side_full[link]),
        .lost_o       (side_lost[link]),
        .source_o     (store_source),
        .side_count_o (store_side_count)
    );

    assign link_slot[link] = StoreSlotW'(store_link_slot);
    for (genvar side = 0; side < NumSides; side++) begin : gen_side_out
      assign side_slot[link][side] = StoreSlotW'(store_side_slot[side]);
    end
    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_out
      assign source[link][bank] = (NumTracks * 2)'(store_source[bank]);
      for (genvar side = 0; side < NumSides; side++) begin : gen_count
        assign side_count[link][bank][side] = StoreCountW'(store_side_count[bank][side]);
      end
    end
  end

  // BANK WRITE ENABLES
  logic        [NumLinks-1:0][NumWriters-1:0]                 write_any;
  logic        [NumLinks-1:0][NumWriters-1:0]                 write_parity;
  store_slot_t [NumLinks-1:0][NumWriters-1:0]                 write_slot;
  logic        [NumBanks-1:0][  NumLinks-1:0][NumWriters-1:0] write;
  logic        [NumBanks-1:0]                                 vtx_store;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_writer
    assign write_any[link]    = {side_store[link], link_write[link]};
    assign write_parity[link] = {side_parity[link], link_parity[link]};
    assign write_slot[link]   = {side_slot[link], link_slot[link]};
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_enable
    assign write[bank] = write_any & ~(write_parity ^{(NumLinks * NumWriters) {1'(bank)}});
    assign vtx_store[bank] = loc_valid[LinkMu] && loc_vertex[LinkMu] &&
                             (loc_parity[LinkMu] == 1'(bank));
  end

  // VERTEX FLAGS
  logic [NumBanks-1:0] vtx_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtx_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (clear[bank]) begin
          vtx_valid_q[bank] <= 1'b0;
        end else if (vtx_store[bank]) begin
          vtx_valid_q[bank] <= 1'b1;
        end
      end
    end
  end

  // CLASS COUNTS
  // An exchange object counts as it reaches the store, whether it takes a slot
  // or finds none, so one displaced later by a link object is already counted.
  hist_value_t [NumBanks-1:0][NumLinks-1:0]               objects_q;
  logic        [NumBanks-1:0][NumLinks-1:0][HistValueW:0] objects_next;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int link = 0; link < NumLinks; link++) begin
        objects_next[bank][link] = (HistValueW + 1)'(objects_q[bank][link]) +
            (HistValueW + 1)'(link_write[link] && link_parity[link] == 1'(bank));
        for (int side = 0; side < NumSides; side++) begin
          objects_next[bank][link] += (HistValueW + 1)'(side_write[link][side] &&
                                                        side_parity[link][side] == 1'(bank));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      objects_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int link = 0; link < NumLinks; link++) begin
          if (clear[bank]) begin
            objects_q[bank][link] <= '0;
          end else begin
            objects_q[bank][link] <= objects_next[bank][link][HistValueW-1:0];
          end
        end
      end
    end
  end

  // TRACK STORES
  // Link tracks and the tracks of each side sit in RAMs of their own, because
  // a register-file macro takes one write a cycle.
  logic                                trk_read;
  logic [  TrkAddrW-1:0]               trk_raddr;
  logic [NumWriters-1:0]               trk_write;
  logic [NumWriters-1:0][TrkAddrW-1:0] trk_waddr;
  logic [NumWriters-1:0][   WordW-1:0] trk_wdata;
  logic [NumWriters-1:0][   WordW-1:0] trk_rdata;

  for (genvar writer = 0; writer < NumWriters; writer++) begin : gen_track_store
    assign trk_write[writer] = write_any[LinkTrk][writer];

    // Address and data are forced to zero between writes. Their source flops
    // reach the macro pins faster than its 50 ps hold time before placement,
    // and the gate gives the margin.
    assign trk_waddr[writer] = {TrkAddrW{trk_write[writer]}} &
                               {write_parity[LinkTrk][writer], write_slot[LinkTrk][writer]};
    assign trk_wdata[writer] = {WordW{trk_write[writer]}} & WordW'(trk_entry[writer]);

    gpf_ram_1r1w #(
        .Depth(TrkDepth),
        .Width(WordW)
    ) u_track_store (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (trk_write[writer]),
        .waddr_i(trk_waddr[writer]),
        .wdata_i(trk_wdata[writer]),
        .re_i   (trk_read),
        .raddr_i(trk_raddr),
        .rdata_o(trk_rdata[writer])
    );
  end

  // CLUSTER AND MUON STORES
  local_cluster_t           had_bank_q[NumBanks] [NumHad];
  local_cluster_t           em_bank_q [NumBanks] [ NumEm];
  local_muon_t              mu_bank_q [NumBanks] [ NumMu];
  logic signed    [Z0W-1:0] vtx_z0_q  [NumBanks];

  // Three writers a cycle, never to the same slot
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int writer = 0; writer < NumWriters; writer++) begin
        for (int slot = 0; slot < NumHad; slot++) begin
          if (write[bank][LinkHad][writer] && write_slot[LinkHad][writer] == StoreSlotW'(slot)) begin
            had_bank_q[bank][slot] <= had_entry[writer];
          end
        end
        for (int slot = 0; slot < NumEm; slot++) begin
          if (write[bank][LinkEm][writer] && write_slot[LinkEm][writer] == StoreSlotW'(slot)) begin
            em_bank_q[bank][slot] <= em_entry[writer];
          end
        end
        for (int slot = 0; slot < NumMu; slot++) begin
          if (write[bank][LinkMu][writer] && write_slot[LinkMu][writer] == StoreSlotW'(slot)) begin
            mu_bank_q[bank][slot] <= mu_entry[writer];
          end
        end
      end
      if (vtx_store[bank]) vtx_z0_q[bank] <= vtx_word.z0;
    end
  end

  // READ BANK SELECT TIMING
  // The bank is selected in event cycle 63, one cycle ahead of swap, so the
  // outputs show it from cycle 64 on. The age counters give that cycle even
  // when the next event never starts after a lock loss.
  logic [NumBanks-1:0][AgeW-1:0] age_q;
  logic [NumBanks-1:0]           aging_q;
  logic [NumBanks-1:0]           select_bank;
  logic                          select;
  logic                          select_parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q   <= '0;
      aging_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (clear[bank]) begin
          age_q[bank]   <= AgeW'(1);
          aging_q[bank] <= 1'b1;
        end else if (aging_q[bank]) begin
          age_q[bank] <= age_q[bank] + 1'b1;
          if (select_bank[bank]) aging_q[bank] <= 1'b0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_select
    assign select_bank[bank] = aging_q[bank] && (age_q[bank] == AgeW'(SelectCycle));
  end

  assign select        = |select_bank;
  assign select_parity = select_bank[1];

  // READ BANK SELECT
  // One select bit per bank and slot, set only for occupied slots, so each
  // output bit is an AND-OR of two bank flops. Empty slots read zero. The
  // selection is dropped when the next event of the same parity clears the
  // bank, because its objects then start to overwrite it.
  logic [NumBanks-1:0][  NumHad-1:0]                had_pick_q;
  logic [NumBanks-1:0][   NumEm-1:0]                em_pick_q;
  logic [NumBanks-1:0][   NumMu-1:0]                mu_pick_q;
  logic [NumBanks-1:0]                              vtx_pick_q;
  logic [  NumHad-1:0]                              had_valid_q;
  logic [   NumEm-1:0]                              em_valid_q;
  logic [   NumMu-1:0]                              mu_valid_q;
  logic                                             vtx_valid_read_q;
  logic                                             read_bank_q;
  logic [NumBanks-1:0][NumLinks-1:0][NumTracks-1:0] occupied;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_occupied
    for (genvar link = 0; link < NumLinks; link++) begin : gen_link
      for (genvar slot = 0; slot < NumTracks; slot++) begin : gen_slot
        assign occupied[bank][link][slot] = source[link][bank][slot] != SourceEmpty;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      had_valid_q      <= '0;
      em_valid_q       <= '0;
      mu_valid_q       <= '0;
      vtx_valid_read_q <= 1'b0;
      read_bank_q      <= 1'b0;
    end else if (select) begin
      had_valid_q      <= occupied[select_parity][LinkHad][NumHad-1:0];
      em_valid_q       <= occupied[select_parity][LinkEm][NumEm-1:0];
      mu_valid_q       <= occupied[select_parity][LinkMu][NumMu-1:0];
      vtx_valid_read_q <= vtx_valid_q[select_parity];
      read_bank_q      <= select_parity;
    end else if (clear[read_bank_q]) begin
      had_valid_q      <= '0;
      em_valid_q       <= '0;
      mu_valid_q       <= '0;
      vtx_valid_read_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      had_pick_q <= '0;
      em_pick_q  <= '0;
      mu_pick_q  <= '0;
      vtx_pick_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (select_bank[bank]) begin
          had_pick_q[bank] <= occupied[bank][LinkHad][NumHad-1:0];
          em_pick_q[bank]  <= occupied[bank][LinkEm][NumEm-1:0];
          mu_pick_q[bank]  <= occupied[bank][LinkMu][NumMu-1:0];
          vtx_pick_q[bank] <= vtx_valid_q[bank];
        end else if (select || clear[bank]) begin
          had_pick_q[bank] <= '0;
          em_pick_q[bank]  <= '0;
          mu_pick_q[bank]  <= '0;
          vtx_pick_q[bank] <= 1'b0;
        end
      end
    end
  end

  // READ SIDE
  local_cluster_t [NumHad-1:0] had_read;
  local_cluster_t [ NumEm-1:0] em_read;
  local_muon_t    [ NumMu-1:0] mu_read;
  logic signed    [   Z0W-1:0] vtx_z0_read;

  always_comb begin
    for (int slot = 0; slot < NumHad; slot++) begin
      had_read[slot] = ({ClusterW{had_pick_q[0][slot]}} & had_bank_q[0][slot]) |
                       ({ClusterW{had_pick_q[1][slot]}} & had_bank_q[1][slot]);
    end
    for (int slot = 0; slot < NumEm; slot++) begin
      em_read[slot] = ({ClusterW{em_pick_q[0][slot]}} & em_bank_q[0][slot]) |
                      ({ClusterW{em_pick_q[1][slot]}} & em_bank_q[1][slot]);
    end
    for (int slot = 0; slot < NumMu; slot++) begin
      mu_read[slot] = ({MuonW{mu_pick_q[0][slot]}} & mu_bank_q[0][slot]) |
                      ({MuonW{mu_pick_q[1][slot]}} & mu_bank_q[1][slot]);
    end
    vtx_z0_read = ({Z0W{vtx_pick_q[0]}} & vtx_z0_q[0]) | ({Z0W{vtx_pick_q[1]}} & vtx_z0_q[1]);
  end

  // TRACK READ ADDRESS
  logic                read_busy_q;
  logic                read_parity_q;
  logic [TrkSlotW-1:0] read_slot_q;
  logic                read_parity;
  logic [TrkSlotW-1:0] read_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q   <= 1'b0;
      read_parity_q <= 1'b0;
      read_slot_q   <= '0;
    end else if (swap_i) begin
      read_busy_q   <= 1'b1;
      read_parity_q <= swap_parity_i;
      read_slot_q   <= TrkSlotW'(1);
    end else if (read_busy_q) begin
      read_slot_q <= read_slot_q + 1'b1;
      if (read_slot_q == TrkSlotW'(NumTracks - 1)) read_busy_q <= 1'b0;
    end
  end

  // Slot 0 is read in the swap cycle itself to meet the stream start
  assign trk_read    = swap_i || read_busy_q;
  assign read_parity = swap_i ? swap_parity_i : read_parity_q;
  assign read_slot   = swap_i ? '0 : read_slot_q;
  assign trk_raddr   = {read_parity, read_slot};

  // TRACK READ, RAM STAGE
  // The sources of the swapped bank shift along with the stream, so the head
  // entry belongs to the slot in the RAM stage.
  logic                      fetch_active_q;
  logic [ TrkSlotW-1:0]      fetch_slot_q;
  logic [NumTracks-1:0][1:0] trk_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_source_q <= '0;
    end else if (swap_i) begin
      trk_source_q <= source[LinkTrk][swap_parity_i];
    end else if (fetch_active_q) begin
      trk_source_q <= trk_source_q >> 2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_slot_q   <= '0;
    end else begin
      fetch_active_q <= trk_read;
      fetch_slot_q   <= read_slot;
    end
  end

  // TRACK READ, OUTPUT STAGE
  slot_t                    trk_slot_q;
  logic                     trk_valid_q;
  local_track_t             trk_q;
  logic                     fetch_valid;
  logic         [WordW-1:0] fetch_word;

  assign fetch_valid = fetch_active_q && (trk_source_q[0] != SourceEmpty);

  always_comb begin
    unique case (trk_source_q[0])
      SourceMinus: fetch_word = trk_rdata[1+SideMinus];
      SourcePlus: fetch_word = trk_rdata[1+SidePlus];
      default: fetch_word = trk_rdata[0];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_slot_q  <= '0;
      trk_valid_q <= 1'b0;
      trk_q       <= '0;
    end else begin
      trk_slot_q.active <= fetch_active_q;
      trk_slot_q.first  <= fetch_active_q && (fetch_slot_q == '0);
      trk_slot_q.last   <= fetch_active_q && (fetch_slot_q == TrkSlotW'(NumTracks - 1));
      trk_slot_q.slot   <= fetch_active_q ? SlotW'(fetch_slot_q) : '0;
      trk_valid_q       <= fetch_valid;
      trk_q             <= fetch_valid ? local_track_t'(fetch_word[TrackW-1:0]) : '0;
    end
  end

  // CAPTURE TRIGGER
  // The trigger is evaluated on the flags as the descriptor takes them.
  logic                       desc_load;
  link_flags_t [NumLinks-1:0] event_flags;
  logic                       trigger;
  logic                       mark;

  assign desc_load = fetch_active_q && (fetch_slot_q == '0);

  for (genvar link = 0; link < NumLinks; link++) begin : gen_event_flags
    assign event_flags[link] = link_flags_i[link][read_parity_q];
  end

  always_comb begin
    unique case (capture_i.mode)
      SpyModeNext: trigger = 1'b1;
      SpyModeCrossing: trigger = ctx_q[read_parity_q].bx == capture_i.bx;
      SpyModeError: trigger = |(SpyMaskW'(event_flags) & capture_i.mask);
      default: trigger = 1'b0;
    endcase
  end

  assign mark = desc_load && armed_q[read_parity_q] && capture_i.live && trigger;

  // DESCRIPTOR
  evt_desc_t desc_q;
  spy_mark_t mark_q;
  logic      vertex_missing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (desc_load) begin
      desc_q.bx          <= ctx_q[read_parity_q].bx;
      desc_q.flags       <= event_flags;
      desc_q.vtx_missing <= !vtx_valid_q[read_parity_q];
      desc_q.commit      <= ctx_q[read_parity_q].commit;
      desc_q.capture     <= mark;
      desc_q.set         <= ctx_q[read_parity_q].set;
      desc_q.built       <= '0;
      desc_q.suppressed  <= '0;
      desc_q.objects     <= objects_q[read_parity_q];
    end
  end

  // Cleared at a clock edge, not at once, because the capture mark reaches the
  // capture frame buffer writes within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q.valid <= mark;
      if (desc_load) begin
        mark_q.parity <= read_parity_q;
        mark_q.bx     <= ctx_q[read_parity_q].bx;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vertex_missing_q <= 1'b0;
    end else begin
      vertex_missing_q <= swap_i && !vtx_valid_q[swap_parity_i];
    end
  end

  // READ SIDE REGISTERS
  // One register stage after the bank select, so the read side reaches the
  // linkers from flops. It shows the read bank from event cycle 65.
  local_cluster_t [NumHad-1:0] had_out_q;
  local_cluster_t [ NumEm-1:0] em_out_q;
  local_muon_t    [ NumMu-1:0] mu_out_q;
  logic signed    [   Z0W-1:0] vtx_z0_out_q;
  logic           [NumHad-1:0] had_valid_out_q;
  logic           [ NumEm-1:0] em_valid_out_q;
  logic           [ NumMu-1:0] mu_valid_out_q;
  logic                        vtx_valid_out_q;

  always_ff @(posedge clk_i) begin
    had_out_q    <= had_read;
    em_out_q     <= em_read;
    mu_out_q     <= mu_read;
    vtx_z0_out_q <= vtx_z0_read;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      had_valid_out_q <= '0;
      em_valid_out_q  <= '0;
      mu_valid_out_q  <= '0;
      vtx_valid_out_q <= 1'b0;
    end else begin
      had_valid_out_q <= had_valid_q;
      em_valid_out_q  <= em_valid_q;
      mu_valid_out_q  <= mu_valid_q;
      vtx_valid_out_q <= vtx_valid_read_q;
    end
  end

  // EXCHANGE STORE COUNTERS
  // Lost counts every exchange object left without a slot. Stored sums the
  // sides' slots of the bank selected in event cycle 63 and shows in cycle 64.
  halo_store_cnt_t halo_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halo_cnt_q <= '0;
    end else begin
      for (int side = 0; side < NumSides; side++) begin
        logic [HaloStoreLossW-1:0] lost;
        logic [   HaloStoredW-1:0] stored;

        lost   = '0;
        stored = '0;
        for (int link = 0; link < NumLinks; link++) begin
          lost += HaloStoreLossW'(side_full[link][side]) + HaloStoreLossW'(side_lost[link][side]);
          stored += HaloStoredW'(side_count[link][select_parity][side]);
        end
        halo_cnt_q.lost[side]   <= lost;
        halo_cnt_q.stored[side] <= select ? stored : '0;
      end
    end
  end

  // OUTPUTS
  assign trk_slot_o       = trk_slot_q;
  assign trk_valid_o      = trk_valid_q;
  assign trk_o            = trk_q;
  assign desc_o           = desc_q;
  assign had_o            = had_out_q;
  assign had_valid_o      = had_valid_out_q;
  assign em_o             = em_out_q;
  assign em_valid_o       = em_valid_out_q;
  assign mu_o             = mu_out_q;
  assign mu_valid_o       = mu_valid_out_q;
  assign vtx_z0_o         = vtx_z0_out_q;
  assign vtx_valid_o      = vtx_valid_out_q;
  assign vertex_missing_o = vertex_missing_q;
  assign halo_cnt_o       = halo_cnt_q;
  assign mark_o           = mark_q;

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{vtx_word, fetch_word[WordW-1:TrackW]};

  // ASSERTIONS
  logic                swap_seen_q;
  logic                swap_parity_q;
  logic                select_q;
  logic                select_parity_q;
  logic [NumBanks-1:0] frozen_q;  // selected for reading, write side not cleared yet
  logic                prev_active_q;
  logic [   SlotW-1:0] prev_slot_q;
  logic [NumBanks-1:0] bank_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_seen_q     <= 1'b0;
      swap_parity_q   <= 1'b0;
      select_q        <= 1'b0;
      select_parity_q <= 1'b0;
      frozen_q        <= '0;
      prev_active_q   <= 1'b0;
      prev_slot_q     <= '0;
    end else begin
      if (swap_i) begin
        swap_seen_q   <= 1'b1;
        swap_parity_q <= swap_parity_i;
      end
      select_q        <= select;
      select_parity_q <= select_parity;
      frozen_q        <= (frozen_q | select_bank) & ~clear;
      prev_active_q   <= trk_slot_q.active;
      prev_slot_q     <= trk_slot_q.slot;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_assert
    assign bank_write[bank] = |{write[bank], vtx_store[bank]};

    `GPF_ASSERT(NoWriteAtClear, !clear[bank] || !bank_write[bank])
    `GPF_ASSERT(NoWriteWhileFrozen, !frozen_q[bank] || !bank_write[bank])
    `GPF_ASSERT(OneVertexPerEvent, !vtx_store[bank] || !vtx_valid_q[bank])
    `GPF_ASSERT(PickOnlyFrozenBank,
                frozen_q[bank] || !(|{had_pick_q[bank], em_pick_q[bank], mu_pick_q[bank],
                                      vtx_pick_q[bank]}))

    // A halo receiver keeps a side open for 48 cycles at most, so a count stays
    // at or below the capacity plus 96 and is not saturated.
    for (genvar link = 0; link < NumLinks; link++) begin : gen_count_assert
      `GPF_ASSERT(ObjectsNoWrap, !objects_next[bank][link][HistValueW])
      `GPF_ASSERT(
          ObjectsFinalWhileFrozen,
          !frozen_q[bank] || objects_next[bank][link] == (HistValueW + 1)'(objects_q[bank][link]))
    end
  end

  `GPF_ASSERT(SwapParityAlternates, !(swap_i && swap_seen_q) || swap_parity_i != swap_parity_q)
  `GPF_ASSERT(SwapAfterSelect, !swap_i || (select_q && select_parity_q == swap_parity_i))
  `GPF_ASSERT(SwapWithStreamIdle, !swap_i || !read_busy_q)
  `GPF_ASSERT(OneSelectAtATime, !(select_bank[0] && select_bank[1]))

  // Read side
  `GPF_ASSERT(
      PickOneBank,
      ({had_pick_q[0], em_pick_q[0], mu_pick_q[0], vtx_pick_q[0]} & {had_pick_q[1], em_pick_q[1], mu_pick_q[1], vtx_pick_q[1]}) == '0)
  `GPF_ASSERT(
      ReadValidIsPick,
      {had_valid_q, em_valid_q, mu_valid_q, vtx_valid_read_q} == ({had_pick_q[0], em_pick_q[0], mu_pick_q[0], vtx_pick_q[0]} | {had_pick_q[1], em_pick_q[1], mu_pick_q[1], vtx_pick_q[1]}))

  // Track store
  `GPF_ASSERT(TrackReadFrozenBank, !trk_read || frozen_q[read_parity])
  for (genvar writer = 0; writer < NumWriters; writer++) begin : gen_track_assert
    `GPF_ASSERT(TrackReadNotWritten,
                !(trk_read && trk_write[writer] && trk_raddr == trk_waddr[writer]))
  end

  // Track stream
  logic slot_follows;

  assign slot_follows = prev_active_q && (trk_slot_q.slot == prev_slot_q + 1'b1);

  `GPF_ASSERT(StreamSlotsInOrder, !trk_slot_q.active || trk_slot_q.first || slot_follows)
  `GPF_ASSERT_KNOWN(TrkSlotKnown, trk_slot_o)
  `GPF_ASSERT_KNOWN(TrkValidKnown, trk_valid_o)
  `GPF_ASSERT_KNOWN(TrkKnown, trk_o)
  `GPF_ASSERT_KNOWN(CountersKnown, {vertex_missing_o, halo_cnt_o})
  `GPF_ASSERT_KNOWN(ReadValidKnown, {had_valid_o, em_valid_o, mu_valid_o, vtx_valid_o})

  // Capture mark
`ifndef SYNTHESIS
  localparam int unsigned MarkGapW = $clog2(CadenceCycles + 1);

  logic [MarkGapW-1:0] mark_gap_q;  // cycles since the latest mark, saturated
  logic                desc_armed_q;  // armed bit of the latest descriptor's event

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_gap_q   <= MarkGapW'(CadenceCycles);
      desc_armed_q <= 1'b0;
    end else begin
      if (mark_o.valid) begin
        mark_gap_q <= MarkGapW'(1);
      end else if (mark_gap_q != MarkGapW'(CadenceCycles)) begin
        mark_gap_q <= mark_gap_q + 1'b1;
      end
      if (desc_load) desc_armed_q <= armed_q[read_parity_q];
    end
  end
`endif

  `GPF_ASSERT(MarkOnlyArmed, !mark_o.valid || desc_armed_q)
  `GPF_ASSERT(MarkOncePerCadence, !mark_o.valid || mark_gap_q == MarkGapW'(CadenceCycles))
  `GPF_ASSERT(MarkWithDescriptor, mark_o.valid == ($past(desc_load) && desc_o.capture))
  `GPF_ASSERT(MarkOfDescriptor, !mark_o.valid || mark_o.bx == desc_o.bx)
  `GPF_ASSERT_KNOWN(MarkKnown, mark_o.valid)

endmodule
