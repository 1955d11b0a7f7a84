Design review
=============

The plan was reviewed before any RTL by reviewers who had no part in it and saw
only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan later added the
cases S1 to S5. The plan for the linkers, the neutral pass and the PUPPI chain
was reviewed the same way before their RTL, which added N1 to N10, and the
plan of the PUPPI candidate lane added P1. Each row below names the fault,
how we fixed it and the test or run that would fail if it came back.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Full events back to back with two PUPPI lane sets: event k+2 rewrites a
       lane while event k's last neutrals still read it.
     - high
     - Three lane sets by event number mod 3, and the general copy rule (one
       copy per 48 cycles from first write to last read). The PV flags and the
       arbiter track copy follow it now.
     - ``test_vertex_arbiter`` (three events back to back with distinct
       tracks), ``test_top_jet`` ``jet_full_occupancy_1000`` (1,000 full
       physics events, every slot filled, every neutral weighted bit-exact on
       all three lanes), ``test_top_neutral`` ``full_physics`` (200 events),
       ``test_puppi`` (three lane sets in rotation).
   * - R2
     - A neutral hadron is issued before the last linked track reaches the
       subtraction, so its pt uses a partial sum.
     - high
     - The arbiter waits for final link results, forms the sums, then opens
       its window at event cycle 144.
     - ``test_vertex_arbiter`` (neutral pass with random links, late tracks
       included), ``test_top_neutral`` ``full_physics``,
       ``test_top_jet`` ``jet_full_occupancy_1000``
   * - R3
     - Variable header lag makes the latency vary, a leading link is lost, a
       header held through reset locks a wrong phase.
     - high
     - Input timing contract, lock on a leading header confirmed 48 cycles
       later, loss after four misses.
     - ``test_top_lock``, ``test_top_reset``, ``test_cadence``
   * - R4
     - One active copy per unit switched in one cycle mixes two settings in
       one event.
     - high
     - Commit token carried with the event, copies taken per stage, shadow
       frozen until the token leaves the framer.
     - ``test_top_config``, ``test_regs``
   * - R5
     - PUPPI with 32 lanes as one unit is too large to place and route.
     - medium
     - Split into a vertex unit, four cone slices and a weight unit.
     - The layout of one slice as its own block (``make pnr``)
   * - R6
     - Arbiter track copies and a 65-bit regionizer track bank exceed the
       4,096-bit limit on inferred memories.
     - medium
     - Addressed arrays over 4,096 bits use ``gpf_ram_1r1w``. A local track
       packs into 62 bits, and the link tracks of both banks share one 64x64
       register-file macro (the exchange tracks of each side have one of
       their own, in ``gpf_region_store``). The arbiter track copies, the
       candidate word store and the output buffer sit on 128x64 macros.
     - ``make synth``, whose synthesis step stops on an inferred memory
       above 4,096 bits
   * - R7
     - A muon event truncated on its header leaves no vertex, and a stale z0
       is used.
     - medium
     - Vertex valid bit cleared with the bank, z0 = 0 and a flag when missing.
     - ``test_top_errors``, ``test_regionizer``, ``test_top_xrand``
   * - R8
     - A second header in one window duplicates or restarts the store.
     - medium
     - One header per link per event; a later one is refused with its beats.
     - ``test_top_errors``, ``test_link_rx``
   * - S1
     - A charged pion that leaves a small EM cluster is subtracted there only,
       so its hadronic cluster becomes a spurious neutral hadron.
     - high
     - A non-electron track subtracts at most the EM cluster pt there, and
       the rest enters its hadronic cluster's sum. Electrons stay out of
       hadronic sums.
     - ``test_top_neutral`` ``charged_pion`` (20 GeV track, 2 GeV EM and 18
       GeV hadronic cluster: one charged hadron and no neutral, on the model
       and on the frame), ``test_model_linking``
   * - S2
     - Reset ends at phase 3 with the track header held and the other links
       lagging by 3. The timer locks 3 cycles late and the track link is lost
       for good.
     - high
     - A header is a lock candidate only after 8 header-free cycles on all
       links, never in the first 8 cycles after reset. Four events in a row
       with a header in phases 41 to 47 drop the lock.
     - ``test_top_lock``, ``test_cadence``
   * - S3
     - A link missing from the commit event never takes the new geometry.
     - medium
     - A link without a header by event cycle 12 of the token's event takes
       the geometry there.
     - ``test_top_config``, ``test_regionizer``
   * - S4
     - Losing the lock stops frames of events already in flight and cuts one
       frame short.
     - high
     - The phase counter keeps running while hunting. Events started before
       the loss finish and send their frames.
     - ``test_top_lock``, ``test_cadence``
   * - S5
     - A bit error in the confirming header's crossing number mislabels every
       later frame.
     - medium
     - The confirming header must carry the candidate's crossing number plus
       6. Otherwise it becomes the new candidate.
     - ``test_top_lock``, ``test_cadence``
   * - N1
     - ``res_k`` and the resolution tables load when the token's track slot 0
       passes (event cycle 66), but the cut is made in the window (144 to
       183), so the two events before the token are cut with its values.
     - high
     - The arbiter loads them when the token's neutral pipeline starts (event
       cycle 139), after the previous window has ended. An assertion checks
       that the shadow holds while a token waits.
     - ``test_vertex_arbiter`` (three token switches), ``test_top_neutral``
       ``linking_config_mid_run``
   * - N2
     - The weight unit loads median and RMS as the token's slot 0 enters, while
       the previous event's last neutrals are still in its pipeline, and a
       reciprocal started there corrupts them.
     - high
     - Median and reciprocal are kept as a next copy and switch when the
       token's slot reaches the stage that uses them. The token rule now
       names the using stage.
     - ``test_top_puppi`` (median and RMS rewritten under traffic),
       ``test_puppi``
   * - N3
     - Sums formed two tracks a cycle in event cycles 128 to 143 are final in
       144, one cycle after neutral slot 0 needs its remainder.
     - medium
     - Pairs are read from event cycle 125, so the sums are final in 143, and
       the neutral pipeline forms slot s from 140 + s.
     - ``test_vertex_arbiter``, ``test_top_neutral`` ``full_physics``,
       ``test_top_jet`` ``jet_full_occupancy_1000``
   * - N4
     - EM and muon links are held 48 cycles from 126 but read until 183, and
       the cluster read side is valid only in 65 to 97.
     - medium
     - EM links copied on the last pair. Cluster copies in two RAMs with three
       event sets, by the copy rule.
     - ``test_top_neutral`` ``full_physics`` and ``test_top_jet``
       ``jet_full_occupancy_1000`` (photons in every EM slot, tags on the last
       tracks)
   * - N5
     - After reset without a commit the reciprocal RMS is 0, and every neutral
       weight is 0.
     - medium
     - The reciprocals reset to the values of the reset RMS.
     - Every top-level test with neutrals runs at reset PUPPI registers
       (``test_top_neutral``)
   * - N6
     - ``inv`` reaches 2^16 for an RMS that is a power of two (the reset value
       512), ``alpha - median`` needs 17 signed bits and ``PROB`` reaches 256.
     - medium
     - The widths are stated in the specification and used in the RTL.
     - ``test_puppi`` (RMS powers of two, extreme medians), reset registers in
       every top-level test
   * - N7
     - A setting loaded at a unit's input is safe only if the previous event's
       last use comes within 8 cycles (cone limits, EM tag settings).
     - low
     - The cone loads its limits with the token's first neutral, and the EM
       linker forms its tag before the next event's slot 0.
     - ``test_top_neutral`` ``linking_config_mid_run``, ``test_top_puppi``
   * - N8
     - Whose charge gives mu+ or mu- is not stated.
     - low
     - The track's charge, in the specification.
     - ``test_model_linking``
   * - N9
     - The text called the probability index a rounded ratio, which it is
       not exactly.
     - low
     - The formula decides, and the text says it can be one less.
     - ``test_model_puppi``
   * - N10
     - The accuracy target depends on the registers: with the RMS far below
       its reset value more neutrals miss 2/256.
     - low
     - Measured on generated events at the reset PUPPI registers. The
       sensitivity is in the known issues.
     - ``test_top_puppi`` (accuracy run)
   * - P1
     - An event with two charged candidates off the PV under ``chs_enable`` 0
       and a neutral whose weight lies between ``pup_weight_threshold`` and
       ``weight_threshold``. The main stream suppresses 1 and the PUPPI
       stream 2. A second framer that differs only in its tags writes the
       main count into the PUPPI trailer and counter, so built 10 = emitted
       8 + truncated 0 + suppressed 1 fails there. The register block also
       assumes the frame-done and commit reports of one framer.
     - medium
     - The framer takes its suppressed count on a port of its own, which the
       packer drives for each stream. Only the main framer's reports drive
       the events in flight and the release of the shadow. The PUPPI
       framer's counter increments reach the register block on ports of
       their own, and ``FramesDoneTogether`` checks that both framers report
       in the same cycle.
     - ``test_top_pup`` ``pup_suppression_differs`` (main suppresses 1 and
       PUPPI 2, conservation on both frames and on both sets of counters),
       ``test_model_puppi_stream``, ``test_packer`` and ``test_framer`` (the
       count on its own port against a different one in the descriptor)

