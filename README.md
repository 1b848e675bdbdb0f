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
  chain starts after T windows and class spike counts on a stream.

The register map, memory formats and error behaviour are in
`doc/interface.rst`, the design in `doc/microarchitecture.rst`, the review
findings in `doc/design_review.rst` and the test plan in `doc/test_plan.rst`.
Software uses `include/esn_regs.h`.

## Building and testing

The test command is

    make lint elab test mutants-ci

`.ci/run` installs what is missing and runs it. `make test` runs every unit
testbench (`make unit-<name>`), the reference model's own checks
(`make model-check`, including the NumPy cross-checks of the layer and binner
models), the `esn_mem` top-level list (`make test-top`) and the `esn_sensor`
list (`make test-sensor`); `make test-top-long` and `make test-sensor-long`
hold the longer runs. Simulation is Verilator 5.052 with assertions on and
random initial flop and RAM contents. Lint is Verilator `-Wall` and slang, and
`make elab` reads the design in Yosys and checks for latches, logic loops and
bad drivers. Both check every top listed in `TOPS` in the Makefile. A top is
the core's file list `rtl/esn_core.f` followed by its own `rtl/<top>.f`.
`JOBS` sets the parallelism: independent goals and the parts of `make test`
run side by side in `JOBS` slots, and each part prints its own summary line.

Most of the time of `make test` goes into the two top-level testbench builds.
Verilator's conversion of the full design is single-threaded, and nearly 90%
of the C++ it writes (97 MB for `esn_mem`) is specialized per instance, so
each of the 64 gap decoders gets its own copy. The evaluation code is compiled
with `-O1` instead of Verilator's default `-Os`, which took about 20% off the
compile time of one evaluation unit when both settings were compiled side by
side (`make tb-build`, 117 s against 93 s of CPU time); simulation times did
not change beyond the noise.

`make mutants` runs the deliberate one-line faults of
`dv/mutants/mutants.tsv` (97 rows, at least two in every unit of both tops),
each on a copy of the sources, against the testbench that should catch it,
and `make mutants-ci` runs the rows marked for CI. Those rows take their job
slots from the same pool as the rest of the command. The test plan describes
the table and its results.

`make test` ends with `make cover-report`, which sums the functional cover
points that the bound cover modules of both tops print and fails when a
required point has no hit. `make coverage` runs `make test` with Verilator's
line and toggle coverage and prints a per-unit summary against 90% of lines.
`make formal` runs the SymbiYosys proofs of `dv/formal/` at four streams and
two contexts. `make pnr-<block>` lays out one block through the OpenROAD flow
and prints its figures. None of these last three is part of the test command
(see the known issues).

## Measured results

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Synaptic adds on the target layer (64 to 64 channels, 32 x 32, 3 x 3, T = 4, 90% sparsity, half retained) | at least 35% of 512 per cycle | 31.9% (22,140 cycles, 3,591,998 adds) | `make test-top`, test `perf_target` |
| Average SPU utilization with one context skewed to four times the events | above 0.6 | 0.89 | `make test-top`, test `perf_skew` |
| Aligned events per cycle from one launch unit, unthrottled | at least 1 | 2.96 to 2.97 | `make unit-launch` |

SPU utilization is the sum of `SPU_BUSY0` to `SPU_BUSY7` divided by eight
times `CYCLES`, with an SPU busy exactly as `SPU_BUSY` is defined in
`doc/interface.rst`: while it waits for or reads the weight block of a pair of
its current item, or holds a pair in its launch.

The performance tests also print where each SPU's cycles go, counted by a
bound testbench monitor from START to done. Each cycle of each SPU falls in
exactly one class; the fractions below are over all eight SPUs, as printed by
`make test-top`. They were printed before the last timing and clean-up changes
were merged, when the target layer took 22,026 cycles.

