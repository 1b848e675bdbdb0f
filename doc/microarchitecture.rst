Espanola-SNN microarchitecture
==============================

This document explains how the block is built, for designers who work on its
units. What software and the testbench see is in the interface
specification. Types, widths and limits named here are those of ``esn_pkg``.

Hierarchy
---------

.. code-block:: text

   esn_mem / esn_sensor
     esn_sync_reset
     esn_core
       esn_regs                    APB registers, counters, interrupt
       esn_seq                     descriptors, checks, tiling, work order
       esn_sched                   context slots, completion, commit order
       esn_dma                     AXI4 master, read and write clients
       esn_sbuf                    S-Buffer ring, window loader, item queues
       esn_dir_prefetch            first window's directory, read at the layer start
       esn_mbuf                    tile mask loader
       esn_wfetch x4               per-group weight fetch
       esn_group x4
         esn_spu x2
           esn_fetch               pair walker, W-Buffer, S-Buffer fetch, decoders
           esn_launch              8-way aligned merge, three events per cycle
           esn_im2col x3           output column and validity
           esn_mask_filter         mask index lookup, entry ordinal
           esn_accum               lane-mask store
             esn_accum_issue       event queue, weight sets, bundles
             esn_accum_lanes       adder trees, read-modify-write, psum banks
         esn_commit                ordered reduction of both SPUs
         esn_neuron                LIF update, membranes, spike counts
         esn_gap_encoder           output packets and directory
           esn_gap_row_encoder     codewords, beat packing
             esn_gap_spike_finder  chunk walk, spike ranks, gaps
     esn_binner                    (esn_sensor only)
       esn_binner_regs             settings, counters, status, enable edges
       esn_binner_intake           word queue, windows, bit writes
       esn_binner_scan             bitmaps, sweep, scan, row encoder and writer
       esn_binner_sets             full flags, chain start requests
       esn_binner_class            class-count read-back and stream
       esn_binner_results          chain result copy, first stopping error

Every RAM sits behind ``esn_ram_1p`` (one port) or ``esn_ram_1r1w`` (one read
and one write port with per-slice enables). Both give read data one cycle
after the request. A read and a write of the same address in the same cycle
of an ``esn_ram_1r1w`` is never allowed, because a macro does not define the
read data then, and a bound checker asserts it. Slices that are not read
hold their read data.

For synthesis the flow defines ``ESN_ASAP7_RAMS``, and each wrapper over 4,096
bits is then built from ASAP7 macros tiled in depth and width, with the row
of the last read selecting the read data. ``esn_ram_1r1w`` takes whichever of
``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64`` gives
the smallest total area, and places whole slices in each macro column. A
column is written with the bit mask of its written slices and read only when
one of its slices is read, so lane gating reaches the macros at the grain of
a column. A column that holds a single slice is always written whole, so its
mask pins are tied high and the write enable drives one pin per macro. With
the mask driven from the enable, the W-Buffer's and the M-Buffer's write
valids each carried several pF before placement. A psum sub-bank, for example, is eight ``fakeregfile_64x64`` with
two 24-bit lanes each, and a pair of lanes that is pruned together is never
read. A slice that shares its column with a read slice is read as well, so
its data is refreshed rather than held, and users take read data only from
the slices they read. ``esn_ram_1p`` uses ``fakeram7_128x64``. Smaller
wrappers stay flops. Simulation always uses the behavioural model.

Queues of a few entries are ``esn_fifo`` instances (parameters ``entry_t``
and ``Depth``, any depth from 1). The entries are flops and the head is shown
at the output (first-word fall-through), so an entry pushed in one cycle can
be popped from the next cycle on. There is no path from the push data to the
head, which keeps the head a flop behind the read-pointer mux. A push needs
room (``full_o`` low), even in a cycle that pops, and a pop needs an entry.
``clear_i`` empties the queue like a reset. The bound checker asserts both
handshake rules, the occupancy bounds and the data order against a queue
model.

Global control
--------------

``seq_all_cfg`` carries the current layer's decoded descriptor and is
stable from the layer's start until it has completed, including its drain.
``seq_all_cfg_load`` is a one-cycle pulse in the first cycle in which
``seq_all_cfg`` holds a new layer, and every unit that keeps its own copy of a
layer setting, or a value derived from one, loads it on that pulse. The pulse
comes at the layer boundary (see layer chains below), before the layer's
first window request and first row, and the bound checkers of the gap decoder
and the S-Buffer assert that. The tiler and the issuer work from a second
copy inside the sequencer, which can already hold the next layer.
``sched_all_ctx`` is the table of the four context slots.
``core_all_clear`` is a one-cycle pulse from the sequencer that returns every
unit's control state to its reset value (it ends a flush). Units must treat
it exactly like a reset of their control flops; RAM contents are left alone.
The pulse leaves a flop of its own in the sequencer, loaded when the next
state is the clear state, because it reaches nearly every control flop of the
core and the groups.
An offer on a valid and ready handshake between units therefore ends at a
clear as it would at a reset. A unit may drop valid in the cycle after the
clear even though the offer was not taken, and the bound checkers do not
require such an offer to be held across the clear cycle.

Control flops (valid bits, pointers, counters, states) take the reset and the
clear. Data registers have neither, and each loads only in a cycle in which
its stage holds valid data.

Work decomposition
------------------

A layer runs in passes of up to four output blocks; group ``g`` takes block
``4 * pass + g`` when it exists (``group_exists``). Each pass is cut into
tiles as the interface specification states under processing order, and each
tile runs ``T`` contexts, one per timestep.

Contexts are allocated in *batches* of consecutive timesteps of one tile. A
streamed layer's batch holds up to two (``BatchContexts``), and a resident
layer's batch holds one. Inside a batch the work is ordered input block
first, then context: for each ``ib``, one *window item* per context of the
batch. Window items are loaded into the S-Buffer in exactly this order and
every SPU walks them in the same order. We chose this order because a
streamed weight block can then run over every context of the batch while its
input windows are all in the ring, so a streamed block is fetched once per
batch. A resident layer gains nothing from it, and two interleaved contexts
would close together at the end of their batch. With one timestep per batch,
each context commits while the next ones compute, and the last context of a
layer commits alone after the last add.

An item carries three flags. ``last_ib`` marks the context's last item.
``release_ib`` marks the last item of its ``ib`` in the batch.
``release_all`` marks the last item of the pass.

Layer start
~~~~~~~~~~~

At ``START`` the only read is the descriptor. Once it has passed its checks
the reads that depend on nothing else go out together: the row pointer tables
of the first pass, one request per existing group, the directory of the first
window and, for a resident layer, the first pass's weights. The weight
commands wait until the tiler has sent its table requests, because the DMA
returns beats in request order and the tables are needed first. The first
window always starts at row 0 of input region ``(t = 0, ib = 0)``, so its
directory beats lie at ``in_base`` and number at most ``min(ceil(H_in / 4),
18)``, whatever the cut of the first tile turns out to be. ``esn_dir_prefetch``
reads those beats on the descriptor client and holds them. The prefetch owns
that client from its request to its last beat. A layer without mask entries
can finish its issue in that time, and the sequencer's request for the next
descriptor then waits, neither passed to the DMA nor answered, until the last
directory beat has arrived. The class count reads of ``esn_sensor`` take the
client ahead of both. The prefetch sits on the S-Buffer's window client and
answers the S-Buffer's first request of the layer from the held beats when
the request starts at ``in_base`` and asks for no more beats than are held
(or arriving). Any other first request drops the held beats and goes to the
DMA, as every later request does.

