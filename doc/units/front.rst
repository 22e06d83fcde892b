Front end: ADC interface, timing recovery and Farrow interpolator
=================================================================

1. Design
---------

Three units sit at the front of each channel's live datapath. The ADC lane interface
(``bmj_adc_if``) aligns the four ADC lanes and corrects their DC offset, gain and I/Q
orthogonality. The timing-error detector (``bmj_ted``) sits beside the datapath after the
dispersion multiplier. It measures the sampling phase of the ADC from the compensated FFT bins,
feeds its negative forward to the Farrow interpolator as the delay of the block, and closes a
slow loop through the clock synthesizer word. The Farrow interpolator (``bmj_farrow``) sits after
the overlap discard and applies that delay to the samples of each block.

The units are split into the submodules below.

=========================== ==================================================================
Module                      Contents
=========================== ==================================================================
``bmj_adc_deskew``          Static delay of one lane, 0 to 127 samples, in two mux stages
``bmj_adc_dc``              DC estimate and subtraction for one lane
``bmj_adc_pol``             Gain and I/Q correction datapath for one polarization
``bmj_adc_pol_loop``        Statistics and the gain and I/Q loops of one polarization
``bmj_sum_tree``            Pipelined signed adder tree, two adder levels per stage
``bmj_ted_corr``            Band-edge window, bin products and their sum per clock word
``bmj_cordic_vec``          Shared pipelined vectoring CORDIC, 17 micro-rotations
``bmj_ted_loop``            Proportional-integral filter and synthesizer word
``bmj_farrow_coef``         Delay select, clamp and the powers of the delay
``bmj_farrow_path``         Five-tap cubic Farrow filter for one real stream
=========================== ==================================================================

Every stage holds one multiply or at most two adder levels, and every product is registered.
Data registers are not reset. Loop states, valid marks and the sideband are reset, so the words in
flight when a reset asserts leave marked invalid, and their data is undefined. The data of any
word that leaves the Farrow interpolator marked invalid is undefined too. The ADC interface takes
a word that enters while it is in reset as zeros, like a rejected word (section 2.3).

Every register of the ADC interface that has a reset is cleared as soon as ``rst_n`` asserts. The
loop updates and the correction datapath read copies of the loop states that have no reset, so
that no clear pin heads an adder or a product, and each copy loads what its state loads. A reset
mark is set by ``rst_n`` and cleared at the first rising edge of ``clk`` after the release. While
it is set, the copies and the rounded DC level, gain, ``rho`` and ``beta`` that the datapath uses
load their reset values, so they hold them from that edge on even if the clock did not run during
the reset. The deskew zeros each output sample whose input word was not valid, by a mark of that
word without reset. The mark is set for a word accepted at a rising edge of ``clk`` out of reset,
also where a reset asserts before the word leaves the input register. The one exception is a word
accepted at the only rising edge between two resets, which enters the deskew as zeros. At 128
samples a word no output reads such a word.

``bmj_adc_if`` and ``bmj_farrow`` take a parameter ``SAMPLES``, the samples per word (default
``LANES``, 128). The shipped builds keep the default, and a smaller value serves layout at reduced
size only. The port widths below are those of the default.

2. ADC lane interface
---------------------

2.1 Ports
~~~~~~~~~

The ports are listed below. Types are those of ``bmj_pkg``.

============== ===== ========================================== ====================================
Port           Dir   Type                                       Description
============== ===== ========================================== ====================================
``clk``        in    logic                                      Datapath clock
``rst_n``      in    logic                                      Channel reset, active low
``cfg``        in    ``ch_cfg_t``                               ``deskew``, ``dc_*``, ``gain_*``,
                                                                ``iq_*`` fields used
``in_adc``     in    logic [3:0][127:0][7:0]                    Lanes XI, XQ, YI, YQ, sample 0
                                                                earliest, two's complement codes
``in_side``    in    ``side_t``                                 Word sideband, ``valid`` set when
                                                                all four lanes were accepted
``out_x``      out   ``cpx_t [127:0]``                          X samples, I in ``re``, Q in ``im``
``out_y``      out   ``cpx_t [127:0]``                          Y samples
``out_side``   out   ``side_t``                                 ``in_side`` delayed by 10 clocks
============== ===== ========================================== ====================================

