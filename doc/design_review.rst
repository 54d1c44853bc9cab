Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported the faults they could
show. A second round of cases from reading the plan followed. The table keeps
each finding with its fix and the test or run that covers it. The last column
names make targets and tests of this repository, and says plainly where a run
is still missing.

A third round reviewed the later specification work in the same way: the
observation path, the registered read data and the revised bank format and
threshold rule (rows D1 to D6), and the OSC1 specification (rows S1 to S7).

Rows T1 to T9 are faults in later specification and design changes that were
found by working concrete cases during verification and synthesis, not by a
separate review round. They are kept here in the same form.

Rows DB1 to DB5 come from the review of the TX4D plan, which was worked
through in the same way before the TX4D design work began.

Rows LD1 to LD3 come from the review of the plan to add the late decision term
after the base register, which is now built and described in *Loop
coefficient design*, section "Late decision term after the base register".
The review worked from the requirements, the specification, the loop sections
of the unit page and the plan alone, and found three serious faults.

Rows LT1 to LT5 come from the review of the architecture's plan for loop
timing with wires, which replaces the two-block machine by a machine with a
three-cycle state recursion and a speculative quantizer. Rows LT6 to LT13 come
from the review of the detailed plan of the four-lane machine (*Loop
coefficient design*, section "Three-block machine"), which worked from the
requirements, the specification and that plan alone, in two parts: ordinary
operation and restarts, and limits, budgets and mode changes. Each part
stopped at five serious faults. The plan in that section contains the fixes.
The machine is not built yet, so the last column of these rows names the test
or run that will cover each row and says where it has not been run.

