Espanola-SNN interface specification
====================================

Espanola-SNN runs one convolutional spiking layer at a time from memory to
memory. Software writes a chain of layer descriptors, the weights, the neuron
masks and the first layer's input spikes to DRAM, writes the address of the
first descriptor to ``CHAIN_BASE`` and sets ``CTRL.START``. The block walks
the chain and writes each layer's output spikes back in the format it reads,
so layer *L*'s output regions can be layer *L+1*'s input regions. The
``esn_sensor`` top adds an event binner that builds the first layer's input
from an address-event stream and returns class spike counts on a second
stream.

This document is everything seen at the ports, in memory and in the
registers. It is written so that a reference model and a testbench can be
built from it alone.

Clock and reset
---------------

There is one clock, ``clk_i`` (533 MHz target), and one active-low
asynchronous reset, ``rst_ni``. Deassertion is synchronized inside the block
by a two-flop synchronizer, so the block leaves reset on the second rising
edge after ``rst_ni`` rises. Nothing inside relies on initial values and no
RAM content is assumed to be zero.

While the block is in reset every port refuses transfers:

============================  =================================================
Port                          Level during reset
============================  =================================================
AXI ``awvalid``, ``wvalid``,  low
``arvalid``
AXI ``bready``, ``rready``    low
APB ``pready``                low
``s_axis_aer_tready``         low (``esn_sensor``)
``m_axis_cls_tvalid``         low (``esn_sensor``)
``irq_o``                     low
============================  =================================================

A reset clears every register to its reset value and abandons any layer,
burst or stream word in progress. The AXI slave must be reset together with
the block, because a burst that was cut short is never completed. After
reset the block sweeps its partial-sum memories to zero (64 cycles) and the
binner sweeps both bitmaps together, one row per cycle (128 cycles).
``BIN_STATUS.SWEEPING`` reads as set in the first 129 cycles after reset.
Neither sweep delays register access. Descriptor and table reads may begin during the sweep, and
computation waits for its end.

The first cycle after reset is the one that begins at the second rising edge
after ``rst_ni`` rises. Either APB phase may fall in it. A transfer whose
setup phase is there completes with the usual wait state, and so does a
transfer whose access phase begins there with its setup phase in the last
cycle of reset. A transfer whose access phase begins earlier is held with
``pready`` low and completes in the second cycle after reset. A ``START``
written in the first cycle after reset is accepted.

Ports
-----

All ports are synchronous to ``clk_i``.

Common ports (``esn_mem`` and ``esn_sensor``)

=====================  ===  =====  ==============================================
Name                   Dir  Width  Meaning
=====================  ===  =====  ==============================================
``clk_i``              in   1      clock
``rst_ni``             in   1      asynchronous reset, active low
``irq_o``              out  1      level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
``apb_psel_i``         in   1      APB select
``apb_penable_i``      in   1      APB enable
``apb_pwrite_i``       in   1      APB write
``apb_paddr_i``        in   12     byte address, bits [1:0] ignored
``apb_pwdata_i``       in   32     write data
``apb_pstrb_i``        in   4      write strobes, only ``4'hF`` is accepted
``apb_pready_o``       out  1      ready
``apb_prdata_o``       out  32     read data
``apb_pslverr_o``      out  1      error (unmapped address, partial write)
``m_axi_arid_o``       out  4      always 0
``m_axi_araddr_o``     out  32     byte address, 16-byte aligned
``m_axi_arlen_o``      out  8      beats minus one, at most 15
``m_axi_arsize_o``     out  3      always 4 (16 bytes)
``m_axi_arburst_o``    out  2      always INCR
``m_axi_arvalid_o``    out  1
``m_axi_arready_i``    in   1
``m_axi_rid_i``        in   4      ignored
``m_axi_rdata_i``      in   128
``m_axi_rresp_i``      in   2      SLVERR and DECERR are errors
``m_axi_rlast_i``      in   1      ignored, bursts are counted from ``arlen``
``m_axi_rvalid_i``     in   1
``m_axi_rready_o``     out  1
``m_axi_awid_o``       out  4      always 0
``m_axi_awaddr_o``     out  32     byte address, 16-byte aligned
``m_axi_awlen_o``      out  8      beats minus one, at most 15
``m_axi_awsize_o``     out  3      always 4
``m_axi_awburst_o``    out  2      always INCR
``m_axi_awvalid_o``    out  1
``m_axi_awready_i``    in   1
``m_axi_wdata_o``      out  128
``m_axi_wstrb_o``      out  16     all ones except on row directory beats
``m_axi_wlast_o``      out  1
``m_axi_wvalid_o``     out  1
``m_axi_wready_i``     in   1
``m_axi_bid_i``        in   4      ignored
``m_axi_bresp_i``      in   2      SLVERR and DECERR are errors
``m_axi_bvalid_i``     in   1
``m_axi_bready_o``     out  1
=====================  ===  =====  ==============================================

The AXI master uses one ID and expects read data in request order. No burst
crosses a 4 KB boundary. Up to 16 read bursts and 16 write bursts are
outstanding. ``AW`` is
issued only once the burst's write data is buffered, and ``W`` may lead
``AW``. APB transfers take one wait state (``pready`` is high in the second
access cycle).

Ports added by ``esn_sensor``

=========================  ===  =====  ==========================================
Name                       Dir  Width  Meaning
=========================  ===  =====  ==========================================
``s_axis_aer_tdata_i``     in   64     address-event word
``s_axis_aer_tvalid_i``    in   1
``s_axis_aer_tready_o``    out  1
``m_axis_cls_tdata_o``     out  32     class count word
``m_axis_cls_tlast_o``     out  1      last class of an inference
``m_axis_cls_tvalid_o``    out  1
``m_axis_cls_tready_i``    in   1
=========================  ===  =====  ==========================================

Layer computation
-----------------

