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
error injection by address or at a chosen cycle.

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
like the others. A read beat outside every structure the scenario allocated,
in a guard band, or in a membrane or class-count area fails too, because
``esn_mem`` only writes those. The directory beats that the block reads
early, right after a descriptor passes its checks, lie in input region
``(0, 0)``, so the stride-2 beat that no window needs is an ordinary read of
that region. A layer's first read of its input must also wait until
every write burst of the layer before has its response, and the testbench
fails a read of the previous layer's output regions issued while a write is
still open.

Within the structures a layer may read, the descriptors, row pointer tables,
masks and weights are also checked against what the layer must read
(``dv/model/esn_reads.c``). At each build the testbench walks the chain from
its snapshot as the interface lays it out, up to the last layer or the first
descriptor that fails its checks. For each layer it takes these structures
and the beats that must be read:

===================  ==============================  ================================
Structure            Extent                          Beats that must be read
===================  ==============================  ================================
Descriptor           8 beats                         beats 0 to 4, which hold every
                                                     field
Row pointer table    ``ceil((H_out + 1) / 4)``       every beat
                     beats per output block
Mask entries         from entry ``rowptr[0]`` to     every beat
                     entry ``rowptr[H_out] - 1`` of
                     the block's stream
Weights              ``n_ob * n_ib * k^2`` blocks    the header and the present
                     of 9 beats                      columns of every block of an
                                                     output block with an entry
                                                     that retains a lane below
                                                     ``C_out``
===================  ==============================  ================================

A use of the chain runs from its ``START`` to its end. Every read beat that
lies in the space a descriptor gives one of these structures (for masks, the
``mask_ob_stride`` bytes of a block) must lie in its extent, and a burst that
touches one of them must stay in the structures of that kind and layer, so a
descriptor burst that runs into the next structure fails. Because a
descriptor is checked before its layer makes any other access, a layer's
table, mask or weight beat fails when it is requested before all five field
beats of its descriptor in the same use.

When the chain ends, the check takes ``LAYERS_DONE`` and ``ERR_CODE`` as the
block reports them (D and the code below) and applies these rules:

=================================  =============================  ==============================
Outcome                            Must have been read            May have been read
=================================  =============================  ==============================
Done (code 0)                      every required beat of the     the structures of every layer
                                   D layers                       of the chain
Descriptor error (codes 1 to 3)    the above for layers below D,  layer D's descriptor, nothing
                                   and the five field beats of    of layer D + 1 or later
                                   layer D's descriptor
``MASK_TABLE`` (code 4)            as for codes 1 to 3, and both  the structures of layers up to
                                   beats of one pair of entries   D + 1
                                   (or the beat of one entry of
                                   2^15 or more) of layer D that
                                   break the table rules
AXI error or ``ABORTED``           every required beat of layers  the structures of layers up to
(codes 5 to 7)                     below D                        D + 1
=================================  =============================  ==============================

With a held error of the next layer the chain stops as if that layer had
started, so D is then the layer that failed. The class counts of
``esn_sensor`` are required whenever the class frame was sent. This runs
after every chain end of every test, aborts, aimed aborts and errors
included, and a check that cannot run (no use begun, or a chain that is not
in the scenario) fails. ``make model-test`` covers the check with a chain
read in full, one weight header left out, outcomes that allow and rule out
layer 2 of a three-layer chain, a failed descriptor read in part, a table
read before the last field beat of its descriptor, a read of a block
without mask entries, a ninth descriptor beat, a beat past the weights, a
``MASK_TABLE`` stop with and without its broken table read, and a chain
read once and twice with its descriptors required once.

The interface fixes what a pair reads and where each structure ends, but
not how often a structure is read. Resident and streamed weights, tile by
tile mask loads and early reads of the next layer's structures are all
allowed, so the check asks for each beat at least once per use. It prints
the least and the most full reads of each kind of structure for
information (``esn_reads: full reads per structure``), but does not check
them, except that a test can require one read of each structure of a kind
(``+read_once``, which fails every required beat read more than once). These
are also left open by the interface, so the check allows them
without requiring them: the reserved descriptor beats 5 to 7, the beats of
absent weight columns, the weights of an output block whose entries retain
no lane below ``C_out``, and the structures of the layer that stopped other
than those in the table above. The interface does not say where the masks
behind a broken table end. The check keeps such reads within the block's
``mask_ob_stride`` bytes, which is the check's own bound. A burst may span
two blocks of one structure kind and layer as long as every beat lies in an
extent. Input regions are checked only by the rules above, because which
rows a window loads is left to the tiling.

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
     - ``top_matrix_short_k1``, ``top_matrix_short_k3``,
       ``top_matrix_short_k5``, ``top_matrix_short_k7``
     - ``test-top``
     - The same combinations on the smallest maps that keep the second
       layer legal (4 x 5 to 21 x 21) with ``T = 1``. The first layer of
       each pair reads widths 4, 6 and 8 and the second 3, 5 and 7, so each
       kernel, stride and padding sees every input and output width. These
       tests reach the ``shape_in`` and ``shape_out`` cover points in
       ``make test``.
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
       retained, so the events of a pair land on at most four psum rows.
       The cover point ``corner.psum_hit_consecutive`` counts the bundles
       that hit the row written in the cycle before (see Functional cover
       points). ``unit-accum`` drives them cycle by cycle and fails unless
       bundles split events (at the queue head, behind it and on a pair's
       last event), pass events over for a held sub-bank, hold four events,
       and issue a split event's tail to the same psum row in the next
       cycle. A directed case then ends a pair with an event in sub-bank 1
       behind a split event and an event passed over in sub-bank 0, with the
       weight sets held back until the next pair's first events on the same
       psum rows are queued behind it, so the pair end, the split tail and
       the next pair meet in one issue window. ``unit-spu`` requires splits,
       tails and events passed over in each SPU.
   * - An empty timestep context finishing ahead of a heavy earlier one
     - ``top_contexts``; ``top_review_r2``
     - ``test-top``
     - Timestep 0 at 60% density with empty later timesteps, at T = 4 and
       T = 8. The cover point ``corner.empty_ctx_ahead`` counts the contexts
       without an event whose SPUs are all done while an older context
       still runs. Commit order is asserted by the scheduler and neuron
       checkers.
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
   * - T from 9 to 31
     - ``top_timesteps_mid``
     - ``test-top``
     - One-layer chains with T of 9, 16, 17 and 31 on maps of 2 x 3 to
       4 x 5
   * - Membrane saturation: a current beyond the 16-bit membrane range and
       a membrane plus current beyond it, of both signs, with either reset
     - ``top_saturation``; ``make model-crosscheck`` (``saturation_*``
       cases)
     - ``test-top``, ``model-check``
     - Six one-layer chains at 90% spike density with final membranes
       written, four on 8 x 8 maps and two on 1 x 1 classifier maps. Weights of 96 to 127 on 80 channels give
       currents above 32,767 inside the map and smaller ones at its edges,
       which overflow the membrane a timestep or more later, with a
       threshold of 12,000 and subtraction and with 32,767 and reset to
       zero. Weights of -128 to -97 do the same below -32,768. The last
       chain alternates the sign of the current at every timestep
       (``alternate=1``), so that the clamp of the current changes the
       membrane. The 1 x 1 chains (384 channels, every lane retained)
       overflow one membrane per lane, updated on consecutive cycles, above
       the range with subtraction and below it with reset to zero. The
       model counts 11,563 updates with a current above 32,767, 4,838
       below -32,768, 8,945 and 4,508 membranes above and below the range
       and 2,579 updates in which the current's clamp changes the
       membrane. The test passes in 130,797 cycles. ``+saturate=1`` fails the test when one of
       these counts is zero. The cross-check compares the same counts of
       the model with its windowed and dense NumPy evaluations, and its
       ``saturation_*`` cases fail without an update of each kind they
       name.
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
       under way. The AXI memory is reset with the block. The cover points
       ``reset.<state>`` count the sequencer state each reset lands in.
   * - ``ABORT`` and reset aimed at every sequencer state
     - ``top_abort_states``, ``top_reset_states``
     - ``test-top``
     - Three chains with a read latency of 6 cycles: one that stops on its
       descriptor, a two-layer classifier chain and a one-layer chain.
       Each runs alone first, twice, and the second run gives its length.
       Then ``ABORT`` (or a reset at a random point of the cycle) is aimed
       at every cycle from ``START`` to four cycles past the end of the
       failing chain, at the first 48 and the last 24 cycles of each chain
       that runs and the four cycles after its end, and at every cycle of
       the flush of an ``ABORT`` placed in mid-chain. The descriptor AR is
       taken in the cycle after ``START``, before an ``ABORT`` written after
       it can land, so these tests do not meet the descriptor request.
       After each, the block must be idle with the AXI memory quiet. An
       ``ABORT`` must end with ``ABORTED``, ``ERR_ADDR`` zero and memory
       matching the model outside the stopped layer, unless the chain
       ended before it (within four cycles of the end either outcome is
       taken, and on the failing chain its descriptor error may win). A
       reset must leave every register at its reset value. Each chain runs
       whole once more at the end. The cover points ``abort.<state>`` and
       ``reset.<state>`` show which states were hit.
   * - ``ABORT`` while the descriptor read waits for ``arready``
     - ``top_abort_desc_held``
     - ``test-top``
     - The AXI memory holds ``arready`` low from the ``START`` write to 12
       cycles after its ``pready`` cycle, and an ``ABORT`` is written 0 to
       16 cycles after ``START``. Each must end with ``ABORTED``,
       ``ERR_ADDR`` zero, no layer done, memory untouched and the AXI port
       idle, and the held AR must stay valid until it is taken. The chain
       then runs whole. Every ``ABORT`` lands in ``DescData``, so holding
       the AR does not reach ``abort.DescReq`` (see the cover points).
   * - ``ABORT`` while the sequencer waits to request the next descriptor
     - ``top_abort_desc_wait``; ``tb_seq`` (abort in a waiting descriptor
       request)
     - ``test-top``, ``unit-seq``
     - Three 8 x 8 layers, the middle one without mask entries
       (``retain=0``), at a read latency of 250 cycles. The middle layer
       is issued a few cycles after its start, and the sequencer then
       waits in ``DescReq`` until that layer's directory read has returned
       on the descriptor client. An ``ABORT`` is written 20 cycles after
       the AR of that directory read (``+abort_at=output:0``). It must end
       with ``ABORTED``, ``ERR_ADDR`` zero, fewer layers done than the
       chain has, memory matching the model outside the stopped layer and
       the AXI port idle, and the chain then runs whole. The cover report
       shows the state it landed in. ``tb_seq`` refuses the descriptor
       request while the first layer of a two-layer chain runs and aborts
       in the cycle after the second descriptor's request first waits. The
       request must stay up until the clear, and each of the three chains
       must meet it.
   * - The next descriptor requested while the first window's directory is
       read
     - ``top_next_desc_prefetch``
     - ``test-top``
     - Eight chains of three 6 x 6 layers (15 to 15 channels, ``k = 7``,
       ``p = 3``, ``T = 1``, codeword width 4) at a read latency of 4
       cycles. The middle layer has no mask entry (``pruned=0x1``, so its
       row pointer table is all zero). From the AR of that layer's
       directory read (``+read_stall=output:0:220:70``) R is stalled for
       220 cycles and AR is held for 70, so the middle layer issues its
       empty work and the third descriptor is requested while the
       directory read still holds the descriptor client. Every chain must
       match the model, end with ``DONE`` and ``LAYERS_DONE`` 3
       (``+expect_done=1``) and read every field beat of each descriptor
       exactly once (``+read_once=desc``). Before the descriptor client
       mux kept the sequencer's request from the DMA during the directory
       read, the test failed. Chain 0 ended with ``ERR_CODE`` 1
       (``DESC_RANGE``), ``ERR_ADDR`` at the third descriptor and
       ``LAYERS_DONE`` 2 where the model expects ``DONE`` and 3, with the
       third descriptor read 7 times, and the run stopped at 20 errors in
       chain 2. Each of the seven other chains, run alone, ended with
       ``DONE`` but read the third descriptor 9 times. With the mend the
       test passes (``make tb-top_next_desc_prefetch``) in 19,252 cycles,
       every descriptor read once.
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
   * - A read error on the descriptor being read
     - ``top_err_desc_read``
     - ``test-top``
     - SLVERR on the first beat and DECERR on the fifth of layer 0's
       descriptor, each ``AXI_READ`` at the chain base with no layer done,
       then the chain again. The descriptor error of ``top_err_read`` is on
       layer 1, whose descriptor is read while layer 0 runs, so it lands
       after layer 0 and not in a descriptor state
       (``error.AxiRead.[DC]*``).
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
   * - A row that fails on its header count still ends the previous row for
       the offset check
     - ``top_err_countspan``
     - ``test-top``
     - ``countspan`` rows: a header count over ``W_in`` and a length that
       covers the next row's packet, which starts one beat after the header.
       Once on the 8 x 16 one-channel ``k = 1`` map with every output
       retained, where the model expects ``MALFORMED_ROWS`` of 2, and three
       times among overlapping ``k = 3`` windows. Registers and outputs match
       the model, whose own case is in ``make model-test``. The NumPy
       cross-check builds the same rows itself (``malformed_countspan`` and
       ``malformed_mix`` of ``make model-crosscheck``) and fails a case in
       which no row fails the offset check behind such a header.
   * - Bad row pointer tables
     - ``top_err_masktable``
     - ``test-top``
     - Decreasing entries, a row with more than ``W_out`` entries, and
       tables on layer 0 and layer 1 whose entries keep their row counts
       but are all 2^15 or more (``large``)
   * - Registers and control
     - ``top_regs``, ``top_busy``, ``top_repeat``, and every chain
     - ``test-top``
     - Reset values against the model's register table and the header's
       reset values, holes, reserved bits and partial writes; START and
       ``CHAIN_BASE`` while busy; START with the interrupt pending;
       ``irq_o`` after each ``IRQ_ENABLE`` and ``IRQ_STATUS`` write;
       ``CYCLES`` against the rise of ``irq_o``; ``ERR_ADDR`` of AXI errors
   * - The register header ``include/esn_regs.h``
     - ``top_header``, ``sensor_header``; ``make model-regs-header``
     - ``test-top``, ``test-sensor``, ``model-check``
     - Every register the header names is read after reset against its
       reset value in the header (``ESN_REG_<name>_RESET``), at the
       header's offset (``pslverr`` and zero for the sensor registers in
       ``esn_mem``), and each header reset value of a register of
       ``esn_mem`` against the model's register table, with the ID
       release byte against
       ``ESN_ID_RELEASE``. Read-only registers ignore a write. Each field
       of the read-write registers is written alone with ones, a random
       value and zero at the header's shift and mask, and each register
       with all ones must read back exactly its fields. ``esn_mem`` then
       starts a chain with ``ESN_CTRL_START``, reads ``ESN_STATUS_BUSY``,
       aborts with ``ESN_CTRL_ABORT`` and expects ``ESN_IRQ_ABORTED`` and
       ``ESN_ERR_ABORTED``, and ``esn_sensor`` sets ``ESN_BIN_CTRL_ENABLE``
       and reads ``ESN_BIN_STATUS_SWEEPING``. The register table of the
       test (``dv/model/esn_regs_dpi.c``) takes every offset, field and
       reset value from the header, and ``make model-regs-header`` compares
       the header's offsets, bit fields, ID and reset values and the
       table's types with the register tables of ``interface.rst``, and
       fails a table entry that does not take its reset value from the
       header.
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
   * - A DMA error of the current layer while a next-layer read error is
       held
     - ``top_next_err_dropped``
     - ``test-top``
     - Layer 0 is a classifier whose class count write, its last write,
       gets SLVERR (DECERR in the second chain) answered 600 cycles late,
       while layer 1's row pointer table (second chain: descriptor) gets
       SLVERR on a read (``@held``, which the model does not see). The
       chain must end with ``AXI_WRITE`` at the count burst and no layer
       done, as the model predicts from the write error alone, and the
       testbench fails the run unless the held error reached the block
       before the write error did. Then the chain again without faults.
   * - Abort while the next layer loads
     - ``top_abort_next``
     - ``test-top``
     - ``ABORT`` 30 cycles after the first read of layer 1's descriptor,
       memory of the finished layer, then the chain again
   * - An error response as a chain ends, after its cause
     - ``tb_seq`` (late error cases)
     - ``unit-seq``
     - One-layer chains that fail their descriptor check (kernel 2), with an
       R or B error response taken three, two and one cycles before the
       report, in it and one and two cycles after it, and once with a
       ``START`` in the cycle after. Two aborted chains take a B error in
       the report cycle and in the cycle before it. The reports must be the
       descriptor error or ``ABORTED`` and then the error response, or the
       error response alone when it comes first, and a model of the DMA's
       first-error latch must be clear once the block is idle. The sequencer
       checker also fails any DMA error pulse not followed by a flush within
       three cycles, in every testbench that binds it.
   * - Error responses around the end of a layer and of a chain
     - ``top_err_end``
     - ``test-top``
     - One chain of two small layers (5 x 5, one timestep, layer 1 a
       classifier) at a read latency of 170 cycles and a write latency of 4.
       The chain runs whole twice, and the second run gives the cycle of
       every write response and R beat. Then a B error response is aimed
       at every cycle from 16 cycles before to 8 cycles after each layer's
       last write response, and goes to the first B response at or after
       that cycle. An R error is aimed at every cycle from the last beat of
       layer 1's descriptor or row pointer reads made while layer 0 drains
       to 8 cycles after layer 0's last write response, and R beats falling
       due in that window wait for the aimed cycle, so that the held error
       moves across layer 0's end. SLVERR and DECERR alternate. The
       expected outcome comes from the interface alone. The block takes an
       error response one cycle after its B beat and two after its R beat,
       a layer completes only after its last write response, and a cause
       taken in the cycle of a completion wins over it. An error on any
       write or read of layer L therefore stops the chain with L layers
       done, ``AXI_WRITE`` or ``AXI_READ``, ``ERR_ADDR`` at the burst,
       ``ERROR`` alone in ``IRQ_STATUS`` and ``irq_o`` up, whether it comes
       before or in the cycle in which L would complete. An error on a read
       of layer L + 1 made while L drains is held until L has completed and
       stops the chain with L + 1 layers done, as does one on the reads
       that L + 1 makes after the boundary. A run that gets no error
       response must end with ``DONE`` as the model has it. Each run must
       also leave ``CYCLES`` one less than the cycles from ``START`` to the
       rise of ``irq_o``, memory matching the model outside the stopped
       layer, reads within the outcome and the AXI port idle. The test
       fails unless an error lands on a layer's last write response and one
       on a next-layer descriptor or table read. It passes in 97,066 cycles
       with 87 aimed responses: 6 land on a layer's last write response,
       37 on layer 1's descriptor or table read and 10 find no response
       left. One of the held errors is taken in the cycle of layer 0's end
       (``corner.held_error_at_end``). No error of the running layer lands
       in its end cycle (``corner.dma_error_at_end``, see the cover points).
       With a deliberate fault on a copy of the sequencer, which let a held
       error taken in the end cycle act as an error of the running layer,
       the test failed on exactly that run (the R error aimed 787 cycles
       after ``START`` ended with ``LAYERS_DONE`` 0 instead of 1).
   * - Settings rewritten while a scan outlives its disable
     - ``tb_binner`` (tall scan)
     - ``unit-binner``
     - A 128-row window is scanned, and once the directory of rows 64 to 95
       is written the binner is disabled and ``BIN_SHAPE`` is rewritten
       with 16 rows, code width 7 and one timestep. The region must decode
       as the 128-row window, its packets must follow each other from
       offset ``D``, every write must lie inside it, and no set may become
       full.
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

