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

    make lint elab test mutants-ci

`.ci/run` installs what is missing and runs it as three commands, `make lint
elab`, `make test` and `make mutants-ci`, one after another, because side by side
their Yosys elaborations, testbench builds and mutant builds need more memory
than a 24 GB machine has. `make test` runs every unit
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
| Synaptic adds on the target layer (64 to 64 channels, 32 x 32, 3 x 3, T = 4, 90% sparsity, half retained) | at least 35% of 512 per cycle | 34.2% (20,626 cycles) | `make test-top`, test `perf_target` |
| Average SPU utilization with one context skewed to four times the events | above 0.6 | 0.871 | `make test-top`, test `perf_skew` |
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
| Launching events | 0.659 | 0.359 |
| Launch held by the mask filter or the accumulator | 0.097 | 0.509 |
| Decoders starved on S-Buffer reads within a pair | 0.011 | 0.002 |
| Pair change | 0.040 | 0.001 |
| Waiting for weight blocks | 0.015 | 0.000 |
| Item hand-over | 0.001 | 0.000 |
| Waiting for the masks of the item's tile | 0.010 | 0.007 |
| No window item ready | 0.167 | 0.122 |
| Waiting for a context slot or a commit | 0.000 | 0.000 |
| Job length in cycles | 20,512 | 28,288 |
| Cycles from START to the first add | 1,222 | 1,312 |
| Cycles from the last add to done | 2,344 | 2,307 |
| Bundles, events and columns per bundle | 125,259, 2.75, 3.60 | 196,835, 1.91, 3.98 |
| Bundles carrying part of a split event | 0.189 | 0.685 |

The same layer over spike sparsity, from `make test-sparsity`, for
information (0.5 of the output lanes retained in every case). The table was
measured before the bundle, start-up, drain and fetch changes and has not been
measured again, apart from the 99% row (20,646 cycles and an SPU utilization
of 0.585 with the fetch changes alone):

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
endpoints grouped by start and end register and the worst hold slack at the
fast corner (BC). `make synth-<module>` runs one module, for example
`make synth-esn_mem` for the whole design. A group and the tops are
synthesized hierarchically, with each unit and parameter set mapped once, and
timed flat. The binner's modules and `esn_sensor` are read with
`rtl/esn_sensor.f` in place of `rtl/esn_mem.f`. `syn/` holds the flow
configuration, the constraints and the report scripts. The slack is taken
after synthesis with the drivers sized as the floorplan step would size them,
and with no wires. `make pnr-<block>` takes one block from floorplan to the
final stage and prints its area, utilization, cells, macros, setup and hold
slack at both corners and routing violations (`syn/pnr_report.py`).