Rows OS1 to OS7 come from the review of the one-lane part of that plan (*Loop
coefficient design*, section "Three-block machine", part "One-lane machine of
OSC1"), worked in the same way from the requirements, the specification and
the plan. It found four serious faults.

.. list-table::
   :header-rows: 1
   :widths: 5 34 12 27 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - Truncating a carry-save state depends on how the value is split between its two words (4 as (4, 0) truncates to 1, as (2, 2) to 0 after a shift by two), so a model cannot match the RTL bit for bit. A magnitude test on the top bits of both words fires on the zero state (-2^(W-1), -2^(W-1)).
     - breaks bit-exactness
     - Every rounding is on a resolved word: state products are rounded shifts of the resolved state, x partial sums are rounded once, the tree adds exactly. Overload compares resolved states and fully added base values.
     - ``lf_core_r1`` (state and base pairs split into large opposite halves every cycle), bit-exact runs from random initial state in ``loop_random_1``, ``loop_random_2`` and ``tx4_e2e_order2``
   * - R2
     - Three-digit ``K = -2cos(w)`` cannot place resonator zeros: near 1.618 only 1.5625, 1.625 and 1.6875 exist (zeros at 0.393, 0.401, 0.410), so the spread zeros of the inverse-Chebyshev (0.4) and elliptic (0.1) points collapse and in-band noise rises about 15 dB.
     - breaks the SNR target
     - ``K_i = K_c + D_i`` with the center as the sum of two three-digit words and one offset word per resonator. The floating-point model and the linear prediction use the quantized bank.
     - ``py:dv/model/tests/test_coef.py``: realized zeros of the inverse-Chebyshev 0.4 and elliptic 0.1 banks at orders 4, 6 and 8 within 0.0005 of the design (largest difference 4e-5). SNR at both points in ``snr_points``, at orders 4 and 8 for the inverse-Chebyshev point, whose order-6 bank is refused (row R3)
   * - R3
     - The inverse-Chebyshev point (0.4, 0.01, 80 dB) is reported unstable at order 6 and at order 8 for two and four paths (*Time-interleaved variable bandpass sigma-delta modulators*, Table 8), so the 1 dB target may be undefined there.
     - target may be unmeasurable
     - The floating-point model runs all twelve points before the loop RTL. Unstable points are recorded with the citation and the target stays.
     - ``make loop-snr`` runs all twelve points on the floating-point model. The inverse-Chebyshev point is unstable at every amplitude at order 6, recorded in *Loop coefficient design*, and ``snr_points`` reports it as unmeasurable. At order 4 it runs with the 29-bit base word (row D3) and is measured by ``snr_points``, with its miss at -10 dBFS in the known issues
   * - R4
     - An armed sync left old-timebase commands and samples in place. A backward jump made a stale entry block new writes, stale samples held tready low, in-flight commands landed off their sample, and two chips diverged.
     - breaks latency and alignment, hangs the port
     - The load flushes and counts the queue, staging, commands in flight and the sample memory to the end of the open burst, and cancels a pending swap. Settings persist.
     - ``seq_flush`` (a load at every cycle from queued to past the last tap), ``ing_flush``, ``ing_flush_heads``, ``tx4_cmd_timing``, ``tx4_ingress_rules`` (loads with an open and with a dropped burst open), ``tx4_two_instance`` (different histories, then 15 loads swept from the command stage to the output sample)
   * - R5
     - A load value with nonzero low bits (1002) leaves lane 0 off a multiple of 4, moves data against L_TX and stops the marker.
     - breaks the latency target
     - The low four bits of ``SYNC_LOAD`` must be zero, PSLVERR otherwise.
     - ``reg_refused`` and ``tx4_apb_errors`` for the refusal, ``tx4_latency`` for the latency after a load
   * - R6
     - Short bursts overflow a separate start-time FIFO while tready stays high. A start 2^63 ahead blocks the memory. Late samples discarded one per cycle make on-time samples late.
     - data corruption, port hang
     - Start times are header entries in the sample memory (one full flag). Starts beyond the horizon of 2^22 samples are dropped and counted. Late samples are skipped in one step within a burst.
     - ``ing_fill`` (one-beat bursts at full rate), ``ing_horizon`` (starts on the horizon, one slot beyond it and one slot inside it), ``ing_overlap`` and ``ing_late`` (long late runs ahead of an on-time burst), the same rules across the 2^64 wrap in ``ing_*_wrap``, and at the top ``tx4_ingress_rules`` (overlapping bursts, one-beat bursts near a full memory, a start dropped at the horizon)
   * - R7
     - An OSC1 start off its oscillator's slot had no defined outcome, and the slot phase after a sync depended on history.
     - breaks exact-sample commands in OSC1
     - Slot = (t - t_sync) mod N from a counter cleared at reset and sync. Off-slot starts are refused at write and counted.
     - ``osc1_start_slots`` (a start on every slot before and after syncs, and after a load just before the 2^64 wrap), ``osc1_cmd_checks`` (off-slot starts refused with PSLVERR, ``CNT_OSC_SLOT`` and ``IRQ.CMD_REJECT``), ``osc1_sync_pending``
   * - R8
     - In OSC1 the oscillator's next output depends on the latest decision, but it was fed from a section ahead of the loop, so its terms were missing or a cycle late.
     - breaks OSC1
     - The oscillator integrators are extra states of the one-lane block machine, with k0 a decision-selected constant.
     - ``osc1_tones_n1``, ``osc1_tones_n2``, ``osc1_tones_n3`` (every output bit against the bit-exact model), ``loop1_*`` unit tests, ``osc1_tone_measure_n1`` to ``_n3`` (frequency, amplitude and phase against the thesis's linear model), ``osc1_k0`` (nonzero k0 of both signs up to 5e-5 at orders 4 and 6, across a swap and a stop and start of one slot)
   * - R9
     - Restarting in the cycle of the overload flag needs the flag to mask about 2,900 row selects, which breaks the tree budget.
     - misses the clock
     - The flag is registered from the resolved state, the restart lands at lane 0 two blocks later, and the thresholds cover one two-block update.
     - ``loop_overload`` (about 4,100 restarts), ``snr_recovery`` (recovery in 0 samples against 64), ``loop_recovery`` (the same schedule with the loop checkers, 19 restarts), the state and base bound assertions of the loop checker, and the unbounded SymbiYosys proofs of the detector at four lanes and at one lane (``make formal``, see *Formal proofs*). That no state wraps rests on the assertions in simulation
   * - R10
     - hk_lf is about 2.5 times the first estimate, and a reduced-order layout would not contain the real critical loop.
     - misses the layout budget
     - Re-estimated at about 250,000 cells. Layout unit by unit, with a timing slice of hk_lf, hk_qz and hk_stab at full order 8.
     - ``SYNTH_HIERARCHICAL=1 NUM_CORES=4 make timing-loop``: 714,961 cells and +134.5 ps of setup slack at the slow corner before placement, with every loop path at +182.6 ps or more (747,115 cells and -1054.4 ps before the loop timing changes), so the clock is met before placement and the cell budget is missed (see *Synthesis and timing*). ``NUM_CORES=1 make timing-loop-closure``: the four-lane closure at one resonator and full word widths before placement, every loop path group at +230.6 ps or more. ``make pnr-hk_loop_closure``: +4.8 ps of setup slack after the clock tree, and with the closure constraints the global route has no overflow and +1.2 ps of setup slack, so the closure at one resonator is not detail-routed. ``make pnr-hk_loop_closure_r4``, the closure at the full resonator count placed with its clock tree: -411.5 ps with the loop of release 1.0 and -192.7 ps with the kept product copies and the late decision term, so the fault stands (*Synthesis and timing*, section "Loop closure at four resonators, placed"). Missing: a routed loop. The units in the layout table of *Synthesis and timing* have layouts (``make pnr-hk_int`` and the other unit targets of ``make pnr``), and ``hk_nco``, ``hk_obs`` and the whole builds are too large to lay out here
   * - R11
     - Spacing was per unit, so a retune and a gain change on one sample were refused. Order and spacing looked only at queued entries.
     - wrong result in a common case
     - Spacing per command type against the last accepted command of that type. Order against the last accepted time.
     - ``seq_pairs`` (same-sample commands of every pair of types), ``seq_limits`` (spacing 63, 64 and 65 samples), ``seq_wrap`` (the same limits across the wrap of the timebase), and the SymbiYosys proof of the command queue (``make formal``, see *Formal proofs*)
   * - R12
     - Floor truncation repeated every block leaves a bias in the block domain, which becomes tones at multiples of a quarter of the output rate, in band for a center of 0.25.
     - costs SNR at one center
     - Rounding with a half-LSB constant on every rounded word.
     - ``snr_quarter`` (Butterworth order 6 at center 0.25, with and without dither, the fs/4 spur at most 10 dB over the in-band floor, SNR within 1 dB of the floating-point model). DC and fs/2 lie out of band and are only reported, with no limit
   * - C1
     - With two interleaved state chains, the difference between the chains is not reached by any decision, and A's eigenvalues lie on the unit circle, so rounding errors between the chains grow without limit (as n^3 at order 8 with four equal resonators) until the loop overloads at any input.
     - breaks the SNR target at high order
     - Only the even-block state chain is kept. The base values of blocks m+2 and m+3 are both computed from S(m), with R_4 to R_7 and h up to h_14.
     - ``loop_random_1``, ``loop_random_2`` and ``lf_core_o8`` (order 8 bit-exact over thousands of cycles), ``snr_points`` (orders 4 to 8, with one overload restart in all its runs, at the inverse-Chebyshev point of order 4 at -10 dBFS, in the RTL and the bit-exact model alike, see the known issues)
   * - C2
     - After a sync to an earlier time the last accepted times stay, so every new command is refused as out of order, and two chips with different histories diverge.
     - breaks target 1
     - The load forgets the last accepted times of the order and spacing checks.
     - ``seq_flush`` ends with the first push after a load to an earlier time, ``seq_random_1`` and ``seq_random_2`` include loads between random pushes, ``tx4_push_sync`` pushes small times after each load from 2^32 to 0
   * - C3
     - In OSC1 an overload or bank-swap restart zeroes the oscillator integrators, so the programmed tone is lost until software starts it again.
     - breaks OSC1
     - In OSC1 these restarts clear only the loop-filter states and reload the initial conditions of each running slot.
     - ``py:dv/model/tests/test_osc.py`` (the tone returns after an overload restart in the bit-exact OSC1 model), ``osc1_overload`` and ``osc1_overload_swap`` (every output bit through the restarts at the top level), ``osc1_overload_tone`` (initial conditions at every restart, recovery 0 samples, the tones measured back after a swap), ``loop1_overload``
   * - C4
     - A retune applied at the NCO stage survives a sync while the bank swap for the same sample is flushed in flight, so the carrier leaves the noise notch and two chips disagree.
     - breaks target 1
     - At a load every setting reverts to its value at the lane port before the load. A command whose sample had not reached the port is undone.
     - ``nco_undo`` (loads 0 to 14 cycles after a retune and a gain), ``out_restart``, ``lf_core_o8`` (loads next to swaps), ``seq_flush`` and ``tx4_two_instance``
   * - C5
     - A base test that adds only the top bits of the carry-save pair depends on the split (64 as (64, 0) or (63, 1)), so the restart depends on the tree's wiring.
     - breaks bit-exactness at the limit
     - The two halves of a base value are added in full before the compare, in the cycle after the base register.
     - ``lf_core_r1``
   * - D1
     - The observation path stated no tolerance for its in-band to out-of-band ratio against an FFT, and did not define the FFT side. Summing a Hann FFT over a band of fs/R reads 3.5 to 4.1 dB high (Chebyshev order 8 at 0.4, tone at -10 dBFS, r = 7), because the CIC weights a narrow tone and broad noise differently (noise bandwidth 0.43 fs/R).
     - requirement cannot be verified
     - The reference is the periodogram of each channel's own samples weighted by the CIC response around its LO, which equals the mean power of the circularly filtered stream. The tolerance is derived from the decimation phase, the warm-up samples, the rounding of u and the table, and is defined for L of 16 or more.
     - ``tx4_obs_tone`` (L = 4092, 0.000 dB against a tolerance of 0.031 dB), ``py:dv/unit/obs/test_obs_fft.py`` (the review's order-8 case at L = 16, 64 and 512 over eight tone phases)
   * - D2
     - A ``CMD_PUSH`` whose access phase begins just before a sync load had no defined outcome. With the old ``t_out`` at 2^32, a retune for 2^32 + 200 passes its checks, and if the queue write landed after the flush the command would run 1.79 s late and block every earlier push as out of order.
     - breaks exact-sample commands
     - A push that begins before the load cycle is checked in the old timebase and, if accepted, flushed and counted. A push that begins in the load cycle or later is checked in the new timebase. The RTL already behaved so.
     - ``tx4_push_sync`` (retune, mute and swap pushes at every offset from five cycles before to two after the load, queue level, flush counter and every output bit)
   * - D3
     - The revised threshold rule is sound, but it caps the inverse-Chebyshev order-4 bank (0.4, 0.01, 80 dB) at THR = 2.0: the base inequality fails at e = 2 (SR 39.8, SH 93.0), so the loop restarts 409 to 818 times in 32,768 samples at every level, while its floating-point loop is stable (largest state 24 at 0 dBFS) and *Time-interleaved variable bandpass sigma-delta modulators*, Table 8 reports order 4 as stable.
     - breaks target 3 at one test point
     - Fixed. The base word is 29 bits wide with an overload limit of 2^27, and the threshold rule bounds a state by 2^25 (half the state range) and a base value by 2^28 (half the base range). The bank keeps the scales (0, 3) and qualifies at e = 4 (THR 16).
     - ``make loop-snr`` (stable from -40 to -2 dBFS, peak 53.3 dB at -10 dBFS), ``run-snr_points`` (within 0.21 dB at -20 dBFS, while at -10 dBFS the fixed-point loop misses by 4.77 dB, listed in the known issues), ``py:dv/model/tests/test_loop.py`` (threshold rule)
   * - D4
     - When START and a sync load meet on a busy observation channel, the START rule keeps ABORTED clear and the load rule sets it.
     - minor
     - ABORTED stays clear, the new measurement starts.
     - ``obs_load_start``, ``tx4_obs_setup``
   * - D5
     - A busy observation channel could not be reconfigured or stopped: with R = 1024 and L = 65536 setup writes were refused for 28 ms, and START restarted with the old setup.
     - minor
     - Setup writes are accepted while busy. The running measurement keeps the setup read at its START, and the next START takes the new one.
     - ``obs_setup``, ``tx4_obs_setup``, ``reg_refused``
   * - D6
     - The rough power guide of the observation path was 3 dB off at an LO word of 0 or 2^31, where a tone's image falls on itself, and ignored the CIC noise bandwidth.
     - minor
     - The guide is limited to tones at least fs/R from 0 and fs/2 and gives the noise bandwidth.
     - ``py:dv/model/tests/test_obs.py``
   * - S1
     - A three-digit k1 cannot keep k0 small. The specification's own example (tone at 0.1 of the slot rate, A = 0.5) left k0 = -8.5e-4, and a floating-point loop at order 4 grew the amplitude from 0.5 to 1.2 in 3e6 samples. Over all three-digit words only 3.5 % of tones between 0.09 and 0.11 reach the thesis bound of 5e-5.
     - breaks OSC1 tone accuracy
     - k1 is an unsigned word with 28 fraction bits, k0 a signed word with 28 fraction bits that defaults to 0. A nonzero k0 must be checked in the floating-point model for the bank and tone first. This departs from the three-digit k1 of the plan, because k1 is folded into the derived constants and no loop hardware multiplies by it.
     - ``py:dv/unit/osc/test_osc_tone_sweep.py`` (tones across the band at A = 0.25 and 0.5, N = 1 and 3, amplitude within 1 % after 1e7 samples)
   * - S2
     - Rounding the oscillator rows of F, G and L to 28 fraction bits each leaves the closed two-round matrix off the unit circle by up to 2e-9, which moves the tone amplitude by up to 9 % in 1e8 samples.
     - costs OSC1 tone accuracy
     - Rows 8 and 9 are exact closed forms in k1 and k0, in 62-bit words with 56 fraction bits, written by preparation.
     - ``py:dv/unit/osc/test_osc_lossless.py`` (eigenvalue modulus within 2^-40 for every slot set, drift run of 2e7 samples extrapolated to 1e8)
   * - S3
     - The slot rule took ``(t - t_sync) mod N`` on the integer difference, but the timebase wraps. After a load at 2^64 - 2^20 with N = 3, sample 0 is slot 0 by the rule and slot 1 by the counter.
     - breaks exact-sample starts
     - Slot, round and check 2 use ``((t - t_sync) mod 2^64) mod N``.
     - ``osc_wrap``, ``osc1_start_slots`` (starts on every slot after a load 240 samples before the wrap at N = 3), ``py:dv/model/tests/test_osc.py``
   * - S4
     - A push in progress at a sync load had no defined slot check in OSC1 (see D2).
     - breaks exact-sample starts
     - Check 2 of such a push uses the old t_sync and N, and the load flushes it if it was accepted.
     - ``osc_push_load`` (push swept from k to k + 6 around the load at N = 3)
   * - S5
     - The amplitude guidance of 0.5 contradicts *Signal generation using high-order delta-sigma modulation*, Tables 3.5 and 3.6, at order 6.
     - minor
     - 0.5 at order 4 and 0.25 at order 6. Other orders need a stability sweep of the floating-point model first.
     - ``py:dv/unit/osc/test_osc_amplitude_rule.py``
   * - S6
     - A stopped slot still saw k0 through h and G, so with K0 = 0.25 in the bank it was not the idle modulator the text described.
     - minor
     - Each slot set also holds G and h derived with k0 = 0, used while the slot is stopped.
     - ``py:dv/unit/osc/test_osc_stopped_slot.py``, ``osc1_stop_idle`` (every output bit after each slot stops)
   * - S7
     - Two ``OSC_SLOTS`` writes pending at one load did not say which takes effect.
     - minor
     - The last accepted value takes effect at the load.
     - ``osc_slots_load``, ``osc1_slots_write`` (two writes pending at one load at the top)
   * - T1
     - The specification said the command checks compare unsigned 64-bit values, but not how the lead check, the ingress late and horizon rules and the dither origin behave after the timebase wraps. After a load at 2^64 - 4096 every sample after the wrap is numerically below the dither origin, and a command 64 samples after the wrap fails the lead check against ``t_out + 128`` unless that sum wraps.
     - breaks exact-sample commands across the wrap
     - Every time compares by its difference modulo 2^64 read as a signed number (*Hakodate-DSM interface specification*, section "Time order"), the dither index counts on across the wrap, and ``hk_seq`` and ``hk_ing`` compare the sign of a wrapped difference.
     - ``tx4_wrap`` (load just below 2^64, commands and a burst across the wrap, dither on, every bit against the model), ``ing_*_wrap``, the wrapped sequencer unit tests, the command queue proof at a 10-bit time word (``make formal``)
   * - T2
     - A first support rule for the band edges refused every bank whose threshold exponent was below 3. Twenty stable edge banks (for example elliptic, center 0.48, bandwidth 0.02, order 8, at e = 2) run without an overload at e = 2 and would have been refused, while the four banks that cannot run have the same e = 2.
     - refuses supported banks
     - Refuse a bank whose input sum ``SG`` exceeds its threshold (cause 6). The four unrunnable banks have ``SG`` of 1.96 to 4.23 ``THR``, every stable edge bank at most 0.52 ``THR``.
     - ``py:dv/model/tests/test_coef_edges.py``, ``tx4_bank_refuse``, ``osc1_bank_refuse``, ``eng_refuse``, ``eng_edge_causes``, ``tx4_center_edges``
   * - T3
     - A bank with a scale step above 15 also takes the engine's impulse run past 48 bits, and a digit at position -32 cannot be shifted exactly, so "the first condition of the list" could not be decided the same way by the engine and by a model. Cause 3 could never be reported.
     - wrong status code
     - The format conditions (codes 2 and 3) are reported ahead of the run conditions (1, 4, 5, 6).
     - ``eng_format`` and ``eng_causes`` (step down 16 reports cause 3)
   * - T4
     - The restart of a sync load reached about 130 loads of the loop core from one register through one buffer, and the whole block missed 600 MHz by 109.2 ps before placement on that net. A plain register copy of it is merged back into one flop by synthesis.
     - misses the clock
     - Every unit registers its own copies of a restart given one cycle early, through a wrapper that synthesis keeps as its own module.
     - ``SYNTH_HIERARCHICAL=1 make synth`` and ``make synth-osc1`` (*Synthesis and timing*), ``make restart-loads`` (loads of every copy), the copy assertion in each unit's checker, every top-level bit-exact test
   * - T5
     - With one copy per section, a sync load still cleared every data register of every pipeline. One copy of the x-term section drove 8,784 loads, and 14,018 flop bits of that section (22,139 in all units) carried a clear from a restart copy, each with a gate in front of it and a buffer tree behind the copy after placement.
     - costs area and risks the clock after placement
     - A register keeps its clear only where its contents reach state that outlives the load. A flush register beside the pipeline zeroes the x-term section outputs in the cycles that still carry blocks from before the load, and the interpolator taps and NCO mixer inputs are selected away in the same way. The stages in between run without a clear.
     - every ``tx4_*``, ``osc1_*`` and ``loop*`` test bit-exact, ``tx4_sync_repeat`` and ``osc1_sync_repeat`` (loads from 4 cycles apart to past the longest pipeline), ``make restart-loads`` before and after (largest copy 446 loads, see *Synthesis and timing*, section "Restart clears at the point of use"), the load assertions of the ``hk_lf`` and ``hk_lf_core`` checkers, and ``SYNTH_HIERARCHICAL=1 make synth`` and ``make synth-osc1`` on one commit (``93d44e9``), which meet 600 MHz before placement at +64.5 and +94.4 ps with the x-term section at 324,163 cells and 43,133 um2 (337,047 and 44,264 before, see *Synthesis and timing*, section "Runs after the restart clears moved to the point of use")
   * - T6
     - An overload flag in the two cycles before a load cycle was counted in ``CNT_OVERLOAD`` and raised ``IRQ.OVERLOAD``, although the blocks it tests are dropped by the load and never reach the lane port. ``tx4_sync_repeat`` and ``osc1_sync_repeat`` found it.
     - wrong counter and interrupt
     - Such a flag is not counted (*Hakodate-DSM interface specification*, section "Overload"). ``hk_stab`` masks the count in the last cycle before the load cycle.
     - ``tx4_sync_repeat``, ``osc1_sync_repeat``, ``a_overload_pulse`` in the ``hk_stab`` checker and proof
   * - T7
     - A pulse at edges k+1 to k+3 of an armed pulse at k, with ``SYNC_ARM`` set again by then, was handled differently by the model and the specification. The model replaced the pending load.
     - breaks bit-exactness in a rare case
     - The load in flight is kept, the pulse is counted as unarmed and ``SYNC_ARM`` stays set for a later pulse (*Hakodate-DSM interface specification*, section "Sync"). The model now does the same. The RTL already behaved so.
     - ``tx4_sync_rearm``, ``osc1_sync_rearm``, ``py:dv/model/tests/test_top_model.py``
   * - T8
     - A ``CTRL`` write in the cycle of an armed pulse had no defined outcome, because the pulse clears ``SYNC_ARM`` in that cycle.
     - minor
     - ``SYNC_ARM`` holds the written value after that cycle, so software can arm the next pulse there (*Hakodate-DSM interface specification*, section "Requests that meet"). The RTL already behaved so.
     - ``tx4_sync_arm_write``, ``osc1_sync_arm_write``, ``py:dv/model/tests/test_top_model.py``
   * - T9
     - An APB access or a stream beat presented while the block is in reset had no defined outcome.
     - minor
     - The access or beat is taken as if first presented in the first cycle after reset, and nothing of an access or burst cut by the reset is kept (*Hakodate-DSM interface specification*, section "Clock and reset"). The RTL already behaved so.
     - ``tx4_reset_access``, ``ing_reset_beats``
   * - DB1
     - With one command queue for both bands, a band B retune 2.4 million samples ahead refuses every earlier band A push as out of order, a queue filled with band B hops refuses band A pushes as full, and two drivers that write the shared command registers mix their words.
     - breaks exact-sample commands
     - Each band has its own queue, command registers and counters (*Hakodate-DSM interface specification*, section "TX4D build", Commands). The queues never refuse or delay each other.
     - ``tx4d_queue_independence`` (band A pushes beside a band B retune about 2.4 million samples ahead and beside a full band B queue, the command registers of both queues written alternately before each push), ``tx4d_cmd_timing``
   * - DB2
     - The cell budget of the TX4D plan did not add up.
     - misses the area budget
     - TX4D is counted from the measured 976,000 cells of TX4, plus a second front end (ingress, interpolator and NCO) and a second queue.
     - ``make synth-tx4d``: 1,125,735 cells and 148,461 um2 before placement, +64.5 ps of setup slack at WC with the reset net left out (*Synthesis and timing*, section "TX4D build before placement")
   * - DB3
     - A band bit held in a register that TX4 software never writes would survive when the bank is rewritten for one band, so the rewritten bank would keep a stale second center.
     - wrong result in a common case
     - The band bit is bit 24 of ``D_i``, so the 24-bit ``D_i`` write of TX4 software clears it (*Hakodate-DSM interface specification*, section "TX4D build", Dual-band banks).
     - ``tx4_dual_bank``
   * - DB4
     - Two center changes 100 samples apart cannot both be made, because every swap restarts the loop and the inactive bank is locked until the swap has passed.
     - restricts a use case
     - Both centers go into one bank and one swap. The specification gives the shortest spacing of two swaps that both take effect, ``T2 - T1 >= 4 (Nw + Np) + 128``, and a closer second swap is rejected at its time.
     - ``tx4d_swap_spacing`` (two swaps at that spacing with ``Np`` = 4096, then a swap 64 samples after another, rejected and counted in ``CNT_SWAP_REJECT``)
   * - DB5
     - The new sequencer logic (a queue per band, a parameter for the types a queue takes) had neither proofs nor tests, and the sum stage was never laid out.
     - unverified logic, may miss the clock
     - The queue proof and the sequencer unit tests also run at band B's parameter, and ``hk_sum`` has a layout run of its own.
     - ``make formal`` (the queue proof at band B's parameter), ``seq_band_b_pairs``, ``seq_band_b_limits``, ``seq_band_b_full``, ``seq_band_b_flush``, ``seq_band_b_random_1`` and ``seq_band_b_random_2``, ``make pnr-hk_sum`` (passes with +115.0 ps of setup slack at WC and +10.8 ps of hold, see the README's layout table)
   * - LD1
     - OSC1 at two or three slots: a late word selected by the decision register would take the decision of another slot, because that register holds the previous sample's decision, which is another slot's unless N = 1.
     - breaks bit-exactness
     - The change is limited to the four-lane loop core of TX4 and TX4D. The OSC1 slot core keeps its previous-round decision in its last tree level, and ``hk_qz`` and ``hk_stab`` are not changed.
     - ``hk_lf_slot``, ``hk_qz`` and ``hk_stab`` are not changed. ``osc1_overload``, ``osc1_overload_swap``, ``osc1_swap``, ``osc1_start_restart`` and ``osc1_random_1`` pass after the change, and the other ``osc1_*`` tests were not rerun
   * - LD2
     - An oscillator start, stop or slot-count restart in OSC1 must drop the previous decision term, and the plan named only the load and overload clears.
     - breaks bit-exactness
     - Follows from LD1 for OSC1. In the four-lane core each group of half words is cleared exactly when its pair is, and a swap masks the term through the pair words.
     - ``lf_core_overload_odd`` (base overloads on odd and even blocks), the restart counts per lane and block parity of the other ``lf_core_*`` tests (*Loop coefficient design*, section "Late decision term after the base register"), and ``a_late_cleared_base`` and ``a_late_cleared_state`` of the ``hk_lf_core`` checker
   * - LD3
     - The stage A budget left out the wire from the decision register to the state entries, which today costs part of the 420 ps of buffers on the decision fanout.
     - may miss the clock
     - One decision copy per resonator, placed beside its state entries. The path from ``hk_qz`` to those copies ends at a register and is budgeted apart from the recursion.
     - ``NUM_CORES=1 make timing-loop-closure`` on commit ``ab294d7``, where stage A to the flag keeps 360.5 ps before placement (*Synthesis and timing*, section "Loop closure at one resonator"). ``make pnr-hk_loop_closure_r4`` on commit ``1436624``: after the clock tree stage A to the flag has -163.7 ps and stage A to the resolved state -157.1 ps, so the fault stands after placement, and the quantizer loop has -150.7 ps (*Synthesis and timing*, section "Loop closure at four resonators, placed"). ``SYNTH_HIERARCHICAL=1 make synth`` on commit ``828e3c1``: stage A to flag +476.6 ps, stage A to the resolved state -0.9 ps before placement, the worst path of TX4, from a state decision copy through the late term and the resolving adder (*Synthesis and timing*, section "Whole builds with the kept copies and the late decision term"); ``make synth-osc1`` on the same commit +72.0 ps

   * - LT1
     - Hypothesis offsets stored as pre-summed bank constants cannot follow a restart inside the previous block. With a swap to bank B on lane 3 of block n-1, lane 1 of block n must see only the block n-1 term of lane 3 with B's tap, which no stored word equals.
     - breaks bit-exactness after swaps off lane 0
     - The hypothesis words are formed per block from the masked taps of the bank in effect, in the loop core's restart control and in ``hk_qz``.
     - model: ``py:dv/model/tests/test_loop3.py`` (restarts at every lane of every block of a step against a run from zero). RTL: swaps at every lane of the three blocks of a step, both banks, and a swap at lanes 1 to 3 in the block of an overload restart, not built yet
   * - LT2
     - With the trees over two cycles, the first tree cycle puts the products of a state that stage A has just flagged into mid-tree registers before the registered restart arrives. A state at full scale can make them wrap.
     - breaks the no-wrap invariant
     - The mid-tree registers are sized for the products of any resolved state word and are cleared by the restart in the next cycle. The no-wrap property lists the registers it covers.
     - full-scale input at orders 4 and 8 with the range assertions on every covered register, and a directed case with the state at the top of its word, not built yet
   * - LT3
     - A three-block rotation that runs from reset is not re-anchored by a sync, so two chips that left reset a cycle apart round at different blocks after the same sync.
     - breaks zero-skew alignment
     - The rotation is a counter cleared at reset and at every sync load, and the state points are defined from the block of the load's restart.
     - model: rotation after loads in ``test_loop3.py``. RTL: two instances leaving reset one, two and three cycles apart, then one armed sync, and a load at each rotation phase, not built yet
   * - LT4
     - The quantizer with the base trees does not fit one 60,000-cell layout piece, and splitting them puts the same-cycle path from the select into the base trees across a boundary.
     - layout method and area
     - Only the last level of the second base tree cycle takes the select output, and it sits with the base pair registers in the quantizer piece. The plan estimates cells from the measured cells per row and chooses the pieces.
     - ``make synth`` against the estimate, the placed closure and the routed pieces, not run yet
   * - LT5
     - The new machine rounds at other blocks, so the bitstreams change, although the dual-band build had promised that TX4 would not change.
     - a broken promise
     - The promise covers only what TX4D itself changed. The loop change is a new release with a new release number and one machine, and the README says which bitstreams changed.
     - the README release notes and ``BUILD``, at the release
   * - LT6
     - The step's sums break the threshold rule at today's widths. For the inverse Chebyshev point at 0.4 and order 4, ``SH`` grows from 93 to 358, so ``3 SH`` passes the base bound of 1024 for every scale, and the order-8 point gets ``SG > THR`` for every scale with an exponent.
     - refuses two SNR test points
     - The model searched the widths before any RTL: 25-bit constants, a 28-bit state, a 32-bit base word and 38-bit partial words keep every bank that release 1.0 supports. Two banks refused today for ``SG > THR`` are accepted, among them the unstable inverse Chebyshev point at order 6, and are recorded.
     - ``make loop3-study`` (model) and the widths of the specification
   * - LT7
     - The candidate stage reduced seven rows and then added the hypothesis word and the offset before the sign, five or six 3:2 levels in front of the sign and the decision chain.
     - misses the clock
     - The dither and the word of ``Y(n-2)`` (selected from formed words by the select output) enter the base word in the second base tree cycle, which sits in the quantizer piece. The candidate sum is the base pair, one hypothesis word and one offset, as the decision step of release 1.0.
     - a synthesis of ``hk_qz`` alone, then the loop path groups of ``make synth``, not run yet
   * - LT8
     - Stage A in a piece of its own crossed two piece boundaries in the state recursion, from the state pair to the adder and from the adder to the copies.
     - misses the clock after placement
     - Stage A is split per state entry into the entry's state tree piece. The flags are ORed one cycle later, in time for the masks, so the restart stays at c + 4.
     - the placed closure at four resonators, not run yet
   * - LT9
     - The taps, words and masks of the blocks after a load are formed from cycle L - 3 on, before the early restart of cycle L - 1, so block n_R + 1 kept the rows of block n_R - 1, and a swap undone by the load kept its bank in the offsets of block n_R.
     - breaks bit-exactness and two-instance identity
     - The restart control takes the load from the registered armed pulse, forms every block from n_R on for a restart at V + 12 with the bank at the lane port, and forms again what was formed before. The specification defines every loop word from n_R on by the restart rule, and the unit page of the new loop will list what the load keeps and zeros.
     - a load at each rotation phase with a swap in flight, and the two-instance test, not built yet
   * - LT10
     - With the restart at c + 4, a flag raised in cycle L - 2 or L - 1 restarted the loop at sample V + 16 or V + 20, inside the new epoch, and the count window of two cycles no longer matched the dropped blocks.
     - breaks two-instance identity
     - A flag raised in one of the three cycles before a load cycle is dropped: no count, no interrupt, no restart.
     - model rule in ``hkmodel.loop3``; RTL: overload flags in each of the four cycles before a load, not built yet
   * - LT11
     - The plan changed every loop unit, but OSC1 is built from the same units, and a three-round step makes its exact oscillator rows cubic in ``k1`` (84 fraction bits against 56).
     - OSC1 undefined
     - This machine is the four-lane loop only. OSC1 keeps its slot machine until its own plan, and the shared engine pieces keep the one-lane results bit for bit.
     - every ``osc1_*``, ``loop1_*`` and ``eng1_*`` test unchanged, at the RTL change
   * - LT12
     - Without the staging register, the first x-term stage of the own-block word in TX4D would add and clamp the two bands and form the products in one cycle.
     - misses the clock in TX4D
     - The staging register stays. The own-block products are reduced to one pair in the next stage and rounded in the one after, so the word is ready at D = 4 and ``L_TX`` stays 58.
     - ``make synth-tx4d`` x-term groups and the TX4D latency tests, not run yet
   * - LT13
     - Smaller points: the preparation count left out writes and sums; the rotation must be counted modulo 2^62 blocks across the wrap; the in-block offset words were not scheduled; a base flag restarts 12 samples after its block, not 16; the wide-word range check must cover t up to 23 and 30.
     - minor
     - The plan gives the measured 2,181 cycles of an order-8 preparation today and about 3,381 for the new runs, the rotation as a counter, the offset words in cycle n - 2, both recovery figures and the longer range check.
     - ``eng_*`` tests at the RTL change; model: ``test_loop3.py``

   * - OS1
     - With one state register per slot, stage A at N = 2 and 3 overwrites a slot's state before a round with d = 5 has read it. At N = 3, slot 0 writes ``W(18)`` in cycle 53, and round 20 (sample 60), whose copies are loaded at the end of cycle 56, needs ``W(15)``.
     - breaks bit-exactness at N = 2 and 3
     - Each slot keeps its last two resolved states, and the copies take the one the round's phase names.
     - OSC1 bit-exact runs at N = 2 and 3 against the one-lane model, not built yet
   * - OS2
     - An ``OSC_SLOTS`` write in one of the cycles before a load takes effect at the load, but the masks of samples V + 4 and V + 5 are formed from cycle L - 2 on with the old N. With N = 1 written to 3 in cycle L - 1, ``y(V+4)`` comes out -1 where the specification gives +1.
     - breaks bit-exactness
     - A write of ``OSC_SLOTS`` whose access phase begins between an armed pulse and its load cycle is refused with PSLVERR.
     - writes of ``OSC_SLOTS`` in each cycle from four before a pulse to the load, not built yet
   * - OS3
     - Stage A of a 62-bit oscillator entry (a 62-bit add, the copy mux and the register) keeps about 215 ps before placement, under the 350 ps guide, and crosses pieces.
     - misses the clock after placement
     - The oscillator entries resolve their low half in the second tree cycle, and stage A adds the high half with the registered carry.
     - a synthesis of the slot core, then ``make pnr-hk_slot_closure``, not run yet
   * - OS4
     - With a step of three rounds the largest row sum of the oscillator block is 17, so an entry can pass 32 before its compare with 2.0 acts. With ``K1`` = 3.99 and initial conditions near 2, ``o1`` reaches 33.5 three rounds after a start.
     - breaks the no-wrap invariant
     - The oscillator entries get 65 bits with 56 fraction bits (the model later showed that 64 bits do not hold every accepted ``K0``), and their partial words 70 bits.
     - a start at the largest legal ``K1`` and initial conditions with the range assertions, not built yet
   * - OS5
     - The ``k0`` terms of G_2 to G_4 reach 40, 56 and 72 for a legal ``K0``, past the 32 of the oscillator words, and preparation needs ``k1^4`` and the ``k0`` products, which the cycle count left out.
     - medium: wrap of a constant
     - The G and L words of the oscillator entries get 64 bits, and the plan counts the multiplying passes.
     - ``eng1_*`` tests with the slot words at the ends of their fields, not built yet
   * - OS6
     - An overload restart of sample c + 4 reaches its base word only in the second tree cycle. Clearing the partial word, as in the four-lane machine, leaves out the slot's initial conditions, so ``y`` becomes ``sign(d)`` instead of ``sign(IC2 + d)``.
     - medium: breaks bit-exactness after overloads
     - The second tree cycle puts the restart term (``g Z_0 + d``, or ``g I`` at a state point) in place of the partial word, and a timed restart of a later sample wins for its slot.
     - overload restarts of a running slot at each phase, with a start on the next samples, not built yet
   * - OS7
     - "Rounds counted from the load" and "renumbered at a slot-count change" disagreed. After reset, N changed from 1 to 2 at sample 1000 gives phase 2 under one reading and 0 under the other.
     - medium: ambiguous
     - The round is ``floor(u / N)`` with the N in effect at the sample, so a slot-count change renumbers. A counter of u modulo 18 gives the slot and phase for every N. Smaller points (the dither stage, the restart move to c + 4, the changed bitstreams, the restart record, the shared stopped run) are in the plan.
     - the one-lane model, then slot-count changes at each phase, not built yet

Smaller points were folded into the plan without a row of their own. Each is
covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - point
     - test or run
   * - a bank swap wins over an overload restart at the same lane
     - ``tx4_swap_overload``, ``tx4_swap_overload_lanes``, ``lf_core_overload_swap``, ``osc1_overload_swap``
   * - ``PREPARE`` is refused while a swap is pending
     - ``tx4_apb_errors``, ``reg_refused``, ``osc1_apb_regs``
   * - after reset the first beat is a burst head
     - ``ing_reset``, ``tx4_reset``, ``tx4_reset_states``
   * - an underflowed sample is counted once
     - ``ing_underflow``, ``ing_late_last`` (one discarded latecomer per burst)
   * - the loop budget includes the fan-out of the last decision
     - ``SYNTH_HIERARCHICAL=1 NUM_CORES=4 make timing-loop`` (before placement only, see R10)
   * - the NCO accumulator and the timebase compare are separated by a register
     - ``SYNTH_HIERARCHICAL=1 make synth`` (before placement only)
