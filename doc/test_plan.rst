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

Sensor top
----------

The ``esn_sensor`` testbench (``dv/tb/tb_esn_sensor.sv``) drives address-event
words on ``s_axis_aer`` and lets the binner start its chains, so every
inference goes through the binner, a scan, a chain and the class stream. The
binner model (``dv/model/esn_binner_model.c``) takes every accepted word in
order and predicts the windows, the input regions of each set, the order of
the chain starts and the binner counters. At each chain start the regions of
the set it reads are compared with the model, and the layer model is run on
them. When the chain ends, the whole memory outside the two sets, the class
words on ``m_axis_cls`` (count, values and ``tlast``) and the chain's
registers are compared. A start clears the chain's registers, so each of
them is compared only when a ``STATUS`` read after it still shows ``BUSY``
low. A pending request is served as soon as the block is idle, so the
registers of a chain that ends with a request pending cannot be read at all.
They are compared for the chains that end with none pending, which include
the last chain of every test.
When the stream and every chain have ended, ``BIN_EVENTS``, ``BIN_BACKWARD``,
``BIN_RANGE``, ``BIN_WINDOWS``, ``BIN_STARTS`` and ``BIN_STATUS`` are
compared with the model.

The regions of a set are compared beat by beat over the whole region
(``D + H * L_max`` beats), except after a scan that outlived a disable. The
model does not follow such a scan, so the next check of its set compares only
the directory and the packets it points to.

The idle timeout is modelled at the level of words: the model closes the
window four cycles after ``BIN_IDLE`` has passed with no word, and a test
fails if a word is taken within four cycles of the timeout, where the side
it falls on cannot be told.

Chains are three copies of one generated chain. Chains 0 and 1 read sets 0
and 1, and chain 2 is started over APB on its own input. The first layer has
``C_in = 2``, and ``BIN_SHAPE`` is taken from it. Each test is a line in
``dv/tb/sensor.mk``. ``make test-sensor`` runs the first list in CI and
``make test-sensor-long`` the long runs. With ``JOBS=2`` on a shared 8-core
machine, ``make test-sensor`` took 4.2 minutes after the build for its 17
tests, and 7.8 minutes for 16 of them at a load average of about 20.
``sensor_backpressure`` (163,000 cycles) is the longest test.
``make test-sensor-long`` took 9.9 minutes, most of it in ``sensor_many``.

============================  ======================================  ==========================
Item                          Test and what it checks                 Make target
============================  ======================================  ==========================
Stream rates and windows      ``sensor_smoke`` (200 us, a word every  ``make test-sensor``
                              60 cycles), ``sensor_rates`` (60 us,
                              words back to back, then every 30
                              cycles, 60% class backpressure),
                              ``sensor_window_long`` (4,000 us)
Large map at full rate        ``sensor_map_128`` (128 x 128, words    ``make test-sensor-long``
                              back to back)
Timestamp wrap                ``sensor_wrap`` (stream from            ``make test-sensor``
                              4,294,964,000 us, 300 us windows),
                              fails unless a window crosses 2^32
Backwards words               ``sensor_backward`` (15% backwards,     ``make test-sensor``;
                              markers among them); ``sensor_deep``    ``make test-sensor-long``
Out-of-range events           ``sensor_range`` (20%, ``x`` or ``y``   ``make test-sensor``;
                              up to 511); ``sensor_deep``             ``make test-sensor-long``
Still scene, markers          ``sensor_still_markers`` (markers       ``make test-sensor``
                              only, every window empty)
Still scene, no markers       ``sensor_still_idle`` (``BIN_IDLE``     ``make test-sensor``
                              3,000 cycles, pauses of 9,000 cycles,
                              a 1 s window that time never closes)
Idle timeout near its edge    ``sensor_idle_edges``: ``BIN_IDLE``     ``make test-sensor``
                              1,000 cycles, pauses of 995 cycles
                              that must not close the window, then
                              of 1,005 cycles that must
Windows shorter than a chain  ``sensor_backpressure`` (20 us          ``make test-sensor``;
                              windows, words back to back, jumps      ``make test-sensor-long``
                              over 1 to 3 windows), fails unless
                              ``tready`` was low with a word
                              presented and a ``BIN_STATUS`` read
                              showed ``HELD`` with both sets full,
                              so both bitmaps were busy;
                              ``sensor_many`` (T = 1, 40 us)
