Test plan
=========

Verification rests on one transaction-level reference model in C, written
from ``interface.rst`` without reading the RTL and called from the
testbench over DPI-C. For every layer job it reads the same memory image as
the block and predicts the output packets and directories, membranes, class
counts, status and the ``EVENTS`` and ``ADDS`` counters bit-exact. The model
itself is checked against a dense NumPy convolution with integer LIF on
small layers (``make model-check``).

The hardest units have testbenches of their own, each with its own
reference written from the specification: the SPU front end, the launch,
the accumulator, the mask filter, the DMA, the S-Buffer, the sequencer, the
scheduler, the registers, the neuron unit and the encoder. The top-level
testbench drives ``esn_mem`` through APB with an AXI4 memory of programmable
latency (250 cycles by default), random backpressure on every channel and
error injection by address.

Every test runs on a fixed seed, starts from random flop and RAM contents,
has assertions on and a cycle watchdog, and prints one PASS or FAIL line.

Top-level cases
---------------

Each test is a list of chains on a fixed seed (``dv/tb/tb.mk``). A chain of
several layers covers several shape combinations in one run, because each
layer reads the previous one's output. ``make test-top`` runs the first list
in CI and ``make test-top-long`` the heavier runs.

=====================  ==========================================  =============================
Area                   Cases                                       Tests
=====================  ==========================================  =============================
Shapes                 every kernel (1, 3, 5, 7) x stride (1, 2)    ``top_k1``, ``top_k3``,
                       x output codeword width (3 to 8), each       ``top_k5``, ``top_k7``,
                       with padding 0 and the maximum; odd          ``top_k3_pads``,
                       stride-2 maps with padding at the right      ``top_k5_pads``,
                       and bottom edges; input widths 3 to 8        ``top_k7_pads``,
                                                                    ``top_code_widths``
Shape extremes         1 x 1, 1 x 128, 128 x 1 and 128 x 128        ``top_maps``,
                       maps; 1 and 512 input and output channels;   ``top_channels``,
                       channel counts not multiples of 4, 16 or     ``top_channels_narrow``,
                       64 with guard bands; T = 1 and T = 32;       ``top_channels_wide``,
                       chains whose shapes change sharply           ``top_timesteps``,
                                                                    ``top_shapes``,
                                                                    ``top_map_128``,
                                                                    ``top_channels_512``
Streams                extension chain ending on the last map       ``top_streams``,
                       position; EXT chains longer than the map;    ``top_sparsity``
                       empty streams; spike sparsity 50% to 99%
Masks                  fully pruned lane block; 1 x 1 classifier    ``top_streams``,
                       with one mask entry per tile at T = 4 and    ``top_classifier_1x1``,
                       T = 32; repeated psum-row hits on            ``top_psum_hits``
                       consecutive cycles
Contexts               a heavy first timestep with empty later      ``top_contexts``,
                       ones, and the reverse; skewed contexts       ``perf_skew``
Registers              reset values with high words read first;     ``top_regs``
                       unmapped holes and 0x100 to 0x13F;
                       reserved bits; partial writes answered
                       with ``pslverr``; an APB transfer in each
                       phase against the end of reset
Control                START and ``CHAIN_BASE`` while busy, START  ``top_busy``,
                       with the interrupt pending; ``irq_o`` in    ``top_repeat``, every chain
                       the cycle after each ``IRQ_ENABLE`` and
                       ``IRQ_STATUS`` write; ``CYCLES`` exactly
                       one less than the cycles from the START
                       pready cycle to the rise of ``irq_o``;
                       ``ERR_ADDR`` of an AXI error equal to the
                       start of the burst that carried it
Errors                 every descriptor check, a 1 x 1 map with a   ``top_err_desc``,
                       7 x 7 kernel and no padding; malformed       ``top_err_shape``,
                       directory entries and headers; bad row       ``top_err_malformed``,
                       pointer tables; SLVERR and DECERR on every   ``top_err_masktable``,
                       read and write kind, on resident and         ``top_err_read``,
                       streamed layers, each chain run again        ``top_err_write``,
                       after its error                              ``top_err_streamed``
Abort                  ABORT after reads, during writes, three      ``top_abort``,
                       cycles after START, on resident and          ``top_abort_write``,
                       streamed layers, each followed by a normal   ``top_abort_early``,
                       chain                                        ``top_abort_streamed_k7``,
                                                                    ``top_abort_streamed``
Reset                  reset of the block and the memory during     ``top_reset``,
                       reads and write bursts, and at evenly        ``top_reset_write``,
                       spread points of a chain (reads,             ``top_reset_points``,
                       accumulation and commit, writes); APB        ``top_reset_points_streamed``,
                       access and START in the first cycle after    ``top_reset_streamed``
                       reset
