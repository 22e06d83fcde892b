=====================================
Carrier recovery and FEC output units
=====================================

.. sectnum::

Design
======

Three units follow the MIMO equalizer in every channel. The frequency-offset unit (``bmj_foe``)
estimates the carrier frequency with a fourth-power estimator and removes a phase ramp from every
symbol. The phase search (``bmj_bps``) removes the remaining carrier phase of each polarization by
blind phase search and returns decisions and phases to the MIMO. The FEC output framer
(``bmj_fec_framer``) scales the symbols to 8-bit soft values and marks the pilot symbols.

In the channel the pilot unit (Pilot-aided carrier recovery unit) sits between the
frequency-offset unit and the phase search. It passes each word on with a pilot description of
each polarization (``pilot_info_t``), which the phase search reads and delays beside the word to
the FEC output framer. While a polarization is locked to its pilots, its phase search runs as a
fine stage with the quadrant unwrap off and counts no cycle slip.

Every unit takes 64 symbols per polarization per clock (``cpx_t``, index 0 earliest, at the scale
``SYM_UNIT`` of 4096 for a unit-power constellation) and never stalls. The sideband ``side_t`` is
delayed beside the data by exactly the unit latency. The following table gives the latencies,
counted in clock edges from input port to output port.

==================  =============  =======
Unit                Constant       Clocks
==================  =============  =======
``bmj_foe``         ``LAT_FOE``    12
``bmj_bps``         ``LAT_BPS``    32
``bmj_fec_framer``  ``LAT_FEC``    3
==================  =============  =======

Phases are unsigned turns scaled by 2^16 (``theta_t``) unless stated. A phase ``theta`` is always
the phase removed, so a recovered symbol is ``z = y * exp(-j * theta)``. Control state (valid
pipelines, accumulators, phase and quadrant registers, pilot descriptions and masks) is reset by
``rst_n``. Data registers are not reset. In the phase search, the copies of the valid mark and
modulation that feed the distance units and windows are not reset, nor are the marks inside the
distance units (``bmj_bps_dist``). The copies load the cleared marks of reset registers at the
first edge in reset, so every word sampled in reset has distance zero and never advances a
running sum.

The data of a word marked invalid (``out_side.valid`` low, or ``out_frame_valid`` low at the FEC
framer) is undefined. The words that leave a unit in the first 12, 32 and 3 clocks after a reset
ends (the latencies above) entered its data path before the reset ended and are marked invalid,
so their data is undefined whatever the length of the reset. The sideband fields other than
``valid`` and ``first`` are undefined on every invalid word, and the words that come from the
pilot unit in its first ``LAT_PILOT`` clocks after a reset carry them unknown (Bermejo-CDE
interface specification, section Block sideband).

Layout at reduced size uses the parameters in the following table. Their defaults are the package
values, which every shipped build uses. A reduced value keeps all control logic and takes the first
symbols of each word, and the word phase of the frequency-offset unit still advances by 64 steps
per word. The frequency estimator keeps its 64 inputs and gets zeros for the symbols beyond
``SYMBOLS``.

============  ===============  =======  =============================================================
Unit          Parameter        Default  Allowed values
============  ===============  =======  =============================================================
``bmj_foe``   ``SYMBOLS``      64       1 to 64
``bmj_bps``   ``SYMBOLS``      64       Multiples of 8 from 16 to 64, above the largest half-window
``bmj_bps``   ``TEST_PHASES``  32       4, 8, 16 or 32, spread over a quarter turn
============  ===============  =======  =============================================================

Frequency-offset unit
=====================

Ports
-----

The ports of ``bmj_foe`` are listed below.

==============  =====  ==================================  ===========================================
Port            Dir    Type                                Meaning
==============  =====  ==================================  ===========================================
``clk``         in     ``logic``                           Clock
``rst_n``       in     ``logic``                           Channel reset, active low
``cfg``         in     ``ch_cfg_t``                        Reads ``foe_en``, ``foe_avg_log2`` and
                                                           ``foe_ring_select``
``in_x``        in     ``cpx_t [63:0]``                    X symbols from the MIMO
``in_y``        in     ``cpx_t [63:0]``                    Y symbols from the MIMO
``in_side``     in     ``side_t``                          Sideband of the input word
``out_x``       out    ``cpx_t [63:0]``                    Derotated X symbols
``out_y``       out    ``cpx_t [63:0]``                    Derotated Y symbols
``out_side``    out    ``side_t``                          ``in_side`` delayed by 12 clocks
``out_phase``   out    ``theta_t [63:0]``                  Phase removed from symbol ``i`` of both
                                                           polarizations
