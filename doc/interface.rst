Hakodate-DSM interface specification
====================================

Hakodate-DSM turns complex baseband into a one-bit bandpass bitstream centered
on a programmable carrier. Each cycle of ``clk`` carries four output samples
(lanes 0 to 3, lane 0 earliest), so at 600 MHz the bitstream runs at
2.4 GS/s. This document is the specification of the TX4 build (``hk_tx4``),
and its last two sections specify the one-lane OSC1 build (``hk_osc1``) and
the dual-band TX4D build (``hk_tx4d``) by their differences from TX4. It decides every disagreement between the RTL, the
reference model and the tests. Numbers that verification needs are given here
once.

Throughout, a *sample* is one output sample (one lane of one cycle), a *block*
is the four samples of one cycle, and block ``n`` holds samples ``4n`` to
``4n+3``. Times are sample indices in the 64-bit timebase.

Ports
-----

All ports are synchronous to ``clk``. There is one clock domain.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 600 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, synchronized inside the block
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes. A write with ``pstrb`` other than ``4'hF`` completes with PSLVERR and changes nothing
   * - ``pprot``
     - in
     - 3
     - APB4 protection, accepted and ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data, valid when ``pready`` is high
   * - ``pready``
     - out
     - 1
     - APB4 ready, low while the block is in reset
   * - ``pslverr``
     - out
     - 1
     - APB4 error, valid when ``pready`` is high
   * - ``s_axis_tvalid``
     - in
     - 1
     - AXI4-Stream valid
   * - ``s_axis_tready``
     - out
     - 1
     - AXI4-Stream ready, low only while the sample memory is full or the block is in reset
   * - ``s_axis_tdata``
     - in
     - 32
     - I in bits 15:0, Q in bits 31:16, each signed with 15 fraction bits
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a burst
   * - ``s_axis_tuser``
     - in
     - 64
     - burst start time on the first beat of a burst, ignored on other beats
   * - ``sync_in``
     - in
     - 1
     - timebase alignment pulse, sampled by a plain register
   * - ``out_lane``
     - out
     - 4
     - bitstream, bit k is lane k, 1 means +1 and 0 means -1. Registered
   * - ``out_marker``
     - out
     - 1
     - frame marker, high in a cycle whose ``t_out`` is a multiple of ``2^MARKER.LOG2``. Registered
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of ``IRQ_STATUS & IRQ_ENABLE``. Registered

Clock and reset
---------------

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer. Every register of the block, data path included, is reset. The
block is *in reset* from the assertion of ``rst_n`` to the second rising edge
of ``clk`` after ``rst_n`` rises. While in reset ``pready`` and
``s_axis_tready`` are low, ``out_lane`` carries ``4'b0101`` and ``out_marker``
and ``irq`` are low. No transfer is accepted.

An APB access or a stream beat that is presented while the block is in reset
is not lost. ``pready`` and ``s_axis_tready`` stay low until the block leaves
reset, and the access or beat is then taken exactly as if it had been
presented first in the first cycle after reset. A reset that is asserted in
the middle of an access or a burst is handled in the same way. The block keeps
nothing of the part before the reset, so whatever the master still presents
after it is taken as a new access, or as the head of a new burst.

The first cycle after reset has ``t_out = 0``. An APB access or a stream beat
presented in that cycle is accepted as in any other cycle. After reset the
output is muted with the reset value of ``MUTE_PATTERN``, bank 0 is active
with an all-zero constant set, so the loop acts as a plain quantizer of
``x + d``, the NCO word, phase and gain are zero, dither is off, the command
queue and the sample memory are empty, and the next stream beat starts a
burst.

Timebase and stage times
------------------------

``t_out`` is the index of the lane-0 sample on ``out_lane`` in the current
cycle. It advances by 4 every cycle and wraps modulo 2^64. A unit that
processes a block D cycles ahead of the lane port sees the stage time
``t_out + 4D``. A unit acts on a command for sample T in the cycle in which
its stage window ``[t_out + 4D, t_out + 4D + 3]`` contains T, at lane
``T mod 4``. The depths are fixed:

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - stage
     - D
     - what the stage holds
   * - lane port register
     - 0
     - ``out_lane``
   * - decision register
     - 1
     - quantizer decisions, mute is applied here
   * - quantizer select
     - 2
     - the sixteen candidate words of this block, the quantizer decides
   * - candidate stage
     - 3
     - base words of this block, the candidate sums are compared with zero
   * - second base tree cycle
     - 4
     - base words of this block are completed, dither of this block
   * - first base tree cycle, dither generator
     - 5
     - base words of this block are being summed, dither of this block is
       generated, dither commands apply
   * - x-term section input
     - 7
     - NCO output ``x`` of this block, bank swaps enter the loop
   * - command stage (NCO input)
     - 14
     - interpolator output of this block, retune and gain apply
   * - ingress release
     - 32
     - the sample of slot ``t_out + 128`` leaves the sample memory

