=========================
Bermejo-CDE design review
=========================

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had no part in it, and a second set of
cases was found later by reading the plan against the requirements. A code review of the landed
design found a third set. Each finding below was fixed in the plan or in the design, and each
names the checks that cover it, by the names that the summary of ``make ci`` prints. Checks
outside CI are named as follows. ``est-trials`` is the 200-trial run of ``make trials`` in each
build, ``top-latency_large`` is a run of ``make test-large``, ``random_large`` is a run of
``make tb-test-large``, ``unit-est-large`` is ``make test-est-large`` and ``loops_reset`` is
``make tb-test-loops``. The scenarios ``qpsk_fo_0``, ``qpsk_fo_p1``, ``qpsk_fo_m1``,
``qpsk_fo_p2``, ``disp_max_pos`` and ``timing_drift_neg`` run under ``make test-long-extra``.
``carrier-quarter-step`` and ``cd-band`` are listed known issues. C10 is covered by lint runs
made once by hand, which no make target repeats.

The following table lists the findings of the first review.

=====  ==============================================================  ========  ====================================================  ==============================================
ID     Failing case                                                    Severity  Fix                                                   Covered by
=====  ==============================================================  ========  ====================================================  ==============================================
R1     The timing detector sits before the Farrow, and an               High      The averaged detector angle is the timing phase.     ``unit-front`` ted closed loop (tau settles, the
       integral-only synthesizer word closed the only loop. Two                   The Farrow applies its negative feed-forward, and a  word stays unsaturated) and farrow clamp flag
       integrators and no zero leave the loop unstable, so the delay              proportional-integral filter drives the synthesizer  and word count; ``top-small`` (stats) clamp
       ends at its clamp under clock drift.                                       word as a type-2 loop.                               counter; ``top-timing_drift`` and
                                                                                                                                       ``top-timing_drift_neg`` (word and ``TED_TAU``
                                                                                                                                       within the specification's limits, which a loop
                                                                                                                                       without its integral fails); ``loops_reset``
                                                                                                                                       timing lock
R2     One derotation phase for all 64 symbols of a word is off by     High      Symbol ``i`` gets the word phase plus ``i`` times     ``unit-carrier`` capture at 0, ±1, ±2 GHz; ``top-qpsk_fo_*``, ``top-qam16_fo_p2``
       thousands of degrees at 2 GHz.                                             the step, the same for both polarizations.
R3     A DD error of ``d*exp(-j*theta) - y`` drives the taps to zero    High      The DD error is ``d*exp(+j*theta) - y`` with theta    ``unit-mimo`` forced DD with a fixed phase; ``top-qam16_fo_p2``, ``top-qpsk_fo_p2``
       under a phase offset.                                                      defined once in the package.
R4     A second-order accumulator cannot step through the digit-        High      The estimator forms each lane's phase from a bin      ``unit-est`` coefficient check; ``est-trials``  
       ordered bins of the estimator, so the trial phases scramble.               index table and pipelined multiplies.
R5     A bank select attached at the framer let a second APPLY          High      The multiplier, the only reader, swaps at its own    ``unit-cd`` APPLY pairs one clock apart at every
       rewrite a bank that blocks in flight still needed.                         block boundary. An APPLY during generation restarts  block phase; ``formal`` (cd, cd_swap);
                                                                                  it, and one while a bank waits is held until the     ``top-small`` (apply_blocks) every multiplier
                                                                                  swap.                                                block against the coefficient model;
                                                                                                                                       ``top-small`` (random_a), ``top-small``
                                                                                                                                       (random_b) APPLY storms under the bound bank
                                                                                                                                       assertions
R6     Commands to a channel in reset completed OK and were lost.       High      Commands and status reads of a channel in reset      ``unit-regs`` every command bit in reset and
                                                                                  complete with an error, decided from the channel's   each command in the first clock after it;
                                                                                  synchronized reset.                                  ``top-small`` (channel_reset_a),
                                                                                                                                       ``top-small`` (channel_reset_b), ``top-small``
                                                                                                                                       (apply_blocks) SWEEP_START
R7     A shadow write after COMMIT and before the boundary slipped     Medium    COMMIT copies the shadows into a pending set, and a   ``unit-regs`` COMMIT at every block phase;
       into the committed set in the large build.                                 second COMMIT waits with ``pready`` low.             ``random_large`` (``make tb-test-large``)
