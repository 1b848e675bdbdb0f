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
