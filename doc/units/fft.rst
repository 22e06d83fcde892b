FFT, overlap-save framer and discard
====================================

1 Design
--------

The frequency-domain path of each channel and polarization runs through five units in a fixed
order. ``bmj_os_framer`` cuts the 128-sample input words into overlapping blocks of ``N`` samples
at 256 samples per clock, ``bmj_fft`` transforms each block, the dispersion multiplier filters it,
a second ``bmj_fft`` returns it to the time domain, and ``bmj_os_discard`` keeps the middle
``N/2`` samples as 128-sample words. Blocks overlap by 50 %, so every input sample leaves exactly
once, and a response of up to ``N/2`` samples centred in the block never wraps.

Every unit is a free-running pipeline with a fixed latency that depends on the build alone. None
of them stalls. The transforms have no reorder buffer, because the forward FFT delivers its bins
in digit order and the inverse FFT takes that order and returns natural order.

In this section ``N`` is ``POINTS``, ``L`` is ``LANES`` of the transform and ``K = N/L`` is the
number of clocks in an FFT block. In the live path ``L = 256``, so ``K`` is 4 in the large build
and 1 in the small build.

2 Overlap-save framer
---------------------

2.1 Ports
~~~~~~~~~

``bmj_os_framer`` has one parameter, ``POINTS`` (256 or 1024). Its ports are listed in the
following table.

==============  =========  ==========================  ==========================================
Port            Direction  Type                        Meaning
==============  =========  ==========================  ==========================================
``clk``         in         ``logic``                   Datapath clock
``rst_n``       in         ``logic``                   Channel reset, active low
``in_x``        in         ``cpx_t [127:0]``           Input word, X, lane 0 earliest
``in_y``        in         ``cpx_t [127:0]``           Input word, Y
``in_side``     in         ``side_t``                  Sideband of the input word
``out_x``       out        ``cpx_t [255:0]``           Block word, X, natural order
``out_y``       out        ``cpx_t [255:0]``           Block word, Y
``out_side``    out        ``side_t``                  ``in_side`` delayed by the latency
==============  =========  ==========================  ==========================================

2.2 Framing
~~~~~~~~~~~

``in_side.first`` marks the first input word of a block, every ``N/256`` clocks. Block ``b``
holds input samples ``(N/2)b - N/4`` to ``(N/2)b + 3N/4 - 1`` in natural order, where input word
``w`` holds samples ``128w`` to ``128w + 127``. The block leaves as ``N/256`` consecutive words
of 256 samples, and output word ``j`` of block ``b`` carries the sideband of input word
``(N/256)b + j``. Every output piece of 64 samples is taken from a history of the last
``N/256 + 1`` input words by the block phase.

A word that entered before the channel reset ended reads as zeros, so the first block after a
reset holds zeros ahead of the first word. Invalid input words are zeros already and are framed
like any other word.

2.3 Latency
~~~~~~~~~~~

The latency is ``bmj_fft_pkg::framer_latency(N)`` clocks from an input word to the output word
that carries its sideband. It is the smallest delay at which the last input word of a block has
arrived before that block's last output word is registered. The values are given in the
following table.

=======  ================
``N``    Latency (clocks)
=======  ================
256      2
1024     3
=======  ================

3 FFT
-----

3.1 Parameters and ports
~~~~~~~~~~~~~~~~~~~~~~~~

``bmj_fft`` is one design for every transform of the block. Its parameters are ``POINTS``
(a power of 4 up to 1024), ``LANES`` (a power of 2 from 4 to ``POINTS``) and ``INVERSE``. The
builds use the four sizes 256/256, 1024/256, 1024/32 and 256/32, in both directions. The reduced
layouts of the transforms and the narrower-engine estimator test use 256/16. The ports are listed
in the following table.

