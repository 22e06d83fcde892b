========================
Bermejo-CDE known issues
========================

.. sectnum::

Open issues
===========

Every failing test, missed target and feature not yet built stands in the table below, with its
reason. A row whose first column names a check is a test that stays in the suite and fails as
listed. The CI summary reports such a check as a known issue and does not count it as failed.
``unit-est-level`` runs outside CI (``make test-est-level``).

The following table lists the open issues.

=====================================  ==========================================================================================
Check                                  Issue and reason
=====================================  ==========================================================================================
``carrier-quarter-step``               A literal quarter-turn carrier step cannot be counted as a cycle slip. A blind phase
                                       search over a four-fold symmetric constellation sees no change at such a step, so the
                                       output stays rotated a quarter turn with no slip counted. The unit test forces a slip with
                                       a 50 degree step instead, and keeps the 90 degree case with zero slips expected. At the
                                       top level no scenario with noise produced a slip at a channel step, because the pulse
                                       and the equalizer smooth the step. The directed 15-phase steps of ``slip_pattern`` do
                                       produce them.
``cd-band``                            In the small build, tones above 0.26 of the sample rate leave the overlap-save filter at
                                       ±12,000 ps/nm below the unity round trip's 47 dB, at worst 40.1 dB (20.8 dB without the
                                       band edge). At the reset band edge (0.3008 of the sample rate) the group delay is 52.7
                                       samples against a 64-sample discard, so the impulse response spreads past it. The large
                                       build meets the bound at ±50,000 ps/nm (48.5 dB). The floating-point model has the same
                                       coefficient, so the penalty check is unaffected.
none                                   Registers that drive RAM macro pins miss hold before layout, because the macro's hold time
                                       (50 ps) exceeds a flip-flop's clock-to-output time at the fast corner: the estimator by
                                       1.4 ps at its capture RAMs, the MIMO by 2.2 ps at its gradient delay (``mimo_rest``) and
                                       the pilot unit by 2.2 ps at the register files of its data delay (``pilot``,
                                       ``pilot_rest``). ``make synth`` reports hold after layout's own hold repair on a copy of
                                       the netlist, with the slack before the repair beside it, and after the repair the
                                       estimator meets hold by 0.1 ps, the MIMO by 9.4 ps and the pilot unit by 4.0 ps. The
                                       routed window RAM meets hold by 36.1 ps and the routed MIMO glue by 10.6 ps, and the
                                       routed capture controller and pilot glue end below the hold pad of layout (below). The
                                       frequency-offset unit at eight symbols (``foe_s8``) also missed hold by 6.6 ps before the
                                       repair, between two registers of its CORDIC, and its routed design meets it by 16.3 ps.
none                                   The reset-gain scenario (``make tb-test-loops``, outside CI, about 17 minutes) runs QPSK
                                       in the small build only. ``MU_RDE`` and ``RDE_UPDATES`` at their reset values, 16QAM
                                       acquisition and the large build's timing loop are therefore not checked at reset gains,
                                       and the specification states no lock times for the large build.
none                                   The drift scenarios (``timing_drift``, ``timing_drift_neg``) each run the one starting
                                       phase that their seed draws, with ``ADC_LOOP`` faster than its reset value, so the
                                       specification's drift criteria are not checked over random starting phases with every
                                       register other than ``DISP``, ``MODE`` and ``TED_CTRL`` at reset.
