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
in CI and ``make test-top-long`` the heavier runs. ``make tb-<test>`` runs one
test in the foreground.

When it builds a chain, the testbench prints what the model expects of each
layer (aligned events, adds and output spikes) and how the layer 0 input uses
EXT codewords: channel rows whose EXT run ends on the last column with a zero
residual, runs that end past the row and runs longer than the whole row. We
read these lines to check that a test really reaches its case. A long chain
loses activity layer by layer, so a combination placed late in a chain can
see almost no spikes. The chains of ``top_k1`` to ``top_k7`` are an example:
in ``top_k1`` the layers with ``wo`` of 7 and 8 at stride 1 and of 5 to 8 at
stride 2 see 0 to 3 events, and several stride-2 layers with ``wo`` of 7 or
8 in ``top_k3``, ``top_k5`` and ``top_k7`` write one to three spikes. The
``top_matrix_*`` tests therefore run every combination as one of two layers
from a fresh map, with a low threshold that keeps both layers spiking.

The testbench also fails any read burst that touches data a chain must not
read. A layer reads its descriptor, input, weights, masks and row pointer
tables, and its input is its own input region for layer 0 and the previous
layer's output regions after it. Nothing of a layer after the one where the
chain ends may be read. A chain that stops may have read the next layer's
descriptor, and that layer's tables, masks and weights too when its
descriptor passes its checks, but never its input. A layer whose descriptor
fails is read no further than the descriptor. Descriptor reads are checked
like the others, and reads outside every structure the scenario allocated
are not checked. A layer's first read of its input must also wait until
every write burst of the layer before has its response, and the testbench
fails a read of the previous layer's output regions issued while a write is
still open.

The table lists each case the requirements name and the tests that run it,
with what their logs show.

