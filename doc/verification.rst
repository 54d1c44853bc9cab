Test plan
=========

We verify both builds against the bit-exact Python model
(``dv/model/hkmodel``), which was written from *Hakodate-DSM interface
specification*. A scenario generator in ``dv/tests/cases`` scripts the stream,
the APB accesses, ``sync_in`` and the resets of one test, runs the cycle model
of the top (``top.Top`` for TX4, ``osc1top.Osc1Top`` for OSC1), and writes the
stimulus together with the expected value of every output in every cycle. The
testbench (``tb_hk_tx4``, ``tb_hk_osc1``, classes in ``hk_tb_pkg``) then plays
the script and compares. The unit testbenches in ``dv/unit`` work the same
way, each against the model of its unit.

The testbench classes are the models the requirements ask for:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - class
     - role
   * - ``stream_source``
     - baseband source. Plays each beat no earlier than its cycle and holds it until ``s_axis_tready``, so a full sample memory backpressures it. A beat is held through a reset
   * - ``apb_master``
     - APB4 master. Plays each access at its cycle, fails on more than two wait states, a hang, or a PSLVERR or read word other than the model's. An access is held through a reset unless the model marks it as given up, and its wait states are counted from the first cycle after reset
   * - ``serializer``
     - lanes into the 2.4 GS/s (OSC1 600 MS/s) sample stream, checks the marker period
   * - ``amplifier``
     - switch-mode amplifier and bandpass reconstruction filter in real arithmetic, used for the latency figures. A latency file that cannot be opened, does not parse or holds no window fails the test
   * - sync source
     - ``sync_in`` from the script, a pulse or a level of any length
   * - ``scoreboard``
     - counts checks and mismatches by kind

Every top-level image is built with assertions on (``--assert``) and with
the bound checkers of its units from ``dv/checkers``. A top-level test fails
before it runs when the range assertions of ``hk_lf`` are missing from the
image. Registers start from
random values (``--x-initial unique`` with ``+verilator+rand+reset+2``), and
every scenario runs on the fixed seed of its line in the test list.

How a row is checked
--------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - code
     - check
   * - B
     - bit-exact against the model in every cycle: ``out_lane``, ``out_marker``, ``s_axis_tready`` and ``irq`` (TX4), and ``pready`` low in reset
   * - R
     - every APB access against the model: PSLVERR, the read word, the end of the access
   * - M
     - a measured figure against its limit
   * - A
     - a concurrent assertion in a bound checker
   * - S
     - a tool run outside the testbench (lint, elaboration, coverage, mutants, synthesis, layout, netlist) with its own pass rule

Note that the model compares the reads of ``CTRL``, ``STATUS``,
``IRQ_STATUS`` and the counters only in the bits that are stable for three
cycles either side of the access, and ``irq`` only where it is stable. Near a
preparation it leaves out ``STATUS`` bits 1 to 3, ``PREP_CAUSE`` and
``IRQ_STATUS`` bit 9, because the model takes the full 4096 cycles. So the exact cycle of a status
bit or a counter step is checked only by the ``reg_*`` unit tests, and at the
top only where a test reads well after the event, as ``tx4_meet_cycle`` does.

Each entry of ``dv/known_failures.txt`` excuses one check of one test. It
names the test and the fields of one ``CHECK`` line of the run log (for
``snr_points`` the point, order, level, dither and measure, and for
``snr_shape`` also the band width), and it bounds the figure 0.05 dB beyond
the value of the shipped RTL, which the fixed stimulus and seeds reproduce
exactly. The test reads KNOWN only when its run reached the
``CHECKS COMPLETE`` line, each failing check is listed with its figure inside
its bound and all other checks passed, and any other outcome fails CI,
including a listed check that passes again, whose entry must then be removed.

Requirements and tests
----------------------