The tiler cuts the first tile once all tables of the pass have arrived and
been checked, and the issuer then requests the tile's masks and the first
window. The window's directory is already here, so its rows are checked at
once and the packets are requested. So the start costs three read latencies
in a row: the descriptor, then the tables (with the directory beside them),
then the masks and the packets side by side. The first pair waits for both of
those and for its weight blocks.

We do not request the masks before the tables have arrived. A tile's entry
count is known only from the table, and a guessed count either cuts the tile
short or takes the next tile's entries into its slot, after which the SPUs'
entry counts never match.

Layer chains
~~~~~~~~~~~~

A chain overlaps the start of a layer with the drain of the one before it.
The sequencer keeps two copies of the layer configuration. The next
configuration is decoded from the descriptor and drives the tiler and the
issuer. The current configuration (``seq_all_cfg``) drives the compute units
and the loaders that read data of the running layer: decoders, S-Buffer and
its checker, mask loader, weight fetchers, im2col, neuron units, encoders and
commit. The current copy is loaded from the next one only at the layer
boundary, which is the cycle in which the running layer has completed (every
unit idle and every write answered, the same two quiet cycles that count
``LAYERS_DONE``). So a new codeword width, membrane base, leak or threshold
never reaches a unit while the previous layer's last pairs, commits and
membrane writes are still in flight.

Once the issuer reports the current layer issued (its last tile's masks are
in), the sequencer reads the next descriptor, runs the three check cycles
and starts the tiler, which reads and checks the first pass's row pointer
tables and cuts the first tile. The tile waits in the tiler's one-entry
queue. At the boundary the sequencer loads the current configuration, starts
the issuer and raises ``seq_all_cfg_load`` a cycle later. The issuer then
takes the waiting tile (the handshake is held for the start cycle and the one
after, because the issuer flags a resident layer's first-pass weights only
two cycles after its start), requests its masks, the first windows and the
resident weights, and the directory prefetch reads the first window's
directory. A chained layer's start thus no longer waits for its descriptor
and table reads, only for the masks and the directory, then the packets.

These reads go early because they have storage of their own. The descriptor
lives in the sequencer, and the table RAM and the tile queue of the tiler are
free once the current layer has been issued. The others wait for the
boundary, for the following reasons.

* Masks go into a tile slot, and the SPUs count a slot's entries from its
  tile start. The slot that the next layer's first tile would use can still
  hold entries of the current layer's last tiles.
* Resident weights go into the W-Buffer slots that the current layer's last
  pairs still read, and the weight fetchers take their addressing from the
  current configuration.
* The first window's directory and every window belong to the input regions,
  which the previous layer writes, so they must wait for its last write
  response.

An error of the next layer is held as pending instead of stopping the chain.
These are a failed descriptor check, a row pointer table that fails its check
(``MASK_TABLE``), and ``SLVERR`` or ``DECERR`` on the next descriptor or
its tables. The sequencer marks the descriptor and row pointer clients as
held while they read for the next layer (``seq_dma_read_held``), and the DMA
reports an error response on a held client on ``dma_seq_held_error`` with its
burst address, without taking its first-error latch, so an error of the
current layer is still reported. The first pending error wins. At the
boundary a pending error stops the chain exactly as it would have at the
next layer's start: a descriptor error is reported at once, and a table or
read error starts the flush. An error or abort of the current layer starts
its own flush first, and the pending error is dropped. A held error whose
response arrives in the cycle after the boundary, when the next layer has
already become the current one, starts a flush at once. In ``esn_sensor``
the region set is released and the class frame started by the current
layer's end as before, so the early reads release nothing.

Tile masks
~~~~~~~~~~

The issuer requests a tile's masks once the tile slot is free and then
allocates the tile's first batch and sends its window loads at once, so the
windows load while the masks do. At the first tile of every later pass of a
resident layer the pass's weight commands follow the mask request, so the
masks and the first windows are not read behind a whole pass of weight
blocks. The mask loader keeps up to 64 beats per
group in flight (a whole tile of 256 entries), in requests of up to 16 beats.
Each SPU counts the mask entries that reach its group for each tile slot
since the slot's tile start, and starts the pairs of an item only when that
count equals the group's entry count of the item's tile. The mask filter and
the accumulator have stored an entry two cycles after it arrives, while the
first event of an item needs more than twenty cycles to reach them, so no
event can meet a missing entry. The issuer reports the layer issued only after the
last mask load has finished.

The loader takes one load at a time, so a group sees a tile start and then
that tile's entries alone, and the next tile start comes only after the last
of them. The mask filter depends on this order. It builds each bitmap row in a
register from consecutive entries, and an entry of the other tile slot in
between would start the row again and lose the bits already set, so the
row's earlier positions would miss and its base ordinal would be wrong.
``esn_mask_order_chk`` asserts the order at every mask filter, and the mask
filter proof assumes it. Within this order the filter needs no gap between a
tile's last entry and its first event, because an event taken in the cycle
after the entry already finds it.

Pairs and the W-Buffer
~~~~~~~~~~~~~~~~~~~~~~

Within a context a group's work is the list of pairs ``j = ib * k^2 + pp`` for
every ``ib`` and kernel position ``pp``. SPU ``j mod 2`` runs pair ``j``, so
an SPU runs the pairs of its parity in every item. Pair ``j`` uses W-Buffer
slot ``(j >> 1) mod 64`` of that SPU.

A layer is *resident* when ``n_ib * k^2 <= 128`` (``weights_resident``): the
sequencer sends each existing group one weight command for the whole pass
(see layer start for when), and the blocks stay until the SPU releases them
all at the item
with ``release_all``. Otherwise the layer is *streamed*: for every batch and
every ``ib`` the sequencer sends one command covering that ``ib``'s ``k^2``
blocks to each group that has mask entries in the tile, and the SPU releases
the ``ib``'s slots at the item with ``release_ib``. At most two ``ib`` runs
(50 slots with ``k = 7``) are then held at once.

The weight fetcher reads a command's blocks in 16-beat bursts, steers block
``j`` to SPU ``j mod 2`` and writes its nine beats into slot ``(j >> 1) mod
64``. It requests a burst only when every slot that the burst writes is free.
A slot becomes valid in the SPU when its beat 8 is written and free when the
SPU releases it. The fetcher also keeps its own filling bit per slot, because
a slot still shows free in the SPU while an earlier request's block for it is
in flight. The filling bit is cleared in the cycle after beat 8 is written,
which is the first cycle in which the SPU shows the slot valid. The write
valid to the group fans out to every W-Buffer RAM tile of the group, so the
fetcher takes the clear and its own idle state from separate flops of the
write stage and leaves that net to the group port alone. At most 12 weight reads are outstanding.

