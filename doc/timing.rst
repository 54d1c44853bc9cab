Synthesis and timing
====================

The block is synthesized with the OpenROAD flow scripts for the ASAP7 platform
and timed with OpenSTA at 600 MHz (a period of 1667 ps). Setup is checked at
the slow corner (WC, the SS libraries) and hold at the fast corner (BC, the FF
libraries), both with the RVT cells. The target is no negative slack at
either corner. The sample memory is the ``fakeregfile_128x64`` macro, which
``hk_ram_1r1w`` places when ``HK_ASAP7`` is defined.

The whole builds and the loop slice are taken through synthesis only. Their
netlists have the buffers that ABC inserts for fanout, but no placement,
wires or clock tree, so those figures are an early view of the logic depth
and not a signoff. The small units are also laid out (section "Layout"), and
the netlist of ``hk_tx4`` is simulated (section "Netlist simulation").

Flow
----

``syn/run_flow.sh`` runs the flow for one design up to a flow target and then
times the Yosys netlist with ``syn/timing.tcl``. The settings are in
``syn/config.mk`` and the constraints in ``syn/constraint.sdc``. Every design
has its own work folder ``build/syn/<design>``, and the report is
``build/syn/<design>/timing.rpt``.

.. list-table::
   :header-rows: 1

   * - command
     - design
     - sources
   * - ``make timing-loop``
     - ``hk_loop_slice``
     - ``syn/hk_loop_slice.v`` with ``hk_loop`` (``hk_lf``, ``hk_qz``, ``hk_stab``)
   * - ``make timing-loop-closure``
     - ``hk_loop_closure``
     - ``syn/hk_loop_closure.f``, the loop closure at one resonator (section "Layout")
   * - ``make synth``
     - ``hk_tx4``
     - ``rtl/hk_tx4.f``
   * - ``make synth-osc1``
     - ``hk_osc1``
     - ``rtl/hk_osc1.f``
   * - ``syn/run_flow.sh hk_reg synth FILE...``
     - any unit
     - the unit's files, given as absolute paths

A few settings differ from the platform defaults:

* Yosys reads the RTL through slang (``SYNTH_HDL_FRONTEND = slang``).
* ``SYNTH_ARGS = -noabc`` skips the ABC pass inside ``synth``, which maps
  wide adds to ripple chains. The flow's own timing-driven ABC run with the
  clock period still maps the logic, and ``ADDER_MAP_FILE`` is empty.
* ``CORNER = WC`` makes synthesis map to the SS libraries.
* The flow refuses memories of more than 4,096 bits. Every array in the
  RTL is below that, and the sample memory is the macro.
* ``NUM_CORES`` defaults to 4. ``TMPDIR`` points into the work folder,
  because Yosys and ABC write their temporary netlists there.

Restart loads
~~~~~~~~~~~~~

``make restart-loads`` counts the loads of the restart copies and the
synchronous clears of every unit in the generic Yosys netlist, without the
flow. ``syn/restart_loads.py`` reads one unit at a time with the file list of
the build that holds it (``hk_osc`` and ``hk_lf_slot`` from OSC1, the others
from ``hk_tx4``) at its default parameters, and keeps every ``hk_copy_reg``
instance as its own module, as the flow does. The loads of a copy are the cell
inputs its output drives after the first ``opt`` of the coarse script, with a
multiplexer select counted once per data bit. These are the figures of the
"Restart copies" table in the Unit ports document.

Every flop has an asynchronous reset, and a Yosys flop cell cannot have both
kinds of reset. After the coarse script we therefore tie ``rst_n`` high and let
``opt_dff`` turn the synchronous clears into ``$sdff`` cells. The script counts
those flop bits and the ones whose reset comes from a restart copy, directly or
through one gate. It prints a table per unit and a summary with the generic
cell count, and it fails when a unit cannot be read. The work files are in
``build/restart/<unit>``.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 1667 ps, ideal (no clock tree yet)
   * - input delay, every input but ``clk``
     - 500 ps max (30 %), 83 ps min (5 %)
   * - output delay, every output
     - 500 ps max (30 %), 83 ps min (5 %)
   * - recovery and removal
     - not checked before placement

Note that ``rst_n`` keeps the data budget, because in ``hk_tx4`` it only
drives the reset synchronizer. The synchronized reset reaches every register
of the block, and that net has no buffer tree until placement. We therefore
switch off the recovery and removal checks in ``syn/timing.tcl`` and time the
data pins only. They come back once the reset tree is built.

Timing is reported in four path groups: ``reg2reg``, ``in2reg``, ``reg2out``
and ``in2out``. Each run also lists the worst setup path into each unit
(``u_seq``, ``u_qz`` and so on, with ``hk_lf`` split into ``u_lf.u_core``,
``u_lf.u_xterm`` and its other sections), and the loop slice adds the named
loop paths of ``syn/paths_hk_loop_slice.tcl``. A whole build (``hk_tx4`` or
``hk_osc1``) gets a second summary and unit list with the cell that drives
the synchronized reset ``core_rst_n`` left out of timing, and the report
fails if that cell is not found. The paths script stops with an error
when one of its register groups is missing from the netlist, so a renamed
register cannot drop a loop path from the report unnoticed.

Results
-------

Figures are in ps as reported by OpenSTA, with the synthesized netlist, an
ideal clock and no wire load. A dash means the group has no path.

Register block (hk_reg)
~~~~~~~~~~~~~~~~~~~~~~~

This run was made with ``syn/run_flow.sh hk_reg synth`` and the files
``rtl/hk_reg.v``, ``rtl/hk_reg_bank.v`` and ``rtl/hk_reg_cnt.v``, with the
read data registered and the observation registers in place. It has 10,891
cells and 1,468 um2, of which 1,660 are flip-flops (629 um2).

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - hold slack, BC
     - worst setup path
   * - ``reg2reg``
     - 867.0
     - 40.8
     - ``u_cnt.g_cnt[9].count_q[0]`` to ``count_q[16]``, the 32-bit counter increment
   * - ``in2reg``
     - 480.6
     - 79.1
     - ``ing_underflow`` to ``u_cnt.g_cnt[9].count_q[16]``
   * - ``reg2out``
     - 685.8
     - 116.8
     - ``active_q`` to ``reg_obs_start[0]``
   * - ``in2out``
     - 149.5
     - 175.7
     - ``paddr[4]`` through the address decode to ``reg_obs_start[0]``

Registering the read data removed the old tight path, the combinational read
from ``paddr`` to ``prdata`` (+82.4 ps in the first run, 9,515 cells). The
tightest path is now the decode of the observation start, which goes on into
``hk_obs`` and is taken up in the next part.

Observation path and register block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``hk_tx4`` the start of a measurement is decoded by ``hk_reg`` from the APB
write in its access cycle, passes into ``hk_obs``, and ``obs_end`` returns to
the status and interrupt flops of ``hk_reg`` in the same cycle. The unit runs
below were made with
``NUM_CORES=2 syn/run_flow.sh hk_obs synth`` and the files ``rtl/hk_obs*.v``.

Before the change, the start loaded the running setup, the LO and the cycle
count of its channel directly. ABC fanned it out through about ten levels of
BUFx2 at 50 to 70 ps each, and the gate that holds ``obs_end`` low in a start
cycle sat behind that tree. The in2out path from ``reg_obs_start[0]`` to
``obs_end[0]`` missed by 51.4 ps in the unit alone, and at the top it would run
from the APB pins through ``hk_reg``, the tree and back into ``hk_reg``.

Now each channel registers the start and a copy of the setup ports, and loads
all of its wide state from those copies one cycle later. Because no APB write
can change a setup register in cycle a + 1, the copy holds exactly the setup
of cycle a. The LO phases are loaded with the phase of the first sample and
the count with a span one lower, so ``s0``, e and every port keep their
timing. The start port now drives only the status flops, the start flop and
the ``obs_end`` gate. ``POWER`` is taken from one of two result registers,
so the start does not gate the 64 enables of the result either.

.. list-table::
   :header-rows: 1

   * - group
     - setup slack before, WC
     - setup slack after, WC
     - hold slack after, BC
     - worst setup path after
   * - ``reg2reg``
     - 258.6
     - 96.9
     - 30.8
     - ``u_power.square_q[4]`` to ``u_power.term[46]``, the 47-bit sum of the two squares
   * - ``in2reg``
     - 65.9
     - 849.2
     - 73.4
     - ``time_restart`` to a result register
   * - ``reg2out``
     - 763.7
     - 508.8
     - 136.8
     - ``count[0]`` to ``obs_end[0]``
   * - ``in2out``
     - -51.4
     - 547.9
     - 185.6
     - ``time_restart`` to ``obs_end[0]``

The netlist has 96,202 top-level cells after the change (96,646 before). The
new worst reg2reg path is in ``hk_obs_power``, whose logic did not change, and
ABC built that 47-bit adder as a chain of MAJ cells in this run. The report
before the change lists only its worst path (to ``u_power.sum_high[31]``), so
the earlier slack of the adder is not known. The reg2out path is the zero test
of ``count``, which ABC built as a chain of eight AND gates in this run.
``hk_reg`` did not change and was not run again, so its figures above still
apply.

Since then the two CIC decimators of a channel share one valid and
first-sample control, and the unit was synthesized again with the same
command on that RTL. It has 96,979 cells and 12,835 um2.

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - hold slack, BC
     - worst setup path
   * - ``reg2reg``
     - 144.4
     - 30.8
     - ``u_power.hl_i[0]`` to ``u_power.square_i[45]``, the squarer
   * - ``in2reg``
     - 820.4
     - 73.4
     - ``time_restart`` to a result register
   * - ``reg2out``
     - 705.7
     - 136.8
     - ``count[2]`` to ``obs_end[1]``
   * - ``in2out``
     - 507.6
     - 198.2
     - ``time_restart`` to ``obs_end[0]``

The path through ``hk_reg`` and ``hk_obs`` at the top is part of the
whole-block run below.

Loop slice (hk_loop_slice)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice is ``hk_loop`` (``hk_lf``, ``hk_qz`` and ``hk_stab``) behind one
register on every input. In ``hk_tx4`` those inputs come from flops of
``hk_nco``, ``hk_time``, ``hk_seq`` and ``hk_reg`` (``time_phase`` is
``time_out[2]``), so with the input registers the in2reg group only holds the
port budget and every loop path starts at a flop, as it does in the block.

ABC with the flow's speed script does not finish on the flat slice of about
800,000 generic gates (one attempt ran 67 minutes), so the slice is always
synthesized with ``SYNTH_HIERARCHICAL=1``, which maps every module on its own.

How the loop paths are built
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first hierarchical run missed the clock by about a nanosecond. Every
change below keeps the loop bit-exact, and the loop and loop-core tests
(``run-loop_*``, ``run-lf_core_*``) were run and passed after each of them.

* Restart control. The tree masks of the next cycle (which state products,
  x-term words and decision rows are dropped) are computed from the segment
  registers one cycle ahead and registered together with the constants and
  the block parity. A dropped state product has its radix-4 digits cleared
  in that register rather than its state word masked, so the resolved state
  goes straight into the row multiplexers.
* Overload restart. The flag of ``hk_stab`` arrives at the start of the tree
  cycle, too late to be folded into the masks. It selects the restart base
  values (x, dither and the own-block x terms, one 3:2 level) at the base
  register and clears the chain state together with the load, so its fanout
  stays out of the trees.
* Stage A. ``hk_stab`` compares the carry-save state pair with the threshold
  directly. ``S > THR`` is the sign of ``sum + carry + ~THR`` and
  ``S < -THR`` the sign of ``sum + carry + THR``, each a 3:2 level and the
  carry tree of ``hk_qz_sign``, both modulo 2^26. One of them can wrap only
  when the other already flags, provided that THR is below 2^24, which the
  threshold rule guarantees (at most 2^23) and the checker ``a_thr_range``
  asserts.
* Stage B. The chain state pair is written every cycle, because only the
  value after an even tree block is read and a write enable is one more mux
  on the stage B path.
* Decision words. The word of the block at D = 2 is the sum of a pair word of
  lanes 0 and 1 and one of lanes 2 and 3, each ``a + b`` or ``a - b`` of the
  masked constants. The four pair words per tree are registered a cycle
  ahead, and since the sixteen sign patterns come in negated pairs only the
  eight with y_3 = -1 are formed, each with one adder. The late y_3 picks
  ``w`` or ``~w`` in the last mux level and puts the +1 into the free low bit
  of the carry word.
* x terms. The products at D = 6 are carry-save pairs built from the radix-4
  digits of x, the sums at D = 5 stay carry-save, and D = 4 resolves them
  with the rounding constant, so no x-term stage holds a multiplier and an
  adder in series.
* Resolved state copies. Stage A loads the resolved state into a register
  inside every product of every tree (``hk_lf_prod``) instead of one register
  in ``hk_lf_core`` that all twelve trees read. The hierarchical synthesis
  keeps ``hk_lf_prod`` as a module of its own, so each copy drives only the
  row multiplexers of its product, and ABC buffers that net. A tree reads each
  state word in one product only, so the 72 copies hold 1,872 flops, as many
  as one copy per tree would (the single register had 208). The load enable
  and the clear still come from one flop each, but they end at flop enables
  and have most of the cycle. A plain copy per tree in ``hk_lf_core`` would
  not work, because Yosys merges flops with the same inputs within a module,
  ``keep`` attribute or not.
* Base word of 29 bits. The base trees, the candidate offsets and the
  quantizer's candidate sums grew by one bit with the wider base word of the
  specification. ``hk_qz_sign`` already pads its carry tree to 32 bits, so it
  keeps its five levels, and a rounded x sum is sign-extended into the base
  word rather than carried wider through the x-term section.

Results
^^^^^^^

Three runs of ``SYNTH_HIERARCHICAL=1 NUM_CORES=4 make timing-loop`` are
compared, all before placement.

.. list-table::
   :header-rows: 1

   * - run
     - RTL
     - what it holds
   * - baseline
     - commit ``006993e``
     - the loop before the changes above (20-bit x)
   * - attempt 1
     - commit ``dd8ec34``
     - every change above except the resolved state copies and the 29-bit base word
   * - attempt 2
     - commit ``5fe9879``
     - every change above

The baseline figures equal those of the first hierarchical run, which was
made with the 18-bit x, on every loop path. The named loop paths of attempt 1
were taken with the paths script in a separate OpenSTA run on its netlist,
because the flow's report stopped when the chain state flops took the name of
their output port (``lf_state_sum``). In attempt 2 some copies of the
resolved state took the name of a net they drive, so the paths script now
finds them by instance, and the named paths and the per-section rows below
come from OpenSTA run with the current ``syn/timing.tcl`` on the netlist of
the flow.

The slice meets 600 MHz at the slow corner in attempt 2, with 134.5 ps of
setup slack before placement. The worst path is now inside the x-term
section (``ag_carry_d4`` to ``xt_st_d3``), and the loop paths have 182.6 ps or
more. Stage B into the base register went from -128.8 ps to +193.9 ps,
because the INVx1 that fanned each resolved state bit out into twelve trees
is gone.

Path groups in ps (setup at WC, hold at BC):

.. list-table::
   :header-rows: 1

   * - group
     - setup, baseline
     - setup, attempt 1
     - setup, attempt 2
     - hold, attempt 2
   * - reg2reg
     - -1054.4
     - -128.8
     - 134.5
     - 30.8
   * - in2reg
     - -578.6
     - 1136.9
     - 1136.9
     - 73.4
   * - reg2out
     - 1057.7
     - 1068.7
     - 1057.5
     - 121.8
   * - in2out
     - no path
     - no path
     - no path
     - no path

The hold figures of the baseline and attempt 1 were the same as those of
attempt 2. The in2reg group holds only the input registers of the slice.

Named loop paths and the worst path into each section, setup slack at WC in
ps. In the baseline RTL the mask registers did not exist, so its restart
control row ends at the registered digits and negation ones.

