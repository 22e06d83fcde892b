=====================================
Bermejo-CDE datapath specification
=====================================

.. sectnum::

Design
======

Each channel of Bermejo-CDE runs its own live datapath, a free-running pipeline with no stall
input, from the ADC lanes to the soft symbols. The interface specification gives what is seen at
the ports and registers. The unit documents give the algorithms, formats and accuracy of the
units, one document per group of units, and this document gives the channel-level rules that tie
them together.

The shared dispersion estimator (Blind dispersion estimator) sits beside the live datapath. It
takes the ADC interface output of every channel and writes no state of the datapath, so it adds
no latency.

Units
=====

The following table lists the unit documents in datapath order, with the latency of each unit in
clocks. The frequency-domain latencies are those of the small and the large build.

=====================================================  ======================================================  ============
Document                                               Units                                                   Latency
=====================================================  ======================================================  ============
Front end: ADC interface, timing recovery and Farrow   ``bmj_adc_if``                                          10
interpolator
FFT, overlap-save framer and discard                   ``bmj_os_framer``, ``bmj_fft``, ``bmj_os_discard``      see below
Dispersion compensation unit                           ``bmj_cd_coef``, ``bmj_cd_mult``                        5
Backpropagation unit                                   ``bmj_dbp``                                             14
Front end: ADC interface, timing recovery and Farrow   ``bmj_ted`` (beside the path), ``bmj_farrow``           8
interpolator
MIMO equalizer                                         ``bmj_mimo``                                            6
Carrier recovery and FEC output units                  ``bmj_foe``                                             12
Pilot-aided carrier recovery unit                      ``bmj_pilot``                                           24
Carrier recovery and FEC output units                  ``bmj_bps``, ``bmj_fec_framer``                         32, 3
Register block                                         ``bmj_apb_regs``                                        none
=====================================================  ======================================================  ============

The frequency-domain path (framer, forward FFT, dispersion multiplier, inverse FFT and discard)
takes 36 clocks in the small build and 52 in the large build, from the functions of
``bmj_fft_pkg``. The channel latency ``L`` is the sum, given by ``bmj_build_pkg::latency``.
With the backpropagation unit's 14 clocks and the pilot unit's 24, ``L`` is 145 clocks in the
small build and 161 in the large build.

Channel rules
=============

The block counter of a channel starts at zero in the first clock out of reset. The first word of
each block is tagged at the ADC interface input with the committed scaling schedules and
modulation, and every unit delays this sideband with its data. The sideband around the two
transforms and the dispersion multiplier is carried by the channel in delay lines of the same
length as the units.

The timing-error detector measures the compensated bins at the dispersion multiplier output. The
channel writes the detector's delay ``mu`` into the sideband of each block as it enters the
inverse FFT, taking the value that the detector shows in the block's first clock and holding it
for the whole block, so the Farrow interpolator applies one delay to each block.

The backpropagation settings (``dbp_cfg_t``: enable, ``xi`` and the nine taps) are not part of
the sideband, because only one unit reads them. The channel takes them from the committed set at
the ADC interface input in the same clock as the sideband and delays them in a delay line of
their own, as long as the path from the ADC interface input to the overlap discard output, so
each word reaches the backpropagation unit with the settings of its block. The delay line is
``LAT_ADC_IF`` plus the frequency-domain path, 46 clocks in the small build and 62 in the large
build. Its enable bit is control state and is cleared by the channel reset, so every word in
flight at a reset reaches the unit disabled. The unit's saturation event goes to the channel's
``dbp_sat`` event.

The pilot settings (``pilot_cfg_t``: enable, spacing, dwell, half-window, error threshold and
both sequences) are tagged to the block in the same way and delayed beside the data, as long as
the path from the ADC interface input to the pilot unit input. That is ``LAT_ADC_IF``, the
frequency-domain path, ``LAT_DBP``, ``LAT_FARROW``, ``LAT_MIMO`` and ``LAT_FOE``, 86 clocks in the
small build and 102 in the large build. The enable travels in a flop delay line that the channel
reset clears, so every word in flight at a reset reaches the unit with pilot mode disabled. The
other 268 bits travel in a 1R1W memory behind the RAM wrapper (``bmj_delay_ram``), which holds a
word for one clock in a write register, one in the RAM read and one in a read register, and the
rest in the RAM. The RAM therefore holds 83 words in flight in the small build and 99 in the large
build. It is 128 words deep in both, so that its pointers wrap freely, which is ten 64-word
register files per channel. The ring select of the
frequency-offset unit and the equalizer's CMA radius are read live from the active set, like the
other settings of those units.

The phase search returns decisions and the total carrier phase of the MIMO's gradient symbols
``LAT_FOE + LAT_PILOT + LAT_BPS`` (68) clocks after those symbols leave the MIMO. The pilot unit's
description of each word (``pilot_info_t``) travels through the phase search beside the word to
the FEC output framer, which registers it with the soft symbols. The channel takes the pilot
status, the pilot error and lock-loss counts and the pilot events from that register, so they
belong to the word at the soft-symbol ports, like the cycle slips.