``make test-top`` last ran in ``.ci/run`` with coverage (``JOBS=8``), and
``make test-top-long`` with ``JOBS=2`` and ``COVERAGE=0`` under a load
average of 6 to 8, after a build of 4 minutes:

======================  =====  ======  ===========  ======  ============
Target                  Tests  Passed  Known fails  Failed  Wall-clock
======================  =====  ======  ===========  ======  ============
``make test-top``       70     69      1            0       part of the
                                                            813 s of
                                                            ``make test``
``make test-top-long``  19     19      0            0       6.3 minutes
======================  =====  ======  ===========  ======  ============

Both lists ran with the structure read check. The known failure is
``perf_target`` at 0.342 of the 512-add peak against the required 0.35. In
an earlier run of ``make test-top`` with ``JOBS=2``, the eight tests for the
header, the aimed aborts and resets, T from 9 to 31 and the short shape
matrices took 512 of the list's 2,787 seconds of test time (from the start
of each log to its status file). The longest of them are
``top_abort_states`` (110 s, 217 aimed aborts) and ``top_reset_states``
(100 s, 217 aimed resets), and ``top_matrix_short_k7`` (98 s).

The long list ran two tests at a time, so its 726 seconds of test time took
6.3 minutes. A second run with the watchdogs below gave the same cycles for
every test and took 6.4 minutes. A third run, after the binner's APB timing
change, gave the same cycles again and took 6.1 minutes after a build of 4.9
minutes. A fourth run of both lists on the final design, with ``JOBS=4``, passed
every test again (19 and 3). Times
are the simulator's own wall-clock from each log of the first run. In every
run ``perf_target_w8`` reached 0.342 of the 512-add peak, ``perf_chain``
spent 3,150 cycles between layer 0's last add and layer 1's first add, and
``top_review_r11`` had an SPU utilization of 0.613. Its SPUs waited for a
weight block in 0.040 of their cycles, and the accumulator queues never
waited for weights.

=========================  ========  ========  ==========
Test                       Cycles    Watchdog  Wall-clock
=========================  ========  ========  ==========
``top_channels_512``       144,160   577,000   98 s
``top_map_128``            50,923    204,000   34 s
``top_abort_streamed``     27,521    111,000   16 s
``top_reset_streamed``     47,398    190,000   28 s
``top_random_1``           24,430    98,000    16 s
``top_random_2``           13,137    53,000    9 s
``top_random_3``           67,347    270,000   46 s
``top_latency_1``          5,950     24,000    4 s
``top_latency_600``        13,587    55,000    10 s
``top_streamed_batch``     137,502   551,000   104 s
``perf_target_w8``         20,830    84,000    16 s
``perf_chain``             49,506    199,000   31 s
``top_matrix_k1``          23,915    96,000    21 s
``top_matrix_k3``          64,881    260,000   50 s
``top_matrix_k5``          96,106    385,000   66 s
``top_matrix_k7``          132,563   531,000   89 s
``top_review_r11``         13,189    53,000    9 s
``top_matrix_k3_bp``       76,902    308,000   53 s
``top_ring_private``       40,727    163,000   27 s
=========================  ========  ========  ==========

With the stricter structure read check, the header's reset values, the
shared ``ABORT`` read-out, ``top_next_err_dropped`` and the ``large`` tables
of ``top_err_masktable``, ``make test-top`` ran 67 tests: 66 passed and
``perf_target`` failed as known (0.342 of the peak, 3,591,998 adds in
20,510 cycles of ``CYCLES``), in 18
minutes on a lightly loaded machine. ``make test-sensor`` passed all 27
tests in 17 minutes. In these runs every descriptor, row pointer table,
mask stream and weight block of the layers done was read exactly once per
use (``esn_reads: full reads per structure``), except in chain 1 of
``top_maps_1x1``, a streamed layer (``C_in = 128``, ``k = 5``, ``T = 8``)
whose 200 weight blocks were each read four times. The interface allows
both.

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

Every read burst is checked against the chain that runs, as in the
``esn_mem`` testbench. A chain may read its own descriptors and input
regions, the output regions of each of its layers but the last, the
weights, masks and tables that the three chains share, and the class counts
of its last classifier layer, which it reads back for ``m_axis_cls``. A read
of a membrane, a guard band, another chain's structure or memory outside
every structure fails, and so does any read while no chain runs. The
descriptors, tables, masks and weights are checked against their extents
as above, and at each chain end the structures of every layer done must
have been read in full, with the beats of the class counts (``ceil(C_out /
4)``) when a class frame was sent. A chain that stops is checked with the
``LAYERS_DONE`` it reports. A layer's first read of the previous layer's
output fails while a write burst of the chain still waits for its
response. The scans' writes to the two sets are told apart by address and
do not count, because scans write while chains run.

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