| Cycles of an SPU | `perf_target` | `perf_skew` |
|---|---|---|
| Launching events | 0.612 | 0.281 |
| Launch held by the mask filter or the accumulator | 0.185 | 0.611 |
| Decoders starved on S-Buffer reads within a pair | 0.001 | 0.001 |
| Pair change | 0.021 | 0.001 |
| Waiting for weight blocks | 0.013 | 0.000 |
| Item hand-over | 0.000 | 0.000 |
| Waiting for the masks of the item's tile | 0.003 | 0.000 |
| No window item ready | 0.165 | 0.105 |
| Waiting for a context slot or a commit | 0.000 | 0.000 |
| Job length in cycles | 22,026 | 36,144 |
| Cycles from START to the first add | 1,306 | 1,379 |
| Cycles from the last add to done | 2,332 | 2,376 |

The same layer over spike sparsity, from `make test-sparsity`, for
information (0.5 of the output lanes retained in every case):

| Spike sparsity | ADDS / (512 x CYCLES) | SPU utilization | Events per cycle per SPU | Cycles |
|---|---|---|---|---|
| 50% | 0.360 | 0.962 | 0.719 | 97,851 |
| 90% | 0.319 | 0.830 | 1.823 | 22,065 |
| 95% | 0.171 | 0.715 | 1.152 | 20,722 |
| 99% | 0.034 | 0.610 | 0.261 | 20,657 |

At 95% and 99% sparsity the pair change takes 17% and 44% of SPU cycles.

`make synth` synthesizes `esn_spu` and `esn_group` for ASAP7 through the
OpenROAD flow in `$FLOW_HOME` and prints cells, RAM macros and the worst setup
paths at the slow corner (WC) for one 533 MHz clock, followed by the failing
endpoints grouped by start and end register. `make synth-<module>` runs one
module, for example `make synth-esn_mem` for the whole design. The binner's
modules and `esn_sensor` are read with `rtl/esn_sensor.f` in place of
`rtl/esn_mem.f`. `syn/` holds
the flow configuration, the constraints and the report script. The slack is
taken after synthesis with the drivers sized as the floorplan step would size
them, and with no wires. There is no `make pnr` target so far.

