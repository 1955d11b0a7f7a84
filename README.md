# Giulianova-PFC

Giulianova-PFC is one instance of a level-1 trigger correlator. Every 48 cycles
of a 320 MHz clock it takes one detector region on four 64-bit AXI4-Stream
links, links tracks to calorimeter clusters and muons, builds up to 72
particle-flow candidates, weights the neutral ones with PUPPI, sorts them by pt
and ships the best 46 as one 48-word CRC-protected frame on an AXI4-Stream
lane. A second lane carries a frame of the region's PUPPI candidates for a jet
finder, selected and sorted on its own. Both lanes have a fixed latency of 256
cycles. An APB4 port holds the registers, tables and counters.

```
 tracks ───► link_rx ─┐                        ┌─► puppi_vertex ─────────► puppi_cone x4 ─┐                    main keys
 hadronic ─► link_rx ─┤                        │   (3 PV sets)             (3 lane sets)   │              ┌─► sorter ──────► framer ─► out lane
 em ───────► link_rx ─┼─► regionizer ─ track ──┼─► had_linker ─┐                          ▼              │   cand_store ──┘ (2-frame buffer)
 muon+vtx ─► link_rx ─┘   (2 banks)    stream  ├─► em_linker ──┼─► pf_arbiter ──────► puppi_weight ─► packer
                ▲                              └─► mu_linker ──┘   (sums, 2 lanes)                       │   PUPPI keys
             cadence          regs: APB4, shadow copies, commit token, counters ─► every unit            └─► sorter ──────► framer ─► pup lane
                                                                                                             cand_store ──┘ (2-frame buffer)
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
- APB4 registers with shadow copies, a commit token that switches every stage
  on one event, and 51 saturating counters.

What is seen at the ports and registers is specified in
[doc/interface.rst](doc/interface.rst). The internal contracts are in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the review of the plan
in [doc/design_review.rst](doc/design_review.rst) and the test plan with the
known issues in [doc/verification.rst](doc/verification.rst). Software includes
[sw/gpf_regs.h](sw/gpf_regs.h).

@@RESULTS@@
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