R8     A frequency offset biased the estimator's cost minimum.          High      The trial filters are centred on the power-spectrum   ``est-trials`` (offsets to ±2 GHz)          
                                                                                  centroid.
R9     The estimator's blocks did not overlap, so half the snapshot    Medium    Blocks overlap by 50%.                                ``unit-est`` trial costs against the model and
       never reached the cost.                                                                                                         sweep clocks; ``unit-est-large`` sweep clocks;
                                                                                                                                       ``est-trials``
R10    Every unwrap correction was counted as a cycle slip.             Medium    A slip is an unwrap on a jump above a threshold.     ``unit-carrier`` 50 degree step and phase noise;
                                                                                                                                       ``top-phase_noise``; ``top-small``
                                                                                                                                       (slip_pattern); ``carrier-quarter-step`` (known
                                                                                                                                       issue)
R11    A joint X/Y phase search could start DD with 45 degrees          Medium    Each polarization has its own phase search.          ``unit-carrier`` forced_slip (a step on X
       between the polarizations.                                                                                                      alone); ``top-qam16_xy_phase`` (Y output 40
                                                                                                                                       degrees from X at the start of DD in the model,
                                                                                                                                       penalty within 0.3 dB); ``top-qam16_cd``,
                                                                                                                                       ``top-adc_impair``
=====  ==============================================================  ========  ====================================================  ==============================================

The following table lists the cases of the second review.

=====  ==============================================================  ========  ====================================================  ==============================================
ID     Failing case                                                    Severity  Fix                                                   Covered by
=====  ==============================================================  ========  ====================================================  ==============================================
S1     A channel reset pin that cleared the channel's request flops    High      The pin is synchronized on both edges, and the        ``top-small`` (channel_reset_a), ``top-small`` (channel_reset_b); ``unit-est`` reset while all channels request; ``unit-est-grant`` four channels requesting while one resets
       asynchronously fed untimed edges into shared logic, and the               channel's reset comes from one flop, which every
       error response was decided from the same raw pin.                         shared decision uses.
S2     One invalid word in the phase search's window made the best     High      Invalid symbols are left out of the window sums.      ``unit-carrier`` invalid-word gap case
       test phase arbitrary, and the unwrap could turn the noise into             Phase and quadrant are held through a gap and the
       a quarter-turn that stayed.                                                first good estimate is unwrapped against the last
                                                                                  good one.
S3     A completed COMMIT could be lost when the channel was reset     Medium    The pending set moves into the active set as the      ``unit-regs`` COMMIT pending at channel reset
       before the block boundary.                                                 channel enters reset. Only the global reset clears
                                                                                  it.
S4     Latency and conservation checked on the valid marks alone       Medium    A pattern scenario with zero dispersion and frozen    ``top-small`` (pattern) at the soft-symbol ports, across swaps
       would pass a datapath that delivers data one clock late.                   loops requires each word's pattern at the output    
                                                                                  at exactly the latency, with no lag search.
=====  ==============================================================  ========  ====================================================  ==============================================

The following table lists the findings of the code review.

=====  ==============================================================  ========  ====================================================  ==============================================
ID     Failing case                                                    Severity  Fix                                                   Covered by
=====  ==============================================================  ========  ====================================================  ==============================================
C1     The coefficient's group delay grew out to the Nyquist bin, so   Medium    A programmable band edge (``CD_BAND``, reset 0.3008   ``unit-cd`` band edge banks; ``cd-band`` (known issue in the small build); ``top-qam16_cd``; ``est-trials``
       at the range ends a tone at 0.3 of the sample rate round-                  of the sample rate) folds the phase past the edge,
       tripped at 27.5 dB (small) and 33.4 dB (large).                            so the group delay falls back and the gain stays 1.
C2     Eight words of MIMO input delay only filled a latency budget,   Low       The pad is removed. The latency falls by 8 clocks     ``unit-mimo``; ``top-small`` (latency); ``top-latency_large``
       about 65,000 flip-flops per channel.                                       to 107 (small) and 123 (large).
C3     The RAM wrappers' read-valid flop had no reset, and every       Medium    Control flops take the reset, and the output hold     ``unit-ram`` reset from a random state and hold-off cases
       wrapper kept a hold register that the MIMO delay never needs.              is a parameter, off for the MIMO gradient delay.
