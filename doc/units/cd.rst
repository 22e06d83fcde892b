============================
Dispersion compensation unit
============================

.. sectnum::

Design
======

The unit multiplies every bin of the forward FFT output, both polarizations, by the chromatic
dispersion coefficient

    H(k) = exp(-j * pi * lambda^2 * D * f_k^2 / c)

with ``lambda`` = 1550 nm, ``c`` = 299792458 m/s, ``D`` in ps/nm (1 ps/nm = 1e-3 s/m) and
``f_k = k * Fs / N`` for ``k < N/2`` and ``(k - N) * Fs / N`` otherwise, ``Fs = 128 / 3.000 ns``.
H is even in ``f``, so a bank holds the ``N/2 + 1`` values of entry ``m = min(k, N - k)``.

The group delay of H grows with ``|f|`` up to the Nyquist bin, where at ``DISP_MAX`` it exceeds the
quarter block that the overlap-save discard removes (87 samples against 64 in the small build, 364
against 256 in the large build). The coefficient is therefore limited to a band. With the band
edge at entry ``E``, entry ``m`` takes the phase

    theta(m) = K * D * (m^2 - 2 * r^2),   r = max(0, m - E)

in turns, where ``K`` is the phase in turns per ps/nm and per entry squared, and the coefficient is
``exp(-j * 2 * pi * theta(m))``. Up to the edge this is H exactly. Past it the second difference
of the phase changes sign, so the group delay falls back from its value at the edge and ``|H|``
stays one. ``E = EDGE * N / 1024``, rounded down, where ``EDGE`` is the register field
``CD_BAND.EDGE`` limited to 128 to 512. ``EDGE = 512`` gives ``E = N/2`` and the quadratic phase
over the whole band. The reset value 308 puts the edge at 0.3008 ``Fs`` (12.83 GHz) in both builds,
which is the upper edge of a 21.33 GBd signal with a roll-off of 0.2.

Two modules form the unit. ``bmj_cd_coef`` turns the dispersion value into a phase step
``beta = D * K`` with one pipelined multiply, then runs eight lanes of second-order difference
accumulators in turns through a quarter-wave cosine and sine table and writes eight bank entries
per clock. ``bmj_cd_mult`` holds two banks of ``N/2 + 1`` complex values in flops. It reads the
active bank in parallel for all 256 lanes of a clock word and applies it to both polarizations.
The generator only ever writes the other bank (the shadow bank). When the shadow bank is
complete, the multiplier makes it active at its own next block boundary, so every word of a
block uses one bank and the old bank is free for the generator in the next clock.

The table below gives the build figures of the unit.

==================================  ===========  ===========
Figure                              Small build  Large build
==================================  ===========  ===========
``POINTS`` (N)                      256          1024
``DISP_MAX`` (ps/nm)                12000        50000
Bank entries (N/2 + 1)              129          513
Clocks per block                    1            4
Phase at Nyquist, ``DISP_MAX``      21.9 turns   91.2 turns
Band edge entry at reset            77           308
Group delay at that edge (samples)  52.7         219.4
Generation time ``GEN_CLOCKS``      24           72
Multiplier latency                  5            5
==================================  ===========  ===========

Ports
=====

Generator
---------

The following table lists the ports of ``bmj_cd_coef``. Parameters are ``POINTS`` and
``DISP_MAX``.

===============  =====  ===============================  ================================================
Port             Dir    Type                             Meaning
===============  =====  ===============================  ================================================
``clk``          in     ``logic``                        Clock
``rst_n``        in     ``logic``                        Reset, active low, asynchronous assertion
``in_apply``     in     ``logic``                        APPLY, one clock per command
``in_disp``      in     ``logic signed [17:0]``          Dispersion in ps/nm, sampled with APPLY
``in_edge``      in     ``logic [9:0]``                  Band edge in units of ``Fs/1024``, sampled
                                                         with APPLY
``out_bank``     out    ``bmj_cd_pkg::bank_wr_t``        Shadow bank write port
``out_ready``    out    ``logic``                        Shadow bank complete, waiting for a boundary
``in_taken``     in     ``logic``                        The multiplier made the shadow bank active
``out_busy``     out    ``logic``                        Generation running, pending or waiting
===============  =====  ===============================  ================================================

