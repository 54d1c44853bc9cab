Unit ports
==========

This page fixes the ports between the units of ``hk_tx4``, ``hk_osc1`` and
``hk_tx4d``. Every unit has
``clk`` and ``rst_n``, the internal reset from ``hk_rst_sync`` (asserted
asynchronously, released on a clock edge). A signal is named after the unit
that drives it. Lane k of a lane-packed bus sits in bits ``[W*k+W-1:W*k]``.
Widths are the names of ``rtl/include/hk_defs.vh``.

A *tap* at depth D carries a command in the cycle in which the block at depth
D (samples ``t_out + 4D`` to ``t_out + 4D + 3``) holds its sample T, with
``lane = T mod 4``. Every tap is a one-cycle pulse.

``time_restart_early`` is high two cycles before a load cycle. Every unit
registers it in its own copy, ``time_restart``, which is then high in the last
cycle before the load cycle (see `Restart copies`_). A register that must read
zero in the load cycle clears on the edge that ends this cycle, so a unit
writes ``if (time_restart) q <= 0``.

hk_time
-------

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``sync_in``
     - in
     - 1
     - top-level pin
   * - ``reg_sync_arm``
     - in
     - 1
     - ``CTRL.SYNC_ARM``
   * - ``reg_sync_load``
     - in
     - TIME_W
     - ``SYNC_LOAD``
   * - ``time_out``
     - out
     - TIME_W
     - ``t_out``, registered
   * - ``time_out_next``
     - out
     - TIME_W
     - the value ``time_out`` takes at the next edge (V after a restart)
   * - ``time_cmd``
     - out
     - TIME_W
     - ``t_out + 56``, registered
   * - ``time_ing``
     - out
     - TIME_W
     - ``t_out + 128``, registered
   * - ``time_restart_early``
     - out
     - 1
     - high in the cycle before the ``time_restart`` cycle, from a flop, see above
   * - ``time_arm_clear``
     - out
     - 1
     - pulse in the cycle an armed pulse is taken, clears ``SYNC_ARM``
   * - ``time_sync_unarmed``
     - out
     - 1
     - pulse per ignored sync pulse

hk_seq
------

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``time_out``, ``time_cmd``
     - in
     - TIME_W
     - stage times
   * - ``time_restart_early``
     - in
     - 1
     - flush, registered in the unit
   * - ``reg_cmd_push``
     - in
     - 1
     - high in the first access cycle of a ``CMD_PUSH`` write, fields held until ``seq_push_done``
   * - ``reg_cmd_type``
     - in
     - CMD_TYPE_W
     - ``CMD_PUSH[2:0]``
   * - ``reg_cmd_time``
     - in
     - TIME_W
     - ``CMD_TIME``
   * - ``reg_cmd_arg0``, ``reg_cmd_arg1``
     - in
     - 32
     - ``CMD_ARG0``, ``CMD_ARG1``
   * - ``reg_ready``
     - in
     - 1
     - ``STATUS.READY``
   * - ``seq_push_done``
     - out
     - 1
     - pulse, at most 2 cycles after ``reg_cmd_push``
   * - ``seq_push_error``
     - out
     - 1
     - with ``seq_push_done``, the push was refused
   * - ``seq_rej_late``, ``seq_rej_order``, ``seq_rej_spacing``, ``seq_rej_full``
     - out
     - 1
     - with ``seq_push_done``, the counted reason
   * - ``seq_level``
     - out
     - QLEVEL_W
     - commands in the queue
   * - ``seq_swap_pending``
     - out
     - 1
     - ``STATUS.SWAP_PENDING``
   * - ``seq_swap_reject``
     - out
     - 1
     - pulse, a swap rejected at its time
   * - ``seq_swap_done``
     - out
     - 1
     - pulse, the sample of an accepted swap is on the lane port (D = 0)
   * - ``seq_flush_inc``
     - out
     - QLEVEL_W
     - commands dropped by this load, in the ``time_restart`` cycle
   * - ``seq_rt_valid``, ``seq_rt_lane``, ``seq_rt_ftw``, ``seq_rt_pword``, ``seq_rt_preset``
     - out
     - 1, 2, 32, 16, 1
     - retune tap at D = 14
   * - ``seq_gain_valid``, ``seq_gain_lane``, ``seq_gain_value``
     - out
     - 1, 2, 16
     - gain tap at D = 14
   * - ``seq_rt_valid_next``, ``seq_rt_lane_next``, ``seq_rt_ftw_next``, ``seq_rt_pword_next``, ``seq_rt_preset_next``
     - out
     - 1, 2, 32, 16, 1
     - retune tap one cycle early (D = 15), combinational. The valid is cleared by a restart in its own cycle but not by one in the tap cycle
   * - ``seq_gain_valid_next``, ``seq_gain_lane_next``, ``seq_gain_value_next``
     - out
     - 1, 2, 16
     - gain tap one cycle early, as for retune
   * - ``seq_swap_valid``, ``seq_swap_lane``
     - out
     - 1, 2
     - accepted bank swap tap at D = 7
   * - ``seq_dith_valid``, ``seq_dith_lane``, ``seq_dith_enable``, ``seq_dith_level``
     - out
     - 1, 2, 1, 4
     - dither tap at D = 4
   * - ``seq_mute_valid``, ``seq_mute_lane``, ``seq_mute_on``
     - out
     - 1, 2, 1
     - mute tap at D = 1

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - parameter
     - default
     - meaning
   * - ``LANES``
     - ``HK_LANES``
     - samples per cycle (see Lane count)
   * - ``SEQ_TYPES``
     - ``HK_CMD_TYPES_ALL``
     - command types the queue takes, bit n for code n
   * - ``SEQ_QDEPTH``, ``SEQ_TIME_W``
     - ``HK_QDEPTH``, ``HK_TIME_W``
     - queue depth and time width, reduced only by the formal harness

TX4 and OSC1 leave ``SEQ_TYPES`` at its default. In TX4D band B's queue is a
second ``hk_seq`` with ``HK_CMD_TYPES_BAND_B``, which takes retune and gain.
A push whose type bit is clear fails the type check like an unknown type, so
``seq_push_error`` is set without a reason flag and nothing is counted. The
staging register, the spacing state and the tap outputs of a type the queue
does not take stay at zero, and the queue stores only the type bits that a
taken code can set, so synthesis removes that logic. At band B's set the
swap, mute and dither outputs, ``seq_swap_pending`` included, are constant
zero and two of the three type bits of every queue entry are dropped. With
the default, a Yosys equivalence check (``equiv_simple`` and
``equiv_induct`` after ``proc`` and ``flatten``) shows the unit equal to the
one before the parameter was added, output for output and flop for flop.

hk_reg
------

APB4 slave ports as at the top level. Outputs: ``reg_sync_arm``,
``reg_sync_load``, ``reg_nco_phase0`` (32), ``reg_dither_seed`` (31),
``reg_mute_pattern`` (4), ``reg_marker_log2`` (5), the push interface above,
``reg_ready``, ``reg_prep_start`` (pulse), ``reg_prep_set`` (index of the
inactive set), ``reg_prep_cfg`` (32), ``reg_prep_kc`` (2 x CSD_W),
``reg_prep_d``, ``reg_prep_a``, ``reg_prep_b`` (4 x CSD_W each, resonator 1
in the low bits) holding the inactive bank, and ``irq``. Inputs: every event
named on this page (``time_*``, ``seq_*``, ``ing_*``, ``lf_prep_*``,
``stab_overload``, ``out_muted``, ``obs_*``) and ``time_out``.

