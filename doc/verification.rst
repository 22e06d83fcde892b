==========================================
Bermejo-CDE top-level verification plan
==========================================

.. sectnum::

Testbench
=========

The top-level testbench (``bmj_tb``) is a class-based, constrained-random SystemVerilog
testbench of ``bmj_cde_top``. It is written from the interface specification and the datapath
specification, and it reads no RTL body. One clock loop in the environment samples every port
through clocking blocks, advances the reset and register models by one edge, checks the edge and
then drives the next ADC word. Tests run beside that loop and talk to the block through the APB
agent and the reset pins. Expected values come from the models of the testbench, from the
channel and receiver model in ``dv/model`` and from NumPy, never from the design.

The following table lists the parts of the testbench, all in ``dv/tb``.

==============================  ====================================================================
File                            Content
==============================  ====================================================================
``bmj_tb.sv``                   Top module: clock, interfaces, design, test selection, time-out
``bmj_tb_port_if.sv``           ADC, soft-symbol, synthesizer and reset ports with a clocking block
``bmj_tb_apb_if.sv``            APB4 ports with a clocking block
``bmj_tb_pkg.sv``               Package of all classes below
``bmj_tb_cfg.svh``              Build constants and plusargs
``bmj_tb_regmap.svh``           Register map, masks and reset values of the interface specification
``bmj_tb_reset_model.svh``      Global and channel reset synchronizers, edge by edge
``bmj_tb_reg_model.svh``        Register mirror and expected ``pslverr`` of every transfer
``bmj_tb_apb_agent.svh``        APB4 master (write, read, expect_error, access at a given edge)
``bmj_tb_scenario.svh``         Reader of the model's scenario folders
``bmj_tb_adc_model.svh``        ADC model, clock synthesizer model, lane-valid gaps
``bmj_tb_scoreboard.svh``       Conservation, exact latency, latency measurement, pattern, dump, loop lock
``bmj_tb_probe_hub.svh``        Blocks at the probe points, unity round trip, transform dump
``bmj_tb_dbp_check.svh``        Backpropagation unit against its formula, saturation events
``bmj_tb_coverage.svh``         Cover groups
``bmj_tb_env.svh``              Environment and clock loop
``bmj_tb_tests.svh``            Test classes
``bmj_tb_tests_cover.svh``      Directed tests for cover points that the others miss
``bmj_tb_tests_stats.svh``      Statistics counters, interrupt sources and cycle slips
``bmj_tb_tests_est.svh``        Dispersion sweeps under traffic
``bmj_tb_tests_dbp.svh``        Backpropagation settings at their limits, saturation events
``sweep_check.py``              Estimator model run on a captured snapshot
``bmj_tb_probe.sv``             Probe bound into every ``bmj_channel`` by module name
``bmj_tb_top_chk.sv``           Port assertions, bound into ``bmj_cde_top``
``run.sh``, ``tests.mk``        Build and test list
==============================  ====================================================================

Timing conventions
==================

Sample ``s`` is the value of a signal just before rising edge ``s``, which is what the design
captures at that edge. A word accepted at sample ``s`` must leave with ``fec_frame_valid`` at
sample ``s + L``. The reset model follows the reset section of the interface specification, as
shown in the following table.

=============================================  ==========================================
Event                                          First sample with the new state
=============================================  ==========================================
``rst_n`` asserted inside the clock before     ``s`` (asynchronous)
edge ``s``
``rst_n`` released in the clock before edge    ``s + 2``
``s``
``ch_rst_n[c]`` changed in the clock before    ``s + 3``
edge ``s``
``CTRL`` write completing at edge ``w``        ``w + 2``
=============================================  ==========================================

The specification does not say when a channel whose pin stayed high leaves reset after a global
reset. The testbench therefore treats the first eight samples after a global release as open,
keeps every word invalid over them and does not decide a command's ``pslverr`` there. The block
phase of a channel is counted from its last channel release.

Checks
======

Conservation and latency
------------------------

On every sample of every channel, ``fec_frame_valid`` must equal the acceptance of the word of
sample ``s - L``, where ``L`` is ``bmj_build_pkg::latency(FFT_POINTS)``, and must be low if the
channel was in reset at any sample from ``s - L + 1`` to ``s``. A word is accepted when all four
lane-valid bits are high and the channel is out of reset. The ADC model drops lane-valid bits at
random on fixed seeds (one word in four or five, all lanes, one lane or a random subset), so the
valid pattern tags the words. At the end of a test the scoreboard searches every lag from 0 to
twice the target for the one at which every sample agrees, without using ``L``. That lag must be
unique, equal ``L`` and the ``LATENCY`` register, and be at most the target (150 clocks small,
200 large). The valid mark is also checked at two probe points, ``LAT_ADC_IF`` clocks after the
port at the ADC interface output and ``L - LAT_MIMO - LAT_FOE - LAT_PILOT - LAT_BPS - LAT_FEC``
clocks after the port at the Farrow output, with the unit latencies of the shared package. With the
pilot unit ``L`` is 145 clocks in the small build and 161 in the large build, which the latency
test also requires of the measured lag.

Registers
---------

Every completed APB transfer is checked against a register mirror. The mirror gives the reset
value, the defined bits of every register, the byte strobes, sign extension of ``DISP`` and
``DBP_XI``, the bits of ``IRQ2_STATUS`` and ``IRQ2_ENABLE`` that exist (events 0 to 2 of each
channel), the store of ``PILOT_CTRL`` (a ``SPACING`` of 3 kept as 2 and ``HALF_WINDOW`` clamped to
``128 / P - 1`` for the spacing that the write leaves, byte strobes included), the
constant registers (``ID``, ``VERSION``, ``BUILD``, ``DISP_MAX``, ``LATENCY``) and
``pslverr`` for unmapped addresses, addresses off the word grid, absent channel pages, writes to
read-only registers, and, while the channel is in reset, reads of status, counter and estimator
registers and writes to ``CMD`` and ``EST_STATUS``. Status registers are checked for
undefined bits and sign extension only. Until a COMMIT with ``PILOT_CTRL.EN`` set, ``PILOT_STATUS``,
``PILOT_ERRORS``, ``LOCK_LOSSES`` and the pilot events of ``IRQ2_STATUS`` must read zero. After it,
each polarization's half of ``PILOT_STATUS`` must hold zero candidate fields in OFF and SEARCH,
and in VERIFY and LOCKED an exchanged flag that matches its sequence. The APB agent requires zero
wait states on every
transfer except a COMMIT, which may wait two clocks at most in the large build and never in
the small build.

Requests that meet on a register are timed to the clock in the register unit test
(``make unit-regs``), against its model of the interface specification. It checks items 1, 2
and 5 to 7 of the section Requests that meet, the ``START_ERROR`` clear of item 9 and the
APPLY of item 4 completing without wait, and also zero-strobe writes to every word address, commands completing in the last clock before a channel reset, interrupt
clears of both interrupt pairs in the clock before, of and after events of every bit, an APPLY written together with a
COMMIT of a new band edge at every block phase, and transfers that span ``rst_n``.

Committed settings
------------------

With this check on, every valid word at the ADC interface output must carry the forward and
inverse scaling schedules and the modulation of one whole committed set. A COMMIT is issued one
clock after its transfer completes, so that set is the newest COMMIT completed at least a block
and a clock before the word, or a newer one completed at least two clocks before it. In the small
build this leaves exactly one set for every word.
A set may change only on a first word of a block. Each word is compared with the word checked
in the clock before it, and the first word checked is compared with none. The small build's block
is one word, so this rule can fail only in the large build. The modulation change of a scenario
is checked exactly on every channel. The COMMIT completes two clocks before the edge that samples word ``m``
of the channel's own stream, and words ``m - 1`` and ``m`` must carry the old and the new
modulation.

Dispersion coefficients
-----------------------

After a storm of APPLY commands the last value written, clamped to the dispersion range, must
be the active bank (``STATUS.BANK_VALID`` set, ``APPLY_BUSY`` and ``COMMIT_PENDING`` clear,
``DISP_ACTIVE`` equal to it).

Pilot marks
-----------

On every clock of every test the pilot masks and sequence-start marks at the ports are checked
against the rules of the pilot unit's specification (Pilot-aided carrier recovery unit, section
Pilot ports). All four must be zero while ``fec_frame_valid`` is low, a start mark must lie inside
its mask, and a nonzero mask must hold one pilot every ``P`` symbols from its first, with ``P`` the
spacing of the scenario where it keeps one. Every mask must stay zero in a channel in which no
COMMIT has set ``PILOT_CTRL.EN``, which holds for every test but the pilot tests. A scenario with
pilot keys also lists, for every restart of the settings at word ``B``, the words up to
``B + 2 G + D P^2 + P - 1`` in which no lock is possible, with ``G`` = 24 words, or the words up
to the next restart where the restart turns pilot mode off, and the masks must be zero there. While a polarization
stays locked at one position, exactly one start mark must come every ``P`` words at the same
symbol, and the first within ``P`` words of the lock. score.py then checks the marks against the
transmitter (section Pilot marks of the scenario format). A COMMIT that leaves every pilot field as
it was restarts nothing, so where a scenario makes one while the model holds both outputs locked
from before it to the next restart, both masks must be nonzero on every valid word from the two
words before its block to that restart or the end of the run, and at least one word must be
checked. A restart would show as a word in SEARCH without a mask, so this also holds the phase
source at the pilot phase, with no step to zero.

At the end of a scenario with pilot keys the testbench reads ``IRQ2_STATUS``, whose lock event must
be set where the model locks either output and whose loss event must be set exactly where the
model loses a lock, and ``PILOT_STATUS`` of the last word, whose state must be LOCKED with the
model's position and sequence and the model's shift moved to the channel's slots where the model
ends locked, and must not be LOCKED where it does not. The shift of the model counts slots from
stream word 0, and that of the channel from the channel word ``n0 + U`` of stream word 0, where
``n0`` is the clocks from the channel's release to stream word 0 and ``U`` is 86 in the small build
and 102 in the large build, so the expected ``SHIFT`` is the model's less ``(n0 + U) * 64 / P``
modulo 64.

A read of ``PILOT_STATUS`` returns the word at the soft-symbol ports in the clock in which it
completes, and every pilot mask of a locked polarization is nonzero, because a word holds at least
one pilot at every spacing. In every test, each read that completes while ``fec_frame_valid`` is
high must therefore show LOCKED for a polarization exactly where that word's mask of the
polarization is nonzero. A scenario with pilot keys reads ``PILOT_STATUS`` of each channel every 8
words between its timed writes, more often than the shortest verify frame of 16 words, and reads
``PILOT_ERRORS`` and ``LOCK_LOSSES`` after each window snapshot and after the last snapshot of the
run. ``LOCK_LOSSES`` must read zero where the model loses no lock, and ``PILOT_ERRORS`` zero where
the model never locks. Other counts are not compared with the model.

Pattern
-------

In the model's pattern scenario every input word carries an 8-bit mark in the signs of its
half-words. With zero dispersion and every loop frozen, the output word at sample ``s + L`` must
carry the mark of the word accepted at sample ``s`` in symbols 8 to 23 and 40 to 55 of both
polarizations, with no lag search. The check is made at the soft-symbol ports. During the run an
APPLY of the unchanged dispersion is written every 37 clocks, and the bank swap counter must
have advanced, so the marks are also checked across bank swaps.

Transforms and unity filter
---------------------------

The probe captures whole blocks at the forward FFT input and output and at the inverse FFT input
and output, and pairs them in block order. ``dv/model/probe.py`` compares each polarization of
each block with the unnormalized NumPy DFT scaled by the block's shift schedule. The limit is
50 dB for each transform, and the unity round trip from the ADC interface output to the middle
half of the inverse FFT output is held to 47 dB, for the samples and for ``|x|^2+|y|^2``. Both
limits are those of the FFT section of the datapath specification (quantization limits). The
test drives random codes that the gain loop brings to the ADC interface's output level, close to
the Gaussian input at which the limits are stated.

Backpropagation unit
--------------------

The probe bound into every channel also takes the backpropagation unit's input
(``discard_dbp_x_s0``, ``discard_dbp_y_s0``, ``discard_dbp_side_s0`` and ``discard_dbp_cfg_s0``),
its output (``dbp_farrow_x_s0``, ``dbp_farrow_y_s0`` and ``dbp_farrow_side_s0``) and the
channel's reset, on every clock of every test. ``bmj_tb_dbp_check.svh`` applies the exact integer
arithmetic of the backpropagation unit document to the input words: the intensity, with every
sample of an invalid word taken as zero, the 17-tap filter across the edges of the neighbouring
words with its saturation, the running mean ``QBAR`` over valid words, cleared by the channel's
reset and used eight clocks late, and the phase ``PHI`` modulo one turn, each with the settings of
the word that holds the sample. The rotation is then made in double precision, clamped to the
16-bit range, and compared with the output 14 clocks later.

With ``EN`` clear, the output must equal the input bit for bit on every word, valid or not. With
``EN`` set, every component of every valid word must lie within 4 codes plus 1/64 of its input
sample's magnitude of the formula (about 0.9 degrees of phase), so a wrong phase fails on the word
that carries it. The errors are also summed over the valid words whose mean ``|x|^2+|y|^2`` is at
least 2^16 squared codes, 18 dB below the nominal level, and that SQNR must be at least 50 dB, the
unit document's limit for the rotation. The sideband at the output must equal that of the input
14 clocks earlier, valid mark included. Words whose mean or reach meet a channel reset (from 12
clocks before the word to its output) are not compared, except that an output marked valid must
come from a valid input word.

Independently of the unit, the environment checks the input of the unit against the registers. Its
valid mark must follow the port by ``L - 14 - LAT_FARROW - LAT_MIMO - LAT_FOE - LAT_BPS - LAT_FEC``
clocks, and the settings of every valid word must be those of one whole committed set, chosen by
the rule of the section Committed settings, and change only on the first word of a block. A
setting that the channel does not deliver to the unit therefore fails here even where the unit's
own arithmetic is right. Both checks run in every top-level test, and each fails a test in which
no word reached it.

The probe also forms the unit's saturation events. A block whose ``EN`` is set and in which a
sample of a valid word saturated in the filter makes one event as its last word leaves the unit,
and an event is dropped when the channel is reset before it. The ``dbp`` test reads ``DBP_SATS``
and ``IRQ2_STATUS`` against these events (section Tests).

Soft-symbol SNR
---------------