2.2 Pipeline
~~~~~~~~~~~~

A word leaves exactly ``LAT_ADC_IF`` = 10 clocks after it entered, for a lane with zero deskew.
The stages are listed below.

======= ==================================================================================
Stage   Operation
======= ==================================================================================
s0      Input register. A word with ``in_side.valid`` low is replaced by zeros
s1      Deskew, coarse step of 16 samples
s2      Deskew, fine step of one sample
s3      DC subtraction, ``16 * code - round(16 * dc)``, 14 bits with 4 fraction bits
s4      Gain product
s5      Gain rounding and saturation to 16 bits
s6      Cross-term product ``rho * I``
s7      ``Q' = Q - round(rho * I)``, 18 bits
s8      Quadrature scale product ``beta * Q'``
s9      Rounding and saturation of ``Q``, output register
======= ==================================================================================

Rounding is half up (add half an LSB, shift right) and saturation is to the signed 16-bit range.
With every loop off and the reset state (``dc`` = 0, ``g`` = 16, ``rho`` = 0, ``beta`` = 1) a
code ``c`` leaves as ``16 * c`` exactly.

2.3 Deskew and rejected words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Lane ``l`` is delayed by ``d = cfg.deskew[l]`` samples. Output sample ``j`` of word ``t`` on that
lane is input sample ``128 t + j - d`` of the lane, counting the samples of every word, accepted
or not. The setting is static. A change takes effect from the next word, and samples of that lane
around the boundary can be repeated or skipped.

A rejected word enters as zeros, and its valid mark travels with the undelayed timing, so
``out_side`` is always ``in_side`` delayed by 10 clocks. On a lane with ``d > 0`` the last
``d`` zeros of a rejected word land in samples 0 to ``d - 1`` of the next output word, which
is marked valid if its own input word was accepted. In the same way, the first ``d`` samples of a
word marked invalid hold the last samples of the accepted word before it. Downstream units see
these zeros as data. A word marked invalid leaves with the correction applied to its zero codes
(the negative DC estimate times the gain), not as zeros. The loops of section 2.4 take no
statistics from such a word. A word updates the loops only when it and the word before it were
both accepted (a clean word).

2.4 Correction loops
~~~~~~~~~~~~~~~~~~~~

All loops run once per clean word, from statistics of that word, with no divide. Each loop is
enabled by its ``cfg`` bit and holds its state while the bit is low. The loop steps are powers of
two set by 4-bit shift fields. The loops are listed below, where ``T`` is ``cfg.gain_target``
and the statistics of the gain and I/Q loops are means over 32 output samples of the
polarization at positions ``4m + (m mod 2)``, ``m`` = 0 to 31. The subset holds as many even as
odd samples, because at two samples per symbol one parity alone would weigh a single sampling
phase and bias the power.

======== ===================================================================== ==================
Loop     Update                                                                Range, reset
======== ===================================================================== ==================
DC       ``dc += (mean(code) - dc) * 2^-dc_shift``, per lane, mean over the    -128 to 128,
         128 deskewed codes of the word                                        reset 0
Gain     ``g += g * (T * 2^10 - mean(I^2 + Q^2)) * 2^-(22 + gain_shift)``,     1/16 to 256,
         per polarization, on the output samples                               reset 16
rho      ``rho += mean(I * Q) * 2^-(20 + iq_shift)``, output samples           -1.5 to 1.5,
                                                                               reset 0
beta     ``beta += mean(I^2 - Q^2) * 2^-(21 + iq_shift)``, output samples      0.25 to 4,
                                                                               reset 1
======== ===================================================================== ==================

The DC estimate is taken from the input codes, so it is a first-order average that is stable for
every shift. It keeps 16 fraction bits, and the datapath subtracts it rounded to 1/16 code. The
gain, ``rho`` and ``beta`` loops measure the corrected output. Their states keep 24 fraction
bits. The datapath uses ``g`` rounded to 10 fraction bits (18 bits unsigned) and ``rho`` and
``beta`` rounded to 14 fraction bits (16 bits, ``rho`` signed). The corrected output is
``I = g (c_I - dc_I)`` and ``Q = beta (g (c_Q - dc_Q) - rho I)``, a Gram-Schmidt correction with
I as the reference, so a settled polarization has uncorrelated I and Q of equal power.