For the observation path it drives, per channel c (channel 1 above channel 0
in each bus), ``reg_obs_start`` (2, high in the access cycle of an accepted
write of one to ``OBSc_CTRL.START``, combinational), ``reg_obs_ftw``
(2 x 32), ``reg_obs_ratio_log2`` (2 x 4) and ``reg_obs_length`` (2 x 16).

A read holds ``pready`` low in its first access cycle and registers
``prdata`` and ``pslverr`` at the end of it.

The parameter ``BUILD_TYPE`` (``HK_BUILD_TX4``, ``HK_BUILD_OSC1`` or
``HK_BUILD_TX4D``) sets ``BUILD`` and the map. The two banks sit in
``hk_reg_bank``. In TX4 and TX4D each bank also stores ``KC2``, ``KC3`` and
the band bit of every ``D`` word, and the bank drives them to preparation
beside ``reg_prep_kc`` and ``reg_prep_d``. OSC1 stores neither, so both
outputs are zero there.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - port
     - dir
     - width
     - description
   * - ``reg_prep_kc_b``
     - out
     - 2 x CSD_W
     - ``{KC3, KC2}`` of the inactive bank, ``KC2`` in the low word
   * - ``reg_prep_band``
     - out
     - RES
     - band bit of resonator i+1 in bit i (bit 24 of ``D``\ i)

In TX4D the band B rows are decoded by ``hk_reg_band``, which holds their
registers, the band B push handshake and the nine band B counters in its own
``hk_reg_cnt``. ``hk_reg`` folds its select, read data, push answer and
interrupt bits into the one APB response, so the band B rows behave exactly
like the band A rows. ``CNT_CLAMP`` is the fourteenth counter of the main
``hk_reg_cnt``. In TX4 and OSC1 the inputs below are ignored and the
``reg_b_*`` outputs are zero.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - port
     - dir
     - width
     - description
   * - ``seq_b_push_done``, ``seq_b_push_error``
     - in
     - 1 each
     - answer of band B's ``hk_seq`` to a push, as ``seq_push_*``
   * - ``seq_b_rej_late``, ``seq_b_rej_order``, ``seq_b_rej_spacing``, ``seq_b_rej_full``
     - in
     - 1 each
     - refusal reasons, counted at 0x480 to 0x48C and raising ``IRQ.B_CMD_REJECT``
   * - ``seq_b_level``
     - in
     - QLEVEL_W
     - band B queue level, read in ``STATUS_B``
   * - ``seq_b_flush_inc``
     - in
     - QLEVEL_W
     - band B commands dropped by a sync load this cycle
   * - ``ing_b_late_inc``, ``ing_b_flush_inc``
     - in
     - EV_INC_W each
     - band B late and flushed samples this cycle
   * - ``ing_b_underflow``, ``ing_b_drop``
     - in
     - 1 each
     - band B underflow and dropped burst pulses
   * - ``sum_clamp_inc``
     - in
     - EV_INC_W
     - clamped samples of the block, registered in ``hk_sum``
   * - ``reg_b_cmd_push``
     - out
     - 1
     - high in the first access cycle of a full-strobe ``CMD_B_PUSH`` write, ``pready`` waits for ``seq_b_push_done``
   * - ``reg_b_cmd_type``, ``reg_b_cmd_time``, ``reg_b_cmd_arg0``, ``reg_b_cmd_arg1``
     - out
     - 3, 64, 32, 32
     - the band B command, held during the push
   * - ``reg_b_nco_phase0``
     - out
     - 32
     - ``NCO_PHASE0_B``

hk_ing
------

Inputs: the ``s_axis_*`` ports, ``time_ing``, ``time_restart_early``. Outputs:
``s_axis_tready``, ``ing_stb`` (high in every cycle with
``time_ing mod 16 = 0``), ``ing_i``, ``ing_q`` (IQ_W each, the sample of slot
``time_ing`` in that cycle, zero otherwise), ``ing_late_inc`` and
``ing_flush_inc`` (EV_INC_W, samples this cycle), ``ing_underflow`` and
``ing_drop`` (pulses). The sample memory is one ``hk_ram_1r1w`` of 128 x 64.

hk_int
------

Inputs: ``ing_stb``, ``ing_i``, ``ing_q``, ``time_restart_early``. Outputs:
``int_i``, ``int_q`` (4 x INT_W), the interpolated block at D = 14.

hk_nco
------

Inputs: ``int_i``, ``int_q``, the early retune and gain taps
(``seq_rt_*_next``, ``seq_gain_*_next``), ``reg_nco_phase0`` and
``time_restart_early``. Output:
``nco_x`` (4 x X_W), the block at D = 7.

The NCO registers the early taps and the lane words and gains of the next
block, so the mixer and the phase adders start at a flop. A tap that meets a
restart in the tap cycle can still be high in the registered copy, and that is
harmless. The restart loads the settings the tap reaches, and the phase pair
stage, which it also reaches and which has no clear, only meets samples that
the mixer holds at zero after the load.

hk_sum
------

``hk_sum`` exists only in TX4D. It adds the outputs of the two NCOs lane by
lane and saturates the 21-bit sum to X_W bits, so the loop sees one four-lane
input. The sum has no register of its own. The x-term section of ``hk_lf``
registers ``nco_x`` at D = 7 with no logic in front, and in TX4D that register
takes ``sum_x`` instead. The path from the NCO output registers through the
adder and the clamp into that register is therefore a full cycle, and the NCO
mixer stages are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``nco_x``
     - in
     - 4 x X_W
     - band A block at D = 7, from ``u_nco``
   * - ``nco_b_x``
     - in
     - 4 x X_W
     - band B block at D = 7, from ``u_nco_b``
   * - ``sum_x``
     - out
     - 4 x X_W
     - ``sat20(nco_x + nco_b_x)`` per lane, combinational
   * - ``sum_clamp_inc``
     - out
     - EV_INC_W
     - clamped lanes of the block, 0 to 4, registered

``hk_reg`` adds ``sum_clamp_inc`` to ``CNT_CLAMP`` and sets ``IRQ.CLAMP`` at
the end of the cycle after the block was on ``nco_x``. A sync load needs no
clear here, because both NCOs hold their outputs at zero while the blocks from
before the load drain, so the sum is zero and nothing is clamped.