For a scenario with scoring windows, the testbench writes the soft symbols of every valid output
word to a dump per channel, which must have exactly one line per input word, and runs
``dv/model/score.py`` on it. The script fails when any window's penalty against the model
exceeds 0.3 dB. The cycle slips of each window are counted between snapshots taken as the
window's first word and the word after its last leave the soft-symbol ports (scenario format
document, section Model results), and the count must be zero where the model counts none. A
word's slips are added at the edge that samples it at the soft-symbol ports (interface
specification, section Commands), so the SNAPSHOT with CLEAR completes at the edge that samples
the window's first word and the closing SNAPSHOT at the edge that samples the word after its
last, and the count holds exactly the window's words. The channels start their streams four
clocks apart, so that every snapshot falls on the exact edge of its own channel's word.

Backpropagation gain
--------------------

The backpropagation scenarios send the signal through the model's fiber link (scenario format
document, section Fiber link) and set the ``DBP`` registers to the taps and ``XI`` of the model's
highest SNR. In a scenario with a plain channel, that channel writes ``DBP_CTRL`` = 0 and
compensates dispersion alone. ``score.py`` holds the plain channel's dump to the model's receiver
of compensation alone and every other dump to the receiver with backpropagation, each within
0.3 dB. ``score.py --gain`` then takes the dumps of every channel and checks, in every window,
that each channel's gain over the plain channel is at least the model's gain less 0.3 dB, and in
the nonlinear scenarios that the model's own gain is at least 1 dB. A design whose nonlinear step
does nothing gains nothing and fails by the model's gain. In ``dbp_xi_step`` backpropagation is
enabled and ``DBP_XI`` is then scaled by four, each by a write and COMMIT under traffic, and
``score.py`` also requires the quadrant of the output to hold from the first window to the last,
as the model counts no slip there.

The following table lists the scenarios and the model's SNRs in their scoring windows, written by
``make model-scenarios``. The linear optimum is the launch power, on a 1 dB grid, of the highest
SNR after ideal compensation alone, with that SNR (``gen.py --launch-sweep``). The scenario format
document, section Fiber link, gives the step-halving check and the generation times.

==================  =====  ========================  =======  ===============  ===============  ========  =======
Scenario            Build  Link                      Launch   Optimum          With step        Alone     Gain
==================  =====  ========================  =======  ===============  ===============  ========  =======
``dbp_nl``          small  1 x 80 km, 1,360 ps/nm    +12 dBm  +1 dBm, 34.0 dB  19.15 dB         15.91 dB  3.24 dB
``dbp_xi_step``     small  As ``dbp_nl``             +12 dBm  +1 dBm, 34.0 dB  17.07, 19.07 dB  15.84 dB  none
``dbp_nl_large``    large  1 x 100 km, 1,700 ps/nm   +12 dBm  +2 dBm, 31.3 dB  19.13 dB         15.90 dB  3.24 dB
``dbp_long``        small  7 x 100 km, 11,900 ps/nm  +2 dBm   0 dBm, 20.8 dB   20.16 dB         20.05 dB  0.11 dB
``dbp_long_large``  large  36 x 80 km, 48,960 ps/nm  -1 dBm   -2 dBm, 15.5 dB  15.17 dB         15.16 dB  0.00 dB
==================  =====  ========================  =======  ===============  ===============  ========  =======

In ``dbp_xi_step`` the SNR with the step is that of the window at a quarter of the best ``XI`` and
of the window after the scaling, and the SNR alone that of the window before the unit is enabled.
All windows count zero slips in the model except that of ``dbp_long_large``, which counts one.

The long links gain little, because one step with a 17-tap filter cannot follow the
nonlinearity that dispersion spreads over hundreds of samples, so those scenarios report the gain
and check the penalty without a floor. In ``dbp_xi_step`` the unit is enabled at a quarter of the
best ``XI``, which the scaling then brings to the best. Its mean phase moves by about 22 degrees
at the scaling, too little to carry the phase search into another quadrant, so this scenario would
not catch a design without the running mean. Starting from ``XI`` = 3200 instead, which the
scaling takes to 2.4 times the best, left the model at 13.1 dB with 37 slips after the change.

Backpropagation settings in scenarios
-------------------------------------

The model's nonlinear scenarios carry the ``DBP`` registers among their register keys, written in
file order like the others, and the keys ``dbp_plain_channel``, ``dbp_on_clock`` and
``dbp_scale_clock`` (scenario format document, section Configuration file). The plain channel
writes ``DBP_CTRL`` = 0 in place of its register key. A change at word ``m`` is written to
``DBP_CTRL`` (``EN`` set) or ``DBP_XI`` (four times the register key) on every other channel 44
clocks before the edge that samples word ``m`` of that channel, and committed two clocks before
it, as the modulation change is. A COMMIT that another change already makes at that edge is not
repeated. The committed-set check of the backpropagation input then holds every word of the
channel to the set in force when it entered.

Beside the scoring, every scoring window of a scenario with a change that begins at or after the
change must count zero cycle slips, whatever the model counts, and at least one window must begin
there.

Loop lock at reset settings
---------------------------

A scenario with lock keys (scenario format document, section Lock keys) checks the lock times and
criteria of the interface specification, section Loop acquisition at reset settings, on every
channel. The probe records every word at the ADC interface output, and the checker forms the DC
of each component over its rms, the power of each polarization over ``GAIN_TARGET * 2^10``, the
I/Q correlation coefficient and the I/Q power ratio over each window of 1,024 words. It forms the
SNR of the soft symbols over each block of 512 output words as the squared mean magnitude of the
QPSK components over their variance, which needs no model. Every 256 words it reads ``TED_TAU``,
``SYNTH``, ``FOE_STEP``, ``STATUS`` and ``MIMO_COUNT`` of each channel, between the timed slip
snapshots. The expected ``SYNTH`` is ``0x8000`` plus the clock offset times 2^30 and the expected
``FOE_STEP`` the frequency offset over the symbol rate, both from the channel definition. Every
window, block and read that starts at or after a loop's stated lock time must meet that loop's
criterion, and each loop must have at least one such measurement. The test prints, for each loop,
the word after its last failing measurement as the measured lock time. The scoring windows of the
scenario begin at the equalizer's lock time, so ``score.py`` also holds the output within 0.3 dB
of the model from then on, and the cycle slips there must be zero where the model counts none.

To show that these checks can fail, the scenario's vectors were run once with a copy of its
configuration in which every ADC loop shift, ``KP_SHIFT`` and the three MIMO steps were one step
slower. The DC, gain, I/Q, timing, frequency and output criteria all failed after their stated
lock times (136 errors), and ``score.py`` failed both windows. The MIMO mode criterion passed,
because the mode follows ``CMA_UPDATES``, which was left at its reset value.

Timing loop under clock drift
-----------------------------

A scenario with drift keys (scenario format document, section Drift keys) checks the criteria of
the interface specification, section Timing loop under clock drift, on every channel. The
synthesizer model of the testbench records ``synth_word`` at the edge that samples each word of
the scenario, and the checker compares every word of the run with ``0x0000`` and ``0xFFFF``,
every word from the settling word on with the word that the clock offset needs, and the mean of
each following block of 512 words with the same word. From the settling word on it reads
``TED_TAU`` of each channel every 64 words, between the timed slip snapshots, and checks every
read and the mean of the reads. The expected word comes from the channel definition alone. The
test prints the lowest and highest word of the run, the largest distance and mean distance
from the need and the largest and mean ``TED_TAU`` of each channel. The model's own words and
timing phases must meet the same criteria when the scenario is written, so a limit that the
model misses fails the generation, not the design. Both scenarios take word 3,072 as the settling
word, which is stricter than the specification's 4,096, and each runs the one starting phase that
its seed draws. They also set ``ADC_LOOP``, ``MIMO_CTRL``, ``MIMO_UPDATES``, ``BPS_CTRL`` and
``FOE_CTRL`` away from their reset values, and of these only ``ADC_LOOP`` acts ahead of the timing
detector. On ``timing_drift`` and ``timing_drift_neg`` the model's words stay within 1,307 and
1,161 of the need from word 3,072, its 512-word means within 100 and 142, and its timing phase
within 2,936 and 2,979 at every update, with means of -272 and 279. Planted faults P17 and P18
(section Planted faults) show that a loop without its integral, or with the integral's sign
turned, fails the check, while the penalty check alone passes P17.

Phase between the polarizations
-------------------------------

``qam16_xy_phase`` transmits the Y polarization 42 degrees ahead of X through a random rotation.
CMA and the radius-directed stage cannot see the phase of an output, so the two outputs enter
decision-directed mode with their phases apart, which a joint phase search for both
polarizations could not follow. The scenario states 40 degrees within 5 at the first
decision-directed update, and the model's scenario writer measures it (scenario format document,
section Phase between the polarizations) and stops when it is outside. The design's own phase at
that point is not observed, because no probe reaches the equalizer output. The soft symbols
are scored as in section Soft-symbol SNR.

Statistics counters
-------------------

The ``stats`` test predicts the counters of channel 0 from the stimulus, with every ADC loop off
(a code ``c`` leaves the ADC interface as ``16 c``), the timing detector open and the Farrow
delay forced. Each counter is driven by one input that makes an event in every block, and a
window of clocks then holds exactly one count per block, whatever the pipeline delay from the
port to the counter. The following table lists the inputs and the counts.

=========================  ===========================================  ========================
Input                      Reason                                       Counts in a window
=========================  ===========================================  ========================
Code 100 on every sample,  Bin 0 reaches ``N * 1600`` per component,    ``FFT_OVF`` one per
no forward or inverse      far above the 16-bit range                   block, ``BANK_SWAPS``,
shifts                                                                  ``FARROW_CLAMPS`` and
                                                                        ``WORDS_INVALID`` zero
Code 127 in sample 0 of    Every forward stage stays below the sum of   ``IFFT_OVF`` one per
every word, no shifts      the impulses (at most 22,993), and the       block, ``FFT_OVF`` zero
                           inverse output reaches ``N * 2032``
Random codes up to 30,     The forward sum stays below 21,800 with      ``FARROW_CLAMPS`` one
delay forced to 0.75       the reset schedule, and the delay clamps     per block, ``FFT_OVF``
sample                     at half a sample                             zero
Five words dropped in the  Far from both snapshots                      ``WORDS_INVALID`` 5,
middle of a window,                                                     ``FEC_SATS`` zero
soft-symbol scale zero
Three APPLYs, each waited  One bank per APPLY                           ``BANK_SWAPS`` 3
for
Code 100, soft-symbol      Every symbol far above 8 at the symbol       ``FEC_SATS`` above
scale ``0xFFFF``           scale                                        zero
No input on channel 1      Every clock is a word not accepted           ``WORDS_INVALID`` equal
                                                                        to the window
=========================  ===========================================  ========================

With the steady inputs the windows are taken with SNAPSHOT and CLEAR, with a second SNAPSHOT
without CLEAR (twice the count), with CLEAR alone (the snapshot keeps its value) and again after
it. In the small build every one of these commands meets an event in its own clock, so a lost
or doubled event changes the count by one. After a channel reset every snapshot must read zero. ``CYCLE_SLIPS``
is not predicted there, because random codes make the phase search slip at random, and
``IFFT_OVF`` is not predicted where the inverse input is not bounded. ``CYCLE_SLIPS`` and
``FEC_SATS`` are predicted to the count by the ``slips`` test (section Cycle slips).

Saturation at ``0xFFFFFFFF`` cannot be reached at the top level. The register unit test reaches
it by forcing every counter close to the limit (register block unit document).

Interrupt
---------

Every ``IRQ_STATUS`` or ``IRQ2_STATUS`` read checks ``irq``, sampled at the same edge, against the
status read and the enable mirror of its pair. ``irq`` is the OR of both pairs, so it must be high
when the read pair has an enabled bit set, and it must equal that pair's OR when the other pair's
enable mirror is zero. With both enables nonzero and no enabled bit in the read pair, ``irq`` is
not decided by that read. The ``stats`` test checks events 0, 1, 2, 3, 5 and 6 of
channel 0: the status bit is set after its event, ``irq`` follows the enable mask, and a write
of one clears the bit where the event does not recur. For event 6 the clock of the event is
taken from the rise of ``irq`` one clock after the status bit sets. A later dropped word is
then met by a write of one completing at the edge that sets the bit, which must leave the bit
set, and another by a write one clock later, which must clear it. Event 7 is checked in the sweep
tests. Event 4 is checked by the ``slips`` test, in the next section. The backpropagation event of
``IRQ2_STATUS`` is checked by the ``dbp`` test (section Tests).

Cycle slips
-----------

The ``slips`` test runs the model's ``slip_pattern`` scenario on channel 0, with the other
channel held in reset. It is the pattern scenario with carrier steps (scenario format document,
section Pattern scenario), a phase-search half-window of zero and a soft-symbol scale of 200.
With a half-window of zero the estimate of a symbol depends on that symbol alone, so it jumps in
the step's own symbol. Every step starts at sample 64 of its word, so the shift of up to 16
samples between a word and its symbols keeps it inside that word. The following table lists the
steps, in test phases of ``pi/64``, and the slips that the model and the unwrap rule of the
carrier document give.

======  =====  =====  ===================================================================
Word    X      Y      Slips
======  =====  =====  ===================================================================
200     +15    +15    2
300     +15    0      1, X crosses a quarter turn (estimate 15 to -2, quadrant plus one)
400     0      -15    1
500     +15    -15    2
600     +12    +12    0, a change of 12 is 24 in the top-byte unit, below the threshold 28
700     -15    -15    2, both cross a quarter turn back
======  =====  =====  ===================================================================

``CYCLE_SLIPS`` is read after snapshots at the edges that sample words 200, 260, 401, 460, 700,
760 and 990 at the soft-symbol ports, with CLEAR at words 0, 260, 460 and 760. The snapshots at
words 200 and 700 must leave out the slips of the step in that word, and the one at word 401
must hold those of word 400, so a slip counted one word early or late changes a count. Every
count must equal the model's. The soft-symbol scale puts the QPSK level of 2,896 at 141, so
every component of every valid word saturates, and each ``FEC_SATS`` snapshot must be 256 times
the words it covers.

Only event 4 of channel 0 is enabled. ``IRQ_STATUS`` is read before the first step, after each
step and after each write of one. Event 4 must be set after the steps of 15 test phases and
clear after the steps of 12, events 0 to 3 and 7 must stay clear and event 5 set. At word 300
the write of one completes at the edge that samples the step's word, where the slip is counted
and its status bit sets, and the bit must stay set. At word 500 the write completes one clock
later and must clear it. The enable is cleared before the step at word 400 and set again after
it, and every ``IRQ_STATUS`` read also checks ``irq``.