At the default level, where the mean ``|s|^2`` of the polarization is ``2^21``
(``gain_target`` = 2048), the relative error of each of the gain, ``rho`` and ``beta`` loops
shrinks by the factor ``1 - 2^-shift`` per clean word. The loop gain of the gain loop scales with
``gain_target / 2048``, and that of the I/Q loops with the output power, so they slow down with
the gain loop off. The delay from a word to the state update that it causes is about 14 clocks,
and one more for the gain loop, whose shifted step is registered before it is added to the state.
A shift of 3 or less can therefore ring or diverge. A shift of 6 to 10 is recommended (the register
reset value is 10). Each step of a shift doubles the time constant of its loop and halves the
variance of its residual jitter.

2.5 Loop states
~~~~~~~~~~~~~~~

The DC level of each lane, the gain, ``rho`` and ``beta`` of each polarization are not at the
ports. They are visible to the bound checker, which asserts that each is stable while its loop is
disabled and while no accepted word is in the 24-clock window that can reach an update.

3. Timing-error detector
------------------------

3.1 Ports
~~~~~~~~~

The ports are listed below. ``POINTS`` is the FFT size of the build (1024 or 256), and a block
is ``B = POINTS / 256`` clock words. The parameter ``BIN_LANES`` (default ``FFT_LANES``, 256) sets
the width of ``in_x`` and ``in_y``. It is reduced only for layout, where the detector keeps all of
its control and correlates the first ``BIN_LANES`` lanes of each word with the bin numbers of the
full word, so a block is still ``B`` words.

==================== ===== ===================== ================================================
Port                 Dir   Type                  Description
==================== ===== ===================== ================================================
``clk``              in    logic                 Datapath clock
``rst_n``            in    logic                 Channel reset, active low
``cfg``              in    ``ch_cfg_t``          ``ted_*`` fields used
``in_valid``         in    logic                 Word holds valid bins
``in_first``         in    logic                 First clock word of a block
``in_x``             in    ``cpx_t [255:0]``     Dispersion-compensated X bins, digit order
``in_y``             in    ``cpx_t [255:0]``     Y bins
``out_mu``           out   logic signed [11:0]   Farrow delay, ``2^11`` per sample
``out_synth_word``   out   logic [15:0]          Synthesizer word, unsigned, 0x8000 at reset
``out_tau``          out   logic signed [15:0]   Timing phase, ``2^15`` per sample (status)
==================== ===== ===================== ================================================

3.2 Detector
~~~~~~~~~~~~

Lane ``2j`` of clock ``c`` of a block holds bin ``k = perm_bin(256 c + 2j)`` with ``k < N/2``,
and lane ``2j + 1`` holds bin ``k + N/2``. For every pair whose ``k`` lies in the window
``N/4 - floor(W/2)`` to ``N/4 - floor(W/2) + W - 1`` (``W = cfg.ted_window``), the detector
forms ``X[k] conj(X[k + N/2]) + Y[k] conj(Y[k + N/2])`` from the full 16-bit bins and sums it over
the block, exactly. The window is read on the word that carries the bins. Bins ``k`` and
``k + N/2`` are one symbol rate apart and carry the band edges at ``+Rs/2`` and ``-Rs/2``, and
the sum over both polarizations does not change under a polarization rotation.

A block counts only if all its words were valid. Block sums are added until ``2^A`` valid blocks
have been taken (``A = cfg.ted_avg_log2``, read with the last word of each block), and the angle
of the total is formed by the CORDIC. The result is the timing phase ``tau``, an angle in which a
half turn is one sample, given as ``out_tau`` with ``2^15`` per sample (one turn, ``2^16``, is
one symbol). The range is -1 to +1 sample. ``tau`` is positive when the ADC samples are late, that
is when sample ``n`` was taken at analog time ``(n + tau) Ts``, the phase ``phi`` of the
synthesizer word definition in the interface specification. A delay of ``tau`` multiplies bin
``k`` by ``exp(j 2 pi f_k tau)``, so the correlation turns by ``pi tau``.

