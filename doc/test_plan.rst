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
read: the input, weights, masks or row pointer tables of a layer whose
descriptor fails its checks, or of any layer after the one where the chain
ends or stops. A layer's input is its own input region for layer 0 and the
previous layer's output regions after it.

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