A layer has an input map of ``C_in`` channels of ``H_in`` x ``W_in`` binary
spikes per timestep and produces ``C_out`` channels of ``H_out`` x ``W_out``
output spikes per timestep, for ``T`` timesteps. With kernel ``k``, stride
``s`` and zero padding ``p``::

    H_out = ((H_in + 2p - k) >> (s - 1)) + 1
    W_out = ((W_in + 2p - k) >> (s - 1)) + 1

For a retained output neuron (channel ``o``, position ``(y, x)``) the input
current at timestep ``t`` is::

    I = sum over c, ky, kx of  w[o][c][ky][kx] * S_t[c][y*s - p + ky][x*s - p + kx]

where spikes outside the map are zero and ``w`` is the 2:4 sparse int8 weight
(zero where not retained). ``I`` is accumulated in two partial sums that are
each saturated to 24-bit signed, then added with 24-bit saturation. Legal
layers never reach the saturation bound (256 retained channels x 49 kernel
positions x 128 is below 2^23), so the result equals the exact sum.

Neuron update
~~~~~~~~~~~~~

Membranes are 16-bit signed. ``leak`` is an unsigned 8-bit fraction
(``leak / 256``) and ``threshold`` a signed 16-bit value between 1 and
32767. For each retained neuron and timestep, in timestep order::

    v0    = 0 at t = 0, else the membrane left by t - 1
    m     = (v0 * leak) >>> 8          -- 24-bit signed product, arithmetic shift (floor)
    i16   = sat16(I)                   -- clamp to [-32768, 32767]
    v     = sat16(m + i16)
    spike = (v >= threshold)           -- signed compare
    v'    = spike ? (reset_subtract ? v - threshold : 0) : v

``v'`` is the membrane carried to ``t + 1``. Because ``threshold >= 1`` and
``v >= threshold`` when subtracting, ``v - threshold`` never overflows. A
pruned neuron (mask lane clear, or channel ``o >= C_out``) never spikes and
has no membrane.

Memory formats
--------------

All structures are little-endian and 16-byte aligned and are read and written
as 128-bit beats. Byte addresses are 32 bits. A *beat offset* is counted in
16-byte units.

Descriptor
~~~~~~~~~~

A descriptor is 32 words (128 bytes, 8 beats) at a 16-byte aligned address.
Reserved bits must be written as zero and are ignored.

====  =======  ======================  ============================================
Word  Bits     Field                   Range
====  =======  ======================  ============================================
0     7:0      ``in_height``           1 to 128
0     15:8     ``in_width``            1 to 128
0     25:16    ``in_channels``         1 to 512
1     9:0      ``out_channels``        1 to 512
1     13:10    ``kernel``              1, 3, 5 or 7
1     15:14    ``stride``              1 or 2
1     18:16    ``pad``                 0 to (kernel - 1) / 2
1     24:19    ``timesteps``           1 to 32
2     3:0      ``in_code_width``       3 to 8
2     7:4      ``out_code_width``      3 to 8
2     15:8     ``leak``                0 to 255
2     31:16    ``threshold``           1 to 32767
3     0        ``reset_subtract``      1: subtract threshold, 0: reset to zero
3     1        ``write_membranes``     write final membranes
3     2        ``classifier``          write (and stream) class spike counts
3     3        ``last``                end of chain after this layer
4     31:0     ``in_base``             input region of (t = 0, ib = 0)
5     31:0     ``in_t_stride``         bytes between timesteps
6     31:0     ``in_ib_stride``        bytes between input blocks
7     31:0     ``out_base``            output region of (t = 0, ob = 0)
8     31:0     ``out_t_stride``        bytes between timesteps
9     31:0     ``out_ob_stride``       bytes between output blocks
10    31:0     ``weight_base``         first weight block
11    31:0     ``mask_base``           mask entries of ob = 0
12    31:0     ``mask_ob_stride``      bytes between output blocks
13    31:0     ``rowptr_base``         row pointer table of ob = 0
14    31:0     ``membrane_base``       final membranes of ob = 0
15    31:0     ``membrane_ob_stride``  bytes between output blocks
16    31:0     ``count_base``          class spike counts
17    31:0     ``next``                next descriptor (ignored when ``last``)
====  =======  ======================  ============================================

Every address and stride must be a multiple of 16. The descriptor is checked
before the layer makes any other access. A field outside its range, a
consistency failure (``H_in + 2p < k``, ``W_in + 2p < k``, ``H_out`` or
``W_out`` above 128) or a misaligned address stops the chain with the error
code of the table below and no data access for that layer. When several
checks fail, the lowest code is reported. Every address and stride is
checked whether or not the layer uses it, except ``next`` when ``last`` is
set. Input blocks are
``ib = 0 .. n_ib - 1`` with ``n_ib = ceil(C_in / 16)``, output blocks
``ob = 0 .. n_ob - 1`` with ``n_ob = ceil(C_out / 16)``.

Spike regions
~~~~~~~~~~~~~

The spikes of one timestep ``t`` and one block of 16 channels live in one
region. Input region ``(t, ib)`` starts at
``in_base + t * in_t_stride + ib * in_ib_stride`` and output region
``(t, ob)`` at ``out_base + t * out_t_stride + ob * out_ob_stride``.

A region starts with the row directory, ``D = ceil(H / 4)`` beats holding one
32-bit entry per row (four per beat, row 0 in bits [31:0]). An entry holds
the row packet's beat offset from the region start in bits [23:0] and its
length in beats in bits [31:24]. Packets follow the directory. The block writes
the entries past the last row in the directory's last beat as zero. It writes
the directory in pieces, after the rows of each tile (after every 32 rows for
the binner), and each piece carries byte strobes for its own entries only, so
a beat shared by two pieces is written once for each. Packet beats are
written with every strobe set.

A row packet is a header beat holding sixteen 8-bit codeword counts (byte
``c`` for channel ``c`` of the block) followed by the codewords of channel 0,
then channel 1 and so on, as one continuous little-endian bit string of
``w``-bit codewords (the first codeword in bits ``[w-1:0]`` of the first data
beat), padded with zeros to a whole beat. A packet therefore has
``1 + ceil(w * sum(counts) / 128)`` beats. Its bound is
``L_max = 1 + ceil(16 * W * w / 128)``.

