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