An SPU whose group has no entries in the context's tile
(``group_entries[g] == 0``) or does not exist runs no pairs for that item.

S-Buffer
--------

The S-Buffer is one ring of 2,560 beats in eight one-port banks, interleaved
by beat address (bank = address mod 8). The sequencer requests each window
(``sbuf_load_t``). The loader reads the directory entries of the window's
rows, checks each, places the window in the ring and reads the packets,
merging rows that are adjacent in DRAM into one request. A window occupies
``ceil(rows / 4)`` beats of row table (``window_row_t``, four per beat, row
0 in bits [31:0]) followed by the packets of the rows that passed. The row
table gives each row's ring address and length. It is written last, after
the header checks, and the item becomes visible to the SPUs only when the
whole window is in the ring. A packet header is checked in three stages
from the cycle its beat arrives. The first sums the codeword counts and
compares each with the row width, the second multiplies the sum by the code
width into the packet length it needs, and the third compares that with the
length in the directory entry. A failing row is dropped from the table, so
the table of a window waits until no header of that window is in the last two
stages. The loader waits for free ring space for the
whole window before it requests any packet.

Each SPU takes items in order from its own pointer into a 16-entry item queue
and later acknowledges each, in the same order, once it no longer reads the
window. An SPU holds at most two items that it has taken and not
acknowledged. A window and its ring space are freed when all eight SPUs have
acknowledged it, and the loader may then overwrite it at once, so an SPU must
never read a window after acknowledging it. The bound checker asserts that
every granted read lies in a window that the SPU has taken and not yet
acknowledged. SPU reads are
granted by round robin and normally win over loader writes on a bank. Each
bank has a four-entry write queue. Once it holds two writes it drains ahead
of the SPU reads, because the DMA cannot hold packet beats back, and the
loader holds its row table writes to that bank until the queue is below two
again. Read data returns
``SbufReadLatency`` (2) cycles after the request is accepted.

SPU pipeline
------------

Fetch and decoders
~~~~~~~~~~~~~~~~~~

For each pair the fetch unit reads the block header from the W-Buffer and
decodes the eight absolute input channels (``esn_widx_decoder``). It then
walks the tile's output rows ``r = 0 .. tile_rows - 1`` and feeds the input
row ``y = (tile_row_first + r) * s - pad + kernel_row`` when it lies in the
map. For each fed row it reads the row table entry and the packet header
from the ring, computes the bit offset and codeword count of each selected
channel, and fetches the packet beats that the decoders need, one ring read
per cycle. A beat that several decoders need is read once.

Each row's data beats are read once and broadcast to every decoder that has
room for the whole row. A decoder without room takes the row as private and
reads its beats itself later, so a full decoder never stops the others.

The fetch unit takes the next item as soon as the current item's last pair
job is queued, so the next item's block reads, table reads and header reads
overlap the end of the current one. The current item is then acknowledged
once its last ring read has been granted by the S-Buffer. The item's last
end-of-pair marker carries an item-end flag. When the dispatcher passes it,
every broadcast of the item has been granted, because a row waits for the
previous row's broadcast to finish. Each decoder reads its private rows in
order, so the fetch unit counts the private rows each decoder still has to
read at that moment and waits until that many have had their last beat
granted, and until the dispatcher's request register has been taken. Only
one finished item waits like this at a time. A second item-end marker waits
in the dispatcher until the first item is acknowledged.

Within an item, the walker starts the next pair's table and header reads as
soon as it has requested the current pair's last header. The end-of-pair
marker then takes one slot of the read port without going to the S-Buffer,
so it returns from the read pipeline in order with the headers ahead of it.
A marker with nothing in flight ahead of it goes straight into the header
pipeline.

A table read stalls the walker for four cycles (grant, request register and
two cycles of S-Buffer latency), and a pair of the target layer covers two or
three table beats. The walker therefore keeps the row valid bits and offsets
of up to eight table beats, placed by the low three bits of the beat index
and cleared at the item's first job, so only the first pair of an item to
reach a beat waits for it. A longer window (more than 32 rows) reads again
the beats that share a place.

The fetch unit (``esn_fetch``) is built from four parts that hand work to
each other through small queues:

=======================  ====================================================
Part                     Work
=======================  ====================================================
``esn_fetch_pair``       walks the kernel positions of the item, reads each
                         block from the W-Buffer, queues the weight set, the
                         tag and the row walker's job (two, four and two
                         entries), releases W-Buffer slots, takes and
                         acknowledges items
``esn_fetch_walker``     reads row table beats (up to eight kept for the
                         item) and packet headers, at most six rows in
                         flight
``esn_fetch_header``     five stages from a packet header to the bit offset,
                         codeword count and beat span of each column
``esn_fetch_dispatch``   queues rows at the decoders, broadcasts data beats
                         and owns the S-Buffer read port
=======================  ====================================================

The read port serves one request per cycle in this order: private decoder
reads, broadcast beats, then table, header and marker requests.

Each of the eight gap decoders turns its channel's codewords into positions
``{row = r, col = x}``, several codewords per cycle, and keeps them in a FIFO
whose first three entries are visible to the launch. A decoder drops a
column that cannot reach a valid output column for the pair's kernel column
``kc``: it keeps ``x`` only when ``x + pad - kc >= 0``, is even for stride 2,
and ``(x + pad - kc) >> (s - 1) < W_out``. A spike at ``x >= W_in`` is
dropped with the rest of that channel's row and reported as a stream error.
At the end of the pair every decoder pushes an ``end_of_pair`` entry. A
column that is absent in the block header gives an empty stream.

The stream FIFO and the launch form a loop that closes in one cycle. The
launch reads the three heads and their valid bits, and its pop counts select
the FIFO's next contents, which the decoder prepares for each of the four pop
counts. The head valids have flops of their own (``head_valid_q``), loaded in
the same way from values prepared for each pop count. Decoding them from the
entry count (``out_count_q``) put that count's fanout to every entry select at
the start of the loop, and a checker assertion compares the two in simulation.

Per pair, the fetch unit also pushes one ``pair_tag_t`` to the launch and one
``pair_weights_t`` (the eight weight beats and the column valid bits) to the
accumulator. After a context's last item it pushes a null pair: empty
streams, ``ctx_end`` set in the tag and no valid columns.

Queue sizes
~~~~~~~~~~~

A queue whose depth is needed to avoid a deadlock is sized from the worst
case of any layer shape the specification allows. The others are sized for
throughput and may be shrunk when the performance tests allow it.

The descriptor queue of a decoder is the one structural case. The dispatcher
queues a row at every decoder of a present column and moves on, and the
launch emits nothing of a pair until every stream has reached the position
or its end of pair. Take ``k = 1``, ``W = 16`` and a 32-row tile where one
channel has spikes in every row and another has its only spike in the last
row. The first decoder's stream FIFO fills with the first rows and the launch
waits for the second stream, whose row is the last one dispatched. The first
decoder must therefore be able to queue every row of the tile, and a shorter
queue deadlocks. Its 34 entries hold the 32 rows of the largest tile and the
end-of-pair markers on either side of them. A decoder with ``k > 1`` or a
smaller tile needs fewer.

