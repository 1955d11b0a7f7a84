Verification
============

The block is verified against one transaction-level reference model, written
in Python from the interface specification by engineers who did not read the
RTL. The model takes what was observed on the input ports (every link transfer
with its cycle, every APB access with its cycle, and the output transfers) and
predicts every frame word, every drop decision, every counter and every APB
response it can know from the specification. Where the model and the RTL
disagree, the specification decides which one is fixed.

Independent checks run beside the model on every frame of both lanes: the
CRC through ``zlib.crc32``, the order through ``numpy.lexsort`` on pt and id,
the tags and zero fields, and conservation per stream (emitted + truncated +
suppressed = built). On the PUPPI lane every emitted word is also checked
against the selection (its class threshold, the PV bit of a charged word, the
weight field of a neutral), and the header must carry the crossing number,
built count and flags of the main frame of the same event.

On the jet lane every frame is checked for its tags, zero fields and CRC over
156 bytes, for conservation (the jet counts plus the unclustered count equal
the PUPPI emitted count of the header), for HT, MHX and MHY worked out again
from its jet words with the quarter-wave table, and for MHT and its phi
against floating point. The jets of every event are compared with a NumPy
seeded-cone loop written from the specification in a vectorized style, apart
from the model's slot-order loop, and the jet header must carry the crossing
number, emitted count and flags of the PUPPI frame of the same event.

The hardest units have testbenches of their own, with expected values from
the model or from small Python references written from the specification.
Assertions are on in every run. Every test has a cycle watchdog, so a hang
fails the test.

Test levels
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Level
     - Tests
   * - Model
     - ``dv/model/tests``: word layouts, CRC against zlib, sorter against
       lexsort, conservation on generated events, lock scenarios, region
       edges, drop rule, register rules, linking and claim ties, the track
       sums and the resolution cut worked by hand, the PUPPI tables and alpha
       against floating point, and every candidate of generated events
       against a second, brute-force reference of the rules. The PUPPI
       stream is checked the same way: its selection and order against a
       brute-force reference under five settings, truncation at 46, an event
       worked by hand in which the two streams suppress different candidates
       (1 on the main lane and 2 on the PUPPI lane), the PUPPI frame CRC
       against zlib, each lane dropping on its own transfers, the ``PUP_``
       registers under the commit rule and the ``PUP_`` counters with the
       clear. The jet stage is checked against cases worked by hand (the
       exact cone limit and one step out, overlapping cones, phi across
       plus or minus 720, the clamp with the widest cone, 17 seeds, every
       candidate under the threshold, pt saturation, the HT cuts, each
       quadrant fold, MHT along each axis), its CORDIC against a second
       NumPy implementation, its jets on generated events against the
       textbook loop under four settings, the jet frame CRC against zlib,
       the jet buffer at 20 and 21 waiting words, and the ``JET_`` settings
       and counters. Pure Python, seconds.
   * - Unit
     - ``test_cadence`` and ``test_link_rx`` (cadence and receivers cycle by
       cycle), ``test_regionizer``, ``test_regs`` (through cocotbext-apb, plus a
       check of the C header), ``test_packer``, ``test_vertex_arbiter``
       (arbiter with random links and clusters, vertex association and
       weight stage together), ``test_had_linker`` (ties, the limit, empty
       sets, token and immediate commits), ``test_had_linker_pe`` (one
       element cycle by cycle against its own reference, traffic from the
       first cycle after every reset), ``test_puppi`` (four cone slices
       and the weight unit against the model, every edge of the PUPPI
       arithmetic),
       ``test_sorter``, ``test_framer`` (behavioural and macro-model RAM
       builds, and the PUPPI framer's slot tap), ``test_jet_chain`` (the
       chain cycle by cycle against its own reference over 149 events, with
       tokens, immediate commits and resets), ``test_jet_sums`` (every word
       of 448 events against its own integer reference, and MHT against
       float64), ``test_jet_framer`` (frames, CRC, the buffer rule at 20 and
       21 words, drops under random stalls, reset), ``test_hist`` (the
       histogram unit cycle by cycle against its own reference, at full size
       on the behavioural RAM and on the macro model, at three histograms of
       eight bins, and with 4-bit bins and event counts so that both
       saturate), ``test_smoke_pkg``.
       ``test_assertion_faults`` applies the
       faults of the table below to copies of the RTL and expects every
       assertion that fails first in each run to be the one the fault aims
       at, with the unmodified units passing the same stimulus. It takes
       about 90 s with two workers.
   * - Top level
     - ``dv/tests/top``: cocotbext-axi sources on the four links with cycle
       control, a cocotbext-axi sink on each output lane as the serializer
       model with pause patterns of its own, cocotbext-apb as master, the
       model and the independent checks on every run. Every test checks the
       three lanes bit for bit, the latency of 256 on the main and PUPPI
       lanes and the jet header at phase 0 plus 364 where that lane was
       always ready, every lane's counters and every lane's ``tvalid`` low in
       reset, so a test written for the main lane checks the PUPPI and jet
       lanes as well. The
       exchange input groups are driven cycle by cycle and are all zero
       unless a test plans them. The output group is recorded in every cycle
       and compared with the model, so every test also checks that it stays
       at zero while the exchange is off.
   * - Faults
     - ``make mutants``: deliberate one-line test bugs from
       ``dv/mutants/mutants.tsv``, each applied to a copy of the RTL and never
       to the product. Each is run against the test its row names, or proved
       equal to the original by eqy in one partition per unit. The targets
       are at least 16 rows in control logic and at least 24 on arithmetic
       data (the ``arith`` kind and data rows that change an add or a
       subtract), with at most two waivers. The counts of the last run are
       in Measured results. M56, which sends band 3 to band 2's median and
       RMS, was written by hand for ``puppi_four_bands``. In the last ``.ci/run``
       (``JOBS=2`` on two cores, beside running layouts) ``make mutants``
       took about 7 minutes. ccache shares the unchanged objects of a unit's
       models between its faults.
   * - Formal
     - ``make formal``: SymbiYosys proves the sorter's order, conservation and
       drain at 4 slots and 6 inputs, and the framer's one frame per cadence,
       whole-or-nothing writes and lane stability at a 6-word frame. It also
       proves the track claim rules at 4 objects and 8 track slots, the
       register block's commit token and shadow hold, and the receiver rules
       and ``tready`` of the link receiver at every link size, the jet
       chain's seeding, membership and first-seed rules at 4 seed elements
       and 6 slots, and the jet framer's one frame per cadence. The
       histogram proof is described with the histogram tests. The tasks,
       depths and times are in ``formal/README.rst``. Every property is
       also a concurrent assertion that Verilator checks in every simulation
       of its unit, with the gap in the commit rules given in the known
       issues. Three of them sit in checkers bound into the unit from
       ``dv/tests/checks`` rather than in the RTL: the comparison with the
       content at the ``COMMIT`` write and the changes that the commit rules
       call for in the register proof (``ShadowAtCommit``,
       ``EventConfigAtStart``, ``CommitNowWhenIdle``, ``PendingAfterCommit``,
       ``BusyAfterCommit``, ``GuardedWriteAccepted``), and the header view
       (``HeaderView``) and the object data (``ObjectData``) in the receiver
       proof. ``dv/common/runner.py`` adds each checker to every build that
       holds its unit, the coverage models included.

The faults of ``test_assertion_faults`` are deliberate test bugs. Each is
applied to a copy of the RTL and never to the product, and the run goes on
past the first failure, so an assertion that fails in the same cycle would
show.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - File
     - Deliberate test bug
     - Fails first
   * - ``gpf_link_rx.sv``
     - Parity 1 also takes the missing flag of parity 0
     - ``FlagRule`` of parity 1 on link 0
   * - ``gpf_link_rx.sv``
     - ``hdr_bx_o`` from stage B in place of stage A
     - ``HeaderView`` on all four links
   * - ``gpf_link_rx.sv``
     - ``obj_data_o`` from stage A in place of stage B
     - ``ObjectData`` on all four links
   * - ``gpf_regs.sv``
     - ``COMMIT`` takes bit 1 in place of bit 0, so a write of 1 commits
       nothing and a later shadow write is accepted
     - ``ShadowAtCommit``
   * - ``gpf_regs.sv``
     - ``in_flight_q == '0`` in place of ``!= '0`` in the test for an event
       in flight, so a commit never applies at once while nothing is in
       flight
     - ``CommitNowWhenIdle``, and ``EventConfigAtStart`` at the next event
   * - ``gpf_regs.sv``
     - Any write with bit 0 set commits, so a shadow write raises
       ``commit_pending_o``
     - ``PendingAfterCommit``
   * - ``gpf_regs.sv``
     - An event start raises ``COMMIT_BUSY`` without a ``COMMIT`` write
     - ``BusyAfterCommit``, on the next ``STATUS`` read
   * - ``gpf_regs.sv``
     - Shadow and ``COMMIT`` writes refused whether or not a commit is busy
     - ``GuardedWriteAccepted``
   * - ``gpf_jet_pe.sv``
     - A taken candidate also goes on to the next element
     - ``ShadowUnclustered`` and ``EverySlotOnce`` together, on the event
       record
   * - ``gpf_jet_pe.sv``
     - ``&`` in place of ``|`` in ``saturated_next``, so the saturated flag
       never rises
     - ``ShadowJetSaturated``
   * - ``gpf_jet_chain.sv``
     - ``>`` in place of ``>=`` in the lost-seed test, so a lost seed at
       exactly the seed threshold is not counted
     - ``ShadowLostSeeds``
   * - ``gpf_jet_pe.sv``
     - The jet pt sum wraps in place of saturating at 65535
     - ``ShadowJetPt``