Before the stream, eight valid words of zero codes are driven between words not accepted, so
every symbol of them is exactly zero. Every test phase then has the same distance, the smallest
test phase wins, and the jump of 16 test phases from the reset estimate is one slip in each
polarization. The count must be 2, ``FEC_SATS`` zero and event 4 set. A channel reset then
returns the estimate to zero before the stream.

To show that these checks can fail, the test was run on modified copies of the scenario folder
outside the project: with one model count raised by one (1 error, the window count), with the
step of word 300 moved to word 299 (the bit is cleared by the write and reads 0, 1 error), with
the step of word 500 moved to word 501 (the bit stays set, 2 errors), and with one half-word of
X in word 230 set to zero (32 marks wrong and ``FEC_SATS`` 64 short), and with a slip threshold
of 32 in the scenario's settings (no slip at all, 12 errors, the zero words first).

Dispersion sweeps
-----------------

The sweep tests run the model's ``sweep_qpsk`` scenario (QPSK at Es/N0 = 12 dB, 4,250 ps/nm, which
is midway between coarse steps, +1.5 GHz offset, random rotation) on every channel and start
sweeps through ``CMD``. Twelve clocks after each ``SWEEP_START`` a word is dropped at the port, so
the capture must restart and the snapshot is exactly the 64 valid words after the dropped one at
the ADC interface output. The probe records those words, and ``sweep_check.py`` runs the
estimator model of the estimator unit test on them. The result read over APB must lie within
+-100 ps/nm of the applied value and within 40 ps/nm of the model, ``EST_FREQ`` within 16 units
of the model's offset estimate, and ``EST_COST`` within 2 % of the model's cost at the result.
``EST_CYCLES`` must be at most 333,000, at least the clocks of the passes alone (101,808 small,
242,880 large) and at most the clocks from the last captured word to the result. The live path
keeps its conservation and latency checks on every word through capture and sweep, with tagged
random traffic once the scenario's words are used up. Software then applies the result, which
must become the active bank.

In ``sweep`` the registers are polled on every other clock through the sweep. ``BUSY`` must read
one after the start, a second start must set ``START_ERROR``, and a write of one must clear it.
With only event 7 of the channel enabled, the rise of ``irq`` times the result. The result
registers change at the edge that starts the clock of event 7, the event sets its status bit at
the end of that clock, and ``irq`` follows the bit, so the result registers change two clocks
before the sample at which ``irq`` is first seen high. Every read must show the old ``EST_DISP``
before that change and the new one after it, event 7 clear before the rise of ``irq`` and set
after it, and ``BUSY`` high until one clock after the change and low from then on. A write of
one to event 7 must drop ``irq``.

In ``sweep_all`` every channel starts, two clocks apart, and the last channel is reset by its pin
while its request waits behind the first sweep. Its status read in reset must fail, and after
release ``BUSY`` must read zero. It then starts again. Each rise of ``irq`` is one result, taken
from ``IRQ_STATUS`` and cleared. Every channel must end with exactly one result that matches the
model on its own snapshot, the grants must follow round-robin order from the channel after the
last granted among the channels whose capture had ended, no channel may wait for more than
``NUM_CHANNELS - 1`` other sweeps, and each result must come within
``(NUM_CHANNELS - 1) * (S + DRAIN_CLOCKS + 2) + 1 + S + 16`` clocks of its last captured word,
with ``S`` the longest ``EST_CYCLES`` seen. The 16 clocks allow for the request and grant
handshake, which the specification does not time.

``sweep_all_large`` runs outside CI and has not run. The same order and wait rule is checked in CI
with four channels on the estimator alone, by its grant testbench (``make unit-est-grant``, Blind
dispersion estimator, section Verification), and proved on the scheduler with four channels
(Bermejo-CDE formal verification, section Scheduler grant bound).

Assertions
----------

The checker bound into ``bmj_cde_top`` holds the following concurrent assertions: setup phase
followed by access phase, stable address and data while ``pready`` is low, ``pslverr`` only with
``pready`` in an access phase, ``pready`` low during the global reset, known read data and known
outputs out of reset, ``fec_frame_valid`` only ``L`` clocks after an accepted word, no
``fec_frame_valid`` and a mid-scale ``synth_word`` while a channel is in reset. The reset-state
assertions start at the third edge, because resets that come from flops act only at the first
edge in simulation.

The same checker asserts known soft symbols (``fec_x`` and ``fec_y``) on every valid output word
(``valid_symbols_known``). Verilator is two-state, so this assertion can fail only in the
event-driven simulator (the four tests of ``make test`` that run there, ``make test-long-sim2`` and
``make test-large``) and in the netlist run of the top (``make gls-top``).

Tests
=====

The following table lists the tests of ``dv/tb/run.sh``. Each is run as ``vsim +TEST=name
+SEED=n`` with the plusargs given.

=================  ======  ====  ===========================================================================
Test               Build   Seed  Content
=================  ======  ====  ===========================================================================
latency            small   1     Tagged traffic on every channel, latency measurement, ``LATENCY`` register
apb_regs           small   2     Reset values of every register, 200 random writes with random strobes and
                                 read-back, writes to read-only registers, unmapped offsets, absent
                                 channel pages, soft-reset bit, interrupt status
random_a, _b       small   3, 4  Traffic with gaps; random shadow writes, COMMIT pairs with shadow writes in
                                 between, MODE changes, APPLY storms on consecutive transfers at random
                                 block phases, SNAPSHOT and CLEAR, zero-strobe commands, backpropagation
                                 settings with every tap and ``XI`` often at a limit, committed; committed-set
                                 check; last APPLY active; latency measurement. Channel ``seed mod 2``
                                 starts with the unit on and a nonzero ``XI``
channel_reset_a,   small   5, 6  Eight channel resets by pin, soft-reset bit or both under traffic on every
_b                               channel; a command at the last edge before reset (accepted) or the first
                                 edge in reset (``pslverr``); commands and status reads in reset refused,
                                 configuration writable; a command at the last edge in reset (refused) and
                                 at the first edge after release (accepted, an APPLY lands in the bank)
global_reset       small   7     Two asynchronous global resets in mid-traffic, an access completing in the
                                 first clock after each, every register back at its reset value
random_xinit       small   8     random with every flop and memory starting from a random value
                                 (``+verilator+rand+reset+2 +verilator+seed+8``)
unity              small   9     Zero dispersion, all words valid; probe dump checked by ``probe.py`` at
                                 50 dB, round trip and ``|x|^2+|y|^2`` at 47 dB
pattern            small   10    The model's pattern scenario with APPLYs during the run
idle_reset         small   28    Channel 0 reset by pin, soft-reset bit and both with no traffic on it,
                                 refused, configuration and unmapped accesses in reset; MIMO_REINIT
                                 after the equalizer reached decision-directed mode (``STATUS.MIMO_MODE``
                                 back to CMA, ``MIMO_COUNT`` lower); SWEEP_START (``BUSY``), a second
                                 one (``START_ERROR``), its clearing, and a pin reset that drops the sweep
stats              small   33    Counters predicted from the stimulus with and without CLEAR, every
                                 SNAPSHOT meeting an event, counters after a channel reset; interrupt
                                 events 0 to 3, 5 and 6 set, masked, enabled and cleared, a clear in the
                                 clock of an event
slip_pattern       small   39    Test ``slips`` on the model's ``slip_pattern`` scenario: slips of exact
                                 zero symbols, carrier steps with ``CYCLE_SLIPS`` and ``FEC_SATS`` to the
                                 count, event 4 set, masked, cleared, and cleared in the clock of its event
apply_blocks       small   40    Channel 1: every command in reset refused, SWEEP_START in the last clock
                                 of reset refused with no sweep, and in the first clock after release
                                 accepted with ``BUSY`` set. Channel 0: 30 rounds of APPLY storms, every
                                 multiplier block checked against the coefficient model for exactly one
                                 applied value, never an older one, and the last value at the end
gaps               small   40    Requests that meet, against the rules of the interface specification: an
                                 access of six kinds in each of the first seven clocks after ``rst_n``
                                 rises and transfers caught by it, the first bank after a channel reset
                                 from the last APPLY that completed (one dropped at the last edge, one
                                 refused at the first, a ``DISP`` write without APPLY), MIMO_REINIT timed
                                 against ``MIMO_COUNT`` and ``MIMO_MODE`` reads, and with a COMMIT of a
                                 forced mode in the same write
dbp                small   41    Channel 0 with each of the nine taps and ``XI`` at its most positive and
                                 most negative value in turn, then every tap at each limit (filter saturated
                                 high and low), the enable off and on again, while channel 1 turns its unit
                                 on and off with every setting; every word through the backpropagation
                                 probe, at least 100 words at the nominal level. Saturating blocks with the
                                 unit on in channel 0 and off in channel 1: ``DBP_SATS`` between two
                                 snapshots against the probe's events, ``IRQ2_STATUS`` bit set only for
                                 channel 0, ``irq`` low with ``IRQ2_ENABLE`` clear or enabling channel 1
                                 only, high with channel 0's bit enabled, low after a write of one.
                                 Channel 1 held in reset under saturating words flags nothing; after its
                                 release its bit sets and ``DBP_SATS`` counts the probe's events
latency_large      large   1     Tagged traffic, latency measurement against 200 clocks
random_large       large   34    ``random`` over 600 clocks, for the block phases and held COMMITs
random_large_long  large   36    ``random`` over 4,000 clocks
seven small tests  large   2 to  ``apb_regs``, ``channel_reset_a``, ``global_reset``, ``random_xinit``,
                           33    ``unity``, ``idle_reset`` and ``stats`` with their seeds in the large
                                 build, each named with ``_large`` added (``channel_reset_a`` as
                                 ``channel_reset_large``)
sweep              small   29    One sweep under traffic, START while pending, result and interrupt edge,
                                 model, APPLY of the result (group ``sweep``)
sweep_all          small   30    Every channel requesting while one resets, grant order and bound
                                 (group ``sweep``)
qam16_fo_p2_large  large   37,   The model's ``qam16_fo_p2_large`` and ``qam16_fo_m2_large`` scenarios:
qam16_fo_m2_large          38    16QAM at Es/N0 = 18 dB, 50,000 ps/nm, +2 GHz and -2 GHz offset, scored
                                 in words 4000 to 5988 against the model (0.3 dB)
dbp_nl             small   41    The model's ``dbp_nl`` scenario: 16QAM over one 80 km span at +12 dBm,
                                 channel 1 with dispersion compensation alone; penalty of both channels
                                 in words 4000 to 5990, gain check with a floor of 1 dB
dbp_xi_step        small   42    The model's ``dbp_xi_step`` scenario on the link of ``dbp_nl``, in
                                 decision-directed mode: backpropagation enabled at word 3200 and
                                 ``DBP_XI`` scaled by four at word 4400 under traffic; penalty in three
                                 windows, zero slips, quadrant held
dbp_long           small   43    The model's ``dbp_long`` scenario: seven 100 km spans (11,900 ps/nm) at
                                 +2 dBm; penalty of both channels, gain reported and checked against the
                                 model's less 0.3 dB
dbp_nl_large       large   44    ``dbp_nl`` in the large build over one 100 km span
dbp_long_large     large   45    36 spans of 80 km (48,960 ps/nm) at -1 dBm, as ``dbp_long``
sweep_large        large   31    ``sweep`` in the large build with the model's ``sweep_large`` scenario
                                 (``run.sh`` group ``large_sweep``)
sweep_all_large    large   32    ``sweep_all`` in the large build (group ``large_sweep``)
pilot_regs         small   46    Pilot registers: ``HALF_WINDOW`` clamped at every spacing and lowered by a
                                 write of ``SPACING`` alone, a spacing code of 3, random pilot, radius,
                                 sequence and ``FOE_CTRL`` writes with random strobes; status, counters and
                                 events zero before pilot mode, refused writes to the read-only registers;
                                 pilot mode on random traffic in channel 0 (``P`` = 16, ``D`` = 2) reading
                                 SEARCH for both polarizations, a channel reset in the scan with a read of
                                 ``PILOT_STATUS`` in the first clock after it (zero), zero until block 0
                                 reaches the ports and SEARCH after, no lock, loss or pilot error
ps_pilot_rot       small   47    PS-16QAM at 3.2 bits, ``P`` = 32, Es/N0 = 18 dB, random rotation,
                                 1.3 GHz, ring select, uniform symbols to word 3000, pilot mode enabled at
                                 word 5200 under the conditions of use; penalty in words 6500 to 7990,
                                 masks, starts and transmitted phase of every locked word, first lock
                                 against the bound (group ``pilot``)
pilot_no_pilots    small   48    QPSK at 14 dB with no pilots sent and pilot mode on from word 2000 at
                                 ``P`` = 16: no lock, no events, masks zero, penalty against the
                                 receiver without pilots (group ``pilot``)
pilot_commit       small   49    QPSK at 16 dB, ``P`` = 16: pilot mode enabled, the receiver's spacing
                                 changed to 32 (no lock can follow), pilot mode off and on again, each by
                                 a COMMIT under traffic; every word at ``L``, masks zero from each restart
                                 to its first possible lock, the two words before each COMMIT locked where
                                 the model's are and at the transmitted phase, penalty in four windows
                                 (group ``pilot``)
pilot_exchanged    small   50    QPSK with the polarizations exchanged by the channel and the pilots of X
                                 and Y at different positions, ``M`` = 3: each output tracks the other
                                 sequence, ``PILOT_STATUS`` exchanged, masks against the transmitter
                                 (group ``pilot``)
pilot_seq_change   small   51    QPSK at 16 dB, ``P`` = 16, ``M`` = 0, the transmitter exchanging its
                                 sequences and moving its pilots at word 3200 under a lock: loss event,
                                 new lock, zero slips in the window across the loss, masks and phase
                                 checked outside the words from the change to the loss (group ``pilot``)
pilot_phase_noise  small   52    PS-16QAM at 3.2 bits and 13 dB with 200 kHz linewidths, ``P`` = 16,
                                 ``M`` = 3: the model's receiver without pilots slips in the window
                                 (generation fails otherwise), pilot mode must count zero slips there
                                 (group ``pilot``)
pilot_phase_step   small   53    QPSK at 16 dB, ``P`` = 16, locked, and a quarter-turn carrier step at word
                                 3000, which the blind search cannot see: every locked word after it at
                                 the transmitted phase, no slip (group ``pilot``)
pilot_p64          small   54    QPSK at 16 dB, ``P`` = 64 at its largest ``M`` (1), first lock 4,207 words
                                 after enabling (group ``pilot``)
ps_pilot_p16       small   55    PS-16QAM at 3.2 bits and 18 dB, ``P`` = 16 at position 0 of both
                                 polarizations, ``M`` = 7, random rotation (the outputs exchanged in the
                                 model), uniform start; penalty and marks (group ``pilot``)