| Block | Cells | RAM macros | Worst setup slack (WC) | Measured by |
|---|---|---|---|---|
| `esn_spu` | 387,862 | 140 | +234 ps | `make synth-esn_spu` |
| `esn_neuron` | 42,513 | 8 | +153 ps | `make synth-esn_neuron` |
| `esn_commit` | 25,200 | 4 | +822 ps | `make synth-esn_commit` |
| `esn_gap_encoder` | 69,989 | 0 | +1 ps | `make synth-esn_gap_encoder` |
| `esn_binner` | 49,784 | 8 | +182 ps | `make synth-esn_binner` |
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
| Target-layer throughput is 31.9% of peak against 35% | Four changes were measured with `make tb-perf_target`. Loading windows while the tile's masks load moved the figure from 26.8% to 28.5%, and requesting a resident pass's weights after the first tile's masks changed it by less than 0.1%. Granting descriptor, row pointer, mask and window reads ahead of weight reads brought the first add from 2,088 to 1,288 cycles after START (29.5%). Running a resident layer one timestep per batch lets each context commit while the next ones compute, which removed the context waits and the gaps at tile changes and gave 31.9% (22,026 cycles). The requirement needs about 20,050 cycles. Of the remaining losses in the breakdown above, the launch is held by the mask filter and the accumulator in 18.5% of SPU cycles. The 16.5% without a window item lie almost entirely before the first add (1,306 cycles, spent reading the descriptor, the row pointer tables and then the masks and the window's directory and packets, each read taking about 250 cycles) and after the last add (2,332 cycles, where the last tile's final membranes alone are 2,048 write beats). `perf_target` fails and is listed in `TB_KNOWN_FAIL`. |
| `make test-top-long` and `make test-sensor-long` are outside CI | Their 17 and 3 tests passed in their last full runs, which took 11 and 10 minutes with `JOBS=2` on a shared machine. |
| `esn_sensor` tests compare the registers of few chains | A binner request that is pending when a chain ends starts the next chain in the following cycles, and that start clears `ERR_CODE`, `LAYERS_DONE`, `MALFORMED_ROWS`, `EVENTS` and `ADDS` before any APB read can reach them. Those registers are compared only for the chains that end with no request pending, which include the last chain of every test. Memory and class words are compared for every chain. |
| The binner's idle timeout is checked to within five cycles | The testbench lets the model close a window four cycles after `BIN_IDLE` has passed and fails a test that takes a word closer to the timeout than that, so the exact closing cycle is not checked. `sensor_idle_edges` takes words five cycles on either side. |
| Some `esn_sensor` cases are not tested | Enabling the binner while a chain runs, a scan error while a chain runs, a read error on the class-count read-back and a flush while a scan still reads its bitmap have no test. The binner counters are compared only once the stream has ended, and `BIN_STATUS` fields `t` and `set` only when idle. `tb_binner` never toggles enable, flush or the class stream, so those are exercised only at the top level. |
| A class consumer that never takes a presented word holds `BUSY` | A flush waits for the class word already presented on `m_axis_cls`, so that no word of a stopped frame follows `ERROR` or `ABORTED`. Only a reset recovers from a consumer that stalls forever. |
| Mutant equivalence is proved with Yosys's equivalence passes, not with `eqy` | `eqy` took 15 to 27 minutes per row because it proves every partition of the module through `sby`. `make mutants` runs `equiv_make`, `equiv_simple` and `equiv_status -assert` on the mutated module and the original instead, with the flops as cut points, which takes seconds. A fault that only an unreachable state shows cannot be proved this way, and a module with large RAM models (the accumulator lanes) does not finish within the limit. |
| Some testbench checks are weaker than they look | The fetch unit's broadcast check excuses a private row within 40 cycles of the decoder's own last private row. The top-level read check ignores descriptor reads and reads outside every structure the scenario allocated. `tb_sbuf`, `tb_fetch` and `tb_binner` read internal signals, and `tb_fetch` fails its existing coverage or rate checks on seeds 5 and 7 (its default seed passes). |
| A few data registers load every cycle | The gap decoder's `ones`, `span` and its copy of the layer settings, the S-Buffer checker's directory and region limits and the M-Buffer's ring read group are recomputed every cycle from the fixed layer configuration; an enable would need a configuration-load strobe. |
| No coverage or formal targets in CI | The launch proof harness is in `dv/formal/launch/`; its one-cycle properties were proved unbounded once, and its cross-beat ordering proof did not finish. |
| `esn_group` and `esn_mem` are not synthesized | `make synth-esn_spu` took 24 to 42 minutes on a shared machine, and a group holds two SPUs besides the commit, neuron and encoder units. One run of `make synth-esn_group` was still in ABC's technology mapping after 65 minutes and was not waited for. Each unit of a group has been timed on its own (`esn_spu`, `esn_commit`, `esn_neuron`, `esn_gap_encoder`), but the paths between them are untimed. The encoder meets the clock by 1 ps, on paths from the layer settings inputs into its timestep and block offsets. |
| `make lint elab test` is above its aim of 10 minutes | `time make JOBS=8 lint elab test` took 12 min 17 s (65 min of CPU time) on this 8-core machine while other builds ran, and `.ci/run` on a clean clone, which adds `mutants-ci`, took 15 min 47 s. The critical path is the two top-level testbench builds, where Verilator's conversion of the full design alone takes about 2 to 4 minutes on one thread. |
| Throughput at 99% spike sparsity is bound by pair changes | At 99% the pair change takes 44% of SPU cycles and the layer reaches 0.034 of the peak (`make test-sparsity`). The fetch unit reads about 0.75 S-Buffer beats per cycle per SPU there, and the end-of-pair header wait and the item hand-over cost 20 to 30 cycles each. |