Slice port and layout partition
-------------------------------

Two later changes were reviewed the same way: the cone's slice number on the
port ``slice_i`` in place of a parameter, and the split of the instance into
blocks for the layout with one SDC and its port budgets. We read the RTL, the
SDC and the flow files against the requirements, the interface specification
and the microarchitecture notes. Netlists and placed databases of the layouts
in progress were copied and timed on their own with OpenSTA, and the block RTL
was elaborated with Yosys.

The slice port needs no fix. The change rewrites two expressions, the track
select (``trk_here``) and the PV index, and a Yosys SAT check shows both equal
to the old ones for every slice number from 0 to 3. The rest of the change is
the port, the tie-off in ``gpf_top`` and its assertions. It adds no flop, and
the tie-off is a constant, so reset behaviour and X sources are unchanged.
``test_puppi`` compares each slice's sum with the model, and it passes. At the
top level the weight unit only adds the four sums. A tie-off that repeats a
slice number would change weights that the full-occupancy frame tests compare
bit for bit, while an exchange of two slice numbers is harmless. The top-level
tests were not run for this review, and no such fault was planted there.

Every block output is driven by a flop, except ``prdata_o`` and ``pslverr_o``
of ``gpf_regs``, ``commit_take_o`` of the cadence and, since the link capture,
the source mux outputs (``rx_*``) of ``gpf_spy_link``, which the SDC gives
budgets of their own. For setup the block port budgets add up as stated
(block output by 20%, block input at 40%), the APB budgets at the block and at
the instance leave 10% for each wire crossing, and ``rst_ni`` has recovery and
removal checks from the resizer on and in the final timing, with no false path
or disabled arc anywhere in the flow. (The exchange later added one false path
to the timing of ``make synth`` before placement, from ``rst_ni``, whose
unbuffered net also feeds data pins of flops. The layout notes give its
reason.) No block input was found that cannot
reach its flops within its budget. ``gpf_pf_arbiter`` and ``gpf_regionizer``
were timed only after global placement, before the resizer buffers their
high-fanout nets. Since then every unit has been laid out on its own, and no
assembled layout times the paths between units. The faults below were open at
the time of the review.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Shown by
   * - L1
     - A block with negative hold slack at the slow corner, or negative setup
       slack at the fast corner, passes ``make pnr``. ``scripts/pnr.sh`` times
       setup (and recovery) only at WC and hold (and removal) only at BC, but
       the requirements ask for no negative setup or hold slack at both
       corners. The unchecked corner can be the tighter one. On the routed
       trial PE the hold slack is +10.5 ps at WC against +32.2 ps at BC.
     - medium
     - Time both checks at both corners and fail on any negative slack.
       Fixed (``scripts/sta.tcl`` and ``scripts/pnr_report.py``).
     - ``make pnr`` (``sta_<block>_WC.log`` holds only the setup result),
       ``scripts/sta.tcl`` at WC with the hold check
   * - L2
     - The routed timing passes when no path is constrained. With ``clk_i``
       misspelt in a copy of the SDC, ``scripts/sta.tcl`` on the routed trial
       PE prints a setup slack of 1.0e42 ps, which ``scripts/pnr_report.py``
       reads as met.
     - medium
     - Report unconstrained endpoints and a missing clock in ``sta.tcl``,
       and fail on either, or on a slack above the period. Fixed
       (``scripts/sta.tcl`` and ``scripts/pnr_report.py``).
     - ``scripts/sta.tcl`` with a broken copy of the SDC
   * - L3
     - A wire that drives only an output port is never counted as
       unannotated, because the check counts a net only when it has an input
       pin, and a port is not a pin. A block output wire without parasitics
       therefore passes.
     - low
     - Count a net that reaches a port as well. Fixed
       (``scripts/sta.tcl``).
     - ``scripts/sta.tcl`` (a port net of the trial PE has one pin, an
       output)
   * - L4
     - The register-file macros have one typical timing view (a fixed 218 ps
       clock-to-output and 50 ps setup and hold), and ``syn/config.mk`` reads
       it at both corners. Macro paths in ``gpf_regionizer``,
       ``gpf_pf_arbiter`` and the other units with a register file are timed
       at neither real corner.
     - low
     - The PDK has no other view. State it in the layout notes and the known
       issues. Open.
     - ``syn/config.mk`` (the macro libraries in both corner lists)
   * - L5
     - The interface specification gives no port timing, yet the SDC assumes
       inputs (with the deassertion of ``rst_ni``) arrive by 20% of the
       period, outputs are sampled from 40%, the APB read has 20% each way,
       and inputs hold for 2%. An integrator cannot check these from the
       specification.
     - medium
     - Add a port timing table to the interface specification with the
       figures of the SDC. Fixed (interface specification, Port timing).
     - Reading of the specification (Clock and reset, Ports)
   * - L6
     - ``prdata_o`` of ``gpf_regs`` also depends without a register on
       ``locked_i`` and ``expected_bx_i`` (the ``STATUS`` and ``EXPECTED_BX`` reads),
       a third unregistered path that the layout notes do not name. It gets
       the default input budget and the APB output budget, which leaves 30%
       of the period inside the block.
     - low
     - Name it in the layout notes. It is not the worst path of the placed
       block, so the SDC can stay. Fixed (layout notes, Constraints).
     - ``make pnr BLOCK=gpf_regs`` (report ``3_detailed_place.rpt``, worst
       path ``paddr_i`` to ``prdata_o`` at +272.6 ps)
   * - L7
     - ``make pnr`` reruns a step only when the RTL, the SDC or a library
       changed. After a change of ``syn/config.mk`` or ``unbuffered_reset.tcl``
       the old results stay, and the figures mix
       versions. The ``gpf_sorter`` layout in progress was floorplanned with
       the first ``unbuffered_reset.tcl``, so its floorplan report times
       recovery and removal, while that of ``gpf_puppi_cone`` does not.
     - low
     - Remove the block's results before a run, or make the flow files
       dependencies of the first step. Fixed (layout notes, Laying out a unit).
     - ``make pnr BLOCK=gpf_sorter`` (report ``2_floorplan_final.rpt``)
   * - L8
     - Hold between two units. Every unit output was signed off to change as
       early as the neighbour edge (minimum output delay 0), while every unit
       input was signed off as if it held 62 ps after that edge. A unit that
       launches at the edge into a unit whose input flop needs the 62 ps
       passes both layouts and misses hold at BC on the chip.
     - medium
     - Every unit output is held 62 ps past the neighbour edge (minimum
       output delay -2%), the assumption of the inputs. Holding the inputs
       for 0 ps instead was tried first and left the arbiter's input flops,
       behind a clock tree far deeper than the neighbour clock, 175 ps short,
       more than the resizer could buffer. The hold repair aims 30 ps past
       zero, or 20 ps in the three units with the shallowest clock trees.
       Every unit is laid out again.
     - ``make pnr BLOCK=<unit>`` of every unit (``syn/constraints.sdc``)
   * - L9
     - The link ports reached ``gpf_spy_link`` at 20% of the period, as at
       the instance pins, and its source mux outputs were due at 40%, when
       ``gpf_link_rx`` takes its inputs, so the two wire hops from the
       instance pin to the mux and from the mux to the receiver had no time.
     - medium
     - The path is split into 20% to the instance pin, 10% per wire hop, 20%
       for the mux and 40% for the receiver's input logic.
     - ``make pnr BLOCK=gpf_spy_link`` and ``make pnr BLOCK=gpf_link_rx``
   * - L10
     - The exchange groups were timed as instance ports, input valid by
       625 ps and output valid by 1,250 ps, with inputs held for 62 ps and
       outputs for 0 ps, yet one instance's output group is wired straight to
       its neighbours' input groups. The figures contradict each other by
       625 ps before any wire, and a register between the instances is
       excluded because a neighbour 4 cycles late already opens a side at
       P + 8, the last cycle that does.
     - medium
     - A budget of their own, output valid by 1,000 ps and input due at
       1,500 ps, both held for 20 ps, with 40% left in ``gpf_halo_rx`` (Port
       timing in the interface specification). ``gpf_halo_rx`` is laid out
       against the same 20 ps of input hold, not the 62 ps of other unit
       inputs, which the instance does not promise. Holding both for 0 ps was
       tried first, and ``make synth`` showed the receiving flops 9.1 ps
       short.
     - ``make pnr BLOCK=gpf_regionizer``, ``make pnr BLOCK=gpf_halo_rx`` and
       ``make synth`` (``syn/constraints.sdc``)

