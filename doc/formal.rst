Formal proofs
=============

Two units have SymbiYosys proofs: the overload detector ``hk_stab`` and the
command queue of ``hk_seq``. Each harness sits in its own folder under
``dv/formal`` and drives the unit from free inputs, held only to the ranges
the specification allows. Yosys reads the sources with ``read_slang``, and
the properties are immediate assertions, because the proof flow does not take
concurrent sequences. The richer concurrent forms of the same properties are
in the bound checkers and run in every Verilator test of the loop.

Overload detector
-----------------

The harness ``hk_stab_fv`` computes its own flag from whole values, as the
specification states it (*Hakodate-DSM interface specification*, sections
"Overload" and "Restart" of the modulator loop, and "Restarts" and "Slot loop
arithmetic" of the OSC1 build). A state entry is resolved as ``sum + carry``
modulo 2^26 and compared with ``+-THR``, a base value is resolved modulo
2^29 and compared with ``[-2^27, 2^27)``, and at one lane each oscillator
entry is resolved modulo 2^62 and compared with ``+-2^57``. The flag of a
cycle is the OR of the base compares and, while ``lf_state_valid`` is high,
of the masked state compares and the oscillator compares. The detector itself
compares the state straight from its carry-save pair through a sign tree, so
the proof shows that this shortcut equals the plain compare for every split
of the pair (row R1 of the *Design review*).

The inputs are free in every cycle, with two limits:

* while ``lf_state_valid`` is high, ``lf_state_thr`` is ``2^(18+e)`` for e
  from -8 to 5, as the threshold rule derives it,
* at one lane ``osc_slot_next`` is below 3.

The mask, the valid bit, every sum and carry word, ``time_restart_early``, the
swap inputs and the slot control inputs take any value. The harness registers
``time_restart`` from ``time_restart_early`` in an ``hk_copy_reg``, as the units
do. Reset is asserted in the
first cycle only. The proof runs at the RTL widths (26-bit states, 29-bit
base values, 62-bit oscillator entries), since the harness controls no width.

The four-lane task also places ``hk_lf_seg``, which turns ``stab_restart``
into the restart lanes of the block at D = 3. A flag in the cycle that decides
block n (at D = 2) is registered, so the restart acts one cycle later on the
block then at D = 3, which is block n + 2, at lane 0. The one-lane task places
``hk_lf_slot_ctl`` instead, where the flag restarts the sample at D = 3
(sample n + 2) and every other slot at its next sample.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - assertion
     - statement
     - tasks
   * - ``a_restart_after_flag``
     - Without ``time_restart`` in the previous cycle, ``stab_restart`` equals
       the flag of the previous cycle.
     - both
   * - ``a_restart_source``
     - ``stab_restart`` is high only after a flag in a cycle without
       ``time_restart``, and never in the first cycle after reset.
     - both
   * - ``a_restart_cleared``
     - ``time_restart`` in the previous cycle keeps ``stab_restart`` low.
     - both
   * - ``a_invalid_ignored``
     - With ``lf_state_valid`` low and no base value beyond its limit, no
       restart follows.
     - both
   * - ``a_masked_ignored``
     - No restart follows a cycle in which every entry beyond the threshold
       is masked and no base or oscillator entry is beyond its limit.
     - both
   * - ``a_overload_pulse``
     - ``stab_overload`` equals ``stab_restart``, so one cycle of flags
       counts once.
     - both
   * - ``a_restart_lane``
     - ``stab_restart`` sets lane 0 of the restart lanes at D = 3.
     - four lanes
   * - ``a_restart_lane_only``
     - Without a swap at D = 3, lanes 1 to 3 are not restarted.
     - four lanes
   * - ``a_restart_sample``
     - ``stab_restart`` restarts the sample at D = 3.
     - one lane
   * - ``a_restart_slots``
     - Every slot other than the one at D = 3 restarts at its next sample at
       D = 3. The harness keeps one owed bit per slot for this.
     - one lane
   * - ``a_owed_pending``, ``a_slot_legal``
     - Helper invariants for the induction: the pending bits of the slot
       control cover the owed ones, and the slot at D = 3 is below 3.
     - one lane

At four lanes the oscillator inputs are free and never flag, which the same
assertions prove. Each case also has a cover statement, and the cover tasks
must reach every one of them, so a proof that holds only because an
assumption blocks the case shows up as an unreached cover. The covers are a
state restart, a state restart with halves of opposite sign each at least
2^24 in magnitude, the same split without a restart, every used entry held as
the zero pair ``(-2^25, -2^25)`` without a restart, a base restart with the
state invalid, an invalid state beyond the threshold, a masked entry beyond
the threshold, a flag cleared by ``time_restart``, an oscillator restart at
one lane and an ignored oscillator entry at four lanes, the lane 0 restart,
and at one lane a restart owed to slot 2 that lands.

Command queue
-------------

The harness ``hk_seq_fv`` places ``hk_time`` and ``hk_seq`` with a queue of 4
and writes commands the way the register block does. It asserts that the
commands held by the sequencer equal the commands accepted minus those fired,
rejected and flushed, and that the level never exceeds the queue depth.

Results
-------

Run times are wall-clock on the shared build machine under heavy load, and
an earlier run of the same detector tasks took up to 64 s.

.. list-table::
   :header-rows: 1
   :widths: 24 24 30 22

   * - task
     - engine
     - result
     - run time
   * - ``prove_lanes4``
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 6 steps)
     - 20 s
   * - ``prove_lanes1``
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 6 steps)
     - 26 s
   * - ``cover_lanes4``
     - smtbmc yices
     - 10 of 10 covers reached by step 5
     - 10 s
   * - ``cover_lanes1``
     - smtbmc yices
     - 10 of 10 covers reached by step 5
     - 11 s
   * - ``hk_seq``
     - abc bmc3
     - bounded, 22 cycles from reset, no failure
     - 971 s

