# Giulianova-PFC

Giulianova-PFC is one instance of a level-1 trigger correlator. Every 48 cycles
of a 320 MHz clock it takes one detector region on four 64-bit AXI4-Stream
links, links tracks to calorimeter clusters and muons, builds up to 72
particle-flow candidates, weights the neutral ones with PUPPI, sorts them by pt
and ships the best 46 as one 48-word CRC-protected frame on an AXI4-Stream
lane. A second lane carries a frame of the region's PUPPI candidates, selected
and sorted on its own. Both lanes have a fixed latency of 256 cycles. A third
lane carries the seeded-cone jets of the PUPPI stream with the event's HT and
missing HT, at a fixed 364 cycles, and a fourth lane carries the hadronic tau
candidates of the same stream, at a fixed 381 cycles. Instances on neighbouring
phi regions of the same crossing can pass each other the objects of their phi
halo on a halo exchange. An APB4 port holds the registers, tables and counters.

```
 halo_minus ► halo_rx ─┐ (window, locate)
 halo_plus ─► halo_rx ─┤                        halo out ◄─ send tap (phi edge band, 4 cycles after the link port)
                       ▼                          ▲
 tracks ───► link_rx ─┐                        ┌─► puppi_vertex ─────────► puppi_cone x4 ─┐                    main keys
 hadronic ─► link_rx ─┤                        │   (3 PV sets)             (3 lane sets)   │              ┌─► sorter ──────► framer ─► out lane
 em ───────► link_rx ─┼─► regionizer ─ track ──┼─► had_linker ─┐                          ▼              │   cand_store ──┘ (2-frame buffer)
 muon+vtx ─► link_rx ─┘   (2 banks)    stream  ├─► em_linker ──┼─► pf_arbiter ──────► puppi_weight ─► packer
                ▲                              └─► mu_linker ──┘   (sums, 2 lanes)                       │   PUPPI keys
             cadence          regs: APB4, shadow copies, commit token, counters ─► every unit            └─► sorter ──────► framer ─► pup lane
                                                                                                             cand_store ──┘ (2-frame buffer)
                                                                                                                              │ slot tap
                                                                          jet lane ◄─ jet_framer ◄─ jet_sums ◄─── jet_chain ◄─┤
                                                                                   (2-frame buffer) (HT, MHT,   (16 seed      │
                                                                                                     CORDIC)     elements)    │
                                                    tau_seeds (8 seed elements, pass 1) ◄────────────────────────────────────┘
                                                     │ seeds        │ replay store (2 banks, slots again 49 cycles later)
                                                     ▼              ▼
                                      tau lane ◄─ tau_framer ◄─ tau_chain (8 tau elements, pass 2)
                                               (isolation, 2-frame buffer)
```

## Features

The full data path runs at real sizes with every candidate class: charged
hadrons, electrons, muons, neutral hadrons and photons.

- Cadence timer that finds the 48-cycle grid by itself, confirms it with the
  crossing number, and drops and regains the lock without losing events in
  flight.
- Link receivers with framing, crossing-number check, truncated, overlong,
  missing and second-header handling, per-event flags and counters. The links
  never stall after reset.
- Regionizer with global-to-local coordinates, phi wrap at plus or minus pi,
  half-open core and halo tests, two banks and per-link geometry commit.
- Hadronic linker as a 24-PE systolic array, one track a cycle, best cluster by
  dR squared. EM and muon linkers with 16 and 4 object PEs and a pipelined
  claim network, electron tagging by quality and E/p.
- Particle-flow arbiter with track sums two tracks a cycle, EM subtraction,
  resolution tables and neutral hadrons and photons on a second lane.
- Vertex association per eta band, PUPPI cone sums over all 32 track lanes in
  four slices, alpha through a log table, the chi-squared probability and the
  weighted pt, with no divider in the data path.
- Packer with rounding, saturation and zero suppression by pt class, vertex
  and PUPPI weight, and a second selection for the PUPPI lane (PV charged
  candidates and neutrals above their own weight threshold, with thresholds
  per class of their own).
- Two-lane insertion sorter into 46 slots, ordered by pt, id and input index.
  It moves 24-bit keys only, and the candidate words wait in a store until the
  framer reads them in key order.
- Framer with CRC-32 (as zlib computes it), idle fill and a two-frame output
  buffer that drops whole frames under long backpressure, flagged and counted.
