All registers are 32 bits wide at word addresses. Fields not listed read as
zero and are ignored on writes. An access to an address not in this map, a
write to a read-only register, and a write with ``pstrb`` other than ``4'hF``
complete with PSLVERR and change nothing. Reads of write-only registers return
zero.

A write completes in its first access cycle, except a write to ``CMD_PUSH``
(see below). A read takes exactly two access cycles, because the read data is
registered. ``pready`` is low in the first access cycle and high in the
second, where ``prdata`` and ``pslverr`` are valid. The data is the content of
the register in the cycle in which the access phase begins, and the side
effects of a read (the copies into ``TIME_HI`` and ``OBSc_POWER_HI``) take
place at the end of that cycle.

Access types: RO read-only, RW read-write, W1C write one to clear, WO
write-only, W1S write one to start (reads zero).

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 12 53

   * - address
     - register
     - access
     - reset
     - fields and side effects
   * - 0x000
     - ``ID``
     - RO
     - 0x484B4453
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - 0x01000004
     - [7:0] lanes (4), [15:8] build (0 TX4, 1 OSC1, 2 TX4D), [23:16] minor and [31:24] major release number (release 1.0)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``SYNC_ARM``, cleared by hardware at an armed pulse. [1] ``PREPARE`` (W1S) starts preparation of the inactive bank. [2] ``CLEAR_COUNTERS`` (W1S) clears every counter. A write with ``PREPARE`` set while ``PREP_BUSY`` or ``SWAP_PENDING`` is high completes with PSLVERR and changes nothing
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x20
     - [0] ``ACTIVE`` bank. [1] ``PREP_BUSY``. [2] ``READY``, the inactive set holds the constants of the inactive bank. [3] ``PREP_ERROR`` of the last preparation. [4] ``SWAP_PENDING``. [5] ``MUTED`` at the lane port. [13:8] ``QUEUE_LEVEL``, 0 to 32. [18:16] ``PREP_CAUSE`` of the last preparation, 0 without error (see Expansion engine)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - sticky event bits, see below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [10:0] enable mask for ``irq``
   * - 0x018
     - ``TIME_LO``
     - RO
     - \-
     - ``t_out[31:0]`` of the cycle in which the read's access phase begins. The read also copies ``t_out[63:32]`` of that cycle into ``TIME_HI``
   * - 0x01C
     - ``TIME_HI``
     - RO
     - 0
     - high word copied by the last ``TIME_LO`` read
   * - 0x020
     - ``SYNC_LOAD_LO``
     - RW
     - 0
     - load value bits 31:0. A write with bits 3:0 nonzero completes with PSLVERR and changes nothing
   * - 0x024
     - ``SYNC_LOAD_HI``
     - RW
     - 0
     - load value bits 63:32
   * - 0x028
     - ``NCO_PHASE0``
     - RW
     - 0
     - NCO phase of the first sample after a sync load
   * - 0x02C
     - ``DITHER_SEED``
     - RW
     - 0x00000001
     - [30:0] seed. A write of zero in bits 30:0 completes with PSLVERR and changes nothing
   * - 0x030
     - ``MUTE_PATTERN``
     - RW
     - 0x5
     - [3:0] lane values while muted
   * - 0x034
     - ``MARKER``
     - RW
     - 8
     - [4:0] ``LOG2`` of the marker period in samples. A write below 2 completes with PSLVERR and changes nothing
   * - 0x040
     - ``CMD_TIME_LO``
     - RW
     - 0
     - command time bits 31:0
   * - 0x044
     - ``CMD_TIME_HI``
     - RW
     - 0
     - command time bits 63:32
   * - 0x048
     - ``CMD_ARG0``
     - RW
     - 0
     - first command argument
   * - 0x04C
     - ``CMD_ARG1``
     - RW
     - 0
     - second command argument
   * - 0x050
     - ``CMD_PUSH``
     - WO
     - \-
     - [2:0] type. Pushes the command built from the four registers above. PSLVERR when refused (see Commands). ``pready`` within 3 cycles
   * - 0x080
     - ``CNT_CMD_LATE``
     - RO
     - 0
     - pushes refused for lead
   * - 0x084
     - ``CNT_CMD_ORDER``
     - RO
     - 0
     - pushes refused for time order
   * - 0x088
     - ``CNT_CMD_SPACING``
     - RO
     - 0
     - pushes refused for spacing
   * - 0x08C
     - ``CNT_CMD_FULL``
     - RO
     - 0
     - pushes refused on a full queue
   * - 0x090
     - ``CNT_SWAP_REJECT``
     - RO
     - 0
     - bank swaps rejected at their time
   * - 0x094
     - ``CNT_CMD_FLUSH``
     - RO
     - 0
     - commands dropped by sync loads
   * - 0x098
     - ``CNT_ING_FLUSH``
     - RO
     - 0
     - samples dropped by sync loads
   * - 0x09C
     - ``CNT_BURST_DROP``
     - RO
     - 0
     - bursts dropped for their start time
   * - 0x0A0
     - ``CNT_LATE``
     - RO
     - 0
     - samples discarded because their slot had passed
   * - 0x0A4
     - ``CNT_UNDERFLOW``
     - RO
     - 0
     - slots filled with zero inside an open burst
   * - 0x0A8
     - ``CNT_OVERLOAD``
     - RO
     - 0
     - overload restarts
   * - 0x0AC
     - ``CNT_SYNC_UNARMED``
     - RO
     - 0
     - sync pulses ignored
   * - 0x0B0
     - ``CNT_SYNC_LOAD``
     - RO
     - 0
     - armed sync loads
   * - 0x100
     - ``BANK0_CFG``
     - RW
     - 0
     - [1:0] order code, [11:8] ``sigma_1``, [15:12] ``sigma_2``, [19:16] ``sigma_3``, [23:20] ``sigma_4`` (bits 3:0 of each scale), [27:24] bit 4 of ``sigma_1`` to ``sigma_4``
   * - 0x104, 0x108
     - ``BANK0_KC0``, ``BANK0_KC1``
     - RW
     - 0
     - [23:0] center words
   * - 0x10C + 4i
     - ``BANK0_D``\ i
     - RW
     - 0
     - [23:0] offset word of resonator i+1, i = 0 to 3. [24] band bit of the resonator (see TX4D build, Dual-band banks), not stored in OSC1
   * - 0x11C + 4i
     - ``BANK0_A``\ i
     - RW
     - 0
     - [23:0] ``a`` of resonator i+1
   * - 0x12C + 4i
     - ``BANK0_B``\ i
     - RW
     - 0
     - [23:0] ``b`` of resonator i+1
   * - 0x140 to 0x178
     - ``BANK1_*``
     - RW
     - 0
     - bank 1, same layout at offset 0x40
   * - 0x180, 0x184
     - ``BANK0_KC2``, ``BANK0_KC3``
     - RW
     - 0
     - [23:0] second center words (see TX4D build, Dual-band banks). Unmapped in OSC1
   * - 0x1C0, 0x1C4
     - ``BANK1_KC2``, ``BANK1_KC3``
     - RW
     - 0
     - bank 1, as bank 0
   * - 0x200 + 0x40c
     - ``OBSc_CTRL``
     - W1S
     - \-
     - [0] ``START`` starts a measurement of channel c (c = 0, 1), also while one runs (see Observation path)
   * - 0x204 + 0x40c
     - ``OBSc_STATUS``
     - RO
     - 0
     - [0] ``BUSY``. [1] ``DONE``, the last measurement ended with a result. [2] ``ABORTED``, the last measurement was aborted by a sync load
   * - 0x208 + 0x40c
     - ``OBSc_FTW``
     - RW
     - 0
     - LO word, taken by the next ``START``
   * - 0x20C + 0x40c
     - ``OBSc_SETUP``
     - RW
     - 0x4
     - [3:0] ``RATIO_LOG2`` r, the CIC ratio is 2^r. [31:16] ``LENGTH``, decimated samples accumulated minus one. Taken by the next ``START``. A write with r outside 4 to 10 completes with PSLVERR and changes nothing
   * - 0x210 + 0x40c
     - ``OBSc_POWER_LO``
     - RO
     - 0
     - result bits 31:0. The read also copies bits 63:32 of the same result into ``OBSc_POWER_HI``
   * - 0x214 + 0x40c
     - ``OBSc_POWER_HI``
     - RO
     - 0
     - high word copied by the last ``OBSc_POWER_LO`` read
   * - 0x218 to 0x23C, 0x258 to 0x2FC
     - observation
     - \-
     - \-
     - reserved, PSLVERR
   * - 0x300 to 0x3FC
     - oscillators
     - \-
     - \-
     - OSC1 registers (see OSC1 build), PSLVERR in TX4

