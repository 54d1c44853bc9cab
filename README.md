# Hakodate-DSM

Hakodate-DSM is a four-lane, time-interleaved bandpass delta-sigma transmit
modulator. Complex baseband arrives on AXI4-Stream at 150 MS/s, is
interpolated by 16, upconverted to a carrier anywhere from near DC to near
Nyquist, and noise-shaped by a loop of order 2, 4, 6 or 8 into a one-bit
bitstream, four samples per 600 MHz cycle (2.4 GS/s). A 64-bit sample
timebase, a sync input and a timed command queue make every retune, gain
change, bank swap, mute and dither change land on its exact sample, with one
latency (L_TX = 58 samples) that no event changes.

The specification is `doc/interface.rst`, with the unit ports in
`doc/units.rst`. It decides every disagreement between the RTL, the reference
model and the tests.

## Block diagram

```
            +--------+   +---------+   +--------+   +-----------------------+   +--------+
 AXI4-S --->| hk_ing |-->| hk_int  |-->| hk_nco |-->| hk_lf    <==>   hk_qz |-->| hk_out |--> out_lane[3:0]
            | slots, |   | HB, HB, |   | NCO x4 |   | x terms,      look-   |   | mute,  |    out_marker
            | memory |   | poly x4 |   | gain   |   | state and     ahead,  |   | marker |
            +--------+   +---------+   +--------+   | base trees    dither  |   +--------+
                                           ^        +-----------+-----------+
                                           |                    |
                                           |                 hk_stab (overload, restart)
 APB4 ----> hk_reg (registers, banks, counters, irq)
 sync_in -> hk_time (timebase, sync load) --> hk_seq (timed command queue, taps to each stage)
```

The loop is a chain of resonators with local feedback in the unity-STF
structure. It is realized as a block machine that keeps the state at every
second block, computes base values from the resolved state with rounded
signed-digit products, and closes the quantizer loop in one cycle with a
look-ahead quantizer over 15 candidate sums. Coefficient banks are written in
a three-digit format and expanded into the block constants by a sequential
engine in hardware.

## Features in this release

* TX4 build (`hk_tx4`, file list `rtl/hk_tx4.f`) with every unit connected:
  timestamped ingress with a 128-entry memory, 16x interpolator, four-phase NCO
  with gain and phase-continuous or phase-reset hops, loop of order 2 to 8
  with two banks, expansion engine, look-ahead quantizer, dither, overload
  restart, mute and marker.
* Timed commands (retune, gain, bank swap, mute, dither) on their exact
  sample, rejected and counted when late, out of order, too close or on a full
  queue.
* Armed sync loads that restart the whole data path and flush every pending
  command and sample, so two instances align to the sample.
* APB4 register map with counters and interrupts, and a C header
  (`sw/hk_regs.h`).
* Not in this release: the OSC1 build (`hk_osc`) and the observation path
  (`hk_obs`). Their register ranges answer with PSLVERR.

## Building and testing

Everything runs from the Makefile. Verilator, slang, Yosys, Icarus and Verible
come with the machine image, and the Python packages are listed in
`dv/model/requirements.txt`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/hk_tx4.f`, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make test` | every unit and top-level test and the Python model tests, ending with a line `N passed, N failed` |
| `make elab` | Yosys reads the whole design and fails on latches, combinational loops, undriven or multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy, against its test |
| `make loop-snr` | the twelve SNR test points on the floating-point model |
| `make timing-loop`, `make synth` | OpenROAD flow synthesis and slow-corner timing (outside CI, see `doc/timing.rst`) |

CI runs `bash .ci/run`, which installs the Python packages and runs
`make lint`, `make elab`, `make test` and `make mutants-ci`. Tests that are
known to fail are listed in `dv/known_failures.txt` and below. They are run and
reported, and they do not fail CI.

The testbench is plain SystemVerilog with classes (`dv/tb/`), driven by
scenario files that the Python model writes (`dv/model/hkmodel/`). The model
was written from the specification. Unit testbenches sit in `dv/unit/`, bound
checkers in `dv/checkers/`.

## Measured results

Figures from the runs of this release. Each row names the make target that
measured it. The SNR, noise-shape and recovery tables per test point are in
`doc/loop_results.rst`, the floating-point results of the twelve test points in
`doc/loop_design.rst`, and the synthesis figures in `doc/timing.rst`.