Top-level test list
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it exercises
   * - ``full_occupancy``
     - 200 full events back to back (32 tracks, 24, 16 and 4 clusters and
       muons, a vertex), lane always ready. Measures latency, cadence and input
       stalls.
   * - ``skewed_links``
     - Every link lagging 0 to 7 cycles, random per event
   * - ``leading_link``
     - A link ahead of the grid: four early headers drop the lock, the timer
       relocks on the leading link
   * - ``lock_loss_and_regain``
     - Four phase-0 misses, then traffic again
   * - ``wrong_bx_on_confirming_header``
     - The confirming header carries the wrong crossing number
   * - ``header_held_through_reset``
     - A header held valid through reset is never a lock candidate
   * - ``reset_mid_traffic``
     - Reset in the middle of full traffic, then traffic again
   * - ``apb_read_first_cycle``, ``apb_write_first_cycle``,
       ``link_header_first_cycle``
     - An access or a header in the first cycle after reset ends
   * - ``commit_mid_run``
     - REGION_CENTER and THR_HADRON rewritten and committed on full traffic,
       bit-exact from the token's event on
   * - ``commit_one_before_phase0``, ``commit_two_before_phase0``,
       ``commit_in_phase0_at_lock``
     - After a gap with nothing in flight, COMMIT one and two cycles before,
       and in, the phase 0 of the confirming header, bit-exact with the
       COMMIT_BUSY and COMMIT_PENDING reads around it, and shadow writes
       while the event at that phase 0 is in flight
   * - ``commit_while_events_drain``, ``commit_drain_meets_phase0``,
       ``commit_again_after_drain``
     - COMMIT after the last event of a lock has started, lock lost by four
       misses, COMMIT_BUSY and COMMIT_PENDING read across the cycle the last
       event leaves, a new setting written and committed after it, relock far
       off, in the first empty cycle, or with a second at-once commit seven
       cycles after the first. Bit-exact, and checked to differ from a
       token-only reading of the commit rule
   * - ``shadow_write_refused_while_busy``
     - Shadow and COMMIT writes while COMMIT_BUSY, unmapped and read-only
       accesses
   * - ``reads_with_changing_pwdata``
     - Reads driven pin by pin with a new random ``pwdata_i`` in the setup
       cycle, the access cycle and every wait state, ``pstrb_i`` low and
       ``pprot_i`` random but held. ``ID`` first, then every register and
       counter, four unmapped addresses, 304 window reads and ``SPY_DATA``
       reads of loaded words, during traffic and after it. Every read is
       compared with the model, with the assertions on
   * - ``muon_truncated_and_missing``
     - Vertex word lost by truncation and by a missing muon link
   * - ``second_header_in_window``, ``truncated_each_link``,
       ``overlong_events``
     - Receiver errors on every link
   * - ``halo_edges``, ``local_range_limit``, ``phi_wrap``
     - Objects on both sides of every core and halo edge, the local range, a
       region whose halo crosses plus or minus pi
   * - ``empty_after_full``, ``pt_out_of_range``
     - Empty event after a full one, pt of 0xFFFF saturating
   * - ``random_pauses``, ``long_stalls_drop_frames``
     - Output backpressure, frame drops with flag and counter
   * - ``random_initial_state``
     - Every flop and RAM starts random (Verilator unique x-initial)
   * - ``lock_onto_lagging_link``, ``track_link_returns_ahead``
     - Review case S2
   * - ``commit_with_missing_header``
     - Review case S3
   * - ``lock_drop_keeps_events_in_flight``
     - Review case S4
   * - ``crossing_wraps_at_confirmation``, ``wrong_crossing_then_correct``
     - Review case S5
   * - ``clear_meets_discarded_beat``
     - A counter clear in the cycle of an increment
   * - ``full_physics``
     - 200 full physics events (jets whose pions leave EM and hadronic
       deposits, isolated electrons and muons, photons, neutral hadrons,
       pile-up in z0), every slot of every link filled, every candidate class
       on the lane, latency fixed
   * - ``charged_pion``
     - Review case S1: 20 GeV track, 2 GeV EM and 18 GeV hadronic cluster give
       one charged hadron and no neutral
   * - ``electron_limits``
     - Electron tag exactly at the E/p tolerance and at the quality minimum,
       and one step past each
   * - ``em_tie``, ``muon_and_electron``
     - A track claimed by two EM clusters at equal dR squared, a track
       claimed by a muon and an electron-like cluster
   * - ``resolution_cut``, ``neutral_pt_range``
     - Remainders exactly at the resolution cut and one above, neutral pt
       past the output range, a saturated track sum
   * - ``truncation_ties``
     - Equal output pt across the cut among neutral hadrons, photons and
       charged hadrons
   * - ``empty_after_full`` (neutral)
     - Empty events right after full physics events
   * - ``linking_config_mid_run``
     - Resolution tables, ``res_k`` and the dR limits committed under traffic,
       bit-exact on the token's event
   * - ``puppi_accuracy``
     - The accuracy target over at least 10,000 neutrals, thresholds at their
       lowest, at most 46 survivors per event, every miss printed
   * - ``puppi_four_bands``
     - A different median and RMS in each band (640 and 768, 1024 and 256,
       1408 and 1024, 1792 and 512), with the core from global eta 260 to
       780 so that neutrals fall in all four bands. Bit-exact, with the
       accuracy figures per band and at least 100 partially weighted
       neutrals in every band
   * - ``puppi_range_middle``, ``puppi_range_low_median``,
       ``puppi_range_high_median``, ``puppi_range_small_rms``,
       ``puppi_range_large_rms``
     - The accuracy target at the middle and the edges of the stated median
       and RMS range, each over at least 2,000 neutrals, every miss printed
   * - ``test_pileup_alpha_profile``
     - The pile-up alpha of the generated events per band lies inside the
       stated register range (model only)
   * - ``puppi_full_occupancy``
     - 200 full events (the same events as ``full_occupancy``) with
       partially weighted neutrals, bit-exact
   * - ``puppi_commit_mid_run``
     - ``weight_threshold``, a band's median and RMS, ``rmin_sq`` and
       ``r0_sq`` committed under traffic, bit-exact on the token's event
   * - ``electron_wide_tolerance``
     - An E/p tolerance of 255 committed on physics events, where the lower
       bound of the window clips at zero
   * - ``puppi_edges``
     - Cones with no PV track, dR squared exactly at ``rmin_sq`` and at
       ``r0_sq``, an RMS of 0, a ratio past the table, alpha at the median
       and a neutral cut by ``weight_threshold``
   * - ``crossing_mismatch_each_link``
     - A wrong crossing number on each link in turn, flags and counters
   * - ``buffer_at_limit``
     - Backpressure that leaves exactly 48 words waiting at a frame decision
       (written) and 49 (dropped)
   * - ``vertex_and_tag_config_mid_run``
     - dz cuts and the EM tag settings committed under traffic, bit-exact on
       the token's event
   * - ``counters_saturate``
     - Three counters preloaded near the 32-bit limit, then driven past it by
       traffic, every read against the model's saturation rule
   * - ``pup_suppression_differs``
     - Review case P1: charged candidates off the PV under ``chs_enable`` 0
       and a neutral whose model weight lies strictly between
       ``pup_weight_threshold`` and ``weight_threshold``. The main stream
       suppresses 1 and the PUPPI stream 2, and 1 and 3 in a second event
       with a photon and its PV lane in the halo. Conservation on both frames
       and on the ``CAND_*`` and ``PUP_CAND_*`` counters
   * - ``single_stream_candidates``
     - A PV hadron between ``THR_HADRON`` and ``PUP_THR_HADRON`` and a
       neutral hadron between the two weight thresholds, kept by the main
       stream only, and a photon between ``PUP_THR_PHOTON`` and
       ``THR_PHOTON``, kept by the PUPPI stream only, each in the model's
       results of both streams and on both lanes
   * - ``pup_truncation_ties``
     - More than 46 PUPPI survivors with equal output pt at slots 46 and 47,
       broken by the id (photon and h-, h- and h+) and by the input index
       (two photons, two h+), against an order worked out from the event
       content. Tracks off the PV under ``chs_enable`` 0 put the main cut
       elsewhere
   * - ``pup_lane_stalls_drop_frames``, ``main_lane_stalls_pup_unaffected``,
       ``both_lanes_stall``
     - Long stalls on the PUPPI lane alone, on the main lane alone, and on
       both with different patterns. Each lane drops, flags and counts its
       own frames, and a lane without stalls keeps every header at phase 0
       plus 256 with no drop
   * - ``pup_thresholds_commit_mid_run``
     - The PUPPI class and weight thresholds committed under full physics
       traffic, inside an event and in a phase-0 cycle. Bit-exact on both
       lanes, the token event's PUPPI frame differs from the one the old
       values give, and every main frame equals that of a run without the
       commits
   * - ``pup_full_occupancy``
     - 200 full events with both lanes ready and every PUPPI threshold at 1.
       One PUPPI frame every 48 cycles, the header at phase 0 plus 256 on
       both lanes for every event, and at least half of the PUPPI frames
       carry other candidates than the main frame
   * - ``pup_reset_mid_traffic``, ``pup_access_first_cycle``
     - Reset while a PUPPI word waits on the stalled lane, with
       ``pup_tvalid_o`` sampled low on every edge of every reset, then a
       PUPPI threshold written in the first cycle after reset and read back
       with the PUPPI counters
   * - ``halo_active_rise``
     - The active bit of each side rising at the receiver's phases 0 and 8
       (opened) and at phase 9 and one cycle before phase 0 (flagged), and a
       neighbour that sends nothing in one event
   * - ``halo_back_to_back_full``
     - Full events back to back with the exchange on, both neighbours 4
       cycles ahead, and the minus side disabled by a COMMIT in the phase-0
       cycle of event 9
   * - ``halo_geometry_mid_run``
     - Geometry and enables committed in a phase-0 cycle under traffic with
       neighbours 4 cycles ahead, and four events without a hadronic header
   * - ``halo_store_ends_meet``
     - Four core muons arriving after the exchange muons, and link tracks
       that take the slots of exchange tracks while later exchange tracks find
       no room
   * - ``halo_active_cut_short``
     - Active bits of 1 to 39 cycles, flagged, with the objects sent before
       the cut stored, and a rise at phase 8 that falls at phase 48 (not
       flagged)
   * - ``halo_three_writes_one_cycle``
     - One link object and one object of each side for the same store in
       every port cycle of a burst, the muon store filling inside it
   * - ``halo_partition_errors``
     - A wrong crossing number, a missing neighbour in two events, and
       exchange objects in the receiver's core and outside its region
   * - ``halo_phi_wrap``
     - A region centred at phi 690, then at -700 by a COMMIT under traffic,
       with exchange objects on the far side of plus and minus pi
   * - ``halo_one_side_mid_run``
     - The minus side enabled and disabled again by commits under traffic,
       with the plus neighbour sending to a disabled side throughout
   * - ``halo_send_rule``
     - Link objects in an enabled side's phi halo (``OUTSIDE``), the send
       band on full events, events whose links run past phase 39
       (``HALO_LATE``), and ``send_enable`` cleared and set by commits
   * - ``halo_full_occupancy_1000``
     - 1,000 full events with the exchange on both sides and the send band
       busy. No stall, one frame per cadence on both lanes at phase 0 plus
       256, every frame and the output group bit-exact
   * - ``halo_random_initial_state``
     - The exchange on from random initial state (Verilator unique
       x-initial)
   * - ``halo_reset_mid_traffic``
     - Reset while both sides are open and the output group sends, the
       neighbours sending on, then ``HALO_CTRL`` written and a header taken
       in the first cycle after reset
   * - ``ring_middle_lags_by_4``, ``ring_middle_leads_by_4``
     - Three instances in a chain (``tb_ring``, phi centres 480, 640 and -640,
       the middle and east regions meeting at phi = pi), each fed its core and
       eta halo on its links and the outer sides of the chain their phi halo
       too. The middle's phase 0 is 4 cycles after, then before, both
       neighbours'. Every frame of every instance bit-exact on both lanes, with
       the output groups and the ``HALO_`` counters, and the model's ring
       helper agreeing. The middle's frames, as multisets of candidate words,
       equal a model run of its region fed the whole halo on its links with
       the exchange off, for every crossing without a store past capacity or a
       tie involving an exchange object. The crossings left out are printed
       with their reasons, and a run that compares none fails
   * - ``ring_neighbour_reset_mid_event``
     - The west instance reset at phase 20 while it sends. The middle flags
       its minus side for that crossing and keeps what it stored. An APB write
       and a link header in the first cycle after the reset, enables committed
       again, bit-exact on every instance in every segment
   * - ``ring_receiver_reset_mid_traffic``
     - The middle reset at phase 30 of a crossing, with the same first-cycle
       accesses. Both neighbours flag the side it drives and keep what they
       stored
   * - ``ring_late_sender_beats``
     - West track beats at phases 1, 2, 38 and 39 are sent, the beats at 40
       and 46 in the send band are not and count in ``HALO_LATE``, and a beat
       at 41 outside the band counts nowhere

The exchange tests drive each input group as a neighbour sends: the active
bit for 40 cycles from the neighbour's phase 4 with its crossing number, and
objects of its core edge band on the lanes in the neighbour's phases 5 to 43.
Besides the model comparison, every exchange test checks ``HALO_SENT``
against the objects seen on the output group and, for a side enabled in
every event, that ``HALO_*_STORED`` plus ``HALO_*_DISCARDED`` equals the lane
beats received from the first phase 0 on. ``test_halo_case_on_model`` runs the
stimulus of each short case through the model alone and checks that the model
reaches the situation the case is written for (the flags, the store log, the
sent objects), so a stimulus that drifts off its case fails without the RTL.

The tests of ``test_top_pup.py`` also work out each PUPPI frame from the
rules of the stream (selection, counts, tags and dropped flag) on the model's
candidates, apart from the model's own PUPPI code. The model's results per
event, the lane and the ``PUP_`` counters are compared with it.

Jet lane tests
--------------

The cases of ``test_top_jet.py`` build link events whose PUPPI candidates
land where a case needs them, mostly charged tracks from the vertex, whose
words copy the track's pt, eta and phi. ``test_jet_case_on_model`` runs each
directed case on the model alone and checks that the model reaches the
condition the case is written for (a candidate exactly on the cone limit, a
lost seed), so a stimulus that drifts off its case fails without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it exercises
   * - ``seed_then_join``
     - Two candidates on consecutive slots in one cone with the element
       empty, the first seeding and the second joining, then one jet of 46
       constituents
   * - ``overlapping_cones``
     - A ``cone_dr2`` of 625 with candidates in two overlapping cones, which
       join the seed made first. Some sit exactly on the limit of one or both
       seeds, others one step past it, under the seed threshold
       (unclustered) and above it (a new seed)
   * - ``jet_across_phi_pi``
     - A region centred at phi = pi with jets on both sides of it
   * - ``seeds_at_region_edges``
     - A core of 1022 by 1022 and a ``cone_dr2`` of 65025. Seeds at both eta
       and both phi edges, with candidates 255 away (in the cone), 256 away
       (clamped, out) and 910 away in phi (wrapped to 530)
   * - ``seventeen_seeds``
     - Seventeen separated seeds, a later candidate joining jet 0 and an
       eighteenth seed, with the lost-seed flag and counts. Then an event
       whose candidates all lie under the seed threshold (no jets, MHT phi
       399)
   * - ``back_to_back_occupancy``
     - Empty PUPPI frames back to back with full truncated ones, five 16-jet
       events and an 8-jet event
   * - ``saturation_and_sums``
     - Jet pt sums of exactly 65535 (not flagged) and 65536 (saturated). HT
       of 753,618 from 46 candidates at pt 16383 along phi 0. MHT exactly
       along each axis and in the third quadrant. Jets exactly on
       ``ht_threshold`` and ``ht_eta`` and one step past each
   * - ``jets_from_dropped_pup_frames``
     - PUPPI stalls drop PUPPI frames, and the jet frames of those events
       are written with their jets, unflagged, at phase 0 plus 364
   * - ``jet_lane_stalls_drop_frames``
     - Stalls on the jet lane alone. One decision sees exactly 20 waiting
       words (written) and one sees 21 (dropped). The main and PUPPI lanes
       stay at phase 0 plus 256
   * - ``main_lane_stalls_jet_unaffected``
     - Main-lane stalls drop main frames, no jet header carries a dropped
       flag, and every jet header is at phase 0 plus 364
   * - ``all_lanes_stall``
     - Different stalls on all three lanes, each lane dropping other events
       and counting its own drops
   * - ``jet_settings_commit_mid_run``
     - The four jet settings committed under traffic, once inside an event
       and once in a phase-0 cycle, two shadow writes refused while
       ``COMMIT_BUSY`` is 1, and a ``JET_SEED`` write at phase 0 plus 255 of
       the token's event applied only by the next commit. The main and PUPPI
       frames equal those of a run without the writes
   * - ``jet_reset_mid_traffic``
     - Reset while a jet word waits on the stalled lane, then a ``JET_CONE``
       write and a track and muon header in the first cycle after reset
   * - ``jet_random_initial_state``
     - Traffic from random initial state (``test_top_jet_xrand``), with the
       jet settings and counters read in the first cycles
   * - ``jet_full_occupancy_1000``
     - 1,000 full events with every PUPPI threshold at 1, every slot of every
       link filled, every candidate class on the main lane, one frame per lane
       every 48 cycles, no input stall, headers at phase 0 plus 256 (main and
       PUPPI) and plus 364 (jet), the textbook loop and the MHT accuracy on
       every event
   * - ``jet_accuracy``
     - 600 events of one to four collimated jets. HT equals the float64 sum
       in every frame, MHT is within max(1%, 2 LSB) and its phi within 2 LSB
       for at least 99% of the frames with MHT above 10 GeV, and every miss
       is printed
   * - ``jet_register_map``
     - Reset values, writable bits and byte strobes of ``JET_SEED``,
       ``JET_CONE`` and ``JET_HT``, their refusal while ``COMMIT_BUSY`` is 1,
       ``VERSION``, and the jet counters after reset, against the observed
       frames and after ``CNT_CLEAR`` (``test_top_config.py``)

The ring (``test_top_ring``) also compares the jets and sums of the middle
instance with the reference wherever its PUPPI slots are the same as the
reference's.

Tau lane tests
--------------

