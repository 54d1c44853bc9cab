TX4D build
----------

TX4D (``hk_tx4d``) puts two carriers into one bitstream, so a small cell can
transmit two bands through one switch-mode amplifier. It is the four-lane TX4
with a second stream channel. Each band has its own ingress, interpolator and
NCO, and the two real four-lane NCO outputs are added and clamped before they
enter the one loop. A dual-band bank places the loop's noise zeros at both
carriers.

Everything in this specification that is not changed below holds for TX4D as
written for TX4. In this section *band A* is the stream on ``s_axis_*`` with
the TX4 registers, and *band B* is the stream on ``s_axis_b_*`` with the rows
below. Band A's rows keep the TX4 addresses, so TX4 software runs unchanged on
band A.

Ports
~~~~~

TX4D has every port of TX4 and a second AXI4-Stream slave.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - description
   * - ``s_axis_b_tvalid``
     - in
     - 1
     - band B valid
   * - ``s_axis_b_tready``
     - out
     - 1
     - band B ready, low only while band B's sample memory is full or the block is in reset
   * - ``s_axis_b_tdata``
     - in
     - 32
     - band B I in bits 15:0, Q in bits 31:16
   * - ``s_axis_b_tlast``
     - in
     - 1
     - last beat of a band B burst
   * - ``s_axis_b_tuser``
     - in
     - 64
     - band B burst start time on the first beat of a burst

Every rule of section Ingress applies to each port on its own, with its own
128-entry memory, its own bursts and its own counters. The two ports never
wait for each other. An underflow, a late sample or a dropped burst of one band
changes nothing in the other band.

Latency
~~~~~~~

Both bands have ``L_TX = 58`` samples, as in TX4. The sum and clamp take no
pipeline stage of their own: the clamped sum is formed in front of the first
register of the loop's x-term section, which in TX4 takes ``nco_x`` as it is.
Every stage depth of the TX4 table holds in TX4D.

Sum and clamp
~~~~~~~~~~~~~

Lane k of ``nco_x`` of band A and of band B in the cycle with
``t_out + 28 = t`` hold ``xA(t + k)`` and ``xB(t + k)``, each formed by the
front-end arithmetic of TX4 from its own stream, word, phase and gain. The
loop input is

::

    x(t) = sat20(xA(t) + xB(t))

with ``sat20`` from section Front end. A sample whose sum lies outside
-2^19 ... 2^19 - 1 is *clamped*. Each clamped sample counts once in
``CNT_CLAMP`` and raises ``IRQ.CLAMP`` at the end of the cycle after the one in
which its block is on ``nco_x``, that is at the end of the cycle with
``t_out = t - 24`` for the block of samples t to t + 3.

Commands
~~~~~~~~

Each band has its own command queue with the rules of section Commands
(write-time checks, execution, 32 entries, the 64-sample spacing per type and
the pre-window), kept separately. Band A's queue is TX4's, at TX4's addresses,
and takes every type. Band B's queue takes only retune (type 0, including the
phase-reset hop of ``ARG1[16]``) and gain (type 1). A band B push of any other
type fails check 1 (PSLVERR, no counter). Band B's checks 2 to 5 count in band
B's counters and raise ``IRQ.B_CMD_REJECT``, and compare only with band B's own
last accepted commands and queue level. A band B retune or gain command acts on
band B's NCO and nothing else.

Bank swap, mute and dither act on the whole bitstream as in TX4 and are pushed
to band A's queue. The observation path is that of TX4. Its two channels can
be set on the two centers.

Commands of both queues for one sample both take effect on that sample, on
any lane. The two queues never delay, refuse or reorder each other. A push
occupies the one APB port, so two pushes never meet in one cycle, and the
order of pushes to the two queues is free.

Dual-band banks
~~~~~~~~~~~~~~~

A dual-band bank places its resonators at two centers. Each bank gains a
second center coefficient ``K_c2 = KC2 + KC3`` and a band bit per resonator,
bit 24 of ``D_i``, above its three digit fields. Resonator i uses

::

    K_i = K_c(band_i) + D_i,   K_c(0) = KC0 + KC1,   K_c(1) = KC2 + KC3

and in the expansion engine each digit of ``KC2`` and ``KC3`` contributes its
own rounded term to a band-1 resonator, exactly as the digits of ``KC0`` and
``KC1`` do to a band-0 resonator (section Expansion engine). ``KC2`` and
``KC3`` are used words of the bank when at least one used resonator has its
band bit set, and then the format checks of preparation apply to them. A bank
whose used band bits are all zero is prepared exactly as in TX4, whatever
``KC2`` and ``KC3`` hold. Every derived constant, the threshold and every
later rule are unchanged.

