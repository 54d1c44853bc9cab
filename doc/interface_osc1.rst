OSC1 build
----------

OSC1 (``hk_osc1``) is a one-lane stimulus generator for ADC self-test. It has
no stream input. Up to three delta-sigma oscillators (*Signal generation using
high-order delta-sigma modulation*, sections 3.1 to 3.5) take turns on the same
loop, one output sample each, and the one-bit output carries their tones as a
multitone. The loop, quantizer, overload detection, sequencer, timebase,
registers and output are the units of TX4 built with P = 1 lane, so each cycle
of ``clk`` carries one sample and the bitstream runs at 600 MS/s.

Everything in this specification that is not changed below holds for OSC1 as
written for TX4. Where the TX4 text counts four samples to a cycle (a block,
the stage time ``t_out + 4D``, a window of four samples), OSC1 counts one, and
the lane is always 0.

Ports
~~~~~

OSC1 has the ports of TX4 without the ``s_axis_*`` group, and a one-bit lane
port.

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - port
     - dir
     - width
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - as TX4
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - as TX4
     - APB4, as TX4
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - as TX4
     - APB4, as TX4
   * - ``sync_in``
     - in
     - 1
     - timebase alignment pulse, as TX4
   * - ``out_lane``
     - out
     - 1
     - bitstream, 1 means +1 and 0 means -1. Registered
   * - ``out_marker``
     - out
     - 1
     - frame marker, as TX4. Registered
   * - ``irq``
     - out
     - 1
     - level interrupt, as TX4. Registered

While the block is in reset ``pready`` is low, ``out_lane`` is 1 and
``out_marker`` and ``irq`` are low.

What carries over from TX4
~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules apply to OSC1 unchanged: clock and reset, the APB protocol and
every register of TX4 that is not listed under Registers below, the command
queue with its write-time checks for lead (128 samples), order, spacing (64
samples per type) and a full queue of 32, the pre-window of eight cycles, the
sync pulse and load rules (load cycle at edge k+4, low nibble of
``SYNC_LOAD_LO`` zero), the bank registers and preparation with its bound of
4096 cycles, bank swap bookkeeping, mute and dither commands, the dither
sequence, the marker, the overload compares of loop-filter states and base
values, counters and interrupts. ``NCO_PHASE0`` can be written and read and has
no effect.

Timebase and stage times
~~~~~~~~~~~~~~~~~~~~~~~~

``t_out`` is the index of the sample on ``out_lane`` and advances by 1 every
cycle. A unit D cycles ahead of the lane port sees stage time ``t_out + D`` and
acts on a command for sample T in the cycle with ``t_out + D = T``. The depths
are:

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
     - quantizer decision, mute is applied here
   * - quantizer select
     - 2
     - the two candidates of this sample, the quantizer decides
   * - candidate stage
     - 3
     - base word of this sample, the candidates are compared with zero
   * - second base tree cycle
     - 4
     - base word of this sample is completed, dither of this sample
   * - first base tree cycle, dither generator
     - 5
     - base word of this sample is being summed, dither of this sample is
       generated, dither commands apply
   * - loop input
     - 7
     - bank swaps, oscillator starts and stops and slot-count changes enter the loop
   * - command stage (``hk_osc``)
     - 14
     - staged commands apply

A queued command moves to staging when ``T < t_out + 22`` and applies at the
command stage in the cycle with ``t_out + 14 = T``.

After reset ``t_out`` is 0 in the first cycle, N is 1, every slot is stopped,
the loop restarts at sample 3 with the all-zero set, and the dither origin is
``O = 4``. After a sync load at V, the loop restarts at sample ``V + 3``,
samples V to V + 2 carry the mute pattern, and the dither origin is
``O = V + 4``.

A muted sample t carries bit ``t mod 4`` of ``MUTE_PATTERN``, which is the
TX4 rule (lane k carries bit k) written per sample. The reset pattern
``4'b0101`` therefore alternates +1 and -1 as in TX4. There is no
latency L_TX in OSC1 because nothing enters from outside.

The oscillator
~~~~~~~~~~~~~~

