# Giulianova-PFC

Giulianova-PFC is one instance of a level-1 trigger correlator. Every 48 cycles
of a 320 MHz clock it takes one detector region on four 64-bit AXI4-Stream
links, links tracks to calorimeter clusters and muons, builds up to 72
particle-flow candidates, weights the neutral ones with PUPPI, sorts them by pt
and ships the best 46 as one 48-word CRC-protected frame on one AXI4-Stream
lane, with a fixed latency of 256 cycles. An APB4 port holds the registers,
tables and counters.

```
 tracks ───► link_rx ─┐                        ┌─► puppi_vertex ─────────► puppi_cone x4 ─┐                        keys
 hadronic ─► link_rx ─┤                        │   (3 PV sets)             (3 lane sets)   │                  ┌─► sorter ─────┐
 em ───────► link_rx ─┼─► regionizer ─ track ──┼─► had_linker ─┐                          ▼                  │   (2 banks)    ├─► framer ─► lane
 muon+vtx ─► link_rx ─┘   (2 banks)    stream  ├─► em_linker ──┼─► pf_arbiter ──────► puppi_weight ─► packer ┤                │   (2-frame buffer)
                ▲                              └─► mu_linker ──┘   (sums, 2 lanes)                           └─► cand_store ─┘
             cadence          regs: APB4, shadow copies, commit token, counters ─► every unit        words (3 copies)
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
  and PUPPI weight.
- Two-lane insertion sorter into 46 slots, ordered by pt, id and input index.
  It moves 24-bit keys only, and the candidate words wait in a store until the
  framer reads them in key order.
- Framer with CRC-32 (as zlib computes it), idle fill and a two-frame output
  buffer that drops whole frames under long backpressure, flagged and counted.
- APB4 registers with shadow copies, a commit token that switches every stage
  on one event, and 46 saturating counters.

What is seen at the ports and registers is specified in
[doc/interface.rst](doc/interface.rst). The internal contracts are in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the review of the plan
in [doc/design_review.rst](doc/design_review.rst) and the test plan with the
known issues in [doc/verification.rst](doc/verification.rst). Software includes
[sw/gpf_regs.h](sw/gpf_regs.h).

## Measured results

### Release 1.0

Every feature of the requirements is built and tested at the top level, and
the known issues list no data corruption or hang. The instance is laid out
block by block from one configuration and one SDC. All seven blocks are
routed, meet every check at both corners and are kept in `syn/blocks`, and
their routed netlists pass the gate-level stream test under the flat part of
the RTL. The assembly of the instance is not signed off, which is the first
miss below.

These targets are missed or not measured:

- The routed instance does not close. The assembly (`make pnr BLOCK=gpf_top`)
  was run six times with different floorplans and routers (layout notes,
  Assembly runs). The last run routed every net with no router violation and
  meets setup at both corners (+597.0 ps at WC), recovery and removal, but
  fails hold (-71.0 ps and -8,838.5 ps TNS at BC, -61.2 ps at WC) and has 126
  slew violations at WC, 43 at BC and one capacitance violation, because the
  repair after global route had to be skipped. It is not kept.
- The gate-level test on the routed netlists (`make gls`) needs the kept
  assembly and fails. On the routed block netlists with the flat part from the
  RTL (`GPF_GLS_FLAT=rtl make gls`), both tests pass, bit-exact with the model
  for 60 events.
- The ten minutes aimed at for lint, test and elaboration are missed, because
  the pytest session of `make coverage`, which stands in for `make test` in
  CI, took 13 min 47 s on two cores.
- The commit rules of the register proof are only partly restated as
  concurrent assertions. No assertion requires `commit_now_o` when a commit
  waits with nothing in flight, and the scoreboards check it instead.
- `make pnr` checks that no routed net lacks extracted parasitics, but not
  that the extracted network of a net reaches every pin of that net.
- Each PUPPI cone slice synthesizes to 35,065 to 35,318 cells, over the
  project's own budget of about 30,000 cells per unit, which is not a
  requirement.
- The kept layouts in `syn/blocks` commit routed netlists, abstracts, timing
  models and flow logs, which the requirements list as out of scope, and we
  keep them because the layout plan asks for them, pending the customer's
  confirmation.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, first input word to frame header | at most 320 cycles, same for every event | 256 on every event | `make test` (`test_top_stream`, `test_top_neutral`, `test_top_puppi`) |
| Throughput, full occupancy | 1,000 consecutive events accepted at the 48-cycle cadence with no input stall, one frame per cadence | 1,000 events, tready never low, one frame per 48 cycles, with every candidate class | `make test` (`full_occupancy_1000`, `full_physics_1000`, `puppi_full_occupancy`) |
| Frames bit-exact against the reference model, CRC against zlib | every frame | every frame of every top-level test | `make test` |
| Order and conservation | pt non-increasing with the stated tie-break, emitted + truncated + suppressed = built | every frame of every top-level test (NumPy lexsort on pt and id, the input index through the model) | `make test` |
| Backpressure past the output buffer | whole event dropped, flagged and counted, never lost silently | all pass (`long_stalls_drop_frames`, `buffer_at_limit` with 48 words waiting written and 49 dropped), cover points `FrameDropped` and `FrameFlaggedAfterDrop` reached | `make test`, `make coverage` |
| Corner cases of the requirements | each one bit-exact | all pass, ties at the cut (`truncation_ties`), halo and phi wrap (`halo_edges`, `phi_wrap`), empty after full (`empty_after_full`), pt past the range (`pt_out_of_range`, `neutral_pt_range`), truncated input (`truncated_each_link`), threshold rewritten mid-run (`commit_mid_run`) | `make test` |
| Reset | no port accepts a transfer while the logic behind it is in reset, reset in mid-traffic, an access in the first cycle after reset ends | all pass (`reset_mid_traffic`, `apb_read_first_cycle`, `apb_write_first_cycle`, `link_header_first_cycle`, `random_initial_state`), and every top-level test fails on a link tready, `out_tvalid_o` or `pready_o` high while `rst_ni` is low | `make test` |
| PUPPI weight within 2/256 of float64 | at least 99% of neutrals, every miss printed | 100% of 11,233 neutrals, every weight read at the weight unit's output (8,221 also in frames), no miss, and 100% of the 8,225 partially weighted neutrals | `make test` (`puppi_accuracy`) |
| PUPPI accuracy across the stated median (640 to 1,920) and RMS (256 to 1,024) range | at least 99% of neutrals at each edge and the middle | 100% at all five settings, 2,449 neutrals each, no miss, and no miss among the 1,567 to 1,860 partially weighted per setting | `make test` (`puppi_range_*`) |
| PUPPI accuracy with a different median and RMS per eta band | at least 99% of neutrals | 100% of 1,345 neutrals in four bands (201 to 607 per band) and of the 945 partially weighted, no miss in any band | `make test` (`puppi_four_bands`) |
| One-line RTL faults caught | 30 faults drawn across the units, half in control logic, each killed or proved equivalent, at most two waived (we hold 16 control and 24 arithmetic) | 51 faults, 17 in control logic and 26 on arithmetic data (20 add, subtract, shift or compare rows and 6 more that change an add or subtract), of which 43 killed, 6 proved equivalent by eqy and 2 waived (M14, M31). M56 was written by hand for `puppi_four_bands` and counts toward neither share | `make mutants` |
| Sorter order and conservation, one frame per cadence | proved at 4 slots and 6 inputs, and for the framer, each at a stated depth | full proofs (sorter depth 12, framer depth 16 and unbounded PDR) | `make formal` |
| Track claim, register commit, link receiver | proved at small sizes | full proofs (track claim at 4 objects and 8 tracks with k-induction depth 17, commit token at depth 3, receiver at every link size at depth 4), with reachability covers | `make formal` |
| Proved properties as concurrent assertions | every property also written as concurrent SVA and run in Verilator | every property, three of them in checkers bound into their units (`ShadowAtCommit`, `EventConfigAtStart`, `HeaderView`, `ObjectData`), each shown to fire on a deliberate fault in a copy (`test_assertion_faults`). The commit outputs of the register proof are checked where they change but not where the rules require a change | `make formal`, `make test` |
| Lint of the simulation and synthesis builds | Verilator `-Wall` and slang clean on each shipped build, every waiver with a reason, RTL formatted with Verible | clean on both builds, two waivers with reasons, and every file of `rtl/` and every SystemVerilog file of `dv/` as Verible formats it | `make lint` |
| Elaboration | no latch, combinational loop, undriven or multiply driven net | none in `gpf_top` | `make elab` |
| Gate-level netlist | one top-level test passes on the synthesized netlist, and every control output is known after reset from X in Icarus (we run both on the routed netlists) | not run on the routed instance, because the assembly is not kept. With the routed netlists of all seven blocks and the flat part from the RTL, both pass, 60 events (63 frames, 3,601 cycles) bit-exact with the model. Both passed earlier on the synthesized netlists of the whole instance | `make gls`, `GPF_GLS_FLAT=rtl make gls` |
| CI run time | about 30 minutes, about 10 for lint, test and elaboration | 25 min 51 s with `JOBS=2` on a clean clone with an empty HOME, held to two cores beside running layouts on the other six (`make coverage` 13 min 47 s of pytest for 322 tests) | `.ci/run` (`make lint coverage elab mutants formal`) |
| Line and branch coverage | 90% of lines and branches, every exclusion with a reason (we hold 90% for each RTL file and 95% for the instance) | 100% line in every RTL file, 100% branch except `gpf_puppi_cone.sv` at 97.2% (one arm shown unreachable), instance 100% line and 99.8% branch, 198 points excluded by the written rule (checker code and functions evaluated at elaboration) | `make coverage` |
| Functional cover points | every point of the test plan reached | 81 of 81 | `make coverage` |
| Synthesized instance, ideal clock and no wire load | the full-size design synthesized and timed | setup +1,077.7 ps (WC), hold +1.3 ps (BC), 309,260 cells, revision 719be17 | `make synth` |
| Cells per unit | about 30,000 (our own budget, not a requirement) | at most 26,639 (arbiter), except each PUPPI cone slice at 35,065 to 35,318 | `make synth` |
| Every net routed | every net of every block and of the assembly | no wire without extracted parasitics in the seven kept blocks and in the last assembly run, which is not kept. Opens inside a net are not checked | `make pnr BLOCK=<block>` |
| Layout of `gpf_em_linker` | setup and hold slack at least 0 at WC and BC at 320 MHz, no router DRC violation, laid out whole under 40,000 cells (we also hold recovery and removal of `rst_ni` at 0 or more) | setup WNS +398.7 ps and TNS 0 ps (WC), hold WNS +21.8 ps and TNS 0 ps (BC), setup +557.0 ps (BC), hold +48.4 ps (WC), recovery +600.3 ps (WC) and +1,189.7 ps (BC), removal +101.7 ps (BC) and +69.6 ps (WC), 27,869 cells, 3,519 um2, 48% utilization, 0 DRC, revision 1df12f9 | `make pnr BLOCK=gpf_em_linker` |
| Layout of `gpf_had_linker` | as above | setup WNS +422.8 ps and TNS 0 ps (WC), hold WNS +19.2 ps and TNS 0 ps (BC), setup +571.1 ps (BC), hold +42.8 ps (WC), recovery +758.1 ps (WC) and +1,255.1 ps (BC), removal +94.5 ps (BC) and +42.8 ps (WC), 24,767 cells, 3,160 um2, 49% utilization, 0 DRC, revision d087316 | `make pnr BLOCK=gpf_had_linker` |
| Layout of `gpf_pf_arbiter` | as above | setup WNS +295.1 ps and TNS 0 ps (WC), hold WNS +19.2 ps and TNS 0 ps (BC), setup +497.2 ps (BC), hold +44.8 ps (WC), recovery +519.7 ps (WC) and +1,134.0 ps (BC), removal +91.4 ps (BC) and +59.9 ps (WC), 32,808 cells, 4,979 um2, 51% utilization, 0 DRC, revision 1df12f9 | `make pnr BLOCK=gpf_pf_arbiter` |
| Layout of `gpf_regionizer` | as above | setup WNS +276.0 ps and TNS 0 ps (WC), hold WNS +21.2 ps and TNS 0 ps (BC), setup +485.8 ps (BC), hold +56.4 ps (WC), recovery +1,176.1 ps (WC) and +1,470.2 ps (BC), removal +96.6 ps (BC) and +81.2 ps (WC), 25,346 cells, 4,511 um2, 50% utilization, 0 DRC, revision 1df12f9 | `make pnr BLOCK=gpf_regionizer` |
| Layout of `gpf_regs` | as above | setup WNS +277.6 ps and TNS 0 ps (WC), hold WNS +36.2 ps and TNS 0 ps (BC), setup +531.1 ps (BC), hold +44.2 ps (WC), recovery +922.2 ps (WC) and +1,321.0 ps (BC), removal +91.4 ps (BC) and +44.2 ps (WC), 18,853 cells, 2,409 um2, 50% utilization, 0 DRC, revision 1df12f9 | `make pnr BLOCK=gpf_regs` |
| Layout of `gpf_sorter` | as above | setup WNS +400.1 ps and TNS 0 ps (WC), hold WNS +32.1 ps and TNS 0 ps (BC), setup +563.0 ps (BC), hold +37.9 ps (WC), recovery +1,551.6 ps (WC) and +1,640.6 ps (BC), removal +92.8 ps (BC) and +37.9 ps (WC), 19,852 cells, 2,859 um2, 45% utilization, 0 DRC, revision d087316 | `make pnr BLOCK=gpf_sorter` |
| Layout of `gpf_puppi_cone` (one layout for the four slices) | as above | setup WNS +400.2 ps and TNS 0 ps (WC), hold WNS +24.1 ps and TNS 0 ps (BC), setup +553.1 ps (BC), hold +59.0 ps (WC), recovery +1,109.3 ps (WC) and +1,444.2 ps (BC), removal +102.9 ps (BC) and +80.1 ps (WC), 34,428 cells, 4,503 um2, 46% utilization, 0 DRC, revision d087316 | `make pnr BLOCK=gpf_puppi_cone` |
| Layout of the assembly `gpf_top` | as above, for the flat part around the blocks | not signed off, not kept. Last run after routing with extracted parasitics: setup WNS +597.0 ps and TNS 0 ps (WC), hold WNS -71.0 ps and TNS -8,838.5 ps (BC), setup +1,112.6 ps (BC), hold -61.2 ps (WC), recovery +799.1 ps (WC) and +1,589.4 ps (BC), removal +138.5 ps (BC) and +205.6 ps (WC), 126 slew violations (WC) and 43 (BC), one capacitance violation, about 35,500 cells in the routed netlist around the 16 macros, 0 DRC | `make pnr BLOCK=gpf_top` |

`make synth` times the synthesized netlist with an ideal clock and no wire
load, so its slacks show the logic depth only. The instance is laid out block
by block (`make pnr BLOCK=<name>`, described in
[syn/README.rst](syn/README.rst)), and a signed-off block is kept in
`syn/blocks/<block>` with a digest of the sources it was made from. All seven
blocks are kept. The EM linker, the arbiter, the regionizer and the register
block were laid out from revision a552bbf, then timed again and packed at
1df12f9, the revision their MANIFEST names. The MANIFEST of the cone, the
hadronic linker and the sorter names d087316. Every layout figure above is
printed again from the kept files by `scripts/pnr_report.py
syn/blocks/<block> <block>`. Cells leave out fill and tap cells. The SDC gives every port other than the clock a minimum and
a maximum delay, and it has no timing exception.

The last synthesis run (`make synth` at revision 719be17, with the current
SDC) gave 309,260 cells for the instance, with +1,077.7 ps of setup slack at
WC and +1.3 ps of hold slack at BC on an ideal clock. The units below add up
to 309,249 cells, so 11 cells of the instance lie outside them.

| Unit | Cells |
|---|---|
| gpf_puppi_cone (4 slices, 35,065 to 35,318 each) | 140,605 |
| gpf_pf_arbiter (plus gpf_pf_sums 17,102 and gpf_pf_neutral 6,860) | 2,677 |
| gpf_had_linker (plus 24 x gpf_had_linker_pe, 25,847) | 247 |
| gpf_em_linker (plus its gpf_track_claim, 24,491) | 1,294 |
| gpf_mu_linker (plus its gpf_track_claim, 4,826) | 72 |
| gpf_sorter | 20,871 |
| gpf_regionizer (plus 4 x gpf_regionizer_locate, 4,972) | 18,064 |
| gpf_puppi_weight (plus gpf_puppi_recip, 1,971) | 10,046 |
| gpf_regs (plus 46 x gpf_counter, 9,612) | 8,797 |
| gpf_framer | 3,541 |
| gpf_packer | 2,934 |
| gpf_link_rx (4 instances) | 2,077 |
| gpf_puppi_vertex | 1,272 |
| gpf_cadence | 604 |
| gpf_cand_store | 447 |
| gpf_ram_1r1w (10 instances, macros) | 20 |
| Outside the units above | 11 |
| Instance | 309,260 |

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
| `make formal` | SymbiYosys proofs of the sorter, the framer, the track claim, the register commit and the link receiver |
| `make synth` | OpenROAD flow synthesis on ASAP7 at 320 MHz, cells per unit and slack at both corners (outside CI) |
| `make pnr BLOCK=<name>` | Places and routes one block and keeps it in `syn/blocks`, or lays out the assembly `gpf_top` from the kept abstracts, and reads its routed figures at both corners (outside CI) |
| `make gls` | Stream test and reset check on the kept routed netlists of the assembly and its blocks in Icarus (outside CI) |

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
| `syn/` | Flow configuration, SDC and the kept block layouts (`syn/blocks`, generated by `make pnr`) |
| `sw/` | C register header |
| `scripts/` | Short scripts behind the make targets |