===============  =========  ===============================  ===================================
Port             Direction  Type                             Meaning
===============  =========  ===============================  ===================================
``clk``          in         ``logic``                        Datapath clock
``rst_n``        in         ``logic``                        Reset, active low
``in_valid``     in         ``logic``                        Word valid mark, carried only
``in_first``     in         ``logic``                        First word of a block
``in_shift``     in         ``logic [9:0]``                  Scaling schedule, sampled with
                                                             ``in_first``
``in_data``      in         ``cpx_t [LANES-1:0]``            Input word
``out_valid``    out        ``logic``                        ``in_valid`` delayed by the latency
``out_first``    out        ``logic``                        ``in_first`` delayed by the latency
``out_ovf``      out        ``logic``                        Block saturated, with its last word
``out_data``     out        ``cpx_t [LANES-1:0]``            Output word
===============  =========  ===============================  ===================================

3.2 Blocks and order
~~~~~~~~~~~~~~~~~~~~

A block is ``K`` consecutive clock words that start with ``in_first``. Any number of idle clocks
may sit between blocks, and the data on them never reaches a block's output or its saturation
flag. In the live path blocks are back to back. The first mark of the next block must come at
least ``K`` clocks after the previous one.

The forward transform is a decimation-in-frequency design. It takes natural order (clock ``c``,
lane ``l`` holds sample ``cL + l``) and returns digit order, in which clock ``c``, lane ``l``
holds bin ``bmj_pkg::perm_bin(cL + l, log2(N))``, the bit reversal of the position. The inverse
transform is the mirror decimation-in-time design. It takes digit order, returns natural order
and computes the unnormalized inverse DFT, ``x[n] = sum_k X[k] exp(+j 2 pi k n / N)``. Any
``1/N`` comes from the scaling schedule alone.

3.3 Stage structure
~~~~~~~~~~~~~~~~~~~

The transform has ``log2(N)`` radix-2 stages. Stage 0 is the first in data order in both
directions. Every stage works in place on block positions ``p = cL + l``. It pairs position
``p`` with ``p + H``, where ``p`` has bit ``log2(H)`` clear, and writes the sum to ``p`` and the
difference to ``p + H``. The span ``H`` of stage ``s`` is ``N/2^(s+1)`` in the forward transform
and ``2^s`` in the inverse. A stage whose span is ``L`` or more pairs words ``H/L`` clocks apart
in the same lane through a delay commutator. Every other stage pairs lanes of one word.

The transform is radix-2^2, so half of the stages hold a factor of ``-j`` and twiddle multiplies
sit only between pairs of stages. The rules are given in the following table, where ``b`` is bit
``log2(H) - 1`` of the first position of the pair.

=================================  ===============================  ===============================
Item                               Forward                          Inverse
=================================  ===============================  ===============================
Stage with the ``j`` factor        even ``s``                       odd ``s``
Where it applies (``b`` = 1)       difference times ``-j``          second input times ``+j``
                                                                    before the butterfly