ps_pilot_fo_p2,    small   56,   PS-16QAM at 3.2 bits and 18 dB, ``P`` = 32, +2 GHz and -2 GHz, ring select
ps_pilot_fo_m2             57    with ``AVG_LOG2`` 10, uniform start, pilot mode enabled at word 5200;
                                 ``FOE_STEP`` after the window within ``Rs / (4 K)`` (83 MHz) of the
                                 offset, penalty and marks (group ``pilot``)
pilot_p64_m0       small   58    QPSK at 16 dB, ``P`` = 64 at ``M`` = 0, where the quadrant test takes the
                                 mean of the neighbouring pilot phases, pilot mode enabled at word 2000;
                                 first lock, penalty, masks, starts and transmitted phase (group ``pilot``)
pilot_word_edges   small   59    QPSK at 16 dB, ``P`` = 16, ``M`` = 2, the pilots of X on symbol 0 and those
                                 of Y on symbol 63 of every word, their frames starting on symbols 32 and
                                 31; lock, masks and starts of every locked word, and a COMMIT of unchanged
                                 pilot settings at word 3000 under the lock, after which both masks must
                                 stay on (group ``pilot``)
pilot_reset        small   60    The ``pilot_reset`` test on a QPSK link at 16 dB with ``P`` = 16: channel 1
                                 reset under traffic at word 2700 with both outputs locked,
                                 ``PILOT_STATUS`` read in the first clock after the reset (zero), both
                                 counters zero after it, the lock event kept and the loss event clear;
                                 the lock event cleared, pilot mode off and the scenario run again from
                                 word 0, scored and checked as channel 0 with a new lock event
                                 (group ``pilot``)
loops_reset        small   35    The model's ``loops_reset`` scenario, 32,768 words with every loop gain
                                 and step at its reset value, lock checks (group ``loops``)
timing_drift,      small   12,   The model's ``timing_drift`` (+5 ppm) and ``timing_drift_neg`` (-8 ppm)
timing_drift_neg           23    scenarios with the synthesizer loop closed: penalty and slips, the word
                                 and ``TED_TAU`` against section Timing loop under clock drift (group
                                 ``long``)
qam16_xy_phase     small   41    16QAM through a random rotation with the equalizer outputs 40 degrees
                                 apart at the start of DD in the model, scored against the model (group
                                 ``long``)
=================  ======  ====  ===========================================================================

Any scenario folder of the model runs with ``+TEST=scenario +SCENARIO=folder``. The ``pilot``
group runs under ``make test-long-pilot``, outside CI, each of its scenarios as a check named
``top-`` and the test. CI runs ``ps_pilot_rot`` and ``pilot_seq_change`` of it with the long
scenarios. In the model, every one of them locks at the first-scan figure of the restart that
enables pilot mode and passes the pilot check of ``score.py`` with its own marks. All fourteen
passed on the design, with penalties of 0.01 dB or less against the model, every locked word
in the scoring windows on the transmitted quadrant, the first lock at the model's word and the
pilot masks and start marks right in every locked word.

The following table gives the figures of the three scenarios added last, each on both channels
with the same result. The penalty is that of the scoring window against the model's SNR.

====================  ===================  ============  =================================================
Scenario              Penalty              First lock    Further results
====================  ===================  ============  =================================================
``pilot_p64_m0``      0.00 dB (15.66 dB    word 6,207    4,207 words after enabling, the first-scan figure;
                      against 15.66 dB)                  X at position 45 and Y at position 4 as the model
``pilot_word_edges``  0.01 dB (15.36 dB    word 2,319    X at position 0 and Y at position 15 as the model;
                      against 15.37 dB)                  602 words of each channel checked with both masks
                                                         after the unchanged COMMIT
``pilot_reset``       0.00 dB (15.35 dB    word 2,319    Channel 1 reset at word 2,700 of its first run and
                      against 15.36 dB)                  locked again at the model's word of the run from
                                                         word 0; 10 checks of the reset passed, the lock event
                                                         set again and no loss event
====================  ===================  ============  =================================================

Backpropagation unit test
=========================

The backpropagation unit has a testbench of its own (``dv/unit/dbp``, run by ``make unit-dbp``).
``tb_dbp.sv`` drives ``bmj_dbp`` from a stimulus file written by ``dbp_test.py`` and dumps the
outputs of every clock. ``dbp_model.py`` is the reference, written
from the unit document of the backpropagation unit and not from the RTL. It computes the
intensity, the filter with its saturation, the running mean with its lag of eight words and the
phase in exact integers, the rotation in floating point, and the saturation event of each block.
Every flop of the unit starts from a random value, every case starts with a reset, and a
watchdog ends the simulation 64 clocks after the last stimulus word. The bound checker of the
unit runs in the same simulation. The cases run at the shipped 128 samples per clock, and all but
``mean_range`` again at 8, the narrowest width that the unit document allows, where the filter
reaches across a whole word into each neighbour.

The following table lists the checks, which ``dbp_test.py`` makes on every case.

=================  ===================================================================================
Check              Rule
=================  ===================================================================================
``sideband``       Every word that no reset meets leaves with its sideband exactly 14 clocks later,
                   and 14 is the only lag from 0 to 40 at which every such word matches
``reset_valid``    A word that a reset meets between its entry and its exit leaves with its valid
                   mark low, and no valid mark leaves in the first 14 clocks
``out_sat``        ``out_sat`` of every output clock against the model's event of the word leaving,
                   and no pulse for a word that a reset met
``bypass``         Every disabled word, valid or not, leaves bit for bit
``sqnr``           SQNR of the enabled valid words of both polarizations against the exact rotation
                   by the model's ``PHI``, at least 50 dB in total and in every sixteenth of the turn
                   that holds 1,000 samples or more
``phase``          On enabled valid samples of magnitude 1,024 or more whose rotation does not
                   saturate, the phase of the output over the input is within 4.7e-3 rad plus
                   ``1/|x|`` of ``PHI``
``content``        Each case held what it was written for, counted by the model (saturated words,
                   pulses, phases in every sixteenth of the turn, invalid words, reset lines)
=================  ===================================================================================

The 50 dB figure holds for every ``PHI``, so a rotation error that all samples of one phase share
is at most 3.2e-3 rad. The phase check allows 1.5 times that, and ``1/|x|`` for the output
rounding. It catches a wrong ``PHI`` on single samples, where the SQNR of a whole case would
dilute it.

The following table lists the cases. Each runs from its own stimulus file with its own random
initial state, and the words of a block carry one set of settings.

==============  ====================================================================================
Case            Content
==============  ====================================================================================
nominal         1,040 words in blocks of four, random settings per block (enabled in 85 % of the
                blocks, ``XI`` up to 16,384 and in 30 % of the blocks over its whole range, low-pass
                taps of random width), Gaussian samples at the nominal level with steps of plus and
                minus 3 dB, 85 % of the words valid
limits          Blocks of one word: each tap alone at 32,767 and at -32,768, all taps at either
                limit and the unit impulse, each with ``XI`` at 131,071 and at -131,072, then ``XI``
                of 1, -1 and 0; phases over the whole turn, ``q`` saturated
saturation      Blocks of four words, then of one word after a reset: saturation in a valid word,
                in an invalid word, with the unit disabled, across a block edge in both directions
                where the taps of the other block count, only in an invalid word, at the most
                negative taps, in a block whose last word is invalid, and in words after a reset
                before the first flag of block 0, which belong to no block
enable          The enable set at random per block, in blocks of four and then of one word, with
                Gaussian, full-scale and random full-range samples, 75 % of the words valid
reset           Resets of 1, 3, 20 and 2 clocks in mid-traffic, each cutting a saturated block
                and a block begun, with a valid word in the first clock after each release
invalid         Blocks of one word, runs of valid words between runs of 1 to 23 invalid words that
                hold random full-range samples
mean_range      2,400 blocks of four words at twice the nominal level, the first half with every
                tap at 32,767 and the second with every tap at -32,768, so ``q`` saturates and
                ``QBAR`` runs to 89 % of its positive range and then to 80 % of its negative range
==============  ====================================================================================

``make unit-dbp`` ran on this tree with every case passing at both widths in 76 seconds, both
builds included. The following table gives its figures at 128 samples per clock. The SQNR of each
case lies 15 dB or more above the limit, and every output word, sideband and ``out_sat`` clock
matched the model exactly where the rules above ask for it. At 8 samples per clock the SQNR of
each case was 65.5 to 66.6 dB and the largest phase error 1.33e-3 rad. Run once with line and
branch coverage, outside ``make coverage``, the test reached 58 of the 60 points of ``rtl/dbp``.
The two others are a line and a branch of ``bmj_dbp_rotate`` (lines 113 and 115), which the
enable case does not reach although 4,792 of its output components saturate at the negative
limit.

==============  ==========  ===============  ===============  ========================  ==========
Case            Words       SQNR (dB)        Worst phase bin  Largest phase error       Pulses
                                             (dB)             (rad)
==============  ==========  ===============  ===============  ========================  ==========
nominal         1,063       65.7             65.2             1.38e-3                   0
limits          291         65.9             65.4             1.35e-3                   23
saturation      176         65.1             62.7             1.23e-3                   16
enable          423         66.4             63.2             1.35e-3                   80
reset           650         65.6             65.2             1.36e-3                   0
invalid         661         65.5             65.3             1.33e-3                   0
mean_range      4,823       66.7             66.3             1.37e-3                   1,200
==============  ==========  ===============  ===============  ========================  ==========

Pilot unit test
===============

The pilot unit has a testbench of its own (``dv/unit/pilot``, run by ``make unit-pilot``).
``tb_pilot.sv`` drives ``bmj_pilot`` from a stimulus file and compares every output bit of every
clock with an expected file, both written by ``pilot_test.py`` from the reference model
``pilot_ref.py``. The model and its stimulus generator ``pilot_stim.py`` are written from the
unit document of the pilot unit and not from the RTL. The bound checkers of the unit run in the
same simulation, and each case starts from its own random initial state with a reset.

Input line ``k`` returns on output line ``k + 24``. An output line is compared in full
(``out_x``, ``out_y``, ``out_side``, both halves of ``out_phase`` and both descriptions) when
the unit was out of reset over the 24 clocks before it. Otherwise it must carry a low valid mark
and a zero description, which covers the clocks in reset and the 24 clocks after each release.
The words driven during a reset carry pilot mode and random symbols, and the first word after a
release enters in the first clock after it. A case is cut into segments by resets, and the model
runs each segment from its own reset.

Before it writes the files, ``pilot_test.py`` checks on the model that each case does what it is
written for, such as the word of the first lock, a state at a given word or an error count at a
limit, and fails the case otherwise. Boundary cases are built exactly. The peak test case holds
a dwell of controlled differential products, found by exhaustive search, at which
``128 mag - 5 S`` is 0 and 1. The CORDIC of the unit does not give every angle, so the quadrant
and step tests at their limits use pairs of pilot products whose angles, as the CORDIC gives
them, differ by exactly the limit and by one less.

The following table lists the cases of the CI set. Every case has ``D`` = 1 unless it says
otherwise.

===================  ======  ===============================================================================
Case                 Clocks  Content
===================  ======  ===============================================================================
passthrough          554     Full-range random symbols, 70 % of the words valid, pilot mode off, then on
                             with no pilots, then off and on again
resets               1,404   Resets of 1 to 7 clocks while LOCKED, in a verify frame, in SEARCH, in OFF and
                             again while LOCKED
peak_boundary        666     The peak test at equality (fails) and one above it (passes), ``P`` = 16
quadrant_boundary    1,167   The quadrant test at ``M`` = 1 with a product exactly 45 degrees off its
                             estimate and one step inside, the ``M`` = 0 test at 8,192 and 8,191, and the step
                             test alone beside invalid words at 24,577 and 24,576
thresholds           802     ``THRESHOLD`` 15 with frames of 15 and 16 errors, ``THRESHOLD`` 0 with one error
exchanged            702     Exchanged outputs, then both sequences equal, so the correlators tie
dwell_tie            708     The same pilots at positions 3 and 9, then a tenth of the words invalid
ramps                1,420   Residual offsets of 0.9 and 1.1 of the reach at ``M`` of 1 and 0
invalid_runs         1,590   Runs of 1, 2, 3 and 5 invalid words under a lock, ``P`` = 16 and 32
pilots_stop          834     Pilots that stop under a lock and before a verify frame
restarts             6,725   A restart in the first gap, mid-scan, in the gap after a scan, in a verify frame,
                             at its judgement and to OFF in it, a restart on a frame end, LOCKED to OFF and
                             back, a lock loss with its held angle, and a restart in the word of a loss
lock_p16             2,877   ``P`` = 16 at ``M`` of 0 to 7, pilots on the first and last symbol of a word and
                             a frame start on the third pilot of a word
settings             3,747   ``THRESHOLD``, ``DWELL`` (``D`` = 2), ``seq_x``, ``seq_y``, ``M``, the enable and
                             the spacing changed in turn under a lock
random               5,344   Random settings changed at random words (``P`` of 16 and 32, ``D`` of 1 and 2,
                             random ``M`` and ``THRESHOLD``, the enable clear in about a tenth of the stages)
                             on a PS-16QAM link with pilots at ``P`` = 16, 5 % of the words invalid, in three
                             segments between resets
lock_p32             4,577   ``P`` = 32 at ``M`` of 0 to 3
lock_p64             8,499   ``P`` = 64 at ``M`` = 0, then a spacing code of 3 with an ``M`` of 5 at the input
===================  ======  ===============================================================================

``make test-pilot-long`` runs three longer cases outside CI: every shift of both sequences at
``P`` = 16 in 64 locks (20,704 clocks), ``P`` = 64 with ``D`` = 2 (8,348 clocks), and
``P`` = 16 with ``D`` = 8 at Es/N0 = 10 dB (2,156 clocks).

The testbench counts the cover points of the unit on the compared words, and ``make unit-pilot``
fails unless every one is hit over the CI set. The following table lists them. The testbench also
fails on a state change that the unit document rules out.

============================  ======================================================================
Cover point                   Bin
============================  ======================================================================
``state_*``                   Each state of a polarization
``transition_*``              Each of the 12 state changes from word to word that the rules allow
``locked_p*_m_zero``          A LOCKED word at ``P`` of 16, 32 and 64 with ``M`` = 0
``locked_p*_m_clamp``         A LOCKED word at each ``P`` with ``M`` at its clamp
``exchanged_x``, ``_y``       A polarization that tracks the other polarization's sequence
``lock_loss``                 A word with its ``loss`` flag set
``held_source``               A word in SEARCH or VERIFY turned by the held angle
``locked_errors``             A LOCKED word with pilot errors
``lock_first_word``           The first word of a lock
``invalid_locked_word``       A LOCKED word that is not valid
============================  ======================================================================