none                                   CI has not run on two cores, so its time there is estimated from CPU minutes only. Checks
                                       run side by side under a job limit from cores and memory, with cached builds and 15 of the
                                       34 scenarios (13 of the 20 older ones, whose other seven run under ``make test-long-extra``,
                                       and two of the fourteen pilot scenarios of ``make test-long-pilot``). The mutant step takes
                                       the clean results of its unit tests from the unit checks of the same run. The last full
                                       run, in a fresh clone of the release 1.2 tree with an empty home folder, on 22 December
                                       2026 on this 8-core, 23 GB host beside the last closing runs (the large-build sweep, a
                                       small-build sweep and the estimator's netlist testbench), took 29.4 minutes and 144 CPU
                                       minutes (65 of them in the mutant step, 17 in the proofs), so about 72 minutes on two
                                       cores, estimated, over the 60-minute aim and inside the two-hour limit. The tree with the
                                       pilot unit took 16.1 minutes and 116 CPU minutes on an idle host. The mutant step grew by
                                       the M42 proof (about 5 CPU minutes) and the longer ADC test of its mutants, and CPU times
                                       on a loaded host run higher. On a loaded machine the M11 proof once took 32 minutes of
                                       wall time, so a proof and its controls have a wall-clock limit of an hour of their own.
                                       The build folder peaked at 3.44 GB.
none                                   Mutant M42 is proved equivalent by eqy at a pilot sequence of 4 symbols (8 correlators),
                                       not at the design's 64 (128 correlators), where the scan splits into 1,509 partitions and
                                       the proof would take about 45 processor minutes. The candidate stage that holds the
                                       mutated loop, with its four lanes, its 64 symbol positions and its references, is the same
                                       at both sizes, and only the correlators, their sums and the winner tree shrink. At the
                                       reduced size the correlator index has 3 bits, so the 6-bit shift output selects past it.
                                       The reader is told to allow that select, and the upper three shift bits are then undefined
                                       in both copies. The proof takes about 4 processor minutes of the mutant step, and its
                                       control, which moves the extra pass onto lane 1, is refuted within about a minute.
none                                   The MIMO and the phase search do not fit whole in the host's 23 GB. They are timed in
                                       parts registered at their boundaries (filter slice, filter with slices as boxes, the rest
                                       of the MIMO, one window phase, the rest of the phase search), and paths between parts and
                                       units are checked from the port slacks of each row. In a row with boxes, paths to and from
                                       box pins are timed by the synthesis estimate only.
none                                   Layout (``make pnr``) covers every unit, some at reduced widths or in parts: the register
                                       block, coefficient generator, FEC framer, phase-search distance, overlap-save framer and
                                       discard, four RAM wrapper sizes, the Farrow (4 samples), ADC interface (16 samples),
                                       multiplier (8 bin lanes), both FFTs (256 points, 16 lanes), timing detector (32 bin
                                       lanes), frequency estimator (8 symbols), phase search (16 symbols, 4 test phases),
                                       backpropagation unit (8 samples), the MIMO and the estimator in two parts each, the pilot
                                       unit as its scan, tracking, phase, rotation and controller with the rest as glue, and the
                                       channel and top glue. The MIMO parts are its glue at 4 symbols and one gradient symbol
                                       with the filter slice as a box (``mimo_s4_g1_glue``) and the filter slice at one output
                                       symbol (``mimo_slice_s1``), which each symbol of a 4-symbol slice repeats. The whole MIMO
                                       at that width (``mimo_s4_g1``, 713,474 cells) was not laid out, because one 4-symbol
                                       filter slice alone is 478,134 cells. The whole estimator at its smallest (345,011 cells)
                                       and the whole pilot unit (1,126,945 cells) were not laid out. The pilot scan has no size
                                       parameter and is laid out whole (202,802 cells).
none                                   The glue layouts time only the parent's own cells, with the box pins as ports. Wires from
                                       box to box and from a parent port to a box, and paths inside the boxes, are not timed
                                       there, and the boundary to each unit is timed only through the port delays of the
                                       constraints. ``est_rest_glue`` places the estimator's transforms at 8 lanes, which are
                                       laid out only at 16 lanes, and its sine tables are timed in ``cd_coef``.
                                       ``mimo_s4_g1_glue`` times the filter slice's tap, window and output pins only through port
                                       delays, and the slice's own paths are timed in ``mimo_slice_s1`` at one output symbol.
                                       ``pilot_rest_glue`` times the rest of the pilot unit, its controller and the register
                                       files of its data delay included, with the scans, tracking, phase and rotations as boxes,
                                       whose own paths are timed in ``pilot_scan``, ``pilot_track``, ``pilot_phase`` and
                                       ``pilot_rotate``.
none                                   The MIMO at fewer than four gradient symbols (``UPDATE_SYMBOLS``), a layout size only, is
                                       simulated outside CI (``make test-mimo-reduced``, about 5.5 CPU minutes) in two scenarios,
                                       16QAM through CMA, RDE and DD at one gradient symbol and QPSK through CMA and DD at two,
                                       with each step lowered by log2(4 / ``UPDATE_SYMBOLS``). Both match the model bit for bit
                                       and converge (DD SNR 17.14 dB and 11.74 dB). The control and guard scenarios and the
                                       default steps are not run at a reduced width, and CI checks the reduced width only with
                                       the gradient-delay testbench and lint.
none                                   The estimator testbench runs a narrower engine in one small-build case only (``make test-
                                       est-lanes``, 16 lanes, sweep 203,783 clocks). At 8 lanes, from a modified copy, every
                                       sweep took 407,447 clocks, over the 333,000 limit, because the sweep time grows as the
                                       lane count falls. The estimator's scheduler does not elaborate at ``NUM_CHANNELS=1``,
                                       which no build uses.
none                                   The discard still carries about 91,000 hold-repair buffers (91,491 in the layout of
                                       release 1.2) after the port hold delay, from skew across its own clock tree, and its 25%
                                       utilization was set for the older hold load.
none                                   No netlist of the whole top exists. ``make gls-top`` runs the small-build test ``latency``
                                       with 11.4 million cells of unit netlists (every channel unit but the FFTs, the MIMO, the
                                       pilot unit, the phase search and the backpropagation unit, with the register block and the
                                       estimator) at a peak of 15.5 GB of the 23 GB host. The channel's and the top's own cells
                                       stay RTL there, the FFT unit testbench (20 transforms) and the MIMO and phase-search
                                       testbenches are not run on netlists, and netlists run without delays.
none                                   On netlists, the checkers of the ADC interface, dispersion multiplier, FFT and MIMO are
                                       left out, and the estimator's in the top-level runs, because they connect names inside
                                       their units. The estimator's checker runs on its netlist in the unit test.
none                                   The netlist reset check (``make gls-units``) compares the valid and first marks
                                       of the datapath units, the FEC saturation count and the Farrow clamp flag with
                                       expected values. The other control outputs that it names (register block,
                                       coefficient generator, timing detector, estimator, capture controller, MIMO mode
                                       and updates, phase-search slips, FFT overflow, dispersion bank state) are checked
                                       for unknown values only, so a register without reset that loads a known value in
                                       reset is caught there only where it reaches a mark.
none                                   Dispersion sweeps run to their result only outside CI (``make tb-test-sweep``, whose two
                                       tests took 37 and 38 minutes on a loaded machine in the closing runs of release 1.2, and
                                       ``make tb-test-sweep-large``, 104 minutes for ``sweep_large`` there), because a
                                       small-build sweep takes about 102,000 clocks and a large-build one 243,107. CI checks a
                                       sweep's start, its refusal while pending and its drop by a channel reset.
                                       ``sweep_all_large``, which checks the grant order and the wait bound over four channels at
                                       the top level, takes about 1,000,000 clocks, about six hours, longer than a session on
                                       this machine, and has not run. The large-build cover bins (wait states, block phases 1 to
                                       3, held COMMITs) are enforced only outside CI (``make tb-cover-large``), because the large
                                       build takes 20 to 30 minutes to compile without the compiler cache.
none                                   The sweep tests check ``EST_DISP``, ``BUSY`` and event 7 on every poll read, but a read
                                       lands on the exact edge where they change only by chance. ``CYCLE_SLIPS`` and ``FEC_SATS``
                                       are predicted to the count only in ``slip_pattern``, which is noise-free, uses a one-
                                       symbol phase-search window and has exact zero symbols. Slips of noisy or near-zero symbols
                                       are not predicted, because the design's rounding and the model's floating point pick
                                       different estimates there, and ``FEC_SATS`` is checked only with all or no components
                                       saturated.
none                                   Signal components past the dispersion band edge are not compensated. A frequency offset
                                       moves the roll-off of a 21.33 GBd signal with 0.2 roll-off past the reset edge by up to 2
                                       GHz. ``qam16_fo_p2_large`` and ``qam16_fo_m2_large`` (``make tb-test-large``) run 16QAM at
                                       ±2 GHz and 50,000 ps/nm with penalties of 0.01 dB or less and no slips, but they are
                                       scored against a model with the same band edge, about 0.5 dB below zero offset.
``unit-est-level``                     Below the nominal tap level the estimator's trial costs depart from the floating-point
                                       model by more than the unit test's 2%: by 3.1% and 3.6% at 1/16 of the level (a
                                       ``GAIN_TARGET`` of 8) on the two signals of ``make test-est-level``, which therefore
                                       fails. The costs equal an integer model of the specified arithmetic exactly at every
                                       level, so the difference comes from the specified fixed-point rounding of the transforms
                                       and of the 12-bit inverse output. Results stay within ±100 ps/nm down to 1/32 of the
                                       level, and at 1/64 one missed by 150 ps/nm. No document states a lower input level for the
                                       estimator.