hk_lf
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``nco_x``
     - in
     - 4 x X_W
     - block at D = 7
   * - ``time_phase``
     - in
     - 1
     - ``time_out[2]``, parity of the block at the lane port
   * - ``time_restart_early``
     - in
     - 1
     - flush and restart, registered in each section
   * - ``seq_swap_valid``, ``seq_swap_lane``
     - in
     - 1, 2
     - swap tap at D = 7
   * - ``reg_prep_*``
     - in
     -
     - preparation request and the inactive bank
   * - ``reg_prep_kc_b``, ``reg_prep_band``
     - in
     - 2 x CSD_W, 4
     - ``{KC3, KC2}`` of the inactive bank and the band bit of resonator i + 1 in bit i (bit 24 of ``D_i``). They are part of ``reg_prep_*`` and are ignored at one lane
   * - ``qz_y``
     - in
     - 4
     - decisions of the block at D = 2, combinational, into the decision copies of the late terms
   * - ``qz_dither``
     - in
     - 4 x DITH_W
     - dither of the block at D = 3
   * - ``stab_restart``
     - in
     - 1
     - restart at lane 0 of the block at D = 3
   * - ``lf_base_sum``, ``lf_base_carry``
     - out
     - 4 x B_W each
     - carry-save base values of the block at D = 2, one select and one 3:2 level after the pair registers
   * - ``lf_offset``
     - out
     - 14 x B_W
     - candidate offsets of the block at D = 2, registered. Lane k's offsets sit at index ``2^k - 2 + c``, c the bits ``{y_(k-1) ... y_0}`` of the earlier decisions (1 means +1)
   * - ``lf_state``
     - out
     - 8 x S_W
     - chain state as it is resolved (stage A), the input of the resolved state register
   * - ``lf_state_sum``, ``lf_state_carry``
     - out
     - 8 x S_W each
     - the carry-save pair that ``lf_state`` resolves, for the overload compare, one select and one 3:2 level after the pair registers
   * - ``lf_state_valid``
     - out
     - 1
     - ``lf_state`` holds ``S(m)``, m the block at D = 2 (an even block)
   * - ``lf_state_thr``
     - out
     - S_W
     - THR of the bank that computed ``lf_state``
   * - ``lf_state_mask``
     - out
     - 8
     - states in use
   * - ``lf_prep_busy``, ``lf_prep_done``, ``lf_prep_error``
     - out
     - 1
     - preparation status, ``done`` a pulse with ``error`` valid
   * - ``lf_prep_cause``
     - out
     - PREP_CAUSE_W
     - ``STATUS.PREP_CAUSE`` of the preparation, valid with ``done`` and held until the next request, nonzero exactly when ``error`` is set

In the four-lane core (``hk_lf_core``) the trees add the state products, the
x words, the dither and the decisions already in the decision history
registers (blocks at D = 1 and 0). The decisions of the block at D = 2 come
from ``hk_qz`` late in the tree cycle, so they do not enter the trees. For each
base lane and each state entry ``hk_lf_late`` registers the eight decision
words with ``y_3 = -1`` beside the tree pair. In the next cycle a register copy
of ``qz_y`` (one per base lane and one per resonator) selects the word, and
one 3:2 level adds it to the pair, which gives ``lf_base_*`` and
``lf_state_*``. The half words are cleared together with their pair, at a
load and at an overload restart. The design and its tests are described in
*Loop coefficient design*, section "Late decision term after the base
register".

Inside ``hk_lf`` the constant sets and the expansion engine sit in
``hk_lf_cset``. Its inputs are ``reg_prep_*``, its outputs
``lf_prep_busy``, ``lf_prep_done``, ``lf_prep_error``, ``lf_prep_cause`` and the two sets, each
bus holding set 1 above set 0:

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - port
     - width
     - word index of set s
   * - ``cset_f``
     - 2 x 64 x K_W
     - ``F[i][l]`` at ``64s + 8i + l``
   * - ``cset_r``
     - 2 x 64 x K_W
     - ``R_k[l]`` at ``64s + 8k + l``
   * - ``cset_g``
     - 2 x 64 x K_W
     - ``G_j[i]`` at ``64s + 8j + i``
   * - ``cset_h``
     - 2 x 15 x K_W
     - ``h_t`` at ``15s + t``
   * - ``cset_thr``
     - 2 x S_W
     - THR in LSBs
   * - ``cset_mask``
     - 2 x 8
     - bit l set for each state index below 2M

After reset both sets are all zero with ``THR = 2^23`` and mask zero.
Preparation writes only the set named by ``reg_prep_set``.

The expansion engine is ``hk_lf_engine`` at four lanes and ``hk_lf_eng_slot``
at one lane. Both engines issue their passes through the same pieces and share
the preparation sequence, so a change to the bank format, the pass terms, the
pass datapath or the handshake is made once:

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - module
     - used by
     - function
   * - ``hk_lf_eng_bank``
     - both
     - state count, active resonators, state mask, scales and the bank format check, from ``reg_prep_*``. ``KC2`` and ``KC3`` are checked only when a used resonator has its band bit set
   * - ``hk_lf_eng_terms``
     - both
     - terms of the c' s pass over one resonator pair (``out_high``) and of the state pass of resonator ``res_sel``, which takes ``{KC1, KC0}`` or ``{KC3, KC2}`` by the band bit of that resonator
   * - ``hk_lf_eng_sum``
     - both
     - pass datapath from the issue registers (``issue_*``) to the checked sum (``sum_*``)
   * - ``hk_lf_eng_thr``
     - both
     - row sums and the threshold search, with ``thr_sg_over`` when SG exceeds the THR found
   * - ``hk_lf_eng_ctl``
     - both
     - preparation sequence around the work of each slot (drain of the pass datapath, threshold search, next slot or done) and ``lf_prep_busy``, ``lf_prep_done``, ``lf_prep_error``
   * - ``hk_lf_eng_cause``
     - both
     - one flag per error condition from the request on, and ``lf_prep_cause`` at the end of the preparation
   * - ``hk_lf_eng_slot_ctl``
     - one lane
     - slot, run, step, phase and row counters of the work of a slot
   * - ``hk_lf_eng_slot_next``
     - one lane
     - next run of a slot and its start vector
   * - ``hk_lf_eng_slot_osc``
     - one lane
     - slot words of ``eng_slot`` and the radix-4 digits of K1
   * - ``hk_lf_eng_rows``
     - one lane
     - passes of the exact oscillator rows

In ``hk_lf_cset`` every family of words (``cset_f``, ``cset_r`` and so on) is
one ``hk_lf_eng_words`` per set. Its parameters place word i at a row and
column of the write port, and a family addressed by column alone (L, Z and the
four-lane H) leaves the row out of the compare. The four-lane F, R and G words
take the row from the high half of the engine index and the column from the
low half. The words of a four-lane bank set, with its threshold and state
mask, are held in ``hk_lf_cset_bank`` and those of a one-lane slot set in
``hk_lf_cset_slot``. The bank register ``prep_set_q`` and the order cap of a
reduced loop are in ``hk_lf_cset_ctl``, so ``hk_lf_cset`` contains only these
instances and the engine.

hk_loop
-------

``hk_loop`` holds ``hk_lf``, ``hk_qz`` and ``hk_stab`` and wires them as
described in their sections. Its ports are the ports of ``hk_lf`` toward the
rest of the block (``nco_x``, ``time_*``, ``seq_swap_*``, ``reg_prep_*``,
``lf_prep_*``), the dither taps and seed of ``hk_qz``, and ``qz_dec`` and
``stab_overload``. ``hk_tx4``, the loop and SNR testbenches and the timing
slice instantiate it, so the loop is wired in one place.

hk_stab
-------

Inputs: ``lf_state_sum``, ``lf_state_carry``, ``lf_state_valid``,
``lf_state_thr``, ``lf_state_mask``, ``lf_base_sum``, ``lf_base_carry``,
``time_restart_early``. The state compare works on the carry-save pair with one 3:2
level and a sign tree, which is exact while THR is below 2^24 (the threshold
rule keeps it at 2^23 or less).
Outputs: ``stab_restart`` (registered, high in the cycle after a flag, which
is the cycle that computes the base of block n + 2) and ``stab_overload``
(pulse per restart, for the counter).

