=============================
Blind dispersion estimator
=============================

.. sectnum::

Design
======

One estimator serves every channel. Each channel has a capture controller with its own capture RAM,
which takes a snapshot of the corrected samples at the ADC interface output. A round-robin
scheduler grants the shared engine to one channel at a time for a whole sweep. The engine
transforms the snapshot once into a spectrum RAM, estimates the carrier offset from the centroid of
the power spectrum, and then runs one pass over the stored spectra per trial dispersion. A trial
multiplies every bin by a quadratic phase centred on the offset estimate, returns each block to
the time domain and measures the variance of ``|x|^2 + |y|^2`` at the better of the two sample
phases. The smallest variance of a coarse pass and then of a fine pass gives the result.

The estimator reads the taps and writes only its own outputs. It never writes a coefficient bank or
any other state of the live datapath, and software applies a result by writing the channel's
``DISP`` register.

The following table gives the build figures.

==========================================  ===========  ===========
Figure                                      Small build  Large build
==========================================  ===========  ===========
``FFT_POINTS`` (N)                          256          1024
Blocks per polarization (50 % overlap)      63           15
Spectrum rows (clocks per pass)             1,008        960
Coarse trials (500 ps/nm)                   49           201
Fine trials (20 ps/nm, at most)             51           51
Samples per sample phase in a cost (n)      4,032        3,840
Abort drain (``DRAIN_CLOCKS``)              61           89
==========================================  ===========  ===========

Ports
=====

The following table lists the ports of ``bmj_est``. Types are those of ``bmj_pkg``. Parameters are
``NUM_CHANNELS``, ``FFT_POINTS`` and ``DISP_MAX``. A fourth, ``ENGINE_LANES`` (default
``EST_LANES``, 32), sets the points per clock of both transforms and of the coefficient, centroid
and cost lanes. The shipped builds keep the default. Other values (a power of 2 from 8 to 64, with
at most 32 clocks a block) serve reduced layouts and one test only, and a narrower engine takes
proportionally longer for a sweep.

=====================  =====  =================================================  ================================================
Port                   Dir    Type                                               Meaning
=====================  =====  =================================================  ================================================
``clk``                in     ``logic``                                          Clock
``rst_n``              in     ``logic``                                          Global reset, active low
``ch_in_reset``        in     ``logic [NUM_CHANNELS-1:0]``                       Channel in reset, from the channel's reset flop
``tap_x``, ``tap_y``   in     ``cpx_t [NUM_CHANNELS-1:0][127:0]``                ADC interface output words
``tap_valid``          in     ``logic [NUM_CHANNELS-1:0]``                       Tap word valid
``start``              in     ``logic [NUM_CHANNELS-1:0]``                       One-clock sweep start
``busy``               out    ``logic [NUM_CHANNELS-1:0]``                       Capture, request or sweep pending
``done``               out    ``logic [NUM_CHANNELS-1:0]``                       One-clock pulse, result written
``start_error``        out    ``logic [NUM_CHANNELS-1:0]``                       One-clock pulse, a start was ignored
``result_disp``        out    ``logic signed [NUM_CHANNELS-1:0][17:0]``          Fine minimum, ps/nm
``result_cost``        out    ``logic [NUM_CHANNELS-1:0][31:0]``                 Its cost divided by 2^24, saturated
``result_freq``        out    ``logic signed [NUM_CHANNELS-1:0][15:0]``          Offset estimate, turns of Fs scaled by 2^16
``result_cycles``      out    ``logic [NUM_CHANNELS-1:0][31:0]``                 Clocks from grant to ``done``
``result_fft_ovf``     out    ``logic [NUM_CHANNELS-1:0][15:0]``                 Snapshot blocks that saturated in the forward FFT
``result_ifft_ovf``    out    ``logic [NUM_CHANNELS-1:0][15:0]``                 Trial blocks that saturated in the inverse FFT
=====================  =====  =================================================  ================================================