``out_tau`` changes 29 clocks after the last word of the final block of an average enters: 8
clocks of window, products and sum, 2 of block and average sums, 18 of CORDIC and 1 of output
register. The CORDIC is the shared vectoring CORDIC (Carrier recovery and FEC output units,
section 5) with 17 micro-rotations and four angle guard bits. It keeps every bit of the sum
(58 bits in the large build), and its angle is within 2 LSB of the exact angle at the level that
the default gain target gives (1024 rms per component) and down to 1/64 of that amplitude in the
large build and 1/32 in the small build (``make test-front-level``). The micro-rotations truncate
their shifts and keep no guard bits on the sum, so at lower levels the truncation moves the angle
further, by up to 4 LSB at 1/128 in the large build and at 1/64 in the small build.

3.3 Feed-forward delay
~~~~~~~~~~~~~~~~~~~~~~

Each new ``tau`` gives the pending delay ``mu = -floor((tau + 8) / 16)``, saturated to 2047, in
units of ``2^-11`` sample. ``out_mu`` takes the pending value in every clock in which
``in_first`` is high, or 0 if ``cfg.ted_ff_en`` is low then. It therefore changes only in the
clock after a block boundary of the detector's input, and the channel writes it into ``side.mu``
of each block that enters the inverse FFT.

3.4 Synthesizer loop
~~~~~~~~~~~~~~~~~~~~

Each new ``tau`` updates a proportional-integral filter while ``cfg.ted_loop_en`` is high:

    ``I = clamp(I + tau * 2^-ki_shift, -2^15, 2^15)``

    ``word = clamp(0x8000 + round(tau * 2^-kp_shift + I), 0, 0xFFFF)``

``I`` keeps 16 fraction bits, and the word changes two clocks after ``tau``. While
``ted_loop_en`` is low, neither ``I`` nor the word changes, and a reset sets the word to 0x8000.
The polarity follows from the synthesizer word definition. A word above mid-scale makes the
samples come earlier, which lowers ``tau``, so a positive ``tau`` raises the word. The
synthesizer integrates the word into the phase, so with the integral term the loop is of type 2
and settles to ``tau`` = 0 under a fixed clock offset, which the word holds as
``offset * 2^30``. The word spans offsets of +-30.5 ppm.

With ``U = B * 2^A`` clocks per update, the per-update loop gains on ``tau`` are
``Kp = U * 2^-(8 + kp_shift)`` and ``Ki = U * 2^-(8 + ki_shift)``, the natural frequency is
``sqrt(Ki)`` radians per update and the damping is ``Kp / (2 sqrt(Ki))``. The register reset
values (``A`` = 4, ``kp_shift`` = 4, ``ki_shift`` = 10, ``W`` = 16) give the figures below. The
loop delay, from the ADC through the interface, framer, FFT, detector and average, is about 15
blocks in the large build and about 60 in the small build.

======== =============== ============ ============= ========= =========================
Build    Update period   Kp           Ki            Damping   Natural frequency
======== =============== ============ ============= ========= =========================
Large    64 clocks       2^-6         2^-12         0.5       13 kHz
Small    16 clocks       2^-8         2^-14         0.25      26 kHz
======== =============== ============ ============= ========= =========================

Both bandwidths lie far below the inverse of the loop delay, which is about 180 ns in both
builds (5.6 MHz). In the small build a ``kp_shift`` of 3 gives a damping of 0.5. The interface
specification, section Timing loop under clock drift, states what the word and ``tau`` meet at
faster gains under a clock offset.

4. Farrow interpolator
----------------------

4.1 Ports
~~~~~~~~~

The ports are listed below.

=============== ===== =================== =====================================================
Port            Dir   Type                Description
=============== ===== =================== =====================================================
``clk``         in    logic               Datapath clock
``rst_n``       in    logic               Channel reset, active low
``cfg``         in    ``ch_cfg_t``        ``farrow_force_en``, ``farrow_force_mu`` used
``in_x``        in    ``cpx_t [127:0]``   X samples, index 0 earliest
``in_y``        in    ``cpx_t [127:0]``   Y samples
``in_side``     in    ``side_t``          Sideband, ``mu`` is the delay of the block
``out_x``       out   ``cpx_t [127:0]``   Interpolated X samples
``out_y``       out   ``cpx_t [127:0]``   Interpolated Y samples
``out_side``    out   ``side_t``          ``in_side`` delayed by 8 clocks, unchanged
``out_clamp``   out   logic               One clock with the first word of a valid block whose
                                          delay was clamped
