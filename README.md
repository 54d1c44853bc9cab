# Hakodate-DSM

Hakodate-DSM is a four-lane, time-interleaved bandpass delta-sigma transmit
modulator. Complex baseband arrives on AXI4-Stream at 150 MS/s, is
interpolated by 16, upconverted to a carrier anywhere from near DC to near
Nyquist, and noise-shaped by a loop of order 2, 4, 6 or 8 into a one-bit
bitstream, four samples per 600 MHz cycle (2.4 GS/s). A 64-bit sample
timebase, a sync input and a timed command queue make every retune, gain
change, bank swap, mute and dither change land on its exact sample, with one
latency (L_TX = 58 samples) that no event changes. An observation path
measures the power of the bitstream around two programmable frequencies.

A second build, OSC1, is a one-lane stimulus generator at 600 MS/s in which
up to three time-multiplexed delta-sigma oscillators drive the same loop, so
it produces programmable multitones, for example for ADC self-test. It is
built from the same unit files as TX4, with the lane count as a parameter.

A third build, TX4D, puts two carriers into one bitstream. It is TX4 with a
second AXI4-Stream port: each band has its own ingress, interpolator, NCO and
command queue, the two upconverted outputs are added and clamped in front of
the loop, and a dual-band coefficient bank places the loop's noise zeros at
both carriers. Both bands keep L_TX = 58 samples. TX4D came after release 1.0
and is described in the section "TX4D build" below.

The specification is `doc/interface.rst`, with the unit ports in
`doc/units.rst`. It decides every disagreement between the RTL, the reference
model and the tests. The test plan, which maps every requirement and feature
to its tests, is `doc/verification.rst`, and the formal proofs are described
in `doc/formal.rst`.

## Release 1.0

This is release 1.0 of the block. It contains the TX4 and OSC1 builds
(`rtl/hk_tx4.f` and `rtl/hk_osc1.f`), the specification and design documents
in `doc/`, the C header `sw/hk_regs.h`, the bit-exact and floating-point
models, the testbenches with their bound checkers, the formal proofs, and the
synthesis and layout scripts. `BUILD` reads 0x01000004 in TX4 and 0x01000101
in OSC1, with the release number in bits 31 to 16 (major 1, minor 0). Every
feature below is in the release, and no known issue corrupts data or hangs
the block.

The release misses some targets of the requirements. Each is listed with its
reason under Known issues:

* the SNR target at the inverse-Chebyshev order-4 point at -10 dBFS (-4.77 dB
  against 1 dB) and the noise-shape target at three order-4 points
* 600 MHz after placement and routing, which is shown only for the units in
  the layout table, because the loop, `hk_nco`, `hk_obs` and the whole builds
  are too large to lay out on our machines, and the reduced loop closure
  fails its global route with congestion
* the cell estimate of the loop (714,961 cells against 250,000)

## Block diagram

```
            +--------+   +---------+   +--------+   +-----------------------+   +--------+
 AXI4-S --->| hk_ing |-->| hk_int  |-->| hk_nco |-->| hk_loop               |-->| hk_out |--> out_lane[3:0]
            | slots, |   | HB, HB, |   | NCO x4 |   |  hk_lf   <==>  hk_qz  |   | mute,  |    out_marker
            | memory |   | poly x4 |   | gain   |   |  x terms,     look-   |   | marker |
            +--------+   +---------+   +--------+   |  trees        ahead,  |   +--------+
                                           ^        |  hk_stab      dither  |       |
                                           |        +-----------------------+       |
                                           |                            decisions before mute
                                           |                                        v
 APB4 ----> hk_reg (registers, banks, counters, irq) <---------------------- hk_obs (2 x LO, CIC, power)
 sync_in -> hk_time (timebase, sync load) --> hk_seq (timed command queue, taps to each stage)
 OSC1: hk_osc (slots, starts, initial conditions) takes the place of hk_ing, hk_int and hk_nco, with one lane

 TX4D:
 AXI4-S A --> hk_ing --> hk_int --> hk_nco (word A, gain A) --+
                                                               +--> hk_sum (add, clamp) --> hk_loop --> hk_out
 AXI4-S B --> hk_ing --> hk_int --> hk_nco (word B, gain B) --+
              band B queue: a second hk_seq that takes retune and gain only
```

The loop is a chain of resonators with local feedback in the unity-STF
structure. It is realized as a block machine that keeps the state at every
second block, computes base values from the resolved state with rounded
signed-digit products, and closes the quantizer loop in one cycle with a
look-ahead quantizer over 15 candidate sums. Coefficient banks are written in
a three-digit format and expanded into the block constants by a sequential
engine in hardware. `hk_loop` holds `hk_lf`, `hk_qz` and `hk_stab`, and the
top level, the loop testbenches and the timing slice all use it.

## Features in release 1.0

* TX4 build (`hk_tx4`, file list `rtl/hk_tx4.f`) with every unit connected:
  timestamped ingress with a 128-entry memory, 16x interpolator, four-phase NCO
  with gain and phase-continuous or phase-reset hops, loop of order 2 to 8
  with two banks, expansion engine, look-ahead quantizer, dither, overload
  restart, mute, marker and the observation path.
* Timed commands (retune, gain, bank swap, mute, dither) on their exact
  sample, rejected and counted when late, out of order, too close or on a full
  queue.
* Armed sync loads that restart the whole data path and flush every pending
  command and sample, so two instances align to the sample.
* Observation path (`hk_obs`): two channels, each with its own LO, a sign
  mixer, a fifth-order CIC decimator with a ratio of 16 to 1024 and a 64-bit
  power accumulator, tapped before the mute. The in-band to out-of-band ratio
  agrees with an FFT of the bitstream within a tolerance the specification
  derives.
* APB4 register map with counters and interrupts, registered read data, and a
  C header (`sw/hk_regs.h`).
* Bank format with signed digit positions (-8 to 31) and 5-bit state scales,
  and a threshold rule that bounds every state and base value for every legal
  input. Preparation refuses a bank whose input sum exceeds its threshold,
  which is the support rule at the band edges, and `STATUS.PREP_CAUSE` names
  the reason of every refused preparation.
* One time order for every time in the block: times compare by their
  difference modulo 2^64, so commands, bursts and dither run on across the
  wrap of the timebase.
* The restart of a sync load is given one cycle early, and every unit
  registers its own copies through `hk_copy_reg`, which synthesis keeps, so
  no restart path starts at a shared net. The loop trees keep one copy of the
  resolved state per product in the same way (`hk_copy_en`).
* Both builds are `hk_core` behind their own pins: `hk_time`, `hk_reg`,
  `hk_seq`, the loop, `hk_out` and `hk_obs` are wired once, and the build
  parameter picks the stream front end or the oscillators.
* OSC1 build (`hk_osc1`, file list `rtl/hk_osc1.f`), specified in
  `doc/interface.rst`, section "OSC1 build": up to three oscillator slots in
  `hk_osc` whose integrators are states of the one-lane loop, timed slot
  starts on their exact sample, restarts that reload the initial conditions
  of every running slot, one constant set per slot from the expansion engine,
  the one-lane `hk_lf`, `hk_qz`, `hk_stab`, `hk_out` and `hk_obs`, and
  `hk_reg` in its OSC1 map (`BUILD` 0x01000101, the oscillator registers at
  0x300 to 0x3FC, `CNT_OSC_SLOT`), with the OSC1 rows in `sw/hk_regs.h`. The
  floating-point and bit-exact models cover the oscillators, the slots, the
  restart rules and the linear prediction of the oscillator noise.

## TX4D build

TX4D (`hk_tx4d`, file list `rtl/hk_tx4d.f`) is the dual-band build that
followed release 1.0. It is specified in `doc/interface.rst`, section "TX4D
build", and `BUILD` reads 0x01000204 (build 2, four lanes, with the release
fields of the tree).

* A second AXI4-Stream slave (`s_axis_b_*`) with its own `hk_ing`, `hk_int`
  and `hk_nco`, the same modules instanced again, and every rule of the first
  port. An underflow, late sample or dropped burst of one band leaves the
  other band and both latencies alone.