hk_qz
-----

Inputs: ``lf_base_sum``, ``lf_base_carry``, ``lf_offset``, the dither tap,
``reg_dither_seed``, ``time_restart_early``. Outputs: ``qz_y`` (combinational
decisions of the block at D = 2), ``qz_dec`` (registered decisions, block at
D = 1) and ``qz_dither`` (registered dither, block at D = 3).

hk_out
------

Inputs: ``qz_dec``, the mute tap, ``reg_mute_pattern``, ``reg_marker_log2``,
``time_out_next``, ``time_restart_early``. Outputs: ``out_lane``, ``out_marker`` (the
top-level pins, registered) and ``out_muted``.

hk_obs
------

``hk_obs`` has the parameter ``LANES`` (default ``HK_LANES``) and works for
any power of two up to 4, so the OSC1 build can use it with one lane. With
``LANES = P`` a block holds P samples, ``s0 = t_out(a + 1) + P`` and the
measurement ends in cycle ``e = a + (L + 4) R / P + 48``. Every other rule of
the observation path is the same for every P.

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``qz_dec``
     - in
     - LANES
     - registered decisions of the block at D = 1, before the mute
   * - ``time_restart_early``
     - in
     - 1
     - registered in each channel, aborts every busy measurement
   * - ``reg_obs_start``
     - in
     - 2
     - start pulse per channel, in the start's access cycle a
   * - ``reg_obs_ftw``
     - in
     - 2 x 32
     - ``OBSc_FTW``, read in the start cycle a
   * - ``reg_obs_ratio_log2``
     - in
     - 2 x 4
     - ``OBSc_SETUP.RATIO_LOG2``, 4 to 10, read in cycle a
   * - ``reg_obs_length``
     - in
     - 2 x 16
     - ``OBSc_SETUP.LENGTH``, read in cycle a
   * - ``obs_busy``, ``obs_done``, ``obs_aborted``
     - out
     - 2 each
     - ``BUSY``, ``DONE`` and ``ABORTED`` of each channel, registered
   * - ``obs_end``
     - out
     - 2
     - high in cycle e of a measurement that completes, combinational. ``hk_reg`` sets ``IRQ_STATUS.OBS_DONE`` with it
   * - ``obs_power``
     - out
     - 2 x 64
     - ``POWER`` of each channel, from one of two result registers, changes at the end of cycle e

Inside, each channel is an ``hk_obs_chan`` made of the LO and mixer
(``hk_obs_mix``, with one ``hk_obs_table`` per lookup), the CIC for I and Q
and the power accumulator (``hk_obs_power``). The CIC is split in two. The
ratio-P section (``hk_obs_presum``) is a cascade of pair sums on the lanes of
a block, and ``hk_obs_cic`` holds the integrators at the cycle rate, the
combs at the decimated rate and the normalization. The channel registers the
start and the setup ports every cycle, and one cycle after a start it loads
its running setup, the lane phases of the LO and the cycle count from those
copies, so software can rewrite the registers while it is busy. The start port
itself drives only the status flops and the gate on ``obs_end``, which keeps
it off a buffer tree. The result sits in two registers, and a one-bit select
picks the one that ``obs_power`` shows. At a due end the sum is written into
the other register, and the select flips only if no ``START`` arrives in that
cycle. A start marks its first
block, and the mark travels down the pipeline with the data, so that each
stage clears its own history when the mark reaches it. The end of a
measurement is counted from the start and does not depend on the data
pipeline. The pipeline holds the final sum 33 cycles after the last sample is
at D = 1 at P = 4 (23 at P = 1), so ``LAT`` leaves 15 cycles of margin, and
the bound checker asserts that the sum is complete in cycle e.

hk_core
-------

``hk_tx4``, ``hk_tx4d`` and ``hk_osc1`` hold only their pins and one
``hk_core``, which instantiates the units and wires them, so the wiring between
the units exists once. Its parameter ``BUILD_TYPE`` (``HK_BUILD_TX4``,
``HK_BUILD_TX4D`` or ``HK_BUILD_OSC1``, as for ``hk_reg``) sets the lane count
to 4 or 1 and chooses what feeds the loop, and ``BANDS`` (1, or
``HK_BANDS_TX4D`` = 2 in TX4D) adds band B. TX4 and TX4D have ``hk_ing``,
``hk_int`` and ``hk_nco`` in the generate block ``g_tx4``, and OSC1 has
``hk_osc`` in ``g_osc1``. The shared units sit directly below ``u_core``
(``u_core.u_reg``, ``u_core.u_loop`` and so on), and ``hk_osc`` is
``u_core.g_osc1.u_osc``. Band A keeps these names in TX4D, so every bind file
and testbench path of TX4 holds for band A.

With two bands the generate block ``g_band_b`` holds band B's units and the
sum:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - instance
     - connections
   * - ``u_core.g_band_b.u_seq_b``
     - ``hk_seq`` with ``SEQ_TYPES = HK_CMD_TYPES_BAND_B``, pushed by
       ``reg_b_cmd_*``, answering in ``seq_b_*``. Its swap, mute and dither
       outputs stay zero and are not read
   * - ``u_core.g_band_b.u_ing_b``
     - ``hk_ing`` on the ``s_axis_b_*`` ports, with outputs ``ing_b_*``
   * - ``u_core.g_band_b.u_int_b``
     - ``hk_int``, with outputs ``int_b_i`` and ``int_b_q``
   * - ``u_core.g_band_b.u_nco_b``
     - ``hk_nco`` with the early retune and gain taps of ``u_seq_b`` and
       ``reg_b_nco_phase0``, with output ``nco_b_x``
   * - ``u_core.g_band_b.u_sum``
     - ``hk_sum`` of ``nco_x`` and ``nco_b_x``, driving ``sum_x`` into the
       loop and ``sum_clamp_inc`` into ``hk_reg``

Both front ends take ``time_ing`` and ``time_restart_early`` from the one
``hk_time``, so the two bands run on the same stage times and restart
together. The loop always reads ``sum_x``. With one band ``sum_x`` is
``nco_x``, and the band B inputs of ``hk_reg`` are tied to zero in the
generate block ``g_one_band``. ``hk_reg`` drives ``reg_prep_kc_b`` and
``reg_prep_band`` into the loop in every build, and the one-lane loop of OSC1
ignores them.

The ports of ``hk_core`` are the pins of ``hk_tx4d``, with ``out_lane``
``LANES`` bits wide. ``hk_tx4`` and ``hk_osc1`` tie the band B stream inputs
low and do not read ``s_axis_b_tready``, which is low with one band.
``hk_osc1`` also ties the band A stream inputs low and does not read
``s_axis_tready``, which is low in OSC1. In TX4 and TX4D the ``osc_*`` signals
are tied low inside ``g_tx4``, and the push and its answer pass between
``hk_reg`` and ``hk_seq`` unchanged, so both units have the same connections in
every build.

Because ``hk_core`` names the units of every build, ``rtl/hk_tx4.f``,
``rtl/hk_tx4d.f`` and ``rtl/hk_osc1.f`` list the same unit files, ``hk_sum``
among them, and differ only in the top. A testbench that reads every bound
checker needs the modules of the other builds too. Verilator otherwise applies
the bind of an absent module to the name left in the unused generate block and
fails on its signals.

