# Bermejo-CDE

Bermejo-CDE is a coherent optical receiver DSP block in SystemVerilog. Each channel takes four
ADC lanes (XI, XQ, YI, YQ) of 128 8-bit samples per clock and delivers 64 soft symbols of 8-bit
I and Q per polarization per clock, after a latency fixed by the build. One 333.33 MHz clock runs
the datapath and the APB4 register slave. The large build has four channels and a 1024-point
overlap-save FFT for ±50,000 ps/nm. The small build has two channels and a 256-point FFT for
±12,000 ps/nm.

## Block diagram

```
                 +------------------------------------ bmj_channel (one per channel) ------------------------------------+
 adc_data  ----->| ADC lane  -> overlap-save -> FFT x2 -> dispersion -> IFFT x2 -> discard -> Farrow -> 2x2 MIMO -> FOE ->|
 adc_valid       | interface     framer                  multiplier                             ^          |             |
                 |                                        |    ^      +--> timing-error ---mu---+          |             |
                 |                                        |  coefficient    detector --> synth_word       |             |
                 |                                        |  generator                                   v             |
 fec_x/fec_y <---| FEC output framer <------------------------------------------ blind phase search <-----+             |
 fec_frame_valid |                                             (decisions and phase returned to the MIMO)                  |
                 +---------------------------------------------------------------------------------------------------------+
 APB4 ---------> bmj_apb_regs: configuration shadows, COMMIT and APPLY, status, statistics, interrupt
```

## Features

- Per-lane deskew (0 to 127 samples), adaptive DC removal, gain and I/Q orthogonality correction.
- Overlap-save chromatic-dispersion compensation with a parallel pipelined radix-2^2 FFT at 256
  points per clock, per-stage scaling schedules and per-block saturation flags.
- Dispersion coefficients from a second-order phase accumulator and a quarter-wave table, double
  banked and swapped hitlessly at a block boundary.
- Frequency-domain Godard timing detector with feed-forward Farrow correction and a type-2 loop
  driving the clock synthesizer word. The Farrow clamps and flags at ±0.5 sample and never slips.
- 2x2 T/2 MIMO, 15 taps, with CMA, radius-directed and decision-directed block updates.
- Fourth-power frequency-offset recovery with per-symbol derotation, and blind phase search with
  32 test phases per polarization, parallel-prefix unwrap and cycle-slip counting.
- APB4 register block with shadow registers, COMMIT at block boundaries, 32-bit saturating
  statistics with snapshot, interrupt, and a C register header (`include/bmj_cde_regs.h`).
- Shared dispersion estimator with per-channel capture, round-robin scheduler, its own 32-lane
  FFT, coarse and fine CMA-cost sweep and a saturation count per sweep.
- Memories over 4,096 bits (estimator capture, spectrum and hold, MIMO gradient delay) sit
  behind RAM wrappers that tile the ASAP7 RAM and register-file macros.

## Using it

The test command is `make ci`. It runs `make lint test elab formal coverage mutants`, and
`.ci/run` installs what it needs, calls it and prints one closing line with the counts. A check
that fails is printed with the tail of its log, which is kept in `build/logs/`. The following table
lists the targets.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with the bound checkers |
| `make test` | Unit testbenches (line and branch coverage recorded), the register header check, the small-build top-level tests and the long scenario tests in Verilator, and the short top-level tests again in the second simulator |
| `make elab` | Synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make formal` | The SymbiYosys proofs of `doc/formal.rst` |
| `make coverage` | Line and branch coverage of the unit tests run by `make test` in the same build folder, and the test plan's cover points over the top-level runs |
| `make mutants` | The mutant table of the units that have joined, each mutant against its test, and the equivalence proof of a survivor whose row has one |
| `make test-large` | Large-build latency and a 16QAM scenario at 50,000 ps/nm, in the second simulator (outside CI) |
| `make test-long-sim2` | The long scenario tests in the second simulator (outside CI) |
| `make trials` | The estimator's 200 seeded accuracy trials (outside CI, about nine minutes) |
| `make synth`, `make pnr` | Unit synthesis and timing, and layout of the small units (outside CI) |
| `make gls` | Synthesized netlists of three units simulated from unknown state, alone and in the small top (outside CI) |

The tool commands live in `tools/`, whose README gives the tool and version that runs each step
and the synthesis and layout results. The interface is specified in `doc/interface.rst`, the
units in `doc/datapath.rst` and `doc/units/`, the top-level test plan in `doc/verification.rst`,
the proofs in `doc/formal.rst` and the review findings in `doc/design_review.rst`.

## Measured results

The following table gives the figures measured in this tree, each with the target that measured
it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, small build | 150 clocks or fewer | 115 clocks, on every word of every test | `make test` |
| Latency, large build | 200 clocks or fewer | 131 clocks | `make test-large` |
| SNR penalty, 16QAM, Es/N0 18 dB, 12,000 ps/nm | 0.3 dB or less | 0.01 dB (17.07 dB against 17.08 dB) | `make test` |
| SNR penalty over the scenario tests (QPSK and 16QAM, offsets to ±2 GHz, ±12,000 and 0 ps/nm, timing drift, ADC impairments, phase noise, a carrier phase step, modulation change) | 0.3 dB or less | at most 0.01 dB in every scoring window of the 16 scenarios, on both channels | `make test` |
| Estimator within ±100 ps/nm, 200 trials | 95% or more | 200 of 200 | `make trials` |
| Estimator sweep, small build | within 333,000 clocks | 101,951 clocks | `make test` |
| FFT SQNR against NumPy, per transform | 50 dB or more | 58.7 dB or more | `make test` |
| Unity round trip at the top level | 47 dB or more | 57.9 dB, and 58.6 dB for \|x\|²+\|y\|² | `make test` |
| Coefficient phase error | 1.45e-4 turn or less | 1.30e-4 turn | `make test` |
| Line and branch coverage of the RTL, unit tests | 90% | 94.7% of lines, 93.6% of branches | `make coverage` |
| Cover points of the test plan, top-level runs | all hit | 65 of 65 bins (small build) | `make coverage` |
| Formal proofs | all proved | 9 of 9 tasks | `make formal` |
| Mutants | each killed or proved equivalent, at most two waived | 21 killed, 6 proved equivalent, 2 waived, 1 survivor (listed) | `make mutants` |

Timing at 333.33 MHz on ASAP7 is given per unit in `tools/README.rst` (`make synth`), with the
units that miss it in the known-issues list. Ten units, four of them RAM wrappers with their
macros, are laid out with no routing or rule fault, positive setup and hold slack at both corners
and an equivalent routed netlist (`make pnr`). The rest are listed there as not laid out.

## Known issues

See `doc/known_issues.rst`.
