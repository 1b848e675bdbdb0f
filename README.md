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

    make lint elab test mutants-ci formal

`.ci/run` installs what is missing and runs it as four commands, `make lint
elab`, `make test`, `make mutants-ci` and `make formal`, one after another,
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
each of the 64 gap decoders gets its own copy. `make tb-build` took 7 min 40 s
and `make sensor-build` 8 min 39 s with `JOBS=2` on a loaded machine, each
with a 2.1 GB peak. The evaluation code is compiled
with `-O1` instead of Verilator's default `-Os`, which took about 20% off the
compile time of one evaluation unit when both settings were compiled side by
side (`make tb-build`, 117 s against 93 s of CPU time); simulation times did
not change beyond the noise. Hierarchical verilation, with one verilated SPU
or group serving every instance, does not build today (see the known issues).

`make mutants` runs the deliberate one-line faults of
`dv/mutants/mutants.tsv` (97 rows, at least two in every unit of both tops),
each on a copy of the sources, against the testbench that should catch it,
and `make mutants-ci` runs the rows marked for CI. Those rows take their job
slots from the same pool as the rest of the command. The test plan describes
the table and its results.

`make test` ends with `make cover-report`, which sums the functional cover
points that the bound cover modules of both tops print and fails when a
required point has no hit. `make formal` runs the SymbiYosys proofs of
`dv/formal/` at four streams and two contexts: fourteen tasks, each capped at
ten minutes, `JOBS` at a time, all of which must end proved or reach their
covers. `make coverage` builds every testbench with Verilator's line, branch
and toggle coverage at its usual optimization, runs `make test` with it and
prints a per-unit summary against 90% of lines and of branches.
`make pnr-<block>` lays out one block through the OpenROAD flow and prints its
figures. Neither of these two is part of the test command (see the known
issues).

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
information (0.5 of the output lanes retained in every case), on the present
design:

| Spike sparsity | ADDS / (512 x CYCLES) | SPU utilization | Events per cycle per SPU | Cycles |
|---|---|---|---|---|
| 50% | 0.473 | 0.951 | 0.946 | 74,546 |
| 90% | 0.343 | 0.823 | 1.963 | 20,613 |
| 95% | 0.174 | 0.697 | 1.171 | 20,504 |
| 99% | 0.034 | 0.587 | 0.265 | 20,452 |

At 95% and 99% sparsity the pair change takes 17% and 42% of SPU cycles, and
at 50% the launch is held by the accumulator in 63% of them.

