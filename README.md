# Espanola-SNN

Espanola-SNN is a sparse spiking-convolution engine for the logic die of a
stacked event-based vision sensor. It runs one convolutional spiking layer at a
time from DRAM to DRAM: 512 synaptic accumulate lanes (four output-channel
groups of two SPUs, 16 lanes each, up to four weights per lane per cycle),
gap-coded spike streams, neuron-mask gating of partial sums and four timestep
contexts in flight. The dataflow follows "SparseForge: Beyond Spike Sparsity
toward Hardware-Exploitable Neuron Pruning for Efficient SNN Acceleration"
(Sections IV and V).

```
            APB                                   AXI4 master (128-bit)
             |                                             |
   +---------v---------------------------------------------v-----------+
   | esn_regs    esn_seq --- esn_sched            esn_dma (16 reads)   |
   |               |  descriptors, tiles, batches    |                 |
   |               v                                 v                 |
   |   esn_mbuf (masks)   esn_sbuf (2,560-beat ring)   esn_wfetch x4   |
   |        |                   |                         |            |
   |   +----v-------------------v-------------------------v--------+   |
   |   | esn_group x4                                             |   |
   |   |  esn_spu x2: fetch -> 8 gap decoders -> launch (3/cycle)  |   |
   |   |              -> im2col x3 -> mask filter -> accumulator   |   |
   |   |              (4 context banks x 4 sub-banks of psums)     |   |
   |   |  esn_commit (SPU 0 + SPU 1) -> esn_neuron -> encoder      |   |
   |   +-----------------------------------------------------------+   |
   +-------------------------------------------------------------------+
```

## Features

- Layer chains from descriptors in DRAM, each layer reading the previous
  layer's output regions.
- Per-layer shapes at run time: maps up to 128 x 128, 1 to 512 input and
  output channels, kernels 1, 3, 5 and 7, stride 1 or 2, zero padding, 1 to 32
  timesteps, input and output codeword widths of 3 to 8 bits.
- 2:4 sparse int8 weights, resident per output pass when they fit and
  streamed per batch of two timesteps otherwise.
- Gap-coded row packets with EXT chains of any length, checked row
  directories and headers (a failing row is loaded empty and counted).
- Aligned 8-way merge issuing up to three events per cycle per SPU, implicit
  im2col, per-SPU mask index with three lookups per cycle, bundled
  read-modify-write accumulation with forwarding, 24-bit saturating psums.
- Decoupled contexts with strict per-group commit order, LIF with 8-bit leak,
  reset to zero or by subtraction, final membranes and class spike counts
  written on request.
- Descriptor checks, AXI error and abort handling through one flush, and
  performance counters over APB.

The register map, memory formats and error behaviour are in
`doc/interface.rst`, the design in `doc/microarchitecture.rst`, the review
findings in `doc/design_review.rst` and the test plan in `doc/test_plan.rst`.
Software uses `include/esn_regs.h`.

## Building and testing

The test command is

    make lint elab test

`.ci/run` installs what is missing and runs it. `make test` runs every unit
testbench (`make unit-<name>`), the reference model's own checks
(`make model-check`, including the NumPy cross-check) and the top-level list
(`make test-top`); `make test-top-long` holds the longer runs. Simulation is
Verilator 5.052 with assertions on and random initial flop and RAM contents;
lint is Verilator `-Wall` and slang, and `make elab` reads the design in Yosys
and checks for latches, logic loops and bad drivers. Both check every top
listed in `TOPS` in the Makefile, and a top without its file list fails
them. `JOBS` sets the parallelism: independent goals and the parts of
`make test` run side by side in `JOBS` slots, so the unit testbenches build
and run while the top-level testbench builds, and the top-level tests run
`JOBS` at a time. Each part prints its own summary line.

`make mutants` runs the 30 deliberate one-line faults of
`dv/mutants/mutants.tsv`, each on a copy of the sources, against the unit
testbench that should catch it. It is not part of `make test`, and the test
plan describes the table and its results.

## Measured results

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Synaptic adds on the target layer (64 to 64 channels, 32 x 32, 3 x 3, T = 4, 90% sparsity, half retained) | at least 35% of 512 per cycle | 26.8% (26,153 cycles, 3,591,998 adds) | `make test-top`, test `perf_target` |
| Average SPU utilization with one context skewed to four times the events | above 0.6 | 0.84 | `make test-top`, test `perf_skew` |
| Aligned events per cycle from one launch unit, unthrottled | at least 1 | 2.96 to 2.97 | `make unit-launch` |

SPU utilization is the sum of `SPU_BUSY0` to `SPU_BUSY7` divided by eight
times `CYCLES`, with an SPU busy exactly as `SPU_BUSY` is defined in
`doc/interface.rst`: while it waits for or reads the weight block of a pair of
its current item, or holds a pair in its launch.

The performance tests also print where each SPU's cycles go, counted by a
bound testbench monitor from START to done. Each cycle of each SPU falls in
exactly one class; the fractions below are over all eight SPUs, as printed by
`make test-top`.

| Cycles of an SPU | `perf_target` | `perf_skew` |
|---|---|---|
| Launching events | 0.548 | 0.271 |
| Launch held by the mask filter or the accumulator | 0.166 | 0.590 |
| Decoders starved on S-Buffer reads within a pair | 0.002 | 0.001 |
| Pair change | 0.009 | 0.001 |
| Waiting for weight blocks | 0.000 | 0.000 |
| Item hand-over | 0.000 | 0.000 |
| Waiting for the masks of the item's tile | 0.032 | 0.024 |
| No window item ready | 0.227 | 0.113 |
| Waiting for a context slot or a commit | 0.016 | 0.000 |
| Job length in cycles | 24,585 | 37,427 |
| Cycles from START to the first add | 2,088 | 2,481 |
| Cycles from the last add to done | 2,441 | 2,325 |

