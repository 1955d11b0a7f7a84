// Correlator instance: four input links, four output lanes, the halo exchange, link capture and playback and APB4 registers.
module gpf_top
  import gpf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Track link
    input  logic [WordW-1:0] trk_tdata_i,
    input  logic             trk_tvalid_i,
    output logic             trk_tready_o,
    input  logic             trk_tlast_i,
    input  logic             trk_tuser_i,

    // Hadronic cluster link
    input  logic [WordW-1:0] had_tdata_i,
    input  logic             had_tvalid_i,
    output logic             had_tready_o,
    input  logic             had_tlast_i,
    input  logic             had_tuser_i,

    // Electromagnetic cluster link
    input  logic [WordW-1:0] em_tdata_i,
    input  logic             em_tvalid_i,
    output logic             em_tready_o,
    input  logic             em_tlast_i,
    input  logic             em_tuser_i,

    // Muon and vertex link
    input  logic [WordW-1:0] mu_tdata_i,
    input  logic             mu_tvalid_i,
    output logic             mu_tready_o,
    input  logic             mu_tlast_i,
    input  logic             mu_tuser_i,

    // Frame lane
    output logic [WordW-1:0] out_tdata_o,
    output logic             out_tvalid_o,
    input  logic             out_tready_i,
    output logic             out_tlast_o,

    // PUPPI frame lane
    output logic [WordW-1:0] pup_tdata_o,
    output logic             pup_tvalid_o,
    input  logic             pup_tready_i,
    output logic             pup_tlast_o,

    // Jet frame lane
    output logic [WordW-1:0] jet_tdata_o,
    output logic             jet_tvalid_o,
    input  logic             jet_tready_i,
    output logic             jet_tlast_o,

    // Tau frame lane
    output logic [WordW-1:0] tau_tdata_o,
    output logic             tau_tvalid_o,
    input  logic             tau_tready_i,
    output logic             tau_tlast_o,

    // Halo exchange output group
    output logic             halo_active_o,
    output logic [  BxW-1:0] halo_bx_o,
    output logic             halo_trk_valid_o,
    output logic [WordW-1:0] halo_trk_data_o,
    output logic             halo_had_valid_o,
    output logic [WordW-1:0] halo_had_data_o,
    output logic             halo_em_valid_o,
    output logic [WordW-1:0] halo_em_data_o,
    output logic             halo_mu_valid_o,
    output logic [WordW-1:0] halo_mu_data_o,

    // Halo exchange minus group
    input logic             halo_minus_active_i,
    input logic [  BxW-1:0] halo_minus_bx_i,
    input logic             halo_minus_trk_valid_i,
    input logic [WordW-1:0] halo_minus_trk_data_i,
    input logic             halo_minus_had_valid_i,
    input logic [WordW-1:0] halo_minus_had_data_i,
    input logic             halo_minus_em_valid_i,
    input logic [WordW-1:0] halo_minus_em_data_i,
    input logic             halo_minus_mu_valid_i,
    input logic [WordW-1:0] halo_minus_mu_data_i,

    // Halo exchange plus group
    input logic             halo_plus_active_i,
    input logic [  BxW-1:0] halo_plus_bx_i,
    input logic             halo_plus_trk_valid_i,
    input logic [WordW-1:0] halo_plus_trk_data_i,
    input logic             halo_plus_had_valid_i,
    input logic [WordW-1:0] halo_plus_had_data_i,
    input logic             halo_plus_em_valid_i,
    input logic [WordW-1:0] halo_plus_em_data_i,
    input logic             halo_plus_mu_valid_i,
    input logic [WordW-1:0] halo_plus_mu_data_i,

    // APB4
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o
);

  `include "gpf_assert.svh"

  // LINK PORT BUNDLES
  logic [NumLinks-1:0][WordW-1:0] link_tdata;
  logic [NumLinks-1:0]            link_tvalid;
  logic [NumLinks-1:0]            link_tready;
  logic [NumLinks-1:0]            link_tlast;
  logic [NumLinks-1:0]            link_tuser;

  assign link_tdata   = {mu_tdata_i, em_tdata_i, had_tdata_i, trk_tdata_i};
  assign link_tvalid  = {mu_tvalid_i, em_tvalid_i, had_tvalid_i, trk_tvalid_i};
  assign link_tlast   = {mu_tlast_i, em_tlast_i, had_tlast_i, trk_tlast_i};
  assign link_tuser   = {mu_tuser_i, em_tuser_i, had_tuser_i, trk_tuser_i};

  assign trk_tready_o = link_tready[LinkTrk];
  assign had_tready_o = link_tready[LinkHad];
  assign em_tready_o  = link_tready[LinkEm];
  assign mu_tready_o  = link_tready[LinkMu];

  // CADENCE
  logic     [NumLinks-1:0]          hdr_valid;
  logic     [NumLinks-1:0][BxW-1:0] hdr_bx;
  logic                             commit_pending;
  logic                             commit_take;
  logic                             commit_now;
  logic                             locked;
  logic     [     BxW-1:0]          expected_bx;
  logic                             evt_start;
  evt_ctx_t                         evt_ctx;
  logic                             window;
  logic                             late;
  logic                             window_end;
  logic                             settle;
  logic                             close;
  logic                             close_parity;
  logic                             swap;
  logic                             swap_parity;
  logic                             lock_lost;

  gpf_cadence u_cadence (
      .clk_i,
      .rst_ni,
      .hdr_valid_i     (hdr_valid),
      .hdr_bx_i        (hdr_bx),
      .commit_pending_i(commit_pending),
      .commit_take_o   (commit_take),
      .locked_o        (locked),
      .expected_bx_o   (expected_bx),
      .evt_start_o     (evt_start),
      .evt_ctx_o       (evt_ctx),
      .window_o        (window),
      .late_o          (late),
      .window_end_o    (window_end),
      .settle_o        (settle),
      .close_o         (close),
      .close_parity_o  (close_parity),
      .swap_o          (swap),
      .swap_parity_o   (swap_parity),
      .lock_lost_o     (lock_lost)
  );

  // SOURCE MUX AND LINK BUFFERS
  logic           [NumLinks-1:0][WordW-1:0] rx_tdata;
  logic           [NumLinks-1:0]            rx_tvalid;
  logic           [NumLinks-1:0]            rx_tlast;
  logic           [NumLinks-1:0]            rx_tuser;
  spy_beat_t      [NumLinks-1:0]            rx_beat;
  spy_link_ctrl_t [NumLinks-1:0]            spy_link_ctrl;
  spy_link_read_t [NumLinks-1:0]            spy_link_read;
  logic           [NumLinks-1:0]            spy_link_discard;

  for (genvar link = 0; link < NumLinks; link++) begin : g_spy_link
    gpf_spy_link u_spy_link (
        .clk_i,
        .rst_ni,
        .port_tdata_i (link_tdata[link]),
        .port_tvalid_i(link_tvalid[link]),
        .port_tlast_i (link_tlast[link]),
        .port_tuser_i (link_tuser[link]),
        .port_tready_i(link_tready[link]),
        .rx_tdata_o   (rx_tdata[link]),
        .rx_tvalid_o  (rx_tvalid[link]),
        .rx_tlast_o   (rx_tlast[link]),
        .rx_tuser_o   (rx_tuser[link]),
        .beat_i       (rx_beat[link]),
        .ctrl_i       (spy_link_ctrl[link]),
        .read_o       (spy_link_read[link]),
        .discard_o    (spy_link_discard[link])
    );
  end

  // LINK RECEIVERS
  localparam int unsigned LinkCapacity[NumLinks] = '{NumTracks, NumHad, NumEm, NumMu};

  logic        [NumLinks-1:0]            obj_valid;
  logic        [NumLinks-1:0]            obj_vertex;
  logic        [NumLinks-1:0]            obj_parity;
  logic        [NumLinks-1:0][WordW-1:0] obj_data;
  logic        [NumLinks-1:0]            hdr_accept;
  link_flags_t [NumLinks-1:0][      1:0] link_flags;
  rx_cnt_t     [NumLinks-1:0]            rx_cnt;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    gpf_link_rx #(
        .Capacity (LinkCapacity[link]),
        .HasVertex(link == LinkMu)
    ) u_link_rx (
        .clk_i,
        .rst_ni,
        .tdata_i       (rx_tdata[link]),
        .tvalid_i      (rx_tvalid[link]),
        .tready_o      (link_tready[link]),
        .tlast_i       (rx_tlast[link]),
        .tuser_i       (rx_tuser[link]),
        .hdr_valid_o   (hdr_valid[link]),
        .hdr_bx_o      (hdr_bx[link]),
        .evt_start_i   (evt_start),
        .evt_ctx_i     (evt_ctx),
        .window_i      (window),
        .late_i        (late),
        .window_end_i  (window_end),
        .close_i       (close),
        .close_parity_i(close_parity),
        .obj_valid_o   (obj_valid[link]),
        .obj_vertex_o  (obj_vertex[link]),
        .obj_parity_o  (obj_parity[link]),
        .obj_data_o    (obj_data[link]),
        .hdr_accept_o  (hdr_accept[link]),
        .flags_o       (link_flags[link]),
        .cnt_o         (rx_cnt[link]),
        .beat_o        (rx_beat[link])
    );
  end

  // CAPTURE AND PLAYBACK
  spy_ctrl_t                      spy_ctrl;
  spy_access_t                    spy_access;
  spy_status_t                    spy_status;
  spy_read_t                      spy_read;
  spy_cnt_t                       spy_cnt;
  spy_trigger_t                   spy_trigger;
  spy_mark_t                      spy_mark;
  spy_frame_t   [NumSpyLanes-1:0] spy_frame;
  logic         [   NumLinks-1:0] rx_overflow;

  for (genvar link = 0; link < NumLinks; link++) begin : g_rx_overflow
    assign rx_overflow[link] = rx_cnt[link].overflow;
  end

  gpf_spy u_spy (
      .clk_i,
      .rst_ni,
      .evt_start_i   (evt_start),
      .evt_ctx_i     (evt_ctx),
      .locked_i      (locked),
      .rx_kept_i     (obj_valid),
      .rx_overflow_i (rx_overflow),
      .rx_parity_i   (obj_parity),
      .ctrl_i        (spy_ctrl),
      .access_i      (spy_access),
      .status_o      (spy_status),
      .read_o        (spy_read),
      .cnt_o         (spy_cnt),
      .trigger_o     (spy_trigger),
      .mark_i        (spy_mark),
      .frame_i       (spy_frame),
      .link_ctrl_o   (spy_link_ctrl),
      .link_read_i   (spy_link_read),
      .link_discard_i(spy_link_discard)
  );

  // HALO EXCHANGE GROUPS
  // Lanes are indexed by link number.
  halo_group_t [NumSides-1:0] halo_in;
  halo_group_t                halo_out;

  assign halo_in[SideMinus].active = halo_minus_active_i;
  assign halo_in[SideMinus].bx = halo_minus_bx_i;
  assign halo_in[SideMinus].lane[LinkTrk] = {halo_minus_trk_valid_i, halo_minus_trk_data_i};
  assign halo_in[SideMinus].lane[LinkHad] = {halo_minus_had_valid_i, halo_minus_had_data_i};
  assign halo_in[SideMinus].lane[LinkEm] = {halo_minus_em_valid_i, halo_minus_em_data_i};
  assign halo_in[SideMinus].lane[LinkMu] = {halo_minus_mu_valid_i, halo_minus_mu_data_i};

  assign halo_in[SidePlus].active = halo_plus_active_i;
  assign halo_in[SidePlus].bx = halo_plus_bx_i;
  assign halo_in[SidePlus].lane[LinkTrk] = {halo_plus_trk_valid_i, halo_plus_trk_data_i};
  assign halo_in[SidePlus].lane[LinkHad] = {halo_plus_had_valid_i, halo_plus_had_data_i};
  assign halo_in[SidePlus].lane[LinkEm] = {halo_plus_em_valid_i, halo_plus_em_data_i};
  assign halo_in[SidePlus].lane[LinkMu] = {halo_plus_mu_valid_i, halo_plus_mu_data_i};

  assign halo_active_o = halo_out.active;
  assign halo_bx_o = halo_out.bx;
  assign halo_trk_valid_o = halo_out.lane[LinkTrk].valid;
  assign halo_trk_data_o = halo_out.lane[LinkTrk].data;
  assign halo_had_valid_o = halo_out.lane[LinkHad].valid;
  assign halo_had_data_o = halo_out.lane[LinkHad].data;
  assign halo_em_valid_o = halo_out.lane[LinkEm].valid;
  assign halo_em_data_o = halo_out.lane[LinkEm].data;
  assign halo_mu_valid_o = halo_out.lane[LinkMu].valid;
  assign halo_mu_data_o = halo_out.lane[LinkMu].data;

  // REGISTERS
  cfg_t                           cfg;
  region_cnt_t     [NumLinks-1:0] region_cnt;
  event_cnt_t                     event_cnt;
  logic                           vertex_missing;
  logic                           frame_done;
  logic                           frame_commit;
  event_cnt_t                     frame_cnt;
  pup_cfg_t                       pup_cfg;
  jet_cfg_t                       jet_cfg;
  jet_cnt_t                       jet_frame_cnt;
  tau_cfg_t                       tau_cfg;
  tau_cnt_t                       tau_frame_cnt;
  event_cnt_t                     pup_frame_cnt;
  halo_cfg_t                      halo_cfg;
  halo_rx_cnt_t    [NumSides-1:0] halo_rx_cnt;
  halo_cnt_t                      halo_cnt;
  halo_send_cnt_t                 halo_send_cnt;
  halo_store_cnt_t                halo_store_cnt;

  // Frame counts come from the framer, event and lock counts from the front end
  always_comb begin
    event_cnt                = frame_cnt;
    event_cnt.events         = evt_start;
    event_cnt.lock_lost      = lock_lost;
    event_cnt.vertex_missing = vertex_missing;
  end

  // Send counts come from the regionizer, store counts from the region store
  always_comb begin
    halo_cnt.sent   = halo_send_cnt.sent;
    halo_cnt.late   = halo_send_cnt.late;
    halo_cnt.stored = halo_store_cnt.stored;
    halo_cnt.lost   = halo_store_cnt.lost;
  end

  // Occupancy histogram control and read path
  logic                                hist_swap;
  hist_widths_t                        hist_widths;
  logic                                hist_read;
  logic         [ $clog2(NumHist)-1:0] hist_read_hist;
  logic         [$clog2(HistBins)-1:0] hist_read_bin;
  logic         [        HistBinW-1:0] hist_read_data;
  logic                                hist_pending;
  hist_widths_t                        hist_frozen_widths;
  logic         [      HistEventW-1:0] hist_frozen_events;

  gpf_regs u_regs (
      .clk_i,
      .rst_ni,
      .paddr_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .cfg_o               (cfg),
      .pup_cfg_o           (pup_cfg),
      .jet_cfg_o           (jet_cfg),
      .tau_cfg_o           (tau_cfg),
      .commit_pending_o    (commit_pending),
      .commit_take_i       (commit_take),
      .commit_now_o        (commit_now),
      .evt_start_i         (evt_start),
      .frame_done_i        (frame_done),
      .frame_commit_i      (frame_commit),
      .locked_i            (locked),
      .expected_bx_i       (expected_bx),
      .rx_cnt_i            (rx_cnt),
      .region_cnt_i        (region_cnt),
      .event_cnt_i         (event_cnt),
      .pup_event_cnt_i     (pup_frame_cnt),
      .jet_cnt_i           (jet_frame_cnt),
      .tau_cnt_i           (tau_frame_cnt),
      .halo_cfg_o          (halo_cfg),
      .halo_rx_cnt_i       (halo_rx_cnt),
      .halo_cnt_i          (halo_cnt),
      .hist_swap_o         (hist_swap),
      .hist_widths_o       (hist_widths),
      .hist_read_o         (hist_read),
      .hist_read_hist_o    (hist_read_hist),
      .hist_read_bin_o     (hist_read_bin),
      .hist_read_data_i    (hist_read_data),
      .hist_pending_i      (hist_pending),
      .hist_frozen_widths_i(hist_frozen_widths),
      .hist_frozen_events_i(hist_frozen_events),
      .spy_ctrl_o          (spy_ctrl),
      .spy_access_o        (spy_access),
      .spy_status_i        (spy_status),
      .spy_read_i          (spy_read),
      .spy_cnt_i           (spy_cnt)
  );

  // HALO RECEIVERS
  halo_obj_t [NumSides-1:0][NumLinks-1:0] halo_obj;
  logic      [NumSides-1:0]               halo_flag_valid;
  logic      [NumSides-1:0]               halo_flag;

  gpf_halo_rx u_halo_rx_minus (
      .clk_i,
      .rst_ni,
      .halo_i      (halo_in[SideMinus]),
      .evt_start_i (evt_start),
      .evt_ctx_i   (evt_ctx),
      .cfg_i       (cfg),
      .rx_enable_i (halo_cfg.rx_minus),
      .commit_now_i(commit_now),
      .obj_o       (halo_obj[SideMinus]),
      .flag_valid_o(halo_flag_valid[SideMinus]),
      .flag_o      (halo_flag[SideMinus]),
      .cnt_o       (halo_rx_cnt[SideMinus])
  );

  gpf_halo_rx u_halo_rx_plus (
      .clk_i,
      .rst_ni,
      .halo_i      (halo_in[SidePlus]),
      .evt_start_i (evt_start),
      .evt_ctx_i   (evt_ctx),
      .cfg_i       (cfg),
      .rx_enable_i (halo_cfg.rx_plus),
      .commit_now_i(commit_now),
      .obj_o       (halo_obj[SidePlus]),
      .flag_valid_o(halo_flag_valid[SidePlus]),
      .flag_o      (halo_flag[SidePlus]),
      .cnt_o       (halo_rx_cnt[SidePlus])
  );

  // REGIONIZER
  located_t [NumLinks-1:0] located;

  gpf_regionizer u_regionizer (
      .clk_i,
      .rst_ni,
      .evt_start_i (evt_start),
      .evt_ctx_i   (evt_ctx),
      .settle_i    (settle),
      .obj_valid_i (obj_valid),
      .obj_vertex_i(obj_vertex),
      .obj_parity_i(obj_parity),
      .obj_data_i  (obj_data),
      .hdr_accept_i(hdr_accept),
      .cfg_i       (cfg),
      .halo_cfg_i  (halo_cfg),
      .commit_now_i(commit_now),
      .located_o   (located),
      .halo_o      (halo_out),
      .cnt_o       (region_cnt),
      .halo_cnt_o  (halo_send_cnt)
  );

  // REGION STORE
  slot_t                       trk_slot;
  logic                        trk_valid;
  local_track_t                trk;
  evt_desc_t                   region_desc;
  local_cluster_t [NumHad-1:0] had;
  logic           [NumHad-1:0] had_valid;
  local_cluster_t [ NumEm-1:0] em;
  logic           [ NumEm-1:0] em_valid;
  local_muon_t    [ NumMu-1:0] mu;
  logic           [ NumMu-1:0] mu_valid;
  logic signed    [   Z0W-1:0] vtx_z0;
  logic                        vtx_valid;

  gpf_region_store u_region_store (
      .clk_i,
      .rst_ni,
      .evt_start_i     (evt_start),
      .evt_ctx_i       (evt_ctx),
      .swap_i          (swap),
      .swap_parity_i   (swap_parity),
      .located_i       (located),
      .link_flags_i    (link_flags),
      .xobj_i          (halo_obj),
      .capture_i       (spy_trigger),
      .mark_o          (spy_mark),
      .trk_slot_o      (trk_slot),
      .trk_valid_o     (trk_valid),
      .trk_o           (trk),
      .desc_o          (region_desc),
      .had_o           (had),
      .had_valid_o     (had_valid),
      .em_o            (em),
      .em_valid_o      (em_valid),
      .mu_o            (mu),
      .mu_valid_o      (mu_valid),
      .vtx_z0_o        (vtx_z0),
      .vtx_valid_o     (vtx_valid),
      .vertex_missing_o(vertex_missing),
      .halo_cnt_o      (halo_store_cnt)
  );

  // VERTEX ASSOCIATION
  logic [NumSets-1:0][NumTracks-1:0] pv;

  gpf_puppi_vertex u_puppi_vertex (
      .clk_i,
      .rst_ni,
      .trk_slot_i  (trk_slot),
      .trk_valid_i (trk_valid),
      .trk_i       (trk),
      .desc_i      (region_desc),
      .vtx_z0_i    (vtx_z0),
      .vtx_valid_i (vtx_valid),
      .cfg_i       (cfg),
      .commit_now_i(commit_now),
      .pv_o        (pv)
  );

  // LINKERS
  slot_t                 had_link_slot;
  had_link_t             had_link;
  logic                  em_done;
  em_link_t  [NumEm-1:0] em_link;
  logic                  mu_done;
  mu_link_t  [NumMu-1:0] mu_link;

  gpf_had_linker u_had_linker (
      .clk_i,
      .rst_ni,
      .trk_slot_i  (trk_slot),
      .trk_valid_i (trk_valid),
      .trk_i       (trk),
      .desc_i      (region_desc),
      .cfg_i       (cfg),
      .had_i       (had),
      .had_valid_i (had_valid),
      .commit_now_i(commit_now),
      .res_slot_o  (had_link_slot),
      .res_o       (had_link)
  );

  gpf_em_linker u_em_linker (
      .clk_i,
      .rst_ni,
      .trk_slot_i  (trk_slot),
      .trk_valid_i (trk_valid),
      .trk_i       (trk),
      .desc_i      (region_desc),
      .cfg_i       (cfg),
      .em_i        (em),
      .em_valid_i  (em_valid),
      .commit_now_i(commit_now),
      .done_o      (em_done),
      .link_o      (em_link)
  );

  gpf_mu_linker u_mu_linker (
      .clk_i,
      .rst_ni,
      .trk_slot_i  (trk_slot),
      .trk_valid_i (trk_valid),
      .trk_i       (trk),
      .desc_i      (region_desc),
      .mu_i        (mu),
      .cfg_i       (cfg),
      .mu_valid_i  (mu_valid),
      .commit_now_i(commit_now),
      .done_o      (mu_done),
      .link_o      (mu_link)
  );

  // PARTICLE-FLOW ARBITER
  slot_t                    arb_slot;
  lane_t     [NumLanes-1:0] arb_lane;
  evt_desc_t                arb_desc;

  gpf_pf_arbiter u_pf_arbiter (
      .clk_i,
      .rst_ni,
      .trk_slot_i  (trk_slot),
      .trk_valid_i (trk_valid),
      .trk_i       (trk),
      .desc_i      (region_desc),
      .had_slot_i  (had_link_slot),
      .had_link_i  (had_link),
      .em_done_i   (em_done),
      .em_link_i   (em_link),
      .mu_done_i   (mu_done),
      .mu_link_i   (mu_link),
      .had_i       (had),
      .had_valid_i (had_valid),
      .em_i        (em),
      .em_valid_i  (em_valid),
      .cfg_i       (cfg),
      .commit_now_i(commit_now),
      .slot_o      (arb_slot),
      .lane_o      (arb_lane),
      .desc_o      (arb_desc)
  );

  // PUPPI CONES
  logic [NumSlices-1:0][ConePartW-1:0] cone_part;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_cone
    gpf_puppi_cone u_puppi_cone (
        .clk_i,
        .rst_ni,
        .slice_i       (SliceW'(slice)),
        .trk_slot_i    (trk_slot),
        .trk_valid_i   (trk_valid),
        .trk_i         (trk),
        .desc_i        (region_desc),
        .pv_i          (pv),
        .slot_i        (arb_slot),
        .neutral_i     (arb_lane[1]),
        .neutral_desc_i(arb_desc),
        .cfg_i         (cfg),
        .commit_now_i  (commit_now),
        .part_o        (cone_part[slice])
    );
  end

  // PUPPI WEIGHT
  slot_t                    weight_slot;
  lane_t     [NumLanes-1:0] weight_lane;
  evt_desc_t                weight_desc;

  gpf_puppi_weight u_puppi_weight (
      .clk_i,
      .rst_ni,
      .slot_i      (arb_slot),
      .lane_i      (arb_lane),
      .desc_i      (arb_desc),
      .pv_i        (pv),
      .part_i      (cone_part),
      .cfg_i       (cfg),
      .commit_now_i(commit_now),
      .slot_o      (weight_slot),
      .lane_o      (weight_lane),
      .desc_o      (weight_desc)
  );

  // PACKER
  slot_t                       pack_slot;
  sort_item_t   [NumLanes-1:0] pack_item;
  evt_desc_t                   pack_desc;
  logic         [NumLanes-1:0] pack_pup_valid;
  logic         [  CountW-1:0] pack_pup_suppressed;
  hist_record_t                hist_record;

  gpf_packer u_packer (
      .clk_i,
      .rst_ni,
      .slot_i          (weight_slot),
      .lane_i          (weight_lane),
      .desc_i          (weight_desc),
      .cfg_i           (cfg),
      .pup_cfg_i       (pup_cfg),
      .commit_now_i    (commit_now),
      .slot_o          (pack_slot),
      .item_o          (pack_item),
      .desc_o          (pack_desc),
      .pup_valid_o     (pack_pup_valid),
      .pup_suppressed_o(pack_pup_suppressed),
      .hist_record_o   (hist_record)
  );

  // OCCUPANCY HISTOGRAMS
  gpf_hist u_hist (
      .clk_i,
      .rst_ni,
      .record_valid_i (hist_record.valid),
      .record_value_i (hist_record.value),
      .swap_req_i     (hist_swap),
      .widths_i       (hist_widths),
      .read_req_i     (hist_read),
      .read_hist_i    (hist_read_hist),
      .read_bin_i     (hist_read_bin),
      .read_data_o    (hist_read_data),
      .pending_o      (hist_pending),
      .frozen_widths_o(hist_frozen_widths),
      .frozen_events_o(hist_frozen_events)
  );

  // SORTER
  logic [NumLanes-1:0]           sort_in_valid;
  logic [NumLanes-1:0][KeyW-1:0] sort_in_key;
  logic                          drain_first;
  logic                          drain_active;
  logic                          drain_valid;
  // Only the input index of a drained key is needed from here on.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    KeyW-1:0]           drain_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  IndexW-1:0]           drain_index;
  logic [  CountW-1:0]           drain_kept;
  logic [  CountW-1:0]           drain_truncated;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_sort_in
    assign sort_in_valid[lane] = pack_item[lane].valid;
    assign sort_in_key[lane]   = pack_item[lane].key;
  end

  // The sorter's defaults are the frame sizes. It is laid out as a block, and
  // a block instance takes no parameters.
  gpf_sorter u_sorter (
      .clk_i,
      .rst_ni,
      .in_first_i     (pack_slot.active && pack_slot.first),
      .in_last_i      (pack_slot.active && pack_slot.last),
      .in_valid_i     (sort_in_valid),
      .in_key_i       (sort_in_key),
      .out_first_o    (drain_first),
      .out_active_o   (drain_active),
      .out_valid_o    (drain_valid),
      .out_key_o      (drain_key),
      .out_kept_o     (drain_kept),
      .out_truncated_o(drain_truncated)
  );

  // The key holds the inverted index, so the highest index ranks last.
  assign drain_index = ~drain_key[IndexW-1:0];

  // CANDIDATE WORD STORE
  cand_word_t [ NumLanes-1:0] store_word;
  logic                       word_read;
  logic       [   IndexW-1:0] word_index;
  logic       [EventSetW-1:0] word_set;
  logic       [    WordW-1:0] word;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_store_in
    assign store_word[lane] = pack_item[lane].word;
  end

  gpf_cand_store u_cand_store (
      .clk_i,
      .rst_ni,
      .write_slot_i (pack_slot.slot),
      .write_valid_i(sort_in_valid),
      .write_word_i (store_word),
      .write_set_i  (pack_desc.set),
      .read_i       (word_read),
      .read_index_i (word_index),
      .read_set_i   (word_set),
      .word_o       (word)
  );

  // FRAMER
  // The main framer feeds no tap, so its tap outputs stay zero.
  /* verilator lint_off UNUSEDSIGNAL */
  frame_tap_t main_tap;
  tap_evt_t   main_tap_evt;
  /* verilator lint_on UNUSEDSIGNAL */

  gpf_framer u_framer (
      .clk_i,
      .rst_ni,
      .desc_i            (pack_desc),
      .desc_valid_i      (pack_slot.active && pack_slot.last),
      .suppressed_i      (pack_desc.suppressed),
      .halo_flags_i      (halo_flag),
      .halo_flags_valid_i(halo_flag_valid[SideMinus]),
      .drain_first_i     (drain_first),
      .drain_active_i    (drain_active),
      .drain_valid_i     (drain_valid),
      .drain_index_i     (drain_index),
      .drain_kept_i      (drain_kept),
      .drain_truncated_i (drain_truncated),
      .word_read_o       (word_read),
      .word_index_o      (word_index),
      .word_set_o        (word_set),
      .word_i            (word),
      .out_tdata_o,
      .out_tvalid_o,
      .out_tready_i,
      .out_tlast_o,
      .frame_done_o      (frame_done),
      .frame_commit_o    (frame_commit),
      .cnt_o             (frame_cnt),
      .tap_o             (main_tap),
      .tap_evt_o         (main_tap_evt),
      .spy_o             (spy_frame[SpyLaneMain])
  );

  // PUPPI SORTER
  // The same sorter at the same parameters, fed with the PUPPI survivors of
  // the packer's keys.
  logic              pup_drain_first;
  logic              pup_drain_active;
  logic              pup_drain_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  KeyW-1:0] pup_drain_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] pup_drain_index;
  logic [CountW-1:0] pup_drain_kept;
  logic [CountW-1:0] pup_drain_truncated;

  gpf_sorter u_pup_sorter (
      .clk_i,
      .rst_ni,
      .in_first_i     (pack_slot.active && pack_slot.first),
      .in_last_i      (pack_slot.active && pack_slot.last),
      .in_valid_i     (pack_pup_valid),
      .in_key_i       (sort_in_key),
      .out_first_o    (pup_drain_first),
      .out_active_o   (pup_drain_active),
      .out_valid_o    (pup_drain_valid),
      .out_key_o      (pup_drain_key),
      .out_kept_o     (pup_drain_kept),
      .out_truncated_o(pup_drain_truncated)
  );

  assign pup_drain_index = ~pup_drain_key[IndexW-1:0];

  // PUPPI CANDIDATE WORD STORE
  logic                 pup_word_read;
  logic [   IndexW-1:0] pup_word_index;
  logic [EventSetW-1:0] pup_word_set;
  logic [    WordW-1:0] pup_word;

  gpf_cand_store u_pup_cand_store (
      .clk_i,
      .rst_ni,
      .write_slot_i (pack_slot.slot),
      .write_valid_i(pack_pup_valid),
      .write_word_i (store_word),
      .write_set_i  (pack_desc.set),
      .read_i       (pup_word_read),
      .read_index_i (pup_word_index),
      .read_set_i   (pup_word_set),
      .word_o       (pup_word)
  );

  // PUPPI FRAMER
  // Only the main framer counts events in flight and releases the commit.
  logic       pup_frame_done;
  logic       pup_frame_commit;
  frame_tap_t pup_tap;
  tap_evt_t   pup_tap_evt;

  gpf_framer #(
      .HeaderTag (PupHeaderTag),
      .TrailerTag(PupTrailerTag),
      .TapEnable (1'b1)
  ) u_pup_framer (
      .clk_i,
      .rst_ni,
      .desc_i            (pack_desc),
      .desc_valid_i      (pack_slot.active && pack_slot.last),
      .suppressed_i      (pack_pup_suppressed),
      .halo_flags_i      (halo_flag),
      .halo_flags_valid_i(halo_flag_valid[SideMinus]),
      .drain_first_i     (pup_drain_first),
      .drain_active_i    (pup_drain_active),
      .drain_valid_i     (pup_drain_valid),
      .drain_index_i     (pup_drain_index),
      .drain_kept_i      (pup_drain_kept),
      .drain_truncated_i (pup_drain_truncated),
      .word_read_o       (pup_word_read),
      .word_index_o      (pup_word_index),
      .word_set_o        (pup_word_set),
      .word_i            (pup_word),
      .out_tdata_o       (pup_tdata_o),
      .out_tvalid_o      (pup_tvalid_o),
      .out_tready_i      (pup_tready_i),
      .out_tlast_o       (pup_tlast_o),
      .frame_done_o      (pup_frame_done),
      .frame_commit_o    (pup_frame_commit),
      .cnt_o             (pup_frame_cnt),
      .tap_o             (pup_tap),
      .tap_evt_o         (pup_tap_evt),
      .spy_o             (spy_frame[SpyLanePup])
  );

  // JET CHAIN
  jet_t                     chain_jet;
  logic     [JetIndexW-1:0] chain_jet_index;
  logic                     chain_jet_close;
  jet_cfg_t                 chain_jet_cfg;
  jet_evt_t                 chain_evt;
  logic                     chain_evt_valid;

  gpf_jet_chain u_jet_chain (
      .clk_i,
      .rst_ni,
      .tap_i       (pup_tap),
      .tap_evt_i   (pup_tap_evt),
      .jet_cfg_i   (jet_cfg),
      .commit_now_i(commit_now),
      .jet_o       (chain_jet),
      .jet_index_o (chain_jet_index),
      .jet_close_o (chain_jet_close),
      .jet_cfg_o   (chain_jet_cfg),
      .evt_o       (chain_evt),
      .evt_valid_o (chain_evt_valid)
  );

  // JET SUMS
  logic                 jet_frame_start;
  jet_evt_t             jet_frame_evt;
  logic     [WordW-1:0] jet_word;
  logic                 jet_word_valid;

  gpf_jet_sums u_jet_sums (
      .clk_i,
      .rst_ni,
      .jet_i        (chain_jet),
      .jet_index_i  (chain_jet_index),
      .jet_close_i  (chain_jet_close),
      .jet_cfg_i    (chain_jet_cfg),
      .evt_i        (chain_evt),
      .evt_valid_i  (chain_evt_valid),
      .frame_start_o(jet_frame_start),
      .frame_evt_o  (jet_frame_evt),
      .word_o       (jet_word),
      .word_valid_o (jet_word_valid)
  );

  // JET FRAMER
  gpf_jet_framer u_jet_framer (
      .clk_i,
      .rst_ni,
      .frame_start_i(jet_frame_start),
      .frame_evt_i  (jet_frame_evt),
      .word_i       (jet_word),
      .word_valid_i (jet_word_valid),
      .jet_tdata_o,
      .jet_tvalid_o,
      .jet_tready_i,
      .jet_tlast_o,
      .cnt_o        (jet_frame_cnt),
      .spy_o        (spy_frame[SpyLaneJet])
  );

  // TAU SEEDS AND REPLAY
  logic      [NumTaus-1:0] seed_write;
  tau_seed_t [NumTaus-1:0] seed;
  tau_slot_t               replay_slot;
  tau_cfg_t                replay_cfg;
  tau_evt_t                replay_evt;

  gpf_tau_seeds u_tau_seeds (
      .clk_i,
      .rst_ni,
      .tap_i       (pup_tap),
      .tap_evt_i   (pup_tap_evt),
      .tau_cfg_i   (tau_cfg),
      .commit_now_i(commit_now),
      .seed_write_o(seed_write),
      .seed_o      (seed),
      .slot_o      (replay_slot),
      .cfg_o       (replay_cfg),
      .evt_o       (replay_evt)
  );

  // TAU CHAIN
  tau_t                     chain_tau;
  logic     [TauIndexW-1:0] chain_tau_index;
  logic                     chain_tau_close;
  tau_cfg_t                 chain_tau_cfg;
  tau_evt_t                 chain_tau_evt;
  logic                     chain_tau_evt_valid;

  gpf_tau_chain u_tau_chain (
      .clk_i,
      .rst_ni,
      .seed_write_i(seed_write),
      .seed_i      (seed),
      .slot_i      (replay_slot),
      .cfg_i       (replay_cfg),
      .evt_i       (replay_evt),
      .tau_o       (chain_tau),
      .tau_index_o (chain_tau_index),
      .tau_close_o (chain_tau_close),
      .cfg_o       (chain_tau_cfg),
      .evt_o       (chain_tau_evt),
      .evt_valid_o (chain_tau_evt_valid)
  );

  // TAU FRAMER
  gpf_tau_framer u_tau_framer (
      .clk_i,
      .rst_ni,
      .tau_i      (chain_tau),
      .tau_index_i(chain_tau_index),
      .tau_close_i(chain_tau_close),
      .cfg_i      (chain_tau_cfg),
      .evt_i      (chain_tau_evt),
      .evt_valid_i(chain_tau_evt_valid),
      .tau_tdata_o,
      .tau_tvalid_o,
      .tau_tready_i,
      .tau_tlast_o,
      .cnt_o      (tau_frame_cnt),
      .spy_o      (spy_frame[SpyLaneTau])
  );

  // PORT CHECKS
  `GPF_ASSERT(LinkReadyAfterReset, $past(rst_ni) |-> &link_tready)
  `GPF_ASSERT(OutputHeldUnderBackpressure, out_tvalid_o && !out_tready_i |=> out_tvalid_o && $stable
                                           (out_tdata_o) && $stable(out_tlast_o))
  `GPF_ASSERT(PupOutputHeldUnderBackpressure,
              pup_tvalid_o && !pup_tready_i |=> pup_tvalid_o && $stable(pup_tdata_o) && $stable
              (pup_tlast_o))
  `GPF_ASSERT(JetOutputHeldUnderBackpressure,
              jet_tvalid_o && !jet_tready_i |=> jet_tvalid_o && $stable(jet_tdata_o) && $stable
              (jet_tlast_o))
  `GPF_ASSERT_KNOWN(OutputValidKnown, out_tvalid_o)
  `GPF_ASSERT_KNOWN(PupOutputValidKnown, pup_tvalid_o)
  `GPF_ASSERT(TauOutputHeldUnderBackpressure,
              tau_tvalid_o && !tau_tready_i |=> tau_tvalid_o && $stable(tau_tdata_o) && $stable
              (tau_tlast_o))
  `GPF_ASSERT_KNOWN(JetOutputValidKnown, jet_tvalid_o)
  `GPF_ASSERT_KNOWN(TauOutputValidKnown, tau_tvalid_o)

  // Both framers decide on one event in the same cycle, whatever either lane's backpressure.
  `GPF_ASSERT(FramesDoneTogether, frame_done == pup_frame_done)
  `GPF_ASSERT(FrameCommitsAgree, !frame_done || frame_commit == pup_frame_commit)
  `GPF_ASSERT_KNOWN(ApbReadyKnown, pready_o)

  // Both receivers report every event in the same cycle, so one valid feeds the flag queues.
  `GPF_ASSERT(HaloFlagsTogether, halo_flag_valid[SideMinus] == halo_flag_valid[SidePlus])
  `GPF_ASSERT_KNOWN(HaloOutputKnown, {halo_active_o, halo_trk_valid_o, halo_had_valid_o,
                                      halo_em_valid_o, halo_mu_valid_o})

endmodule