.. list-table::
   :header-rows: 1
   :widths: 28 26 12 34

   * - Case
     - Tests
     - Target
     - What the run shows
   * - Every kernel (1, 3, 5, 7) x stride (1, 2) x output codeword width (3
       to 8), each with padding 0 and the maximum
     - ``top_matrix_k1``, ``top_matrix_k3``, ``top_matrix_k5``,
       ``top_matrix_k7``
     - ``test-top-long``
     - 84 layers, each with 105 to 25,502 events and 190 to 5,214 output
       spikes
   * -
     - ``top_k1``, ``top_k3``, ``top_k5``, ``top_k7``, ``top_k3_pads``,
       ``top_k5_pads``, ``top_k7_pads``
     - ``test-top``
     - Every combination in long chains, with the weak late layers above
   * - Input codeword widths 3 to 8
     - ``top_code_widths``, and every chain after its first layer
     - ``test-top``
     - 700 to 1,100 output spikes per width
   * - Stride 2 with padding at the right and bottom edges
     - first layer of each stride-2 chain of ``top_k3_pads``,
       ``top_k5_pads``, ``top_k7_pads``; ``top_matrix_*``
     - ``test-top``, ``test-top-long``
     - Odd maps (31 x 29, 27 x 29, 21 x 23) whose last output row and
       column read padding rows and columns
   * - An EXT run ending exactly on the last map position
     - ``top_ext_chains``
     - ``test-top``
     - 48 to 102 channel rows per chain at input widths 3, 4, 5, 6 and 7
       (maps 36, 16, 32, 64 and 128 wide). Maps 16 wide with 4-bit
       codewords, the default, have such rows in most other tests.
   * - EXT runs longer than the map
     - ``top_ext_chains``; ``top_streams``
     - ``test-top``
     - 170 rows of a 5-wide map at 3 bits and 119 rows of a 20-wide map at
       8 bits where one run covers more than the row; 49 and 128 rows whose
       run ends past the row in ``top_ext_chains`` and ``top_streams``
   * - Empty streams
     - ``top_streams`` (third chain)
     - ``test-top``
     - No spike in any region, 0 events
   * - A fully pruned lane block
     - ``top_pruned_blocks``; ``top_streams`` (fourth chain)
     - ``test-top``
     - Blocks without mask entries beside retained ones: blocks 1 and 3 of
       four, the whole second pass of a five-block layer, block 0 before a
       layer that reads it, blocks 0 and 2 of three. The fourth chain of
       ``top_streams`` has no retained lane at all.
   * - Repeated psum-row hits on consecutive cycles
     - ``top_psum_hits``
     - ``test-top``
     - 1 x 2 and 2 x 2 maps at 90% to 100% spike density with every lane
       retained, so the events of a pair land on at most four psum rows. The testbench sees no accumulator address, so that the hits
       are back to back is argued from the stimulus. ``unit-accum`` drives
       them cycle by cycle.
   * - An empty timestep context finishing ahead of a heavy earlier one
     - ``top_contexts``; ``top_review_r2``
     - ``test-top``
     - Timestep 0 at 60% density with empty later timesteps, at T = 4 and
       T = 8. The order in which contexts finish is not observed at the top
       level. Commit order is asserted by the scheduler and neuron checkers.
   * - Random spike sparsity from 50% to 99%
     - ``top_sparsity``
     - ``test-top``
     - 50%, 70%, 90%, 97% and 99%, 250 to 15,000 events per chain
   * - 128 x 128 maps; 1 x 1 maps
     - ``top_map_128``; ``top_maps_1x1``, ``top_classifier_1x1``,
       ``top_maps``
     - ``test-top-long``, ``test-top``
     - ``top_maps`` has 1 x 1, 1 x 128 and 128 x 1 maps, but its 1 x 1
       chain sees two events, so ``top_maps_1x1`` runs 1 x 1 maps under 3 x
       3, 5 x 5 and 7 x 7 kernels with 40 to 64 output spikes per layer
   * - 1 and 512 input and output channels
     - ``top_channels``, ``top_channels_wide``, ``top_review_r3``;
       ``top_channels_512``
     - ``test-top``, ``test-top-long``
     - C_in of 1 and 512, C_out of 1 and 512, and 512 to 512 in the long
       list
   * - Channel counts not multiples of 4, 16 or 64
     - ``top_channels``, ``top_channels_narrow``, ``top_channels_wide``,
       ``top_review_r3``, ``top_shapes``
     - ``test-top``
     - 2, 3, 5, 7, 9, 15, 17, 20, 33, 37, 40, 63, 65 and 509 channels
   * - T = 1 and T = 32
     - ``top_timesteps``, ``top_classifier_1x1``
     - ``test-top``
     - 424 and 7,771 events on 8 x 8 and 6 x 6 maps, and T = 32 on a 1 x 1
       classifier
   * - Chains whose shapes change sharply
     - ``top_shapes``; ``top_channels_wide``
     - ``test-top``
     - 24 x 20 with 3 channels through five layers of kernels 5, 3, 1, 7
       and 3; 512 to 20 to 512 to 1 channels
   * - Reset alone during reads, during write bursts and during commit
     - ``top_reset``, ``top_reset_write``, ``top_reset_points``,
       ``top_reset_points_streamed``; ``top_reset_streamed``
     - ``test-top``, ``test-top-long``
     - Resets after 30 read bursts with no write, after 5 write beats, and
       at five and three evenly spread points of a run, each with writes
       under way. The AXI memory is reset with the block.
   * - An APB access and a layer start in the first cycle after reset
     - ``top_reset``, ``top_reset_points``, ``top_regs`` (APB phases
       against the end of reset)
     - ``test-top``
     - The first read takes one wait state, and START in that cycle runs
       the chain
   * - Random initial state of every flop and RAM
     - every test
     - ``test-top``, ``test-top-long``
     - ``+verilator+rand+reset+2`` with a seed of its own per test
   * - Abort mid-layer on resident and streamed layers, then a clean run
     - resident: ``top_abort``, ``top_abort_write``, ``top_abort_early``,
       ``top_abort_streamed``; streamed: ``top_abort_streamed_k7``,
       ``top_abort_streamed_write``
     - ``test-top``, ``test-top-long``
     - Aborts after 40 and 60 read bursts, after 3 write beats, and 3
       cycles after START. ``top_abort_streamed`` runs the target layer,
       which is resident (36 blocks per group), despite its name.
   * - SLVERR and DECERR on reads and writes, resident and streamed, then
       a clean run
     - ``top_err_read``, ``top_err_write``, ``top_err_streamed``,
       ``top_err_streamed_decerr``
     - ``test-top``
     - Every combination of response, direction and layer kind; reads of
       descriptors, inputs, row pointers, masks and weights; writes of
       outputs, membranes and counts
   * - Descriptor errors
     - ``top_err_desc``, ``top_err_shape``
     - ``test-top``
     - Every check, and no data read for the failing layer (read check
       above)
   * - Malformed streams: residual past the row end, count over W_in,
       packet over its bound, directory out of order; the row is dropped,
       status and counter are sticky and the layer continues
     - ``top_err_malformed``
     - ``test-top``
     - ``column``, ``count``, ``lenbig`` and ``overlap`` rows with
       ``len0``, ``offlow``, ``offend`` and ``short``. ``MALFORMED_ROWS``,
       ``STATUS.STREAM_ERR``, ``IRQ_STATUS.STREAM`` and ``LAYERS_DONE``
       match the model.
   * - Bad row pointer tables
     - ``top_err_masktable``
     - ``test-top``
     - Decreasing entries and a row with more than ``W_out`` entries
   * - Registers and control
     - ``top_regs``, ``top_busy``, ``top_repeat``, and every chain
     - ``test-top``
     - Reset values, holes, reserved bits and partial writes; START and
       ``CHAIN_BASE`` while busy; START with the interrupt pending;
       ``irq_o`` after each ``IRQ_ENABLE`` and ``IRQ_STATUS`` write;
       ``CYCLES`` against the rise of ``irq_o``; ``ERR_ADDR`` of AXI errors
   * - Design review cases R1 to R14
     - ``top_review_r2``, ``top_review_r3``, ``top_review_r11``, and the
       tests named in ``design_review.rst``
     - ``test-top``, ``test-top-long``
     - The three ``top_review_*`` tests run their case as the review states
       it
   * - Two layers that differ in input and output codeword width, membrane
       base, leak, threshold and reset mode
     - ``top_layer_change``
     - ``test-top``
     - The second layer's descriptor, tables, masks and weights can be read
       while the first drains, and its settings must not reach the first
   * - A failing descriptor on layer 1
     - ``top_next_desc``
     - ``test-top``
     - ``thresh``, ``cout``, ``shape`` and ``align`` on layer 1:
       ``LAYERS_DONE`` is 1, the error and address are layer 1's, and only
       its descriptor is read
   * - SLVERR and DECERR on layer 1's row pointer table, masks and weights
     - ``top_next_read_err``
     - ``test-top``
     - Layer 0 completes and is counted, then the chain stops with
       ``AXI_READ`` at the erroring burst
   * - A bad row pointer table on layer 1
     - ``top_next_masktable``
     - ``test-top``
     - Decreasing entries and a row with more than ``W_out`` entries, after
       layer 0 completed
   * - Abort while the next layer loads
     - ``top_abort_next``
     - ``test-top``
     - ``ABORT`` 30 cycles after the first read of layer 1's descriptor,
       memory of the finished layer, then the chain again
   * - A first tile of 10 rows and 250 mask entries
     - ``top_first_tile``
     - ``test-top``
     - 25 entries in every output row (``rowentries``), at stride 1 and 2
   * - Decoders of one pair fed very unevenly
     - ``top_decoder_queue``
     - ``test-top``
     - ``k = 1``, ``W = 16``, one 32-row tile, channel 0 spiking in every
       row and channel 5 of the same block only in row 31, both present in
       the weight block (``fill``, ``lone``, ``present``)
   * - A full S-Buffer ring
     - ``top_ring_private``
     - ``test-top-long``
     - 128-column windows at 8 bits and 50% density, about 1,040 beats each
       against the 2,560-beat ring. The stimulus is shaped from the ring
       size. Whether a decoder then takes a row of an item's last pair as
       private cannot be seen at the ports.
   * - Performance targets
     - ``perf_target``, ``perf_skew``; ``perf_target_w8``
     - ``test-top``, ``test-top-long``
     - See the results below