.. list-table::
   :header-rows: 1

   * - path
     - baseline
     - attempt 1
     - attempt 2
   * - quantizer loop, base register to base register
     - 344.3
     - 409.0
     - 417.5
   * - quantizer loop, base register to chain state register
     - 336.5
     - 406.9
     - 346.2
   * - stage A, chain state register to flag register
     - -103.7
     - 682.4
     - 753.8
   * - stage A, chain state register to resolved state register
     - 278.5
     - 507.7
     - 418.1
   * - stage B, resolved state register to chain state register
     - -5.7
     - -97.0
     - 253.9
   * - stage B, resolved state register to base register
     - 139.8
     - -128.8
     - 193.9
   * - base test, base register to flag register
     - 1013.9
     - 931.6
     - 904.0
   * - restart control, segment registers to the registered masks and digits
     - 317.3
     - 363.4
     - 354.9
   * - restart control, segment and mask registers to base and state registers
     - -1054.4
     - 213.5
     - 182.6
   * - overload restart, flag register to base and state registers
     - -999.6
     - 1274.1
     - 1248.3
   * - worst into ``u_lf.u_core``
     - -1054.4
     - -128.8
     - 182.6
   * - worst into ``u_lf.u_xterm`` (x-term section)
     - -629.9
     - 243.7
     - 134.5
   * - worst into ``u_lf.u_cset``
     - 695.7
     - 699.6
     - 715.5
   * - worst into ``u_lf.u_seg``
     - not taken
     - 1418.0
     - 1368.3
   * - worst into ``u_qz``
     - 786.7
     - 871.8
     - 879.3
   * - worst into ``u_stab``
     - -103.7
     - 682.4
     - 700.4

Note that the overload restart and the x-term multipliers also missed by
1.0 ns and 0.63 ns in the baseline. Its report listed only the worst path of
each group, which hid them behind the restart control path.

Cells and area per module of the hierarchical netlist (``synth_stat.txt`` of
the same target). A group sums every instance of its module.

.. list-table::
   :header-rows: 1

   * - module
     - cells, baseline
     - cells, attempt 1
     - cells, attempt 2
     - area (um2), baseline
     - area (um2), attempt 2
   * - x-term section (``hk_lf_xterm`` with its compressors)
     - 292,733
     - 320,370
     - 319,662
     - 36,338
     - 42,428
   * - ``hk_lf_core``, local
     - 144,688
     - 79,735
     - 78,499
     - 16,982
     - 9,834
   * - base-tree compressors (4)
     - 66,244
     - 66,744
     - 68,964
     - 9,632
     - 9,988
   * - state-tree compressors (8)
     - 73,896
     - 74,268
     - 74,118
     - 10,870
     - 10,925
   * - product rows (``hk_lf_prod``, 72)
     - 84,056
     - 84,056
     - 81,144
     - 9,145
     - 9,490
   * - ``hk_lf_cset``, local
     - 47,909
     - 47,909
     - 48,474
     - 7,246
     - 7,199
   * - expansion engine
     - 31,522
     - 31,964
     - 34,899
     - 4,215
     - 4,550
   * - ``hk_qz``, ``hk_qz_dither``, ``hk_stab``, top level
     - 6,067
     - 8,953
     - 9,201
     - 713
     - 1,158
   * - **slice**
     - 747,115
     - 713,999
     - 714,961
     - 95,141
     - 95,572

The local logic of ``hk_lf_core`` fell from 144,688 to 78,499 cells, mostly
because the 192 decision words, each a compressor and an adder, became 96
adders in the tree cycle and 48 pair adders a cycle ahead. The x-term section
grew by about 6,100 um2, because its products and sums are registered as
carry-save pairs (14,088 flops instead of 8,516). It is 44 % of the area of
the slice, so it is where further area has to come from. The copies of the
resolved state added 1,664 flops to the products, which the rest of the
slice made up for. Storing the radix-4 digits of F and R with the constant
sets was not done. It adds 12 bits to each of the 256 F and R words of the
two sets (3,072 flops) to save 96 recoders, which by our estimate take less
area than that.

The slice is still about three times the estimate of 250,000 cells in the
design review (row R10), so that budget is missed.

Whole block (hk_tx4)
~~~~~~~~~~~~~~~~~~~~

``SYNTH_HIERARCHICAL=1 NUM_CORES=3 make synth`` was run on the RTL of commit
``77028a0``, which holds the loop of attempt 2. The netlist has 1,000,183
cells and 132,074 um2 before placement. The path groups are taken twice,
first as they are and then with the cell that drives the synchronized reset
``core_rst_n`` left out of timing (the second summary of ``syn/timing.tcl``).

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - setup slack without the reset net, WC
     - hold slack, BC
   * - ``reg2reg``
     - -330,627.5
     - -621.6
     - 2.4
   * - ``in2reg``
     - -5,071.5
     - -92.6
     - 73.4
   * - ``reg2out``
     - -334,474.0
     - 259.4
     - 121.8
   * - ``in2out``
     - -5,058.8
     - 221.9
     - 193.6

``core_rst_n`` leaves the reset synchronizer through one INVx1 that drives
58,873 loads, because no buffer tree is built before placement. Its slew is
then about 585 ns, and every path group runs through it, the in2out path
from ``psel`` to ``pready`` included. Those figures say nothing about the
logic, so the rest of this section uses the second summary. The worst path
into each unit is then:

.. list-table::
   :header-rows: 1

   * - unit
     - worst setup slack, WC
     - path
   * - ``u_nco``
     - -621.6
     - ``time_restart`` through ``hk_seq`` into the mixer of lane 1
   * - ``u_reg``
     - -92.6
     - ``paddr`` through the decode into a 32-bit counter
   * - ``u_lf.u_core``
     - -34.3
     - ``time_restart`` to the registered masks
   * - ``u_lf.u_xterm``
     - 229.2
     - x-term products
   * - ``u_seq``
     - 326.3
     - ``paddr`` to the next command time
   * - ``u_int``
     - 426.2
     - polyphase stage
   * - ``u_obs``
     - 494.6
     - ``paddr`` to the result select
   * - ``u_qz``
     - 520.5
     - ``time_restart`` to the dither register
   * - ``u_stab``
     - 622.7
     - stage A
   * - ``u_lf.u_cset``
     - 707.2
     - expansion engine
   * - ``u_out``
     - 722.1
     - ``time_restart`` to the lane register
   * - ``u_ing``
     - 858.2
     - ``s_axis_tvalid`` to the head pointer
   * - ``u_lf.u_seg``
     - 878.5
     - ``time_restart`` to the swap register
   * - ``u_time``
     - 1,136.9
     - ``sync_in`` to its sample flop

The worst path is a real one. ``time_restart`` of ``hk_time`` reaches about
130 loads through one BUFx2 (270 ps), passes buffers and a gate in ``hk_seq``, and goes on
through the control of ``hk_nco`` into the multiplier of the mixer in the same
cycle. Buffering after placement takes some of the fanout delay away but not
the logic, so ``hk_seq`` and ``hk_nco`` need a registered copy of the restart
on that path. The APB path into ``hk_reg``'s counters misses by 92.6 ps
against the 500 ps input budget. The loop's own paths into ``u_lf.u_core``
now start only at ``time_restart``, which the same buffering serves.

An earlier run on the RTL of commit ``3f65a19`` (loop of attempt 1) had
980,955 cells and the same reset net. Its worst path into ``u_lf.u_core``
was stage B at -130.3 ps, which the copies of the resolved state removed.

OSC1 build (hk_osc1)
~~~~~~~~~~~~~~~~~~~~

``SYNTH_HIERARCHICAL=1 NUM_CORES=2 make synth-osc1`` was run on the RTL of
commit ``28342cb``. An earlier attempt on older RTL was stopped by the kernel
when Yosys reached 20.7 GB in its techmap pass, because the slot core and the
slot engine picked words out of the six constant sets with computed
part-selects, which Yosys expands into full barrel shifters. They now choose
the set with one multiplexer and the words with constant part-selects, with
the same function.

The netlist has 661,335 cells and 87,963 um2 before placement. The slot core
(``hk_lf_slot`` with its trees) takes 46,974 um2 and the six constant sets of
``hk_lf_cset`` with the slot engine about 24,800 um2. As in TX4, the
synchronized reset is one unbuffered net, and the second summary leaves its
driver out of timing.

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - setup slack without the reset net, WC
     - hold slack, BC
   * - ``reg2reg``
     - -284,515.6
     - -141.2
     - 30.8
   * - ``in2reg``
     - -1,914.5
     - -242.4
     - 73.4
   * - ``reg2out``
     - -287,831.7
     - 601.5
     - 121.8
   * - ``in2out``
     - -4,423.3
     - 153.2
     - 193.6

Without the reset net two units miss. In ``u_lf.u_slot`` the path from the
slot state in the tree register to the partial base register misses by
141.2 ps, so the slot core's tree cycle needs the same work as the four-lane
trees had. In ``u_reg`` the APB decode into a counter misses by 242.4 ps, the
same path as in TX4. Every other unit meets: ``u_obs`` +507.7, ``u_osc``
+483.2, ``u_lf.u_cset`` +586.1, ``u_stab`` +546.0, ``u_seq`` +207.8, ``u_qz``
+791.5, ``u_out`` +856.9 and ``u_time`` +1,072.8 ps.

Slot core tree cycle
^^^^^^^^^^^^^^^^^^^^

In an even round the slot core computes S(r+2), base(r+2) and the partial
base(r+3) in one cycle from the state that was resolved in the cycle before.
With N = 1 that cycle has no room for a pipeline stage, so the fix had to be
structural. The miss was traced with a unit synthesis of the slot core
(``hk_lf_slot`` with ``hk_lf_slot_ctl``, ``hk_lf_slot_sel``,
``hk_lf_slot_prod``, ``hk_lf_slot_tree`` and ``hk_lf_csa``), which needs no
wrapper or parameters::

   SYNTH_HIERARCHICAL=1 NUM_CORES=2 syn/run_flow.sh hk_lf_slot synth \
       $(realpath rtl/hk_lf_slot*.v rtl/hk_lf_csa.v)

On the RTL of the build above the unit misses reg2reg by 180.4 ps (hold
+32.6 ps at BC). The worst path runs from ``tree_state[25]`` to
``lf_state_sum[172]`` in loop row 6. Its first cell is an INVx1 that drives
42 loads of the products in the trees and takes 234.9 ps, and the rest is the
row multiplexer and the compressor levels of the tree. The in2reg group
misses by 508.6 ps from ``osc_slot[0]`` to ``lf_base_sum[21]``, through the
load-cycle slot decode into the held partial base. In the unit every input
carries the 500 ps port budget, while in OSC1 ``osc_slot`` comes from a flop
of ``hk_osc``.

Path groups of the unit in ps (setup at WC, hold at BC), before and after the
change below:

.. list-table::
   :header-rows: 1

   * - group
     - setup, before
     - hold, before
     - setup, after
     - hold, after
   * - ``reg2reg``
     - -180.4
     - 32.6
     - -130.3
     - 32.6
   * - ``in2reg``
     - -508.6
     - 73.4
     - -550.5
     - 73.4
   * - ``reg2out``
     - 293.1
     - 121.8
     - 413.0
     - 121.8
   * - ``in2out``
     - no path
     - no path
     - no path
     - no path

Two changes were made, and both keep every register of the core bit-exact:

* State copies. One tree register in ``hk_lf_slot`` held the state of the
  sample in the tree, and each of its bits drove the products of every tree
  that reads it (up to twelve). Every product now loads its own copy of the
  state word it reads, as ``hk_lf_prod`` does in the four-lane core. The
  register loads the bypassed resolved state in even rounds, so each bit of
  the state net ends at no more than twelve flops and has a whole cycle. ``hk_lf_slot_prod`` carries a
  ``keep_hierarchy`` attribute, because a flattened product would have its
  copy merged with the others into one register again.
* Slot selects. The decision history (``y_1``, ``y_2``) and the held partial
  base of an odd round were picked with ``ctl_slot_d3``, which in a load
  cycle is decoded from ``osc_slot`` in the tree cycle itself. They now use
  one-hot selects (``tree_slot_hot``, ``tree_odd_hot``) registered from
  ``ctl_slot_d4`` and ``ctl_even_d4``. The two differ only in the load cycle,
  and that cycle restarts the sample in the tree and writes no partial base,
  so no register gets another value. The checker ``a_tree_selects`` asserts
  that they match in every other cycle.

The copies hold 2,284 flops where the tree register had 332, because Yosys
removes the bits of a copy that none of its rows reads. With them and the six
select flops the core has 8,526 flops instead of 6,568, and its area grows
from 47,077 um2 to 47,700 um2 (360,654 and 357,243 cells).

After the change the unit still missed reg2reg, by 130.3 ps (hold +32.6 ps),
on another path. The 80 copies loaded on ``ctl_even_d4``, and as a net that
leaves its module it was not buffered. One INVx1 drove its 141 loads in
509.4 ps, and the path ran from ``load_cycle`` in ``u_ctl`` through that net
and ``ctl_keep_d4`` into ``sel_f_fixed`` of ``u_sel``. The in2reg group missed
by 550.5 ps from ``osc_slot[0]`` through the same net into ``sel_f_fixed``.

The copies now load on ``ctl_copy_d4``, a flop in ``hk_lf_slot_ctl`` that is
loaded with the inverse of the next ``odd_q`` value at the select stage. It
drives the 80 products straight from a flop and never sees the load-cycle
multiplexer. ``ctl_even_d4`` is left with the three tree select flops and the
keep and init terms of the select stage, so the synthesis can buffer it again.

Outside the load cycle ``ctl_copy_d4`` equals ``ctl_even_d4``. In a load cycle
``ctl_even_d4`` is decoded from ``osc_slot`` and ``osc_round_odd`` and the two
can differ, but the copy is not read in the next cycle:

* A copy is read only through nonzero digits, and ``hk_lf_slot_sel`` clears
  every state digit of a sample without ``ctl_keep_d4``. Such a sample gets
  zero rows whatever its copies hold.
* A sample with ``ctl_keep_d4`` in a load cycle is of another slot than the
  sample in the tree (the same slot would see the restart of the load cycle
  as its previous round). Every slot is pending after a load, so that sample
  restarts in the tree and the tree results are replaced at the registers.

A copy that loaded where the old enable would not have is loaded again
before it is read, because only a kept sample reads the copies and such a
sample either loads them or restarts. So every register of the core outside
the copies keeps its value in every cycle. The checker asserts the three facts as
``a_copy_load`` (equal enables outside the load cycle), ``a_copy_kept`` (a
kept sample without a load restarts in the next cycle) and ``a_copy_unread``
(zero digits behind a sample without ``ctl_keep_d4``). For example,
``loop1_random_slots_1`` runs into the second case once and ``loop1_load``
into a load cycle with differing enables once. With the load-cycle term of
``ctl_copy_d4`` removed, ``a_copy_load`` fails in ``loop1_load``,
``loop1_random_slots_1``, ``loop1_n1`` and ``loop1_n3``.

The unit was synthesized again with this change, with the command above
under ``ulimit -v 12000000``. Path groups in ps (setup at WC, hold at BC),
after the state copies with ``ctl_even_d4`` as their enable (before) and
with ``ctl_copy_d4`` (after):

.. list-table::
   :header-rows: 1

   * - group
     - setup, before
     - hold, before
     - setup, after
     - hold, after
   * - ``reg2reg``
     - -130.3
     - 32.6
     - 47.7
     - 32.6
   * - ``in2reg``
     - -550.5
     - 73.4
     - -219.0
     - 73.4
   * - ``reg2out``
     - 413.0
     - 121.8
     - 301.8
     - 121.8
   * - ``in2out``
     - no path
     - no path
     - no path
     - no path