Halo exchange
-------------

The plan for the halo exchange between neighbouring instances was reviewed in
the same way before its RTL, which added H1 to H6. H7 was found later, in the
reset of the output group. The test names are those of the single-instance
halo tests (``test_top_halo``) and of the three-instance ring
(``test_top_ring``).

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The first plan sent with a delay of 3 cycles and let one instance run
       up to 8 cycles behind the other. A lag seen from one instance of a
       pair is a lead seen from the other, so the active bit of one of them
       always rises outside its neighbour's window and that side never takes
       the marker.
     - high
     - A contract that is the same in both directions: phase 0 of neighbours
       within 4 cycles, a send delay of 4, and a receive window at phases 0
       to 8.
     - ``test_top_halo`` ``halo_active_rise`` (a rise at phases 0 and 8 opens
       the side, a rise at phase 9 or one cycle before phase 0 flags it, on
       each side)
   * - H2
     - With no skew, objects of the neighbour's event k+1 reach the port while
       the side's event k is still open, and objects of crossing k+1 are
       stored in event k.
     - high
     - The active bit is high for exactly 40 cycles from the sender's phase
       4, only beats taken by phase 39 are sent, and the side closes on the
       fall or at phase 48 at the latest.
     - ``test_top_halo`` ``halo_back_to_back_full`` (full events back to
       back with the exchange on, and one side disabled by a commit at event
       k+1)
   * - H3
     - A commit changes the geometry. A link takes it with its header at
       phase 7, but the halo clusters of a leading neighbour arrive at phases
       1 to 7 and would be located with the old geometry. With the hadronic
       link missing they would have no geometry at all.
     - high
     - The receive unit takes the event's geometry at phase 0 with the
       commit token, and the links apply the receive enables together with
       the geometry they take at their header.
     - ``test_top_halo`` ``halo_geometry_mid_run`` (geometry and enables
       rewritten during traffic with a leading neighbour, and events without
       a hadronic header)
   * - H4
     - With stores filled in arrival order, exchange muons that arrive before
       the core muons fill the 4-entry store and push out a core muon. Its
       track then leaves as a charged hadron.
     - high
     - Link objects fill a store from slot 0 and exchange objects from the
       top. Where the two ends meet, a link object takes the slot and the
       exchange object is discarded.
     - ``test_top_halo`` ``halo_store_ends_meet`` (a full muon store with the
       core muons after the exchange muons, and the two ends of the track
       store meeting), ``test_top_halo`` ``halo_full_occupancy_1000``, the
       store slot proof (``make formal``, ``store_slots_prove``)
   * - H5
     - A tie in dR squared between a core cluster and a halo cluster goes to
       the lower slot. The slots differ between an instance fed by the links
       and one fed by the exchange, so the planned physics comparison would
       fail on a correct design.
     - medium
     - The physics comparison leaves out every event with a tie that involves
       an exchange object, and every event with a store past its capacity.
     - ``test_top_ring`` ``ring_middle_lags_by_4`` and
       ``ring_middle_leads_by_4`` (the physics comparison of the ring)
   * - H6
     - A neighbour reset in mid-event silently loses the rest of its objects.
       Its output group also falls asynchronously, between the clock edges of
       the receiving instance.
     - medium
     - An active bit that falls fewer than 40 cycles after its rise flags the
       side and counts it. The output group is reset synchronously through
       the reset synchronizer wrapper.
     - ``test_top_ring`` ``ring_neighbour_reset_mid_event``,
       ``test_top_halo`` ``halo_active_cut_short``
   * - H7
     - ``rst_ni`` falls just before the edge that ends cycle ``P + 42`` of an
       event being sent. The output register is cleared only by the
       synchronized reset, so at that edge it still loads its inputs, which
       ``rst_ni`` clears through the send tap, the geometry and the link
       receivers, each at its own time and with no timing check. A lane can
       be taken valid with part of its word cleared. The neighbour sees a
       whole 40-cycle event, raises no flag and stores the corrupt object.

       Or ``rst_ni`` falls inside the setup and hold window of the edge that
       ends cycle ``P + 41``, while an object taken at phase 39 is due on the
       group in ``P + 43``. ``live_q`` can still take ``rst_ni`` high while
       the receiver's ``obj_valid_o`` already takes the cleared ``kept``,
       formed from ``stage_b_valid_q``, ``open_q``, ``count_q`` and
       ``beat_q``, which were all cleared at once. The group carries 40
       active cycles without the object and the neighbour raises no flag.
       The same clear can add a beat past the announced count.
     - high
     - No flop of the two stages in front of the output register is cleared
       by ``rst_ni`` at once. The send tap and the first-stage geometry are
       reset through synchronizers and the receivers' object register has no
       reset. The receivers' stage B, open event and ``hdr_accept_o``, the
       cadence's ``evt_start_o``, ``close_o`` and ``close_parity_o``, the
       regionizer's ``commit_q``, ``settle_q`` and ``hdr_seen_q``, and the
       settings and ``commit_now_q`` of the register block take a
       synchronous clear. A flop that samples ``rst_ni`` clears the active
       bit, and with it the group, one edge later. The group is low from the
       third edge after ``rst_ni`` falls and before that carries what would
       have been sent without the reset.
     - ``make elab`` (``scripts/reset_crossing.tcl``: no flop of the two
       stages in front of the output group of ``gpf_top`` is cleared by
       ``rst_ni`` at once, and exactly one first-stage flop samples
       ``rst_ni``). On the RTL before the synchronous clears it listed 37
       second-stage registers of the group (106 flop cells, one per struct
       field): ``stage_b_valid_q``, ``stage_b_user_q``, ``open_q``,
       ``open_parity_q``, ``count_q``, ``beat_q`` and ``hdr_accept_o`` of
       the four link receivers, ``evt_start_o``, ``close_o`` and
       ``close_parity_o`` of the cadence, ``commit_q``, ``settle_q`` and
       ``hdr_seen_q`` of the regionizer, and ``cfg_q``, ``halo_cfg_q`` and
       ``commit_now_q`` of the register block. ``test_top_halo``
       ``halo_reset_mid_traffic`` and ``test_top_ring``
       ``ring_neighbour_reset_mid_event`` cover the edges at which the group
       goes low