C4     Three CORDIC vectoring units implemented one algorithm in       Low       One pipelined module serves the timing detector,      ``unit-carrier`` CORDIC part; ``unit-front``; ``unit-est``
       three styles.                                                              the frequency estimator and the estimator.
C5     The slip counter led the soft-symbol port by three clocks, so   Medium    A word's slips are counted at the edge that samples   ``unit-carrier`` slips per output line; ``top-phase_step``, ``top-phase_noise`` windows
       a scenario window counted the wrong words.                                 it at the ports.
C6     Mutant M16 survived, and the mutant runner counted any failing  Medium    Each test has a passing clean run of the same tree    ``mutants``; M16 killed by the gain-hold assertion
       test as a kill.                                                            first, and a kill needs it and a failed testbench     of ``unit-front``
                                                                                  check. M16
                                                                                  changes only words marked invalid, and a sequential
                                                                                  proof shows it equal on valid words.
C7     The loop gains' reset values were never exercised, because      Low       The interface specification states the lock time of   ``loops_reset`` (``make tb-test-loops``, outside
       every scenario programs faster gains.                                      every loop at its reset gains for a stated           CI)
                                                                                  stimulus. A scenario leaves every gain and step at
                                                                                  its reset value and checks each loop against its
                                                                                  time.
C8     At fewer than 128 samples per clock, a deskew of 16 samples or  Low       The deskew keeps as many previous words as a delay    ``unit-front`` part ``adc16``
       more read below the start of its two-word window (16 samples,              of 127 samples needs. The shipped builds keep one
       deskew 20: word 2 began at sample 44, not 12).                             word, as before.
C9     The vectoring CORDIC scaled its angle table down only, so an    Low       The table is scaled up for a wider angle, and         ``unit-carrier`` CORDIC part, 28-bit angle user
       angle wider than the table's 24 bits came out 2^4 too small,               elaboration stops past the table's length.
       and more iterations than the table holds read past it.
C10    The phase search's minimum search covered 32 test phases, its   Low       Elaboration stops outside the supported sizes (test   Verilator lint runs at unsupported sizes, once,
       unwrap 64 and its window 16 to 64 symbols, with no check at                phases a power of two to 32, window 16 to 64          outside CI
       other sizes.                                                               symbols).
C11    The requirement that no channel waits for more than three       Medium    The scheduler proof runs with four channels and       ``formal`` (est prove4, cover4);
       other sweeps is the large build's, with four channels, but it              states round-robin order, and the bound checker       ``unit-est-grant`` three rounds of four channels
       was proved at two and three channels and simulated at two.                 asserts the order. A four-channel unit test of the    requesting together with a waiting, the granted
       ``sweep_all_large`` had never run.                                         estimator in CI checks every grant and wait against   and the next channel reset; ``sweep_all_large``
                                                                                  a reference of the rule. The scheduler needed no      not run
                                                                                  change.
C12    The register block formed ``pready`` as the synchronized reset  Low       The reset synchronizer has a second last stage, kept  ``unit-regs`` structural check that no gate path
       AND no held COMMIT, so the reset net fed a port through a gate             apart in synthesis, whose only load is ``pready``.    leads from the reset to ``pready``, which failed
       against the house rule that a reset reaches reset pins only.               It rises at the same edge, so the port's behaviour    before the fix; bound assertion that the copy
                                                                                  is unchanged.                                         equals the reset; ``top-small`` (gaps,
                                                                                                                                        global_reset)
