Verification
============

The block is verified against one transaction-level reference model, written
in Python from the interface specification by engineers who did not read the
RTL. The model takes what was observed on the input ports (every link transfer
with its cycle, every APB access with its cycle, and the output transfers) and
predicts every frame word, every drop decision, every counter and every APB
response it can know from the specification. Where the model and the RTL
disagree, the specification decides which one is fixed.

Independent checks run beside the model on every frame: the CRC through
``zlib.crc32``, the order through ``numpy.lexsort`` on pt and id, the tags and
zero fields, and conservation (emitted + truncated + suppressed = built).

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
       against a second, brute-force reference of the rules. Pure Python,
       seconds.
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
       builds), ``test_smoke_pkg``.
   * - Top level
     - ``dv/tests/top``: cocotbext-axi sources on the four links with cycle
       control, a cocotbext-axi sink as the serializer model with pause
       patterns, cocotbext-apb as master, the model and the independent checks
       on every run.
   * - Faults
     - ``make mutants``: one-line faults from ``dv/mutants/mutants.tsv``, each
       applied to a copy and run against its unit test.
   * - Formal
     - ``make formal``: SymbiYosys proves the sorter's order, conservation and
       drain at 4 slots and 6 inputs, and the framer's one frame per cadence,
       whole-or-nothing writes and lane stability at a 6-word frame. The
       tasks, depths and times are in ``formal/README.rst``. Each property is
       also a concurrent assertion that Verilator checks in every simulation.

Top-level test list
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it exercises
   * - ``full_occupancy_1000``
     - 1,000 full events back to back (32 tracks, 24, 16 and 4 clusters and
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
   * - ``shadow_write_refused_while_busy``
     - Shadow and COMMIT writes while COMMIT_BUSY, unmapped and read-only
       accesses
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
   * - ``full_physics_1000``
     - 1,000 full physics events (jets whose pions leave EM and hadronic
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
   * - ``puppi_full_occupancy``
     - 1,000 full events with partially weighted neutrals, bit-exact
   * - ``puppi_commit_mid_run``
     - ``weight_threshold``, a band's median and RMS, ``rmin_sq`` and
       ``r0_sq`` committed under traffic, bit-exact on the token's event

Cover points
------------

Each cover point names the test that reaches it. Functional coverage is not yet
collected by a tool. The coverage target joins CI once every unit is built.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Reached by
   * - Lock from reset, relock after misses, relock after early headers
     - ``test_cadence``, ``lock_loss_and_regain``, ``leading_link``
   * - Header lag 0 and 7 on every link
     - ``skewed_links``, ``test_link_rx``
   * - Every receiver flag on every link
     - ``test_link_rx``, the ``test_top_errors`` tests
   * - Object exactly on each side of each core and halo boundary
     - ``test_regionizer``, ``halo_edges``
   * - Halo across the phi wrap
     - ``test_regionizer``, ``phi_wrap``
   * - 0, 1, 46, 47 and 72 sorter inputs, ties at the cut
     - ``test_sorter``
   * - Frame dropped at W = 49, written at W = 48
     - ``test_framer``
   * - Commit with events in flight, idle commit, write refused while busy
     - ``test_regs``, ``commit_mid_run``, ``shadow_write_refused_while_busy``
   * - Counter saturation, clear meeting an increment
     - ``test_regs``, ``clear_meets_discarded_beat``
   * - Every suppression reason and id class
     - ``test_packer``
   * - Every candidate class emitted
     - ``full_physics_1000``
   * - Link ties, pairs exactly at the limit, a claim at equal dR squared
     - ``test_had_linker``, ``em_tie``, ``test_model_linking``
   * - Remainder exactly at the cut, saturated track sum, muon-claimed EM
       cluster giving a photon
     - ``test_vertex_arbiter``, ``resolution_cut``, ``muon_and_electron``
   * - No PV track in the cone, dR squared at both cone limits, largest sum,
       RMS 0, index 511 and 512, alpha at the median
     - ``test_puppi``

Planned work
------------

- Line, branch and cover-point coverage (``make coverage``).
- Placement and routing unit by unit (``make pnr``) with the gate-level check.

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
   * - Synthesis timing is pre-placement
     - ``make synth`` times the netlist with an ideal clock and no wire load.
       The real margin is known only after placement and routing.
   * - Two outputs are not registered
     - ``commit_take_o`` of the cadence must act in the decision cycle, and
       ``prdata_o``/``pslverr_o`` of the register block answer in the APB
       access phase without wait states.
   * - Model timing windows
     - The model returns no expectation for APB reads of a few status bits and
       counters within a few cycles of the change they report, because the
       specification gives no cycle for them. Tests read counters after the
       pipeline has drained.
   * - Output word timing under backpressure
     - The model predicts drop decisions from the observed transfers but not
       the cycle of each word while the lane is stalled.
   * - Waived fault M31
     - In the neutral pass, the reset value of the cut-stage photon flag is
       read only together with the cut-stage slot flag, which is reset in the
       same branch, so it differs from the original only in the first cycle
       after reset on a slot that carries no candidate. eqy cannot prove it,
       because its partitions cut the design at the matched slot flag.
   * - Waived fault M14
     - In the vertex unit, ``active | first`` in place of ``active & first``
       differs only on stream slots after the first. The vertex input and the
       shadow are stable over the whole stream by contract, so no legal input
       tells the two apart. Faults M09, M23 and M26 are proved equivalent by
       eqy instead (M23 at the sorter's formal size).
   * - Balance of the fault table
     - 17 of the 30 rows sit in control logic. The first 23 rows held 17
       control lines, and rows are only added, so the seven rows of the
       linkers, the arbiter and the PUPPI units were drawn from data lines
       only. Half and half needs 34 rows, above the 30 of the requirements.
   * - Accuracy at a small RMS
     - The accuracy target is met at the reset PUPPI registers (``puppi_accuracy``).
       Alpha has a step of 1/256, and divided by a small RMS it moves the
       weight by more: on random cones, 4 in 20,000 neutrals miss 2/256 at an
       RMS of 64 (0.25), 21 at 32 and 26 at 16.
   * - PUPPI cone slice above the cell budget
     - Each ``gpf_puppi_cone`` slice synthesizes to about 34,800 cells against
       the plan's 30,000. The eight 512-entry reciprocal lookups take about
       4,800 of them.
   * - Time-zero clock edge in unit testbenches
     - With random initial values a unit testbench can see a clock edge at
       time 0 with ``rst_ni`` high. The linkers guard their checks with
       ``GPF_CHECK_RESET``, and the other units rely on their testbenches
       holding reset first.
   * - Hold margin before clock tree
     - The hold slack at the fast corner is +1.3 ps on the synthesized netlist
       with an ideal clock, and 0.0 ps on the input ports that feed register-file
       macros when the arbiter and the weight unit are synthesized alone. The
       real figure comes with the clock tree.