Seeded-cone jets and missing HT
-------------------------------

The plan for the jet lane was reviewed in the same way before its RTL, which
added J1 to J4. The test names are those of the jet lane's top-level tests
(``test_top_jet``).

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - A seed element with two stages puts the squares, the sum, the compare,
       the take and the pt add in one stage, about 3.2 to 3.7 ns at the slow
       corner. A third stage breaks the planned forward of a new seed: a
       candidate seeds element 0 in its third stage while the next candidate,
       0.1 away, was already compared with the empty element, so two jets sit
       0.1 apart.
     - high
     - Seeding is decided in the element's first stage from its empty flag,
       the slot's valid bit and the seed threshold, so the seed is stored
       before the next candidate's differences are formed. The cone test
       takes three stages.
     - ``test_top_jet`` ``seed_then_join`` (two candidates on consecutive
       slots within one cone with the element empty, and one jet of 46
       constituents), the chain proof (``make formal``, ``jet_chain_prove``),
       the layout of ``gpf_jet_chain``
   * - J2
     - With the jet header after the next event's first closes, a framer that
       reads the elements' outputs writes event k+1's jet 0 into frame k.
     - medium
     - The sums unit writes each jet into a jet store as it closes, and the
       framer's words come from the store. The store has two banks by event
       parity, because a single bank is rewritten by the next event's element
       0 in event cycle 350, before the frame reads its jet 0.
     - ``test_top_jet`` ``back_to_back_occupancy`` (16-jet events back to
       back), ``jet_full_occupancy_1000``
   * - J3
     - A 40-word buffer in flops with a 40-to-1 read multiplexer and a cosine
       and sine table over 1,440 phi values do not fit the first cell budget.
     - low
     - The jet buffer and the jet store go on 64x64 register-file macros, and
       the table is a quarter wave of 361 entries read once for the cosine and
       once for the sine.
     - ``make synth`` and the layouts of ``gpf_jet_sums`` and
       ``gpf_jet_framer``
   * - J4
     - The serializer holds the main lane, so main frame k-1 is dropped and
       main frame k sets its dropped flag. A jet header that copies the main
       frame's flags then changes with backpressure on another lane.
     - medium
     - The jet header carries the event flags of the PUPPI header (link
       flags, vertex missing, exchange sides) and its own dropped flag, never
       another lane's.
     - ``test_top_jet`` ``main_lane_stalls_jet_unaffected``,
       ``all_lanes_stall``, ``jet_lane_stalls_drop_frames``