Each slot holds one oscillator of the generalized form of section 3.1 of the
thesis. Two integrators ``o1`` and ``o2`` form a lossless discrete resonator.
``o2`` is the modulator input x, and the decision y closes the loop through the
multiplexed gain ``k0``, while a second loop with gain ``k1`` bypasses the
modulator. In one sample n of the slot

::

    o1(n+1) = o1(n) - k1 o2(n) - k0 y(n)
    o2(n+1) = o2(n) + o1(n+1)
    x(n)    = o2(n)

and the modulator is the loop of the TX4 specification (Single-path loop and
bank format) with that x. Because the loop has STF = 1, the linear model
(section 3.2) is a resonator with total gain ``k = k0 + k1``. For ``0 < k < 4``
it produces ``x(n) = A sin(W n + phi)`` with

::

    W   = arccos(1 - k/2)
    o2(0) = A sin(phi)
    o1(0) = A (sin(W + phi) - (1 - k) sin(phi))

where n counts the slot's own samples from its start. A start at the peak of a
cosine (``phi = 90`` degrees) needs ``o2(0) = A`` and ``o1(0) = k A / 2``.

The thesis programs a tone with a coarse ``k1`` close to k and a small
remainder ``k0 = k - k1`` (section 3.4.1). Here ``K1`` is an unsigned word and
``K0`` a signed word, both with 28 fraction bits, so ``k1`` alone can place a
tone to 2^-28 and ``k0`` may be zero. We program ``k1 = k`` rounded to 28
fraction bits and ``k0 = 0`` by default, because that is the setting in which
the tone holds its amplitude.

A nonzero ``k0`` feeds the decision back into the resonator. The modulator
noise it carries limits stability, so ``|k0|`` must not exceed 5e-5 (sections
3.3.3 and 3.4.2). The signal it carries has the phase of the loop at the tone,
which is zero only at the NTF zeros, so elsewhere the amplitude grows or decays
at a rate proportional to ``k0``. Near the band edges this rate is large even
for ``|k0|`` below 1e-5, so a nonzero ``k0`` must be checked for the bank and
tone in the floating-point model before use. The hardware checks neither rule.

The stable amplitude depends on the loop order. At order 4 and an
oversampling ratio of 128 per slot, amplitudes up to 0.5 are stable, and the
thesis reports instability from about 0.75 (Table 3.4). At order 6 the limit is
0.25, because A = 0.5 is unstable there even with ``k0 = 1e-6`` (Table 3.6).
Order 8, and order 6 above 0.25, have no such figure, so a bank for them must
first pass a stability sweep of the floating-point model at the intended
amplitude and tone frequencies. The modulator bank must place its band around
the tone, at the slot rate.

Example: a tone at 0.1 of the slot rate (``W = 0.2 pi``) with amplitude 0.5
and ``phi = 90`` degrees has ``k = 0.3819660113``. Rounded to 28 fraction
bits, ``k1 = 102533220 / 2^28`` is written as ``0x061C8864``, and ``K0`` is
zero. The programmed tone is then at 0.0999999998 of the slot rate.
``o2(0) = 0.5`` is ``0x20000`` and ``o1(0) = k A / 2 = 0.0954915`` is
``0x061C9``.

Slots and time-division multiplexing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With N slots (1 to 3) the samples are dealt out in turn, as in the multitone
oscillator of section 3.5.2. Let ``u = (t - t_sync) mod 2^64`` be the number of
samples from the last sync load to sample t, where ``t_sync`` is the V of that
load, or 0 after reset. Sample t belongs to slot ``u mod N`` and round
``floor(u / N)``. Each slot has its own copy of every loop register and
oscillator state and runs the single-path loop above on its own samples only,
so a slot runs at 1/N of the output rate, and a slot's samples of consecutive
rounds are consecutive samples of its loop.

The difference is taken modulo 2^64 because ``t_out`` wraps there, and 2^64 is
not a multiple of 3. For example, after a load at ``V = 2^64 - 2^20`` with
N = 3, sample ``2^64 - 1`` is slot 0 and sample 0, which follows it, is slot 1.

A slot's tone at W radians per slot sample appears in the bitstream at
``(W + 2 pi j) / N`` radians per output sample for j = 0 to N-1, each image
with amplitude ``A / N``. With N = 1 the loop closes every cycle.