Each descriptor queue keeps 32 entries in an ``esn_ram_1r1w`` register file
and two in flops (``esn_fifo_ram``). The head is a flop, so a row pushed in
one cycle can be decoded in the next, and the register file refills the flops
for a pop in every cycle. The register file reports full for one cycle when
its last entry is on the way to the flops, which costs at most a cycle of
dispatch. The decode side needs the row, bit offset and count of a row, while
the private fetch needs its ring address and beat count, so the two halves
sit in two such queues. A private row is in both, so the private queue never
fills before the descriptor queue.

=======================  ========  ==========================  ============
Queue                    Entries   Bound                       Storage
=======================  ========  ==========================  ============
decoder descriptors      34        structural, above           register file
decoder private rows     34        descriptor queue            register file
decoder beat FIFO        4 beats   throughput; longer rows go  flops
                                   private
decoder stream FIFO      24        throughput; at least four   flops
fetch pair tags          4         throughput                  flops
fetch weight sets        2         throughput                  flops
fetch pair jobs          2         throughput                  flops
walker row ops           6         row tokens                  flops
header row records       6         row tokens                  flops
private rows owed        34        descriptor queue            counters
=======================  ========  ==========================  ============

Two queues of more than 1,000 bits stay in flops. The accumulator takes the
whole head of the weight-set queue (1,032 bits), so only its second entry
could move to a register file. The six row records of 402 bits each would
need nine register-file macros that are each mostly empty. The bound checker of each fetch unit prints the
high-water mark of every queue at the end of a run (``queue marks``).

Launch
~~~~~~

``esn_launch`` sees three heads per stream and pops 0 to 3 entries from each
stream per cycle. It emits up to three events per cycle: the smallest
distinct positions among the visible heads, ascending, each with the vector
of streams holding it. A position is emitted only when every stream has a
visible head at or above it or is at ``end_of_pair``. When every stream's
first unconsumed entry is ``end_of_pair``, it pops them all with the tag,
and emits ``pair_end`` with the tag (with the pair's last events or alone).
Streams advance only when the output is accepted.

Pair change
~~~~~~~~~~~

A pair change is the time an SPU loses between the last event of one pair
and the first event of the next. The performance monitor counts a cycle as a
pair change when the launch holds the next pair's tag but no stream shows an
event of it yet, or when there is no tag while the pair sequencer reads a
block.

The fetch unit is a chain of stages, and each one can work on a later pair
than the stage behind it. The table gives what one pair costs in each stage
when nothing waits, and how far the stage can run ahead of the launch.

=================  ==========================================  ==========================
Stage              Cycles per pair                             Runs ahead through
=================  ==========================================  ==========================
pair sequencer     11: start, nine W-Buffer reads (header      tag queue (4), weight sets
                   first), commit. The walker's job is         (2 here and 3 in the
                   queued in cycle 2, when the header beat     accumulator), job queue
                   returns, and the tag and weight set in      (2)
                   cycle 10.
row walker         1 to set up, 4 per table read, 1 per        six row tokens
                   header read on a free read-port cycle,
                   1 for the end-of-pair marker. The next
                   job is taken in the marker's cycle.
header pipeline    3 from grant to data, then 5 stages, so a   six row records
                   row reaches the dispatcher 8 cycles after
                   its header read at the earliest
dispatcher         1 per row record and 1 per broadcast        decoder queues and four
                   beat. Broadcast and private reads go        beat slots per decoder
                   ahead of the walker on the read port.
gap decoder        rows back to back. The end-of-pair entry    24-entry stream FIFO
                   costs two decode cycles, one for the
                   marker and one to load the next row, and
                   a group reaches the stream head 5 cycles
                   after it issues.
launch             0. The end markers are popped with the
                   pair end, and the next pair's heads are
                   visible in the next cycle.
=================  ==========================================  ==========================

So when the launch is the slowest stage, the stages behind it are held back
with the next pair's first rows already decoded, and the pair change costs
nothing. A trace of SPU 0 on the target layer shows this. Between job cycles
2,600 and 4,900, 33 of 43 pair boundaries went from the pair end to the next
pair's events in the next cycle and the other 10 lost one cycle each.

The cost comes from the two cases where the launch is not the slowest stage.

- At the layer start the pass's weights are still arriving, and every pair
  waits for its block. The whole chain is then exposed, and in the trace a
  pair's first events came 28 cycles after its block read started, or 33
  when the walker first had to read the item's table beats. The 17 pair
  boundaries before job cycle 2,600 lost about 600 cycles in all.
- At high sparsity the launch needs only a few cycles per pair, while the
  read port serves one beat per cycle to table, header, marker and broadcast
  reads. At 99% sparsity a pair takes about 21 cycles of reads, so the
  launch waits 3 to 28 cycles (median 12) at each pair boundary.

Keeping the item's table entries removes the table reads of every pair but
the first to reach each beat, which is the only part of the chain that was
changed. The item acknowledge is not affected. A kept entry is a copy, the
ring reads of an item still all come before its end marker, and the entries
are cleared before the next item's first row is walked. These figures were
measured before and after:

=========================================  ===========  ===========  ==========================
Figure                                     Before       After        Measured by
=========================================  ===========  ===========  ==========================
target layer, adds per 512 x cycles        0.342        0.342        ``make tb-perf_target``
target layer, job cycles                   20,512       20,510       ``make tb-perf_target``
target layer, pair change share            0.040        0.037        ``make tb-perf_target``
skewed contexts, SPU utilization           0.871        0.871        ``make tb-perf_skew``
sparsity 50%, cycles                       74,546       74,546       ``make test-sparsity``
sparsity 90%, cycles                       20,613       20,607       ``make test-sparsity``
sparsity 95%, cycles                       20,504       20,482       ``make test-sparsity``
sparsity 95%, pair change share            0.17         0.133        ``make test-sparsity``
sparsity 95%, SPU utilization              0.697        0.637        ``make test-sparsity``
sparsity 99%, cycles                       20,452       20,417       ``make test-sparsity``
sparsity 99%, pair change share            0.42         0.319        ``make test-sparsity``
sparsity 99%, SPU utilization              0.587        0.488        ``make test-sparsity``
=========================================  ===========  ===========  ==========================

Adds per peak did not drop at any sparsity (0.473, 0.343, 0.174 and 0.035
after). The lower utilization at 95% and 99% is the same work done in fewer
busy cycles, and the SPUs now wait longer for window items instead (0.345
and 0.494 of their cycles), so the job hardly shortens.

The before figures are those of the design without the kept table entries,
as measured by the same targets. Three overlaps were left for later work.
The walker's table and header reads depend on the window and the kernel row
but not on the block, so they could start while the block is still on its
way and take the channels later in the header pipeline, which would shorten
the layer start. The decoder's end-of-pair entry could ride on the row's last
group if the stream FIFO took five entries per cycle. Pairs of the same
kernel row read the same packet headers again, which a header cache would
save at high sparsity.