Performance            target layer against 35% of peak, and with   ``perf_target``,
                       8-bit codewords; skewed context against      ``perf_target_w8``,
                       SPU utilization 0.6                          ``perf_skew``
=====================  ==========================================  =============================

A layer is streamed when its weights do not stay resident for a pass
(``ceil(C_in / 16) * k^2`` above 128), for example ``C_in = 48`` with a 7 x 7
kernel. Failing tests stay in their list and are named in ``TB_KNOWN_FAIL``
with a reason, so they run in CI without failing it.

Invariants
----------

The three invariants of the requirements are written as concurrent
assertions in bound checker modules and are on in every simulation:

* every retained (position, channel, timestep) receives exactly its enabled
  contributions, none lost or duplicated through merge or backpressure (the
  launch checker and the top-level comparison of every membrane and spike
  against the model),
* commits occur in timestep order per neuron (scheduler and neuron
  checkers),
* a pruned lane never touches its buffer (accumulator checker).

Mutants
-------

We check the testbenches themselves with 30 deliberate one-line faults in
the RTL, listed in ``dv/mutants/mutants.tsv`` with the old text, the new text
and the test that should catch each one. A mutant is a test bug applied to a
copy of the sources, never a switch in the product. ``dv/mutants/mutants.py
draw`` takes the lines with ``shuf`` from every RTL file of the two tops
except the package and the RAM and reset-synchronizer models, 15 from
control logic (state, valid, ready, enable, clear, count and pointer lines)
and 15 from the datapath. Each line's fault comes from a fixed list of
operators: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``&`` and
``|`` swapped, ``+`` and ``-`` swapped, a comparison made strict or
non-strict, a constant flipped, a negation dropped or an ``if`` condition
inverted. Reset branches are not drawn from, because the clear path reloads
the same flops. The test of a line is the smallest unit testbench that
compiles its file, or ``tb-top_smoke`` for a file no unit testbench covers.

The table was committed before its first run. A row leaves it only when it
no longer builds or its line is gone, and a later draw with a new seed only
adds rows until each kind has 15 live rows again. When the fetch unit, the
accumulator and the encoder were split and the queues moved to
``esn_fifo``, the lines of m01, m03, m04, m10, m13 and m28 were gone, so
those rows left the table and ``mutants.py draw --seed 2`` added m31 to m36.
Rows whose line only moved to another file keep their fault.

``make mutants`` copies the sources for every row, finds the line in the
copy by its old text (in its file, or in the one RTL file it has moved to),
replaces it and runs the test there. A row is killed only when the testbench
fails it by its own means: a mismatch against its reference, a checker
assertion or its cycle watchdog. A build error, a simulator error and the
wall-clock limit of 2,400 s per row are not kills.

A survivor that the table does not waive is then checked for equivalence
with Yosys. The mutated module and the original are each elaborated with
their submodules and flattened, ``equiv_make`` pairs every named net and
flop by name, and
``equiv_simple`` must prove each pair equal from the paired nets and inputs
that feed it, or ``equiv_status -assert`` fails the row. The flops are cut
points, so this is a complete proof for any state the two modules share,
and a fault that only an unreachable state shows stays unproved. A row
marked equivalent is only proved, not simulated. The check reports the
killed row m22, whose fault changes a flop input, as not equivalent. A
survivor fails the target unless the table waives it with a reason, and at
most two rows may be waived.

The ``ci`` column marks the rows whose testbench passes on the unchanged
design. ``make mutants-ci`` runs those rows and is part of the test command.
The script takes a job slot from make for each row it runs beside its
first, so the rows fill the slots that the rest of the command leaves free.

Row m08 survived until ``tb_fetch`` gained its broadcast check. The check
fails when a decoder takes a row as private although it has beat credit
for the whole row and has had no private row of its own for 40 cycles,
which the fault causes in the cycle after every end-of-pair entry.

The status column holds each row's result or its waiver. The results below
are from one run of ``make mutants-ci`` with ``JOBS=2`` on a shared 8-core
machine, which took 16.8 minutes of wall-clock time for its 29 rows.

==========================  =====  ==========================================
Result                      Rows   Notes
==========================  =====  ==========================================
Killed by its test          25     m08 only after the broadcast check was
                                   added to ``tb_fetch``
Proved equivalent           2      m23 and m26, in 32 s and 2 s
Waived                      2      m18 and m30, each with its reason in the
                                   table
Not run                     1      m35, whose testbench ``unit-binner`` does
                                   not build on the unchanged design
==========================  =====  ==========================================