``sensor_bin_starts`` reads ``BIN_STARTS`` back to back around binner starts
and checks every read against the starts taken up to two cycles before its
first access cycle. A request waits behind a chain whose last class word the
sink holds, so its start is taken in the cycle after that word is accepted.
We cover the first start after reset, the second set's start right after the
first chain, a ``START`` one cycle before, in and one cycle after that cycle
(only the one in it is taken), and a start from idle, which the interface
places only between the scan's last write response and the chain's first
descriptor read. The test fails unless some reads began one cycle before to
three cycles after a start, and the reads after each ``START`` show that APB
starts are not counted.

The binner's unit testbench (``dv/unit/binner/tb_binner.sv``, ``make
unit-binner``) stands in for the core. It takes the binner's start requests at
random, ends chains with random register values and error codes, with a
``RES_ERROR`` write in the end input's cycle or in the chain end cycle after
it, starts chains as software would, sends class frames from a count memory
under random ``tready``, and runs flushes (tready held, the class word on the
port taken, the clear, then the error) and disable and enable cycles between
bursts of words. One flush in every run starts with no chain running, as
after a scan's write error. About one class frame in four meets a consumer
that takes nothing for 2,000 to 6,000 cycles, and the run fails unless a word
waited through such a stall. While the stream is quiet, three frames have one
count beat answered with an error (its data inverted, the error one cycle
later as the DMA reports it) and end through a flush. After them, in two
of the eight phases, a directed frame of 20 counts has its error on the
last beat of its first request of four. Its one-beat second request is
offered as soon as the first is taken, and the read server refuses it until
the flush, so the error arrives while it waits. The run fails if that
request falls before the flush, and unless every directed frame met its
error that way. A step with
``BIN_IDLE = 400`` takes words one cycle before, in and one and two cycles
after the cycle in which the timeout closes the window, after a word taken
some cycles after the opening word or in the cycle right after it.

It compares the regions and chain bases at every start, every class word and
its ``tlast``, the frame end, that no word of an errored beat or a later beat
is taken, the ``RESULT`` pulse and every chain result word after every chain
end (with ``LAYERS_DONE`` zero for the flush from idle), and ``BIN_EVENTS``,
``BIN_BACKWARD``, ``BIN_RANGE`` and ``BIN_STARTS`` after the last enable. It reads the design only through its ports
and registers. ``IRQ_STATUS.RESULT`` and ``OVERRUN`` are set in ``esn_regs``
and are not part of this testbench.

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

On the merged design ``make test-sensor`` passed all 26 tests, including the
six that had failed on the rules of the result registers, the idle close and
the class words of an errored beat, so ``TB_SENSOR_KNOWN_FAIL`` is empty. In
``sensor_class_read_error`` two words of the first beat go out before the
error on the second. ``make test-sensor-long`` passed all three tests on the
merged design in 9.4 minutes after a build of 4.4 minutes, at a load average
of about 10, and again in 8.8 minutes with the watchdogs below. After the
binner's APB timing change it passed a third time with the same cycles, in
8.9 minutes after a build of 4.4 minutes. ``sensor_many`` takes most of the
list, and the other two run beside it:

==================  ========  =========  ==========
Test                Cycles    Watchdog   Wall-clock
==================  ========  =========  ==========
``sensor_map_128``  154,500   618,000    147 s
``sensor_deep``     59,880    240,000    54 s
``sensor_many``     676,473   2,706,000  508 s
==================  ========  =========  ==========

With the read checks above and ``sensor_reset_class`` added, ``make
test-sensor`` passed all 27 tests in about 15 minutes after an 8-minute
build, at a load average above 30. ``make cover-report`` over that run and
the ``make test-top`` run with the structure read check passed, with
``abort.DescReq`` and ``error.Aborted.DescReq`` the two known unhit
points.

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
                              ``SWEEPING`` read in that cycle with
                              one wait state, ``tready`` low until
                              enable, then the stream again
Reset during the class frame  ``sensor_reset_class``: as              ``make test-sensor``
                              ``sensor_reset``, but the reset falls
                              while the first class word of a binner
                              chain is presented under 80% class
                              backpressure (``reset.Class``). The
                              chains after it must match the model.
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
Enable and disable while the  ``sensor_enable_running``: disable      ``make test-sensor``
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
                              the model wrote it, no ``tlast`` and
                              no class word;
                              ``sensor_class_read_error``: the same
                              on the second beat of ten counts, with
                              no class backpressure, and at most the
                              four words of the first beat
Flush while a scan reads      ``sensor_abort_scan``: ``ABORT`` at     ``make test-sensor``
                              the first write burst of a 128-row
                              scan while a chain runs, then two
                              inferences whose regions show no bit
                              of the stopped scan
Result registers against the  ``sensor_result_race`` (above)          ``make test-sensor``
end cycle
``START`` against a request   ``sensor_race``: a set fills while an   ``make test-sensor``
                              APB chain runs, and ``START`` at seven
                              offsets around the last class word
``BIN_STARTS`` step cycle     ``sensor_bin_starts`` (above)           ``make test-sensor``
Class counts                  every chain with a classifier layer     ``make test-sensor``;
                                                                      ``make test-sensor-long``
Deep chain on the binner      ``sensor_deep`` (three layers, 5 x 5    ``make test-sensor-long``
                              stride-2 first layer, T = 4)
============================  ======================================  ==========================

Netlist check
-------------

``make gls-<top>`` runs a synthesized netlist in Icarus Verilog 13 from
unknown state and checks that it leaves reset with its control outputs
known. The netlist is simulated with the ASAP7 cell models (the RVT files
and ``empty.v`` of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and with
our models of the RAM macros in ``dv/gls/asap7_rams.v``, because the PDK
gives none. ``dv/gls/gls_tb.py`` writes the testbench from the ports of the
netlist's top module. Every input other than the clock and ``rst_ni`` is
held at 0, which is idle for every port of both tops. Nothing is
initialized, so every flop and RAM word starts at X. ``rst_ni`` is high for
two cycles, is asserted between clock edges, and is released between
edges five cycles later. ``GLS_CYCLES`` cycles (400) then follow, which covers the
two synchronizer edges, the 64-cycle partial-sum sweep and the 128-cycle
bitmap sweep of ``doc/interface.rst`` with room to spare.

The control outputs are listed in ``dv/gls/<top>.tsv``, each with its
level during reset or ``-`` where the interface gives none. They are
sampled in the middle of every cycle:

* during reset, from the first clock edge after ``rst_ni`` falls, every
  output with a level must be at it (the reset table of the interface:
  the AXI valids and readies, ``pready``, ``irq_o``, and for
  ``esn_sensor`` ``s_axis_aer_tready`` and ``m_axis_cls_tvalid``),
* after the release, every listed output must be 0 or 1 in every cycle.
  For the tops these are the AXI valids, readies and ``wlast``,
  ``pready``, ``pslverr``, ``irq_o`` and the sensor's stream valid, ready
  and ``tlast``.

Every other output must be known at the end of the run, unless the list
marks it ``x`` as payload that may stay unknown, such as the W data and
strobes of the tops until the first write. The check fails on a missing
netlist, a compile error, a run that ends without its ``PASS`` line, or
the time limit (``GLS_TIMEOUT``, with an address space of ``GLS_MEMORY``
bytes for the compile and the run).

The macro models follow what the synthesis bodies of ``esn_ram_1p`` and
``esn_ram_1r1w`` assume of the macros:

=======================  =====================================================
Macro                    Model
=======================  =====================================================
``fakeram7_128x64``      One port. A read returns the word in the next cycle.
                         A write leaves the read data unknown, because the
                         wrapper takes read data only in the cycle after a
                         read, and an idle cycle holds it.
``fakeregfile_32x46``,   One read and one write port with a bit mask. A read
``fakeregfile_64x64``,   returns the word before a write to the same row in
``fakeregfile_128x64``   the same cycle, as the wrapper's behavioural body
                         does, and an idle read port holds its data, which
                         the wrapper needs for slices that are not read.
=======================  =====================================================

An unknown enable or address corrupts every word that the access could
have reached, and a read with an unknown enable or address returns X.

A unit's outputs that only a valid qualifies are payload. They are marked
``x`` and not checked, for example the row flags at the head of
``esn_commit``'s output FIFO, which stay unknown until the first row is
written.

The whole tops are too large for Icarus on a 24 GB machine (see the
results), so ``make gls-core-<top>`` checks the top netlist with the four
groups as black boxes, and ``make gls-esn_group`` checks the group. The
two meet at the group's ports through ``dv/gls/esn_group.tsv``. A black
box drives X on the group outputs that the list marks ``x``, which are
the ones the group check leaves unknown, and 0 on the others. The core
check fails if the core leaves a group input unknown after reset that the
list does not mark ``x``, and the group check holds the inputs marked
``x`` at X instead of 0. The known outputs of a black box are 0 rather
than the group's own values, so the pair is not the whole top.

Results
~~~~~~~

Compile and run times are wall-clock, on a machine shared with other
jobs, and the peaks are resident memory.

===================  =========  ======  ===============  =============================  =============================
Netlist              Cells      Result  Compile          Run (400 cycles after reset)   Target
===================  =========  ======  ===============  =============================  =============================
``esn_commit``       25,124     passed  2 s, 0.25 GB     2 s, 0.09 GB                   ``make gls-esn_commit``
``esn_group``        805,800    passed  96 s, 7.41 GB    136 s, 2.87 GB, 4.6 cycles/s   ``make gls-esn_group``
``esn_mem`` core     221,264    passed  18 s, 2.24 GB    47 s, 0.80 GB, 12 cycles/s     ``make gls-core-esn_mem``
``esn_mem``          3,444,094  not     ran out of       not run                        ``make gls-esn_mem``
                                run     memory after
                                        40 s
``esn_sensor`` core  273,676    passed  24 s, 2.77 GB    57 s, 1.00 GB, 10 cycles/s     ``make gls-core-esn_sensor``
``esn_sensor``       3,496,953  not     ran out of       not run                        ``make gls-esn_sensor``
                                run     memory after
                                        45 s
===================  =========  ======  ===============  =============================  =============================

The ``esn_commit`` netlist is that of ``make synth-esn_commit``, and the
others come from ``make timing-esn_mem`` and ``make timing-esn_sensor``.
Neither whole top compiles within the 14 GB cap: Icarus stopped on a
failed allocation at 13.7 GB resident in both. The group alone took
7.41 GB, so a whole top needs about 32 GB.

Both core checks pass. Every control output of both tops, the sensor's
streams included, is known in every cycle after reset, and no group input
other than the five marked ``x`` is unknown. ``m_axi_wlast_o`` needs the
gate that the DMA's write side puts on it. WLAST compares the W beat
counter with the head of the burst-length FIFO
(``u_core.u_dma.u_write.u_w_bursts``), whose ``entries_q`` flops have no
reset and stay unknown until the first write burst is committed, so it is
ANDed with ``m_axi_wvalid_o``. Both core netlists keep that gate (an
``AND2x2_ASAP7_75t_R`` from ``m_axi_wvalid_o`` to ``m_axi_wlast_o``).

The group leaves ``spu_regs_adds_o`` unknown after reset, and the payload
of its two transfer outputs to the DMA while their valids are low. The
RTL multiplies each way's column count, which is 0 while the way is idle,
by the popcount of the lane RAM's read data, and we believe the mapped
multiplier lets the RAM's X through the zero. The registers add the value
only while a layer runs, so a four-state run of a layer on the netlist
may see unknown ``ADDS`` counts.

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

Formal proofs
-------------

``make formal`` runs every task of every ``dv/formal/<harness>/<harness>.sby``
through SymbiYosys, ``JOBS`` tasks side by side. Every task has a
``timeout`` of at most 600 s, and the runner refuses a longer one. The
target passes only when every proof task ends proved and every cover task
reaches its covers. A counterexample, an undecided result, a timeout, an
unreached cover or an error fails it, and the runner prints one line per
task with its result and time. A task in ``bmc`` mode would be printed as
bounded with its depth and fails the target. There are none.

The harnesses drive the units at their ports, at four streams and two
contexts where the unit has those parameters, with two exceptions. The
skid stage between im2col and the mask filter is written inline in
``esn_spu``, so its harness drives the whole SPU at the package sizes and
reads the fetch unit, the launch, the mask filter and the accumulator as
black boxes (``--blackboxed-module``), which ``cutpoint -blackbox`` then
removes. Their outputs become free in every cycle, so the stage sees any
launch beat and any filter ready, and only the stage and the
combinational im2col units are left to prove. The launch progress task
runs at three streams, because its induction step at four streams takes
minutes (see below). Every RAM is replaced by the stand-in
``dv/formal/common/esn_ram_1r1w.sv``, which keeps one word at an address
the harness chooses and returns free data from every other address.
Where the harness names one slice of the word, the other slices keep
nothing and read free data as well. Every tracked position, word, stream,
column and item is a register with a free initial value that never
changes, or is picked by a free input at a cycle the solver chooses, so one
proof covers every choice.

Every proof is a k-induction run of ``smtbmc bitwuzla``. We moved from
``yices`` because the launch's induction step, a single query over the
ranked merge of twelve heads, did not finish in 600 s on ``yices`` even
with 3-bit positions, while ``bitwuzla`` closes it at the full 12-bit
position. The larger tasks are faster on ``bitwuzla`` too
(``accum_lanes_sums`` went from 897 s to about 100 s and
``mask_filter_hits`` from 286 s to about 60 s on the loaded machine).
``abc pdr``, tried on the launch's item and order properties, had proved
only some of their assertions after six and two minutes, and ``boolector``
did not prove the order property in 600 s.

Even on ``bitwuzla`` the launch's ranked merge is the costly part, so we
keep each launch query small. The order of a beat is proved in two tasks,
one per pair of neighbouring events, because both together took 255 s
against 40 s and 76 s apart in one comparison. The item task assumes the
pop bound that ``launch_handshake`` proves rather than proving it again.

An invariant of a unit is rarely inductive on its own, because the solver
may start the induction from a state that no run reaches, for example a
harness queue that disagrees with the unit's pipeline. Each harness
therefore asserts helper invariants that tie its reference state to the
unit's state (the item counts against the decoder FIFOs and the output
beat, the weight ring and the event queue of the issue stage, the slot
table and the commit walk, the index build and the lookup pipeline, the
stage of every pending psum hit), and these are proved in the same task.
They read the internal names they need, and a rename there stops
elaboration, which fails the task. Every harness except the lanes and
im2col has a ``cover`` task, which shows that the property's interesting
case is reachable under the harness's assumptions, so that contradictory
assumptions cannot pass as a proof.