hk_tx4d
-------

``hk_tx4d`` has the pins of ``hk_tx4`` and the band B stream ports
``s_axis_b_tvalid``, ``s_axis_b_tready``, ``s_axis_b_tdata`` (32),
``s_axis_b_tlast`` and ``s_axis_b_tuser`` (64) of the TX4D build in the
interface specification. It holds one ``hk_core`` with ``BUILD_TYPE =
HK_BUILD_TX4D`` and ``BANDS = HK_BANDS_TX4D``.

Wrappers
--------

``hk_rst_sync`` (``rst_n_in``, ``rst_n_out``): two-flop reset synchronizer.
``hk_copy_reg`` (parameter ``WIDTH``, ports ``copy_d``, ``copy_q``): a register
that resets to zero, used for the restart copies and the decision copies of
the loop core.
``hk_copy_en`` (the same, with a load enable ``copy_load``): the copy of the
resolved state word in each product of the loop trees.
``hk_ram_1r1w`` (parameters ``DEPTH``, ``ADDR_W``, ``WIDTH``, and ports
``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``, ``rd_data`` with
one cycle of read latency): behavioral array in simulation, the ASAP7
``fakeregfile_128x64`` macro when ``HK_ASAP7`` is defined.

Restart copies
--------------

The restart of a sync load is known three cycles ahead, and it clears or
loads registers in almost every unit. A single restart net would run from one
flop in ``hk_time`` to tens of thousands of register bits across the block, and
in an earlier synthesis it limited the clock. ``hk_time`` therefore publishes
``time_restart_early``, one cycle before the restart, and every unit registers
its own copy. A unit with separate sections registers one copy per section,
lane or channel, so each copy starts at a flop next to the registers it
drives.

Every copy is an ``hk_copy_reg``. Yosys merges flops with equal inputs, and
also equal module instances, so plain copies would collapse back into one
flop. The synthesis flow reads every instance as its own module, and
``syn/keep_copies.tcl`` (hooked in as ``SYNTH_CANONICALIZE_TCL``) marks every
module whose name starts with ``hk_copy_reg`` or ``hk_copy_en`` as
``keep_hierarchy``, so the copies are neither flattened nor merged. The
product copies of the resolved state were plain registers until the placed
loop closure at four resonators showed them merged into one register per
state bit (*Synthesis and timing*, section "Loop closure at four resonators, placed"). Each unit's bound checker asserts that
its copies equal ``time_restart_early`` of the previous cycle.

A load clears a pipeline only where its contents reach state that outlives
it: loop and filter state, accumulators, control state and the registers that
a port shows in the load cycle. The stages in between run without a clear. A
short flush register beside such a pipeline, one flop per stage taken from
the copy, marks the cycles in which a stage output still carries data from
before the load, and that output is zeroed or selected away where it enters a
tree or the state. Because zero inputs give zero products and sums, this
yields the values of a cleared pipeline.

Every copy, and every net that a copy drives through one gate, has at most
500 loads. The loads below are those of ``make restart-loads``: the register
and gate inputs a copy drives in the generic netlist before technology
mapping, with a multiplexer select counted once per bit.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - unit
     - copies
     - loads per copy
   * - ``hk_seq``
     - 1
     - 39
   * - ``hk_ing``
     - 1
     - 446
   * - ``hk_int``
     - 7
     - 14 (schedule), 6, 3 and 2 (half-band 1, half-band 2 and polyphase stage, for I and for Q)
   * - ``hk_nco``
     - 6
     - 155 (ports), 65 (phase), 2 per lane mixer
   * - ``hk_reg``
     - 1
     - 2
   * - ``hk_out``
     - 1
     - 4
   * - ``hk_obs``
     - 1 per channel
     - 2
   * - ``hk_osc``
     - 1
     - 144
   * - ``hk_qz``
     - 1
     - 136
   * - ``hk_stab``
     - 1
     - 1
   * - ``hk_lf_seg``
     - 1
     - 40
   * - ``hk_lf_xterm``
     - 1
     - 7, into a flush register whose flags zero the section outputs at D = 3, 2, 1 and 0 (197, 325, 325 and 116 loads). The stages in front of the outputs run without a clear
   * - ``hk_lf_core``
     - 3 + 4 + 2 RES
     - 21 (lane bookkeeping), 233 (base registers and offset terms), 1 (state pair), measured before the late decision terms. Each late term has its own copy, which clears the half words of one base lane (233 flops) or state entry (209 flops) through one gate. ``make restart-loads`` has not been run on those copies
   * - ``hk_lf_slot``
     - 3
     - 416 (chain state pair), 306 (oscillator pair and base), 15 (slot control)

Lane count
----------

``hk_time``, ``hk_seq`` and ``hk_out`` take the lane count as the parameter
``LANES`` (a power of two, default ``HK_LANES``). ``hk_tx4`` leaves it at 4 and
OSC1 sets it to 1. Stage times and windows scale with it, so ``time_cmd`` is
``t_out + 14 LANES`` and a tap at depth D carries the block ``t_out + D LANES``
to ``t_out + D LANES + LANES - 1``. Every lane field (``seq_*_lane``) is
``log2(LANES)`` bits wide and at least 1 bit, and it reads 0 with one lane.
``qz_dec`` and ``out_lane`` are ``LANES`` bits wide. A muted sample t carries
``MUTE_PATTERN`` bit ``t mod 4``, so ``hk_out`` uses the two low bits of
``time_out_next`` to pick each lane's pattern bit.

Resonator count
---------------

The loop units whose logic depends on the filter order take the resonator
count as the parameter ``RES`` (default ``HK_RES`` = 4): ``hk_loop``,
``hk_lf``, ``hk_lf_cset``, ``hk_lf_xterm``, ``hk_lf_core``, ``hk_stab`` and,
at one lane, ``hk_lf_slot`` and ``hk_lf_slot_sel``. ``hk_loop`` passes its
own on, and ``hk_core`` and ``hk_osc1`` leave it at 4. A loop with fewer
resonators is built for the loop unit testbenches (``-GRES``) and for the
reduced layout (``hk_loop_closure`` in ``syn``). It has 2 RES state entries,
and every width that carries them scales with it:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - ports
     - width at RES resonators
   * - ``reg_prep_d``, ``reg_prep_a``, ``reg_prep_b``
     - RES x CSD_W each
   * - ``lf_state``, ``lf_state_sum``, ``lf_state_carry``, ``xt_st_d2``, ``xt_st_d1``
     - 2 RES x S_W each
   * - ``lf_state_mask``, and ``cset_mask`` per set
     - 2 RES
   * - ``cset_f``
     - 2 x (2 RES)^2 x K_W, ``F[i][l]`` at ``(2 RES)^2 s + 2 RES i + l``
   * - ``cset_r``, ``cset_g``
     - 2 x 8 x 2 RES x K_W, ``R_k[l]`` at ``16 RES s + 2 RES k + l`` and ``G_j[i]`` likewise
   * - one lane, ``cset_f``, ``cset_r``, ``cset_g``, ``cset_l`` per slot set
     - 2 RES x C, 2 x C, 4 x 2 RES and 2 RES words, with C = 2 RES + 2 columns, the two oscillator columns last