A channel's codewords gap-code the columns of its spikes in that row. A
decoder starts at column ``x = 0``. A codeword ``g < 2^w - 1`` puts a spike at
column ``x + g`` and moves ``x`` to ``x + g + 1``. The all-ones codeword
(EXT) moves ``x`` by ``2^w - 1`` and makes no spike. For example, with
``w = 3`` the spikes at columns 2, 3 and 12 are coded 2, 0, 7, 1. EXT
codewords may run past the end of the row; they make no spike. A spike whose
column would be ``W`` or more is a malformed stream.

The encoder writes exactly one packet per output row, empty rows included
(one header beat of zero counts), packed in row order directly after the
directory, so row 0's packet is at offset ``D``. It emits ``EXT`` codewords
only as needed for a gap (``floor(g / (2^w - 1))`` of them before the
residual codeword) and never writes one after the last spike, so a count
never exceeds ``W``. Channels at or above ``C_out`` in the last output block
have a count of zero. An output region takes at most ``D + H * L_max`` beats.
The block writes only its directory and its packets. Output regions of one
layer must not overlap.

Input checks
~~~~~~~~~~~~

Rows are loaded in windows of consecutive rows (see tiling). Each time a row
is loaded it is checked, and a row that fails is taken as empty (no spikes),
``STATUS.STREAM_ERR`` and ``IRQ_STATUS.STREAM`` are set and
``MALFORMED_ROWS`` counts one. The layer continues. A row fails when

* its length is 0 or above ``L_max``,
* its offset is below ``D`` or its end (offset plus length) is beyond
  ``D + H_in * L_max``, or
* its offset is below the end of the previous row of the same window whose
  entry passed these checks.

A row whose entry passes also fails when a count in its header is above
``W_in`` or when ``1 + ceil(w * sum(counts) / 128)`` is above its length.
Such a row is still the previous row for the offset check. For example, when
row ``y`` has a header count above ``W_in`` and a length that also covers the
packet of row ``y + 1``, both rows fail and ``MALFORMED_ROWS`` counts two.

A spike decoded at a column of ``W_in`` or more is dropped together with every
later codeword of that channel in that row, and ``STATUS.STREAM_ERR`` and
``IRQ_STATUS.STREAM`` are set. ``MALFORMED_ROWS`` does not count these. A
channel's row is decoded only by a pair (see Registers) that has the channel
as a present column and feeds that row, so a bad residual in a channel or row
that no pair reads is not reported.

Weight blocks
~~~~~~~~~~~~~

One block of 9 beats (144 bytes) holds the weights of 16 output channels
(``ob``), 16 input channels (``ib``) and one kernel position
``pp = ky * k + kx``, at ``weight_base + ((ob * n_ib + ib) * k^2 + pp) * 144``.

Beat 0 is the header. For each group ``q = 0..3`` of four input channels,
bits ``[6q+5:6q]`` hold ``{valid1, idx1[1:0], valid0, idx0[1:0]}``. Column
``j = 2q + m`` (``m = 0, 1``) of the block is input channel
``ib * 16 + 4q + idx_m`` when ``valid_m`` is set and is absent otherwise.
When both are valid, ``idx0 < idx1``. A valid index that points at a channel
at or above ``C_in`` is taken as absent. Beat ``1 + j`` holds column ``j``:
byte ``l`` is the signed weight for output channel ``ob * 16 + l``. An
absent column's beat is ignored.

Masks
~~~~~

For each output block the retained positions form a sorted stream of 32-bit
entries at ``mask_base + ob * mask_ob_stride``: bits [6:0] hold the column,
[13:7] the row, [15:14] are zero and [31:16] are the lane mask (bit ``l``
retains output channel ``ob * 16 + l``). Entries are sorted by
``(row, column)``, unique, and present exactly for positions with at least
one lane set, counting lanes at or above ``C_out``. Those lanes are treated as
clear, so an entry with only such lanes retains no neuron.

The row pointer table of block ``ob`` is at
``rowptr_base + ob * 16 * ceil((H_out + 1) / 4)``. Its ``H_out + 1`` 32-bit
entries give, for each output row, the index of its first mask entry, and
the total in the last entry. Entries must not decrease and no row may have
more than ``W_out`` entries. A table that breaks this, or has an entry of
2^15 or more, stops the chain with error ``MASK_TABLE``.

An entry's index in its block's stream is its *ordinal*.

Membranes and class counts
~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``write_membranes`` set, the final membranes (after the last timestep's
reset) of block ``ob`` are written at ``membrane_base + ob *
membrane_ob_stride + 32 * ordinal``: 16 lanes of 16 bits, lane 0 in the
lowest bytes, pruned lanes as zero.

With ``classifier`` set, the layer's spike count per output channel, summed
over all positions and timesteps, is written at ``count_base`` as 32-bit
words, channel ``o`` at ``count_base + 4 * o``, for ``o`` up to the end of
the last output block (counts of channels at or above ``C_out`` are zero).
Counts saturate at 2^32 - 1.

Processing order
----------------

The order below decides only when data are read, the ``MALFORMED_ROWS``
count and the performance counters. Outputs do not depend on it.

A layer runs as passes of up to four output blocks (pass ``n`` has blocks
``4n .. 4n+3`` below ``n_ob``). Each pass is cut into tiles of whole output
rows, greedily from row 0: a tile ``[r0, r1)`` grows one row at a time while
all of the following hold for the grown tile:

* it has at most 32 rows,
* every block of the pass has at most 256 mask entries in it,
* its input window, rows ``max(0, r0*s - p)`` to
  ``min(H_in - 1, (r1 - 1)*s - p + k - 1)``, holds at most 2,048 positions
  (rows times ``W_in``).

One output row always fits. Each tile is run for ``t = 0 .. T - 1``. The
input window of every ``(t, ib)`` is loaded (and its rows checked) once per
tile and timestep.