Bank registers can always be read. A write to a register of the active bank
completes with PSLVERR. A write to the inactive bank while ``PREP_BUSY`` or
``SWAP_PENDING`` is high completes with PSLVERR. Any other write to the
inactive bank is stored and clears ``READY``. After reset bank 0 is active
with the all-zero constant set, so the first bank to program is bank 1.

Preparation sets ``PREP_BUSY``, clears ``READY``, ``PREP_ERROR`` and
``PREP_CAUSE``, and derives the inactive set from the inactive bank. When it ends, ``PREP_BUSY``
falls, ``READY`` or ``PREP_ERROR`` is set, and ``IRQ.PREP_DONE`` is raised.

Interrupts and counters
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - bit
     - name
     - set by
   * - 0
     - ``CMD_REJECT``
     - a push refused for lead, order, spacing or a full queue
   * - 1
     - ``SWAP_REJECT``
     - a bank swap rejected at its time
   * - 2
     - ``SYNC_LOAD``
     - an armed sync load
   * - 3
     - ``SYNC_UNARMED``
     - an ignored sync pulse
   * - 4
     - ``SYNC_FLUSH``
     - a sync load that dropped commands or samples
   * - 5
     - ``BURST_DROP``
     - a dropped burst
   * - 6
     - ``LATE``
     - a discarded late sample
   * - 7
     - ``UNDERFLOW``
     - an underflow
   * - 8
     - ``OVERLOAD``
     - an overload restart
   * - 9
     - ``PREP_DONE``
     - the end of a preparation
   * - 10
     - ``OBS_DONE``
     - a measurement of either observation channel ended with a result