=============== ===== =================== =====================================================

4.2 Delay and clamp
~~~~~~~~~~~~~~~~~~~

The delay of a word is ``cfg.farrow_force_mu`` when ``cfg.farrow_force_en`` is high and
``in_side.mu`` otherwise, in units of ``2^-11`` sample. It is clamped to +-``MU_LIMIT`` (1024,
half a sample). ``out_clamp`` is high with the output word that carries ``first`` and ``valid``
when that word's delay was clamped, so the register block counts one event per block. Every
input word gives one output word ``LAT_FARROW`` = 8 clocks later, whatever the delay, so no
sample is ever slipped or repeated.

4.3 Filter
~~~~~~~~~~

Output sample ``n`` is the input at fractional position ``n + mu``, ``y[n] = x(n + mu)``. With
``mu = -tau`` this cancels the late sampling that ``tau`` measures. The filter is a cubic Farrow
structure on the five samples ``x[n-2]`` to ``x[n+2]``:

    ``y = x[n] + mu B1 + mu^2 B2 + mu^3 B3``

    ``B1 = c11 (x[n+1] - x[n-1]) + c12 (x[n+2] - x[n-2])``

    ``B2 = c20 x[n] + c21 (x[n+1] + x[n-1]) + c22 (x[n+2] + x[n-2])``

    ``B3 = c31 (x[n+1] - x[n-1]) + c32 (x[n+2] - x[n-2])``

The coefficients come from a least-squares fit of ``exp(j 2 pi f mu)`` over ``|f| <= 0.28 Fs``
and ``|mu| <= 0.5``, with ``y = x[n]`` exact at ``mu`` = 0. They are stored with 14 fraction bits
as listed below. Samples from the words before and after a word are used as they are, and the
next word's first two samples are taken from the input port.

======= ========== ======= ==========
Name    Value      Name    Value
======= ========== ======= ==========
c11     12830      c22     -959
c12     -2723      c31     -5073
c20     -21407     c32     3040
c21     11637
======= ========== ======= ==========

The arithmetic is fixed as follows, so that a model can match it bit for bit. The powers are
``mu1 = mu * 2^5``, ``mu2 = (mu^2 + 2^5) >> 6`` and ``mu3 = (mu^3 + 2^16) >> 17``, each with 16
fraction bits. Each branch sum ``B`` is formed exactly with 14 fraction bits and rounded to 2
(add ``2^11``, shift right 12). The output is
``(x[n] * 2^18 + 2^17 + B1 mu1 + B2 mu2 + B3 mu3) >> 18``, saturated to 16 bits. Shifts are
arithmetic.

The stages are: s0 input register and clamp, s1 pre-sums, s2 branch products, s3 branch sums,
s4 power products, s5 polynomial sum, s6 saturation, s7 output register.

4.4 Accuracy
~~~~~~~~~~~~

The SQNR of the interpolator against an ideal fractional delay, for a root-raised-cosine signal
with roll-off 0.1 at two samples per symbol and a component rms of about 4,200, is at least
41.4 dB over ``|mu| <= 0.5`` and falls to its lowest at ``|mu|`` = 0.5. The measured values are
in section 5.

5. Verification
---------------

The unit tests run in Verilator from ``dv/unit/front/run.sh`` with fixed seeds, each against a NumPy
model written from this specification, and ``make unit-front`` runs them as part of ``make test``.
The testbenches drive the units from vector files and write every output word, and the Python checks
compare them with the models. The bound checkers of the three units are active in every run. The
tests and their results are listed below.

=================================== ============================================================
Test                                Result
=================================== ============================================================
Deskew, all loops off, lane skews   0 mismatches over 412 words, ``16 * code`` exact, rejected
0, 108, 127 and 20 samples, 10 %    words entered as zeros, sideband delayed by exactly 10
of words rejected with random codes clocks
Loops on, X and Y at 30 and 35      Settled over 8,500 words, measured over 6,000 before and
codes rms, DC offsets of 3 to 9     after the rejected burst. Residual DC below 0.4 % of rms,
codes, Q gain 0.85 and 1.15, skew   power within 0.2 % of target, quadrature skew below 0.003
8 and -5 degrees, lane skew         rad, Q/I gain within 0.2 %, SNR of the affine fit 37.5 to
                                    39.1 dB (8-bit codes). Loops at shifts DC 9, gain 7, I/Q 8
