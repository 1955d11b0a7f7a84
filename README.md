# Giulianova-PFC

Giulianova-PFC is one instance of a level-1 trigger correlator. Every 48 cycles
of a 320 MHz clock it takes one detector region on four 64-bit AXI4-Stream
links, builds up to 72 particle-flow candidates, weights the neutral ones with
PUPPI and ships the best 46 by pt as one 48-word CRC-protected frame. A second
lane carries the region's PUPPI candidates, and both lanes have a fixed latency
of 256 cycles. A third lane carries the seeded-cone jets with HT and missing HT
at 364 cycles, and a fourth the hadronic taus at 381. Neighbouring instances
pass each other the objects of their phi halo, each event is counted in eight
occupancy histograms, software can capture one event with its four frames or
play loaded port cycles in place of the links, and an APB4 port holds the
registers, counters, histogram window and capture buffers.

```
 halo_minus ► halo_rx ─┐ (window, locate)
 halo_plus ─► halo_rx ─┤                        halo out ◄─ send tap (phi edge band, 4 cycles after the link port)
                       ▼                          ▲
 tracks ───► link_rx ─┐                        ┌─► puppi_vertex ─────────► puppi_cone x4 ─┐                    main keys
 hadronic ─► link_rx ─┤                        │   (3 PV sets)             (3 lane sets)   │              ┌─► sorter ──────► framer ─► out lane
 em ───────► link_rx ─┼─► regionizer ─ track ──┼─► had_linker ─┐                          ▼              │   cand_store ──┘ (2-frame buffer)
 muon+vtx ─► link_rx ─┘   (2 banks)    stream  ├─► em_linker ──┼─► pf_arbiter ──────► puppi_weight ─► packer
                ▲                              └─► mu_linker ──┘   (sums, 2 lanes)  hist (2 banks) ◄─────┤   PUPPI keys
             cadence          regs: APB4, shadows, commit token, counters, hist window ─► every unit     └─► sorter ──────► framer ─► pup lane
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

 link ports ─► spy_link x4 ─► link_rx x4       spy_link: source mux (no added cycle), link buffer of two 48-word banks
                  ▲ trace, playback            spy: arm and trigger, abort, playback grid, frame buffers A and B, APB access
                  └── spy ◄── mark at the swap (region store), formed frame words (main, PUPPI, jet and tau framers)
```

## Features

- Cadence timer that finds the 48-cycle grid and keeps events in flight through a loss of lock.
- Link receivers with framing and crossing checks, and a regionizer with phi wrap, two banks and per-link commit.
- Hadronic linker of 24 PEs, and EM and muon linkers with a claim network.
- Arbiter with track sums, EM subtraction and resolution tables.
- PUPPI vertex association, cone sums in four slices and weights without a divider.
- Packer with zero suppression for both lanes, and an insertion sorter of 24-bit keys into 46 slots.
- Framers with CRC-32 and a two-frame buffer that drops whole frames, flagged and counted.
- PUPPI candidate lane with its own sorter, store, framer and drops.
- Halo exchange with two-ended class stores, bit for bit unchanged when off.
- Jet lane of 16 seed elements, with HT and MHT from a table and a CORDIC.
- Tau lane of 8 seed and 8 tau elements with a replay store and isolation.
- Occupancy histograms of eight per-event quantities in 32 bins of settable width, with a live bank counting while a frozen one is read over APB.
- Link capture of one chosen event (immediate, next event, crossing match or error) with its four frames, and playback of loaded port cycles in place of the links, bit for bit unchanged when unused.
- APB4 registers with shadow copies, a commit token that switches every stage on one event, and 75 saturating counters.

## Measured results