The cases of ``test_top_tau.py`` build link events whose PUPPI candidates
land where a case needs them. With the settings of the directed cases nothing
links and every neutral weighs 256, so charged hadrons come from vertex
tracks, photons from EM clusters and neutral hadrons from hadronic clusters,
each at its own pt and position. ``test_tau_case_on_model`` runs each directed
case on the model alone and checks that the model reaches the situation the
case is written for, so a stimulus that drifts off its case fails without the
RTL. Every case also compares the model's taus with the independent NumPy
loop of ``tau_textbook.py`` on every event, and every top-level test checks
the tau lane bit for bit, with the CRC by zlib and the header at phase 0 plus
381 while the lane is ready.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it exercises
   * - ``tau_photon_above_seed``
     - A photon of higher pt than its seed inside the signal cone, which only
       pass 2 can give to the tau
   * - ``tau_blocked_hadron``
     - A charged hadron over the threshold inside the signal cone of an
       earlier seed, blocked and taken into that seed's signal
   * - ``tau_shared_isolation``
     - A slot taken by one tau inside the isolation cone of another, and two
       taus whose isolation cones overlap
   * - ``tau_cone_limits``
     - ``TAU_CONE`` at 625 and 4225 with slots exactly on each limit and one
       unit outside each
   * - ``tau_nine_seeds``
     - Nine separated seed candidates, the lost-seed flag and count, and the
       ninth counted in the isolation of its neighbours
   * - ``tau_no_seed_candidate``
     - No charged hadron over the threshold, so a frame without taus
   * - ``tau_muon_and_neutral_in_signal_cone``
     - A muon and a neutral hadron inside a signal cone, which count in the
       isolation only
   * - ``tau_across_phi_pi``
     - A region centred at phi = pi with a tau whose signal cone spans it
   * - ``tau_saturation``
     - pt past 65535, isolation past 8191, prongs and strips past 7 and the
       charge clamped at both ends
   * - ``tau_isolation_at_cut``
     - Isolation exactly at the relative cut (isolated) and one step past it
   * - ``tau_back_to_back``
     - 8-tau events back to back and an 8-tau event after an empty one
       (review T2)
   * - ``tau_first_events_after_reset_and_relock``
     - The first event after a reset and the first after a loss and regain of
       lock, each with taus (review T1)
   * - ``tau_settings_commit_mid_run``
     - The tau settings committed under traffic while two events are in the
       two passes, tokens inside an event and in a phase-0 cycle, shadow
       writes refused while ``COMMIT_BUSY`` is 1, and a write at phase 0 plus
       255 of the token's event taking effect with the next commit
   * - ``taus_from_dropped_pup_frames``
     - PUPPI frames dropped by stalls, whose tau frames are still written with
       their taus
   * - ``tau_lane_stalls_drop_frames``
     - Stalls on the tau lane alone, one decision with exactly 10 words
       waiting (written) and one with 11 (dropped)
   * - ``all_four_lanes_stall``
     - Different stalls on all four lanes, each lane dropping and counting its
       own frames
   * - ``tau_reset_mid_traffic``
     - Reset during pass 2, then an APB access and a link beat in the first
       cycle after it
   * - ``tau_random_initial_state``
     - Traffic from random initial state (``test_top_tau_xrand``), with the
       tau settings and counters read in the first cycles

``jet_full_occupancy_1000`` also checks the tau lane on its 1,000 events, with
the tau header at phase 0 plus 381 on every event.

Histogram tests
---------------

The cases of ``test_top_hist.py`` run physics traffic or events built for the
values a case needs, and every histogram read of every test is compared with
the model's frozen bank in the cycle of the read. Each case also checks that
the model reaches the situation it is written for (the swaps it makes and
absorbs, the cycles they fall in, the values its events give), so a stimulus
that drifts off its case fails. ``test_hist_edges_on_model`` runs the plan of
each width set of the bin-edge cases on the model alone and fails when a
value that the case needs is never given.

Every top-level test whose run writes ``SWAP`` ends with a readout of the
frozen bank after the counters: ``HIST_STATUS``, ``HIST_EVENTS`` and the 256
window words, read back to back. The environment compares each read with the
model and checks that the bins of each histogram sum to the event count while
no bin is saturated. A readout that is missing from the log or spans a swap
fails the test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it exercises
   * - ``hist_swap_in_every_cycle_of_cadence``
     - One ``SWAP`` in each of the 48 cycles of the cadence, one per event, so
       that nine requests fall in the cycle before an update or inside it and
       wait for its end. ``HIST_STATUS`` is read every other cycle across the
       swap cycle and ``HIST_EVENTS`` after it, then the last frozen bank is
       read out whole
   * - ``hist_absorbed_requests_and_clean_start``
     - Four requests while one waits for an update, absorbed into one swap,
       and a fifth in the swap cycle, which makes a second swap. Two requests
       two cycles apart with no update make two swaps. Then the clean start
       (``SWAP``, ``HIST_STATUS`` until ``PENDING`` is 0, ``SWAP``) begun
       inside an update, after which the frozen bank holds only the events
       between the two swaps and the live bank starts empty (review O3)
   * - ``hist_swap_after_reset_and_relock``
     - A swap before the first lock, a request one cycle before the first
       update after reset (so the first event lands in the frozen bank), one
       while the timer hunts and the last events in flight still update, one
       while it hunts with nothing in flight, and one inside the first update
       after the relock
   * - ``hist_widths_with_swap``
     - ``HIST_WIDTHS`` written alone and read back, written together with a
       swap, one cycle before a swap cycle (taken) and in the swap cycle
       (left for the next swap), with the frozen widths read from
       ``HIST_STATUS`` after each swap. Every histogram takes each width 0 to
       3 at some swap
   * - ``hist_bin_edges_widths_0`` to ``hist_bin_edges_widths_3``
     - One bank per width set, with the widths rotated so that every
       histogram has each width 0 to 3 in one of the four cases. Values on
       both sides of every reachable bin edge and the largest value of every
       histogram, with the exchange on both sides, so that class counts past
       capacity reach the top bin where the width allows it. Every top bin
       that the largest value reaches must hold a count (review O2)
   * - ``hist_full_occupancy_reset_widths``
     - Full events with the exchange off at the reset widths, among them
       events of 72 built candidates with 6 suppressed on the main lane and
       every class store at capacity, read back after a swap. No count in
       any top bin, the largest value of each quantity from the links
       reached, and ``HIST_EVENTS`` equal to the started events (review O1)
   * - ``hist_window_access``
     - Window reads whose access phase starts in a swap cycle (the bank
       frozen before it) and one cycle later (the new bank), ``HIST_STATUS``
       and ``HIST_EVENTS`` read in a swap cycle, window writes refused with
       ``pslverr_o`` and counted in ``APB_ERRORS`` without wait states, writes
       of ``HIST_STATUS`` and ``HIST_EVENTS`` refused, ``SWAP`` and
       ``HIST_WIDTHS`` accepted while ``COMMIT_BUSY`` is 1, and
       ``CTRL.CNT_CLEAR`` in a swap cycle
   * - ``hist_reset_mid_update``
     - Reset in the middle of an update while a swap waits, then
       ``HIST_STATUS``, ``HIST_EVENTS``, two window words and ``HIST_WIDTHS``
       read from the first cycle after reset (both banks empty, reset widths,
       nothing waits), then traffic with a swap and a full readout
   * - ``hist_random_initial_state``
     - Every flop and memory starts random (``test_top_hist_xrand``). The
       histogram registers and two window words are read in the first cycles
       after reset, the empty frozen bank is read whole while traffic runs,
       then a swap and a full readout follow
   * - ``jet_full_occupancy_1000``
     - The 1,000-event run drains, swaps once at its end and reads the frozen
       bank back against the model. The frozen event count must also equal
       the ``EVENTS`` counter, and only the events started on misses may fall
       below the capacity bin of each class
   * - ``hist_register_map`` (``test_top_config``)
     - Reset values of the four histogram registers and of window words, the
       writable bits and byte strobes of ``HIST_WIDTHS``, ``SWAP`` taken only
       from a 1 in bit 0 with its byte strobed, writes to ``HIST_STATUS``,
       ``HIST_EVENTS``, window words and unmapped words refused with
       ``pslverr_o`` and counted in ``APB_ERRORS``

No event at the ports can give a value of 255. The largest class count is 128
(tracks with the exchange on both sides) and the other values stop at 72, as
the specification states. The saturated value is therefore tested only in the
unit test of ``gpf_hist``, where ``bin_edges`` drives 255 into every histogram
at every width.

``test_hist`` drives the unit's record, swap and read ports from cycle 0 and
compares every output in every cycle with a reference written from the
specification. Its cases are random traffic with records 48 and 49 cycles
apart, every bin edge at every width with zero and the largest value, a swap
request in every cycle around an update with absorbed requests and reads at
the swap, requests held high across updates, reset in every cycle of an update
and while a swap waits, and saturation. The saturation case counts bins and
event counts past their largest value, so it runs only in the build with 4-bit
bins and event counts, because 32-bit counts cannot saturate in a simulation.

The histogram proof (``formal/hist.sby``) runs the unit at 2 histograms of 4
bins with small counts, beside a model of both banks in the harness, and
``hist_eight`` runs it at the 8 histograms of the instance. Both prove by
induction at depth 2 that every record adds one to exactly one bin of every
histogram in one bank, that the frozen bank does not change between swaps, that
the bins of each histogram sum to the bank's event count, and that the unit's
``pending_o`` is high for at most 9 cycles in a row at full size, so a waiting
request is served in the first cycle after the update it met.
``HIST_STATUS.PENDING`` is ``pending_o`` ORed with the register block's request
flop, so a read can give 1 for up to 10 cycles after the ``SWAP`` write.
``hist_tight`` proves the same at the closest record spacing that the unit
takes, with the wait bound waived as listed under known issues. The tasks,
depths and run times are in ``formal/README.rst``. The same properties run as
concurrent assertions in every simulation of ``gpf_hist``
(``gpf_hist_checks``), and ``test_assertion_faults`` shows each of them fire on
a fault.

The histogram cover points of ``gpf_top_cover.sv`` are listed below with the
case written for each.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Point
     - Reached when
     - Case written for it
   * - ``HistLiveAtWidth0`` to ``HistLiveAtWidth3``
     - A swap makes a bank live with bin width 0, 1, 2 or 3
     - ``hist_widths_with_swap``, ``hist_bin_edges_widths_*``
   * - ``HistTopBinTracks``, ``HistTopBinHadronic``, ``HistTopBinEm``,
       ``HistTopBinMuons``, ``HistTopBinBuilt``, ``HistTopBinMainSurvivors``,
       ``HistTopBinPuppiSurvivors``, ``HistTopBinPvCharged``
     - A record adds to bin 31 of that histogram
     - ``hist_bin_edges_widths_*``
   * - ``HistSwapWaitsForUpdate``, ``HistSwapInRecordCycle``,
       ``HistSwapInLastUpdateCycle``
     - A request arrives while an update is in flight, in its record cycle or
       in its last cycle, and waits for its end
     - ``hist_swap_in_every_cycle_of_cadence``
   * - ``HistWaitingRequestAbsorbed``, ``HistRequestAfterSwapCycle``
     - A request arrives while another one waits, or in the swap cycle itself
     - ``hist_absorbed_requests_and_clean_start``
   * - ``HistWindowWriteRefused``, ``HistWindowReadInSwapCycle``
     - A write to ``HIST_WINDOW`` is answered with ``pslverr_o``, or a window
       read starts in a swap cycle
     - ``hist_window_access``
   * - ``HistResetInUpdate``
     - Reset is asserted while an update is in flight
     - ``hist_reset_mid_update``

Capture and playback tests
--------------------------