============================  ==================================================  ==========
Task                          Property                                            Depth
============================  ==================================================  ==========
``launch_item``               The solver picks a stream, a cycle and an entry     1
                              pushed into that stream. The entry leaves in
                              exactly one launch event with that stream's bit,
                              as the stream's next item in push order, with its
                              own position, and not after its pair's
                              ``pair_end``. Pushes, the tag and ``ready`` are
                              free in every cycle.
``launch_handshake``          Pops stay within the visible heads, the tag pops    1
                              only while valid and with every stream at
                              ``end_of_pair``, a beat carries the tag shown at
                              its load and closes its pair exactly when that
                              tag was popped, a beat is held until taken, and
                              the launch pops something when every stream
                              shows a head, a tag is valid and the output has
                              room.
``launch_order_first``        A beat is not empty, and its second event lies      1
                              above its first.
``launch_order_second``       The third event of a beat lies above its second.    1
``launch_progress``           At three streams. A live head is tracked from a     1
                              cycle in which every stream shows a live head at
                              or above its position, or its pair end. With the
                              output stalled for at most two cycles in a row
                              and the tag valid while the head waits, the head
                              is taken into a beat within three loads and its
                              beat is accepted by cycle 11, counting the
                              tracking cycle as cycle 0.
``im2col``                    For every position, kernel column, pad, stride      1
                              and output width up to 128, the event is kept
                              exactly when ``x + pad - kc`` is non-negative,
                              stride-aligned and below the output width, with
                              that column, its own row and its column vector.
``skid_bundles``              Every bundle taken from im2col with an event or a   2
                              pair end reaches the mask filter whole, once and
                              in order, and the others are dropped. The stage
                              holds at most two bundles, is ready exactly
                              while it holds fewer, offers a bundle exactly
                              while it holds one, keeps it unchanged until it
                              is taken, and is empty after a clear.
``mask_filter_hits``          The tracked event, at a tracked output position,    4
                              leaves exactly when that position has a mask
                              entry since its slot's tile start, once, with
                              the entry's ordinal, after every event that came
                              before it and before every event that came after
                              it.
``accum_issue_columns``       The solver picks a pair, one of its events, a       2
                              sub-bank and a column. A column is issued only
                              when the weight set of the pair being issued
                              enables it. If the pair's set enables the
                              column, every event of the pair on that sub-bank
                              with that column has the column issued exactly
                              once, on the sub-bank's way, in queue order, the
                              tracked event's at its own row, with the pair's
                              context and tile slot, and none is left when the
                              pair's last bundle goes.
``accum_lanes_sums``          Every write of the tracked lane of the tracked      3
                              (context, sub-bank, row) stores the saturating
                              sum of the value stored before and the weights of
                              the oldest hit not yet written, every hit is
                              written within five cycles, no write comes
                              without a hit, and a commit read returns the
                              stored value with no hit pending.
``accum_lanes_gating``        The tracked word's RAM is read and written only     20
                              in the lanes of its mask, except by the zero
                              sweep. This includes the commit's read and zero
                              write, which use the entry's lanes.
``commit_order_order``        Group 0's commit unit sends each context that has   6
                              its block exactly once, whole, framed by
                              ``ctx_first`` and ``ctx_last``, in allocation
                              order, and pulses ``commit_done`` only while its
                              slot is offered and after the last beat.
``launch_cover``              The tracked item leaves third in a beat that        12
                              closes its pair.
``launch_progress_cover``     The tracked head is taken by the third load, and    10
                              a taken head leaves after a two-cycle stall.
``skid_cover``                The stage fills while the filter stalls, and a      8
                              tracked bundle that waited behind another leaves
                              and the stage drains.
``mask_filter_cover``         The tracked event leaves, after a held output,      16
                              as the third entry of its tile.
``accum_issue_cover``         The tracked event's column leaves in a split,       16
                              ahead of an earlier entry that stays queued, and
                              after an earlier hit of its pair has left in a
                              bundle before.
``commit_order_cover``        A context of two rows ends while the next context   24
                              waits behind it.
============================  ==================================================  ==========

In ``accum_issue_columns`` every event of the issue stage's input is free,
including empty events, bare pair ends and events whose columns the
pair's set disables, as are the weight sets, the lane-mask store's writes
and the sweep, which stall the issue. An event that does not fit whole in the
bundle is split, and an event whose sub-bank an earlier entry holds is
passed over, and the proof covers both. A pair whose set disables the
tracked column is dropped from the count once its set is known, and only
the first property applies to it.

The lanes harness has no cover task. Its interesting states come only after
the 64-cycle zero sweep that follows reset, and a cover run that deep was
not made. The lanes proofs compare against a saturating add written in the
harness, not the package function. In ``accum_lanes_sums`` the reference
value follows the writes, so the commit read check says that the value at
commit is the saturated sum of the weights of every hit since the last
commit, in issue order, with none lost (a hit not written within five
cycles fails) and none added (a write without a hit fails). Back-to-back
hits on one row and the forwarding paths are inside that, because the
bundles are free in every cycle.

The progress bound comes from the launch's selection rule. Take H = 3
heads per stream and S streams. Once every stream shows a live head at or
above the tracked position p, or its pair end, no entry of the pair can
arrive below p, because each stream ascends, and at most H - 1 heads of
each stream lie below p. A load with a valid tag takes the H lowest
distinct positions that every stream has shown, so each load that does
not take the tracked head takes at least H heads below p. The head is
therefore taken within L = floor((H - 1) S / H) + 1 loads. With the output
stalled for at most N cycles in a row, the k-th load comes by cycle
k (N + 1) - 1, and the beat with the head is accepted within N + 1 cycles
of its load, so the head leaves by cycle (L + 1)(N + 1) - 1. The task takes
N = 2, which gives three loads and cycle 11 at three streams, the same at
four, and six loads and cycle 20 at the eight streams of the design. Its
induction helpers say exactly this: the heads below p plus H for every
load spent never exceed (H - 1) S, and the cycles spent never exceed the
loads times N + 1 plus the current stall. The bound starts when every
stream has passed the head. How long the decoders take to get there
depends on the rows being decoded, and no proof bounds it.

The same progress task at four streams (``-G Streams=4``, run by hand
with ``sby`` and not part of ``make formal``) was proved by k-induction at
depth 1 in 183 s at a load average near 6, and an earlier form of it took
447 s near 14. That is far over the minute we allow a task, so
``make formal`` runs three streams. The cover task at three streams does
not reach the exact cycle bound: a cover of the head leaving at cycle 11
was still searching at depth 13 after five minutes and was replaced by
the two covers in the table.

To check that the launch and issue properties can fail, a few faults were
put into copies of the units and run in ``bmc`` mode. A rank adder that
drops a carry broke the launch item's position at step 3, and a leader that
ignores whether the other head is live and an output register loaded while
stalled broke its item counts at steps 3 and 4. An issue stage that keeps a
split event's issued columns, one that takes two events of one sub-bank in a
bundle, and one that takes a bare pair end before the entries ahead of it
broke the issue counts at steps 3, 2 and 3. These runs are not part of
``make formal``.

The skid and progress tasks were checked the same way, each fault in a
scratch copy of the RTL, run in ``bmc`` mode with the harness's induction
helpers removed, so that a failure comes from a stated property. In
``esn_spu.sv``, run on ``skid_bundles`` to depth 10, every fault failed,
each at the first step where it shows. A push into a
held stage that leaves the spare empty (a lost bundle) broke the ready
rule at step 3, and so did a spare that is not cleared when it moves up
(a repeated bundle), at step 4. A push that swaps the new bundle with the
held one and an output register reloaded while stalled both broke the
hold rule at step 3. Taking empty bundles broke the offer rule and the
empty bundle rule at step 2, as did the fault of mutant row m80, and the
fault of row m79 broke the clear rule at step 0. In ``esn_launch.sv``,
run on ``launch_progress`` to depth 14, a launch that takes one position per
load, one that loads only into an empty output register and one that
never counts a stream showing its pair end as passed each broke the load
bound at step 4.

The new checker assertions were tried in simulation too. With the swap
fault in a scratch copy of ``esn_spu.sv``, ``make unit-spu`` stopped on
``skid_bundle_in_order``. With the fault of one position per load,
``make unit-launch`` was stopped by the testbench's own reference first,
so ``head_taken_within_loads`` was tried with its bound lowered to two
loads in a scratch copy of the checker instead, and it failed in
``make unit-launch``, which shows that it follows heads and counts loads
there.

Results
~~~~~~~

The results below are from one run of ``make formal JOBS=2`` on the
shared 8-core machine, with other builds and proofs running beside it (a
load average between 5 and 8). Every task passed, and the whole run took
166 s of wall-clock time. A task's time is its own wall-clock time under
that load and grows with it. An earlier run of the fourteen older tasks
with ``JOBS=3`` at a load average between 20 and 28 took 286 s, with
``launch_item`` at 187 s.

=========================  ==========  ====================================================
Task                       Time limit  Result
=========================  ==========  ====================================================
``launch_item``            600 s       proved by k-induction at depth 1 in 64 s
``launch_handshake``       600 s       proved by k-induction at depth 1 in 11 s
``launch_order_first``     600 s       proved by k-induction at depth 1 in 16 s
``launch_order_second``    600 s       proved by k-induction at depth 1 in 44 s
``launch_progress``        600 s       proved by k-induction at depth 1 in 22 s
``launch_cover``           600 s       cover reached within depth 12 (8 s)
``launch_progress_cover``  600 s       covers reached within depth 10 (7 s)
``im2col``                 600 s       proved by k-induction at depth 1 in 1 s
``skid_bundles``           600 s       proved by k-induction at depth 2 in 2 s
``skid_cover``             600 s       covers reached within depth 8 (2 s)
``mask_filter_hits``       600 s       proved by k-induction at depth 4 in 15 s
``mask_filter_cover``      600 s       covers reached within depth 16 (14 s)
``accum_issue_columns``    600 s       proved by k-induction at depth 2 in 23 s
``accum_issue_cover``      600 s       covers reached within depth 16 (10 s)
``accum_lanes_sums``       600 s       proved by k-induction at depth 3 in 40 s
``accum_lanes_gating``     600 s       proved by k-induction at depth 20 in 14 s
``commit_order_order``     600 s       proved by k-induction at depth 6 in 24 s
``commit_order_cover``     600 s       cover reached within depth 24 (14 s)
=========================  ==========  ====================================================

