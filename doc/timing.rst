Synthesis and timing
====================

The block is synthesized with the OpenROAD flow scripts for the ASAP7 platform
and timed with OpenSTA at 600 MHz (a period of 1667 ps). Setup is checked at
the slow corner (WC, the SS libraries) and hold at the fast corner (BC, the FF
libraries), both with the RVT cells. The target is no negative slack at
either corner. The sample memory is the ``fakeregfile_128x64`` macro, which
``hk_ram_1r1w`` places when ``HK_ASAP7`` is defined.

So far we stop after synthesis. The netlist has the buffers that ABC inserts
for fanout, but no placement, wires or clock tree, so the figures below are
an early view of the logic depth and not a signoff.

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
     - ``syn/hk_loop_slice.v`` with ``hk_lf``, ``hk_qz`` and ``hk_stab``
   * - ``make synth``
     - ``hk_tx4``
     - ``rtl/hk_tx4.f``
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
(``u_lf``, ``u_seq`` and so on), and the loop slice adds the named loop paths
below.

Results
-------

Figures are in ps as reported by OpenSTA, with the synthesized netlist, an
ideal clock and no wire load. A dash means the group has no path.

Register block (hk_reg)
~~~~~~~~~~~~~~~~~~~~~~~

This run was made with ``syn/run_flow.sh hk_reg synth`` and the files
``rtl/hk_reg.v``, ``rtl/hk_reg_bank.v`` and ``rtl/hk_reg_cnt.v``, to bring up
the flow on a small unit. It has 9,515 cells and 1,290 um2, of which 1,448
are flip-flops (549 um2).

.. list-table::
   :header-rows: 1

   * - group
     - setup slack, WC
     - hold slack, BC
     - worst setup path
   * - ``reg2reg``
     - 875.6
     - 40.8
     - ``u_cnt.g_cnt[9].count_q[7]`` to ``count_q[30]``, the 32-bit counter increment
   * - ``in2reg``
     - 466.5
     - 79.1
     - ``paddr[2]`` through the address decode to ``u_bank.g_bank[1].g_word[0].word_q[11]``
   * - ``reg2out``
     - 649.8
     - 116.8
     - ``u_bank.g_bank[1].g_word[7].word_q[12]`` to ``prdata[12]``
   * - ``in2out``
     - 82.4
     - 174.9
     - ``paddr[6]`` to ``prdata[12]``, the read multiplexer

The only tight path is the combinational read from ``paddr`` to ``prdata``.
Of its 584 ps, 392 ps are a chain of seven BUFx2 cells that ABC builds to fan
``paddr[6]`` out, so the path will improve once placement buffers the net as
a tree. If it still fails with real port budgets, the read data can be
registered in the access phase, because ``pready`` may be delayed.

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
of ``count``, which ABC built as a chain of eight AND gates in this run. ``hk_reg`` did not change and was not run
again, so its figures above still apply. The full path through ``hk_reg`` and
``hk_obs`` at the top can only be timed with ``make synth``, which was not
run.

Loop slice (hk_loop_slice)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The first run of ``make timing-loop`` elaborated and passed the coarse
synthesis in about six minutes, and handed ABC a flat netlist of about 800,000
generic gates. ABC with the flow's speed script ran for 67 minutes on one core
without finishing, so that run was stopped.

The second run set ``SYNTH_HIERARCHICAL=1`` in the environment
(``SYNTH_HIERARCHICAL=1 make timing-loop``), so that ABC maps each module on
its own. It finished synthesis in about 50 minutes with 4 cores. The netlist
was made before x gained two fraction bits, which widens the x-term
multipliers by two bits and changes nothing else on these paths. The path
groups are:

.. list-table::
   :header-rows: 1

   * - group
     - setup slack at WC (ps)
     - hold slack at BC (ps)
   * - reg2reg
     - -1054.4
     - 30.8
   * - in2reg
     - -578.6
     - 73.4
   * - reg2out
     - 1057.7
     - 121.8

The slice has 705,673 cells and 90,400 um² before placement, about four times
the estimate for ``hk_lf``. The worst reg2reg path starts at the restart
segment register ``u_lf.u_seg.swap[3]`` and ends at the chain state register
``u_lf.u_core/state_sum[165]`` after 2,680.8 ps and about 50 cells, so the
restart masks reach the state tree through too many levels. The worst in2reg
path runs from ``time_phase`` to the base register.

The named loop paths of ``syn/paths_hk_loop_slice.tcl`` (setup at WC):

.. list-table::
   :header-rows: 1

   * - loop
     - from
     - to
     - slack (ps)
   * - quantizer loop
     - base register, through ``qz_y``
     - base register
     - 344.3
   * - quantizer loop
     - base register, through ``qz_y``
     - chain state register
     - 336.5
   * - stage A
     - chain state register
     - flag register
     - -103.7
   * - stage A
     - chain state register
     - resolved state register
     - 278.5
   * - stage B
     - resolved state register
     - chain state register
     - -5.7
   * - stage B
     - resolved state register
     - base register
     - 139.8
   * - base test
     - base register
     - flag register
     - 1013.9

So the quantizer loop, the critical loop of the plan, meets 600 MHz before
placement with 344 ps to spare. Stage A misses by 104 ps on the overload
compare, stage B by 6 ps, and the restart control by 1.05 ns.

The loop paths are already set up in ``syn/paths_hk_loop_slice.tcl``, which
``syn/timing.tcl`` sources for this design. They are selected by register
name in the flattened netlist:

.. list-table::
   :header-rows: 1

   * - path
     - from
     - to
   * - quantizer loop
     - base register (``u_lf.u_core.lf_base_sum``, ``lf_base_carry``)
       through ``qz_y``
     - base register, chain state register
   * - stage A
     - chain state register (``u_lf.u_core.state_sum``, ``state_carry``)
     - flag register (``u_stab.stab_restart``), resolved state register
       (``u_lf.u_core.state_res``)
   * - stage B
     - resolved state register
     - chain state register, base register
   * - base test
     - base register
     - flag register

The quantizer loop is the one to watch. It runs from the base register
through the sign adders and mux chain of ``hk_qz``, the selection of the
decision word in ``hk_lf_core`` (``combos`` indexed by ``qz_y``, with a fanout
of several thousand) and the last 3:2 level of every tree.

Whole block (hk_tx4)
~~~~~~~~~~~~~~~~~~~~

``make synth`` was not run. It contains the same ``hk_lf`` and would hit the
same ABC run time.

Next steps
----------

The restart masks and the parity-selected constants must be registered ahead
of the trees, the x-term multipliers split over more stages, and the named
path patterns adapted to the hierarchical netlist. After that comes the floorplan with the macro, then placement with the reset
tree, after which the recovery and removal checks are switched back on.