The same layer over spike sparsity, from `make test-sparsity`, for
information (0.5 of the output lanes retained in every case):

| Spike sparsity | ADDS / (512 x CYCLES) | SPU utilization | Events per cycle per SPU | Cycles |
|---|---|---|---|---|
| 50% | 0.357 | 0.954 | 0.714 | 98,671 |
| 90% | 0.286 | 0.727 | 1.637 | 24,574 |
| 95% | 0.154 | 0.604 | 1.034 | 23,081 |
| 99% | 0.031 | 0.510 | 0.237 | 22,710 |

At 95% and 99% sparsity the pair change takes 13% and 39% of SPU cycles.

`make synth` synthesizes `esn_spu` and `esn_group` for ASAP7 through the
OpenROAD flow in `$FLOW_HOME` and prints cells, RAM macros and the worst setup
paths at the slow corner (WC) for one 533 MHz clock, followed by the failing
endpoints grouped by start and end register. `make synth-<module>` runs one
module, for example `make synth-esn_mem` for the whole design. `syn/` holds
the flow configuration, the constraints and the report script. The slack is
taken after synthesis with the drivers sized as the floorplan step would size
them, and with no wires. There is no `make pnr` target so far.

| Block | Cells | RAM macros | Worst setup slack (WC) | Measured by |
|---|---|---|---|---|
| `esn_spu` | 387,862 | 140 | +234 ps | `make synth-esn_spu` |
| `esn_neuron` | 42,513 | 8 | +153 ps | `make synth-esn_neuron` |
| `esn_group` | not run | | | `make synth-esn_group` |
| `esn_mem` | not run | | | `make synth-esn_mem` |

The first `esn_spu` run on this design gave 375,030 cells and -119 ps. All of
its 585 failing endpoints were in the fetch unit. The row dispatcher picked
the broadcast span of a row with a chain of eight compare-and-select steps
behind the row queue's read mux, and the launch's pops reached the decoder
stream FIFOs through a subtract and compare per entry. The row queue now has
a head register, the span is chosen by comparing all pairs of columns at
once, the decoder prepares its FIFO contents for every pop count so the pop
only selects, and the decoders take the layer settings from local flops. The
worst paths left start at layer settings inputs, which the constraints give
30% of the cycle outside the block. In `esn_neuron` the leak multiply after
the membrane read was the worst path at +51 ps, from the leak input. The leak
is now loaded into a flop while the unit is idle, and the threshold compare of
the fire stage is the worst path left.

## Known issues

| Item | Reason |
|---|---|
| Target-layer throughput is 28.5% of peak against 35% | Two changes were measured. Loading windows while the tile's masks load, with a mask loader that keeps a whole tile in flight, moved the figure from 26.8% to 28.5%. Requesting a resident pass's weights after the first tile's masks changed it by less than 0.1%. The remaining losses are in the breakdown above: the launch is held by the mask filter and the accumulator in 17% of SPU cycles, and most of the 23% without a window item lie before the first add (the first tile's masks arrive 2,345 cycles after START, read in turn with the pass's weights) and after the last add (the commit and the writes of the last tile). `perf_target` fails and is listed in `TB_KNOWN_FAIL`. |
| `top_abort_streamed` (in `make test-top-long`) fails | The encoder's input_held and the neuron unit's encoder_stable checks fire in the clear cycle of the flush after an abort on a streamed layer. The checks need the clear cycle excluded, as was done for the encoder's write handshake; not yet rerun. Listed in `TB_KNOWN_FAIL`. |
| `make test-top-long` is outside CI | Its last full run passed 9 of its 10 tests, with `top_abort_streamed` the known failure. |
| `esn_sensor` and the event binner are not built | Its interface rules are fixed in `doc/interface.rst`; the RTL and tests are still to be written. |
| No coverage or formal targets in CI | The launch proof harness is in `dv/formal/launch/`; its one-cycle properties were proved unbounded once, and its cross-beat ordering proof did not finish. |
| `make mutants` fails on one row and is outside CI | Row m08 (every gap-decoder descriptor sent through the private queue) survives, because it only delays broadcast rows by a cycle and no unit test bounds the decoder latency. The run takes longer than CI allows, mostly in the three `eqy` proofs. |
| `esn_group` and `esn_mem` are not synthesized | `make synth-esn_spu` took 24 to 42 minutes on a shared machine, and a group holds two SPUs besides the commit, neuron and encoder units, so its run did not fit beside the fixes. Of the group's own units only `esn_neuron` has been timed on its own. The commit unit, the encoder and every path between units of a group are untimed. |
| `esn_fetch.sv` is about 1,300 lines | It should be split into the pair sequencer, row walker and dispatcher. |
| `make lint elab test` is above its aim of 10 minutes | With lint, elaboration, the unit testbenches and the model checks now running beside the top-level testbench build, `time make JOBS=8 lint elab test` took 35 minutes on a shared machine whose load average stayed between 12 and 33 during the run, so it gives no figure for a quiet machine. The critical path is the top-level testbench build: Verilator's conversion of the full design is single-threaded (about 4 minutes here on a loaded machine, 12 during this run), followed by about 390 C++ files. Verilator's lint of the full design also spends 1.5 to 5 minutes in conversion. |
| Performance at 99% sparsity is read-bound in the fetch unit | About 0.75 S-Buffer reads per cycle per SPU; the end-of-pair header wait and the item hand-over cost 20 to 30 cycles each. |
