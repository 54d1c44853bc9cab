Formal proofs
=============

Two units have SymbiYosys proofs without bound: the overload detector
``hk_stab`` and the command queue of ``hk_seq``. Each harness sits in its own
folder under ``dv/formal`` and drives the unit from free inputs, held only
to the ranges the specification allows. Yosys reads the sources with
``read_slang``, and the properties are immediate assertions, because the
proof flow does not take concurrent sequences. The richer concurrent forms
of the same properties are in the bound checkers and run in every Verilator
test of the loop and of the sequencer.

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

The harness ``hk_seq_fv`` places ``hk_seq`` with a queue of 4 entries and a
10-bit time word (parameters ``SEQ_QDEPTH`` and ``SEQ_TIME_W``, whose defaults
are 32 and 64), at four lanes as in TX4, at one lane as in OSC1, and at four
lanes with ``SEQ_TYPES`` set to retune and gain as in band B's queue of TX4D
(*Hakodate-DSM interface specification*, section "Commands" of the TX4D
build). With 10
bits the time word wraps every 256 cycles at four lanes and every 1,024 at
one lane, so the proof meets states on both sides of the wrap, and the time
order (*Hakodate-DSM interface specification*, section "Time order") is what
keeps the checks right there. A small timebase in the harness stands in for
``hk_time``. ``t_out`` advances by ``LANES`` per cycle, ``time_cmd`` is
``t_out + 56``, and a load sets ``t_out`` to any multiple of ``LANES``, at
least four cycles after the previous load, as the sync countdown of
``hk_time`` spaces them. The command fields are written the way the register
block writes them, so they are stable in the cycle before a push and no push
is made while one is open. Every other input is free, ``reg_ready`` included.

The harness keeps a reference written from the specification (sections
"Write-time checks", "Execution" and "Sync"): the last accepted time of any
type and of each type, a queue of the accepted times whose head leaves when
``T < t_out + 88`` (``T < t_out + 22`` at one lane), one per cycle, per
type the number of accepted commands still owed their tap, and per type the
times of the commands that have left that queue. Such a time is kept until
its sample has been on the lane port, or until the swap it belongs to is
refused at the command stage. It decides every push in the order of the
write-time checks against ``t_out`` of the push cycle, and at band B's set a
push of any type other than retune and gain fails the type check. Every type
code from 0 to 7 is pushed. A push in the two
cycles after a load is decided one cycle later, as ``hk_seq`` does it, but
still on the state of its own cycle. A free input picks one accepted command
to watch, with its time, type and arguments.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - assertion
     - statement
   * - ``a_push_done``, ``a_push_outcome``
     - ``seq_push_done`` follows the decision by one cycle, and
       ``seq_push_error`` and the reason flags are those of the reference, so
       the lead, order, spacing and full rules hold for every push.
   * - ``a_level_ref``, ``a_level_bound``
     - The level plus the write stage equals the length of the reference
       queue, and the level never exceeds the depth.
   * - ``a_rt_owed`` to ``a_done_owed``, ``a_swap_once``
     - Every tap, swap rejection and swap completion belongs to a command of
       its type that is still owed one.
   * - ``a_watch_rt`` to ``a_watch_dith``, ``a_watch_rt_args``
     - In the cycle in which ``T - t_out`` lies in ``[4D, 4D + 3]``, with D
       the stage of the watched command's type, its tap is valid on lane
       ``T mod 4`` with its arguments, unless that cycle is a load cycle
       (at one lane, in the cycle with ``T - t_out = D``).
   * - ``a_watch_check``, ``a_watch_done``
     - A watched swap is checked at the command stage and rejected exactly
       when ``reg_ready`` is low. An accepted one is tapped at the x-term
       stage and reported done when sample T is on the lane port.
   * - ``a_flush_count``, ``a_taps_quiet_in_restart``
     - In the cycle with ``time_restart`` high, the last one before the load
       cycle, ``seq_flush_inc`` counts every accepted command of the
       reference with ``T >= t_out + LANES``, so every one whose sample has
       not reached the lane port by the load (*Hakodate-DSM interface
       specification*, section "Sync"), plus a push accepted in that cycle.
       This holds whether the command is queued, staged, on its way to its
       stage or already applied there. A swap refused at the command stage in
       that cycle is rejected and not counted. No tap is valid in that cycle.
       The load clears the reference, so a flushed command that still fired
       later would fail the owed assertions.
   * - ``a_pending``
     - ``seq_swap_pending`` is high exactly while a swap is owed its tap or
       its completion.
   * - ``a_untaken_refused``, ``a_untaken_never_staged``, ``a_untaken_quiet``
     - A push of a type outside ``SEQ_TYPES`` is answered with
       ``seq_push_error`` and no reason flag, no such type is ever staged,
       and every output of such a type stays at zero. At the default all
       three hold trivially, so they matter in the band B task.