im2col and mask filter
~~~~~~~~~~~~~~~~~~~~~~

``esn_im2col`` computes ``out_col = (x + pad - kc) >> (s - 1)`` and drops the
event if it is not a valid output column. The mask filter holds, for each of
the two tile slots, a 128-bit column bitmap and a base ordinal per tile row,
built from the mask entries (``mask_entry_t``, tile-local row and ordinal)
after a tile start clears the slot. An event at ``(row, col)`` hits when its
bitmap bit is set, and its ordinal is the row base plus the number of bits
set below ``col``. A miss drops the event. The bitmaps sit in a RAM that is
read one row per cycle, and the row read last is kept, so the three events
of a launch cycle are looked up together when they reach at most one new
row. Events that reach a second new row wait a cycle for its read, as does a
read of the row that the index build writes in the same cycle.

Accumulator
~~~~~~~~~~~

The accumulator keeps four context banks of 256 rows x 16 lanes x 24 bits,
each as four sub-banks of 64 rows (sub-bank = ordinal mod 4), and a lane-mask
store per tile slot written from the mask entries. Each cycle it issues one
bundle: at most four active columns in total and at most one event per
sub-bank. Each lane adds the weights of the event's active columns when the
lane is retained, and a lane whose mask bit is clear is neither read nor
written. The read-modify-write forwards results still in flight, and it does
not read an address that a write of the same cycle updates (the forwarded
value is used instead).

The issue stage (``esn_accum_issue``) holds an event queue of eight entries
and up to three weight sets, and builds each bundle from the first five queue
entries of the current pair, in queue order:

- An event is taken whole when its active columns fit beside those already
  taken.
- The first event that does not fit is split. Its lowest columns fill the
  bundle to four, and the entry stays queued with the columns not yet issued,
  so its tail leads a later bundle.
- An event whose sub-bank an earlier queued event holds is passed over, and
  it keeps its sub-bank from every later event. The hits of one psum row are
  therefore issued in queue order, and a split event's tail is always the next
  use of its row.
- A bundle never reaches past the entry that ends the pair. That entry is
  taken only after every earlier entry of the pair has left, and a split
  keeps the pair end on the tail, so the pair end, the move to the next weight
  set and the weight-set release all go with the pair's last columns.

For example, with queued events A (ordinal 5, three columns), B (ordinal 9,
two columns) and C (ordinal 6, one column), the bundle takes A whole. B is
passed over because A holds sub-bank 1, and C is taken, which makes four
columns. The next bundle starts with B. Had A carried five columns, the
bundle would have held its lowest four alone, and the next one would start
with A's last column, then B.

The sub-bank stays a function of the ordinal alone, because the commit unit
reads psum row ``ordinal`` of both SPUs. The lanes (``esn_accum_lanes``) take
a bundle one cycle later with its lane masks, read the psums, add the weights
in one stage and accumulate in the next, then write. A tail issued in the
cycle after its head reads a row that is still in flight and takes the
forwarded sum. The weight set of a pair is read by the adder trees two cycles
after its last bundle was issued, and only then is it released to the issue
stage.

The valid columns of the set that bundles issue from are kept in their own
flops (``head_col_valid_q``), loaded with the next set's columns in the cycle
the pair end leaves. The greedy choice then starts at a flop instead of behind
the weight-set select, which was the group's worst accumulator path.

At ``pair_end`` the accumulator moves to the next weight set. When a pair
with ``ctx_end`` has left the pipeline and every write of that context has
landed, it pulses ``done`` with the context slot.

After reset and after ``core_all_clear`` every bank is swept to zero
(``PsumSweepCycles``, all sub-banks in parallel) and ``sweep_busy`` stays
high meanwhile.

Commit read port: ``group_accum_commit`` reads one row of a context bank with
the given lane enables; the data appears ``PsumReadLatency`` (2) cycles
later, and the accumulator writes zero to the same lanes at least one cycle
after the read. The scheduler only commits a context that is no longer
accumulating, so the two never share a bank.

Scheduler and commit
--------------------

The scheduler allocates slots 0, 1, 2, 3, 0 ... in order. An allocation
waits for the next slot to be free and for every sweep to end. A slot's
tile slot is busy until the slot is freed. For each group the scheduler
offers the oldest slot that the group has not committed, once both of the
group's SPUs have reported ``done`` for it. The group commits it and pulses
``commit_done``. A slot is freed when all four groups have committed it. A
group whose block does not exist steps over the slot without an offer.

The group's commit unit reads, for each ordinal ``0 .. group_entries - 1``,
the mask entry from its own entry store and both SPUs' psum rows with the
entry's lanes, adds SPU 0 and SPU 1 with 24-bit saturation and hands one
``commit_row_t`` per cycle to the neuron unit.

Neuron unit and encoder
~~~~~~~~~~~~~~~~~~~~~~~

The neuron unit keeps membranes by ordinal in a 256 x 16 x 16-bit RAM and
applies the update of the interface specification. The multiply has its own stage, so a
row whose ordinal is still between read and write in the pipeline is held.
At the tile's first timestep the old membrane is taken as zero without a
read. At the last timestep it writes the final membranes when asked, and it
counts spikes per lane for the class counts, written at the end of the pass.

The fire stage's write enables come from flops of their own, loaded from
stage 2: the lane enables of the membrane store, and one copy of the final
membrane push per RAM slice of the writer's entry queue, plus one for its
pointers and one for the count. A single valid flop drove about 300 write
enables before, and nothing buffers that net before placement. The copies are
marked keep so that synthesis does not merge them. The group's membrane base
is also taken into a flop before it is added to the group offset, so the
address needs one more idle cycle after a layer's settings change.

Final membranes leave through ``esn_membrane_writer``. Each fired row of
the last timestep is queued with its address in a 32-entry RAM, and a row is
admitted only when the queue has room for it and every row ahead of it in the
pipeline. A write request covers consecutive queued entries up to the first
context end, so it asks only for data that is already there. This matters
because the DMA serves one write request at a time, and a request waiting for
rows that the commit cannot deliver while the encoder behind the neuron unit
is blocked on that same port would never finish. A run is requested once
eight entries are queued or a context end is among them, and it takes every
entry queued by then. While one group's run is written the other groups'
queues fill, so their next runs are longer and the DMA's idle cycle between
two requests is paid less often.

In the target layer's drain this is the limit that matters. The last context
of the last tile commits only after its last add, and its final membranes are
2,048 beats (four groups of 256 entries of two beats), written at one beat per
cycle at best. No output row of a context is final before the context's last
pair, because every pair walks every row of the tile. Longer runs took the
drain from 2,332 to 2,241 cycles in ``make tb-perf_target``, and most of what
is left above the 2,048 beats is the DMA's idle cycle per request, the first
burst's buffering before its ``AW`` and the last write response.

The membrane address needs no multiply in the row pipeline. The group's first
block address, ``membrane_base + g * membrane_ob_stride``, is registered while
the unit is idle, since the configuration changes only between layers. The
first row after a pass end (or after reset or a clear) takes that address
when its pass is 0 and otherwise adds ``4 * membrane_ob_stride`` to the
running block address. The charge stage then adds only the ordinal offset.

