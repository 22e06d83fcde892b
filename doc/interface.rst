===================================
Bermejo-CDE interface specification
===================================

.. sectnum::

Design
======

Bermejo-CDE is a coherent receiver DSP block for several wavelength channels. Each channel takes
four ADC lanes of 128 samples per clock and delivers 64 soft symbols per clock for each
polarization, after a latency that is fixed by the build. One 333.33 MHz clock (``clk``) runs the
whole block, including the APB4 register slave. The two builds are two parameter sets of one top
level, ``bmj_cde_top``.

The following table gives the build parameters.

============================  ===============  ===============
Parameter                     Large build      Small build
============================  ===============  ===============
``NUM_CHANNELS``              4                2
``FFT_POINTS``                1024             256
``DISP_MAX`` (ps/nm)          50000            12000
Clocks per FFT block          4                1
Latency target (clocks)       200 or fewer     150 or fewer
Latency ``L`` (clocks)        161              145
============================  ===============  ===============

The achieved latency ``L`` is exported by the top level as the localparam ``LATENCY`` and by the
function ``bmj_build_pkg::latency(FFT_POINTS)``, and it is readable in the ``LATENCY`` register.
The latency test measures it on tagged samples, in the small build under ``make test`` and in the
large build under ``make test-large``.
The Bermejo-CDE datapath specification gives the algorithms,
formats and accuracy of every unit in its unit sections.

Ports
=====

All ports are synchronous to the rising edge of ``clk`` except the two resets. The following table
lists the ports of ``bmj_cde_top``. Types are those of ``bmj_pkg``.

=====================  =====  ====================================================  ==============================================
Port                   Dir    Type                                                  Meaning
=====================  =====  ====================================================  ==============================================
``clk``                in     ``logic``                                             Clock, 333.33 MHz
``rst_n``              in     ``logic``                                             Global reset, active low, asynchronous assert
``ch_rst_n``           in     ``logic [NUM_CHANNELS-1:0]``                          Channel resets, active low
``adc_data``           in     ``logic [NUM_CHANNELS-1:0][3:0][127:0][7:0]``         ADC samples, per channel, lane, sample
``adc_valid``          in     ``logic [NUM_CHANNELS-1:0][3:0]``                     Lane-valid flags, per channel and lane
``fec_x``              out    ``soft_t [NUM_CHANNELS-1:0][63:0]``                   Soft symbols, X polarization
``fec_y``              out    ``soft_t [NUM_CHANNELS-1:0][63:0]``                   Soft symbols, Y polarization
``fec_frame_valid``    out    ``logic [NUM_CHANNELS-1:0]``                          Soft symbols valid
``fec_pilot_x``        out    ``logic [NUM_CHANNELS-1:0][63:0]``                    Pilot mask, X polarization
``fec_pilot_y``        out    ``logic [NUM_CHANNELS-1:0][63:0]``                    Pilot mask, Y polarization
``fec_pilot_start_x``  out    ``logic [NUM_CHANNELS-1:0][63:0]``                    Sequence-start mark, X polarization
``fec_pilot_start_y``  out    ``logic [NUM_CHANNELS-1:0][63:0]``                    Sequence-start mark, Y polarization
``synth_word``         out    ``logic [NUM_CHANNELS-1:0][15:0]``                    Clock synthesizer word, unsigned
``psel``               in     ``logic``                                             APB4 select
``penable``            in     ``logic``                                             APB4 enable
``pwrite``             in     ``logic``                                             APB4 write
``paddr``              in     ``logic [11:0]``                                      APB4 byte address
``pwdata``             in     ``logic [31:0]``                                      APB4 write data
``pstrb``              in     ``logic [3:0]``                                       APB4 byte strobes
``pprot``              in     ``logic [2:0]``                                       APB4 protection, ignored
``prdata``             out    ``logic [31:0]``                                      APB4 read data
``pready``             out    ``logic``                                             APB4 ready
``pslverr``            out    ``logic``                                             APB4 error
``irq``                out    ``logic``                                             Interrupt, active high, level
=====================  =====  ====================================================  ==============================================

ADC lanes
---------

Lane 0 is XI, lane 1 XQ, lane 2 YI and lane 3 YQ. Sample 0 of a lane is the earliest in time.
Codes are signed two's complement. A clock word is accepted when all four ``adc_valid`` bits of the
channel are high and the channel is out of reset. A word that is not accepted enters the datapath
as zeros and is marked invalid. The datapath has no backpressure, so the ADC side never waits.

Lane deskew delays lane ``l`` by ``DESKEW`` samples (0 to 127). Latency is quoted for a lane with
zero deskew.

Soft symbols
------------

``fec_x[c][i]`` and ``fec_y[c][i]`` are symbol ``i`` (0 earliest) of the word, each an 8-bit signed
I and Q (``soft_t``, I in the upper byte). ``fec_frame_valid[c]`` is high for exactly the clock
words that come from accepted input words. The soft symbols of a word with ``fec_frame_valid[c]``
low are undefined.

``fec_pilot_x[c][i]`` is one when symbol ``i`` of the word on ``fec_x[c]`` is a pilot of a locked
X polarization (section Pilot mode), and ``fec_pilot_start_x[c][i]`` is one when that pilot
carries symbol 0 of the sequence that the polarization tracks, which opens the pilot frame. The
same holds for Y. Both marks of a polarization are zero in every word in which it is not locked
and in every word with ``fec_frame_valid[c]`` low. They leave with the soft symbols of their word,
so the FEC can drop the pilots and find the pilot frame from the ports alone.

Synthesizer word
----------------

``synth_word[c]`` is unsigned with mid-scale ``0x8000``. The ADC sample clock of the channel is
meant to run at the nominal rate times ``1 + (synth_word - 0x8000) * 2^-30``. Taking sample ``n``
at analog time ``(n + phi) * Ts``, the phase ``phi`` in samples changes by
``-128 * (synth_word - 0x8000) * 2^-30`` per clock word, so a word above mid-scale makes the
samples come earlier. The word is mid-scale while the channel is in reset.

APB4
----

The slave follows AMBA APB4 with a zero-wait-state response, except for a COMMIT that must wait
(section 5.3). ``prdata``, ``pready`` and ``pslverr`` are decided in the access phase from the
address captured in the setup phase and the register state. ``pprot`` is ignored. ``pstrb`` selects the bytes written, and a write with
``pstrb`` zero writes nothing but still completes (and a command register write with zero strobes
issues no command). Reads ignore ``pstrb``. ``pslverr`` is driven only in the access phase when
``pready`` is high.

Datapath behaviour
==================

Conservation and latency
------------------------

The live datapath is a free-running pipeline. Every accepted input word leaves as exactly one
output word with ``fec_frame_valid`` high, ``L`` clocks after it entered, with the 128 samples per
polarization giving 64 symbols per polarization. A word that was not accepted leaves as a word with
``fec_frame_valid`` low, also after ``L`` clocks. ``L`` does not depend on the dispersion setting,
the modulation, estimator activity, coefficient swaps or a reset of another channel.

Block boundaries and settings
-----------------------------

Each channel counts FFT blocks from the release of its reset. A block is ``FFT_POINTS/2`` input
samples, which is four clock words in the large build and one in the small build. The first word
accepted or not after release is the first word of block 0. A committed set goes live in the clock
in which the first word of a block is at the ADC ports. The scaling schedules and the modulation
travel with that block in the sideband, and the backpropagation and pilot settings in delay lines
beside it. Every other setting takes effect where its unit reads it from the active set, in the
clock in which the set goes live. ``FEC_SCALE``, for example, is read by the first of the three
stages of the FEC output framer, so the soft symbols change scale in the third clock after the set
goes live.