Once a descriptor has passed its checks and the previous layer of the chain
has completed, the first ``min(ceil(H_in / 4), 18)`` directory beats of input
region ``(t = 0, ib = 0)`` are read. For the first layer of a chain this is
before the first tile is cut. They are the directory of the first tile's window, read
early, and a row is still checked only when its window is loaded. With
stride 2 these beats can include one that no window of the layer needs.

Errors and abort
----------------

=================  ====  ========================================================
Error              Code  Behaviour
=================  ====  ========================================================
none               0
``DESC_RANGE``     1     field out of range: chain stops before any data access
``DESC_SHAPE``     2     consistency check failed: as above
``DESC_ALIGN``     3     misaligned address or stride: as above
``MASK_TABLE``     4     bad row pointer table: flush, chain stops
``AXI_READ``       5     SLVERR or DECERR on R: flush, chain stops
``AXI_WRITE``      6     SLVERR or DECERR on B: flush, chain stops
``ABORTED``        7     ``CTRL.ABORT`` while busy: flush, chain stops
=================  ====  ========================================================

Every stopping error sets ``ERR_CODE``, ``ERR_ADDR`` (descriptor address for
codes 1 to 4, the burst address for 5 and 6, zero for 7), ``IRQ_STATUS.ERROR``
(or ``IRQ_STATUS.ABORTED`` for code 7) and returns the block to idle. The
flush stops issuing new AR and AW, and no AR or AW is first offered later than
the cycle after the one in which the cause is taken (see below). It completes
every burst already issued (read data is accepted and dropped, and the data of
every write burst whose AW was issued is sent), then clears all control state.
Write data not yet announced by an AW is dropped. ``STATUS.BUSY`` stays high until the flush is complete.
Memory written by the stopped layer is undefined. A later ``START`` runs
normally.

A chain stops on the first cause that the block takes, and every later
``ABORT``, error response or table failure of that chain is ignored. The
block takes an ``ABORT`` in the pready cycle of its write, an error response
two cycles after its R beat or one cycle after its B beat, and a descriptor
failure in the last cycle with ``BUSY`` high, so an ``ABORT`` in that cycle is
ignored. When causes are taken in the same cycle, an error response wins
over a ``MASK_TABLE`` failure of the current layer and both win over
``ABORT``. Of an R and a B error response taken together, ``AXI_READ`` is
reported.

An error response that the block takes as a chain ends, after that chain's
cause, is not lost. If it is taken in the same cycle as a descriptor
failure, the chain still ends with its descriptor error, and the error
response is then handled as one taken while no chain runs (see the binner's
enable, disable and flush). ``BUSY`` is low for one cycle, then ``BUSY`` and
``FLUSHING`` rise and the flush ends with ``AXI_WRITE`` or ``AXI_READ`` and
the burst address. The same holds for an error response taken in the last
two cycles with ``BUSY`` high of a chain that stops through a flush. A
``START`` or binner request taken in the cycle with ``BUSY`` low starts a
chain that ends with that error. In ``esn_sensor`` such a response comes
from a scan's write.

A layer completes in the cycle in which ``LAYERS_DONE`` counts it, and a
chain completes with its last layer, in the last cycle with ``BUSY`` high. In
``esn_sensor`` a chain that sends class counts completes later, in the cycle
in which its last class word is accepted. A cause taken in the same cycle as
a completion wins over it: a layer that completes in that cycle is not
counted, the flush runs and the chain stops with that cause. A held error of
the next layer (below) acts only through the completion, so it is dropped in
that case. For example, an ``ABORT`` whose pready cycle is the cycle before
``DONE`` would be set ends the chain with ``ABORTED``, and ``DONE`` is not
set. If the last class word was accepted in that cycle, the frame is
complete and ``CLASS`` is set, but the chain still ends with ``ABORTED``.

Errors of the next layer
~~~~~~~~~~~~~~~~~~~~~~~~

While a layer that is not ``last`` computes and drains, the block can read and
check the next layer's descriptor and read its row pointer tables, masks
and resident weights. An error found there (a failed descriptor check,
``MASK_TABLE``, or ``SLVERR`` or ``DECERR`` on one of these reads) is held.
It takes effect only once the current layer has completed, that is after
its last write response and after ``LAYERS_DONE`` has counted it, and the
chain then stops with that error exactly as if the next layer had just
started: same ``ERR_CODE`` and ``ERR_ADDR``, same flush, same interrupt. If
the current layer stops first with an error of its own or an abort, that
error is reported and the held one is dropped.

A chain that stops can therefore have read the descriptor, the row pointer
tables, the masks and the weights of the layer after the one in which it
stopped, never that layer's input regions, and nothing of a layer whose
descriptor failed its check but the descriptor itself. In ``esn_sensor``
these early reads never release a region set or start a class frame.

Registers
---------

Registers are 32 bits wide. A transfer takes one wait state: ``pready`` is
low in the first access cycle and high in the second. Read data are taken in
the first access cycle, and a write takes effect at the end of the second.
Only whole words are written. A write whose ``pstrb`` is not ``4'hF`` changes
nothing and answers with ``pslverr``, and reads ignore ``pstrb``. Unmapped
addresses read as zero and answer with ``pslverr``. Writes to read-only
registers are ignored without an error, and reserved bits read as zero.

======  ====================  ====  ============  ===============================
Offset  Name                  Type  Reset         Meaning
======  ====================  ====  ============  ===============================
0x000   ``ID``                RO    0x45534E01    block identifier
0x004   ``CTRL``              W     0             bit 0 ``START``, bit 1
                                                  ``ABORT``, reads 0
0x008   ``STATUS``            RO    0             bit 0 ``BUSY``, bit 1
                                                  ``FLUSHING``, bit 2
                                                  ``STREAM_ERR``
0x00C   ``IRQ_STATUS``        W1C   0             bit 0 ``DONE``, bit 1
                                                  ``ERROR``, bit 2 ``ABORTED``,
                                                  bit 3 ``STREAM``, bit 4
                                                  ``CLASS``, bit 5 ``RESULT``,
                                                  bit 6 ``OVERRUN``
