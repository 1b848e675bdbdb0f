# Espanola-SNN

Espanola-SNN is a sparse spiking-convolution engine for the logic die of a
stacked event-based vision sensor. It runs one convolutional spiking layer at a
time from DRAM to DRAM: 512 synaptic accumulate lanes (four output-channel
groups of two SPUs, 16 lanes each, up to four weights per lane per cycle),
gap-coded spike streams, neuron-mask gating of partial sums and four timestep
contexts in flight. The dataflow follows "SparseForge: Beyond Spike Sparsity
toward Hardware-Exploitable Neuron Pruning for Efficient SNN Acceleration"
(Sections IV and V).

Two tops are shipped. `esn_mem` is the engine alone, memory to memory.
`esn_sensor` adds the event binner `esn_binner`, which takes address events
from the sensor on an AXI4-Stream slave, bins them into timestep windows,
writes them as the first layer's input spikes, starts the layer chain after T
windows and sends the classifier layer's spike counts out on a second stream.

```
   AXI4-Stream events (esn_sensor)          APB           AXI4 master (128-bit)
        |                                    |                       |
   +----v-----------+   +--------------------v-----------------------v-------+
   | esn_binner     |   | esn_regs    esn_seq --- esn_sched   esn_dma         |
   |  intake        |   |               |  descriptors, tiles, batches        |
   |  2 bitmaps     +--->               v                                     |
   |  scan -> gap   |   |   esn_mbuf (masks)  esn_sbuf (ring)  esn_wfetch x4  |
   |  encoder       |   |        |                |                 |         |
   |  region sets   |   |   +----v----------------v-----------------v------+  |
   |  class counts  <---+   | esn_group x4                                 |  |
   +----+-----------+   |   |  esn_spu x2: fetch -> 8 gap decoders ->      |  |
        |               |   |    launch (3/cycle) -> im2col x3 ->          |  |
        v               |   |    mask filter -> accumulator (psum banks)   |  |
   AXI4-Stream class    |   |  esn_commit -> esn_neuron -> gap encoder     |  |
   counts (esn_sensor)  |   +----------------------------------------------+  |
                        +------------------------------ esn_core -------------+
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
- In `esn_sensor`: 64-bit address events and time markers with 32-bit
  microsecond timestamps compared modulo 2^32, two 128 x 128 x 2 bitmaps
  closed by window length or idle timeout, backwards and out-of-range words
  dropped and counted, two input region sets so binning overlaps inference,
  chain starts after T windows, class spike counts on a stream, and a
  copy of every ended chain's result registers with overrun detection.

The register map, memory formats and error behaviour are in
`doc/interface.rst`, the design in `doc/microarchitecture.rst`, the review
findings in `doc/design_review.rst` and the test plan in `doc/test_plan.rst`.
Software uses `include/esn_regs.h`.

## Building and testing

The test command is

    make lint elab test mutants formal

`.ci/run` installs what is missing and runs it as four commands, `make lint
elab`, `make test`, `make mutants` and `make formal`, one after another,
because side by side their Yosys elaborations, testbench builds and mutant
builds need more memory than a 24 GB machine has. A failing goal does not stop
the ones after it, but fails the run. `make test` runs every unit
testbench (`make unit-<name>`), the reference model's own checks
(`make model-check`, including the NumPy cross-checks of the layer and binner
models), the `esn_mem` top-level list (`make test-top`) and the `esn_sensor`
list (`make test-sensor`); `make test-top-long` and `make test-sensor-long`
hold the longer runs. Simulation is Verilator 5.052 with assertions on and
random initial flop and RAM contents. Every top-level test has a cycle
watchdog of four times the cycles of its clean run (`dv/tb/watchdog.mk`), so a
hang fails within seconds. Lint is Verilator `-Wall` and slang, and
`make elab` reads the design in Yosys and checks for latches, logic loops and
bad drivers. Both check every top listed in `TOPS` in the Makefile. A top is
the core's file list `rtl/esn_core.f` followed by its own `rtl/<top>.f`.
`JOBS` sets the parallelism: independent goals and the parts of `make test`
run side by side in `JOBS` slots, and each part prints its own summary line.

Most of the time of `make test` goes into the two top-level testbench builds.
Verilator's conversion of the full design is single-threaded, and nearly 90%
of the C++ it writes (139 MB for `esn_mem`) is specialized per instance, so
each of the 64 gap decoders gets its own copy. `make tb-build COVERAGE=0` took
7 min 40 s and `make sensor-build COVERAGE=0` 8 min 39 s with `JOBS=2` on a
loaded machine, each with a 2.1 GB peak. With line and branch coverage,
`make sensor-build` took 18 min 4 s (1,038 s of CPU time, 1.94 GB peak) with
`JOBS=2` at a load of about 10. The evaluation code is compiled
with `-O1` instead of Verilator's default `-Os`, which took about 20% off the
compile time of one evaluation unit when both settings were compiled side by
side (`make tb-build`, 117 s against 93 s of CPU time); simulation times did
not change beyond the noise. Hierarchical verilation, with one verilated SPU
or group serving every instance, does not build today (see the known issues).

`make mutants` runs the deliberate one-line faults of `dv/mutants/mutants.tsv`
(117 rows, at least two in every unit of both tops), each on a copy of the
sources, against the testbench that should catch it, and prints how many rows
were killed, proved equivalent, waived or left. It fails unless every row is
killed or proved. Of the 117 rows, 104 are killed by their test and 13 are
proved equivalent, and none is waived. Six of the proofs compare the original
and the mutated module side by side in `eqy` or SymbiYosys, from a
configuration in `dv/mutants/proofs/`. The five rows killed by a top-level
test build a whole testbench each, so they start first, at most three at a
time. The rows take their job slots from the same pool as the rest of the
command. A killed or proved row's copy and build are deleted as soon as it
ends, because the builds of the whole table would take about 25 GB of disk.
A row that errs, times out or is not run counts as a failure, and the last
lines of its log are printed. The test plan describes the table and its
results.

`make test` ends with `make cover-report`, which sums the functional cover
points that the bound cover modules of both tops print and fails when a
required point has no hit, and with `make coverage`, which merges the line and
branch coverage that the same runs wrote and fails when an RTL unit is below
90% of its lines or of its branches. Every testbench is built with Verilator's
line coverage, which includes its branch points, at its usual optimization
(`COVERAGE=0` builds without it and skips the summary). A point counts as hit
when any instance of its module hit it. Lines are left out of a unit's count
only through `dv/cover/coverage_waivers.tsv`, each range with its reason.
`make formal` runs the SymbiYosys proofs of `dv/formal/` at four streams and
two contexts (three streams for the launch's progress task): eighteen tasks,
each capped at ten minutes, `JOBS` at a time, all of which must end proved or
reach their covers. `make pnr` lays out every unit through the OpenROAD flow
(see Layout below). It is not part of the test command, and it fails today
(see the known issues).

`make gls-<top>` is the netlist check of the release. It runs a synthesized
netlist in Icarus Verilog with the ASAP7 cell models and our RAM macro
models (`dv/gls/asap7_rams.v`), from X in every flop and RAM and with every
input idle, through five cycles of reset and 400 cycles after its release.
It fails if an output listed in `dv/gls/<top>.tsv` (the AXI and APB
handshakes, `wlast`, `pslverr`, `irq_o` and the sensor's streams) is
unknown in a cycle after the release or off its reset level during reset,
or if another output not marked there as payload is unknown at the end.
The netlist of a whole top is assembled from the group netlist and the top
netlist of `make timing-<top>`, which runs first when they are missing or
older than the sources. Any other block takes the netlist of
`make synth-<block>`. `make gls-tb` runs `top_smoke` on the `esn_mem`
netlist in Verilator with the testbench of `dv/tb`, without its binds and
monitors. `make gls-core-<top>` runs the top netlist with the groups as
black boxes, which drive X where the group check leaves the group's outputs
unknown. None of these targets is part of the test command.
`make gls-esn_group` passes on the 805,800 cells of the group netlist, and
`make gls-core-esn_mem` and `make gls-core-esn_sensor` pass on the core
netlists (221,264 and 273,676 cells). The whole tops do not fit the machine
in Icarus, and no top-level test has run on a netlist (see the known
issues).

## Measured results

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Synaptic adds on the target layer (64 to 64 channels, 32 x 32, 3 x 3, T = 4, 90% sparsity, half retained) | at least 35% of 512 per cycle | 34.2% (3,591,998 adds in 20,510 cycles) | `make test-top`, test `perf_target` |
| Average SPU utilization with one context skewed to four times the events | above 0.6 | 0.871 | `make test-top`, test `perf_skew` |
| Aligned events per cycle from one launch unit, unthrottled | at least 1 | 2.96 to 2.97 | `make unit-launch` |
| Lowest line and branch coverage of an RTL unit | at least 90% of lines and of branches | 97.0% of lines (`esn_membrane_writer`), 97.9% of branches (`esn_wfetch`), 56 of 56 units pass | `make test` (its `make coverage` step) |

SPU utilization is the sum of `SPU_BUSY0` to `SPU_BUSY7` divided by eight
times `CYCLES`, with an SPU busy exactly as `SPU_BUSY` is defined in
`doc/interface.rst`: while it waits for or reads the weight block of a pair of
its current item, or holds a pair in its launch. Throughput is `ADDS`
divided by 512 times `CYCLES`, the register that counts from the cycle after
the `START` pready cycle to the last cycle before `DONE`. Both figures come
from one run of the two tests with the rules that `make test-top` uses
(`make tb-result-perf_target tb-result-perf_skew`, on a `COVERAGE=0` build).

Both tests run against the testbench memory with its default settings. The
first beat of a read burst comes 250 cycles after its AR handshake
(`+latency`), and a write response 40 cycles after the burst's last data beat
(`+wlatency`). The memory adds no
backpressure (`+bp` is 0), so its ready outputs stay high except when one of
its queues is full (32 read bursts, 8 write bursts or 64 write beats).

The performance tests also print where each SPU's cycles go, counted by a
bound testbench monitor over the same cycles as `CYCLES`. Each cycle of each
SPU falls in exactly one class. The fractions below are over all eight SPUs,
from the same run.

| Cycles of an SPU | `perf_target` | `perf_skew` |
|---|---|---|
| Launching events | 0.658 | 0.359 |
| Launch held by the mask filter or the accumulator | 0.098 | 0.509 |
| Decoders starved on S-Buffer reads within a pair | 0.011 | 0.002 |
| Pair change | 0.037 | 0.001 |
| Waiting for weight blocks | 0.016 | 0.000 |
| Item hand-over | 0.001 | 0.000 |
| Waiting for the masks of the item's tile | 0.010 | 0.007 |
| No window item ready | 0.168 | 0.122 |
| Waiting for a context slot or a commit | 0.000 | 0.000 |
| Job length in cycles (`CYCLES`) | 20,510 | 28,287 |
| Cycles from START to the first add | 1,222 | 1,312 |
| Cycles from the last add to done | 2,340 | 2,306 |
| Bundles, events and columns per bundle | 125,260, 2.75, 3.60 | 196,835, 1.91, 3.98 |
| Bundles carrying part of a split event | 0.189 | 0.685 |

The same layer over spike sparsity, from `make test-sparsity`, for
information (0.5 of the output lanes retained in every case), measured on the
fetch unit with its row walker keeping a whole item's row table entries, before
the timing changes of the neuron unit and the accumulator were merged. SPU
utilization was recorded at 95% and 99% only.

| Spike sparsity | ADDS / (512 x CYCLES) | SPU utilization | Cycles |
|---|---|---|---|
| 50% | 0.473 | not recorded | 74,546 |
| 90% | 0.343 | not recorded | 20,607 |
| 95% | 0.174 | 0.637 | 20,482 |
| 99% | 0.035 | 0.488 | 20,417 |

At 95% and 99% sparsity the pair change takes 13% and 32% of SPU cycles
(17% and 42% before the row walker kept the table entries), and at 50% the
launch is held by the accumulator in 63% of them. The pair change's cost cycle
by cycle is in `doc/microarchitecture.rst`.

`make synth` synthesizes `esn_spu` and `esn_group` for ASAP7 through the
OpenROAD flow, then times both whole tops (`make timing-esn_mem` and
`make timing-esn_sensor`, below), and in `$FLOW_HOME`. Each run prints cells, RAM macros and the worst setup
paths at the slow corner (WC) for one 533 MHz clock, followed by the failing
endpoints grouped by start and end register, the worst hold slack at the fast
corner (BC) and the recovery and removal slack of the reset's release.
`make synth-<module>` runs one module, for example `make synth-esn_mem` for
the whole design. A group and the tops are synthesized hierarchically, with
each unit and parameter set mapped once, and timed flat. The group and SPU numbers are input ports tied at the
instantiation, so the eight SPUs and the four groups share one module each.
The binner's modules and `esn_sensor` are read with `rtl/esn_sensor.f` in
place of `rtl/esn_mem.f`. `make synth-esn_sensor` synthesizes the sensor top
with `esn_group` as a black box, and `syn/assemble.py` fills it with the group
module of the `esn_mem` netlist before timing. `syn/` holds the flow
configuration, the constraints and the report scripts. The slack is taken
after synthesis with the drivers sized as the floorplan step would size them,
and with no wires. The resizer inserts no buffers before placement, so the
timing step first builds a buffer tree of fanout 16 on every net that drives
asynchronous reset or set pins.

`make timing-esn_mem` and `make timing-esn_sensor` time a whole top. The group
is synthesized and timed on its own (`make timing-model-esn_group`), and its
timing run writes an extracted timing model of the group per corner
(`write_timing_model`) and an abstract LEF (`syn/block_lef.py`). The top is
then synthesized with `esn_group` as a black box and timed flat with the
group's models in place of the four instances, so every path between the
core's units and the groups is timed through the groups' boundary arcs. The
group's own report and the top's report together cover the whole design.

The block has one reset. `esn_sync_reset` in each top releases it on the
second clock edge, and its last flop (`u_sync_reset.sync_q[1]`) drives the
asynchronous reset or set pin of every control flop below the top. Below the
tops `rst_ni` is therefore an input like any other, with the same input
delays, and every timing run checks recovery at WC and removal at BC at those
pins. Only a top's own `rst_ni` port is not timed, because it reaches nothing
but the two synchronizer flops, and the timing step fails if it reaches
anything else. OpenSTA's model writer turns the group's recovery and removal
checks, with the group's own reset tree, into a rising setup arc and a rising
hold arc of its `rst_ni` pin. A whole-top run thus times the path from
`sync_q[1]` through the top's tree into each group against the group's worst
flop, and reports it on a line of its own besides its setup and hold figures.
Like every figure before layout, the release is timed with an ideal clock and
no wires, and removal, like hold, is for information only until the clock
tree exists. The model's arcs are single values that do not depend on the
slew at the pin, and the trees are the timing step's, not the layout's.

| Block | Cells | RAM macros | Worst setup slack (WC) | Measured by |
|---|---|---|---|---|
| `esn_spu` | 327,270 | 156 | +62 ps (hold -80 ps at BC) | `make synth` (46 min for the SPU's mapping, 1.8 GB) |
| `esn_spu`, mapped unit by unit | 332,565 | 156 | -30 ps, TNS -1,293 ps over 108 endpoints, all in the accumulator (hold -80 ps at BC) | `make synth-esn_spu SYNTH_HIERARCHICAL=1`, with the head valid flops |
| `esn_gap_decoder` | 11,532 | 2 | +440 ps (hold -80 ps at BC) | `make synth-esn_gap_decoder` |
| `esn_neuron` | 32,530 | 16 | +47 ps (hold -80 ps at BC) | `make synth-esn_neuron` |
| `esn_accum` | 153,560 | 128 | +70 ps (hold -33 ps at BC) | `make synth-esn_accum` |
| `esn_commit` | 25,124 | 4 | +822 ps (hold -80 ps at BC) | `make synth-esn_commit` |
| `esn_gap_encoder` | 69,989 | 0 | +1 ps | `make synth-esn_gap_encoder` |
| `esn_binner` | 50,950 | 8 | +147 ps | `make synth-esn_binner` |
| `esn_group` | 805,800 | 332 | +80 ps (hold -80 ps at BC) | `make timing-model-esn_group` (22 min, 4.4 GB) |
| `esn_mem` | 3,444,460 | 1,388 | +203 ps (hold -52 ps at BC) | `make timing-esn_mem`, the group by its model (8 min with the group's model up to date, 1.6 GB) |
| `esn_sensor` | 3,496,872 | 1,396 | +138 ps (hold -52 ps at BC) | `make timing-esn_sensor`, the group by its model (8 min with the group's model up to date, 1.9 GB) |

The `esn_spu`, `esn_commit`, `esn_group`, `esn_mem` and `esn_sensor` rows come
from the current design with the reset timed. The other rows were measured before the
reset was timed and were not rerun. The whole-top figures cover the top's own
paths and the paths into and out of the groups, so a top meets 533 MHz only
when the group's row does as well, and all three do. The group's worst path
runs from a layer setting input, which has 30% of the cycle as its input
delay, into the encoder's block offset. In both tops it runs from the APB
enable, into the register block's `LAYERS_DONE` in `esn_mem` and into the
binner's result staging in `esn_sensor`.

| Block | Recovery slack (WC) | Removal slack (BC) | Measured by |
|---|---|---|---|
| `esn_group` | +1,071 ps, 0 of 8,856 endpoints at or below 0 ps | +33 ps, 0 of 8,856 | `make timing-model-esn_group` |
| `esn_mem` | +1,556 ps, 0 of 6,106 endpoints, and +1,373 ps at the four groups' `rst_ni` | +50 ps, 0 of 6,106, and +128 ps at the groups' `rst_ni` | `make timing-esn_mem` |
| `esn_sensor` | +1,556 ps, 0 of 7,608 endpoints, and +1,363 ps at the four groups' `rst_ni` | +54 ps, 0 of 7,608, and +132 ps at the groups' `rst_ni` | `make timing-esn_sensor` |
| `esn_commit` | +1,185 ps, 0 of 28 endpoints | -6 ps, 28 of 28 | `make synth-esn_commit` |

A top's path into a group's `rst_ni` ends at the model's arcs, which hold the
group's worst internal recovery and removal requirement (193 ps and -120 ps at
WC, 97 ps and -63 ps at BC). A unit's removal slack is taken from its port's
minimum input delay of 20 ps, which counts from the ideal clock edge, as its
hold slack is. In the tops the release comes from `sync_q[1]` itself.

The group's failing endpoints were on the loop from a decoder's stream FIFO
through the launch back to its pop (`out_count_q` to `out_q`). A group is
mapped unit by unit, and ABC buffers a net of large fanout as a chain of small
buffers, because it takes every module input as arriving at the clock edge.
`out_count_q` passed four buffers before the head valid compare, and `pop_i`
six before the entry selects. The head valids now come from flops of their
own. Mapped unit by unit like the group, the SPU then has no failing decoder
or launch endpoint, and the loop has +264 ps. In the flat `make synth-esn_spu`
run, the fetch walker's kept row table has +862 ps on its worst path. A RAM
macro column that holds one slice is written whole, so its write mask pins
are now tied high and its write enable drives one pin per macro instead of
65. With both changes `make timing-model-esn_group` has no failing endpoint
(+80 ps).

The top runs failed at heavily loaded nets that nothing buffers before
placement, because the resizer only resizes cells there. The weight
fetcher's `wfetch_spu_write_valid_o` drove the write mask of every W-Buffer
RAM tile of a group, 3.2 pF in the group's model (-3,759 ps), and the DMA's
read valid drove the M-Buffer beat RAM's write masks (-1,386 ps). With the
write masks of single-slice RAM columns tied high, `make timing-esn_mem`
has no failing path (+203 ps). The weight fetcher's filling bits, the
S-Buffer loader's header check, the APB write decode and the sequencer's
clear and flush also come from flops of their own now. Besides the two mask
nets `esn_sensor` failed from the APB enable into the binner's counters
(-158 ps over 5 endpoints).
That path ran from an APB `START` in its pready cycle through the binner's
start pulse into the carry chain of `BIN_STARTS`. The counter now takes its
step from a flop, and the binner decodes its writes from the flopped write
word. In `make synth-esn_binner` the start pulse's worst endpoint then has
+1,147 ps (+208 ps before, both with the 30% input delay at the binner's
port), and `make timing-esn_sensor` has no failing path (+138 ps).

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

## Layout

`make pnr` takes every unit through the stock OpenROAD flow for ASAP7, from
floorplan to the final stage, with `syn/config.mk` and `syn/constraint.sdc`,
the same configuration and constraints as synthesis. The group and the tops
are far past 40,000 cells and do not fit the flow on a 24 GB machine, so they
are laid out unit by unit: the SPU's fetch units, decoder, launch, im2col,
mask filter, issue stage and lanes, the accumulator's lane mask RAM
(`esn_ram_1r1w` at 128 by 16 bits), the group's commit, neuron unit, row
encoder and packet writer, the core's units, the S-Buffer's check, loader and
ring, the reset synchronizer and the binner's six units (32 in all, listed in
the Makefile). The accumulator's lanes are laid out at 4 of their 16 lanes
(`Lanes`), which keeps every per-lane path. The S-Buffer's loader (62,464
cells) and ring (44,872) have no size parameter and are laid out whole. The
glue of `esn_spu`, `esn_group`, `esn_core`, `esn_accum`, `esn_fetch`,
`esn_gap_encoder`, `esn_sbuf` and `esn_binner` is not laid out on its own.

A block passes when every net is routed, detailed routing leaves no
violation, and no setup, hold, recovery or removal path has negative slack
at WC or BC on the routed parasitics (`syn/corners.tcl`).
`syn/pnr_report.py` prints each block's figures, and the target fails when
any block misses or stops. `PNR_PARALLEL` blocks run at once, each with
`JOBS` threads, and at most `PNR_ROUTES` of them route at once, because
detailed routing took up to 10 GB for a unit of 34,000 cells. The flow runs
serially by default, which takes many hours.

The input ports' minimum delay of 20 ps counts from the ideal clock edge,
while the flops see 250 to 330 ps of clock tree at WC, so every input that
reaches a flop needs about 350 ps of extra delay. With plain buffers
`esn_commit` took 19,460 hold buffers for 1,286 endpoints and global routing
ended with 31 overflows. The hold repair now uses the library's hold buffers
(`HB*xp67`), which the platform otherwise keeps out with its other weak
cells (`syn/hold_repair.tcl`), and takes about 6,500 of them, so global routing of
`esn_commit` ends with no overflow at 14.8% of the routing resources. Detailed
routing then moved its hold slack by up to 22 ps from the estimate after
global routing, so the repair now aims at 20 ps of setup slack and 30 ps of
hold slack (`SETUP_SLACK_MARGIN`, `HOLD_SLACK_MARGIN`).

The units that passed, from `make pnr PNR_PARALLEL=5 PNR_ROUTES=3 JOBS=2`
(slack in ps; the others are in the known issues). Their steps up to clock tree
synthesis ran earlier, through the flow's own targets with the same
configuration but before the repair margins were set:

| Unit | Cells | Macros | Die (um^2) | Setup WC | Hold WC | Setup BC | Hold BC |
|---|---|---|---|---|---|---|---|
| `esn_im2col` | 322 | 0 | 101.0 | +65.7 | +90.6 | +417.2 | +25.6 |
| `esn_sync_reset` | 75 | 0 | 100.0 | +1066.0 | +118.2 | +1167.8 | +29.3 |
| `esn_binner_sets` | 453 | 0 | 400.0 | +388.2 | +131.0 | +562.8 | +40.0 |
| `esn_binner_regs` | 3,660 | 0 | 866.7 | +66.8 | +96.7 | +399.2 | +21.1 |
| `esn_fetch_dispatch` | 4,805 | 0 | 1,180.8 | +43.7 | +96.2 | +399.2 | +22.8 |
| `esn_binner_results` | 5,216 | 0 | 1,168.4 | +135.3 | +97.7 | +455.1 | +23.0 |
| `esn_sched` | 5,473 | 0 | 1,246.2 | +212.0 | +115.5 | +483.2 | +23.4 |
| `esn_fetch_walker` | 7,132 | 0 | 2,011.2 | +97.4 | +107.5 | +424.0 | +20.7 |
| `esn_wfetch` | 7,263 | 0 | 1,833.3 | +278.9 | +110.3 | +824.9 | +24.2 |
| `esn_binner_class` | 8,474 | 0 | 2,301.4 | +38.5 | +111.6 | +406.9 | +22.5 |
| `esn_ram_1r1w` | 12,226 | 0 | 4,140.8 | +128.6 | +119.4 | +714.1 | +30.8 |
| `esn_gap_writer` | 15,056 | 0 | 4,346.2 | +49.3 | +87.4 | +395.5 | +23.6 |
| `esn_gap_decoder` | 14,307 | 2 | 4,539.1 | +69.0 | +100.7 | +779.3 | +13.4 |
| `esn_mbuf` | 15,398 | 4 | 6,627.6 | +24.5 | +100.5 | +727.9 | +21.6 |
| `esn_mask_filter` | 15,097 | 2 | 5,439.8 | +65.8 | +99.8 | +413.0 | +11.9 |
| `esn_dir_prefetch` | 17,552 | 0 | 4,969.3 | +36.2 | +87.7 | +404.4 | +24.7 |

## Known issues

| Item | Reason |
|---|---|
| Target-layer throughput is 34.2% of peak against 35% | `perf_target` reaches 0.342 of the 512-add peak (3,591,998 adds in 20,510 cycles of `CYCLES`, `make test-top`). 35% needs at most 20,044 cycles at those adds. It fails and is listed in `TB_KNOWN_FAIL`. Four rounds of changes were measured. The first two are described in the test plan (bundles that split events, early directory and weight reads and membrane runs took it from 31.9% to 34.2%; a short last tile made it slower and was not merged). The third kept a whole item's row table entries in the fetch unit's row walker: pair changes fell from 4.0% to 3.7% of SPU cycles on the target layer (from 17% to 13% at 95% and from 42% to 32% at 99% sparsity) but the layer gained only two cycles, because almost all of its pair-change cycles fall in the layer start, where each pair waits for its weight block. The fourth held weight reads while a mask request is offered, took a chained layer's cut tile ahead of its first-pass weights and let the DMA take the next write request during the current one's data: on a branch, the first add moved from 1,222 to 1,206 cycles and the drain to 2,273 cycles (2,340 on the merged design), for 0.343 (20,440 cycles, `perf_target`'s arguments on a testbench built from that branch). It has not run the full lists and is not merged. A trace of the layer bounds what the start and the drain can give: the first tile has 256 mask beats, handed to each group at one entry per cycle, so the first add cannot come much before cycle 1,140, and the drain carries 2,191 beats (the last tile's membranes and the last context's packets and directories) plus about 64 cycles of request and response latency. With the 16,945 cycles of compute that gives about 20,345 cycles, or 0.345. Reaching 35% needs a change to the compute part or to the rule that an SPU starts only with all of its tile's mask entries. |
| Masks, weights and windows of the next layer wait for the layer boundary | The next layer's descriptor is read and checked, and its row pointer tables are read and its first tile cut, while the current layer drains. Their errors are held until the current layer has completed, and an error or abort of the current layer drops them. The masks, resident weights, the first window's directory and the windows still wait for the current layer's last write response, because their storage is in use until then. A chain of two target layers spends 3,150 cycles between the first layer's last add and the second's first add, against 3,565 before (`make tb-perf_chain`, long list). At the boundary a resident layer sends its first-pass weight commands before the issuer takes the waiting tile, so up to 12 weight bursts can queue ahead of the first tile's masks. At the top level the row pointer case of `top_next_read_err` and both chains of `top_next_err_dropped` go through the held path. `top_next_err_dropped` fails layer 0 with a late class count write error while an error response on layer 1's row pointer table or descriptor is held, and the held error is dropped (`make test-top`). A held mask or weight error cannot meet a write error of the current layer at the top level, because those reads wait for its last write response. `unit-seq` covers both. |
| A class consumer that never takes a presented word holds `BUSY` | A flush waits for the class word already presented on `m_axis_cls`, so that no word of a stopped frame follows `ERROR` or `ABORTED`. Only a reset recovers from a consumer that stalls forever. |
| Some testbench checks are weaker than they look | The structure read check of both tops takes `LAYERS_DONE` and `ERR_CODE` at each chain end. It requires every descriptor, row pointer table, mask stream and present weight block of the layers done to be read in full. It also requires the field beats of the descriptor of a layer that stopped on its descriptor or its table, and for `MASK_TABLE` one broken entry of that layer's tables. It fails a beat past a structure's end, a table, mask or weight beat requested before every field beat of its descriptor, and any read of a layer that the outcome rules out. The interface fixes no read count, so how often each structure is read is printed and not checked (`make test-top` read each once per use, except the streamed layer of `top_maps_1x1`, whose weight blocks were read four times). Only `top_next_desc_prefetch` requires one read of every descriptor (`+read_once=desc`). The reserved descriptor beats, the absent weight columns and the other structures of the layer that stopped may be read or not. The masks behind a broken table are kept within their block's stride, which is the check's own bound, and the input regions are checked only against their allocated areas. Around a chain's end the abort tests accept either outcome within four cycles. `top_err_end` aims B and R error responses at every cycle around the end of each layer of a two-layer chain and holds each outcome to the interface's rules, and one of its held errors on layer 1's descriptor and table reads lands in the cycle of layer 0's end (`corner.held_error_at_end`). An error response of the running layer does not reach that cycle in `esn_mem`: in that test a B error on a layer's last write is taken before it and no R beat of the layer falls near it, so `corner.dma_error_at_end` stays at zero. An error response in the report cycle of a chain that stopped can come only from a binner scan, and it is still tested only in `unit-seq` and by the sequencer checker. |
| Coverage leaves a few lines and branches | In `.ci/run`, `make test` with line and branch coverage (813 s) passed every unit: the lowest are `esn_membrane_writer` at 97.0% of lines and `esn_wfetch` at 97.9% of branches. Three ranges are waived in `dv/cover/coverage_waivers.tsv`: the unreachable `default` arm of `esn_commit`'s state decode, and the arms of `esn_gap_row_encoder`'s `ext_count` and of the neuron unit's saturation functions, which Verilator 5.052 does not count because they end in `return`. `top_saturation` runs the saturation arms, and the test plan gives what shows it. The test plan gives the reason for every other line and branch left. Toggle coverage is off, because it grew each top-level test's data from 0.5 MB to 17.8 MB. |
| What the proofs leave out | `make formal` proves its twelve properties unbounded and reaches its six cover tasks (eighteen tasks, 166 s with `JOBS=2` at a load average of 5 to 8). The skid stage between im2col and the mask filter is proved through `esn_spu` with its other units cut out (`skid_bundles`), so it is proved against any launch beat and filter ready, but not together with its neighbours. Progress through the launch is bounded only from the cycle in which every stream has shown the tracked head's position or passed it: from then on the head leaves within three loads and by cycle 11, provided the output is never stalled for more than two cycles in a row and the tag stays valid (`launch_progress`). How long the decoders take to reach that cycle is not bounded by any proof, and the fairness conditions are assumed, not checked. The launch checker checks the load bound for each stream's front head in every simulation. `make formal` runs that task at three streams. At four streams it was proved once by hand in 183 s, which is too slow for the target, and the eight streams of the design (six loads, cycle 20) were not run. The launch proof models the decoders by their visible FIFO heads, and that the decoders behave so is checked by assertions in simulation, not proved. The accumulator's issue proof does not follow weight data. |
| Hierarchical verilation does not build | With `esn_spu` as a hierarchy block, the binds into the SPU (`esn_spu_chk` and the perf monitors) land on Verilator's stand-in module, and the cover bind reaches into the SPU's launch from `esn_core`, which Verilator refuses. With `esn_group` as the block the conversion completes without those references (40 MB of C++ against 139 MB), but the perf monitors share their counts through package variables, which each separately verilated block would copy. The top-level builds stay flat. |
| The group's setup margin depends on how its units are mapped | `make timing-model-esn_group` passes with +80 ps at WC, on a path from a layer setting input into the encoder's block offset. A report of register-to-register paths only, on the sized netlist of that run (`syn/timing.tcl` with one more `report_checks`, not a make target), puts the worst internal paths in the accumulator, from its issue queue (`head_col_valid_q` and `queue_q` of `u_issue`) into the lane RAM read data, at +152 ps. Each unit is mapped on its own, but its mapping is not fixed by its own sources, because a change in one unit of the group can change the cell count and the paths of units whose sources did not change. The group's figures hold for this design only, and the group run must be repeated after any change to the group's sources before the top figures, which take the group by its model, are trusted. Hold at BC is for information only, since the clock is ideal until the layout. |
| The flat `esn_spu` run was slower than the group's mapping | `make synth` maps `esn_spu` flat and now passes with +62 ps. Before the decoder's head valid flops it failed by 93 ps, from the decoder's code width multiples into the descriptor queue's RAM count and write pointer, and by 89 ps from the accumulator's `entry_ordinal_q` into its issue queue. The write masks of a RAM column that holds one slice are tied high, which takes 64 of every 65 loads off the queue's write enable. |
| The reset's release is timed with real trees in the unit layouts only | In `make pnr` the corner check includes recovery at WC and removal at BC on the routed clock and reset trees of each unit. The group and the tops are timed before layout only, with an ideal clock, no wires and the reset trees of the timing step (`BUFx4` cells with 16 loads each), and the group model's arcs at `rst_ni` are single values for any slew at the pin. |
| `make pnr` fails | Of the 32 units, 16 passed the whole flow and the check (table in Layout). Ten miss after global routing, before the margins of the timing repair were set, and were not routed further: `esn_accum_issue` (setup -674 ps), `esn_launch` (-456 ps), `esn_sbuf_loader` (-386 ps), `esn_sbuf_ring` (-168 ps setup, -168 ps hold), `esn_regs` (-81 ps), `esn_dma` (-30 ps setup, -11 ps hold), `esn_binner_scan` (-18 ps), `esn_gap_row_encoder` (-17 ps setup, -96 ps hold), `esn_neuron` (-12 ps) and `esn_binner_intake` (-6 ps), all at WC after the repair of the global routing step, read from its metrics. Most of these are paths that run through the unit from an input to an output (the launch's pops from the decoder heads, the issue queue's way selects from the mask write, the ring's read ready and the register block's chain result with this cycle's count), which the ports' two 30% delays leave with 40% of the cycle, wires included. The S-Buffer loader's table beat and the binner's DMA request run from a flop to an output and lose the clock tree's 250 to 330 ps at WC to the output delay, which counts from the ideal edge. The hold misses are inputs that reach a flop both through a short and a long path, where the buffers that the short path needs break the long one. Flat in a group or a top these paths run between flops of one clock tree, and mending them unit by unit means a register at the boundary, which moves the timing of the neighbouring units; that was not done. Six units were stopped before their layouts ended, to leave the machine to `.ci/run`: `esn_sbuf_check`, `esn_fetch_pair` and `esn_seq` passed global routing with the margins (setup +20.5, +19.7 and +18.9 ps, hold +29.3, +30.0 and +25.5 ps) and were in detailed routing, and `esn_fetch_header`, `esn_accum_lanes` and `esn_commit` had passed global routing before the margins were set (setup +1.5, +0.7 and, for `esn_commit`, routed in full before the margins with no routing violation, +58.2 ps setup at WC and -22.3 ps hold at BC over 11 endpoints). Layouts of `esn_group` (0.81 M cells), `esn_mem` and `esn_sensor` (3.4 M cells each) do not fit a 24 GB machine and were not run. |
| `.ci/run` is above its aim of half an hour | On a clean clone with an empty HOME, `.ci/run` took about 70 minutes and passed: `make lint elab` 222 s, `make test` with line and branch coverage 1,667 s (test-top 71 passed with `perf_target` the known failure, test-sensor 28 passed, 56 units at or above 90%), `make mutants` 2,281 s (all 117 rows: 104 killed, 13 proved equivalent, none waived) and `make formal` 45 s (eighteen tasks proved or covered). An earlier run of the table took 1,313 s, and the cause of the difference was not measured. The five rows killed by a top-level test build a whole testbench each, and they take most of the mutants' time. A compiler cache for those rows was tried and not kept: with ccache, `make mutants MUTANTS=m89,m90,m91,m92,m107 JOBS=4 TOP_BUILDS=2` took 2,358 s, of which 1,255 s were the builds that fill the cache, and m89, whose fault changes a header that every C++ file of the model includes, compiled the whole model again. A later run on the layout changes passed again (`make lint elab`, `make test` with 71 and 28 tests passed and 56 units covered, all 117 mutant rows killed or proved, eighteen proofs), but it ran at low priority beside the unit layouts and took over three hours, so its stage times say nothing about the target. |
| Throughput at 99% spike sparsity is bound by window loads | At 99% the layer reaches 0.035 of the peak (20,417 cycles) and at 95% 0.174 (20,482 cycles), from `make test-sparsity` on the row walker change before the timing changes were merged. Pair changes take 32% of SPU cycles at 99% and the S-Buffer read port bounds them (about 21 read cycles per pair). SPU utilization fell from 0.697 to 0.637 at 95% and from 0.587 to 0.488 at 99%, because the same work now takes fewer busy cycles and the SPUs wait for window items instead. |
| The decoder's descriptor queue can report full one cycle early | Its register-file queue counts an entry as taken until the cycle after the head refill, so a push can wait one cycle with a free entry. |
| Writes of the binner's settings take effect at the next scan only | Each scan takes its own copy of `BIN_SHAPE`, the set bases and `BIN_T_STRIDE` when it starts, so that a write after a disable cannot move a scan still under way past its region. Software has no status bit that shows when that scan has ended. |
| The netlist test of the release has not run on a whole top | The requirements ask that the synthesized netlist pass one top-level test and, started from X in Icarus, leave reset with every control output known. Icarus stopped on a failed allocation 40 s into compiling the 3,444,094 cells of `esn_mem` (`make gls-esn_mem`, 13.7 GB resident against the 14 GB cap), and so it did with the 3,496,953 cells of `esn_sensor` (`make gls-esn_sensor`). The group alone took 96 s and 7.41 GB (`make gls-esn_group`, which passes in 136 s at 4.6 cycles per second), so the whole top needs about 32 GB, more than the machine has. We check the two halves instead. `make gls-core-esn_mem`, the top netlist with the four groups as black boxes (221,264 cells), and `make gls-core-esn_sensor` (273,676 cells) pass, with every control output known in each of the 400 cycles after reset, `m_axi_wlast_o` and the sensor's streams included. The group check and the core check meet at the group's ports, but the black boxes drive 0 on the group's known outputs instead of the group's own values, so together they are not the whole-top check. No top-level test has run on a netlist: `make gls-tb` (`top_smoke` in Verilator) stopped on a failed allocation 58 s into the conversion of the whole `esn_mem` netlist (13.6 GB resident), and a conversion of the group netlist alone was still running after 23 minutes (5.2 GB) when it was stopped. |
