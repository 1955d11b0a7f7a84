// Region builder that locates each event's link objects and taps the exchange send band.
module gpf_regionizer
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CADENCE
    input logic     evt_start_i,
    input evt_ctx_t evt_ctx_i,
    input logic     settle_i,

    // RECEIVERS
    input logic [NumLinks-1:0]            obj_valid_i,
    input logic [NumLinks-1:0]            obj_vertex_i,
    input logic [NumLinks-1:0]            obj_parity_i,
    input logic [NumLinks-1:0][WordW-1:0] obj_data_i,
    input logic [NumLinks-1:0]            hdr_accept_i,

    // CONFIGURATION
    input cfg_t      cfg_i,
    input halo_cfg_t halo_cfg_i,
    input logic      commit_now_i,

    // LOCATED OBJECTS
    output located_t [NumLinks-1:0] located_o,

    // EXCHANGE OUTPUT GROUP
    output halo_group_t halo_o,

    // COUNTERS
    output region_cnt_t    [NumLinks-1:0] cnt_o,
    output halo_send_cnt_t                halo_cnt_o
);

  `include "gpf_assert.svh"

  // EVENT CONTEXT
  logic commit_q;  // latest started event carries the token

  // The commit flag and the geometry load state below are cleared at a clock
  // edge, not at once, because they reach the exchange output group through
  // the loaded geometry within two flop stages.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
    end else if (evt_start_i) begin
      commit_q <= evt_ctx_i.commit;
    end
  end

  // GEOMETRY LOAD
  // A link without a header loads one cycle after settle. The last late object
  // of the previous event can arrive in the settle cycle itself, and its region
  // test one cycle later must still see the old geometry.
  logic                settle_q;
  logic [NumLinks-1:0] hdr_seen_q;
  logic [NumLinks-1:0] geometry_load;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q   <= 1'b0;
      hdr_seen_q <= '0;
    end else begin
      settle_q <= settle_i;
      if (evt_start_i) begin
        hdr_seen_q <= '0;
      end else begin
        hdr_seen_q <= hdr_seen_q | hdr_accept_i;
      end
    end
  end

  assign geometry_load = {NumLinks{commit_now_i}} |
                         ({NumLinks{commit_q}} & hdr_accept_i) |
                         ({NumLinks{commit_q & settle_q}} & ~hdr_seen_q);

  // LOCAL CONVERSION
  located_t [NumLinks-1:0] located;
  logic     [NumLinks-1:0] loc_send;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_locate
    gpf_regionizer_locate #(
        .SyncReset(1'b1)
    ) u_locate (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .load_i         (geometry_load[link]),
        .center_eta_i   (cfg_i.center_eta),
        .center_phi_i   (cfg_i.center_phi),
        .core_eta_half_i(cfg_i.core_eta_half),
        .core_phi_half_i(cfg_i.core_phi_half),
        .halo_eta_i     (cfg_i.halo_eta),
        .halo_phi_i     (cfg_i.halo_phi),
        .halo_cfg_i     (halo_cfg_i),
        .valid_i        (obj_valid_i[link]),
        .vertex_i       (obj_vertex_i[link]),
        .parity_i       (obj_parity_i[link]),
        .word_i         (obj_data_i[link]),
        .send_o         (loc_send[link]),
        .valid_o        (located[link].valid),
        .vertex_o       (located[link].vertex),
        .parity_o       (located[link].parity),
        .word_o         (located[link].word),
        .eta_o          (located[link].eta),
        .phi_o          (located[link].phi),
        .inside_o       (located[link].in_region),
        .core_o         (located[link].core)
    );
  end

  // REGION COUNTERS
  region_cnt_t [NumLinks-1:0] cnt_q;
  logic        [NumLinks-1:0] object;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_object
    assign object[link] = located[link].valid && !located[link].vertex;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        cnt_q[link].accepted <= object[link] && located[link].in_region;
        cnt_q[link].outside  <= object[link] && !located[link].in_region;
      end
    end
  end

  // SEND TAP
  gpf_regionizer_send u_send (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .evt_start_i (evt_start_i),
      .evt_ctx_i   (evt_ctx_i),
      .halo_cfg_i  (halo_cfg_i),
      .commit_now_i(commit_now_i),
      .obj_valid_i (obj_valid_i),
      .obj_vertex_i(obj_vertex_i),
      .obj_parity_i(obj_parity_i),
      .obj_data_i  (obj_data_i),
      .send_i      (loc_send),
      .halo_o      (halo_o),
      .halo_cnt_o  (halo_cnt_o)
  );

  // OUTPUTS
  assign located_o = located;
  assign cnt_o     = cnt_q;

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^cfg_i;

  // ASSERTIONS
  `GPF_ASSERT(OneHeaderPerEvent, (hdr_accept_i & hdr_seen_q) == '0 || evt_start_i)
  `GPF_ASSERT_KNOWN(CountersKnown, {cnt_o, halo_cnt_o})

endmodule