- PUPPI candidate lane with its own sorter, word store and framer (tags 0xC3
  and 0x3C). Each lane decides its own drops, so backpressure on one lane
  never touches the other.
- Halo exchange with the two neighbouring instances: an output group that
  sends the link objects of the phi core's edge bands four cycles after their
  link beat, one receive unit per side with a window check, its own locate
  stages and flags in both frame headers, and class stores that take link
  objects from the bottom and exchange objects from the top, so a region's own
  objects are never pushed out by its neighbours'. With the exchange off the
  instance is bit for bit what it was without it.
- Jet lane (tags 0x96 and 0x69): a chain of 16 seed elements on the PUPPI
  framer's slot tap finds seeded-cone jets in one pass over the pt-ordered
  stream, each element deciding a seed in its first stage and the cone test
  in three. A sums unit keeps the jets in a two-bank store, forms HT and the
  MHT vector from a quarter-wave table, and takes the MHT magnitude and phi
  from a CORDIC, with no divider or square root. A 20-word frame per event
  leaves at phase 0 plus 364 through its own two-frame buffer, and a dropped
  PUPPI frame still gives its jets.
- Tau lane (tags 0xE1 and 0x1E): a chain of 8 seed elements on the same tap
  takes charged hadrons over the seed threshold as seeds, blocking those in an
  earlier seed's signal cone, while a replay store keeps the slots. The slots
  pass again 49 cycles later through 8 tau elements, each loaded with its seed
  through a holding register, which take signal members of higher pt than
  their seed and sum the isolation of every other slot in their isolation
  cone. All three chains share one three-stage cone test. The framer forms
  the decay mode and the relative isolation with one shared multiplier, keeps
  the taus in two banks and sends a 10-word frame at phase 0 plus 381 through
  its own two-frame buffer.
- APB4 registers with shadow copies, a commit token that switches every stage
  on one event, and 69 saturating counters.

What is seen at the ports and registers is specified in
[doc/interface.rst](doc/interface.rst). The internal contracts are in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the review of the plan
in [doc/design_review.rst](doc/design_review.rst) and the test plan with the
known issues in [doc/verification.rst](doc/verification.rst). Software includes
[sw/gpf_regs.h](sw/gpf_regs.h).

## Measured results

### Release 1.0, the PUPPI candidate lane, the halo exchange, the jet lane and the tau lane

Every feature of the requirements' release 1.0 is built and tested at the top
level, and the first four pieces of the later hardware work are built and
tested: the PUPPI candidate lane on both lanes, the halo exchange between
neighbouring instances on one instance and on a chain of three, the
seeded-cone jets with HT and missing HT on a third lane and the hadronic tau
candidates on a fourth. The known issues list no data
corruption or hang. The instance is laid out unit by unit from one
configuration and one SDC (`make pnr BLOCK=<unit>`), and every unit meets
setup at WC, hold at BC, recovery and removal of `rst_ni`, slew and
capacitance, with no router DRC violation. No assembled layout of the instance
is part of the release. `make synth` times the whole instance on an ideal
clock.

These targets are missed, or met only in part:

- The ten minutes aimed at for lint, test and elaboration are missed, because
  the pytest session of `make coverage`, which stands in for `make test` in
  CI, took 23 min 54 s for 635 tests with four jobs on eight cores.
- The commit rules of the register proof are restated as concurrent
  assertions except for `COMMIT_BUSY` between two `STATUS` reads, because
  the bit has no port. The scoreboards check it instead.
- `make pnr` checks that no routed net lacks extracted parasitics, but not
  that the extracted network of a net reaches every pin of that net.
- The instance's ports and the paths between units are timed only against
  the port budgets of the SDC, because no assembled layout is made.
- Each PUPPI cone slice synthesizes to about 35,000 cells and the store unit
  of the regionizer to about 34,000, over the project's own budget of about
  30,000 cells per unit, which is not a requirement. Both are laid out whole.
- The exchange tracks take two more 64x64 register files, where the plan
  budgeted the exchange without a new RAM.
- The two-ended store is proved at a capacity of 4 only. At 32 the proof was
  not decided in 5 minutes.
- The jet sums unit iterates its CORDIC in one stage, one iteration per
  cycle, where the plan asks for a pipelined CORDIC, because a vector comes
  at most once every 48 cycles. Twelve stages synthesized to more than twice
  the cells of the unit.