The bank registers of ``hk_reg`` keep four resonators. A reduced loop is
connected to the words of its first RES resonators (the low RES x CSD_W bits
of ``reg_prep_d``, ``reg_prep_a`` and ``reg_prep_b``) and runs orders 2 to
2 RES. A bank of a higher order runs at order 2 RES on its first RES
resonators, because ``hk_lf_cset`` caps the order code of ``reg_prep_cfg`` at
RES - 1. The expansion engine stays at four resonators and gets zero for the
words above resonator RES, so it computes exactly the constants, threshold,
mask and error checks of the capped bank, and every column it writes is one
that the reduced sets hold. For example, at RES = 1 an order-6 bank runs as
the order-2 loop of ``KC0``, ``KC1``, ``D0``, ``A0``, ``B0`` and scale 0. The
loop model does the same with its ``resonators`` argument. ``reg_prep_kc_b``
and ``reg_prep_band`` keep their widths, and the band bits above resonator RES
are ignored.

At one lane the slot engine also keeps four resonators and still writes the
oscillator columns at 8 and 9, so the F and R words of a reduced slot set
move them down to 2 RES and 2 RES + 1 (``COL_SPLIT`` and ``COL_JUMP`` of
``hk_lf_eng_words``).

OSC1
----

``hk_osc1`` is built from ``hk_rst_sync``, ``hk_reg``, ``hk_time``, ``hk_seq``,
``hk_osc``, ``hk_loop`` (``hk_lf``, ``hk_qz``, ``hk_stab``), ``hk_out`` and
``hk_obs``, every lane-counted unit with ``LANES = 1``. ``time_ing`` of ``hk_time``,
``reg_nco_phase0`` of ``hk_reg`` and the gain tap and the lane and phase fields
of the retune tap of ``hk_seq`` have no reader, the ingress inputs of
``hk_reg`` are tied low, and ``hk_loop`` gets zero for ``nco_x`` and
``time_phase``. The connections that differ from ``hk_tx4`` are these:

* ``hk_reg`` has the parameter ``BUILD_TYPE`` (0 TX4, the default, and 1
  OSC1, as in ``BUILD[15:8]``), and ``hk_core`` passes its own on. In OSC1 it hands
  accesses to 0x300 to 0x3FC to ``hk_osc`` (``reg_osc_*`` below) and returns
  ``osc_rdata`` and ``osc_error`` in the same access cycle. A write with partial
  strobes does not reach ``hk_osc``, and a read raises ``reg_osc_sel`` in its
  first access cycle only. A write that ``hk_osc`` reports with
  ``osc_bank_write`` clears ``READY`` like a bank write. ``CNT_OSC_SLOT`` counts
  ``osc_rej_slot`` and raises ``IRQ.CMD_REJECT``. ``CNT_CMD_FLUSH`` counts
  ``osc_flush`` on top of ``seq_flush_inc``, and ``osc_flush`` also raises
  ``IRQ.SYNC_FLUSH``. ``BUILD`` reads 0x01000101.
  For ``hk_osc`` it drives ``reg_active`` (``STATUS.ACTIVE``) and
  ``reg_prep_busy`` (``STATUS.PREP_BUSY``). In TX4 the ``osc_*`` inputs are
  tied low and ignored, 0x300 to 0x3FC and 0x0B4 complete with PSLVERR, and
  these outputs have no reader.
* The push passes through ``hk_osc``. ``hk_seq`` receives ``osc_cmd_push`` and
  ``osc_cmd_type`` in place of ``reg_cmd_push`` and ``reg_cmd_type``, and
  ``hk_reg`` receives ``osc_push_done`` and ``osc_push_error`` in place of
  ``seq_push_done`` and ``seq_push_error``. The reasons ``seq_rej_*`` go to
  ``hk_reg`` directly.
* ``hk_osc`` hands an oscillator command to ``hk_seq`` as type 0. OSC1 has no
  NCO, and retune and gain are refused by ``hk_osc``, so type 0 only ever
  carries oscillator commands. Its spacing rule is then the oscillator's, and
  its command-stage tap (``seq_rt_valid`` with ``seq_rt_ftw`` holding ARG0)
  is the oscillator tap that ``hk_osc`` takes at D = 14.
* ``hk_lf`` takes the loop-input signals of ``hk_osc`` and the slot words of
  the inactive bank. Preparation derives the three slot sets from
  ``reg_prep_*`` and ``osc_prep_*``.

The build is tested at three levels. ``hk_osc`` has its own testbench in
``dv/unit/osc`` (the ``osc_*`` tests), and ``hk_reg`` runs with
``BUILD_TYPE = 1`` in the ``reg_osc1_*`` tests, where ``reg_osc1_top`` is a
smoke test of the whole ``hk_osc1`` with every bound checker. The top-level
tests ``osc1_*`` run ``tb_hk_osc1`` on scenarios from
``dv/tests/cases/osc1_scenarios.py`` and ``osc1_measure.py`` and compare every
output bit with the OSC1 top-level model (``dv/model/hkmodel/osc1top.py``).

hk_lf and hk_loop at one lane
-----------------------------

With ``LANES = 1`` (OSC1) ``hk_lf`` runs the slot loop of the specification
(section "OSC1 build", "Slot loop arithmetic") and has no x-term section, no
NCO input and no candidate offsets. The oscillator entries ``S_8`` and ``S_9``
and the constants that write them are ``OSC_W = 62`` bits with 56 fraction
bits (``HK_OSC_W``, ``HK_OSC_FRAC``). The ports that differ from four lanes:

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``osc_slot_next``, ``osc_round_odd_next``
     - in
     - 2, 1
     - from ``hk_osc``, slot and parity of the sample that enters the loop input at the next edge
   * - ``osc_running``, ``osc_load_valid``, ``osc_load_run``, ``osc_clear``
     - in
     - 3, 1, 1, 1
     - from ``hk_osc``, the sample at the loop input (D = 7)
   * - ``osc_prep_k0``, ``osc_prep_k1``, ``osc_prep_ic1``, ``osc_prep_ic2``
     - in
     - 3 x 32, 3 x 30, 3 x 20, 3 x 20
     - slot words of the inactive bank, read by preparation
   * - ``seq_swap_valid``
     - in
     - 1
     - swap tap at D = 7 (``seq_swap_lane`` is one bit and reads 0)
   * - ``qz_y``, ``qz_dither``
     - in
     - 1, DITH_W
     - decision of the sample at D = 2, dither of the sample at D = 3
   * - ``lf_base_sum``, ``lf_base_carry``
     - out
     - B_W each
     - carry-save base value of the sample at D = 2, registered
   * - ``lf_offset``
     - out
     - B_W
     - tied to zero, there are no candidates at one lane
   * - ``lf_osc_sum``, ``lf_osc_carry``
     - out
     - 2 x OSC_W each
     - carry-save pair of ``S_8`` and ``S_9`` beside ``lf_state_sum`` and ``lf_state_carry``, valid with ``lf_state_valid``

``nco_x`` and ``time_phase`` have no reader at one lane. ``hk_loop`` passes
the ``osc_*`` inputs and ``lf_osc_*`` through, and ``hk_stab`` takes
``lf_osc_sum`` and ``lf_osc_carry`` for the compare with 2.0. The ``osc_*``
ports of ``hk_loop`` and ``hk_lf`` and the ``lf_osc_*`` ports of ``hk_stab``
exist at four lanes too, where they are unused and the outputs are zero.
``hk_core`` ties the ``osc_*`` inputs of ``hk_loop`` to zero in TX4.