ABC PDR did not decide the detector proofs. We ran it on an earlier form of
the four-lane task with the same eight assertions and stopped it after eight
minutes, when five assertions were proved and three had timed out in every
pass. The detector tasks therefore use word-level k-induction with Bitwuzla.

The queue check is bounded only. ABC PDR in prove mode on the same harness
and assertions ran for 40 minutes without a result (it was still refining
frame 8 when the time limit stopped it), so ``hk_seq.sby`` keeps the bounded
check at depth 22.

We checked that the detector proofs can fail. A copy of ``hk_stab`` whose
oscillator compare was changed from ``>`` to ``>=`` fails
``a_restart_after_flag``, ``a_restart_source`` and ``a_masked_ignored`` at
one lane, and the counterexample holds an entry of
exactly 2^57 split as ``(0x3200000000000000, 0x1000000000000000)``. A copy
whose upper state compare tests ``S >= THR`` instead of ``S > THR`` fails the
same three at four lanes.

Running the proofs
------------------

SymbiYosys writes its work folders next to the ``.sby`` file, and git ignores
them. Yosys must run under the memory limit of the shared machine. From the
top of the repository:

::

    ulimit -v 9000000
    (cd dv/formal/stab && sby -f hk_stab.sby prove_lanes4 prove_lanes1 cover_lanes4 cover_lanes1)
    (cd dv/formal/seq && sby -f hk_seq.sby)

The ``-f`` option replaces the work folders of an earlier run. A task passes
only when sby ends with ``DONE (PASS, rc=0)``.

Simulation counterparts
-----------------------

The checker ``hk_stab_sva`` carries ``a_restart_after_flag``,
``a_restart_source``, ``a_restart_cleared``, ``a_invalid_ignored``,
``a_masked_ignored`` and ``a_overload_pulse`` as concurrent properties, with
its own model of the flag, and ``a_thr_legal`` checks in every loop test that
the thresholds stay in the range the proof assumes while the state is valid.
The range is tied to ``lf_state_valid`` because the one-lane loop presents
the reset value of zero on ``lf_state_thr`` in the first cycle after reset,
when no state is valid. ``a_restart_lane`` and ``a_restart_sample`` have the same form in the loop filter checkers
(``stab_restart |-> seg_rv_d3[0]`` and ``stab_restart |-> ctl_restart_d3``).
``a_restart_lane_only``, ``a_restart_slots`` and the helper invariants exist
only in the formal harness. To see that Verilator really evaluates the
checker, we built ``lf_core_o8`` with a copy of ``hk_stab`` whose upper state
compare uses ``THR / 2``, and the run stopped on ``a_masked_ignored``.

What is not covered
-------------------

The proofs cover the detector and the step from the flag to the restart
lanes or samples. They do not show that the loop core zeroes the state and
the base values of the restarted block, that a bank swap wins over an
overload on the same sample, or that the registers count ``CNT_OVERLOAD`` and
raise ``IRQ.OVERLOAD``. Those are covered by simulation (``lf_core_r1``,
``lf_core_overload_swap``, ``loop_overload``, ``loop1_overload`` and the OSC1
top-level tests). The claim that the thresholds keep every state and base
value from wrapping is a property of the threshold rule and the block
machine, not of the detector, and no proof covers it.