``out_step``    out    ``logic signed [15:0]``             Status, phase step per symbol
==============  =====  ==================================  ===========================================

Estimator
---------

The estimator uses the 32 pairs of symbols ``(2k, 2k+1)`` of each polarization, 64 pairs per
word. For every symbol ``z`` it forms the fourth power in two squarings, and for every pair the
correlation ``c = z4[2k+1] * conj(z4[2k])``. In fixed point, with round half up at every shift and
saturation to 16 bits after each squaring:

* ``z2 = ((re^2 - im^2) / 2^12, 2 * re * im / 2^12)``,
* ``z4 = ((re2^2 - im2^2) / 2^13, 2 * re2 * im2 / 2^13)``,
* ``c = (z4 * conj(z4_prev)) / 2^12``.

The 64 correlations of a word are summed. Words whose ``side.valid`` is low are skipped. The sums of
``2^foe_avg_log2`` valid words are added, divided by that count with an arithmetic shift, and the
vectoring CORDIC of section 5 (22 micro-rotations, one per stage, 23 clocks) gives the angle ``A``
in turns scaled by 2^24. The step per symbol is ``step = floor(A / 4)`` in turns scaled by 2^24, so
the step covers a quarter turn each way. At 21.33 GBd this is plus or minus 2.67 GHz, and 2 GHz is a
step of 33.75 degrees.

The step is loaded only when ``cfg.foe_en`` is high in the clock that the angle is ready, so a low
``foe_en`` freezes it. The following table gives the timing, counted from the clock in which the
last valid word of an averaging period is at ``in_x``.

=========================================================  =======
Event                                                      Clocks
=========================================================  =======
``cfg.foe_en`` sampled                                     35
``out_step`` shows the new step                            37
First input word derotated with the new step               38
=========================================================  =======

``out_step`` is ``round(step / 2^8)``, turns scaled by 2^16, signed. It is zero after reset.

Ring select
-----------

Probabilistic shaping sends the inner points of 16QAM more often, and the middle ring, whose
fourth powers point the other way from those of the diagonals, then cancels much of the
fourth-power tone. At 3.2 bits per symbol ``|E[s^4]| / E[|s|^2]^2`` is 0.15, against 0.68 for
uniform 16QAM. With ``cfg.foe_ring_select`` set, only the symbols of the inner ring and the
corners, which lie on the diagonals, enter the estimate.

Ring select acts on the words whose ``side.modulation`` is 16QAM, and the setting is read in the
clock in which the word is at ``in_x``. QPSK words are estimated as in section Estimator whatever
the setting, because all their points lie on the middle ring. Each symbol of a 16QAM word is
classed by its power ``pw = floor((re^2 + im^2) / 2^12)``, where a unit-power point is 4096,
against the ring edges of the equalizer's radius-directed mode.

* Below 2145 the symbol is on the inner ring. Its fourth power is formed as in section Estimator,
  but the last step shifts by 2^8 instead of 2^13, with the same rounding and saturation, so
  ``z4 = ((re2^2 - im2^2) / 2^8, 2 * re2 * im2 / 2^8)``.
* From 5615 the symbol is a corner, and its fourth power is that of section Estimator.
* Otherwise the symbol is on the middle ring and ``z4`` is zero.

A pair with a middle-ring symbol therefore adds nothing. The smaller shift brings an inner point
to 2,620 against 6,637 for a corner, so both rings weigh in, and it keeps the inner points clear
of the rounding of ``z4`` and ``c``, which a larger shift of the corners would lose. An inner
symbol stays below 17,973 up to the ring edge and does not saturate. Relative to the inner ring
the corners weigh 2^-5. The angle, the step, the capture range, the derotator and the timing
table of section Estimator are unchanged, because the classes are formed beside the squarings.

The classes are right only while the equalizer puts the symbols on the grid, so the residuals
below hold from the first whole averaging period in decision-directed mode. In the channel
model's runs of shaped 16QAM at 18 dB and ``AVG_LOG2`` = 10, the estimate was off by up to
3.3 GHz before that mode and by at most 22 MHz from its second period in it.