The same counts are taken from the model when the files are written, and every point is hit over
the CI set there. Every case of the CI set passes on the unit, every compared word equal and
every cover point hit, in about a minute, and so does every case on the unit's synthesized
netlist (``make gls-tb``). Before the unit existed, the comparison, reset and report logic were
tried on a plain 24-clock delay line in the unit's place, outside the project, which passed the
pass-through case and failed the others at the first word of a verify frame, as it must.

Cover points
============

The cover points are the bins of the cover groups in ``bmj_tb_coverage.svh`` and one cover
property of the port checker. Every point is an explicit bin, because Verilator gives an enum
coverpoint without bins 64 automatic bins over the whole ``int`` range and ignores ``binsof`` in a
cross. A combination that the specification rules out is therefore not listed as a bin, and a
combination of fields that has such holes is one coverpoint on the concatenated fields. Commands
are counted as issued only out of reset.

The regions of a register transfer are the global page, the configuration registers (type RW)
of a channel page, its ``CMD`` register, its status registers (types RO and W1C, so
``EST_STATUS`` included), unmapped addresses (off-grid addresses and pages above channel 3
included) and the pages of channels that the build does not have. The following table lists the
points.

==================  ========================  ===================================================================
Group               Coverpoint                Bins
==================  ========================  ===================================================================
``apb_cg``          ``access_cp``             Global read, write and write error; configuration read and
                                              write; command read, write and write error; status read, read
                                              error, write and write error; unmapped and absent channel read
                                              error and write error (16 bins)
\                   ``region_reset_cp``       Configuration, command, status and unmapped accesses on a channel
                                              page with the channel out of reset and in reset; global and absent
                                              channel accesses (10 bins)
\                   ``waits_cp``              No wait state, one or two wait states
``command_cg``      ``apply_cp`` to           APPLY, COMMIT, SNAPSHOT, CLEAR, MIMO_REINIT and SWEEP_START, each
                    ``sweep_start_cp``        issued
\                   ``phase_cp``              Block phase 0 to 3 of an issued command, also crossed with APPLY
                                              (``apply_phase``) and with COMMIT (``commit_phase``)
\                   ``in_reset_cp``           Command written while its channel is in reset
\                   ``first_after_cp``        Command completing in the first clock after the channel's release
``reset_cg``        ``kind_traffic``          Channel reset by pin, by soft-reset bit and by both, and global
                                              reset, each with and without traffic on the channel (8 bins); the
                                              two coverpoints alone (6 bins)
``word_cg``         ``valid_reset``           All lanes valid, none and partial, each with the channel out of
                                              reset and in reset (6 bins); the two coverpoints alone (5 bins)
``port_chk``        ``accepted_word_cover``   Accepted word followed ``L`` clocks later by ``fec_frame_valid``,
                                              one bin per channel
``counter_cg``      ``counter_cp``            Each of the eight counter snapshots read as zero and as a count
                                              (16 bins)
``stats_cg``        ``statistics_cp``         SNAPSHOT alone, CLEAR alone, both, as issued
``irq_cg``          ``source_cp``             Each of the eight events seen set in ``IRQ_STATUS``, a write of
                                              one that met its event in the same clock, and the backpropagation
                                              event seen set in ``IRQ2_STATUS`` (10 bins)
``dbp_enable_cg``   ``change_cp``             ``EN`` turned on and turned off between two valid words at the
                                              unit's input, on the first word of a block (2 bins)
``dbp_word_cg``     ``q_high_cp`` to          A checked word with ``EN`` set in which the filter saturated
                    ``wrap_under_cp``         high, saturated low, the phase passed a whole turn upwards
                                              (``XI * d / 2^16`` at least 2^16) and downwards (below -2^16)
``dbp_limit_cg``    ``limit_cp``              A checked word with ``EN`` set and each of the nine taps and
                                              ``XI`` at its most positive and most negative value (20 bins)
``sweep_cg``        ``sweep_cp``              A start refused while busy; a sweep result checked against the
                                              model; a result after waiting for another channel's sweep; a
                                              request dropped by a channel reset; a result applied
``pilot_cg``        ``state_cp``              OFF, SEARCH, VERIFY and LOCKED each read in ``PILOT_STATUS`` for X
                                              and for Y (8 bins)
\                   ``exchanged_cp``          X and Y each read exchanged in ``PILOT_STATUS``
\                   ``event_cp``              Events 1 (lock) and 2 (lock loss) seen set in ``IRQ2_STATUS``
\                   ``counter_cp``            ``PILOT_ERRORS`` and ``LOCK_LOSSES`` snapshots each read as zero and
                                              as a count (4 bins)
\                   ``commit_cp``             A COMMIT that changes a pilot register while the last valid word at
                                              the soft-symbol ports carries a pilot mask, so that a polarization
                                              is locked, and a COMMIT that changes none in the same state
                                              (2 bins)
\                   ``reset_cp``              A channel reset after a read of SEARCH in ``PILOT_STATUS``, with no
                                              COMMIT of new pilot settings and no lock of that polarization at the
                                              ports between the read and the reset, and a channel reset while the
                                              last valid word at the ports carries a pilot mask (2 bins)
\                   ``lock_cp``               A valid word at the ports that carries masks of both polarizations
                                              after a valid word that carries neither, so that both lock in the
                                              same word
==================  ========================  ===================================================================

The following combinations are not bins, or are bins that the small build does not enforce, for
the reasons given.

==============================================  ============================================================
Combination                                     Reason
==============================================  ============================================================
Global read with ``pslverr``                    Every global register is readable
Configuration access with ``pslverr``           Configuration registers stay readable and writable in reset,
                                                and an off-grid address is an unmapped one
Command read with ``pslverr``                   ``CMD`` reads zero without error, also in reset
Unmapped or absent channel access without       Such an access always completes with ``pslverr``
``pslverr``
Global or absent channel access in reset        Only a channel page has a channel reset
Block phase 1 to 3 (small build only)           A block is one clock word in the small build
One or two wait states (small build only)       No transfer waits in the small build
Event 7 and the sweep bins other than the       A sweep to its result takes about 102,000 clocks,
refused start (without ``--sweeps``)            so only the sweep tests outside CI reach them
COMMIT of new pilot settings under a lock       Only ``pilot_commit`` changes the pilot settings under a lock,
(without ``--pilot``)                           and it runs under ``make test-long-pilot`` outside CI
COMMIT of unchanged pilot settings under a      Only ``pilot_word_edges`` makes one, and it runs under
lock (without ``--pilot``)                      ``make test-long-pilot`` outside CI
Channel reset under a lock (without             Only ``pilot_reset`` resets a locked channel, and it runs under
``--pilot``)                                    ``make test-long-pilot`` outside CI
==============================================  ============================================================

Enforcement
-----------

With ``BMJ_TB_COVERAGE`` set to a folder, ``run.sh`` builds the testbench with
``--coverage-user`` and every test writes ``<build>-<test>.dat`` into that folder. A test that
leaves no file fails. ``dv/coverage/cover_points.py`` merges the files with
``verilator_coverage --write`` and prints the bins hit and enforced for each group. It fails when a
bin of the plan has no hit, when a group or a bin of the plan is missing from the data, when the
data hold a bin of a plan group that the plan does not list, and when it finds no data. Its
``--build`` option leaves out the bins that the build rules out, and ``--sweeps`` and ``--pilot``
enforce the bins that only the sweep tests and the pilot scenarios outside CI reach.
``make test-top`` and ``make test-long`` write the data of the CI set (the small list and the long
scenarios) and ``make coverage`` checks it. The testbench itself reads no coverage figure, because
``get_inst_coverage()`` is not reliable in Verilator.

Result
------

The following table gives the result of ``cover_points.py --build small`` over the 32 coverage
files of the seventeen tests of the small list and the fifteen long scenarios of CI (the thirteen
of ``LONG_TESTS`` and the two pilot scenarios of ``PILOT_CI_TESTS``), made with ``dv/tb/run.sh`` as
``make test-top`` and ``make test-long`` run it, on the binary that ``make test-top`` built.

=================  ========  ========  ===========
Group              Enforced  Hit       Left out
=================  ========  ========  ===========
``apb_cg``         27        27        1
``command_cg``     11        11        9
``reset_cg``       14        14        0
``word_cg``        11        11        0
``counter_cg``     16        16        0
``stats_cg``       3         3         0
``irq_cg``         9         9         1
``dbp_enable_cg``  2         2         0
``dbp_word_cg``    4         4         0
``dbp_limit_cg``   20        20        0
``sweep_cg``       1         1         4
``pilot_cg``       18        18        3
``port_chk``       2         2         0
=================  ========  ========  ===========

Over the file of ``pilot_regs`` alone the pilot group hits seven bins (OFF and SEARCH of both
polarizations, both counters read as zero and the reset during a scan) and fails on the other
eleven. The reset during a scan comes from ``pilot_regs`` only, VERIFY, LOCKED, the lock event and
both polarizations locking in the same word from ``ps_pilot_rot`` and ``pilot_seq_change``, and
the loss event, both counters read as a count and both outputs read exchanged from
``pilot_seq_change`` only, whose transmitter exchanges its sequences. VERIFY was read 13 times for
each polarization, in the polls every 8 words. Three bins are left out in CI: a COMMIT of new
pilot settings under a lock, a COMMIT of unchanged pilot settings under a lock and a channel reset
under a lock. ``make tb-cover-pilot`` (``cover_points.py --build small --pilot``) enforces them,
and over the same 32 files and those of the other twelve scenarios of ``make test-long-pilot``,
44 files in all, run in the same way on the same binary, it hit all 21 bins of the pilot group:
the COMMIT of new settings twice in ``pilot_commit``, the COMMIT of unchanged settings twice in
``pilot_word_edges`` (once per channel) and the reset under a lock once in ``pilot_reset``. Over
the 32 files alone it fails on those three bins.

The ``dbp`` test alone hits every bin of the three backpropagation groups, and so do the other
files without it. ``DBP_SATS`` read as a count and the backpropagation event seen in
``IRQ2_STATUS`` come from ``dbp`` only.
Without ``idle_reset`` the small list leaves six bins without a hit: an unmapped access while the
channel is in reset, MIMO_REINIT and SWEEP_START issued, and a reset by pin, soft-reset bit and
both on a channel with no traffic. ``idle_reset`` covers each of them at least once. Block phases 1 to 3
and wait states occur only in the large build, which CI does not run, and are checked by
``make tb-cover-large`` as given below. The bins of sweeps to their result are left out in CI,
because a sweep takes about 102,000 clocks.

The following table gives the result of ``make tb-cover-large`` (``cover_points.py --build large
--large-only``) over the coverage files of ``latency_large`` and ``random_large``. It enforces the
ten bins that the small build rules out and leaves every other bin to the small-build data, so the
other groups have no enforced bin.

==============  ========  ========  ===========
Group           Enforced  Hit       Left out
==============  ========  ========  ===========
``apb_cg``      1         1         27
``command_cg``  9         9         11
==============  ========  ========  ===========

All hits come from ``random_large``: six transfers with wait states, commands in block phases 1, 2
and 3 (19, 28 and 25 times), APPLY in those phases (8, 21 and 11 times) and COMMIT (9, 8 and 16
times). Over the file of ``latency_large`` alone the check fails on all ten bins.

Running
=======

``dv/tb/run.sh BUILD_DIR [small|large|long|sweep|large_sweep|all] [TEST ...]`` compiles each
build once into
``BUILD_DIR/<build>/obj``, writes the scenarios it needs with ``dv/model/gen.py`` into
``BUILD_DIR/scenarios`` and runs the tests, each into its own folder. It prints one line per
test and a final ``N passed, M failed`` line, and exits non-zero on any failure, a failed
build or a missing scenario. With ``BMJ_TB_SIM`` set to a command, each test runs through that
command instead of the Verilator binary, called as ``$BMJ_TB_SIM FFT_POINTS SEED PLUSARGS``.
With ``BMJ_TB_REUSE`` set, the Verilator binary already in the build folder is run, and a test
fails when there is none. With ``BMJ_TB_COVERAGE`` set to a folder, the cover points are
recorded there.

``make test`` builds the small top once in Verilator and runs the seventeen tests of the small list
(the ten short tests, ``idle_reset``, ``stats``, ``slip_pattern``, ``apply_blocks``, ``gaps``,
``dbp`` and ``pilot_regs``) and the fifteen long scenarios of CI on that binary, several at a
time, then four short tests (``latency``, ``random_a``, ``channel_reset_a`` and ``idle_reset``) in
the event-driven simulator of the tool flow, which also runs every bound checker.
``make test-long-sim2`` runs the long scenarios in that simulator and ``make test-large`` the large
build, both outside CI.

``make tb-test-loops`` builds the small top and runs ``loops_reset`` outside CI, because its
32,768 words take ten to fifteen minutes in Verilator after the build.

Three targets outside CI run the model alone. ``make test-model`` runs the model's self-tests
(``dv/model/test_model.py``), ``make model-step-check`` the step-halving check of every
backpropagation scenario's link, and ``make model-scenarios`` writes those scenarios into
``build/model`` and prints the model's SNRs, gains and generation times.

Two unit checks of low input levels also run outside CI. ``make test-front-level`` runs the timing
detector's open and closed loop at the nominal bin level and at 1/2 to 1/128 of it in both
builds (front-end unit document, section Detector). ``make test-est-level`` sweeps two estimator
snapshots at the nominal tap level and at 1/2 to 1/64 of it in the small build (estimator unit
document, section Capture). Each must meet its unit test's tolerances down to 1/16 of the level
and only reports the lower levels. ``make test-est-level`` fails on its trial costs at 1/16, a
listed known issue.

The sweep tests run outside CI, from ``dv/tb/tests.mk``. ``tb-test-sweep`` runs ``sweep`` and
``sweep_all`` in the small build and records their cover points, ``tb-cover-sweep`` checks every
cover point with ``--sweeps`` over the CI data and the sweep data, and ``tb-test-sweep-large``
runs ``sweep_large`` and ``sweep_all_large`` (or the tests named in ``TB_SWEEP_LARGE_TESTS``) and
records their cover points with the large-build data. ``tb-cover-large`` builds the large top in
Verilator, runs ``latency_large`` and ``random_large`` and checks the block-phase and wait-state
bins. ``tb-test-large`` runs every test of the large group in Verilator. ``tb-cover-pilot`` checks
every cover point but the sweep bins with ``--pilot`` over the data that ``make test-top``,
``make test-long`` and ``make test-long-pilot`` write into the same folder.