These are the amplitude and phase at the modulator input. In the bitstream a
tone that is not on an NTF zero comes out a little lower and later, because
with the quantizer's effective gain kappa the loop's signal transfer is
``kappa (1 + L) / (1 + kappa L)``, which is 1 only where L is infinite. For the
tones of ``osc1_tone_measure_n2`` and ``_n3`` this is 0.06 dB and 0.01 rad, and
the tolerances of those tests include it.

Dither, mute and the marker follow the output sample, not the slot. A slot
that is stopped keeps running its loop with ``o1 = o2 = 0`` and ``k0 = 0``, so
its samples carry the idle bitstream of the modulator, bit for bit that of the
loop with x = 0.

``N`` is set by ``OSC_SLOTS``. A write is accepted only while every slot is
stopped, no oscillator command is pending (``OSC_STATUS.RUNNING`` and
``OSC_STATUS.PENDING`` both zero), no write was accepted in the 8 cycles
before, and the access phase does not begin in the cycle of an armed sync
pulse or in the three cycles after it. An accepted write whose access phase begins in the cycle with
``t_out = t_w`` takes effect at sample ``t_w + 16``.
From that sample on the slot of every sample uses the new N, and the loop
restarts at ``t_w + 16`` with every state zero, even if the value is
unchanged. If one of the 16 cycles after the write is a load cycle, the new N
takes effect at the load instead, and the load's own restart is the only
one. When two accepted writes both have the load within their 16 cycles, the
later write decides N. For example, with N = 2 written at ``t_w``, N = 3
written at ``t_w + 9`` and a load cycle at ``t_w + 14`` (its pulse at
``t_w + 10``), the loop runs with N = 3 from the load.

Oscillator commands
~~~~~~~~~~~~~~~~~~~

Command type 5 starts or stops one slot.

.. list-table::
   :header-rows: 1
   :widths: 14 8 38 40

   * - type
     - code
     - arguments
     - effect from sample T on
   * - oscillator
     - 5
     - ``ARG0[0]`` 1 start, 0 stop. ``ARG0[5:4]`` slot s
     - start: slot s runs, with ``o1(T) = IC1`` and ``o2(T) = IC2`` of the bank in effect at T, and loop-filter states zero at T. Stop: slot s is stopped, with every state zero at T

T must be a sample of slot s, and the first oscillator sample of a started
slot is exactly T (``x(T) = IC2``). Starting a running slot starts it again
from its initial conditions, and stopping a stopped slot clears its states.
Either way the command restarts slot s alone. Retune (0) and gain (1) have no
stage in OSC1 and are refused. Oscillator commands share the spacing rule of
their type, so two of them are at least 64 samples apart even for different
slots.

The write-time checks of TX4 gain one step, and are made in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - order
     - check
     - outcome when it fails
   * - 1
     - type is 2 to 5, dither level is at most 11, and an oscillator command
       names a slot below ``OSC_SLOTS.N``
     - PSLVERR, no counter
   * - 2
     - an oscillator command has ``((T - t_sync) mod 2^64) mod N = s``
     - PSLVERR, ``CNT_OSC_SLOT``, ``IRQ.CMD_REJECT``
   * - 3 to 6
     - lead, order, spacing and full, as checks 2 to 5 of TX4
     - as TX4

Check 2 uses ``t_sync`` and the value of ``OSC_SLOTS`` of the cycle in which
the access phase of the push begins. A push whose access phase begins before
a load cycle is therefore checked with the old ``t_sync`` and N even when its
answer comes in or after the load cycle. If it is accepted, the load flushes
it and counts it in ``CNT_CMD_FLUSH`` as in TX4. A push whose access phase
begins in the load cycle or later is checked with the new ``t_sync``.

Restarts
~~~~~~~~