Results
~~~~~~~

The last runs of both lists, each with ``JOBS=2`` on a shared 8-core machine
under a load average of about 15, after a testbench build of about 8
minutes:

======================  =====  ======  ===========  ======  ============
Target                  Tests  Passed  Known fails  Failed  Wall-clock
======================  =====  ======  ===========  ======  ============
``make test-top``       49     48      1            0       8 minutes
``make test-top-long``  17     17      0            0       11 minutes
======================  =====  ======  ===========  ======  ============

The known failure is ``perf_target`` at 0.285 of the 512-add peak against the
required 0.35. ``top_review_r11`` reports an SPU utilization of 0.65 with no
SPU cycle spent waiting for a weight block, and ``perf_target_w8`` reaches
0.278 of the peak with the decoders starved on S-Buffer reads in 1.3% of SPU
cycles (0.2% at 4 bits in ``perf_target``).

The table predates the seven tests added to ``make test-top`` for the
next-layer reads (``top_layer_change`` to ``top_decoder_queue``) and
``top_ring_private`` in the long list. Those seven passed when run on their
own, twice, and ``top_ring_private`` passed in 54,026 cycles. ``top_regs``,
``top_smoke``, ``top_shapes``, ``top_k1`` to ``top_k5``, ``top_err_desc``,
``top_err_masktable``, ``top_err_shape``, ``top_err_read``, ``top_err_write``,
``top_err_streamed``, ``top_err_malformed``, ``top_abort`` and ``top_reset``
passed with the new read check. The whole list has not been run again since
the read check changed.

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
words on ``m_axis_cls`` (count, values and ``tlast``) and the chain's result
registers (0x140 to 0x17F) are compared. The result block is read between
two reads of ``RES_CHAINS`` after every chain end, the flush from idle after
a scan's write error included, and every field that the model predicts is
compared with it. Where the model leaves a value open (the counts of a
stopped chain, ``ERR_ADDR`` of an AXI error, ``CYCLES``), the live register
read before any later start, the erroring burst or the start and end cycles
stand in. ``CYCLES`` of a chain started over APB is exact, and that of a
binner chain lies between the cycles from its first descriptor read and
from the previous chain end. The live registers are still compared as
before where a ``STATUS`` read after them shows ``BUSY`` low.

