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

=====================================  ==========================================
Area                                   Cases
=====================================  ==========================================
Shapes                                 every kernel (1, 3, 5, 7) x stride (1, 2)
                                       x codeword width (3 to 8), padding 0 and
                                       maximum; 1 x 1 and 128 x 128 maps; 1 and
                                       512 channels; channel counts not multiples
                                       of 4, 16 or 64; T = 1 and T = 32
Chains                                 several layers of sharply changing shape,
                                       each reading the previous output
Streams                                extension chain ending on the last map
                                       position; chains longer than the map;
                                       empty streams; sparsity 50% to 99%
Masks                                  fully pruned lane block; repeated psum-row
                                       hits on consecutive cycles; C_out of 1,
                                       16, 17, 63, 65 and 512 with guard bands
Contexts                               an empty timestep finishing ahead of a
                                       heavy earlier one; skewed contexts
Errors                                 every descriptor check; malformed
                                       directory entries and headers; AXI
                                       SLVERR and DECERR on reads and writes;
                                       abort mid-layer on resident and streamed
                                       layers, each followed by a normal chain
Reset                                  reset during reads, write bursts and
                                       commits; APB access and START in the
                                       first cycle after reset
Performance                            target layer against 35% of peak; skewed
                                       context against SPU utilization 0.6;
                                       launch events per cycle
=====================================  ==========================================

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