Results
=======

The following table gives the results of one CI run (``make ci`` in a fresh clone), small build
in Verilator unless stated. The large-build rows come from runs outside CI, and each names the
target that ran it.

=====================  ==========  =======  ==============================================================
Test                   Simulator   Result   Measured
=====================  ==========  =======  ==============================================================
latency                Verilator   pass     ``L`` = 121 on both channels over about 300 tagged words each,
                                            one lag fits, equal to ``LATENCY`` and to the interface
                                            specification; target 150
apb_regs, random_a,    Verilator   pass     Register mirror, committed sets and latency on every word
random_b,
global_reset
channel_reset_a, _b    Verilator   pass     Commands at the edges around every reset as specified
random_xinit           Verilator   pass     From random initial state
unity                  Verilator   pass     Round trip 57.9 dB on both channels, ``|x|^2+|y|^2`` 58.7 dB and
                                            58.6 dB (limit 47 dB); transforms 57.9 dB minimum, 60.5 dB mean
                                            over 384 blocks (limit 50 dB)
pattern                Verilator   pass     Every mark exactly ``L`` clocks later, across bank swaps
idle_reset             Verilator   pass     MIMO_REINIT, SWEEP_START, resets of an idle channel
10 long scenarios      Verilator   pass     Penalty at most 0.01 dB in every scoring window (limit 0.3 dB);
                                            zero slips wherever the model counts none; rerun at ``L`` = 121
                                            with every word through the backpropagation probe bit for bit
dbp_nl                 Verilator   pass     Channel 0 19.15 dB against 19.15 dB of the model, plain channel 1
                                            15.91 dB against 15.91 dB, penalty 0.00 dB; gain 3.25 dB against
                                            the model's 3.24 dB (design limit 2.94 dB, model floor 1 dB);
                                            6,000 rotated words at 65.5 dB SQNR; 0 slips (96 s)
dbp_xi_step            Verilator   pass     Penalty -0.01, 0.00 and 0.01 dB in the windows before the enable,
                                            after it and after ``XI`` was scaled by four (15.85, 17.07 and
                                            19.06 dB); 0 slips in each, no quadrant change; both channels'
                                            settings exact on all 6,000 words; 2,800 rotated words a
                                            channel at 65.6 dB SQNR (96 s)
qam16_cd               Verilator   pass     17.32 dB against 17.33 dB of the model, penalty 0.01 dB
phase_step             Verilator   pass     Two adjacent windows at the step, 0 slips each, penalty 0.00 dB
mod_change             Verilator   pass     Modulation changes exactly with word 3000 on both channels
timing_drift           Verilator   pass     Penalty 0.00 dB (13.65 dB against 13.65 dB). ``synth_word``
                                            ``0x8000`` to ``0x9F6B``, need ``0x94F9``, from word 3,072
                                            within 1,307 (limit 2,048) and 512-word means within 100
                                            (limit 256); ``TED_TAU`` at most 1,341 over 31 reads (limit
                                            4,096), mean -214 (limit 1,024); both channels (90 to 165 s)
timing_drift_neg       Verilator   pass     Penalty 0.00 dB (17.28 dB against 17.29 dB). ``synth_word``
                                            ``0x52F3`` to ``0x8000``, need ``0x5E72``, within 1,160 and
                                            means within 141; ``TED_TAU`` at most 1,765 over 46 reads,
                                            means 281 and 325 (141 s)
qam16_xy_phase         Verilator   pass     17.30 dB against 17.31 dB of the model, penalty 0.01 dB, 0
                                            slips in words 4000 to 5990 on both channels; model's X/Y
                                            phase 40.0 degrees before word 2,560 (61 to 81 s)
latency, random_a,     simulator   pass     Same checks, with every bound checker
channel_reset_a,
idle_reset
stats                  Verilator   pass     100 counter and interrupt checks, 32 ``irq`` reads; every predicted
                                            count exact, event 6 set at the edge that samples its word, kept by
                                            a clear in that clock and cleared by one a clock later (58 s)
slip_pattern           Verilator   pass     2 slips on the zero words, window counts 0, 2, 2, 2, 2, 4 and 0
                                            equal to the model, 256 saturations a word, event 4 kept by the
                                            clear at its edge and cleared one clock later; 30 counter and
                                            status checks, 13 ``irq`` reads (13 s)
apply_blocks           Verilator   pass     1,970 multiplier blocks each equal to exactly one applied value,
                                            none older than the block before, 37 setting changes;
                                            SWEEP_START refused in the last clock of reset and accepted in
                                            the first after release (26 to 54 s)
gaps                   Verilator   pass     892 checks and 1,005 transfers against the register model
                                            (67 to 86 s)
dbp                    Verilator   pass     3,715 and 1,908 rotated words within the bound (worst 0.12 of
                                            it), SQNR 65.6 and 65.5 dB (limit 50 dB), 331 and 2,413 words
                                            bit for bit, 30 enable changes; ``DBP_SATS`` 157 and 0 against
                                            the probe's 157 and 0, then 144 after the channel reset against
                                            144; 12 register and interrupt checks (102 s)
random_a, random_b,    Verilator   pass     Backpropagation on a channel in each run: 228 to 746 rotated
random_xinit,                               words a channel, SQNR 64.8 to 67.4 dB, worst error 0.12 of the
global_reset                                bound, up to 274 saturation events; settings of every valid word
                                            equal to one committed set
sweep                  Verilator   pass     Result 4,260 ps/nm for 4,250 applied, model 4,260; ``EST_FREQ``
                                            2,017, model 2,017; cost within 0.05 % of the model;
                                            ``EST_CYCLES`` 101,951 (passes alone 101,808, limit 333,000);
                                            51,022 poll reads against the result edge; latency exact on
                                            82,440 and 82,376 words; result applied (24 minutes)
sweep_all              Verilator   pass     Channel 1 reset while waiting, request dropped, started again;
                                            results 4,260 ps/nm on both channels equal to the model, offsets
                                            2,052 and 2,137 equal to the model; 101,951 clocks each;
                                            channel 1 waited for one sweep, result 203,620 clocks after its
                                            capture against a bound of 203,982 (34 minutes)
latency_large          simulator   pass     ``L`` = 123 on all four channels, target 200
qam16_cd_large         simulator   pass     0 slips in words 4000 to 5988 on all four channels, penalty
                                            0.01 dB (17.25 dB against 17.26 dB)
latency_large          Verilator   pass     ``L`` = 123 on all four channels over 166 to 185 tagged words
                                            each, one lag fits; target 200 (``make tb-cover-large``, 15 s)
random_large           Verilator   pass     Register mirror, committed sets on 583 to 601 words a channel,
                                            latency on every word; 226 transfers, COMMIT held at most two
                                            clocks (``make tb-cover-large``, 37 s)
apb_regs_large         Verilator   pass     864 transfers against the register model (44 s)
channel_reset_large    Verilator   pass     Commands at the edges around every reset (51 s)
global_reset_large     Verilator   pass     Every register back at its reset value (24 s)
random_xinit_large     Verilator   pass     From random initial state (29 s)
unity_large            Verilator   pass     Round trip 56.6 dB on all four channels, ``|x|^2+|y|^2`` 57.4 dB
                                            and 57.5 dB (limit 47 dB); transforms 57.2 dB minimum, 59.4 dB
                                            mean over 768 blocks (limit 50 dB) (14 s)
idle_reset_large       Verilator   pass     MIMO_REINIT, SWEEP_START, resets of an idle channel (19 s)
stats_large            Verilator   pass     99 counter and interrupt checks, 32 ``irq`` reads, latency on all
                                            four channels (102 s)
random_large_long      Verilator   pass     ``random`` over 4,000 clocks, 1,336 transfers, COMMIT held at
                                            most two clocks, latency on every word (119 s)
qam16_cd_large         Verilator   pass     17.32 dB against 17.32 dB of the model on all four channels,
                                            penalty 0.00 dB, 0 slips in words 4000 to 5988 (176 s)
qam16_fo_p2_large      Verilator   pass     +2 GHz: 16.83 dB against 16.84 dB of the model on all four
                                            channels, penalty 0.01 dB, 0 slips in words 4000 to 5988 (208 s)
qam16_fo_m2_large      Verilator   pass     -2 GHz: 16.74 dB against 16.75 dB of the model on all four
                                            channels, penalty 0.01 dB, 0 slips in words 4000 to 5988 (256 s)
loops_reset            Verilator   pass     Locked from word (stated): DC 2,048 (3,072), gain 5,120 (6,144), I/Q
                                            3,072 (5,120), output 10,240 (12,288), windows of 1,024 and 512
                                            words; timing after 18,944 (24,576), MIMO mode after 4,096 (4,352),
                                            frequency after 8,192 (12,416), reads every 256 words; channel 1
                                            within 6 words of channel 0; penalty 0.00 dB in both windows
                                            (13.31 and 13.52 dB), 0 slips (``make tb-test-loops``, 998 s)
sweep_large            Verilator   pass     Result -31,260 ps/nm for -31,250 applied, model -31,260;
                                            ``EST_FREQ`` -3,195, model -3,195; ``EST_CYCLES`` 243,107;
                                            121,600 poll reads against the result edge; latency 123 on
                                            every channel over 195,336 to 195,547 words each, cost within
                                            0.004 % of the model (``make tb-test-sweep-large``, 87 minutes)
sweep_all_large        Verilator   not run  About 1,000,000 clocks, about six hours at 47 clocks a second
=====================  ==========  =======  ==============================================================

The rows of ``latency``, ``dbp``, the random and reset tests, ``dbp_nl`` and ``dbp_xi_step``
come from runs of this tree with ``dv/tb/run.sh``, the sixteen tests of the small list and the two
backpropagation scenarios on one binary, not from ``make ci``. The ten other long scenarios ran
on a binary of the tree before the register block's second reset stage for ``pready``, which
changes no port's behaviour, with the same testbench. Every large-build
row, and every row of the sweeps and of ``loops_reset``, comes from the tree before the
backpropagation unit, when ``L`` was 123 clocks in the large build and 107 in the small
one. None of those runs has been repeated since, and the large build's ``L`` is now 137 clocks by
the build function. The same holds for the rows of the event-driven simulator. On this
tree ``latency`` and ``random_a`` ran there once each, and both failed only on the backpropagation
unit's own bound checker in the clocks before the first valid word reached the unit (known
issues), with the testbench's checks passing. Every other test of the small list passed on this tree with the
backpropagation probe taking every word bit for bit and the settings check on every valid word.
The other large-build rows in Verilator come from ``make tb-test-large``, which ran all thirteen
tests of the large group twice on this tree with the same figures, in 35 and 44 minutes with a
cold compiler cache, the build included. The times in the table are those of an earlier run of
the same tests. ``sweep_large`` ran alone (``make tb-test-sweep-large``).

At 2 GHz the roll-off of the signal lies up to 2 GHz past the dispersion band edge,
and the model, which has the same coefficients, loses about 0.5 dB against ``qam16_cd_large`` at
zero offset (17.32 dB). The penalty check therefore measures the design against that model, not
against a compensator of the whole band. A copy of the ``-2 GHz`` folder whose model symbols were
replaced by their decisions (27.90 dB) failed the score with a penalty of 11.16 dB, which shows
that the check can fail. ``stats_large`` first failed five checks that hold only in the small build. A recurring event's bit was read back
set two clocks after its clear, which needs an event in every clock, and latency was measured on
channels 2 and 3, which carried no traffic. The test now waits one block before that read and
drives random traffic on channels 2 and 3, and ``stats`` still passes in the small build.

The rows of ``stats``, ``slip_pattern``, ``apply_blocks``, ``gaps``, ``sweep``, ``sweep_all`` and
``loops_reset`` come from single runs of those tests on a loaded machine, not from a CI run. So do
the rows of ``timing_drift``, ``timing_drift_neg`` and ``qam16_xy_phase``, which were run alone with
``dv/tb/run.sh BUILD long`` after their checks and the scenario were added, and ``timing_drift``
and ``qam16_xy_phase`` once more with ``make long-timing_drift long-qam16_xy_phase``, whose
``top-small`` step passed too. No CI run has included them yet. CI runs eleven of the seventeen long scenarios. The other six
(``make test-long-extra``) passed on this tree with penalties of 0.00 dB and no slips on both
channels: ``disp_max_pos`` (13.51 dB against 13.51 dB), ``qpsk_fo_0`` (11.74 dB), ``qpsk_fo_p1``
(11.65 dB), ``qpsk_fo_m1`` (11.64 dB), ``qpsk_fo_p2`` (11.64 dB) and ``timing_drift_neg``
(17.28 dB against 17.29 dB). The simulator row of ``qam16_cd_large``
comes from a run before the dispersion band edge and the MIMO input pad were changed, and its
Verilator row from this tree.

The Verilator build of the small top takes three to four minutes on a loaded machine with the
options of ``run.sh`` (loops kept, modules not inlined, ``-O1``). A short test runs for 5 to 40 seconds and a
scenario of 6,000 words for about a minute in Verilator, and several minutes in the event-driven
simulator.

The large top is verilated in about two minutes and 1.35 GB into 826 C++ files of 134 MB. By
default Verilator joins them into one file per build job (fast and slow code apart, so six files
of about 22 MB at three jobs), and a compile of such joined files at one job had not finished one
of them after 25 minutes. ``run.sh`` therefore compiles the large build file by file
(``--output-groups 0``). The C++ compile then took 22 minutes at three jobs on a loaded machine
(1,490 CPU seconds, at most 0.63 GB a job), and 40 minutes at two jobs under a heavier load.
``make tb-cover-large`` took 3.5 minutes in all when every file came from the compiler cache. A change to the testbench changes a header that
every file includes, so it compiles everything again. The large build runs at about 42 clocks a
second on a free core (8,000 clocks of ``sweep_large`` in 191 seconds), and at about half that
when the machine is loaded.

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds 40 one-line faults on lines that
``draw_mutants.py`` drew with ``shuf`` across the units, half of them in control logic. The first
30 were drawn across six units, and M34 to M37 were added in the backpropagation unit when its
unit test first passed, two of them in control logic. M38 to M43 were added in the pilot unit when
its unit test first passed, three of them in control logic. Its share of six rows follows the size
of its own RTL, about 2,150 lines, which is close to that of the carrier units (about 2,280 lines,
six rows) and above that of the front end (about 1,780 lines, six rows). Each row
gives the old and new text, the test that should catch it, and a waiver or a proof command where
one applies. ``make mutants`` applies each row to its own copy of the tree and runs its test. A
copy that does not build, a wall-clock time-out and a test that died of the host (full disk,
memory) are no kill. A mutant's test is ended at its first failed testbench check, and only a
mutant that its test did not kill is then linted with its unit, to tell a copy that does not
build from a survivor. A survivor whose row has a proof command is then proved equivalent or
stays a survivor, and a survivor with a waiver passes.