The cover points name what a coverage run must see at least once. Ids
starting with T, I, C and RS are the customer's targets, invariants, corner
cases and reset rules. C6 and C7 are corner cases that the specification adds
to the customer's five. V rows are the other rules of the customer's
verification and sign-off text, P rows are the methods that the requirements
take from the reference documents, M rows are the "Requests that meet" tables of
*Hakodate-DSM interface specification* (sections "Registers" and "OSC1
build") and its table of events during a measurement, and F rows are the
features of each unit as the requirements list them. The tests and runs of
each design review finding are named in the last column of *Design review*.

.. list-table::
   :header-rows: 1
   :widths: 6 22 32 6 34

   * - id
     - item
     - tests
     - check
     - cover points
   * - T1
     - latency of L_TX = 58 samples after reset, retune, underflow, sync, overload and bank swap, zero skew between two instances
     - ``tx4_latency``, ``tx4_latency_order8``, ``tx4_overload_fullscale``, ``tx4_latency_swap``, ``tx4_latency_reset``, ``tx4_two_instance``, ``tx4_reset``
     - M, B
     - latency after the reset at the start of a run, after a retune, after an underflow, after a sync load, after an overload episode, after a swap to another order, after a second reset in mid-traffic. Two instances with different histories, one load at each of 15 offsets from a command's stage to its sample
   * - T2
     - every timed command on its exact sample
     - ``tx4_cmd_timing``, ``tx4_e2e_order2`` to ``tx4_e2e_order8``, ``tx4d_cmd_timing``, ``tx4d_e2e_order4``, ``tx4d_e2e_order8``, ``tx4_sync_pending``, ``seq_pairs``, ``seq_limits``, ``seq_random_1``, ``seq_random_2``, ``nco_retune``, ``nco_gain``, ``out_mute``, ``osc1_start_slots``, ``osc1_sync_pending``
     - B
     - each of retune, gain, swap, mute and dither on each lane (20 points). Retune with phase reset. Two types on one sample. An OSC1 start on each slot, with ``OSC_STATUS`` read in the cycle of its sample
   * - T3
     - Hann-windowed in-band SNR within 1 dB of the floating-point model at the test points, orders 4 to 8
     - ``snr_points`` (known failure at inverse Chebyshev order 4, -10 dBFS), ``make snr-points-long`` (eight tone phases, outside CI), ``make loop-snr`` (floating-point model only). No test at the inverse-Chebyshev point of order 6, which is unstable and whose bank is refused at preparation (cause 6)
     - M
     - each family at each order of the test points, at the peak-SNR level of each and 10 dB below. Measured on ``hk_loop`` only, see Gaps
   * - T4
     - output equal to the model again within 64 samples of an overload
     - ``snr_recovery``, ``loop_recovery``, ``tx4_overload_fullscale``, ``loop_overload``, ``osc1_overload_tone``
     - M, B, A
     - overload flagged by a state entry, by a base value, by both in one cycle. The ``snr_recovery`` schedule with the range assertions (``loop_recovery``, 19 restarts)
   * - I1
     - every output bit equals the model's
     - every ``tx4_*`` test but ``tx4_apb_master``, every ``tx4d_*``, ``osc1_*``, ``loop_*``, ``loop1_*`` and ``lf_core_*`` test
     - B
     - none beyond the rows below
   * - I2
     - no state or base register wraps, the overload detector fires first
     - state and base range assertions of the ``hk_lf`` checker in every top-level, ``loop_*``, ``loop1_*`` and ``lf_core_*`` image. ``lf_core_r1``, ``loop_overload``, ``loop_full_scale``, ``loop_recovery``, ``tx4_swap_overload_lanes``, ``osc1_overload``
     - A
     - state entry above half its range, base value beyond the overload limit. The ``snr_*`` images are built without the checkers, and ``loop_recovery`` runs the overload bursts of ``snr_recovery`` with them. The detector's flag and restart are proved (``make formal``), the absence of a wrap is not, see Gaps
   * - I3
     - no command lost, duplicated or executed off its sample
     - ``seq_*`` (with a reference queue), ``tx4_cmd_timing``, ``tx4_push_sync``, ``tx4_meet_cycle``, ``osc1_sync_pending``, ``make formal`` (queue proof without bound at depth 4 and a 10-bit time word, across its wrap)
     - B, R, A
     - queue full, push as the head leaves, flush of queued, staged and in-flight commands
   * - C1
     - retune on the last path of a cycle
     - ``tx4_cmd_timing``, ``tx4_e2e_order4`` to ``tx4_e2e_order8`` (every retune of their setting rounds is on lane 3), ``tx4_center_edges_o8``, ``tx4d_cmd_timing`` (retunes of both bands on lane 3 of one sample)
     - B
     - retune on lane 3, retune with phase reset on lane 3
   * - C2
     - bank swap in the cycle of an overload restart
     - ``tx4_swap_overload`` (lanes 0 and 1), ``tx4_swap_overload_lanes`` (lanes 2 and 3), ``lf_core_overload_swap``, ``osc1_overload_swap``, ``osc1_start_restart``
     - B
     - swap and overload restart on one sample, swap at lane 1, 2 and 3 of a restart block, OSC1 swap on a restart sample with and without a start
   * - C3
     - carriers at 0.02 and 0.48
     - ``tx4_center_edges`` (0.02 and 0.48 at order 4), ``tx4_center_edges_o8`` (0.02 at order 8), ``tx4_bank_refuse`` (0.48 at order 8), ``eng_edge_banks``, ``eng_edge_causes``, ``loop_random_2``, ``py:dv/model/tests/test_coef_edges.py``
     - B
     - carrier 0.02 at orders 4 and 8, carrier 0.48 at orders 4 and 8, a refused order-8 bank at 0.48
   * - C4
     - full-scale input beyond the stable amplitude
     - ``tx4_overload_fullscale``, ``tx4_swap_overload_lanes``, ``int_fullscale``, ``loop_full_scale``, ``osc1_overload``, ``osc1_overload_tone``
     - B, M
     - input of 0.999 at gain 1.0, three episodes in one run
   * - C5
     - sync pulse while a command is pending
     - ``tx4_sync_pending``, ``tx4_cmd_timing``, ``tx4_two_instance``, ``tx4_push_sync``, ``osc1_sync_pending``, ``tx4_sync_repeat``, ``osc1_sync_repeat``
     - B, R
     - load with a command queued, staged and in flight, with a swap pending. Loads from 4 cycles apart to past the longest pipeline, each with a command at a rotating distance, and an overload flag in the two cycles before a load cycle, which is not counted
   * - C6
     - times compare by their difference modulo 2^64 across the wrap of the timebase, in the command checks, the execution rule, the ingress horizon and late rules and the dither origin
     - ``tx4_wrap``, ``seq_wrap``, ``seq_wrap_p1``, ``ing_*_wrap``, ``osc_wrap``, ``osc1_start_slots``, ``py:dv/model/tests/test_top_model.py``, ``py:dv/model/tests/test_osc1top.py``
     - B, R
     - a push made before the wrap for a time after it, exactly 128 ahead, a push made after the wrap for a time before it (late), order and spacing refusals across the wrap, a swap, a retune with phase reset, a gain change and an unmute applied after the wrap from pushes made before it, a burst across the wrap whose slots underflow on both sides, late samples on both sides, a start after the wrap beyond the horizon, dither on across the wrap, OSC1 starts on every slot after a load 240 samples before the wrap at N = 3. A command time from 2^63 to 2^63 + 127 samples after ``t_out`` has no outcome in the specification, so no test writes one
   * - C7
     - preparation refuses a bank with ``SG > THR`` (cause 6), and ``STATUS.PREP_CAUSE`` names the first error condition
     - ``tx4_bank_refuse``, ``osc1_bank_refuse``, ``tx4_center_edges``, ``tx4_swap_overload``, ``tx4_swap_overload_lanes``, ``eng_refuse``, ``eng_causes``, ``eng_edge_causes``, ``eng1_slot_causes``, ``eng_edge_banks``, ``eng_format``, ``loop_random_2``, ``loop_overload``, ``py:dv/model/tests/test_coef_edges.py``, ``py:dv/model/tests/test_loop.py``
     - B, R
     - causes 1, 2, 4, 5 and 6 at the engine and in ``STATUS``, a swap rejected and counted after each refusal, ``THR`` as computed after cause 6, cause 0 and ``READY`` after a good preparation that follows a refusal, the supported bank nearest the rule (``SG`` = 0.51 ``THR`` at e = 2), an OSC1 bank refused with one slot running and accepted with every slot stopped. Cause 3 is reported ahead of a state range error for a scale step of 16 (``eng_format``, ``eng_causes``)
   * - RS1
     - the block in reset: ``pready`` and ``s_axis_tready`` low, ``out_lane`` 0101 (OSC1 1), no transfer accepted. An access or beat presented in reset is taken in the first cycle after reset. There is one clock domain, so ``rst_n`` is the only reset
     - ``tx4_reset``, ``tx4_reset_states``, ``tx4_reset_access``, ``ing_reset_beats``, ``osc1_reset``, ``reg_reset``
     - B, R
     - APB access in its access phase when ``rst_n`` falls. A read, a write and a push held from each cycle from the assertion of ``rst_n`` through the first cycle after reset. A read cut in its wait cycle, and a write completed before the reset and not replayed. A burst head held from each cycle of the reset, one of them exactly at the horizon for ``t_out = 0``, and a burst cut mid-way and held. Random beats while ``rst_n`` is low
   * - RS2
     - reset in mid-traffic
     - ``tx4_reset``, ``tx4_reset_states``, ``tx4_latency_reset``, ``tx4_obs_events``, ``osc1_reset``, ``ing_reset``, ``seq_reset``, ``out_reset``, ``obs_reset``, ``osc_reset``, ``reg_reset``, ``time_directed``, ``eng1_slot_extremes``, ``eng1_slot_errors``
     - B, R
     - reset during a preparation, with the sample memory full, with a swap pending, between an armed pulse and its load cycle, with ``sync_in`` high across its end, during two measurements
   * - RS3
     - an access in the first cycle after reset
     - ``tx4_reset``, ``tx4_reset_states``, ``osc1_reset``, ``tx4_obs_events``, ``reg_reset``, ``seq_reset``, ``ing_reset``
     - B, R
     - APB read, stream beat, sync pulse, ``OSC_SLOTS`` write and ``OBS0_CTRL.START`` in the first cycle
   * - V1
     - shaped noise within 2 dB of the linear-model prediction
     - ``snr_shape`` (known failure at order 4, see the README), ``osc1_multitone``
     - M
     - each stable test point with and without dither, each OSC1 slot of the multitone run
   * - V2
     - SymbiYosys proofs of the sequencer and overload properties at small sizes, each also an assertion in simulation
     - ``make formal`` (see *Formal proofs*), the ``hk_seq`` and ``hk_stab`` checkers in every top-level and unit image that holds them
     - A
     - the cover statements of the proofs
   * - V3
     - backpressure
     - ``tx4_e2e_order2``, ``tx4_ingress_rules``, ``tx4_reset_states``, ``ing_fill``, ``ing_full_rate``, ``ing_horizon``, ``ing_late``, ``tx4_apb_master``, every top-level test (APB wait states)
     - B, R
     - ``s_axis_tvalid`` high while ``s_axis_tready`` is low, memory full behind a waiting burst, one-beat bursts at full rate, APB accesses with wait states (the master allows two). The lane port has no ready, so the output takes no backpressure
   * - V4
     - errors: refused APB accesses, refused commands, refused banks, dropped, late and underflowing bursts, overloads, each with its counter and interrupt
     - ``tx4_apb_errors``, ``tx4_ingress_rules``, ``tx4_bank_refuse``, ``tx4_wrap``, ``reg_refused``, ``reg_irq``, ``reg_counters``, ``seq_limits``, ``seq_full``, ``ing_misaligned``, ``ing_horizon``, ``ing_late``, ``ing_underflow``, ``osc1_apb_regs``, ``osc1_cmd_checks``, ``osc1_slots_write``, ``reg_osc1_refused``
     - B, R
     - each refused write and push, each preparation cause (C7), each ingress counter, the overload counter
   * - V5
     - random initial state
     - every Verilator image (``--x-initial unique``, ``--x-assign unique``, run with ``+verilator+rand+reset+2``), ``make netlist-xreset`` (in part, see *Synthesis and timing*)
     - B
     - \-
   * - V6
     - directed and random tests on fixed seeds
     - the directed tests of the rows above, and the random tests ``seq_random_1``, ``seq_random_2``, ``seq_random_1_p1``, ``seq_random_2_p1``, ``ing_random_a``, ``ing_random_b``, ``ing_random_wrap``, ``int_random``, ``nco_random``, ``qz_random_s1``, ``qz_random_s2``, ``loop_random_1``, ``loop_random_2``, ``loop1_random_1`` to ``loop1_random_6``, ``loop1_random_slots_1``, ``loop1_random_slots_2``, ``eng_cset_seed3``, ``eng_cset_seed8``, ``eng_cset_seed21``, ``obs_random_1``, ``obs_random_2``, ``osc_random``, ``out_random``, ``out_random_p1``, ``reg_random``, ``reg_osc1_random``, ``time_random``, ``time_random_p1``, ``osc1_random_1``, ``osc1_random_2``
     - B, R
     - the seed of each test is fixed in its line of the test list, and ``SEED`` (1 unless set) seeds the random initial state
   * - V7
     - a bit-exact fixed-point model and a floating-point model in Python, SciPy for the NTF designs and the spectra, expected values from a model or an independent implementation
     - ``py:dv/model/tests/test_loop.py`` (the block machine against the floating-point loop, the engine against matrix powers), ``py:dv/model/tests/test_coef.py`` (the designs against the SciPy NTF), ``py:dv/model/tests/test_top_model.py``, ``py:dv/model/tests/test_obs.py``, ``py:dv/model/tests/test_osc.py``, ``py:dv/model/tests/test_osc1top.py``, ``py:dv/unit/eng/test_eng_ref.py`` (the independent engine of ``eng_ref.py`` against the model's), ``py:dv/unit/snr/test_snr_run.py``
     - M
     - \-
   * - V8
     - lint with Verilator ``-Wall`` and slang on each build, every waiver with a reason, and the files formatted with Verible
     - ``make lint`` (waivers in ``rtl/lint_waivers.vlt``), which also runs ``verible-verilog-format --verify`` on every Verilog and SystemVerilog file of the tree
     - S
     - \-
   * - V9
     - Yosys finds no unintended latch, combinational loop, undriven or multiply driven net
     - ``make elab`` on ``hk_tx4`` and ``hk_osc1``
     - S
     - \-
   * - V10
     - 90 % of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover points
     - ``make coverage`` (exclusions in ``dv/coverage_exclusions.txt``, see section "Coverage")
     - S
     - the cover points of section "Coverage"
   * - V11
     - one-line RTL faults, each caught by its test, proved equivalent or one of at most two waivers
     - ``make mutants``, ``make mutants-ci`` (rows in ``dv/mutants.tsv``, proofs in ``dv/mutants_equivalent.txt``, waivers in ``dv/mutants_waived.txt``)
     - S
     - \-
   * - V12
     - 600 MHz on ASAP7: the full design synthesized and timed, and each block laid out with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners
     - ``make synth`` and ``make synth-osc1`` on one commit (met before placement with the synchronized reset left out of timing), ``make timing-loop`` and ``make timing-loop-closure`` (before placement), ``make pnr-hk_int``, ``make pnr-hk_reg``, ``make pnr-hk_ing``, ``make pnr-hk_time``, ``make pnr-hk_out``, ``make pnr-hk_osc`` and ``make pnr-hk_seq`` (see the layout table). The layout of the loop closure (``make pnr-hk_loop_closure``) fails its global route with congestion, and ``hk_nco``, ``hk_obs``, the loop and either whole build have no layout, so their slack after routing is not known
     - S
     - *Synthesis and timing*, sections "Layout" and "What was not laid out"
   * - V13
     - the synthesized netlist passes one top-level test, and started from X in Icarus it leaves reset with every control output known
     - ``make netlist-sim`` (``tx4_e2e_order2`` on the whole ``hk_tx4`` netlist) and ``NETLIST_BUILD=osc1 make netlist-sim`` (``osc1_tones_n1`` on the whole ``hk_osc1`` netlist), both passed. ``NETLIST_RTL_PATH= make netlist-xreset`` and ``NETLIST_BUILD=osc1 NETLIST_RTL_PATH= make netlist-xreset`` passed on the whole ``hk_tx4`` and ``hk_osc1`` netlists
     - S, B
     - \-
   * - V14
     - handshakes, FIFOs and invariants carry concurrent assertions in bound checkers
     - the checkers of ``dv/checkers``, bound in every top-level image and in the unit images of their units, among them the AXI4-Stream and sample memory assertions of the ``hk_ing`` checker, the APB assertions of the ``hk_reg`` checker and the queue assertions of the ``hk_seq`` checker. The ``snr_*`` images are built without them
     - A
     - \-
   * - P1
     - the NTF families (Butterworth, Chebyshev, inverse Chebyshev, elliptic), the chain of resonators with local feedback in the unity-STF structure realized four lanes at a time, three-digit coefficient words and state scales from the observed maxima
     - ``py:dv/model/tests/test_coef.py`` (each family against the SciPy NTF, realized zeros, scaling keeps the response), ``py:dv/model/tests/test_loop.py``, ``py:dv/unit/eng/test_eng_ref.py``, ``eng_cset_seed3``, ``eng_cset_seed8``, ``eng_cset_seed21``, ``loop_random_1``, ``loop_random_2``, ``snr_points``
     - B, M
     - as F7
   * - P2
     - quantization tones, and dither against them
     - ``snr_shape`` (each stable test point with and without dither, printing for the floating-point run the share of the quantization error in the carrier harmonics and its in-band density), ``snr_quarter`` (the fs/4 spur at most 10 dB over the in-band floor, with and without dither), ``qz_random_s1``, ``qz_random_s2``, ``tx4_meet_cycle`` (dither bits). No test sets a limit on the tones at the carrier harmonics, so what dither does to them is reported and not checked
     - M, B
     - dither levels 0 to 11, reseed at a load
   * - M1
     - push and the head leaving the queue in one cycle
     - ``seq_full``, ``tx4_meet_cycle``
     - R
     - push to a full queue as the head leaves (refused), push to a queue that is not full as the head leaves
   * - M2
     - ``PREPARE`` and a swap at the command stage cannot meet
     - ``tx4_apb_errors``, ``reg_refused``, ``reg_bank``, ``osc1_apb_regs``
     - R
     - ``PREPARE`` refused while a swap is pending
   * - M3
     - bank swap and overload restart on one sample
     - as C2
     - B
     - as C2
   * - M4
     - sync load and a command at its stage
     - ``tx4_sync_pending``, ``tx4_two_instance``, ``nco_undo``, ``out_restart``, ``seq_flush``
     - B
     - load while each type is between the command stage and its own stage
   * - M5
     - sync pulse while commands are queued, staged or in flight
     - ``tx4_cmd_timing``, ``tx4_sync_pending``, ``seq_flush``
     - B, R
     - as C5
   * - M6
     - ``CMD_PUSH`` whose access phase begins before the load cycle
     - ``tx4_push_sync``
     - B, R
     - retune, mute and swap pushes beginning 5 cycles before to 2 cycles after the load
   * - M7
     - ``SYNC_ARM`` write and a pulse
     - ``time_directed`` (with the arm register modelled), ``tx4_meet_cycle``, ``tx4_sync_arm_write``, ``osc1_sync_arm_write``, ``py:dv/model/tests/test_top_model.py``
     - R, B
     - arm set in the cycle of a pulse (not armed), arm cleared in the cycle of a pulse (armed). Arm written one cycle before, in and one cycle after an armed pulse, with a later pulse that loads only when ``SYNC_ARM`` stayed set. A ``CTRL`` write refused for ``PREPARE`` in the cycle of an armed pulse
   * - M8
     - ``TIME_LO`` read and a sync load
     - ``tx4_meet_cycle``
     - R
     - read in the last cycle of the old timebase, read in the load cycle with ``TIME_HI`` copied
   * - M9
     - counter event and ``CLEAR_COUNTERS``
     - ``reg_counters``, ``tx4_meet_cycle``
     - R
     - clear in the cycle of an unarmed pulse
   * - M10
     - ``IRQ_STATUS`` write of one and the event of that bit in one cycle
     - ``reg_irq``, ``tx4_meet_cycle``
     - R
     - W1C of ``SYNC_UNARMED`` in the cycle of a pulse, and without one
   * - M11
     - ``OBSc_POWER_LO`` read and the end of a measurement
     - ``reg_access``, ``reg_random`` (the result word changes in random cycles under reads)
     - R
     - read in the cycle that ends a measurement. Unit level only
   * - M12
     - ``OBSc_CTRL.START`` and the end of a measurement
     - ``obs_last_sample``
     - B
     - start at every offset from before the last decimated sample to past the end
   * - M13
     - events during a measurement: ``START`` while busy, setup writes while busy, a load, ``START`` with a load, the last busy cycle, commands and restarts, the other channel
     - ``obs_restart``, ``obs_setup``, ``obs_load_start``, ``obs_last_sample``, ``obs_random_1``, ``obs_random_2``, ``tx4_obs_events``, ``tx4_obs_setup``
     - B, R
     - each row of the events table, on each channel
   * - M14
     - OSC1 start or stop of slot s and an overload restart
     - ``osc1_overload_swap`` (a stop), ``osc1_start_restart`` (a start of a stopped and of a running slot)
     - B
     - start on a restart sample, stop on a restart sample
   * - M15
     - OSC1 start or stop and a bank swap
     - ``osc1_swap``, ``osc1_start_restart`` (start, swap and overload restart on one sample)
     - B
     - start with a swap, stop with a swap, start with a swap on a restart sample
   * - M16
     - ``OSC_SLOTS`` write and an oscillator push cannot meet
     - none needed, APB carries one access at a time
     - \-
     - \-
   * - M17
     - sync load before an accepted ``OSC_SLOTS`` write takes effect
     - ``osc1_slots_write``, ``osc_slots_load``
     - B, R
     - two writes pending at one load
   * - M18
     - oscillator push whose access phase begins before the load cycle
     - ``osc1_sync_pending``, ``osc_push_load``
     - B, R
     - push beginning 3 and 1 cycles before the load, in it and after it
   * - M19
     - sync load and an oscillator command applied but not at the lane port
     - ``osc1_sync_pending``
     - B, R
     - start and stop flushed at 0 to 40 cycles ahead of their sample
   * - M20
     - ``SYNC_ARM`` set again while a load is in flight, and a pulse
     - ``tx4_sync_rearm``, ``osc1_sync_rearm``, ``py:dv/model/tests/test_top_model.py``
     - B, R
     - ``SYNC_ARM`` written in the access cycle after the armed pulse at k. A pulse at k+2 or k+3 is counted as unarmed, the load at k+4 is kept, and a later pulse loads without a new write. A pulse at k+4 or k+5 loads again, and a later pulse is unarmed
   * - F1
     - ``hk_reg``: APB4 register map, refused writes, double-buffered banks (inactive bank written, active bank locked, ``PREPARE``, ``READY``), interrupts and counters
     - the eight TX4 ``reg_*`` tests, ``reg_osc1_*`` (10 tests), ``tx4_apb_errors``, ``tx4_apb_master``, ``tx4_reset``, ``tx4_meet_cycle``, ``osc1_apb_regs``. ``irq`` is compared in every top-level test
     - R, B
     - each refused write, each interrupt bit, W1C in the cycle of its event, counter saturation (unit level)
   * - F2
     - ``hk_time``: 64-bit sample counter, sync capture and load, stage times of the lanes
     - ``time_directed``, ``time_random``, ``time_directed_p1``, ``time_random_p1``, ``tx4_two_instance``, ``tx4_push_sync``, ``tx4_meet_cycle``, ``tx4_reset_states``, ``tx4_wrap``, ``osc1_start_slots``, ``tx4_sync_rearm``, ``osc1_sync_rearm``
     - B, R
     - armed load, unarmed pulse, pulse in the four cycles before a load, a pulse at edges k+2 to k+5 with ``SYNC_ARM`` set again, level across the end of reset, load value with a nonzero high word, load just before the wrap
   * - F3
     - ``hk_seq``: 32-entry queue of retune, gain, swap, mute and dither commands, write-time checks, late commands refused and counted, swap rejection, flush at a load
     - ``seq_*`` (18 tests), ``reg_push``, ``tx4_apb_errors``, ``tx4_cmd_timing``, ``tx4_meet_cycle``, ``tx4_wrap``, ``osc1_cmd_checks``
     - R, B
     - refusal for type, level, lead, order, spacing and full, swap rejected without a prepared set
   * - F4
     - ``hk_ing``: timestamped bursts, start rules, sample memory, release, underflow filled with zeros and counted, flush at a load
     - ``ing_*`` (20 tests), ``tx4_ingress_rules``, ``tx4_e2e_order2``, ``tx4_latency``, ``py:dv/model/tests/test_top_model.py``
     - B, R
     - misaligned start, start at the horizon boundary, late head, underflow run, overlapping bursts, memory full, one-beat bursts near full, load with a burst open, load with a dropped burst open, burst head in the load cycle and the cycle after it
   * - F5
     - ``hk_int``: two halfband stages and a polyphase stage, 16 times, four samples per cycle
     - ``int_impulse``, ``int_random``, ``int_fullscale``, ``int_restart``, ``fe_chain``, ``py:dv/unit/int/test_int_taps.py``
     - B, M
     - \-
   * - F6
     - ``hk_nco``: four-phase NCO with a 32-bit word, upconverter, gain, phase-continuous and phase-reset hops
     - ``nco_retune``, ``nco_gain``, ``nco_undo``, ``nco_random``, ``fe_chain``, ``py:dv/unit/nco/test_nco_table.py``, ``tx4_e2e_*``
     - B, M
     - phase-continuous hop, phase-reset hop, gain change, retune undone by a load
   * - F7
     - ``hk_lf``: loop state of orders 2, 4, 6 and 8 in each family, selected at run time by a bank swap, three-digit words, carry-save state, scale per resonator, preparation of the constant sets
     - ``loop_basic``, ``loop_swap_lanes``, ``loop_random_1``, ``loop_random_2``, ``lf_core_*``, ``eng_*``, ``tx4_e2e_order2`` to ``tx4_e2e_order8``, ``tx4_latency_swap``, ``snr_points``, ``snr_quarter``, ``py:dv/model/tests/test_coef.py``, the load assertions of the ``hk_lf_core`` and ``hk_lf`` checkers, and ``a_prep_time`` of the ``hk_lf_cset`` checker (preparation within 4096 cycles)
     - B, M, A
     - orders 2, 4, 6 and 8, each family, swap to another order and family, carry-save halves of opposite sign, each reachable preparation cause
   * - F8
     - ``hk_qz``: look-ahead decisions of the four lanes in one cycle, LFSR dither
     - ``qz_random_s1``, ``qz_random_s2``, ``loop_basic``, ``tx4_e2e_*``, ``tx4_sync_pending``, ``tx4_meet_cycle``, ``snr_shape``
     - B, M
     - dither change on each lane, each level from 0 to 11, reseed at a load
   * - F9
     - ``hk_stab``: overload detection on every state and base value, restart and re-entry as the model
     - ``loop_overload``, ``loop_full_scale``, ``loop_recovery``, ``lf_core_restart_lanes``, ``lf_core_overload_swap``, ``lf_core_overload_odd``, ``snr_recovery``, ``tx4_overload_fullscale``, ``tx4_swap_overload``, ``tx4_swap_overload_lanes``, ``osc1_overload``, ``tx4_sync_repeat``, ``osc1_sync_repeat``, ``make formal``
     - B, M, A
     - as T4 and C2. A flag in the two cycles before a load cycle is not counted (``tx4_sync_repeat``, ``osc1_sync_repeat``)
   * - F10
     - ``hk_obs``: downconversion, decimation, in-band and out-of-band power
     - ``obs_*`` (11 tests), ``py:dv/model/tests/test_obs.py``, ``py:dv/unit/obs/test_obs_fft.py``, ``tx4_obs_tone``, ``tx4_obs_events``, ``tx4_obs_setup``, ``osc1_obs_tone``
     - B, R, M
     - every ratio from 4 to 10, 1, 2 and 4 lanes, abort by a load
   * - F11
     - ``hk_out``: lane formatting, mute and marker
     - ``out_*`` (12 tests), ``tx4_e2e_*``, ``tx4_reset``, ``tx4_cmd_timing``
     - B
     - mute and unmute on each lane, pattern change while muted, the 12 samples after a load, marker period change
   * - F12
     - ``hk_osc`` (OSC1): slots, starts and stops on their sample, the decision-selected ``k0`` and the second loop ``k1``, tones
     - ``osc1_*`` (27 tests), ``osc_*`` (8 tests), ``loop1_*`` (19 tests), ``eng1_slot_sets``, ``eng1_slot_extremes``, ``eng1_slot_errors``, ``eng1_slot_causes``, ``reg_osc1_*``
     - B, R, M
     - start on each slot for N = 1 to 3, off-slot start, stop of a stopped slot, ``OSC_SLOTS`` write rules, tone frequency, amplitude and phase. Nonzero ``k0`` of both signs up to 5e-5 at orders 4 and 6, across a swap and a stop and start of one slot (``osc1_k0``)
   * - F13
     - TX4D: second stream channel with its own ingress, interpolator, NCO and queue, the clamped band sum, dual-band banks, band B registers
     - ``tx4d_*`` (13 tests), ``tx4_dual_bank``, ``sum_random_s1``, ``sum_random_s2``, ``seq_band_b_*`` (6 tests), ``reg_tx4d_*`` (10 tests), ``eng_cset_dual``, ``eng_cset_dual_seed12``, ``loop_dual``, ``snr_dual_points``, ``snr_dual_shape``, ``snr_dual_recovery``, ``make formal`` (band B queue tasks)
     - B, R, M, A
     - clamp high and low, a band B command of each type refused, retunes of both bands on lane 3 of one sample, both memories full, a sync load flushing both bands, a swap between a single-band and a dual-band bank on an overload restart

TX4D tests
----------

The TX4D tests run on the TX4 testbench ``tb_hk_tx4`` (instance pair
included) compiled with the define ``HK_TB_TX4D``, which puts ``hk_tx4d`` in
place of ``hk_tx4`` and adds a second stream source on ``s_axis_b_*``. Their scenarios
come from ``dv/tests/cases/tx4d_scenarios.py`` and the model ``top.Top4D``, which adds
band B's sample memory, front end and queue, the clamped sum and the TX4D
register rows to the TX4 model. Each line of the stream file carries band B's
beat, its expected ``s_axis_b_tready`` and whether it is taken after the TX4
fields, and both ready outputs are compared in every cycle out of reset. A
scenario script calls ``burst`` and ``push`` with ``band=1`` for band B, and a
test is added with ``TX4D_TEST`` in ``dv/tb/tests_tx4d.mk``, which takes the
arguments of ``TX4_TEST`` and, sixth, the name of its case file.

The model counts the clamped samples of the block of samples t to t + 3 at
the end of the cycle with ``t_out = t - 24``, one cycle after the block is on
``nco_x``. While the gains stay high the count moves in most cycles, and a
read of ``CNT_CLAMP`` is compared only where the count holds still for three
cycles either side of it, as for every counter. The clamp scenarios therefore
read it after the gains have come down.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it runs
   * - ``tx4d_e2e_order4``, ``tx4d_e2e_order8``
     - a dual-band bank of the coefficient design, a tone in each band from its own port, rounds of retunes (with and without phase-reset hops) and gain changes of both bands on exact samples, then a bank that moves band B's zeros and back, each swap with both bands retuned on its sample
   * - ``tx4d_cmd_timing``
     - retunes of both bands on lane 3 of one sample, then both queues on one sample on every lane. Band B pushes of swap, mute, dither and codes 5 to 7 (PSLVERR, no counter), band B refusals for lead, order, spacing and a full queue in band B's counters, band A pushes while band B's queue is full, and a sync load that flushes both queues and both memories
   * - ``tx4d_clamp``
     - gains up to 0xFFFF in both bands drive the sum past the clamp. ``CNT_CLAMP``, ``IRQ.CLAMP`` with its W1C and ``irq``, and ``CLEAR_COUNTERS`` while the sum clamps
   * - ``tx4_dual_bank``
     - TX4 runs two dual-band banks, then bank 1 is rewritten for one band with 24-bit ``D`` words while its ``KC2`` and ``KC3`` keep the old values. The rewritten bank must run as a single-band bank. The ``D`` words and ``KC2``, ``KC3`` are read back after each write
   * - ``py:dv/model/tests/test_top_model.py``
     - the TX4D register map and its absence in TX4, the band bit and ``KC2``, ``KC3`` per build, band B's queue types, the clamped sum and its count, per-band flush counters, and a silent band B that leaves the TX4 bitstream unchanged

Events, resets, sync and alignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take both stream ports and both command queues through the events
that the TX4 tests cover for one port. The scenarios are in
``dv/tests/cases/tx4d_event_scenarios.py``, and every test runs in the TX4D
build of ``tb_hk_tx4`` against ``top.Top4D`` with checks B and R, that is every output
bit, ``s_axis_tready``, ``s_axis_b_tready``, ``irq`` and every APB access.

Latency is measured per band on the RTL bitstream, with each band's pulses
alone in its own band, on the dual-band bank of order 8 with bandwidth 0.04 at
centers 0.3 and 0.2. A window names its band, and the testbench's
``amplifier`` correlates with the beats of that port. With the bank of order
4 and bandwidth 0.02 the same pulses read about 44.5 samples on the model's
bitstream in both bands, so the latency windows use the wider bank.

``tx4d_two_instance`` runs on the testbench's instance pair, which compares
the two bitstreams in every cycle from the first shared load on. The script
also fails when the two models differ there.

.. list-table::
   :header-rows: 1
   :widths: 24 62 14

   * - test
     - stimulus
     - check
   * - ``tx4d_queue_independence``
     - command registers of both queues written alternately before each push, also for one sample. A band B retune about 2.4 million samples ahead, then band A rounds and a band B push refused for order. Band B's queue filled to 32, then band A pushes, band B pushes refused as full, late and of type 2, and a band A push refused as late. Queue levels and both banks of counters read back
     - B, R
   * - ``tx4d_ingress_events``
     - a misaligned burst, a burst that arrives ten slots late and an open burst whose beats stop for 100 cycles, on band B while band A streams and then on band A while band B streams. Pulses on each band before and after each set of events
     - B, R, M
   * - ``tx4d_backpressure``
     - sample memory full on port A alone, on port B alone and on both, with the beats held, then one-beat bursts at full rate on both ports near a full memory. No sample is late and no slot underflows
     - B, R
   * - ``tx4d_reset_traffic``
     - three resets while both ports are in a burst and both queues hold commands, with a read and a beat on each port in the first cycle after each. At the third reset the master and both sources present them from inside the reset and hold them
     - B, R
   * - ``tx4d_sync_pending``
     - an armed load while both queues hold commands that are queued, staged and applied at the command stage, and both memories hold an open burst. The flush counters of both bands, ``NCO_PHASE0_B`` and pushes at small times in the new timebase
     - B, R
   * - ``tx4d_two_instance``
     - two instances, one with six rounds of history on both ports and both queues, then 13 shared loads, each after a command of either band that only the first instance holds
     - B, R
   * - ``tx4d_swap_overload``
     - both bands at about 0.79 on the dual-band bank of order 8, with swaps to the single-band bank of order 2 in the block of an overload restart on lanes 0 and 2, and swaps back to the dual-band bank on lanes 1 and 3
     - B, R
   * - ``tx4d_overload_fullscale``
     - two episodes of full-scale tones on both bands at a gain of 0x7FFF, so the sum clamps and the dual-band loop restarts, then pulses on each band that measure both latencies
     - B, R, M
   * - ``tx4d_swap_spacing``
     - a swap to the dual-band bank at T1, band A's bank rewritten with 24-bit ``D`` words from the first cycle it takes a write, prepared, and a swap back pushed with the minimum lead for ``T2 = T1 + 4 (Nw + 4096) + 128``. Then two swaps 64 samples apart, with ``PREPARE`` refused in between, and the second rejected at its time
     - B, R

Every test passed on the merge commit ``f8a80dc`` with ``make run-<test>``,
up to three at a time, with no mismatch in any compare. The script placed
the two swaps of ``tx4d_swap_overload`` on overload restarts at samples
36072 (lane 0) and 71130 (lane 2), and ``tx4d_swap_spacing`` spaced its two
swaps by 16,756 samples with ``Nw`` = 61 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 12 18 40

   * - test
     - cycles
     - CPU of the run
     - figures
   * - ``tx4d_queue_independence``
     - 7,786
     - 5.9 s
     - every read as the model
   * - ``tx4d_ingress_events``
     - 18,278
     - 14.6 s
     - latency 57.88 to 58.00 samples in band A and 57.88 to 57.99 in band B, over six windows
   * - ``tx4d_backpressure``
     - 6,490
     - 4.4 s
     - no late sample, no underflow
   * - ``tx4d_reset_traffic``
     - 5,199
     - 4.1 s
     - every read as the model
   * - ``tx4d_sync_pending``
     - 10,314
     - 6.8 s
     - 4 band A and 2 band B commands flushed and counted
   * - ``tx4d_two_instance``
     - 11,135
     - 15.4 s
     - no cycle differs between the instances from cycle 9665 on
   * - ``tx4d_swap_overload``
     - 22,318
     - 12.6 s
     - 13 overload restarts, no swap rejected
   * - ``tx4d_overload_fullscale``
     - 15,126
     - 11.2 s
     - 186 overload restarts, 2 clamped samples, latency 57.84 to 58.00 samples in both bands
   * - ``tx4d_swap_spacing``
     - 13,474
     - 8.8 s
     - both swaps of the shortest spacing take effect, the closer swap counts once in ``CNT_SWAP_REJECT``

Unit tests and proofs of the TX4D changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units that changed for TX4D carry their own tests beside the top-level
ones above. Each checks against a reference written from the specification
(the engine reference, the queue model, the register model of its
testbench), and the old tests of each unit run unchanged.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - what it runs
   * - ``eng_cset_dual``, ``eng_cset_dual_seed12``
     - the constant set of random dual-band banks of orders 4, 6 and 8 with mixed band bits, banks with every band bit zero and nonzero ``KC2``, ``KC3`` (equal to the single-band set), a band bit on an unused resonator only, and reserved digits in ``KC2`` or ``KC3`` with and without a used band-1 resonator (cause 2 or none), against the engine reference
   * - ``loop_dual``
     - ``hk_loop`` against the bit-exact model with the designed dual-band banks of ``loop_banks_dual.txt``, random banks with both bands in use and a bank with ``KC2``, ``KC3`` set and no used band bit
   * - ``py:dv/unit/eng/test_eng_ref.py``
     - a hand-computed dual-band case, the used-word rule of ``KC2`` and ``KC3``, and 40 dual-band banks of the engine reference against the model's engine
   * - ``seq_band_b_pairs``, ``seq_band_b_limits``, ``seq_band_b_full``, ``seq_band_b_flush``, ``seq_band_b_random_1``, ``seq_band_b_random_2``
     - ``hk_seq`` at band B's type set against the reference queue: random pushes of every code (refused codes answered with PSLVERR and counted nowhere), lead, order, spacing and full limits, retune and gain on one sample on every lane, sync flush
   * - ``make formal``, tasks ``prove_band_b`` and ``cover_band_b``
     - the queue proof at band B's type set (depth 4, 10-bit time word), proved without bound by k-induction in 4 steps, with the added property that a code outside the set is refused and never staged, and 9 of 9 covers
   * - ``reg_tx4d_*`` (10 tests), ``reg_band``, ``reg_dual``, ``reg_osc1_band``, ``reg_osc1_dual``
     - ``hk_reg`` in all three builds: every TX4D address and hole, the band B push handshake against a stub queue with each refusal, band B and clamp counters with saturation and clear, IRQ bits 11 to 16 with the enable mask, ``KC2``, ``KC3`` and bit 24 of ``D`` with their locks and ``READY``, and their absence in OSC1
   * - ``sum_random_s1``, ``sum_random_s2``
     - ``hk_sum`` with random and extreme lanes against sat20 of the sum, and the clamp count one cycle later
   * - ``snr_dual_points``, ``snr_dual_shape``, ``snr_dual_recovery``
     - the three dual-band test points on the loop RTL: per band, SNR within 1 dB of the floating-point model at its peak-SNR level and 10 dB below, in-band noise within 2 dB of the linear prediction, and recovery after overload restarts (figures in *Modulator loop results*)
   * - ``py:dv/model/tests/test_coef_dual.py``
     - the dual-band coefficient design: realized zeros at both centers, the split of resonators between the bands and the stability rule

Coverage
--------

Every Verilator test image is built with ``--coverage-line`` and
``--coverage-user``, and each run leaves ``coverage.dat`` in its test folder.
``make coverage`` merges the files of every Verilator test of both builds with
``verilator_coverage`` and reports the line, branch and cover-point figures
(``dv/scripts/coverage_report.py``). A test whose data is missing, older than
its image or from a run that did not pass is run first. A test that then
still has no data fails the report, and so do a figure below its limit, a
missed cover point that is not a known miss, a cover property of the checkers
that is not in the data, an exclusion that matches nothing, a line of any
data file that does not parse, and a merged file that does not hold the sum
of the test files. A known failure counts with the data of its run. The
testbenches and checkers are built with line coverage off
(``dv/coverage.vlt``), so only the RTL carries line points, and the cover
properties of the checkers stay.

The figures count the files of ``rtl/hk_tx4.f``, ``rtl/hk_osc1.f`` and ``rtl/hk_tx4d.f`` only.
Verilator's line coverage writes a point for each block of statements and for
each arm of a decision. A point has a source line (``l``), a type (``t``,
``line`` or ``branch``) and a kind (``o``), and we count it as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - figure
     - points counted
   * - lines
     - every point of type ``line`` or ``branch``, of the kinds ``block``, ``if``, ``else``, ``elsif``, ``case``, ``cond_then`` and ``cond_else``
   * - branches
     - the points of the kinds ``if``, ``else``, ``elsif``, ``case``, ``cond_then`` and ``cond_else``, that is every arm of an ``if``, a ``case`` and a ``?:``
   * - cover points
     - every point of type ``user`` in a checker, named by the checker module and the label of its ``cover property``

A point is reached when its count is above zero. Verilator keeps one point
for all instances of a module with the same parameters and for every
iteration of a generate loop, and we add the counts of a point over
instances, parameter sets and tests by its file, line, column and kind. A
point of any other kind fails the report, so the rule does not move with the
tool. Note that a continuous assignment has no point of its own, only the
arms of its ``?:``. Both limits are 90 %.

An exclusion is a line of ``dv/coverage_exclusions.txt`` with the file, the
kind (or ``any``), a piece of text of the point's source line and the reason.
The kind ``function`` takes every point of the function whose first line
holds the text.
It leaves its points out of both figures and is printed with the number of
points it matched. An exclusion that matches no point, or a point that a test
reaches, fails the report. We exclude only code that no run can reach, never
logic that a test could reach.

Cover points that no test reaches and that we cannot reach yet are listed in
``dv/coverage_known_misses.txt`` and in the README's known issues, with the
reason. A known miss that a run hits fails the report, so the list is kept
current.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - cover point
     - event
   * - ``hk_seq_sva.c_retune_last_lane``
     - retune at lane 3 (four lanes)
   * - ``hk_lf_seg_sva.c_swap_restart_lane0`` to ``_lane3``
     - bank swap at lane 0, 1, 2 or 3 of the block of an overload restart
   * - ``hk_seq_sva.c_sync_queued``, ``c_sync_in_flight``, ``c_sync_swap_pending``
     - sync load with a command in the queue, with one past the queue and not yet at its stage, and with a swap pending
   * - ``hk_seq_sva.c_rej_late``, ``c_rej_order``, ``c_rej_spacing``, ``c_rej_full``
     - push refused as late, out of order, too close or on a full queue
   * - ``hk_osc_sva.c_rej_off_slot``
     - OSC1 start refused off its slot
   * - ``hk_seq_sva.c_swap_reject``
     - swap rejected without a prepared set
   * - ``hk_seq_sva.c_queue_full``
     - 32 commands in the queue
   * - ``hk_ing_sva.c_underflow``
     - underflow of the ingress
   * - ``hk_ing_sva.c_full_backpressure``
     - ``s_axis_tvalid`` high while ``s_axis_tready`` is low

Results
~~~~~~~

``make coverage`` in the CI run of commit ``e5d8f20`` (197 Verilator tests)
reached every line and branch point of the shipped RTL that is not excluded:
2,357 line points and 2,046 branch points. Six exclusions leave out their
points. Six points are those of the two constant functions of ``hk_lf_csa``,
which only run at elaboration, six are the default arms of the generated NCO
and observation tables, whose cases list every value of their selectors, and
one is the implicit else arm of an ``if`` chain in the slot engine that every
phase value leaves before. An arm of the four-lane engine whose condition was
always true was an eighth point, and it became a plain ``else``.
Every cover point was hit, so the list of known misses is empty.

The first run missed one arm, a burst head in the load cycle or the cycle
after it (``hk_ing``, the head of an open burst is flushed). No test placed
a head there, since ``ing_flush`` loads between bursts or in the middle of
one, and the random tests did not meet that cycle. The new unit test
``ing_flush_heads`` makes eight loads while two-beat bursts arrive at full
rate and checks the output against the testbench's ingress model, and it
passes.

A run of all Verilator tests with ``make coverage JOBS=3`` took 45 minutes
under the load above, with every image built but the loop image, which was
already there. With the data in place, the merge and the report take about
5 s.

Cost of the instrumented images
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured one top-level and one loop image with and without
``--coverage-line --coverage-user`` (both with ``--x-assign unique
--x-initial unique``, the top at ``-O0`` and the loop at ``-O1`` as in the
Makefile), the builds one after the other and the two ``loop_basic`` runs
side by side, on the shared machine. Its load average was
between 25 and 37 on 8 cores, so the wall-clock times are mostly waiting, and
the CPU times are the better guide.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - item
     - without coverage
     - with coverage
   * - ``tb_hk_tx4`` build
     - 263 s, 132 s CPU
     - 270 s, 215 s CPU
   * - ``tx4_push_sync`` simulation (67 us)
     - 18.1 s CPU
     - 28.9 s CPU
   * - ``tx4_e2e_order2`` simulation (18 us)
     - 4.4 s CPU
     - 9.0 s CPU
   * - ``tb_hk_loop`` build
     - 160 s, 111 s CPU
     - 180 s, 126 s CPU
   * - ``loop_basic`` simulation
     - 5.1 s CPU
     - 7.9 s CPU
   * - ``loop_basic`` with its model run
     - 26.5 s CPU
     - 29.6 s CPU

Coverage adds about 60 % to the CPU time of a top-level build and 60 % to
100 % to its simulation. It adds 13 % to a loop build and 55 % to the loop
simulation, and a loop test spends most of its time in the model. A second
run of the tests on instrumented images would add all of that to a whole
``make test``, so we build the test images with coverage and run the tests
once. ``make test`` leaves the data, and ``make coverage`` in CI only merges
and reports. The mutants build their images without coverage
(``COVERAGE=0``), and ``make run-<test>`` uses the same instrumented image as
``make test``.

As an estimate for CI, we applied these factors to the recorded seconds of
``dv/scripts/test_times.tsv``: 1.63 for the top-level builds, 1.13 for the
other builds, 1.4 for a top-level test with its scenario (about half of it is
simulation) and 1.15 for the other Verilator tests. The work of ``make test`` grows from about 133 to about
171 core-minutes, by 28 %, where a second run would more than double it.
The whole of ``.ci/run`` with coverage, on commit ``e5d8f20`` from a fresh
clone, took 36 minutes on 8 cores of a shared machine, with 6,445 s of CPU
time in all (README, "Measured results").

Gaps
----

We read the specification, the review table, the test lists, the scenario
generators and the checkers, and found these gaps. An earlier reading found
six more (ingress rules at the top, resets in busy states, five "Requests
that meet" rows at the top, an OSC1 start on a restart, the latency after a
swap and dither levels 9 to 11), which the tests of section "New tests"
close. Four more, once listed here, are closed by the tests of section
"Reset, sync and restart tests": no OSC1 top-level test with a nonzero ``K0``
(``osc1_k0``), no APB access or beat presented while the block is in reset
(``tx4_reset_access``, ``ing_reset_beats``), the latency measured only after
the first reset (``tx4_latency_reset``), and the overload bursts of
``snr_recovery`` without the range assertions (``loop_recovery``).

* Target 3 is measured on ``hk_loop`` with its input from a file. At the top
  the front end is covered by the bit-exact tests and by its own error figure,
  and no SNR is taken from the bitstream of ``hk_tx4``.
* Target 3 has no test at the inverse-Chebyshev point of order 6. Its loop is
  unstable and preparation refuses its bank, so there is no SNR to compare.
* Quantization tones at the carrier harmonics are only reported, by
  ``snr_shape`` for the floating-point run with and without dither. No test
  sets a limit on them (row P2).
* No layout has been run for ``hk_nco``, ``hk_obs``, the loop or either
  whole build, and the loop closure fails its global route with congestion,
  so their slack after routing is unknown (row V12).
* ``OBSc_POWER_LO`` read in the cycle that ends a measurement is checked only
  at unit level.
* That no state register wraps (I2) rests on assertions in simulation. The
  ``snr_*`` images carry no checkers, and of their schedules only that of
  ``snr_recovery`` also runs with them (``loop_recovery``). The proofs cover
  the detector (its flag from the whole values and the restart that
  follows), not the loop that feeds it. The command queue is proved without bound at a depth of 4 and a
  10-bit time word, not at the build sizes.
* Only the cover points of the table in section "Coverage" are cover
  properties. The others of the table above are named for the scenario
  writers and are not measured.
* Line coverage sees statement blocks and the arms of ``if``, ``case`` and
  ``?:``. A continuous assignment without ``?:`` has no point, and neither
  toggle nor expression coverage is collected, so a line figure near 100 %
  does not show that every bit of a datapath has moved.

New tests
---------

We ran the five new tests with ``make test JOBS=2`` and their names in
``TESTS``. Each passed, and none took more than 90 s with its scenario. The
rest of the suite was not run again. The existing scenarios of
``tx4_scenarios.py`` are unchanged, and two of them (``tx4_apb_errors``,
``tx4_cmd_timing``) write byte-identical files. The tests of the load counts
and of the preparation status came later. Each was run alone with
``make run-<test>``, on the RTL it tests and on the RTL of commit
``c7a081c`` from before the flush count and preparation status changes.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it adds
     - result
   * - ``tx4_ingress_rules``
     - a misaligned burst, a late burst, an open burst that stalls for five slots (five underflows), overlapping bursts, backpressure from a full memory and one-beat bursts near full, a swap under traffic, loads with an open and with a dropped burst open, and one start time dropped at the horizon and accepted a cycle later. Counters and interrupts read after each step
     - passed
   * - ``tx4_reset_states``
     - resets 40 cycles into a preparation, with the memory full, a swap pending and a sync armed, and between an armed pulse and its load cycle while a push begins. ``sync_in`` is high across the end of one reset. An APB read and a beat in the first cycle after each
     - passed
   * - ``tx4_meet_cycle``
     - a push to a full queue as the head leaves, a push as a head leaves, ``SYNC_ARM`` set and cleared in the cycle of a pulse, a pulse before a load, ``TIME_LO`` in the last old cycle and in the load cycle, ``CLEAR_COUNTERS`` and a write of one to ``IRQ_STATUS`` in the cycle of a pulse. Then a swap to the set prepared before the loads, and dither levels 9, 10 and 11
     - passed
   * - ``tx4_latency_swap``
     - the latency from the amplifier model on the order-8 Butterworth bank after the first swap, after a swap on lane 1 to the order-6 bank and after a swap on lane 3 back. We measured 58.00, 58.04 and 58.00 samples
     - passed
   * - ``osc1_start_restart``
     - at N = 3 with every slot past the stable amplitude, a start of a stopped slot and of a running slot on overload restart samples, and a start with a bank swap on a restart sample
     - passed
   * - ``tx4_load_ingress``
     - 288 armed loads, each with a 12-beat burst at one beat per cycle whose head is taken 1 to 12 cycles before the load cycle and starts from three slots behind to two slots ahead of the slot grid of ``t_out + 128``, at each of the four phases of the load cycle on that grid. Then 12 loads just after an underflow on the TLAST of a burst that is still open while the next burst has begun. The counters are cleared with the arm and read after each load. In the model, every accepted sample of a burst must be released, late, discarded after an underflow or flushed exactly once, and the late and flushed ones must equal ``CNT_LATE`` and ``CNT_ING_FLUSH``
     - passed. On the RTL of commit ``c7a081c`` 12 loads count one sample too few in ``CNT_ING_FLUSH``
   * - ``tx4d_load_ingress``
     - the loads of ``tx4_load_ingress`` on port A, on port B and on both ports at once (900 loads), with the counters of both bands read after each
     - passed. On the RTL of commit ``c7a081c`` 48 counter reads differ, and each of the twelve that the log shows is ``CNT_ING_FLUSH`` or ``CNT_B_ING_FLUSH`` one sample short, in a case that also fails in ``tx4_load_ingress``
   * - ``tx4_prep_status``, ``tx4d_prep_status``
     - a valid bank and the same bank with a digit at position -12 in ``A0`` (cause 2), each prepared four times under streams, and the last four with commands of every queue applying. ``STATUS`` is read every four cycles from the ``PREPARE`` write to the 4,096-cycle bound, at each of the four phases. The testbench checks every read of such a run (``+prep_runs``): while ``PREP_BUSY`` is high, ``READY``, ``PREP_ERROR`` and ``PREP_CAUSE`` are zero, once it is low they hold the outcome with the final cause, and the run must see ``PREP_BUSY`` fall. A swap to the last set ends the test
     - passed. On the RTL of commit ``c7a081c`` one run of each bank reads ``PREP_BUSY`` low without an outcome, in both builds
   * - ``osc1_prep_status``
     - the runs of ``tx4_prep_status`` on the slot sets of OSC1, with three tones running and dither, mute, stop and start commands applying during the last four preparations
     - passed. On the RTL of commit ``c7a081c`` one run of each bank reads ``PREP_BUSY`` low without an outcome

Time order and band-edge tests
------------------------------

These tests follow the time order across the 2^64 wrap and the support rule
of the expansion engine. We ran each through the test runner
(``dv/scripts/run_tests.py --jobs 2`` with the test names), on the RTL with
both rules and on the RTL before them. The
scenarios of ``tx4_center_edges``, ``tx4_swap_overload`` and
``tx4_swap_overload_lanes`` changed because their order-8 bank at 0.48 and
the order-6 inverse Chebyshev point are now refused.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - test
     - what it adds
     - result
   * - ``tx4_wrap``
     - a load at 2^23 before the wrap with a burst start after it beyond the horizon, then a load 9000 cycles before the wrap. Pushes made before the wrap for a swap, a retune with phase reset, a gain change and an unmute after it, a gain 63 samples after the last one across the wrap (spacing), a dither before the last time (order), a mute exactly 128 ahead of ``t_out`` across the wrap, and a dither before the wrap pushed after it (late). A burst across the wrap that stalls at 64 samples before it (16 underflows on both sides), and a burst from 32 before the wrap behind it (102 late samples). Dither on throughout
     - passed with both rules. Before them the spacing counter reads 0 where 1 is expected, the mute 128 ahead is refused, and the ingress checker fails at the wrap
   * - ``tx4_bank_refuse``
     - at carrier 0.48, refusals with causes 6, 1, 2, 4, 5 and 6 in turn, each read in ``STATUS`` and ``IRQ_STATUS`` and followed by a swap that is rejected and counted while the order-4 elliptic bank runs on, then the elliptic order-8 bank with bandwidth 0.02 (``SG`` = 0.51 ``THR`` at e = 2) prepared and swapped in
     - passed with both rules. Before them the swaps to refused banks apply and the bitstream differs
   * - ``osc1_bank_refuse``
     - three running tones, then the inverse Chebyshev order-8 bank at 0.465 with tones near 0.465 (``SG`` = 1.10 ``THR`` in its slot sets) refused with cause 6 and its swap rejected, then the order-6 bank swapped in
     - passed with both rules. Before them the swap to the refused bank applies and the bitstream differs
   * - ``eng_refuse``, ``eng_causes``, ``eng_edge_causes``
     - the engine's ``lf_prep_cause`` against ``eng_ref.py`` for four random refused banks, the format limits and the error banks (causes 1, 2, 4, 5 and 6), and every band-edge bank, with ``THR`` compared after cause 6
     - passed with both rules. Before them the image does not build, because the engine has no cause output
   * - ``eng1_slot_causes``
     - the slot engine's ``lf_prep_cause`` against the OSC1 model for the bank at 0.465 with three tones and with one (cause 6), with every slot stopped (no error), and the cases of ``eng1_slot_errors`` (causes 1, 2 and 4), with resets in mid-preparation
     - passed with both rules. Before them the image does not build
   * - ``tx4_center_edges``, ``tx4_swap_overload``, ``tx4_swap_overload_lanes``
     - the order-8 inverse Chebyshev bank at 0.48 and the order-6 point are prepared, refused with cause 6 and a swap to each is rejected and counted. The swaps on overload restarts now go to the order-8 inverse Chebyshev bank of bandwidth 0.012 at 0.4, which overloads at these levels
     - passed with both rules. Before them the rejected swaps apply and the bitstream differs after them
   * - ``loop_random_2``, ``loop_overload``
     - unchanged plans, which prepare ``cheby2_0.465_0.015_8`` and the order-6 point. ``lf_prep_error`` is now expected high, and the loop core still runs the constants as computed
     - passed with both rules. Before them ``lf_prep_error`` is low

Reset, sync and restart tests
-----------------------------

These tests close four gaps of the earlier list and cover the sync and
overload rules that the repeated loads brought up, and the three tests of
the command flush count at the end of the table sweep a load against one
command of each type. All of them pass.
``tx4_sync_repeat`` and ``osc1_sync_repeat`` failed at first, because an
overload flag in the two cycles before a load cycle was counted although the
blocks it tests never reach the lane port. They pass since that flag is no
longer counted (*Hakodate-DSM interface specification*, section "Overload").

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it adds
     - result
   * - ``tx4_reset_access``
     - a read, a write and a push held from each cycle from the assertion of ``rst_n`` through the first cycle after reset. A read cut in its wait cycle is taken again after the reset, and a write completed before the reset is not replayed
     - passed
   * - ``ing_reset_beats``
     - random beats while ``rst_n`` is low, a burst head held from each cycle of a reset (one of them exactly at the horizon for ``t_out = 0``), and a burst cut mid-way and held
     - passed
   * - ``tx4_latency_reset``
     - the latency from the amplifier model after a second reset that cuts a pulse train. We measured 58.05 and 58.04 samples
     - passed
   * - ``osc1_k0``
     - three slots with nonzero ``k0`` of both signs up to 5e-5 at A = 0.25 on the order-4 bank, then other tones and ``k0`` on the order-6 bank swapped in while they run, and a stop and start of slot 1. Each slot set is first run in the floating-point loop for 2^20 samples, which must show no restart and keep every amplitude within 1 %
     - passed
   * - ``loop_recovery``
     - the bank and input of ``snr_recovery`` in the loop unit image with its bound checkers, 19 overload restarts
     - passed
   * - ``tx4_sync_repeat``, ``osc1_sync_repeat``
     - sync loads from 4 cycles apart to past the longest pipeline, each with a command at a rotating distance
     - passed with the overload count rule
   * - ``tx4_sync_rearm``, ``osc1_sync_rearm``
     - ``SYNC_ARM`` written again in the access cycle after an armed pulse, then a pulse at each of edges k+2 to k+5 (row M20)
     - passed
   * - ``tx4_sync_arm_write``, ``osc1_sync_arm_write``
     - ``SYNC_ARM`` written one cycle before, in and one cycle after an armed pulse, each followed by a later pulse, and a ``CTRL`` write refused for ``PREPARE`` in the cycle of an armed pulse (row M7)
     - passed
   * - ``tx4_cmd_flush``
     - 376 armed loads with one command each, for the sample ``t_L + d``, where ``t_L`` is the old ``t_out`` of the load cycle. Retune, gain, dither and mute run every d from -8 to 64 and d = 84, 88 and 120. Swaps to the prepared inactive bank run d = -8, -3, -2 and -1 and the same d from 0 on. ``CNT_CMD_FLUSH``, ``IRQ_STATUS`` and ``STATUS`` are read after every push and after every load. Each burst ends before its load, so only commands raise ``IRQ.SYNC_FLUSH``, and the script checks that the model counts exactly the commands with d >= 0
     - passed. On commit ``c7a081c`` 891 reads differ, the first a retune at d = 41 that is not counted
   * - ``tx4d_cmd_flush``
     - 307 loads in the same way on TX4D: band A's queue with every type, band B's retune at every d and its gain at the stage boundaries, and ten loads with one command in each queue. ``CNT_B_CMD_FLUSH`` and ``IRQ.B_SYNC_FLUSH`` are read beside band A's counter
     - passed. On commit ``c7a081c`` 1,362 reads differ, the first a band B retune at d = 28 that is not counted
   * - ``osc1_cmd_flush``
     - 92 loads with one command each on OSC1, with N = 2 and both slots running: swap, dither, mute and an oscillator start at every d from -3 to 16 and at 21, 22 and 40, each start on the slot of its sample. Two more loads without a command wait for a preparation
     - passed. On commit ``c7a081c`` 183 reads differ, the first a dither at d = 2 that is not counted

The restart clears moved to the point of use, so the checkers now assert the
values that the removed clears used to give. ``time_restart`` is the unit's
copy of the load restart, high in the last cycle before the load cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - checker
     - assertion
     - rule
   * - ``hk_lf_core_sva``
     - ``a_load_digits_zero``
     - every digit of the state copies in the product rows (``r_digits_d3``, ``f_digits_d3``) is zero in the load cycle
   * - ``hk_lf_core_sva``
     - ``a_load_offsets_zero``
     - ``lf_offset`` is zero in the load cycle
   * - ``hk_lf_core_sva``
     - ``a_load_reloads_state``
     - ``lf_state_valid`` is high in the load cycle
   * - ``hk_lf_core_sva``
     - ``a_late_cleared_base``, ``a_late_cleared_state``
     - after a load or an overload restart the late decision term adds zero in both words: ``lf_base_sum`` is ``base_sum ^ base_carry`` and ``lf_base_carry`` their majority shifted left, per lane, and likewise for the state pair
   * - ``hk_lf_sva``
     - ``a_load_flushes_xterm``
     - ``xt_x_d3`` and ``xt_own_d3`` are zero in the load cycle and the three cycles after it
   * - ``hk_stab_sva``
     - ``a_overload_pulse``
     - ``stab_overload == (stab_restart && !time_restart)``, so a restart in the last cycle before a load cycle is not counted. The ``hk_stab`` proof carries the same change

Two mutants were added in the loop core and the x-term section, and one row
left the table because its line is gone.

.. list-table::
   :header-rows: 1
   :widths: 10 22 48 20

   * - mutant
     - file
     - fault
     - result
   * - M49
     - ``rtl/hk_lf_core.v``
     - an AND turned into an OR in the state mask of a restart segment (``state_dec_inc_next``)
     - killed by ``loop_random_1``
   * - M50
     - ``rtl/hk_lf_xterm.v``
     - an XOR turned into an AND in the low bit of an x word digit (``x_digits``)
     - killed by ``loop_random_1``
   * - M16
     - ``rtl/hk_lf_xterm.v``
     - all ones in place of the clear of the x-term stage at D = 4 (``ag_d4``)
     - left the table with its waiver

Tests of the three-block machine
--------------------------------

The specification now describes the three-block machine of the loop, and
the RTL of this tree still runs the two-block machine of release 1.0, so
every test above compares the RTL with the release 1.0 models. The new
machine is tested in its models only. Each review row of the change (*Design
review*, rows LT1 to LT13 and OS1 to OS7) names the test that covers it, and
rows whose test needs the RTL say that it is not built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``py:dv/model/tests/test_loop3.py``
     - the four-lane model against the exact arithmetic of the single-path
       loop at every step, the example of the threshold rule, swaps at every
       lane of each of the three blocks of a step into both sets, a swap at
       lanes 1 to 3 in the block of an overload restart, the restart of state
       and base flags four blocks later, flags in each of the four cycles
       before a load, loads at each rotation phase, with a swap in flight and
       across the wrap of the timebase, and a forced wrap
   * - ``py:dv/model/tests/test_osc3.py``
     - the one-lane model: the exact cube of the oscillator block, a stopped
       slot against the loop with x = 0, starts, overload restarts and loads
       at each phase for one, two and three slots
   * - ``make loop3-study``, ``make osc3-study``
     - support of every test bank, the widths, the bit-exact SNR of the
       twelve test points and the three dual-band points and the OSC1 tone
       figures against the floating-point loop (outside CI, *Loop results*)

When the RTL changes, these tests are added at the ports and in the loop
testbenches, each against the new models: a swap at every lane of each block
of a step with both banks; a swap at lanes 1 to 3 in the block of an overload
restart; full-scale input at orders 4 and 8 with the range assertions on the
state, base, quantizer and partial words, and a directed case with the state
at the top of its word; two instances that leave reset one, two and three
cycles apart and then take one armed sync; a load at each rotation phase and
with a swap in flight; overload flags in each of the four cycles before a
load; ``L_TX`` after reset, retune, underflow, swap and sync; SNR, noise shape
and recovery at the twelve points and the three dual-band points; and for
OSC1 a start on each slot, an overload restart and a load at each phase, the
largest legal ``K1`` with initial conditions near 2, and ``OSC_SLOTS`` writes
from four cycles before an armed pulse to its load.