The following table gives the rms residual frequency offset, the error of ``step`` times the
symbol rate, on PS-16QAM at 3.2 bits per symbol with a pilot every 64 symbols. It was computed by
``dv/model/pilot_figures.py`` (section residual) from the fixed-point forms above, with the
statistics of 4,000,000 symbol pairs and no laser phase noise. The same script's section check
runs 300 whole averaging periods at 10 dB and ``AVG_LOG2`` = 6 and gives 110.1 MHz against the
108.9 MHz that the statistics of another draw predict.

======  ======  ===========  ===========  ===========  ===========
Es/N0   Mode    AVG_LOG2 6   AVG_LOG2 8   AVG_LOG2 10  AVG_LOG2 12
======  ======  ===========  ===========  ===========  ===========
10 dB   Blind   2,670 MHz    1,335 MHz    668 MHz      334 MHz
10 dB   Ring    108.5 MHz    54.3 MHz     27.1 MHz     13.6 MHz
14 dB   Blind   1,968 MHz    984 MHz      492 MHz      246 MHz
14 dB   Ring    35.1 MHz     17.5 MHz     8.8 MHz      4.4 MHz
18 dB   Blind   1,681 MHz    841 MHz      420 MHz      210 MHz
18 dB   Ring    18.5 MHz     9.3 MHz      4.6 MHz      2.3 MHz
======  ======  ===========  ===========  ===========  ===========

The pilot unit asks for a residual within ``Rs / (4 K)`` (Pilot-aided carrier recovery unit,
section Frequency offset), where the window span ``K = max(M + 1, 2) * P`` is 32, 64 or 128
symbols, which gives 167, 83 and 42 MHz. The residual meets that bound with four standard
deviations to spare when ``AVG_LOG2`` is at least the value in the following table, from the same
script, with a pilot every 64 symbols in the stream. A span between the columns takes the next
larger column, and "None" means that even ``AVG_LOG2`` = 15 does not reach the bound. Ring
select does not act on QPSK, so QPSK has one set of values.

=======  ======  ========  ========  =========  ========  ========  =========
Entropy  Es/N0   Blind 32  Blind 64  Blind 128  Ring 32   Ring 64   Ring 128
=======  ======  ========  ========  =========  ========  ========  =========
3.2      10 dB   None      None      None       9         11        13
3.2      14 dB   None      None      None       6         8         10
3.2      18 dB   None      None      None       4         6         8
3.6      10 dB   15        None      None       11        13        15
3.6      14 dB   14        None      None       7         9         11
3.6      18 dB   14        None      None       5         7         9
4.0      10 dB   10        12        14         10        12        14
4.0      14 dB   9         11        13         8         10        12
4.0      18 dB   8         10        12         6         8         10
QPSK     10 dB   6         8         10         6         8         10
QPSK     14 dB   3         5         7          3         5         7
QPSK     18 dB   2         4         6          2         4         6
=======  ======  ========  ========  =========  ========  ========  =========

Shaped 16QAM therefore needs ring select, and the reset ``AVG_LOG2`` of 6 is enough only where
the table gives 6 or less. On uniform 16QAM ring select is worse than the blind estimate at 10 dB
(172.6 against 146.3 MHz at ``AVG_LOG2`` = 6) and better at 18 dB (30.6 against 73.4 MHz). A
longer average also follows a drifting offset more slowly. A weight of 2^-6 for the corners gives
about the same residual at 3.2 bits and a larger one at 3.6 and 4 bits below 18 dB (same script,
section weights).

The unit tests of section Verification were written before ring select and do not set it.

Derotator
---------

The word phase ``phi`` (turns scaled by 2^24) is zero after reset and advances by ``64 * step``
every clock, whether the word is valid or not, because the word slots are contiguous in time.
Symbol ``i`` of the word at the input gets ``theta_i = phi + i * step`` for both polarizations.
The 64 offsets ``i * step`` are recomputed in two clocks whenever a new step is loaded, and they
change in the same clock as the step used for ``phi``, so no word sees a mix and ``phi`` stays
continuous.

``theta_i`` is rounded to 10 bits (one turn is 1024) and ``out_phase[i]`` is that rounded phase
in the 16-bit format, so ``out_phase`` is exactly the phase removed. Cosine and sine come from a
quarter-wave table of 257 entries scaled by 2^14 (``bmj_foe_tables_pkg``, generated by
``bmj_foe_tables.py``). The rotation is ``out = round((in * (cos - j sin)) / 2^14)`` with round
half up and saturation to 16 bits.

