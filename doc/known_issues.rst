========================
Bermejo-CDE known issues
========================

.. sectnum::

Open issues
===========

Every failing test, missed target and feature not yet built stands in the table below, with its
reason. A row whose first column names a check is a test that stays in the suite and fails as
listed. The CI summary reports such a check as a known issue and does not count it as failed.
Checks named ``synth-``, ``pnr-`` and ``gls-`` run outside CI.

The following table lists the open issues.

=====================================  ==========================================================================================
Check                                  Issue and reason
=====================================  ==========================================================================================
``carrier-quarter-step``               A literal quarter-turn carrier step cannot be counted as a cycle slip. A blind phase
                                       search over a four-fold symmetric constellation sees no change at such a step, so the
                                       output stays rotated a quarter turn with no slip counted. The unit test forces a slip with
                                       a 50 degree step instead, and keeps the 90 degree case with zero slips expected. At the
                                       top level no scenario produced a slip at a channel step, because the pulse and the
                                       equalizer smooth the step over several symbols.
``cd-band``                            In the small build, tones above 0.26 of the sample rate leave the overlap-save filter at
                                       ±12,000 ps/nm below the unity round trip's 47 dB, at worst 40.1 dB (20.8 dB without the
                                       band edge). At the reset band edge (0.3008 of the sample rate) the group delay is 52.7
                                       samples against a 64-sample discard, so the impulse response spreads past it. The large
                                       build meets the bound at ±50,000 ps/nm (48.5 dB). The floating-point model has the same
                                       coefficient, so the penalty check is unaffected.
``synth-est``                          Before layout, hold at the fast corner misses by 1.4 ps at the capture memories' write-
                                       data pins, which a register drives through one inverter. The macro's hold time exceeds a
                                       flip-flop's clock-to-output time, so no pipeline change removes it. Layout's hold repair
                                       is expected to pad it, but the estimator has not been laid out (``make synth``).
``synth-mimo_rest``                    The MIMO outside its filter misses setup by 7.4 ps (the gradient delay's read address
                                       register drives 60 macro address pins through one gate), the synthesis estimate by 12 ps
                                       (gradient ``period_fresh_q`` to ``out_sum``) and hold by 2.2 ps at the register-file
                                       write-data pins (``make synth``). The fixes (a copy of the address register per group of
                                       macros and one more stage in the gradient sum) were not made.
``pnr-adc_if_s16``                     The routed ADC interface at 16 samples per clock has no equivalence proof. The equivalence
                                       checker gave no answer in 1,800 s, nor in 1,200 s with the reset named. Its layout is
                                       clean at both corners.
``gls-tb-est``                         The estimator testbench reads signals inside the estimator (grant, request, capture and
                                       engine names), which the netlist does not keep, so it stops at elaboration on the netlist.
                                       The estimator netlist passes the reset check and runs in the small top.
none                                   No scenario leaves the loop gains at their reset values, so the reset gains are never
                                       exercised and the specification states no lock time for them. Every top-level scenario
                                       programs faster gains.
none                                   A CI run on two cores takes over the 60-minute aim. Checks run side by side under a job
                                       limit from cores and memory, with cached builds and 10 of the 16 scenarios (the other six
                                       run under ``make test-long-extra``). The last full run in a fresh clone took 24.6 minutes
                                       on an idle 8-core machine and 167 CPU minutes, so about 84 minutes on two cores, inside
                                       the two-hour limit. The mutant step, with the clean run of every test and the equivalence
                                       proofs, takes 104 of those CPU minutes. A two-core run on a loaded host was stopped
                                       unfinished after 87 minutes.
none                                   The MIMO and the phase search do not fit whole in the machine's 24 GB. They are timed in
                                       parts registered at their boundaries (filter slice, filter with slices as boxes, the rest
                                       of the MIMO, one window phase, the rest of the phase search), and paths between parts and
                                       units are checked from the port slacks of each row. In a row with boxes, paths to and from
                                       box pins are timed by the synthesis estimate only.
none                                   Layout (``make pnr``) covers fourteen units: the register block, the coefficient
                                       generator, the FEC framer, the phase search's distance unit, the overlap-save framer and
                                       discard, the four RAM wrapper sizes, and the Farrow, ADC interface, dispersion multiplier
                                       and forward FFT at reduced widths. The estimator (whose transforms have no lane
                                       parameter), the MIMO, the phase search, the timing detector, the frequency estimator, the
                                       inverse FFT and the channel glue are not laid out. The phase-search distance, framer and
                                       RAM wrapper rows come from runs before the port hold delay and the RAM wrapper reset, and
                                       no longer match their RTL.
none                                   The discard still carries about 104,000 hold-repair buffers after the port hold delay,
                                       from skew across its own clock tree, and its 25% utilization was set for the older hold
                                       load.
none                                   No netlist of the whole top exists. ``make gls`` runs the small-build latency test with
                                       the netlists of the register block, coefficient generator, FEC framer, overlap-save framer
                                       and discard, estimator and timing detector in place of their RTL (2.43 million cells, 5.0
                                       GB). The ADC interface, frequency estimator, Farrow interpolator, dispersion multiplier
                                       and the FFTs stay RTL, because a run that added the ADC interface (3.9 million cells) was
                                       stopped by the host at 14.3 GB. The MIMO and phase search have no whole netlist, and the
                                       FFT unit testbench (20 transforms, six of 1.68 million cells) was not run on netlists.
                                       Netlists run without delays. The routed netlists of the register block, coefficient
                                       generator and FEC framer were simulated once (``make gls-routed``) and passed. ``make
                                       gls`` was not rerun on the final tree.
none                                   On netlists, the checkers of the ADC interface, dispersion multiplier, estimator, FFT and
                                       MIMO are left out, because they connect names inside their units. The reset-from-X check
                                       of the FEC framer, the overlap-save framer and discard and the Farrow interpolator passes
                                       even without a reset, because zero inputs flush their control pipelines, so for these four
                                       it does not show that reset clears their control state.
none                                   Dispersion sweeps run to their result only outside CI (``make tb-test-sweep``, 46 and 78
                                       minutes on a loaded machine), because a small-build sweep takes about 102,000 clocks. CI
                                       checks a sweep's start, its refusal while pending and its drop by a channel reset. The
                                       large-build top level elaborates in Verilator, but its C++ compile was not completed, so
                                       the large-build sweeps and ``random_large`` have not run, and the cover bins of block
                                       phases 1 to 3 and held COMMITs are not enforced.
none                                   The sweep tests check ``EST_DISP``, ``BUSY`` and event 7 on every poll read, but a read
                                       lands on the exact edge where they change only by chance. ``CYCLE_SLIPS`` and ``FEC_SATS``
                                       are not predicted to the count, and interrupt event 4 is not forced at the top level.
none                                   Signal components past the dispersion band edge are not compensated. A frequency offset
                                       moves the roll-off of a 21.33 GBd signal with 0.2 roll-off past the reset edge by up to 2
                                       GHz. No run covers a 2 GHz offset at 50,000 ps/nm.
none                                   The vectoring CORDIC truncates its shifts, so its angle error grows as the input magnitude
                                       falls. The timing detector and the estimator use no guard bits, and no test drives them
                                       with a low-power input.
none                                   The first delay commutators of the 1024-point FFT are arrays of about 16,000 bits in
                                       flops, not RAM behind the wrapper. Each delays two words of 256 lanes, and the register-
                                       file macro is 64 rows deep, so a macro version would take 256 macros of which two rows are
                                       used. Every other array over 4,096 bits maps onto macros.
=====================================  ==========================================================================================