Dispersion coefficients change only at a block boundary of the dispersion multiplier. An APPLY
never takes effect in mid-block, so every output block is processed with exactly one dispersion
value. After a channel reset the coefficient bank is invalid and the multiplier passes data
unchanged until the first bank, generated from the last applied value, has been swapped in.

The last applied value is the clamped ``DISP`` taken by the last APPLY that completed without
``pslverr``. This includes an APPLY that completed in the last clock before the channel entered
reset, whose command never reached the generator. A ``DISP`` written after that APPLY is not used
until the next APPLY. No APPLY is needed after release, and the generator starts its first bank
in the first clock out of reset.

Unity filter
------------

With the dispersion set to zero and the default scaling schedules, the path from the ADC interface
output through the framer, FFT, dispersion multiplier, IFFT and discard returns its input within
the bound that the FFT section of the datapath specification states, and ``|x|^2+|y|^2`` of each
sample is preserved within the same bound.

Backpropagation
---------------

Each channel can undo the Kerr nonlinearity of the fiber in one step. The dispersion multiplier
makes the linear step, with ``DISP`` set to the link's whole dispersion, and the backpropagation
unit between the overlap discard and the Farrow interpolator makes the nonlinear step. It turns
both polarizations of every sample by one phase

    phi[n] = xi * (q[n] - qbar)

where ``q[n]`` is the intensity ``|x|^2 + |y|^2`` of the discard output filtered by a symmetric
17-tap low-pass filter, ``qbar`` is a slow running mean of ``q`` and ``xi`` is a signed
coefficient. Taking out the mean means that enabling the unit or changing ``xi`` never steps the
average phase of the output, so the phase search does not lock a quarter turn away. The exact
arithmetic, its widths and the accuracy of the rotation are given in the document of the
backpropagation unit.

The enable, ``xi`` and the nine taps are set in ``DBP_CTRL``, ``DBP_XI`` and the ``DBP_TAP``
registers. They are shadows and reach the channel through COMMIT, so they take effect for whole
blocks at the block boundary where the committed set is tagged, like the scaling schedules. With
``DBP_CTRL.EN`` zero the unit passes both polarizations bit for bit. The latency ``L`` is the
same whatever the enable, ``xi`` and the taps. ``qbar`` is updated from every accepted word
whether the unit is enabled or not, and it is cleared by a channel reset.

``xi`` is defined at the scale of the discard output. At the reset ``GAIN_TARGET`` and the
default scaling schedules ``|x|^2 + |y|^2`` averages about 2^22 squared codes, and ``DBP_XI`` is
then roughly the mean nonlinear phase in units of 2^-16 turns (4096 is a sixteenth of a turn).
Software rescales ``DBP_XI`` when it changes ``FFT_SCALE`` or ``GAIN_TARGET``.

A block in which the filtered intensity saturates, with the unit enabled, is counted in
``DBP_SATS`` and sets the channel's bit of ``IRQ2_STATUS``.

Pilot mode
----------

Each channel can take an absolute carrier phase from pilot symbols that the transmitter inserts
into both polarizations. A polarization carries one pilot every ``P`` symbols, with ``P`` of 16,
32 or 64, on a corner of the 16QAM grid (or the QPSK point of the same phase), and its pilots
repeat a sequence of 64 QPSK symbols, so a pilot frame is ``P`` clock words. The pilot unit between
the frequency-offset unit and the phase search finds the pilots of each output polarization of the
equalizer on its own, checks them for one pilot frame and then turns every symbol by the phase
that the pilots give. While a polarization is locked, its phase search runs with the quadrant
unwrap off and counts no slip, so the soft symbols keep the transmitted phase with no quarter-turn
ambiguity. The pilot format, the states, the arithmetic and the acquisition time are given in the
unit's own document (Pilot-aided carrier recovery unit).

The settings are ``PILOT_CTRL`` and the eight ``PILOT_SEQ`` registers. They are shadows, reach
the channel through COMMIT and are tagged to blocks like the backpropagation settings. A block's
settings take effect at the point where its words leave the pilot unit, and the two words before
the block are still turned with the old settings and with phases from the old pilot grid. A
committed change of any pilot field restarts both polarizations at the first word of the block,
with no event and phase zero until they lock again. With ``PILOT_CTRL.EN`` clear the unit passes
both polarizations bit for bit. After ``EN`` is set, after a channel reset and after a committed
change, it also passes a polarization bit for bit until that polarization first locks.

A polarization that has locked and then sees a pilot frame with more than
``PILOT_CTRL.THRESHOLD`` pilot errors loses lock. The loss is counted in ``LOCK_LOSSES`` and is
event 2 of ``IRQ2_STATUS``, and each lock is event 1. After a loss the polarization keeps turning
its symbols by the last phase of its locked words until it locks again, and the phase search
continues blind from there and counts no slip at the change. When the pilots themselves change
under a lock, that held phase comes from pilots that no longer match, so from the change to the
next lock the soft symbols carry no absolute phase, and the loss event marks this. An output that
finds the other polarization's sequence is tracked with it and reported as exchanged in
``PILOT_STATUS``. The outputs are not swapped.

The pilot errors reach a residual frequency offset of ``Rs / (2 K)``, with the window span
``K = max(M + 1, 2) * P``, and the unit is specified for a residual within ``Rs / (4 K)``.
Software sets ``FOE_CTRL.AVG_LOG2`` from the averaging table of the frequency-offset unit
(Carrier recovery and FEC output units, section Frequency-offset unit) for the signal and ``K`` in
use, and for probabilistically shaped 16QAM, where the blind fourth-power estimate does not reach
the bound, also ``FOE_CTRL.RING_SELECT``. Software also sets ``CMA_RADIUS`` to the value that the
equalizer's document gives for the shaping and ``P`` in use (MIMO equalizer, section CMA radius).
The reset value suits uniform 16QAM without pilots.

Software sets ``PILOT_CTRL.EN`` only once ``STATUS.MIMO_MODE`` reads decision directed and the
frequency-offset unit has since averaged a whole period with those settings, and on a shaped link
only after a start with uniform symbols. Before that a residual at a multiple of ``Rs / P`` can
look like still pilots and give a false lock (Pilot-aided carrier recovery unit, section
Conditions of use). A channel reset keeps ``EN``, so software that resets a channel in pilot mode
clears ``EN`` first and sets it again under these conditions.

The equalizer's gradient symbols advance by one position per word, so that pilots are a
``1 / P`` share of them wherever they sit, and their decisions return 68 clocks after the symbols
leave the equalizer. A tap update therefore lands 84 clocks after the last word of its period.

``PILOT_ERRORS`` counts the pilot errors of locked words and ``LOCK_LOSSES`` the lock losses, both
polarizations together. A word's pilot errors and lock losses are counted, and its lock and loss
events are flagged, at the edge that samples the word at the soft-symbol ports, as cycle slips
are. ``PILOT_STATUS`` shows the state of both polarizations for the word at the soft-symbol ports.
Its ``SHIFT`` says that the pilot in slot ``m`` carries symbol ``(m + SHIFT) mod 64`` of the
tracked sequence, where pilot ``j`` of channel word ``n`` has the slot
``((n + U) * 64 / P + j) mod 64``, with ``U`` of 86 in the small build and 102 in the large
build. Channel words are counted from the same origin as the block counter, so word 0 is the word
at the ADC interface input in the first clock out of reset, and every word counts, valid or not.
The description, the counts and the events are taken from every word in the same way.

