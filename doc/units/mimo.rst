MIMO equalizer
==============

1. Design
---------

The equalizer (``bmj_mimo``) is a T/2-spaced 2x2 butterfly with 15 complex taps on each of the
four paths xx, xy, yx and yy, where the first letter names the output polarization and the second
the input. Each clock it takes 128 samples per polarization and delivers 64 symbols per
polarization at the symbol scale ``SYM_UNIT``. The taps are adapted by block updates. Four
symbols of every word, at positions that advance by one from word to word, are held together with
their input windows until carrier recovery returns the decision and phase for them. Their
gradients are summed over an update period and the new taps are written at a fixed delay, the same
in every error mode.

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
the Farrow interpolator drives from a register, so no word waits for its successor. The gradient
windows are selected from the same sample window by the place of the word in its update period
(section 5.1), which a register beside the word register holds in one copy for each gradient
symbol and polarization, so no select drives the whole 3,840 bits of windows.

The gradient delay keeps its windows (76 words of 3,840 bits) and its gradient symbols (66 words of
256 bits) in two circular buffers behind the 1R1W RAM wrapper, with registered write and read data.
The window buffer is 128 words deep. The symbol buffer needs 63 words ahead of its read stages and
is 64 words deep. Their tags stay in flops. Both buffers are read on every clock from the second
clock after reset, so their wrappers are built without the output hold register.
The window buffer is split into six wrappers of 640 bits, each with two banks of ten register-file
macros (20 macros, 120 in all), and every wrapper has its own copy of the write and read pointers
and the read enable. One pointer register would otherwise drive the address pins of 120 macros,
which misses the clock. Both buffers scale with the gradient symbols, so one gradient symbol a
clock keeps 960 bits of windows in a wrapper of 640 bits and one of 320 bits, and 64 bits of
symbols.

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
``out_side``     out    ``side_t``              ``in_side`` delayed, ``grad_pos`` written
``in_grad``      in     ``grad_ret_t``          Decisions and phases of the gradient symbols
``out_mode``     out    ``eq_mode_e``           Error mode of the word on ``out_x``/``out_y``
``out_updates``  out    logic [15:0]            Updates in effect on the current output word
================ ====== ======================= ==================================================

``out_side`` and the data leave exactly ``LAT_MIMO`` = 6 clocks after ``in_side`` and the data
that entered with it. Every field of ``out_side`` is that of ``in_side`` except ``grad_pos``, which
the equalizer writes with the place of the word (section 5.1). The value of ``in_side.grad_pos``
is not read. ``in_grad`` for the word that left at clock t is sampled at clock
t + ``LAT_GRAD_RET`` (t + 68). Its ``valid`` must equal the ``out_side.valid`` of that word, and
its entries must belong to the gradient symbols that ``out_side.grad_pos`` of that word names.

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

With ``T`` = ``SYMBOLS`` / ``UPDATE_SYMBOLS``, the gradient symbols of the word at place j are the
outputs u x ``T`` + (j mod ``T``), for u = 0 to ``UPDATE_SYMBOLS`` - 1. ``in_grad`` keeps its four
entries at every width, and the unit reads the entries u x 4 / ``UPDATE_SYMBOLS`` of it, which
carrier recovery must fill for the same symbols. The other entries are not read.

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
CMA radius            16       Unsigned Q.12, ``cfg.mimo_cma_radius``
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
words are not counted and contribute nothing. The place j of a word (0 to 15) is the number of
valid words that entered the equalizer before it since reset or the last reinit, modulo 16. The
word that enters with a reinit has place 0, and an invalid word has the place that the next valid
word takes, unless a reinit comes first. A period ends with its valid word at place 15. The
equalizer writes j into ``grad_pos`` of the output sideband, so carrier recovery can return the
decisions of the same symbols.

The gradient symbols of the word at place j are its outputs 16 g + j (g = 0 to 3) on both
polarizations, with their input windows s_p[2 (16 g + j) + k - 7]. Over a period every position of
the word is used once, so symbols at a fixed position of every word, such as pilots every ``P``
symbols, make up exactly their own share of the gradient symbols wherever they sit. With fixed
gradient symbols, pilots at a position that is a multiple of 16 would be half of them at ``P`` = 32
and all of them at ``P`` = 16. A reduced width takes the subset of section 2. The configuration
fields of the update (freeze, step, force, limits) are read on the clock at which the last word of
the period is on the output port (t_last).