The loop restart of TX4 (Restart) keeps its meaning for the loop-filter
states. In OSC1 a restart also sets the oscillator states. A restart at
sample ρ acts on each slot at that slot's first sample at or after ρ, call it
ρ_s. From ρ_s the slot behaves as if its loop-filter states were zero at ρ_s
and its oscillator states were ``(IC1, IC2)`` of the bank in effect at ρ_s if
the slot is running at ρ_s, and zero if it is stopped.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event
     - restart
   * - overload flagged in the cycle that decides sample c
     - every slot at its first sample at or after ``c + 4``, with the bank in
       effect there. Running slots reload their initial conditions, so the
       programmed tones return
   * - bank swap at T
     - at T, every slot, with the prepared bank, which becomes active.
       Running slots load the initial conditions of the new bank
   * - oscillator start or stop of slot s at T
     - at T, slot s only
   * - ``OSC_SLOTS`` write at ``t_w``
     - at ``t_w + 16``, every slot, all states zero (every slot is stopped)
   * - sync load at V
     - at ``V + 3``, every slot, with the active bank. Running slots reload
       their initial conditions
   * - reset
     - at sample 3, every slot stopped, with the all-zero set

When events fall on one sample they make one restart. A bank swap wins over
an overload as in TX4, and an oscillator command on the same sample decides
whether its slot is running. Running state is a setting, so it persists across
a sync load at its value at the lane port in the last cycle before the load.
Oscillator commands that are queued, staged or in flight at a load are flushed
and counted in ``CNT_CMD_FLUSH`` like every other command.

Slot loop arithmetic
~~~~~~~~~~~~~~~~~~~~

Within one slot the loop is the three-block machine of the four-lane loop
(Block machine, Restart, Overload) with one sample per block, run on the
slot's rounds r. The state vector has ten entries: the eight loop-filter
states at indices 0 to 7 as in TX4, then ``o1`` at index 8 and ``o2`` at
index 9. With the state scales of the bank the single-path step is

::

    s(n+1) = A s(n) - b y(n)
    v(n)   = c' s(n) + d(n)

where A contains the resonators of the bank, the coupling of ``o2`` into
resonator 1 with weight ``2^-sigma_1`` and the oscillator rows with ``k1``,
``b`` holds ``2^-sigma_1`` at index 0 and ``k0`` at indices 8 and 9, and
``c'`` holds ``a_i``, ``b_i`` of the bank and 1 at index 9. A stopped slot
uses ``k0 = 0`` in ``b``. On ``(o1, o2)`` the oscillator rows are
``A_o = [[1, -k1], [1, 1 - k1]]``.

The round of sample t is ``floor(u / N)``, with u as under Slots and N the
slot count in effect at t. Its *phase* is the round modulo 3, and the *state
points* of a slot are its rounds of phase 0. ``W(R)`` is the slot's resolved
state at state point R. For a round r, ``d(r)`` is 3 plus its phase and
``m(r) = r - d(r)``, the latest state point at or below r - 3.

The oscillator is a lossless resonator, and any rounding of the constants
that multiply its entries from one state point to the next moves the
closed-loop eigenvalues off the unit circle, which shows as a slow drift of
the tone amplitude. We therefore keep the oscillator block of F exact, with
the oscillator entries wide enough to take it:

.. list-table::
   :header-rows: 1
   :widths: 44 12 14 30

   * - word
     - bits
     - fraction
     - range
   * - oscillator entries ``W_8``, ``W_9``
     - 65
     - 56
     - -256 to 256
   * - oscillator block of F (rows and columns 8 and 9)
     - 90
     - 84
     - -32 to 32
   * - rows 8 and 9 of ``G_2`` to ``G_4`` and of ``L_1``, ``L_2``
     - 64
     - 56
     - -128 to 128
   * - partial word of the first tree cycle, oscillator entries
     - 70
     - 56
     - -2^13 to 2^13
   * - partial word of the first tree cycle, other entries and base
     - 36
     - 18
     - -2^17 to 2^17
   * - every other state
     - 26
     - 18
     - -128 to 128
   * - base word and quantizer sum
     - 29
     - 18
     - -1024 to 1024
   * - every other constant
     - 24
     - 18
     - -32 to 32

A product of a constant c with ``f_c`` fraction bits and a state entry s with
``f_s`` fraction bits, for a target word with ``f_t`` fraction bits, is

::

    prod(c, s) = sum over d of c_d * rsh(s, f_c + f_s - f_t - 2d)