A channel reset returns both polarizations to OFF with the zero phase and drops their scans,
candidates, frames and held phases with no event. After the release the first word of block 0
carries the active settings, and with ``EN`` set acquisition starts over from that word.

Probe points
------------

Each channel exposes named signals for bound probes of the testbench. They are part of the
interface, and their names and timing are kept. The following table lists them, all inside
``bmj_channel``.

================================  =====================================  ==========================================
Signal                            Type                                   Meaning
================================  =====================================  ==========================================
``adcif_framer_x_s0``             ``cpx_t [127:0]``                      ADC interface output, X
``adcif_framer_y_s0``             ``cpx_t [127:0]``                      ADC interface output, Y
``adcif_framer_side_s0``          ``side_t``                             Its sideband
``framer_fft_x_s0``               ``cpx_t [255:0]``                      Forward FFT input, X, natural order
``framer_fft_y_s0``               ``cpx_t [255:0]``                      Forward FFT input, Y
``framer_fft_side_s0``            ``side_t``                             Its sideband
``fft_mult_x_s0``                 ``cpx_t [255:0]``                      Forward FFT output, X, digit order
``fft_mult_y_s0``                 ``cpx_t [255:0]``                      Forward FFT output, Y
``fft_mult_side_s0``              ``side_t``                             Its sideband
``mult_ifft_x_s0``                ``cpx_t [255:0]``                      Inverse FFT input, X, digit order
``mult_ifft_y_s0``                ``cpx_t [255:0]``                      Inverse FFT input, Y
``mult_ifft_side_s0``             ``side_t``                             Its sideband
``ifft_discard_x_s0``             ``cpx_t [255:0]``                      Inverse FFT output, X, natural order
``ifft_discard_y_s0``             ``cpx_t [255:0]``                      Inverse FFT output, Y
``ifft_discard_side_s0``          ``side_t``                             Its sideband
``discard_dbp_x_s0``              ``cpx_t [127:0]``                      Discard output, backpropagation input, X
``discard_dbp_y_s0``              ``cpx_t [127:0]``                      Discard output, backpropagation input, Y
``discard_dbp_side_s0``           ``side_t``                             Its sideband
``discard_dbp_cfg_s0``            ``dbp_cfg_t``                          Backpropagation settings of the word
``dbp_farrow_x_s0``               ``cpx_t [127:0]``                      Backpropagation output, X
``dbp_farrow_y_s0``               ``cpx_t [127:0]``                      Backpropagation output, Y
``dbp_farrow_side_s0``            ``side_t``                             Its sideband
``farrow_mimo_x_s0``              ``cpx_t [127:0]``                      Farrow output, X
``farrow_mimo_y_s0``              ``cpx_t [127:0]``                      Farrow output, Y
``farrow_mimo_side_s0``           ``side_t``                             Its sideband
``foe_pilot_x_s0``                ``cpx_t [63:0]``                       Frequency-offset output, pilot unit input, X
``foe_pilot_y_s0``                ``cpx_t [63:0]``                       Frequency-offset output, pilot unit input, Y
``foe_pilot_side_s0``             ``side_t``                             Its sideband
``foe_pilot_phase_s0``            ``theta_t [63:0]``                     Phase removed from each symbol so far
``foe_pilot_cfg_s0``              ``pilot_cfg_t``                        Pilot settings of the word, all zero while ``EN`` is clear
``pilot_bps_x_s0``                ``cpx_t [63:0]``                       Pilot unit output, X
``pilot_bps_y_s0``                ``cpx_t [63:0]``                       Pilot unit output, Y
``pilot_bps_side_s0``             ``side_t``                             Its sideband
``pilot_bps_phase_s0``            ``theta_t [1:0][63:0]``                Phase removed from each symbol so far, X and Y
``pilot_bps_info_s0``             ``pilot_info_t [1:0]``                 Pilot description of the word, X and Y
================================  =====================================  ==========================================

The sideband ``side_t`` holds the word's valid mark, a first-word-of-block flag, the block's
forward and inverse scaling schedules, the modulation, the Farrow delay and the word's place in the
equalizer's update period. In digit order, clock
``c`` of a block, lane ``l`` holds bin ``bmj_pkg::perm_bin(c*256 + l, log2(FFT_POINTS))``. The FFT
input of block ``b`` holds input samples ``(N/2)b - N/4`` to ``(N/2)b + 3N/4 - 1``.

Loop acquisition at reset settings
----------------------------------

Every adaptive loop of a channel locks from its reset state with its gains and steps at their
register reset values. The lock times below follow from the loop equations of the unit documents.
Each loop's time constant is set by its shift and its update period, and the stated lock time is
a whole number of time constants, chosen so that the error that the loop equations leave at that
time is at most half of the lock criterion. The other half is left for noise. Words are counted
from the first accepted word after the channel's release (word 0), and with every word accepted
word ``n`` is also clock ``n``.

The time constants are these:

* The DC loop is a first-order average of the input codes, updated on every clean word, with a
  time constant of ``2^DC_SHIFT`` words (1,024 words, 3.07 us).
* The gain loop also updates on every clean word. With ``x`` the output power over its target,
  ``(1 - x) / x`` falls as ``exp(-n / 2^GAIN_SHIFT)``, so from a quarter of the target the power
  is within 0.7 % of it after six time constants.
* The I/Q loops have a time constant of ``2^IQ_SHIFT`` words at the target power. Their gain
  scales with ``x``, so while the gain loop acquires they lag by ``ln(1 / x0)`` time constants,
  1.4 from a quarter of the target.
* The timing loop is the type-2 loop of the front-end document, section 3.4. Its damping times
  its natural frequency is ``Kp / 2`` per update, so the envelope of its response decays with a
  time constant of ``2^(9 + KP_SHIFT)`` clocks in both builds (8,192 clocks, 24.6 us).
* The MIMO equalizer has a normalized step of ``2^-(MU + 4)`` per gradient symbol and 64 gradient
  symbols per update, so its time constant is ``2^(MU - 2)`` updates, which is 256 updates or
  4,096 words at ``MU`` = 10. It runs CMA for ``CMA_UPDATES`` (256) updates and then, for QPSK,
  decision directed.
* The frequency estimator and the phase search have no loop gain. The estimator averages
  ``2^AVG_LOG2`` (64) words of the equalizer's output and the phase search a window of 15
  symbols, so both lock with the equalizer.

The lock times are stated for the small build and the stimulus in the following table. Every
register other than ``DISP``, ``MODE`` and ``DESKEW`` keeps its reset value. The large build has
the same time constants in words and clocks, and its timing loop is better damped (0.5), but no
lock time is stated for it.