none                                   The vectoring CORDIC truncates its shifts, and the timing detector keeps no guard bits on
                                       its correlation sum. In ``make test-front-level`` the detector stays within 2 LSB of its
                                       model down to 1/64 of the nominal bin level in the large build and 1/32 in the small
                                       build, and is off by up to 4 LSB one level lower. No document states an input level range
                                       for the detector.
none                                   The first delay commutators of the 1024-point FFT are arrays of about 16,000 bits in
                                       flops, not RAM behind the wrapper. Each delays two words of 256 lanes, and the register-
                                       file macro is 64 rows deep, so a macro version would take 256 macros of which two rows are
                                       used. Every other array over 4,096 bits maps onto macros.
none                                   On two threads of a loaded host the equivalence checks of the 16-lane transforms and of
                                       ``bps_s16`` take the longest. In the layout of release 1.2 they took 1,200 s
                                       (``fft_inv16``), 1,036 s (``fft_fwd16``) and 613 s (``bps_s16``) of their 3,600 s budget.
                                       In earlier runs ``fft_fwd16`` and ``bps_s16`` took up to 2,479 s and 2,883 s. A busier
                                       host can push them past the budget, which ends as no answer and fails the row, as the
                                       first check of ``fft_inv16`` did in the layout of release 1.1 (3,602 s).