The reg2reg group now meets. Its worst path is the tree cycle itself, from
``state_copy[25]`` of the partial base product in column 7 (``u_part``)
through the product rows and the compressor levels of ``u_part_tree`` into
``part_sum[27]``. The in2reg group still misses, by 219.0 ps, from
``osc_slot[0]`` through the load-cycle slot decode, ``ctl_keep_d4`` and the
digits of R_0 into ``sel_r0_fixed[4]``. That path starts at the 500 ps port
budget of the unit, while in OSC1 ``osc_slot`` comes from a flop of
``hk_osc``, so it has to be judged in the OSC1 run. The core has 8,527 flops
(one more, the enable flop) and 357,789 cells in 47,813 um2.

The one-lane loop, slot engine and OSC1 top-level tests (``loop1_*``,
``eng1_*``, ``osc1_*`` and ``reg_osc1_top``, 44 tests) pass against the model
with both changes, and the four mutants of the slot core are still killed.

Restart and counter paths
~~~~~~~~~~~~~~~~~~~~~~~~~

The two misses outside the loop in the whole-block runs are cut by a
register each, and every port of the block keeps its timing. The whole-block
figures above are from before this change.

``hk_nco`` used to pick the lane words and gains from the retune and gain taps
in the cycle in which they entered the mixer multipliers and the phase pair
adders. ``hk_seq`` gates those taps with ``time_restart``, so the restart net
with its fanout ran through that selection into the multipliers. ``hk_seq``
now also gives both taps one cycle early (``seq_rt_*_next`` and
``seq_gain_*_next``), and ``hk_nco`` registers them together with the lane
words and gains of the next block. The multipliers and the pair adders start
at those registers. The restart of the tap cycle is not applied to the
registered taps, because in that cycle the command settings are reloaded from
the lane-port copy and the mixer and phase registers are cleared, so a tap has
no effect there either way.

``hk_nco`` also gets its own copy of the restart (``time_restart_nco``), which
takes its clears off the shared net that ``u_lf.u_core`` is timed through.
Yosys merges flops with equal inputs within a module, ``keep`` attribute or
not (we checked this on a small case with the flow's Yosys and the slang
front end), so the copy in ``hk_time`` is stored inverted.

The event counters in ``hk_reg_cnt`` register their clear and increments
before the 32-bit adders, so the APB decode and the flush count end at a flop.
The count register then runs one cycle behind, and the read multiplexer gets
its next value, which is exactly the count the old counter held in the same
cycle. Reads, saturation and the rule that a clear wins over an event in the
same cycle are unchanged.

The units were synthesized on their own with
``NUM_CORES=2 syn/run_flow.sh UNIT synth`` and the files ``rtl/hk_nco*.v``,
``rtl/hk_seq.v``, ``rtl/hk_time.v`` and ``rtl/hk_reg*.v``, once on the RTL of
commit ``a3657f6`` (before) and once with this change (after). Setup slack
at WC in ps:

.. list-table::
   :header-rows: 1

   * - unit
     - group
     - before
     - after
     - worst setup endpoint after
   * - ``hk_nco``
     - reg2reg
     - 78.5
     - 98.0
     - ``g_lane[1].u_mix.qc_err_s5[30]``
   * - ``hk_nco``
     - in2reg
     - -295.0
     - -178.5
     - ``g_lane[2].u_mix.q_lo_s1[22]``
   * - ``hk_nco``
     - reg2out
     - 1,077.8
     - 1,077.8
     - ``nco_x[0]``
   * - ``hk_nco``
     - in2out
     - no path
     - no path
     - no path
   * - ``hk_seq``
     - reg2reg
     - 805.1
     - 871.5
     - ``stage_time[148]``
   * - ``hk_seq``
     - in2reg
     - 377.1
     - 458.6
     - ``seq_next_time[186]``
   * - ``hk_seq``
     - reg2out
     - 417.0
     - 500.5
     - ``seq_flush_inc[3]``
   * - ``hk_seq``
     - in2out
     - 111.4
     - 155.5
     - ``seq_flush_inc[5]``
   * - ``hk_time``
     - reg2reg
     - 1,099.1
     - 1,014.8
     - ``load_ing_lo_s2[31]``
   * - ``hk_time``
     - in2reg
     - 919.0
     - 918.9
     - ``load_out_s1[55]``
   * - ``hk_time``
     - reg2out
     - 654.0
     - 640.8
     - ``time_out_next[53]``
   * - ``hk_time``
     - in2out
     - 462.7
     - 462.7
     - ``time_sync_unarmed``
   * - ``hk_reg``
     - reg2reg
     - 937.4
     - 882.7
     - ``prdata[17]``
   * - ``hk_reg``
     - in2reg
     - 554.9
     - 465.8
     - ``u_bank.g_bank[1].g_word[10].word_q[12]``
   * - ``hk_reg``
     - reg2out
     - 708.9
     - 713.9
     - ``reg_obs_start[0]``
   * - ``hk_reg``
     - in2out
     - 187.6
     - 194.7
     - ``reg_obs_start[0]``

Before the change the worst in2reg path of ``hk_nco`` ran from the lane of
the gain tap (an input port with the 500 ps budget) through the lane
selection into the gain multiplier of a mixer, with about 1.25 ns in the
multiplier alone. In the block that path starts at ``time_restart`` instead
of a port. Now the multipliers and the pair adders start at the registered
lane gains and words, and the ports of the taps end at those registers.
The worst in2reg path of ``hk_nco`` is now the data path from ``int_q`` into the
same multiplier (-178.5 ps), which the unit run charges with the 500 ps input
budget. It was -215.9 ps before and hidden behind the tap path. OpenSTA run
separately on both netlists (``report_checks`` from every register to the
stage 1 registers of the mixers) gives 121.3 ps before and 172.7 ps after,
and every input port other than ``int_i`` and ``int_q`` reaches those
registers with 811.8 ps or more. The reg2reg figure of ``hk_nco`` is stage 5
of the mixer, which did not change.

In ``hk_reg`` the worst path into ``u_cnt`` went from 554.9 ps (``paddr`` into
a count register) to 634.3 ps (``paddr`` into ``clear_q``), and the adders
now have 1,024.0 ps. The new reg2reg path runs from a count register through
the adder and the read multiplexer to the read data register (882.7 ps).
The in2reg group is now set by the bank write decode (465.8 ps, 564.4 ps in
the run before), whose logic did not change, so we take that difference to
come from ABC. It is the next path to watch in the block run, because at the
top the counter path lost about 650 ps against the unit run.

The early taps of ``hk_seq`` are outputs of the staging registers and the
stage compare, and the other ``hk_seq`` and ``hk_time`` paths did not change,
so we take their remaining differences to come from ABC. ``hk_time`` has one flop more
(``restart_nco_n``), which stays a flop of its own in the netlist, and
the ``hk_seq`` netlist grew from 21,869 to 24,126 cells, which we did not
break down.

Whole-block runs after these changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds were synthesized again with the same commands, ``hk_tx4`` on the
RTL of commit ``9a9cac8`` (registered NCO taps and counter inputs, the shared
expansion engine modules) and ``hk_osc1`` on the RTL of commit ``e7e6e2c``
(the same, with the first slot core change). The registered load enable of
the slot core came later and was timed in its unit only, as above. Setup
slack at WC and hold slack at BC in ps, with the reset driver left out of
timing:

.. list-table::
   :header-rows: 1

   * - group
     - ``hk_tx4`` setup
     - ``hk_tx4`` hold
     - ``hk_osc1`` setup
     - ``hk_osc1`` hold
   * - ``reg2reg``
     - -109.2
     - 2.4
     - -152.7
     - 30.8
   * - ``in2reg``
     - 258.2
     - 73.4
     - 78.2
     - 73.4
   * - ``reg2out``
     - 264.3
     - 121.8
     - 621.2
     - 121.8
   * - ``in2out``
     - 277.4
     - 189.9
     - 180.9
     - 193.6

``hk_tx4`` has 988,270 cells and 130,915 um2, ``hk_osc1`` 656,686 cells and
88,200 um2. The NCO path is gone from the list (``u_nco`` +247.7 ps, its
mixer's own stage), and so are the counter paths (``u_reg`` +258.2 ps in TX4
and +78.2 ps in OSC1, both from ``paddr`` into an interrupt status flop).

In TX4 the worst path now runs from ``time_restart`` into the base pair
register of the loop core (-109.2 ps, -34.3 ps to the registered masks in the
run before). The loop core is still on the shared restart net, which one
buffer drives into about 130 loads before placement, so the core needs its
own registered copy of the restart as ``hk_nco`` got. Every other unit meets:
``u_lf.u_xterm`` +291.4, ``u_seq`` +377.6, ``u_ing`` +404.9, ``u_int`` +433.1,
``u_obs`` +507.7, ``u_qz`` +569.6 and ``u_lf.u_cset`` +629.8 ps.

In OSC1 the worst path runs from ``osc_slot`` of ``hk_osc`` through the
load-cycle decode of the slot core into ``sel_f_fixed`` (-152.7 ps), the net
that the second slot core change takes off the state copies. The unit run of
that change still misses on its ``osc_slot`` input, so the whole build needs
another run and probably ``osc_slot`` one cycle earlier from ``hk_osc``.
``u_seq`` +328.6, ``u_osc`` +503.5, ``u_obs`` +507.7 and ``u_lf.u_cset``
+539.0 ps meet.

Runs with the restart copies and the earlier slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit now registers its own copies of a restart that ``hk_time`` gives
one cycle early (``time_restart_early``), through ``hk_copy_reg``. Yosys merges
flops with equal inputs, and identical instances too, so
``syn/keep_copies.tcl`` marks every ``hk_copy_reg`` module keep_hierarchy
through ``SYNTH_CANONICALIZE_TCL``. The slang front end reads each instance as
its own module, so every copy stays a flop of its own. In OSC1, ``hk_osc``
gives the slot and round parity of the next cycle, and the slot core decodes
its selects and load enables from its own registers of them.

``SYNTH_HIERARCHICAL=1 NUM_CORES=3 make synth`` was run on the RTL of commit
``47de401``. The netlist has 996,047 cells and 131,731 um2 before placement.
With the driver of the synchronized reset left out of timing, TX4 meets
600 MHz at the slow corner:

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - hold slack, BC
     - worst setup endpoint
   * - ``reg2reg``
     - 199.5
     - 2.4
     - ``ph_d5[227]`` of the x-term section
   * - ``in2reg``
     - 112.6
     - 73.4
     - ``irq_status_q[4]`` of ``hk_reg``, from ``paddr[9]``
   * - ``reg2out``
     - 406.5
     - 121.8
     - ``s_axis_tready``
   * - ``in2out``
     - 263.9
     - 188.0
     - ``pslverr``

The worst path into each unit: ``u_reg`` +112.6, ``u_lf.u_xterm`` +199.5,
``u_lf.u_core`` +213.1 (stage B into the base pair register, where the
restart was -109.2 ps), ``u_nco`` +247.7, ``u_seq`` +366.2, ``u_int``
+426.2, ``u_obs`` +507.7, ``u_lf.u_cset`` +643.9, ``u_ing`` +672.4,
``u_stab`` +697.9, ``u_out`` +857.8, ``u_qz`` +900.4, ``u_time`` +1,040.1
and ``u_lf.u_seg`` +1,292.9 ps. With the reset net the figures are those of
one unbuffered net (-332,379.0 ps). The synthesis took 1 h 55 min on three
cores of a shared machine and 4.3 GB.

Later commits changed the TX4 RTL only where the logic stays the same: two
tied-off OSC1 ports were renamed, the preparation cause reports the format
conditions first (a priority change in ``hk_lf_eng_cause``), an engine arm
whose condition was always true became a plain ``else``, the engine's issue
registers moved into ``hk_lf_eng_sum``, the constant-set words became one
generate loop, and both builds became ``hk_core`` behind their pins. None of
these was synthesized again.

``SYNTH_HIERARCHICAL=1 NUM_CORES=2 make synth-osc1`` was run on the RTL of
commit ``3e210d1``. The netlist has 657,595 cells and 88,491 um2 before
placement, and the run took 1 h 22 min on two cores and 3.1 GB. With the driver of the synchronized reset left out of timing,
OSC1 meets 600 MHz at the slow corner:

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - hold slack, BC
     - worst setup endpoint
   * - ``reg2reg``
     - 77.1
     - 30.8
     - ``part_sum[19]`` of the slot core, from a state copy of ``base_col[5]``
   * - ``in2reg``
     - 198.9
     - 73.4
     - ``irq_status_q[4]`` of ``hk_reg``, from ``paddr[3]``
   * - ``reg2out``
     - 659.6
     - 121.8
     - ``pslverr``
   * - ``in2out``
     - 169.6
     - 206.4
     - ``pslverr``

The worst path into each unit: ``u_lf.u_slot`` +77.1 (its tree cycle; the
slot input ``psel`` to the load decode now has +549.4), ``u_reg`` +198.9,
``u_seq`` +355.7, ``u_lf.u_cset`` +444.3, ``u_obs`` +507.7, ``u_osc``
+596.2, ``u_stab`` +661.2, ``u_out`` +925.3, ``u_qz`` +992.8 and ``u_time``
+1,059.7 ps. The miss of -152.7 ps from ``osc_slot`` into the slot core's
select registers is gone. With the reset net the figures are still those of
one unbuffered net (-295,947.1 ps), as before.

The unit run of the slot core on the same RTL
(``SYNTH_HIERARCHICAL=1 syn/run_flow.sh hk_lf_slot synth``) has reg2reg
+86.2 ps and in2reg -18.6 ps, from the ``stab_restart`` input against the
unit's 500 ps input budget. In the build that input starts at a flop of
``hk_stab``, and the path meets.

Restart clears at the point of use
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With one copy per section, a sync load still cleared every data register of
every pipeline. One copy in the x-term section drove 8,784 loads, and about
22,000 flop bits carried a clear from a restart copy, each with a gate in
front of it and a buffer tree behind the copy after placement. A flushed
pipeline needs the clear only where its contents reach state that outlives the
load, so the stages in between now run without one:

* The x-term section keeps one copy and a flush register of six flops beside
  its stages. The flags zero only the section outputs at D = 3 to 0, in the
  cycles that still carry blocks from before the load. A zero x word gives
  zero products and sums, so the outputs equal those of a cleared pipeline.
* The loop core drops the clear of the resolved state copies in the product
  rows and of the candidate offsets, because the digits and terms of the load
  cycle are already zero. The state and base registers keep theirs.
* ``hk_int`` and ``hk_nco`` clear only the schedule, the valid flags of the
  delay lines and their ports, and the filters and mixers select away the
  history from before the load.
* ``hk_seq`` clears only its valid bits and control state. Queue entries,
  staging data and the last accepted times are read only under a valid bit.

The figures are those of ``make restart-loads`` on the RTL before (commit
``a43c4ee``) and after (commit ``aefc4b5``) the change. A copy's loads are the
inputs it drives in the generic netlist, and the cleared bits are the flop
bits whose clear it drives directly or through one gate.

.. list-table::
   :header-rows: 1

   * - unit
     - copies
     - largest copy, loads
     - flop bits cleared by a restart
   * - ``hk_lf_xterm``
     - 6, now 1
     - 8,784, now 7 (flush flags of 197, 325, 325 and 116 loads)
     - 14,018, now 931
   * - ``hk_lf_core``
     - 15, now 3
     - 638, now 233
     - 2,934, now 656
   * - ``hk_nco``
     - 6
     - 567, now 155
     - 2,521, now 86
   * - ``hk_int``
     - 7
     - 328, now 14
     - 1,456, now 176
   * - ``hk_seq``
     - 1
     - 1,010, now 39
     - 31, unchanged
   * - ``hk_lf_slot``
     - 2, now 3
     - 722, now 416
     - 725, unchanged
   * - other units
     - unchanged
     - ``hk_ing`` 446, ``hk_osc`` 144, ``hk_qz`` 136, others 40 or less
     - 454 in all, unchanged
   * - all units
     -
     -
     - 22,139, now 3,059