The input sample of slot T leaves the ingress in the cycle with
``t_out + 128 = T``. Slots are multiples of 16, so a release happens every
fourth cycle.

Time order
~~~~~~~~~~

Every time in the block (``t_out``, stage times, command times, burst start
times, slots and the dither origin) is a 64-bit sample index that wraps modulo
2^64, and times are compared by their difference. For two times a and b,
``a - b`` means the difference modulo 2^64 read as a signed 64-bit number,
from -2^63 to 2^63 - 1, and ``a >= b`` (a is at or after b) means
``a - b >= 0``. Likewise ``a < b`` means ``a - b < 0``, and ``a + n`` for a
number n is taken modulo 2^64. Every rule of this specification that compares
times uses this order, so the rules read the same on both sides of the wrap.
For example, with ``t_out = 2^64 - 64`` a command for ``T = 64`` has
``T - t_out = 128`` and passes the lead check, and a burst starting at
``S = 2^64 - 16`` owns the slots ``2^64 - 16``, 0, 16 and so on.

A time more than 2^63 - 1 samples after another one therefore reads as
before it. At 2.4 GS/s that is over a century, so it matters only for values
that software writes (a command time or a burst start far from ``t_out``),
which then fail as late. One band is left open: a command time from 2^63 to
2^63 + 127 samples after ``t_out`` passes the lead check ``T >= t_out + 128``
but lies before ``t_out``, and what the queue does with it is not specified.
Software must not write such a time.

Latency
~~~~~~~

``L_TX = 58`` samples. It is the group delay of the interpolator (5 taps at
300 MS/s, 3 taps at 600 MS/s and 6 taps at 2.4 GS/s, that is 40 + 12 + 6) and
nothing else, because burst times are already in the output timebase. The
interpolated response of the input sample of slot T spans output samples T to
T + 116 and peaks at T + 58. The loop has a unity signal transfer function
with no delay, so ``x`` of sample t reaches the bitstream at sample t. No
event (reset, retune, underflow, overload, bank swap, sync) changes L_TX.

Commands
--------

A command is written through APB (``CMD_TIME_LO``, ``CMD_TIME_HI``,
``CMD_ARG0``, ``CMD_ARG1``, then ``CMD_PUSH`` with the type). Its effect is
defined at the lane port: the command for time T changes sample T and every
later sample, and no earlier one.

.. list-table::
   :header-rows: 1
   :widths: 14 8 38 40

   * - type
     - code
     - arguments
     - effect from sample T on
   * - retune
     - 0
     - ``ARG0`` frequency word FTW, ``ARG1[15:0]`` phase word PW, ``ARG1[16]`` phase reset
     - the NCO word is FTW. With phase reset, the NCO phase of sample T is ``PW << 16``
   * - gain
     - 1
     - ``ARG0[15:0]`` gain, unsigned with 15 fraction bits
     - the upconverter gain is the new value
   * - bank swap
     - 2
     - none
     - the loop restarts at sample T with the prepared bank (see Restart)
   * - mute
     - 3
     - ``ARG0[0]`` 1 mute, 0 unmute
     - the lanes carry the mute pattern (mute) or the decisions (unmute)
   * - dither
     - 4
     - ``ARG0[0]`` enable, ``ARG0[7:4]`` level 0 to 11
     - dither of sample T uses the new enable and level
   * - oscillator start
     - 5
     - OSC1 only
     - refused in TX4

Write-time checks
~~~~~~~~~~~~~~~~~

The push is checked against ``t_out`` of the cycle in which its APB access
phase begins. The checks are made in this order and the first that fails
decides. Only the reasons with a counter count.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - order
     - check
     - outcome when it fails
   * - 1
     - type is 0 to 4, dither level is at most 11
     - PSLVERR, no counter
   * - 2
     - ``T >= t_out + 128`` (minimum lead)
     - PSLVERR, ``CNT_CMD_LATE``, ``IRQ.CMD_REJECT``
   * - 3
     - ``T >=`` the time of the last accepted command of any type
     - PSLVERR, ``CNT_CMD_ORDER``, ``IRQ.CMD_REJECT``
   * - 4
     - ``T >=`` 64 + the time of the last accepted command of the same type
     - PSLVERR, ``CNT_CMD_SPACING``, ``IRQ.CMD_REJECT``
   * - 5
     - the queue holds fewer than 32 commands
     - PSLVERR, ``CNT_CMD_FULL``, ``IRQ.CMD_REJECT``