=======================  =====================================================================
Impairment               Value
=======================  =====================================================================
Signal                   QPSK, Es/N0 = 14 dB, root-raised-cosine roll-off 0.2
Dispersion               6,000 ps/nm, compensated by ``DISP``
Polarization             A random lossless rotation
Frequency offset         +1 GHz
Transmitter clock        +2 ppm, with the synthesizer word driving the ADC sample clock
Initial timing phase     0.3 sample
ADC loading              32 codes rms per component, a quarter of the target power at reset
DC offsets               2.5, -1.5, -3.0 and 1.0 codes on XI, XQ, YI and YQ
I/Q imbalance            Gain 0.8 dB (X) and -0.6 dB (Y), quadrature 4 and -3 degrees
I/Q time skew            1.5 ps (X) and -1.0 ps (Y)
Lane skew                3, 0, 17 and 5 samples, removed by ``DESKEW``
=======================  =====================================================================

The following table gives the lock time of each loop and the criterion that holds from then on.
The ADC interface statistics are taken at its output (``adcif_framer_x_s0`` and
``adcif_framer_y_s0``) over windows of 1,024 words. The register criteria hold at every read.

=================  ==============  ============  ===========================================================
Loop               Time constant   Lock time     Criterion
=================  ==============  ============  ===========================================================
DC                 1,024 words     3,072 words   Mean of each component within 1.5 % of its rms
Gain               1,024 words     6,144 words   Mean ``|s|^2`` of each polarization within 3 % of
                                                 ``GAIN_TARGET * 2^10``
I/Q                1,024 words     5,120 words   Correlation coefficient of I and Q within 0.02, and
                                                 their power ratio within 4 % of one
Timing             8,192 clocks    24,576 words  ``SYNTH`` within 10 % of the word that the clock offset
                                                 needs (offset times 2^30 above ``0x8000``), and
                                                 ``TED_TAU`` within 0.1 sample
MIMO mode          16 words        4,352 words   ``STATUS.MIMO_MODE`` decision directed, and ``MIMO_COUNT``
                                                 one update per 16 words, at most 256 words behind
Equalizer and      4,096 words     12,288 words  SNR of the soft symbols at least Es/N0 - 1.5 dB over
phase search                                     every 512 words, as the squared mean magnitude of the
                                                 components over their variance
Frequency          64 words        12,416 words  ``FOE_STEP`` within 182 (one degree per symbol) of the
                                                 offset over the symbol rate
=================  ==============  ============  ===========================================================

The lock times come from the time constants as follows. The DC loop takes three time constants,
which bring an offset of 9.4 % of the rms to 0.5 %. The gain loop takes six, which leave 0.7 %.
The I/Q loops take five, of which 1.4 are lost to the gain loop's acquisition, and bring a
quadrature error of 4 degrees (correlation 0.07) to 0.002 and a power ratio of 1.2 to within
0.5 % of one. The timing loop takes three, at which its envelope is down to 5 %. The MIMO mode
changes after ``CMA_UPDATES`` updates of 16 words and the update and pipeline delays, and
4,352 words leaves 256 words for those. The equalizer takes the 4,096 words of CMA and two time
constants of decision-directed updates, and the frequency estimator two averaging periods more.
The phase search has no gain of its own and locks with the equalizer. A cycle slip after that
time is a rare random event, which the SNR criterion does not cover.

The ``loops_reset`` scenario checks these lock times and criteria under ``make tb-test-loops``.

Timing loop under clock drift
-----------------------------

With faster gains the timing loop holds the synthesizer word at the value that a clock offset
needs and the timing phase near zero. The gains are ``TED_CTRL`` = ``0x03091210`` (``WINDOW``
16, ``AVG_LOG2`` 2, ``KP_SHIFT`` 1, ``KI_SHIFT`` 9, feed-forward and loop on). In the small
build the loop then updates every 4 clocks with ``Kp`` = 2^-7 and ``Ki`` = 2^-15 (front-end
document, section 3.4), so its damping is 0.71 and its envelope decays with a time constant of
1,024 clocks. The word starts at mid-scale and the sampling phase at a random value. The word
drives the ADC sample clock (section Synthesizer word), and the ADC is loaded to 32 codes rms per
component. Every register other than ``DISP``, ``MODE`` and ``TED_CTRL`` keeps its reset
value. The stimuli are listed in the following table. Both are root-raised-cosine signals with a
roll-off of 0.2 and a random lossless rotation.

==========  ===========  =============  ================
Signal      Es/N0        Dispersion     Clock offset
==========  ===========  =============  ================
QPSK        14 dB        6,000 ps/nm    +5 ppm
16QAM       18 dB        -9,000 ps/nm   -8 ppm
==========  ===========  =============  ================

The word that the offset needs is ``0x8000`` plus the offset times 2^30 (``0x94F9`` at +5 ppm
and ``0x5E72`` at -8 ppm). The criteria in the following table hold on every channel. Words
are counted as in section Loop acquisition at reset settings. Whatever the starting phase, the
loop is taken as settled from word 4,096, four time constants after the start, at which its
envelope is down to 2 %.

=====================================================  =========================================
Quantity                                               Criterion
=====================================================  =========================================
``synth_word`` at every word of the run                Neither ``0x0000`` nor ``0xFFFF``
``synth_word`` at every word from 4,096                Within 2,048 (1.9 ppm) of the need
Mean of ``synth_word`` over each 512 words from 4,096  Within 256 (0.24 ppm) of the need
``TED_TAU`` at every read from 4,096                   Within 0.125 sample (4,096)
Mean of ``TED_TAU`` over reads every 64 words from     Within 1/32 sample (1,024)
4,096
=====================================================  =========================================

The proportional term of this loop is large, so the word follows the detector's noise from
update to update and only its mean is held close to the need. Each limit is at least 1.3 times
the largest value that the floating-point receiver model reaches on the two stimuli, with
the model's timing phase taken at every update. A loop without its integral term settles with
``TED_TAU`` at the need times ``2^KP_SHIFT`` (10,738, or 0.33 sample, at +5 ppm), and one whose
integral has the wrong polarity does not settle. The ``timing_drift`` and ``timing_drift_neg``
scenarios check these criteria.

Resets
======

Reset domains
-------------

There is one clock and two kinds of reset, both active low.

``rst_n`` resets the whole block, configuration included. Its assertion is asynchronous and its
release passes through a two-flop synchronizer, so the logic leaves reset at the second rising
edge of ``clk`` after ``rst_n`` rises. While the block is in reset, ``pready`` is low, no APB
transfer completes, no ADC word is accepted, every ``fec_frame_valid`` is low and every
``synth_word`` is mid-scale.

A channel is in reset while its pin ``ch_rst_n[c]`` is low or its ``CTRL.SOFT_RESET`` bit is set.
The pin passes through a two-flop synchronizer in both directions, and the result is combined with
the soft-reset bit in one more flop. That flop's output is the channel's reset, seen by the
channel's datapath and by every decision that the register block and shared logic take about the
channel. So the channel enters and leaves reset at the third rising edge after the pin changes,
and at the second after the write to ``CTRL`` completes. ``rst_n`` clears the synchronizer and
the flop, so after a global reset a channel whose pin is high leaves reset at the third rising
edge after the block's own reset has ended, which is the fifth after ``rst_n`` rises. Because the channel's reset always comes
from a flop, shared logic never sees an edge that its timing was not checked for. The pin is
sampled only at rising edges of ``clk``, and a low time of at least two ``clk`` periods (6 ns)
guarantees a channel reset. A shorter pulse can be missed.