Multiplier
----------

The following table lists the ports of ``bmj_cd_mult``. The parameters are ``POINTS`` and
``BIN_LANES``, the bins per clock word (default ``FFT_LANES``, 256). The shipped builds keep the
default, and a smaller value serves layout at reduced size only, where a block takes
``POINTS / BIN_LANES`` clock words. The port widths below are those of the default.

=====================  =====  ===============================  ===================================================
Port                   Dir    Type                             Meaning
=====================  =====  ===============================  ===================================================
``clk``                in     ``logic``                        Clock
``rst_n``              in     ``logic``                        Reset, active low, asynchronous assertion
``in_bank``            in     ``bmj_cd_pkg::bank_wr_t``        Shadow bank write port
``in_ready``           in     ``logic``                        Shadow bank complete
``out_taken``          out    ``logic``                        Swap made in this clock
``in_valid``           in     ``logic``                        Word valid mark
``in_first``           in     ``logic``                        First word of a block
``in_x``, ``in_y``     in     ``cpx_t [255:0]``                Forward FFT output, digit order
``out_valid``          out    ``logic``                        ``in_valid`` delayed by 5
``out_first``          out    ``logic``                        ``in_first`` delayed by 5
``out_x``, ``out_y``   out    ``cpx_t [255:0]``                Compensated bins, digit order
``out_bank_valid``     out    ``logic``                        The block leaving uses a generated bank
``out_disp_active``    out    ``logic signed [17:0]``          Dispersion of that bank
``out_bank_swap``      out    ``logic``                        One-clock pulse per completed swap
=====================  =====  ===============================  ===================================================

Every output is a fixed 5 clocks (``LAT_CD_MULT``) after its input word, whatever the valid mark.
``out_bank_swap`` is high with ``out_first`` of the first block that uses a new bank, and
``out_bank_valid`` and ``out_disp_active`` change in that same clock, so both always describe the
block at the output. In clock ``c`` of a block, lane ``l`` holds bin
``k = perm_bin(c * 256 + l, log2(N))`` and is multiplied by bank entry ``min(k, N - k)``.

Bank write port
---------------

The generator writes eight entries per clock. The following table lists the fields of
``bank_wr_t``.

=========  ========================  ===================================================
Field      Type                      Meaning
=========  ========================  ===================================================
``valid``  ``logic``                 Write this clock
``step``   ``logic [6:0]``           Entries ``8 * step`` to ``8 * step + 7``
``data``   ``cpx_t [7:0]``           Entry ``8 * step + g`` in ``data[g]``, Q1.14
``disp``   ``logic signed [17:0]``   Dispersion of the bank being written, after clamping
=========  ========================  ===================================================

Entries past ``N/2`` are dropped. ``out_ready`` rises the clock after the last write, no write
is made while it is high, and it stays high until the clock in which ``out_taken`` is high.

Formats and arithmetic
======================

The dispersion value is clamped to ``+-DISP_MAX`` when a generation starts, and the clamped value
is the one reported as ``out_disp_active``. The band edge is limited to 128 to 512 at the same
time and shifted right by ``10 - log2(N)`` to give the edge entry ``E``, which is 32 or more.

The phase step is held in turns with 34 fraction bits (``PHASE_FRAC``). The scale constant is
``BETA_SCALE = round(K1024 * 2^50) = 7832312``, where ``K1024 = lambda^2 * 1e-3 * (Fs/1024)^2 /
(2c)`` is the phase in turns per ps/nm and per bin squared at 1024 points. For N points

    beta = floor((D * BETA_SCALE + 2^(s-1)) / 2^s),   s = 16 - 2 * (10 - log2(N))

which is one signed 18 x 24 multiply followed by a rounding shift. Lane ``g`` (0 to 7) starts at
entry ``g`` with phase ``beta * g^2`` and first difference ``beta * (64 + 16g)``, and every step
adds the first difference to the phase and ``128 * beta`` to the first difference.

