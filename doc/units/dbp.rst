====================
Backpropagation unit
====================

.. sectnum::

Design
======

The backpropagation unit (``bmj_dbp``) makes the nonlinear step of single-step digital
backpropagation. It sits between the overlap discard and the Farrow interpolator, where the
samples are back in the time domain at two samples per symbol and the dispersion multiplier has
already undone the link's dispersion. Every sample of both polarizations is turned by the phase

    phi[n] = xi * (q[n] - qbar)

where ``q`` is the low-pass filtered intensity of the two polarizations and ``qbar`` a slow
running mean of ``q``. Both polarizations take one phase, as the Manakov equation gives. The
filter stands in for the dispersion that has walked the intensity apart between the launch and the
receiver, and the mean is removed so that switching the unit on, or changing ``xi``, never steps
the average phase of the output.

The unit takes 128 samples per polarization per clock with the word's sideband and its
backpropagation settings (``dbp_cfg_t``), and delivers them ``LAT_DBP`` = 14 clocks later. The
sideband passes through unchanged. Its latency does not depend on the enable, ``xi`` or the taps.

Arithmetic
==========

The arithmetic up to the phase is exact integer arithmetic, which every implementation must
reproduce bit for bit. Sample ``n = 128 w + i`` is sample ``i`` of the word ``w`` that entered the
unit at clock ``w``, with sample 0 the earliest. ``xr``, ``xi_``, ``yr`` and ``yi_`` are the
signed 16-bit components of the input, and ``floor`` rounds towards minus infinity.

Intensity
---------

    p[n] = floor((xr^2 + xi_^2 + yr^2 + yi_^2) / 2^10)

``p`` is unsigned and fits in 23 bits. Every sample of a word whose valid mark is low has
``p = 0``, whatever its data, so the filter spans invalid words as zeros.

Filter
------

    s[n] = TAP0 * p[n] + sum over k = 1 to 8 of TAPk * (p[n - k] + p[n + k])

    q[n] = floor(s[n] / 2^14), saturated to the signed 18-bit range -2^17 to 2^17 - 1

``TAPk`` are the signed 16-bit taps of the word that holds sample ``n``. ``s`` is exact. The filter
reaches eight samples into the previous and the next word. Sample ``n`` saturates when
``floor(s[n] / 2^14)`` is outside the 18-bit range. ``q`` is in units of 2^10 squared codes, so
it saturates at 2^27 squared codes, 32 times the nominal mean intensity.

Running mean
------------

``QBAR`` is a signed 28-bit register with 10 fractional bits, in units of ``q``. A channel reset
clears it. Each word whose valid mark is high updates it once, with the sum of its 128 saturated
filter outputs:

    S[w] = sum over i = 0 to 127 of q[128 w + i]

    QBAR = QBAR + floor((8 * S[w] - QBAR) / 2^10)

``8 * S[w]`` is the mean of the word in units of 2^-10 of ``q``, so the mean has a time constant of
1,024 accepted words. Words with a low valid mark leave ``QBAR`` unchanged. ``QBAR`` is updated
whether the unit is enabled or not.

The phase of word ``w`` uses ``QBAR`` as it stands after the updates of every valid word that
entered the unit at clock ``w - 8`` or earlier, and of no later word. Word ``w`` is therefore
turned by a mean that lags it by eight clocks, which keeps the feedback out of the phase path.

Phase
-----

    d[n] = 16 * q[n] - floor(QBAR / 2^6)

    PHI[n] = floor(XI * d[n] / 2^16) mod 2^16

``d`` fits in 23 signed bits. ``XI`` is the signed 18-bit coefficient of the word that holds sample
``n``, and ``PHI`` is the phase in units of 2^-16 turns (``phase_t``). The phase wraps over the full
turn. In real units ``phi = XI * 2^-38 * (q_c - qbar_c)`` turns, with ``q_c`` and ``qbar_c`` in
squared codes.

Rotation
--------

With ``EN`` set for the word, the outputs are

    x_out[n] = x[n] * exp(j * 2 * pi * PHI[n] / 2^16)

    y_out[n] = y[n] * exp(j * 2 * pi * PHI[n] / 2^16)

rounded to 16 bits and saturated to -32,768 to 32,767 per component. The rotation is the one
approximation of the unit. Its accuracy is stated as the SQNR of the output against this exact
rotation in floating point, over the valid words of both polarizations, which is at least 50 dB at
the nominal level for every ``PHI``. With ``EN`` clear the outputs are the inputs, bit for bit,
for every word whether valid or not.

The outputs of a word whose valid mark is low are undefined while ``EN`` is set.

Saturation event
----------------

``out_sat`` pulses for one clock when the last word of a block leaves the unit, if ``EN`` was set
for that block and any sample of a valid word of the block saturated in the filter. A block is the
words from one whose ``first`` flag is set up to the next. The register block counts the pulse in
``DBP_SATS`` and sets the channel's bit of ``IRQ2_STATUS``.