``result_freq`` is the offset divided by the sample rate, so one unit is Fs/65536 = 651.0 kHz and
``k_hat = result_freq * N / 65536`` bins. The result registers change only in the clock in which
``done`` is high and are cleared only by ``rst_n``.

Capture and scheduling
======================

Capture
-------

A capture word holds the 128 samples of each polarization of one tap word at 8-bit I and Q, so a
snapshot of 64 words is 8,192 consecutive samples per polarization in a 64 x 4096-bit RAM. A
16-bit tap component ``s`` is stored as ``round(s / 32)``, rounded half up and saturated to -128
to 127. At the nominal tap level of 1024 rms per component this keeps about 32 rms and clips at
four standard deviations.

The estimator is specified at the nominal tap level. At 1/16 of that amplitude (2 capture codes
rms, a ``GAIN_TARGET`` of 8) the results still lie within +-100 ps/nm, but the trial costs depart
from the floating-point model by up to 3.6 %, beyond the 2 % that the unit test allows
(``make test-est-level``, Bermejo-CDE known issues). The results stay within +-100 ps/nm down to
1/32 of the level, and at 1/64 one result missed by 150 ps/nm. At every level the trial costs equal
an integer model of the arithmetic of section 4.2 exactly, so the departure comes from that
rounding and not from a fault.

A start in a channel that is idle and out of reset is accepted. The controller waits while the
engine still holds the channel's grant (the drain after an abort, below), then captures the next
64 consecutive valid tap words. An invalid word restarts the capture at word 0. The controller
then raises its request and holds it until the grant. It stays busy through the sweep, and
``busy`` falls in the clock after ``done``, so a start in the clock of ``done`` is still ignored.

A start while the channel is busy is ignored and pulses ``start_error`` one clock later. A start
while the channel is in reset is ignored without an error. A channel reset drops the capture and
the request at once.

Scheduler
---------

When the engine is free, the scheduler grants it to the first requesting channel at or after a
pointer, which then moves past the granted channel. A channel in reset is never granted. The
grant is held for the whole sweep and released in the clock after the engine's result, so the next
grant follows two clocks after ``done``. A requesting channel therefore waits for at most
``NUM_CHANNELS - 1`` other sweeps.

If the granted channel enters reset, the sweep is aborted in that clock. The engine stops reading,
its words in flight carry the channel in their tag and reach no writer, and the grant is held for
``DRAIN_CLOCKS = fft_latency(N, 32) + 40`` further clocks, which is longer than any path of the
engine. The grant is low ``DRAIN_CLOCKS + 1`` clocks after the first clock in which the reset is
seen, and the next requesting channel is granted one clock later, within ``DRAIN_CLOCKS + 2``
clocks (63 small, 91 large). An aborted sweep writes no result.

With sweeps of at most ``S`` clocks, a requesting channel is granted within
``(NUM_CHANNELS - 1) * (S + DRAIN_CLOCKS + 2) + 1`` clocks.

Engine
======

Snapshot transform and offset estimate
--------------------------------------

The engine reads the granted channel's capture RAM at 32 samples per clock and cuts each
polarization into N-point blocks that overlap by N/2, so block ``b`` holds samples ``(N/2)b`` to
``(N/2)b + N - 1``. Each block is sent X then Y through one forward ``bmj_fft`` of 32 lanes with
the reset forward schedule, after the 8-bit samples are scaled by 32 back to the tap scale. The
digit-order output is written to the spectrum RAM, one row per clock, in the order block,
polarization, clock.

During the same pass the engine sums ``P(k) * exp(-j 2 pi k / N)`` over every bin of every block,
where ``P(k) = (re^2 + im^2) / 2^10`` truncated. The coefficient comes from the trial coefficient
path (below) with the phase ``k / N``. The shared vectoring CORDIC (Carrier recovery and FEC
output units, section 5), with 18 micro-rotations, one per stage, takes the angle of the
conjugate sum, which is ``k_hat / N`` turns, rounded half up to 16 bits.