No copy drives more than 446 loads, and no net that a copy drives through one
gate more than 416 (the chain state pair of the loop core and of the slot
core). Every output of the changed units is the same bit for bit, which every
``tx4_*``, ``osc1_*`` and ``loop*`` test checks, and ``tx4_sync_repeat`` and
``osc1_sync_repeat`` run sync loads from four cycles apart to past the longest
pipeline.

In ``make synth`` on commit ``a43c4ee`` the x-term section had 337,047 cells
and 44,264 um2 of the 131,760 um2 of ``hk_tx4``.

Runs after the restart clears moved to the point of use
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds were synthesized again after the restart clears moved to the
point of use, first on the RTL of commit ``2691674`` and then on commit
``93d44e9``, with ``SYNTH_HIERARCHICAL=1`` and three cores for TX4 and two
for OSC1. The second commit changes one thing, the flush count of
``hk_seq``, because the first TX4 run missed by 45.5 ps on this path:

* ``paddr`` is decoded in ``hk_reg`` into the push of ``CMD_PUSH``, and
  ``hk_seq`` added the accepted push to its flush count and returned the count
  to the ``SYNC_FLUSH`` bit of ``IRQ_STATUS`` in the same cycle. The push
  reached ``hk_seq`` 372 ps after the input budget and then went through the
  six-bit add.
* ``hk_seq`` now forms the count with and without the push ahead of it, and
  the push only selects one.

The OSC1 run on ``2691674`` had the same path at +84.3 ps. Figures in ps at
600 MHz, with the driver of the synchronized reset left out of timing:

.. list-table::
   :header-rows: 1

   * - figure
     - ``hk_tx4``, ``2691674``
     - ``hk_tx4``, ``93d44e9``
     - ``hk_osc1``, ``2691674``
     - ``hk_osc1``, ``93d44e9``
   * - cells
     - 976,721
     - 976,399
     - 661,976
     - 664,135
   * - area, um2
     - 129,990
     - 129,992
     - 88,668
     - 88,760
   * - reg2reg setup WC, hold BC
     - 64.5, 2.4
     - 64.5, 2.4
     - 94.4, 28.3
     - 94.4, 28.3
   * - in2reg setup WC, hold BC
     - -45.5, 73.4
     - 285.2, 73.4
     - 84.3, 73.4
     - 220.8, 73.4
   * - reg2out setup WC, hold BC
     - 339.6, 121.8
     - 339.6, 121.8
     - 664.0, 121.8
     - 644.3, 121.8
   * - in2out setup WC, hold BC
     - 263.9, 188.0
     - 244.2, 193.6
     - 192.4, 206.4
     - 168.6, 194.9
   * - synthesis time and memory
     - 52 min, 2.5 GB
     - 53 min, 2.5 GB
     - 33 min, 1.6 GB
     - 37 min, 1.6 GB

On ``93d44e9`` both builds meet 600 MHz at the slow corner before placement,
with no negative setup slack at WC and no negative hold slack at BC, and the
SDC has no timing exception. The path from ``paddr`` into the flush interrupt
now has +285.2 ps in TX4. With the reset net the figures are still those of
one unbuffered net (-335,033.4 ps in TX4). The worst setup path into each
unit of TX4 on ``93d44e9``:

.. list-table::
   :header-rows: 1

   * - unit
     - slack
     - worst path
   * - ``u_nco``
     - 64.5
     - the mixer of lane 1, ``delta_s3`` to ``i_err_s4`` (+247.7 on ``47de401``,
       before the mixer selected away the words from before a load)
   * - ``u_lf.u_xterm``
     - 111.3
     - ``ag_carry_d4`` to ``xt_st_d3``
   * - ``u_lf.u_core``
     - 193.0
     - ``state_dec_inc`` to ``lf_base_sum``, the quantizer loop into the base
   * - ``u_reg``
     - 285.2
     - ``paddr`` to the flush bit of ``irq_status_q``
   * - ``u_int``
     - 370.3
     - the polyphase sum into ``int_lanes``
   * - ``u_seq``
     - 448.6
     - \-
   * - ``u_obs``, ``u_ing``, ``u_stab``, ``u_lf.u_cset``
     - 507.7, 552.7, 691.8, 712.9
     - \-
   * - ``u_out``, ``u_qz``, ``u_time``, ``u_lf.u_seg``
     - 857.6, 923.0, 1,040.1, 1,296.2
     - \-

The worst setup path into each unit of OSC1 on ``93d44e9``: ``u_lf.u_slot``
+94.4 (its tree cycle, from ``sel_r1_digits`` to ``part_sum``), ``u_reg``
+220.8 (``paddr`` into a counter increment), ``u_seq`` +306.5, ``u_obs``
+507.7, ``u_lf.u_cset`` +533.9, ``u_osc`` +640.1, ``u_stab`` +716.6, ``u_out``
+913.4, ``u_qz`` +1,074.6 and ``u_time`` +1,087.5 ps.

In ``make synth`` on ``2691674`` and on ``93d44e9`` the x-term section has
324,163 cells and 43,133 um2, counted over the modules of ``u_xterm`` in ``synth_stat.txt``,
against 337,047 cells and 44,264 um2 on ``a43c4ee``. Its worst path,
+111.3 ps, runs from ``ag_carry_d4`` to ``xt_st_d3``.

TX4D build before placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``SYNTH_HIERARCHICAL=1 NUM_CORES=3 make synth-tx4d`` was run on the RTL of
commit ``4a4f82d``. Later commits up to the TX4D merge changed the RTL only in
comments. The netlist has 1,125,735 cells and 148,461 um2 before placement,
against 976,399 cells and 129,992 um2 of TX4 on ``93d44e9``, so the second
front end, the second queue, the sum and the register rows take about
149,000 cells. The run took 1 h 26 min on three cores of a shared machine and
peaked at 4.9 GB. With the driver of the synchronized reset left out of
timing, TX4D meets 600 MHz at the slow corner:

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - hold slack, BC
     - worst setup endpoint
   * - ``reg2reg``
     - 64.5
     - 2.4
     - ``i_err_s4[14]`` of a band B NCO mixer lane, the same path as band A's
   * - ``in2reg``
     - 179.8
     - 73.4
     - ``irq_status_q[4]`` of ``hk_reg``, from ``paddr[6]``
   * - ``reg2out``
     - 392.0
     - 121.8
     - ``s_axis_tready``
   * - ``in2out``
     - 220.3
     - 180.5
     - ``pslverr``

The worst setup path into each unit, with the TX4 figure of ``93d44e9`` in
parentheses: ``u_nco`` +64.5 (+64.5), ``u_lf.u_xterm`` +91.1 (+111.3),
``u_lf.u_core`` +157.6 (+193.0), ``u_reg`` +179.8 (+285.2), ``u_seq`` +323.9
(+448.6), ``u_int`` +370.3 (+370.3), ``u_obs`` +507.7 (+507.7), ``u_ing``
+644.1 (+552.7), ``u_stab`` +673.8 (+691.8), ``u_lf.u_cset`` +708.8 (+712.9),
``u_out`` +818.0 (+857.6), ``u_qz`` +832.8 (+923.0), ``u_time`` +1,040.1
(+1,040.1) and ``u_lf.u_seg`` +1,351.3 ps (+1,296.2). The loop core and the
x-term section did not change beyond their new ports and still lost 35.4 and
20.2 ps against the TX4 run. We have not traced which cells differ, and both
keep their margin. ``hk_reg`` lost 105.4 ps on the same path from ``paddr``
into the flush bit of ``irq_status_q``, whose address decode now also holds
the second center words and the band B range. With the reset net the figures
are those of one unbuffered net (-407,297.2 ps).

The timing script of that run did not look into the band B block
(``g_band_b``), so the units of band B had no lines of their own. It now does,
and a second timing run on the same netlist gives the worst setup path into
each band B unit: ``u_nco_b`` +64.5 (the mixer, as in band A), ``u_int_b``
+444.0, ``u_seq_b`` +459.3 (from ``paddr``) and ``u_ing_b`` +583.7 ps. Synthesis
flattens ``hk_sum`` into ``hk_core``, and its only register, the clamp count,
has +1,015.7 ps from an NCO output register. ``syn/paths_hk_tx4d.tcl`` reports
the band sum itself, from the NCO output registers of both bands through the
add and clamp into ``x_d6`` of the x-term section. On the same netlist
it has +1,019.8 ps of setup slack at WC from band B and +1,024.2 ps from band
A (arrival 613.0 ps, 15 cells, ending in the clamp select), and +50.7 ps of
hold at BC. The mixer stage of the NCO is not on this path.

Whole builds with the kept copies and the late decision term
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the per-product copies became kept modules (``hk_copy_en``) and the
late decision term moved after the base and state pair registers
(``hk_lf_late``), the three builds were synthesized again on the RTL of
commit ``828e3c1`` (later commits change no RTL): ``SYNTH_HIERARCHICAL=1
NUM_CORES=2 make synth``, ``SYNTH_HIERARCHICAL=1 NUM_CORES=2 make
synth-osc1`` and ``SYNTH_HIERARCHICAL=1 NUM_CORES=3 make synth-tx4d``, side by
side on the shared machine. The timing step of TX4 and TX4D also reported the
loop path groups of ``syn/loop_paths.tcl`` (``syn/paths_hk_tx4.tcl``). A
first run of ``make synth`` and ``make synth-osc1`` without
``SYNTH_HIERARCHICAL`` flattened both builds; it is not comparable with the
runs above or below and its figures are not used. Figures in ps at 600 MHz,
with the driver of the synchronized reset left out of timing:

.. list-table::
   :header-rows: 1

   * - figure
     - ``hk_tx4``
     - ``hk_osc1``
     - ``hk_tx4d``
   * - cells
     - 988,049
     - 659,613
     - 1,128,644
   * - area, um2
     - 131,253
     - 88,564
     - 149,510
   * - reg2reg setup WC, hold BC
     - -0.9, 2.4
     - 72.0, 30.8
     - 27.9, 2.4
   * - in2reg setup WC, hold BC
     - 257.8, 73.4
     - 153.0, 73.4
     - 179.8, 73.4
   * - reg2out setup WC, hold BC
     - 392.0, 121.8
     - 662.1, 121.8
     - 392.0, 121.8
   * - in2out setup WC, hold BC
     - 249.2, 203.9
     - 164.4, 190.2
     - 220.3, 180.5
   * - Yosys time and peak memory
     - 37 min, 2.5 GB
     - 23 min, 1.6 GB
     - 46 min, 2.9 GB

TX4 no longer meets 600 MHz before placement: it misses by 0.9 ps, and TX4D
keeps 27.9 ps on the same path. OSC1 meets by 72.0 ps, its slot core's tree
cycle (from a state copy of ``base_col[5].u_part`` to ``part_sum``), against
94.4 ps on ``93d44e9``. The loop path groups of the four-lane loop:

.. list-table::
   :header-rows: 1

   * - group
     - ``hk_tx4`` setup WC, hold BC
     - ``hk_tx4d`` setup WC, hold BC
   * - quantizer loop to base
     - 387.7, 151.0
     - 469.0, 157.3
   * - quantizer loop to state
     - 387.7, 151.0
     - 469.0, 157.3
   * - stage A to flag
     - 476.6, 124.0
     - 476.2, 125.5
   * - stage A to resolved state
     - -0.9, 107.0
     - 27.9, 101.4
   * - stage B to state
     - 346.4, 176.2
     - 334.9, 176.4
   * - stage B to base
     - 260.3, 227.2
     - 243.5, 224.7
   * - base to flag
     - 547.1, 122.1
     - 541.2, 122.1
   * - restart control to masks
     - 278.3, 54.8
     - 317.8, 54.3
   * - restart control to trees
     - 288.6, 63.1
     - 273.0, 63.1
   * - overload restart to trees
     - 1,141.8, 107.5
     - 1,149.9, 103.5

The late decision term moved the quantizer loop into the base from +193.0 ps
(``93d44e9``) to +387.7 ps. The cycle now ends at the resolved state copies:
the worst path of TX4 runs from the state decision copy
``decision_res[1].u_y_state``, through three buffers to the late term of
state entry 3 (the select of its half word and the 3:2 level), then through
the 26-bit adder that resolves the state pair, whose last ten carries ABC
mapped as a ripple of MAJ cells, and the load enable into a product's copy
``u_state``. A carry tree for that adder, as ``hk_qz_sign`` has for the sign,
is the next step; it was not made.

The worst setup path into each unit of TX4, with ``93d44e9`` in parentheses:
``u_lf.u_core`` -0.9 (+193.0), ``u_lf.u_xterm`` +30.1 (+111.3), ``u_stab``
+49.9 (+691.8), ``u_nco`` +64.5 (+64.5), ``u_reg`` +257.8 (+285.2), ``u_int``
+370.3 (+370.3), ``u_seq`` +416.5 (+448.6), ``u_qz`` +429.9 (+923.0),
``u_obs`` +507.7 (+507.7), ``u_ing`` +667.6 (+552.7), ``u_lf.u_cset`` +684.4
(+712.9), ``u_out`` +818.1 (+857.6), ``u_time`` +1,040.1 (+1,040.1) and
``u_lf.u_seg`` +1,366.1 ps (+1,296.2). ``u_stab`` now starts at
``tree_even``, whose inverse is ``lf_state_valid``: the late term makes the
state that ``hk_stab`` compares one 3:2 level and a select later. That path is
in no loop group of the table, so ``syn/loop_paths.tcl`` now also reports
"restart control to flag". ``u_lf.u_xterm`` lost 81.2 ps in TX4 (from
``ag_carry_d4`` to ``xt_st_d3``) and 20.2 ps in TX4D (+91.1, from ``ah_d4``);
we have not traced why, beyond the netlists being synthesized anew.

The worst setup path into each unit of OSC1, with ``93d44e9`` in
parentheses: ``u_lf.u_slot`` +72.0 (+94.4), ``u_reg`` +153.0 (+220.8, from
``paddr`` into a counter increment), ``u_seq`` +333.1 (+306.5), ``u_obs``
+507.7 (+507.7), ``u_lf.u_cset`` +540.4 (+533.9), ``u_osc`` +586.1 (+640.1),
``u_stab`` +709.2 (+716.6), ``u_out`` +940.8 (+913.4), ``u_qz`` +1,109.0
(+1,074.6) and ``u_time`` +1,109.2 ps (+1,087.5). The slot core has no late
decision term, and its RTL and that of ``hk_lf_csa`` did not change since
``93d44e9``, so its 22.4 ps come from synthesis of the build around it; we
have not traced which cells differ.

In TX4D the worst path into each band B unit is ``u_nco_b`` +64.5,
``u_int_b`` +444.0, ``u_seq_b`` +459.3 and ``u_ing_b`` +583.7 ps, as before,
and ``u_sum`` +1,015.7 ps.

Next steps
----------

On the RTL with the kept product copies and the late decision term (commit
``828e3c1``), TX4 misses the clock before placement by 0.9 ps on the loop
core's path into the resolved state copies, TX4D meets by 27.9 ps on the same
path and OSC1 by 72.0 ps, with the reset net left out. A carry tree for the
adder that resolves the state pair is the next step there. The whole builds
have not been placed, so the margin with wires, the clock tree and the reset
tree is known only for the units of the layout section below and for the
loop closures, where the four-lane loop misses after the clock tree. The
x-term section is where area has to come from first.

Layout
------

The units are laid out with the stock OpenROAD flow on ASAP7 at 600 MHz,
from the same ``syn/config.mk`` and ``syn/constraint.sdc`` as the synthesis
runs. ``syn/run_layout.sh`` takes one design through the whole flow
(synthesis, floorplan, placement, clock tree, global and detailed routing,
fill and the final report with OpenRCX parasitics) in its own work folder
``build/pnr/<design>``, which it empties first. It then writes the flow's
metadata and runs ``syn/layout_checks.tcl`` on the final database, and
``syn/layout_report.py`` prints one row per design.