Phase search
============

Ports
-----

The ports of ``bmj_bps`` are listed below.

==================  =====  ==================================  ===========================================
Port                Dir    Type                                Meaning
==================  =====  ==================================  ===========================================
``clk``             in     ``logic``                           Clock
``rst_n``           in     ``logic``                           Channel reset, active low
``cfg``             in     ``ch_cfg_t``                        Reads ``bps_half_window`` and
                                                               ``bps_slip_threshold``
``in_x``            in     ``cpx_t [63:0]``                    X symbols from the pilot unit
``in_y``            in     ``cpx_t [63:0]``                    Y symbols
``in_side``         in     ``side_t``                          Sideband, ``modulation`` selects the
                                                               constellation of the word and
                                                               ``grad_pos`` the gradient symbols
``in_phase``        in     ``theta_t [1:0][63:0]``             Phase removed so far from symbol ``i``,
                                                               index 0 for X and 1 for Y
``in_pilot_info``   in     ``pilot_info_t [1:0]``              Pilot description of the word, index 0
                                                               for X and 1 for Y
``out_x``           out    ``cpx_t [63:0]``                    Recovered X symbols
``out_y``           out    ``cpx_t [63:0]``                    Recovered Y symbols
``out_side``        out    ``side_t``                          ``in_side`` delayed by 32 clocks
``out_pilot_info``  out    ``pilot_info_t [1:0]``              ``in_pilot_info`` delayed by 32 clocks
``out_grad``        out    ``grad_ret_t``                      Decisions and total phases of the
                                                               gradient symbols of the output word
``out_slips``       out    ``logic [7:0]``                     Cycle slips of both polarizations in the
                                                               word that left ``out_x`` ``LAT_FEC``
                                                               clocks earlier
==================  =====  ==================================  ===========================================

``in_phase[p]`` is the frequency-offset phase plus the pilot phase of polarization ``p``, and the
search of each polarization reads its own. With pilot mode off both halves are the
frequency-offset phase.

Test phases and distance
------------------------

Each polarization has its own search. Test phase ``t`` (0 to 31) is ``b * pi/64`` with
``b = t - 16``, so the phases cover ``[-pi/4, pi/4)``. The rotated symbol is
``r = y * exp(-j * b * pi/64)`` with coefficients ``cos`` and ``sin`` of the table above, and each
product is truncated to ``/2^14``.

The distance is the squared error of each component to its nearest constellation level. The
levels at the symbol scale are 2896 for QPSK, and 1295 and 3886 for 16QAM with the border between
them at 2591. The component error ``e = |r| - level`` is quantized to ``min(255, floor(|e| / 16))``
and squared, and the distance of the symbol is the sum over both components. Every symbol of an
invalid word has distance zero in every test phase, so invalid words are left out of every window.

Window and estimate
-------------------

The window of symbol ``i`` holds the ``2W+1`` symbols ``i-W`` to ``i+W`` of the continuous symbol
stream, crossing word boundaries, with ``W = cfg.bps_half_window`` (0 to 15). The window sums are
exact. They are differences of a running sum of the distances that is zero after reset and
advances on valid words only, so the words in flight at a reset never enter it, however short
the reset is. The estimate ``b_i`` is the test phase with the smallest sum, and ties go to the
smaller ``t``.

The test phases share no logic in the window, so each test phase of each polarization has its own
window module (``bmj_bps_window_phase``, 64 per channel). Its outputs are registers, and its inputs
are driven straight from the output registers of the distance units. Synthesis can therefore time
one window module alone and the rest of the phase search with the window modules as black boxes.

Unwrap and cycle slips
----------------------

The estimates are unwrapped into a quadrant ``q_i`` (0 to 3, quarter turns). For a valid symbol
the jump to the previous estimate, ``d = b_i - b_prev`` in steps of ``pi/64``, decides a quarter
turn:

* ``d < -16``: quadrant plus one, and the phase change is ``d + 32``,
* ``d > 16``: quadrant minus one, and the phase change is ``d - 32``,
* otherwise no quarter turn, and the phase change is ``d``.