Settings and blocks
===================

The settings of a word are the committed set at the ADC interface input in the clock the word
entered it, delayed by the channel beside the data. The committed set changes only at a block
boundary, so every word of a block carries the same settings and the output words of a block
use one enable, one ``XI`` and one set of taps. The filter still reaches into the neighbouring
blocks' intensities, which are data, across a block boundary and across a change of settings.

``XI`` is defined at the discard output's scale. At the reset ``GAIN_TARGET`` and the default
scaling schedules ``p`` averages about 2^12, so ``q - qbar`` of a typical sample is a few thousand
units of ``q``, and ``XI`` is about the mean nonlinear phase in units of 2^-16 turns.

Implementation
==============

Structure
---------

The unit is ``bmj_dbp`` with four submodules. ``bmj_dbp_filter`` forms the intensities and the
filter output ``q`` with its saturation flags, ``bmj_dbp_mean`` keeps ``QBAR``, ``bmj_dbp_phase``
forms the phase and ``bmj_dbp_rotate`` (one per sample) reads the table and turns both
polarizations. The top level carries the sideband, the settings and the input samples beside the
pipeline and makes the saturation event. The widths and stage numbers are in ``bmj_dbp_pkg``.

The ports are the following.

=============  ===  ==========================  ============================================
Port           Dir  Type                        Meaning
=============  ===  ==========================  ============================================
``clk``        in   ``logic``                   Datapath clock
``rst_n``      in   ``logic``                   Channel reset, active low, asynchronous
``in_x``       in   ``cpx_t [SAMPLES-1:0]``     Discard output, X, sample 0 the earliest
``in_y``       in   ``cpx_t [SAMPLES-1:0]``     Discard output, Y
``in_side``    in   ``side_t``                  Sideband of the input word
``in_cfg``     in   ``dbp_cfg_t``               Settings of the input word
``out_x``      out  ``cpx_t [SAMPLES-1:0]``     Output, X, ``LAT_DBP`` clocks after the input
``out_y``      out  ``cpx_t [SAMPLES-1:0]``     Output, Y
``out_side``   out  ``side_t``                  Input sideband delayed by ``LAT_DBP`` clocks
``out_sat``    out  ``logic``                   Saturation event, with the last word of a block
=============  ===  ==========================  ============================================

Pipeline
--------

Every stage holds one multiply or at most two adder levels, and every product is registered.
Stage ``k`` holds the word that entered ``k`` clocks earlier. The following table gives the work
of each stage.

=====  ==============================================================================
Stage  Work
=====  ==============================================================================
1      The four squares of every sample
2      Sum of the four squares, shifted right by 10, or zero for a word that is not valid
3      The word is held as the filter's center while the next word reaches stage 2
4      The eight symmetric pairs ``p[n-k] + p[n+k]`` from the previous word's last eight
       intensities, the center word and the next word's first eight
5      The nine tap products, with the taps of the center word
6      Two adder levels, nine products to three sums
7      Two adder levels, three sums to ``s``
8      ``q`` and its saturation flag per sample. The word product
       ``XI * floor(QBAR / 2^6)`` for the mean term
9      The sample products ``XI * q``, and the mean term less the rounding half. The
       saturation of the block is tracked here
10     The phase ``16 * XI * q`` minus the mean term, rounded to 12 bits, or zero for a
       word with ``EN`` clear
11     The quarter-wave table and the quadrant
12     Four rotation products per polarization
13     Sums, the quadrant's swap and sign, and rounding
14     Saturation to 16 bits, output register
=====  ==============================================================================

The phase uses ``XI * d = 16 * XI * q - XI * floor(QBAR / 2^6)``, which holds exactly, so the
sample products and the word product run side by side and one subtraction forms the phase. Only
the low 32 bits of ``XI * d`` reach ``PHI``, and only the low 28 bits of ``XI * q`` are kept.

The word sum of ``q`` runs in an adder tree beside stages 9 to 12, and ``QBAR`` is updated in the
next clock. A lag line of two clocks then feeds the word product at stage 8, which gives word ``w``
the mean after the update of word ``w - 8`` and of no later word.

The taps that the stage-5 products read and ``XI`` that the stage-9 products read are held in one
register copy per group of 16 samples (``COPY_SAMPLES``), eight copies at 128 samples and one at 16
or fewer, so that no register drives the products of more than 16 samples. Every copy loads from
the previous stage of its line in the same clock, and the copies carry the ``keep`` attribute
because synthesis would otherwise merge them into one register.

The sideband, the enable pipeline, ``QBAR``, the valid mark beside the word sum, the block
tracking and the event pipeline are reset. The samples, the intensities, the filter sums, the taps
and ``XI`` beside them are data and are not reset, and so are the saturation flags of the single
samples, which reach the block tracking only through the reset valid mark. A reset therefore
clears the enable of every word in flight, and those words leave unchanged.