A unit is read with the whole file list of its build (``rtl/hk_tx4.f``, or
``rtl/hk_osc1.f`` for ``hk_osc``). Slang elaborates only the hierarchy under
the unit, so the layout uses exactly the shipped files that the unit
instantiates, wrappers included.

.. list-table::
   :header-rows: 1

   * - command
     - what it does
   * - ``make pnr``
     - lays out every unit of the table below, two at a time
       (``PNR_JOBS``), then prints the table and fails on any miss
   * - ``make pnr-hk_reg``
     - lays out one unit and prints its row (one target per unit)
   * - ``make pnr-report``
     - prints the table again from the finished work folders
   * - ``RESUME=1 make pnr-hk_reg``
     - goes on in the existing work folder from the last stage the flow
       finished, for example after a change of a setting that acts only
       from the clock tree on

The layout settings that differ from the platform defaults are few:

* ``CORE_UTILIZATION = 40`` sets the core from the synthesized area, and
  ``PLACE_DENSITY = 0.55`` is below the platform's 0.60.
* ``CORNERS = WC BC`` makes every step time both corners, so the resizer
  repairs setup and hold against both.
* ``MACRO_PLACE_HALO = 2 2`` (platform 10 10) keeps the sample memory
  macro of ``hk_ing`` in a small core.
* ``NUM_CORES`` defaults to 2 in ``syn/run_layout.sh``.

Constraints after placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SDC is the one of the synthesis runs, with no timing exception. The flow
propagates the clock from the clock tree on, and no latency is set on
``clk``, so the port budgets are measured from the clock edge at the pin.
In a unit layout ``rst_n`` drives the reset pins of the flops directly, and
its input budget is the start of the recovery and removal checks.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 1667 ps, propagated after the clock tree
   * - input delay, every input but ``clk``
     - 500 ps max (30 %), 83 ps min (5 %)
   * - output delay, every output
     - 500 ps max (30 %), 83 ps min (5 %)
   * - recovery and removal
     - checked at both corners
   * - setup and hold
     - checked at both corners

OpenSTA checks recovery and removal unless told otherwise, and no step of
the flow turns them off, so they are part of every timing figure of the
flow.
``syn/layout_checks.tcl`` reads the final database, the SDC that the flow
carried to the end and the SPEF of the final report, propagates the clock,
sets ``sta_recovery_removal_checks_enabled`` once more and reports the reset
pins on their own as well as within setup and hold.

How the figures are taken
~~~~~~~~~~~~~~~~~~~~~~~~~

The report takes each figure from one place and fails when a file, a key or
a line is missing or cannot be parsed.

.. list-table::
   :header-rows: 1

   * - figure
     - source
   * - cells, area, utilization
     - ``finish__design__instance_*`` keys of the flow's ``metadata.json``.
       Cells and area count every placed standard cell including the tap
       cells, without fill. Utilization is that area over the core area.
   * - setup and hold, WNS and TNS at WC and BC
     - ``syn/layout_checks.tcl``, from the worst path to every endpoint at
       one corner. The worse corner of each must equal the flow's own
       ``finish__timing__setup__ws`` and ``finish__timing__hold__ws``
       within 0.05 ps.
   * - recovery at WC, removal at BC
     - the same, for the asynchronous pins of the flops only
   * - DRC violations
     - ``detailedroute__route__drc_errors``, which must equal the number of
       entries in ``5_route_drc.rpt``
   * - global route overflow
     - the total of the congestion table at the end of ``5_1_grt.log``
   * - unrouted nets
     - signal nets with two or more pins and no wire in the final
       database, counted by ``syn/layout_checks.tcl``
   * - port budgets
     - every input but the clock and every output must carry both a min and
       a max delay in the final SDC (``6_final.sdc``), and the clock must be
       propagated

A design misses on negative setup or hold slack at either corner, negative
recovery or removal slack, any DRC violation, any global route overflow or
any unrouted net. Hold counts at WC too, because the worst hold path of
``hk_reg``, ``hk_time`` and ``hk_out`` sits at WC and not at BC.

Results
~~~~~~~

Every row was made by the make target named in it, on the RTL of commit
``b7f53a1`` (the restart copies and ``hk_copy_reg`` merged) unless the row
names another commit. ``hk_osc`` ran at ``87255b5``, which differs only in
this document. The runs used ``NUM_CORES=2``, except the second ``hk_seq`` run
with three, and at most three layouts at a time. Slack is the worst slack
in ps, and the total negative slack is zero wherever it is positive.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - area, um2
     - util., %
     - setup WC
     - hold BC
     - setup BC
     - hold WC
     - recovery WC
     - removal BC
     - DRC
     - unrouted
     - make target
   * - ``hk_int`` (commit ``4adac45``)
     - 21,113
     - 2559.7
     - 42.2
     - 136.8
     - 24.1
     - 966.5
     - 38.7
     - 753.3
     - 48.0
     - 0
     - 0
     - ``make pnr-hk_int``
   * - ``hk_reg``
     - 14,700
     - 1731.6
     - 46.7
     - 66.9
     - 34.1
     - 396.0
     - 23.8
     - 629.9
     - 51.7
     - 0
     - 0
     - ``make pnr-hk_reg``
   * - ``hk_ing``, first attempt
     - 8,893
     - 1350.0
     - 43.9
     - 89.7
     - -0.5
     - 404.8
     - 10.3
     - 629.3
     - 38.5
     - 0
     - 0
     - ``make pnr-hk_ing``
   * - ``hk_ing``, second attempt (commit ``61a9485``)
     - 9,068
     - 1362.8
     - 44.3
     - 89.4
     - 10.4
     - 404.5
     - 36.9
     - 629.2
     - 45.6
     - 0
     - 0
     - placement of the first attempt, then CTS to the end
   * - ``hk_seq``, first run (commit ``2691674``)
     - 32,131
     - 4284.8
     - 45.7
     - -76.0 (TNS -254.6)
     - 36.5
     - 323.0
     - 83.5
     - 698.1
     - 56.1
     - 0
     - 0
     - ``make pnr-hk_seq``
   * - ``hk_seq``, second run (commit ``93d44e9``)
     - 30,718
     - 4209.9
     - 45.3
     - 12.4
     - 34.0
     - 363.1
     - 50.9
     - 745.2
     - 51.5
     - 0
     - 0
     - ``make pnr-hk_seq``
   * - ``hk_ing``, fresh run (commit ``2691674``)
     - 9,004
     - 1355.3
     - 44.5
     - 65.7
     - 9.1
     - 395.5
     - 38.2
     - 811.0
     - 51.0
     - 0
     - 0
     - ``make pnr-hk_ing``
   * - ``hk_osc``
     - 7,927
     - 920.6
     - 45.7
     - 19.9
     - 31.7
     - 359.8
     - 13.7
     - 877.9
     - 39.0
     - 0
     - 0
     - ``make pnr-hk_osc``
   * - ``hk_time``
     - 3,431
     - 429.1
     - 48.3
     - 325.4
     - 26.1
     - 540.9
     - 8.2
     - 956.2
     - 48.9
     - 0
     - 0
     - ``make pnr-hk_time``
   * - ``hk_out``
     - 238
     - 21.1
     - 57.2
     - 545.1
     - 39.3
     - 611.0
     - 23.2
     - 1172.8
     - 53.7
     - 0
     - 0
     - ``make pnr-hk_out``
   * - ``hk_nco_mix`` (commit ``efe5899``)
     - 21,211
     - 2418.0
     - 41.3
     - 79.0
     - 26.4
     - 676.3
     - 39.6
     - 885.0
     - 48.2
     - 0
     - 0
     - ``make pnr-hk_nco_mix``
   * - ``hk_obs_power`` (commit ``222c40c``)
     - 7,523
     - 881.0
     - 42.1
     - 337.8
     - 28.5
     - 855.5
     - 13.5
     - 900.4
     - 39.0
     - 0
     - 0
     - ``make pnr-hk_obs_power``
   * - ``hk_nco_phase`` (commit ``1710bc2``)
     - 4,585
     - 529.6
     - 46.3
     - 327.8
     - 39.2
     - 782.0
     - 9.2
     - 915.4
     - 45.7
     - 0
     - 0
     - ``make pnr-hk_nco_phase``

The worst setup path of ``hk_reg`` is still the one of the synthesis run,
from ``pwdata`` through the address decode to ``reg_obs_start[0]``. It is an
in2out path that the unit's two port budgets leave 667 ps for, and it kept
66.9 ps of its 149.5 ps with wires and the clock tree. In ``hk_time`` the
worst setup path is the increment of ``time_out`` to ``time_out_next``, and in
``hk_out`` the reset input to ``out_marker``. ``hk_osc`` has the least margin,
19.9 ps on the in2out path from ``reg_osc_addr[2]`` to ``osc_round_odd_next``,
which also holds the two unit budgets.

``hk_int`` was laid out on the RTL in which a sync load clears only the
schedule and the valid flags of the delay lines, and the output is held at
zero while older words drain. Its worst setup path runs from the four-phase delay line through the sum of lane 0 to
``int_lanes[17]`` and met by 136.8 ps. The worst hold path at BC is the copy
word of half-band 2 from ``copy_s1`` to ``copy_s2``, with 24.1 ps.

