Espanola-SNN microarchitecture
==============================

This document explains how the block is built, for designers who work on its
units. What software and the testbench see is in ``interface.rst``. Types,
widths and limits named here are those of ``esn_pkg``.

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
       esn_mbuf                    tile mask loader
       esn_wfetch x4               per-group weight fetch
       esn_group x4
         esn_spu x2
           esn_fetch               pair walker, W-Buffer, S-Buffer fetch, decoders
           esn_launch              8-way aligned merge, three events per cycle
           esn_im2col x3           output column and validity
           esn_mask_filter         mask index lookup, entry ordinal
           esn_accum               bundles, adder trees, psum banks
         esn_commit                ordered reduction of both SPUs
         esn_neuron                LIF update, membranes, spike counts
         esn_gap_encoder           output packets and directory
     esn_binner                    (esn_sensor only)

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
a column. A psum sub-bank, for example, is eight ``fakeregfile_64x64`` with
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

``seq_all_cfg`` carries the decoded descriptor and is stable while a layer
runs. ``sched_all_ctx`` is the table of the four context slots.
``core_all_clear`` is a one-cycle pulse from the sequencer that returns every
unit's control state to its reset value (it ends a flush). Units must treat
it exactly like a reset of their control flops; RAM contents are left alone.

Work decomposition
------------------

A layer runs in passes of up to four output blocks; group ``g`` takes block
``4 * pass + g`` when it exists (``group_exists``). Each pass is cut into
tiles as ``interface.rst`` states, and each tile runs ``T`` contexts, one per
timestep.

Contexts are allocated in *batches* of up to two consecutive timesteps of one
tile (``BatchContexts``). Inside a batch the work is ordered input block
first, then context: for each ``ib``, one *window item* per context of the
batch. Window items are loaded into the S-Buffer in exactly this order and
every SPU walks them in the same order. We chose this order because a
streamed weight block can then run over every context of the batch while its
input windows are all in the ring, so a streamed block is fetched once per
batch. With four slots, one batch commits while the next computes.

An item carries three flags. ``last_ib`` marks the context's last item.
``release_ib`` marks the last item of its ``ib`` in the batch.
``release_all`` marks the last item of the pass.

Pairs and the W-Buffer
~~~~~~~~~~~~~~~~~~~~~~

Within a context a group's work is the list of pairs ``j = ib * k^2 + pp`` for
every ``ib`` and kernel position ``pp``. SPU ``j mod 2`` runs pair ``j``, so
an SPU runs the pairs of its parity in every item. Pair ``j`` uses W-Buffer
slot ``(j >> 1) mod 64`` of that SPU.

A layer is *resident* when ``n_ib * k^2 <= 128`` (``weights_resident``): the
sequencer sends each existing group one weight command for the whole pass at
its start, and the blocks stay until the SPU releases them all at the item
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
in flight. At most 12 weight reads are outstanding.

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
whole window is in the ring. The loader waits for free ring space for the
whole window before it requests any packet.

Each SPU reads items from its own pointer into a 16-entry item queue and
acknowledges each once it no longer reads the window. A window and its ring
space are freed when all eight SPUs have acknowledged it. SPU reads are
granted by round robin and normally win over loader writes on a bank. Each
bank has a two-entry write queue, and when it is full the loader write wins,
because the DMA cannot hold read data back. Read data returns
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
reads its beats itself later, so a full decoder never stops the others. The
fetch unit works on one item at a time and acknowledges it before it takes
the next.

Each of the eight gap decoders turns its channel's codewords into positions
``{row = r, col = x}``, several codewords per cycle, and keeps them in a FIFO
whose first three entries are visible to the launch. A decoder drops a
column that cannot reach a valid output column for the pair's kernel column
``kc``: it keeps ``x`` only when ``x + pad - kc >= 0``, is even for stride 2,
and ``(x + pad - kc) >> (s - 1) < W_out``. A spike at ``x >= W_in`` is
dropped with the rest of that channel's row and reported as a stream error.
At the end of the pair every decoder pushes an ``end_of_pair`` entry. A
column that is absent in the block header gives an empty stream.

Per pair, the fetch unit also pushes one ``pair_tag_t`` to the launch and one
``pair_weights_t`` (the eight weight beats and the column valid bits) to the
accumulator. After a context's last item it pushes a null pair: empty
streams, ``ctx_end`` set in the tag and no valid columns.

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

im2col and mask filter
~~~~~~~~~~~~~~~~~~~~~~

``esn_im2col`` computes ``out_col = (x + pad - kc) >> (s - 1)`` and drops the
event if it is not a valid output column. The mask filter holds, for each of
the two tile slots, a 128-bit column bitmap and a base ordinal per tile row,
built from the mask entries (``mask_entry_t``, tile-local row and ordinal)
after a tile start clears the slot. An event at ``(row, col)`` hits when its
bitmap bit is set, and its ordinal is the row base plus the number of bits
set below ``col``. A miss drops the event.

Accumulator
~~~~~~~~~~~

The accumulator keeps four context banks of 256 rows x 16 lanes x 24 bits,
each as four sub-banks of 64 rows (sub-bank = ordinal mod 4), and a lane-mask
store per tile slot written from the mask entries. It issues bundles of up to
three events per cycle in order, whose columns total at most four and whose
ordinals lie in different sub-banks. An event with more than four columns
is issued alone over two beats. Each lane adds the weights of the event's
active columns when the lane is retained, and a lane whose mask bit is clear
is neither read nor written. The read-modify-write forwards results still in
flight, and it does not read an address that a write of the same cycle
updates (the forwarded value is used instead).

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
group whose block does not exist commits at once.

The group's commit unit reads, for each ordinal ``0 .. group_entries - 1``,
the mask entry from its own entry store and both SPUs' psum rows with the
entry's lanes, adds SPU 0 and SPU 1 with 24-bit saturation and hands one
``commit_row_t`` per cycle to the neuron unit.

Neuron unit and encoder
~~~~~~~~~~~~~~~~~~~~~~~

The neuron unit keeps membranes by ordinal in a 256 x 16 x 16-bit RAM and
applies the update of ``interface.rst``. The multiply has its own stage, so a
row whose ordinal is still between read and write in the pipeline is held.
At the tile's first timestep the old membrane is taken as zero without a
read. At the last timestep it writes the final membranes when asked, and it
counts spikes per lane for the class counts, written at the end of the pass.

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
last beat of its request. Write clients request an address and length and
then give exactly that many data beats; the DMA issues ``AW`` when a burst's
data is buffered.

Flush
~~~~~

On an AXI error, a mask table error or an abort, the sequencer raises
``seq_dma_flush``. The DMA stops accepting client requests and issuing
bursts, drops returning read data, completes the bursts already issued and
reports idle. The sequencer then pulses ``core_all_clear``, every unit returns
to its reset state, the psum banks are swept, and the error is reported.

Counters
--------

Each SPU reports per cycle the events its launch emitted (0 to 3), the
synaptic adds its accumulator performed (0 to 64), whether it holds an
unfinished pair, and stream errors. ``esn_regs`` sums them.