Past the band edge each lane changes its step. Let ``P(j) = beta * j^2`` and
``Q(j) = beta * (64 + 16j)`` be the start values of lane ``j``. In the step that brings a lane to
an entry ``m`` with ``E <= m < E + 8``, the lane adds the first difference minus ``2 * P(m - E)``
to the phase and ``128 * beta - 2 * Q(m - E)`` to the first difference. In every later step it
adds the first difference to the phase and subtracts ``128 * beta`` from the first difference.
Because ``m - E`` equals ``(g - E) mod 8`` for lane ``g``, each lane takes its two corrections from
the start values rotated by ``E mod 8``, and they are ready long before the first lane reaches
the edge.

All of this is taken modulo 2^34 (one turn), so the phase at entry ``m`` is exactly
``beta * (m^2 - 2 * r^2) mod 2^34`` and the accumulators add no error of their own.

The phase is rounded half up to 12 bits, which wrap at one turn. The upper two bits give the
quadrant ``q`` and the lower ten the address ``a`` of a 1024-entry quarter-wave table that holds
``round(2^14 * cos(2 pi a / 4096))`` and the same for sine, both rounded half up. The coefficient
is ``(-j)^q * (cos - j sin)``, so it is exactly ``(16384, 0)`` at phase zero. The table is
generated by a script kept next to it.

Coefficients are Q1.14 in a ``cpx_t``, so 16384 is one. The multiplier forms
``re = xr * cr - xi * ci`` and ``im = xr * ci + xi * cr`` in full precision, adds 2^13, shifts
right by 14 (round half up) and saturates each part to 16 bits. A coefficient of ``(16384, 0)``
returns the sample unchanged, which is how the pass-through of an invalid bank is made.

Accuracy
========

The error of a coefficient has three parts: the rounding of the phase to 12 bits (at most 2^-13
turn), the rounding of ``beta`` and of ``BETA_SCALE`` (at most 1.2e-5 turn at the last entry of the
large build) and the rounding of the table (at most 7e-6 turn and 4.4e-5 in magnitude). The
following table gives the limits of the unit and what was measured (``make unit-cd``, part of ``make
test``). The fixed-point sweep is the model of section 3 evaluated for every integer ``D`` in range
at the reset band edge. The test figures come from the banks and products the design produced in the
unit testbench, over every setting of its list.

=============================================  ===========  ================  ================
Figure                                         Limit        Small build       Large build
=============================================  ===========  ================  ================
Phase error, every coefficient (turns)         1.45e-4      1.292e-4 sweep    1.351e-4 sweep
                                                            1.258e-4 test     1.304e-4 test
``|c - H|``, every coefficient                 9.0e-4       8.12e-4 sweep     8.49e-4 sweep
                                                            7.90e-4 test      8.19e-4 test
Bank SQNR, worst value of ``D`` (dB)           65.0         65.19 sweep       65.77 sweep
                                                            66.61 test        66.85 test
Bank SQNR, mean over all ``D`` (dB)            none         67.10 sweep       67.07 sweep
Output SQNR against ``x * H`` (dB)             60.0         67.24 test        67.20 test
=============================================  ===========  ================  ================

Bank SQNR is ``sum |H|^2 / sum |c - H|^2`` over the ``N/2 + 1`` entries. Output SQNR was taken
on random inputs uniform in ``+-16000`` per part, so it includes the output rounding. Every bank
the design produced in the test equals the fixed-point model bit for bit.

Filter response inside the band edge
------------------------------------

A tone inside the band edge must leave the overlap-save filter within the unity round trip's limit
of the ideal compensation ``exp(-j * pi * lambda^2 * D * f^2 / c)`` at its own frequency, which is
47 dB SQNR (FFT, overlap-save framer and discard, section 6). The check applies the banks that the
design produced at ``+-DISP_MAX`` to complex tones in a floating-point overlap-save filter of the
build's size with 50 % overlap, and takes the SQNR over 24 kept half blocks. The 96 tones lie 0.37
of a bin off the bin grid, from 0.01 ``Fs`` to the last bin below the edge, at both signs of
frequency. The transforms' own quantization is not included, and is bounded by the FFT unit's tests.