A kill also needs a passing clean result of the same test on the same tree. ``make mutants``
therefore depends on the unit checks of the joined units, which in CI are the checks of
``make test``, and each of them records its command, its result, the settings that its script
takes (``FRONT_PARTS``, for example) and a digest of the files that a mutant copy holds, taken
before and after the check. The runner takes a passing record as the clean result of every row
whose test runs the same unit script with the same arguments, where both digests equal the
digest of the tree and the row's settings name only parts that the check ran. A missing or
failed record, a record of another tree and a record of other settings each make every row of
that test an error, so the mutant check fails. The mutants of such a test are built with line
coverage, as its unit check was, so they take the check's compiled objects from the compiler
cache, and their coverage data stays in their own copies. A test that runs no unit script, such
as a top-level test, runs once clean on its own copy, and ``run_mutants.py`` without
``--unit-records`` does so for every test.

Four survivors change a clamp comparison to include equality, where both branches give the same
value. ``equiv/prove.py`` proves each with eqy against the module that holds the line, at that
module's own parameters. Only ports and register outputs keep their names, so every register is
a cut point, and every partition is proved by SymbiYosys with the PDR engine, which gives an
unbounded result. The sat strategy of eqy is not used, because at the installed version it
passed a register partition of a mutant that is not equivalent.

Two survivors change a reset value that no output shows. ``equiv/seq.py`` proves each with a
SymbiYosys miter of the original module and its mutated copy, which start from one reset and take
the same inputs. M11 is proved at the Farrow level with every output equal, by k-induction to
depth 10. For M01 a netlist query first shows that the FFT's overflow sticky register reaches
only ``out_ovf`` and that the two tag bits feeding the flag logic lie outside its fan-out. Those
bits are then driven from one free input shared by both copies, and PDR proves ``out_ovf`` equal
at four FFT sizes whose clocks per block match every FFT instance. This relies on both copies'
datapaths, which are the same netlist and take no input from the mutated register, starting from
the same power-up state.

M16 changes the value that the ADC output gain loads while the reset mark is set. The gain then
steps to its reset value at the first edge after the release, while the gain loop is off, and the
gain-hold assertion of the interface checker fails, so ``unit-front`` kills it. No valid word
carries the mutated value. The row keeps its sequential miter (``equiv/seq.py``), which the
mutant step runs only for a survivor.

M36 lets the last loop of the backpropagation filter run one pass past its end. That pass writes
an element beyond the filter output, and such a write is ignored, so no output changes.
``equiv/seq.py`` proves it with a SymbiYosys miter of the filter and its mutated copy, which take
the same inputs and share one power-up state, with every output equal at every clock, by
k-induction to depth 10 at 16 and at 32 samples per clock. The model at the unit's 128 samples
per clock ran out of memory while it was prepared, and the extra pass is the same edit at every
size. Its control writes a zero from the extra pass onto sample 0 in both copies.

M42 lets the candidate loop of ``bmj_pilot_scan`` run one pass past its last lane. That pass
reads a symbol in range and writes it to an element beyond the packed candidate array, which is
ignored, so no output changes. ``equiv/prove.py`` proves it with eqy as it proves the clamp rows,
but at a pilot sequence of 4 symbols instead of 64, set in a copy of the package that both copies
of the module read. The full scan splits into 1,509 partitions, about 45 processor minutes, and
the reduced one into 187. The candidate stage, with its four lanes, its 64 symbol positions and
its references, is the same at both sizes, and only the correlators (8 instead of 128), their
sums and the winner tree shrink. At 8 correlators the index has 3 bits, so the 6-bit shift output
selects past its end. The SystemVerilog reader is told to allow that select, and the upper three
shift bits are then undefined in both copies. The mutated line has no comparison to complement,
so the control moves the extra pass onto lane 1 in both copies, where it replaces that lane's
candidate with the symbol of lane 0, and must be refuted. The proof runs one partition at a time.

M43 first survived too, because it cleared bit 0 of ``lane_used_s1``, which nothing read: lane 0
took its enable from the candidate of the word before alone. Lane 0 now also takes its own lane
enable, like the other lanes, and ``unit-pilot`` kills M43.

Every proof is paired with a control run, in which an edit that exposes the difference is applied,
and which must be refuted, so a setup that proves everything cannot pass. An eqy control ends at
its first partition found not equivalent.

The following table gives the outcome of the CI run of commit f3d708c, in which every row of the
table ran. M15 left the table when its line went, because the ADC output registers no longer
take a reset.

==================  =====  =======================================================================
Outcome             Rows   Mutants
==================  =====  =======================================================================
Killed              29     M02 to M10, M12, M16, M18 to M23, M28 to M30, M33 to M35, M37 to M41, M43
Proved equivalent   8      M01, M11, M36 (sequential miters), M13, M14, M17, M31, M42 (eqy)
Waived              2      M24, M32 (frequency estimator load enable; miters pass, netlist queries
                           not finished)
Survived            0
==================  =====  =======================================================================

The mutant step of that run took 30.1 processor minutes in the tests, 1.6 in lint and 24.8 in
the proofs. M42 took 4.3 of them in its proof and control, and M36 3.1 in its two proofs and
controls.

Netlist simulation
==================

``make gls`` runs outside CI and simulates the synthesized netlists of the units from unknown
state, without delays (Bermejo-CDE tool set, section Netlist simulation). Its reset check
(``make gls-units``) starts a unit in reset from unknown state, drives random inputs through
twelve reset pulses and checks that the named control outputs are known after each release and
follow their expected values. ``make gls-tb`` runs unit testbenches with their units as netlists.
On the tree with the pilot unit, the reset check ran on the rows of the pilot unit and of every
unit that changed for pilot mode, and the pilot unit testbench ran on a netlist of the whole
unit. The following table lists these runs. Every one passed.

==========================  ===================================================================
Run                         Content
==========================  ===================================================================
Reset check ``pilot``       The whole unit (1,275,297 cells). ``out_side.valid`` and
                            ``out_side.first`` equal the input marks 24 clocks earlier, and
                            ``out_info`` is zero in reset and in the 24 clocks after it.
``pilot_scan``,             The scan result and the error count of a word are known after each
``pilot_track``             release.
``fec_framer``, ``foe``,    The valid marks, and the first marks where the unit has them, follow
``foe_s8``, ``bps_s16``,    the inputs at the unit latency, the other control outputs are known,
``bps_s16_p32``,            and the framer's saturation count is zero in reset and just after it.
``mimo_s4``,                The MIMO and the phase search run at reduced widths that keep all of
``mimo_s4_g1``              their control logic.
``regs``                    Every control output of the register block is known after reset.
Pilot unit testbench        The 16 cases of ``make unit-pilot`` (40,592 compared words) with the
                            two bound checkers on the unit's ports, since merged into
                            ``bmj_pilot_chk``, and the cover sum, and the three long cases of
                            ``make test-pilot-long``.
==========================  ===================================================================

On every row the netlist run that never asserts reset failed, which shows that the check can
fail. The pilot testbench compares every output bit of every clock out of reset and fails on an
unknown bit, and a copy of one expected file with a single bit changed failed on the netlist as it
must. The scan checker (``bmj_pilot_scan_chk``) binds inside the unit, which the flat netlist does
not keep, so its assertions ran on the RTL alone.

The following were not run on this tree.

* ``pilot_rest`` is the pilot unit with its scan, tracking, phase and rotation modules as boxes,
  and the reset check takes no boxes, so the unit is checked whole in its place. The phase
  interpolation and the rotations hold no control output.
* The channel's row keeps its units as boxes and is not checked alone. Its own cells are
  simulated as netlist only in the small-build top-level netlist run (``make gls-top``), which
  peaked at 16.8 GB on the earlier tree and has not run with the pilot unit. That run does not
  place the pilot unit as a netlist.
* The other rows of the reset check last ran on the tree before the pilot unit. Their units
  changed since then only in the shared package.
* The FEC, register and frequency-estimator testbenches were not run again on netlists. The MIMO
  and phase-search testbenches have no netlist of the whole unit.
* The netlists are synthesized, not routed, and run without delays.

Planted faults
==============

The faults below are deliberate test bugs. Each was applied to one line of a copy of ``rtl/`` in
the build folder, never to the product, and the named test was run against that copy to show that
it fails on the fault. P1 and P2 ran in the event-driven simulator of the tool flow, and P3 to P27
in Verilator. P4 to P6 ran the register unit test (``make unit-regs``, three seeds in each build),
P12 to P14 the estimator's meet testbench (``make unit-est-meet``), and P15 and P16 the estimator's
grant testbench (``make unit-est-grant``), once as it runs and once with the bound checker left out
of the build, so that the testbench's own reference had to find the fault. P15 and P16 also ran in
the second simulator, with the checker, where the testbench reported the same errors as without it
and the first assertion to fire was the one that stopped the Verilator run. The same two faults
fail the scheduler proofs (Bermejo-CDE formal verification, section Scheduler grant bound). P8 to
P11 were built as one copy with each fault behind its own plusarg, so that copy is not a pure
one-line change. P17 and P18 each changed the integral step of ``bmj_ted_loop`` on its own copy
of the tree, built and run with the ``timing_drift`` scenario, and P19 to P22 ran the
backpropagation unit test (``make unit-dbp``). P23 to P27 ran the top-level test named in the
small build, each on a copy of ``rtl/`` and ``dv/`` with the one line changed. The following
table lists them and their outcome.

=====  =============================  =============================================  ================  ===================================
Fault  Line                           Change                                         Test              Outcome
=====  =============================  =============================================  ================  ===================================
P1     Counter sum of                 A CLEAR drops the increment of its own clock   ``stats``         Failed, 13 errors: every window
       ``bmj_apb_regs_counter``                                                                        that starts with CLEAR one short
P2     ``IRQ_STATUS`` update of       A write of one also clears a bit that an       ``stats``         Failed, 2 errors: the bit met by
       ``bmj_apb_regs``               event sets in the same clock                                     its clear is lost, ``irq`` low
P3     Result register load of        ``EST_FREQ`` takes the negated offset          ``sweep``         Failed, 1 error: ``EST_FREQ``
       ``bmj_est``                    estimate                                                         -2,017, model 2,017
P4     ``IRQ_STATUS`` update of       A write of one clears a bit of channel 0       unit-regs         Failed in all six runs: the clear
       ``bmj_apb_regs``               also against an event in the same clock                          in the clock of every event left
                                                                                                       channel 0's eight bits clear
P5     Error decode of the global     A write with zero strobes to a read-only       unit-regs         Failed in all six runs: the
       page of ``bmj_apb_regs``       global register completes without                                zero-strobe writes to the five
                                      ``pslverr``                                                      constant registers were accepted
P6     ``DISP`` load at APPLY of      An APPLY written together with COMMIT keeps    unit-regs         Failed in all six runs, first at
       ``bmj_apb_regs_page``          the previous dispersion                                          the commands in the last clock
                                                                                                       before a channel reset
P7     Mode after CMA in              QPSK leaves CMA for RDE and 16QAM for DD       unit-mimo         Failed in ``qpsk_sequence``:
       ``bmj_mimo_ctrl``, the change                                                                   ``out_mode`` wrong at 1,602
       of M19                                                                                          clocks, 100 tap writes wrong
P8     APPLY value load of            The value is taken when the command reaches a  ``gaps``          Failed, 8 errors: first bank after
       ``bmj_apb_regs_page``          channel out of reset                                             release -6,991 expected, 5,782 seen
P9     Output of ``bmj_ch_reset``     The channel reset is taken before its flop     ``gaps``          Failed: accesses at edge 5 after
                                                                                                       ``rst_n`` got no ``pslverr``
P10    ``taps_hold`` of ``bmj_mimo``  Taps held only in the reinit clock             ``gaps``          Failed, 183 errors: ``MIMO_COUNT``
                                                                                                       1 nine edges after the reinit
P11    Restart mode of                A restart takes the next mode, not CMA         ``gaps``          Failed, 112 errors: DD read seven
       ``bmj_mimo_ctrl``                                                                               edges after the reinit
P12    ``result_write`` of            The channel reset does not mask the result     meet              Failed: result written and flagged
       ``bmj_est``                                                                                     for a channel already in reset
P13    SWEEP state of                 A start is taken as the grant ends             meet              Failed: start accepted as ``BUSY``
       ``bmj_est_capture``                                                                             fell
P14    Pointer reset of               The round robin starts at the last channel     meet              Failed: first grant to channel 1,
       ``bmj_est_sched``                                                                               expected 0
P15    Pointer update at a grant of   The round robin restarts at channel 0 after    grant             Failed: the assertion
       ``bmj_est_sched``              every grant                                                      ``grant_in_round_robin_order`` at
                                                                                                       clock 510,478. Without the
                                                                                                       checker, grant to channel 0 where
                                                                                                       the reference gave 2, channel 3
                                                                                                       granted after 4 other grants, a
                                                                                                       wait of 306,422 clocks against
                                                                                                       306,043, 7 errors
P16    Eligible set of                A channel in reset stays eligible for the      grant             Failed: ``grant_to_requester`` of
       ``bmj_est_sched``              grant                                                            channel 2 at clock 918,363.
                                                                                                       Without the checker, grant to
                                                                                                       channel 2 in reset where the
                                                                                                       reference gave 3, 3 errors
P17    Integral step of               The integral takes no step, so the loop is     ``timing_drift``  Failed, 64 errors: ``TED_TAU`` at
       ``bmj_ted_loop``               proportional only                                                10,794 on average (limit 1,024) and
                                                                                                       above 4,096 at every read; word
                                                                                                       means within 24 of the need and
                                                                                                       penalty 0.00 dB passed
P18    Integral step of               The integral steps with the wrong sign         ``timing_drift``  Failed, 3,924 errors: ``synth_word``
       ``bmj_ted_loop``                                                                                reached ``0x0000``, 512-word means
                                                                                                       up to 25,765 from the need,
                                                                                                       ``TED_TAU`` up to 32,640; penalty
                                                                                                       20.23 dB
P19    Angle output of                The phase is zero on every sample, so ``XI``   unit-dbp          Failed ``sqnr``, ``sqnr_per_phase``
       ``bmj_dbp_phase``              is never applied                                                 and ``phase`` in all seven cases:
                                                                                                       nominal -1.0 dB, ``PHI`` 15,099 at
                                                                                                       word 3, 0 seen