Software that writes ``D_i`` as a 24-bit word, as TX4 software does, clears the
band bit with the same write, so a bank rewritten for one band keeps no stale
band bit.

TX4 accepts dual-band banks with the same registers and the same rules,
because the loop does not depend on the number of carriers. OSC1 does not:
its slot engine derives one constant set per oscillator slot from the
single-center format, so in OSC1 bit 24 of ``D_i`` is not stored and reads
zero, and the ``KC2`` and ``KC3`` addresses complete with PSLVERR as
unmapped.

Moving either band's zeros needs a new bank and a bank swap, and a swap
restarts the whole loop at its sample, under both bands. The other band sees
this as a short transient of its noise, because the loop starts again from a
zero state, while its signal passes unchanged (the signal transfer function is
1). When both bands change center, both changes go into one bank and one
swap.

Two swaps are spaced by the time that the inactive bank needs to become
writable, written and prepared again. After a swap at T1 the old bank is
writable once ``SWAP_PENDING`` falls, in the cycle in which sample T1 is on the
lane port. It is then written, prepared (at most 4,096 cycles, see Expansion
engine), and a swap for it is pushed with the lead of 128 samples. The
shortest spacing of two swaps that both take effect is therefore

::

    T2 - T1 >= 4 * (Nw + Np) + 128

samples, with ``Nw`` the cycles from the fall of ``SWAP_PENDING`` to the end of
the ``PREPARE`` write (at least one cycle per bank word written) and ``Np`` the
preparation cycles up to ``READY``. A second swap pushed for an earlier time is
accepted if it meets the write-time checks, and is rejected at its time as a
swap without a prepared set (``CNT_SWAP_REJECT``), because ``PREPARE`` is
refused while the first swap is pending.

Sync, reset and flush
~~~~~~~~~~~~~~~~~~~~~

An armed sync load acts on both bands as section Sync describes for one. Both
queues and their staging registers are emptied, both NCOs restart their phase
(band B from ``NCO_PHASE0_B``) with the word and gain in effect at the lane port
in the last cycle before the load, and both sample memories are emptied with
their open bursts discarded up to TLAST. Commands and samples count by the
rules of section Sync, per band: band A in ``CNT_CMD_FLUSH`` and ``CNT_ING_FLUSH`` with
``IRQ.SYNC_FLUSH``, band B in ``CNT_B_CMD_FLUSH`` and ``CNT_B_ING_FLUSH`` with
``IRQ.B_SYNC_FLUSH``. The last accepted times of both queues are forgotten.

Reset closes both stream ports (``s_axis_tready`` and ``s_axis_b_tready`` low)
and the APB port exactly as section Clock and reset describes, and a beat on
either port or an APB access in the first cycle after reset is accepted as in
any other cycle. After reset band B's NCO word, phase and gain are zero, as
band A's are.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - band A and band B commands for one sample, also on lane 3
     - both take effect on that sample
   * - a far-future command in band B's queue, or band B's queue full, and a band A push
     - the band A push is checked against band A's queue alone
   * - writes to the command registers of both queues interleaved
     - each push takes the words of its own queue's registers
   * - sync load while both queues hold commands and both memories hold bursts
     - everything of both bands is flushed and counted per band
   * - swap between a single-band and a dual-band bank in the block of an overload restart
     - as in TX4: each restart makes its own segment, and at one sample the swap wins
   * - clamp count and ``CLEAR_COUNTERS`` in one cycle
     - the clear wins
   * - band B event and a write of one to its ``IRQ_STATUS`` bit in one cycle
     - the bit stays set

Registers
~~~~~~~~~