* `hk_sum` adds the two four-lane NCO outputs and clamps them to the 20-bit
  loop input in front of the x-term section's first register, so no pipeline
  stage is added and both bands keep L_TX = 58 samples. Clamped samples are
  counted in `CNT_CLAMP`.
* Band B has its own command queue, a second `hk_seq` whose accepted types
  are a parameter (`SEQ_TYPES`). It takes band B's retune, phase-reset hop and
  gain with TX4's write-time checks, and refuses every other type. Band A's
  queue is TX4's at TX4's addresses, so TX4 software runs unchanged on band A.
* Dual-band banks: a second center `KC2 + KC3` and a band bit per resonator
  in bit 24 of `D_i`, selected per resonator by the expansion engine. TX4
  accepts dual-band banks too, and a bank whose band bits are zero runs bit for
  bit as before. OSC1 keeps the single-center format.
* The band B register rows sit 0x400 above the band A rows they mirror, with
  IRQ bits 11 to 16 and the TX4D rows in `sw/hk_regs.h`.
* The models cover TX4D: `top.Top4D` for the bit-exact top level, the
  dual-band coefficient design (the product of two band-stop halves, each
  normalized to NTF(inf) = 1, orders 4, 6 and 8) in `coef.py`, and the
  floating-point loop and linear prediction per band.

## Loop machine for wires

The loop of release 1.0 does not close at 600 MHz once wires are in (see
Known issues), because the decisions and the resolved state both cross the
loop core inside a one-cycle recursion. Its replacement, the three-block
machine, is planned, reviewed and specified, and it is modelled, but not yet
built in RTL:

* The plan and the design review are in *Loop coefficient design*, section
  "Three-block machine", and in *Design review*, rows LT1 to LT13 for the
  four-lane loop and OS1 to OS7 for the one-lane slot core of OSC1.
* The specification describes the new machine: *Hakodate-DSM interface
  specification*, sections "Modulator loop" (four lanes) and "OSC1 build",
  "Slot loop arithmetic" and "Slot constant sets" (one lane). The state is
  kept every third block, the only one-cycle recursion is the decision select
  of a speculative quantizer, and the state recursion takes three cycles.
  The four-lane words grow to a 28-bit state, a 32-bit base word and 25-bit
  constants, and the OSC1 oscillator entries to 65 bits with an exact 90-bit
  cube of the oscillator block.
* `hkmodel.loop3` and `hkmodel.osc3` are the bit-exact models of the new
  machine, with `make loop3-study` and `make osc3-study` for their widths,
  support changes and SNR and tone figures (*Loop results*, sections
  "Three-block machine in the model" and "One-lane machine in the model").
* `L_TX` stays 58 samples in TX4 and TX4D. Once the RTL changes, every
  bitstream of TX4, TX4D and OSC1 differs from release 1.0 for the same bank
  and input, because the machine rounds at other blocks, and the release
  number changes with it.

## Building and testing

Everything runs from the Makefile. Verilator, slang, Yosys, Icarus and Verible
come with the machine image, and the Python packages are listed in
`dv/model/requirements.txt`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build, `hk_tx4` from `rtl/hk_tx4.f`, `hk_osc1` from `rtl/hk_osc1.f` and `hk_tx4d` from `rtl/hk_tx4d.f`, waivers with reasons in `rtl/lint_waivers.vlt`, and `verible-verilog-format --verify` on every Verilog and SystemVerilog file of the tree |
| `make test` | every unit and top-level test and the Python model tests, ending with a line `N passed, N failed` |
| `make coverage` | line and branch coverage of the RTL of the three builds and the cover points of the checkers, merged from the data that every Verilator test leaves (tests without data are run first). Fails below 90 % of lines or of branches and on a missed cover point that is not a known miss (`doc/verification.rst`, section "Coverage") |
| `make elab` | Yosys reads each build (`hk_tx4`, `hk_osc1` and `hk_tx4d`) and fails on latches, combinational loops, undriven or multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy, against its test |
| `make formal` | SymbiYosys proofs without bound of the overload detector (four lanes and one lane) and of the command queue, with their covers, work folders in `build/formal` (see `doc/formal.rst`) |
| `make loop-snr` | the twelve SNR test points and the three dual-band points on the floating-point model |
| `make loop-edges` | the band-edge banks at centers 0.02 and 0.48, with their thresholds |
| `make loop3-study`, `make osc3-study` | the three-block machine in the bit-exact model: widths, support of every test bank, and bit-exact SNR and tone figures against the floating-point loop (outside CI) |
| `make snr-points-long` | the SNR test points over eight tone phases of 262,144 samples (about 30 minutes, outside CI) |
| `make snr-const-rounding` | the loop's block machine in floating point with exact and with rounded constants at the inverse-Chebyshev order-4 point (about 3 minutes, outside CI) |
| `make snr-const-width` | the block machine with wider constant and state words and with other constant roundings, against the floating-point loop (about 9 minutes, outside CI) |
| `make timing-loop`, `make synth`, `make synth-osc1`, `make synth-tx4d` | OpenROAD flow synthesis and slow-corner timing of the loop slice, `hk_tx4`, `hk_osc1` and `hk_tx4d` (outside CI, see `doc/timing.rst`) |
| `make timing-loop-closure`, `make pnr-hk_loop_closure`, `make pnr-hk_loop_closure_r4` | synthesis and timing of the four-lane loop closure at one resonator, its layout up to the global route, and the closure at four resonators placed up to the clock tree, each with stage reports of the loop path groups (outside CI, see `doc/timing.rst`, section "Layout") |
| `make pnr`, `make pnr-hk_reg` (one target per unit) | OpenROAD flow layouts of the units on ASAP7 at 600 MHz, then a table of their cells, area, slack at both corners, DRC violations and unrouted nets, failing on any miss (outside CI, see `doc/timing.rst`) |
| `make netlist-sim`, `make netlist-xreset` | the `hk_tx4` netlist of `make synth` with the ASAP7 cells (`NETLIST_BUILD=osc1` or `tx4d`: the netlist of `make synth-osc1` or `make synth-tx4d`): the tests of `NETLIST_TESTS` against the model in Verilator, and the control outputs from unknown flip-flops through reset in Icarus (outside CI, see `doc/timing.rst`, section "Netlist simulation") |

CI runs `bash .ci/run`, which installs the Python packages and starts
`make lint`, `make elab`, `make mutants-ci` and `make formal` beside `make
test`, each in its own build folder. `make coverage` follows `make test` and
merges the coverage data its runs left. The logs are printed in that order,
with the tests last, once all have ended, and CI fails when any of them fails.
Checks that are known to fail are listed in `dv/known_failures.txt` and
below, each by its test, its exact check (test point, order, level, dither
and figure) and a bound on its figure. A test whose only failing checks are
listed, each within its bound, reads KNOWN and does not fail CI. Any other
failing check, a listed figure past its bound, a listed check that passes
again, and a run that does not print its completion line fail CI.

`make test` builds the Verilator images before the tests that use them and
starts the longest work first. An image keeps only its binary and build log:
the object folder is removed once it is linked, and a rebuild compiles again
through the compiler cache. Every image is built with line and cover-point
coverage, and each run writes `coverage.dat` in its test folder, so the tests
run once for both (`COVERAGE=0` builds images without it, as the mutants do). It takes the seconds of an earlier run from
`dv/scripts/test_times.tsv` when that file exists (`make test
TEST_TIMES_RECORD=1` writes it). Work without an entry is ranked by the number
of sources of its image, so the top-level and loop images and their tests come
first.

The testbench is plain SystemVerilog with classes (`dv/tb/`), driven by
scenario files that the Python model writes (`dv/model/hkmodel/`). The model
was written from the specification. Unit testbenches sit in `dv/unit/`, bound
checkers in `dv/checkers/`.