`make synth` synthesizes `esn_spu` and `esn_group` for ASAP7 through the
OpenROAD flow in `$FLOW_HOME` and prints cells, RAM macros and the worst setup
paths at the slow corner (WC) for one 533 MHz clock, followed by the failing
endpoints grouped by start and end register and the worst hold slack at the
fast corner (BC). `make synth-<module>` runs one module, for example
`make synth-esn_mem` for the whole design. A group and the tops are
synthesized hierarchically, with each unit and parameter set mapped once, and
timed flat. The group and SPU numbers are input ports tied at the
instantiation, so the eight SPUs and the four groups share one module each.
The binner's modules and `esn_sensor` are read with `rtl/esn_sensor.f` in
place of `rtl/esn_mem.f`. `make synth-esn_sensor` synthesizes the sensor top
with `esn_group` as a black box, and `syn/assemble.py` fills it with the group
module of the `esn_mem` netlist before timing. `syn/` holds the flow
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
| `esn_group` | 788,747 | 331 | -1,729 ps (hold -80 ps at BC) | `syn/timing.tcl` run by hand on the group module of the `make synth-esn_mem` netlist |
| `esn_mem` | 3,373,350 | 1,384 | not timed (the timing step needs more than 16 GB) | `make synth-esn_mem` |
| `esn_sensor` | 3,421,264 | 1,392 | not timed | `make synth-esn_sensor` (synthesis and assembly only) |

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
| Target-layer throughput is 34.2% of peak against 35% | The figure is from `make test-top` (test `perf_target`, 20,626 cycles); the requirement needs about 20,050 cycles. `perf_target` fails and is listed in `TB_KNOWN_FAIL`. Two rounds of changes were measured. The first (bundles that split events and pass over held sub-banks, the first window's directory and weights read right after the descriptor checks, final membranes queued and written in runs of up to 64 beats) took the figure from 31.9% to 34.2%. The second cut the layer's last tile short (the greedy last tile split into its first three quarters and a tile of the rest) so that less is left to write after the last add. On that build `make tb-perf_target` gave 0.309 (22,727 cycles): the drain fell from 2,344 to 653 cycles, but pair changes rose from 4.0% to 7.5% and cycles with no window item from 16.7% to 20.7% of SPU cycles, because every tile pays its pair changes and window loads for every context whatever its height. The split was therefore not merged, and the tiles stay greedy. Holding weight grants for a cycle after a control grant and accepting the next write request in the last beat moved the first add from 1,222 to 1,206 cycles and the drain from 653 to 633 on that build, too little to matter, and were not merged. The start is bound by the first tile's masks, whose 128 beats take from cycle 578 to 1,230; the mask loader's request pacing holds them, which was not investigated. The drain is bound by the 2,048 membrane beats of the last tile, because no output row is final before the last timestep's last pair. |
| Masks, weights and windows of the next layer wait for the layer boundary | The next layer's descriptor is read and checked, and its row pointer tables are read and its first tile cut, while the current layer drains. Their errors are held until the current layer has completed, and an error or abort of the current layer drops them. The masks, resident weights, the first window's directory and the windows still wait for the current layer's last write response, because their storage is in use until then. A chain of two target layers spends 3,141 cycles between the first layer's last add and the second's first add, against 3,565 before (`make tb-perf_chain`, long list, on the merged design). At the boundary a resident layer sends its first-pass weight commands before the issuer takes the waiting tile, so up to 12 weight bursts can queue ahead of the first tile's masks. At the top level only the row pointer case of `top_next_read_err` goes through the held path, and no top-level test fails the current layer while a next-layer error is held (`unit-seq` does both). |
| The long lists were not run on the merged design | `make test-top-long` passed all 19 tests in 23 minutes with `JOBS=2` on a loaded machine, on the design before the binner, sequencer, synthesis and formal changes were merged. `make test-sensor-long` was not run. |
| A class consumer that never takes a presented word holds `BUSY` | A flush waits for the class word already presented on `m_axis_cls`, so that no word of a stopped frame follows `ERROR` or `ABORTED`. Only a reset recovers from a consumer that stalls forever. |
| Mutant equivalence is proved with Yosys's passes, not with `eqy` | `eqy` took 15 to 27 minutes per row because it proves every partition of the module through `sby`. `make mutants` tries three cheaper proofs instead: a harness in `dv/mutants/proofs/<row>.sv` that assumes the callers' contract and must prove on both the original and the mutated sources, identical netlists after constant folding, and `equiv_make`, `equiv_simple` and `equiv_status -assert` with the flops as cut points. A fault that only an unreachable state shows cannot be proved by the last of these. |
| Eight top-level mutants are not settled | m89 ran past the 2,400 s wall-clock limit (no kill: the testbench's default watchdog of 2,000,000 cycles is longer than the limit), m90 was stopped while it ran, and m91 to m94, m107 and m108 have not run. Each needs a top-level testbench build. m52 is proved equivalent (identical netlists) and m73 under the decoders' keep rule, which the SPU checker's `im2col_keeps_every_event` now asserts in every simulation; m103 and m104 are killed by `tb_binner`. All four are in `mutants-ci`. |
| Some testbench checks are weaker than they look | The top-level read check fails a read outside every structure the scenario allocated and checks descriptor reads too, but it accepts any beat inside an allowed structure. The `esn_sensor` testbench has no read check. Around a chain's end the abort tests accept either outcome within four cycles. Reset values other than `ID` come from the interface's table, since the header holds none. `tb_fetch` fails its floor "an item ended with private reads owed while the ring was full" on seeds 2, 3, 9 and 10 (nothing mismatches; the case is likely but not certain). |
| `make formal` proves seven of its nine tasks | The mask filter, commit order (invariant 2), accumulator sums and gating (invariant 3) proofs and the three cover tasks pass. `launch_item` and `launch_handshake` (invariant 1a) did not finish in 600 s, with no counterexample within five steps of reset. `accum_lanes_sums` was proved at depth 3 in 897 s in a run of its own, and its limit is now 1,800 s; the whole target has not been run since. The last full run took 22 minutes with `JOBS=2` on a loaded machine, so the target is not in CI. The accumulator's issue stage is in no proof. |
| `make coverage` has not completed | Both coverage builds now fit in memory (one at a time, C++ at `-O0`, about 40 minutes each on a loaded machine), but the tests run too slowly at `-O0` for a full run. A partial run (5 of the `esn_mem` tests, no `esn_sensor` test, 6 of 18 unit testbenches) left 20 units below 90% of lines; `doc/test_plan.rst` lists them with their lines, and only four groups of those lines are explained. Coverage is not in CI. |
| Three required cover points have no hit | `abort.DescReq` and `error.Aborted.DescReq`: the descriptor read is accepted in the cycle after `START` when the memory is ready, and an `ABORT` written over APB lands three cycles after `START` at the earliest, so a test would have to hold the read address in the test memory, which none does. `reset.Class`: no test resets `esn_sensor` during the class read-back. All three are marked known in `dv/cover/cover_points.tsv`. |
| No top is timed | `make synth-esn_mem` now finishes: Yosys ran 1 h 15 min with a 1.76 GB peak and gave 3,373,350 cells and 1,384 RAM macros. Loading the netlist into OpenROAD took 8.2 GB, and the timing step passed 16 GB in the resizer and was stopped, as was a run without driver sizing at 12 GB. `make synth-esn_sensor` was run as far as its netlist (3,421,264 cells, 1,392 macros). One group module of the `esn_mem` netlist, timed by hand with `syn/timing.tcl`, fails by 1,729 ps at WC (TNS -300,495 ps over 515 endpoints) with hold at -80 ps at BC. 317 of those endpoints are behind one inverter in `esn_neuron` that drives 299 loads from `stage_valid_q[3]` (the membrane writer's entry RAM write enables and run counters) and want their own or duplicated flops, and 198 are in the accumulator at -35 ps (the weight-set select before the lane RAM read mux). No path between the units of the group fails. Paths between the core's units have not been timed. |
| `make pnr-esn_commit` has not finished | The second layout of `esn_commit` reached detailed routing. After global routing the worst setup slack was +106.6 ps at WC, and the repair there brought hold at BC from -90.6 ps to +0.007 ps with hold buffers on the ports that feed flops (the 20 ps minimum input delay counts from the ideal clock edge, the flops see 250 to 340 ps of insertion delay). Detailed routing was killed by the kernel's out-of-memory handler at about 8 GB, 20% of the way through, while other builds ran. Layouts of `esn_group` (0.79 M cells), `esn_mem` and `esn_sensor` (3.4 M cells each) do not fit a 24 GB machine and were not run. |
| `make lint elab test` is above its aim of 10 minutes | On a clean clone with an empty HOME, `make lint elab` and `make test` together took about 20 minutes and the whole `.ci/run` 34 min 36 s (with the four sparsity runs beside its last part). Most of `make test` goes into the two top-level testbench builds. |
| Throughput at 99% spike sparsity is bound by window loads | At 99% the layer reaches 0.034 of the peak (`make tb-perf_sparsity_99`, 20,452 cycles). Pair changes take 42% of SPU cycles and 39% pass with no window item ready, and SPU utilization there is 0.587, against 0.610 before the item hand-over overlap. |
| The decoder's descriptor queue can report full one cycle early | Its register-file queue counts an entry as taken until the cycle after the head refill, so a push can wait one cycle with a free entry. |