Trials
------

A trial with dispersion ``D`` is one pass over all spectrum rows. Lane ``l`` at clock ``c`` of a
block holds bin ``k = perm_bin(32c + l, log2 N)``, taken from a constant table. The offset from
the estimate is ``u = k * 2^16 / N - k_hat``, taken modulo 2^16 as a signed number, so it wraps
at half the sample rate on either side of ``k_hat``. The coefficient is

    c = exp(-j * 2 * pi * beta * u^2),   beta = round(D * BETA_SCALE / 2^16) * 2^-46 turn

with ``BETA_SCALE = 7832312`` of the dispersion coefficient generator. This equals
``exp(-j * pi * lambda^2 * D * (f_k - f_hat)^2 / c)`` for every build. The phase is formed with one
18 x 24 multiply for ``beta``, one 16 x 16 square for ``u^2`` and two 25 x 16 partial products,
kept modulo one turn, rounded half up to 12 bits and looked up in the quarter-wave table of the
dispersion unit. Coefficients are Q1.14.

Each bin is multiplied by its coefficient (rounded half up to 16 bits and saturated) and the
inverse ``bmj_fft`` with the reset inverse schedule returns natural order. Each output component
is rounded half up to 12 bits (``v / 16``) and saturated to +-2047. The power of the X block's
middle N/2 samples is held in a small RAM until the Y block arrives, and
``p = |x|^2 + |y|^2`` is formed for the middle samples of each block. Even and odd samples (even
and odd lanes) are summed separately as ``S1 = sum p`` and ``S2 = sum p^2``. With ``n = 4096 -
N/4`` samples per sample phase, the cost of a trial is the smaller of ``n * S2 - S1^2`` for the
two phases. ``n * S2`` is a shift and a subtraction and ``S1^2`` comes from one pipelined squarer,
so the cost is exact in 76 bits.

Saturation counts
-----------------

Both transforms flag a block on its last output word when any stage clipped a value of the block.
The engine counts the flags of the granted sweep in two 16-bit counters, cleared at the grant.
A forward flag counts while the snapshot pass is live and an inverse flag while a trial pass is
live, so blocks of an aborted sweep that drain after the abort are not counted. The counts are
copied beside the result and reach ``result_fft_ovf`` and ``result_ifft_ovf`` with ``done``, so
they always belong to the sweep whose result is shown. A sweep has at most 126 forward and 12,600
inverse blocks in the small build and 30 and 7,560 in the large build, and an elaboration check
stops a build whose figures would overflow 16 bits. Saturation in the rounding of the trial
multiply is not a transform flag and is not counted.

Sweep
-----

The coarse pass runs ``D = -DISP_MAX`` to ``+DISP_MAX`` in steps of 500 ps/nm. The fine pass runs in
steps of 20 ps/nm from ``max(D_c - 500, -DISP_MAX)`` to ``min(D_c + 500, DISP_MAX)`` around the
coarse minimum ``D_c``. A tie keeps the earlier, more negative trial. Trials follow each other with
no gap. The engine waits once after the snapshot pass, for the offset estimate, and once after the
coarse pass, for its minimum.

Latency and sweep time
======================

The pipeline figures are given in the following table.

============================================  ==========================================
Path                                          Clocks
============================================  ==========================================
Capture RAM read to forward FFT input         3
Coefficient request to coefficient            6
Trial multiply                                2
Forward and inverse FFT (256/32, 1024/32)     21, 49
Inverse FFT output to trial sums              8
Trial sums to trial cost                      7
CORDIC                                        19
============================================  ==========================================

The following table gives the sweep time from the grant to ``done`` for a sweep whose fine pass is
not clipped, which is the longest. The limit is the specification's 333,000 clocks.

===========  ====================  ====================  ========
Build        Passes alone          Measured              Limit
===========  ====================  ====================  ========
Small        101,808               101,951               333,000
Large        242,880               243,107               333,000
===========  ====================  ====================  ========