The target fits in the ten minutes that CI aims at, with the margin
shrinking as the machine fills up. The longest task, ``launch_item``, is
the one to watch, because every task must end within its 600 s limit or
the target fails.

The mask filter's earlier counterexamples came from the harness, not from
the gap between a tile's last entry and its first event. The harness let
the two tile slots' entries interleave. The filter builds a bitmap row from
consecutive entries only, so an entry of slot 1 between two entries of one
row of slot 0 started that row again, and an event of the row was dropped.
The mask loader never interleaves, so this is a rule of the unit, stated in
``microarchitecture.rst``, assumed by the harness and asserted by
``esn_mask_order_chk`` at every mask filter. The harness still lets a
slot's events start in the cycle after its last entry, and the proof covers
that case.

How the parts make invariant 1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An input spike of a pair is a decoder FIFO entry. ``launch_item`` shows
that it leaves the launch once, in its stream's order, as an event carrying
its stream's column bit and its own position, and no later than its pair's
end. ``launch_handshake`` shows that every beat carries the tag at the head
of the tag FIFO when it was loaded and that the tag is popped exactly with
the beat that closes a pair, so each event carries its own pair's tag (its
context, tile slot and kernel column). The launch proofs end at the
launch's output register, and im2col is combinational behind it. The
``im2col`` task shows that im2col maps every position to its output column
and keeps exactly the events whose column lies in the output map. The gap
decoders keep only positions whose output column lies in the map, so in
the design im2col drops nothing, and ``im2col_keeps_every_event`` in
``esn_spu_chk`` checks this at every SPU in every simulation.
``skid_bundles`` shows that the skid stage behind im2col passes every
bundle with an event or a pair end to the mask filter whole, once and in
order. ``esn_spu_chk`` checks the same against a reference queue in every
SPU simulation (``skid_bundle_in_order``, ``skid_holds_two``,
``skid_ready_while_free``, ``skid_offers_while_held``), besides counting
its events (``skid_conserves_events``).

``mask_filter_hits`` shows that the event then passes exactly when its
output position is retained (has a mask entry) and carries that entry's
ordinal, in order. ``accum_issue_columns`` shows that every column of the
passed event that its pair's weight set enables is issued exactly once, on
the way and row of its ordinal and with its pair's context, and that a
disabled column is never issued. ``accum_lanes_sums`` shows that the lanes
add the weights of every bundle that reaches a (context, ordinal, lane)
exactly once, with saturation, and that the commit read returns the sum and
clears it. ``commit_order_order`` then shows that the commit unit hands the
contexts to the neuron unit in allocation order.

The parts meet at ports, and each proof takes its inputs free within the
assumptions below, so a proof does not depend on how its neighbour was
proved. Every assumption is either proved in the part next to it or checked
by a concurrent assertion in a bound checker in every simulation, except
where the table says otherwise.

==================  ==========================================  ==========================================
Part                Assumption                                  Where it is checked
==================  ==========================================  ==========================================
``launch_item``     Pops stay within the visible heads          ``launch_handshake``
``launch``          In the progress task, the output is         Not checked. These are the fairness
                    stalled for at most two cycles in a row,    conditions of the bound.
                    and the tag stays valid and no clear comes  ``esn_launch_chk``
                    while the tracked head waits                (``head_taken_within_loads``) checks
                                                                the load bound for each stream's
                                                                front head in every simulation,
                                                                counting only loads with a valid tag
``launch``          In the progress task, pops stay within the  ``launch_handshake``
                    visible heads
``launch``          Entries of a pair are strictly ascending    ``esn_launch_chk`` (``heads_ascending``,
                    per stream, within the visible heads and    ``ascending_across_pops``)
                    across pops
``launch``          The heads are those of a FIFO: shown as a   ``esn_launch_chk``
                    prefix, and the heads not popped move to    (``head_valid_prefix``,
                    the front unchanged                         ``heads_kept_after_pop``)
``im2col``          The output width is at most 128             ``esn_seq_chk`` (``cfg_out_width_in_map``)
``mask_filter``     Entries of a tile slot come after its       ``esn_mask_filter_chk``
                    tile start with ordinals 0, 1, 2 ... in     (``entry_after_start``,
                    ascending (row, col) order, and not in      ``entry_ordinal_in_order``,
                    the cycle of the slot's tile start          ``entry_position_ascending``,
                                                                ``no_start_with_entry``)
``mask_filter``     Entries come only for the slot of the       ``esn_mask_order_chk``
                    latest tile start, so the two slots'        (``entry_of_latest_tile``), bound at
                    entries never interleave                    every mask filter
``mask_filter``     A slot's tile start and entries come only   ``esn_mask_filter_chk``
                    while the filter holds none of the slot's   (``tile_load_while_idle``)
                    events, counted by pair ends
``mask_filter``     The input bundle is held until taken        ``launch_handshake`` for the launch
                                                                output; ``esn_spu_chk``
                                                                (``filter_input_held``) and
                                                                ``esn_mask_filter_chk``
                                                                (``input_data_stable``) at the filter
``mask_filter``     The column vector is payload: the harness   Not checked; read in the RTL, which only
                    marks the tracked event with the two bits   stores and forwards the vector
                    above the four streams
``accum_issue``     A pair's beats carry one tag from its       ``esn_accum_chk`` (``tag_held_in_pair``)
                    first beat to its end
``accum_issue``     The lanes release a weight set only after   ``esn_accum_chk``
                    its pair's last bundle                      (``weight_free_after_pair``,
                                                                ``weight_free_at_pair_end``)
``accum_lanes``     A bundle has at most four columns, a way    ``esn_accum_chk`` (``bundle_cols_bounded``,
                    only with the bundle, and no bundle or      ``ways_need_bundle``,
                    commit during the sweep                     ``no_accumulate_in_sweep``,
                                                                ``no_commit_in_sweep``)
``accum_lanes``     A weight set is not issued again between    ``esn_accum_chk``
                    its pair end and its release, and the       (``weight_set_in_range``,
                    index is below three                        ``weight_set_not_reused``)
``accum_lanes``     A weight set does not change while held     Not asserted; the issue stage writes a
                                                                set only when fewer than three are held,
                                                                and ``accum_issue_columns`` proves the
                                                                held count
``accum_lanes``     A context gets no bundle after its          ``esn_accum_chk``
                    ``ctx_end`` bundle until it has been        (``no_bundle_after_context_end``,
                    committed, and its next allocation starts   ``bundle_after_commit_reads``)
                    at least three cycles after its last
                    commit read and eight after its last
                    bundle
``accum_lanes``     A commit read only after the context's      ``commit_bank_idle`` in
                    ``done``                                    ``esn_accum_chk`` checks that no bundle
                                                                of the context is in flight; the
                                                                phase form fails in ``tb_accum``, whose
                                                                commits do not wait for ``done``
``accum_lanes``     One lane mask per (context, ordinal) for    ``esn_accum_chk``
                    a whole allocation, on every bundle and     (``lane_masks_from_store``,
                    on the commit read; the commit reads each   ``context_keeps_tile``,
                    ordinal once                                ``commit_ordinals_ascending``); the
                                                                commit read's lanes are not compared
                                                                with the store, because ``tb_accum``
                                                                commits with lanes of its own
``commit_order``    The other groups' commit units finish       Proved for group 0's unit in the same
                    only an offered slot                        task; ``esn_sched_chk``
                                                                (``commit_done_only_when_offered``)
``commit_order``    A tile's contexts are allocated in          ``esn_seq_chk``
                    timestep order                              (``timesteps_allocated_in_order``)
==================  ==========================================  ==========================================

The launch harness keeps no assumption on the tag: its valid and contents
are free in every cycle.

Reductions
~~~~~~~~~~

==========================  ====================================================================
Harness                     Reduction
==========================  ====================================================================
``launch``                  Four streams (the ``Streams`` parameter, eight in the design) with
                            full 12-bit positions. Each decoder FIFO is modelled by its three
                            visible heads, refilled in the same cycle by any number of pushes,
                            which shows the launch every head sequence a deeper FIFO can show
``im2col``                  None; every input is free
``mask_filter``             Four streams; the filter built with 16 columns and 4 tile rows per
                            slot (its ``MapSize`` and ``TileRows`` parameters, 128 and 32 in
                            the design), which are the positions the harness uses; one tracked
                            bitmap row in the RAM stand-in
``accum_issue``             None in the unit, which has neither a stream nor a context
                            parameter: eight columns, a queue of eight entries, a window of
                            five, three weight sets and four contexts, at four columns per
                            bundle. The weights themselves are free and not observed
``accum_lanes``             Four streams and two contexts; one tracked word per RAM. For
                            ``sums`` the lanes are built with two lanes (the ``Lanes``
                            parameter, 16 in the design), lane 1 is tracked and the RAM
                            stand-ins keep only its slice. For ``gating`` all 16 lanes are
                            built and lane 5 is tracked. Weights of the other lanes are free in
                            every cycle
``commit_order``            Two contexts, group 0's commit unit with the other groups' commit
                            done free; entry store data free
==========================  ====================================================================

Invariants 2 and 3
~~~~~~~~~~~~~~~~~~

``commit_order_order`` is invariant 2 at the scheduler and the commit unit.
Its SPU ``done`` inputs are free, so an empty context can finish before a
heavy earlier one, and ``core_all_clear`` is free in every cycle, so a flush
can come in the middle of a batch. The allocation count is written into the
job's timestep field, and with ``timesteps_allocated_in_order`` the
allocation order is the timestep order of every neuron of a tile.
``accum_lanes_gating`` is invariant 3 at the psum bank's RAMs.

Unit testbench seeds
--------------------

``make unit-<name> SEED=n`` passes ``+verilator+seed+n`` to the testbench,
which sets the random flop and RAM contents at time zero and, in every unit
testbench, the stimulus and handshake timing as well. The launch, SPU,
weight fetch, prefetch and binner testbenches draw from Verilator's own
generator, which that plusarg seeds. The accumulator, DMA, mask filter,
M-Buffer and S-Buffer testbenches seed ``$urandom`` with the plusarg. The
neuron, scheduler, register, sequencer, commit, encoder and FIFO testbenches
add it to a constant of their own, and ``tb_fetch`` to its generator's
seed, so that seed 1, the default, keeps the stimulus they had before.
``make test`` runs seed 1.

A testbench must hold its checks while its reset is low, because the flops
hold random values until the first clock edge in reset. ``tb_commit`` used
to check psum reads from time zero, and ``tb_seq`` began with its reset
high and checked in the first cycle, so both failed on some seeds with
errors at time zero. Both now start in reset and check only after it.

Every unit testbench was run once on seeds 1 to 10 (``make unit-<name>
SEED=1`` and the built testbench with ``+verilator+seed+2`` to ``+10``).
One of the 180 runs failed:

==============  ========  ===================================================
Testbench       Seeds     First failure
==============  ========  ===================================================
``tb_binner``   9         The binner's ``read_req_held`` assertion fails at
                          time 146751. A count read-back request of one beat
                          waits for ready when the DMA reports an error on
                          a beat of the request before it, and the class
                          unit halts and withdraws the waiting request in
                          the next cycle, with no flush.
==============  ========  ===================================================