Reset in mid-window           ``sensor_reset``: reset at a random     ``make test-sensor``
                              point of a chain with a window open, a
                              word presented in the first cycle
                              after reset (checked at the port),
                              ``SWEEPING`` read in that cycle,
                              ``tready`` low until enable, then the
                              stream again
Abort during a chain          ``sensor_abort``: ``ABORT`` after 30    ``make test-sensor``
                              read bursts of a binner chain, memory
                              of the finished layers, the flush
                              (``BIN_STATUS`` clear after the
                              sweep), then the stream again;
                              ``sensor_abort_class``: ``ABORT``
                              after the first class word, at most
                              one more word, no ``tlast`` and none
                              after ``ABORTED``
Binner settings               ``sensor_enable``: reset values of      ``make test-sensor``
                              0x100 to 0x13C without ``pslverr``,
                              random read-back of every setting,
                              writes ignored while enabled, disable
                              in mid-window, enable again
Counters and status           every test, after the stream and after  ``make test-sensor``
                              disable, abort, reset and the scan
                              error
Enable during a scan          ``sensor_reenable``: disable and        ``make test-sensor``
                              enable again while the scan of a
                              128-row window runs, fails unless the
                              scan still wrote after the enable; no
                              chain from that scan, then the stream
                              again
Write error on a scan         ``sensor_scan_error``: SLVERR on the    ``make test-sensor``
                              last region of an inference with no
                              chain running, ``ERR_CODE``,
                              ``ERR_ADDR`` and ``IRQ_STATUS`` of the
                              flush from idle, no chain from the
                              faulty set, then the stream again
``START`` against a request   ``sensor_race``: a set fills while an   ``make test-sensor``
                              APB chain runs, and ``START`` at seven
                              offsets around the last class word
Class counts                  every chain with a classifier layer     ``make test-sensor``;
                                                                      ``make test-sensor-long``
Deep chain on the binner      ``sensor_deep`` (three layers, 5 x 5    ``make test-sensor-long``
                              stride-2 first layer, T = 4)
============================  ======================================  ==========================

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
and the test that should catch each one. ``dv/mutants/mutants.py draw`` took
the lines with ``shuf`` from every RTL file of ``esn_mem`` except the package
and the RAM and reset-synchronizer models, 15 from control logic (state,
valid, ready, enable, clear, count and pointer lines) and 15 from the
datapath. Each line's fault comes from a fixed list of operators: ``==`` and
``!=`` swapped, ``&&`` and ``||`` swapped, ``&`` and ``|`` swapped, ``+`` and
``-`` swapped, a comparison made strict or non-strict, a constant flipped, a
negation dropped or an ``if`` condition inverted. Reset branches are not
drawn from, because the clear path reloads the same flops. The test of a
line is the smallest unit testbench that compiles its file, or
``tb-top_smoke`` for a file no unit testbench covers. No line of
``esn_group``, ``esn_core`` or ``esn_mem`` was drawn, so every row has a
unit test. The ``ci`` column marks the rows whose testbench passes on the
unchanged design, which is every row so far.

``make mutants`` copies the sources for every row, finds the line in the
copy by its old text (in its file, or in the one RTL file it has moved to),
replaces it and runs the test there. A row is killed only when the testbench
fails it by its own means: a mismatch against its reference, a checker
assertion or its cycle watchdog. A build error, a simulator error and the
wall-clock limit of 2,400 s per row are not kills. A row marked equivalent
is not simulated. Instead ``eqy`` must prove the mutated module equivalent
to the original. A survivor fails the target unless the table waives it
with a reason, and at most two rows may be waived.

The table was committed before its first run. A row leaves it only when it
no longer builds or its line is gone, and a later draw with a new seed only
adds rows until each kind has 15 live rows again.

The table's status column holds each row's last result or its waiver. The
rows were run by ``make mutants`` in parts on a shared 8-core machine.

==========================  =====  ==========================================
Result                      Rows   Notes
==========================  =====  ==========================================
Killed by its test          24     m25 only after the in-order release case
                                   was added to ``tb_wfetch``
Proved equivalent (eqy)     3      m23, m26 and m28
Waived                      2      m18 and m30, each with its reason in the
                                   table
Survived                    1      m08, which fails ``make mutants``
==========================  =====  ==========================================

One run of 26 simulated rows, three at a time, took 15.6 minutes of
wall-clock time. The ``eqy`` proofs took 15 to 27 minutes each, because
every partition of the module (434 to 1,076 of them) is proved through
``sby``. The proof flow was checked on the killed row m22, where ``eqy``
reports the changed flop as not equivalent.