Because the watched command is any accepted one, every command that is not
flushed or rejected at the command stage is applied on its own sample with
its own arguments. Together with the owed assertions no tap appears without
its command, so no command is lost, duplicated or applied off its sample.
The queue of ``hk_seq`` equals the reference queue entry by entry, which is
in time order, so the order is kept.

The induction needs helper invariants on the state of ``hk_seq``. They say
that the queue entries and the write stage equal the reference, with entry
i at least 18 + i blocks after ``t_out`` (a block is ``LANES`` samples), that
the last accepted times are the reference's and the newest entry is the last
accepted, and that commands of one type in the queue, in staging or past the
command stage are at least 64 samples apart. A staged command lies 15 blocks
to 21 blocks less one sample ahead (60 to 83 samples at four lanes). At most
one command of each type is past the command stage, and its time follows
from its countdown and lane. For the flush count, the commands that have
left the reference queue are those in the staging registers and in these
countdowns, which for a retune, gain or dither run on after its tap until
its sample is on the lane port. The watched command sits
in exactly one place before its command stage and in the countdown of its
type after it, and the owed counts equal the commands of each type that
``hk_seq`` holds. No queue entry, write stage, owed count or last accepted
time belongs to a type outside ``SEQ_TYPES``. Every helper is proved like the
properties.

One band of command times is left out by an assumption. A time between 2^9
and 2^9 + 127 samples after ``t_out`` (2^63 to 2^63 + 127 at 64 bits)
passes the lead check in the time order and still reads as before ``t_out``.
From 2^9 + 88 on (2^9 + 22 at one lane) the head check also finds it due at
once, so ``hk_seq`` moves it to staging right away, where it waits half a
wrap until its sample comes round and is applied there. That follows the
rules of the specification, but the invariants above do not hold for such a
command. At 64 bits these times are more than a century ahead.

Results
-------

Run times are wall-clock on the shared build machine under heavy load, and
an earlier run of the same detector tasks took up to 64 s. The queue tasks
were run alone on commit ``b24f672``, two at a time, while four unit layouts
shared the 8 cores. The reference that the flush count of every command
until the lane port needs (the times of the commands past the queue) made
them two to five times slower, and the queue covers most, since
``cover_lanes4`` took 14 s of CPU time before. The CPU time that sby reports
is given as well, because the wall-clock time grows with the load. An
earlier run of all seven tasks in a fresh clone without ``HOME``, at a load
average of about 20 and before the last change to the assumption on command
times, took 12 minutes. The queue covers run at four lanes only, because at
one lane the lead of 128 samples alone takes 128 cycles.

.. list-table::
   :header-rows: 1
   :widths: 24 24 30 22

   * - task
     - engine
     - result
     - run time
   * - ``prove_lanes4`` (detector)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 6 steps)
     - 20 s
   * - ``prove_lanes1`` (detector)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 6 steps)
     - 26 s
   * - ``cover_lanes4`` (detector)
     - smtbmc yices
     - 10 of 10 covers reached by step 5
     - 10 s
   * - ``cover_lanes1`` (detector)
     - smtbmc yices
     - 10 of 10 covers reached by step 5
     - 11 s
   * - ``prove_lanes4`` (queue)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 4 steps)
     - 313 s (314 s CPU)
   * - ``prove_lanes1`` (queue)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 4 steps)
     - 303 s (303 s CPU)
   * - ``cover_lanes4`` (queue)
     - smtbmc yices
     - 11 of 11 covers reached by step 35
     - 378 s (376 s CPU)
   * - ``prove_band_b`` (queue)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 4 steps)
     - 116 s (117 s CPU)
   * - ``cover_band_b`` (queue)
     - smtbmc yices
     - 10 of 10 covers reached by step 24
     - 358 s (356 s CPU)

ABC PDR did not decide the detector proofs. We ran it on an earlier form of
the four-lane task with the same eight assertions and stopped it after eight
minutes, when five assertions were proved and three had timed out in every
pass. The detector tasks therefore use word-level k-induction with Bitwuzla.