An APB transfer whose access phase is under way when ``rst_n`` asserts, or that starts while the
block is in reset, is held with ``pready`` low and completes at the third edge after ``rst_n``
rises, against the reset state. The channels are then still in reset, so the rules of section
4.2 apply. A transfer to a channel's ``CMD``, status, counter or estimator registers that
completes at the third, fourth or fifth edge after ``rst_n`` rises completes with ``pslverr`` and
has no effect. This includes a COMMIT that was held behind a pending set, because ``rst_n`` has
cleared the set's pending flag. From the sixth edge on, such a transfer is accepted if the channel's pin stays
high. The global registers and the channels' configuration registers accept a transfer from the
third edge on, and a write there changes the reset value.

A channel reset clears the channel's datapath control state, its valid marks in flight, its
statistics counters and their snapshot, its coefficient bank valid flag and its adaptive loop
states. It keeps the channel's configuration registers. Words in flight when the reset asserts are
discarded and never reach the output. While the channel is in reset its ADC words are not
accepted, ``fec_frame_valid[c]`` is low and ``synth_word[c]`` is mid-scale. No other channel sees
any change. After release, the first accepted word leaves exactly ``L`` clocks later.

Register access during a channel reset
--------------------------------------

While a channel is in reset, a read of its status, counter or estimator registers and a write to
its ``CMD`` or ``EST_STATUS`` register complete with ``pslverr``, and the write has no effect. Its configuration registers,
including ``CTRL``, stay readable and writable. An access in the first clock after the channel's
reset ends is accepted and acted on.

A COMMIT whose set is still pending when the channel enters reset is not lost. The pending set is
moved into the active settings in the first clock that the channel is in reset, so the first block
after release uses it, and ``STATUS.COMMIT_PENDING`` then reads zero. A channel reset never
discards a committed set. A COMMIT that is held with ``pready`` low when its channel enters reset
completes in that clock with ``pslverr`` and has no effect, because its predecessor has just been
applied.

Events that happen while a channel is in reset are not counted and do not set ``IRQ_STATUS`` or
``IRQ2_STATUS``. Both interrupt status and enable pairs keep their values through a channel reset.

Registers
=========

Register map
------------

The address is ``paddr[11:0]``. Page 0 (``0x000`` to ``0x0FF``) is global. Channel ``c`` has the
page at ``0x100 * (c + 1)``. Registers are 32 bits at word addresses. Bits not listed read zero
and ignore writes. A read or write of an address that is not listed, including a page of a channel
that the build does not have, completes with ``pslverr``, as does a write to a read-only register.
A read of a write-only register returns zero without error.

Access types: RW read and write, RO read only, WO write only, W1C read, and write one to clear.

The following table lists the global page.

==========  ===============  ======  ===========  =============================================================
Offset      Name             Type    Reset        Fields
==========  ===============  ======  ===========  =============================================================
``0x000``   ``ID``           RO      0x424D4A43   Block identifier
``0x004``   ``VERSION``      RO      0x00010002   [15:0] ``MINOR``, [31:16] ``MAJOR``, release number
``0x008``   ``BUILD``        RO      build        [3:0] ``NUM_CHANNELS``, [11:8] log2(``FFT_POINTS``)
``0x00C``   ``DISP_MAX``     RO      build        Dispersion range in ps/nm
``0x010``   ``LATENCY``      RO      build        ``L`` in clocks
``0x014``   ``IRQ_STATUS``   W1C     0            Bit ``8c + e``: event ``e`` of channel ``c`` (table below)
``0x018``   ``IRQ_ENABLE``   RW      0            Same layout, 1 enables the bit onto ``irq``
``0x01C``   ``SCRATCH``      RW      0            Free for software
``0x020``   ``IRQ2_STATUS``  W1C     0            Bit ``8c + e``: event ``e`` of channel ``c`` (second table below)
``0x024``   ``IRQ2_ENABLE``  RW      0            Same layout, 1 enables the bit onto ``irq``
==========  ===============  ======  ===========  =============================================================

The following table lists the interrupt events of a channel. An event sets its status bit in the
clock it happens, whether enabled or not. ``irq`` is high while any enabled bit of
``IRQ_STATUS`` or ``IRQ2_STATUS`` is set.

=====  =============================================================
``e``  Event
=====  =============================================================
0      Coefficient bank swapped
1      Forward FFT saturated in a block
2      Inverse FFT saturated in a block
3      Farrow delay clamped in a block
4      Cycle slip counted
5      Soft symbol saturated
6      Input word not accepted while the channel was out of reset
7      Dispersion sweep result written
=====  =============================================================

The following table lists the events of the second pair. The bits of events 3 to 7 of each
channel in ``IRQ2_STATUS`` and ``IRQ2_ENABLE`` read zero and ignore writes, so the writable bits
are ``0x07070707`` in the large build and ``0x00000707`` in the small build.

=====  =============================================================
``e``  Event
=====  =============================================================
0      Backpropagation intensity saturated in a block
1      Pilot lock, a polarization entered LOCKED in the word at the soft-symbol ports
2      Pilot lock loss, a polarization lost lock in the word at the soft-symbol ports
=====  =============================================================

The following table lists a channel page. Reset values are those after ``rst_n``. A channel reset
keeps every configuration register (types RW) and clears the status and counters. Configuration
fields other than ``CTRL`` and ``DISP`` are shadows: they reach the datapath only through COMMIT.

==========  =================  ======  ============  ============================================================
Offset      Name               Type    Reset         Fields
==========  =================  ======  ============  ============================================================
``0x00``    ``CTRL``           RW      0             [0] ``SOFT_RESET``, applied at once
``0x04``    ``CMD``            WO      0             [0] ``APPLY``, [1] ``COMMIT``, [2] ``SNAPSHOT``, [3] ``CLEAR``,
                                                     [4] ``MIMO_REINIT``, [5] ``SWEEP_START``
``0x08``    ``DISP``           RW      0             [17:0] dispersion in ps/nm, signed, reads sign-extended
``0x0C``    ``MODE``           RW      0             [0] ``MODULATION`` (0 QPSK, 1 16QAM)
``0x10``    ``DESKEW``         RW      0             [6:0] XI, [14:8] XQ, [22:16] YI, [30:24] YQ, samples
``0x14``    ``ADC_LOOP``       RW      0x00070AAA    [3:0] ``DC_SHIFT``, [7:4] ``GAIN_SHIFT``, [11:8] ``IQ_SHIFT``,
                                                     [16] ``DC_EN``, [17] ``GAIN_EN``, [18] ``IQ_EN``
``0x18``    ``GAIN_TARGET``    RW      0x00000800    [15:0] mean ``|s|^2`` target in units of 2^10
``0x1C``    ``FFT_SCALE``      RW      build         [9:0] ``FFT_SHIFT``, [25:16] ``IFFT_SHIFT``, bit ``s`` for stage ``s``
``0x20``    ``TED_CTRL``       RW      0x030A4410    [7:0] ``WINDOW``, [11:8] ``AVG_LOG2``, [15:12] ``KP_SHIFT``,
                                                     [19:16] ``KI_SHIFT``, [24] ``FF_EN``, [25] ``LOOP_EN``
``0x24``    ``FARROW_CTRL``    RW      0             [11:0] ``FORCE_MU`` signed, [16] ``FORCE_EN``
``0x28``    ``MIMO_CTRL``      RW      0x000AAA00    [1:0] ``FORCE_MODE``, [4] ``FORCE_EN``, [5] ``FREEZE``,
                                                     [11:8] ``MU_CMA``, [15:12] ``MU_RDE``, [19:16] ``MU_DD``