Twiddle multiply                   after odd ``s <= log2(N) - 3``   after odd ``s <= log2(N) - 3``
Pair ``m`` of that multiply        ``(s - 1)/2``                    ``(log2(N) - 3 - s)/2``
Factor at position ``p``           ``W_M^((a + 2b') r)``            conjugate of the forward
=================================  ===============================  ===============================

In the twiddle factor ``M = N/4^m`` is the group of pair ``m``, ``W_M = exp(-j 2 pi / M)``, and
within its group position ``p`` splits into ``a`` (bit ``log2(M) - 1``), ``b'``
(bit ``log2(M) - 2``) and ``r`` (the lower ``log2(M) - 2`` bits). The testbench's stage model is
written from this table.

3.4 Scaling, rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bit ``s`` of ``in_shift`` makes stage ``s`` shift its sums and differences right by one. The
schedule is sampled with ``in_first`` and applies to the whole block. A shift rounds half to
even (convergent rounding). Each butterfly output component is then saturated to 16 bits. The
twiddle multiply forms its products with 16-bit twiddles, adds them, rounds the sum half to even
back to the sample scale and saturates it to 16 bits. A saturation anywhere in a block sets
``out_ovf`` for one clock, with that block's last output word, and never at any other time.

The reset value of ``FFT_SCALE`` shifts the even stages of the forward transform and the odd
stages of the inverse, a total of ``log2(N)`` shifts, so that the two transforms together have
unit gain.

3.5 Twiddle table
~~~~~~~~~~~~~~~~~

The twiddles come from one constant table of 1024 entries, ``exp(-j 2 pi k / 1024)`` scaled by
2^14 and rounded to nearest, so that 1, -1, j and -j are exact. A transform of ``N`` points reads
every ``1024/N``-th entry. The table is generated by ``rtl/fft/gen_twiddle.py`` into
``rtl/fft/bmj_fft_twiddle_pkg.sv``. Where a pair's group is wider than a word the twiddle depends
on the block phase, and each lane selects among its ``K`` constants by a phase counter.

3.6 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~

A butterfly stage holds one adder level for the sum or difference and one for the rounding,
followed by the saturation, and registers its output. A twiddle multiply registers the four
products in its first clock and the rounded sum in its second. A delay commutator of span ``H``
adds ``H/L`` clocks.

The latency is ``bmj_fft_pkg::fft_latency(N, L, INVERSE)`` clocks from the first input word of a
block to its first output word. It is ``2 log2(N) + N/L - 3`` in both directions. The values are
given in the following table.

=======  =======  ================
``N``    ``L``    Latency (clocks)
=======  =======  ================
256      256      14
1024     256      21
1024     32       49
256      32       21
=======  =======  ================

3.7 Reset
~~~~~~~~~

``rst_n`` clears the control state of the transform and nothing else. The reset registers are
listed in the following table.

======================================  =========================================================
Register                                Use
======================================  =========================================================
Valid and first mark line               ``out_valid`` and ``out_first``
First mark of every stage's tag         Block phase of the next stage and of the saturation flag
Phase count of each commutator          Pair and rotate selects
Phase count of each twiddle multiply    Twiddle table phase, where a group is wider than a word
Held scaling schedule                   Schedule of the words without a first mark
Block saturation flag                   ``out_ovf``
======================================  =========================================================

The data words, the scaling schedule that travels with each word and each word's saturation mark
have no reset. The lanes read the first mark, the schedule and the phase counts through copies
without reset that load from the reset registers, so no reset register drives logic across the
lanes.

A word that entered before the reset ended leaves with ``out_valid`` and ``out_first`` low, and
its data are undefined. A first mark during the reset starts no block. Every block whose first
mark enters after the reset leaves with the values and saturation flag of section 3.4, at the
latency of section 3.6. The data of idle words are not specified, and an idle word that a
commutator pairs with a word from before the reset leaves undefined data.

4 Overlap-save discard
----------------------

``bmj_os_discard`` has one parameter, ``POINTS``. Its ports are listed in the following table.

==============  =========  ==========================  ==========================================
Port            Direction  Type                        Meaning
==============  =========  ==========================  ==========================================
``clk``         in         ``logic``                   Datapath clock
``rst_n``       in         ``logic``                   Channel reset, active low
``in_x``        in         ``cpx_t [255:0]``           Inverse FFT word, X, natural order
``in_y``        in         ``cpx_t [255:0]``           Inverse FFT word, Y
``in_side``     in         ``side_t``                  Sideband of the inverse FFT word
``out_x``       out        ``cpx_t [127:0]``           Output word, X, lane 0 earliest
``out_y``       out        ``cpx_t [127:0]``           Output word, Y
``out_side``    out        ``side_t``                  ``in_side`` delayed by the latency
==============  =========  ==========================  ==========================================

Block samples ``N/4`` to ``3N/4 - 1`` leave as ``N/256`` words of 128 samples in natural order.
Output word ``i`` of a block holds block samples ``N/4 + 128i`` to ``N/4 + 128i + 127`` and
carries the sideband that came in with inverse FFT word ``i`` of the same block. With the
framing of section 2.2, output word ``i`` of block ``b`` therefore holds input word
``(N/256)b + i``, so framer, transforms and discard at unit gain return the input words in
order. The latency is ``bmj_fft_pkg::discard_latency(N)``, 1 clock for ``N`` = 256 and 2 clocks
for ``N`` = 1024.

5 Path latency
--------------

The channel adds the unit latencies. The following table gives the sum for the live path with
the dispersion multiplier's 5 clocks, against the share of the latency target that the
frequency-domain path is allowed.

==========  ======  =========  ========  ==========  =========  =======  ======
Build       Framer  FFT        Multiply  IFFT        Discard    Total    Budget
==========  ======  =========  ========  ==========  =========  =======  ======
Small        2      14         5         14          1          36       50
Large        3      21         5         21          2          52       75
==========  ======  =========  ========  ==========  =========  =======  ======

6 Quantization
--------------

6.1 Limits
~~~~~~~~~~

A 0.3 dB SNR penalty at Es/N0 = 18 dB (Bermejo-CDE requirements, Targets) allows fixed-point
noise of about -29.5 dBc for the whole receiver. Each transform is held 20 dB below that, and
the two together about 17.5 dB below. The limits are stated for a complex Gaussian input of
1024 rms per component, the ADC interface's output level, with the reset scaling schedules. The
SQNR is taken against ``numpy.fft`` scaled by ``2^-(number of shifts)``, over every sample of
blocks that do not saturate. They are given in the following table.

============================================  ==========
Path                                          SQNR limit
============================================  ==========
Forward FFT                                   50 dB
Inverse FFT                                   50 dB
Forward and inverse FFT, unit gain            47 dB
Framer, FFT, IFFT and discard, unit gain      47 dB
============================================  ==========

The same bound holds for ``|x|^2 + |y|^2`` of each sample, because both polarizations pass the
same transforms.

6.2 Error bound and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Besides the SQNR, every output sample of a block that does not saturate lies within a
worst-case bound ``E`` of the scaled exact transform. ``E`` is carried through the stages in
order. A butterfly doubles it and halves it again when it shifts, and a shift adds one rounding
of ``0.5 sqrt(2)``. A twiddle multiply adds one rounding and the twiddle error, at most
``0.5 sqrt(2) 2^-14`` times the largest magnitude in the block. A block must saturate if some
exact stage value lies more than ``E`` beyond the 16-bit range, and cannot saturate if every
stage value stays more than ``E`` inside it.

6.3 Measured
~~~~~~~~~~~~

The following table gives the SQNR that the unit testbench (``make unit-fft``) measured with the
limits of section 6.1, 12 blocks per transform and 12 per round trip.

==========  ========  ========  ==========
``N/L``     Forward   Inverse   Round trip
==========  ========  ========  ==========
256/256     59.4 dB   61.9 dB   58.6 dB
1024/256    58.7 dB   60.9 dB   57.4 dB
1024/32     58.7 dB   61.0 dB   57.3 dB
256/32      59.6 dB   62.0 dB   58.5 dB
==========  ========  ========  ==========

Through framer, FFT, IFFT and discard the measured SQNR was 57.2 dB and 57.1 dB for ``N`` = 256
(28 and 24 words out) and 56.3 dB and 56.6 dB for ``N`` = 1024 (42 and 48 words out), before
and after the reset of the chain test.

7 Verification
--------------

The unit testbench in ``dv/unit/fft`` runs with ``dv/unit/fft/run.sh BUILD_DIR``, and ``make
unit-fft`` runs it as part of ``make test``. A Python
script writes the input vectors from fixed seeds and later compares the recorded outputs with
``numpy.fft``. The SystemVerilog testbench plays the vectors into all four transform sizes at
once, forward, inverse and forward into inverse, and into framer, FFT, IFFT and discard at both
block sizes, with the dispersion multiplier replaced by a 5-clock delay. Flops without a reset
start from random values. The bound checkers of ``rtl/chk`` are on throughout.

Every size and direction runs the tests in the following table. Blocks are separated by zero to
three idle clocks that carry full-scale random data, and about one word in ten is marked
invalid.

==============  =================================================================================
Test            Content
==============  =================================================================================
random          12 Gaussian blocks at 1024 rms per component, reset schedule, SQNR limit
schedule        12 blocks with random schedules and levels from 64 to 8192 rms
impulse         4 full-scale impulses at random positions, reset and all-ones schedules
tone            4 exact-bin tones of amplitude 20000, complex and real, all-ones schedule
fullscale       4 blocks of random full-scale components, all-ones schedule
saturation      Full-scale DC without shifts alternating with quiet blocks back to back, and a
                tone that saturates only in the last stage
roundtrip       12 Gaussian blocks forward into inverse, reset schedules, SQNR limit, 4 with the
                complementary schedules and 4 at 4096 rms
chain           Two runs of words through framer, transforms and discard with a 3-clock reset
                of the whole chain between them, every third block with the complementary
                schedules. For ``N`` = 1024 the reset comes in mid-block.
==============  =================================================================================

The script checks, for every test:

* that each block's first output word leaves exactly ``fft_latency()`` clocks after its first
  input word, and that the valid marks keep their order and spacing;
* ``out_ovf`` against the stage model of section 3.3 on every block that must or cannot
  saturate (no block of the suite fell between);
* the bound ``E`` of section 6.2 on every sample of every block that cannot saturate;
* every output sample and ``out_ovf`` bit for bit against an integer model written from
  sections 3.3 to 3.5, saturating blocks included;
* the SQNR limit on the random and round-trip tests.

The chain test checks that each output word carries the sideband of its input word exactly
``framer_latency() + fft_latency() + 5 + fft_latency() + discard_latency()`` clocks later, that
Y, which bypasses the transforms through a plain delay, returns bit for bit, and that X meets the
round-trip limit, the bound and the integer model. Words in flight when the reset asserts must
not leave, and the first block after the reset must hold zeros ahead of its first word. The
SystemVerilog side checks the valid and first marks of every transform on every clock and that
``out_ovf`` comes only with a block's last word.

All 86 checks passed in Verilator with random initial values. The same testbench also passed in
the simulator, where flops without a reset start unknown, with every output
sample bit-identical to the Verilator run. As a check of the checks, eight single-line faults were
put into copies of the RTL (truncation instead of convergent rounding, round half up in
the twiddle multiply, a saturation flag that forgets earlier words of the block, an inverted
rotation phase, a twiddle phase that ignores ``in_first``, a framer history that is never cleared
after reset, a saturation flag raised on every word of a block and a latency function one clock
long), and each one failed the suite.

The transforms were reset in mid-traffic only inside the chain test, not alone, and the
saturation flag is checked per block, not per stage. The testbench has not run on netlists,
because its 20 transforms include six of about 1.7 million cells each.

The framer, both transforms and the discard are synthesized and timed at their large-build sizes at
333.33 MHz on ASAP7 (``make synth``). The forward and inverse transforms at 1024 points and 256
lanes meet setup at the slow corner with 455.2 ps and 498.3 ps of slack, the framer with 1594.6 ps
and the discard with 1548.5 ps, and all four meet hold at the fast corner. The netlist of each
transform holds 82 reset registers. Simulated from unknown state, both transform netlists leave each
of 12 resets with ``out_valid`` and ``out_first`` equal to the delayed inputs and ``out_ovf`` known
(``make gls-units``). ``make pnr`` lays out the framer and the discard at 1024 points and the
transforms at 256 points and 16 lanes. The figures and the layout results are in the tool set
document (Bermejo-CDE tool set, sections Synthesis and timing and Layout).