The testbench follows ``RES_CHAINS``, ``IRQ_STATUS.RESULT`` and ``OVERRUN``
and ``RES_ERROR`` cycle by cycle from the chain ends (the first cycle with
``irq_o`` high) and the APB writes (at the end of their ``pready`` cycle),
and checks every read of them against that state at its first access cycle.
``sensor_result_race`` places reads of ``RES_CHAINS`` and clears of
``RESULT`` from two cycles before to three cycles after the end of a chain,
which it sets by releasing the last class word, and fails unless a read
began and a clear took effect in the end cycle itself. ``RESULT`` is left
set after every end there, so an end before the clear sets ``OVERRUN``.

When the stream and every chain have ended, ``BIN_EVENTS``, ``BIN_BACKWARD``,
``BIN_RANGE``, ``BIN_WINDOWS``, ``BIN_STARTS`` and ``BIN_STATUS`` are
compared with the model. ``sensor_counters_live`` also compares them every
40 words while chains run. The stream stops for the reads until no word
waits, ``BIN_STARTS`` is skipped while a start may be on its way, and a
waiting inference must show a full set.

The regions of a set are compared beat by beat over the whole region
(``D + H * L_max`` beats), except after a scan that outlived a disable. The
model does not follow such a scan, so the next check of its set compares only
the directory and the packets it points to.

The model states the cycle in which the idle timeout closes the window,
``c + 1 + BIN_IDLE`` for a last word taken in cycle ``c``. The testbench
closes the model's window in that cycle unless a word is taken in it, and a
word taken in the closing cycle is binned in the window. Stream words can be
aimed at a cycle relative to the close (``edge`` and ``edges`` in the stream
spec), and the testbench fails a word taken in any other cycle. The model
assumes that the open window has its bitmap and that no word is held, which
the idle tests keep true with long windows and short chains.

