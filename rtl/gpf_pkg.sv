// Shared types, sizes and settings of the correlator instance.
package gpf_pkg;

  // CADENCE AND SCHEDULE
  localparam int unsigned CadenceCycles = 48;  // cycles per event
  localparam int unsigned PhaseW = 6;
  localparam int unsigned HeaderWindow = 8;  // header phases 0 to 7
  localparam int unsigned QuietCycles = 8;  // header-free cycles before a lock candidate
  localparam int unsigned LockLossEvents = 4;
  localparam int unsigned EarlyPhaseFirst = 41;  // headers in phases 41 to 47 lead the grid
  localparam int unsigned BxPerEvent = 6;
  localparam int unsigned BxPerOrbit = 3564;
  localparam int unsigned BxW = 12;
  localparam int unsigned PortToEvent = 2;  // evt_start follows the phase-0 port beat by 2 cycles

  // Event cycles, counted from evt_start (event cycle 0).
  localparam int unsigned WindowEndCycle = 8;
  localparam int unsigned SettleCycle = 12;
  localparam int unsigned CloseCycle = 60;
  localparam int unsigned SwapCycle = 64;
  localparam int unsigned TrackStreamCycle = 66;
  localparam int unsigned ReadSideLastCycle = 96;
  localparam int unsigned HadLinkCycle = 94;  // hadronic link of track slot s in 94 + s
  localparam int unsigned LinkFinalCycle = 126;  // EM and muon links valid, held 48 cycles
  localparam int unsigned SumsCycle = 128;
  localparam int unsigned ArbiterOutCycle = 144;
  localparam int unsigned ConeOutCycle = 156;  // cone partial sum of neutral slot s in 156 + s
  localparam int unsigned PuppiOutCycle = 176;
  localparam int unsigned PackerOutCycle = 180;
  localparam int unsigned SorterDrainCycle = 222;
  localparam int unsigned FrameHeaderPortCycle = 256;  // port cycles after the phase-0 beat

  // HALO EXCHANGE
  // Phases are port cycles after phase 0. At the receive window stage the
  // event cycle equals the phase of the port beat, at the send decision it is
  // the phase plus one.
  localparam int unsigned NumSides = 2;
  localparam int unsigned SideMinus = 0;
  localparam int unsigned SidePlus = 1;
  localparam int unsigned HaloSendDelay = 4;  // link port to output group
  localparam int unsigned HaloActiveFirst = 4;  // phases of the active bit
  localparam int unsigned HaloActiveCycles = 40;
  localparam int unsigned HaloLastSendPhase = 39;  // latest link beat that is sent
  localparam int unsigned HaloWindowLast = 8;  // receive window, phases 0 to 8
  localparam int unsigned HaloCloseCycle = 48;  // latest close of a side's event
  localparam int unsigned HaloFlagCycle = 50;  // flags of an event reported
  localparam int unsigned HaloSentW = 3;  // 0 to 4 objects a cycle
  localparam int unsigned HaloStoredW = 7;  // 0 to 76 objects an event
  localparam int unsigned HaloStoreLossW = 4;  // 0 to 8 objects a cycle

  // OBJECT COUNTS
  localparam int unsigned NumLinks = 4;
  localparam int unsigned LinkTrk = 0;
  localparam int unsigned LinkHad = 1;
  localparam int unsigned LinkEm = 2;
  localparam int unsigned LinkMu = 3;
  localparam int unsigned NumTracks = 32;
  localparam int unsigned NumHad = 24;
  localparam int unsigned NumEm = 16;
  localparam int unsigned NumMu = 4;
  localparam int unsigned NumCharged = 32;
  localparam int unsigned NumNeutral = 40;
  localparam int unsigned NumCand = 72;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned WindowSlots = 40;  // slots per lane per event
  localparam int unsigned NumSlots = 46;  // candidates per frame
  localparam int unsigned FrameWords = 48;
  localparam int unsigned NumSets = 3;  // event copies by event number mod 3
  localparam int unsigned EventSetW = 2;  // evt_ctx_t.set
  localparam int unsigned NumBands = 4;  // eta bands
  localparam int unsigned ResBins = 16;  // resolution table entries
  localparam int unsigned TrkSlotW = 5;
  localparam int unsigned SlotW = 6;
  localparam int unsigned CountW = 7;  // candidate counts 0 to 72
  localparam int unsigned IndexW = 7;  // input index 0 to 71
  localparam int unsigned HadIndexBase = 32;
  localparam int unsigned EmIndexBase = 56;

  // FIELD WIDTHS
  localparam int unsigned WordW = 64;
  localparam int unsigned PtW = 16;  // 0.125 GeV
  localparam int unsigned EtaW = 12;  // global, pi/720
  localparam int unsigned PhiW = 11;  // global, pi/720
  localparam int unsigned LocalW = 10;  // region-local eta and phi
  localparam int unsigned Z0W = 12;  // 0.125 mm
  localparam int unsigned D0W = 8;
  localparam int unsigned QualW = 4;
  localparam int unsigned HalfW = 9;  // core half-widths and halo widths
  localparam int unsigned BandEdgeW = 11;
  localparam int unsigned DzCutW = 10;
  localparam int unsigned Dr2W = 16;  // dR squared limits
  localparam int unsigned Dr2FullW = 2 * (LocalW + 1) - 1;  // dR squared of two local positions
  localparam int unsigned HadSlotW = 5;
  localparam int unsigned EmSlotW = 4;
  localparam int unsigned MuSlotW = 2;
  localparam int unsigned WeightW = 9;  // 0 to 256, 1/256 units
  localparam int unsigned OutPtW = 14;  // 0.25 GeV
  localparam int unsigned OutZ0W = 10;  // 0.25 mm
  localparam int unsigned TypeW = 24;
  localparam int unsigned IdW = 3;
  localparam int unsigned KeyW = OutPtW + IdW + IndexW;
  localparam int unsigned CrcW = 32;

  localparam int signed PhiHalfTurn = 720;
  localparam int signed PhiTurn = 1440;
  localparam int signed LocalMin = -512;
  localparam int signed LocalMax = 511;
  localparam logic [7:0] HeaderTag = 8'hA5;
  localparam logic [7:0] TrailerTag = 8'h5A;
  localparam logic [7:0] PupHeaderTag = 8'hC3;  // PUPPI candidate lane
  localparam logic [7:0] PupTrailerTag = 8'h3C;
  localparam logic [7:0] JetHeaderTag = 8'h96;  // jet lane
  localparam logic [7:0] JetTrailerTag = 8'h69;
  localparam logic [7:0] TauHeaderTag = 8'hE1;  // tau lane
  localparam logic [7:0] TauTrailerTag = 8'h1E;

  // PARTICLE IDS
  typedef enum logic [IdW-1:0] {
    PidNeutralHadron = 3'd0,
    PidPhoton        = 3'd1,
    PidHadronNeg     = 3'd2,
    PidHadronPos     = 3'd3,
    PidElectronNeg   = 3'd4,
    PidElectronPos   = 3'd5,
    PidMuonNeg       = 3'd6,
    PidMuonPos       = 3'd7
  } pid_e;

  // Threshold class per id, index into cfg_t.pt_threshold
  typedef enum logic [2:0] {
    ClassHadron   = 3'd0,
    ClassElectron = 3'd1,
    ClassMuon     = 3'd2,
    ClassNeutral  = 3'd3,
    ClassPhoton   = 3'd4
  } pt_class_e;
  localparam int unsigned NumClasses = 5;

  // LINK WORDS
  typedef struct packed {
    logic [39:0]    reserved;
    logic [7:0]     count;
    logic [3:0]     spare;
    logic [BxW-1:0] bx;
  } link_header_t;

  typedef struct packed {
    logic                   charge;   // 1 is positive
    logic [QualW-1:0]       quality;
    logic signed [D0W-1:0]  d0;
    logic signed [Z0W-1:0]  z0;
    logic signed [PhiW-1:0] phi;
    logic signed [EtaW-1:0] eta;
    logic [PtW-1:0]         pt;
  } track_word_t;

  typedef struct packed {
    logic [20:0]            reserved;
    logic [QualW-1:0]       quality;
    logic signed [PhiW-1:0] phi;
    logic signed [EtaW-1:0] eta;
    logic [PtW-1:0]         pt;
  } cluster_word_t;  // hadronic and electromagnetic

  typedef struct packed {
    logic [19:0]            reserved;
    logic [QualW-1:0]       quality;
    logic                   charge;
    logic signed [PhiW-1:0] phi;
    logic signed [EtaW-1:0] eta;
    logic [PtW-1:0]         pt;
  } muon_word_t;

  typedef struct packed {
    logic [51:0]           reserved;
    logic signed [Z0W-1:0] z0;
  } vertex_word_t;

  // REGION-LOCAL OBJECTS
  typedef struct packed {
    logic                     charge;
    logic [QualW-1:0]         quality;
    logic signed [D0W-1:0]    d0;
    logic signed [Z0W-1:0]    z0;
    logic                     core;
    logic signed [LocalW-1:0] phi;
    logic signed [LocalW-1:0] eta;
    logic [PtW-1:0]           pt;
  } local_track_t;

  typedef struct packed {
    logic [QualW-1:0]         quality;
    logic                     core;
    logic signed [LocalW-1:0] phi;
    logic signed [LocalW-1:0] eta;
    logic [PtW-1:0]           pt;
  } local_cluster_t;

  typedef struct packed {
    logic [QualW-1:0]         quality;
    logic                     charge;
    logic                     core;
    logic signed [LocalW-1:0] phi;
    logic signed [LocalW-1:0] eta;
    logic [PtW-1:0]           pt;
  } local_muon_t;

  // LINK RESULTS
  typedef struct packed {
    logic                linked;
    logic [HadSlotW-1:0] cluster;
  } had_link_t;  // per track

  typedef struct packed {
    logic                linked;
    logic [TrkSlotW-1:0] track;
    logic                ele_ok;  // core, quality and E/p met, before the muon veto
  } em_link_t;  // per EM cluster

  typedef struct packed {
    logic                linked;
    logic [TrkSlotW-1:0] track;
  } mu_link_t;  // per muon

  // PUPPI ARITHMETIC
  localparam int unsigned TableIndexW = 9;  // reciprocal, log and probability tables
  localparam int unsigned TableSize = 512;
  localparam int unsigned RecipW = 10;  // RECIP entries
  localparam int unsigned LnW = 16;  // LN entries, 1/65536
  localparam int unsigned Pt2MantW = 12;  // pt squared mantissa from the leading one
  localparam int unsigned Pt2ExpW = 5;
  localparam int unsigned ConeTermW = 48;  // one lane, 2^-16 units
  localparam int unsigned ConePartW = 51;  // sum of one 8-lane slice
  localparam int unsigned ConeSumW = 53;  // sum of all 32 lanes
  localparam int unsigned LanesPerSlice = 8;
  localparam int unsigned NumSlices = NumTracks / LanesPerSlice;
  localparam int unsigned SliceW = $clog2(NumSlices);
  localparam int unsigned AlphaW = 16;  // signed, 1/256
  localparam int signed LnTwoQ16 = 45426;  // ln 2 times 65536
  localparam int signed AlphaOffsetQ16 = -287060;  // unit conversion of the cone sum
  localparam int unsigned ProbIndexW = 9;

  // CANDIDATES
  typedef struct packed {
    logic [PtW-1:0]           pt;
    logic signed [LocalW-1:0] eta;
    logic signed [LocalW-1:0] phi;
    pid_e                     id;
    logic [IndexW-1:0]        index;
    logic signed [Z0W-1:0]    z0;
    logic signed [D0W-1:0]    d0;
    logic [QualW-1:0]         quality;
    logic                     pv;       // associated with the primary vertex
    logic [WeightW-1:0]       weight;
  } pf_cand_t;

  typedef struct packed {
    logic    valid;
    pf_cand_t cand;
  } lane_t;

  typedef struct packed {
    logic [TypeW-1:0]       type_bits;
    pid_e                   id;
    logic signed [PhiW-1:0] phi;
    logic signed [EtaW-1:0] eta;
    logic [OutPtW-1:0]      pt;
  } cand_word_t;

  typedef struct packed {
    logic                     reserved;
    logic                     pv;
    logic [QualW-1:0]         quality;
    logic signed [D0W-1:0]    d0;
    logic signed [OutZ0W-1:0] z0;
  } charged_type_t;

  typedef struct packed {
    logic [11:0]      reserved;
    logic [QualW-1:0] quality;
    logic [7:0]       weight;
  } neutral_type_t;

  typedef struct packed {
    logic            valid;
    logic [KeyW-1:0] key;    // {pt, ~id, ~index}, larger ranks first
    cand_word_t      word;
  } sort_item_t;

  // STREAM TIMING
  typedef struct packed {
    logic             active;  // slot exists
    logic             first;
    logic             last;
    logic [SlotW-1:0] slot;
  } slot_t;

  // OCCUPANCY HISTOGRAMS
  localparam int unsigned NumHist = 8;
  localparam int unsigned HistBins = 32;
  localparam int unsigned HistValueW = 8;  // per-event values, saturated at 255
  localparam int unsigned HistWidthW = 2;  // bin width setting, 0 to 3
  localparam int unsigned HistBinW = 32;  // saturating bin count
  localparam int unsigned HistEventW = 32;  // saturating event count of a bank
  localparam int unsigned HistRecordCycle = 220;  // record at gpf_hist, port cycle P + 222
  localparam int unsigned HistUpdateCycles = 9;  // record cycle and eight read-modify-writes

  typedef enum logic [2:0] {
    HistTracks    = 3'd0,
    HistHadronic  = 3'd1,
    HistEm        = 3'd2,
    HistMuons     = 3'd3,
    HistBuilt     = 3'd4,
    HistMainKept  = 3'd5,  // built minus the main lane's suppressed count
    HistPupKept   = 3'd6,  // built minus the PUPPI lane's suppressed count
    HistPvCharged = 3'd7
  } hist_e;

  typedef logic [HistValueW-1:0] hist_value_t;
  typedef logic [NumHist-1:0][HistWidthW-1:0] hist_widths_t;

  // Reset widths put each quantity's largest value below the top bin
  localparam hist_widths_t HistWidthsReset = {2'd1, 2'd2, 2'd2, 2'd2, 2'd0, 2'd0, 2'd0, 2'd1};

  // One record per finished event, from the packer
  typedef struct packed {
    logic                      valid;
    hist_value_t [NumHist-1:0] value;  // indexed by hist_e
  } hist_record_t;

  // EVENT DESCRIPTOR
  typedef struct packed {
    logic framing;
    logic missing;
    logic overlong;
    logic truncated;
    logic bx_mismatch;
  } link_flags_t;

  typedef struct packed {
    logic [BxW-1:0] bx;
    logic           parity;  // event number mod 2
    logic [1:0]     set;     // event number mod 3
    logic           commit;  // carries the commit token
  } evt_ctx_t;

  typedef struct packed {
    logic [BxW-1:0]             bx;
    link_flags_t [NumLinks-1:0] flags;
    logic                       vtx_missing;
    logic                       commit;
    logic                       capture;      // capture mark, set at the swap
    logic [1:0]                 set;
    logic [CountW-1:0]          built;
    logic [CountW-1:0]          suppressed;
    hist_value_t [NumLinks-1:0] objects;      // class counts in the region, by link number
  } evt_desc_t;

  // FRAME WORDS
  typedef struct packed {
    logic [7:0]                 tag;
    logic                       halo_plus;    // plus side of the exchange flagged
    logic                       halo_minus;   // minus side of the exchange flagged
    logic                       dropped;
    logic                       vtx_missing;
    link_flags_t [NumLinks-1:0] flags;
    logic                       zero1;
    logic [CountW-1:0]          emitted;
    logic                       zero0;
    logic [CountW-1:0]          built;
    logic [3:0]                 spare;
    logic [BxW-1:0]             bx;
  } frame_header_t;

  typedef struct packed {
    logic [CrcW-1:0] crc;
    logic [7:0]      tag;
    logic [7:0]      zero;
    logic [7:0]      truncated;
    logic [7:0]      suppressed;
  } frame_trailer_t;

  // CONFIGURATION
  typedef struct packed {
    // region geometry
    logic signed [EtaW-1:0]             center_eta;
    logic signed [PhiW-1:0]             center_phi;
    logic [HalfW-1:0]                   core_eta_half;
    logic [HalfW-1:0]                   core_phi_half;
    logic [HalfW-1:0]                   halo_eta;
    logic [HalfW-1:0]                   halo_phi;
    // zero suppression
    logic                               chs_enable;
    logic [WeightW-1:0]                 weight_threshold;
    logic [NumClasses-1:0][OutPtW-1:0]  pt_threshold;
    // vertex association
    logic [NumBands-2:0][BandEdgeW-1:0] band_edge;
    logic [NumBands-1:0][DzCutW-1:0]    dz_cut;
    // linkers
    logic [Dr2W-1:0]                    had_dr2_max;
    logic [Dr2W-1:0]                    em_dr2_max;
    logic [Dr2W-1:0]                    mu_dr2_max;
    logic [QualW-1:0]                   ele_quality_min;
    logic [7:0]                         ele_ep_tolerance;
    // arbiter
    logic [7:0]                         res_k;
    logic [ResBins-1:0][15:0]           had_res;
    logic [ResBins-1:0][15:0]           em_res;
    // PUPPI
    logic [15:0]                        rmin_sq;
    logic [15:0]                        r0_sq;
    logic [NumBands-1:0][15:0]          median;
    logic [NumBands-1:0][15:0]          rms;
  } cfg_t;

  function automatic cfg_t cfg_default();
    cfg_t cfg;
    cfg                  = '0;
    cfg.center_eta       = '0;
    cfg.center_phi       = '0;
    cfg.core_eta_half    = 9'd172;
    cfg.core_phi_half    = 9'd80;
    cfg.halo_eta         = 9'd72;
    cfg.halo_phi         = 9'd72;
    cfg.chs_enable       = 1'b1;
    cfg.weight_threshold = 9'd26;
    for (int c = 0; c < NumClasses; c++) cfg.pt_threshold[c] = 14'd4;
    cfg.band_edge[0]     = 11'd344;
    cfg.band_edge[1]     = 11'd573;
    cfg.band_edge[2]     = 11'd688;
    cfg.dz_cut[0]        = 10'd8;
    cfg.dz_cut[1]        = 10'd12;
    cfg.dz_cut[2]        = 10'd16;
    cfg.dz_cut[3]        = 10'd24;
    cfg.had_dr2_max      = 16'd2101;
    cfg.em_dr2_max       = 16'd525;
    cfg.mu_dr2_max       = 16'd132;
    cfg.ele_quality_min  = 4'd8;
    cfg.ele_ep_tolerance = 8'd8;
    cfg.res_k            = 8'h20;
    for (int b = 0; b < ResBins; b++) begin
      cfg.had_res[b] = 16'(16 + 8 * b);
      cfg.em_res[b]  = 16'(8 + 4 * b);
    end
    cfg.rmin_sq = 16'd5;
    cfg.r0_sq   = 16'd4727;
    for (int b = 0; b < NumBands; b++) begin
      cfg.median[b] = 16'd1024;
      cfg.rms[b]    = 16'd512;
    end
    return cfg;
  endfunction

  // PUPPI stream selection, switched with the commit token at the packer
  typedef struct packed {
    logic [WeightW-1:0]                weight_threshold;
    logic [NumClasses-1:0][OutPtW-1:0] pt_threshold;
  } pup_cfg_t;

  function automatic pup_cfg_t pup_cfg_default();
    pup_cfg_t cfg;
    cfg.weight_threshold = 9'd16;
    for (int c = 0; c < NumClasses; c++) cfg.pt_threshold[c] = 14'd4;
    return cfg;
  endfunction

  // Halo exchange enables, switched with the commit token
  typedef struct packed {
    logic rx_plus;
    logic rx_minus;
    logic send;
  } halo_cfg_t;

  function automatic halo_cfg_t halo_cfg_default();
    return '0;
  endfunction

  // JET STAGE
  // Event cycles, as for the schedule above.
  localparam int unsigned NumJets = 16;  // seed PEs
  localparam int unsigned JetPeCycles = 3;  // cycles per PE step
  localparam int unsigned JetTapCycle = 253;  // PUPPI slot 0 on the framer tap
  localparam int unsigned JetCloseCycle = 302;  // PE 0 closes, PE j closes 3j later
  localparam int unsigned JetEventCycle = 348;  // event record out of the chain
  localparam int unsigned JetDecisionCycle = 359;
  localparam int unsigned JetHeaderPortCycle = 364;  // port cycles after the phase-0 beat
  localparam int unsigned JetFrameWords = 20;
  localparam int unsigned JetIndexW = 4;  // PE number
  localparam int unsigned JetNumW = 5;  // 0 to 16 jets
  localparam int unsigned JetCountW = 6;  // 0 to 46 constituents
  localparam int unsigned JetPtW = 16;  // 0.25 GeV, saturating
  localparam int unsigned JetDiffW = 10;  // clamped differences
  localparam int signed JetDiffClamp = 256;
  localparam int unsigned JetDr2W = 18;  // dR squared of clamped differences
  localparam int unsigned ConeDr2W = 17;  // dR squared of differences under the clamp
  localparam int unsigned HtW = 20;  // 0.25 GeV
  localparam int unsigned MhtW = 20;  // 0.25 GeV, saturating
  localparam int unsigned MhtXyW = 32;  // 2^-8 of 0.25 GeV
  localparam int unsigned TrigW = 16;  // signed, 2^-14
  localparam int unsigned TrigFracW = 14;
  localparam int unsigned TrigQuarter = 360;  // table entries 0 to 360
  localparam int unsigned MhtShift = 6;  // product sums to MHT x and y
  localparam int unsigned CordicIterations = 12;
  localparam int unsigned CordicAngleFracW = 6;  // angle unit pi/720/64
  localparam int unsigned CordicAngleW = 18;
  localparam int signed CordicQuarterTurn = 23040;  // 90 degrees
  localparam int unsigned CordicGain = 39797;  // 2^16 over the gain of 12 iterations
  localparam int unsigned CordicGainShift = 24;

  typedef struct packed {
    logic [OutPtW-1:0] seed_threshold;  // candidate pt units
    logic [Dr2W-1:0]   cone_dr2;
    logic [JetPtW-1:0] ht_threshold;
    logic [EtaW-2:0]   ht_eta;
  } jet_cfg_t;

  function automatic jet_cfg_t jet_cfg_default();
    jet_cfg_t cfg;
    cfg.seed_threshold = 14'd20;
    cfg.cone_dr2       = 16'd8404;
    cfg.ht_threshold   = 16'd120;
    cfg.ht_eta         = 11'd550;
    return cfg;
  endfunction

  // PUPPI framer tap, one slot a cycle after the frame decision
  typedef struct packed {
    logic             active;  // one of the frame's slot cycles
    logic             first;   // slot 0, with the event on tap_evt_t
    logic             last;    // final slot
    logic             valid;   // slot below the emitted count
    logic [WordW-1:0] word;    // zero when not valid
  } frame_tap_t;

  typedef struct packed {
    logic [BxW-1:0]             bx;
    link_flags_t [NumLinks-1:0] flags;
    logic                       vtx_missing;
    logic [NumSides-1:0]        halo;         // exchange flags of the frame
    logic                       commit;       // carries the commit token
    logic                       capture;      // carries the capture mark
    logic                       written;      // PUPPI frame written, not dropped
    logic [CountW-1:0]          emitted;      // PUPPI emitted count
  } tap_evt_t;

  // Jet as a PE closes it
  typedef struct packed {
    logic                   valid;      // PE seeded in the event
    logic                   saturated;  // pt sum saturated
    logic [JetCountW-1:0]   count;
    logic signed [PhiW-1:0] phi;        // seed's
    logic signed [EtaW-1:0] eta;        // seed's
    logic [JetPtW-1:0]      pt;
  } jet_t;

  // Event record of the jet lane, from the chain to the framer
  typedef struct packed {
    tap_evt_t           tap;
    logic [JetNumW-1:0] jets;
    logic [CountW-1:0]  unclustered;
    logic [CountW-1:0]  lost_seeds;
  } jet_evt_t;

  typedef struct packed {
    logic [16:0]            reserved;
    logic                   ht;         // counts in HT
    logic                   saturated;
    logic [JetCountW-1:0]   count;
    logic signed [PhiW-1:0] phi;
    logic signed [EtaW-1:0] eta;
    logic [JetPtW-1:0]      pt;
  } jet_word_t;

  typedef struct packed {
    logic [7:0]             zero;
    logic [JetNumW-1:0]     ht_jets;
    logic signed [PhiW-1:0] mht_phi;
    logic [MhtW-1:0]        mht;
    logic [HtW-1:0]         ht;
  } jet_sums_word_t;

  typedef struct packed {
    logic signed [MhtXyW-1:0] mht_y;
    logic signed [MhtXyW-1:0] mht_x;
  } jet_mht_word_t;

  typedef struct packed {
    logic [7:0]                 tag;
    logic                       halo_plus;
    logic                       halo_minus;
    logic                       dropped;      // jet frames dropped since the previous one
    logic                       vtx_missing;
    link_flags_t [NumLinks-1:0] flags;
    logic                       zero2;
    logic [CountW-1:0]          pup_emitted;
    logic                       lost_seed;
    logic [1:0]                 zero1;
    logic [JetNumW-1:0]         jets;
    logic [3:0]                 spare;
    logic [BxW-1:0]             bx;
  } jet_header_t;

  typedef struct packed {
    logic [CrcW-1:0] crc;
    logic [7:0]      tag;
    logic [7:0]      zero;
    logic [7:0]      lost_seeds;
    logic [7:0]      unclustered;
  } jet_trailer_t;

  typedef struct packed {
    logic               frame_written;
    logic               frame_dropped;
    logic [JetNumW-1:0] jets;
    logic [CountW-1:0]  unclustered;
    logic [CountW-1:0]  lost_seeds;
  } jet_cnt_t;

  // TAU STAGE
  // Event cycles, as for the schedule above. Pass 2 replays the tap slots
  // TauReplayDelay cycles after pass 1.
  localparam int unsigned NumTaus = 8;  // seed PEs, and tau PEs
  localparam int unsigned TauPeCycles = 3;  // cycles per PE step
  localparam int unsigned TauTapCycle = JetTapCycle;  // pass 1, slot 0 on the framer tap
  localparam int unsigned TauReplayDelay = 49;  // R, pass 2 slot s at TauTapCycle + R + s
  localparam int unsigned TauSeedCloseCycle = 302;  // seed PE 0 hands its seed over, PE j 3j later
  localparam int unsigned TauCloseCycle = 351;  // tau PE 0 closes, PE j closes 3j later
  localparam int unsigned TauEventCycle = 373;  // event record out of the tau chain
  localparam int unsigned TauDecisionCycle = 376;
  localparam int unsigned TauHeaderPortCycle = 381;  // port cycles after the phase-0 beat
  localparam int unsigned TauFrameWords = 10;
  localparam int unsigned TauIndexW = 3;  // PE number
  localparam int unsigned TauNumW = 4;  // 0 to 8 taus
  localparam int unsigned TauPtW = 16;  // 0.25 GeV, saturating
  localparam int unsigned TauIsoW = 13;  // 0.25 GeV, saturating
  localparam int unsigned TauCountW = 6;  // exact prong and strip counts, 0 to 46
  localparam int unsigned TauChargeW = 7;  // exact charge sum, signed
  localparam int unsigned TauFieldW = 3;  // prongs, charge and strips in the tau word
  localparam int unsigned TauRelIsoW = 8;  // 1/256
  localparam int unsigned TauReplayW = 1 + IdW + PhiW + EtaW + OutPtW;  // valid and payload

  typedef struct packed {
    logic [OutPtW-1:0]     seed_threshold;  // candidate pt units
    logic [Dr2W-1:0]       signal_dr2;
    logic [Dr2W-1:0]       iso_dr2;
    logic [TauRelIsoW-1:0] rel_iso;
  } tau_cfg_t;

  function automatic tau_cfg_t tau_cfg_default();
    tau_cfg_t cfg;
    cfg.seed_threshold = 14'd20;
    cfg.signal_dr2     = 16'd525;
    cfg.iso_dr2        = 16'd8404;
    cfg.rel_iso        = 8'd64;
    return cfg;
  endfunction

  typedef enum logic [1:0] {
    TauModeOneProng      = 2'd0,
    TauModeOneProngStrip = 2'd1,
    TauModeThreeProng    = 2'd2,
    TauModeOther         = 2'd3
  } tau_mode_e;

  // Seed as a seed PE hands it to the holding register of its tau PE
  typedef struct packed {
    logic                   valid;
    logic signed [PhiW-1:0] phi;
    logic signed [EtaW-1:0] eta;
  } tau_seed_t;

  // Slot of pass 2, as the replay store gives it back
  typedef struct packed {
    logic                   active;  // one of the event's 46 slot cycles
    logic                   first;   // slot 0, with the event on tau_evt_t and tau_cfg_t
    logic                   last;    // slot 45
    logic                   valid;   // slot below the PUPPI emitted count
    pid_e                   id;
    logic signed [PhiW-1:0] phi;
    logic signed [EtaW-1:0] eta;
    logic [OutPtW-1:0]      pt;
  } tau_slot_t;

  // Event record of pass 1, handed on with pass 2's first slot
  typedef struct packed {
    tap_evt_t           tap;
    logic [TauNumW-1:0] seeds;       // taus of the event
    logic [CountW-1:0]  lost_seeds;
  } tau_evt_t;

  // Tau as a tau PE closes it
  typedef struct packed {
    logic                         valid;   // PE held a seed in the event
    logic [TauIsoW-1:0]           iso;     // saturated
    logic signed [TauChargeW-1:0] charge;  // exact
    logic [TauCountW-1:0]         strips;  // exact
    logic [TauCountW-1:0]         prongs;  // exact
    logic signed [PhiW-1:0]       phi;     // seed's
    logic signed [EtaW-1:0]       eta;     // seed's
    logic [TauPtW-1:0]            pt;      // saturated
  } tau_t;

  typedef struct packed {
    logic [TauIsoW-1:0]          iso;
    logic                        isolated;
    tau_mode_e                   mode;
    logic [TauFieldW-1:0]        strips;    // saturated at 7
    logic signed [TauFieldW-1:0] charge;    // clamped to -4 and 3
    logic [TauFieldW-1:0]        prongs;    // saturated at 7
    logic signed [PhiW-1:0]      phi;
    logic signed [EtaW-1:0]      eta;
    logic [TauPtW-1:0]           pt;
  } tau_word_t;

  typedef struct packed {
    logic [7:0]                 tag;
    logic                       halo_plus;
    logic                       halo_minus;
    logic                       dropped;      // tau frames dropped since the previous one
    logic                       vtx_missing;
    link_flags_t [NumLinks-1:0] flags;
    logic                       zero2;
    logic [CountW-1:0]          pup_emitted;
    logic                       lost_seed;
    logic [2:0]                 zero1;
    logic [TauNumW-1:0]         isolated;
    logic [TauNumW-1:0]         taus;
    logic [BxW-1:0]             bx;
  } tau_header_t;

  typedef struct packed {
    logic [CrcW-1:0] crc;
    logic [7:0]      tag;
    logic [15:0]     zero;
    logic [7:0]      lost_seeds;
  } tau_trailer_t;

  typedef struct packed {
    logic               frame_written;
    logic               frame_dropped;
    logic [TauNumW-1:0] taus;
    logic [TauNumW-1:0] isolated;
    logic [CountW-1:0]  lost_seeds;
  } tau_cnt_t;

  // LINK CAPTURE AND PLAYBACK
  // Port cycles count from phase 0 of the marked or played event, event
  // cycles from its evt_start, two cycles later.
  localparam int unsigned SpyDepth = 128;  // words of one buffer macro
  localparam int unsigned SpyAddrW = 7;
  localparam int unsigned SpyBankStride = 64;  // link bank b, word p at 64b + p
  localparam int unsigned SpyFrameSecond = 64;  // jet frame in A, tau frame in B
  localparam int unsigned SpyMaskW = 20;  // link n, flag f at bit 5n + f
  localparam int unsigned SpyFrameIndexW = 6;
  localparam int unsigned SpyTraceDelay = 3;  // port beat of cycle T written in T + 3
  localparam int unsigned SpyMarkCycle = 66;  // mark on the descriptor, port P + 68
  localparam int unsigned SpyEndCycle = 387;  // DONE from port P + 389
  localparam int unsigned SpyAbortBusy = 323;  // BUSY reads 0 from C + 323 after an abort at C
  localparam int unsigned SpyImmediateWords = 48;
  localparam int unsigned SpyReadWaits = 5;  // wait states of an accepted SPY_DATA read
  localparam int unsigned SpyPlayLead = 4;  // a PLAYBACK_CTRL write at W applies from phase 0 W + 4
  localparam int unsigned NumSpyLanes = 4;
  localparam int unsigned SpyLaneMain = 0;
  localparam int unsigned SpyLanePup = 1;
  localparam int unsigned SpyLaneJet = 2;
  localparam int unsigned SpyLaneTau = 3;

  typedef enum logic [1:0] {
    SpyModeImmediate = 2'd0,
    SpyModeNext      = 2'd1,
    SpyModeCrossing  = 2'd2,
    SpyModeError     = 2'd3
  } spy_mode_e;

  typedef enum logic [2:0] {
    SpyBufLink0  = 3'd0,
    SpyBufLink1  = 3'd1,
    SpyBufLink2  = 3'd2,
    SpyBufLink3  = 3'd3,
    SpyBufFrameA = 3'd4,
    SpyBufFrameB = 3'd5
  } spy_buffer_e;

  // Port beat flags of a link word, kept in flops beside the macro
  typedef struct packed {
    logic last;
    logic user;
    logic taken;
  } spy_flags_t;

  // Link port beat as the receiver's stage B holds it
  typedef struct packed {
    spy_flags_t       flags;
    logic [WordW-1:0] data;
  } spy_beat_t;

  // Frame word as a framer forms it, written or dropped
  typedef struct packed {
    logic                      valid;
    logic                      written;  // frame written to its output buffer
    logic [SpyFrameIndexW-1:0] index;
    logic [WordW-1:0]          word;
  } spy_frame_t;

  // Trigger of the armed capture, to the region store
  typedef struct packed {
    logic                live;  // event mode armed, not marked
    spy_mode_e           mode;
    logic [BxW-1:0]      bx;
    logic [SpyMaskW-1:0] mask;
  } spy_trigger_t;

  // Mark made at the swap, with the event it marks
  typedef struct packed {
    logic           valid;
    logic           parity;
    logic [BxW-1:0] bx;
  } spy_mark_t;

  // Register values and strobes, from the register block
  typedef struct packed {
    logic                arm;           // strobes, stop is the abort
    logic                stop;
    spy_mode_e           mode;          // registers
    logic [BxW-1:0]      bx;
    logic [SpyMaskW-1:0] mask;
    logic                play_enable;
    logic                play_bank;
    logic                play_rewrite;
    logic [BxW-1:0]      play_bx;
  } spy_ctrl_t;

  // Accepted SPY_DATA access, from the register block
  typedef struct packed {
    logic                read;
    logic                write;
    spy_buffer_e         buffer;
    logic [SpyAddrW-1:0] word;
    logic                half;
    logic [31:0]         data;
    spy_flags_t          flags;
  } spy_access_t;

  // Read data, SpyReadWaits cycles after the access
  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    spy_flags_t  flags;
  } spy_read_t;

  typedef struct packed {
    logic [BxW-1:0]         play_bx;
    logic                   play_bank;
    logic                   play_source;
    logic                   play_on;
    logic [BxW-1:0]         bx;
    logic [NumSpyLanes-1:0] dropped;
    logic [NumSpyLanes-1:0] landed;
    spy_mode_e              mode;
    logic                   bank;
    logic                   late;
    logic                   aborted;
    logic                   busy;
    logic                   done;
    logic                   marked;
    logic                   armed;
  } spy_status_t;

  typedef struct packed {
    logic                captured;
    logic                played;
    logic [NumLinks-1:0] discarded;
  } spy_cnt_t;

  // Link buffer controls, from gpf_spy to each gpf_spy_link
  typedef struct packed {
    logic                trace_write;  // registered stage-B beat of the previous cycle
    logic                apb_write;
    logic [SpyAddrW-1:0] write_word;
    logic [WordW-1:0]    apb_data;
    spy_flags_t          apb_flags;
    logic                play_read;    // word played two cycles later
    logic                apb_read;
    logic [SpyAddrW-1:0] read_word;
    logic                rewrite;      // both for the read of the previous cycle
    logic [BxW-1:0]      play_bx;
  } spy_link_ctrl_t;

  // Link buffer word of an access read, the cycle after the RAM returns it
  typedef struct packed {
    spy_flags_t       flags;
    logic [WordW-1:0] data;
  } spy_link_read_t;

  // LOCATED OBJECTS
  // Link object after the region test, as the regionizer hands it to the stores
  typedef struct packed {
    logic                     valid;
    logic                     vertex;
    logic                     parity;
    logic                     in_region;
    logic                     core;
    logic signed [LocalW-1:0] eta;
    logic signed [LocalW-1:0] phi;
    logic [WordW-1:0]         word;       // eta and phi fields read zero
  } located_t;

  // EXCHANGE GROUPS
  typedef struct packed {
    logic             valid;
    logic [WordW-1:0] data;   // link word, zero while not valid
  } halo_lane_t;

  typedef struct packed {
    logic                      active;
    logic [BxW-1:0]            bx;
    halo_lane_t [NumLinks-1:0] lane;    // indexed by link number
  } halo_group_t;

  // Located exchange object, to be stored in the bank of its parity
  typedef struct packed {
    logic                     valid;
    logic                     parity;
    logic signed [LocalW-1:0] eta;
    logic signed [LocalW-1:0] phi;
    logic [WordW-1:0]         word;    // eta and phi fields read zero
  } halo_obj_t;

  // COUNTER INCREMENTS
  typedef struct packed {
    logic bx_mismatch;
    logic truncated;
    logic overlong;
    logic missing;
    logic framing;
    logic discarded;
    logic overflow;
  } rx_cnt_t;

  typedef struct packed {
    logic accepted;
    logic outside;
  } region_cnt_t;

  typedef struct packed {
    logic                 flagged;
    logic [HaloSentW-1:0] discarded;  // outside an open cycle, the region, or in the core
  } halo_rx_cnt_t;

  typedef struct packed {
    logic [HaloSentW-1:0] sent;
    logic [HaloSentW-1:0] late;
  } halo_send_cnt_t;

  typedef struct packed {
    logic [NumSides-1:0][HaloStoredW-1:0]    stored;  // at the swap of the event
    logic [NumSides-1:0][HaloStoreLossW-1:0] lost;    // no free slot, or taken by a link object
  } halo_store_cnt_t;

  typedef struct packed {
    logic [HaloSentW-1:0]                    sent;
    logic [HaloSentW-1:0]                    late;
    logic [NumSides-1:0][HaloStoredW-1:0]    stored;  // at the swap of the event
    logic [NumSides-1:0][HaloStoreLossW-1:0] lost;    // no free slot, or taken by a link object
  } halo_cnt_t;

  typedef struct packed {
    logic              events;
    logic              lock_lost;
    logic              vertex_missing;
    logic              frame_written;
    logic              frame_dropped;
    logic [CountW-1:0] built;
    logic [CountW-1:0] suppressed;
    logic [CountW-1:0] truncated;
    logic [CountW-1:0] emitted;
  } event_cnt_t;

  // HELPERS
  function automatic logic [BxW-1:0] bx_advance(logic [BxW-1:0] bx);
    logic [BxW:0] sum;
    sum = {1'b0, bx} + (BxW + 1)'(BxPerEvent);
    if (sum >= (BxW + 1)'(BxPerOrbit)) sum = sum - (BxW + 1)'(BxPerOrbit);
    return sum[BxW-1:0];
  endfunction

  function automatic pt_class_e pt_class(pid_e id);
    pt_class_e result;
    unique case (id)
      PidNeutralHadron: result = ClassNeutral;
      PidPhoton: result = ClassPhoton;
      PidHadronNeg, PidHadronPos: result = ClassHadron;
      PidElectronNeg, PidElectronPos: result = ClassElectron;
      default: result = ClassMuon;
    endcase
    return result;
  endfunction

endpackage