The following table gives the worst tone of each bank. The full-band rows use ``EDGE = 512``,
which is the coefficient without a band edge, on the same tones.

=======================================  ===========  ===========  ===========
Bank at ``+-DISP_MAX``                   Limit        Small build  Large build
=======================================  ===========  ===========  ===========
Reset edge, worst tone (dB)              47.0         40.1         48.5
Full band, worst tone (dB)               none         20.8         25.3
Reset edge, highest tone within 47 dB    none         0.259 Fs     0.300 Fs
=======================================  ===========  ===========  ===========

The small build misses the limit above 0.26 ``Fs``. The group delay at its edge is 52.7 samples
against a 64-sample quarter block, and the chirp's impulse response spreads by about 13 samples
beyond the delay of its last bin, so tones near the edge still lose part of their response to
the discard. A phase that continues linearly past the edge was tried in a floating-point model,
and so were steeper falls than the chosen one. Each left those tones below the limit. A lower
edge would cut the signal's roll-off. The small build meets the limit up to 0.25 ``Fs``, the band
of the symbol rate for which the requirements size its FFT.

Bank swap and APPLY
===================

Normal operation
----------------

A swap is made at a clock word that carries ``in_first``, whether or not the word is valid, and
never at any other word. When a complete bank waits, the block whose ``in_first`` is sampled
first after completion uses the new bank in every word, ``out_taken`` pulses in the next clock,
and the old active bank becomes the shadow bank at once. The coefficients of words in flight
are already registered, so no reader of the old bank remains.

An APPLY sampled at clock edge ``a`` (with no bank waiting) starts a generation at ``a`` with the
values of ``in_disp`` and ``in_edge`` sampled at the same edge. Wherever this section speaks of a
value, it means the two together. The bank is complete at edge
``a + GEN_CLOCKS`` with ``GEN_CLOCKS = ceil((N/2 + 1) / 8) + 7``, and the first block whose
``in_first`` is sampled at that edge or later uses it. Its first word leaves 5 clocks later with
``out_bank_swap``. An APPLY therefore reaches the output after ``GEN_CLOCKS + 5`` to
``GEN_CLOCKS + 4 + BLOCK_CLOCKS`` clocks when blocks are back to back.

``out_busy`` is high from the clock after the APPLY until the clock after the swap, and while an
APPLY is held.

Outcomes
--------

APPLY never takes effect in mid-block, so every swap installs a complete bank and every output
block is processed with exactly one value. The following table gives the outcome of each case.

=========================================================  =============================================================
Case                                                       Outcome
=========================================================  =============================================================
APPLY with the generator idle                              Generation starts, and the bank is swapped at the first block
                                                           boundary after it completes
APPLY during generation, including the completion edge     Generation restarts with the new value, and the earlier value
                                                           is never installed
APPLY while a complete bank waits for its boundary         The value is held, the waiting bank is installed at the
                                                           boundary, and the held value's generation starts in the clock
                                                           of that swap
Several APPLYs while a bank waits                          Only the last value is held
APPLY in the clock of the swap                             Its generation starts at once
``in_disp`` or ``in_edge`` changed without an APPLY        No effect, except at the first start after a reset
Value beyond ``+-DISP_MAX``                                Clamped to the limit
Band edge below 128 or above 512                           Taken as 128 or 512
=========================================================  =============================================================

The last value applied is therefore always the one that ends up active. From the last APPLY, it
is active at the output within ``2 * BLOCK_CLOCKS + GEN_CLOCKS + 4`` clocks while blocks run back
to back.

Reset
-----

A reset clears both bank valid flags, the swap state and the valid marks in flight. Words in
flight when the reset asserts leave with ``out_valid`` and ``out_first`` low. Until the first
swap after the release the multiplier passes data unchanged with ``out_bank_valid`` low. At the
first clock edge after the release the generator starts by itself with ``in_disp`` as it stands
(the committed register value), and the bank is swapped at the first boundary after it
completes. The band edge is taken from ``in_edge`` in the same way. An APPLY in that first clock
starts the same generation with its own value.

Verification
============