The cases of ``test_top_spy.py`` drive the links, the APB port and the lane
readies, and the model takes the capture and playback accesses as
transactions stamped with their port cycle. Every read of every test is
compared with the model in the cycle of the read, the buffer words included,
and every frame of every lane is compared bit for bit as in the other top
tests. Every case that captures polls ``CAPTURE_STATUS`` until ``DONE`` (or
the case's end state) and reads the six buffers back over APB: both banks of
every link, with each word's flags from ``SPY_FLAGS`` after its low half, and
the words of the four frames. Words that the model reports as unknown (never
written since power-up, or the data of a cycle without a transfer) are
skipped, and each case asserts a floor on the number of known words it
compared. Beside the model, each capture case checks the captured link words
against the beats the testbench put on the ports and the captured frames
against the frames seen on the lanes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it exercises
   * - ``capture_next_event``
     - Next-event mode armed in the cadence before an event: that event, the
       66 phases traced and its four frames
   * - ``capture_crossing_match``
     - Crossing-match mode armed three events early marks only the event
       whose crossing number is ``CAPTURE_BX``
   * - ``capture_error_truncated``
     - Error mode on the truncated bit of the hadronic link marks the event
       truncated there, not an earlier one truncated on another link
   * - ``capture_error_bx_mismatch``
     - Error mode with every flag bit set marks the first armed event whose
       track header carries the wrong crossing number
   * - ``capture_crossing_never_comes``
     - A crossing that never comes keeps the capture armed and tracing, and
       an abort in cycle ``C`` then stops it. The two banks hold exactly the
       port cycles ``C - 97`` to ``C - 2``, and no frame lands
   * - ``capture_immediate``
     - Immediate mode while locked writes port cycles ``C + 1`` to ``C + 48``
       to bank 0 and no frame
   * - ``capture_immediate_hunting``
     - Immediate mode while the timer hunts on links that carry beats but
       never a header (review C5)
   * - ``arm_every_cycle``
     - An arm in each of the 48 cycles of a cadence, counted from its phase
       0. An arm at phase 0 marks that event and every later one the next
       event. Each capture runs to its end (review C1)
   * - ``arm_before_flagged_event``
     - Error mode armed just after the phase 0 of a truncated event. Its swap
       falls at phase 19 of the first armed event and must not mark it, so
       the next truncated event is marked (review C1)
   * - ``lock_lost_after_mark``
     - The links go quiet after the marked event, the lock drops before its
       frames, and the capture still lands all four frames and ends at
       ``P + 389`` (review C2)
   * - ``link_write_refused_while_armed``
     - Link buffer writes while the capture is armed are refused and keep
       the held low half and the address (review C3)
   * - ``late_beats_both_banks``
     - An overlong track event whose beats run to phase 58 while the next
       event has no track header. Both banks hold it and ``LATE`` reads 1
       (review C4)
   * - ``captured_frames_dropped``
     - The main and PUPPI lanes stalled so that the marked event's frames are
       dropped. They still land, with their ``DROPPED`` bits
   * - ``abort_and_rearm``
     - Aborts before and after the mark, arms refused until ``C + 323``,
       ``ARM`` with ``ABORT``, ``ABORT`` while idle and an arm while a
       capture runs (review C2)
   * - ``capture_then_replay``
     - A contract-keeping event captured from the links and replayed from its
       bank, unlocked with ``REWRITE``. The first played cadence only makes
       the lock candidate and gives no frame. Each later one gives a main and
       a PUPPI frame at ``Q + 256`` with the captured candidate words and the
       crossing number advanced by 6 per cadence (review C4)
   * - ``playback_100_rewrite``
     - Playback started while unlocked with ``REWRITE``, the timer locking on
       it, for 100 events
   * - ``playback_100_locked``
     - Playback started while locked without ``REWRITE`` for 100 events, each
       with a crossing mismatch
   * - ``playback_and_back_locked``
     - Links to playback and back while locked. The grid is kept and the lock
       is never lost
   * - ``playback_ctrl_every_cycle``
     - A bank select written in each cycle of a cadence, then a disable or
       enable in each cycle, with the links carrying events on the same grid
       whenever they are not played
   * - ``refused_buffer_accesses``
     - Every kind of refused buffer access: a link read while ``ON``, link
       writes while ``ON`` or ``ARMED``, frame buffer writes, ``SPY_ADDR``
       with buffer 6 or 7 and an ``ARM`` while ``BUSY``, each leaving the
       address as it was
   * - ``reset_mid_capture``
     - Reset after the mark with a ``SPY_DATA`` read under way when
       ``rst_ni`` rises, a cleared status, then a new capture
   * - ``reset_mid_playback``
     - Reset in the middle of a played cadence stops playback at once, the
       loaded bank survives it, and a buffer read and a status read in the
       first cycles after reset are answered
   * - ``buffer_write_then_reset``
     - The high half of a link buffer word accepted in cycle ``C`` and
       ``rst_ni`` falling in cycle ``C + 1``, ``C + 2`` or ``C + 3``, low for
       two edges. The word, loaded with other data and flags before, reads
       back after reset as written, with its flags from ``SPY_FLAGS``. Link
       0 word 3 with flags 5, then random links and words
   * - ``held_half_cleared_by_reset``
     - The low half accepted in cycle ``C`` and ``rst_ni`` falling in
       ``C + 1`` to ``C + 3``. The high-half write after reset stores a low
       half of 0, because reset clears the held half. The model leaves that
       half unknown, so the test expects the 0 itself
   * - ``playback_after_load_and_reset``
     - A bank loaded over a stale one whose last muon word is a header, its
       last high half accepted in ``C`` and ``rst_ni`` falling in ``C + 1``,
       then played for 10 cadences unlocked with ``REWRITE``. The frames and
       counters match the model and the muon bank reads back as loaded
   * - ``test_top_spy_xrand``
     - From random initial state: the status registers clear after reset,
       then a capture is read back

``jet_full_occupancy_1000`` arms an error capture on the framing flags before
its 1,000 events, which a stream that keeps the input contract never raises,
and reads ``CAPTURE_STATUS`` at its end: still armed and busy, nothing
marked. The gate-level stream test (``make gls``) captures its first started
event and reads 16 track words and the main frame back against the model.

The unit test ``test_spy.py`` drives ``gpf_spy`` with its four link units at
their ports, with a reference of the capture and playback rules written in
the test from the specification and the port contracts. It compares every
status field, the trigger, the read data and the receiver side every cycle,
and reads back every link word and every frame word. ``random_mix`` runs 700
random steps of arms, aborts, playback, buffer accesses, lock changes and
resets.

PUPPI accuracy
--------------

The accuracy runs (``puppi_accuracy``, ``puppi_range_*`` and
``puppi_four_bands``) compare the weight of every neutral that the model
builds with a float64 evaluation of the same formula. The design's weight is
read inside the block by ``gpf_weight_monitor``, a module bound to
``gpf_puppi_weight`` in every top-level build, because a neutral whose
weighted pt rounds to 0 never reaches a frame. With ``+gpf_weight_log`` the
monitor writes a line per event and a line per neutral, and the test reads the
file after the last frame.

- A run fails unless the monitor saw exactly the model's events, crossing
  numbers and neutrals, and unless each neutral word of a frame carries the
  monitored weight.
- Each run prints the count, the share within 2/256 and every miss, over all
  neutrals and over the neutrals whose float64 weight lies strictly between 0
  and 1.
- The target of 99% applies to all neutrals. A partial figure under 99% is
  logged as an expected shortfall (``MEASURE ... partial_shortfall``), does
  not fail the run and goes into the known issues.

Cover points
------------

The top-level cover points sit in ``dv/tests/top/gpf_top_cover.sv``, a module
bound into ``gpf_top`` and compiled into every top-level build. Each point is
a ``cover property`` on the top-level ports or on the internal state of one
unit. A Verilator build with ``--coverage-user`` counts how often each point is
reached, and ``make coverage`` fails when a point has a count of zero.
Verilator merges the points of all iterations of a generate loop into one
count, so the link points are written out link by link and no cover property
sits in a loop.

Each point names a test that reaches it with the default seed. We checked every
name below against the counts of a coverage build that ran all top-level tests
except ``puppi_accuracy``. The tests ``puppi_edges``,
``crossing_mismatch_each_link``, ``buffer_at_limit``,
``vertex_and_tag_config_mid_run`` and ``counters_saturate`` in
``test_top_features.py`` were written for points that no other test reached.
The exchange points (from ``HaloMinusRiseAtPhase0`` on) were checked against
a coverage build of the tests of ``test_top_halo.py`` and ``test_top_ring.py``
alone, so a point named here can also be reached by other tests.

.. list-table::
   :header-rows: 1
   :widths: 32 43 25

   * - Cover point
     - Reached when
     - Reached by
   * - ``EmittedNeutralHadron``
     - Neutral hadron (id 0) in a frame slot
     - ``full_physics``
   * - ``EmittedPhoton``
     - Photon (id 1) in a frame slot
     - ``full_physics``
   * - ``EmittedNegativeHadron``
     - h- (id 2) in a frame slot
     - ``full_physics``
   * - ``EmittedPositiveHadron``
     - h+ (id 3) in a frame slot
     - ``full_physics``
   * - ``EmittedElectron``
     - e- (id 4) in a frame slot
     - ``full_physics``
   * - ``EmittedPositron``
     - e+ (id 5) in a frame slot
     - ``full_physics``
   * - ``EmittedNegativeMuon``
     - mu- (id 6) in a frame slot
     - ``full_physics``
   * - ``EmittedPositiveMuon``
     - mu+ (id 7) in a frame slot
     - ``full_physics``
   * - ``EmittedSaturatedPt``
     - Candidate word with pt 16383 on the lane
     - ``pt_out_of_range``, ``neutral_pt_range``
   * - ``FrameWithoutCandidates``
     - Frame header with an emitted count of 0
     - ``empty_after_full``
   * - ``FrameWithAllSlots``
     - Frame header with an emitted count of 46
     - ``truncation_ties``
   * - ``FrameFlaggedAfterDrop``
     - Frame header with the dropped flag
     - ``long_stalls_drop_frames``
   * - ``FrameDropped``
     - Frame dropped at its decision
     - ``long_stalls_drop_frames``
   * - ``FrameWrittenWithBufferAtLimit``
     - Frame written with exactly 48 words waiting
     - ``buffer_at_limit``
   * - ``FrameDroppedWithBufferPastLimit``
     - Frame dropped with 49 words waiting
     - ``buffer_at_limit``
   * - ``MainTruncated``
     - Main frame with 46 candidates and a truncated count above 0
     - ``truncation_ties``
   * - ``PupFrameDropped``
     - PUPPI frame dropped at its decision
     - ``pup_lane_stalls_drop_frames``
   * - ``PupFrameFlaggedAfterDrop``
     - PUPPI frame header with the dropped flag
     - ``pup_lane_stalls_drop_frames``
   * - ``PupTruncated``
     - PUPPI frame with 46 candidates and a truncated count above 0
     - ``pup_truncation_ties``
   * - ``KeptOnlyByPuppi``
     - A built candidate that the PUPPI selection keeps and the main one
       suppresses
     - ``single_stream_candidates``
   * - ``KeptOnlyByMain``
     - A built candidate that the main selection keeps and the PUPPI one
       suppresses
     - ``single_stream_candidates``
   * - ``TrackCrossingMismatch``
     - ``bx_mismatch`` on the track link
     - ``crossing_mismatch_each_link``
   * - ``TrackTruncated``
     - ``truncated`` on the track link
     - ``truncated_each_link``
   * - ``TrackOverlong``
     - ``overlong`` on the track link
     - ``overlong_events``
   * - ``TrackMissing``
     - ``missing`` on the track link
     - ``lock_loss_and_regain``
   * - ``TrackFraming``
     - ``framing`` on the track link
     - ``second_header_in_window``
   * - ``HadronicCrossingMismatch``
     - ``bx_mismatch`` on the hadronic link
     - ``crossing_mismatch_each_link``
   * - ``HadronicTruncated``
     - ``truncated`` on the hadronic link
     - ``truncated_each_link``
   * - ``HadronicOverlong``
     - ``overlong`` on the hadronic link
     - ``overlong_events``
   * - ``HadronicMissing``
     - ``missing`` on the hadronic link
     - ``lock_loss_and_regain``
   * - ``HadronicFraming``
     - ``framing`` on the hadronic link
     - ``second_header_in_window``
   * - ``EmCrossingMismatch``
     - ``bx_mismatch`` on the EM link
     - ``crossing_mismatch_each_link``
   * - ``EmTruncated``
     - ``truncated`` on the EM link
     - ``truncated_each_link``
   * - ``EmOverlong``
     - ``overlong`` on the EM link
     - ``overlong_events``
   * - ``EmMissing``
     - ``missing`` on the EM link
     - ``commit_with_missing_header``
   * - ``EmFraming``
     - ``framing`` on the EM link
     - ``second_header_in_window``
   * - ``MuonCrossingMismatch``
     - ``bx_mismatch`` on the muon link
     - ``crossing_mismatch_each_link``
   * - ``MuonTruncated``
     - ``truncated`` on the muon link
     - ``truncated_each_link``
   * - ``MuonOverlong``
     - ``overlong`` on the muon link
     - ``overlong_events``
   * - ``MuonMissing``
     - ``missing`` on the muon link
     - ``muon_truncated_and_missing``
   * - ``MuonFraming``
     - ``framing`` on the muon link
     - ``second_header_in_window``
   * - ``VertexMissing``
     - Event without a vertex word
     - ``muon_truncated_and_missing``
   * - ``ObjectOutsideRegion``
     - Object counted in OUTSIDE
     - ``halo_edges``
   * - ``LockAcquired``
     - First lock after reset
     - every top-level test
   * - ``LockLostByMisses``
     - Lock lost on the fourth phase-0 miss
     - ``lock_loss_and_regain``
   * - ``LockLostByEarlyHeaders``
     - Lock lost on the fourth early header
     - ``leading_link``
   * - ``LockLostWithEventsInFlight``
     - Lock lost while events are in flight
     - ``lock_drop_keeps_events_in_flight``
   * - ``LockRegained``
     - Lock found again after a loss
     - ``lock_loss_and_regain``, ``leading_link``
   * - ``HeadersOnSeveralLinksWhileHunting``
     - Headers on two or more links in one hunting cycle
     - ``full_physics``
   * - ``PhiWrapAtPlusPi``
     - Object inside the region after phi - center_phi wrapped down from +pi
     - ``phi_wrap``
   * - ``PhiWrapAtMinusPi``
     - Object inside the region after phi - center_phi wrapped up from -pi
     - ``phi_wrap``
   * - ``HaloTrackLinked``
     - Halo track linked to a hadronic cluster
     - ``halo_edges``
   * - ``EmClaimTie``
     - Two EM clusters claim one track at equal dR squared
     - ``em_tie``
   * - ``TrackClaimedByMuonAndElectron``
     - A track kept by a muon and by an EM cluster that meets the electron tag
     - ``muon_and_electron``
   * - ``EpAtLimitInLinkRange``
     - Link kept by the EM claim step whose cluster pt is exactly at the E/p
       limit (``|pt_em - pt_track| * 16 == pt_track * ele_ep_tolerance``)
     - ``electron_limits``
   * - ``QualityAtMinimum``
     - Electron tag loaded for a kept link whose core EM cluster has quality
       exactly ele_quality_min
     - ``electron_limits``
   * - ``TrackSumSaturated``
     - Hadronic track sum clipped, its unclipped value above 65535
     - ``neutral_pt_range``
   * - ``RemainderAtResolutionCut``
     - Remainder r with r * 16 exactly at the resolution cut
     - ``resolution_cut``
   * - ``ConeLaneAtInnerLimit``
     - PV lane at dR squared equal to max(rmin_sq, 1)
     - ``puppi_edges``
   * - ``ConeLaneAtOuterLimit``
     - PV lane at dR squared equal to r0_sq
     - ``puppi_edges``
   * - ``ConeWithoutPvTrack``
     - Neutral with no PV track in its cone
     - ``puppi_edges``
   * - ``AlphaAtMedian``
     - Alpha exactly at the band's median
     - ``puppi_edges``
   * - ``RmsZeroAboveMedian``
     - Alpha above the median with an RMS of 0
     - ``puppi_edges``
   * - ``RatioBeyondTable``
     - Probability index of 512 or more
     - ``puppi_edges``
   * - ``NeutralCutByWeight``
     - Neutral above its pt threshold cut by weight_threshold
     - ``puppi_edges``
   * - ``ChargedCutOffVertex``
     - Charged candidate cut by CHS
     - ``full_physics``
   * - ``CandidateBelowThreshold``
     - Charged candidate below its class threshold
     - ``full_occupancy``
   * - ``TruncationTieAtCut``
     - Truncated key with the same output pt as the last kept key
     - ``truncation_ties``
   * - ``CounterSaturated``
     - Counter at 0xFFFFFFFF, or pushed past it, by an increment
     - ``counters_saturate``
   * - ``ClearMeetsIncrement``
     - Counter clear in the cycle of an increment
     - ``clear_meets_discarded_beat``
   * - ``CommitInPhaseZeroCycle``
     - COMMIT access in the phase-0 cycle of the event that takes the token
     - ``commit_mid_run``, ``linking_config_mid_run``
   * - ``CommitWithNothingInFlight``
     - Commit applied at once with no event in flight
     - ``puppi_edges``, ``phi_wrap``
   * - ``WriteRefusedWhileBusy``
     - Shadow or COMMIT write refused while COMMIT_BUSY
     - ``shadow_write_refused_while_busy``
   * - ``UnmappedAccess``
     - Access to an unmapped address
     - ``shadow_write_refused_while_busy``
   * - ``CommitSwitchesRegion``
     - Token taken under traffic that changes the region geometry
     - ``commit_mid_run``
   * - ``CommitSwitchesSuppression``
     - Token taken under traffic that changes chs_enable or weight_threshold
     - ``puppi_commit_mid_run``
   * - ``CommitSwitchesPtThresholds``
     - Token taken under traffic that changes a pt threshold
     - ``commit_mid_run``
   * - ``CommitSwitchesBandEdges``
     - Token taken under traffic that changes a band edge
     - ``vertex_and_tag_config_mid_run``
   * - ``CommitSwitchesDzCuts``
     - Token taken under traffic that changes a dz cut
     - ``vertex_and_tag_config_mid_run``
   * - ``CommitSwitchesLinkLimits``
     - Token taken under traffic that changes a dR squared link limit
     - ``linking_config_mid_run``
   * - ``CommitSwitchesElectronTag``
     - Token taken under traffic that changes the electron tag limits
     - ``vertex_and_tag_config_mid_run``
   * - ``CommitSwitchesResolutionScale``
     - Token taken under traffic that changes res_k
     - ``linking_config_mid_run``
   * - ``CommitSwitchesHadronicResolution``
     - Token taken under traffic that changes the hadronic resolution table
     - ``linking_config_mid_run``
   * - ``CommitSwitchesEmResolution``
     - Token taken under traffic that changes the EM resolution table
     - ``linking_config_mid_run``
   * - ``CommitSwitchesConeLimits``
     - Token taken under traffic that changes rmin_sq or r0_sq
     - ``puppi_commit_mid_run``
   * - ``CommitSwitchesPuppiMedian``
     - Token taken under traffic that changes a PUPPI median
     - ``puppi_commit_mid_run``
   * - ``CommitSwitchesPuppiRms``
     - Token taken under traffic that changes a PUPPI RMS
     - ``puppi_commit_mid_run``
   * - ``HaloMinusRiseAtPhase0``, ``HaloPlusRiseAtPhase0``
     - Active bit of the side rising at the receiver's phase 0
     - ``halo_active_rise``
   * - ``HaloMinusRiseAtPhase8``, ``HaloPlusRiseAtPhase8``
     - Active bit rising at phase 8, the last phase that opens
     - ``halo_active_rise``
   * - ``HaloMinusRiseAtPhase9``, ``HaloPlusRiseAtPhase9``
     - Active bit rising at phase 9
     - ``halo_active_rise``
   * - ``HaloMinusRiseBeforePhase0``, ``HaloPlusRiseBeforePhase0``
     - Active bit rising one cycle before phase 0
     - ``halo_active_rise``
   * - ``HaloMinusWithoutRise``, ``HaloPlusWithoutRise``
     - No rise in phases 0 to 8 of an event
     - ``halo_active_rise``
   * - ``HaloMinusCrossingMismatch``, ``HaloPlusCrossingMismatch``
     - First rise in the window with another crossing number than expected
     - ``halo_partition_errors``
   * - ``HaloMinusActiveCutShort``, ``HaloPlusActiveCutShort``
     - Active bit falling fewer than 40 cycles after its rise, as a
       neighbour reset in mid-event shows it
     - ``halo_active_cut_short``, ``ring_neighbour_reset_mid_event``
   * - ``HaloMinusFlaggedFrame``, ``HaloPlusFlaggedFrame``
     - Frame header with the side's exchange flag
     - ``halo_active_rise``
   * - ``HaloMinusObjectAtPhase1``, ``HaloPlusObjectAtPhase1``
     - Lane beat at phase 1 after a rise at phase 0, the earliest object of a
       neighbour 4 cycles ahead
     - ``halo_back_to_back_full``
   * - ``HaloThreeWritesOneCycle``
     - A link object beat and a lane beat of each side for the same class in
       one port cycle (common in every busy run with the exchange on)
     - ``halo_three_writes_one_cycle``
   * - ``HaloObjectInCore``
     - Lane beat inside the receiver's core while a side is open
     - ``halo_partition_errors``
   * - ``HaloObjectOutsideRegion``
     - Lane beat outside the receiver's region while a side is open
     - ``halo_partition_errors``
   * - ``HaloObjectWrappedFromPlusPi``, ``HaloObjectWrappedFromMinusPi``
     - Lane beat inside the region after phi - center_phi wrapped down from
       +pi or up from -pi
     - ``halo_phi_wrap``
   * - ``CommitSwitchesRegionWithExchange``
     - Token that changes the geometry taken while an input group is active
     - ``halo_geometry_mid_run``
   * - ``HadronicMissingWithExchange``
     - ``missing`` on the hadronic link alone while an input group is active
     - ``halo_geometry_mid_run``
   * - ``HaloFullTraffic``
     - Object beats on all four links while both input groups and the
       output group are active and a lane of the output group is valid
     - ``halo_full_occupancy_1000``
   * - ``HaloResetWhileSideOpen``
     - Reset of the instance while a side is open and the output group is
       active
     - ``halo_reset_mid_traffic``, ``ring_receiver_reset_mid_traffic``
   * - ``CommitDisablesReceiveSide``
     - Token taken under traffic that clears a receive enable
     - ``halo_back_to_back_full``, ``halo_one_side_mid_run``
   * - ``CommitEnablesReceiveSide``
     - Token taken under traffic that sets a receive enable
     - ``halo_one_side_mid_run``
   * - ``CommitSwitchesSendEnable``
     - Token taken under traffic that changes ``send_enable``
     - ``halo_send_rule``
   * - ``LinkObjectInEnabledHalo``
     - Track or cluster beat on a link in the phi halo of an enabled side
     - ``halo_send_rule``
   * - ``HaloLateBeatCounted``
     - Object beat of the send band counted in ``HALO_LATE``
     - ``halo_send_rule``, ``ring_late_sender_beats``
   * - ``HaloStoreLoss``
     - Exchange object lost to a link object or without a free slot
     - ``halo_store_ends_meet``
   * - ``JetFrameWithoutJets``
     - Jet header with no jet
     - ``back_to_back_occupancy``
   * - ``JetFrameWithOneJet``
     - Jet header with one jet
     - ``seed_then_join``
   * - ``JetFrameWithEightJets``
     - Jet header with 8 jets
     - ``back_to_back_occupancy``
   * - ``JetFrameWithAllJets``
     - Jet header with 16 jets
     - ``back_to_back_occupancy``, ``seventeen_seeds``
   * - ``JetLostSeed``
     - Jet header with the lost-seed flag
     - ``seventeen_seeds``
   * - ``JetFrameFlaggedAfterDrop``
     - Jet header with the dropped flag
     - ``jet_lane_stalls_drop_frames``
   * - ``JetPtSaturated``
     - Jet word with the saturated bit
     - ``saturation_and_sums``
   * - ``JetOfAllSlots``
     - Jet word with 46 constituents
     - ``seed_then_join``
   * - ``MhtFoldNone``
     - Sums word 1 with MHX at or above 0 and a vector that is not zero
     - ``saturation_and_sums``
   * - ``MhtFoldPlusQuarter``
     - MHX below 0 and MHY at or above 0
     - ``saturation_and_sums``
   * - ``MhtFoldMinusQuarter``
     - MHX and MHY below 0
     - ``saturation_and_sums``
   * - ``JetConeLimitTaken``
     - A seed element takes a candidate at ``dR2`` equal to ``cone_dr2``
     - ``overlapping_cones``
   * - ``JetFrameDropped``
     - Jet frame dropped at its decision
     - ``jet_lane_stalls_drop_frames``
   * - ``JetsOfDroppedPuppiFrame``
     - Jet frame with jets whose PUPPI frame was dropped
     - ``jets_from_dropped_pup_frames``


We know of these limits of the points:

- Most points read internal registers of a unit by hierarchical name. Renaming
  one of them breaks every top-level build until the cover module follows.
- ``QualityAtMinimum`` does not require the E/p condition and
  ``EpAtLimitInLinkRange`` does not require the quality condition, so either
  can be reached on a kept link that is not tagged.
- ``LockAcquired`` and the ``Missing`` points are reached in nearly every test,
  because every test locks and ends its traffic with missing headers.
- The exchange points find the receiver's phase from ``evt_start``, which the
  microarchitecture notes place two cycles after the phase-0 beat. They place
  objects by the geometry and enables of the latest token, so an object of an
  event before a token can be placed by the new values in the cycles between.
- ``HaloObjectInCore`` and ``HaloObjectOutsideRegion`` take a side as open when
  its active bit is high after a rise in phases 0 to 8. They do not check the
  crossing number or the enable.
- ``HaloFullTraffic`` is reached by any busy run with the exchange on, not only
  by the long one.
- The jet points up to ``MhtFoldMinusQuarter`` read only the jet lane's
  ports. Their tests were checked against a coverage build of
  ``test_top_jet.py`` alone. The last three read the seed elements, the jet
  framer and its record by hierarchical name, and their tests are named from
  the cases written for them. ``make coverage`` shows that each is reached,
  not by which test.
- The fold points read the signs of MHX and MHY on the lane, which decide the
  fold, not the CORDIC's own state.

Coverage
--------

``make coverage`` runs the whole pytest suite once, with the same tests and
workers as ``make test``, on models that Verilator builds with
``--coverage-line --coverage-user``. The environment variable
``GPF_COVERAGE=1`` selects these models. They are built in
``build/coverage/models/``, apart from the normal builds, and every simulation
run writes its own data file to ``build/coverage/dat/``. ``scripts/coverage.py``
then reads every data file, writes their merge with ``verilator_coverage
--write`` for annotation, and reports to ``build/coverage/report.txt``. A test
that fails makes the target fail, and the report is still written. CI runs the
suite only in this form.

Verilator 5.052 emits three kinds of points with these options, and its own
summary names them the same way. Branch points come with
``--coverage-line``, and no separate option is needed.

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Kind
     - Point
     - Counted from
   * - line
     - A block of statements: a process or function body, a case item, or the
       arm of an if that opens a block
     - RTL files in ``rtl/``
   * - branch
     - Each arm of an if/else and of a ``?:`` operator
     - RTL files in ``rtl/``
   * - cover point
     - Each ``cover property``
     - Every file, the bind module of the cover points included

A point is known by its file, line and column. Its counts add up over every
instance, every build and every test, and a point with a count of zero is
uncovered. A line point is a block, so it can span several source lines.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Target
   * - Line and branch coverage of each RTL file
     - at least 90%
   * - Line and branch coverage of the instance (all RTL files together)
     - at least 95%
   * - Cover points
     - every point reached at least once

The target also fails when a data file is missing, empty or holds a line that
cannot be parsed, when a module of ``rtl/gpf.f`` has no points, when an RTL file
belongs to no unit of the report, and when the data holds no cover point.

Exclusion rule
~~~~~~~~~~~~~~

Line and branch figures count the files of ``rtl/`` only. Testbench files, the
bind module of the cover points, the checkers of ``dv/tests/checks``, the
macro models of ``dv/models`` and the include file never count. Inside an RTL
file, every point on a line of assertion or checker code is left out:

- a call of an assertion macro of ``gpf_assert.svh`` (``GPF_ASSERT``,
  ``GPF_ASSERT_KNOWN``, ``GPF_ASSERT_INIT``, ``GPF_ASSERT_STREAM``,
  ``GPF_COVER``, ``GPF_CHECK_RESET``), from the macro name to its closing
  parenthesis,
- an ``assert``, ``assume``, ``cover`` or ``restrict`` statement, up to its
  semicolon,
- a region under ```ifndef SYNTHESIS`` or ```ifdef FORMAL``, up to its
  ```else`` or ```endif``,
- the body of a function that only ``localparam`` or ``parameter``
  declarations call, directly or through other such functions.

Checker code is not part of the synthesized block, and a failing check reports
itself. A function of the last kind gives a constant. Verilator evaluates it
while it elaborates the model, so no simulation can reach its points, and it
leaves no logic in the netlist. This applies to ``crc_serial`` and
``crc_matrix`` of the framer (the CRC matrices) and to ``inv_reset``,
``lead_reset`` and ``flat_reset`` of the weight unit (the reset values of the
reciprocal copy). Verilator places the points of a macro on the line of its
call, so the rule works on line numbers. The report gives the number of
excluded points per file.

Results
~~~~~~~

The last run of ``make coverage`` (822 tests passed, in ``.ci/run`` at
revision 12f0728) gave the figures below. A line point is a Verilator block,
so the counts are blocks, not source lines.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Scope
     - Line
     - Branch
   * - Every RTL file except the two below
     - 100%
     - 100%
   * - ``gpf_puppi_cone.sv``
     - 100% (44 of 44)
     - 97.22% (35 of 36)
   * - ``gpf_framer.sv``
     - 100% (15 of 15)
     - 97.37% (37 of 38)
   * - Instance
     - 100% (862 of 862)
     - 99.83% (1,166 of 1,168)
   * - Cover points
     - 221 of 221 reached
     -

The two uncovered points are explained below. The report lists 467 excluded
points, each on a line of checker code or of a function evaluated at
elaboration.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Uncovered point
     - Reason
   * - ``gpf_puppi_cone.sv`` line 76, the ``rmin_sq == 0`` arm of the reset
       value
     - Shown unreachable. The condition reads the constant reset value of
       ``rmin_sq``, which is not zero. The same test on the committed value
       (line 79) is covered.
   * - ``gpf_framer.sv`` line 160, the empty flag queue at a frame
     - The flag queue of the halo exchange holds the flags of every event
       before its frame, and the queue's assertion forbids reading it empty.

We know of these limits of the measurement:

- Verilator counts nothing for a case item whose only statement is a
  ``return``, so ``pt_class`` in ``gpf_pkg.sv`` assigns its result and returns
  once at the end. A function written the other way would show its case items
  as uncovered.
- Points of one source location are merged over instances, builds and tests.
  A unit that one instance never exercises can still read 100% from another
  instance or from its unit testbench.
- The rule finds checker code by its text. Checker logic written outside the
  macros, the assertion statements and the ``SYNTHESIS`` and ``FORMAL`` regions
  counts as RTL.
- The pytest session of the last run took 2,441 s of wall time with four
  workers (``JOBS=4 .ci/run`` on a clean clone, with ``make mutants`` and
  ``make formal`` beside it and a layout of three threads on the machine).

Measured results
----------------

The test, coverage, fault, proof and CI figures below come from ``.ci/run``
at revision 12f0728, except where a row names another. CI runs the tests once, on the coverage models, so their
figures name ``make coverage``. The synthesis, gate-level and layout figures
are in the layout notes with their revisions.

.. list-table::
   :header-rows: 1
   :widths: 18 27 40 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Latency, first input word to frame header
     - At most 320 cycles, the same for every event
     - 256 on every event of both lanes in ``test_top_stream``,
       ``test_top_neutral``, ``test_top_puppi`` and ``test_top_pup``
     - ``make coverage``
   * - Throughput, full occupancy
     - 1,000 consecutive events accepted at the 48-cycle cadence with no input
       stall, one frame per cadence
     - 1,000 events, tready never low, one frame per 48 cycles on each lane,
       with every candidate class, in ``jet_full_occupancy_1000`` on all four
       lanes and in ``halo_full_occupancy_1000``
     - ``make coverage``
   * - Four lanes at full occupancy
     - The single instance's 1,000-event run on all four lanes, one frame per
       cadence on every lane, no input stall, latency 256 on the main and
       PUPPI lanes and the stated jet and tau header cycles
     - 1,000 events, tready never low, one frame per 48 cycles on each of the
       four lanes, headers at P + 256, P + 256, P + 364 and P + 381 on every
       event, 3,165 taus in all four decay modes (``jet_full_occupancy_1000``)
     - ``make coverage``
   * - Frames bit-exact against the model, CRC against zlib
     - Every frame
     - Every frame of both lanes in every top-level test
     - ``make coverage``
   * - Order and conservation
     - pt non-increasing with the stated tie-break, emitted + truncated +
       suppressed = built
     - Every frame of both lanes in every top-level test (NumPy lexsort on pt
       and id, the input index through the model), each lane with its own
       counts
     - ``make coverage``
   * - Backpressure past the output buffer
     - Whole event dropped, flagged and counted, never lost silently
     - ``long_stalls_drop_frames``, ``buffer_at_limit``,
       ``pup_lane_stalls_drop_frames``, ``main_lane_stalls_pup_unaffected``
       and ``both_lanes_stall`` pass, and the cover points ``FrameDropped``,
       ``FrameFlaggedAfterDrop``, ``PupFrameDropped`` and
       ``PupFrameFlaggedAfterDrop`` are reached
     - ``make coverage``
   * - Corner cases of the requirements
     - Each one bit-exact
     - All pass: ties at the cut on both lanes (``truncation_ties``,
       ``pup_truncation_ties``), halo and phi wrap (``halo_edges``,
       ``phi_wrap``), empty after full (``empty_after_full``), pt past the
       range (``pt_out_of_range``, ``neutral_pt_range``), truncated input
       (``truncated_each_link``), thresholds rewritten mid-run
       (``commit_mid_run``, ``pup_thresholds_commit_mid_run``)
     - ``make coverage``
   * - Reset
     - No port accepts a transfer while the logic behind it is in reset,
       reset in mid-traffic, an access in the first cycle after reset ends
     - ``reset_mid_traffic``, ``pup_reset_mid_traffic``,
       ``apb_read_first_cycle``, ``apb_write_first_cycle``,
       ``pup_access_first_cycle``, ``link_header_first_cycle``,
       ``random_initial_state`` and ``tau_reset_mid_traffic`` pass, and every
       top-level test fails on a link tready, any lane's ``tvalid`` or
       ``pready_o`` high while ``rst_ni`` is low
     - ``make coverage``
   * - PUPPI weight within 2/256 of float64
     - At least 99% of neutrals, every miss printed
     - 100% of 11,233 neutrals, every weight read at the weight unit's output
       (8,221 also in frames), no miss, and 100% of the 8,225 partially
       weighted neutrals (``puppi_accuracy``)
     - ``make coverage``
   * - PUPPI accuracy across the stated median (640 to 1,920) and RMS (256 to
       1,024) range
     - At least 99% of neutrals at each edge and the middle
     - 100% at all five settings, 2,449 neutrals each, no miss, and no miss
       among the 1,567 to 1,860 partially weighted per setting
       (``puppi_range_*``)
     - ``make coverage``
   * - PUPPI accuracy with a different median and RMS per eta band
     - At least 99% of neutrals
     - 100% of 1,345 neutrals in four bands (201 to 607 per band) and of the
       945 partially weighted, no miss in any band (``puppi_four_bands``)
     - ``make coverage``
   * - Jet lane header
     - One fixed cycle for every event, at most P + 384
     - P + 364 on every event with the lane ready, in ``test_top_jet`` and
       every top-level test
     - ``make coverage``
   * - Tau lane header
     - One fixed cycle for every event, at most P + 416
     - P + 381 on every event with the lane ready, in ``test_top_tau`` and
       every top-level test
     - ``make coverage``
   * - Jets against the textbook loop
     - Every generated event of the jet tests
     - The jets of every event of every top-level test match an independent
       NumPy seeded-cone loop
     - ``make coverage``
   * - Taus against an independent loop
     - Every generated event of the tau tests
     - The taus of every event of every top-level test match an independent
       NumPy loop (seeds in key order, then each tau over the whole event)
     - ``make coverage``
   * - HT and MHT accuracy
     - HT equal to the float64 sum, MHT within 1% or 2 LSB and its phi within
       2 LSB of float64 for at least 99% of events with MHT above 10 GeV,
       every miss printed
     - HT equal in 603 of 603 frames, 546 of 546 events with MHT above 10 GeV
       within both tolerances (100%), no miss, worst errors 0.51 LSB on MHT
       and 0.62 LSB on phi (``jet_accuracy``)
     - ``make coverage``
   * - Jet lane cases
     - Each case of the test plan bit-exact on all three lanes
     - All 16 cases of ``test_top_jet`` pass (the jet table without
       ``jet_register_map``), ``jet_random_initial_state`` from random initial
       state
     - ``make coverage``
   * - Tau lane cases
     - Each case of the test plan bit-exact on all four lanes
     - All 18 cases of the tau table pass, ``tau_random_initial_state`` from
       random initial state, and ``tau_register_map`` (``test_top_config``)
     - ``make coverage``
   * - Jet chain and jet framer proofs
     - The chain at 4 elements and 6 candidates: every valid candidate a
       seed, a member of exactly one jet or unclustered, joining the first
       seed whose cone holds it. The jet framer one frame per cadence. Each
       depth stated
     - Full proofs by k-induction (``jet_chain_prove`` at depth 3,
       ``jet_chain_prove_rate`` and ``jet_chain_cone`` at depth 4), the jet
       framer's ready lane at depth 16 at 6 and 20 words, its stalled lane
       unbounded (abc pdr) at 6 words and by k-induction at depth 4 at 20
       words with cadences of 48 and 20
     - ``make formal``
   * - Tau chain and tau framer proofs
     - The seed and tau chains together at 3 elements and 6 slots: every
       valid slot in at most one signal, each seed in its own tau, a slot in
       the first seed whose signal cone holds it, no seed in an earlier
       seed's signal cone. The tau framer one frame per cadence. Each depth
       stated
     - ``tau_bmc`` bounded at depth 30 (the first event through both passes
       and three events behind it), the cone test equal to the
       specification's dR2 by k-induction (``tau_cone``, depth 4), 8
       reachability covers (``tau_reach``), the tau framer's ready and
       stalled lanes by k-induction at 2 and 8 elements (depth 16 and 4) with
       cadences of 8, 7, 48 and 24
     - ``make formal``
   * - The two streams suppress differently (review P1)
     - Conservation on both frames and both sets of counters
     - The main stream suppresses 1 and the PUPPI stream 2 in the minimal
       event, both conserve, and so do ``CAND_*`` and ``PUP_CAND_*``
       (``pup_suppression_differs``)
     - ``make coverage``
   * - Halo exchange, single instance
     - Each case of the review (H1 to H4, H6) and of the test plan bit-exact
       on both lanes, with the output group and the ``HALO_`` counters
     - All 13 pass: the active bit rising at phases 0, 8, 9 and one before 0
       on each side, back-to-back full events with a side disabled by a
       commit, geometry and enables rewritten under a leading neighbour and a
       missing hadronic link, the two ends of the track and muon stores
       meeting, an active bit cut short, three writes to one store in one
       cycle, crossing mismatch, missing neighbour, objects in the core and
       outside the region, phi wrap, one side switched in mid-run, the send
       rule and ``HALO_LATE``, random initial state, and reset in mid-traffic
       with accesses in the first cycle after it (``test_top_halo``)
     - ``make coverage``
   * - Halo exchange at full occupancy
     - 1,000 events with the exchange on both sides, no input stall, one
       frame per cadence on each lane, latency 256
     - 1,000 events, tready never low, one frame per 48 cycles on each lane,
       every header at phase 0 plus 256, every frame and the output group
       bit-exact (``halo_full_occupancy_1000``)
     - ``make coverage``
   * - Ring of three instances
     - Every frame of every instance bit-exact on both lanes, and the middle
       region's frame equal to the one with its whole halo on the links
       (review H5)
     - All 5 pass (phase-0 skews of -4 and +4, a neighbour reset in
       mid-event, the receiver reset in mid-traffic, link beats after phase
       39). The physics check compares 8
       of 18 crossings in each skew case and prints the 10 left out (2 with a
       store past capacity, 8 with a tie in dR squared)
     - ``make coverage``
   * - Two-ended store
     - No slot written twice in a cycle and no exchange object on a link
       slot, no link object lost, stored plus discarded equal to received
       per side
     - Proved unbounded at a capacity of 4 with both banks (k-induction at
       depth 2), every cover reached within 4 steps, and the same properties
       as concurrent SVA in a checker bound into every simulation of the
       unit, each shown to fire on a deliberate fault
     - ``make formal`` (``store_slots``), ``make coverage``
   * - Sorter order and conservation, one frame per cadence
     - Proved at 4 slots and 6 inputs, and for the framer, each at a stated
       depth
     - Full proofs (sorter depth 12, framer depth 16 and unbounded PDR, at
       the main and at the PUPPI tags)
     - ``make formal``
   * - Track claim, register commit, link receiver
     - Proved at small sizes
     - Full proofs (track claim at 4 objects and 8 tracks with k-induction
       depth 17, commit token over both settings ports at depth 3, receiver
       at every link size at depth 4), with reachability covers
     - ``make formal``
   * - Proved properties as concurrent assertions
     - Every property also written as concurrent SVA and run in Verilator
     - Every property, some of them in checkers bound into their units, each
       shown to fire on a deliberate fault in a copy
       (``test_assertion_faults``). The commit outputs of the register proof
       are checked where they change and, from the ports, where the rules
       require a change, ``COMMIT_BUSY`` only on ``STATUS`` reads. The jet
       chain's rules run as ``TakeInCone``, ``EverySlotOnce`` and the checks
       of its bound checker. The tau units carry checkers bound into the
       seeds unit, the chain and the framer (31 checks, among them the four
       rules of the tau proof), and every one of them fires on a deliberate
       fault in a copy
     - ``make formal``, ``make coverage``
   * - One-line RTL faults caught
     - 30 faults drawn across the units, half in control logic, each killed
       or proved equivalent, at most two waived
     - 152 faults, of which 139 killed, 10 proved equivalent by eqy (M09,
       M23, M26, M30, M37, M43, M77, M78, M117 and M131), 2 waived (M14,
       M31) and M137 neither killed nor proved, a known issue. M162 was
       drawn by the script from the lines of the capture unit's frame window
       and is killed. M153 and M154 (the capture taps of the jet and tau
       framers) left the table, because their lines went with the tap into
       the frame buffer, where M152 now faults the one tap line. The five
       newest (M157 to M161) were drawn by the script from the lines that the
       reset mends of the link buffer writes and the exchange output changed,
       four of them in control logic, and all five are killed. M06 (the reset
       value of a receiver's object valid bit) left the table, because that
       flop no longer has a reset. Before them, the 25 rows M132 to M156 were
       drawn by the script from the lines that the
       capture and playback added or changed, 16 of them in control logic.
       Of these, 24 are killed and M137 (the reset value of the trace bank of
       ``gpf_spy``) is equivalent by reasoning but not proved. Two of them,
       M132 and M146, were followed to lines that a fix moved or changed
       before their first run. Before them, the 14 (M118 to M131) were drawn
       by the script from the lines that the histograms added or changed, 8
       of them in control logic. Of these, 13 are killed and M131 (the reset
       value of the packer's vertex flag, read only with the slot flag reset
       beside it) is proved equivalent. Before them, 23 rows (M95 to M117)
       were drawn by the script from the lines that the tau lane and the
       resets added or changed, 13 of them in control logic. Of these, 22 are
       killed and M117 (the reset value of a cone slice's store flag, read
       only with the store strobe) is proved equivalent. Four reset values of
       the tau units first survived, and the assertions ``MarkersInSlot``,
       ``TakenOnlyValid`` and ``ReadBankFollowsWrite`` kill them
     - ``make mutants``
   * - Lint of the simulation and synthesis builds
     - Verilator ``-Wall`` and slang clean on each shipped build, every
       waiver with a reason, RTL formatted with Verible
     - Clean on both builds, two waivers with reasons, and every file of
       ``rtl/`` and every SystemVerilog file of ``dv/`` as Verible formats it
     - ``make lint``
   * - Elaboration
     - No latch, combinational loop, undriven or multiply driven net
     - None in ``gpf_top``
     - ``make elab``
   * - Reset crossings
     - No flop in the two stages in front of the exchange output group, the
       link and frame buffer register files or the link buffer flag flops is
       cleared by ``rst_ni`` at once, and ``rst_ni`` reaches none of these
       cells through logic alone. A first-stage flop reaches the cell through
       logic only, and a second-stage flop reaches a first-stage flop the
       same way. Exactly one first-stage flop of the group samples ``rst_ni``
     - None in ``gpf_top`` (``scripts/reset_crossing.tcl``). Before these
       stages took a synchronous clear, the check listed 37 second-stage
       registers for the group, and 16 first-stage and 91 second-stage
       registers for the buffers, counting each RTL variable as one register
     - ``make elab``
   * - Line and branch coverage
     - 90% of lines and branches, every exclusion with a reason (we hold 90%
       for each RTL file and 95% for the instance)
     - As in the coverage results above. Every jet, tau, histogram and
       capture unit is at 100% line and branch
     - ``make coverage``
   * - Functional cover points
     - Every point of the test plan reached
     - 221 of 221, among them each lane's drop, dropped flag and
       truncation, the two selections disagreeing both ways, every exchange
       case of the test plan, the jet cases, the tau cases, the histogram
       points and the 14 capture points below
     - ``make coverage``
   * - Histogram cases against the model
     - Each case of the test plan, every histogram read equal to the model's
       frozen bank
     - All 16 pytest items of ``test_top_hist.py`` pass. They are the first
       11 cases of the histogram table, ``hist_random_initial_state`` from
       random initial state and the 4 model-only runs of
       ``test_hist_edges_on_model``. ``hist_register_map``
       (``test_top_config``) passes too
     - ``make coverage``
   * - Frozen bank after every swap
     - Equal to the model, the bins of each histogram summing to the event
       count
     - Equal and summing in the closing readout of every top-level test that
       writes ``SWAP``
     - ``make coverage``
   * - Histograms of the 1,000-event run
     - Read back at the end of the run, equal to the model
     - ``jet_full_occupancy_1000`` passes with its closing readout equal to
       the model, the frozen event count equal to ``EVENTS`` and every
       histogram summing to it
     - ``make coverage``
   * - Histogram unit with saturated bins
     - Every output equal to the unit's own reference in every cycle
     - All 4 builds of ``test_hist`` pass (full size on the behavioural RAM
       and on the macro model, three histograms of eight bins, and 4-bit bins
       and event counts, where both saturate)
     - ``make coverage``
   * - Histogram proofs
     - 2 histograms of 4 bins, each depth stated
     - Proved by k-induction at depth 2 at 2 histograms (``hist_prove``), at
       8 (``hist_eight``) and at the closest record spacing with the wait
       bound waived (``hist_tight``), and the covers of ``hist_reach`` and
       ``hist_reach_tight`` reached
     - ``make formal``
   * - Histogram cover points
     - Every histogram point of the test plan reached
     - 20 of 20, counted among the 221 above
     - ``make coverage``
   * - Capture and playback cases
     - Every case of the test plan against the model, the six buffers and
       the status read back
     - All 24 cases of ``test_top_spy`` pass, with every read equal to the
       model and a floor of known words compared in each
     - ``make coverage``
   * - Capture and playback units at their ports
     - Every output equal to the unit test's own reference in every cycle
     - All 8 functions of ``test_spy`` pass, every link word and frame word
       read back
     - ``make coverage``
   * - Error capture in the 1,000-event run
     - Armed before the run, never fires, status read at its end
     - Still armed and busy, nothing marked
     - ``make coverage`` (``jet_full_occupancy_1000``)
   * - Capture and playback proof
     - 2 links, a 6-cycle cadence and 8-word frames, each depth stated
     - ``spy_prove`` proved by k-induction at depth 3, ``spy_reach`` reaches
       every cover by depth 40
     - ``make formal``
   * - Capture coverage and cover points
     - 100% line per unit, 90% branch, every point of the test plan
     - 100% line and branch in ``gpf_spy``, ``gpf_spy_link`` and
       ``gpf_regs_spy``, 14 of 14 capture points, counted among the 221
       above
     - ``make coverage``
   * - CI run time
     - About 30 minutes, about 10 for lint, test and elaboration, and at most
       40 minutes with 4 jobs on 8 cores
     - 57 min 8 s with the default ``JOBS=4`` on a clean clone with an
       empty HOME on an 8-core machine at revision 12f0728, with a layout of
       two threads beside it for its first 32 minutes. ``make coverage``
       took 35 min 0 s of pytest for 822 tests, with ``make mutants`` (3
       jobs) and ``make formal`` (2 jobs) beside it, and ``tau_bmc`` took
       44 min 15 s. The last run on an idle machine, at revision 3d3a542,
       took 49 min 10 s. Both miss the 40 minutes.
     - ``.ci/run``
   * - Synthesis, gate-level netlist and layouts
     - As in the layout notes
     - In the layout notes (``syn/README.rst``), each with its revision
     - ``make synth``, ``make gls``, ``make pnr BLOCK=<unit>``

The repeated full-occupancy runs of the single instance run 200 events, and
``jet_full_occupancy_1000`` and ``halo_full_occupancy_1000`` keep 1,000.

Planned work
------------

The later hardware work of the requirements follows the PUPPI candidate lane,
one feature at a time: halo exchange between neighbouring instances, a
seeded-cone jet and missing-HT stage on the serialized stream, a tau candidate
builder, per-region occupancy histograms readable over APB, and the link
capture and playback that a trigger chip needs at bring-up. All of them are
built and measured.

Known issues
------------

Each line is a weakness found by a test, a probe or by reasoning. A failing
test named here is marked ``xfail`` with the same reason and stays in the
suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Paths between units are budgeted, not timed
     - ``make synth`` times the instance with an ideal clock and no wire
       load. Each unit is laid out and timed on its own against the port
       budgets of the SDC (``make pnr BLOCK=<unit>``), and no assembled layout
       of the instance is made, so no run times a path from one unit's flop
       to another's through both clock trees and the wires between them, nor
       the instance ports through real wires.
   * - ``pstrb_i`` on reads is not checked
     - The AMBA APB protocol asks the requester to drive ``PSTRB`` low on
       reads. The block ignores ``pstrb_i`` on reads, and no assertion checks
       it, because a checker that stops on such reads would stop on accesses
       that the block answers correctly.
   * - Three outputs are not registered
     - ``commit_take_o`` of the cadence must act in the decision cycle, and
       ``prdata_o``/``pslverr_o`` of the register block answer in the APB
       access phase without wait states. The valid bits of the receive unit's
       ``obj_o`` are the AND of three locate flops, so the exchange path to the
       stores is as long as the link path.
   * - Model timing windows
     - The model returns no expectation for APB reads of a few status bits and
       counters within a few cycles of the change they report, because the
       specification gives no cycle for them. Tests read counters after the
       pipeline has drained.
   * - Output word timing under backpressure
     - The model predicts the drop decisions of each lane from that lane's
       observed transfers but not the cycle of each word while the lane is
       stalled. A lane whose pause was set at any time in a run (with
       ``set_out_pause`` and ``lane_always_ready=False``, or with
       ``set_pup_pause``, or with ``set_jet_pause``) has no latency check in
       that run.
   * - Waived fault M31
     - In the neutral pass, the reset value of the cut-stage photon flag is
       read only together with the cut-stage slot flag, which is reset in the
       same branch, so it differs from the original only in the first cycle
       after reset on a slot that carries no candidate. eqy does not prove
       it, neither with a partition per signal bit nor with one partition for
       the unit.
   * - Waived fault M14
     - In the vertex unit, ``active | first`` in place of ``active & first``
       differs only on stream slots after the first. The vertex input and the
       shadow are stable over the whole stream by contract, so no legal input
       tells the two apart.
   * - Faults proved equivalent
     - No test can catch ten faults, and eqy proves each equal to the
       original. They are M09, M23 (at the sorter's formal size), M26, M30,
       M37, M43, M77, M78, M117 and M131. In M37 the absolute value of a cone
       distance tests ``<= 0`` in place of ``< 0``, and the two branches
       agree at 0. In M43 the EM subtraction tests ``pt >= pt_em`` in place
       of ``pt > pt_em``, and both branches give 0 at equality. M77 and M78
       move the phi wrap and the sign test of the cone test at a value whose
       magnitude is the same either way. M117 and M131 are described in
       Measured results.
   * - Fault M56 written by hand
     - M56 sends band 3 to band 2's median and RMS in the weight unit.
       ``scripts/mutants.py`` has no operator for it, so it was written by
       hand together with ``puppi_four_bands``, the test it names, and not
       drawn. It counts among the rows and the killed faults of the table,
       but toward neither the control nor the arithmetic target. It shows
       that the four-band test tells the bands apart, not how well the suite
       catches a drawn fault.
   * - CI run time
     - The last ``.ci/run`` took 57 min 8 s with ``JOBS=4`` on 8 cores
       beside a layout (Measured results).
       The 40 minutes asked for and the half hour aimed at are therefore
       missed. The pytest session alone misses the ten minutes aimed at for
       lint, test and elaboration, and ``tau_bmc`` is the longest job beside
       it (Measured results). ``puppi_accuracy`` and the five
       ``puppi_range_*`` runs take about 19 minutes of worker time, and the
       ring test builds three instances in about 5 minutes. A machine with
       two cores of its own has not been timed.
   * - Accuracy at a small RMS
     - The accuracy target is claimed over the median and RMS ranges of the
       specification. It is met at the reset PUPPI registers
       (``puppi_accuracy``) and at the middle and the four edges of the range
       (``puppi_range_*``), where none of the 2,449 neutrals of each run
       misses 2/256 (``make coverage``). Below the range, alpha has a step of
       1/256, and divided by a small RMS it moves the weight by more: on
       random cones, 4 in 20,000 neutrals miss 2/256 at an RMS of 64 (0.25),
       21 at 32 and 26 at 16. At such an RMS few neutrals have a weight
       between 0 and 1, so the share over all neutrals says little there.
   * - Accuracy read inside the block
     - A neutral whose weighted pt rounds to 0 never reaches a frame, so the
       accuracy runs take every weight from ``gpf_weight_monitor``, bound to
       the output of ``gpf_puppi_weight``. The figures rest on that internal
       stream rather than on the ports. Each run fails unless the monitor saw
       exactly the model's events and neutrals, and unless every neutral word
       of a frame carries the monitored weight.
   * - Bands in the accuracy runs
     - The range runs write one median and one RMS to all four bands and
       place neutrals in bands 0, 1 and 2, and every neutral of
       ``puppi_accuracy`` falls in band 0. Four different settings are
       exercised only by ``puppi_four_bands``, with one set of pairs and 201
       to 607 neutrals per band (241 in band 3). A median of 1920 is not
       tried in band 3, and each edge of the range appears in one band only.
   * - PUPPI cone slice above the cell budget
     - The four ``gpf_puppi_cone`` slices synthesize to 34,838 to 35,109
       cells (``make synth`` at revision 97b6a4a), and the slice's layout
       has 34,875 (``make pnr`` at d2bc6c7), against the architecture's
       per-unit budget of about 30,000. In an earlier synthesis, at about
       34,800 cells per slice, the eight 512-entry reciprocal lookups took
       about 4,800 of them. The slice is laid out whole and meets every
       check.
   * - Region store above the cell budget
     - ``gpf_region_store`` synthesizes to 34,737 cells (``make synth`` at
       revision 97b6a4a), and its layout has 39,289 (``make pnr`` at
       252fe7e), against the architecture's per-unit budget of about
       30,000. It is laid out whole and meets every check.
   * - Time-zero clock edge in unit testbenches
     - With random initial values a unit testbench can see a clock edge at
       time 0 with ``rst_ni`` high. The linkers, the track claim and the link
       receiver guard their checks with ``GPF_CHECK_RESET``, and the other
       units rely on their testbenches holding reset first.
   * - Sampled values in generate loops
     - Verilator 5.052 keeps one past register for all iterations of a
       generate loop and feeds it from the first iteration. Inside a loop,
       ``$past``, ``$stable``, ``$rose`` and the left side of ``|=>``
       therefore read iteration 0 when their argument is declared in the
       loop, and the receiver's flag rule of parity 1 was checked against the
       rule of parity 0. The flag rules compare against registered copies
       for this reason (``test_assertion_faults``). Outside a loop, ``$past``
       of a combinational expression reads the value before the edge, as a
       registered copy does. Every sampled-value function in ``rtl/`` was
       compared with a registered copy in the unit tests of its unit and in
       ``test_top_backpressure``, and none sits in a loop. The design rules
       in the microarchitecture notes forbid one there, and no test reads
       the source for it. When a testbench writes an input in the same time
       step as a rising edge, as when a new cocotb test starts the clock,
       ``$past`` gives the value before the write while the flops take the
       new one.
   * - Proofs at reduced sizes and assumed contracts
     - The track claim is proved at 4 objects, 8 track slots, 4-bit
       positions and events 12 or more cycles apart, with the dR limit held
       over an event. The register proof leaves out the 48-cycle start
       spacing and applies reset only in the first cycle, so a reset in
       traffic is not proved there. The receiver proof assumes the cadence
       contract and admits crossing numbers above 3563.
   * - Commit rules partly restated in simulation
     - The register proof checks that ``commit_pending_o``, ``COMMIT_BUSY``
       and ``commit_now_o`` follow the commit rules in every cycle. The
       assertions of ``gpf_regs.sv`` check each change that happens, and
       ``gpf_regs_checks`` checks from the ports the changes that the rules
       call for (``CommitNowWhenIdle``, ``PendingAfterCommit``,
       ``BusyAfterCommit``, ``GuardedWriteAccepted``). ``COMMIT_BUSY`` has no
       port, so ``BusyAfterCommit`` sees it only on ``STATUS`` reads. A rise
       of the bit between two reads is caught only by the scoreboards of
       ``test_regs`` and of the top-level tests, which compare these outputs
       with the model in every cycle. The checker counts an event in flight
       from its ``evt_start_i`` to its ``frame_done_i``, so
       ``CommitNowWhenIdle`` relies on the framer to report every event once.
   * - Bound checkers read ports only
     - ``ObjectData`` takes the parity of the open event from
       ``hdr_accept_o`` and leaves a wrong accept to ``HeaderRule``.
       ``gpf_regs_checks`` restates the commit rules from the interface
       specification and ends a commit at ``frame_done_i`` with
       ``frame_commit_i``, so it relies on the framer to mark the token's
       frame. A checker is bound by module name and its ports by name, so a
       renamed port of ``gpf_regs`` or ``gpf_link_rx`` breaks every build of
       that unit until the checker follows.
   * - Cover points on unit internals
     - ``EpAtLimitInLinkRange`` and ``QualityAtMinimum`` are taken on the
       links that the EM claim step keeps, in the cycle the electron tags
       load. Neither requires the other tag condition, so
       ``QualityAtMinimum`` also counts a kept link whose E/p lies outside
       the tolerance. ``TrackSumSaturated`` counts a clip worked out in the
       cover module from the arbiter's sum before a pair and that pair's
       contributions, because the unclipped total is a local variable of the
       arbiter. Verilator merges the iterations of a generate loop into one
       count, and no cover point sits in a loop.
   * - Counter saturation by preload
     - ``counters_saturate`` deposits values near the 32-bit limit into three
       counter flops through cocotb, because traffic cannot reach the limit.
       The model's counter bank is replaced for that test so that the preload
       enters as one increment.
   * - Thin hold margins
     - The synthesized instance holds +0.3 ps at BC on an ideal clock
       (``make synth``), from the capture unit's link buffer read address to
       a register file. In the units' layouts that pin is a unit input held
       62 ps. After routing, the smallest hold slacks at BC are
       +2.8 ps in the jet chain and in the register block and +6.9 ps
       in the sorter (``make pnr``), each on a unit output timed against the
       neighbour clock. The register files have one typical view, so the
       macro paths of these margins are not timed at the real corners.
   * - One latency for every neighbour
     - A unit times its ports against a neighbour clock 125 ps behind the
       edge of ``clk_i``. The larger units reach their flops 93 to 285 ps
       after their clock pin, while the trees of the cadence, the word store
       and the link receiver are far shallower. These three need a hold
       margin of 20 ps in the repair to meet hold at their outputs, and the
       link receiver about 1,000 hold buffers (``config.mk``). The instance
       ports are timed from the clock pin of a flop of the instance instead,
       and the exchange inputs of ``gpf_halo_rx`` take the instance's 20 ps
       of hold against the neighbour clock, so the two agree only where that
       flop's tree is 125 ps deep. A unit sign-off therefore assumes when a
       neighbour launches and captures, and no run shows the real margin of
       a path between units or between instances.
   * - Unit layouts at several revisions
     - Each unit's figures come from ``make pnr`` at the revision named in the
       layout notes, from 79e83be to 97b6a4a. A unit keeps them while its
       synthesized RTL, the SDC and its effective configuration are
       unchanged, which we checked by the git history of ``rtl/`` and
       ``syn/``. The versions of the flow and its tools are not recorded.
   * - Second instances share a layout
     - The hadronic and electromagnetic link receivers, the second sorter and
       word store, three of the four cone slices and the plus side's exchange
       receive unit are not laid out on their own. The track and the muon
       link receivers and both framers are.
   * - Scripts above the aimed size
     - ``scripts/`` and the Tcl of ``syn/`` hold about 1,760 lines against the
       1,500 aimed at, of which the fault runner and the coverage reader take
       about 700.
   * - Register checker compares one settings port
     - ``ShadowAtCommit`` and ``EventConfigAtStart`` compare ``cfg_o`` with
       the content at the ``COMMIT`` write but not ``pup_cfg_o``. The register
       proof compares both, and the PUPPI settings are checked at every event
       through the frames of ``pup_thresholds_commit_mid_run``.
   * - Gate level on the synthesized netlist
     - ``make gls`` runs the synthesized netlist of the whole instance with
       zero delay, not the routed netlists of the units. The stream test
       sends six events (the first one locking and five checked) with every
       lane always ready and no APB write before its closing ``SWAP``. In
       the run on the netlist of revision 97b6a4a the frozen bank then held
       all 8 events that the run started (``EVENTS``). It runs outside CI.
   * - Reset-crossing enables checked by review
     - ``make elab`` checks that the only first-stage flops that sample
       ``rst_ni`` in front of the buffer writes are the six single-bit
       enables. That each of them blocks its write when cleared rests on
       review (microarchitecture, Reset crossings), not on a check.
   * - Proofs and the clear at a reset edge
     - The link receiver proof holds every reset for two cycles or more, as
       the specification asks, so it does not cover a reset of one cycle.
       The capture proof models its neighbouring units as clearing at once
       in reset, while they now clear at the next edge, so no proof covers a
       frame word or a mark that reaches the unit while ``rst_ni`` is low.
   * - No fanout limit
     - Neither the ASAP7 libraries nor the SDC set a maximum fanout, so the
       fanout check of ``make pnr`` has no limit to check and reports none.
   * - Opens inside a routed net
     - ``make pnr`` fails on a net with loads but no extracted parasitics and
       on router violations. It does not check that the extracted network of
       a net reaches every pin of that net.
   * - Exchange output in the first edges of a reset
     - The specification lets the output group take what the instance would
       have sent without the reset at the first rising edge after ``rst_ni``
       falls, and at the second edge either zero or the event being sent with
       whole objects taken before the fall. From the third edge the group is
       low. The testbench lowers ``rst_ni`` half a cycle away from the rising
       edges, and the environment of every top-level test requires the active
       bit, the crossing number and the lane valid bits to be zero from the
       value taken at the second edge until ``rst_ni`` rises. The tests
       therefore accept only the zero choice at the second edge. The value
       the group holds when ``rst_ni`` falls and the value it takes at the
       first edge are neither compared with the model nor required to be
       zero, so the first-edge rule is not checked, and the lane data are
       not checked in reset. In the ring tests each neighbour of the reset
       instance is compared with its own model on the group as it arrived,
       and the cut crossing must be flagged with objects of it stored.
   * - Exchange beats outside every event
     - No test sends lane beats before the first event of a lock or while the
       timer hunts with an enabled side, so the rule of the specification for
       them (ignored before the first event, discarded and counted after the
       close of an enabled event) is checked only by the unit test of the
       receive unit and the model tests.
   * - Exchange inputs from a testbench neighbour
     - The single-instance tests drive the input groups from a sender written
       in the testbench from the send rules, not from a second instance, and
       the model's send path is compared only with this instance's own output
       group. The ring test joins real instances.
   * - Exchange conservation on switched sides
     - Stored plus discarded against received is checked only for a side
       enabled in every event of the run. Runs that switch an enable rely on
       the model comparison of the counters.
   * - Reset net left out of the synthesis timing
     - ``make synth`` times the netlist before placement, when ``rst_ni``
       reaches every reset pin on one unbuffered net. Since the reset
       synchronizers and the flops with a synchronous clear take ``rst_ni``
       on a data pin, that net would fail setup by tens of ns there, so the
       timing before placement has a false path from ``rst_ni``. These paths
       are timed in each unit's layout once the net is buffered, against the
       port budget of a unit input, and at the instance they are budgeted
       like every other path between units.
   * - Store slot proof at a small capacity
     - ``store_slots`` proves the slot rule unbounded at a capacity of 4 with
       both banks. At 16 and 24 it passed in one-off runs, and at 32 it was
       not decided in 5 minutes, so the track store's size is covered by the
       simulations and the bound checker only.
   * - Two more register files in the store unit
     - The plan budgets the exchange without a new RAM. The exchange tracks of
       each side sit in a 64x64 register file of their own, because the macro
       takes one write a cycle and a cycle can bring a link track and a track
       of each side. A register array of 64 entries per side would add about
       8,000 flops to the unit.
   * - Register-file macros in one view
     - The macros have one typical timing view, read at both corners (design
       review L4).
   * - CORDIC iterated in one stage
     - The plan asks for a pipelined CORDIC. The jet sums unit runs its 12
       iterations in one stage, one per cycle, because a vector comes at most
       once every 48 cycles and the result is ready in the same cycle as from
       twelve stages. The sums unit synthesized to 18,261 cells with twelve
       stages and to 8,459 with one, in a synthesis run of the unit's own
       outside ``make synth``.
   * - Jet units over the plan's cell budget
     - The plan budgets about 16,000 cells for the jet chain and 7,000 for the
       sums unit. Their layouts have 28,259 and 9,038 cells (``make pnr``,
       layout notes), over both. Each element carries three stages of
       position and pt and its event's settings. Both stay under the
       architecture's per-unit budget of about 30,000 cells, which is not a
       requirement.
   * - Cone test proved in a task of its own
     - ``TakeInCone`` runs in simulation only, because the chain proof cuts
       the square registers and proves the cone test in ``jet_chain_cone``.
       The seeding rule runs in simulation as a shadow of the clustering in
       ``gpf_jet_chain_checks``, written from the specification. Its
       assertions (``ShadowJetValid``, ``ShadowJetSeed``, ``ShadowJetCount``,
       ``ShadowJetPt``, ``ShadowJetSaturated``, ``ShadowRecordJets``,
       ``ShadowUnclustered``, ``ShadowLostSeeds``) were each seen to fire on
       a deliberate fault in a copy of the chain, and four of these faults
       run in ``test_assertion_faults``. Their expected first failures were
       observed with the default seed of the chain's stimulus.
   * - Jet chain spacing met exactly
     - The chain needs events at least max(Slots + 2, 3 x NumPes) cycles
       apart, which is 48 in the instance, with no margin. The chain's
       checker asserts it (``TapEventsApart``).
   * - MHT clip out of reach from the ports
     - 46 candidates of at most 16,383 give HT and MHT of at most 753,618
       (reached by ``saturation_and_sums``), so the MHT clip at 1,048,575 and
       HT near 2^20 are reached only by ``test_jet_sums``.
   * - PUPPI frames of the long jet run
     - The PUPPI frames of ``jet_full_occupancy_1000`` hold about 34
       candidates. Only ``seed_then_join`` and ``back_to_back_occupancy``
       give the jet stage 46.
   * - Jet framer stall proof at the full frame is k-induction at depth 4
     - ``jet_framer_stall_full`` (cadence 48) and
       ``jet_framer_stall_full_tight`` (cadence 20) prove the stalled lane at
       the 20-word frame by k-induction at depth 4. The invariants that close
       the induction are also concurrent assertions of ``gpf_frame_buffer``
       (``ReadyLaneSkidEmpty``, ``ReadyLaneAvail``, ``ReadRegisterTag``,
       ``SkidFirstTag``, ``SkidSecondTag``, ``HeaderWaitingTag`` and
       ``TrailerWaitingTag``), so Verilator checks them in every simulation
       of both framers. In the macro build the buffer tags are read from the
       reference copy of ``gpf_ram_1r1w``, not from the macro array. The
       harness's grid conditions of the ready lane (valid exactly in the
       frame cycles, every strobe writes) have no RTL counterpart. The
       unbounded abc pdr proof ``jet_framer_stall`` runs at a 6-word frame.
       One abc pdr run at the full frame passed in 27 min and is not a task
       of ``make formal``.
   * - Tau chain proof is bounded
     - ``tau_bmc`` checks the seed and tau chains together at 3 elements and
       6 slots to depth 30, which covers the first event from its first tap
       slot to the chain's record (29 cycles) and three events started behind
       it, and no more. It cuts the square registers of the cone tests and
       assumes that pass 2 sees the far flag and dR2 that pass 1 saw for the
       same positions, which ``tau_cone`` justifies by proving the cone test
       equal to the specification's dR2. The replay delay is 12 there, the
       least the seeds unit accepts at 3 elements, against 49 in the
       instance. A full proof would need the state of both chains, the
       replay store and the record banks tied to the harness's table.
   * - Tau framer stall proof at 2 elements is k-induction
     - abc pdr did not decide ``tau_framer_stall`` at 2 elements in about 16
       minutes, so that task and the full-size stall tasks are k-induction
       at depth 4.
   * - Second tau bank not needed at the built timing
     - The plan gave the tau framer two banks (review T2) for a header near
       P + 416. At the built header of P + 381 the next event's first tau
       closes at event cycle 399, after the last read of the frame at 384, so
       a framer with one bank would give the same frames, and no test at the
       ports can fail on a fault that drops the second bank. The framer's
       assertions check that a bank is read whole and held while it is read.
   * - Tau units above the plan's budgets
     - The layouts give 12,920 cells for ``gpf_tau_seeds`` (plan about
       8,000, the eight cone tests take about 6,000), 18,408 for
       ``gpf_tau_chain`` (about 16,000) and 9,596 for ``gpf_tau_framer``
       (about 6,000, its two-bank tau register alone is 1,024 flops). Each is
       laid out whole and meets every check.
   * - Few isolated taus in the long run
     - ``jet_full_occupancy_1000`` carries 3,165 taus, of which only 10 are
       isolated, because every store is full. The isolation test is
       exercised by ``tau_isolation_at_cut``, ``tau_shared_isolation``, the
       tau unit tests and the cover points ``TauIsolated`` and
       ``TauNotIsolated``.
   * - Tau lane stalls only in its own tests
     - Only the cases of ``test_top_tau`` and the tau unit tests stall the
       tau lane. The older stall tests of the other lanes leave it ready.
   * - Default tau limits are not sums of two squares
     - No slot can lie exactly on the reset values of ``signal_dr2`` (525)
       and ``iso_dr2`` (8404), so ``tau_cone_limits`` sets 625 and 4225.
   * - Framer layout after a change of the descriptor layout only
     - The class counts moved the descriptor bits that ``gpf_framer`` reads,
       and its generic synthesis then differs by 39 of 22,330 cells with the
       same flops, so it was laid out again. The linkers, the cone slices
       and the vertex unit give the same cells as before and keep their
       figures.
   * - Saturated histogram value out of reach at the ports
     - The largest class count is 128 and the other values stop at 72, so no
       event at the ports gives 255. The RTL forms no saturation for the
       record and asserts instead that a class count never wraps
       (``ObjectsNoWrap`` in ``gpf_region_store``). The saturated value in
       the top bin at every width is tested only by ``bin_edges`` of
       ``test_hist``.
   * - Bin and event-count saturation at reduced widths only
     - A 32-bit bin or event count cannot saturate in a simulation, so the
       saturation case of ``test_hist`` runs only in the build with 4-bit
       bins and event counts. At the top level the sum of the bins is not
       checked for a histogram with a saturated bin, and no top-level test
       reaches one.
   * - A swap waits on closely spaced records
     - ``gpf_hist`` counts the record cycle as part of an update, so a record
       in the first cycle after an update (records 9 cycles apart, the least
       that the unit takes) keeps a waiting swap off for one more update, and
       such records in a row keep it off without limit. The instance gives
       one record per event, 48 cycles apart, so there the unit's
       ``pending_o`` is high for at most 9 cycles and ``HIST_STATUS.PENDING``,
       which adds the register block's request flop, for at most 10.
       ``hist_tight`` and ``gpf_hist_checks`` waive the wait bound for the
       rest of a wait that met such a record.
   * - Wait-bound waiver not run in simulation
     - The waiver branch of ``gpf_hist_checks`` (records
       ``NumHistograms + 1`` cycles apart) never runs in simulation, because
       ``test_hist`` spaces records 48 and 49 cycles apart and the instance
       48. It runs only in the ``hist_tight`` proof.
   * - Internal names in the sums test
     - ``test_jet_sums`` reads internal signals to show that the gain waits
       for free multiplier cycles, so it fails if they are renamed.
   * - Fault M137 neither killed nor proved
     - M137 sets the reset value of the trace bank flop of ``gpf_spy`` to 1.
       Every trace start writes that flop before the first trace write, so no
       port of the instance can differ. The unit drives the trace write
       address to its link units in every cycle, written or not, so the unit's
       ports do differ, and eqy's k-induction cannot rule out a running trace
       with a differing bank, which no reset reaches. The row is not waived,
       because two waivers stand. It is marked ``known`` in the table, which
       keeps it out of the failure count of ``make mutants``, until the
       project decides on it.
   * - Capture and playback proof at small sizes with an assumed neighbour
     - ``spy_prove`` runs two links, a 6-cycle cadence, 16-word buffers and
       8-word frames, and the harness plays the region store, the framers
       and the register block. It proves the spy's acceptance of a mark, not
       that a mark is made only for an armed event; that rule is checked in
       the region store's assertions and its unit test. The trace's bank and
       word and the ``LATE`` bit are not proved. ``CaptureDone`` was not shown
       firing on a fault of its own, because the planted fault of a late
       ``DONE`` left the bounded run undecided.
   * - Unpredicted words in the capture tests
     - The testbench records only transferred beats, so the data and the
       ``tuser`` and ``tlast`` flags of a port cycle without a transfer are
       unknown to the model, and words never written since power-up are too.
       The capture tests skip those words and assert a floor on the words
       compared instead.
   * - Playback of an unloaded bank not modelled
     - The model refuses to predict a played word it does not know, so no
       top-level test plays a bank it has not loaded, although the
       specification says that nothing hangs then.