5.2 Errors
~~~~~~~~~~

The error of a gradient symbol y of output o depends on the mode of the period and on the
modulation of the word (``side.modulation``).

=========== ============================================================================
Mode        Error
=========== ============================================================================
CMA         e = y (R2 - P), R2 = 1.0 for QPSK and ``cfg.mimo_cma_radius`` for 16QAM
RDE         e = y (R2 - P), R2 the nearest 16QAM ring, or 1.0 for QPSK words
DD          e = d exp(+j theta) - y, with d and theta of the same symbol from ``in_grad``
=========== ============================================================================

Here P = min(\|y\|^2 / 4096^2, 8). The 16QAM rings are R2 = 0.2, 1.0 and 1.8, chosen by P below
0.5236, below 1.3708, or above. In DD mode a word whose return is not valid gives e = 0.

The fixed-point forms are exact and are these:

* P in Q.12 is min(floor((y_re^2 + y_im^2) / 2^12), 32768). R2 in Q.12 is 4096 (QPSK),
  ``cfg.mimo_cma_radius`` (CMA 16QAM, 0 to 65535), and 819, 4096 or 7373 for the rings, with the
  ring edges at 2145 and 5615 (P below the edge selects the inner ring). q = R2 - P exactly, and
  e = sat16(floor((y * q + 2^11) / 2^12)) for each component.
* ``cfg.mimo_cma_radius`` is read in the clock in which the word's return is sampled at
  ``in_grad``.
* The phase index is floor((theta + 8) / 16) mod 4096. Cosine and sine come from the quarter-wave
  table round(2^14 cos(2 pi a / 4096)) and round(2^14 sin(2 pi a / 4096)), a = 0 to 1023, folded
  by the top two index bits. The target is sat16(floor((d * (cos + j sin) + 2^13) / 2^14)) per
  component and e = sat16(target - y).

5.3 Tap update
~~~~~~~~~~~~~~

For each path op and tap k the period sum is

    S_op[k] = sum over the words j of the period and g = 0..3 of e_o[g] * conj(s_p[32 g + 2 j + k - 7])

and the update is h <- h + 2^-(mu + 25) S_op[k], where mu is ``cfg.mimo_mu_cma``,
``mimo_mu_rde`` or ``mimo_mu_dd`` for the mode of the period. On the 29-bit tap registers this is
h_reg <- sat29(h_reg + floor(S / 2^mu)). For an input level of 1,448 rms the normalized step is
about 2^-(mu+4) per gradient symbol.

5.4 Update delay
~~~~~~~~~~~~~~~~

The new taps are first used by the output word that leaves D_UPD = 84 clocks after the last word
of the period left (t_last + 84), and ``out_updates`` counts the update from that word on. The tap
registers change at t_last + 79. D_UPD is one build constant for all three modes, because the CMA
and RDE errors are formed in the same pipeline slot as the DD error. It is the return latency
(68, which includes the 24 clocks of the pilot unit), ten update stages, the tap write and the
five filter stages behind the taps. With U = 16 an update is one period old plus about 5.25
periods of delay when it lands.

5.5 CMA radius
~~~~~~~~~~~~~~

The constant modulus of a probabilistically shaped signal differs from that of uniform 16QAM, and
pilots on the corners raise it, so the CMA radius of 16QAM words is a setting (``CMA_RADIUS``).
Its reset value of 5407 is the radius of uniform 16QAM. QPSK words keep 4096, pilots included,
because every QPSK point and every pilot of a QPSK signal has the same modulus. The rings of the
radius-directed mode are fixed, because shaping keeps the 16QAM grid.