The update of ``QBAR`` reads a copy of it that has no reset, and the lag line has none either, so
that the reset of ``QBAR`` starts no path through the update adders or the word product. The copy
loads the same value as ``QBAR`` in every clock, and the lag line reloads from ``QBAR``. A reset
lasts at least one clock, and in its first clock the valid mark is already low, so the copy takes
the cleared ``QBAR`` there. The first word after a reset reads the lag line after it holds the
cleared ``QBAR``.

Widths
------

The following table gives the width of each intermediate value.

==========================  =========  ===============================================
Value                       Bits       Format
==========================  =========  ===============================================
Square of a component       31         Unsigned
``p``                       23         Unsigned
Symmetric pair              24         Unsigned
Tap product                 40         Signed
``s``                       43         Signed, exact
``q``                       18         Signed, saturated
``QBAR``                    28         Signed, 10 fractional bits
``XI * q`` kept             28         Low bits of the signed product
``XI * d`` kept             32         Low bits, ``PHI`` is bits 31 to 16
Table angle                 12         Unsigned, one turn is 4096
Cosine and sine             15         Unsigned, Q1.14
Rotation product            32         Signed
Rotation sum                33         Signed
Output component            16         Signed, saturated
==========================  =========  ===============================================

Cosine and sine
---------------

Each sample has its own copy of the quarter-wave table ``bmj_sincos_rom`` that the dispersion
coefficient generator and the equalizer also use, 128 copies per channel. ``PHI`` is rounded half
up to 12 bits, ``floor((PHI + 8) / 16) mod 4096``, which is taken in the stage-10 subtraction by
removing 2^19 from the mean term. The upper two bits select the quadrant and the lower ten the
entry, which holds ``round(2^14 * cos(2 pi a / 4096))`` and the same for sine. The outputs are

    re = (xr * c - xi * s, rotated by the quadrant) + 2^13, shifted right by 14

and the same for the imaginary part, saturated to 16 bits. The quadrant multiplies by ``j^q``. A
negated sum is rounded as ``~sum + 1 + 2^13``, so the stage needs no third adder level. A coarse
table with a linear correction was not chosen, because the correction needs a multiply and an
add that the 14 stages do not leave room for.

With ``EN`` clear the angle is zero, where the table holds exactly 16384 and 0. The rotation then
returns every component unchanged, so a disabled word passes bit for bit through the same stages.
No separate bypass path exists.

The worst phase error is half a table step, 2^-13 turn (0.77 mrad), which alone bounds the SQNR
of a single ``PHI`` near 62 dB. The rounding of the table and of the output add little at the
nominal level. The following table gives the accuracy that was measured during the design, on
random samples with each part Gaussian with a standard deviation of 1,024 codes (the nominal
level), against the exact rotation in floating point.

=========================================================  =======  ========
Figure                                                     Limit    Measured
=========================================================  =======  ========
SQNR, RTL, 512,000 samples, ``PHI`` spread over the turn   50.0     65.56
SQNR, RTL, worst sixty-fourth of the turn                  50.0     65.41
SQNR, fixed-point model, worst single ``PHI``              50.0     61.36
=========================================================  =======  ========

The RTL figures come from one simulation of the unit with ``SAMPLES`` = 128, whose outputs equal a
fixed-point model of this section bit for bit on every sample, with random taps, ``XI`` over its
whole range and 2,000 words. The worst single ``PHI`` was found by running that model over all
65,536 values of ``PHI`` on 4,096 samples each. This design-time simulation is not one of the
make targets, so CI does not repeat these figures.

Reduced widths
--------------

``SAMPLES`` sets the samples per polarization per clock, for layouts at reduced width. It must be a
power of two from 8 to 1024. The lower limit comes from the filter, which reaches eight samples
into the previous and the next word and must find them in the neighbouring words. At
``SAMPLES`` other than 128 the mean update uses the word sum scaled to the word mean in units of
2^-10 of ``q``:

    QBAR = QBAR + floor((S[w] * 1024 / SAMPLES - QBAR) / 2^10)

which is ``8 * S[w]`` at 128 samples, so the time constant stays at 1,024 words. The word sum tree
has ``ceil(log2(SAMPLES) / 2)`` stages, and the lag line takes up the difference, so the mean of
word ``w`` still includes word ``w - 8`` and no later word. ``LAT_DBP`` is 14 at every width.

Decisions
---------

The following rules settle what the arithmetic above leaves open.

* The enable that decides the saturation event is that of the block's last word. In the channel
  every word of a block carries the same settings.
* A block opens with a word whose ``first`` flag is set. Words that leave a reset before the first
  such word belong to no block and raise no event.
* The last word of a block is the word just before the next ``first`` word, so the event of a
  block goes out only once the next block's first word has followed it into the unit.