The small-build figure is measured by ``make test`` and the large-build figure by
``make test-est-large``, and ``make trials`` measures both again on every trial.

Reset
=====

``rst_n`` is asynchronous and active low. It clears the control state of the estimator and the
valid marks of its pipelines, and no data. The following table lists the registers that carry
the reset.

==============================  ==================================================================
Block                           Registers with a reset
==============================  ==================================================================
Results                         Each channel's ``done`` pulse and the mark that its first result
                                was loaded
Capture controller              State, request and busy marks and start error pulse
Scheduler                       State, grant, round-robin pointer and sweep start pulse
Engine                          Sweep state and done pulse, the valid marks of the snapshot read
                                line and of the trial line up to the stage before the transform,
                                and the read marks of the spectrum RAM
Coefficients                    Valid marks
Centroid                        Valid marks, the CORDIC start and the CORDIC's valid marks
Cost                            Valid marks of the tag line and of the variance steps, the trial
                                valid and the pass done marks
Forward and inverse transform   Scaling schedule, stage and delay-line tags, block phase counts,
                                output valid and first marks, and the saturation count and flags
RAM wrappers over macros        Read mark and bank select of the output
==============================  ==================================================================

Every other register is loaded before it is read. The start of a sweep loads the engine's row
walk, clock count, spectrum write row and saturation counts, and clears the cost's minimum
search. The offset estimate and the first trial dispersion are loaded when the offset estimate is
ready, and the last fine trial when the coarse minimum is known. A capture controller loads its
write address in its idle state, and the scheduler loads the channel index with the grant and the
drain count with the abort. The fields of a row tag other than its valid, and the first, last and
centroid marks, are read only under their valid mark. Registers without a reset that head wide
logic, such as the last valid of the snapshot and trial lines, the capture RAM enable and the
cost's last tag stage, reload from a cleared register at every clock, so they are low from the
first edge in reset. A channel's result words are read through its loaded mark, so its result
ports read zero until its first result.

A reset register heads no wide or long logic, because the synthesis estimate times the paths
that start at the clear pins and cannot meet such a path. Wide logic reads a copy without reset
that loads the same next value as its reset twin. The engine's row walk, trial words, tag fields,
live marks and result enable read a copy of the sweep state, and its fine start, fine end and
result enable read a copy of the cost's pass done mark. The tap word of a capture controller is
enabled by a copy of its state. Each copy equals its twin from the first clock edge after the
release, or from the first edge in reset if the clock runs, because the inputs that move the twin
away from its reset value are low in reset. A capture controller's request and busy outputs come
from reset registers of their own, which load the decodes of the next state. The capture RAM
reads select the granted channel by the scheduler's channel index, which names the grant
whenever the engine reads. An abort does not hold the engine's row walk, trial words, counts or
result words, because the next start loads each of them again before it is read.

Accuracy
========

The specification's target is a result within +-100 ps/nm of the applied dispersion in at least
95 % of 200 seeded trials with QPSK at Es/N0 of 10 dB or more and 16QAM at 14 dB or more, random
polarization rotation and up to +-2 GHz offset. The results are given under verification.

Verification
============

The unit testbench ``dv/unit/est/tb_est.sv`` runs with ``dv/unit/est/run.sh BUILD_DIR`` in the small
build, and ``make unit-est`` runs it as part of ``make test``. A Python channel model
(``est_model.py``) makes the snapshots: QPSK or 16QAM at 2 samples per symbol with a
root-raised-cosine response of roll-off 0.2, dispersion on the optical field, a random unitary
polarization rotation, a frequency offset with a random phase, white noise at the stated Es/N0, and
scaling to 1024 rms per component. A floating-point model of the estimator written from this section
gives the expected offset estimate, the cost of every trial and the result. The bound checker
``rtl/chk/bmj_est_chk.sv`` is on throughout.

The run holds the tests in the following table.

