MIMO equalizer
==============

1. Design
---------

The equalizer (``bmj_mimo``) is a T/2-spaced 2x2 butterfly with 15 complex taps on each of the
four paths xx, xy, yx and yy, where the first letter names the output polarization and the second
the input. Each clock it takes 128 samples per polarization and delivers 64 symbols per
polarization at the symbol scale ``SYM_UNIT``. The taps are adapted by block updates. A fixed
subset of the symbols of every word is held, together with its input window, until carrier
recovery returns the decision and phase for it. Their gradients are summed over an update period
and the new taps are written at a fixed delay, the same in every error mode.

The unit is split into the submodules below.

============================ ===================================================================
Module                       Contents
============================ ===================================================================
``bmj_mimo_filter``          Word registers, sample and gradient windows, 16 filter slices
``bmj_mimo_filter_slice``    240 complex products and adder trees of four output symbols
``bmj_mimo_ctrl``            Update periods, mode sequencing, tags of the output words
``bmj_mimo_grad_delay``      Gradient symbols, their windows and tags until the return
``bmj_mimo_error``           CMA, radius-directed and decision-directed errors
``bmj_mimo_gradient``        Gradient products and the period sums
``bmj_mimo_taps``            Tap registers, update, polarization guard, reinit
``bmj_mimo_pkg``             Constants, formats and types of the unit
============================ ===================================================================

The filter is built from slices of ``SLICE_SYMS`` = 4 output symbols on both polarizations. A slice
takes 21 samples of each input polarization and the whole tap bank, and registers its products and
its outputs, so synthesis can take one slice alone and time the filter with its slices as boxes.
Every stage holds one multiply or at most two adder levels and every product is registered. The
latency of 6 clocks is the input word register, the product stage, three adder stages and the
rounding stage. The first six samples of the next word are taken straight from the input port, which
the Farrow interpolator drives from a register, so no word waits for its successor.

The gradient delay keeps its windows (52 words of 3,840 bits) and its gradient symbols (42 words of
256 bits) in two circular buffers behind the 1R1W RAM wrapper, each 64 words deep, with registered
write and read data. Their tags stay in flops. Both buffers are read on every clock from the second
clock after reset, so their wrappers are built without the output hold register.
The window buffer is split into six wrappers of 640 bits, ten register-file macros each, and every
wrapper has its own copy of the write and read pointers and the read enable. One pointer register
would otherwise drive the address pins of 60 macros, which misses the clock. Both buffers scale
with the gradient symbols, so one gradient symbol a clock keeps 960 bits of windows in a wrapper
of 640 bits and one of 320 bits, and 64 bits of symbols.

2. Ports
--------

The ports are listed below at the default width. Types are those of ``bmj_pkg``.

================ ====== ======================= ==================================================
Port             Dir    Type                    Description
================ ====== ======================= ==================================================
``clk``          in     logic                   Datapath clock
``rst_n``        in     logic                   Channel reset, active low
``cfg``          in     ``ch_cfg_t``            Committed configuration, ``mimo_*`` fields used
``in_reinit``    in     logic                   One-clock command, see section 8
``in_x``         in     ``cpx_t [127:0]``       X samples at T/2, index 0 earliest
``in_y``         in     ``cpx_t [127:0]``       Y samples at T/2
``in_side``      in     ``side_t``              Word sideband (valid, modulation)
``out_x``        out    ``cpx_t [63:0]``        X symbols, ``SYM_UNIT`` scale
``out_y``        out    ``cpx_t [63:0]``        Y symbols
``out_side``     out    ``side_t``              ``in_side`` delayed by ``LAT_MIMO``
``in_grad``      in     ``grad_ret_t``          Decisions and phases of the gradient symbols
``out_mode``     out    ``eq_mode_e``           Error mode of the word on ``out_x``/``out_y``
``out_updates``  out    logic [15:0]            Updates in effect on the current output word
================ ====== ======================= ==================================================

``out_side`` and the data leave exactly ``LAT_MIMO`` = 6 clocks after ``in_side`` and the data
that entered with it. ``in_grad`` for the word that left at clock t is sampled at clock
t + ``LAT_GRAD_RET`` (t + 44). Its ``valid`` must equal the ``out_side.valid`` of that word.

The width is set by the parameters below. The shipped builds use their defaults.