``0x2C``    ``MIMO_UPDATES``   RW      0x01000100    [15:0] ``CMA_UPDATES``, [31:16] ``RDE_UPDATES``
``0x30``    ``FOE_CTRL``       RW      0x00000106    [3:0] ``AVG_LOG2``, [8] ``EN``, [12] ``RING_SELECT``
``0x34``    ``BPS_CTRL``       RW      0x00001C07    [3:0] ``HALF_WINDOW``, [15:8] ``SLIP_THRESHOLD``
``0x38``    ``FEC_SCALE``      RW      0x00000060    [15:0] soft-symbol scale
``0x3C``    ``CD_BAND``        RW      0x00000134    [9:0] ``EDGE``, dispersion band edge in units of ``Fs/1024``
``0x40``    ``STATUS``         RO      0             [0] ``BANK_VALID``, the block leaving the dispersion
                                                     multiplier uses a generated bank, [1] ``APPLY_BUSY``,
                                                     [2] ``COMMIT_PENDING``, [5:4] ``MIMO_MODE``
``0x44``    ``DISP_ACTIVE``    RO      0             Dispersion of the block leaving the dispersion
                                                     multiplier, signed, sign-extended
``0x48``    ``TED_TAU``        RO      0             Timing phase, signed 16 bits, sign-extended
``0x4C``    ``SYNTH``          RO      0x00008000    Synthesizer word
``0x50``    ``FOE_STEP``       RO      0             Phase step per symbol, signed 16 bits, sign-extended
``0x54``    ``MIMO_COUNT``     RO      0             [15:0] tap updates since reset or re-initialization
``0x60``    ``BANK_SWAPS``     RO      0             Snapshot of the swap counter
``0x64``    ``FFT_OVF``        RO      0             Snapshot of forward saturated blocks
``0x68``    ``IFFT_OVF``       RO      0             Snapshot of inverse saturated blocks
``0x6C``    ``FARROW_CLAMPS``  RO      0             Snapshot of clamped blocks
``0x70``    ``WORDS_INVALID``  RO      0             Snapshot of words not accepted out of reset
``0x74``    ``CYCLE_SLIPS``    RO      0             Snapshot of cycle slips
``0x78``    ``FEC_SATS``       RO      0             Snapshot of saturated soft components
``0x7C``    ``DBP_SATS``       RO      0             Snapshot of blocks whose backpropagation intensity saturated
``0x80``    ``EST_STATUS``     W1C     0             [0] ``BUSY`` (read only), [1] ``START_ERROR`` (write one to clear),
                                                     [2] ``FFT_OVF`` (read only), [3] ``IFFT_OVF`` (read only)
``0x84``    ``EST_DISP``       RO      0             Dispersion found by the last sweep, ps/nm, signed, sign-extended
``0x88``    ``EST_COST``       RO      0             Cost at that dispersion
``0x8C``    ``EST_FREQ``       RO      0             Frequency offset estimate, turns of the sample rate times 2^16,
                                                     signed, sign-extended
``0x90``    ``EST_CYCLES``     RO      0             Clocks of the last sweep from grant to result
``0x94``    ``EST_OVF``        RO      0             [15:0] ``FFT`` forward saturated blocks of the last sweep,
                                                     [31:16] ``IFFT`` inverse saturated blocks of the last sweep
``0x98``    ``DBP_CTRL``       RW      0             [0] ``EN``, backpropagation enable
``0x9C``    ``DBP_XI``         RW      0             [17:0] ``XI``, signed, reads sign-extended
``0xA0``    ``DBP_TAP01``      RW      0x00004000    [15:0] ``TAP0``, [31:16] ``TAP1``, signed
``0xA4``    ``DBP_TAP23``      RW      0             [15:0] ``TAP2``, [31:16] ``TAP3``, signed
``0xA8``    ``DBP_TAP45``      RW      0             [15:0] ``TAP4``, [31:16] ``TAP5``, signed
``0xAC``    ``DBP_TAP67``      RW      0             [15:0] ``TAP6``, [31:16] ``TAP7``, signed
``0xB0``    ``DBP_TAP8``       RW      0             [15:0] ``TAP8``, signed
``0xB4``    ``PILOT_CTRL``     RW      0x00081110    [0] ``EN``, [5:4] ``SPACING`` (0 P16, 1 P32, 2 P64),
                                                     [10:8] ``DWELL``, [14:12] ``HALF_WINDOW``,
                                                     [19:16] ``THRESHOLD``
``0xB8``    ``CMA_RADIUS``     RW      0x0000151F    [15:0] ``RADIUS``, CMA radius of 16QAM words, Q.12
``0xBC``    ``PILOT_STATUS``   RO      0             [1:0] ``X_STATE`` (0 OFF, 1 SEARCH, 2 VERIFY, 3 LOCKED),
                                                     [2] ``X_SEQUENCE``, [3] ``X_EXCHANGED``,
                                                     [9:4] ``X_POSITION``, [15:10] ``X_SHIFT``,
                                                     [17:16] ``Y_STATE``, [18] ``Y_SEQUENCE``,
                                                     [19] ``Y_EXCHANGED``, [25:20] ``Y_POSITION``,
                                                     [31:26] ``Y_SHIFT``
``0xC0``    ``PILOT_ERRORS``   RO      0             Snapshot of pilot errors in locked words
``0xC4``    ``LOCK_LOSSES``    RO      0             Snapshot of pilot lock losses
``0xC8``    ``PILOT_SEQ_X0``   RW      0x8E889CE8    Symbols 0 to 15 of the X sequence
``0xCC``    ``PILOT_SEQ_X1``   RW      0x7AE60C8B    Symbols 16 to 31 of the X sequence
``0xD0``    ``PILOT_SEQ_X2``   RW      0x5DF5A324    Symbols 32 to 47 of the X sequence
``0xD4``    ``PILOT_SEQ_X3``   RW      0xCB5AA493    Symbols 48 to 63 of the X sequence
``0xD8``    ``PILOT_SEQ_Y0``   RW      0x846E45A8    Symbols 0 to 15 of the Y sequence
``0xDC``    ``PILOT_SEQ_Y1``   RW      0x71FDDEB8    Symbols 16 to 31 of the Y sequence
``0xE0``    ``PILOT_SEQ_Y2``   RW      0x26044573    Symbols 32 to 47 of the Y sequence
``0xE4``    ``PILOT_SEQ_Y3``   RW      0xEAF558AC    Symbols 48 to 63 of the Y sequence
==========  =================  ======  ============  ============================================================

The reset value of ``FFT_SCALE`` puts a shift on the even stages of the forward transform and the
odd stages of the inverse: ``0x02AA0155`` in the large build and ``0x00AA0055`` in the small build.
The phase units of ``TED_TAU``, ``FOE_STEP`` and ``SLIP_THRESHOLD`` are turns scaled by 2^16
(``SLIP_THRESHOLD`` is the upper byte of such a phase).

The dispersion multiplier's output is 31 clocks behind the ADC ports in the small build and 39 in
the large build. After a channel leaves reset, ``BANK_VALID`` rises 31 clocks later in the small
build and 79 in the large build, unless an APPLY restarts the first generation.

``XI`` is the coefficient ``xi`` in turns per squared code times 2^38. ``TAPk`` is the filter
coefficient ``h[k] = h[-k]`` times 2^14, so the reset value of ``DBP_TAP01`` is the unit impulse
``h[0] = 1``. A filter whose taps sum to 2^14 (``TAP0 + 2 * (TAP1 + ... + TAP8)``) keeps the mean
intensity.