The radius that makes the equalizer settle with the grid at the symbol scale is
R2 = E[\|s\|^4] / E[\|s\|^2] over the transmitted stream, data and pilots, with s on the uniform
16QAM grid of unit mean power. The data follow Maxwell-Boltzmann weights proportional to
exp(-nu * 10 * \|s\|^2) for the entropy in bits per symbol, and a 1 / ``P`` share of the symbols
are corner pilots with \|s\|^2 = 1.8. The following table gives the setting round(4096 * R2),
computed by ``dv/model/pilot_tables.py`` (section shaping).

=======  ======  ===========  ========  ========  ========
Entropy  nu      No pilots    P = 16    P = 32    P = 64
=======  ======  ===========  ========  ========  ========
3.2      0.2207  3285         4171      3767      3537
3.3      0.2012  3472         4270      3903      3697
3.4      0.1818  3660         4375      4044      3859
3.5      0.1623  3851         4488      4191      4027
3.6      0.1420  4050         4612      4348      4204
3.7      0.1205  4261         4751      4519      4394
3.8      0.0965  4496         4914      4715      4608
3.9      0.0670  4783         5124      4960      4873
4.0      0       5407         5617      5515      5461
=======  ======  ===========  ========  ========  ========

At 4 bits the signal is uniform 16QAM, and the reset value is the entry without pilots.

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
hold from t_last + 84 of the first frozen period. Updates of earlier periods still land.

6.1 Start on shaped 16QAM
~~~~~~~~~~~~~~~~~~~~~~~~~

Blind CMA separates the polarizations by the constant-modulus cost, which weakens as the signal
approaches a Gaussian one. The normalized kurtosis E[\|s\|^4] / E[\|s\|^2]^2 is 1.32 for uniform
16QAM, 1.68 at 3.6 bits and 1.85 at 3.2 bits, against 2 for a Gaussian signal. On some rotations
CMA then leaves both outputs mixed, and the decision-directed mode cannot recover them. The
following table gives the SNR over words 4,000 to 5,990 of 16QAM at Es/N0 = 18 dB with eight
random rotations (seeds 2101 to 2108), the CMA radius of the symbols that CMA sees, ring select in
the frequency-offset unit and ``AVG_LOG2`` = 10, computed by ``dv/model/pilot_figures.py``
(section equalizer). A dash marks outputs that are not separated or an SNR below 10 dB.

=======  ============  =====  =====  =====  =====  =====  =====  =====  =====
Entropy  Start         2101   2102   2103   2104   2105   2106   2107   2108
=======  ============  =====  =====  =====  =====  =====  =====  =====  =====
3.2      Shaped        -      16.48  16.63  -      16.33  16.41  -      16.55
3.6      Shaped        -      16.92  16.96  14.44  16.97  16.95  16.89  16.91
4.0      Uniform       17.32  17.32  17.37  17.38  17.36  17.33  17.34  17.35
3.2      Uniform to    14.74  14.75  14.75  14.80  14.77  14.77  14.78  14.74
         word 3,000
=======  ============  =====  =====  =====  =====  =====  =====  =====  =====

The blind start of the equalizer is therefore specified for QPSK and uniform 16QAM only. A link
with shaped 16QAM starts with uniform 16QAM and shapes its symbols once ``STATUS.MIMO_MODE`` reads
decision directed, which the last row does at word 3,000. The decision-directed mode then follows
the shaped signal on every rotation of the table. Pilots do not help here, because the pilot unit
needs separated outputs to find them.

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
that leaves at r + 6 or later. The word that enters at r has place 0. Every update of a period whose last word left before r + 6 that
has not taken effect by r + 6 is dropped, and so is the partial period. A reinit during the 6
clocks after another one simply restarts from the later one.

``rst_n`` resets the tap registers to centre spikes and all control state (periods, mode, counts,
tags, sideband). Data registers are not reset. The data of a word marked invalid
(``out_side.valid`` low) is undefined, and this includes the words that leave in the first 6
clocks after a reset ends, whatever the length of the reset.

9. Verification
---------------

The results of this section were measured before the places of section 5.1, the CMA radius
setting of section 5.5 and the return latency of 68 clocks, on a design with fixed gradient
symbols and a return at 44 clocks. The testbench and model described here are of that design.
On the present design the testbench stops at its first check of ``out_side``, which does not
expect ``grad_pos``, so none of the scenarios below has been run on it.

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