Chains are three copies of one generated chain. Chains 0 and 1 read sets 0
and 1, and chain 2 is started over APB on its own input. The first layer has
``C_in = 2``, and ``BIN_SHAPE`` is taken from it. Each test is a line in
``dv/tb/sensor.mk``. ``make test-sensor`` runs the first list in CI and
``make test-sensor-long`` the long runs. With ``JOBS=2`` on a shared 8-core
machine, ``make test-sensor`` took 4.2 minutes after the build for its 17
tests, and 7.8 minutes for 16 of them at a load average of about 20.
``sensor_backpressure`` (163,000 cycles) is the longest test.
``make test-sensor-long`` took 9.9 minutes, most of it in ``sensor_many``.

The result registers are not yet in the ``esn_sensor`` RTL of this branch, so
every sensor test fails at its first chain end, where the reads of 0x140 to
0x17F answer with ``pslverr`` and ``RES_CHAINS`` reads zero. All of them are
listed in ``TB_SENSOR_KNOWN_FAIL`` for that reason. The plusarg
``+results=0`` leaves the result registers unread, so that the rest of a
test can be run against the RTL of this branch. Run that way,
``sensor_enable_running``, ``sensor_scan_error_running``,
``sensor_class_error`` and ``sensor_abort_scan`` passed. ``sensor_idle_edges``
and ``sensor_idle_close`` failed on the words around the closing cycle of the
idle timeout (see the known failures in ``dv/tb/sensor.mk``), and
``sensor_counters_live`` failed once on a read taken before a waiting word
had been judged. The testbench now waits 16 cycles more before it looks for
a held word, and that change has not been run yet.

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
                              1,000 cycles, words taken one cycle
                              before and one cycle after the
                              closing cycle;
                              ``sensor_idle_close``: words taken in
                              the closing cycle and one cycle after
                              it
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
                              error; ``sensor_counters_live`` every
                              40 words while chains run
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
Enable and disable while the  ``sensor_enable_running``: disable     ``make test-sensor``
binner's chain runs           while a binner chain runs (the chain
                              ends normally, its set stays full
                              until it has done a layer), then
                              disable and enable while the next
                              runs, then the stream again
Write error on a scan while   ``sensor_scan_error_running``: SLVERR   ``make test-sensor``
a chain runs                  on the last region of set 1 while
                              chain 0 runs. The chain stops with
                              ``AXI_WRITE`` at the scan's burst and
                              the binner is flushed.
Read error on the class       ``sensor_class_error``: SLVERR on the   ``make test-sensor``
counts                        first count beat. ``AXI_READ`` at that
                              burst, every layer counted, memory as
                              the model wrote it, no ``tlast``
Flush while a scan reads      ``sensor_abort_scan``: ``ABORT`` at     ``make test-sensor``
                              the first write burst of a 128-row
                              scan while a chain runs, then two
                              inferences whose regions show no bit
                              of the stopped scan
Result registers against the  ``sensor_result_race`` (above)         ``make test-sensor``
end cycle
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

Every checker is bound in one place, ``rtl/checkers/esn_bind.sv``. Each
testbench whose modules have checkers compiles that file together with the
checker modules it needs, so a unit runs the same checkers with the same
connections as the full design. A bind whose target module is not compiled
is ignored.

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
The binner's class-count queue moved to ``esn_fifo`` later, so m35 left the
table too and ``mutants.py draw --seed 3`` added m37. Rows whose line only
moved to another file keep their fault.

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
machine, which took 16.8 minutes of wall-clock time for its 29 rows, and
from ``make mutants MUTANTS=m37`` for the row drawn after it.

==========================  =====  ==========================================
Result                      Rows   Notes
==========================  =====  ==========================================
Killed by its test          26     m08 only after the broadcast check was
                                   added to ``tb_fetch``
Proved equivalent           2      m23 and m26, in 32 s and 2 s
Waived                      2      m18 and m30, each with its reason in the
                                   table
==========================  =====  ==========================================