- The jet chain and the jet sums unit are over the plan's budgets of about
  16,000 and 7,000 cells (figures below). The chain is still under the 40,000
  cells of a whole layout.
- The tau units are over the plan's budgets: `gpf_tau_seeds` 12,920
  cells in its layout against about 8,000, `gpf_tau_chain` 18,408 against
  about 16,000 and `gpf_tau_framer` 9,596 against about 6,000. Each is laid
  out whole and meets every check.
- The tau chain proof is bounded: `tau_bmc` checks both chains together at
  3 elements and 6 slots to depth 30, which covers the first event through
  both passes and three events behind it (known issues).
- The half hour aimed at for the whole CI run is missed: 35 min 41 s with
  four jobs on eight cores, within the 40 minutes set for the tau lane, with
  `make formal` running beside the other targets because `tau_bmc` alone
  takes about 30 minutes. It was not timed on two cores.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, first input word to frame header | at most 320 cycles, same for every event | 256 on every event of both lanes | `make test` (`test_top_stream`, `test_top_neutral`, `test_top_puppi`, `test_top_pup`) |
| Throughput, full occupancy | 1,000 consecutive events accepted at the 48-cycle cadence with no input stall, one frame per cadence | 1,000 events, tready never low, one frame per 48 cycles on each lane, with every candidate class | `make test` (`jet_full_occupancy_1000` on all four lanes, `halo_full_occupancy_1000`) |
| Frames bit-exact against the reference model, CRC against zlib | every frame | every frame of both lanes in every top-level test | `make test` |
| Order and conservation | pt non-increasing with the stated tie-break, emitted + truncated + suppressed = built | every frame of both lanes in every top-level test (NumPy lexsort on pt and id, the input index through the model), each lane with its own counts | `make test` |
| Backpressure past the output buffer | whole event dropped, flagged and counted, never lost silently | all pass on each lane alone and on both at once (`long_stalls_drop_frames`, `buffer_at_limit`, `pup_lane_stalls_drop_frames`, `main_lane_stalls_pup_unaffected`, `both_lanes_stall`), cover points `FrameDropped`, `FrameFlaggedAfterDrop`, `PupFrameDropped` and `PupFrameFlaggedAfterDrop` reached | `make test`, `make coverage` |
| Corner cases of the requirements | each one bit-exact | all pass, ties at the cut on both lanes (`truncation_ties`, `pup_truncation_ties`), halo and phi wrap (`halo_edges`, `phi_wrap`), empty after full (`empty_after_full`), pt past the range (`pt_out_of_range`, `neutral_pt_range`), truncated input (`truncated_each_link`), thresholds rewritten mid-run (`commit_mid_run`, `pup_thresholds_commit_mid_run`) | `make test` |
| Reset | no port accepts a transfer while the logic behind it is in reset, reset in mid-traffic, an access in the first cycle after reset ends | all pass (`reset_mid_traffic`, `pup_reset_mid_traffic`, `apb_read_first_cycle`, `apb_write_first_cycle`, `pup_access_first_cycle`, `link_header_first_cycle`, `random_initial_state`), `tau_reset_mid_traffic`, and every top-level test fails on a link tready, any lane's `tvalid` or `pready_o` high while `rst_ni` is low | `make test` |
| PUPPI weight within 2/256 of float64 | at least 99% of neutrals, every miss printed | 100% of 11,233 neutrals, every weight read at the weight unit's output (8,221 also in frames), no miss, and 100% of the 8,225 partially weighted neutrals | `make test` (`puppi_accuracy`) |
| PUPPI accuracy across the stated median (640 to 1,920) and RMS (256 to 1,024) range | at least 99% of neutrals at each edge and the middle | 100% at all five settings, 2,449 neutrals each, no miss, and no miss among the 1,567 to 1,860 partially weighted per setting | `make test` (`puppi_range_*`) |
| PUPPI accuracy with a different median and RMS per eta band | at least 99% of neutrals | 100% of 1,345 neutrals in four bands (201 to 607 per band) and of the 945 partially weighted, no miss in any band | `make test` (`puppi_four_bands`) |
| Jet lane header | at one fixed cycle for every event, at most P + 384 | P + 364 on every event with the lane ready, in every top-level test | `make test` (`test_top_jet` and every top-level test) |
| Jet lane at full occupancy | 1,000 full events, every lane one frame per cadence, no input stall, latency 256 on the main and PUPPI lanes | 1,000 events, tready never low, one frame per 48 cycles on each of the three lanes, main and PUPPI headers at P + 256 and jet headers at P + 364 on every event | `make test` (`jet_full_occupancy_1000`) |
| Jets against the textbook loop | every generated event of the jet tests | the jets of every event of every top-level test match an independent NumPy seeded-cone loop | `make test` |
| HT and MHT accuracy | HT equal to the float64 sum, MHT within 1% or 2 LSB and its phi within 2 LSB of float64 for at least 99% of events with MHT above 10 GeV, every miss printed | HT equal in 603 of 603 frames, 546 of 546 events with MHT above 10 GeV within both tolerances (100%), no miss, worst errors 0.51 LSB on MHT and 0.62 LSB on phi | `make test` (`jet_accuracy`) |
| Jet lane cases | each case of the test plan bit-exact on all three lanes | all 16 pass (`seed_then_join`, `overlapping_cones`, `jet_across_phi_pi`, `seeds_at_region_edges`, `seventeen_seeds`, `back_to_back_occupancy`, `saturation_and_sums`, `jets_from_dropped_pup_frames`, `jet_lane_stalls_drop_frames`, `main_lane_stalls_jet_unaffected`, `all_lanes_stall`, `jet_settings_commit_mid_run`, `jet_reset_mid_traffic`, `jet_random_initial_state` from random initial state, `jet_full_occupancy_1000`, `jet_accuracy`) | `make test` (`test_top_jet`) |
| Jet chain and jet framer proofs | the chain at 4 elements and 6 candidates: every valid candidate a seed, a member of exactly one jet or unclustered, joining the first seed whose cone holds it; the jet framer one frame per cadence; each depth stated | full proofs by k-induction (`jet_chain_prove` at depth 3, `jet_chain_prove_rate` and `jet_chain_cone` at depth 4), the jet framer's ready lane at depth 16 at 6 and 20 words, its stalled lane unbounded (abc pdr) at 6 words and by k-induction at depth 4 at 20 words with cadences of 48 and 20 | `make formal` |
| Tau lane header | at one fixed cycle for every event, at most P + 416 | P + 381 on every event with the lane ready, in every top-level test | `make test` (`test_top_tau` and every top-level test) |
| Tau lane at full occupancy | the single instance's 1,000-event run on all four lanes, every lane one frame per cadence, no input stall, latency 256 on the main and PUPPI lanes and the stated jet and tau header cycles | 1,000 events, tready never low, one frame per 48 cycles on each of the four lanes, headers at P + 256, P + 256, P + 364 and P + 381 on every event, 3,165 taus in all four decay modes | `make test` (`jet_full_occupancy_1000`) |
| Taus against an independent loop | every generated event of the tau tests | the taus of every event of every top-level test match an independent NumPy loop (seeds in key order, then each tau over the whole event) | `make test` |
| Tau lane cases | each case of the test plan bit-exact on all four lanes | all 18 pass (`tau_photon_above_seed`, `tau_blocked_hadron`, `tau_shared_isolation`, `tau_cone_limits`, `tau_nine_seeds`, `tau_no_seed_candidate`, `tau_muon_and_neutral_in_signal_cone`, `tau_across_phi_pi`, `tau_saturation`, `tau_isolation_at_cut`, `tau_back_to_back`, `tau_first_events_after_reset_and_relock`, `tau_settings_commit_mid_run`, `taus_from_dropped_pup_frames`, `tau_lane_stalls_drop_frames`, `all_four_lanes_stall`, `tau_reset_mid_traffic`, `tau_random_initial_state` from random initial state), and `tau_register_map` | `make test` (`test_top_tau`, `test_top_config`) |
| Tau chain and tau framer proofs | the seed and tau chains together at 3 elements and 6 slots: every valid slot in at most one signal, each seed in its own tau, a slot in the first seed whose signal cone holds it, no seed in an earlier seed's signal cone; the tau framer one frame per cadence; each depth stated | `tau_bmc` bounded at depth 30 (the first event through both passes and three events behind it), the cone test equal to the specification's dR2 by k-induction (`tau_cone`, depth 4), 8 reachability covers (`tau_reach`), the tau framer's ready and stalled lanes by k-induction at 2 and 8 elements (depth 16 and 4) with cadences of 8, 7, 48 and 24 | `make formal` |
| The two streams suppress differently (design review P1) | conservation on both frames and both sets of counters | main suppresses 1 and the PUPPI stream 2 in the minimal event, both conserve, and so do `CAND_*` and `PUP_CAND_*` | `make test` (`pup_suppression_differs`) |
| Halo exchange, single instance | each case of the review (H1 to H4, H6) and of the test plan bit-exact on both lanes, with the output group and the `HALO_` counters | all 13 pass: the active bit rising at phases 0, 8, 9 and one before 0 on each side, back-to-back full events with a side disabled by a commit, geometry and enables rewritten under a leading neighbour and a missing hadronic link, the two ends of the track and muon stores meeting, an active bit cut short, three writes to one store in one cycle, crossing mismatch, missing neighbour, objects in the core and outside the region, phi wrap, one side switched in mid-run, the send rule and `HALO_LATE`, random initial state, and reset in mid-traffic with accesses in the first cycle after it | `make test` (`test_top_halo`) |
| Halo exchange at full occupancy | 1,000 events with the exchange on both sides, no input stall, one frame per cadence on each lane, latency 256 | 1,000 events, tready never low, one frame per 48 cycles on each lane, every header at phase 0 plus 256, every frame and the output group bit-exact | `make test` (`halo_full_occupancy_1000`) |
| Ring of three instances | every frame of every instance bit-exact on both lanes, and the middle region's frame equal to the one with its whole halo on the links (review H5) | all 5 pass (phase-0 skews of -4 and +4, a neighbour reset in mid-event, the receiver reset in mid-traffic, link beats after phase 39). The physics check compares 8 of 18 crossings in each skew case and prints the 10 left out (2 with a store past capacity, 8 with a tie in dR squared) | `make test` (`test_top_ring`) |
| Two-ended store | no slot written twice in a cycle and no exchange object on a link slot, no link object lost, stored plus discarded equal to received per side | proved unbounded at a capacity of 4 with both banks (k-induction at depth 2), every cover reached within 4 steps, and the same properties as concurrent SVA in a checker bound into every simulation of the unit, each shown to fire on a deliberate fault | `make formal` (`store_slots`), `make test` |
| One-line RTL faults caught | 30 faults drawn across the units, half in control logic, each killed or proved equivalent, at most two waived | 110 faults, 53 in control logic, of which 99 killed, 9 proved equivalent by eqy and 2 waived (M14, M31). The 23 newest (M95 to M117) were drawn by the script from the lines that the tau lane and the resets added or changed, 13 of them in control logic: 22 are killed and M117 (the reset value of a cone slice's store flag, read only with the store strobe) is proved equivalent. Four reset values of the tau units first survived, and the assertions `MarkersInSlot`, `TakenOnlyValid` and `ReadBankFollowsWrite` kill them. Rows of moved lines follow them (M10, M44, M77, M78, M88, M89, M92, M94). M27 and M69 left the table earlier because their lines are gone. M56 was written by hand for `puppi_four_bands` | `make mutants` |
| Sorter order and conservation, one frame per cadence | proved at 4 slots and 6 inputs, and for the framer, each at a stated depth | full proofs (sorter depth 12, framer depth 16 and unbounded PDR, at the main and at the PUPPI tags) | `make formal` |
| Track claim, register commit, link receiver, jet chain | proved at small sizes | full proofs (track claim at 4 objects and 8 tracks with k-induction depth 17, commit token over both settings ports at depth 3, receiver at every link size at depth 4), with reachability covers | `make formal` |
| Proved properties as concurrent assertions | every property also written as concurrent SVA and run in Verilator | every property, some of them in checkers bound into their units (`ShadowAtCommit`, `EventConfigAtStart`, `CommitNowWhenIdle`, `PendingAfterCommit`, `BusyAfterCommit`, `GuardedWriteAccepted`, `HeaderView`, `ObjectData`), each shown to fire on a deliberate fault in a copy (`test_assertion_faults`). The commit outputs of the register proof are checked where they change and, from the ports, where the rules require a change, `COMMIT_BUSY` only on `STATUS` reads. The jet chain's rules run as `TakeInCone`, `EverySlotOnce` and the checks of its bound checker, which holds a shadow of the seeding rule that checks every closing jet and event record. The tau units carry checkers bound into the seeds unit, the chain and the framer (31 checks, among them the four rules of the tau proof), and every one of them fires on a deliberate fault in a copy (`test_assertion_faults`) | `make formal`, `make test` |
| Lint of the simulation and synthesis builds | Verilator `-Wall` and slang clean on each shipped build, every waiver with a reason, RTL formatted with Verible | clean on both builds, two waivers with reasons, and every file of `rtl/` and every SystemVerilog file of `dv/` as Verible formats it | `make lint` |
| Elaboration | no latch, combinational loop, undriven or multiply driven net | none in `gpf_top` | `make elab` |
| Line and branch coverage | 90% of lines and branches, every exclusion with a reason (we hold 90% for each RTL file and 95% for the instance) | 100% line in every RTL file, 100% branch except `gpf_puppi_cone.sv` at 97.2% (one arm shown unreachable) and `gpf_framer.sv` at 97.1% (the empty flag queue at a frame, which the queue's assertion forbids), instance 100% line and 99.79% branch, 396 points excluded by the written rule (checker code and functions evaluated at elaboration). Every jet and tau unit is at 100% line and branch | `make coverage` |
| Functional cover points | every point of the test plan reached | 187 of 187, among them each lane's drop, dropped flag and truncation, the two selections disagreeing both ways, every exchange case of the test plan, the jet cases (0, 1, 8 and 16 jets, a lost seed, a take on the cone limit, a saturated jet, each fold of the CORDIC, a jet frame dropped, jets of a dropped PUPPI frame) and the tau cases (0 to 8 seeds, a lost and a blocked seed, a take on the signal limit, a slot on the isolation limit, a taken slot in another tau's isolation, each decay mode, every saturated field, isolated and not, a tau frame dropped and flagged) | `make coverage` |
| CI run time | about 30 minutes, about 10 for lint, test and elaboration; at most 40 minutes with 4 jobs on 8 cores for the tau lane | 35 min 41 s with `JOBS=4` on the eight cores of a machine on which two unit layouts ran, on a clean clone with an empty HOME, at revision 730736d (`make coverage` 23 min 54 s of pytest for 635 tests, `make formal` beside the other targets with `tau_bmc` at 29 min 36 s). Four fault rows of that run had moved lines (M61, M62, M76, M79); their table lines were corrected in a1e9145 and the four rows run again, all killed. The repeated full-occupancy runs of the single instance run 200 events, and `jet_full_occupancy_1000` and `halo_full_occupancy_1000` keep 1,000. The earlier revision f0cdcf7 took 35 min 25 s | `.ci/run` (`make lint coverage elab mutants formal`) |
| Synthesized instance, ideal clock and no wire load | the full-size design synthesized and timed | setup +1,001.5 ps (WC), hold +1.3 ps (BC), 460,285 cells, revision f70d7a3, with one false path from the unbuffered `rst_ni` before placement (layout notes) | `make synth` |
| Gate-level netlist | one top-level test passes on the synthesized netlist, and every control output is known after reset from X in Icarus | both pass at revision f70d7a3: every control output, the jet and tau lanes' and the exchange output group included, is known and every lane's `tvalid` low after reset from X, and the stream test gives every frame of the four lanes bit-exact against the model, with headers at P + 256, P + 256, P + 364 and P + 381 | `make gls` |
| Layout, unit by unit | every net routed, no router DRC violation, setup and hold slack at least 0 at WC and BC at 320 MHz, separate minimum and maximum delays on all ports (we also hold recovery and removal of `rst_ni`, slew and capacitance) | every unit below, each with its revision | `make pnr BLOCK=<unit>` |

### Layout of each unit

Each unit is placed and routed on its own with the stock OpenROAD flow, from
`syn/config.mk` (keyed by the unit's name) and `syn/constraints.sdc`, to
detailed route with extracted parasitics, and timed at both corners. No unit
passes 40,000 cells, so each is laid out whole. The layout notes
([syn/README.rst](syn/README.rst)) give every figure of every unit. A unit
keeps its figures while its synthesized RTL, the SDC and its configuration are
unchanged since the revision named. Cells leave out fill and tap cells.

| Unit | Setup WNS at WC (ps) | Hold WNS at BC (ps) | Cells | Area (um2) | DRC | Revision |
|---|---|---|---|---|---|---|
| `gpf_puppi_cone` (one layout for the four slices) | +402.4 | +16.1 | 34,707 | 4,526 | 0 | ad9a3e4 |
| `gpf_region_store` | +250.2 | +26.4 | 36,644 | 6,183 | 0 | ed4b11f |
| `gpf_pf_arbiter` | +265.1 | +11.6 | 32,712 | 4,959 | 0 | ad9a3e4 |
| `gpf_em_linker` | +398.7 | +21.8 | 27,869 | 3,519 | 0 | 1df12f9 |
| `gpf_had_linker` | +422.8 | +19.2 | 24,767 | 3,160 | 0 | d087316 |
| `gpf_jet_chain` (16 seed elements) | +388.0 | +22.1 | 27,386 | 4,054 | 0 | ad9a3e4 |
| `gpf_regs` (with `gpf_regs_counters`) | +162.1 | +40.2 | 26,919 | 3,408 | 0 | ad9a3e4 |
| `gpf_sorter` (both lanes) | +400.1 | +32.1 | 19,852 | 2,859 | 0 | d087316 |
| `gpf_puppi_weight` | +359.4 | +2.7 | 14,398 | 2,608 | 0 | cae2dce |
| `gpf_regionizer` | +429.0 | +11.1 | 9,054 | 1,239 | 0 | ed4b11f |
| `gpf_jet_sums` | +431.2 | +9.1 | 8,443 | 1,290 | 0 | 4ea0f99 |
| `gpf_halo_rx` (one layout for both sides) | +391.5 | +11.4 | 5,747 | 987 | 0 | 6d8382c |
| `gpf_mu_linker` | +437.4 | +10.4 | 5,465 | 683 | 0 | cae2dce |
| `gpf_packer` | +369.9 | +13.7 | 5,141 | 707 | 0 | bd3b167 |
| `gpf_framer` (both lanes, with the tap of the PUPPI lane) | +366.6 | +12.3 | 5,253 | 1,051 | 0 | 53a48ea |
| `gpf_jet_framer` | +355.2 | +15.4 | 3,201 | 703 | 0 | 53a48ea |
| `gpf_tau_chain` (8 tau elements) | +417.4 | +21.7 | 18,408 | 2,645 | 0 | b294f67 |
| `gpf_tau_seeds` (8 seed elements, replay store) | +350.0 | +16.4 | 12,920 | 2,120 | 0 | b294f67 |
| `gpf_tau_framer` | +320.6 | +21.8 | 9,596 | 1,667 | 0 | ad9a3e4 |
| `gpf_puppi_vertex` | +438.1 | +3.5 | 1,906 | 246 | 0 | 382a6cf |
| `gpf_cand_store` (both lanes) | +436.9 | +11.7 | 991 | 665 | 0 | 8b2f901 |
| `gpf_cadence` | +194.2 | +15.7 | 818 | 96 | 0 | 950b213 |
| `gpf_link_rx` (muon link) | +422.0 | +3.2 | 789 | 141 | 0 | 8b2f901 |
| `gpf_link_rx` (track link) | +424.2 | +0.7 | 750 | 135 | 0 | cae2dce |

Every unit has TNS 0 at both corners, recovery and removal slack above 0 at
both corners, and no slew, capacitance or antenna violation, unconstrained
endpoint or wire without parasitics. Each row comes from `make pnr
BLOCK=<unit>`, and the muon link's receiver from the same target with
`VERILOG_TOP_PARAMS="Capacity 4 HasVertex 1"` and the framer with
`VERILOG_TOP_PARAMS="TapEnable 1"`, as the PUPPI lane builds it. The main
lane's framer is the same module without the tap's registers. The
four cone slices differ only in a port, the two receive units of the exchange
are one module with the same ports, and the second sorter, word store and
framer of the PUPPI lane are the same modules (the framer with other tag
constants), so they share these layouts.

### Synthesis

`make synth` at revision f70d7a3 gave 460,285 cells for the instance,
with +1,001.5 ps of setup slack at WC and +1.3 ps of hold slack at BC on an
ideal clock with no wire load, so these slacks show the logic depth only.
The jet store takes its write address and data from the chain's output
registers through the unit's own logic, because a flop of the unit driving
the register file's write address pins alone missed the macro's 50 ps hold
time by 2 ps before placement.
Before placement `rst_ni` is one unbuffered net to every reset pin, so that
timing has one false path, from `rst_ni`, which also feeds the data pin of the
exchange's reset synchronizer. The layout of `gpf_regionizer` times that path
once the net is buffered. The SDC gives every port other than the clock a
minimum and a maximum delay, and it has no timing exception.

| Unit | Instances | Cells per instance, submodules included |
|---|---|---|
| `gpf_puppi_cone` | 4 | 34,797 to 35,091 |
| `gpf_region_store` (stores, read side, track stream) | 1 | 33,989 |
| `gpf_jet_chain` (16 seed elements) | 1 | 28,314 |
| `gpf_pf_arbiter` (sums, neutral pass) | 1 | 26,844 |
| `gpf_em_linker` (claim network) | 1 | 25,661 |
| `gpf_had_linker` (24 PEs) | 1 | 24,578 |
| `gpf_regs` (69 counters) | 1 | 27,367 |
| `gpf_tau_chain` (8 tau elements) | 1 | 17,482 |
| `gpf_tau_seeds` (8 seed elements, replay store) | 1 | 12,751 |
| `gpf_sorter` | 2 (both lanes) | 20,985 each |
| `gpf_puppi_weight` | 1 | 12,054 |
| `gpf_tau_framer` (isolation, two-bank tau register) | 1 | 10,075 |
| `gpf_halo_rx` (4 locate units) | 2 (both sides) | 8,617 each |
| `gpf_jet_sums` (jet store, table, CORDIC) | 1 | 8,282 |
| `gpf_regionizer` (4 locate units, send tap) | 1 | 8,281 |
| `gpf_mu_linker` (claim network) | 1 | 4,807 |
| `gpf_framer` | 2 (both lanes) | 4,444 (main) and 4,771 (PUPPI, with the tap) |
| `gpf_packer` | 1 | 3,593 |
| `gpf_jet_framer` | 1 | 3,234 |
| `gpf_puppi_vertex` | 1 | 1,399 |
| `gpf_cadence` | 1 | 604 |
| `gpf_link_rx` | 4 | 498 to 550 |
| `gpf_cand_store` | 2 (both lanes) | 451 each |

The units add up to 460,267 cells, so 18 cells of the instance lie outside
them. The register-file macros count as cells.


## Running

The test command, as CI runs it:

```
make lint coverage elab mutants formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and the synthesis build, then fails on any RTL or testbench SystemVerilog file that `verible-verilog-format` would change |
| `make test` | Unit, top-level and model tests (cocotb on Verilator, pytest), assertions on |
| `make coverage` | The same tests once on coverage models, then line, branch and cover-point coverage per unit, failing under target |
| `make elab` | Yosys reads the whole design and fails on any latch, loop, undriven or multiply driven net |
| `make mutants` | Applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs its test, or proves it equivalent with eqy |
| `make formal` | SymbiYosys proofs of the sorter, the framer at both tag pairs, the track claim, the register commit, the link receiver, the two-ended store slots, the jet chain, the jet framer, the tau chains and the tau framer |
| `make synth` | OpenROAD flow synthesis on ASAP7 at 320 MHz, cells per unit and slack at both corners (outside CI) |
| `make pnr BLOCK=<unit>` | Places and routes one unit in `build/` to detailed route, times it with extracted parasitics at both corners and prints its figures, failing on any violation (outside CI) |
| `make gls` | Stream test on the four lanes and reset check on the synthesized netlist of `make synth` in Icarus (outside CI) |

CI runs the suite once, on the coverage models, so `make coverage` stands in
for `make test` there and fails on any failed test. `.ci/run` installs make
and ccache with apt where they are missing and the Python packages of
`dv/requirements.txt`, then runs the test command. The machine must provide
Verilator 5, slang, `verible-verilog-format` of Verible (`make lint` fails
without it), Yosys with `read_slang`, eqy, SymbiYosys, and the OpenROAD flow
scripts with ASAP7 in `$FLOW_HOME` for `make synth`. Every package named by
the requirements (cocotb 2.1, cocotbext-axi, cocotbext-apb, NumPy) is served as
named.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, the package, assertion macros, `gpf.f` and `gpf_syn.f` file lists, lint waivers |
| `dv/model/` | Bit-exact Python reference model and the NumPy event generator |
| `dv/tests/` | Unit and top-level cocotb tests, `cases/` for inputs we write |
| `dv/models/` | Simulation models of the ASAP7 register-file macros |
| `dv/mutants/` | The table of deliberate one-line test bugs |
| `doc/` | Specification and engineering notes |
| `syn/` | Flow configuration, SDC and the layout notes. Nothing that the flow writes is kept |
| `sw/` | C register header |
| `scripts/` | Short scripts behind the make targets |