with the radix-4 digits ``c_d`` of the four-lane loop, 12 of them for a 24-bit
constant and 45 for a 90-bit one. With all three at 18 this is the product of
the four-lane loop for a 24-bit constant. An oscillator entry only takes
products of oscillator entries.

For a state point R, and for every round r with ``m = m(r)`` and
``d = d(r)``:

::

    W(R+3) = sum_l prod(F[.][l], W_l(R)) - G_4 y(R-2) - G_3 y(R-1) - G_2 y(R)
    B(r)   = sum_l prod(R_d[l], W_l(m)) - sum over rounds r' from m-2 to r-2 of h_(r-1-r') y(r') + d(r)
    v(r)   = B(r) - h_0 y(r-1)
    y(r)   = +1 if v(r) >= 0, else -1

where ``y(r)`` and ``d(r)`` belong to the slot's sample of round r. Every
constant comes from the slot's set of the bank in effect at the target, in the
running or the stopped variant that matches the slot at the target. The
quantizer forms the two candidates ``B(r) - h_0`` and ``B(r) + h_0`` and the
slot's decision of round r - 1 picks one.

While a slot is stopped, its oscillator entries are zero in every resolved
state, because ``W_8`` and ``W_9`` are set to zero instead of being computed.
Its loop takes G and h from the stopped variant, which is derived with
``k0 = 0``. A stopped slot therefore runs exactly the loop with x = 0,
whatever ``K0`` its bank holds.

A restart of the slot at round ρ (its first round at or after the restart
sample) drops every term whose source round is below ρ, as the Restart rule
of the four-lane loop does, and adds the initial conditions. With ``g = 1``
for a running slot and 0 for a stopped one, and ``I`` the state vector with
``IC1 << 38`` at index 8, ``IC2 << 38`` at index 9 and zero elsewhere:

* the first state point R at or after ρ adds ``g L_(R-ρ)``, where
  ``L_0 = I``,
* a base word ``B(r)`` with ``m(r) < ρ <= r`` adds ``g Z_(r-ρ)``, where
  ``Z_0 = IC2`` in base LSBs (``IC2``, 18 fraction bits).

Later words follow the formulas above. The *partial word* of the first tree
cycle of ``W(R+3)`` is its state products and the decision terms of rounds
R - 2 and R - 1, and that of ``B(r)`` its state products and the decision
terms of rounds m - 2 to r - 4. An overload restart of the slot's sample
``c + 4``, flagged in cycle c, is not yet applied to the partial words of that
sample's words, and the second tree cycle replaces them by the restart's
terms. This exception does not apply when a start, stop or swap falls on the
same sample, or when an earlier flag already restarts the slot there, because
that restart is known in time.

An oscillator entry of a resolved state stays below 256 in magnitude for every
accepted bank and slot words: an entry at most 2.0 passes through the
oscillator block, whose row sums are at most 17, and the ``k0`` terms of a
step add at most 21 times ``|k0|``, which is below 8.

Overload is tested per slot on every resolved state and base word. ``W(R)``
is resolved in the cycle that selects the sample before the slot's sample of
round R, and ``B(r)`` is tested in the cycle before its own sample is
selected. The loop-filter entries below 2M are compared with the ``THR`` of
the set that computed the state (``W_l > THR`` or ``W_l < -THR`` flags), a
base word at or above ``2^27`` or below ``-2^27`` flags, and the oscillator
entries are compared with 2.0 (``W_8`` or ``W_9`` above ``2^57`` or below
``-2^57`` flags). A flag in the cycle that selects sample c restarts every
slot at its first sample at or after ``c + 4``. Flags of one cycle make one
restart and one count, and a flag in one of the three cycles before a load
cycle is dropped, as in the four-lane loop.

Slot constant sets
~~~~~~~~~~~~~~~~~~

Preparation derives one constant set per slot (three sets, whatever N is)
from the inactive bank and that bank's slot words. The engine runs as in TX4
in the 48-bit word with 32 fraction bits, with the step extended by

::

    p_1' = ... + rsh(o2, sigma_1)
    o1'  = o1 - sum over d of k_d * rsh(o2, 28 - 2d)
    o2'  = o2 + o1'
    c's  = o2 + sum over the digits of the A_i and B_i as in TX4

where ``k_d`` are the radix-4 digits of ``K1`` for d = 0 to 15, with ``K1``
taken as a 32-bit word whose bits 31:30 are zero. The runs are

* for each state index l below 2M and for l = 8 and 9: start from ``e_l``,
  record ``A^3 e_l`` and ``c' A^t e_l`` for t = 3 to 5,
* for the decision input: start from ``b`` (``2^(32 - sigma_1)`` at index 0,
  ``K0 << 4`` at indices 8 and 9), record ``A^t b`` for t = 2 to 4 and
  ``c' A^t b`` for t = 0 to 6, then the same from ``b`` with zero at indices 8
  and 9 for the stopped variant,
* for the initial conditions: start from ``I`` with ``IC1 << 14`` at index 8
  and ``IC2 << 14`` at index 9, record ``A^j I`` for j = 1 and 2 and
  ``c' A^j I`` for j = 1 to 4.

The runs from ``e_l`` with l below 8 and the stopped run do not depend on the
slot words, so their words are the same in the three sets. The constants of
rows 0 to 7 and the output constants are rounded from 32 to 18 fraction bits
with ``rsh(w, 14)``:

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - constant
     - count
     - definition
   * - ``F[i][l]``, i below 8
     - 8 x 10
     - entry i of ``A^3 e_l``
   * - ``R_d[l]``, d = 3 to 5
     - 3 x 10
     - ``c' A^d e_l``
   * - ``G_t[i]``, t = 2 to 4, i below 8
     - 3 x 8
     - entry i of ``A^t b``, running variant
   * - ``h_t``, t = 0 to 6
     - 7
     - ``c' A^t b``, running variant
   * - stopped ``G_t[i]`` and ``h_t``
     - 3 x 8 and 7
     - as above, from ``b`` with ``k0 = 0``
   * - ``L_j[i]``, j = 1, 2, i below 8
     - 2 x 8
     - entry i of ``A^j I``
   * - ``Z_j``, j = 1 to 4
     - 4
     - ``c' A^j I``

Rows 8 and 9 are not taken from the engine. Preparation writes the oscillator
block of F exactly, with ``k1`` on 28 fraction bits, as the entries of
``A_o^3``:

::

    F[8][8] = 1 - 3 k1 + k1^2        F[8][9] = -3 k1 + 4 k1^2 - k1^3
    F[9][8] = 3 - 4 k1 + k1^2        F[9][9] = 1 - 6 k1 + 5 k1^2 - k1^3

with zero in the other columns of rows 8 and 9. ``k1^3`` needs 84 fraction
bits, so every value fits its 90-bit word exactly, for every value of the
slot words. Rows 8 and 9 of ``G_t`` are ``k0`` times the entries of
``A_o^t (1, 1)'`` and rows 8 and 9 of ``L_j`` the entries of
``A_o^j (IC1, IC2)'``, each computed exactly and rounded once to 56 fraction
bits with rsh. The stopped variant has zero there. For example, for t = 2
the entries are ``k0 (1 - 3 k1 + k1^2)`` and ``k0 (3 - 4 k1 + k1^2)``.

The oscillator block of three rounds is then exactly the cube of ``A_o``,
whose determinant is 1, so the block neither gains nor loses amplitude from
one state point to the next. What is left is the rounding inside the products
and of the ``k0`` and initial-condition terms, a noise of at most about
2^-57 per term. The loop filter sees ``k0`` and the tone through 24-bit
constants as in release 1.0.

The set also keeps ``IC1`` and ``IC2`` as written. The threshold of each set
follows the rule of the four-lane loop (Expansion engine) with the widths of
this loop, so its exponent e is the largest integer from -8 to 5 for which

::

    SF * 2^e + 3 * SG + 2^7 <= 2^25
    SR * 2^e + 3 * SH + 2^20 + 2^7 <= 2^28

and ``THR = 2^(18+e)``. The sums are taken over the loop-filter rows i below 8
with the oscillator columns counted as inputs, in LSBs of 18 fraction bits:

::

    SF = max_i sum_(l<8) |F[i][l]|
    SG = max_i (sum_t |G_t[i]| + sum_(l=8,9) |F[i][l]|)
    SR = max_d sum_(l<8) |R_d[l]|
    SH = sum_t |h_t| + max_d sum_(l=8,9) |R_d[l]|

where ``SG`` and ``SH`` take the larger of the running and the stopped
variant. A constant out of its range, no qualifying e, or ``SG > THR`` in
any of the three sets ends preparation with ``PREP_ERROR``, and
``STATUS.PREP_CAUSE`` is set as in TX4.

Registers
~~~~~~~~~

The OSC1 rows below join the TX4 map. Addresses in 0x300 to 0x3FC that are not
listed complete with PSLVERR. The slot words of a bank follow the bank rules of
TX4: a write to the active bank, or to the inactive bank while ``PREP_BUSY`` or
``SWAP_PENDING`` is high, completes with PSLVERR, and any other write is stored
and clears ``READY``.

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 12 53

   * - address
     - register
     - access
     - reset
     - fields and side effects
   * - 0x004
     - ``BUILD``
     - RO
     - 0x01000101
     - [7:0] lanes (1), [15:8] build (1 OSC1), [23:16] minor and [31:24] major release number (release 1.0)
   * - 0x0B4
     - ``CNT_OSC_SLOT``
     - RO
     - 0
     - oscillator commands refused because T is not on their slot
   * - 0x300
     - ``OSC_SLOTS``
     - RW
     - 1
     - [1:0] N, 1 to 3. A write of 0, while ``OSC_STATUS.RUNNING`` or ``OSC_STATUS.PENDING`` is nonzero, in the 8 cycles after an accepted write, or whose access phase begins in the cycle of an armed sync pulse or in the three cycles after it completes with PSLVERR and changes nothing. Reads return the last accepted value
   * - 0x304
     - ``OSC_STATUS``
     - RO
     - 0
     - [2:0] ``RUNNING``, bit s set while slot s runs at the sample on the lane port. [13:8] ``PENDING``, oscillator commands accepted whose sample has not reached the lane port and that were not flushed
   * - 0x340 + 0x10 s
     - ``BANK0_K0``\ s
     - RW
     - 0
     - ``k0`` of slot s (0 to 2), signed with 28 fraction bits
   * - 0x344 + 0x10 s
     - ``BANK0_K1``\ s
     - RW
     - 0
     - [29:0] ``k1`` of slot s, unsigned with 28 fraction bits
   * - 0x348 + 0x10 s
     - ``BANK0_IC1``\ s
     - RW
     - 0
     - [19:0] ``IC1`` of slot s, signed with 18 fraction bits
   * - 0x34C + 0x10 s
     - ``BANK0_IC2``\ s
     - RW
     - 0
     - [19:0] ``IC2`` of slot s, signed with 18 fraction bits
   * - 0x380 to 0x3AC
     - ``BANK1_*``\ s
     - RW
     - 0
     - bank 1, same layout at offset 0x40

``RUNNING`` takes its new value in the cycle in which the sample T of a start
or stop is on the lane port, so a read in that cycle returns it. ``PENDING``
counts a command from the cycle after its push completes until the cycle
before its sample T is on the lane port, and returns to zero in a load cycle.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests on one sample or in one cycle
     - outcome
   * - start or stop of slot s and an overload restart
     - one restart, slot s running after a start and stopped after a stop
   * - start or stop of slot s and a bank swap
     - one restart with the new bank. A start loads the initial conditions of the new bank
   * - ``OSC_SLOTS`` write and an oscillator push in one cycle
     - cannot meet, APB carries one access at a time
   * - sync load before an accepted ``OSC_SLOTS`` write has taken effect
     - the new N takes effect at the load. With two such writes, the value of the later one
   * - ``OSC_SLOTS`` write whose access phase begins in the cycle of an armed pulse or in the three cycles after it
     - PSLVERR, nothing changes, so the slot count of the load is known at the pulse
   * - oscillator push whose access phase begins before the load cycle, and a sync load
     - check 2 uses the old ``t_sync`` and N. If accepted, the command is flushed and counted
   * - sync load and an oscillator command applied at the command stage whose sample has not reached the lane port
     - the command is dropped and counted, and the slot keeps its running state at the lane port