Each figure names the make target that measured it, and its revision and
detail are in doc/verification.rst or syn/README.rst. CI runs the tests once,
on the coverage models, so the test figures name `make coverage`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, first input word to frame header | at most 320 cycles, same for every event | 256 on every event of both lanes | `make coverage` |
| Throughput, full occupancy | 1,000 events at the 48-cycle cadence, no input stall | 1,000 events, tready never low, one frame per 48 cycles on each lane | `make coverage` (`jet_full_occupancy_1000`, `halo_full_occupancy_1000`) |
| Frames bit-exact, CRC, order and conservation | every frame | every frame of both lanes in every top-level test | `make coverage` |
| Backpressure past the output buffer | whole event dropped, flagged and counted | all pass on each lane alone and on both at once | `make coverage` |
| Corner cases of the requirements | each one bit-exact | all pass | `make coverage` |
| Reset | no transfer in reset, an access in the first cycle after it | all pass | `make coverage` |
| PUPPI weight within 2/256 of float64 | at least 99% of neutrals | 100% of 11,233 neutrals, no miss | `make coverage` (`puppi_accuracy`) |
| PUPPI accuracy over the median and RMS range | at least 99% at each edge and the middle | 100% at all five settings, no miss | `make coverage` (`puppi_range_*`) |
| PUPPI accuracy per eta band | at least 99% of neutrals | 100% of 1,345 neutrals in four bands | `make coverage` (`puppi_four_bands`) |
| Jet and tau lane headers | one fixed cycle, at most P + 384 and P + 416 | P + 364 and P + 381 on every event | `make coverage` |
| Jets and taus against independent loops | every generated event | every event of every top-level test | `make coverage` |
| HT and MHT accuracy | HT exact, MHT within 1% or 2 LSB and phi within 2 LSB for 99% | HT equal in 603 of 603 frames, 546 of 546 within both tolerances | `make coverage` (`jet_accuracy`) |
| Jet and tau lane cases | each case bit-exact | all 16 and all 18 pass | `make coverage` (`test_top_jet`, `test_top_tau`) |
| Tau chain and tau framer proofs | stated sizes, each depth stated | `tau_bmc` bounded at depth 30, the other tasks pass | `make formal` |
| Two streams suppress differently (review P1) | conservation on both frames and counters | main suppresses 1 and PUPPI 2, both conserve | `make coverage` (`pup_suppression_differs`) |
| Halo exchange, single instance | each case bit-exact | all 13 pass | `make coverage` (`test_top_halo`) |
| Halo exchange at full occupancy | 1,000 events, no stall, latency 256 | 1,000 events, tready never low, every header at P + 256 | `make coverage` (`halo_full_occupancy_1000`) |
| Ring of three instances | every frame bit-exact, physics equal to the whole halo | all 5 pass | `make coverage` (`test_top_ring`) |
| Two-ended store | slot rules and conservation proved | proved unbounded at a capacity of 4 | `make formal` (`store_slots`) |
| Sorter, framer, claim, commit, receiver, jet proofs | proved at small sizes, each depth stated | full proofs | `make formal` |
| Proved properties as concurrent assertions | every property also run in Verilator | every property, each shown to fire on a fault | `make formal`, `make coverage` |
| One-line RTL faults caught | 30 faults, half in control logic, each killed or proved equivalent, at most two waived | 152 faults, 139 killed, 10 equivalent, 2 waived (M14, M31), 1 neither killed nor proved (M137, a known issue) | `make mutants` |
| Lint | Verilator `-Wall` and slang clean, Verible format | clean on both builds, two waivers with reasons | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | none in `gpf_top` | `make elab` |
| Reset crossings | no flop within two flop stages of the exchange output group or a capture buffer cleared by `rst_ni` at once, and no path from `rst_ni` to them through logic alone | none in `gpf_top` | `make elab` |
| Line and branch coverage | 90% per RTL file, 95% for the instance | 100% line in every file, instance 99.83% branch | `make coverage` |
| Functional cover points | every point of the test plan | 221 of 221 | `make coverage` |
| CI run time | about 30 minutes, at most 40 with 4 jobs on 8 cores | 57 min 8 s with 4 jobs on 8 cores beside a two-thread layout, 49 min 10 s on an idle machine at an earlier revision (both missed) | `.ci/run` |
| Synthesized instance, ideal clock | synthesized and timed | setup +777.6 ps (WC), hold +0.3 ps (BC), 479,821 cells | `make synth` |
| Gate-level netlist | stream test passes, controls known after reset | both pass on the netlist of revision 97b6a4a, whose RTL is the current one | `make gls` |
| Layout, unit by unit | routed, no DRC, slack at least 0 at WC and BC | every unit meets them at the current port budgets, figures in syn/README.rst | `make pnr BLOCK=<unit>` |
| Histogram cases against the model | every case of the test plan | all 16 pass, and `hist_register_map` | `make coverage` (`test_top_hist`) |
| Frozen bank after every swap | equal to the model, bins summing to the event count | equal and summing in every test that swaps | `make coverage` |
| Histograms of the 1,000-event run | read back at its end, equal to the model | equal, the frozen event count equal to `EVENTS`, every histogram summing to it | `make coverage` (`jet_full_occupancy_1000`) |
| Histogram unit with saturated bins | equal to its own reference | all 4 pass, bins and event counts saturating at 4 bits | `make coverage` (`test_hist`) |
| Histogram proof | 2 histograms of 4 bins, each depth stated | proved by induction at depth 2, also at 8 histograms and at the closest record spacing | `make formal` (`hist`) |
| Lint and elaboration with the histograms | clean | clean | `make lint`, `make elab` |
| Coverage with the histograms | 100% line per unit, 90% branch | 100% line and branch in `gpf_hist` | `make coverage` |
| Histogram cover points | every point hit | 20 of 20 | `make coverage` |
| Capture and playback cases against the model | every case of the test plan, six buffers and status read back | all 24 pass | `make coverage` (`test_top_spy`) |
| Capture and playback units at their ports | equal to their own reference every cycle | all 8 pass, every link and frame word read back | `make coverage` (`test_spy`) |
| Error capture in the 1,000-event run | never fires, status read at the end | still armed and busy, nothing marked | `make coverage` (`jet_full_occupancy_1000`) |
| Capture and playback proof | 2 links, 6-cycle cadence, 8-word frames, each depth stated | proved by k-induction at depth 3, covers reached at depth 40 | `make formal` (`spy`) |
| Coverage with the capture | 100% line per unit, 90% branch | 100% line and branch in `gpf_spy`, `gpf_spy_link` and `gpf_regs_spy` | `make coverage` |
| Capture cover points | every point hit | 14 of 14 | `make coverage` |