The quadrant of a word is the quadrant carried from the previous word plus a parallel prefix sum,
modulo 4, of the quarter turns of its 64 symbols. A cycle slip is counted for every valid symbol
whose phase change, in the top-byte phase unit (``2 * |change|``, a quarter turn is 64), is larger
than ``cfg.bps_slip_threshold``. Ordinary drift across ``plus or minus pi/4`` leaves a small phase
change after the quarter turn and is not a slip. The default threshold of 28 counts changes of 15
or 16 steps (42 and 45 degrees), where the direction of the quarter turn is ambiguous.

``out_slips`` is delayed by the FEC framer latency behind its word, so it reaches the channel's
statistics in the clock that the word is at the soft-symbol ports. The counter then adds a word's
slips at the edge that samples the word there, as the interface specification requires.

Invalid words
-------------

The symbols of an invalid word are near zero, so their best test phase is arbitrary. The estimate
and the quadrant are therefore held through an invalid word. Every symbol of it takes the last
valid estimate, makes no quarter turn and counts no slip, and ``b_prev`` of the first valid
symbol after the gap is the last valid estimate before it. A gap leaves the quadrant unchanged.
After reset the held estimate and the quadrant are zero. The quarter turns and slips of the words
in flight at a reset are dropped, whatever the length of the reset.

Locked words
------------

The search of each polarization reads two fields of its own pilot description in every word, the
lock flag (``state`` LOCKED) and the change flag, which is set when the word's phase source in
the pilot unit differs from that of the word before.

A locked word takes no quarter turn, and the quadrant ``q_i`` of every one of its symbols is
zero, so the pilot phase fixes the absolute phase and the search acts as a fine stage on the few
degrees that the pilot phase leaves. The test phases, the window and the estimate are those of
section Window and estimate. This holds for a locked word whether it is valid or not, and the
quadrant carried into the word after it is zero.

``b_prev`` follows the estimates through locked words as through any other word. The first
unlocked word after a lock is therefore unwrapped from the last estimate of the lock and from
quadrant zero. Because the pilot unit turns the words after a lock loss by the last phase of the
lock, blind operation resumes from the phase at which the lock ended.

A valid word counts its slips only when it is not locked, its own change flag is clear, the
change flag of the next clock word (valid or not) is clear, and no word since the previous valid
word (the invalid words of a gap between them) had its change flag set. After a reset, the words
that entered since the reset ended take the place of that gap. No slip is therefore counted for a
word whose window or first jump spans a change of phase source. The window reaches only the clock
words on either side of the word, because ``W`` (at most 15) is smaller than the number of symbols
in a word, and an invalid word adds nothing to it. The first jump is taken from the last valid
estimate, which is carried across any gap. A locked word inside a gap needs no rule of its own. A
lock begins and ends with a change flag, on its first word and on the word after its last
(Pilot-aided carrier recovery unit, section Phase source and held phase), so a gap that holds a
locked word also holds a change flag, or the valid word after it is locked or has its change flag
set.

Output and gradient returns
---------------------------

The symbol is rotated by the search phase and the quadrant,
``out = round(y * exp(-j * (b_i * pi/64 + q_i * pi/2)))``, with round half up and saturation.

The gradient symbols of a word are the symbols ``16 g + side.grad_pos`` (``g`` = 0 to 3), where
``side.grad_pos`` is the word's place in the MIMO update period, so over a period of 16 words
they visit every symbol of the word once. At a reduced ``SYMBOLS`` they are
``g * T + (grad_pos mod T)`` with ``T = SYMBOLS / 4``. For each of them and each polarization
``p``, ``out_grad`` carries the decision of the output symbol (per component the nearest level
with its sign, at the symbol scale) and the total phase
``theta = in_phase[p] + b * 2^9 + q * 2^14``, modulo 2^16, which is the sum of the
frequency-offset, pilot and search phases. So ``out = in * exp(-j * (theta - in_phase[p]))``,
and in the MIMO frame the error ``d * exp(+j * theta) - y`` is small. ``out_grad.valid`` is
``out_side.valid``, and every field has the timing of the output word. With the pilot unit in
the channel the returns reach the MIMO ``LAT_GRAD_RET`` = 68 clocks after the symbols left it.

FEC output framer
=================

The ports of ``bmj_fec_framer`` are listed below.