| item | measured | target | make target |
|---|---|---|---|
| latency after reset, retune, underflow and sync | 58.04, 58.04, 58.06, 58.05 samples (correlation of the amplifier model's output with the input) | fixed L_TX of 58 samples | `run-tx4_latency` |
| two instances, different histories, one armed sync | identical bitstreams, zero skew, at 15 sync positions from a command's stage to its sample | zero skew | `run-tx4_two_instance` |
| command timing | every type at every lane on its exact sample, retune on lane 3, sync while commands are queued, staged and in flight | exact sample | `run-tx4_cmd_timing` |
| bitstream against the model, order 2 at the top level | every bit, tready and irq equal | every bit | `run-tx4_e2e_order2` |
| loop against the bit-exact model, orders 2 to 8 | every decision bit, swaps at every lane, about 4,100 overload restarts | every bit | `run-loop_basic`, `run-loop_swap_lanes`, `run-loop_random_1`, `run-loop_random_2`, `run-loop_overload` |
| SNR against the floating-point model | 17 of 20 runs within 1 dB, worst difference 1.2 dB | within 1 dB | `run-snr_points` |
| in-band noise against the linear prediction | 7 of 10 points within 2 dB, worst 3.1 dB | within 2 dB | `run-snr_shape` |
| recovery after overload | 0 samples to match the model again (27 overloads) | at most 64 samples | `run-snr_recovery` |
| tones at multiples of fs/4, center 0.25 | none above the limit, SNR within 0.5 dB of the floating-point model | no quarter-rate tones | `run-snr_quarter` |
| interpolator passband ripple over +-10 MHz, images | 0.015 dB, highest image 115.8 dB down | 0.05 dB, 70 dB | `py:dv/unit/int/test_int_taps.py` in `make test` |
| front-end arithmetic error | -120.4 dBFS in 20 MHz, largest spur -116.0 dBc, 18.7 dB below the modulator's in-band noise at the tightest test point | 15 dB below the modulator's in-band noise | `py:dv/unit/nco/test_nco_table.py` in `make test` |
| bank preparation time | 2,181 cycles at order 8 | at most 4,096 cycles | `run-eng_cset_seed3` and the other `eng_cset` tests |
| mutants | 20 killed, 5 proved equivalent with eqy, 2 waived, of 27 rows (3 drawn rows left the table because slang refuses the mutated line) | no survivor without a test, a proof or one of two waivers | `make mutants` |
| `hk_reg` synthesis at the slow corner | 9,515 cells, worst setup slack +82.4 ps (WC), worst hold slack +40.8 ps (BC), before placement | no negative slack at 600 MHz | `syn/run_flow.sh hk_reg synth` |
| loop timing slice (`hk_loop`), before placement | 713,999 cells. Worst setup slack at WC -128.8 ps (stage B, resolved state to base register), before the loop timing changes -1054.4 ps (restart control). Worst hold slack at BC +30.8 ps | no negative slack at 600 MHz | `SYNTH_HIERARCHICAL=1 NUM_CORES=4 make timing-loop` |

`make test` ran 79 entries (Verilator tests and Python test files). 77 passed,
and the 2 known failures below failed as listed. A fresh clone runs all of
`.ci/run` (lint, elab, mutants and tests, Verilator images built from scratch)
in about 7 minutes on 8 cores.

## Known issues

Each line is also in `dv/known_failures.txt` when it is a failing test.

* `snr_points`: 3 of the 20 runs differ from the floating-point model by
  more than 1 dB (Butterworth order 8 at -2 dBFS by 1.1 dB, Chebyshev order 6
  at 0 dBFS by 1.2 dB, elliptic order 4 at 0 dBFS by just over 1.0 dB). The RTL
  equals the bit-exact model in every sample, and one 65,536-sample run
  scatters by 0.3 to 0.7 dB with the tone phase (`make snr-scatter`). Longer
  runs were not made.
* `snr_shape`: the linear noise prediction misses the measured in-band noise by
  up to 3.1 dB at Chebyshev orders 4 and 6 and elliptic order 4. The
  floating-point model misses it by the same amount, so the prediction, not the
  RTL, is off there.
* The inverse-Chebyshev test point (0.4, 0.01, 80 dB) is unstable at every
  amplitude at order 6, as *Time-interleaved variable bandpass sigma-delta
  modulators*, Table 8 reports, and overloads at every amplitude at order 4
  because the state range limits its threshold to 1.0. Target 3 cannot be
  measured at these two points. At order 8 it is stable up to -12 dBFS, where
  the same table reports instability for two and four paths.
* The loop misses 600 MHz by 128.8 ps at the slow corner before placement
  (`SYNTH_HIERARCHICAL=1 NUM_CORES=4 make timing-loop`). The worst path is
  stage B into the base register (stage B into the chain state misses by
  97.0 ps), and 298 ps of it is one unbuffered inverter that fans a resolved
  state bit out into all twelve trees. Restart control (+213.5 ps), the
  overload restart and the quantizer loop (+409.0 ps) now meet. Before
  the loop timing changes the slice missed by 1054.4 ps (restart control),
  with the overload restart (-999.6 ps) and the x-term multipliers
  (-629.9 ps) behind it. Now the x-term section (+243.7 ps) and stage A
  (+682.4 ps) meet. The flow's report stopped before the named loop paths
  because the chain state flops were renamed, so they were taken with the
  fixed paths script in a separate OpenSTA run on the same netlist. The slice has 713,999 cells, of which the x-term
  section is 45 % of the area. `make synth` of the whole block was not run.
* `hk_nco` meets its unit-level input delay budget only when its inputs are
  registered, as they are in `hk_tx4`. `hk_reg` answers reads combinationally,
  which leaves 82 ps of setup slack before placement.
* The threshold rule of the expansion engine counts the input term as
  `2 * SG`, which assumes `|x - y| <= 2`, while `x` can reach 2 in magnitude. No
  register can wrap, because the rule leaves half the state range free, but
  the state bound assertion (a quarter of the range) could fire at full-scale
  input with a tight bank.
* An elliptic order-8 bank at center 0.02 fails preparation with
  `PREP_ERROR`, because one derived constant is out of the 24-bit range.
* SymbiYosys proves only the command queue at depth 4 over 22 cycles
  (`dv/formal/seq`), outside the make targets. The overload property has no
  proof yet.
* The OSC1 build (`hk_osc`) and the observation path (`hk_obs`) are not built.
  Coverage is not measured, and there is no layout run.