## Misses and known issues

The list holds the targets missed or met in part and the known weaknesses.
None of them hangs the block or loses or corrupts data.

- Lint, test and elaboration take more than the ten minutes aimed at (35 min 0 s of pytest with 4 jobs beside the fault runs, the proofs and a layout), and CI took 57 min 8 s there, so both the half hour and the 40 minutes aimed at are missed. The longest proof, `tau_bmc`, took 44 min 15 s of it.
- CI was not timed on two cores.
- Paths between units are timed only against the SDC budgets, and the unit ports and the instance ports are timed from different clock edges (a neighbour clock 125 ps late, and the clock pin of a flop of the instance), which agree only where that flop's tree is 125 ps deep.
- The jet chain and the register block hold by only +2.8 ps each at BC after routing, and the register-file macros have one typical timing view, so their paths are not timed at the real corners.
- `make pnr` does not check that the extracted network of a net reaches every pin of that net.
- The cone slice and the region store are over the architecture's per-unit budget of about 30,000 cells.
- The jet chain (28,259 cells), jet sums (9,038) and tau units (13,860, 19,373 and 10,719) are over the architecture's budgets.
- The exchange tracks take two more 64x64 register files.
- The jet sums unit iterates its CORDIC in one stage, not pipelined.
- The two-ended store is proved at a capacity of 4 only, and `tau_bmc` is bounded at depth 30.
- A rise of `COMMIT_BUSY` between two `STATUS` reads is caught by the scoreboards only.
- A waiting swap can be held off by records 9 cycles apart, which the unit allows and the instance never gives (48 cycles).
- A saturated histogram value (255) is tested in the `gpf_hist` unit test only.
- Fault M137 (a reset value of the capture unit's trace bank) is equivalent by reasoning but neither killed nor proved by eqy. It is not waived and is kept out of the failure count as a known issue.
- The capture proof runs at two links and 16-word buffers with the region store, framers and register block as its environment, and leaves the trace's bank and word and the late-beat bit to simulation.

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
| `make elab` | Yosys reads the whole design and fails on any latch, loop, undriven or multiply driven net, or when a flop within two flop stages of the exchange output group or a capture buffer is cleared by `rst_ni` at once, or `rst_ni` reaches them through logic alone |
| `make mutants` | Applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs its test, or proves it equivalent with eqy |
| `make formal` | SymbiYosys proofs of the sorter, the framer at both tag pairs, the track claim, the register commit, the link receiver, the two-ended store slots, the jet chain, the jet framer, the tau chains, the tau framer, the histogram banks and the capture and playback units |
| `make synth` | OpenROAD flow synthesis on ASAP7 at 320 MHz, cells per unit and slack at both corners (outside CI) |
| `make pnr BLOCK=<unit>` | Places and routes one unit in `build/` to detailed route, times it with extracted parasitics at both corners and prints its figures, failing on any violation (outside CI) |
| `make gls` | Stream test on the four lanes and reset check on the synthesized netlist of `make synth` in Icarus (outside CI) |

CI runs the suite once, on the coverage models, so `make coverage` stands in
for `make test` there. The test figures of doc/verification.rst come from such
a run. `.ci/run` installs make, ccache and the Python packages of
`dv/requirements.txt` (cocotb 2.1, cocotbext-axi, cocotbext-apb, NumPy and
pytest) where they are missing, then runs the test command. The machine must
provide Verilator 5, slang, `verible-verilog-format`, Yosys with `read_slang`,
eqy, SymbiYosys, and the OpenROAD flow scripts with ASAP7 in `$FLOW_HOME`.

## Directories

The RTL with its file lists and lint waivers is in `rtl/`, the reference model
in `dv/model/`, the tests in `dv/tests/`, the macro models in `dv/models/` and
the table of deliberate one-line test bugs in `dv/mutants/`. The proof
harnesses are in `formal/`, the flow configuration and SDC in `syn/` (nothing
that the flow writes is kept), the C register header in `sw/` and the scripts
of the make targets in `scripts/`.

The specification is in [doc/interface.rst](doc/interface.rst), the internal
contracts in [doc/microarchitecture.rst](doc/microarchitecture.rst) and the
design review in [doc/design_review.rst](doc/design_review.rst). The test plan,
the detail of each result and the known issues are in
[doc/verification.rst](doc/verification.rst), the layouts in
[syn/README.rst](syn/README.rst) and the proofs in
[formal/README.rst](formal/README.rst).