Hold across 300 rejected words      Scale moved by 0.18 % and 0.05 %, DC by 0.25 % of rms over
with random codes                   200 words on each side, within the 1 % bound
Farrow, bit exact                   0 mismatches against the model over 398 words, 12 delays
Farrow SQNR, ideal delay            83.4 dB at 0, 45.1 at 0.25, 41.4 to 41.7 at 0.5 sample
Farrow clamp                        Delays of 0.75, -1.0 and forced -0.63 sample clamp to 0.5,
                                    24 clamp events for 24 blocks, 377 valid words in and out
Detector open loop, 1024 points     57 averages, ``out_tau`` within 2 LSB of the model at every
                                    clock. Delays 0.3, -0.45, 0.8, -0.9, 0.1 sample measured
                                    within 0.003 sample (mean). ``mu`` exact at every clock
Detector open loop, 256 points      Same checks, delays measured within 0.017 sample (mean)
Detector closed loop, 1024 points   Clock offset of 2.8 ppm, 12 blocks of upstream delay,
                                    reset values: mean ``tau`` 0.0096 sample and ``|phi|`` below
                                    0.027 over the last 40 %, word 0x8BBF against 0x8BBB needed
Detector closed loop, 256 points    48 blocks of delay: mean ``tau`` 0.0006, ``|phi|`` below
                                    0.036, word within 14 LSB of the need
=================================== ============================================================

The figures of the loops are those of the seed that ``make unit-front`` runs. ``make
test-front-seeds`` runs the same part on seeds 1 to 10, outside CI, where the quadrature skew
read at most 0.0066 rad and the hold's scale change at most 0.73 %.

The closed loop starts from a phase of 0.3 sample with the word at mid-scale. While it acquires
the offset the phase reaches 0.84 sample in the large build, where the Farrow clamps, before the
loop settles in about 8,000 blocks.

``make test-front-level`` runs the detector's open-loop and closed-loop tests again in both builds,
outside CI, with the bins scaled from the nominal level of section 3.2 down to 1/128 of it in
steps of two. Down to 1/16 every level must pass the detector checks of the table above, and the
lower levels are run only to report where the detector stops passing them.

``run.sh`` runs more parts of the ADC interface test, whose figures are not in the table above.
The reset part sends accepted words with the loops off and lane skews of 37, 5, 127 and 90 samples,
and resets the unit twice in mid-traffic, for six words and for one. It checks that words in flight
when the reset asserts do not leave as valid, that words in reset enter as zeros, and every other
word against ``16 * code`` after deskew, except the word after each one dropped, which holds samples
of it. The narrow part builds the unit at 16 samples a word and repeats the deskew test with the
loops off, at skews of a word and more. The part ``adc_reset16`` repeats the reset part at 16
samples a word, where the skew of 127 samples reaches eight words back, past a reset of one word,
into words dropped in flight.

The loop reset part (``adc_loop_reset``) runs the loops at shifts of 6 on the impaired signal of
the loop test and resets the unit six times once they have settled: alone after 40 rejected words,
in traffic for six clocks, for one clock and for two clocks with a change of the loop shifts, and
twice with the clock stopped while the reset asserts, then restarted for one and for five rising
edges in reset. Before each reset the states fitted from the outputs must lie away from their
reset values, by 20 % in gain, 0.05 in ``rho`` and ``beta`` and two codes of DC. After each reset
the unit receives codes of plus or minus 64 on which every loop update of section 2.4 is zero from
the reset state, so every word from the reset on, the word in the first clock after release
included, must leave as ``16 * code`` after deskew, with the words in reset as zeros. A run of
the same words with the resets taken out failed this check in every variant. In every reset part
the reset asserts and releases at a falling edge of ``clk``.

These tests do not cover a change of deskew in traffic, gain targets other than 2048, the
detector under residual dispersion or frequency offset, the loops at 16 samples a word, a reset
pulse with no rising edge of ``clk`` in it, or a reset in mid-traffic of the timing detector and
the Farrow interpolator.