P20    Mean product of                ``QBAR`` is not subtracted                     unit-dbp          Failed ``sqnr`` and ``phase`` in all
       ``bmj_dbp_phase``                                                                               seven cases: nominal 2.4 dB
P21    Pre-add of ``bmj_dbp_filter``  ``TAP3`` takes ``p[n+3]`` twice instead of     unit-dbp          Failed ``sqnr`` and ``phase`` in all
                                      ``p[n-3] + p[n+3]``                                              seven cases: limits 6.1 dB,
                                                                                                       nominal 10.0 dB
P22    Enable input of the phase      Each word takes the enable of the word after   unit-dbp          With the bound checker, its
       stage in ``bmj_dbp``           it, so a new enable takes effect on the last                     ``disabled_exact_delay`` assertion
                                      word of the block before                                         stopped three cases. Without it,
                                                                                                       ``bypass`` failed in nominal,
                                                                                                       saturation and enable, and
                                                                                                       ``phase`` in five cases
P23    Settings port of the           The unit takes ``XI`` as zero, the other       random_a          Failed, 12 errors: 950 of 974
       backpropagation unit in        settings as delivered                                            rotated words off the formula, SQNR
       ``bmj_channel``                                                                                 -0.5 and -2.4 dB
P24    Settings delay line of         ``XI`` enters the delay line as zero, so the   random_a          Failed, 10 errors: the settings
       ``bmj_channel``                unit's input shows it as zero                                    check found 966 of 1,484 valid
                                                                                                       words at the unit's input without
                                                                                                       the committed XI, while the unit's
                                                                                                       output matched the formula on its
                                                                                                       input
P25    Rotation enable of             The rotation stage takes the enable of the     ``dbp``           Failed at the first change of
       ``bmj_dbp``                    next word, so a change takes effect one word                     ``EN`` from on to off: the last
                                      early, off its block boundary                                    word with ``EN`` set came out off
                                                                                                       the formula. The unit's bound
                                                                                                       checker (``disabled_exact_delay``)
                                                                                                       then stopped the run
P26    Mean term of                   ``xi * qbar`` is zero, so ``qbar`` is not      ``dbp``           Failed, 12 errors: 5,430 of 5,623
       ``bmj_dbp_phase``              subtracted                                                       rotated words off the formula, SQNR
                                                                                                       1.7 and 10.5 dB
P27    Tap products of                Tap ``k`` of the pair products is taken as     ``dbp``           Failed, 12 errors: 4,618 of 5,623
       ``bmj_dbp_filter``             tap ``9 - k``, the outer taps mirrored onto                      rotated words off the formula, SQNR
                                      the inner ones                                                   5.4 and 32.5 dB
=====  =============================  =============================================  ================  ===================================

P7 also shows that the MIMO unit test ends at its first failed scenario. It prints that
scenario's checks and ``TB CHECK FAILED`` as soon as the scenario is checked, and stops the
scenarios and builds still running, so a fault that an early scenario catches does not cost the
whole run. The scenarios run two at a time, the short ones first. The following table gives the times
of a clean run and of the P7 run with the test command of the MIMO rows of the mutant table
(``bash dv/unit/mimo/run.sh``), built without coverage. Other jobs held
the machine at a load average of 12 to 19, so the times vary between runs.

===========  =========  =========  ==============================================================
Run          Wall (s)   CPU (s)    Scenarios
===========  =========  =========  ==============================================================
Clean        337        461        All four passed
P7           116        158        ``guard`` passed, ``qpsk_sequence`` failed, ``qam16_sequence``
                                   stopped, ``controls`` not started
===========  =========  =========  ==============================================================

R1 to R6 are deliberate test bugs for the reset checks. The netlist reset check (``make
gls-units``) starts each unit from unknown state, drives random inputs and marks through twelve
reset pulses and compares the valid and first marks with the unit's inputs delayed by its latency.
Each fault takes the reset off one control register (in R2 off the two head stages of a delay line)
of a copy of the unit in the build folder, never of the product, by the line edits of
``dv/mutants/reset_plants.tsv``. ``make gls-planted`` synthesizes each copy and runs the reset
check on its RTL and on its netlist twice, once with the random inputs and once with every input
held at zero through 8 clocks of reset, as the check drove them before. On the copies of the FEC
framer (R1 and R6) it also runs the framer's own reset test as ``make unit-carrier`` runs it, in
Verilator with the bound checker on three seeds (Carrier recovery and FEC output units, section
Verification). A copy is caught only when every run with random inputs fails. The following table
lists the faults and the outcome of the reset check on the netlist. The RTL runs gave the same
result in every case. R1, R3 and R6 ran again on the present RTL, and R2, R4 and R5 were not run
again.

=====  ====================================  ==============  ===================================  ===========
Fault  Register without reset                Row             Random inputs                        Zero inputs
=====  ====================================  ==============  ===================================  ===========
R1     ``valid_s1`` of ``bmj_fec_framer``    ``fec_framer``  Failed at 11 of 12 releases, first   Passed
                                                             ``out_frame_valid`` high 2 clocks
                                                             after release 1
R2     Both head stages of the sideband      ``os_framer``   Failed at 10 of 12 releases, first   Passed
       delay of ``bmj_os_framer``                            ``out_side.valid`` high 1 clock
                                                             after release 1
R3     The head stage of the sideband        ``os_discard``  Failed at 6 of 12 releases, first    Passed
       delay of ``bmj_os_discard``                           ``out_side.valid`` high 1 clock
                                                             after release 5
R4     ``side_s0`` of ``bmj_farrow`` at 4    ``farrow_s4``   Failed at 7 of 12 releases, first    Passed
       samples                                               ``out_side.valid`` high 7 clocks
                                                             after release 3
R5     ``side_s0`` of ``bmj_farrow`` at      ``farrow``      Failed at all 12 releases, first     Passed
       128 samples                                           ``out_side.valid`` high 7 clocks
                                                             after release 1
R6     ``out_sats`` of ``bmj_fec_framer``    ``fec_framer``  Failed at 8 of 12 releases, first    Passed
                                                             ``out_sats`` unknown in reset 1
=====  ====================================  ==============  ===================================  ===========

The following table gives the outcome of the framer's own reset test on the two framer copies,
and of its earlier version, which held every input idle through one reset of 4 clocks and checked
the outputs after the release only. The earlier version ran once by hand, in Verilator on three
seeds and in the second simulator on each copy's netlist. The reset test also ran once by hand
without the bound checker, so that its own model had to find the fault.

=====  ==============================================================  ==================
Fault  Reset test with random inputs                                   Earlier reset test
=====  ==============================================================  ==================
R1     Failed on all three seeds. The testbench found                  Passed
       ``out_frame_valid`` high 2 clocks after release 1 or 3, and
       the checker's ``a_valid_latency`` then stopped the run.
       Without the checker it failed at 9, 11 and 9 of 12 releases.
R6     Failed on all three seeds. The testbench found ``out_sats``     Passed
       nonzero in reset and in the first clock after the release of
       a one-clock pulse, and the checker's ``a_sats_valid`` then
       stopped the run. Without the checker it failed at 10, 10 and
       9 of 12 releases.
=====  ==============================================================  ==================

With inputs held at zero, each of these registers loads zero within the first two clocks of reset,
so the earlier check passed all six copies, and the earlier reset test of the framer passed R1 and
R6. With random inputs the register carries the mark of the last clock of reset past the release,
and a copy fails at each release where that mark was high. In R6 ``out_sats`` keeps the count of a
word in flight into the first clocks of each reset, and past the release of a one-clock pulse. The
reset is therefore pulsed twelve times, in traffic. The unmodified units pass the same checks.

P28 to P33 are deliberate test bugs of the pilot feature and of its changes to the frequency-offset
unit and the equalizer. Their line edits are kept in ``dv/mutants/plants.tsv``, one row per edited
line. ``make plants``, which runs outside CI, applies each fault to its own copy of the tree in the
build folder, never to the product, and runs the unit test of its rows there, as ``make mutants``
runs a mutant. A fault is caught only where the clean result of that test passes and the copy
fails on a testbench check. P29 and P31 edit two lines each. The following table lists the faults
and the outcome of ``run_plants.py`` on this tree, with its own clean runs, ended at the first
failed check.

=====  ============================  ==============================================  ================  ===================================
Fault  Line                          Change                                          Test              Outcome
=====  ============================  ==============================================  ================  ===================================
P28    Ring select input of          Ring select held off, so shaped 16QAM feeds     unit-carrier      Caught in ``ring_edges`` (step
       ``bmj_foe``                   every ring to the estimator                     (``foe`` part)    -5.05 degrees per symbol, model
                                                                                                       5.26) and ``ring_live`` (22.49,
                                                                                                       model 13.50)
P29    Quadrant-test estimate of     ``E = W``, so the estimate keeps the pilot      unit-pilot        Caught in ``quadrant_boundary``: a
       ``bmj_pilot_track``           under test                                                        word with one pilot error in the
                                                                                                       model described with none
P30    Delay of restart and enable   The restart and enable of a word reach the      unit-pilot        Caught in ``passthrough``: the
       in ``bmj_pilot``              state stage two words early, so settings take                     disabled word two words before the
                                     effect at the unit's input and not at the                         enable described as SEARCH, and the
                                     rotation stage                                                    bound checker's ``disabled_off``
                                                                                                       fired
P31    Gradient symbol choice of     Gradient symbols taken at place 0 whatever      unit-mimo         Caught in ``guard``: 244 tap writes
       ``bmj_mimo``                  ``grad_pos`` names                                                differ from the update rule
P32    Interpolation product of      Interpolation slope negated                     unit-pilot        Caught in ``resets``: the phases
       ``bmj_pilot_phase``                                                                             and symbols of the second locked
                                                                                                       word differ from the model
P33    Tracked sequence index of     Index one past the candidate's shift, so the    unit-pilot        Caught in ``resets``: Y stays in
       ``bmj_pilot_ctrl``            pilots are compared with the next sequence                        SEARCH at the model's first locked
                                     symbol                                                            word, and the symbols of the next
                                                                                                       word differ from the model
=====  ============================  ==============================================  ================  ===================================

Every fault was caught, so no new test case was needed. The run of all six took 8.6 processor
minutes, of which 4.1 were the clean runs of the three unit tests. ``make plants`` on the same
tree, which takes the clean results from the records of ``make unit-carrier``, ``unit-mimo`` and
``unit-pilot`` and runs those checks first, also caught all six, in 4.8 processor minutes after the
three checks.

Not yet checked
===============

The following items are not covered by the tests above.

* Back-to-back APPLY commands one clock apart cannot be made on one APB, because consecutive
  transfers complete two clocks apart. The storms use consecutive transfers.
* The large build runs outside CI only. One large-build sweep (``sweep_large``) has run to its
  result. ``sweep_all_large`` takes about 1,000,000 clocks, about six hours, and has not run. Its
  grant order and wait with four channels are checked at 256 points on the estimator alone
  (``make unit-est-grant``), not at the top level or with the large build's 243,107-clock sweep.
* A COMMIT pending while its channel enters reset is covered only where a channel reset meets a
  pending set by chance at the top level. The register unit test times it directly.
* The sweeps to their result run outside CI, because one small-build sweep takes about 102,000
  clocks. In CI, ``idle_reset`` starts a sweep and drops it with a channel reset, and
  ``apply_blocks`` starts one in the first clock after a channel release. No CI test runs a sweep
  to its result.
* The sweep tests check the result edge on every poll read, but a read lands on the exact edge
  where the result appears, or where ``BUSY`` falls, only by chance, because a read takes two
  clocks and three registers are polled in turn.
* The snapshot is pinned by a dropped word after the start. A capture that starts at the
  specified word without a restart is not checked.
* The cover bins of wait states and of block phases 1 to 3 can occur only in the large build,
  so CI does not enforce them. ``make tb-cover-large`` does, outside CI.
* ``reset_cg`` records the kind of reset that a test issues, not a kind decoded at the pins.
* ``CYCLE_SLIPS`` and ``FEC_SATS`` are predicted to the count only on the noise-free pattern of
  ``slip_pattern`` with a half-window of zero, and on exact zero symbols. On symbols close to
  zero but not zero the estimate follows the rounding noise, which the model does not share, so
  their slips are not predicted. ``FEC_SATS`` is checked only with all or no components
  saturated. ``IFFT_OVF`` is not predicted where the inverse input has no bound.
* Counter saturation at ``0xFFFFFFFF`` is checked only in the register unit test.
* After ``rst_n`` the top-level reset model leaves the channel state open for eight clocks, so
  ``pslverr`` of a channel register is not decided there, except in ``gaps``, which times
  accesses in each of the first seven clocks after ``rst_n`` rises, the channel's release at the
  fifth edge included.
* With the pin and ``CTRL.SOFT_RESET`` both asserted, no test makes an access between the
  release of one and the release of the other.
* A command completing in the last clock before a channel reset is checked for its response and
  its pulse in the register unit test, and at the top level for the response of a SNAPSHOT only.
  ``gaps`` checks that an APPLY completing at that edge is dropped and still sets the value of
  the first bank. That the channel drops the other commands is not checked.
* That the estimator keeps its result registers through a channel reset is checked only against
  the estimator stand-in of the register unit test.
* ``loops_reset`` runs QPSK, so the equalizer goes from CMA straight to decision-directed
  updates, and ``MU_RDE`` and ``RDE_UPDATES`` at their reset values are not exercised. It runs
  in the small build only, so the large build's timing loop (update period 64 clocks, damping
  0.5) is not checked at its reset gains.
* Outside ``loops_reset``, ``SYNTH`` and the other status registers are checked for form, not
  value. The timing-drift scenarios check ``synth_word`` at the port and ``TED_TAU``, but not
  the ``SYNTH`` register.
* The phase between the polarizations at the start of DD in ``qam16_xy_phase`` is measured in
  the model only. The design's own phase there is not observed, so the scenario shows that the
  design converges from the stimulus that gives the model 40 degrees, not that the design saw
  40 degrees.
* Apart from ``slip_pattern``, no top-level scenario produces a cycle slip, so a slip count with
  noise and a window wider than one symbol is compared only in the carrier unit test.
* The backpropagation unit test does not check the outputs of invalid words with the unit
  enabled, which the unit document leaves undefined. It runs at 128 and 8 samples per clock
  only, and its running mean comes within 11 % of the positive end of its range and 20 % of the
  negative end, not to the ends.
* The unit test does not reach a line and a branch of ``bmj_dbp_rotate`` (lines 113 and 115),
  and whether they can be reached has not been shown.