Checks 3 and 4 compare with the last *accepted* commands, whether they are
still queued, staged, in flight or done. Every check compares times in the
time order above (see Time order), so a check never fails or passes only
because ``t_out + 128`` or ``T`` has wrapped.
An armed sync load forgets the last accepted times, so after a sync checks 3
and 4 pass for any time. The full check uses the level before any command
leaves the queue in the same cycle, so a push to a full queue is refused even
when the head leaves in that cycle. A push that passes every check is
accepted and the write completes without error. ``pready`` of a push is
returned at most 3 cycles after the access phase begins.

Execution
~~~~~~~~~

The queue is a first-in first-out store in time order. Its head moves to the
staging register of its type when ``T < t_out + 88`` (eight cycles ahead of
the command stage), one command per cycle. A staged command applies at the
command stage, in the cycle with ``t_out + 56 <= T <= t_out + 59``. Retune
and gain act there. Bank swap, mute and dither travel on with the block that
holds sample T and act at their own stage. A bank swap whose set is not
prepared (``STATUS.READY`` low) when it reaches the command stage is
rejected, counted in ``CNT_SWAP_REJECT`` and raises ``IRQ.SWAP_REJECT``, and
the loop is not restarted. Because commands of one type are at least 64
samples apart, at most one command of a type is between the command stage and
the lane port at any time.

Bank swap bookkeeping: a swap is *pending* from its acceptance until it has
been rejected, flushed, or its sample T is on the lane port. While a swap is
pending ``STATUS.SWAP_PENDING`` is high. In the cycle in which sample T of an
accepted swap is on the lane port, ``STATUS.ACTIVE`` toggles and
``STATUS.READY`` clears, so a swap undone by a sync load never changes them.

Sync
----

``sync_in`` is sampled by an ordinary register on every rising edge. It is not
synchronized, because two chips can only agree to the sample if both see the
pulse on the same edge. The board must route it with ``clk``, and the SDC gives
it input delays. A *pulse* is a rising edge k at which ``sync_in`` is high
after being low at edge k-1. The sampling register reads high while the block
is in reset, so a level that is already high when reset ends is not a pulse,
and the earliest pulse is the second edge after reset.

If ``CTRL.SYNC_ARM`` is set at the cycle of the pulse, the pulse is armed:
``SYNC_ARM`` clears, the value of ``SYNC_LOAD`` at that cycle is captured as
V, and the cycle that begins at edge k+4 has ``t_out = V``. That is the *load
cycle*. A pulse while ``SYNC_ARM`` is clear is counted in
``CNT_SYNC_UNARMED`` and ignored. So is a pulse at edges k+1 to k+3 of an
armed pulse, even when software has set ``SYNC_ARM`` again by then. The load
in flight is kept, and ``SYNC_ARM`` stays set for a later pulse. An
armed load is counted in ``CNT_SYNC_LOAD`` and raises ``IRQ.SYNC_LOAD``.

The load restarts the whole data path. At the start of the load cycle:

* every data-path pipeline register holds zero, the interpolator delay lines
  are empty and the ingress has released nothing in the new timebase, so
  ``x(t) = 0`` for every ``t < V + 128``,
* the NCO phase of sample V is ``NCO_PHASE0``, with the word in effect,
* the dither generator is reseeded from ``DITHER_SEED``, with origin
  ``O = V + 16`` (see Dither),
* the loop restarts at lane 0 of block ``V/4 + 3`` (sample V + 12) with the
  active bank, and that block is a state point (see Block machine),
* samples V to V + 11 carry the mute pattern, whatever the mute setting,
* the command queue and staging registers are emptied, commands in flight
  between the command stage and their stage are dropped, a command that had
  applied at its stage but whose sample had not reached the lane port is
  undone, and a pending bank swap is cancelled. Each accepted command whose
  sample had not reached the lane port counts once in ``CNT_CMD_FLUSH`` and
  raises ``IRQ.SYNC_FLUSH``, except a swap already rejected at the command
  stage,