The row encoder works in two parts. The spike finder walks the row bitmap in
64-bit chunks, takes up to eight spikes per step in rank order and computes
each spike's gap to the previous spike of its channel. The coder turns gaps
into EXT runs and residuals, lays out and packs the codewords into beats, and
keeps the beat FIFO and the row records for the writer. A step starts only
when the coder has room for every step in flight.

The encoder collects each output row of the tile as a 16-channel bitmap and
writes one packet per row, empty rows included, into region ``(t, ob)``,
appending packets after the region's directory, and writes the row's
directory entry. It keeps one write offset per timestep for the pass.

DMA
---

Read clients request ``dma_req_t`` (address and any number of beats) and
must have room for all of the beats when they ask. The DMA cuts requests into
bursts of at most 16 beats that do not cross 4 KB, issues at most 16
(weights at most 12) and returns each client's beats in order, flagging the
last beat of its request. Bursts are granted one at a time. The descriptor,
row pointer, mask and window clients take turns and go ahead of the four
weight clients, which take turns among themselves. Those reads are few and
bounded, and the first pair of a layer waits on every one of them, whereas a
resident pass's weights (1,296 beats on the target layer) are needed only
pair by pair. Write clients request an address and length and then give
exactly that many data beats; the DMA issues ``AW`` when a burst's
data is buffered.

Flush
~~~~~

On an AXI error, a mask table error or an abort, the sequencer raises
``seq_dma_flush``, which like the clear comes from a flop loaded from the
sequencer's next state, since it gates every read return. The DMA stops accepting client requests and issuing
bursts, drops returning read data, completes the bursts already issued and
reports idle. A client request that waits when the flush begins stays up
until the clear, like any other offer. The sequencer's descriptor request is
one example: it can wait behind the directory prefetch when an ``ABORT``
arrives, and it is then kept through the flush although the state has left
``SeqDescReq``. In ``esn_sensor`` the flush also waits for a class word already
on the port to be taken. The sequencer then pulses ``core_all_clear``, every unit
returns to its reset state, and the error is reported two cycles later, while
the psum banks are still being swept.

Counters
--------

Each SPU reports per cycle the events its launch emitted (0 to 3), the
synaptic adds its accumulator performed (0 to 64), whether it holds an
unfinished pair, and stream errors. ``esn_regs`` sums them.

The sums and busy flags are registered once before they are added, so every
counter lags its source by the same two cycles. A 64-bit counter adds into
its low word and carries into the high word one cycle later. A ``LO`` read
latches the high word together with the pending carry, so the pair always
forms one value.

Binner register window
----------------------

``esn_regs`` and ``esn_core`` take a parameter ``HasBinner`` (0 by default).
With it set, the words from 0x100 to 0x17F are mapped and passed to the
binner through the ports below, ``IRQ_STATUS`` bits 4 to 6 are implemented,
and the binner can start chains.
With it clear the window is unmapped and the bits are reserved. ``esn_mem``
leaves the outputs open and ties the inputs to zero.

============================  ===  =====  ==========================================
Port of ``esn_core``          Dir  Width  Meaning
============================  ===  =====  ==========================================
``regs_bin_write_o``          out  1      pulse in the pready cycle of a whole-word
                                          write to the window
``regs_bin_index_o``          out  5      word index in the window (``paddr[6:2]``)
``regs_bin_write_index_o``    out  5      word index of the write, from a flop
``regs_bin_wdata_o``          out  32     write data
``bin_regs_rdata_i``          in   32     the word at ``regs_bin_index_o``,
                                          combinational, taken in the first access
                                          cycle
``bin_regs_class_i``          in   1      pulse that sets ``IRQ_STATUS.CLASS``
``bin_regs_start_valid_i``    in   1      the binner requests a chain start
``bin_regs_chain_base_i``     in   32     first descriptor of that chain
``regs_bin_start_ready_o``    out  1      the request is taken in this cycle (idle,
                                          and no APB ``START`` in the same cycle)
``bin_regs_result_i``         in   1      pulse that sets ``IRQ_STATUS.RESULT``, and
                                          ``OVERRUN`` when ``RESULT`` is set and not
                                          cleared in the same cycle
``regs_bin_chain_start_o``    out  1      a chain starts (APB or binner)
``regs_bin_chain_end_o``      out  1      ``DONE``, ``ERROR`` or ``ABORTED`` is set
``regs_bin_result_o``         out  ..     ``chain_result_t``, the values the
                                          registers take at the end of this cycle
============================  ===  =====  ==========================================

A binner write is decoded in the first access cycle, like the register file's
own writes. In its pready cycle only ``psel``, ``penable`` and ``pwrite``
reach the write pulse, and the binner takes the word from
``regs_bin_write_index_o``, the flopped write word. Reads keep the
combinational ``regs_bin_index_o``, because their data are taken in the first
cycle. We do this because the enable edge of ``BIN_CTRL`` clears the binner's
counters and restarts its intake and scan in the pready cycle. For the same
reason ``BIN_STARTS`` takes its step from a flop, one cycle after
``regs_bin_start_ready_o``. That pulse depends on an APB ``START`` in its
pready cycle, and the binner, mapped on its own, had it at the carry-in of the
counter's ripple, behind 15 OR gates.

The result values are the next-state values of the live registers, so a
chain end that also counts a layer or sets the error code hands over the new
value. For each 64-bit counter the low word is ``LO + step``, where ``step`` is
the registered step that has not landed yet, plus one for ``CYCLES`` when the
end cycle itself is busy. The high word takes ``HI`` plus the pending carry,
or that plus one when the low word wraps, chosen by the low word's carry so
that no second adder follows the first. The event and add steps of the end
cycle itself are not added. A chain ends after its last write response, after a
descriptor failure or two cycles after the clear of a flush, and no SPU
launches an event then, so those steps are zero.

Event binner
------------

The binner sits beside the core in ``esn_sensor``. It sees the core through
the register window, a chain start request, a few chain events, one DMA write
client (``WrBinner``, the last write client) and the descriptor read client,
which it borrows for the class counts. In ``esn_mem`` all of these are tied
off and ``esn_seq`` runs with ``ClassStream = 0``.

==============================  ===  ================================================
Signal (``esn_core``)           Dir  Meaning
==============================  ===  ================================================
``regs_bin_write_o``            out  APB write to 0x100..0x17F, with index and data
``bin_regs_rdata_i``            in   read data of the indexed word
``bin_regs_start_valid_i``      in   start request, with ``bin_regs_chain_base_i``
``regs_bin_start_ready_o``      out  request taken (idle, no APB ``START`` that cycle)
``seq_bin_first_layer_done_o``  out  first layer of the running chain completed
``seq_bin_stop_o``              out  chain stopped with an error or abort
``seq_bin_flushing_o``          out  ``STATUS.FLUSHING``
``core_bin_clear_o``            out  ``core_all_clear``, the end of a flush
``seq_bin_class_start_o``       out  chain done, class frame wanted (base, ``C_out``)
``bin_seq_class_done_i``        in   last class word taken, sets ``DONE`` and ``CLASS``
``bin_seq_class_held_i``        in   a class word is on the port, a flush waits for it
``dma_bin_write_done_o``        out  response to the last burst of a binner request
``dma_bin_read_error_o``        out  the DMA took its first error response last cycle
==============================  ===  ================================================