A status bit set by an event in the same cycle as a write of one to it stays
set. ``irq`` is registered and follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle
later. Every counter is 32 bits, saturates at ``2^32 - 1``, and is cleared
only by reset and by ``CTRL.CLEAR_COUNTERS``. When an event and a clear fall in
one cycle the clear wins and the event is not counted.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests in one cycle
     - outcome
   * - push and the head leaving the queue
     - both happen. A push to a full queue is refused (see Commands)
   * - ``PREPARE`` and an accepted swap reaching the command stage
     - cannot meet: ``PREPARE`` is refused while a swap is pending
   * - bank swap and overload restart at the same sample
     - one restart with the new bank, the overload is still counted
   * - sync load and a command at its stage
     - the command is dropped and counted, settings are those at the lane port before the load
   * - sync pulse while commands are queued, staged or in flight
     - the load flushes all of them (see Sync)
   * - ``CMD_PUSH`` whose access phase begins before the load cycle, and a sync load
     - the push is checked against ``t_out`` of its first access cycle in the old timebase. If it is accepted, the load flushes it and counts it in ``CNT_CMD_FLUSH``, even when ``pready`` of the push is returned in or after the load cycle, and its time is forgotten with the other last accepted times. A push whose access phase begins in the load cycle or later is checked in the new timebase
   * - ``SYNC_ARM`` write and a pulse
     - the pulse sees ``SYNC_ARM`` as it was before the write. After that cycle ``SYNC_ARM`` holds the written value, also when the pulse was armed and cleared it, so software can arm the next pulse in that cycle
   * - ``TIME_LO`` read and a sync load
     - the read returns ``t_out`` of its cycle, old or new
   * - counter event and ``CLEAR_COUNTERS``
     - the clear wins
   * - ``OBSc_POWER_LO`` read and the end of a measurement of that channel
     - the read returns the old result and copies the old high word, because the new one is loaded at the end of the cycle
   * - ``OBSc_CTRL.START`` and the end of a measurement of that channel
     - the new measurement starts and the old one ends without a result (see Observation path)