0x010   ``IRQ_ENABLE``        RW    0             same bits
0x014   ``CHAIN_BASE``        RW    0             first descriptor address,
                                                  bits [3:0] read 0
0x018   ``ERR_CODE``          RO    0             code of the last stopping
                                                  error
0x01C   ``ERR_ADDR``          RO    0             address of the last stopping
                                                  error
0x020   ``MALFORMED_ROWS``    RO    0             rows rejected by the input
                                                  checks
0x024   ``LAYERS_DONE``       RO    0             layers completed since
                                                  ``START``
0x030   ``CYCLES_LO``         RO    0             busy cycles, low word
0x034   ``CYCLES_HI``         RO    0             high word, latched
0x038   ``EVENTS_LO``         RO    0             aligned events launched by
                                                  all SPUs, low word
0x03C   ``EVENTS_HI``         RO    0             high word, latched
0x040   ``ADDS_LO``           RO    0             synaptic adds of all SPUs,
                                                  low word
0x044   ``ADDS_HI``           RO    0             high word, latched
0x060   ``SPU_BUSY0``..       RO    0             busy cycles of SPU 0 to 7,
        ``SPU_BUSY7``                             one word each (0x060 to
                                                  0x07C)
0x100   binner registers      RW    see binner    ``esn_sensor`` only, 0x100 to
                                                  0x13F
0x140   chain results         RO    see results   ``esn_sensor`` only, 0x140 to
                                                  0x17F
======  ====================  ====  ============  ===============================

The binner and result registers and ``IRQ_STATUS`` bits 4 to 6 (``CLASS``,
``RESULT``, ``OVERRUN``) exist only in ``esn_sensor``. There every word from
0x100 to 0x17F is mapped and answers without ``pslverr``, and the binner and
chain result sections give the meaning of each word. In ``esn_mem`` the range
is unmapped, and bits 4 to 6 of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are
reserved like bits 31:7.

Control
~~~~~~~

``START`` while ``BUSY`` is ignored. A ``START`` that is accepted clears
``ERR_CODE``, ``ERR_ADDR``, ``MALFORMED_ROWS``, ``LAYERS_DONE``,
``STATUS.STREAM_ERR`` and the counters, takes the address in ``CHAIN_BASE``
and sets ``BUSY`` in the next cycle. ``ABORT`` while idle is ignored. A write
with both bits set aborts while busy and starts while idle. In ``esn_sensor``
the binner can also start a chain, with the same effect except that
``CHAIN_BASE`` is neither used nor changed (see the binner's chain starts).

``CHAIN_BASE`` always reads back the last value written. Because the chain
takes its address only when a ``START`` is accepted, a write while busy
leaves the running chain alone and is used by the next ``START``.

When the chain ends without error, ``BUSY`` falls and ``IRQ_STATUS.DONE`` is
set in the same cycle, after every write of the chain has its response. A
stopping error likewise clears ``BUSY`` in the cycle in which ``ERROR`` or
``ABORTED`` is set.

Interrupts
~~~~~~~~~~

``irq_o`` is driven by a flop and equals ``|(IRQ_STATUS & IRQ_ENABLE)`` in
every cycle. It therefore rises in the cycle in which the causing status bit
first reads as set and falls in the cycle after the pready cycle of the
write that clears the bit or its enable. When a hardware event and a W1C
write meet on the same ``IRQ_STATUS`` bit in one cycle, the bit stays set.

Counters
~~~~~~~~

``CYCLES``, ``EVENTS``, ``ADDS`` and ``SPU_BUSY`` count only in cycles in
which ``BUSY`` is high, and hold their value when it falls. ``CYCLES`` counts
exactly those cycles, from the cycle after the pready cycle of the accepted
``START`` (or after the cycle in which a binner start is taken) to the last
cycle before ``DONE``, ``ERROR`` or ``ABORTED`` is set.
With that bit enabled, ``CYCLES`` is one less than the number of cycles from
the ``START`` pready cycle to the rise of ``irq_o``. A read whose first access
cycle is cycle *n* returns the counts over the cycles up to *n* - 2, so every
read whose setup phase is in or after the first cycle with ``BUSY`` low
returns the final count.

Each 64-bit count is read low word first. Reading a ``LO`` word latches the
high word of the same count, taken in the same cycle, and the ``HI`` word
returns that latched value until the next read of its ``LO`` word. Neither a
``START`` nor the count itself changes a latched ``HI`` word, which reads zero
until its ``LO`` word has been read after reset.

``EVENTS`` and ``ADDS`` are exact and follow from the processing order.
Of the cycles with ``BUSY`` high, ``SPU_BUSY`` of an SPU counts those in
which either of these holds:

* its fetch unit has a kernel pair of the current window item still to
  start, that is, it waits for the pair's weight block or reads it;
* a pair that the fetch unit has handed to the launch, the null pair that
  closes a context included, has not yet left the launch with its pair end.

An SPU that waits for a window item, for the masks of the item's tile or
for the first pair of its next item is therefore idle. ``SPU_BUSY`` depends
on scheduling and is not checked against a model.

A *pair* is one weight block ``(ob, ib, pp = ky * k + kx)`` run over one
tile at one timestep, for every block ``ob`` that has at least one mask entry
in the tile. A column of the block is *present* when it is valid and its
channel is below ``C_in``. For each output row ``r`` of the tile whose input
row ``y = r * s - p + ky`` lies in the map, the pair's aligned events are the
distinct input columns ``x`` at which at least one present column has a
spike in row ``y`` (of a row that passed its checks, and below ``W_in``) and
for which ``u = x + p - kx`` is at least 0, ``u`` is even when ``s = 2`` and
``u >> (s - 1)`` is below ``W_out``. ``EVENTS`` counts them over the whole
chain. When the event's output position ``(r, u >> (s - 1))`` has a mask
entry, ``ADDS`` grows by the number of present columns with a spike at
``(y, x)`` times the number of retained lanes of that entry.

Concurrent accesses
-------------------

* Two output blocks, or two timesteps, written to overlapping memory: the
  final content of the overlap is undefined.
* A layer reading memory that the same layer writes: undefined. A layer reads
  what earlier layers of the chain wrote, because its input regions are read
  only after every write of the previous layer has its response. Its
  descriptor, row pointer tables, masks and weights do not depend on earlier
  layers and can be read while the previous layer still runs (see errors of
  the next layer).
* Descriptors, weights, masks and tables must not change while the chain
  runs.
* Register reads during a layer return live values.
* In ``esn_sensor`` the binner writes a region set while chains run. No layer
  may write the regions of either set, and only the first layer of a chain
  that the binner started on a set may read that set.

Address-event binner (``esn_sensor``)
-------------------------------------

The binner turns a live address-event stream into the first layer's input.
Events are collected into a bitmap of the sensor map, one bitmap per time
window, and each closed window becomes one timestep of an inference. The
bitmaps are scanned into spike regions in memory, exactly as if software had
written them, and after ``T`` windows the binner starts a descriptor chain
that reads them. Two bitmaps and two sets of input regions are used in turn,
so one window fills while the previous one is scanned and one inference runs
while the next is binned.

Words
~~~~~

Words on ``s_axis_aer`` are 64 bits:

=======  ==============  ==================================================
Bits     Field           Meaning
=======  ==============  ==================================================
31:0     ``timestamp``   microseconds, modulo 2^32
40:32    ``x``           column
49:41    ``y``           row
50       ``polarity``    input channel 0 or 1
62:51    reserved        ignored
63       ``marker``      0: event, 1: time marker (advances time only)
=======  ==============  ==================================================

A word is accepted when ``tvalid`` and ``tready`` are both high. Accepted
words wait in a queue of two and are binned in order, one per cycle. ``tready``
is low during reset, during a bitmap sweep, during a flush, while
``BIN_CTRL.ENABLE`` is clear, and while two words wait. A word that waits
when the binner is disabled or flushed is discarded with the open window.

Windows
~~~~~~~

The binner keeps the window start ``s``, the window length ``L``
(``BIN_WINDOW``) and the timestep ``t`` of the open window. For every
accepted word, in order:

#. If no window is open (after enable, after a flush or after an idle-timeout
   close), the word opens one: ``s`` is set to its timestamp.