Intake and windows
~~~~~~~~~~~~~~~~~~

Words go into a two-entry ``esn_fifo``, so ``tready`` comes from its count. The
head word is judged in one cycle against the window start ``s`` and the
window end ``e = s + L``: ``ts - s`` negative (bit 31 set) is backwards, and
``ts - e`` non-negative is past the end. Both are single 32-bit subtracts and
need no compare against ``L``, because ``L`` is below 2^31. A close moves
``s`` to ``e`` and ``e`` to ``e + L``, which is kept in its own register and
summed again in the cycle after the close. That cycle is therefore a settle
cycle in which no word is judged, so a far jump closes one window every two
cycles. An open sums ``ts + L`` and ``ts + 2L`` side by side, so the word
behind the opening one is judged in the next cycle, and every word that
closes nothing is binned in the cycle after it reaches the head of the queue.
The idle timeout's closing cycle counts from that binning cycle. ``HELD`` is
registered after the close decision, which comes after the 32-bit subtract.

A binned event leaves as a registered bit write (bitmap, row, polarity,
column) and reaches the RAM one cycle after it was judged. The idle counter
compares against ``BIN_IDLE - 1``, which is registered while the binner is
disabled, the only time the setting can change.

Bitmaps and scan
~~~~~~~~~~~~~~~~

Each bitmap is an ``esn_ram_1r1w`` of 128 rows by 256 one-bit slices,
polarity 0 in bits [127:0] and polarity 1 above. An event writes its one bit
with no read. Three writers share the write port of a bitmap, and they never
meet: the sweep (both bitmaps, every slice, one row per cycle), the scan's
clear and the event writes. Events only go to the bitmap of the open window,
which the scan never owns, and the sweep waits for a scan's reads to end,
counting the two region cycles before its first read. An event writes its own
one-hot bit as data, with the same bit as mask. A single data bit shared by
all 256 slices would be one net driving every macro data pin, and
``make synth-esn_binner`` measured that net at -585 ps of slack at the slow
corner.

A scan starts on the oldest closed bitmap when its set is not full. It
loads its own copy of the height, the code width, the last timestep, the
set base and ``BIN_T_STRIDE`` in its start cycle, and reads only that copy.
The settings registers take writes as soon as ``ENABLE`` is clear, while a
scan begun before the disable still runs, and a live height would let its
row counters run past the region. The region address takes two cycles
(``t * BIN_T_STRIDE``, then the set base).
Rows are read one ahead into a two-row buffer and each row is cleared in the
cycle after its read, so a row is never read and written in one cycle. The
bitmap is released as soon as its last row is cleared.

Rows go to the group's ``esn_gap_row_encoder`` at stride 128 (channel ``c``
at bit ``128 * c``), with the 64-bit chunk flags computed when the row enters
the buffer. ``esn_gap_writer`` writes packets and directory as for an output
region, with the rows handed over in contexts of 32, because its directory
store holds one context. The ``T``-th scan of a set waits until the binner's
own writes have all been answered. The binner counts its requests and the
DMA reports the response to the last burst of each of them, so the wait does
not depend on the core's traffic. Scans write whether or not a chain runs. An
error response to a scan's write stops a running chain like any other, and
because scans also write while no chain runs, the sequencer starts a flush
from idle when the DMA reports an error then, so that the error is reported
and the DMA's first-error latch is cleared. An error pulse in the report
cycle, or in the cycle before it after a flush's clear, belongs to no chain.
The sequencer keeps it (``late_error_q``) and starts that flush from idle in
the next cycle, because the DMA reports nothing more until a clear.

The binner's row encoder is the group's ``esn_gap_row_encoder`` with
``NumChannels = 2``, which makes its bitmap 256 bits (four 64-bit chunks), its
channel index one bit wide and its per-channel counts two. The writer still
takes sixteen counts for the packet header, and channels 2 to 15 are tied to
zero.

Sets and chain starts
~~~~~~~~~~~~~~~~~~~~~

Each set has a full flag and a pending request. Requests are served from a
pointer that flips on every start. Sets fill in turn, so this is fill order.
The started set is remembered and released on the first layer's end or on a
stop. A start is offered to ``esn_regs``, which takes it like a ``START``
(same clears) when the core is idle and no APB ``START`` is accepted in the
same cycle.

Class frame
~~~~~~~~~~~

With ``ClassStream`` set, the sequencer keeps the latest classifier layer's
``count_base`` and ``C_out``. When the last layer ends (all writes answered)
it pulses ``seq_bin_class_start`` and waits in ``SeqClass`` with ``BUSY``
high. The class unit reads the counts in requests of up to four beats into
an eight-beat queue, reserving room for every beat it asks for, and loads one
word per cycle into the output register. When the word with ``tlast`` is
taken, ``bin_seq_class_done`` ends the chain. A flush stops the requests and
the queue, but not a word already on the port. An error response on a count
beat must not reach the port either, but the flush starts several cycles
after the beat. The DMA reports the error in the cycle after the beat
(``dma_bin_read_error_o``, its first-error pulse), and a beat pushed into the
queue reaches its head no earlier than that cycle. From the pulse on, the unit
loads no further word and makes no further request until the flush clears
the frame, so no word of the errored beat or of a later beat is sent. A
request already offered at the pulse stays up until the DMA takes it or the
flush drops it, like any other offer. It issues no AR, because the flush is
up from the cycle after the pulse. The core holds the
sequencer's flush until that word is taken (``bin_seq_class_held``), because
the consumer sees the interrupt as the end of a frame that has no ``tlast``.

Chain results
~~~~~~~~~~~~~

``regs_bin_chain_end_o`` pulses in the last busy cycle, one cycle before
``DONE`` or ``ERROR`` first reads as set, and that later cycle is the one the
interface calls the chain end. ``esn_binner_results`` therefore stages
``regs_bin_result_o`` in the pulse cycle and loads its copy, counts the end and
pulses ``bin_regs_result_i`` in the next one. A ``RESULT`` clear written in that
cycle then meets the end as the interface requires, and a read whose first
access cycle is the end cycle still returns the previous result. A binner start
can be taken in the end cycle itself, but the staged values are already
final, so its clears do not reach the copy.

The unit remembers at each chain start whether the binner's request was taken
and which set it served, and it forgets that at the chain end. A flush of the
binner's scan from idle, which no start precedes, therefore ends with
``BINNER`` clear, and the staged ``LAYERS_DONE`` is forced to zero for it,
because the live register still holds the count of the chain before. The
other fields are copied as the live registers hold them. ``CLASS`` is the
class unit's frame end in the pulse cycle with no error code. The window's
upper half (index bit 4) selects this block's read data and writes, and the
lower half goes to ``esn_binner_regs``.

Synthesis and layout
--------------------