The RTL was wrong there. A unit keeps an offer on a valid and ready
handshake until it is taken or a clear drops it (see the global control
section of the microarchitecture), and the DMA's read clients are held to
the same rule. The interface asks only that no word of the errored beat or
a later one reaches the port, and the class unit still stops its words and
its new requests at the error. It now keeps a request that was already
offered up until the DMA takes it or the flush drops it. Such a request
issues no AR. The DMA takes it into its request register in the cycle of
the error pulse at the earliest, the flush is up from the next cycle, and
the DMA issues no burst during a flush. ``tb_binner``
has a directed frame for the case (see the binner's unit testbench below).
With the old class unit it fails on seed 1 at its first directed frame,
with the fix ``make unit-binner`` passes on seeds 1 to 10, and the
testbench as it was before the directed frame passes seed 9.

Every other run passed. ``tb_binner`` no longer fails seed 3, and
``tb_fetch`` passes all ten seeds. Its item-end layer (the last of its
table) used to leave the group without mask entries in some tiles, like the
other layers, and an idle tile reads no rows, so on some seeds one SPU never
read a finished item's private rows with the ring full. That layer now
keeps the group busy in every tile, and each SPU then counts 1,067 to 1,787
such reads over seeds 1 to 10.

``tb_fetch`` and ``tb_sbuf`` read no signal of the unit they test. At the
end of the run they read event counts from the unit's bound checker
(``u_fetch_chk``, ``u_sbuf_chk``) and fail when a required case never
happened, because only the checker sees those internal events. Their
checks of the unit's behaviour are assertions of the same checkers or use
the unit's ports. ``tb_binner`` uses the ports only.

Mutants
-------

We check the testbenches themselves with deliberate one-line faults in the
RTL, listed in ``dv/mutants/mutants.tsv`` with the old text, the new text
and the test that should catch each one. A mutant is a test bug applied to a
copy of the sources, never a switch in the product. ``dv/mutants/mutants.py
draw`` takes the lines with ``shuf`` from every RTL file of the two tops
except the package and the RAM and reset-synchronizer models. Each line's
fault comes from a fixed list of operators: ``==`` and ``!=`` swapped,
``&&`` and ``||`` swapped, ``&`` and ``|`` swapped, ``+`` and ``-``
swapped, a comparison made strict or non-strict, a constant flipped, a
negation dropped or an ``if`` condition inverted. Reset branches are not
drawn from, because the clear path reloads the same flops. The test of a
line is the smallest unit testbench that compiles its file, else
``tb-top_smoke`` for a file of ``esn_mem`` and ``sensor-smoke`` for a file
only ``esn_sensor`` holds.

The first 30 rows were drawn 15 from control logic (state, valid, ready,
enable, clear, count and pointer lines) and 15 from the datapath. Later
draws only add rows. ``mutants.py draw --per-unit 2 --seed 4`` topped every
unit up to two live rows, one of each kind where the unit has both, which
added m38 to m108 (50 control and 51 data rows in all). A file that is
mostly wiring (``esn_group``, ``esn_core``, ``esn_binner``, ``esn_sensor``,
``esn_fetch``, ``esn_accum``, ``esn_widx_decoder``) gives the operators
fewer than four lines, so in such a file a plain signal on the right of an
``assign`` or on an input port connection may also be inverted.

A row leaves the table only when it no longer builds or its line is gone.
The history of the table did not keep to that rule, and a reading of every
change to it found nine rows that left while their line, or the line that
now does its job, was still in the RTL. When the fetch unit, the
accumulator and the encoder were split and the queues moved to
``esn_fifo``, m01, m03, m04, m10, m13 and m28 left the table and
``mutants.py draw --seed 2`` added m31 to m36. Only the line of m28 was
gone, and m28 had been proved equivalent on it. m01 and m10 had been
killed, but a merge had rewritten their faults and reset them to drawn, so
they left unrun. m03 had only gained a term, and m04 and m13 had moved to
other files. m35 left when the binner's class-count test changed to
``queue_valid``, unrun and with its line still there, and
``mutants.py draw --seed 3`` added m37. m32 and m58 left after a rename
and a move into a function, and m40 after its compared word was renamed,
and ``mutants.py draw --per-unit 2 --seed 5`` then topped every unit up to
two live rows again, which added m109 to m120 (``esn_fifo_ram``,
``esn_regs``, ``esn_dir_prefetch``, ``esn_sched``, ``esn_fetch_pair``,
``esn_fetch``, ``esn_membrane_writer`` and ``esn_binner_results``). The
lines of m08 and m71 are gone. The nine rows are back with their original
faults, on the lines that now do their jobs: m121 to m123 hold the faults
of m01, m10 and m35, and m124 to m129 those of m03, m04, m13, m32, m40 and
m58. All nine are killed. No row was found whose fault was rewritten while
it survived, apart from m18, whose file name only changed.

The first run of m113 counted it as a survivor, because ``tb_prefetch``
printed its ``FAIL`` line and still ended with exit status 0. The testbench
now stops with an error status, and ``make mutants`` counts a ``FAIL`` line
as a kill whatever the exit status.

``make mutants`` copies the sources for every row, finds the line in the
copy by its old text (in its file, or in the one RTL file it has moved to),
replaces it and runs the test there. A row is killed only when the testbench
fails it by its own means: a mismatch against its reference, a checker
assertion or its cycle watchdog. A build error, a simulator error and the
wall-clock limit of 2,400 s (on a row's test, and on each Yosys run of its
proof) are not kills. A build or proof that is
killed from outside (the compiler or Yosys stopped by a signal, for example
for want of memory) is reported as an error and says nothing of the row.

A survivor that the table does not waive is then checked for equivalence
with Yosys, in four ways, in this order:

* When ``dv/mutants/proofs/<row>.eqy`` or ``<row>.sby`` exists, eqy or
  SymbiYosys runs it with the roots of the original and the mutated sources
  filled in for ``{gold}`` and ``{gate}``, and only a pass proves the row.
* When ``dv/mutants/proofs/<row>.sv`` exists, it is a harness that assumes
  the contract of the module's callers and asserts the module's outputs.
  ``sat -set-assumes -prove-asserts`` must prove it on the original sources
  (else the harness is wrong and the row is an error) and on the mutated
  ones.
* The mutated module and the original are elaborated with their
  submodules, folded with ``opt -full`` and written out without source
  locations. The same netlist up to internal names is a proof, and the RAM
  models are not mapped to flops for it. This is tried twice. First
  ``read_slang`` keeps the hierarchy, every module is folded on its own and
  the design is flattened after, so a constant or an unread signal that
  crosses a port drops out when the flat netlist is cleaned. For a whole
  top this takes 10 to 17 minutes a side on a loaded machine, against more
  than 30 for the second try, which elaborates the design flat as
  ``read_slang`` does by default. The flat elaboration stays as the fallback
  because keeping the hierarchy is experimental in ``read_slang``.

  Yosys numbers internal names in the order their cells were made, and
  some of its passes order the bits of a cell by name, so a fault that adds
  a cell, such as an inverter, would change names and bit orders far from
  it. The names are therefore numbered again (``rename -enumerate``) before
  the folding, and the two netlists are compared in a canonical form. An
  internal name is one that Yosys made: a private name, an ``$early`` or
  ``_N_`` name of ``rename -enumerate``, or a private name of a submodule
  that ``flatten`` made public. Every internal name gets a class from the
  statements that mention it (a wire, memory, cell or connection, with its
  internal names cut out) and from the classes of the other names in those
  statements, refined until no class splits. A tie that is left is broken
  by singling out one name and refining again. The names are then renamed
  in class order, ``hdlname`` attributes are dropped, and the statements,
  the parameters and connections of each cell and the attributes are
  sorted. The renaming is one to one and leaves every port and every name
  from the RTL as it was, so identical canonical texts still mean the same
  netlist. A tie broken in a different order can only make two equal
  netlists compare different, never the reverse. For a whole top the
  canonical form takes about 3 minutes and 2 GB a side.
* Otherwise both are flattened, ``equiv_make`` pairs every named net and
  flop by name, and ``equiv_simple`` must prove each pair equal from the
  paired nets and inputs that feed it, or ``equiv_status -assert`` fails
  the row. The flops are cut points, so this is a complete proof for any
  state the two modules share, and a fault that only an unreachable state
  shows stays unproved.

A row marked equivalent is only proved, not simulated. The checks report the
killed row m22, whose fault changes a flop input, as not equivalent, and the
m73 harness without its assumption fails on the mutated module.

m30 is proved by ``m30.sby``, a miter of the original ``esn_wfetch`` against
the mutated one. slang reads the mutated copy into a library of its own, and
a configuration in ``m30_miter.sv`` binds it to the second instance. Both
copies start with equal flops, are reset in the first cycle and see the same
free inputs in every cycle, so no contract of ``esn_core`` is assumed.
k-induction of depth 2 proves that every flop and output of the two copies
stays equal, together with the invariant that makes this inductive: the
start beat of the next burst stays below 9, and the start beat plus the
beats still to request is a multiple of 9. A burst shorter than 16 beats
then ends on beat 8 or 17 and a full one on beats 15 to 23, never on beat 9,
the only value on which the two comparisons differ. ``make mutants
MUTANTS=m30`` proves the row in about 4 s. Without the invariant the
induction fails. Tried by hand on m22, the same file fails in the base case,
and on m25 the induction fails, while a bounded run of 30 cycles finds a
counterexample in about a minute.

m115 sets the present bits of a null job in the fetch unit's pair stage to
all ones. The row walker is the only reader of the job queue, and a null
job never leaves ``WalkStart`` before its end-of-pair marker is issued, so
its present bits are never read. ``dv/mutants/proofs/m115.sby`` is a miter
of the original and the mutated ``esn_fetch_pair``, each with its own
``esn_fetch_walker``, on shared free inputs and from one shared state, with
the W-Buffer RAM replaced by a stand-in that returns the same free data to
both. k-induction at depth 2 proves that every output and every RAM port
of the two copies agree, that all state agrees except the present bits of
a stored null job, and that a null job in the walker is only in
``WalkIdle`` or ``WalkStart``. It takes about 25 s. A cover run of the same
harness reaches a queued null job whose present bits differ, and the same
proof does not hold for a fault that sets the present bits of every job.

A survivor fails the target unless the table waives it with a reason, and
at most two rows may be waived.

``make mutants`` runs every row of the table and is part of the test
command. It ends with the number of rows killed, proved equivalent, waived,
left as survivors and ended otherwise (time-out, error, no build, line
gone). The script takes a job slot from make for each row it runs beside
its first, so the rows fill the slots that the rest of the command leaves
free. The five rows killed by a top-level test build a whole testbench
each, so they start first, at most ``TOP_BUILDS`` (three) at a time
because each build peaks at about 2 GB, and each takes ``TOP_JOBS`` (two)
slots for its compile jobs.

Row m08 survived until ``tb_fetch`` gained its broadcast check. That check
excused a private row within 40 cycles of the decoder's own last private
row. It is now an assertion of the fetch unit's bound checker
(``broadcast_when_room``), which fails when a decoder takes a row as private
although it has beat credit for the whole row and no private row of its own
still to read, and the reverse.

The status column holds each row's result or its waiver. The first 30 rows
are from one run of the rows then marked for CI with ``JOBS=2``, which took 16.8
minutes for its 29 rows, and from ``make mutants MUTANTS=m37`` for the row
drawn after it. The rows from m38 on were run with ``make mutants
MUTANTS=...`` and ``JOBS=2`` on a shared machine that ran out of memory
several times, so a row whose build was killed was run again.

Every top-level test runs under a cycle watchdog from
``dv/tb/watchdog.mk``, at four times the cycles of its clean run rounded up
to a thousand, so that a fault which hangs a chain fails the test by the
testbench's own check long before the wall-clock limit of a row. The
fragment puts ``+timeout`` ahead of each test's own plusargs, because the
testbench takes the first one it is given. ``top_smoke`` ends after 1,618
cycles and now stops at 7,000, and ``sensor_smoke`` ends after 31,239 and
stops at 125,000. Before, both stopped only at the default of 2,000,000
cycles, which m89 did not reach within the 2,400 s limit on a loaded
machine, so the row ran out of time without a verdict.

The figures come from two runs of the lists through the build slots, both
stopped before the end so that the slot could go to other builds. They
measured 55 of the 87 ``esn_mem`` tests (47 of the first list and 8 of the
long list) and, of the ``esn_sensor`` tests, only ``sensor_smoke``.
``perf_target`` counts as measured, because it runs to its end and fails
only its throughput figure, as listed in ``TB_KNOWN_FAIL``. The tests of
both long lists were measured later, on the merged design, and carry four
times those runs. The four tests of ``make test-sparsity`` were measured on
the final design and carry four times their clean runs as well:

========================  ======  ========  ==========
Test                      Cycles  Watchdog  Wall-clock
========================  ======  ========  ==========
``perf_sparsity_50``      74,549  299,000   40 s
``perf_sparsity_90``      20,610  83,000    13 s
``perf_sparsity_95``      20,485  82,000    14 s
``perf_sparsity_99``      20,421  82,000    16 s
========================  ======  ========  ==========

The list took 43 s with ``JOBS=2`` and ``COVERAGE=0``, and a second run with
these watchdogs gave the same cycles.
The other tests of the two CI lists keep the testbench default of
2,000,000 cycles until they are measured, and the fragment lists them in
groups of their own.

m91 inverts the class-done input of the sequencer inside ``esn_core``.
``esn_mem`` ties that input low and builds the sequencer without its class
state, so only ``esn_sensor`` can show the fault, and the row's test is
``sensor-smoke``, whose chain ends in a class layer. m93 and m94 change the
constants that ``esn_mem`` ties to the binner inputs of the register block.
Without the binner, ``esn_regs`` reads neither input, so no test of
``esn_mem`` can see them. m108 inverts ``m_axi_bid_i`` on its way into
the core, and the DMA reads no ID bit of a write response. The three rows
are proved with eqy (``dv/mutants/proofs/m93.eqy`` and so on) on the top
with every large submodule that the changed connection does not reach read
as a black box: all of the core but ``esn_regs`` for m93 and m94, and the
binner and all of the core but the DMA's write side for m108. The cut is
sound because the row leaves the sources of those modules alone and eqy
pairs their instances by name and must prove their inputs equal, so a
change that reaches a black box fails the proof. Each takes about 20 s,
where the comparison of whole netlists took 1,115 s to 2,428 s.

The five other wiring rows were run with ``make mutants
MUTANTS=m89,m90,m91,m92,m93,m94,m107,m108 JOBS=8``, three builds at a time,
which took 545 s for the eight rows. Each build peaked at about 2 GB. All
five were killed by their testbench, three of them by the cycle watchdog.
Nearly all of a row's time is the build, except for m107, whose simulation
runs up to the watchdog of ``sensor_smoke``.

======  ================  ============================================  ========
Row     Test              Verdict                                       Row time
======  ================  ============================================  ========
m89     ``tb-top_smoke``  watchdog at 7,000 cycles, no write beat yet   268 s
m90     ``tb-top_smoke``  watchdog at 7,000 cycles                      273 s
m91     ``sensor-smoke``  class frame closed with none of its 10        275 s
                          words, ``IRQ_STATUS`` and result mismatch
m92     ``tb-top_smoke``  ``STATUS`` reads 0x4 and ``IRQ_STATUS`` 0x9,  269 s
                          the model expects 0x0 and 0x1
m107    ``sensor-smoke``  watchdog at 125,000 cycles, no chain started  429 s
m108    proof             eqy with the unreached modules as black       21 s
                          boxes
======  ================  ============================================  ========

The canonical comparison was also tried by hand on unit netlists. It finds
the killed rows m22 and m42 to m46 different from the original. It finds
the same netlist for a double inversion of an ``esn_dma`` input and for a
wrapper that inverts the ``m_axi_bid_i`` input of ``esn_dma`` (the fault of
m108 in small), whose raw texts differ.

==========================  =====  ==========================================
Result                      Rows   Notes
==========================  =====  ==========================================
Killed by its test          104    m83, m96, m99 and m104 after the checks
                                   below; m89 to m92 and m107 on a whole
                                   top; m113 after ``tb_prefetch`` stopped
                                   with an error status; m121 to m129,
                                   the rows that came back
Proved equivalent           13     m18, m23, m26, m30, m52, m61, m73, m84,
                                   m93, m94, m102, m108 and m115
==========================  =====  ==========================================

Four new checks were added to kill survivors. ``tb_binner`` now reads the
unlisted word 0x13C and the unused bits of ``BIN_STATUS`` and
``BIN_SHAPE``, which must read as zero (m96). It also has a cycle watchdog
over the whole run, because its stream loop waits on ``tready`` without a
limit and m99 hung it. ``tb_neuron`` runs as group 2 instead of group 1, so
the membrane base of a group whose index has bit 0 clear is checked (m83).
The base of an odd group is then no longer checked by a unit testbench, only
at the top level. ``tb_binner`` also checks the class read-back requests at
the ports: the binner must ask for more count beats whenever four more fit
in its eight-beat queue, with a beat held from its request until its last
word is loaded onto ``m_axis_cls``, and the run fails unless such a request
was owed with half the queue held (m104, which lets the queue hold seven).

m52 makes a one-bit cast narrower inside a subtraction whose width is set by
its left-hand side. With a queue depth of 4 the cast is one bit wide either
way, so the netlist of ``esn_sbuf_ring`` after constant folding is the
original's. m73 lets ``esn_im2col`` pass an event whose output column equals
the output width. Every event that reaches im2col was kept by a gap decoder,
whose keep test drops a position with a negative output column, an odd one
under stride 2 or one not below the output width, from the same layer
settings and kernel column. ``dv/mutants/proofs/m73.sv`` assumes that rule
and proves that the original and the mutated im2col then give the same
outputs, so no test can kill m73. The proof holds only as long as the
decoder's rule stays as it is. m103 and m104 were run again after
``tb_binner`` began to drive the class stream. m103 is killed by a binner
checker assertion in the first cycles, and m104 by the request check above.
All four rows are in CI.

m18 sets the default way of a column slot in ``esn_accum_lanes`` to 3
instead of 0. Only a slot that is not valid keeps the default, and the
stage 2 adder reads the way of a slot only while the slot is valid, but the
way is registered, so the flop-matched proof cannot show it.
``dv/mutants/proofs/m18.sby`` builds a miter of the original and the mutated
lanes, with the parameters ``esn_accum`` gives them, from one common state
and under free inputs. SymbiYosys proves by 1-induction with bitwuzla that
every flop other than the slot ways agrees and that the way of every valid
slot agrees, which gives equal outputs and equal inputs to the psum bank
(``make mutants MUTANTS=m18``, 28 s). The bank is replaced in both copies by
one set of free outputs, which covers the real bank because it is the same
text in both copies and its outputs are registered. The same proof fails
with the fault of m05 in the mutated copy.

Coverage
--------

Code coverage comes from the runs of ``make test`` itself. Every unit
testbench and both top-level testbenches are built with Verilator's line
coverage (``--coverage-line``), which also gives the branch points, and
only the RTL is instrumented (``dv/cover/coverage.vlt`` leaves out the
testbenches and the checkers). The top-level builds keep their ``-O1``.
Each run writes its own data file into ``build/coverage/data``,
``unit_<name>.dat`` for a unit testbench and ``<test>.dat`` for a test of
the lists. ``make test`` empties that folder first, and after its parts and
the cover point report it runs ``make coverage``, which merges the files
with ``verilator_coverage`` and prints one line per RTL unit of both tops
(``dv/cover/coverage_summary.py``): lines, lines hit, waived lines, line
and branch percentages and the numbers of the lines and branches left
uncovered.

A unit fails below 90% of its lines or of its branches. Every unit
testbench and every test of both lists must have written its data file,
and a missing one fails the target. A failing test ends in ``$fatal``,
which exits before Verilator writes the data, so the file of a known
failure (``perf_target``) is only noted. ``make coverage`` can be run again
on the data of the last ``make test``, for example after a change of the
waivers. ``COVERAGE=0`` builds the testbenches without coverage and skips
the summary, and the mutant rows are built that way. A top-level testbench
keeps its build flags in ``vflags`` beside it and is built again when they
change, other than ``JOBS``.

How the summary counts
~~~~~~~~~~~~~~~~~~~~~~

Lines come from the annotated sources that ``verilator_coverage`` writes,
which add up the counts of every instance of a module, and a line with a
count of one or more is covered. Verilator counts the arms of an ``if`` or
``case`` that have a body of their own as lines, and gives branch points to
the arms of a conditional operator and to the empty arm of an ``if``
without an ``else``. A branch point counts as hit when any instance of its
module hit it, like the lines. Counted per instance, a parameter can make
an arm unreachable (the pointer of a one-entry FIFO never wraps), and a
unit testbench that holds a unit inside a larger one (the fetch unit inside
``tb_spu``) may never reach arms that the unit's own testbench reaches. With
that count the unit testbenches alone gave ``esn_fetch`` 87.5% and
``esn_fifo_ram`` 82.5% of their branches. Counted per module, both are at
100%.

Packages carry no points, because Verilator does not instrument their
functions (``sat_add24`` of ``esn_pkg``, for example), and neither do
modules of wires and instances (``esn_group``, ``esn_mem``,
``esn_sensor``). Any other unit without a point fails as never simulated.

Toggle coverage is off by default (``COVERAGE_TOGGLE=1`` adds it), because
of its cost below: each ``esn_mem`` test writes a 17.8 MB data file with
toggle points against 0.5 MB without, and the line and branch counts do not
depend on it.

Waivers
~~~~~~~

``dv/cover/coverage_waivers.tsv`` lists line ranges per file, each with its
reason. A waived line leaves the unit's line and branch counts, and the
summary notes a waived line that was hit.

============================  =============  ==========================================
File                          Lines          Reason
============================  =============  ==========================================
``esn_commit.sv``             156            The ``default`` arm of the state decode.
                                             The state has two bits and all four values
                                             are arms, so no state reaches it.
``esn_gap_row_encoder.sv``    74 to 91       The arms of ``ext_count``. Verilator 5.052
                                             does not count an arm of a ``case`` in a
                                             function that ends in ``return``.
============================  =============  ==========================================

The second one is a tool effect, not unreachable code.
``dv/tests/cases/cover_return_in_case.sv`` shows it on a small example: a
function that returns from each arm of its ``case`` keeps every arm at a
count of 0 over sixteen calls with every value, and the same ``case``
assigning a result counts each arm. ``tb_encoder`` runs codeword widths 3
to 8, decodes every packet it reads back against its own encoder, and fails
unless it decoded EXT codewords of each width from 3 to 7. Its layers 67 to
71 make sure of that: every other row keeps only its last column, so a
lone spike there is a gap of 127, which takes an EXT codeword at every
width up to 7 (the only gap that does at width 7).

Directed cases for coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four unit testbenches gained cases for lines and branches that no unit
test reached. Each checks against the testbench's own model.

================  ===========================================================
Testbench         Case
================  ===========================================================
``tb_fifo``       ``esn_fifo_ram`` at depths 4, 7 and 34 beside the flop
                  FIFOs, with the same random push, pop and clear and the same
                  queue model. Full must show with ``Depth`` entries and may
                  show up to two entries early, while the register file's
                  last read is on the way to the flop entries.
``tb_dma``        Read errors while the reads of every client, and then of all
                  clients but one, are held for the next layer
                  (``seq_dma_read_held_i``). Every error beat of a held client
                  must give one held error pulse with its burst address within
                  four cycles and no reported error, and the first error beat
                  of another client the reported error.
``tb_commit``     Twelve core clears during a commit, with the neuron unit
                  ready in 5% to 40% of cycles. After a clear the unit must be
                  idle with no row and no psum read, and the same context must
                  then commit again from ordinal 0.
``tb_encoder``    Layers 67 to 71 above.
================  ===========================================================

All four pass seeds 1 to 10.

Cost and results
~~~~~~~~~~~~~~~~

In ``.ci/run`` on a clean clone with an empty home directory (8 cores,
``JOBS=8``), ``make test`` with line and branch coverage took 813 s. It
merged 115 data files and passed
all 56 units. The two instrumented top-level builds ran side by side in it.

Earlier single runs with ``JOBS=2`` on a shared machine at a load average of
9 to 11 give the cost per build. ``make sensor-build`` took 18 min 4 s with
coverage (1,038 s of CPU time, 1.94 GB) against 8 min 39 s without, and
``make test-sensor`` 19 min 50 s for its 27 tests. The one comparison at
the same load is ``make unit-spu`` (one compile job), built and run with and
without coverage one after the other: 407 s and 0.97 GB without, 975 s and
1.56 GB with line and branch coverage, of which the simulation took 13.6 s
and 15.8 s of CPU time. Coverage thus costs mostly build time. With toggle
coverage the ``esn_mem`` build took 19 min 28 s and 2.48 GB, and each
top-level test wrote 17.8 MB of data against 0.5 MB, so toggle coverage
stays off.

The units below 100% of their lines or branches in that CI run are listed
below with what is left. Line numbers are those of the sources the run
used. A ``default`` arm of a state decode whose values are all named arms
cannot be reached from any state, since every state register is reset and
loaded only with named values.

==========================  ======  ========  ===================================================
Unit                        Line %  Branch %  Left uncovered and why
==========================  ======  ========  ===================================================
``esn_sbuf_check``          98.5    100       line 163, the ``default`` arm of the state decode
``esn_mbuf``                99.3    100       line 110, the ``default`` arm of the state decode
``esn_wfetch``              98.6    97.9      line 89 and the branch of line 86, the ``default``
                                              arm of the command state decode
``esn_tile_issuer``         100     98.6      branch 238, the issuer waiting in ``IssMaskDone``.
                                              ``batch_start`` is true in every cycle of that
                                              state, so it never waits there
``esn_seq``                 100     99.0      branch 512, a layer end in ``SeqRun`` of a layer
                                              that is not the last. Such a layer leaves
                                              ``SeqRun`` for the next descriptor as soon as
                                              it has issued all of its work, and its end
                                              needs two quiet cycles after that, so no test
                                              reached it and we believe no case does
``esn_fetch_pair``          99.1    100       line 271, the ``default`` arm of the state decode
``esn_fetch_walker``        99.0    100       line 282, the ``default`` arm of the state decode
``esn_accum_issue``         100     98.1      branch 155, a push past the queue's end. The
                                              queue takes a push only with room for all of
                                              its entries, so the guard never fails
``esn_membrane_writer``     97.0    100       line 168, the ``default`` arm of the state decode
``esn_neuron``              99.2    100       line 530, the ``default`` arm of the count state
                                              decode. Lines 101, 102 and 109 are waived
                                              (see below)
``esn_gap_writer``          98.6    100       line 205, the ``default`` arm of the state decode
``esn_gap_encoder``         98.7    100       line 156, the ``default`` arm of the state decode
``esn_binner_scan``         98.8    100       line 152, the ``default`` arm of the state decode
==========================  ======  ========  ===================================================

The saturating arms of ``esn_neuron``'s ``sat16`` and ``sat_add16`` (lines
101, 102 and 109) are run by ``top_saturation`` but never counted, so they
are waived. Verilator 5.052 places the counter of an ``if`` arm in a
function after the arm's ``return``, and the arm's own counter stays at
zero while the ``else`` counts and the results show that it is taken. In a
coverage build running ``make tb-top_saturation`` alone, the block of lines
100 to 103 was entered 45,248 times and the ``else`` arms of lines 101 and
102 counted 33,685 and 28,847. That leaves 11,563 and 4,838 updates for the
two ``if`` arms, exactly the model's counts of currents above 32,767 and
below -32,768. The two arms of the conditional on line 110 counted 8,955
and 4,512 against the model's 8,945 and 4,508 membranes above and below the
range (these are evaluations of combinational code, so the counts can differ
a little from the count of neuron updates). The test runs with
``+saturate=1``, which fails it unless the model counts each kind, and the
RTL matches the model on every spike and membrane.