Mutants are deliberate one-line faults, kept in `dv/mutants.tsv` with the old
text, the new text and the test that must catch each. `dv/scripts/mutants.py
draw` picks the lines once with `shuf` from the units it is given, half in
control logic, and takes each fault from a fixed list of operators that sit
between two signals. The new rows are committed before any run. A run applies
each row to a copy of the tree, builds the copy with slang in every build
whose file list names the file (`rtl/hk_tx4.f` with `hk_tx4`, `rtl/hk_osc1.f`
with `hk_osc1`), and runs the row's test. The row is killed only when the
test's simulation ran and failed. A row whose stimulus step failed, whose
image did not build after slang took the line, whose copy could not be written
(a full disk, say) or whose run did not end within 1,200 s is reported as not
run, and the run fails. Each copy is removed once its row is decided, and the
row's status and output tail stay in `<build>/<id>.log` (`--keep` keeps the
copies). A
unit drawn after the first 30 rows gets four rows, two in control and two in
data, as `hk_obs`, `hk_osc`, `hk_lf_slot` and `hk_lf_eng_slot` did. Its rows
join `make mutants-ci` through `dv/mutants_ci.txt` in the landing where its
own tests first pass. A survivor needs a new test, an eqy proof
(`dv/scripts/mutant_eqy.py`, listed in `dv/mutants_equivalent.txt`) or a
waiver in `dv/mutants_waived.txt`, which holds at most two. A row leaves the table only when it
does not build or its line is gone, and a row whose line has moved follows its
text.

## Measured results

Figures from the runs of this release. Each row names the make target that
measured it. The SNR, noise-shape and recovery tables per test point are in
`doc/loop_results.rst`, the floating-point results of the twelve test points in
`doc/loop_design.rst`, and the synthesis figures in `doc/timing.rst`.