==========================  =====  =========================  =========================================
Port                        Dir    Type                       Meaning
==========================  =====  =========================  =========================================
``clk``                     in     ``logic``                  Clock
``rst_n``                   in     ``logic``                  Channel reset, active low
``cfg``                     in     ``ch_cfg_t``               Reads ``fec_scale``
``in_x``, ``in_y``          in     ``cpx_t [63:0]``           Recovered symbols
``in_side``                 in     ``side_t``                 Sideband, only ``valid`` is used
``in_pilot_info``           in     ``pilot_info_t [1:0]``     Pilot description from the phase search
``out_x``, ``out_y``        out    ``soft_t [63:0]``          Soft symbols, I in the upper byte
``out_frame_valid``         out    ``logic``                  ``in_side.valid`` delayed by 3 clocks
``out_sats``                out    ``logic [8:0]``            Saturated components in the output word
``out_pilot_x``             out    ``logic [63:0]``           Pilot mask, X polarization
``out_pilot_y``             out    ``logic [63:0]``           Pilot mask, Y polarization
``out_pilot_start_x``       out    ``logic [63:0]``           Sequence-start mark, X polarization
``out_pilot_start_y``       out    ``logic [63:0]``           Sequence-start mark, Y polarization
``out_pilot_info``          out    ``pilot_info_t [1:0]``     ``in_pilot_info`` delayed by 3 clocks
==========================  =====  =========================  =========================================

Each component is ``soft = saturate8(floor(sym * fec_scale / 2^12 + 1/2))``, with ``fec_scale``
unsigned and the result limited to -128 to 127. This is a gain of ``fec_scale / 2^8`` applied to
``sym / 16``. ``out_sats`` counts the components of a valid word that were limited, and is zero for
an invalid word. All outputs are registered.

The default ``fec_scale`` is 96 (``0x60``). It puts the outer 16QAM level (3886) at 91 and the QPSK
level (2896) at 68. A component saturates above 5419 at the symbol scale, which is 4.2 standard
deviations of the noise beyond the outer level at Es/N0 = 18 dB.

The pilot masks and sequence-start marks are registered with the soft symbols of their word. They
are formed from the fields of each polarization's description with ``P = 16 * 2^spacing``, for
symbol ``i`` of the word:

* mask bit ``i`` is one when ``in_side.valid`` is high, ``state`` is LOCKED and
  ``i mod P = position``,
* start bit ``i`` is one when mask bit ``i`` is one and
  ``(index + (i - position) / P) mod 64 = 0``, which marks the pilot that carries symbol 0 of
  the tracked sequence.

Both are zero in every word whose valid mark is low or whose polarization is not locked, so the
FEC can skip the pilots and find the start of the pilot frame from the output alone. The framer
also registers ``in_pilot_info`` with the word as ``out_pilot_info``, from which the channel takes
the pilot status, the pilot statistics and the pilot events at the edge that samples the word at
the soft-symbol ports. ``out_frame_valid``, ``out_sats``, the masks, the marks and
``out_pilot_info`` are reset by ``rst_n``, so all of them stay zero until the first word after a
reset reaches the outputs, 3 clocks after the reset ends. The soft symbols are not reset.

Vectoring CORDIC
================

``bmj_cordic_vec`` takes the angle of a complex value for the frequency-offset unit, the
timing-error detector and the dispersion estimator. A value with a negative real part is negated
first and its angle starts at a half turn. Micro-rotation ``i`` then turns the vector toward the
positive real axis by ``atan(2^-i)``, in the direction given by the sign of the imaginary part,
and adds or subtracts that angle. The angles come from one table in ``bmj_pkg``
(``ATAN_TURNS``, turns scaled by 2^24), rounded half up to the fraction of the angle register.
The angle register has ``ANGLE_GUARD_W`` bits below the output and starts at half an output LSB,
so the output, which is the top ``ANGLE_W`` bits, is rounded half up. The angle is modulo one
turn. The latency is ``1 + ceil(ITERATIONS / ROTATIONS_PER_STAGE)`` clocks, and ``out_valid`` is
``in_valid`` delayed by that much.

The ports of ``bmj_cordic_vec`` are listed below.