The five units that were below 90% on the unit testbenches alone now give
100% of their lines and branches: ``esn_fifo_ram``, ``esn_dma``,
``esn_fetch``, ``esn_commit`` (one line waived) and ``esn_gap_row_encoder``
(14 lines waived). ``esn_sync_reset`` and ``esn_core`` are reached by the
top-level tests only, and ``esn_group`` and both tops have no line or
branch point.

Functional cover points
~~~~~~~~~~~~~~~~~~~~~~~

Both top-level testbenches compile ``rtl/checkers/esn_cover_bind.sv``, which
binds the cover modules below. The unit testbenches do not compile it. Each
module counts in plain counters that no reset clears and prints one
``COVER <point> <hits>`` line per point at the end of the simulation. After
its parts, ``make test`` runs ``make cover-report``
(``dv/cover/cover_report.py``), which sums the lines over the tests of the
lists that ran, prints every point with its hits and the tests that hit it,
and checks the points of ``dv/cover/cover_points.tsv``. Each required point
names the tests that should reach it, and a point written ``any:<pattern>``
needs a hit in one of the bins it matches. A point without a hit fails the
run only when every test named for it ran, unless its note starts with
``known:`` and gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Points
     - Counted in ``esn_core_cover`` unless noted
     - When
   * - ``shape_in.k<k>.s<s>.p<0|1>.wi<w>``, ``shape_out...wo<w>``
     - Kernel, stride, padding (none or some) and input or output codeword
       width
     - Layer start, after the descriptor checks
   * - ``timesteps.<bin>``, ``cin.<n>``, ``cout.<n>``
     - T in bins 1, 2, 3 to 4, 5 to 8, 9 to 16, 17 to 31 and 32; channel
       counts 1, 16, 17, 512 and any other
     - Layer start
   * - ``error.<code>.<state>``
     - Each error code against the sequencer state it lands in
     - The cycle the flush starts, or the check cycle of a failing
       descriptor
   * - ``abort.<state>``, ``reset.<state>``
     - ``ABORT`` and reset by sequencer state
     - The APB write of ``ABORT``, which counts in ``Idle`` too although the
       registers drop it there; the falling edge of ``rst_ni`` after the
       block has run
   * - ``axi_stall.<channel>``, ``stream_stall.aer``, ``stream_stall.cls``
     - Cycles with valid high and ready low on AR, R, AW, W and B, and on
       both streams of ``esn_sensor`` (``esn_sensor_cover``)
     - Every cycle
   * - ``sparsity.<bin>``, ``corner.empty_stream``
     - A layer's input sparsity from the codeword counts of the row headers
       it loads (an EXT codeword counts, so the sparsity is a lower bound),
       in bins that start at 45%, 60%, 80%, 85%, 93%, 95% and 98.5% around
       the densities of ``top_sparsity``, and layers whose headers hold no
       codeword at all
     - Layer end
   * - ``corner.pruned_block``
     - A tile load with an output block that has no mask entry
     - Tile mask load
   * - ``corner.stride2_pad_right``, ``corner.stride2_pad_bottom``
     - Stride 2 with padding where the last output column or row reads past
       the map
     - Layer start
   * - ``corner.ctx_ahead``, ``corner.empty_ctx_ahead``
     - An SPU done with a context while another SPU still runs an older
       one, and the same for a context that no SPU has launched an event of
     - The cycle the SPU reports done
   * - ``corner.psum_hit_consecutive``
     - A bundle that hits the psum row written by the bundle of the cycle
       before (the forward choice of distance 1, ``esn_accum_lanes_cover``)
     - Stage 2 of every accumulator
   * - ``corner.ext_last_column``
     - A zero residual after an EXT codeword that lands on the last column
       (``esn_gap_decoder_cover``)
     - Stage 4 of every gap decoder
   * - ``corner.dma_error_at_end``, ``corner.held_error_at_end``
     - A DMA error response of the running layer taken in a cycle in which
       the sequencer reports a layer's or a chain's end or would but for
       that error (the layer end condition without its stop term, the last
       class word taken, and the error report), and a held error of a
       next-layer read taken as the layer ends
     - Every cycle