The queue had only a bounded check before, because ABC PDR on a harness
without helper invariants ran for 40 minutes without a result. With the
invariants above, k-induction closes at 4 steps. At 2 steps it fails on the
push outcome, because the registered pre-compares of the push are then not
tied to the fields of the cycle before. 3 steps ran over five minutes without
a result, and Yices and Boolector took over five minutes at 4 steps, where
Bitwuzla finishes. The covers show that the proof is not empty. Among them
are a command accepted with a time numerically below ``t_out`` (its time
wrapped), a watched command applied after the wrap of ``t_out``, a full
queue, a swap rejected at the command stage and one reported done, and a
load that flushes two or more commands. The band B covers leave out the two
swap covers, because that queue takes no swaps, and add a push of a type it
refuses.

The band B task fails on a copy of ``hk_seq`` whose type check ignores
``SEQ_TYPES``. The induction step then fails ``a_push_outcome`` and
``a_untaken_refused`` after 5 s, so ``make formal`` fails on it. The band B
unit test ``seq_band_b_random_1`` stops on the same copy in its 56th cycle.

We checked that the detector proofs can fail. A copy of ``hk_stab`` whose
oscillator compare was changed from ``>`` to ``>=`` fails
``a_restart_after_flag``, ``a_restart_source`` and ``a_masked_ignored`` at
one lane, and the counterexample holds an entry of
exactly 2^57 split as ``(0x3200000000000000, 0x1000000000000000)``. A copy
whose upper state compare tests ``S >= THR`` instead of ``S > THR`` fails the
same three at four lanes.

The queue proof fails on a copy of ``hk_seq`` whose head check compares
``queue_time[0] < seq_pop_limit`` unsigned, as before the time order. A
bounded run of the same harness finds a trace of nine cycles from reset. A
load sets ``t_out`` to 660, a command for ``T = 55`` (415 samples ahead
after the wrap) is accepted, and the copy moves it out of the queue at once,
so ``a_level_ref`` fails. The same copy fails the induction, so ``make formal``
fails on it.

Running the proofs
------------------

``make formal`` runs every task above through ``dv/scripts/formal.py``, two at
a time and the longest first. Each task gets its own work folder under
``$(BUILD)/formal`` (``build/formal/seq_prove_band_b`` and so on), so two runs with
different build folders never share one. The script sets a memory limit of
9 GB for Yosys and the solvers, and it fails when a tool is missing, when a
task does not end with ``DONE (PASS, rc=0)`` (a failed, undecided or broken
proof), or when a task runs past its time limit of 30 minutes, whose solvers
it then ends as well. It prints one line per task with its result, its
wall-clock time and the CPU time that sby reports. Single tasks can be named, for
example:

::

    python3 dv/scripts/formal.py --build build seq:prove_band_b stab:cover_lanes1

CI runs ``make formal`` beside the other phases.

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

The checker ``hk_seq_sva`` runs in the sequencer unit tests and in every
TX4 and OSC1 top-level test, at the full queue depth and time width. It
keeps its own reference of the last accepted times and of the queue, and
carries ``a_push_outcome``, ``a_level_ref``, ``a_level_bound``,
``a_flush_count``, ``a_pending`` and ``a_taps_quiet_in_restart`` as concurrent
properties of the same names. For ``a_flush_count`` it keeps a list per type
of the accepted commands whose sample has not reached the lane port, and in
a restart cycle it expects their number, plus a push accepted in that cycle,
less a swap refused in it. Instead of one watched command it keeps a list
of owed commands per type, and ``a_rt_tap`` to ``a_swap_done`` with
``a_not_overdue`` state that every tap belongs to the first owed command of
its type and lands on its sample, and that no owed command passes its
sample. The arguments are compared in the unit tests' scoreboard, not in the
checker. ``a_untaken_refused``, ``a_untaken_never_staged`` and
``a_untaken_quiet`` are concurrent properties of the checker as well, with
``a_untaken_not_queued`` for every queue entry, and they run in the band B
unit tests (``seq_band_b_*``). The helper invariants exist only in the formal
harness.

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

The queue proof runs with a depth of 4 and a 10-bit time word, not at the
sizes of the builds (32 entries and 64 bits). The time width enters the
invariants only through the range of the time order. The depth enters
through the bound on entry i, which lets each entry wait one cycle for every
entry ahead of it. At a depth of 32 that bound would allow a head past its
command stage, and a proof there would need the sharper argument that at
most five commands fall in any 64 samples, so the full depth rests on the
simulation tests. The proof does not place ``hk_time``, whose timebase the
harness replaces, nor the screen of ``hk_osc`` in front of the OSC1
sequencer. It leaves out command times 2^(w-1) to 2^(w-1) + 127 samples
after ``t_out`` for a w-bit time word, as described above. The band B task proves one
queue at band B's type set. That the two queues of TX4D never delay or
refuse each other rests on their being two instances with their own state,
and is left to the TX4D top-level tests.