At one lane ``hk_lf_cset`` takes ``osc_prep_*`` with ``reg_prep_*`` and holds
two bank sets, each of three slot sets. Set ``q = 3b + s`` is slot s of bank
set b. Every bus holds set 0 in its low bits:

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - port
     - width
     - word index of set q
   * - ``cset_f``
     - 6 x 80 x K_W
     - ``F[i][l]`` at ``80q + 10i + l``, i below 8, l below 10
   * - ``cset_fo``
     - 6 x 4 x OSC_W
     - ``F[8][8]``, ``F[8][9]``, ``F[9][8]``, ``F[9][9]`` at ``4q + 2(i - 8) + (l - 8)``
   * - ``cset_r``
     - 6 x 20 x K_W
     - ``R_k[l]`` at ``20q + 10k + l``
   * - ``cset_g``
     - 6 x 32 x K_W
     - ``G_j[i]`` at ``32q + 16v + 8j + i``, i below 8, v = 0 running and 1 stopped
   * - ``cset_go``
     - 6 x 4 x OSC_W
     - ``G_0[8]``, ``G_0[9]``, ``G_1[8]``, ``G_1[9]`` at ``4q + 2j + (i - 8)``, running variant (the stopped one is zero)
   * - ``cset_h``
     - 6 x 6 x K_W
     - ``h_t`` at ``6q + 3v + t``
   * - ``cset_l``, ``cset_lo``
     - 6 x 8 x K_W, 6 x 2 x OSC_W
     - ``L[i]`` at ``8q + i``, and ``L[8]``, ``L[9]`` at ``2q + i - 8``
   * - ``cset_z``
     - 6 x 2 x K_W
     - ``Z_1``, ``Z_2`` at ``2q``, ``2q + 1``
   * - ``cset_ic``
     - 6 x 2 x OSC_IC_W
     - ``IC1``, ``IC2`` as written, at ``2q``, ``2q + 1``
   * - ``cset_thr``
     - 6 x S_W
     - THR of set q in LSBs
   * - ``cset_mask``
     - 2 x 8
     - states in use, per bank set

The four-lane buses ``cset_f``, ``cset_r``, ``cset_g`` and ``cset_h`` keep
their layout at ``LANES = 4``, and the OSC1-only buses are one word wide and
zero there. After reset every set is zero with ``THR = 2^23`` and mask zero.

The one-lane engine (``hk_lf_eng_slot`` and its submodules) has its own
testbench in ``dv/unit/eng``, with expected slot sets from the OSC1 model.
``run-eng1_slot_sets`` prepares banks with tones on every slot,
``run-eng1_slot_extremes`` slot words at the ends of their fields with resets
in mid-preparation, and ``run-eng1_slot_errors`` banks that end with
``PREP_ERROR`` followed by good ones.

The slot core
~~~~~~~~~~~~~

At one lane ``hk_lf`` holds ``hk_lf_cset`` and the slot core ``hk_lf_slot``.
The core is one pipeline shared by up to three slots. Each slot keeps its own
resolved chain state (eight loop entries and ``S_8``, ``S_9``), the carry-save
partial base of its next odd round, its last two decisions and a flag that its
last round was a restart. The pipeline itself holds no slot state, so N can
change between any two samples.

Every sample carries its slot, round parity, bank and running bit from the
loop input (D = 7) down to the tree. The stages are these:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - D
     - what happens
   * - 7 to 5
     - ``hk_lf_slot_ctl`` shifts the sample, its events and the bank in effect (a swap toggles it)
   * - 4
     - ``hk_lf_slot_sel`` selects the set ``q = 3b + s`` and its running or stopped variant, forms the radix-4 digits and clears the terms a restart drops. The slot's resolved state is loaded into the tree register
   * - 3
     - the trees compute ``S(r+2)``, ``base(r+2)`` and the partial ``base(r+3)`` of an even round, or partial base plus dither of an odd round, with the previous round's decision in the last 3:2 level
   * - 2
     - stage A resolves the state pair into the slot's register, ``hk_qz`` decides, ``hk_stab`` compares
   * - 1, 0
     - decision register and lane port, the bank is kept for the revert at a load

The decision of the slot's previous round is ``qz_y`` itself at N = 1, and
``y_last`` of the slot otherwise. The quantizer loop at N = 1 is therefore the
base register, the sign in ``hk_qz``, the decision-selected constant ``h_0``,
the last 3:2 level and the restart mux in front of the base register. The
resolved state of the same slot is bypassed into the tree register at N = 1,
because it leaves stage A one cycle before the tree needs it. At N = 2 and 3
it comes from the slot register.

A restart is known in one of two ways. A start or stop, a swap, a slot-count
change and a pending restart of the slot are known at D = 4, so the select
stage takes the new set and the restart is recorded there. An overload flag of
the previous cycle and the load cycle are known only in the tree cycle, so
every restart, whatever its source, replaces the tree results at the registers
with ``g IC2 + d`` (base), ``g I`` (state) and ``g Z_1`` (partial base of an
even restart round). The terms the restart drops from later rounds (``S(ρ-1)``,
``y(ρ-1)``) are cleared at D = 4 of the slot's next round from the restart
flag. A restart of every slot (swap, slot-count change, overload, load) sets
one pending bit per slot, which the slot's next sample in the tree consumes.

In a load cycle the samples 3 to 6 of the new numbering are still in the
pipeline with the old slot numbers. Their slots and parities follow from N,
and N follows from the slot and parity of sample 7 at the loop input:
``(0, odd)`` for N = 1, ``(1, odd)`` for 2 and ``(1, even)`` for 3. Sample 3
is an odd round for every N, so its restart needs only ``g IC2``, which the
core selects in the tree cycle from the derived slot. ``hk_lf_slot_ctl``
registers the slot and parity of the loop input from ``osc_slot_next`` and
``osc_round_odd_next``, and with them the two N flags, so the load-cycle
decode in front of the select and load-enable registers starts at flops of
the slot core. The registers reset to slot 0 on an odd round, as the slot
counter of ``hk_osc`` does.

``hk_qz`` at one lane takes the sign of the base pair. Its dither sequence
advances 8 bits a cycle instead of 32, so the sample of the lane port is the
sequence byte of the same sample as in TX4. ``hk_stab`` adds the oscillator
pair in full (62 bits) before the compare with ``2^57``, because the carry
tree of the narrow compare (``hk_qz_sign``) is only 32 bits wide.

We expect stage A (a 62-bit add, a 2:1 bypass and the register) and stage B
(about 220 operands into a 26-bit word, or 122 into a 62-bit one) to fit
1450 ps, and the quantizer loop above to match the TX4 loop at one lane.
No synthesis of the slot core has been run.

Tests
~~~~~