``BUILD`` reads 0x01000204 (build 2, four lanes, release 1.0). The band B rows
sit 0x400 above the band A rows that they mirror, and the new bits of
``IRQ_STATUS`` and ``IRQ_ENABLE`` follow bit 10. Every rule of section
Registers holds for them.

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 12 53

   * - address
     - register
     - access
     - reset
     - fields and side effects
   * - 0x0B4
     - ``CNT_CLAMP``
     - RO
     - 0
     - clamped samples of the sum
   * - 0x180 + 0x40b, 0x184 + 0x40b
     - ``BANKb_KC2``, ``BANKb_KC3``
     - RW
     - 0
     - [23:0] second center words of bank b. Also in TX4. The bank rules (lock, ``READY``) apply
   * - 0x10C + 0x40b + 4i
     - ``BANKb_D``\ i
     - RW
     - 0
     - [23:0] offset word, [24] band bit of resonator i+1. Also in TX4
   * - 0x40C
     - ``STATUS_B``
     - RO
     - 0
     - [13:8] ``QUEUE_LEVEL`` of band B's queue, 0 to 32
   * - 0x428
     - ``NCO_PHASE0_B``
     - RW
     - 0
     - band B's NCO phase of the first sample after a sync load
   * - 0x440, 0x444
     - ``CMD_B_TIME_LO``, ``CMD_B_TIME_HI``
     - RW
     - 0
     - band B command time
   * - 0x448, 0x44C
     - ``CMD_B_ARG0``, ``CMD_B_ARG1``
     - RW
     - 0
     - band B command arguments
   * - 0x450
     - ``CMD_B_PUSH``
     - WO
     - \-
     - [2:0] type, 0 or 1. Pushes to band B's queue. PSLVERR when refused. ``pready`` within 3 cycles
   * - 0x480 to 0x48C
     - ``CNT_B_CMD_LATE``, ``CNT_B_CMD_ORDER``, ``CNT_B_CMD_SPACING``, ``CNT_B_CMD_FULL``
     - RO
     - 0
     - band B pushes refused for lead, order, spacing, full queue
   * - 0x494, 0x498
     - ``CNT_B_CMD_FLUSH``, ``CNT_B_ING_FLUSH``
     - RO
     - 0
     - band B commands and samples dropped by sync loads
   * - 0x49C, 0x4A0, 0x4A4
     - ``CNT_B_BURST_DROP``, ``CNT_B_LATE``, ``CNT_B_UNDERFLOW``
     - RO
     - 0
     - band B dropped bursts, late samples, underflows

Every other address from 0x400 to 0xFFC completes with PSLVERR, 0x490 among
them. In TX4 and OSC1 the band B rows and ``CNT_CLAMP`` are unmapped (in OSC1
0x0B4 is ``CNT_OSC_SLOT``), and bits 16 to 11 of ``IRQ_STATUS`` and
``IRQ_ENABLE`` read zero.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - bit
     - name
     - set by (TX4D)
   * - 11
     - ``B_CMD_REJECT``
     - a band B push refused for lead, order, spacing or a full queue
   * - 12
     - ``B_SYNC_FLUSH``
     - a sync load that dropped band B commands or samples
   * - 13
     - ``B_BURST_DROP``
     - a dropped band B burst
   * - 14
     - ``B_LATE``
     - a discarded late band B sample
   * - 15
     - ``B_UNDERFLOW``
     - a band B underflow
   * - 16
     - ``CLAMP``
     - a clamped sample of the sum

Dual-band coefficient design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test banks of TX4D place M = order / 2 resonators at two centers. The NTF
is the product of two band-stop designs of one family, each with NTF(inf) = 1:
one of order 2 at each center for order 4, orders 4 and 2 for order 6, and
order 4 at each center for order 8. The resonators of the first center come
first in the chain with their band bits clear, and those of the second center
follow with their band bits set. ``KC0 + KC1`` is the mean of the first
center's ``K_i`` and ``KC2 + KC3`` that of the second, each rounded to two
words, and every ``D_i`` is the nearest word to ``K_i`` minus its own center.

A product whose floating-point loop without a threshold has a quantizer input
above 100, or a scaled state above 1e6, at every level from -40 to -6 dBFS (both
tones at that level, 2 dB steps) is unstable. It is designed again with both
halves' bandwidths multiplied by ``1 - 0.1 s`` for s = 1, 2, ... 5, and the
first s whose loop is not unstable is kept. The in-band window of each band
stays its center plus and minus half its nominal bandwidth.

.. list-table::
   :header-rows: 1

   * - point
     - family
     - centers
     - bandwidth of each band
     - order
   * - 1
     - Butterworth
     - 0.15, 0.35
     - 0.01
     - 8
   * - 2
     - Chebyshev, 0.5 dB ripple
     - 0.2, 0.23
     - 0.01
     - 8
   * - 3
     - Butterworth
     - 0.05, 0.45
     - 0.01
     - 4

Each band has its own tone, on the odd bin next to ``(center + bandwidth / 4)
N`` for an FFT of N samples. Both tones have the same level, given per tone
in dBFS, and they are swept together from -40 to 0 dBFS. Each band's
peak-SNR level is taken on its own. Every band must meet the targets of a
single band, so its SNR is within 1 dB of the floating-point loop at its
peak-SNR level and 10 dB below, and its in-band noise is within 2 dB of the
linear prediction.
