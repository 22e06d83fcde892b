# Bermejo-CDE

Bermejo-CDE is a coherent optical receiver DSP block in SystemVerilog. Each channel takes four
ADC lanes (XI, XQ, YI, YQ) of 128 8-bit samples per clock and delivers 64 soft symbols of 8-bit
I and Q per polarization per clock, after a latency fixed by the build. One 333.33 MHz clock runs
the datapath and the APB4 register slave. The large build has four channels and a 1024-point
overlap-save FFT for ±50,000 ps/nm. The small build has two channels and a 256-point FFT for
±12,000 ps/nm.

## Block diagram

```
                 +------------------------------------ bmj_channel (one per channel) ------------------------------------------------+
 adc_data  ----->| ADC lane  -> overlap-save -> FFT x2 -> dispersion -> IFFT x2 -> discard -> backprop -> Farrow -> 2x2 MIMO -> FOE ->|
 adc_valid       | interface     framer                  multiplier                           nonlinear     ^          |             |
                 |                                        |    ^      +--> timing-error ---mu---------------+          |             |
                 |                                        |  coefficient    detector --------------> synth_word       |             |
                 |                                        |  generator                                               v             |
 fec_x/fec_y <---| FEC output framer <---------------------------------- blind phase search <-- pilot-aided carrier <-+             |
 fec_frame_valid |                                                         (decisions and phase       recovery                         |
 fec_pilot_*     |                                                          returned to the MIMO)                                      |
                 +---------------------------------------------------------------------------------------------------------------------+
 APB4 ---------> bmj_apb_regs: configuration shadows, COMMIT and APPLY, status, statistics, interrupt
```

## Features

- Per-lane deskew (0 to 127 samples), adaptive DC removal, gain and I/Q orthogonality correction.
- Overlap-save chromatic-dispersion compensation with a parallel pipelined radix-2^2 FFT at 256
  points per clock, per-stage scaling schedules and per-block saturation flags.
- Dispersion coefficients from a second-order phase accumulator and a quarter-wave table, double
  banked and swapped hitlessly at a block boundary, with a programmable band edge past which the
  group delay folds back.
- Single-step digital backpropagation. The dispersion multiplier makes the linear step, and a
  nonlinear step after the discard turns both polarizations of every sample by a programmable
  coefficient times the 17-tap filtered intensity less its running mean. Disabled, it passes the
  samples bit for bit with the same latency.
- Frequency-domain Godard timing detector with feed-forward Farrow correction and a type-2 loop
  driving the clock synthesizer word. The Farrow clamps and flags at ±0.5 sample and never slips.
- 2x2 T/2 MIMO, 15 taps, with CMA, radius-directed and decision-directed block updates, a CMA
  radius register for shaped signals and gradient symbols that move one position per word.
- Fourth-power frequency-offset recovery with per-symbol derotation and a ring-select mode for
  shaped 16QAM, and blind phase search with 32 test phases per polarization, parallel-prefix
  unwrap and cycle-slip counting.
- Pilot-aided carrier recovery for QPSK and probabilistically shaped 16QAM, with a pilot every 16,
  32 or 64 symbols. Each polarization scans the pilot positions with 128 correlators, verifies
  its best candidate for one pilot frame and then turns every symbol by the phase of a window of
  pilots, interpolated between pilots, so the soft symbols keep the transmitted phase with no
  cycle slip. It reports lock and lock loss as events, holds its last phase after a loss, marks
  the pilots and the sequence start at the FEC ports and passes the symbols bit for bit until it
  first locks.
- APB4 register block with shadow registers, COMMIT at block boundaries, 32-bit saturating
  statistics with snapshot, interrupt, and a C register header (`include/bmj_cde_regs.h`).
- Shared dispersion estimator with per-channel capture, round-robin scheduler, its own 32-lane
  FFT, coarse and fine CMA-cost sweep and a saturation count per sweep.
- Memories over 4,096 bits (estimator capture, spectrum and hold, MIMO gradient delay) sit
  behind RAM wrappers that tile the ASAP7 RAM and register-file macros.
- One pipelined vectoring CORDIC serves the timing detector, the frequency estimator and the
  dispersion estimator.

## Using it