C13    The netlist reset checks of the FEC framer, the overlap-save    Medium    The reset check drives random inputs and marks        ``make gls-units`` (all 27 rows pass, the phase
       framer and discard and the Farrow passed with no reset at all,             through twelve reset pulses and compares each         search's two in a run of their own); ``make
       because inputs held at zero flush their control pipelines.                 unit's valid and first marks with its delayed         gls-planted`` R1 to R5, a missing reset planted
                                                                                  inputs.                                               in each of the four units, caught, and passed by
                                                                                                                                        the earlier check
=====  ==============================================================  ========  ====================================================  ==============================================

Backpropagation review
======================

Single-step backpropagation was reviewed before its design work in the same way as the plan, by a
reviewer who had no part in it. The following table lists the findings. Each names the checks
that cover it as the summary of ``make ci`` prints them, ``top-small`` with the test of the small
list in parentheses.

=====  ==============================================================  ========  ====================================================  ==============================================
ID     Failing case                                                    Severity  Fix                                                   Covered by
=====  ==============================================================  ========  ====================================================  ==============================================
B1     16QAM in decision-directed mode with a mean nonlinear phase of  High      The phase is ``xi * (q - qbar)``, with ``qbar`` a     ``top-dbp_xi_step`` (enabled at word 3200,
       0.4 rad, and xi scaled by four in one COMMIT: the mean phase              slow mean of ``q`` over valid words, cleared by the   ``XI`` scaled by four at word 4400, in
       steps by 69 degrees and the phase search settles a quarter                channel reset, in the unit and in the model.          decision-directed mode: every word conserved
       turn off with no slip counted.                                                                                                  at ``L``, zero slips in the windows after the
                                                                                                                                       change, penalty within 0.3 dB, quadrant held);
                                                                                                                                       its mean phase moves too little to catch a
                                                                                                                                       unit without the mean, which the probe's
                                                                                                                                       ``QBAR`` catches in every top-level test
                                                                                                                                       (planted fault P26 in ``top-small`` (dbp))
B2     On a weak link a design whose ``xi`` never reaches the unit     High      The nonlinear scenario gains at least 1 dB in the     ``top-dbp_nl`` (model gain at least 1 dB,
       passes a gain check of the model's gain less 0.3 dB, and the              model, and a probe checks the unit's output on every  design gain within 0.3 dB of it); the
       unit test never sees the top-level wiring.                                valid word at the top level.                          backpropagation probe and settings check in
                                                                                                                                       every test of ``top-small``; planted faults
                                                                                                                                       P23 and P24
B3     Split-step propagation of the whole record over 37 spans takes  Medium    One periodic pattern of 2^16 symbols is propagated,   ``top-dbp_nl`` and ``top-dbp_xi_step``
       about 30 minutes per seed, and the step-halving check triples             repeated to length, and the receiver's impairments    generate their links in about 30 s each; the
       it.                                                                       are added after it.                                   step-halving check is ``make
                                                                                                                                       model-step-check`` (scenario format document,
                                                                                                                                       section Fiber link)
B4     Comparing the existing tests' soft symbols with those of the    Medium    The existing tests run against their model            Every test of ``top-small`` and the long
       old design fails a correct design, because 14 more words in               expectations at the new latency, and bypass is        scenarios at ``L`` = 121; ``formal`` (dbp),
       flight change what a channel reset or MIMO_REINIT meets.                  checked bit for bit.                                  the disabled unit an exact delay; the probe's
                                                                                                                                       bit-for-bit check with ``EN`` clear on every
                                                                                                                                       word of every top-level test
B5     The saturation event has no interrupt bit, because              Medium    A second interrupt status and enable pair, ``irq``    ``unit-regs`` and ``regs-header`` for the
       ``IRQ_STATUS`` and ``IRQ_ENABLE`` are full.                               the OR of both, and a counter per channel.            pair; ``top-small`` (dbp): ``DBP_SATS``
                                                                                                                                       against the probe's events, the bit set only
                                                                                                                                       with the unit on, ``irq`` with and without
                                                                                                                                       ``IRQ2_ENABLE``, no event from a channel in
                                                                                                                                       reset
=====  ==============================================================  ========  ====================================================  ==============================================

Pilot review
============

Pilot-aided carrier recovery was reviewed before its design work in the same way as the plan, by
a reviewer who had no part in it, with the requirements and the whole plan. The following table
lists the findings. Rows P6 to P9 were found after the review, while the floating-point model and
the unit's reference model were written from the specification, and rows P1, P2 and P5 were
extended then. The names are those under which the test plan lists the checks, ``top-small``
with the test of the small list in parentheses and ``top-`` with a model scenario of
``make test-long-pilot``, which runs outside CI. Every check that the table names has run on the
design and passed, and the planted fault of row P1 was caught.
``top-pilot_p64`` runs QPSK at ``P`` = 64, not shaped 16QAM.

=====  ==============================================================  ========  ====================================================  ==============================================
ID     Failing case                                                    Severity  Fix                                                   Covered by
=====  ==============================================================  ========  ====================================================  ==============================================
P1     PS-16QAM at 3.2 bits, ``P`` = 32, a residual offset of 426 MHz  High      A ring-select mode of the frequency-offset unit       ``top-ps_pilot_fo_p2`` and
       left by the blind fourth-power estimate. The pilot phase                  takes only inner-ring and corner symbols, with the    ``top-ps_pilot_fo_m2`` (±2 GHz, pilot mode
       advances 230 degrees per pilot, which wraps to -130, so the               inner fourth powers shifted up. The leave-one-out     enabled under the conditions of use, penalty
       data between pilots drift by up to 180 degrees while every                pilot errors reach a residual of ``Rs/(2K)``, with    against the model, ``FOE_STEP`` residual
       pilot is still estimated right and the unit stays locked.                 ``K = max(M + 1, 2) P``, and fail every pilot beyond  against the averaging table);
                                                                                 it. The unit is specified for ``Rs/(4K)``, and the    ``top-ps_pilot_p64``; ``unit-pilot`` ramps at
                                                                                 averaging table gives the ``AVG_LOG2`` that keeps     0.9 and 1.1 of the reach and the step test
                                                                                 the residual there. The reset ``M`` is 1. The 3 pi/4  next to invalid words; ``unit-carrier`` ring
                                                                                 step test acts alone only where the quadrant test     select; planted fault P28 with ring select
                                                                                 takes no part.                                        off, caught by ``unit-carrier`` (``make plants``)
P2     With ``M`` = 0 a pilot derotated by its own phase always lands  High      Pilot errors use estimates that leave the pilot out,  ``top-pilot_seq_change`` (``M`` = 0,
       on its point. Pilot mode on a link without pilots locks on a              the window sum without it or, at ``M`` = 0, the mean  the transmitter changes its sequence: loss
       noise peak, never loses lock and turns every symbol by a                  of its neighbours' phases. A candidate is verified    counted, event, new lock);
       random phase while the phase search's unwrap is off.                      only if it exceeds five times the mean of its dwell.  ``top-pilot_no_pilots`` (never verifies,
                                                                                 ``THRESHOLD`` is 0 to 15, and a frame of a false      ``LOCK_LOSSES`` zero, symbols as the blind
                                                                                 candidate had 48 errors on average and never fewer    receiver's); ``unit-pilot`` error tests at
                                                                                 than 31 in the model.                                 ``M`` = 0, the peak test at its boundary,
                                                                                                                                       ``THRESHOLD`` 15 with pilots that stop under a
                                                                                                                                       lock and before a verify frame
P3     Small build, ``P`` = 16, ``M`` = 7, locked, and a COMMIT        Medium    Settings take effect where the words leave the unit,  ``top-small`` (pilot_commit): pilot
       tagged at word B. Words B-2 and B-1 need phases from pilots in            and the front end takes the pilots of word ``u``      COMMITs at every block phase under traffic,
       words B and B+1, which the new settings read on another grid              with the settings of word ``u - 2``, so the pilots    the soft symbols and pilot masks of the two
       or not at all, so up to 128 symbols per polarization leave                that serve earlier words are read on the old grid.    words before each COMMIT against the model, no
       mis-rotated and masked as pilots.                                         Any change restarts acquisition. ``M`` is clamped to  lost word, ``L`` unchanged; ``unit-pilot``
                                                                                 ``128/P - 1`` at the register write and reads back,   settings changes, a spacing code of 3 and an
                                                                                 and the unit applies the same clamp to its input.     unclamped ``M`` at the input; ``unit-regs``
                                                                                                                                       clamp and read-back
P4     Fixed gradient positions 0, 16, 32 and 48 with pilots at a      Low       The gradient symbols advance one position per word,   ``top-ps_pilot_p16`` (pilots at
       position that is a multiple of 16 make pilots half (``P`` =               the CMA radius is a register tabled per shaping and   position 0, ``P`` = 16, penalty against the
       32) or all (``P`` = 16) of the gradient symbols. CMA settles              ``P``, and the update delay of 84 clocks and the      model); ``unit-mimo`` at the new positions and
       3.0 or 3.5 dB low and the radius-directed mode puts the                   reinit landing are stated. Every existing scenario    delay; every test of ``top-small`` and the
       corners on the middle ring. The update delay and the                      runs again against the model.                         long scenarios against the model;
       MIMO_REINIT landing also grow, which the plan had not said.                                                                     ``top-small`` (gaps) MIMO_REINIT landing at 84
                                                                                                                                       clocks
P5     At a lock loss the pilot phase fell to zero and the blind       Low       After a loss the unit holds its last phase until the  ``top-pilot_seq_change``
       search restarted from its fine estimate, a jump of up to 45               next lock. The phase search counts no slip in a       (``out_phase`` continuous at the loss,
       degrees that counted a false slip for 1 in 8 carrier phases               locked word or where the word or the next one         ``CYCLE_SLIPS`` zero from the change to the
       and then ran in an arbitrary quadrant during the rescan.                  changes phase source. When the pilots change under a  new lock, the transmitted phase in every
                                                                                 lock, the held phase comes from pilots that no        locked word before the change and from the new
                                                                                 longer match, so from the change to the new lock the  lock on, no phase check between them);
                                                                                 soft symbols carry no absolute phase, which the loss  ``unit-pilot`` held angle; ``unit-carrier``
                                                                                 event marks.                                          slips around lock changes
P6     +2 GHz, ``P`` = 32, pilot mode on from word 0. +2 GHz is        High      Pilot mode is enabled only once the equalizer is      ``model-test`` (``test_pilot_alias_lock``, the
       exactly ``3 Rs/32``, so before the frequency estimator's first            decision directed and the frequency estimator has     lock on still pilots at +2 GHz);        
       estimate the pilots show no rotation, and the unit verifies               since averaged a whole period with the settings of    ``top-ps_pilot_fo_p2`` and
       and locks while the data spin, as the model's self-test shows.            the averaging table, and on a shaped link only after  ``top-ps_pilot_fo_m2`` (pilot mode enabled
       The frequency estimate is also off by up to 3.3 GHz in the                a uniform start. A channel reset keeps ``EN``, so     under these conditions, lock at the
       model before the equalizer is decision directed.                          software clears it first.                             acquisition word, penalty against the model)
P7     The two polarizations share one ``out_phase`` (``theta_t        High      ``out_phase`` of the pilot unit and ``in_phase`` of   ``unit-pilot`` ``out_phase`` of both
       [63:0]``), but their pilot phases differ, so the total phase              the phase search become ``theta_t [1:0][63:0]``, and  polarizations bit for bit; ``unit-carrier``
       that the phase search returns to the equalizer is wrong for               each polarization's total phase uses its own half.    returns with a different phase on each
       one of them.                                                                                                                    polarization; ``top-ps_pilot_p16``
P8     At ``P`` = 16 the correlator update adds five 26-bit operands   Medium    The CORDIC takes two micro-rotations per stage,       Synthesis of ``bmj_pilot`` at the
       in one stage, and one stage holds the hold of empty windows,              which frees five of the 24 clocks. The scan sums a    slow corner with no negative slack (``make
       the step test and the ``M`` = 0 quadrant test, more than two              word's terms before the update, and the pilot tests   synth``); ``unit-pilot`` bit for bit, which
       adder levels at 333 MHz.                                                  spread over stages 11 to 13, so every stage holds     the new stages do not change
                                                                                 one multiply or two adder levels with ``LAT_PILOT``
                                                                                 unchanged.
P9     Shaped 16QAM at 3.2 bits with a random rotation (seed 2101, a   High      A shaped signal is close to Gaussian, so blind CMA    ``model-test``
       Jones matrix that splits the power 44/56). CMA does not                   is not specified for it. A shaped link starts with    (``test_pilot_shaped_uniform_start``, a
       separate the polarizations, while the same rotation converges             uniform 16QAM and shapes its symbols once the         uniform start on that rotation);        
       with uniform 16QAM. In the model 3 of 8 random rotations fail             equalizer is decision directed. An equalizer start    ``top-ps_pilot_rot`` (random rotation, uniform
       at 3.2 bits and none with uniform symbols.                                aided by the pilots is later work.                    start, penalty against the model)
=====  ==============================================================  ========  ====================================================  ==============================================

The reviewer found these to hold: the latency totals of 145 and 161 clocks and the budget of 24
clocks, the look-ahead of two words for pilots at either edge of a word and a frame start in
mid-word, the scan time of ``D * P^2`` words, correlators of adders only, the return of 68 clocks
and the larger gradient delay, the stability of decision-directed updates at the longer delay,
the phase convention and the sum of three phases, exchanged outputs with separate positions, and
pilot counters that advance on invalid words.

Pilot code review
=================

The pilot unit, its wiring into the channel and the known issues were reviewed once the unit had
passed its tests at unit and top level. The following table lists the findings. The checks are
named as in the table above.

=====  ==============================================================  ========  ====================================================  ==============================================
ID     Failing case                                                    Severity  Fix                                                   Covered by
=====  ==============================================================  ========  ====================================================  ==============================================
C14    Synthesis of the whole pilot unit missed its estimate by 6 ps   Medium    The tracking has a CORDIC of its own, which           ``make synth`` (``pilot``, ``pilot_track``);
       on a tracking CORDIC stage that holds two micro-rotations, and            registers both results of a stage's second micro-     ``make gls-units`` (``pilot``); ``unit-pilot``
       the row failed its recovery check by 5,720 ps on 6,629 reset              rotation and decides the next direction a stage
       pins that synthesis drives through two inverters.                         earlier. A synthesis row is decided on its data
                                                                                 pins, with recovery and removal reported beside,
                                                                                 and layout keeps both checks. The sideband delay
                                                                                 resets only valid and first, and the description
                                                                                 delay only the state and the change and loss flags.
C15    The data and phase delay shifted 18 words of 5,120 bits, some   Medium    The delay is a circular buffer in 80 register files   ``unit-pilot``; ``make synth`` (``pilot_rest``);
       92,000 flip-flops per channel, on every clock.                            behind the RAM wrapper, one row written a clock and   ``formal`` (pilot_delay); ``make pnr``
                                                                                 read through a register, with the same latency.       (``pilot_rest_glue``)
C16    Five array reads of the tracking's running sums, pilots and     Low       The lines read from stacks padded with one entry for  ``make synth`` (``pilot_track``, no read past an
       window phases could pass an array end, where simulation gives             every value of the lane count.                        array end); ``unit-pilot``
       an unknown value and a netlist any value.
C17    A change of phase source inside a gap of invalid words let the  Medium    A change flag seen on an invalid word is kept until   ``unit-carrier`` (``pilot_change_gap``, a
       first valid word after the gap count slips, because its first             the next valid word, which then counts no slip.       change before, inside and after gaps of one
       jump is taken from the last valid estimate before the gap.                                                                      and three words); the bound checker's slip rule
C18    The pilot scenarios at ``P`` = 64 and ``M`` = 0, with pilots    Low       Three scenarios and three cover bins were added.      ``top-pilot_p64_m0``, ``top-pilot_word_edges``
       at the first and last symbol of a word, and across a channel                                                                    (an unchanged COMMIT under a lock),
       reset under a lock did not run, and no test checked that a                                                                      ``top-pilot_reset``; ``make tb-cover-pilot``
       COMMIT of unchanged settings leaves a lock alone.
C19    Mutant M42 of the pilot scan survived, so the mutant check      Low       M42 is proved equivalent with eqy at a sequence of    ``mutants``
       failed.                                                                   four symbols, with a control that must be refuted.
C20    The ADC test's quadrature-skew check read 0.0104 against its    Low       The I/Q correction wanders by about 0.008 rad RMS     ``unit-front``; ``make test-front-seeds`` (ten
       0.01 limit on another random draw.                                        over some 256 words, so the levels are measured over  seeds, outside CI)
                                                                                 6,000 words, with the limit unchanged.
C21    The pilot document claimed that the step test acts alone at     Low       The document is corrected, the testbench prints       ``unit-pilot``
       ``M`` of 1 or more, the pilot testbench printed negative                  signed values and the run keeps the whole report.
       components as unsigned, and its run kept 12 report lines.
C22    Two pilot checkers shared a port header, the two FEC framer     Low       One checker, one port include and one recipe.         ``unit-pilot``, ``unit-carrier``, ``lint``
       testbenches repeated their ports, and two make recipes
       differed only in a name.
=====  ==============================================================  ========  ====================================================  ==============================================