=============  =====  ================================  =============================================
Port           Dir    Type                              Meaning
=============  =====  ================================  =============================================
``clk``        in     ``logic``                         Clock
``rst_n``      in     ``logic``                         Reset, active low
``in_valid``   in     ``logic``                         Input valid
``in_re``      in     ``logic signed [IN_W-1:0]``       Real part of the input
``in_im``      in     ``logic signed [IN_W-1:0]``       Imaginary part of the input
``out_valid``  out    ``logic``                         ``in_valid`` delayed by the latency
``out_angle``  out    ``logic [ANGLE_W-1:0]``           Angle of the input, one turn is ``2^ANGLE_W``
=============  =====  ================================  =============================================

The following table lists the parameters and the values of the three users.

=======================  ===========================================  =========  ==========  =========
Parameter                Meaning                                      FOE        Timing      Estimator
=======================  ===========================================  =========  ==========  =========
``IN_W``                 Input width, signed                          27         56, 58      36
``ANGLE_W``              Output width, one turn is ``2^ANGLE_W``      24         16          16
``ITERATIONS``           Micro-rotations                              22         17          18
``GUARD_W``              Fraction bits added below the input          2          0           0
``ANGLE_GUARD_W``        Angle bits below the output                  0          4           4
``ROTATIONS_PER_STAGE``  Micro-rotations between registers            1          1           1
Latency                  Clocks from ``in_valid`` to ``out_valid``    23         18          19
=======================  ===========================================  =========  ==========  =========

The angle error stays within the sum of the last residual angle ``atan(2^-(ITERATIONS-1))``, a
truncation term of ``ITERATIONS * 2 * sqrt(2) * 2^-GUARD_W`` input LSB over the input magnitude,
half an angle-register LSB per table entry, and the output rounding. Small inputs therefore lose
accuracy, because the shifts truncate. The timing detector's input is its whole average, 56 bits
in the small build and 58 in the large build. One micro-rotation per register is needed at
333.33 MHz on ASAP7, because a second one waits for the sign of the first.

Verification
============

The unit tests drive vector files through Verilator testbenches and compare the outputs with NumPy
models written from this section, and the CORDIC with NumPy's exact angle. They run with
``dv/unit/carrier/run.sh BUILD`` on fixed seeds and exit non-zero on any failure. ``make
unit-carrier`` runs them as part of ``make test``, and ``make carrier-quarter-step`` runs the case
of the known issues that expects a slip at a quarter-turn step, which fails. The following
table lists what they check.

=====================  ====================================================================
Test                   Checks
=====================  ====================================================================
Frequency capture      QPSK and 16QAM at 0, plus or minus 1 GHz and plus or minus 2 GHz,
                       and 2.5 GHz. Step status against the model estimate (0.02 degrees per
                       symbol) and against the applied offset (0.3 degrees per symbol).
                       Symbol and word phases against the step rule and the update timing.
                       Derotation of every symbol against ``out_phase`` (3 LSB). Slope and
                       spread of the applied carrier minus the removed phase.
Frequency control      Update every word (``foe_avg_log2`` 0), ``foe_en`` low from reset
                       (data unchanged), ``foe_en`` dropped in mid-run (step frozen).
Phase noise            QPSK at 12 dB and 16QAM at 20 dB with laser phase noise and drift
                       across several quadrants, W of 7 and 15. Removed phase of every symbol
                       against the model within 1.6 test steps for 99.5% of symbols and no
                       symbol a quadrant away. Slip count equal to the model's, which is zero.
Forced slip            16QAM carrier step of 50 degrees on X. Exactly one slip, and the
                       removed phase ends a quarter turn from the carrier.
Slip timing            In every phase-search case, the slips of each word against the
                       model's slips of that word, on the output line ``LAT_BPS + LAT_FEC``
                       after the word entered, and none on an earlier line.
Quarter-turn step      QPSK carrier step of 90 degrees on X. No slip in model or unit.
Invalid words          Near-zero invalid words at 0 degrees. No phase jump and no slip across
                       the gap, in the model and the unit.
Pilot lock             16QAM at 24 dB, each polarization locked for a span with a pilot
                       phase of its own, carrier steps before, inside and after the locks,
                       change flags next to some of them and an invalid word in the locks.
                       The stimulus must also tell the lock rules from a kept quadrant, an
                       estimate restarted at zero and ignored change flags.
