========================
Bermejo-CDE known issues
========================

.. sectnum::

Open issues
===========

Every failing test, missed target and feature not yet built stands in the table below, with its
reason. A row whose first column names a check is a test that stays in the suite and fails as
listed. The CI summary reports such a check as a known issue and does not count it as failed.

The following table lists the open issues.

=====================================  ==========================================================================================
Check                                  Issue and reason
=====================================  ==========================================================================================
``carrier-quarter-step``               A literal quarter-turn carrier step cannot be counted as a cycle slip. A blind phase search
                                       over a four-fold symmetric constellation sees no change at such a step, so the output
                                       stays rotated a quarter turn with no slip counted. The unit test forces a slip with a 50
                                       degree step instead, and keeps the 90 degree case with zero slips expected. At the top
                                       level no scenario produced a slip at a channel step, because the pulse and the equalizer
                                       smooth the step over several symbols.
``mutants``                            Of the 30 mutants, 21 are killed by their tests, 6 are proved equivalent (M13, M14, M17
                                       and M31 by eqy, M01 and M11 by sequential miters) and 2 are waived (M24 and M32, the
                                       frequency estimator's load enable, whose miters pass but whose netlist queries did not
                                       finish). M16, the reset value of the ADC output gain, survives with neither. It scales
                                       only words that leave marked invalid, as a probe of the front-end test showed, but a
                                       miter of it needs both copies' 128-lane gain multipliers and was not built, and the
                                       requirements allow no third waiver.
none                                   The mutant runner counts a failing test as a kill. A test that fails for a reason of its
                                       own, other than the host faults it recognizes (full disk, memory), would count too. One
                                       run on a full disk showed this before the host faults were recognized.
none                                   A CI run on two cores takes well over the half-hour aim. The last run in a fresh clone on
                                       an otherwise idle 8-core machine took 37.5 minutes and about 140 CPU minutes, so a
                                       two-core run takes an estimated 70 minutes, inside the two-hour limit. The mutant step
                                       (11.4 minutes there, the proofs included) and the long scenarios are the largest parts.
                                       No run on a two-core machine was made.
none                                   The top-level testbench takes a scenario window's cycle-slip count with snapshots on the
                                       edges where the window's first and last words leave the soft-symbol ports, but a word's
                                       slips reach the counter three clocks earlier. A window's count therefore covers the three
                                       words after its end in place of its last three. No scenario has a slip that close to a
                                       window edge.
none                                   At the ends of the dispersion range the full-band coefficient's impulse response is longer
                                       than the discarded quarter blocks. A signal at 0.3 of the sample rate round-trips at 27.5 dB
                                       (small build, 12,000 ps/nm) and 33.4 dB (large build, 50,000 ps/nm). The floating-point
                                       model has the same algorithm, so the penalty check is unaffected, but it is an SNR floor of
                                       about 0.45 dB at Es/N0 = 18 dB in the small build.
none                                   The first delay commutators of the 1024-point FFT are arrays of about 16,000 bits in flops,
                                       not RAM behind the wrapper. Each delays two words of 256 lanes, and the register-file
                                       macro is 64 rows deep, so a macro version would take 256 macros of which two rows are
                                       used. They stay flops for that reason. Every other array over 4,096 bits (estimator
                                       capture, spectrum and hold memories, MIMO gradient delay) maps onto macros.
none                                   The register reset values of the loop gains are too slow for scenarios of a few thousand
                                       clocks. Every top-level scenario programs faster gains.
none                                   The MIMO and the phase search could not be synthesized whole on a 24 GB machine. Parts of
                                       them were timed separately (the MIMO without its filter, the phase search without its
                                       distance and window, and the window at 8 of 32 phases). The MIMO filter and the full
                                       32-phase window have not been timed.
none                                   Three CORDIC implementations (timing detector, frequency estimator, dispersion estimator)
                                       repeat one algorithm in three styles.
none                                   Layout (``make pnr``) has reached a routed, checked and equivalent netlist for ten units:
                                       the register block, the coefficient generator, the FEC framer, the phase search's distance
                                       unit, the overlap-save framer and discard, and the four RAM wrapper sizes with their
                                       macros. The units past 40,000 cells whose width the package sets (Farrow, ADC interface,
                                       timing detector, frequency estimator, dispersion multiplier, both FFTs, MIMO and phase
                                       search) have no reduced-size build and were not laid out.
none                                   In the units whose registers and macros load straight from ports, hold repair adds most
                                       of the routed cells (267,000 of the discard's 348,448), because the ports' minimum input
                                       delay counts from an ideal clock edge while the clock reaches those registers 70 to
                                       320 ps later. The port constraints do not model the sending register's clock latency.
none                                   No netlist of the whole top exists, so the requirement that the synthesized netlist pass a
                                       top-level test and leave reset from X with every control output known is met only in
                                       part. ``make gls`` simulates the synthesized netlists of the register block, the FEC
                                       framer and the coefficient generator from X against their unit testbenches and a reset
                                       check, and runs three small-build top-level tests with those three netlists in place of
                                       their RTL. The netlists have no delays, and no routed netlist was simulated.
none                                   The RAM wrappers keep a hold register of the read word behind every macro-backed memory,
                                       because the macros' Liberty views do not promise that the output holds. The MIMO
                                       gradient delay reads every clock, so its 4,096 hold flops per channel are never needed.
                                       The wrappers' read-valid flop has no reset, because the wrappers have no reset input. It
                                       reloads every clock.
=====================================  ==========================================================================================