#. Otherwise ``d = timestamp - s`` modulo 2^32. With ``d >= 2^31`` the word
   is backwards: it is dropped and ``BIN_BACKWARD`` counts it. With
   ``d >= L`` the open window closes and ``s`` grows by ``L``; the test is
   repeated while the word is held, so a word far in the future closes every
   empty window on the way. Each close ends timestep ``t`` and opens timestep
   ``t + 1`` (or timestep 0 of the next inference after ``T - 1``).
#. An event with ``x`` at or above ``BIN_SHAPE.WIDTH`` or ``y`` at or above
   ``BIN_SHAPE.HEIGHT`` is dropped and ``BIN_RANGE`` counts it. Any other
   event sets bit ``(polarity, y, x)`` of the open window's bitmap and
   ``BIN_EVENTS`` counts it. A marker changes no bitmap.

The idle timeout closes the open window in the ``BIN_IDLE``-th cycle
(nonzero) in a row in which the window is open with its bitmap free, no word
waits and none is accepted. Any other cycle, a hold included, restarts the
count, and every accepted word restarts it, whatever its kind. With the last
word accepted in cycle ``c`` and binned in cycle ``c + 1``, the window closes
in cycle ``c + 1 + BIN_IDLE``, and a word accepted in that cycle is still
binned in it. The next word then opens a new window at its own timestamp, as
in step 1.

For example, with ``L = 100``
and a window opened at ``s = 4,294,967,250``, a word stamped 30 has
``d = 76`` and is binned, a word stamped 60 has ``d = 106`` and closes the
window (``s`` becomes 54), and a word stamped 4,294,967,200 is then
backwards and dropped.

A closed window needs the other bitmap for the next one. While that bitmap is
still waiting for its scan or being read, the word at the head of the queue
is held whatever its timestamp (``BIN_STATUS.HELD``), and ``tready`` falls
once a second word waits behind it. A window that closes with no event still
produces a timestep with no spikes. A word far in the future closes one empty
window every two cycles.

Scans and input regions
~~~~~~~~~~~~~~~~~~~~~~~

Inference ``n`` is binned into input region set ``n mod 2``, starting with
set 0 after enable. Timestep ``t`` of set ``k`` is written as one spike region
at ``BIN_SETk_BASE + t * BIN_T_STRIDE`` in the format of the spike regions
above, with ``H = BIN_SHAPE.HEIGHT``, ``W = BIN_SHAPE.WIDTH``, codeword width
``BIN_SHAPE.CODE_WIDTH`` and one input block: channel 0 holds polarity 0,
channel 1 polarity 1, and the counts of channels 2 to 15 are zero. The region
is written by the same rules as the block's output regions (directory,
packets in row order from offset ``D``, ``EXT`` only as needed, zero
directory padding). The bitmap is cleared as it is scanned.

A set's ``T``-th scan ends when every write of the set's regions has its
response. The set is *full* from then until the chain that reads it has completed
its first layer or has stopped with an error or abort; it is then *empty*
again. The bitmap is free for a new window as soon as its last row has been
read, before the scan's writes end. A closed window whose set is full is not scanned, so its
bitmap stays busy. With both bitmaps busy the stream is held.

The first layer of chain ``k`` must read what the binner writes: its
descriptor has ``in_base = BIN_SETk_BASE``, ``in_t_stride = BIN_T_STRIDE``,
``C_in = 2``, ``H_in``, ``W_in`` and ``in_code_width`` equal to
``BIN_SHAPE`` and ``timesteps = BIN_SHAPE.TIMESTEPS``. The block does not
check this.

Chain starts
~~~~~~~~~~~~