The test command is `make ci`. It runs `make lint test elab formal coverage mutants` side by side
under one job limit taken from the cores and the free memory, and `.ci/run` installs what it
needs, calls it and prints one closing line with the counts. A check that fails is printed with
the tail of its log, which is kept in `build/logs/`. The following table lists the targets.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with the bound checkers |
| `make test` | Unit testbenches (line and branch coverage recorded), the band-edge tone check, the register header check, the small-build top-level tests, fifteen long scenario tests in Verilator (two of them pilot scenarios), and four short top-level tests again in the second simulator |
| `make elab` | Synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make formal` | The SymbiYosys proofs of `doc/formal.rst` |
| `make coverage` | Line and branch coverage of the unit tests run by `make test` in the same build folder, and the test plan's cover points over the top-level runs |
| `make mutants` | The unit checks of the units that have joined the mutant table, run first also when the target runs alone, whose passing results on the same tree stand for the clean runs of their tests, then each mutant against its test and the equivalence proof of a survivor whose row has one (a missing, failed or stale unit result fails the mutants of that test) |
| `make test-long-extra` | The other seven long scenarios (outside CI) |
| `make test-large` | Large-build latency and a 16QAM scenario at 50,000 ps/nm, in the second simulator (outside CI) |
| `make test-long-sim2` | The long scenario tests in the second simulator (outside CI) |
| `make tb-test-sweep`, `make tb-cover-sweep` | Small-build dispersion sweeps to their result under traffic, and the cover points with the sweep bins (outside CI, about an hour) |
| `make tb-cover-pilot` | The cover points with the pilot bin that only the pilot scenarios of `make test-long-pilot` reach, over the data of `make test-top`, `make test-long` and `make test-long-pilot` (outside CI) |
| `make tb-test-large`, `make tb-cover-large` | The large-build top-level tests in Verilator, and the cover bins that only the large build reaches (outside CI, 35 to 45 minutes, of which 20 to 30 compile the large build) |
| `make tb-test-sweep-large` | A large-build dispersion sweep to its result (outside CI, about an hour after the build; `sweep_all_large`, about six hours, has not run) |
| `make tb-test-loops` | The scenario with every loop gain at its reset value, checked against the lock times of the specification (outside CI, about 17 minutes after the build) |
| `make trials` | The estimator's 200 seeded accuracy trials in each build (outside CI) |
| `make test-est-large` | The estimator's accuracy corners and sweep time in the large build (outside CI) |
| `make test-est-lanes` | One small-build estimator case with a narrower engine (`EST_ENGINE_LANES`, 16 by default) (outside CI) |
| `make test-est-level`, `make test-front-level` | The estimator and the timing detector at input levels below nominal (outside CI) |
| `make test-front-seeds` | The ADC interface test on seeds 1 to 10 (outside CI) |
| `make test-mimo-reduced` | The equalizer at one and two gradient symbols (outside CI) |
| `make test-pilot-long` | The pilot unit at every shift and at dwells of 2 and 8 pilot frames (outside CI) |
| `make test-long-pilot` | The fourteen top-level pilot scenarios of the verification plan (outside CI) |
| `make unit-pilot-scan` | The pilot scan against the reference model, with its dwell results read inside the design (outside CI) |
| `make test-model`, `make model-step-check`, `make model-scenarios` | The model's self-tests, the step-halving check of the fiber link and the backpropagation scenarios with the model's SNRs and gains (outside CI) |
| `make synth` | Full-size synthesis and timing of every unit, part and glue row (outside CI) |
| `make pnr` | Layout of the units of `tools/README.rst`, some at reduced widths or in parts (outside CI) |
| `make gls`, `make gls-routed` | Synthesized netlists of every unit from unknown state against a reset check and their unit testbenches, a small-build top-level test with the units that fit in memory as netlists, and routed netlists (outside CI) |
| `make plants` | The planted test bugs of the pilot feature, each on its own copy against the unit test that should catch it, deliberate test bugs that the verification plan lists under Planted faults (outside CI) |
| `make gls-planted` | The reset check on copies with a planted missing reset, deliberate test bugs that the verification plan lists under Planted faults (outside CI) |

The tool commands live in `tools/`, whose README gives the tool and version that runs each step
and the synthesis and layout results. The interface is specified in `doc/interface.rst`, the
units in `doc/datapath.rst` and `doc/units/`, the top-level test plan in `doc/verification.rst`,
the proofs in `doc/formal.rst` and the review findings in `doc/design_review.rst`.

## Measured results

The following table gives the measured figures, each with the target that measured it. Every
figure of a target outside CI, but for `make synth` and `make pnr`, is of the closing runs of
release 1.2, which took the design RTL of commit 8d1736c (Release status), and so are the figures
of the small-build top-level tests and scenarios of `make test`, which those runs ran again. The
unit-test figures of `make test` are of CI on the release tree, and the figures of
`make coverage`, `make formal`, `make mutants` and `make ci` name the CI run they come from.

Since release 1.2 the paths that a reset starts through set and clear pins are timed. No register
with an asynchronous reset heads a long or wide path in the register block, the ADC interface, the
transforms, the backpropagation unit, the phase search, the pilot unit or the estimator: such
logic reads a register without reset that loads the same value, and registers that need no reset
have none. Every register that `rst_n` resets takes it asynchronously. The design RTL
of these changes is that of commit 7c96d48, and no value of a valid word and no latency changed.
On that RTL the changed units' tests, `make test-top`, the reset check of the changed units'
netlists (`make gls-units`), `make synth`, `make pnr` and CI ran. The other targets outside CI have
not run on it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, small build | 150 clocks or fewer | 145 clocks, on every word of the seventeen small-build top-level tests and the 34 scenarios (20 long and 14 pilot) | `make test`, `make test-long-extra`, `make test-long-pilot` |
| Latency, large build | 200 clocks or fewer | 161 clocks on every word of the 14 large-build tests that passed in the closing run (the 15th, `random_xinit_large`, failed there on a testbench fault, Release status), and in the second simulator on `latency_large` and `qam16_cd_large` | `make tb-test-large`, `make test-large` |
| SNR penalty, 16QAM, Es/N0 18 dB, 12,000 ps/nm | 0.3 dB or less | 0.01 dB, with both SNRs at 17.28 dB to two places | `make test` |
| SNR penalty, 16QAM, Es/N0 18 dB, 50,000 ps/nm, large build | 0.3 dB or less | 0.01 dB (17.24 dB against 17.25 dB) on all four channels, with the backpropagation unit disabled, and the same in the second simulator | `make tb-test-large`, `make test-large` |
| Lock at reset gains (QPSK, small build), against the stated lock time | every loop within its time | DC 2,048 words (3,072), gain 5,120 (6,144), I/Q 3,072 (5,120), timing 18,951 (24,576), MIMO mode 4,103 (4,352), equalizer 10,240 (12,288), frequency 6,663 (12,416), the later of the two channels | `make tb-test-loops` |
| SNR penalty, 16QAM, Es/N0 18 dB, random rotation, Y output 40 degrees from X at the start of DD (in the model) | 0.3 dB or less | 0.02 dB (17.21 dB against 17.23 dB) | `make long-qam16_xy_phase` |
| Timing loop under clock drift (+5 and -8 ppm, small build) | from word 4,096, `synth_word` within 2,048 of the need and its 512-word means within 256, `TED_TAU` within 4,096 and its mean within 1,024, word never saturated | from word 3,072 on one seeded starting phase each (Known issues), word within 1,307 and 1,160 of the need, means within 100 and 141, `TED_TAU` at most 1,765, means -215 to 281, word from 0x52F3 to 0x9F6B | `make long-timing_drift`, `make long-timing_drift_neg` |
| SNR penalty, 16QAM, Es/N0 18 dB, ±2 GHz offset, 50,000 ps/nm, large build | 0.3 dB or less | 0.01 dB at +2 GHz (16.66 dB against 16.67 dB), and none at -2 GHz (16.69 dB against 16.69 dB), on all four channels with no slip | `make tb-test-large` |
| SNR penalty over the scenario tests (QPSK and 16QAM, offsets to ±2 GHz, ±12,000 and 0 ps/nm, timing drift, ADC impairments, phase noise, a carrier phase step, modulation change, X/Y phase at the start of DD, backpropagation) | 0.3 dB or less | at most 0.02 dB in every scoring window of the 20 scenarios on both channels | `make test`, `make test-long-extra` |
| SNR penalty, PS-16QAM at 3.2 bits with a pilot every 32 symbols, Es/N0 18 dB, random rotation, small build | 0.3 dB or less, the transmitted phase after lock | 0.01 dB (15.72 dB against 15.73 dB) on both channels, every locked word of the scoring window on the transmitted phase, first lock at word 6,303 as in the model (bound 7,384) | `make test` (`pilot-ps_pilot_rot`) |
| Pilot scenarios: a shaped link with a random rotation, no pilots, COMMITs under traffic, exchanged outputs, a sequence change, phase noise, a quarter-turn step, P = 64, P = 64 at M = 0, P = 16 at position 0, pilots at the first and last symbol of a word with an unchanged COMMIT, a channel reset under a lock, ±2 GHz with ring select | 0.3 dB or less, masks and phase against the model | all fourteen pass, penalties 0.01 dB or less, pilot masks and start marks right in every locked word, no slip under phase noise, `FOE_STEP` 0 and 24 from the applied offset at +2 and -2 GHz against the 256 of the specified residual | `make test-long-pilot` |
| Pilot unit against its reference model, bit for bit | every word | 16 cases, 41,616 clocks, every output word equal, 29 cover bins hit; the same cases pass on the synthesized netlist of the whole unit (1,116,569 cells) | `make unit-pilot`, `make gls-tb` |
| Pilot scan against the reference model | every scan result | 137 scans, 133 scan results and 5,851 dwell results checked over 316,622 clocks | `make unit-pilot-scan` |
| Estimator within ±100 ps/nm, 200 trials per build | 95% or more | small build 200 of 200 (largest error 67 ps/nm), large build 200 of 200 (largest error 81 ps/nm) | `make trials` |
| Estimator sweep, small build | within 333,000 clocks | 101,951 clocks at most over the 200 trials, and in a top-level sweep under traffic (result 4,260 ps/nm for 4,250 applied, equal to the model, latency 145 clocks on every word); with both channels requesting (`sweep_all`) each sweep took 101,951 clocks and the second channel's result came after one wait, 203,620 clocks after its capture against a bound of 203,982 | `make trials`, `make tb-test-sweep` |
| Estimator sweep, large build | within 333,000 clocks | 243,107 clocks at most over the 200 trials, and in a top-level sweep under traffic on four channels (result -31,260 ps/nm for -31,250 applied, equal to the model, latency 161 clocks on every word) | `make trials`, `make tb-test-sweep-large` |
| Estimator grant wait, four channels requesting while one resets (256 points) | no channel waits for more than three other sweeps | at most three (three reached), every grant in round-robin order; proved on the scheduler with four channels | `make test` (`unit-est-grant`), `make formal` |
| Estimator sweep, 16-lane engine, small build | within 333,000 clocks | 203,783 clocks on release 1.1, not run again for release 1.2 | `make test-est-lanes` |
| FFT SQNR against NumPy, per transform | 50 dB or more | 58.7 dB or more in the unit test, 57.9 dB or more at the top level | `make test` |
| Backpropagation rotation SQNR against the exact formula, unit test | 50 dB or more | 65.1 dB or more over each case at 128 and at 8 samples per clock, 62.7 dB or more in every sixteenth of the turn that holds 1,000 samples | `make unit-dbp` |
| Backpropagation output at the top level against the formula on the discard output | 50 dB or more | 64.8 to 67.4 dB on every channel of the small-build tests, and bit for bit on every word with the unit disabled | `make test` |
| Backpropagation gain, 16QAM over one 80 km span at +12 dBm, small build (channel 0 with the unit, channel 1 without) | model gain 1 dB or more, design gain at least the model's less 0.3 dB, penalty 0.3 dB or less | model gain 3.21 dB, design gain 3.21 dB; 19.08 dB against 19.07 dB with the unit, 15.87 dB against 15.86 dB without | `make test` (`long-dbp_nl`) |
| Backpropagation gain, the same link, large build | the same | model gain 3.22 dB, design gain 3.21 dB; 19.09 dB against 19.11 dB with the unit, 15.88 dB against 15.88 dB without | `make tb-test-large` (`dbp_nl_large`) |
| Backpropagation turned on and `XI` scaled by four in one COMMIT, 16QAM in DD under traffic, small build | no lost word, no slip, latency held, 0.3 dB or less | every word at 145 clocks, no slip, penalty 0.01 dB or less before, between and after | `make test` (`long-dbp_xi_step`) |
| Unity round trip at the top level | 47 dB or more | 57.9 dB, and 58.6 dB for \|x\|²+\|y\|² | `make test` |
| Coefficient phase error | 1.45e-4 turn or less | 1.26e-4 turn small, 1.30e-4 turn large | `make test` |
| Tones inside the band edge through the filter at ±DISP_MAX, against the ideal response | 47 dB or more | 48.5 dB large, 40.1 dB small (listed) | `make test` |
| Line and branch coverage of the RTL, unit tests | 90% | 95.76% of lines, 94.38% of branches, in the CI run of commit f3d708c | `make coverage` |
| Cover points of the test plan, top-level runs | all hit | 138 of 138 enforced bins (small build), 18 of them pilot bins; the bins of the large build, of sweeps to their result and of the three pilot bins that only scenarios outside CI reach are left out in CI, with their reasons; with the sweeps to their result 143 of 143 | `make coverage`, `make tb-cover-sweep` |
| Cover bins that only the pilot scenarios outside CI reach | all hit | 3 of 3 (a COMMIT of new pilot settings under a lock in `pilot_commit`, a COMMIT of unchanged settings under a lock in `pilot_word_edges` and a channel reset under a lock in `pilot_reset`), and with them 141 of 141 enforced bins, 21 of them pilot bins, over the 51 small-build tests and scenarios of the closing runs | `make tb-cover-pilot` |
| Cover bins that only the large build reaches | all hit | 10 of 10 (the wait of a held COMMIT and block phases 1 to 3), over the data of the 14 large-build tests that passed | `make tb-cover-large` |
| Formal proofs | all proved | 18 of 18 tasks, the pilot bypass bounded at 28 clocks, the pilot data delay unbounded, in the CI run of commit f3d708c | `make formal` |
| Mutants | each killed or proved equivalent, at most two waived | 29 killed, 8 proved equivalent (M42 at a pilot sequence of 4 symbols), 2 waived, 0 survived, of 39, in the CI run of commit f3d708c | `make mutants` |
| CI time (`.ci/run` in a fresh clone) | 30 minutes on 8 cores, 60 on 2 | 29.4 minutes on 8 cores beside three closing runs of the release tree, 43 passed and 0 failed, and 144 CPU minutes, so about 72 minutes on 2, estimated (known issues); on commit f3d708c in a fresh clone with an empty home, 43 passed and 0 failed in 19.0 minutes and 119 CPU minutes on an otherwise idle host | `make ci` |

Every unit of the large build, the MIMO, phase search and pilot unit in parts registered at their
boundaries, the whole pilot unit, the estimator, the backpropagation unit, the channel glue and
the top-level glue are synthesized and timed at 333.33 MHz on ASAP7 (`make synth`, table in
`tools/README.rst`). A row is decided on its data pins, by setup at the slow corner, hold at the
fast corner and the synthesis estimate of the layout. Paths that a reset starts through the set and
clear pins of registers are data paths in all three, and their worst slacks are also given on
their own. The recovery and removal of the reset pins are reported beside them and left to layout,
which checks both. On the design RTL of commit 7c96d48 all 33 rows pass. Twenty-four rows meet the
estimate by less than the 90 ps spread between estimate and layout, and their netlist timings
leave at least 23.9 ps of setup slack (known issues). The registers that drive RAM macro pins in
the estimator, the MIMO and the pilot unit miss hold by up to 2.2 ps before layout, and their rows
are timed after the hold repair that layout runs (known issues). `make synth` and `make pnr` reuse a unit's passed result
whose inputs are unchanged and run units side by side.

`make pnr` lays out every unit, some at reduced widths, the MIMO and the estimator in two parts
each, the pilot unit as its tracking, phase, rotation and controller with the rest as glue, and
the channel and top glue with their units' pins as ports (sizes and results in
`tools/README.rst`). All 31 rows of its list ran on the design RTL of commit 7c96d48 and passed,
with every net routed, no routing or rule fault, positive setup and hold slack at both corners, the
paths through set and clear pins included in the flow's repair and in sign-off, and the routed
netlist proved equal to its RTL. The sign-off lists every output that those paths reach, in the
FEC framer 322 outputs with `out_frame_valid` among them at 1,028.7 ps of setup slack. The pilot
scan is laid out whole (201,994 cells). The overlap-save framer, the discard, the window RAM and
the rest of the pilot unit are placed at 25% utilization. The smallest setup slack is 5.6 ps at the
slow corner, in the MIMO glue on a path through a clear pin, and the smallest hold slack 8.5 ps at
the fast corner in the same row, with 9.1 ps in the estimator glue (known issues).

`make gls` simulates the synthesized netlists from unknown state. Its reset check drives random
inputs and marks through twelve reset pulses and compares the valid and first marks of the
datapath units with their inputs delayed by the unit latency. It passed on every row with the
design RTL of release 1.2, `mimo_s4` in a rerun after the kernel's memory limit ended its first
synthesis, and on the design RTL of commit 7c96d48 on the rows whose units changed since (`adc_if`,
`est`, `est_capture`, `fft_fwd` and `fft_inv`). The register, dispersion, RAM, estimator, timing-detector, Farrow and backpropagation
testbenches passed with their units as netlists (`make gls-tb`). The FEC, ADC, frequency-offset
and pilot testbenches first refused to start for lack of free memory and passed when run again.
`make gls-routed` passed the reset check on the routed register block, coefficient generator and
FEC framer, and the FEC and dispersion testbenches on their routed netlists. `make gls-planted`
runs the reset check on copies with a planted missing reset in the FEC framer, the overlap-save
framer and discard and the Farrow interpolator, deliberate test bugs that it caught, the Farrow's
in a rerun after the kernel's memory limit ended the first run. The small-build top-level test
`latency` passed with eleven units as netlists, 11.4 million netlist cells, at a simulator peak of
15.5 GB (`make gls-top`).

## Release status

The `VERSION` register reads 0x00010002, the number of release 1.2. Release 1.2 adds pilot-aided
carrier recovery for shaped 16QAM to every channel of both builds: the pilot unit between the
frequency-offset unit and the phase search, its registers, events and ports, ring select in the
frequency-offset unit, the phase search's locked words, the equalizer's CMA radius register,
moving gradient symbols and longer return, and the pilot masks at the FEC ports. The latency is
145 clocks in the small build and 161 in the large build. It also carries the fixes of the pilot
code review: a tracking CORDIC that registers the second micro-rotation of a stage, a reset of the
control marks alone in the pilot sideband and description delays, the data and phase delay as a
circular buffer in register files, array reads that stay inside their arrays, no slip counted on a
phase-source change inside a gap of invalid words, three more pilot scenarios with their cover
bins, mutant M42 proved equivalent, the ADC test's levels measured over long windows, the
corrected pilot document and testbench, and one pilot checker and port include where there were
two.

Release 1.2 is marked by this README. Its closing runs took the design RTL
of commit 8d1736c, the version register included. The `rtl/` folder of the mark differs from it
only in the bound checkers of `rtl/chk`. Later commits added a checker of the pilot data delay,
which no closing run had, and made the phase search checker compare its delayed sideband with case
equality. The second simulator first failed that comparison on the unknown sideband fields that
the pilot unit's reset leaves, and only its runs with the corrected checker count. A later commit
also fixed the testbench's within-block settings check, which read its own uninitialized state on
the first checked word under random initial values, and so failed `random_xinit_large` in the
closing run of `make tb-test-large`. The fixed testbench passed `random_xinit_large` on a large
build of the same design RTL and caught a settings change planted inside a block.

The closing runs that passed are `make synth` (33 of 33 rows), `make pnr` (all 31 rows, the whole
pilot scan among them), `make plants` (6 of 6 planted test bugs caught), `make unit-pilot-scan`,
`make test-pilot-long`, `make test-top`, `make test-long`, `make test-long-extra`,
`make test-long-pilot` (14 scenarios), `make tb-cover-pilot`, `make tb-test-loops`, `make trials`,
`make gls-units`, `make gls-routed`, `make gls-planted`, `make test-long-sim2` (20 scenarios),
`make test-large`, `make tb-cover-large`, `make tb-test-sweep-large` (`sweep_large`),
`make tb-test-sweep`, `make tb-cover-sweep`, `make gls-tb` (the eleven testbenches it runs) and
`make gls-top`, and CI with `make formal` (18 of 18 tasks) and `make mutants` on the release tree.
`make tb-test-large` passed 14 of its 15 tests, and `random_xinit_large` failed on the testbench
fault described above. `sweep_all_large`, the large-build sweep of every channel in grant order,
takes about six hours and cannot finish within one session on this machine, so it has not run and
is listed.

The known issues of release 1.2 list no data corruption or hang.

Release 1.1 added single-step digital backpropagation to every channel of both builds and the
fixes of the code reviews since release 1.0. It is marked at commit 370af7b, and its closing runs
took the design RTL of commit 1668a41. `make synth`, `make pnr`, `make gls` (with `make gls-top`),
`make gls-planted`, `make tb-test-large` (all 15 tests), `make tb-cover-large`,
`make test-long-extra`, `make tb-test-loops`, `make tb-test-sweep`, `make tb-test-sweep-large`
(`sweep_large`), `make test-large`, `make test-long-sim2` and `make trials` ran on it and passed,
and so did CI.

## Known issues

See `doc/known_issues.rst`.