``CD_BAND.EDGE`` is a frequency in units of ``Fs/1024`` (41.67 MHz), the same in both builds. Past
it the dispersion coefficients no longer follow the quadratic phase, and their group delay falls
back from its value at the edge, so the filter's impulse response stays inside the discarded
quarter blocks. The reset value 308 (12.83 GHz) covers a 21.33 GBd signal with a roll-off of up
to 0.2. A signal component beyond the edge, such as the roll-off of a signal with a frequency
offset, is not compensated correctly. Values below 128 act as 128 and values above 512 as 512,
which gives the quadratic phase over the full band. The field reads back as written. The
coefficient of each bin is given in the dispersion unit's specification.

``SPACING`` is ``log2(P) - 4``, and a written 3 is stored as 2. ``DWELL`` is ``D - 1``, the
dwell of each position of a scan in pilot frames, 1 to 8. ``HALF_WINDOW`` is ``M``, the pilots on
each side of a pilot that its phase is averaged over. A write to ``PILOT_CTRL`` stores ``M``
clamped to ``128 / P - 1`` (7, 3 or 1) for the ``SPACING`` that the register holds after the
write, byte strobes included, so a write of ``SPACING`` alone can lower the stored ``M``, and the
register always reads back the value that a COMMIT applies. ``THRESHOLD`` is the number of pilot
errors that a pilot frame may have and pass, 0 to 15, a limit that a frame of a false candidate
does not pass (Pilot-aided carrier recovery unit, section Pilot errors). Symbol ``16 r + k`` of a
sequence is held in bits ``2k + 1`` (sign of the imaginary part, 1 for negative) and ``2k`` (sign
of the real part) of ``PILOT_SEQ_Xr`` or ``PILOT_SEQ_Yr``. The reset values are the pair of the
pilot unit's document (Pilot-aided carrier recovery unit, section Reset sequence pair).
``RADIUS`` is ``E|s|^4 / E|s|^2`` of the transmitted 16QAM stream in Q.12, and QPSK words always
use 1.0. ``RING_SELECT`` lets only the inner-ring and corner symbols of 16QAM words into the
frequency estimate.

``X_SEQUENCE`` is 0 when X tracks the X sequence and 1 when it tracks the Y sequence, and
``X_EXCHANGED`` is one in the second case. For Y, ``Y_EXCHANGED`` is one when ``Y_SEQUENCE`` is 0.
The ``SEQUENCE``, ``EXCHANGED``, ``POSITION`` and ``SHIFT`` fields of a polarization read zero in
OFF and SEARCH.

Commands
--------

A write to ``CMD`` issues each command whose bit is one, in the clock the write completes.

``APPLY`` copies ``DISP``, clamped to plus or minus ``DISP_MAX``, to the coefficient generator,
which follows the rules of section 5.3. The generator takes ``CD_BAND.EDGE`` from the active
configuration set in the same clock, so a new edge must be committed, and ``COMMIT_PENDING`` seen
low, before the APPLY that is to use it. ``COMMIT`` copies every shadow configuration register into
a pending set at once. The pending set is applied whole to the channel at the next block boundary.
``SNAPSHOT`` copies every statistics counter of the channel into its snapshot register in one
clock, and with ``CLEAR`` also clears the counters. ``MIMO_REINIT`` returns the equalizer taps to
their initial state and its mode to CMA. ``SWEEP_START`` asks the shared dispersion estimator for
a sweep of the channel (section 5.4).

``CLEAR`` written without ``SNAPSHOT`` clears the counters without copying them. A write to
``CMD`` issues its commands one clock after it completes, so ``APPLY``, ``MIMO_REINIT`` and
``SWEEP_START`` reach the channel and the estimator in the next clock. A command written in the
last clock before the channel enters reset therefore completes without error but reaches logic
that is in reset, and is dropped with the rest of the channel's state. An APPLY dropped this way
still sets the value from which the first bank after release is generated (section 3.2).

Statistics counters are 32 bits wide and saturate at ``0xFFFFFFFF``. Only their snapshots are
readable. A word's cycle slips are added to ``CYCLE_SLIPS`` at the edge that samples that word at
the soft-symbol ports, which is the edge that ends the clock in which ``fec_x`` and ``fec_y`` carry
the word. A ``SNAPSHOT`` whose write completes at edge ``E`` therefore holds the slips
of every word sampled before ``E`` and of no word sampled at ``E`` or later. With ``CLEAR``, the
word sampled at ``E`` is the first word of the new count. A channel reset discards the slips of
the words still in the channel's pipeline, together with the counter. ``PILOT_ERRORS`` and
``LOCK_LOSSES`` follow the same rule, adding up to 8 and up to 2 per word. ``WORDS_INVALID``
counts a word that is not accepted at the edge that ends the clock in which the word is at the ADC
ports, with ``SNAPSHOT`` and ``CLEAR`` acting at that edge as above.

Field encodings: ``MIMO_CTRL.FORCE_MODE`` and ``STATUS.MIMO_MODE`` are 0 for CMA, 1 for radius
directed and 2 for decision directed (3 is stored as written and runs as decision directed). ``FORCE_MU`` reads
back as 12 bits without sign extension. All ten bits of each ``FFT_SCALE`` field are writable in
both builds, and a shift on a stage that the build does not have is ignored. An address that is
not a multiple of four completes with ``pslverr``. A write with zero strobes to a read-only or
unmapped address still completes with ``pslverr``.

Requests that meet
------------------

The APB carries one transfer at a time, so requests meet only with the datapath and with the
channel's reset. Their outcomes are fixed as follows.

1. Shadow writes and COMMIT. COMMIT takes the shadows as they are when it completes. A shadow
   write after it does not enter that set, even before the boundary.
2. COMMIT while a set is pending. The transfer is held with ``pready`` low until the boundary
   that applies the pending set, and then completes, taking the shadows into a new pending set.
   A COMMIT that completes in a boundary clock is applied at the following boundary. The wait is
   at most two clocks in the large build and never happens in the small build, where every clock
   is a boundary.
3. APPLY while the generator runs. Generation restarts with the newest value.
4. APPLY while a complete bank waits for its boundary. The command is held inside the generator,
   which starts it right after that swap. Every swap installs a complete bank, and the value
   written last is the one that ends up active. APPLY itself completes without wait.
5. SNAPSHOT in the clock of a counted event. The snapshot holds the count before that clock. The
   event is then counted in the counter, also when ``CLEAR`` is set, so no event is lost.
6. ``IRQ_STATUS`` or ``IRQ2_STATUS`` write-one-to-clear in the clock of a new event for the same
   bit. The bit stays set.
7. Channel reset with a COMMIT pending. The pending set becomes the active set (section 4.2).
8. ``CTRL.SOFT_RESET`` and the pin together. The channel is in reset while either asks for it.
9. ``SWEEP_START`` while ``EST_STATUS.BUSY`` is one. The command is judged in the clock it reaches
   the estimator, one clock after its write completes. If ``BUSY`` is one in that clock, the
   command is ignored and sets ``EST_STATUS.START_ERROR``. ``BUSY`` is one from the clock after
   an accepted ``SWEEP_START`` reaches the estimator up to the edge at which it falls
   (section 5.4), so a ``SWEEP_START`` whose write completes at the edge that writes the results
   is refused, and one that completes at the next edge or later is accepted. A write of one to
   ``START_ERROR`` in the clock that a new error sets it leaves it set.