====================== ================== ==========================================================
Parameter              Default            Description
====================== ================== ==========================================================
``SYMBOLS``            64 (``SYMS``)      Symbols per clock and polarization, a multiple of 4. The
                                          input ports take 2 x ``SYMBOLS`` samples.
``UPDATE_SYMBOLS``     4 (``GRAD_SYMS``)  Gradient symbols per clock and polarization, 1, 2 or 4.
                                          It sizes the gradient delay, the errors and the gradient
                                          products.
====================== ================== ==========================================================

The gradient symbols of a word are the outputs u x ``SYMBOLS`` / ``UPDATE_SYMBOLS``, for u = 0 to
``UPDATE_SYMBOLS`` - 1. ``in_grad`` keeps its four entries at every width, and the unit reads the
entries u x 4 / ``UPDATE_SYMBOLS`` of it, which carrier recovery fills for the same symbols. The
other entries are not read.

A reduced width serves to lay the unit out. At 4 symbols a clock it keeps the control path, the
word history and one whole filter slice. The filter cannot go below one slice, because every
output needs the last seven samples of the word before and the first six of the word after, and
fewer than 4 symbols would need a second word of lookahead and one more clock of latency.

With fewer gradient symbols the equalizer still runs the rules of section 5, on fewer symbols.
A period sum then holds 16 x ``UPDATE_SYMBOLS`` terms per path and tap instead of 64, so for the
same steps each update moves the taps by about ``UPDATE_SYMBOLS``/4 of the full-width amount, with
a noisier gradient. The expected gradient differs only in scale, so the equalizer aims at the
same taps and gets there more slowly. The update delay, the periods and the mode sequencing are
unchanged. Lowering each step ``mu`` by log2(4 / ``UPDATE_SYMBOLS``) gives back the step size per
update. The unit test runs a reduced width outside CI (``make test-mimo-reduced``) at one and at two
gradient symbols, with each step lowered so, and both converge to the model's taps bit for bit.

3. Formats
----------

The number formats are given below. All are two's complement.

===================== ======== ========================================================
Quantity              Bits     Format
===================== ======== ========================================================
Input sample          16+16    Integer, nominal 1,448 rms per complex sample
Output symbol         16+16    Integer, a unit-power point is 4,096 (``SYM_UNIT``)
Filter tap            16+16    Q4.12, range -8 to +8
Tap register          29+29    Q4.25, the filter uses its top 16 bits (truncation)
Centre spike          16       11,585 (2.8284, the gain from 1,448 rms to 4,096)
Error e               16+16    Symbol scale, saturated
Gradient sum S        40+40    Integer, e times input sample
Sine and cosine       16       Q1.14, quarter-wave table, 12-bit phase
===================== ======== ========================================================

4. Filter
---------

Output symbol i (0 to 63) of a word is centred on input sample 2i of the same word. With tap
index k running from 0 to 14,

    y_o[i] = sum over p in {x, y}, k = 0..14 of h_op[k] * s_p[2i + k - 7]

so tap 7 is the centre, tap 0 multiplies the earliest sample and tap 14 the latest. Samples
before index 0 are the last seven samples of the previous clock word and samples past index 127
are the first six of the next clock word, whatever the valid flags of those words. The sum is
exact, and the result is round(sum / 2^12) with halves rounded up, saturated to 16 bits.

Taps start as centre spikes on xx and yy (h_xx[7] = h_yy[7] = 11,585, all others zero) after
reset and after a reinit.

5. Update rule
--------------

5.1 Periods
~~~~~~~~~~~

Valid output words are counted in update periods of U = 16 words from reset or a reinit. Invalid
words are not counted and contribute nothing. The gradient symbols of a word are its outputs
g * ``GRAD_STRIDE`` (0, 16, 32, 48) on both polarizations, with their input windows
s_p[2i + k - 7]. A reduced width takes the subset of section 2. The configuration fields of the
update (freeze, step, force, limits) are read on the clock at which the last word of the period
is on the output port (t_last).

5.2 Errors
~~~~~~~~~~

The error of a gradient symbol y of output o depends on the mode of the period and on the
modulation of the word (``side.modulation``).

=========== ============================================================================
Mode        Error
=========== ============================================================================
CMA         e = y (R2 - P), R2 = 1.0 for QPSK and 1.32 for 16QAM
RDE         e = y (R2 - P), R2 the nearest 16QAM ring, or 1.0 for QPSK words
DD          e = d exp(+j theta) - y, with d and theta of the same symbol from ``in_grad``
=========== ============================================================================