=============================================  ====================================================
Test                                           Check
=============================================  ====================================================
Accuracy corners: 0 (QPSK 10 dB), +DISP_MAX    Result within +-100 ps/nm of the applied value and
(16QAM 14 dB, +2 GHz), -DISP_MAX (QPSK 10 dB,  within 40 ps/nm of the model, offset estimate within
-2 GHz), two values midway between coarse      16 units of the model, every trial cost within 2 %
steps, random rotation throughout              of the model
Capture restart                                The second case has an invalid word after 20 words
Trial coefficients                             Every coefficient of the first block of every trial
                                               against ``exp(-j beta (k - k_hat)^2)``, and a sample
                                               against the fixed-point formula bit for bit
Sweep order                                    Coarse and fine trial sequence, fine window and
                                               clipping, result and reported cost from the trial
                                               costs
Sweep time                                     ``result_cycles`` against the clocks measured from
                                               the grant, and the limit
Every channel requesting while one resets      Request dropped, no grant in reset, restart
Start while pending                            ``start_error``
Reset of the granted channel in mid-sweep      Grant passed on within ``DRAIN_CLOCKS + 2``, no
                                               result for the aborted sweep, restart during the
                                               drain, correct results afterwards
Transform saturation: one tone above the       Forward count of every sweep equal to the bit-exact
forward full scale, two pairs of tones half    model of the transform, inverse count between the
the band apart, above and below the inverse    blocks that must and that may saturate in the trials
full scale                                     run, the intended outcome decided by the model
=============================================  ====================================================

A second run of the same testbench (``+mode=resets``) starts from random initial state and tests
every reset alone, in mid-capture and in mid-sweep, with a start in the first clock after the
reset ends. The global reset is given as the top level gives it, with every channel in reset from
its assertion until three clocks after its release. The aborted sweeps run the loud tone, so
saturated blocks are in flight at the reset. The following table lists the cases in their order.

=============================================  ====================================================
Case                                           Check
=============================================  ====================================================
Start in the first clock out of ``rst_n``      The start is taken with the channel resets low, and
                                               the sweep of the midway case on channel 0 is the
                                               reference of every later sweep of channel 0
``rst_n`` with channel 1 in mid-capture        No ``busy``, ``done`` or ``start_error`` and no
                                               grant under reset, a start under reset ignored
                                               without an error, every result cleared
``rst_n`` in the snapshot pass of channel 0,   As above, both channels started in one clock,
with channel 1 waiting                         channel 0 granted first, both results equal to
                                               those from before the reset
``rst_n`` in the fine pass of channel 0        As above, result equal to the reference
Reset of the granted channel 0 in its coarse   Start taken during the drain, grant passed on within
pass, then of channel 0 while it waits         ``DRAIN_CLOCKS + 2``, no result for the aborted
                                               sweep, channel 1 and channel 0 results equal to
                                               those from before
Channel reset in mid-capture                   Start taken, result equal to that from before
=============================================  ====================================================

Every result of this run is also held to the model and to the sweep order as in the first table.