When a set becomes full, the binner requests a start of the chain at
``BIN_CHAINk``. Each set has its own request, and requests are served in the
order in which their sets were filled. A request is served when the block is
idle (``STATUS.BUSY`` low): the chain starts exactly as after a ``START``
written over APB (counters, error registers and ``STREAM_ERR`` are cleared
and ``BUSY`` rises), except that ``CHAIN_BASE`` is neither used nor changed.
When a binner request and an APB ``START`` meet in one cycle, the APB
``START`` is taken and the request stays pending. ``BIN_STARTS`` counts the
chains that the binner started.

Class counts
~~~~~~~~~~~~

In ``esn_sensor`` a chain whose layers include one with ``classifier`` set
ends by sending the class counts of the last such layer on ``m_axis_cls``,
whoever started it. After every write of the chain has its response, the
counts are read back from ``count_base`` and sent as ``C_out`` words of that
layer, channel 0 first, each the 32-bit count of its channel, with ``tlast``
on the last word. ``BUSY`` stays high up to the cycle in which the last word
is accepted, and in the next cycle ``BUSY`` is low and ``IRQ_STATUS.DONE`` and
``IRQ_STATUS.CLASS`` read as set. A chain with no classifier layer sends
nothing and never sets ``CLASS``.

A flush during the class words stops the frame. A word already presented
stays valid, with its ``tlast``, until it is accepted, and no further word of
that frame is sent, so the frame has no ``tlast`` word unless its last word was
already presented. ``CLASS`` is set only when the last word is accepted no
later than the cycle in which the cause of the flush is taken (see errors and
abort). The flush is complete, and ``BUSY`` falls, only once that word has
been accepted, so no word of the stopped frame follows the rise of ``ERROR``
or ``ABORTED``. A read error on the count
read-back is an ``AXI_READ`` error like any other, and it stops the frame in
the same way. No word is taken from a beat answered with ``SLVERR`` or
``DECERR``: the words of earlier beats may already have been sent, and no
word of the errored beat or of a later one follows them.

Enable, disable and flush
~~~~~~~~~~~~~~~~~~~~~~~~~

Writing ``BIN_CTRL.ENABLE`` from 0 to 1 sweeps both bitmaps to zero (as
after reset), clears the binner counters, opens no window, sets ``t = 0`` with
set 0 next to fill, marks both sets empty and drops any pending request. A
set whose chain is running is the exception: it stays full until that chain
releases it as above. ``SWEEPING`` is set for the 129 cycles after the pready
cycle of the enabling write, and ``tready`` can rise in the next cycle. When a
scan from before the last disable is still reading its bitmap, the 129 cycles
start after its last row instead, and ``SWEEPING`` is set from the enabling
write until they end.

Clearing ``ENABLE`` drops ``tready`` from the next cycle and discards the open
window, every closed window not yet scanned and the waiting words, including
one accepted in the pready cycle of the write. A scan already under way is
completed, but no set becomes full and no request is made by it. Such a scan
keeps the settings it started with, because every scan takes its own copy of
``BIN_SHAPE``, its set's base and ``BIN_T_STRIDE`` when it starts. A settings
write after the disable therefore applies from the next scan on. Pending
requests are dropped, although a request taken in that pready cycle still
starts its chain. A running chain is not affected. The settings
registers (``BIN_WINDOW`` to ``BIN_CHAIN1``) can be written only while
``ENABLE`` is clear; writes while it is set are ignored.

A flush (after ``MASK_TABLE``, an AXI error or an abort) holds ``tready``
low, stops any scan (memory written by it is undefined), sweeps both
bitmaps, marks both sets empty, drops pending requests and restarts at
``t = 0`` of set 0 with no window open, before words are accepted again.
``ENABLE`` keeps its value.

Scans write whether or not a chain runs. An error response to a scan's write
stops a running chain with ``AXI_WRITE`` like any other. When no chain runs,
it starts the same flush from idle: ``BUSY`` and ``FLUSHING`` rise, and the
flush ends with ``AXI_WRITE`` reported as for a chain (``ERR_CODE``,
``ERR_ADDR``, ``IRQ_STATUS.ERROR``). Such a flush is not a ``START``, so
``MALFORMED_ROWS``, ``LAYERS_DONE``, ``STATUS.STREAM_ERR`` and the counters
keep the values of the chain before, and ``CYCLES`` goes on counting through
the flush's busy cycles. A ``START`` or binner request taken in the cycle in
which the error response is taken starts a chain that ends with that error.

Chain results
~~~~~~~~~~~~~

In ``esn_sensor`` chains can follow each other with no idle cycle that
software could use: a binner request that is pending when a chain ends starts
the next chain in the following cycles, and that start clears ``ERR_CODE``,
``ERR_ADDR``, ``MALFORMED_ROWS``, ``LAYERS_DONE``, ``STREAM_ERR`` and the
counters. The sensor top therefore keeps a copy of every ended chain's
result, which stays readable until the next chain ends.

A chain *ends* in the cycle in which ``DONE``, ``ERROR`` or ``ABORTED`` is
set, whoever started it. In that cycle the result registers below are loaded
with the chain's values as they stand at its end (the final counts, as read
from the live registers after ``BUSY`` has fallen), ``RES_CHAINS`` grows by
one and ``IRQ_STATUS.RESULT`` is set. If ``RESULT`` was already set in that
cycle, ``IRQ_STATUS.OVERRUN`` is set as well, because the result before was
never acknowledged. All of these take effect at the end of that cycle, so
``RESULT`` and ``OVERRUN`` first read as set one cycle after ``DONE``,
``ERROR`` or ``ABORTED``. Software reads a result and then clears
``RESULT``. When a chain end and the write that clears ``RESULT`` take effect in the same
cycle, ``RESULT`` stays set and ``OVERRUN`` is not set. A flush that the
binner starts from idle after a scan's write error (see the binner's enable,
disable and flush) also ends a chain in this sense, with ``RES_INFO.BINNER``
clear and no layer done, and its other fields are the live registers as that
flush leaves them. When a binner request is taken in the cycle in which
that flush starts, the chain ending with the error is the one the request
started, so ``BINNER`` and ``SET`` are those of the request, and a ``START``
taken in that cycle gives ``BINNER`` clear.