none                                   Backpropagation on a long link gains little in the model: 0.10 dB on ``dbp_long`` (seven
                                       100 km spans, 11,900 ps/nm, small build) and 0.00 dB on ``dbp_long_large`` (36 spans of
                                       80 km, 48,960 ps/nm), each at its best launch power. These scenarios report the gain and
                                       check the penalty with no floor on the gain, and they run only outside CI
                                       (``make test-long-extra`` and ``make tb-test-large``). The nonlinear scenarios that hold
                                       the 1 dB floor (``dbp_nl``, ``dbp_nl_large``) use one span at +12 dBm, 10 to 11 dB above
                                       the linear optimum, because two 80 km spans gained only 1.2 dB in the model.
none                                   ``dbp_xi_step`` cannot by itself catch a unit that does not subtract ``qbar``, because
                                       scaling ``XI`` by four there moves the mean phase by about 22 degrees, which the phase
                                       search follows within its quadrant. A larger ``XI`` made the model itself slip. The
                                       top-level probe, which checks ``qbar`` on every word, catches that fault (planted fault
                                       P26).
none                                   The synthesis estimate of ``dbp`` leaves 44 ps, and that of ``dbp_s8`` 29 ps, on the paths
                                       from the tap registers into the tap products, within the 90 ps spread between estimate and
                                       layout. Each tap register drove the products of every sample, with 60 ps and 12 ps to
                                       spare. The unit now keeps one copy of the taps and of ``XI`` for every 16 samples, and the
                                       netlist holds all of them, but synthesis builds the multipliers' tap recoding once per
                                       copy and shares it across the copy's products, so each recoded net still drives 140 to 400
                                       pins and the estimate did not widen. The netlist's worst setup slack is 424.1 ps, and the
                                       routed ``dbp_s8`` leaves 475.9 ps. A product structure that recodes the sample rather than
                                       the tap has not been tried.
none                                   The digests that let ``make synth`` and ``make pnr`` reuse a result cover the sources, the
                                       unit's row, the scripts, the constraints and the unit's layout settings, but not the tool
                                       versions or thread counts, so a tool upgrade does not mark results stale.
none                                   Below 128 samples per clock, the ADC interface loops take a word as clean when it and the
                                       word before it were accepted, but a deskew past one word reaches further back, so their
                                       statistics can include zeros of an earlier rejected word. This was found by reading the
                                       code and is not tested. At 16 samples per clock only the deskew phase with the loops off
                                       is tested (``make unit-front``, part ``adc16``). Also below 128 samples, a word accepted
                                       at the only rising edge between two resets enters the deskew as zeros, and a later word
                                       whose skew reaches it reads zeros there. The shipped builds are not affected.
none                                   The top-level check of a shadow write after COMMIT runs only in the large build
                                       (``random_large``, ``make tb-test-large``, outside CI), because a small-build block is one
                                       clock. In CI only the register unit test covers it.
none                                   ``apply_blocks`` runs in the small build only, so APPLYs at block phases 1 to 3 are
                                       checked only in the dispersion unit test. Values sit on a 200 ps/nm grid, and bins near DC
                                       or of small magnitude cannot tell neighbouring values apart, so a mix confined to those
                                       bins would pass.
none                                   The estimator's grant bound and order with four channels are proved on the scheduler alone
                                       with sweeps of at most 6 clocks and a drain of 4 clocks, and simulated in CI on the
                                       estimator alone at 256 points (``unit-est-grant``). They are not checked at the top level
                                       or with the large build's sweep and drain, because ``sweep_all_large`` takes about six
                                       hours and has not run.