| item | measured | target | make target |
|---|---|---|---|
| latency after reset, retune, underflow and sync, order 6 | 58.04, 58.05, 58.05, 58.04 samples (correlation of the amplifier model's output with the input) | fixed L_TX of 58 samples | `run-tx4_latency` |
| latency after reset, retune, underflow and sync, order 8 | 58.00, 58.00, 58.00, 58.00 samples, measured the same way | fixed L_TX of 58 samples | `run-tx4_latency_order8` |
| two instances, different histories, one armed sync | identical bitstreams, zero skew, at 15 sync positions from a command's stage to its sample | zero skew | `run-tx4_two_instance` |
| command timing | every type at every lane on its exact sample, retune on lane 3, sync while commands are queued, staged and in flight | exact sample | `run-tx4_cmd_timing` |
| bitstream against the model, order 2 at the top level | every bit, tready and irq equal | every bit | `run-tx4_e2e_order2` |
| bitstream against the model at orders 4, 6 and 8 at the top level, with retunes, gain changes, dither and swaps to a bank of another order and family and back | every bit, tready and irq equal | every bit | `run-tx4_e2e_order4`, `run-tx4_e2e_order6`, `run-tx4_e2e_order8` |
| bank swap in the block of an overload restart, at lane 0 (same sample) and at lanes 1, 2 and 3 | every bit equal, with 94 and 202 overload restarts in the two runs | every bit | `run-tx4_swap_overload`, `run-tx4_swap_overload_lanes` |
| carriers at 0.02 and 0.48 | every bit equal at order 4 at both ends and at order 8 at 0.48. At 0.02, order 8 runs the elliptic, Butterworth and Chebyshev banks of bandwidth 0.01 in turn, with swaps on lanes 1, 2 and 3 and retunes, at a loop input peak of 0.27 (-11.4 dBFS), and every bit is equal without an overload restart | every bit | `run-tx4_center_edges`, `run-tx4_center_edges_o8` |
| full-scale input at order 8, three episodes | every bit equal through 45 overload restarts, so the output matches the model from each restart on, and latency 58.00 samples after each episode | match within 64 samples, fixed L_TX | `run-tx4_overload_fullscale` |
| sync pulse at order 8 while a swap and four other commands are queued, staged and in flight | every bit, tready, irq and counter equal | exact sample | `run-tx4_sync_pending` |
| command pushes whose access phase begins from five cycles before to two cycles after a sync load (retune, mute, swap) | accepted pushes flushed and counted, later pushes checked in the new timebase, every output bit equal | no command lost, duplicated or off its sample | `run-tx4_push_sync` |
| flushed commands at a load, one command for sample `t_L + d` per load (`t_L` the old `t_out` of the load cycle) | every type counts once in `CNT_CMD_FLUSH` exactly for d >= 0, whether queued, staged, in flight or applied at its stage, in TX4, in both queues of TX4D and in OSC1, every read and output bit equal to the model | no command lost or duplicated | `run-tx4_cmd_flush`, `run-tx4d_cmd_flush`, `run-osc1_cmd_flush`, `seq_flush_sweep`, `seq_flush_sweep_p1`, `seq_band_b_flush_sweep` |
| ingress counts around a load, 12-beat bursts whose heads are taken 1 to 12 cycles before the load, heads behind and ahead of the release grid, underflows cancelled by the load, beats taken just before a load and second loads in a flushed burst | every accepted sample released, late, discarded after a counted underflow or flushed exactly once, on both ports of TX4D too | every counter equal to the model | `run-tx4_load_ingress`, `run-tx4d_load_ingress`, `ing_load_underflow`, `ing_load_underflow_stall`, `ing_load_twice` |
| preparation status read every four cycles, at each of the four phases in turn, to the end of a preparation, a valid bank and a refused one (cause 2), in every build | the first read with `PREP_BUSY` low shows `READY` or `PREP_ERROR` with the final `PREP_CAUSE` | the register rule | `run-tx4_prep_status`, `run-tx4d_prep_status`, `run-osc1_prep_status`, `reg_bank` |
| ingress rules, resets and same-cycle rules at the top level | misaligned, late, stalled, overlapping and horizon bursts, a full sample memory with backpressure; resets during a preparation, with the memory full, a swap pending and a sync armed, with an APB read and a stream beat in the first cycle after each; a push to a full queue as the head leaves, `SYNC_ARM` and `TIME_LO` in the pulse and load cycles, `CLEAR_COUNTERS` and write-one-to-clear against a same-cycle event: every bit, read and counter equal | every bit | `run-tx4_ingress_rules`, `run-tx4_reset_states`, `run-tx4_meet_cycle` |
| latency after a bank swap | 58.00, 58.04 and 58.00 samples after three swaps | fixed L_TX | `run-tx4_latency_swap` |
| OSC1 starts on overload restart samples | a start, a restart of a running slot and a start with a swap on restart samples, every bit equal | every bit | `run-osc1_start_restart` |
| observation path, in-band over out-of-band power against an FFT of the same bitstream (order-4 bank, L = 4092, r = 4) | 7.046 dB from the registers and from the FFT, difference 0.000 dB | within the specification's derived tolerance (0.031 dB here) | `run-tx4_obs_tone` |
| observation path against the model | every result and status bit, both channels, every ratio, 1, 2 and 4 lanes, starts, aborts, setup writes while busy, reset in mid-measurement | every bit | `obs_*` unit tests, `run-tx4_obs_events`, `run-tx4_obs_setup` |
| OSC1 tones in the bit-exact and floating-point models, N = 1 to 3 | frequency within 0.01 bin, phase within 0.01 rad, amplitude within 0.1 dB of the thesis's equations. Three tones at N = 3 (Butterworth order 6 at 0.3): bit-exact SNR within 0.45 dB of the floating-point model, noise within 1.4 dB of the prediction | 1 dB, 2 dB | `py:dv/model/tests/test_osc.py`, `py:dv/unit/osc/test_osc_exact_tones.py` in `make test` |
| OSC1 bitstream against the model at the top level, N = 1 to 3 | every bit, marker, irq and read equal, through slot starts on every slot, off-slot, late and out-of-order starts (refused and counted), a sync with starts pending, amplitudes beyond the stable one, bank swaps while tones run, stops, slot-count writes, a reset in mid-tone with an access in the first cycle after it, and two random runs | every bit | `run-osc1_tones_n1` to `run-osc1_tones_n3`, `run-osc1_start_slots`, `run-osc1_cmd_checks`, `run-osc1_sync_pending`, `run-osc1_overload`, `run-osc1_overload_swap`, `run-osc1_swap`, `run-osc1_stop_idle`, `run-osc1_slots_write`, `run-osc1_reset`, `run-osc1_apb_regs`, `run-osc1_random_1`, `run-osc1_random_2` |
| OSC1 tones from the DUT's bitstream against the thesis's equations, N = 1 to 3 | worst frequency 0.00015 bins (limit 0.00826), amplitude -0.057 dB (limit 0.218), phase 0.0114 rad (limit 0.0254), in the slot samples and in every image of the amplifier model's envelope | the specification's limits | `run-osc1_tone_measure_n1`, `run-osc1_tone_measure_n2`, `run-osc1_tone_measure_n3` |
| OSC1 three tones at once, N = 3 | SNR against the floating-point model +0.07, +0.32 and +0.47 dB, noise against the prediction -0.39, +0.14 and +0.47 dB | 1 dB, 2 dB | `run-osc1_multitone` |
| OSC1 observation of one tone | tone reading +0.0017 dB from the model's value (limit 0.029 dB), channel ratio -0.008 dB from the FFT (limit 0.120 dB), every read equal to the model | the specification's limits | `run-osc1_obs_tone` |
| OSC1 amplitude beyond the stable one, N = 3 | slot 0 at 1.25 (the stable amplitude is 0.25) overloads 403 times, every restart reloads the initial conditions of every running slot (1,209 slot restarts checked), recovery 0 samples after the last restart, and after a swap to stable tones every tone and image within its limit (worst amplitude -0.060 dB, limit 0.261) | match within 64 samples, tone back | `run-osc1_overload_tone` |
| one-lane loop with the oscillator states against the bit-exact model | every decision bit at N = 1 to 3, with overload and swap restarts, sync loads, idle slots and random runs | every bit | `run-loop1_*` |
| loop against the bit-exact model, orders 2 to 8 | every decision bit, swaps at every lane, about 4,100 overload restarts | every bit | `run-loop_basic`, `run-loop_swap_lanes`, `run-loop_random_1`, `run-loop_random_2`, `run-loop_overload` |
| SNR against the floating-point model, mean of the four tone phases 0, pi/2, pi and 3 pi/2 of the cosine at the first of the 65,536 samples | 21 of 22 levels within 1 dB, worst -4.77 dB (inverse Chebyshev order 4 at -10 dBFS, one overload restart in the fixed-point loop) | within 1 dB | `run-snr_points` |
| in-band noise against the linear prediction | without dither 9 of 11 points within 2 dB, worst 3.1 dB. With dither 10 of 11, worst 2.4 dB | within 2 dB | `run-snr_shape` |
| recovery after overload | 0 samples to match the model again (19 overloads) | at most 64 samples | `run-snr_recovery` |
| tones at multiples of fs/4, center 0.25 | none above the limit (fs/4 at least 45 dB below the in-band floor), SNR within 0.3 dB of the floating-point model | no quarter-rate tones | `run-snr_quarter` |
| interpolator passband ripple over +-10 MHz, images | 0.015 dB, highest image 115.8 dB down | 0.05 dB, 70 dB | `py:dv/unit/int/test_int_taps.py` in `make test` |
| front-end arithmetic error | -120.4 dBFS in 20 MHz, largest spur -116.0 dBc. In the 24 MHz band of the tightest test point (inverse Chebyshev order 8) the error is 17.9 dB below the modulator's in-band noise, taken from its peak SNR in `run-snr_points` | 15 dB below the modulator's in-band noise | `py:dv/unit/nco/test_nco_table.py` in `make test` |
| bank preparation time | 2,181 cycles at order 8 | at most 4,096 cycles | `run-eng_cset_seed3` and the other `eng_cset` tests |
| OSC1 bank preparation time, three slot sets | 2,969 cycles at order 8 | at most 4,096 cycles | `run-eng1_slot_sets`, `run-eng1_slot_extremes`, `run-eng1_slot_errors` |
| line and branch coverage of the RTL of the three builds, cover points of the checkers | over the 268 Verilator tests of the CI run of commit `23b68c5`, on instrumented images: 2,492 of 2,492 line points and 2,153 of 2,153 branch points, with the points of 7 exclusions with reasons left out, and 28 of 28 cover points hit (the `hk_sum` clamp points and the new points of the ingress, queue and observation checkers among them). The instrumented images take about 60 % more CPU time to build at the top and 60 to 100 % more to simulate | 90 % of lines and of branches, every cover point | `make coverage` |
| mutants | 51 rows, all run in CI. 46 killed, among them the `hk_osc` rows M36 to M39, the `hk_lf_slot` rows M40 to M43, the `hk_lf_eng_slot` rows M44 to M46 and M48, the x-term and loop core rows M49 and M50, the rows M51 to M57 drawn on the lines that the TX4D work added to `hk_sum`, `hk_reg`, `hk_seq` and the engine, and M58 and M59 drawn on the late decision term (`hk_lf_late`), 3 proved equivalent with eqy, 2 waived with their reasons (M19, and M23, whose eqy proof no longer closes since `hk_seq` reads its type set from `SEQ_TYPES`). All 51 rows ran in the CI run of `23b68c5`, where they follow their lines, which moved with the flush count changes. Rows that left the table: three that slang refuses, and M01, M16, M28, M34 and M47 whose lines are gone | no survivor without a test, a proof or one of two waivers | `make mutants-ci` |
| formal proofs (SymbiYosys) | overload detector: flag from the whole values for every carry-save split, restart lane and sample, masks and valid bits, at four lanes and one lane, proved without bound (k-induction), every cover reached. Command queue with a depth of 4 and a 10-bit time word, at four lanes, at one lane and at band B's type set: push outcomes, level, every command on its sample with its arguments or rejected, flush, and at band B's set every other code refused and never staged, with the flush count of every accepted command until its sample reaches the lane port, proved without bound (k-induction, 4 steps) in 314 s, 303 s and 117 s of CPU time in a run of the queue tasks alone on commit `b24f672`, every cover reached. All nine tasks pass in the CI run of commit `23b68c5` | proofs at small sizes | `make formal` |
| `hk_reg` synthesis at the slow corner, read data registered | 10,891 cells, worst setup slack +149.5 ps (WC, from an APB input to the observation start), worst hold slack +40.8 ps (BC), before placement | no negative slack at 600 MHz | `syn/run_flow.sh hk_reg synth` |
| unit layouts on ASAP7 at 600 MHz (RTL commits in the layout table below) | worst setup slack at WC and worst hold slack at either corner: `hk_int` (21,113 cells) +136.8 and +24.1 ps, `hk_reg` (15,426 cells) +91.3 and +24.4 ps, `hk_ing` (9,673 cells) +26.6 and +10.6 ps, `hk_time` +325.4 and +8.2 ps, `hk_out` +545.1 and +23.2 ps, `hk_osc` +67.3 and +16.1 ps. `hk_seq` (28,654 cells) +29.2 and +32.8 ps, after the first layout of the flush count changes missed setup by 45.8 ps after the global route on the path from `reg_ready` into the flush count. No DRC violation, global route overflow or unrouted net in any of them. The loop closure at one resonator routes globally with no overflow since its ports are timed from the clock tree, and is not detail-routed. The closure at four resonators is placed with -102.5 ps of setup slack after the clock tree and its repair | no negative slack at either corner, no DRC violation, no unrouted net | `make pnr-hk_int`, `make pnr-hk_reg`, `make pnr-hk_ing`, `make pnr-hk_time`, `make pnr-hk_out`, `make pnr-hk_osc`, `make pnr-hk_seq`, `make pnr-hk_loop_closure` |
| `hk_obs` synthesis at the slow corner | 96,979 cells, worst setup slack +144.4 ps (WC, the squarer of the power accumulator), worst hold slack +30.8 ps (BC), before placement | no negative slack at 600 MHz | `NUM_CORES=2 syn/run_flow.sh hk_obs synth` with `rtl/hk_obs*.v` |
| loop timing slice (`hk_loop`), before placement | 714,961 cells. Worst setup slack at WC +134.5 ps (x-term section), every loop path +182.6 ps or more (stage B into the base register +193.9 ps), before the loop timing changes -1054.4 ps. Worst hold slack at BC +30.8 ps | no negative slack at 600 MHz | `SYNTH_HIERARCHICAL=1 NUM_CORES=4 make timing-loop` |
| synthesized netlists against the model | On commit `b24f672`: the whole `hk_tx4` netlist (987,943 cells) passes `tx4_e2e_order2`, `tx4_cmd_flush`, `tx4_load_ingress` and `tx4_prep_status` (438,422 checks, 0 errors), the whole `hk_osc1` netlist (663,382 cells) passes `osc1_tones_n1`, `osc1_cmd_flush` and `osc1_prep_status` (203,679 checks, 0 errors), and the whole `hk_tx4d` netlist (1,130,564 cells) passes `tx4d_e2e_order8`, `tx4d_cmd_flush`, `tx4d_load_ingress` and `tx4d_prep_status` (850,663 checks, 0 errors). From unknown flip-flops through reset in Icarus, all three builds with the loop core and x-term section (TX4, TX4D) or the slot core (OSC1) from the RTL, and the whole `hk_tx4` and `hk_osc1` netlists: every control output known in all 339 cycles, reset values, `ID` read and refused write | every bit, every control output known | `make netlist-sim`, `NETLIST_BUILD=osc1 make netlist-sim`, `NETLIST_BUILD=tx4d make netlist-sim`, `make netlist-xreset` with the same three builds, `NETLIST_RTL_PATH= make netlist-xreset` (also with `NETLIST_BUILD=osc1`) |
| whole block (`hk_tx4`), before placement | With the kept product copies and the late decision term (RTL of commit `828e3c1`): 988,049 cells, 131,253 um2, worst setup slack at WC -0.9 ps reg2reg (the loop core, from a state decision copy through the late term and the adder that resolves the state into a product's resolved state copy), quantizer loop +387.7 ps, +257.8 ps in2reg, +392.0 ps reg2out, +249.2 ps in2out, hold at BC +2.4 ps, with the reset net left out (`doc/timing.rst`, section "Whole builds with the kept copies and the late decision term"). Before them: 976,399 cells, 129,992 um2 (RTL of commit `93d44e9`, restart clears at the point of use). With the unbuffered synchronized reset left out of timing, worst setup slack at WC +64.5 ps reg2reg (the NCO mixer), +285.2 ps in2reg, +339.6 ps reg2out and +244.2 ps in2out, the loop core +193.0 ps and the x-term section +111.3 ps. Worst hold slack at BC +2.4 ps. The first run, on commit `2691674`, missed by 45.5 ps from `paddr` through the push into the flush interrupt, which `hk_seq` now selects after its add. With the reset net, -335,033.4 ps | no negative slack at 600 MHz | `SYNTH_HIERARCHICAL=1 NUM_CORES=3 make synth` (`NUM_CORES=2` for the run of `828e3c1`) |
| OSC1 build (`hk_osc1`), before placement | On commit `828e3c1`, the same commit as the TX4 run above: 659,613 cells, 88,564 um2, worst setup slack at WC +72.0 ps reg2reg (the slot core's tree cycle), +153.0 ps in2reg, +662.1 ps reg2out, +164.4 ps in2out, hold at BC +30.8 ps, with the reset net left out. Before: 664,135 cells, 88,760 um2 (RTL of commit `93d44e9`, the same commit as TX4). With the reset net left out, worst setup slack at WC +94.4 ps reg2reg (the slot core's tree cycle), +220.8 ps in2reg, +644.3 ps reg2out and +168.6 ps in2out. Worst hold slack at BC +28.3 ps | no negative slack at 600 MHz | `SYNTH_HIERARCHICAL=1 NUM_CORES=2 make synth-osc1` |
| TX4D latency of each band, before and after an underflow, late samples and a dropped burst on the other band, and after full-scale overload episodes | band A 57.88 to 58.00 samples, band B 57.88 to 57.99 samples over six windows; 57.84 to 58.00 after the overload episodes (correlation of the amplifier model's output with each band's input on its own port) | fixed L_TX of 58 samples in both bands | `run-tx4d_ingress_events`, `run-tx4d_overload_fullscale` |
| TX4D bitstream against the model, orders 4 and 8 | a tone in each band from its own port, retunes, phase-reset hops and gain changes of both bands on exact samples, swaps to a bank that moves band B's zeros: every bit, both treadys, irq and read equal | every bit | `run-tx4d_e2e_order4`, `run-tx4d_e2e_order8` |
| TX4D commands of both queues | retunes of both bands on lane 3 of one sample, both queues on one sample on every lane, band B refusals of every other type (PSLVERR, no counter), band A pushes accepted beside a band B command 2.4 million samples ahead and beside a full band B queue, interleaved command registers: every bit and read equal | exact sample, no command lost | `run-tx4d_cmd_timing`, `run-tx4d_queue_independence` |
| TX4D sync, reset, backpressure and two instances | a load flushing 4 band A and 2 band B commands and both memories, three resets in mid-burst with an access and a beat on each port in the first cycle after reset, each memory full alone and both, two instances with different histories: every bit equal, zero skew | every bit, zero skew | `run-tx4d_sync_pending`, `run-tx4d_reset_traffic`, `run-tx4d_backpressure`, `run-tx4d_two_instance` |
| TX4D swaps and overload | swaps between a single-band and a dual-band bank on overload restarts at lane 0 and lane 2, full scale on both bands beyond the stable amplitude (186 restarts), every bit equal from each restart on; two swaps 16,756 samples apart both take effect and a swap 64 samples after another is rejected once | every bit, recovery within 64 samples, the specified swap spacing | `run-tx4d_swap_overload`, `run-tx4d_overload_fullscale`, `run-tx4d_swap_spacing` |
| TX4D clamp | gains up to 0xFFFF in both bands: 209 clamped samples, `CNT_CLAMP`, `IRQ.CLAMP` and `irq` equal to the model | counted as specified | `run-tx4d_clamp` |
| dual-band bank in TX4, then rewritten for one band | every bit equal before and after the rewrite with 24-bit `D` words | every bit | `run-tx4_dual_bank` |
| dual-band SNR points on the loop RTL (Butterworth order 8 at 0.15 and 0.35, Chebyshev order 8 at 0.2 and 0.23, Butterworth order 4 at 0.05 and 0.45, bandwidth 0.01 each) | per band, SNR within -0.65 to +0.36 dB of the floating-point model at the peak-SNR level and 10 dB below (peak SNR 35.9 to 38.2 dB), in-band noise -0.7 to +0.8 dB from the linear prediction, recovery 0 samples after 17 overloads | 1 dB, 2 dB, 64 samples | `run-snr_dual_points`, `run-snr_dual_shape`, `run-snr_dual_recovery`, `make loop-snr` |
| `hk_sum` and expansion engine layouts | `hk_sum` 978 cells, setup +115.0 ps at WC, hold +10.8 ps (WC) and +43.2 ps (BC). `hk_lf_engine` 37,780 cells, setup +346.8 ps at WC, hold +19.5 ps (BC). No DRC violation or unrouted net in either | no negative slack at either corner | `make pnr-hk_sum`, `make pnr-hk_lf_engine` |

A fresh clone with an empty HOME ran all of `.ci/run` on commit `23b68c5`
in 42 minutes 57 seconds on 8 cores and passed. The machine also built the
OSC1 and TX4D netlist images and ran netlist simulations at the same time, so
the time is not a figure of CI alone. Lint (with the Verible format check) and
elab of the three builds and the formal proofs passed (9 of 9 tasks), `make
test` ran 289 entries, 287 passed and the 2 tests with known failing checks
read KNOWN, `make coverage` passed (2,492 of 2,492 line points and 2,153 of
2,153 branch points, 28 of 28 cover points, 268 tests), and the mutants gave
46 killed, 3 proved equivalent and 2 waived, with all 51 rows run. The build
folder held 1.7 GB at the end. Commit `23b68c5` holds every RTL change of the
flush counts, the preparation status and the flush sum of `hk_seq`, and the
later commits change only documents, which no CI phase reads.

The CI run of commit `d5837b7`, before the flush sum of `hk_seq` was
rearranged, also passed, in 36 minutes 36 seconds.

The CI run of commit `b940dcd` before the flush count changes took 14 minutes
17 seconds on 8 cores, with 5,898 s of CPU time, and passed with 272 entries.
Commits between it and the flush count changes changed the floating-point and
release 1.0 models, the slot vectors and the model tests that `make test`
runs, and no CI run was made of them alone.

The CI run of an earlier submission (the tree of commit `828e3c1`) failed:
the CI machine's disk filled during the mutants, so six mutant images did
not build and the copy of a seventh raised an error. On this machine a fresh
`.ci/run` of that tree left 15 GB in its build folder, 6.5 GB of it in the
object folders of the test images and 6.8 GB in the mutant copies, each with
its image. Since then an image keeps only its binary, a mutant copy is removed
once its row is decided, a mutant image that does not build after slang took
the line fails the run instead of leaving the table, and `.ci/run` prints the
free disk before and after.

On two cores (`taskset -c 6,7`) of the same machine, loaded by three
whole-build syntheses and a layout, a fresh clone with a new, empty HOME
folder ran all of `.ci/run` on
commit `2bc52d3`, with the same code as `b940dcd`, in 52 minutes 38 seconds
and passed with the same results, its build folder at most 2.0 GB.
The earlier TX4D run on commit `f13a120` took 24
minutes 33 seconds with 7,386 s of user CPU time.
The release run on commit `bb9f33d` took
18 minutes 60 seconds on 8 cores for the two builds of release 1.0.

On two cores of the same shared machine (`taskset -c 4,5`, so `make test`
runs two jobs), a fresh clone with an empty HOME ran all of `.ci/run` on
commit `bc8b04e`, with coverage and the formal proofs in CI, in 62 minutes
7 seconds with 6,431 s of CPU time, and passed with the same results. The
machine was loaded for the first 40 minutes of that run and quiet after. An
earlier two-core run of commit `a89d256`, before coverage, the formal proofs
and the compiler cache joined CI, took 56 minutes 20 seconds. Both are well
inside the 120-minute limit of CI, as is the two-core run of the tree with
TX4D above.

Three changes cut work that was done twice. Every image compiles through
ccache, and the mutant copies share the cache of the tree, so a mutant
recompiles only the C++ files its changed line touches (the 12 `hk_seq`
mutants ran in 199 s with two jobs on the loaded machine, where one uncached
build of their image took 102 s). The image
key is taken from trimmed text, so the observation tests no longer build a
copy of the top-level image. The tests run once, on images with coverage, and
`make coverage` only merges their data.

## Layouts

Every design or piece in the table was laid out with the stock OpenROAD flow
on ASAP7 at 600 MHz, from `syn/config.mk` and `syn/constraint.sdc`, with its
own 500 ps port budgets (`doc/timing.rst`, section "Layout"). A reduced size
is a parameter value of the shipped RTL, and the reduced configuration has its
own bit-exact test against the model. Slack is in ps, setup at the slow corner
and hold at the worse of the two corners. A design passes with no negative
slack, no DRC violation and no unrouted net.

| design | size parameters | what it leaves out | cells | setup, hold | DRC, unrouted | result | RTL commit | make target |
|---|---|---|---|---|---|---|---|---|
| `hk_int` | as shipped, four lanes | nothing | 21,113 | +136.8, +24.1 | 0, 0 | pass | `4adac45` | `make pnr-hk_int` |
| `hk_seq` | as shipped, four lanes, 32 entries | nothing | 28,654 | +29.2, +32.8 | 0, 0 | pass (the first run of the flush count changes, on `62a42d0`, missed setup by 45.8 ps after the global route) | `b24f672` | `make pnr-hk_seq` |
| `hk_reg` | as shipped, TX4 map | nothing | 15,426 | +91.3, +24.4 | 0, 0 | pass | `b105dec` | `make pnr-hk_reg` |
| `hk_ing` | as shipped, 128-entry sample memory macro | nothing | 9,673 | +26.6, +10.6 | 0, 0 | pass | `b105dec` | `make pnr-hk_ing` |
| `hk_osc` | as shipped, three slots | nothing | 7,871 | +67.3, +16.1 | 0, 0 | pass | `07a147c` | `make pnr-hk_osc` |
| `hk_time` | as shipped | nothing | 3,431 | +325.4, +8.2 | 0, 0 | pass | `b7f53a1` | `make pnr-hk_time` |
| `hk_out` | as shipped, four lanes | nothing | 238 | +545.1, +23.2 | 0, 0 | pass | `b7f53a1` | `make pnr-hk_out` |
| `hk_sum` | as shipped, four lanes, TX4D | nothing | 978 | +115.0, +10.8 | 0, 0 | pass | `3612bfd` | `make pnr-hk_sum` |
| `hk_seq_b` (band B's queue, `hk_seq` at `SEQ_TYPES` = `HK_CMD_TYPES_BAND_B`) | as shipped in TX4D, four lanes, 32 entries | nothing | 27,008 | +48.5, +30.3 | 0, 0 | pass | `b24f672` | `make pnr-hk_seq_b` |
| `hk_reg_tx4d` (`hk_reg` at `BUILD_TYPE` = `HK_BUILD_TX4D`, with `hk_reg_band`) | as shipped, TX4D map | nothing | 19,964 | +95.0, +26.8 | 0, 0 | pass | `04f50e3` | `make pnr-hk_reg_tx4d` |
| `hk_nco_mix` (one of the four lanes of `hk_nco`) | as shipped | the phase generator and the taps of `hk_nco` | 21,211 | +79.0, +26.4 | 0, 0 | pass | `efe5899` | `make pnr-hk_nco_mix` |
| `hk_nco_phase` (phase generator of `hk_nco`) | as shipped | the mixers and the taps of `hk_nco` | 4,585 | +327.8, +9.2 | 0, 0 | pass | `efe5899` | `make pnr-hk_nco_phase` |
| `hk_obs_power` (power accumulator of one `hk_obs` channel) | as shipped | the rest of the channel and the shared part | 7,523 | +337.8, +13.5 | 0, 0 | pass | `efe5899` | `make pnr-hk_obs_power` |
| `hk_obs_mix` (mixer of one `hk_obs` channel) | as shipped | the rest of the channel and the shared part | 10,676 | +561.6, +20.5 | 0, 0 | pass | `128753e` | `make pnr-hk_obs_mix` |
| `hk_obs_presum` (presum of one `hk_obs` channel) | as shipped | the rest of the channel and the shared part | 14,417 | +466.5, +26.4 | 0, 0 | pass | `128753e` | `make pnr-hk_obs_presum` |
| `hk_obs_cic` (CIC of one `hk_obs` channel) | as shipped | the rest of the channel and the shared part | 28,618 | +319.2, +30.7 | 0, 0 | pass | `128753e` | `make pnr-hk_obs_cic` |
| `hk_lf_engine` (expansion engine, with the dual-band center select) | as shipped | the constant sets of `hk_lf_cset` around it | 37,780 | +346.8, +19.5 | 0, 0 | pass | `515332e` | `make pnr-hk_lf_engine` |
| loop closure (`hk_loop_closure`) | `LANES = 4`, `RES = 1`, every word at full width (bit-exact test `loop_res1`) | the x-term section, the constant sets and the engine (registers drive their outputs), and resonators 2 to 4 | 79,024 after synthesis, 84,083 after the global route | +4.8, +18.4 after the clock tree; +1.2 after the global route | global route with no overflow; the detailed route needs more than the 24 GB of the machine (killed at 24.2 GB in its first iteration) | miss (not routed, and three loop groups under the 50 ps the closure rule asks for after the clock tree) | `cdbea75` | `make pnr-hk_loop_closure` |
| loop closure at the shipped order | as above with `RES = 4`, the late decision term and kept product copies | the x-term section, the constant sets and the engine | 268,822 after synthesis, 284,737 after placement | -192.7, +11.6 after the clock tree, -102.5, +11.6 after the flow's repair | placed only | miss | `1436624` | `make pnr-hk_loop_closure_r4` |
| one-lane loop closure of OSC1 (`hk_slot_closure`: slot core, quantizer and overload detector at one lane) | `RES = 4` as OSC1 ships it | the constant sets and the engine (a register chain of 25,444 bits drives the constant inputs), `hk_osc` and the rest of the build | 430,495 after synthesis (322,476 in the slot core), 422,690 after placement | -269.3 (tree cycle to the partial base), -20.2 (from the harness's constant chain) after the clock tree, before repair; the flow's repair stood at -222.5 after 40 min and was stopped | placed only | miss | `413a339` | `make pnr-hk_slot_closure` |

The TX4D work changed two laid-out units. `hk_reg` gained the second center
words and band bits of the banks, and in TX4D the band B rows of
`hk_reg_band`. The `hk_reg` row above is of the release 1.0 map, and the
`hk_reg_tx4d` row is the TX4D register block. `hk_seq` gained the
`SEQ_TYPES` parameter, and at its default a Yosys equivalence check proved it
equal to the laid-out version. Band B's queue is laid out at its own type set
(`hk_seq_b`). `hk_nco` (84,619 cells) and `hk_obs` (96,979 cells) are laid out piece by
piece (`doc/timing.rst`, section "Submodules of hk_nco and hk_obs"). Every
piece passes, and the logic that `hk_nco` and `hk_obs_chan` hold outside
their submodules has no layout. The whole loop and the three whole
builds were not laid out, because they are past what the flow routes in the
memory of our machines. The slot core of OSC1 is placed in a one-lane closure
and not routed, because alone it has more ports than its die has pin places.

The flush counts and the preparation status changed `hk_seq`, `hk_ing`,
`hk_reg` and `hk_osc`, and their rows above and those of `hk_seq_b` and
`hk_reg_tx4d` are layouts of the changed RTL. The RTL of each of these units
is the same at its row's commit as at `b24f672`. The first layout of the new
`hk_seq` missed setup after the global route on the path from `reg_ready`
into the flush count, and the swap term of that count is now selected after
the add (`doc/timing.rst`, section "Layouts after the flush count changes").
No ECO or metal change was used.

## Known issues

Each line is also in `dv/known_failures.txt` when it is a failing check.

* The specification describes the three-block machine (section "Loop machine
  for wires" above), while the loop RTL of all three builds still runs the
  two-block machine of release 1.0. Until the RTL changes, every bit-exact
  test compares the RTL with the release 1.0 models (`hkmodel.loop`,
  `hkmodel.osc`, `hkmodel.top`, `hkmodel.osc1top`), which implement the loop
  sections of the specification as they stood at release 1.0 (the number
  formats, Expansion engine, Block machine, Restart and Overload of the loop,
  the stage table from D = 2 to D = 5, and the OSC1 slot loop). Those models
  are removed when the RTL changes. The new machine is in `hkmodel.loop3` and
  `hkmodel.osc3` and has no RTL, tests at the ports, synthesis or layout yet.
* The OSC1 RTL does not refuse an `OSC_SLOTS` write whose access phase begins
  in the cycle of an armed sync pulse or in the three cycles after it
  (*Interface specification*, OSC1 build, Slots). It takes such a write as at
  any other time.
* Under the specified machine, preparation accepts two banks that release
  1.0 refuses for `SG > THR`: the inverse-Chebyshev test point at 0.4 and
  order 6, whose floating-point loop is unstable, and the dual-band
  inverse-Chebyshev bank at 0.096 and 0.428 of order 6. The wider state word
  lets their threshold grow to 32 (`make loop3-study`). A support rule that
  refused them again would refuse supported banks with them.
* In the bit-exact model of the specified machine, the inverse-Chebyshev test
  point of order 4 at -10 dBFS, its peak-SNR level, is -1.29 dB from the
  floating-point loop on the mean of four tone phases (`make loop3-study`),
  so it misses the 1 dB target there as the release 1.0 RTL does (-4.77 dB,
  below). Every other point and level of the twelve test points and the three
  dual-band points is within 1 dB in the model.

* TX4D meets 600 MHz at the slow corner only before placement and with the
  synchronized reset left out of timing (+27.9 ps, `SYNTH_HIERARCHICAL=1
  NUM_CORES=3 make synth-tx4d` on the RTL of commit `828e3c1`, on the loop
  core's path into the resolved state copies; `doc/timing.rst`, section
  "Whole builds with the kept copies and the late decision term"). Every
  unit that TX4D added or changed has a layout that passes (`hk_sum`, the
  expansion engine, band B's queue and the TX4D register block), but the
  build as a whole was not placed.
* The latency windows of the TX4D tests use a dual-band Butterworth bank of
  order 8 and bandwidth 0.04. With an order-4 bank of bandwidth 0.02, a Python
  copy of the testbench's correlation read about 44.5 samples in both bands on
  the model's bitstream, so the latency figure of that measurement depends on
  the bank. The bitstream itself equals the model in every TX4D test, and the
  copy was not kept.
* Mutant M23 in `hk_seq` is waived. Its eqy proof held until `hk_seq` took
  its type set from `SEQ_TYPES`; the mutated loop now reads one bit past the
  five type bits, which simulation reads as zero and eqy leaves undefined.

* `snr_points`: the inverse-Chebyshev bank of order 4 at -10 dBFS, its
  peak-SNR level, differs from the floating-point model by -4.77 dB on the mean
  of the test's four tone phases. The RTL equals the bit-exact model in every
  sample of these runs. A second study of the cause (`make snr-const-width`,
  outside CI, and *Loop coefficient design*, section "Wider words and other
  roundings") ran the fixed-point loop over 64 tone phases: on average it is
  +0.25 dB from the floating-point loop at this level (standard error 0.33 dB)
  and -0.17 dB at -20 dBFS, so the loop loses nothing on average. The
  floating-point loop's own SNR scatters by 1.93 dB between phases at this
  level, the test's four phases sit 2.5 dB above the 64-phase mean, and one of
  its runs has a rare overload restart. Only 30 fraction bits in both the
  constants and the states make every run follow the floating-point loop's
  decisions, at about twice the bits of the loop trees, and other roundings of
  the constants do not help. The word formats stay as they are, and the miss
  stands. On the test's four phases the same bank is within 0.21 dB at
  -20 dBFS, and every other level is within 0.78 dB. On other tone phases
  Target 3 is missed at two more levels (same section): at -20 dBFS, 7 of 32
  four-phase sets of this bank are more than 1 dB from the floating-point
  loop, and the inverse-Chebyshev bank of order 8 loses 0.63 dB on average at
  -24 dBFS, so some of its four-phase sets fall beyond 1 dB.
* `snr_shape`: without dither, the Chebyshev and elliptic banks of order 4
  have up to 3.1 dB less in-band noise than the linear prediction, and the
  floating-point model shows the same. Their quantization error is not white
  (its in-band density is 2.4 and 1.9 dB below its mean, at a quantizer gain
  near 20). With dither, the inverse-Chebyshev bank of order 4 is 2.4 dB below
  the prediction (floating-point model 2.0 dB), because at a quantizer gain
  near 0.2 the level-7 dither cannot whiten its error. Every other dithered
  run tracks within 1.7 dB.
* The inverse-Chebyshev test point (0.4, 0.01, 80 dB) is unstable at order 6,
  as *Time-interleaved variable bandpass sigma-delta modulators*, Table 8
  reports, and preparation in the release 1.0 machine refuses its bank (cause 6, `SG` = 1.17 `THR`). At
  order 4 the 29-bit base word gives the bank a threshold of 16. Its
  floating-point loop runs without overload from -40 to -2 dBFS on the test's
  four phases (peak SNR 53.3 dB at -10 dBFS), with the miss above at its
  peak, while the fixed-point loop can restart on overload at -20 dBFS on a
  steady tone (4 restarts in about 33 million samples at that level). At
  order 8 the floating-point loop restarts in 4 of 64 runs at -14 dBFS
  (*Loop coefficient design*, section "Wider words and other roundings"),
  where the same table reports instability for two and four paths.
* The loop misses 600 MHz with wires. The four-lane closure at the shipped
  four resonators (`make pnr-hk_loop_closure_r4`, `doc/timing.rst`, section
  "Loop closure at four resonators, placed") was placed with its clock tree
  three times. With the loop of release 1.0 it had -411.5 ps of setup slack
  at the slow corner after the clock tree, in the stage B, quantizer and
  restart control paths. Keeping one resolved state copy per product
  (`hk_copy_en`) and adding the late decision term after the base register
  (`doc/loop_design.rst`, section "Late decision term after the base
  register") brought it to -192.7 ps (commit `1436624`), and to -102.5 ps
  after the flow's timing repair of the clock tree stage, with nine of the
  ten loop path groups below the 50 ps that the closure rule asks for after
  the clock tree. Wires across the 308 um
  core take 150 ps to 400 ps from every loop path that crosses it, so the
  loop needs a longer recursion (for example a third interleaved chain, which
  gives the state recursion three cycles) or a placement that keeps each
  tree with its registers. The first is the three-block machine, planned,
  reviewed and specified, and not built. The closure at one resonator
  now routes globally with no overflow (+1.2 ps of setup slack after the
  global route) since its ports are timed from the clock tree, but three of
  its loop groups keep less than 50 ps after the clock tree, and its detailed
  route was stopped by the out-of-memory killer at 24.2 GB in its first
  iteration, so it has no routed figure. The slice has 714,961 cells, about three times the estimate
  of 250,000 cells, and its x-term section is 44 % of the area.
* The slot core of OSC1 misses 600 MHz with wires. In the one-lane closure
  at the shipped four resonators (`make pnr-hk_slot_closure`, commit
  `413a339`, `doc/timing.rst`, section "One-lane loop closure of OSC1,
  placed") its tree cycle has -269.3 ps of setup slack at the slow corner
  after the clock tree, before the flow's repair, and eight of its eleven
  groups are below the 50 ps that the closure rule asks for (the quantizer
  loop -164.2 ps). The flow's repair of the clock tree stage stood at
  -222.5 ps after 40 min and 1,620 iterations and was stopped. It had +72.0 ps before placement in
  `make synth-osc1`. No fix was tried: the tree cycle computes S(r+2), the
  base and the partial base from the state resolved in the cycle before, so
  a fix changes the slot core's block machine. That change is the one-lane
  part of the three-block machine, planned, reviewed and specified, and not
  built. The harness's constant chain misses hold by 20.2 ps at 61 endpoints
  before repair; in OSC1 those inputs are quasi-static words of `hk_lf_cset`.
* TX4 misses 600 MHz at the slow corner by 0.9 ps before placement, with the
  synchronized reset left out of timing (`SYNTH_HIERARCHICAL=1 NUM_CORES=2
  make synth` on the RTL of commit `828e3c1`, `doc/timing.rst`, section
  "Whole builds with the kept copies and the late decision term"). The path
  runs from a state decision copy through the late term of a state entry and
  the 26-bit adder that resolves the state pair, whose last ten carries are a
  ripple of MAJ cells, into a product's resolved state copy. It met by
  +64.5 ps on commit `93d44e9`, before the kept copies and the late decision
  term, which moved the quantizer loop from +193.0 to +387.7 ps. A carry tree
  for the resolving adder was not tried. OSC1 meets by +72.0 ps on the same
  commit (its slot core's tree cycle), and neither build has been placed.
  The whole builds of commit `b24f672`, whose RTL holds the flush count and
  preparation status changes, were synthesized for the netlist simulations,
  but their timing was not read, so no whole-build timing is on record for
  the current RTL.
* A sync load now clears only the registers whose contents outlive it, and
  no restart copy drives more than 446 loads in the generic netlist
  (`make restart-loads`, `doc/timing.rst`, section "Restart clears at the
  point of use"). What the copies and their buffer trees cost after placement
  is known only for the units that were laid out.
* In a unit run of the slot core (`syn/run_flow.sh hk_lf_slot synth`) the
  `stab_restart` input misses the unit's 500 ps input budget by 18.6 ps. In
  the build it starts at a flop of `hk_stab`, and the path meets.
* In a unit run of `hk_nco` the stream input `int_q` misses the 500 ps unit
  input budget by 178.5 ps into the mixer. In `hk_tx4` that input comes from
  a register of `hk_int`, and the unit meets (+247.7 ps).
* SymbiYosys proves the overload detector without bound at four lanes and
  at one lane, and the command queue without bound at four lanes and at one
  lane with a queue of 4 and a 10-bit time word (`make formal`, in CI, 4 to
  12 minutes on the loaded shared machine). The queue proof does not run at
  the build sizes, and it leaves out command times 2^(w-1) to 2^(w-1) + 127
  samples after `t_out` for a w-bit word, which pass the lead check and can
  wait in staging for half a wrap (see `doc/formal.rst`). That no state
  register wraps is checked by assertions in simulation, not by a proof.
* At one lane, `hk_lf` does not reuse the four-lane block core and engine.
  Its branch for `LANES = 1` holds a slot core (`hk_lf_slot` with its stages)
  and a slot engine (`hk_lf_eng_slot`), because the one-lane loop keeps a
  state per slot and the 62-bit oscillator rows, for which the four-lane
  core has no place. `hk_lf_cset`, `hk_qz`, `hk_stab`, `hk_out`, `hk_obs`,
  `hk_seq` and `hk_time` are the same modules at both lane counts.
* In OSC1, k1 is a word with 28 fraction bits and not a three-digit word
  like the bank coefficients, because no three-digit k1 keeps k0 small
  enough for a stable tone (`doc/interface.rst`, section "OSC1 build").
* Mutant M31 in `hk_obs_power` changes only an internal settled flag that no
  port of `hk_obs` reads. It is killed by the bound checker's assertion that
  the power sum holds while that flag is up, not by a difference at the ports.
* The netlist simulations of commit `b24f672` run only four tests on TX4
  and TX4D and three on OSC1 (`doc/timing.rst`, section "Netlist
  simulation"). Every other test runs on the RTL alone.
* The observation checker (`hk_obs_cic_sva`) checks the bound of the CIC
  output on the decimated samples of a measurement. A measurement that a
  `START` or a load abandons keeps only the samples whose last block was in
  the decision register by then, and of those the samples that the CIC
  normalizes at the new ratio are not checked, because the specification
  does not say which decimated samples an abandoned measurement has.
* The X check of the whole TX4 netlist takes 12.6 GB in Icarus, so it runs
  only on a machine with no other large run, and by default `make
  netlist-xreset` takes the loop core and the x-term section from the RTL
  (`doc/timing.rst`, section "Netlist simulation"). The whole `hk_tx4d`
  netlist was not X-checked, only the one with these two sections from the
  RTL. At the 12.7 KB per cell of the TX4 run it would need about 14.4 GB.
* `make coverage` counts the statement blocks and the arms of `if`, `case`
  and `?:` in the RTL. A continuous assignment without `?:` has no point, and
  no toggle or expression coverage is collected, so its 100 % does not show
  that every bit of a datapath has moved.
* Only the units in the layout table are laid out (`make pnr`,
  `doc/timing.rst`, section "Layout"). `hk_nco` (84,619 cells), `hk_obs`,
  the loop and the whole builds are too large to lay out whole here.
  `hk_nco` and `hk_obs` are laid out in pieces, and the glue logic of
  `hk_nco` and of an `hk_obs` channel outside those pieces has no layout. Every
  layout uses the unit's own 500 ps port budgets, so the in2out paths of
  `hk_reg`, `hk_ing` and `hk_osc` are tighter than in the block.