Tau candidates
--------------

The plan for the tau lane was reviewed in the same way before its RTL, with
the replay delay at 48, which added T1 to T5. The test names are those of the
tau lane's top-level tests (``test_top_tau``) and its unit test
(``test_tau_chain``).

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The confirming event after a reset or a relock holds one h+ of 30 GeV.
       Seed element 0 takes it and clears at its last slot, but a tau element
       that loads its seed only when an earlier pass 2 ends has none, so the
       event builds no tau and nothing flags it.
     - high
     - Each tau element has a holding register that its seed element writes
       at its own last slot. The working seed is the holding register while
       pass 2's first slot passes the element, and is loaded from it there.
     - ``test_top_tau`` ``tau_first_events_after_reset_and_relock`` (the first
       event after a reset and the first after a relock, each with taus)
   * - T2
     - With one tau register and the header near its ceiling of P + 416,
       event k+1's tau 0 is written before the framer has read event k's taus,
       so taus 0 to 6 of event k are overwritten.
     - medium
     - The tau register of the framer has two banks by event parity, as the
       jet store has.
     - ``test_top_tau`` ``tau_back_to_back`` (8-tau events back to back and an
       8-tau event after an empty one), the framer's ``ReadBankHeld``
       assertion
   * - T3
     - The cone stage of a tau element adds the squares, compares with two
       limits and adds pt into two saturating sums, three dependent carry
       chains in one 3.125 ns stage.
     - low
     - No change to the stage split. The signal and isolation sums are formed
       beside the compares and selected by them.
     - ``make pnr BLOCK=gpf_tau_chain`` at both corners
   * - T4
     - A tap word is 64 bits, so a word with its valid bit does not fit the
       64-bit replay macro.
     - low
     - The replay store keeps pt, eta, phi and id (40 bits) with the valid
       bit.
     - Every top-level test (tau frames bit-exact), ``test_tau_chain``
   * - T5
     - A 20-word buffer in flops, a tau register of 512 flops and a 64-bit CRC
       take about 6,000 cells, over the framer's first budget of 4,000.
     - low
     - The tau buffer goes on a 64x64 register-file macro, and the framer is
       budgeted at about 6,000 cells.
     - ``make synth`` cell count and ``make pnr BLOCK=gpf_tau_framer``