none                                   Twenty-four of the 33 rows of ``make synth`` meet the synthesis
                                       estimate of the layout by less than 90 ps, the spread seen between estimate and
                                       layout, so each is a close call (Bermejo-CDE tool set, section Results of
                                       Synthesis and timing), ``cd_coef`` the closest at 1 ps. Their netlist timings
                                       leave at least 23.9 ps of setup slack (``pilot_scan``), and every laid-out row
                                       meets the clock after layout. The estimates of ``foe_s8`` (-4 ps) and
                                       ``cd_mult_b8`` (-1 ps) in ``make pnr`` miss and do not decide those rows.
none                                   Layout pads hold to 10 ps past zero so that the fast corner keeps a margin after
                                       the last detailed-route repair, but the MIMO glue (``mimo_s4_g1_glue``) meets
                                       hold by 8.5 ps and the estimator glue (``est_rest_glue``) by 9.1 ps at the
                                       fast corner, and the rest of the pilot unit (``pilot_rest_glue``) by 9.5 ps at
                                       the slow corner. The MIMO glue also meets setup by only 5.6 ps at the slow
                                       corner, on a path through a clear pin. No slack is negative, so the rows pass.
                                       In the pilot glue 78,270 of the 134,014 routed cells are repair buffers.
none                                   The closing runs of release 1.2 did not include ``make test-est-large``,
                                       ``make test-est-lanes``, ``make test-est-level``, ``make test-front-level``,
                                       ``make test-front-seeds``, ``make test-mimo-reduced``, ``make tb-cover-sweep`` or the
                                       model's targets, so the figures given for them are of earlier trees.
none                                   The equalizer's blind start is specified for QPSK and uniform 16QAM only, because on
                                       shaped 16QAM at 3.2 bits CMA leaves the polarizations mixed on 3 of 8 random rotations in
                                       the floating-point model, so a shaped link starts on uniform symbols (MIMO equalizer,
                                       section Start on shaped 16QAM). On that start the model reached only 14.7 to 14.8 dB over
                                       words 4,000 to 5,990 at Es/N0 = 18 dB, and the cause is not known.
none                                   The ADC interface test measures the levels of phase B, the quadrature skew among them,
                                       over 6,000 words before and after the rejected burst, and the hold across the burst over
                                       200 words on each side of it. At an I/Q shift of 8 the rho correction wanders about its
                                       settled value with an RMS of about 0.008 rad and a correlation time of about 256 words, as
                                       the loop's step size predicts (Front end, section Correction loops). The 200-word windows
                                       that the test used before read this wander, up to 0.025 rad, and failed 7 of seeds 1 to
                                       12, while the estimator's own noise over such a window is about 0.0001 rad. The long
                                       windows read at most 0.0066 rad on seeds 1 to 10. The specification gives no limit on the
                                       wander, and the check bounds only its mean over the long windows.
                                       ``make test-front-seeds`` runs seeds 1 to 10 outside CI, and CI runs seed 17. The hold
                                       check across the burst, still on 200-word windows, read a scale change of up to 0.0073
                                       against its limit of 0.01 on those seeds, so it keeps a narrow margin.
none                                   The pilot unit resets only the valid and first marks of the sideband, so after the
                                       power-up reset its first words carry unknown values in the other fields. In the second
                                       simulator no unknown reached a control output of the MIMO, the phase search or the FEC
                                       framer in four runs with a probe on their ports, but internal accumulators were observed
                                       only through those outputs. After a reset in traffic the same fields hold stale known
                                       values, so four-state simulation cannot show a control use of them there.
none                                   The proof that the disabled pilot unit is an exact delay is bounded at 28 clocks from
                                       reset, which covers the first four words that leave after a reset, with symbols 0 and 63
                                       free and the others tied to zero. Later words and the other lanes rest on the concurrent
                                       assertions of ``bmj_pilot_chk`` in simulation (Bermejo-CDE formal verification,
                                       section Pilot bypass). The data and phase delay inside the unit is proved an exact delay
                                       on its own and without a bound, and the bypass proof reads a stand-in for it (section
                                       Pilot data delay).
none                                   The pilot scenarios compare the lock and loss events and the final ``PILOT_STATUS``
                                       with the model. ``PILOT_ERRORS`` and ``LOCK_LOSSES`` are read after every window
                                       snapshot but compared only with zero, where the model loses no lock or never locks,
                                       because the model gives no count per window.
=====================================  ==========================================================================================
