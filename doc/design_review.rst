Design review
=============

The plan was reviewed before design work by readers who had no part in it
and were given only the requirements and the plan. They worked concrete
cases through it and reported faults they could show. A second reading of
the plan added cases S1 to S6, a reading of the closure changes added C1 to
C6, and a reading of a withdrawn plan to count the four-weight limit per lane
added D1 to D3. A reading of the landed design, its runs and its known
issues added E1 to E10. The table keeps each case that held, the fix
that was made and the test or run that covers it. Tests named ``top_*`` and
``perf_*`` are in ``make test-top`` unless marked as in ``make
test-top-long``, and ``sensor_*`` tests are in ``make test-sensor``. Each
``top_review_*`` test runs its case as the review states it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 1 x 1 classifier layer (C_out 10, T = 4) has one mask entry per
       tile, so timesteps t and t+1 update membrane 0 on consecutive cycles
       and t+1 reads the membrane before t has written it.
     - high
     - The neuron unit holds a row whose ordinal is still between read and
       write. Forwarding was rejected because it does not close at 533 MHz.
     - ``unit-neuron`` (one-entry tiles back to back), membrane hazard
       assertion; ``top_classifier_1x1`` (1 x 1 classifier, C_out 10, at
       T = 4 and T = 32); ``top_maps``
   * - R2
     - Clearing a psum bank at allocation races an SPU that starts the new
       context at once and shares the single write port with the clear.
     - high
     - No clear at allocation. The commit writes zero to the lanes it reads,
       and every bank is swept after reset and after a flush before the
       first allocation.
     - ``unit-accum``; sweep assertion; ``top_review_r2`` (T = 8, a heavy
       first timestep, C_out of 16 and 48 so that whole groups sit idle);
       ``top_contexts`` (empty timesteps behind a heavy one);
       ``top_psum_hits``; ``perf_skew``
   * - R3
     - A 2 to 16 channel layer ran all four groups, which read unwritten
       row pointer tables and wrote empty packets over real regions.
     - high
     - ``n_ob = ceil(C_out / 16)``. A group beyond it does no reads, pairs,
       commit or writes and only acknowledges windows.
     - ``top_review_r3`` (C_out of 1, 16, 17, 63, 65 and 512 on one map);
       ``top_channels_narrow`` (C_out of 2, 5, 9, 15 and 16);
       ``top_channels`` (C_out of 1, 17, 37, 63, 65 and 128); guard bands
       around every output, membrane and count area checked in all of them;
       ``top_channels_512`` in ``test-top-long``
   * - R4
     - A binner window starting at 4,294,960,000 us wraps, so every event
       closes a window or is dropped as backwards for 71 minutes.
     - high
     - Every time compare is modulo 2^32 against the window start, with
       window lengths below 2^31.
     - ``sensor_wrap`` (a stream starting 3,296 us before the wrap, checked
       window by window against the model)
   * - R5
     - A still scene never closes the last window, so the inference hangs.
     - high
     - Time-marker words and a programmable idle timeout.
     - ``sensor_still_markers`` (time markers only),
       ``sensor_still_idle`` (pauses closed by the idle timeout)
   * - R6
     - Binner bitmaps keep power-up contents or a half-binned window after
       reset.
     - medium
     - Both bitmaps are swept after reset and on enable before ``tready``
       rises.
     - ``sensor_reset`` (reset in mid-window with a word presented in the
       first cycle after reset, then the stream against the model)
   * - R7
     - With streamed weights an abort or AXI error waits for blocks the
       stopped DMA never fetches, so the drain never ends.
     - high
     - One flush path: stop new AR and AW, complete issued bursts, clear all
       control state, sweep the psums.
     - ``unit-dma`` (flush in mid-traffic); streamed layers in
       ``top_abort_streamed_k7``, ``top_abort_streamed_write``,
       ``top_err_streamed`` and ``top_err_streamed_decerr``; resident
       layers in ``top_abort``, ``top_abort_write``, ``top_abort_early``,
       ``top_err_read`` and ``top_err_write``, and ``top_abort_streamed``
       (resident despite its name) in ``test-top-long``. Each is followed by
       a clean run checked against the model.
   * - R8
     - At one event per SPU cycle the target layer reaches only 17.5% of
       the 512-add peak.
     - high
     - Three aligned events per cycle from the merge, bundles of at most
       four columns and one event per sub-bank, in which an event that does
       not fit is split and an event of a held sub-bank is passed over, four
       sub-banks per bank, decoders drop positions that cannot map.
     - ``perf_target`` (measures 34.2%, a listed known failure)
   * - R9
     - Row packets re-read per pair need 3 to 5 beats per cycle across the
       SPUs against under one from a one-port ring, and a shared mask index
       needs two lookups per cycle per group.
     - high
     - S-Buffer in eight one-port banks; each SPU keeps its own mask index
       with three lookups per cycle.
     - ``perf_target``; ``perf_target_w8`` in ``test-top-long`` (8-bit
       codewords, 0.342 of the peak, the same as at 4 bits). Both print,
       per SPU, the share of cycles in which the decoders are starved on
       S-Buffer reads.
   * - R10
     - EXT padding of 255 codewords per channel makes a 32-row window of
       8,192 beats against a ring of about 2,200, which deadlocks.
     - high
     - Counts at most ``W_in``, packets at most ``L_max`` beats, directory
       entries checked, a failing row loaded empty and reported.
     - ``unit-sbuf`` (malformed entries); ``top_err_malformed`` (a count
       above ``W_in`` among others); ``top_streams``
   * - R11
     - Two-block prefetch per SPU covers 0.56 of the 0.84 beats per cycle a
       C_in = 256 3 x 3 layer at 95% sparsity needs.
     - medium
     - A group weight fetcher with full 16-beat bursts steering alternate
       blocks, up to 12 weight reads outstanding, and each streamed block
       run over every context of its batch.
     - ``top_review_r11`` in ``test-top-long`` (C_in = 256, 3 x 3, 95%
       sparsity, 250-cycle latency; SPU utilization 0.613, with 0.040 of SPU
       cycles waiting for a weight block);
       ``top_streamed_batch`` in ``test-top-long`` (C_in = 512)
   * - R12
     - With T = 1 and a 50 us window the binner overwrote an input region
       the chain still read and started a busy chain.
     - high
     - Full flags per region set, start requests kept per set, the scan
       waits for a free set so the stream backpressures.
     - ``sensor_backpressure`` (20 us windows with held words),
       ``sensor_many`` (6,000 words of 40 us windows at T = 1) in
       ``test-sensor-long``
   * - R13
     - H = W = 1, k = 7, pad 0 gives a negative output size that the shift
       turns into a large one.
     - medium
     - Consistency checks (``H + 2p >= k``, ``W + 2p >= k``, output at most
       128) before any data access.
     - ``unit-seq`` (each descriptor check, no data access after the
       descriptor); ``top_err_desc`` (every check); ``top_err_shape`` (this
       case, then legal 1 x 1 layers with k = 7). The top-level testbench
       fails any read burst that touches input, weight, mask or table data
       of a layer whose descriptor fails, or of a layer after the one where
       the chain stops.
   * - R14
     - After a reset of the block alone, a held R beat or unfinished W burst
       meets the first transfer.
     - low
     - The specification requires the AXI slave to be reset with the block.
     - ``top_reset``, ``top_reset_write``, ``top_reset_points``,
       ``top_reset_points_streamed``
   * - S1
     - Streamed layers need, per weight block, the windows of every context,
       but a ring loaded in (context, ib) order holds only one context's
       windows, so the SPU either hangs or refetches each block per
       timestep.
     - high
     - Contexts run in batches of up to two timesteps of one tile. Windows
       are loaded and walked in (ib, context) order inside a batch, so the
       windows of one ``ib`` for the whole batch are in the ring together
       and a streamed block is fetched once per batch.
     - ``top_streamed_batch`` (C_in = 512, 3 x 3, 16 x 16, w = 4, 50%
       spikes, T = 4) in ``test-top-long``
   * - S2
     - With one pending start, a binner input set that fills while the chain
       is busy and another start is pending is forgotten, and the stream
       then stalls for good.
     - high
     - A start request per input set, served in fill order.
     - ``sensor_many`` and ``sensor_backpressure`` (sets filling while a
       chain runs)
   * - S3
     - The commit reads a psum row and writes zero to it in the same cycle
       of a 1R1W macro, whose read data is then undefined.
     - high
     - The zero is written at least one cycle after the read. The RAM
       wrapper's checker asserts that no read and write meet on one
       address.
     - the RAM wrapper checker, bound in every simulation
   * - S4
     - Idle-timeout closes advance the window start far past sensor time,
       so the first events after a still period are dropped as backwards.
     - high
     - The first word after enable or after a timeout close sets the window
       start to its own timestamp; the backward and close tests apply to
       later words.
     - ``sensor_still_idle`` (events after pauses closed by the idle
       timeout)
   * - S5
     - A flush during a bitmap scan leaves the unscanned rows' events in the
       bitmap, to merge with a later window.
     - high
     - On a flush the binner holds ``tready`` low, sweeps both bitmaps,
       marks both input sets empty and restarts at timestep 0.
     - ``sensor_abort`` aborts a binner chain while the stream runs. The
       testbench does not check that a scan is under way at the abort, so
       the case is not known to be hit.
   * - S6
     - A corrupt directory offset that still increases makes a contiguous
       window read of 9,004 beats, which overflows the ring and hangs.
     - high
     - Each row is read by its own checked offset and length, rows are
       merged into one read only when adjacent, and a packet must end
       within ``D + H_in * L_max`` beats of its region start.
     - ``unit-sbuf``; ``top_err_malformed`` (an entry ending past the
       region bound)
   * - C1
     - Reading the next layer's descriptor while the current layer drains
       changes the decoders' codeword width and the neuron unit's membrane
       base under the current layer's last pairs and commits.
     - high
     - A next configuration for the tiler and the issuer and a current one
       for the compute units and the data loaders, loaded at the layer
       boundary after the current layer's last write response. Only the
       descriptor and the row pointer tables of the next layer are read
       early.
     - ``top_layer_change`` (two layers that differ in codeword width,
       membrane base, leak and threshold); ``unit-seq`` (the configuration
       still holds the completed layer at its layer end, no settings strobe
       before it); the sequencer checker's assertions that the configuration
       changes only at the strobe and the strobe never comes while a layer
       runs
   * - C2
     - A failing check or an error response on the next layer's reads stops
       the chain while the current layer still runs.
     - high
     - The next layer's error is held until the current layer has completed,
       and the current layer's own error or abort wins. The DMA reports an
       error on a read marked as held apart from its first-error latch.
     - ``top_next_desc``, ``top_next_read_err`` (its row pointer case; the
       mask and weight cases of that test are read after the boundary),
       ``top_next_masktable``, ``top_abort_next``; ``unit-seq`` (table
       faults of the second layer, descriptor check failures of the second
       layer, read errors on held table reads)
   * - C3
     - Issuing the first tile's masks before the row pointer table has
       arrived needs a guessed tile length; with 25 entries per row a
       256-entry guess puts tile 1's entries into tile 0's slot and hangs.
     - high
     - Masks are requested only from the row pointer beats that bound the
       tile; the directory and the first pass's weights are read early
       instead.
     - ``top_first_tile`` (25 entries per output row); ``unit-prefetch``
   * - C4
     - A decoder queue sized from a measured high-water mark deadlocks when
       one channel fills its decoder from row 0 and another has its only
       spike in row 31 (k = 1, W = 16, a 32-row tile).
     - high
     - Every queue is sized from its structural bound, and the 34-entry
       descriptor queues live in register files with a flop head.
     - ``top_decoder_queue``; queue bounds asserted in the fetch checker
   * - C5
     - Taking the next item before the current one ends acknowledges the
       item while a decoder still has a private row of it to read, so the
       loader overwrites those beats.
     - high
     - An item is acknowledged only once its last end-of-pair marker has
       left the dispatcher and every private row queued before it has had
       its last beat granted.
     - ``unit-fetch`` (an item of private rows with the ring full, and a
       checker assertion that every ring read lies in a taken window);
       ``top_ring_private`` (``make test-top-long``)
   * - C6
     - Dropping the final-membrane writes from the target measurement, or
       spreading output columns over psum sub-banks, would rewrite the
       target or break the psum row rule.
     - medium
     - The measurement is unchanged, and the sub-bank stays the ordinal
       modulo four; split bundles keep that rule.
     - ``perf_target``; the sub-bank assertion in the accumulator checker
   * - D1
     - Counting the four-weight limit per lane instead of per bundle gains
       almost nothing. Three events of 2, 1 and 2 columns that each keep a
       random half of the 16 lanes share a lane in 88% of cases
       (``1 - (7/8)^16``), and that lane counts five, so the third event is
       cut just as under the column rule. A Monte Carlo run over the target
       layer's events passed only 8% of the bundles above four columns
       whole, worth under 200 cycles of the layer.
     - high
     - The per-bundle column rule stays. The compute part of the target
       layer (about 17,100 cycles) already fits the target, so the work
       goes into the layer's start, its drain and the pair change instead.
     - ``perf_target`` with its per-SPU cycle breakdown (``make
       tb-perf_target``)
   * - D2
     - Under the per-lane rule each slot's cut is the minimum over 16 lanes
       of what is left, and it depends on the slots before it. The next
       queue head depends on this cycle's cut, which puts about 2.2 ns in
       series in the issue loop against the 1.876 ns period.
     - high
     - Withdrawn with D1. The issue stage keeps the column rule.
     - ``make synth-esn_spu`` must show the issue loop with zero or positive
       slack. It does not yet: the flat run gives -89 ps from
       ``entry_ordinal_q`` into the issue queue, and the run mapped unit by
       unit -30 ps from the issue queue into the lane RAM read data (README,
       known issues).
   * - D3
     - Pair P queues event A (ordinal 4, six columns) and its last event C
       (ordinal 5, one column), and pair Q starts with D (ordinal 2). If C
       issued while A's tail was still queued, the next bundle would hold
       A's tail and D, which need two weight blocks, and A's tail would add
       Q's weights once P's set was released. An event of P passed over for
       a sub-bank conflict does the same.
     - high
     - A pair's last event issues only after every earlier event of the
       pair has issued whole, and the pair's weight set is released with
       that bundle. ``esn_accum_issue`` already works this way.
     - ``unit-accum``, directed case after the random jobs: C behind a split
       A and a passed-over B (ordinal 8), followed at once by Q's events on
       rows 2, 4, 5 and 8, with and without the weight sets held back until
       both pairs are queued; sums against the testbench's own model
   * - E1
     - A chained layer without mask entries counts as issued a few cycles
       after it starts, while its directory prefetch still holds the shared
       descriptor read client. An ``ABORT`` that lands while the next
       descriptor's request waits there made the sequencer drop the request
       before it was taken.
     - medium
     - The sequencer keeps a waiting descriptor request up through the
       flush until it is taken or the clear drops it.
     - ``top_abort_desc_wait`` (hits ``abort.DescReq`` and
       ``error.Aborted.DescReq``); ``unit-seq``, directed abort while the
       second descriptor's request waits; the sequencer checker's
       ``read_req_held``
   * - E2
     - A class count read error arrives while the next one-beat count read
       request waits for ready, and the class stream dropped the waiting
       request in the next cycle without a flush.
     - medium
     - An offered count read request stays up until it is taken or the
       flush drops it. No new request or word follows the error.
     - ``unit-binner``, directed frame with the error on the last beat of
       the first request while the one-beat request is refused, seeds 1 to
       10; the class checker's ``read_req_held``
   * - E3
     - The paths between the core's units and the groups, and from the
       sequencer's settings, the DMA and the register block, had never been
       timed.
     - high
     - Each top is timed flat with the group's extracted timing model in
       place of its four instances. The core's clear, the DMA flush, the
       weight fetcher's filling clears, the S-Buffer header check and the
       APB write decode come from flops, and the write masks of a RAM
       column that holds one slice are tied high. The binner counts its
       chain starts from a flop and decodes its writes from the flopped
       write word. The group passes on its own (+80 ps), and ``esn_mem``
       (+203 ps) and ``esn_sensor`` (+138 ps) pass with its model.
     - ``make timing-model-esn_group``, ``make timing-esn_mem``, ``make
       timing-esn_sensor``
   * - E4
     - Eight top-level mutant rows could not be settled, because the default
       cycle watchdog outlasted the wall-clock limit and two equal netlists
       differed only in the order of internal names.
     - medium
     - Every top-level test has a watchdog of four times its clean run, and
       the mutant script compares netlists after a canonical renaming of
       internal names.
     - ``make mutants MUTANTS=m89,...`` (m89 to m92 and m107 killed, m93,
       m94 and m108 equivalent)
   * - E5
     - The ``esn_sensor`` testbench had no read check, and the ``esn_mem``
       check accepted any beat inside an allowed structure.
     - medium
     - Both tops check at every chain end that each structure of the layers
       done is read in full and never beyond its end, that no structure beat
       comes before its descriptor's field beats, and that no layer the
       outcome rules out is read.
     - ``make test-top``, ``make test-sensor`` (every chain end);
       ``make model-test`` (the check's own cases)
   * - E6
     - The reference model ignored the rule that a row pointer entry of
       2^15 or more stops the chain with ``MASK_TABLE``.
     - medium
     - The model applies the rule. The scenario corruption ``large`` writes
       such an entry.
     - ``top_err_masktable`` (two chains with the corruption)
   * - E7
     - The current layer can fail while a next-layer read error is held,
       and only the sequencer's unit testbench did that.
     - low
     - None needed. The held error is dropped and the current layer's error
       is reported.
     - ``top_next_err_dropped`` (late class count write error while a row
       pointer table or descriptor read error of layer 1 is held)
   * - E8
     - A middle layer without mask entries finishes its issue while the
       first window's directory read still owns the descriptor client. The
       sequencer's request for the next descriptor reached the DMA although
       the sequencer saw no ready, so the DMA read the descriptor again and
       again, and the sequencer took beats of two reads as one descriptor
       (``DESC_RANGE`` on a valid chain, or surplus beats for the next user
       of the client).
     - high
     - While the class count read or the prefetch owns the descriptor
       client, the sequencer's request is neither passed to the DMA nor
       answered. A bound checker asserts that the DMA takes a request on a
       shared client exactly when its user sees it taken, with the user's
       request.
     - ``top_next_desc_prefetch`` (eight chains with an R stall from the
       middle layer's directory read, one read of every descriptor
       required); ``esn_core_chk`` in every top-level simulation
   * - E9
     - The synchronized reset's release reached about 41,600 flops of
       ``esn_mem`` untimed. The constraints cut ``rst_ni`` in every block,
       although below the tops it is the synchronizer's output, and every
       timing run had recovery and removal checks off, so a reset tree
       slower than a cycle passed every check.
     - high
     - Below the tops ``rst_ni`` is timed like any data input. Every timing
       run checks recovery and removal, on a reset tree that the timing
       step builds, and the group's model carries the arcs of its
       ``rst_ni`` pin. Only a top's own reset port keeps its false path,
       and the timing step fails unless that port reaches the synchronizer
       alone.
     - ``make timing-model-esn_group``, ``make timing-esn_mem``, ``make
       timing-esn_sensor`` (recovery and removal slack in the README)
   * - E10
     - No run checked that the synthesized netlist leaves reset with its
       control outputs known. Run from X, ``m_axi_wlast_o`` stayed unknown
       after reset while ``m_axi_wvalid_o`` was low, because it compared
       the W beat count with the head of a burst length queue whose entries
       have no reset.
     - medium
     - ``m_axi_wlast_o`` is gated by ``m_axi_wvalid_o``.
     - ``make gls-esn_group``, ``make gls-core-esn_mem``, ``make
       gls-core-esn_sensor`` (outside the test command; the whole tops do
       not fit the machine's memory, README known issues)