``make trials`` runs 200 seeded trials in each build, split over parallel simulators
(``TRIAL_SIMS``, 4 by default). Each build draws its trial set from a seed of its own (2001 small,
5001 large), and every trial draws its snapshot from a generator seeded by that seed and the trial
number, so the set does not depend on the split. The first ten trials of a build are the corners
of the specification, each at the lowest Es/N0 of its modulation: zero dispersion twice, each
limit with an offset of +2 GHz and of -2 GHz, a value midway between coarse steps of each sign,
and an offset of exactly +2 GHz and of -2 GHz at a random dispersion. The other trials alternate
QPSK at Es/N0 from 10 to 14 dB and 16QAM at 14 to 18 dB, with the dispersion drawn over the whole
range and the offset over +-2 GHz. The polarization rotation is random in every trial. Every miss
is printed with its trial number and seed. A build fails when fewer than 190 of its 200 results
lie within +-100 ps/nm, when a result is missing, or when the set lacks a corner or breaks a
condition of the specification. ``make test-est-large`` runs the five accuracy corners of the unit
test in the large build, one sweep at a time, with the model comparison, the coefficient check and
the sweep time. ``make test-est-lanes`` builds the small build with ``ENGINE_LANES`` set by
``EST_ENGINE_LANES`` (16 by default) and runs the midway corner at 16QAM and 14 dB with the same
checks. ``make test-est-level`` sweeps two snapshots in the small build, 16QAM at 14 dB midway
between coarse steps (-1,750 ps/nm, 1.3 GHz) and QPSK at 10 dB at ``-DISP_MAX`` and -2 GHz, each at
the nominal tap level and at 1/2 to 1/64 of it. Down to 1/16 every sweep must meet the tolerances
of the unit test, and at every level every trial cost must equal the integer model. The lower
levels are run only to report where the result leaves the target. These targets are outside CI.
Every wait for a result ends the run as failed past ``NUM_CHANNELS`` sweeps of the specification's
limit, scaled by ``32 / ENGINE_LANES``.

A second testbench (``tb_est_grant.sv``, ``make unit-est-grant``, in CI) checks the scheduler's
order and wait with four channels, the large build's count, at 256 points and ``DISP_MAX`` of
12,000 ps/nm, so every sweep is a whole small-build sweep of 101,951 clocks. All four channels
start in one clock and capture together, so their requests rise together, three times over. A
reference written from the rule of section 3.2 knows only what the testbench did: a channel is
pending from the end of its capture until its grant or its reset, and the next grant goes to the
first pending channel out of reset at or after the one after the last grant, channel 0 after
``rst_n``. Every grant is checked against it, and each channel's wait, counted as the grants to
other channels while it is pending, against ``NUM_CHANNELS - 1``. At the end of each round the
grant order and the waits must equal the values that the rule gives, written into the testbench,
and every channel must have exactly one result. The following table lists the rounds.

=====================================================  ================  ================
Round                                                  Grant order       Other grants
                                                                         waited
=====================================================  ================  ================
After ``rst_n``, waiting channel 2 reset during the    0, 1, 2, 3        0, 1, 1, 3
first sweep and started again at once
Granted channel 0 reset in mid-sweep (aborted, grant   0, 1, 2, 3, 0     0, 1, 2, 3, 2
passed on within 63 clocks), started again during
the sweep of channel 1
Channel 2, next in order, reset in the clock in which  1, 3, 0, 2        0, 1, 2, 1
the grant after channel 1 is decided, started again
during the sweep of channel 3
=====================================================  ================  ================

The run also checks every result against the grant that it ends, the longest sweep against the
limit, and the longest wait in clocks against the bound of section 3.2 for that sweep. A cycle
watchdog ends the run as failed after five sweeps of the specification's limit per round. The
bound checker runs throughout, with its round-robin order assertion.

A SymbiYosys harness in ``dv/formal/est`` proves the scheduler by unbounded induction
(property-directed reachability) with two, three and four channels, a drain of 4 clocks and sweeps
of at most 6 clocks. Requests, channel resets and early sweep ends are free. It proves one grant at
a time, a grant only to a requesting channel out of reset, round-robin order from the channel after
the last grant, at most ``NUM_CHANNELS - 1`` other grants while a channel waits, the clock bound of
section 3.2 (which fails when lowered by one), and the release of the grant within
``DRAIN_CLOCKS + 1`` clocks of an abort. Cover runs with three and four channels reach a full wait,
a full drain and a grant after every other channel (Bermejo-CDE formal verification, section 5).

The following table gives the results of the runs. Lint was run with Verilator ``-Wall`` and
slang in both builds and with the Verible linter on every file of the unit.