Here P = min(\|y\|^2 / 4096^2, 8). The 16QAM rings are R2 = 0.2, 1.0 and 1.8, chosen by P below
0.5236, below 1.3708, or above. In DD mode a word whose return is not valid gives e = 0.

The fixed-point forms are exact and are these:

* P in Q.12 is min(floor((y_re^2 + y_im^2) / 2^12), 32768). R2 in Q.12 is 4096 (QPSK), 5407
  (CMA 16QAM), and 819, 4096 or 7373 for the rings, with the ring edges at 2145 and 5615
  (P below the edge selects the inner ring). q = R2 - P, and
  e = sat16(floor((y * q + 2^11) / 2^12)) for each component.
* The phase index is floor((theta + 8) / 16) mod 4096. Cosine and sine come from the quarter-wave
  table round(2^14 cos(2 pi a / 4096)) and round(2^14 sin(2 pi a / 4096)), a = 0 to 1023, folded
  by the top two index bits. The target is sat16(floor((d * (cos + j sin) + 2^13) / 2^14)) per
  component and e = sat16(target - y).

5.3 Tap update
~~~~~~~~~~~~~~

For each path op and tap k the period sum is

    S_op[k] = sum over the words of the period and g = 0..3 of e_o[g] * conj(s_p[32g + k - 7])

and the update is h <- h + 2^-(mu + 25) S_op[k], where mu is ``cfg.mimo_mu_cma``,
``mimo_mu_rde`` or ``mimo_mu_dd`` for the mode of the period. On the 29-bit tap registers this is
h_reg <- sat29(h_reg + floor(S / 2^mu)). For an input level of 1,448 rms the normalized step is
about 2^-(mu+4) per gradient symbol.

5.4 Update delay
~~~~~~~~~~~~~~~~

The new taps are first used by the output word that leaves D_UPD = 60 clocks after the last word
of the period left (t_last + 60), and ``out_updates`` counts the update from that word on.
D_UPD is one build constant for all three modes, because the CMA and RDE errors are formed in the
same pipeline slot as the DD error. It is the return latency (44), ten update stages, the tap
write and the five filter stages behind the taps. With U = 16 an update is one period old plus
about 3.75 periods of delay when it lands.

6. Mode sequencing
------------------

After reset or a reinit the mode is CMA. At the end of every period, with the period's mode m,
the number n of updates applied in m before this one, and apply = not ``cfg.mimo_freeze``:

1. n' = n + 1 if apply, else n (saturating at 65535).
2. If ``cfg.mimo_force_en`` is set the next mode is ``cfg.mimo_force_mode`` (code 3 runs as DD).
3. Otherwise CMA with n' at or above ``cfg.mimo_cma_updates`` moves to RDE if the last word of
   the period is 16QAM and to DD if it is QPSK, and RDE with n' at or above
   ``cfg.mimo_rde_updates`` moves to DD. DD stays in DD.
4. n restarts from zero when the mode changes and is n' otherwise.

The next period runs in the new mode, so a mode change takes effect at an update boundary and
``out_mode`` changes with the first word after the period's last word. Because the rule is
applied at the end of a period, the first period after a reinit is always CMA and a limit of 0
behaves as 1. Releasing the force continues the sequence from the forced mode and its count.

A frozen period (``cfg.mimo_freeze`` set at t_last) writes no taps and does not count, so taps
hold from t_last + 60 of the first frozen period. Updates of earlier periods still land.

7. Polarization guard
---------------------

The update that brings the CMA count n' to 32 (``GUARD_UPDATES``) writes the X row as usual and
replaces the Y row by the conjugate time reverse of the new X row,

    h_yy[k] = conj(h_xx[14 - k]),   h_yx[k] = -conj(h_xy[14 - k]),

which is the second row of the inverse of a lossless polarization channel with the same first
row. Y therefore starts from the polarization orthogonal to X. Negation saturates (-2^28 becomes
2^28 - 1). The guard fires once per entry into CMA, including a forced CMA.

8. Reinit and reset
-------------------