Change next to a gap   16QAM at 24 dB, W of 7, slip threshold 16, gaps of 1 and 3 invalid
                       words. The pilot phase of one polarization turns by 36 degrees at a
                       change flag in the last valid word before the gap, in its first,
                       middle or last invalid word, or in the first valid word after it, on
                       X and on Y, and with the lock held up to the gap. No slip at any of
                       these, while the model with the flags of the gap left out counts one
                       at every flag in a gap. A carrier step with no flag nearby after
                       every turn, at two gaps and inside the last valid word before a gap
                       counts a slip, except in a word followed by a flag.
Short resets           Random symbols at 16 symbols and 32 test phases, through a first reset
                       of one clock from random state and resets of 1 to 15 clocks in
                       traffic. From each release on, the sideband and slips of every line
                       and the data of every valid line equal those of a second unit whose
                       16-clock reset ends at the same edge.
Gradient returns       Decisions equal the nearest level of the output symbol, ``theta``
                       rotates the input into the output symbol of the same clock, ``theta``
                       against the model, and the MIMO-frame error is small with ``+theta``.
FEC framer             16QAM at 18 dB with the default scale, full-range symbols with random
                       scales, ties at half an LSB. Every soft value and saturation count
                       exactly, frame valid timing.
Latency                Every sideband field of every word at exactly the unit latency.
CORDIC                 The settings of the three users, and the frequency-offset widths
                       with four angle guard bits and no input guard bits, on 4,000 random
                       inputs over all magnitudes and 12 corner values. Every angle within
                       the error bound of the vectoring CORDIC section, and ``out_valid``
                       at exactly the latency.
=====================  ====================================================================

The bound checkers of the three units assert the sideband latency, the gradient-return timing,
that slips and saturations are counted only in valid words and their bounds, and that a low
``foe_en`` holds ``out_step``. For pilot mode the phase search's checker asserts the delay of the
pilot description, that every symbol of a locked word has quadrant zero, and that no slip is
counted in a word that section Locked words excludes. The framer's checker asserts the delay of
the pilot description, that the masks and marks are zero unless the word is valid and its
polarization locked, that they equal the pilot grid of the description otherwise, and that at most
one start mark is set, on a pilot. They run in the unit tests.

The two pilot cases of the phase search drive pilot descriptions and a pilot phase of each
polarization, and the other vector cases leave the descriptions at zero. Every vector case of
the phase search drives random gradient positions. The short-reset test drives random pilot
descriptions and compares its two units with each other, not with a model.

Apart from the short-reset test of the phase search (``tb_carrier_bps_reset.sv``, two seeds),
the unit tests hold reset for 10 clocks, fewer than the latencies of the frequency-offset unit
and the phase search. The frequency-offset test therefore accepts unknown data on an output word
only while its valid mark is low and only in the first ``LAT_FOE`` output lines after reset, and
it requires a known sideband and step on every line. Verilator runs two-state, so unknown data
can appear only when the same test runs on the netlist in the second simulator (``make gls``).
The phase search has no netlist run.

The FEC framer has a reset test of its own (``tb_carrier_fec_reset.sv``). ``make unit-carrier``
runs it on three seeds from random initial state, and ``make gls`` runs it on the netlist from
unknown state. The reset is pulsed 12 times, for 1 to 8 clocks, while the configuration, the
sideband and the symbols take new random values on every clock, reset included. Every pulse after
the first asserts in traffic, with a valid word in each stage of the unit, and the word in the
first clock after each release is valid. The expected values come from the testbench's own model
of the section FEC output framer. On every clock, in reset too, ``out_frame_valid`` must equal
``in_side.valid`` of 3 clocks earlier, or be low where that word was sampled in reset, and
``out_sats`` must equal the model's count for that word, which is zero for an invalid word. Every
soft symbol of a valid word must equal the rounding rule with the ``fec_scale`` of the word's own
clock. The test also fails unless all 12 first words after a release were compared, three valid
words were in flight at each reset after the first, and both saturated and rounded components
were compared.

Known limitations
=================

A carrier step of exactly a quarter turn cannot be seen by a blind search over a four-fold
symmetric constellation. The recovered phase ends a quarter turn from the data and no slip is
counted. Slips are counted only when the estimate itself jumps by nearly ``pi/4``. With QPSK and
a long window the estimate moves through a large step gradually, so such a step can also pass
without a count.

The fourth-power estimate of 16QAM carries strong pattern noise. With the pairs used here a
period of 2^12 words is needed for an error of about 0.2 degrees per symbol at Es/N0 = 20 dB.
QPSK reaches that with 2^8 words at 16 dB.