10. Several channels request the estimator. The scheduler grants them in round-robin order from
    the channel after the last one granted. After ``rst_n`` the order starts at channel 0, so
    channel 0 is granted first when several channels request in the same clock. A channel reset
    while others wait changes no other channel's place.
11. ``MIMO_REINIT`` against the equalizer's updates and modes. With the write completing at edge
    ``E``, the first word filtered with the initial taps leaves the equalizer in the clock that
    ends at ``E + 7``. A read that completes at that edge or later shows ``STATUS.MIMO_MODE`` CMA
    and ``MIMO_COUNT`` counting from zero, and an earlier read shows the values from before the
    command. Every tap update gathered from words that left before that clock is discarded,
    whether its period had ended or not. The first update after the command is gathered from the
    first 16 valid words that leave from that clock on, and ``MIMO_COUNT`` reads zero until it
    lands 84 clocks after the last of them leaves (MIMO equalizer document, section 5.3). The
    mode restarts in CMA whatever ``MIMO_CTRL`` holds. A forced mode, including one committed by
    the same write or in the same block, takes over at the end of that first update period, so
    ``STATUS.MIMO_MODE`` reads CMA for its 16 words.
12. COMMIT of pilot settings while a polarization scans, verifies or is locked. The set is
    applied at the next boundary like any other, and the first word of that block restarts both
    polarizations where it leaves the pilot unit. The scan, candidate, frame and held phase are
    dropped with no lock, loss or error counted, and the word and those after it are turned by
    phase zero until a new lock. The two words before it leave as if no COMMIT had been made.
    ``PILOT_STATUS`` shows SEARCH (or OFF with ``EN`` clear) from the clock in which that first
    word is at the soft-symbol ports. A COMMIT that leaves every field of ``PILOT_CTRL`` and the
    ``PILOT_SEQ`` registers as it was restarts nothing, and ``CMA_RADIUS`` and
    ``FOE_CTRL.RING_SELECT`` take effect without a restart.
13. Channel reset while a polarization scans, verifies or is locked. Everything of item 12 is
    dropped, the counters and snapshots are cleared and no event is flagged. A read of
    ``PILOT_STATUS`` in the first clock after the release is accepted and reads zero, and it reads
    zero until the first word of block 0 reaches the soft-symbol ports, ``L`` clocks after the
    release. With ``EN`` set that word shows SEARCH for both polarizations.
14. A read of ``PILOT_STATUS`` in the clock in which the state changes. The register is read
    live from the flops that hold the pilot description of the word on the soft-symbol ports,
    which are loaded with the soft symbols, so a read returns all fields of both polarizations of
    the word that the ports carry in the clock in which the read completes. A read never mixes a
    new state with an old position or shift.
15. Both polarizations lock or lose lock in the same word. ``LOCK_LOSSES`` adds both losses, and
    each event sets its one bit of ``IRQ2_STATUS`` once.
16. A write to ``PILOT_CTRL`` that leaves ``HALF_WINDOW`` above ``128 / P - 1``. The field is
    clamped in the same write, so a read straight after it returns the clamped value, which the
    next COMMIT applies.

Dispersion estimator
--------------------

The estimator is shared by all channels and only reads a snapshot of each channel's corrected
samples at the ADC interface output. It never writes a coefficient bank or any other datapath
state. Software applies a result by writing it to ``DISP`` and issuing ``APPLY``.

``SWEEP_START`` makes ``EST_STATUS.BUSY`` read one. The channel's capture controller waits until
the channel's snapshot memory is free, captures 64 consecutive accepted words (a word that is not
accepted restarts the capture) and requests the engine. A round-robin scheduler grants the engine
to one requesting channel for a whole sweep, so no channel waits for more than
``NUM_CHANNELS - 1`` other sweeps. A sweep is a coarse pass from ``-DISP_MAX`` to ``+DISP_MAX`` in
steps of 500 ps/nm and a fine pass in steps of 20 ps/nm over plus or minus 500 ps/nm around the
coarse minimum, clipped to the range. When it ends, the five result registers (``EST_DISP``,
``EST_COST``, ``EST_FREQ``, ``EST_CYCLES`` and ``EST_OVF``) are written together at one edge. That
edge starts the clock of event 7, whose ``IRQ_STATUS`` bit is set at the end of that clock like that
of every event, and ``BUSY`` falls at the same edge as the status bit, one clock after the results. A large-build sweep finishes within 333,000 clocks of its grant.

The estimator runs its own forward transform on each block of the snapshot and its own inverse
transform on each block of every trial, with the default scaling schedules of the datapath. A
block counts as saturated when any stage of the transform clipped a value of the block, as in the
datapath's ``FFT_OVF`` and ``IFFT_OVF``. ``EST_OVF.FFT`` holds the number of snapshot blocks of
the last completed sweep that saturated in the forward transform, counting each polarization's
block once, and ``EST_OVF.IFFT`` the number of trial blocks that saturated in the inverse
transform, summed over the coarse and fine passes. ``EST_STATUS.FFT_OVF`` and
``EST_STATUS.IFFT_OVF`` read one while the matching count is not zero. The counts start from zero
at every grant and reach the register only with the result, so they always describe the sweep
whose result the other result registers hold. A sweep that saturated still writes its result,
which software should treat as unreliable. A sweep has at most 12,726 blocks in the small build
and 7,590 in the large build, so the 16-bit counts never wrap.

A ``SWEEP_START`` while ``BUSY`` is one is refused as section 5.3, item 9 states, and
``START_ERROR`` stays set until software writes one to it. A channel reset drops the channel's
capture and request. If the channel holds the grant, the sweep is aborted, writes no result, and
the engine passes the grant on within 63 clocks in the small build and 91 in the large build. A
channel that enters reset at the edge that writes the results still gets them, and they can be
read after release. Its event 7 then falls in its first clock in reset and sets no ``IRQ_STATUS``
bit (section 4.2). A channel that entered reset at an earlier edge gets no result. The result
registers, including ``EST_OVF`` and the two saturation bits of ``EST_STATUS``, keep the last
completed sweep through a channel reset and are cleared by ``rst_n``.

Block sideband
==============

Every unit delays the sideband ``side_t`` beside its data by its own latency. The fields are as
follows.

================  ============================================================================
Field             Meaning
================  ============================================================================
``valid``         The word holds accepted samples
``first``         First clock word of an FFT block
``fft_shift``     Forward scaling schedule of the block, bit ``s`` shifts stage ``s`` right by one
``ifft_shift``    Inverse scaling schedule of the block
``modulation``    Modulation of the block (QPSK or 16QAM)
``mu``            Farrow delay applied to the block, signed, 2^11 per sample
``grad_pos``      Place of the word in the equalizer's update period, 0 to 15, written by the
                  equalizer and zero before it
================  ============================================================================

Only ``valid`` and ``first`` are defined on every word. The other fields of a word with ``valid``
low are undefined. The pilot unit resets only the two marks of its sideband delay, so the words
that leave it in the first ``LAT_PILOT`` clocks after a reset carry unknown values in the other
fields in a four-state simulation. Every later unit must delay them exactly as they came, and no
value of them on a word with ``valid`` low may reach a register that holds state across words.