``in_reinit`` asserted for one clock at clock r acts on the input word that enters at r. The
output word that leaves at r + 6 is the first built with centre spikes, ``out_mode`` is CMA and
``out_updates`` is 0 from that clock, and the period count restarts with the first valid word
that leaves at r + 6 or later. Every update of a period whose last word left before r + 6 that
has not taken effect by r + 6 is dropped, and so is the partial period. A reinit during the 6
clocks after another one simply restarts from the later one.

``rst_n`` resets the tap registers to centre spikes and all control state (periods, mode, counts,
tags, sideband). Data registers are not reset. The data of a word marked invalid
(``out_side.valid`` low) is undefined, and this includes the words that leave in the first 6
clocks after a reset ends, whatever the length of the reset.

9. Verification
---------------

The unit testbench (``dv/unit/mimo``) drives the design in Verilator from stimulus files and
a behavioural carrier return that answers every valid output word, 44 clocks later, with the
transmitted symbols as decisions and the channel's constant phase as theta. A NumPy model written
from this section checks the results:

* the sideband of every word against the input sideband 6 clocks earlier (latency);
* every output word bit-exact against section 4, using the tap registers of the design;
* every tap register change against sections 5 and 7 bit-exact, at exactly t_last + 55 (the
  register change that the output sees at t_last + 60), and no change at any other clock;
* ``out_mode`` and ``out_updates`` on every clock against section 6;
* the output SNR in DD mode against a floating-point equalizer running the same rules.

The bound checker asserts the latency of the sideband, the timing of the return valid, that the
mode changes only at a period end or a reinit, that ``out_updates`` only holds, steps by one or
clears, that the taps change only on a load or an update write, and that no update is written in
the clocks after a reinit load.

The signals are QPSK and 16QAM at 2 samples per symbol with root-raised-cosine pulses (roll-off
0.25), a three-tap complex ISI channel, a random polarization rotation, a constant carrier phase and
occasional invalid words. Unless a scenario changes them, the steps are mu = 6 (CMA), 7 (RDE) and 6
(DD) and the limits are 100 CMA and 100 RDE updates. The results of the scenarios are below (seeds
fixed, ``make unit-mimo``, part of ``make test``). The SNR is that of y exp(-j theta) against the
sent symbols over the last converged words, both polarizations together.

================= ============================================================ =================
Scenario          Content                                                      Result
================= ============================================================ =================
qam16_sequence    16QAM, Es/N0 18 dB, CMA 100, RDE 100, then DD, 16,000 clocks DD SNR 17.46 dB,
                                                                               model 17.46 dB
qpsk_sequence     QPSK, Es/N0 12 dB, CMA 100, then DD, 9,000 clocks            DD SNR 11.85 dB,
                                                                               model 11.85 dB
controls          Forced DD from the start (phase 2.2 rad), freeze, forced     DD SNR 16.22 dB,
                  RDE and CMA, release, two reinits five clocks apart, and a   model 16.22 dB
                  third reinit three clocks ahead of a pending tap write
guard             QPSK, CMA only, rotation near 45 degrees, guard at update 32 Both outputs
                                                                               separated
qam16_grad1       ``qam16_sequence`` at one gradient symbol, mu 4, 5 and 4     DD SNR 17.14 dB,
                  (``make test-mimo-reduced``)                                 model 17.14 dB
qpsk_grad2        ``qpsk_sequence`` at two gradient symbols, mu 5, 6 and 5     DD SNR 11.74 dB,
                  (``make test-mimo-reduced``)                                 model 11.74 dB
================= ============================================================ =================

The 0.3 dB penalty limit of the specification is checked on each DD scenario, and the penalty
measured is below 0.01 dB in all three, and in the two reduced-width scenarios, which match the
model in every output word and tap write. The test of ``make unit-mimo`` took 337 to 346 s and 444
to 461 CPU seconds on a machine shared with other jobs, and ends at its first failed scenario. It
has not been run in the second simulator. Forced
DD from centre spikes converges only with the sign of theta stated in section 5.2, so the controls
scenario also checks that sign. No stimulus was found in which CMA without the guard converged both
outputs to one polarization (36 random lossless, differential-delay and lossy channels were tried in
the model), so the guard is checked for its exact write and for separated outputs, not for
recovering a case that fails without it.

The gradient delay has a testbench of its own, which drives random words, tags, clears and reset
pulses and compares every output against a shift-register model. It runs at 4 and at 1 gradient
symbols. The unit is also linted at 4 symbols a clock with 4 and with 1 gradient symbols.