The result registers change only at the end of the cycle in which a chain
ends, so a read whose first access cycle is that cycle returns the previous
result, and a read whose first access cycle is later returns the new one.
A result read in pieces is consistent when ``OVERRUN`` and ``RES_CHAINS`` are
unchanged across the reads.

``RES_ERROR`` keeps the first stopping error since software last cleared it,
so an error stays visible even after later chains have overwritten the
result. It is loaded at a chain end with a nonzero error code only while its
code field is zero. Writing any value to ``RES_ERROR`` clears it, and a
chain end with an error in the same cycle as that write loads the new
error.

======  ======================  ====  =====  ====================================
Offset  Name                    Type  Reset  Meaning
======  ======================  ====  =====  ====================================
0x140   ``RES_INFO``            RO    0      bits [2:0] ``ERR_CODE`` of the
                                             chain, bit 4 ``STREAM_ERR``, bit 8
                                             ``BINNER`` (started by a binner
                                             request), bit 9 ``SET`` (the region
                                             set of that request, 0 when
                                             ``BINNER`` is clear), bit 16
                                             ``CLASS`` (the chain ended with
                                             ``DONE`` and ``CLASS`` together)
0x144   ``RES_ERR_ADDR``        RO    0      ``ERR_ADDR`` of the chain
0x148   ``RES_LAYERS_DONE``     RO    0      ``LAYERS_DONE`` of the chain
0x14C   ``RES_MALFORMED_ROWS``  RO    0      ``MALFORMED_ROWS`` of the chain
0x150   ``RES_CYCLES_LO``       RO    0      ``CYCLES`` of the chain, low word
0x154   ``RES_CYCLES_HI``       RO    0      high word
0x158   ``RES_EVENTS_LO``       RO    0      ``EVENTS`` of the chain, low word
0x15C   ``RES_EVENTS_HI``       RO    0      high word
0x160   ``RES_ADDS_LO``         RO    0      ``ADDS`` of the chain, low word
0x164   ``RES_ADDS_HI``         RO    0      high word
0x168   ``RES_CHAINS``          RO    0      chains ended since reset, wraps
0x16C   ``RES_ERROR``           W     0      bits [2:0] code of the first
                                             stopping error since cleared, bit 8
                                             ``BINNER`` and bit 9 ``SET`` of its
                                             chain, write clears
======  ======================  ====  =====  ====================================

The result words are plain copies and need no latching: the ``HI`` words
return the copy taken at the chain end. Unlisted words of the range read as
zero. Enabling or disabling the binner leaves the result registers alone,
and only a reset clears them.

Binner registers
~~~~~~~~~~~~~~~~

The binner's registers occupy 0x100 to 0x13F in ``esn_sensor``; every word of
the range is mapped and unlisted words read as zero. In ``esn_mem`` the range
is unmapped. Counters are 32 bits, wrap, and are cleared when the binner is
enabled.

======  ====================  ====  =====  ====================================
Offset  Name                  Type  Reset  Meaning
======  ====================  ====  =====  ====================================
0x100   ``BIN_CTRL``          RW    0      bit 0 ``ENABLE``
0x104   ``BIN_STATUS``        RO    0      bit 0 ``SWEEPING``, bit 1
                                           ``SET0_FULL``, bit 2 ``SET1_FULL``,
                                           bit 3 ``HELD`` (a word waits for a
                                           bitmap), bits [12:8] ``t`` of the
                                           open window, bit 16 set being filled
0x108   ``BIN_WINDOW``        RW    0      window length ``L`` in
                                           microseconds, 1 to 2^31 - 1
0x10C   ``BIN_IDLE``          RW    0      idle timeout in cycles, 0 disables
0x110   ``BIN_SHAPE``         RW    0      bits [7:0] ``WIDTH`` and [15:8]
                                           ``HEIGHT`` (1 to 128), [20:16]
                                           ``TIMESTEPS`` minus 1, [27:24]
                                           ``CODE_WIDTH`` (3 to 8)
0x114   ``BIN_SET0_BASE``     RW    0      region of set 0, timestep 0
0x118   ``BIN_SET1_BASE``     RW    0      region of set 1, timestep 0
0x11C   ``BIN_T_STRIDE``      RW    0      bytes between timesteps
0x120   ``BIN_CHAIN0``        RW    0      first descriptor of chain 0
0x124   ``BIN_CHAIN1``        RW    0      first descriptor of chain 1
0x128   ``BIN_EVENTS``        RO    0      events binned
0x12C   ``BIN_BACKWARD``      RO    0      words dropped as backwards
0x130   ``BIN_RANGE``         RO    0      events dropped for coordinates
0x134   ``BIN_WINDOWS``       RO    0      windows closed
0x138   ``BIN_STARTS``        RO    0      chains started by the binner
======  ====================  ====  =====  ====================================

Addresses and strides must be multiples of 16 (bits [3:0] read as zero).
``BIN_WINDOW`` and ``BIN_IDLE`` read back as written, and the unused bits of
``BIN_SHAPE`` read as zero. ``BIN_STATUS.t`` and the set bit show the window
that is open or, with none open, the one the next word will open. While
``ENABLE`` is clear they read as zero, the counters hold, and a full set
stays full until its chain releases it or the binner is enabled.
``BIN_STATUS.SWEEPING`` is also set during the sweep after a flush, and
during the sweep after reset although ``ENABLE`` is clear then.
``BIN_STATUS.HELD`` shows the cycle before the first access cycle of the
read. It counts a word as held in every cycle in which it waits for a busy
bitmap and also in the cycle in which it closes a window while the next
window's bitmap is still busy, so it does not drop between two waits of the
same word.
``BIN_BACKWARD`` counts markers as well as events, and ``BIN_EVENTS`` counts
an event whose bit is already set.
A read whose first access cycle is cycle *n* returns the binner's counts over
the cycles up to *n* - 1, except ``BIN_STARTS``, which counts the starts taken
up to cycle *n* - 2.
Settings outside their ranges give undefined results.