The first layout of ``hk_seq`` missed setup at WC by 76.0 ps on the in2out
path from ``reg_cmd_type`` to ``seq_flush_inc``, which the unit's two port
budgets leave 667 ps for. It is the path of the accepted push into the flush
count that missed in ``make synth`` on the same commit (section "Runs after
the restart clears moved to the point of use"). Its detailed route took
1 h 44 min on two cores and peaked at 9.8 GB, and it ended with no DRC
violation. The second run, on the RTL in which ``hk_seq`` forms the flush
count with and without the push ahead of it (commit ``93d44e9``), meets with
+12.4 ps of setup slack at WC, on the in2out path from ``reg_ready`` to
``seq_flush_inc``, and +34.0 ps of hold at BC. Its detailed route took
1 h 10 min on three cores and peaked at 9.7 GB.

The first layout of ``hk_ing`` missed hold at BC by 0.5 ps (-1.4 ps in all),
from the write data register to ``wdata_in`` of the sample memory macro,
whose Liberty gives a hold time of 50 ps at both corners. The design had
+6.8 ps of hold slack after the global route and lost it with the extracted
wires of the detailed route, so it is a flow setting and not an RTL path.
The second attempt repairs hold to a margin of 20 ps (``HOLD_SLACK_MARGIN``,
a block for ``hk_ing`` in ``syn/config.mk``). It was resumed from the
placement of the first attempt, because the margin acts only from the clock
tree on, and it meets with +10.4 ps of hold at BC. A fresh
``make pnr-hk_ing`` with the margin, on the RTL with the shared wrapped time
compare (commit ``2691674``), meets from start to end with +65.7 ps of setup
slack at WC and +9.1 ps of hold at BC. The worst setup path of
the first attempt and of the fresh run is the in2out path from ``time_ing``
to ``s_axis_tready``, which met by 89.7 and 65.7 ps. In ``hk_tx4``
``time_ing`` comes from a register of ``hk_time``, so the block gives that
path more than the unit's input budget.

Units of the TX4D work
~~~~~~~~~~~~~~~~~~~~~~

The units that TX4D added or changed were laid out with ``NUM_CORES=2`` while
other layouts, a timing run and CI shared the machine. ``hk_sum`` is read
with ``rtl/hk_tx4d.f`` and the expansion engine ``hk_lf_engine`` with
``rtl/hk_tx4.f``. The engine has no RTL change after commit ``3612bfd``, and
the layout ran on ``515332e``. Band B's queue and the TX4D register block are
shipped modules at the parameters that ``hk_tx4d`` gives them, so their
layouts name the module and set its parameters (``syn/run_layout.sh`` with
``HK_TOP`` and ``HK_TOP_PARAMS``, taken from the include files by the
Makefile): ``hk_seq_b`` is ``hk_seq`` with ``SEQ_TYPES`` at
``HK_CMD_TYPES_BAND_B``, and ``hk_reg_tx4d`` is ``hk_reg`` with
``BUILD_TYPE`` at ``HK_BUILD_TX4D``, which holds ``hk_reg_band``. Both ran on
``367b344``.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - area, um2
     - util., %
     - setup WC
     - hold BC
     - setup BC
     - hold WC
     - DRC
     - unrouted
     - run time, peak memory
     - make target
   * - ``hk_sum``
     - 978
     - 97.2
     - 50.9
     - 115.0
     - 43.2
     - 411.3
     - 10.8
     - 0
     - 0
     - 3 min 51 s, 1.2 GB
     - ``make pnr-hk_sum``
   * - ``hk_lf_engine``
     - 37,780
     - 4,672.1
     - 43.1
     - 346.8
     - 19.5
     - 528.9
     - 50.9
     - 0
     - 0
     - 1 h 59 min, 10.6 GB
     - ``make pnr-hk_lf_engine``
   * - ``hk_seq_b``
     - 27,090
     - 3,705.1
     - 45.8
     - 26.1
     - 34.0
     - 364.6
     - 45.8
     - 0
     - 0
     - 1 h 18 min, 8.5 GB
     - ``make pnr-hk_seq_b``
   * - ``hk_reg_tx4d``
     - 19,729
     - 2,360.5
     - 46.4
     - 50.3
     - 33.3
     - 384.1
     - 26.4
     - 0
     - 0
     - 40 min, 6.0 GB
     - ``make pnr-hk_reg_tx4d``

``hk_sum`` has no register on the sum, so its worst setup path is the in2out
path of the add and clamp, which the unit's two 500 ps port budgets leave
667 ps for. In the build the same path runs from the NCO output registers
into ``x_d6`` with +1,019.8 ps before placement (section "TX4D build before
placement"). The engine had never been laid out before. Its detailed route
peaked at 10.6 GB, and it meets with a wide margin, so the band select in
front of its pass costs nothing visible. Band B's queue has 3,628 fewer
cells than the queue of TX4 (30,718), because a queue that refuses the swap,
dither and sync types drops their staging registers. Its worst setup path is
the in2out path from ``reg_cmd_type`` to ``seq_flush_inc``. The TX4D register
block's worst setup path runs from ``paddr`` into a bank word, an input budget
path, and its worst hold path from ``time_out`` into the registered read data
at WC.

These figures are of the RTL before the flush count changes. Both units were
laid out again after them (section "Layouts after the flush count changes").

Layouts after the flush count changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flush count of ``hk_seq`` follows every command to the lane port,
``hk_ing`` counts the beats that a load meets between an underflow's find and
decide phases, and ``hk_reg`` holds ``PREP_BUSY`` through the engine's done
cycle and no longer adds a flush term of ``hk_osc``. The six laid-out units
that these changes touch were laid out again with ``make pnr-<unit>`` and
``NUM_CORES=2``, at most five at a time, and every layout passes. No ECO or
metal change was used.

.. list-table::
   :header-rows: 1

   * - design
     - commit of the run
     - cells
     - setup WC, hold, ps
     - DRC, unrouted
     - note
   * - ``hk_seq``
     - ``b24f672``
     - 28,654
     - +29.2, +32.8
     - 0, 0
     - second run, see below
   * - ``hk_seq_b``
     - ``b24f672``
     - 27,008
     - +48.5, +30.3
     - 0, 0
     -
   * - ``hk_ing``
     - ``b105dec``
     - 9,673
     - +26.6, +10.6
     - 0, 0
     - detailed route resumed
   * - ``hk_reg``
     - ``b105dec``
     - 15,426
     - +91.3, +24.4
     - 0, 0
     - detailed route resumed
   * - ``hk_osc``
     - ``07a147c``
     - 7,871
     - +67.3, +16.1
     - 0, 0
     - detailed route resumed
   * - ``hk_reg_tx4d``
     - ``04f50e3``
     - 19,964
     - +95.0, +26.8
     - 0, 0
     -

The RTL of ``hk_ing``, ``hk_reg``, ``hk_osc`` and ``hk_reg_tx4d`` is the
same at every one of these commits. The first layouts of ``hk_ing``,
``hk_reg`` and ``hk_osc`` were stopped in the detailed route to free the
machine, and these three went on from their global route with ``RESUME=1``.

The first layout of ``hk_seq``, on ``62a42d0``, missed setup by 45.8 ps at
WC after the global route. Its worst path was the in2out path from
``reg_ready`` through the swap term of the flush sum to ``seq_flush_inc``,
which the unit's two 500 ps port budgets leave 667 ps for. The swap term now
selects one of three sums formed ahead of it, as the push term of the APB
decode already did. After the global route the unit then had +4.4 ps, and
+29.2 ps once routed and repaired. An eqy check at the default parameters
shows the new ``hk_seq`` equal to the one before, with only the signals of
the flush sum left unmatched.

Submodules of hk_nco and hk_obs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hk_nco`` and ``hk_obs`` are too large to lay out whole, so we lay out the
modules they are built from instead. Each one is read with ``rtl/hk_tx4.f`` at
the parameters it has in TX4, has its own target (``make pnr-hk_nco_mix`` and
so on) and is part of ``make pnr``. It is timed with the same constraints and
port budgets as the other units and must pass the same rule. A module that is
instanced several times, such as the four lane mixers of ``hk_nco`` or the two
channels of ``hk_obs``, is laid out once.

We sized the candidates first with ``NUM_CORES=2 syn/run_flow.sh <module>
synth`` and the TX4 file list (``NUM_CORES=1`` for ``hk_nco``), on the RTL of
commit ``efe5899``. A channel of ``hk_obs`` is still past 40,000 cells, so it
is split into its mixer, CIC and power accumulator. Slack is in ps before
placement, setup at WC and hold at BC.

.. list-table::
   :header-rows: 1

   * - module
     - instances in ``hk_tx4``
     - cells
     - area, um2
     - setup WC
     - hold BC
     - worst setup path
   * - ``hk_nco``
     - 1
     - 82,926
     - 10,001.5
     - -217.5
     - 30.8
     - ``int_i[4]`` into the gain product ``i_lo_s1`` of lane 0
   * - ``hk_nco_mix``
     - 4
     - 19,805
     - 2,349.2
     - -44.9
     - 30.8
     - ``lane_gain[1]`` into the gain product ``q_lo_s1``
   * - ``hk_nco_phase``
     - 1
     - 3,408
     - 461.5
     - 374.0
     - 48.4
     - ``preset_lane`` into ``pair_s1``
   * - ``hk_obs_chan``
     - 2
     - 49,024
     - 6,506.1
     - 199.3
     - 30.8
     - the squarer of ``hk_obs_power``
   * - ``hk_obs_mix``
     - 2
     - 10,417
     - 1,136.2
     - 542.0
     - 30.8
     - ``mix_run_ftw`` into the table address of lane 3
   * - ``hk_obs_presum``
     - 2
     - 11,794
     - 1,770.9
     - 440.6
     - 30.8
     - ``presum_in_i`` into the first stage
   * - ``hk_obs_cic``
     - 2
     - 26,407
     - 3,289.3
     - 357.3
     - 30.8
     - ``cic_in_i`` into the integrators of part 0
   * - ``hk_obs_power``
     - 2
     - 6,760
     - 843.7
     - 442.6
     - 30.8
     - ``power_q`` into ``mag_q``

The pieces of a channel add up to more cells than the channel, because
synthesis of the whole channel shares logic across their ports. The logic that
``hk_nco`` and ``hk_obs_chan`` hold outside these modules has no module of its
own and is not laid out. In ``hk_nco`` these are the tap registers, lane words,
gains and their port copies, and in a channel the start, the setup copies, the
span count, the status flags and the result select.

The first stage of ``hk_nco_mix`` multiplies the lane gain with the two halves
of each sample straight from the ports, so in the unit that product has only
the 1,167 ps that the input budget leaves. In ``hk_tx4`` both operands come from
flops (the gain register of ``hk_nco`` and ``int_lanes`` of ``hk_int_poly``),
so there the path has the whole cycle.

The layouts ran one at a time with ``NUM_CORES=2``, each under
``/usr/bin/time -v``, on the RTL of commit ``efe5899`` (the later commits
change only the Makefile and this document). Their figures are in the results
table above. Run time is the wall clock of the whole make
target, and memory is the peak resident set of its largest process, which is
the detailed router in every run.

.. list-table::
   :header-rows: 1

   * - module
     - run time
     - peak memory
     - worst setup path, WC
     - worst hold path
   * - ``hk_nco_mix``
     - 53 min
     - 5.8 GB
     - ``lane_gain[4]`` to ``q_lo_s1[23]``
     - ``sine_s3[10]`` to ``sine_s4[10]``, BC
   * - ``hk_obs_power``
     - 16 min
     - 2.6 GB
     - ``mag_q[2]`` to ``hl_q[21]``
     - ``power_i[21]`` to ``mag_i[21]``, WC
   * - ``hk_nco_phase``
     - 12 min
     - 1.9 GB
     - ``preset_lane[0]`` to ``pair_s1[93]``
     - ``lane_word[5]`` to ``pair_s1[101]``, WC
   * - ``hk_obs_mix``
     - 39 min
     - 3.9 GB
     - ``odd_quadrant`` of lane 0 to ``sin_s2[51]``
     - ``first_s1`` to ``first_s2``, BC
   * - ``hk_obs_presum``
     - 28 min
     - 4.6 GB
     - ``presum_in_q[0]`` to ``previous[20]`` of stage 1
     - ``first_out`` of stage 3 to stage 4, BC
   * - ``hk_obs_cic``
     - 21 min, then 28 min
     - 6.7 GB, then 8.3 GB
     - ``cic_in_first`` to ``int_low[162]`` of part 0
     - ``comb_first_high[0]`` to ``window_first``, BC

Every module of ``hk_nco`` and ``hk_obs`` in the tables meets with no DRC
violation and no unrouted net. ``hk_obs_mix``, ``hk_obs_presum`` and
``hk_obs_cic`` ran on commit ``128753e`` (no change of the observation RTL
after ``efe5899``),
beside the loop closure layouts. The first CIC run was stopped by the kernel's
out-of-memory killer at 60 % of the first detailed-route iteration, when
several layouts peaked at once, and the second run resumed it from the global
route (``RESUME=1``). Their results, from ``make pnr-report``:

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area, um2
     - setup WC
     - hold BC
     - setup BC
     - hold WC
     - DRC, unrouted
   * - ``hk_obs_mix``
     - 10,676
     - 1,134.1
     - 561.6
     - 30.8
     - 910.2
     - 20.5
     - 0, 0
   * - ``hk_obs_presum``
     - 14,417
     - 1,925.3
     - 466.5
     - 26.4
     - 860.5
     - 30.5
     - 0, 0
   * - ``hk_obs_cic``
     - 28,618
     - 3,404.6
     - 319.2
     - 30.7
     - 798.5
     - 43.2
     - 0, 0

The mixer met with 79.0 ps on the gain product, although that path missed by
44.9 ps in its synthesis run. The resizer of the floorplan step sized it up to
-2.9 ps, and the flow's reports give +95.3 ps of setup slack after the clock
tree and +54.3 ps after the global route.

Loop closure at one resonator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop is far too large to lay out whole, so we take the part of it that
closes the loop, at the smallest order. ``hk_loop_closure`` (``syn``) holds
``hk_lf_seg``, ``hk_lf_core``, ``hk_qz`` and ``hk_stab`` of the shipped RTL
with ``RES = 1`` (section "Resonator count" of the unit page), wired as in
``hk_lf`` and ``hk_loop``. Every word keeps its full width, and the four
lanes, the base and state registers, the product rows with their copies of
the resolved state, the compressor trees, the candidate offsets, the 15
candidate signs and decision chain of ``hk_qz``, the set selection and the
overload compare and restart are those of TX4. The same RTL at ``RES = 1``
runs bit-exact against the model in ``loop_res1``.

What the closure leaves out, and what is smaller than in TX4:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - item
     - TX4 (``RES = 4``)
     - closure (``RES = 1``)
   * - x-term section
     - ``hk_lf_xterm``
     - left out. Its output words enter through registers, as they leave
       flops of ``hk_lf_xterm`` in the build
   * - constant sets and expansion engine
     - ``hk_lf_cset`` with ``hk_lf_engine``
     - left out. One register chain of both sets, loaded 24 bits at a time
       (``const_shift``, ``const_word``), drives the ``cset_*`` inputs from
       flops
   * - products per base tree, operands
     - 8, 191
     - 2, 65
   * - state trees, products, operands of the largest
     - 8, 2 to 8, 179
     - 2, 2, 53
   * - 3:2 levels of the largest trees (plain reduction count)
     - 12
     - 10 (base), 9 (state)
   * - loads of each resolved state bit
     - products of 4 base trees and up to 8 state trees
     - products of 4 base trees and 2 state trees

The loop paths in the closure therefore have about two fewer carry-save
levels and less fanout on the resolved state than in TX4, so its margins
overstate those of the shipped loop. Every other element of the loop paths
is the same.

Synthesis of the closure (``NUM_CORES=1 make timing-loop-closure``, flat, on
the RTL of commit ``7ad36e8``) gives 80,864 cells. Yosys' generic synthesis
(``synth`` of the slang netlist, hierarchy kept) gives 114,160 gates, of
which the four base trees hold 41,740 and the two state trees 15,072 in
their compressors, and the local logic of ``hk_lf_core`` 26,878. At
``RES = 2`` the same count is 199,658 gates. The base trees do not shrink
below ``RES = 1``, because their 16 decision rows and 7 fixed words do not
depend on the order, so no reduced four-lane closure comes near the 30,000
cells that route in about an hour here. Slack in ps
before placement (setup at WC, hold at BC):

.. list-table::
   :header-rows: 1

   * - path group of ``syn/loop_paths.tcl``
     - closure, ``RES = 1``
   * - quantizer loop to base
     - 332.0
   * - quantizer loop to state
     - 337.5
   * - stage A to flag
     - 485.7
   * - stage A to resolved state
     - 328.1
   * - stage B to state
     - 369.4
   * - stage B to base
     - 230.6
   * - base to flag
     - 471.1
   * - restart control to masks
     - 264.9
   * - restart control to trees
     - 237.5
   * - overload restart to trees
     - 1279.5
   * - reg2reg, in2reg, reg2out (hold)
     - 230.6, 882.9, 857.9 (32.6, 73.4, 121.8)

After the late decision term moved behind the pair registers (*Loop
coefficient design*, section "Late decision term after the base register"),
we ran the same synthesis on commit ``ab294d7``. It gives 82,437 cells and
11,441 um2. The base and state groups of ``syn/loop_paths.tcl`` now also hold
the half words of the late terms and the decision copies, so the quantizer
loops end at the decision copies and stage A starts at them. At ``RES = 1``
the base group has 1,173 registers (228 pair, 929 half word and 16 copy
flops) and the state group 519 (98, 417 and 4). Slack in ps before placement:

.. list-table::
   :header-rows: 1

   * - path group of ``syn/loop_paths.tcl``
     - before, as above
     - with the late decision term
   * - quantizer loop to base
     - 332.0
     - 385.9
   * - quantizer loop to state
     - 337.5
     - 385.9
   * - stage A to flag
     - 485.7
     - 360.5
   * - stage A to resolved state
     - 328.1
     - 429.7
   * - stage B to state
     - 369.4
     - 402.7
   * - stage B to base
     - 230.6
     - 365.7
   * - base to flag
     - 471.1
     - 462.8
   * - restart control to masks
     - 264.9
     - 385.3
   * - restart control to trees
     - 237.5
     - 391.6
   * - overload restart to trees
     - 1279.5
     - 1278.7
   * - reg2reg, in2reg, reg2out (hold)
     - 230.6, 882.9, 857.9 (32.6, 73.4, 121.8)
     - 360.5, 883.0, 820.2 (32.6, 73.4, 121.8)

The worst register path is now stage A to the flag, from a state decision
copy through the select, the late 3:2 level and the state compare of
``hk_stab``. The quantizer loop starts at a base decision copy. Each of its
bits selects among the eight half words in every bit of the lane, and before
placement synthesis drives it through five buffers (about 250 ps of the
path). The restart control to masks group has the same logic as before and
still moved by 120 ps, because ABC maps the whole design against its own
worst path, so a difference of that size between two runs is not due to the
change alone. The closure was not laid out again after the change. The
run came before each late term took a restart copy of its own (commit
``b5e42bf``), so in its netlist the half words of the base lanes share one
clear net, as do those of the state entries. No synthesis was run after that
commit.

The layout of the closure (``NUM_CORES=2 make pnr-hk_loop_closure``) runs
the stock flow up to the global route (``grt``) and stops there, because the
detailed router needs more memory than these machines have at this size. The
detailed route of ``make pnr-hk_seq`` peaked at 9.8 GB for 32,131 cells. It was run twice. The
first run (RTL of commit ``7ad36e8``) reached the clock tree, and its global
route was stopped before it reported. The second run (RTL of commit
``2691674``) went to the end of the global route and failed there with
congestion. Worst slack in ps at each stage of the second run, from the
flow's own reports:

.. list-table::
   :header-rows: 1

   * - stage
     - instances
     - setup WC
     - hold BC
     - worst setup path
   * - synthesis, no wires, ideal clock
     - 79,024 cells, 10,768 um2
     - 230.6 (``make timing-loop-closure``)
     - 32.6
     - stage B into ``lf_base_sum``
   * - floorplan, 41 % utilization of a 26,878 um2 core
     - 85,460
     - 245.7
     - 32.6
     - \-
   * - detailed placement, estimated wires, ideal clock
     - 86,337
     - 9.7
     - 33.0
     - ``swap_lane`` of ``hk_lf_seg``
   * - clock tree, propagated clock (setup skew 59.9 ps)
     - 100,340, with 13,224 hold buffers
     - 4.8
     - 0.0
     - ``rst_n`` recovery through the hold buffers on the reset input. The worst
       data path is ``lf_base_sum`` to ``lf_base_carry`` (the quantizer loop)
   * - global route
     - 97,673 nets routed
     - not reported
     - not reported
     - failed with a total overflow of 13,070 (M2 to M7, at most 7 per cell
       of the routing grid), at 27 % of the routing resources

The first run had +49.1 ps after placement and +37.5 ps after the clock tree
(skew 56.1 ps, 13,990 hold buffers), with the quantizer loop from
``lf_base_carry`` to ``lf_base_sum`` as its worst path. The overflow is
local, since the design uses 27 % of the routing resources in all. The third
and fourth runs below find where it sits and remove its cause.

Hold buffers and congestion of the closure
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A third run of the same flow on the RTL of commit ``367b344`` (no file of
``syn/hk_loop_closure.f`` differs from ``2691674``) reproduced the second run to the figure: 13,224 hold
buffers and a total overflow of 13,070. With the flow's snapshot of the clock
tree before its timing repair (``CTS_SNAPSHOTS=1``) and the stage reports of
``syn/stage_report.tcl``, the cause is plain. Before the repair, 4,643
endpoints missed hold at BC, by up to 233.1 ps, and every one of those paths
started at an input port:

.. list-table::
   :header-rows: 1

   * - start of the path
     - endpoints
     - worst hold slack at BC, ps
   * - ``rst_n`` (removal at the asynchronous resets)
     - 2,347
     - -136.9
   * - ``const_shift`` (enable of the constant chain)
     - 1,580
     - -121.4
   * - ``xt_*`` (x-term words, 8 ports)
     - 648
     - -233.1
   * - ``reg_dither_seed``, ``seq_*``, ``time_*``, ``const_word``
     - 68
     - -230.8

No register-to-register path missed hold. The port budgets of
``syn/constraint.sdc`` are measured from the clock edge at the ``clk`` pin, so
an input may change 83.4 ps after that edge, while the clock tree reaches the
registers 259 ps to 317 ps after it at BC. The repair step closed each gap
with a chain of ``BUFx2`` cells at the register. In the failed global route,
3,960 of the 6,353 cells inside congested routing cells are such buffers, and
the congestion sits in a strip along the edge where the input pins are
placed, 141 um to 166 um in x and 25 um to 78 um in y, around the harness's
input registers (``xt_*_q``, ``reg_dither_seed_q``), the dither registers of
``hk_qz`` and the reset buffers. The nets through it are the hold chains of
the ``xt_*`` inputs and the buffered reset net (``syn/congestion_summary.py``
and ``syn/congestion_nets.tcl`` on the failed route).

In the block every closure port is driven or read by a register on the same
clock tree: ``hk_lf_xterm``, ``hk_lf_cset``, ``hk_seq`` or the reset
synchronizer. The closure layouts therefore measure their port budgets from
the clock pin of one harness register (``syn/constraint_closure.sdc``, with
``-reference_pin``), which the clock tree reaches like every other register.
Timed that way, the same snapshot has no hold miss: +18.4 ps at BC and
+23.5 ps at WC before any repair.

The fourth run (``NUM_CORES=2 make pnr-hk_loop_closure``, RTL of commit
``cdbea75``, whose loop is still that of the second run) uses these
constraints and is otherwise the same flow. It took 37 min and peaked at
2.2 GB. The clock tree stage inserted no hold buffer, and the global route
finished with no overflow at 17.4 % of the routing resources and 531,619 um of
wire (814,842 um in the failed run). Slack in ps from the stage reports, setup
at WC:

.. list-table::
   :header-rows: 1

   * - path group
     - detailed placement
     - clock tree, before repair
     - clock tree, after repair
   * - quantizer loop to base
     - 9.7
     - -4.1
     - 4.8
   * - quantizer loop to state
     - 52.2
     - 27.5
     - 39.6
   * - stage A to flag
     - 377.5
     - 371.3
     - 371.3
   * - stage A to resolved state
     - 192.0
     - 177.8
     - 177.8
   * - stage B to state
     - 83.4
     - 66.5
     - 66.5
   * - stage B to base
     - 43.6
     - 23.7
     - 23.7
   * - base to flag
     - 357.3
     - 349.7
     - 349.7
   * - restart control to masks
     - 118.0
     - 81.0
     - 81.0
   * - restart control to trees
     - 99.6
     - 90.1
     - 90.1
   * - overload restart to trees
     - 783.5
     - 776.0
     - 776.0
   * - whole design, hold at BC
     - 33.0
     - 18.4
     - 18.4

Every loop group keeps at least 55.6 ps of hold slack at BC after the clock
tree (restart control to masks), and the clock skew is 59.9 ps for setup at
WC. After the global route and the flow's repair on its parasitics the worst
setup slack is +1.2 ps (``y_d1`` into ``lf_state_sum``, a state tree's
decision row) and the worst register hold slack +25.4 ps. So the closure at
one resonator now routes globally, but three of its loop groups keep less than
the 50 ps that the rule asks for after the clock tree. Its detailed route
(``RESUME=1 NUM_CORES=6 make pnr-hk_loop_closure LOOP_CLOSURE_STAGE=finish``,
alone on the machine) does not fit. The kernel's out-of-memory killer stopped
it after 13 min 37 s at 24.2 GB, all the memory of the machine, after 90 % of
the first iteration with 10,137 violations left for the later iterations to
repair. The detailed route of ``make pnr-hk_seq`` peaked at 9.8 GB for
32,131 cells, and the closure has 84,083 cells after the global route.

Loop closure at four resonators, placed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The closure at the shipped resonator count (``make pnr-hk_loop_closure_r4``,
the same harness with ``RES = 4``) is placed and given its clock tree with the
stock flow, and not routed. The flow's snapshot before the timing repair of
the clock tree stage is kept, and ``syn/stage_report.tcl`` reports the loop
path groups of ``syn/loop_paths.tcl`` on the detailed placement (estimated
wires, ideal clock) and on the clock tree (estimated wires, propagated clock).

The first run was on the RTL of commit ``367b344``, in which no file of
``syn/hk_loop_closure.f`` differs from the runs at one resonator, with ``NUM_CORES=4`` while other layouts shared the machine. Synthesis gave
268,931 cells and 36,391 um2, 3.4 times the closure at one resonator, and
placement 312,882 cells with 18,112 registers at 40 % utilization. Synthesis
to detailed placement took 1 h 22 min and peaked at 4.2 GB, and the clock tree
(19,088 sinks, 8 to 9 buffer levels) took 3 min. Its port budgets were still
measured from the ``clk`` pin up to the detailed placement, where the clock
is ideal and the reference pin adds nothing. Before the clock tree, the
placement's constraints were rewritten with ``syn/constraint_closure.sdc``
and the flow was resumed at the clock tree. Slack in ps, setup at WC:

.. list-table::
   :header-rows: 1

   * - path group
     - detailed placement
     - clock tree, before repair
   * - quantizer loop to base
     - -225.0
     - -253.0
   * - quantizer loop to state
     - -266.9
     - -302.6
   * - stage A to flag
     - 93.7
     - 86.2
   * - stage A to resolved state
     - 41.3
     - 14.3
   * - stage B to state
     - -361.5
     - -408.7
   * - stage B to base
     - -385.5
     - -411.5
   * - base to flag
     - 208.6
     - 187.9
   * - restart control to masks
     - -121.1
     - -140.7
   * - restart control to trees
     - -198.0
     - -215.7
   * - overload restart to trees
     - 556.5
     - 528.7
   * - whole design, setup WC (TNS)
     - -385.6 (-171,093.6)
     - -411.5 (-196,891.4)
   * - whole design, hold BC
     - 33.3
     - -17.2, at 63 endpoints of ``xt_st_d1`` and ``xt_st_d2``
   * - clock skew, setup WC and hold BC
     - ideal clock
     - 97.4 and 99.7

Every loop group keeps positive hold slack at BC after the clock tree (at
least 57.9 ps, restart control to masks). The flow's timing repair of the
clock tree stage ran for 29 min and left the worst setup slack at -259.2 ps
after 1,500 iterations, and we stopped it there, so the repaired tree has no
figures. So the shipped loop misses the rule of at least 50 ps after the
clock tree in seven of its ten groups, by up to 461.5 ps.

The worst path tells why. Stage B to base starts at a register in a product
of the state tree of entry 5 and ends at ``lf_base_sum``, a register of a base
tree. The first 580 ps of it are buffers that carry a resolved state bit
across the core. Every product of the loop core is meant to hold its own copy
of the resolved state word (72 products of 26 bits at ``RES = 4``), but a
flat synthesis merged the copies of each word into one register, because
they have the same inputs. The netlist has 208 such registers at
``RES = 4`` (8 words of 26 bits) and 52 at ``RES = 1``, one per state bit,
and each of them drives products in up to twelve trees. The copies are now
kept as modules of their own (``hk_copy_en``, commit ``03ab178``). The
quantizer loop loses its margin the same way, on the buffers of the base
words and of the decisions, which the late decision term takes out of the
recursion.

Two changes followed, and each was placed the same way, with the closure
constraints from the start and ``NUM_CORES=3``. The second run (commit
``03ab178``) keeps the product copies of the resolved state. The third run
(commit ``1436624``) has the kept copies and the late decision term (*Loop
coefficient design*, section "Late decision term after the base register").
Each took about 1 h from synthesis to the clock tree snapshot. Slack in ps,
setup at WC, on the detailed placement and on the clock tree before the
flow's repair:

.. list-table::
   :header-rows: 1

   * - path group
     - first run, placement
     - first run, clock tree
     - kept copies, placement
     - kept copies, clock tree
     - with the late term, placement
     - with the late term, clock tree
   * - quantizer loop to base
     - -225.0
     - -253.0
     - -336.3
     - -355.2
     - -139.6
     - -150.7
   * - quantizer loop to state
     - -266.9
     - -302.6
     - -312.3
     - -351.6
     - -124.6
     - -155.8
   * - stage A to flag
     - 93.7
     - 86.2
     - 115.3
     - 91.6
     - -147.1
     - -163.7
   * - stage A to resolved state
     - 41.3
     - 14.3
     - -174.8
     - -178.9
     - -117.9
     - -157.1
   * - stage B to state
     - -361.5
     - -408.7
     - -7.5
     - -43.3
     - 28.1
     - 2.2
   * - stage B to base
     - -385.5
     - -411.5
     - -228.2
     - -250.6
     - -183.5
     - -192.7
   * - base to flag
     - 208.6
     - 187.9
     - -185.7
     - -211.6
     - -31.2
     - -56.2
   * - restart control to masks
     - -121.1
     - -140.7
     - -29.0
     - -57.4
     - -31.0
     - -78.5
   * - restart control to trees
     - -198.0
     - -215.7
     - -238.3
     - -247.4
     - -56.0
     - -71.3
   * - overload restart to trees
     - 556.5
     - 528.7
     - 766.5
     - 736.4
     - 723.9
     - 702.7
   * - whole design, setup WC (TNS)
     - -385.6 (-171,093.6)
     - -411.5 (-196,891.4)
     - -336.3 (-141,390.4)
     - -355.2 (-165,398.8)
     - -183.5 (-13,695.9)
     - -192.7 (-26,915.9)
   * - whole design, hold BC
     - 33.3
     - -17.2
     - 33.0
     - -25.6
     - 33.0
     - 11.6
   * - cells after placement, registers
     - 312,882, 18,112
     - \-
     - 292,071, 19,776
     - \-
     - 284,737, 22,410
     - \-

The flow's timing repair of the clock tree stage finished in 25 min in the
second run, at -184.9 ps of setup slack at WC (TNS -92,559.9 ps) with 156 hold
buffers (the flow's own report, ``4_cts_final.rpt``).

The third run's repair took 39 min and ended at -102.5 ps in the flow's
report (-106.5 ps and TNS -2,376.2 ps in the stage report, which estimates
the wires again), with no hold buffer. The whole run took 1 h 44 min with its
three stage reports and peaked at 4.6 GB. After that repair, in ps, setup at
WC and hold at BC:

.. list-table::
   :header-rows: 1

   * - path group
     - setup WC
     - hold BC
   * - quantizer loop to base
     - -63.4
     - 188.5
   * - quantizer loop to state
     - -106.5
     - 228.3
   * - stage A to flag
     - -12.2
     - 166.6
   * - stage A to resolved state
     - -41.4
     - 129.2
   * - stage B to state
     - 2.2
     - 186.8
   * - stage B to base
     - -23.3
     - 210.9
   * - base to flag
     - 3.5
     - 232.2
   * - restart control to masks
     - -2.3
     - 49.6
   * - restart control to trees
     - -6.6
     - 44.8
   * - overload restart to trees
     - 702.7
     - 129.5

The kept copies (1,872 product registers in the netlist instead of 208) take
stage B from -411.5 to -43.3 ps, because each tree now reads the resolved
state from registers beside it. The wire moves into stage A, which now loads
up to nine copies of each word across the core, so stage A to the resolved
state drops from +14.3 to -178.9 ps, and the whole design gains only 56 ps.
The late decision term takes the decision fanout out of the quantizer
recursion. With it the total negative slack at the clock tree falls from
-165,398.8 to -26,915.9 ps, and the quantizer loop moves from -355.2 to
-150.7 ps. Its worst path now runs from the decision copy of base lane 1
through the select, the two 3:2 levels, the sign and the decision chain to
the decision copy of lane 0. Stage A, which gained the late word of the
state, and the decision copies of the state entries, which are a register
across the core from ``hk_qz``, are now as short as the quantizer loop.
Placement spread the 285,000 cells of the closure over a core of 95,107 um2
(about 308 um on a side), and
every loop path that crosses the core still loses 150 ps to 400 ps to wires
and buffers between the estimate before placement and the clock tree. No
closure at four resonators meets the rule of at least 50 ps after the clock
tree. The hold misses of the first two runs at the clock tree (at most
-25.6 ps at BC, before the repair) are all on the harness's inputs and its
constant chain.

One-lane loop closure of OSC1, placed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot core of OSC1 (``hk_lf_slot`` at ``RES = 4``, as OSC1 ships it) was
placed with its clock tree like the four-lane loop, and not routed. The slot
core alone could not be placed: the flow's pin placement refused it
(``PPL-0024``), because its 26,443 ports, almost all constant set bits, need
more than the 14,236 pin places of its die. So the one-lane closure
``syn/hk_slot_closure.v`` (``make pnr-hk_slot_closure``) holds the slot core,
``hk_qz`` at one lane and ``hk_stab`` at one lane, wired as ``hk_loop`` wires
them at one lane. Its control inputs enter through registers, and the
constant sets are one register chain of 25,444 bits loaded a word at a time,
which stands in for the word registers of ``hk_lf_cset``. Its ports are timed
from the clock pin of its input register ``time_restart_early_q``
(``syn/constraint_closure.sdc``), and ``syn/paths_hk_slot_closure.tcl`` sorts
its registers into the groups below.

The run was on the RTL of commit ``413a339`` (the slot core's RTL is that of
``93d44e9``), with ``NUM_CORES=4`` while three whole-build syntheses and CI
shared the machine. Synthesis gave 430,495 cells and 61,916 um2 (the slot core
322,476 cells and 49,300 um2), and the core is 393 um square at 40 %
utilization. Placement ended with 422,690 core cells and 34,103 registers.
Synthesis took 17 min, the floorplan 5 min and placement 52 min (global
placement 26 min), with a peak of 5.9 GB. The clock tree, with 34,103
sinks, took 3 min.
The stage reports of the detailed placement and of the clock tree before
repair were taken beside the flow with ``syn/stage_report.tcl`` and the
register groups of commit ``1319958``. Slack in ps,
setup at WC and hold at BC:

.. list-table::
   :header-rows: 1

   * - path group
     - detailed placement, setup and hold
     - clock tree before repair, setup and hold
   * - tree cycle to state
     - -154.5, 67.7
     - -188.7, 41.3
   * - tree cycle to base and oscillator pair
     - -185.1, 68.8
     - -231.5, 41.1
   * - tree cycle to partial base
     - -196.5, 79.0
     - -269.3, 72.2
   * - results to slot memory and copies
     - -177.4, 74.6
     - -201.9, 43.5
   * - results to results
     - -155.8, 47.2
     - -164.2, 47.8
   * - quantizer loop (base pair through ``hk_qz`` into the core)
     - -155.8, 177.5
     - -164.2, 167.8
   * - base pair to quantizer
     - 528.4, 162.1
     - 532.2, 160.7
   * - quantizer to core
     - 212.5, 68.9
     - 207.0, 53.3
   * - state to overload flag
     - -26.5, 110.6
     - -46.4, 98.1
   * - overload restart to core
     - 145.8, 94.7
     - 96.7, 89.5
   * - control to core
     - -96.1, 33.3
     - -147.4, 33.4
   * - constant chain to core (harness)
     - 486.3, 54.7
     - 452.2, -6.8
   * - harness inputs to core
     - 286.2, 32.8
     - 244.0, 32.5
   * - whole design, setup WC (TNS), hold BC
     - -196.5 (-63,397.9), 32.8
     - -269.3 (-99,323.6), -20.2 at 61 endpoints of the constant chain
   * - clock skew, setup WC and hold BC
     - ideal clock
     - 94.1 and 109.8

The tree cycle starts at the selection registers of ``hk_lf_slot_sel``
(``sel_r1_digits``, ``sel_r0_digits``, ``sel_f_digits``) and the state copies,
and it ends at the partial base, the base and the state pair. It had +72.0 ps
in ``make synth-osc1`` and loses about 270 ps to wires and the clock tree
across the 393 um core, so the slot core misses the rule of at least 50 ps
after the clock tree in eight of its eleven groups (the two harness groups
left out), by up to 319.3 ps. The only hold
miss starts in the harness's constant chain. The flow's timing repair of the
clock tree stage brought the worst setup slack from -269.3 to -221.5 ps in
its first 86 iterations and no further: after 1,620 iterations and 40 min it
stood at -222.5 ps (TNS -93,064.3 ps at 1,119 endpoints), and we stopped it
there, so the repaired tree has no figures and no stage report.

The cycle has no pipeline stage to spare (see Slot core tree cycle), so a fix
changes the slot core's block machine, as the late decision term did for the
four-lane core, and needs its own plan and review first.

What was not laid out
~~~~~~~~~~~~~~~~~~~~~

A unit is laid out whole only if it has no more than about 40,000 cells, so
that a layout takes about an hour on two cores. The cell counts below are
from synthesis runs (``NUM_CORES=1 syn/run_flow.sh <unit> synth`` on the
RTL of commit ``a89d256``, before the restart copies, unless noted).

.. list-table::
   :header-rows: 1

   * - design
     - cells after synthesis
     - why it was not laid out
   * - ``hk_nco``
     - 84,619
     - too large to lay out whole, its submodules are laid out instead
       (section "Submodules of hk_nco and hk_obs")
   * - ``hk_obs``
     - 96,979 (earlier run, see above)
     - too large to lay out whole, its submodules are laid out instead
       (section "Submodules of hk_nco and hk_obs")
   * - loop slice (``hk_loop`` with ``hk_lf``, ``hk_qz`` and ``hk_stab``)
     - 714,961 (earlier run)
     - too large, and the slice is not a unit of the block
   * - loop closure at one resonator (``hk_loop_closure``)
     - 79,024
     - routed globally with no overflow since the closure constraints, and
       not detail-routed (section "Hold buffers and congestion of the
       closure")
   * - loop closure at four resonators (``make pnr-hk_loop_closure_r4``)
     - 268,931 (first run)
     - placed with its clock tree and not routed, far past what the detailed
       router fits here (section "Loop closure at four resonators, placed")
   * - slot core at the shipped order (``hk_lf_slot`` with ``RES = 4``)
     - 322,476 in the one-lane closure (``make pnr-hk_slot_closure``, 430,495
       with the harness)
     - placed with its clock tree and not routed (section "One-lane loop
       closure of OSC1, placed"); alone it has more ports than its die has
       pin places
   * - ``hk_tx4`` and ``hk_osc1``
     - 976,399 and 664,135 (commit ``93d44e9``)
     - whole builds, far too large for this flow on two cores

Netlist simulation
------------------

The netlist of ``make synth`` is simulated in two ways, both outside CI. The
first run checks that the synthesized logic computes what the RTL computes,
and the second that it comes out of reset with known outputs from a power-up
state in which every flip-flop is unknown.

.. list-table::
   :header-rows: 1

   * - command
     - simulator
     - what it checks
   * - ``make netlist-sim``
     - Verilator
     - the tests of ``NETLIST_TESTS`` on one image of the netlist, the top-level
       testbench without the bound checkers, every output bit against the model
   * - ``make netlist-xreset``
     - Icarus
     - ``s_axis_tready``, ``pready``, ``pslverr``, ``out_lane``,
       ``out_marker`` and ``irq`` from unknown flip-flops through reset, and
       ``s_axis_b_tready`` in TX4D

``NETLIST_BUILD`` picks the netlist, and with it the testbench and the tests
that ``NETLIST_TESTS`` holds unless it is given:

.. list-table::
   :header-rows: 1

   * - ``NETLIST_BUILD``
     - netlist
     - testbench
     - default ``NETLIST_TESTS``
     - X check
   * - ``tx4`` (default)
     - ``make synth``
     - ``tb_hk_tx4``
     - ``tx4_e2e_order2``, ``tx4_cmd_flush``, ``tx4_load_ingress``, ``tx4_prep_status``
     - ``tb_hk_tx4_xreset``
   * - ``osc1``
     - ``make synth-osc1``
     - ``tb_hk_osc1``
     - ``osc1_tones_n1``, ``osc1_cmd_flush``, ``osc1_prep_status``
     - ``tb_hk_osc1_xreset``
   * - ``tx4d``
     - ``make synth-tx4d``
     - ``tb_hk_tx4`` with ``HK_TB_TX4D``
     - ``tx4d_e2e_order8``, ``tx4d_cmd_flush``, ``tx4d_load_ingress``, ``tx4d_prep_status``
     - ``tb_hk_tx4d_xreset``

Both commands read ``build/syn/<top>/results/asap7/<top>/base/1_2_yosys.v``
of their build unless ``NETLIST`` names another file, and they take the cells
from ``$FLOW_HOME``. Every test runs in its own folder
``build/netlist/<top>/<test>`` with the scenario script, seed and plusargs of
its RTL test. The command prints PASS or FAIL for each test, and it fails when
any test fails or does not run. The tests of a list share one image, so each
must have the Verilator flags of its build, and a list that breaks this is
refused before the image is built. For example ``tx4_two_instance`` cannot be
listed, because of its ``HK_PAIR`` define. As in the RTL tests, a test with
STATUS runs fails unless the image takes ``+prep_runs`` and the scenario has
written the runs file.

The X checks of the three builds follow the same rules. The TX4D one holds
band B's stream port idle as well and checks ``s_axis_b_tready``, which must
be low in reset (*Hakodate-DSM interface specification*, section "TX4D
build", Sync, reset and flush). In TX4D the loop core and the x-term section
are taken from the RTL by default, as in TX4.

The sample memory is a black box in the netlist. Its model in
``dv/netlist/fakeregfile_128x64.v`` follows the pin list of the macro's Liberty
and LEF files. It has one write port with a bit mask and one read port, and
it returns the row one clock edge after the address when ``ren_in`` is high,
as ``hk_ram_1r1w`` expects. A row written on the same edge reads its old
contents, and an unknown enable or address spoils every row it could reach.

Cell models
~~~~~~~~~~~

Verilator does not read the cells of the library. Instead
``dv/netlist/netlist_cells.py`` writes every cell instance as the Verilog of
its Liberty function, taken from the RVT libraries of the slow corner that
synthesis maps to. A flip-flop becomes an ``always`` block with its
asynchronous reset and set in the sensitivity list. The reason is the time
Verilator takes to inline cell instances, which grows with the square of the
cells in a module. A test netlist of 35,000 cells in one module spent 8.9 s in
that pass and one of 70,000 cells 89 s, and one of 245,000 cells had not
finished after 8 minutes. With the cells written out, the 108,610 cells of
``hk_obs`` build in 4 minutes and 0.9 GB. Verilator does accept the library's
own models, and four of the ``hk_ing`` unit tests passed with them as well,
but they ran about 16 times slower than models written from the Liberty functions.

Icarus takes the library's own models (``*RVT*.v`` and ``empty.v``), so
unknown values propagate as the library defines. It needs about 13 KB of
memory per cell to compile them (8.6 GB for the 661,976 cells of
``hk_osc1`` and 12.4 GB for the 976,720 cells of ``hk_tx4``), which this
machine can give only when it is not shared. With ``NETLIST_RTL_PATH`` empty
the check runs on the whole netlist, as it did for both builds. By default it
runs on the
``hk_tx4`` netlist with the loop core (``u_core``) and the x-term
section (``u_xterm``) of ``hk_lf`` taken from the RTL
(``dv/netlist/netlist_piece.py``, ``NETLIST_RTL_PATH``, whose default names
the paths under ``u_core`` of the current RTL; the run below on the netlist of
commit ``47de401`` gave the older paths without ``u_core``). These are the two
sections of ``hk_lf`` that synthesis keeps as modules, with 636,710 of the
996,046 cells. Every other unit and the rest of ``hk_lf``,
``hk_qz`` and ``hk_stab`` among them, is simulated at the gate level. The
check drives ``rst_n`` unknown for 8 cycles, low for 16 and high for 300,
with the other inputs idle, and then reads ``ID`` and writes to it. At every
cycle from the fall of ``rst_n`` the six outputs must have no X or Z bit, and
while the block is in reset they must hold the values of the specification
(section "Clock and reset"). The read must return ``ID`` and the write must
complete with PSLVERR.

Before the netlist of the whole block existed, the flow was tried on unit
netlists made with ``syn/run_flow.sh``. The ``hk_ing`` netlist (6,975 cells
and the macro) passed all 13 ingress unit tests with the converted cells, and
the hierarchical ``hk_obs`` netlist (108,610 cells) passed ``obs_ratios``.

Results
~~~~~~~

The netlists of ``make synth``, ``make synth-osc1`` and ``make synth-tx4d``
on commit ``b24f672`` were made with ``SYNTH_HIERARCHICAL=1`` and
``NUM_CORES=2``. They hold the kept product copies, the late decision term
and the flush count and preparation status changes. The X checks of these
netlists ran with the default ``NETLIST_RTL_PATH``, so the loop core and the
x-term section (TX4, TX4D) or the slot core (OSC1) come from the RTL. With
``NETLIST_RTL_PATH`` empty the X check also ran on the whole ``hk_tx4`` and
``hk_osc1`` netlists. The whole ``hk_tx4d`` netlist was not X-checked.

.. list-table::
   :header-rows: 1

   * - run
     - design
     - result
     - time and memory
   * - ``make netlist-sim``
     - ``hk_tx4``, 987,943 cells and the macro
     - 4 of 4 pass, 0 errors: ``tx4_e2e_order2`` 44,076 checks,
       ``tx4_cmd_flush`` 157,389, ``tx4_load_ingress`` 82,836,
       ``tx4_prep_status`` 154,121 with both STATUS runs
     - build 28 min, 9.1 GB; runs 1.9 to 7.1 min, 0.1 GB
   * - ``make netlist-xreset``
     - ``hk_tx4``, ``u_core`` and ``u_xterm`` of ``hk_lf`` from the RTL
       (633,149 cells left out)
     - pass, 339 cycles checked, no unknown bit, reset values, ``ID`` read
       and refused write
     - compile 4.1 min, 4.8 GB; run 9.9 min, 1.8 GB
   * - ``NETLIST_BUILD=osc1 make netlist-sim``
     - ``hk_osc1``, 663,382 cells and the macro
     - 3 of 3 pass, 0 errors: ``osc1_tones_n1`` 20,232 checks,
       ``osc1_cmd_flush`` 71,921, ``osc1_prep_status`` 111,526
     - build 48 min, 6.2 GB; runs 1.1 to 5.6 min
   * - ``NETLIST_BUILD=osc1 make netlist-xreset``
     - ``hk_osc1``, slot core from the RTL
     - pass, 339 cycles checked, no unknown bit, reset values, ``ID`` read
       and refused write
     - compile 1.3 min, 4.3 GB; run 4.1 min, 1.6 GB
   * - ``NETLIST_BUILD=tx4d make netlist-sim``
     - ``hk_tx4d``, 1,130,564 cells and the macro
     - 4 of 4 pass, 0 errors: ``tx4d_e2e_order8`` 74,930 checks,
       ``tx4d_cmd_flush`` 221,053, ``tx4d_load_ingress`` 342,795,
       ``tx4d_prep_status`` 211,885 with both STATUS runs
     - build 37 min, 10.2 GB; runs 3.1 to 15.7 min, 0.1 GB
   * - ``NETLIST_BUILD=tx4d make netlist-xreset``
     - ``hk_tx4d``, ``u_core`` and ``u_xterm`` of ``hk_lf`` from the RTL
       (634,061 cells left out)
     - pass, 339 cycles checked, no unknown bit, reset values, ``ID`` read
       and refused write
     - compile 1.8 min, 6.6 GB; run 5.2 min, 2.5 GB
   * - ``NETLIST_RTL_PATH= make netlist-xreset``
     - whole ``hk_tx4`` netlist, 987,943 cells at the gate level
     - pass, as above
     - compile 3.0 min, 12.6 GB; run 8.1 min, 4.7 GB
   * - ``NETLIST_BUILD=osc1 NETLIST_RTL_PATH= make netlist-xreset``
     - whole ``hk_osc1`` netlist, 663,382 cells at the gate level
     - pass, as above
     - compile 2.4 min, 8.6 GB; run 5.3 min, 3.2 GB

The builds shared the machine with each other and with a CI run, so their
times are upper bounds.

Earlier runs
~~~~~~~~~~~~

Both whole netlists of ``make synth`` and ``make synth-osc1`` on commit
``93d44e9``, the commit of the timing figures then, pass their short top-level
test and the X check. The same four runs passed first on the netlists of
commit ``2691674``, which differs only in the flush count of ``hk_seq``. A
first Verilator build of the ``hk_tx4`` netlist of ``47de401`` was stopped at
7.3 GB when the shared machine had 4 GB left, and one of
``2691674`` was stopped at 8.7 GB while two syntheses and a layout were
running. The whole ``hk_tx4`` netlist took 12.4 GB in Icarus, so its X
check needs a machine with no other large run.

.. list-table::
   :header-rows: 1

   * - run
     - design
     - result
     - time and memory
   * - ``make netlist-sim``, Verilator, converted cells
     - whole ``hk_tx4`` netlist of ``93d44e9``, 976,399 cells and the macro
     - ``tx4_e2e_order2`` passes, 44,076 checks of output bits, reads and ``irq`` against the model, 0 errors
     - build 25 min, 9.0 GB; run 1.8 min, 0.1 GB
   * - ``NETLIST_RTL_PATH= make netlist-xreset``, Icarus, library models
     - whole ``hk_tx4`` netlist of ``93d44e9``, 976,398 cells at the gate level
     - pass, 339 cycles checked, no unknown bit, reset values, ``ID`` read and refused write
     - compile 2.5 min, 12.4 GB; run 7.3 min, 4.6 GB
   * - ``NETLIST_BUILD=osc1 make netlist-sim``, Verilator, converted cells
     - whole ``hk_osc1`` netlist of ``93d44e9``, 664,135 cells
     - ``osc1_tones_n1`` passes, every output bit, marker, irq and read equal to the model
     - build 22 min, 6.2 GB; run 50 s
   * - ``NETLIST_BUILD=osc1 NETLIST_RTL_PATH= make netlist-xreset``, Icarus, library models
     - whole ``hk_osc1`` netlist of ``93d44e9``, 664,135 cells at the gate level
     - pass, 339 cycles checked, no unknown bit, reset values, ``ID`` read and refused write
     - compile 2.0 min, 8.6 GB; run 5.0 min, 3.2 GB
   * - ``make netlist-xreset``, Icarus, library models
     - ``hk_tx4`` netlist of ``47de401``, 359,336 cells at the gate level, ``u_core`` and ``u_xterm`` from the RTL
     - pass, 339 cycles checked, no unknown bit, reset values, ``ID`` read and refused write
     - compile 63 s, 4.9 GB; run 3.5 min, 1.8 GB
   * - ``hk_ing`` unit tests, Verilator, converted cells
     - ``syn/run_flow.sh hk_ing synth``, 6,975 cells and the macro (RTL of ``a89d256``)
     - 13 of 13 pass
     - build 56 s, 0.3 GB
   * - ``obs_ratios``, Verilator, converted cells
     - ``SYNTH_HIERARCHICAL=1 syn/run_flow.sh hk_obs synth``, 108,610 cells (RTL of ``a89d256``)
     - pass, 40,000 cycles, 240,000 values
     - build 4.0 min, 0.9 GB; run 17 s
   * - ``hk_obs`` from unknown flip-flops through reset, Icarus, library models
     - the same netlist with the first channel's CIC from the RTL, 82,472 cells
     - ``obs_busy`` and the low power byte unknown before reset, and busy, done, aborted, end and the low power byte known after it
     - compile 12 s, 1.1 GB; run 18 s, 0.4 GB
   * - ``tb_hk_tx4_xreset`` on the RTL, Verilator
     - RTL of ``47de401``
     - pass, 339 cycles, reset values, ``ID`` read and refused write
     - (two-state, so the X checks cannot fail here)

The Verilator images of the whole netlists took 18 and 23 minutes and 6.2
and 9.0 GB, with the long port concatenations of the netlist broken over
several lines by ``netlist_cells.py``, since Verilator reads at most 40,000
tokens a line.