Each requirement case of the table at the top of this plan has a point:
every kernel, stride, padding and codeword width, T from 1 to 32, 1, 16, 17
and 512 channels, each error code against the state it lands in, ``ABORT``
and reset in each of the twelve sequencer states, stalls on every AXI
channel that the block lets stall, an EXT run ending on the last column,
empty streams, fully pruned blocks, stride 2 with padding at the right and
bottom edges, psum-row hits on consecutive cycles, an empty context ahead of
an older one and sparsity bins from 45% up.

The tests that reach the points without a test of their own before are
``top_timesteps_mid`` (``timesteps.9_16`` and ``timesteps.17_31``),
``top_matrix_short_k1`` to ``top_matrix_short_k7`` (the ``shape_in`` and
``shape_out`` bins in ``make test``), ``top_abort_states`` and
``top_reset_states`` (``abort.<state>`` and ``reset.<state>``) and
``sensor_class_read_error`` (``error.AxiRead.Class``: the read error on the
class-count read-back lands in the ``Class`` state, not in ``Idle`` as the
point first said). The one-cycle states
(``CheckRange``, ``CheckShape``, ``CheckDone``, ``Clear``, ``Settle``,
``Report``) are reached only because these tests aim a request at every
cycle of a window. ``make cover-report`` after ``make test-top`` on this
design counted every ``abort.<state>`` and ``reset.<state>`` point of
``esn_mem`` but three:

* ``abort.Idle``: an ``ABORT`` written while the block is idle, alone
  (``top_regs``) or together with ``START`` (``top_busy``, ``top_repeat``).
  The registers pass no abort on while idle, so the point now counts the APB
  write of ``ABORT`` itself.
* ``abort.DescReq`` and ``error.Aborted.DescReq``: the sequencer leaves
  ``DescReq`` in the cycle in which the DMA's descriptor client takes the
  request into its own register, not when the AR is taken.
  ``top_abort_desc_held`` shows this: it holds ``arready`` low from
  ``START`` to 12 cycles after it and aims an ``ABORT`` at every cycle from
  3 to 19 cycles after ``START``, and all 17 land in ``DescData``. At a
  chain start the client is always free, and an ``ABORT`` lands three
  cycles after ``START`` at the earliest, so no start can be aimed at,
  whether from APB or from the binner. The client refuses a request only
  while the directory prefetch, which shares it, has a read outstanding
  (from a layer's start to its last directory beat), or while the class
  unit asks for counts, which happens only in ``Class``. A chained layer's
  next descriptor is requested once the layer is issued, that is, once its
  last masks have arrived. The masks are read after the directory and
  return in order, so the client is normally free by then. A layer with no
  mask entries reads no masks and is issued a few cycles after its start,
  so the sequencer waits in ``DescReq`` for about one read latency.
  ``top_abort_desc_wait`` lands an ``ABORT`` there. On the sequencer as it
  was, every ``ABORT`` aimed into that wait stopped the run on the
  sequencer checker's ``read_req_held`` assertion, because the flush took
  the state out of ``DescReq`` and with it the waiting descriptor request.
  The sequencer now keeps such a request up until the clear. On the
  sequencer before that change, aims at 10, 20, 60, 150 and 240 cycles
  after the directory read's AR all stopped on that assertion, one at 260
  landed in ``DescData``, and the test's own aim at 100, run with the
  assertion's stop lifted (``+verilator+error+limit+100``), counted one hit
  on ``abort.DescReq`` and on ``error.Aborted.DescReq`` and passed its
  checks in 6,969 cycles. ``top_abort_desc_wait`` has not run on the
  changed sequencer, because no testbench build slot came free in time, so
  its watchdog is still the testbench default. ``make unit-seq`` runs
  such an abort on the changed sequencer and passes on seeds 1 to 10.

``sensor_reset_class`` reaches ``reset.Class`` by a reset while a class word
is presented. In ``esn_mem`` the class counts are
written, not read back and streamed, so ``top_reset_states`` cannot reach
that state. The block holds
``rready`` and ``bready`` high once out of reset, so the R and B channels
never stall, and ``axi_stall.r`` and ``axi_stall.b`` are printed but not
required.

``corner.held_error_at_end`` is required and reached by ``top_err_end``,
where a held error of layer 1's descriptor or table reads is moved onto the
cycle of layer 0's end. ``corner.dma_error_at_end`` is listed as known
unhit. In ``top_err_end`` the B error on each layer's last write response
was taken before the cycle in which that layer could complete, and no R
beat of a running layer falls near its end, so in ``esn_mem`` an error
response of the running layer does not meet the layer's end. A response in
the report cycle of a chain that stopped, which ``unit-seq`` places and the
sequencer checker watches for, needs a burst still open after the flush or
the descriptor failure, and only a binner scan of ``esn_sensor`` can leave
one. The sensor list has not run with the new points, so whether one of
its scan write errors lands there is not known.
A deliberate fault on a copy of the sequencer, whose layer end no longer
gave way to a stop cause taken in the same cycle, passed ``top_err_end``
for the same reason. ``top_abort_states`` stopped it on the sequencer
checker's ``flush_while_flushing`` assertion, so at the top level that
priority is checked through aborts only.