The reviewer also found that the seed always joins its own tau, that the
replay banks do not conflict for any delay below 96, that the seeds are final
in time from a delay of 47 and that one multiplier serves every tau. The RTL
registers the seed hand-over, which puts the delay at 49.

Occupancy histograms
--------------------

One reviewer who had no part in the plan worked the histogram cases through
the requirements and the plan. The three faults found are O1 to O3. The test
names are those of the histogram cases (``test_top_hist``) and of the unit
test of ``gpf_hist`` (``test_hist``).

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - A full event builds 72 candidates and suppresses 6 on the main lane.
       At a reset width of 1 its 66 survivors land in the top bin (62 and up),
       so nearly every event of a full-occupancy run falls in one bin of both
       survivor histograms. At width 0 the vertex count puts 31 and 32
       together.
     - medium
     - The reset widths put the largest value of every quantity below the top
       bin: width 1 for the tracks and the PV charged candidates, width 2 for
       the built count and both survivor counts, and width 0 for the
       hadronic, EM and muon counts (``HIST_WIDTHS`` 0x6A01).
     - ``test_top_hist`` ``hist_full_occupancy_reset_widths`` (events of 72
       built candidates with every class store at capacity, read back at the
       reset widths with no count in any top bin)
   * - O2
     - With values saturated at 127, width 3 never reaches bins 16 to 31,
       and a saturated track count lands in bin 15 beside 120 to 126, against
       the rule that the top bin holds every value from 31 << w up.
     - low
     - Every value is 8 bits and saturates at 255, and the top bin takes
       every value from 31 << w up, so the saturated value lands in the top
       bin at every width. No value above 128 can be formed, so the RTL
       asserts that a class count never wraps (``ObjectsNoWrap``) rather than
       saturating it.
     - ``test_top_hist`` ``hist_bin_edges_widths_0`` to
       ``hist_bin_edges_widths_3`` (values on every bin edge and in the top
       bin at each width), ``test_hist`` ``bin_edges`` (255 at every width)
       and ``saturation`` (bins and event counts saturating at 4 bits)
   * - O3
     - Software starts clean with two ``SWAP`` writes in a row. When the first
       request waits for an update, the second is absorbed by it, one swap is
       made and the frozen bank holds the events from before the first write.
     - low
     - Software waits for ``HIST_STATUS.PENDING`` to clear before the second
       swap of a clean start, and the specification says so (Occupancy
       histograms, Swap).
     - ``test_top_hist`` ``hist_absorbed_requests_and_clean_start`` (requests
       absorbed while one waits, a request in the swap cycle, and the clean
       start begun inside an update)