| Block | Cells | RAM macros | Worst setup slack (WC) | Measured by |
|---|---|---|---|---|
| `esn_spu` | 387,862 | 140 | +234 ps | `make synth-esn_spu` |
| `esn_neuron` | 42,513 | 8 | +153 ps | `make synth-esn_neuron` |
| `esn_commit` | 25,200 | 4 | +822 ps (hold -80 ps at BC) | `make synth-esn_commit` |
| `esn_gap_encoder` | 69,989 | 0 | +1 ps | `make synth-esn_gap_encoder` |
| `esn_binner` | 50,950 | 8 | +147 ps | `make synth-esn_binner` |
| `esn_group` | not run | | | `make synth-esn_group` |
| `esn_mem` | did not finish (1 h 52 min) | | | `make synth-esn_mem` |
| `esn_sensor` | not run | | | `make synth-esn_sensor` |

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
| Target-layer throughput is 34.2% of peak against 35% | The figure is from `make test-top` (test `perf_target`, 20,626 cycles); the requirement needs about 20,050 cycles. Three changes were measured on their own with `make tb-perf_target` before they were merged. Bundles now draw from the first five queue entries, split an event that does not fit whole and pass over an event whose sub-bank is held, which took the figure from 31.9% to 33.5% and the launch's held cycles from 18.5% to 9.5% of SPU cycles. Reading the first window's directory and the first pass's weights right after the descriptor checks moved the first add from 1,306 to 1,222 cycles after START (32.2%); the start is now bound by the masks, which still arrive after the row pointer tables. Queuing final membranes in a RAM and writing them in requests of up to 64 beats took the drain from 2,332 to 2,241 cycles (32.0%); the drain is bound by the 2,048 membrane beats of the last tile on the 128-bit write channel, because no output row is final before the timestep's last pair. `perf_target` fails and is listed in `TB_KNOWN_FAIL`. |
| The next layer is not read while a layer drains | The descriptor, tables, masks and resident weights of the next layer are still read only after the current layer's last write response, so a chain of two target layers spends 3,585 cycles between the first layer's last add and the second's first add (`make tb-perf_chain`, long list). `doc/interface.rst` allows these reads to come early and says how their errors are held; the two layer configurations and the held error are not built. |
| `make test-top-long` and `make test-sensor-long` were not run on this design | Their last full runs passed 17 and 3 tests and took 11 and 10 minutes with `JOBS=2` on a shared machine, before the bundle, fetch, start-up, drain and result register changes. The long list now also holds `perf_chain` and `top_ring_private`. |
| Five `esn_sensor` tests fail | They are listed in `TB_SENSOR_KNOWN_FAIL`. `sensor_scan_error`: after a scan's write error flushes the block from idle, `RES_LAYERS_DONE` reads the `LAYERS_DONE` of the chain before, where the interface says that flush ends with no layer done. `sensor_result_race`: a chain end in the cycle of a `RESULT` clear gives other `RESULT`, `OVERRUN` and `RES_CHAINS` values than the interface states. `sensor_counters_live`: `BIN_EVENTS`, `BIN_BACKWARD` and `BIN_STATUS` read while the stream runs lag the model by one word. `sensor_idle_close`: the block bins a word taken in the closing cycle of the idle timeout into a new window, where the interface keeps it in the closing one. `sensor_idle_edges`: inference 5 holds words that the model places in the next window, not yet explained. The binner model states the exact closing cycle, so the four cycles of slack are gone. |
| `tb_binner` does not see a stalled class consumer for long | It toggles enable, flush and the class stream's ready at random, but no run holds `tready` low for more than a few hundred cycles. |
| A class consumer that never takes a presented word holds `BUSY` | A flush waits for the class word already presented on `m_axis_cls`, so that no word of a stopped frame follows `ERROR` or `ABORTED`. Only a reset recovers from a consumer that stalls forever. |
| Class words from a count beat answered with an error | `sensor_class_error` saw the block send one class word taken from the read-back beat that was answered with `SLVERR`. The interface does not say whether such data may be sent, and the test matches only because the test memory returns the stored data with the error. |
| Mutant equivalence is proved with Yosys's equivalence passes, not with `eqy` | `eqy` took 15 to 27 minutes per row because it proves every partition of the module through `sby`. `make mutants` runs `equiv_make`, `equiv_simple` and `equiv_status -assert` on the mutated module and the original instead, with the flops as cut points, which takes seconds. A fault that only an unreachable state shows cannot be proved this way, and a module with large RAM models (the accumulator lanes) does not finish within the limit. |
| Four mutants survive and eight have not run | m73 (`esn_im2col`, the output column compared with `<=` instead of `<` against the output width) survives `unit-spu`; the decoders drop positions that cannot map before they reach im2col, so the changed bound may never be reached there, but no proof or test shows it. m52 (`esn_sbuf_ring`, a narrower cast that the subtraction widens again) looks equivalent, but its proof did not finish in 20 minutes. m103 and m104 change the class stream of `esn_binner`, and they were run before `tb_binner` began to drive that stream. The eight rows in `esn_group`, `esn_core`, `esn_mem` and `esn_sensor` need a top-level testbench build each and have not run. These rows are outside `mutants-ci`, which passed its other 85 rows on this design. |
| Some testbench checks are weaker than they look | The top-level read check ignores reads outside every structure the scenario allocated. `tb_commit` fails on seeds 4, 5 and 8 and `tb_seq` on seeds 4 to 10 at time zero, because the former checks while its reset is low and the latter starts with reset high (the default seeds pass). The neuron, scheduler, register, sequencer and commit testbenches take their stimulus from a compile-time seed, so `SEED` changes only the random initial state there. |
| `make formal` proves one of its six properties | Invariant 3 (a psum lane is touched only with its mask bit set) is proved by k-induction at depth 20. The accumulator sums (invariant 1c), the launch's tracked item and handshake (1a) and the commit order (invariant 2) did not finish within their limits, and the mask filter's proof (1b) ends in a counterexample where a tile's events start two cycles after its last entry, earlier than an SPU ever sends them. `make formal` therefore fails and is not in CI; it took 30 minutes with `JOBS=2` on a loaded machine. The results and the assumptions of each part are in `doc/test_plan.rst`. |
| `make coverage` has not completed | Its top-level builds with coverage ran out of memory on a shared machine. From the unit testbenches alone, `esn_wfetch`, `esn_mask_filter`, `esn_commit`, `esn_gap_row_encoder` and the binner's registers, scan, sets and class units are below 90% of lines, and seven units are compiled only by the top-level testbenches. The functional cover points of both tops are counted by `make test`; 33 points have no hit because the tests that should reach them (kernel 3, 5 and 7 matrices, T from 9 to 31, an abort and a reset aimed at every sequencer state, a read error on the class read-back) are in the long list or not written, and `error.AxiWrite.Idle` is reached only by the failing `sensor_scan_error`. |
| No top is synthesized | `make synth-esn_mem` and `make synth-esn_sensor` now synthesize hierarchically (`syn/canonicalize.tcl`), with every instance of a unit and parameter set mapped once, but the one `esn_mem` run was still in technology mapping after 1 h 52 min with one job on a loaded machine, and `esn_sensor` did not start. No path between units has been timed. Each unit of a group has been timed on its own. |
| `make pnr-esn_commit` has not finished | The layout of `esn_commit` (25,200 cells, 4 macros) reached global routing with setup slack +130 ps after clock tree synthesis and hold slack -33 ps at the fast corner while the router's repair ran. Every failing hold endpoint is a port that feeds a flop directly: the 20 ps minimum input delay counts from the ideal clock edge, while the flops see about 250 ps of clock insertion delay. Layouts of `esn_group` (about 0.9 M cells), `esn_mem` and `esn_sensor` (about 3.7 M cells each) do not fit a 24 GB machine and were not run. The gate-level checks were not run. |
| `make lint elab test` is above its aim of 10 minutes | On a clean clone with an empty HOME and no other load, `.ci/run` took 4 minutes for `make lint elab` and 15 min 29 s for `make test` (99 min of CPU time); the critical path is the two top-level testbench builds. |
| Throughput at 99% spike sparsity is bound by window loads | At 99% the layer reaches 0.034 of the peak (`make tb-perf_sparsity_99`, 20,646 cycles). Taking the next item while the current one drains cut the pair change from 44% to 41.5% of SPU cycles, but 40% of SPU cycles now pass with no window item ready, and SPU utilization there fell from 0.610 to 0.585. |
| The decoder's descriptor queue can report full one cycle early | Its register-file queue counts an entry as taken until the cycle after the head refill, so a push can wait one cycle with a free entry. |