The OpenROAD flow in ``syn/`` synthesizes a unit flat. A group and the tops
are too large for that, because the technology mapping of one flat netlist of
a few million cells does not finish in useful time, so ``esn_group``,
``esn_core``, ``esn_mem`` and ``esn_sensor`` are synthesized hierarchically.
``syn/canonicalize.tcl`` marks the units that keep their own module (the
SPU and its fetch parts, the gap decoder, launch, im2col, mask filter and
accumulator, the commit, neuron and encoder units and the core's control
units), and the frontend's instance caching lets every instance with the same
parameters share one module. The 64 gap decoders are therefore mapped once.
The group and SPU numbers reach ``esn_group``, ``esn_spu``, ``esn_fetch``,
``esn_fetch_pair``, ``esn_commit`` and ``esn_neuron`` as input ports
(``group_index_i``, ``spu_index_i``) tied to constants at the instance, not
as parameters, so all four groups and all eight SPUs share one module each.
The numbers only select data (a context's group fields, the SPU's kernel
position parity, the output block and the group's membrane offset), which
costs a few multiplexers per instance. ``esn_wfetch`` still takes its group as
a parameter and is mapped four times. The timing step reads the netlist flat,
so every path between units is timed like any other, and it groups the
failing endpoints by the units that hold their start and end points.

Mapping each unit on its own costs time on nets of large fanout. ABC takes
every input and flop output of the module it maps as arriving at the clock
edge, and it buffers a net of large fanout as a chain of small buffers
without knowing which loads are late. A flat run maps the whole path at once.
The loop from a decoder's stream FIFO through the launch back to the
decoder's pop crosses two kept modules on such nets. In
``make timing-model-esn_group`` it failed by 55 ps, because ``out_count_q``
reached the compare for the head valids through four buffers (about 210 ps)
and ``pop_i`` reached the FIFO's entry selects through six more (about
330 ps), while the flat ``esn_spu`` run had met it. With the head valids in
flops of their own, ``make synth-esn_spu SYNTH_HIERARCHICAL=1`` (the SPU
mapped unit by unit, as in the group) has no failing endpoint in the decoder
or the launch. The loop's worst path there, from a head entry (``out_q``) of
one decoder through the launch to the entries of another, has +264 ps, and
``make timing-model-esn_group`` on this design has no failing endpoint
(+80 ps, 805,800 cells).

``esn_sensor`` carries the same four groups as ``esn_mem``, so its run does
not map them again. ``make synth-esn_sensor`` first brings the ``esn_mem``
netlist up to date, then synthesizes ``esn_sensor`` with ``esn_group`` as a
black box, and ``syn/assemble.py`` copies the group module and every module
below it from the ``esn_mem`` netlist into the result. The script fails
unless the source holds exactly one group module and every black box is
filled, and it counts the assembled cells and macros for the timing step,
which checks them against the netlist it reads. The assembled netlist is then
timed flat, with the paths between the binner, the core and the groups.

A top has about 3.4 million cells, and timing it flat takes more memory than
the synthesis. Loading the ``esn_mem`` netlist into OpenROAD takes 8 GB, the
driver sizing with both corners grew past 16 GB, and a setup run at WC alone
with the drivers as synthesized (``CORNERS=WC ESN_TIMING_REPAIR=0``) passed
12 GB. ``syn/timing.tcl`` therefore times setup and hold in separate runs when
``CORNERS`` names one corner, and a top needs a machine with more than 16 GB free
for its timing step.

With the groups as timing models (``make timing-esn_mem``) the top's own
logic is about 221,000 cells, and its timing step sizes the drivers at both
corners within 1.5 GB. Before placement the resizer only resizes cells and
inserts no buffers, so a net with a large load keeps one driver. In the model
a group's input pin carries the capacitance of everything it drives inside
the group. ``wfetch_spu_write_valid_i`` reaches the write mask of every
W-Buffer RAM tile of its SPU and shows 3.2 pF, and ``mbuf_group_entry_valid_i``
shows 0.58 pF. A flop in the core that drives such a pin, or a gate that drives
the write mask of a large RAM of the core directly, therefore shows the full
slew of that load.

The reset is the exception that the timing step buffers itself. Below the
tops ``rst_ni`` is the output of ``u_sync_reset.sync_q[1]``, so
``syn/constraint.sdc`` gives it the input delays of every other input in every
block but ``esn_mem`` and ``esn_sensor``. It tells a top by ``DESIGN_NAME``,
which every OpenROAD step reads the SDC with (Yosys takes only the clock
period from it). A top's ``rst_ni`` port drives only the synchronizer's two
flops and has a false path, and ``syn/timing.tcl`` fails if the port reaches
any other pin. OpenSTA puts the recovery and removal checks in a path group of
their own (``asynchronous``), which the script reports on separate lines and
leaves out of the setup and hold figures. Before the sizing the script splits
every net that drives the reset or set pins of ``DFFASRHQNx1`` flops into a
tree of ``BUFx4`` cells with at most 16 loads each, leaving tie nets alone,
and a unit's reset port first gets a buffer, because a net driven by an ideal
port has no delay at all. In ``esn_group`` the tree has 592 buffers in four
levels and the worst recovery path spends 196 ps from the port to the flop.
The resizer's own pre-placement buffering (``repair_design -pre_placement``)
also builds such a tree, but it buffers every other net of large fanout by
gain as well. In the group that put buffers on the accumulator's critical
paths and cost 179 ps of setup slack, so it is not used.

The group's model has no arc called recovery or removal. The model writer
turns them into a rising setup arc and a rising hold arc of ``rst_ni`` against
``clk_i``, which include the group's tree, for example 193 ps and -120 ps at
WC. With the boundary's input delays these give back the group's own worst
recovery slack (+1,071 ps) and removal slack (+33 ps). In a whole-top run the
paths from ``sync_q[1]`` into the four groups' ``rst_ni`` pins therefore fall
in the clock's path group and count in its setup and hold figures, and the
script reports them on a line of their own as well.

The flow refuses an array over 4,096 bits that is not a RAM wrapper. Two
arrays exceed that and are not RAMs: the S-Buffer loader's double buffer of
run state (2 x 2,592 bits) and the ring's per-bank write queues (8 x 552
bits). The same script maps every array of at most eight entries that is over
the limit to flops before the check, since the smallest macro has 32 words.

``make pnr`` lays out every unit, and ``make pnr-<block>`` one of them, from
the same configuration and constraints. The minimum input delay of 20 ps is
taken from the ideal clock edge, while the flops see the propagated clock, so
every port that feeds a flop directly needs hold buffers at both corners.
``syn/hold_repair.tcl`` lets the hold repair after clock tree synthesis and
after global routing use the library's hold buffers, which the platform
otherwise keeps out, and raises the resizer's limit on added buffers (20% of
the instances by default) to 100%. ``syn/corners.tcl`` reports the setup and
hold slack at each corner with the extracted parasitics, over every path
group, and the count of unrouted nets, and ``syn/pnr_report.py`` prints the
block's figures from the flow's reports and fails on a missing report, on
negative slack at either corner, on an unrouted net or on a routing
violation.