Link capture and playback
-------------------------

One reviewer who had no part in the plan worked the capture and playback
cases through the requirements and the plan, cycle by cycle. The five faults
found are C1 to C5. C6 was found later, in the reset of the capture buffers.
The test names are those of the top-level cases (``test_top_spy``) and of the
unit test of ``gpf_spy`` with its link units (``test_spy``).

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Next-event mode is armed during cadence k-1 and takes effect at phase
       0 of event k. The first swap after that is event k-1's, at phase 19
       of event k. It finds the unit armed and marks k-1, whose bank was never
       traced under this arm, so the status pairs a stale trace with k-1's
       frames.
     - high
     - Every event that starts while the capture is armed carries an armed
       bit from its phase 0, and the swap evaluates the trigger only for an
       event that carries it. The region store keeps the bit per parity.
     - ``test_top_spy`` ``arm_before_flagged_event`` and ``arm_every_cycle``,
       ``test_spy`` ``arm_to_event``, ``test_regionizer`` ``capture_mark``
   * - C2
     - Error mode marks an event with no header on any link. If its frames
       did not come, done would never be set, and after an abort the unit
       would stay busy and refuse every later arm until reset. A busy bound
       of 330 cycles is also shorter than the span from the mark to the tau
       frame.
     - medium
     - The capture ends at a fixed count after the mark, in ``P + 389``, the
       cycle after the tau frame's last write. It never waits for a frame,
       and a per-lane bit shows which frames landed. After an abort in cycle
       ``C`` the unit stays busy until ``C + 322``, the end count after the
       latest mark the abort can follow.
     - ``test_top_spy`` ``lock_lost_after_mark`` and ``abort_and_rearm``,
       ``test_spy`` ``lock_loss`` and ``abort_around_mark``
   * - C3
     - Crossing mode is armed for a crossing that has not come, so the trace
       writes every link buffer every cycle. Software loads link 0 for a
       later playback, and its high-half write meets a trace write on the one
       write port. Either write is lost, or ``pready_o`` is held low for as
       long as the trace runs, and the abort that would end it cannot be
       written.
     - high
     - A link buffer write while a trace can be written (``ARMED``) or while
       playback is on is refused with ``pslverr_o`` and counted, so an APB
       access never waits on the trace. The link unit asserts that the two
       writes never meet.
     - ``test_top_spy`` ``link_write_refused_while_armed`` and
       ``refused_buffer_accesses``, ``test_regs`` ``spy_refusals``, the
       proof ``spy`` (no trace and APB write on one port)
   * - C4
     - A track header at phase 7 announces 32 objects and 45 follow, with
       ``tlast`` at phase 52, and error mode captures the event. A 48-word
       bank keeps 40 objects and no ``tlast``, so its replay is truncated too
       and its frames differ from the captured ones.
     - medium
     - The trace stops at the mark, after phase 65, so the other bank keeps
       phases 48 to 65 and the receivers' whole window of the event. ``LATE``
       tells of a beat of the event after phase 47, and exact replay is
       claimed only for a capture without one.
     - ``test_top_spy`` ``late_beats_both_banks`` and
       ``capture_then_replay``, ``test_spy`` ``event_capture``
   * - C5
     - Immediate mode is meant for links that the timer cannot lock on. With
       beats that never carry ``tuser`` the timer has no phase 0, the arm
       waits for one, nothing is traced, and the unit stays armed until an
       abort.
     - medium
     - Immediate mode records the 48 port cycles after the arm, whatever the
       timer state.
     - ``test_top_spy`` ``capture_immediate_hunting``, ``test_spy``
       ``immediate_capture``
   * - C6
     - A trace or frame word whose write edge meets the fall of ``rst_ni``.
       Its enable is cleared at once (``trace_write_q`` of ``gpf_spy`` for
       the trace, and for the frames the framers' ``spy_q`` with
       ``marked_q``, ``busy_q`` and ``aborted_q`` of ``gpf_spy``), so the
       register file can take part of the word.
     - high
     - No flop of the two stages in front of a link or frame buffer register
       file or a link flag flop is cleared by ``rst_ni`` at once. The only
       first-stage flops that take a synchronous clear are single-bit write
       enables: the trace write, one frame window flop (marked, busy and not
       aborted) and the valid bit of each framer's capture tap, whose index
       and word have no reset. So a word is written whole at its own word or
       not at all, and none is written from the third edge after ``rst_ni``
       falls.
     - ``make elab`` (``scripts/reset_crossing.tcl``). On the RTL before the
       synchronous clears it listed 16 first-stage registers (28 flop cells)
       and 91 second-stage registers (211 flop cells) cleared at once in
       front of the buffers, and it fails when a first-stage flop of a
       buffer write other than the six enables samples ``rst_ni``. That each
       enable blocks its write when cleared is left to review