``dv/unit/loop1`` runs ``hk_loop`` with ``LANES = 1`` and a stand-in for
``hk_lf_cset`` that the testbench loads with the six slot sets of the model.
The ``prep`` tests use the real ``hk_lf_cset`` instead. They prepare bank set 1
after reset and then start the loop with a load, which from the zero set and
stopped slots is the same start as a reset.
``gen_loop1_case.py`` runs the OSC1 model (``OscModel``) and writes, per
cycle, the inputs of ``hk_osc`` at D = 7, the swap and dither taps and the
expected decision. Every decision of a valid sample and the number of
overload restarts are compared.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - make target
     - scenario
   * - ``run-loop1_n1``
     - N = 1, order 4, swap, start, dither, stop and start again
   * - ``run-loop1_n2``, ``run-loop1_n3``
     - N = 2 and 3, a tone on every slot, stops and restarts of one slot
   * - ``run-loop1_overload``
     - initial conditions above the stable amplitude at N = 1 and 3, repeated overload restarts
   * - ``run-loop1_swap``
     - two prepared bank sets of different order, swaps every 301 samples while three slots run
   * - ``run-loop1_load``
     - sync loads while a slot runs, and a load that applies a pending slot-count write
   * - ``run-loop1_idle``
     - stopped slots only (idle bitstream) at N = 1, 3 and 2 with dither
   * - ``run-loop1_mixed``
     - overload restarts of a loud slot meeting swaps, starts, stops and a load at N = 3
   * - ``run-loop1_random_1`` to ``_6``
     - drawn banks, tones (some loud enough to overload, some with a small ``k0``), starts, stops, swaps, dither commands, slot-count writes and loads
   * - ``run-loop1_random_slots_1``, ``_2``
     - as the random tests, but starting with two or three slots, so that the pending restart bits of the other slots are exercised
   * - ``run-loop1_prep_n1``, ``run-loop1_prep_n3``
     - as ``n1`` and ``n3``, with bank set 1 prepared by ``hk_lf_cset`` from the bank image and the slot words in place of the stand-in

hk_osc
------

``hk_osc`` keeps the slot words of both banks and ``OSC_SLOTS``, screens every
push for the oscillator rules of check 1 and check 2 and answers the ones it
refuses, and delays oscillator commands from the command stage to the loop
input (D = 7) and to the lane port. Its two residues modulo 3 (of the command
time and of ``SYNC_LOAD``) come from ``hk_osc_mod3``, a tree of base-4 digit
residues, and are registered.

Check 1 is split between two units. ``hk_osc`` refuses retune and gain and an
oscillator command whose slot is not below N. Types 6 and 7 and dither levels
above 11 pass through to ``hk_seq``, which refuses them as in TX4. Both answer
with ``osc_push_error`` and count nothing. For check 2, ``hk_osc`` keeps the
full ``t_sync`` as well as its residue, because the difference is taken modulo
2^64 and 2^64 is 1 modulo 3. At N = 3 the slot of T is
``(T mod 3 - t_sync mod 3 + c) mod 3``, where c is 1 when ``T < t_sync``. The
slot counter at the loop input counts samples from the load, so it follows
``u`` below with no such correction.

``osc_cmd_push`` follows ``reg_cmd_push`` in the same cycle, and
``osc_push_done`` follows ``seq_push_done`` in the same cycle. A push that the
screen refuses is answered one cycle after ``reg_cmd_push``. ``hk_seq``
answers a forwarded push one cycle after it, or two cycles after it when the
push falls in a load cycle or the cycle after one.

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``time_restart_early``, ``time_arm_clear``
     - in
     - 1
     - from ``hk_time``, the restart registered in the unit
   * - ``reg_sync_load``
     - in
     - TIME_W
     - ``SYNC_LOAD``, taken with an armed pulse as the next ``t_sync``
   * - ``reg_osc_sel``, ``reg_osc_write``
     - in
     - 1
     - an access to 0x300 to 0x3FC in its first access cycle, and its direction
   * - ``reg_osc_addr``, ``reg_osc_wdata``
     - in
     - 6, 32
     - word index (``paddr[7:2]``) and write data
   * - ``reg_active``, ``reg_prep_busy``, ``seq_swap_pending``
     - in
     - 1
     - ``STATUS.ACTIVE``, ``STATUS.PREP_BUSY``, ``STATUS.SWAP_PENDING``
   * - ``reg_cmd_push``, ``reg_cmd_type``, ``reg_cmd_time``, ``reg_cmd_arg0``
     - in
     -
     - the push interface of ``hk_reg``. As for ``hk_seq``, the time and argument are stable from the cycle before ``reg_cmd_push``, because ``hk_osc`` registers their residue a cycle early
   * - ``seq_push_done``, ``seq_push_error``
     - in
     - 1
     - the answer of ``hk_seq`` to a forwarded push
   * - ``seq_rt_valid``, ``seq_rt_ftw``
     - in
     - 1, 32
     - oscillator tap at D = 14, ARG0 of the command
   * - ``osc_rdata``, ``osc_error``
     - out
     - 32, 1
     - read data and PSLVERR of the access, combinational
   * - ``osc_bank_write``
     - out
     - 1
     - the access writes a slot word of the inactive bank, combinational
   * - ``osc_cmd_push``, ``osc_cmd_type``
     - out
     - 1, CMD_TYPE_W
     - push forwarded to ``hk_seq``, with type 5 given as 0
   * - ``osc_push_done``, ``osc_push_error``
     - out
     - 1
     - answer to ``hk_reg``, from ``hk_seq`` or from the screen one cycle after the push
   * - ``osc_rej_slot``
     - out
     - 1
     - with ``osc_push_done``, the push was refused for check 2
   * - ``osc_flush``
     - out
     - 1
     - in the ``time_restart`` cycle, an oscillator command between the command stage and the lane port is dropped by the load
   * - ``osc_prep_k0``, ``osc_prep_k1``
     - out
     - 3 x 32, 3 x 30
     - ``K0`` and ``K1`` of the inactive bank, slot 0 in the low bits
   * - ``osc_prep_ic1``, ``osc_prep_ic2``
     - out
     - 3 x 20
     - ``IC1`` and ``IC2`` of the inactive bank, slot 0 in the low bits

Toward the loop, the outputs describe the sample at the loop input,
``t_out + 7``. Every one is registered except the slot and parity, which
``hk_osc`` gives one cycle early from its counter, so that the slot core can
register them next to its decode. In the table, ``osc_slot`` and
``osc_round_odd`` name these values one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``osc_slot_next``
     - out
     - 2
     - ``osc_slot`` of the next cycle, the slot of the sample, ``u mod N`` with ``u = (t - t_sync) mod 2^64``
   * - ``osc_round_odd_next``
     - out
     - 1
     - ``osc_round_odd`` of the next cycle, high when the sample's round ``floor(u / N)`` is odd, so its slot keeps no chain state there
   * - ``osc_running``
     - out
     - 3
     - slots running at the sample, after any start or stop on it. A restart of every slot reloads the initial conditions of these slots, and the loop takes the running or the stopped constants of each slot from it
   * - ``osc_load_valid``, ``osc_load_run``
     - out
     - 1
     - a start (``run`` 1) or stop (``run`` 0) of slot ``osc_slot`` at this sample, which restarts that slot alone
   * - ``osc_clear``
     - out
     - 1
     - a slot-count change at this sample, which restarts every slot with all states zero

After reset and in a load cycle the loop input holds sample ``t_out + 7``
with ``t_sync = t_out``, so ``osc_slot`` is ``7 mod N`` and
``osc_round_odd`` is the parity of ``floor(7 / N)``. Overload and bank-swap
restarts are found inside the loop, which reads ``osc_running`` of the
restart sample as it travels with the block.