* the last accepted times used by write-time checks 3 and 4 are forgotten,
* the sample memory is emptied and, if the last burst written is still open,
  its remaining beats are discarded as they arrive up to its TLAST. Each
  discarded sample counts once in ``CNT_ING_FLUSH`` and raises
  ``IRQ.SYNC_FLUSH``, except the beats of a burst that was being dropped for
  its start time, which stay counted as one dropped burst.

Settings persist across the load at the values in effect at the lane port
in the last cycle before the load: NCO word, gain, mute, dither enable and
level, and the active bank. A command that had applied at its stage but whose
sample had not reached the lane port is undone, exactly as if it had never
been queued. After the same armed sync, two instances with the same settings
and registers, fed the same stream and the same commands, produce identical
bitstreams whatever each did before the sync.

``SYNC_LOAD_LO`` must have its low four bits zero. A write with a nonzero low
nibble completes with PSLVERR and changes nothing, because a load value off a
multiple of 16 would put input slots off their grid.

Ingress
-------

A burst is a run of beats that ends with TLAST. The first beat after reset,
after a TLAST, or after the end of a flushed burst is the head of a burst. Its
``s_axis_tuser`` is the burst start time S. Sample n of the burst (the beat
n, from 0) owns slot ``S + 16n``.

A burst is dropped whole, counted once in ``CNT_BURST_DROP`` and raises
``IRQ.BURST_DROP``, when S is not a multiple of 16 or when
``S >= t_out + 128 + 2^22`` at the cycle the head beat is accepted, in the
time order (see Time order). Its beats are accepted and discarded. A start
time before ``t_out + 128`` is accepted, and its samples are discarded as late
by the release rules below.

The samples of accepted bursts wait in a 128-entry memory in arrival order.
Each burst also stores its start time as a header entry, so a burst of n beats
takes n + 1 entries. ``s_axis_tready`` is low exactly when the memory holds
128 entries, or holds 127 and the next beat is the head of a burst (which
needs two entries). A beat holds its entry from the cycle after it is
accepted. A released or discarded sample frees its entry at the end of its
release cycle, and a burst's header entry is freed with the burst's first
sample. A beat that is discarded as it arrives (after an underflow, or of a
dropped or flushed burst) takes no entry.

A beat takes part in releases from the fifth cycle after the cycle in which
it is accepted. A beat accepted in cycle c has therefore *arrived* for a
release in cycle r when ``c <= r - 5``, and a beat accepted later is treated
as not yet written.

In every release cycle (``t_out + 128 = T``, T a multiple of 16) the ingress
hands exactly one sample to the interpolator, decided as follows:

1. Every sample at the head of the memory whose slot is before T is discarded,
   across burst boundaries, and counted in ``CNT_LATE``.
2. If the head sample's slot is T, it is released.
3. Otherwise zero is released. If the head burst is still open (its TLAST has
   not been written), its next slot is T and its next beat has not arrived,
   this is an underflow: it counts once in ``CNT_UNDERFLOW`` and raises
   ``IRQ.UNDERFLOW``. That beat, when it arrives, is discarded without being
   counted as late. After an underflow the burst's next slot is the following
   one, so an open burst whose beats stop arriving counts one underflow in
   every release until its TLAST has arrived. If the head burst is open and its
   next slot is already before T, zero is released without an underflow, and
   that beat is counted as late when it arrives.

The memory's order is the arrival order, so an overlapping later burst waits
behind the earlier one and loses its overlapped samples as late. Discarding
never makes a later sample late: the rules above hold for every input the
port can accept.

.. include:: interface_frontend.rst

Modulator loop
--------------

.. include:: interface_loop.rst

Output
------

Lane k of ``out_lane`` carries the decision of the sample, or bit k of
``MUTE_PATTERN`` when the sample is muted. A sample is muted after reset
until an unmute command, from a mute command's time until the next unmute
command's time, and for the twelve samples that start at a sync load. The
loop keeps running while muted, so an unmute continues the bitstream with no
transient. The reset pattern ``4'b0101`` alternates +1 and -1, which has
energy only at half the output rate.

``out_marker`` is high in every cycle whose ``t_out`` is a multiple of
``2^MARKER.LOG2``. ``LOG2`` takes 2 to 31, other values are refused with
PSLVERR.

Observation path
----------------

.. include:: interface_obs.rst

Registers
---------

.. include:: interface_regs.rst

.. include:: interface_osc1.rst

.. include:: interface_tx4d.rst