==========================================  ===================================================
Run                                         Result
==========================================  ===================================================
``make unit-est``, small build              Passed: 8 results of 8 within +-100 ps/nm, every
                                            result within 40 ps/nm of the model, trial costs
                                            within 0.14 % of the model, 544,768 coefficients
                                            with ``|c - H|`` at most 8.27e-4 and phase error at
                                            most 1.32e-4 turn, grant passed on 63 clocks after
                                            the reset, saturation counts of all 11 sweeps within
                                            the model's bounds (forward 126 of 126 and inverse
                                            12,489 within 0 to 12,600 for the loud tone, inverse
                                            11,124 within 9,848 to 12,033 for the loud pair,
                                            zero elsewhere). The reset run passed with 8
                                            results of 8, each equal to the sweep of its
                                            snapshot from power-up and within 40 ps/nm of the
                                            model, trial costs within 0.14 % of the model
``make test-est-large``                     Passed: 5 results of 5 within +-100 ps/nm, largest
                                            error 50 ps/nm, every result within 40 ps/nm of the
                                            model, trial costs within 0.13 % of the model,
                                            2,478,080 coefficients with ``|c - H|`` at most
                                            8.49e-4 and phase error at most 1.35e-4 turn, no
                                            saturated block (as the model gives), sweep 243,107
                                            clocks (219,107 at the two limits, where the fine
                                            pass is clipped)
``make test-est-level``                     Fails on the trial costs at 1/16 of the tap level, a
                                            listed known issue. The figures are in section 3.1
``make test-est-lanes``, 16 lanes           Passed: the midway case (16QAM, 14 dB, -1,750
                                            ps/nm, 1.3 GHz) at -1,760 ps/nm, within 40 ps/nm
                                            of the model, trial costs within 0.10 % of the
                                            model, 51,200 coefficients with ``|c - H|`` at most
                                            8.31e-4 and phase error at most 1.32e-4 turn in the
                                            16-lane digit order, sweep 203,783 clocks
``make trials``, small build                Passed: 200 of 200 within +-100 ps/nm, no miss,
                                            largest error 67 ps/nm, mean error 0.1 ps/nm, the
                                            ten corners within 40 ps/nm, sweep 101,951 clocks
                                            (76,751 with the fine pass clipped at a limit)
``make trials``, large build                Passed: 200 of 200 within +-100 ps/nm, no miss,
                                            largest error 81 ps/nm, mean error 1.0 ps/nm, the
                                            ten corners within 60 ps/nm, sweep 243,107 clocks
                                            (219,107 with the fine pass clipped at a limit),
                                            about 75 processor minutes of simulation
``make unit-est-grant``, four channels      Passed: every grant as the reference, waits of at
                                            most 3 other grants (3 reached in the first two
                                            rounds), grant passed on 63 clocks after the reset
                                            of the granted channel, sweeps of 101,951 clocks,
                                            longest wait 305,858 clocks against 306,043
Formal, two, three and four channels        Proved, covers reached
==========================================  ===================================================

The large build runs only outside CI (``make test-est-large`` and ``make trials``), because its
sweep takes about 20 s of simulation per case. In the second simulator the testbench has run
its whole sequence on the RTL and on the netlist, with its checker bound (Bermejo-CDE tool set,
section Netlist simulation). ``ENGINE_LANES`` is run at 32 and at 16 only. The inverse saturation
count is checked against bounds, not exactly, because the design's offset estimate may differ
from the model's by a few units.

The whole unit is synthesized and timed at full size (``make synth``). Its netlist meets setup at
the slow corner with 315.4 ps of slack, and with 1,566.4 ps on the paths that start through the
reset pins. Before layout it misses hold at the fast corner by 1.4 ps at the capture memories'
write-data pins, and meets it by 0.1 ps after the hold repair that layout runs. The synthesis
estimate of the layout meets the clock with 68 ps to spare, on the cost's trial square sum, and
leaves 140.1 ps on the path from ``rst_n``. The cost's square sums and the centroid's sums are
resolved in carry-select adders (``bmj_est_select_add``), because as ripple chains they missed
the estimate.