The unit testbench drives the two modules together in each build, with blocks back to back, a valid
mark that is low on one word in ten, a unit input on ``in_x`` (so ``out_x`` shows the coefficients)
and random samples on ``in_y``. A NumPy model written from section 1 gives the exact coefficient of
every entry for a fixed list of settings: 0, ``+-DISP_MAX`` and +-1 at the reset band edge,
``+-DISP_MAX`` over the full band, and twelve random values with random edges from 64 to 699, which
include edges beyond both limits. A reference model of the rules in section 5 predicts the bank of
every block. The testbench checks every output word against it: exact pass-through for an invalid
bank, ``|c - H|`` within the limit on ``out_x``, the product on ``out_y`` within ``|y| * 9.0e-4 +
0.75`` LSB, the valid and first marks, ``out_bank_swap``, ``out_bank_valid`` and
``out_disp_active``. It also checks that no other value applied in the same scenario explains the
word. The zero value and pass-through cannot be told apart, nor two edges at one dispersion in a
word that holds no entry between them, so those pairs are not compared. After each scenario the last
value applied must be active. The first block of every new bank is dumped, and a script compares it
bit for bit with the fixed-point model, measures phase error and SQNR against the exact formula, and
fails if any listed value was never installed.

The following table lists the scenarios, run in both builds with fixed seeds.

================================================  ==============================================================
Scenario                                          What it covers
================================================  ==============================================================
Reset start                                       Pass-through after reset, generation from the held register
                                                  value without an APPLY
Every listed value                                Phase error of every coefficient, APPLY at rotating block
                                                  positions
Clamp                                             ``DISP_MAX + 777`` and the most negative 18-bit value
Back to back                                      Two and three APPLYs one clock apart at every block position
Around completion                                 A second APPLY from ``GEN_CLOCKS - 3`` to
                                                  ``GEN_CLOCKS + BLOCK_CLOCKS + 3`` clocks after the first, at
                                                  every block position (restart, hold, and APPLY in the swap
                                                  clock)
Random                                            APPLYs at random clocks while ``in_disp`` and ``in_edge``
                                                  change between them
Reset during generation                           Reset at random points of generation and waiting, with a new
                                                  register value at release
================================================  ==============================================================

The bound checker asserts, in simulation, that a swap happens only with ``in_first`` sampled and
always when a first word finds a complete bank waiting, that the active bank changes only there,
that every word of a block reads one bank, that a write never goes to the bank being read, that no
write is made while a complete bank waits, that a complete bank stays ready until it is taken, and
that the swap pulse leaves with ``out_first``. It also asserts that every word leaves 5 clocks
after it entered with its own marks, that nothing leaves marked in the 5 clocks after a reset, and
that every sample of a valid word is its input times the coefficient it read (Bermejo-CDE formal
verification, section 6).

Two formal harnesses prove the swap rules (Bermejo-CDE formal verification, sections 3 and 4).
The first drives the generator and the multiplier of the small build together and proves from
the ports, by property-directed reachability (unbounded), that ``out_taken`` only follows a
sampled ``in_first``, that ``out_bank_swap`` only comes with ``out_first``, that no write goes to
the bank being read (the active bank is tracked from ``out_taken``), that no write is made while
``out_ready`` is high, and that ``out_ready`` stays high until it is taken. Every input is free,
including ``in_edge``, ``in_first`` and the reset after the first clock. The second drives the
multiplier alone at 256 and at 1024 points and proves by k-induction (unbounded, k = 8) that no
word is dropped, repeated, reordered or delayed across a swap and that every word of a swap
block reads the new bank, with ``in_valid`` and ``in_first`` free. Cover traces show a swap being
reached in both.

``dv/unit/cd/band_check.py`` takes the banks dumped by the unit testbench and measures the filter
response of section 4.1 in both builds. It runs as the check ``cd-band`` of ``make test`` and
fails in the small build, as stated there.

The unit testbench runs in both builds under ``make test``, which also runs the band check, and
the harnesses run under ``make formal``. Output saturation of the multiplier is not driven by the
testbench, because its inputs stay within ``+-16000``. Blocks that are not back to back
(``in_first`` at irregular intervals) are not simulated, and only the word-conservation proof
takes them.
