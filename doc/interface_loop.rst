The loop is designed as a single-path delta-sigma modulator at the output rate
and realized four samples per cycle as a block machine. Every value is
defined by integer arithmetic on whole words, so a model written from this
section matches every decision bit without knowing how the adders are wired.
This section describes the four-lane loop of TX4 and TX4D. The one-lane loop
of OSC1 is described in its own section (OSC1 build, Slot loop arithmetic).

Number formats
~~~~~~~~~~~~~~

Every loop word is two's complement with 18 fraction bits, so the integer
``2^18`` stands for 1.0, the size of a decision. Widths:

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - word
     - bits
     - range
   * - resolved state ``W``
     - 28
     - -512 to 512
   * - base word ``B``, quantizer sum, hypothesis word, in-block offset
     - 32
     - -8192 to 8192
   * - partial word of the first tree cycle (state and base)
     - 38
     - -2^19 to 2^19
   * - derived constant (F, G, R, h)
     - 25
     - -64 to 64
   * - dither value
     - 20
     - -2 to 2
   * - NCO output ``x``
     - 20
     - -2 to 2, enters the loop as it is

``rsh(a, k)`` is the rounded arithmetic shift ``floor((a + 2^(k-1)) / 2^k)``
for ``k > 0`` and ``a * 2^(-k)`` for ``k <= 0``.

Single-path loop and bank format
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop filter is a chain of ``M = order / 2`` resonators with local
feedback (chain of resonators with feedforward, *Time-interleaved variable
bandpass sigma-delta modulators*, section 3.3.7). Resonator i (1 to M) holds
``p_i`` and ``q_i``, where ``q_i`` is ``p_i`` one sample earlier. With the
scaled states (each true state times ``2^-sigma_i``) one sample is

::

    p_1(n+1) = -K_1 p_1(n) - q_1(n) + 2^(-sigma_1) u(n),      u = x - y
    p_i(n+1) = -K_i p_i(n) - q_i(n) + 2^(sigma_(i-1) - sigma_i) p_(i-1)(n)
    q_i(n+1) = p_i(n)
    v(n)     = x(n) + d(n) + sum_i (a_i p_i(n) + b_i q_i(n))
    y(n)     = +1 if v(n) >= 0, else -1

``K_i = -2 cos(w_i)`` places an NTF zero pair at ``w_i``. This is the
unity-STF structure (*Signal generation using high-order delta-sigma
modulation*, section 2.4.2), so STF = 1 and NTF = 1 / (1 + L). The state
vector is ordered ``(p_1, q_1, p_2, q_2, ...)``, index 0 to 2M-1. In matrix
form ``s(n+1) = A s(n) + b u(n)`` and ``v(n) = x(n) + d(n) + c' s(n)``.

A bank holds the single-path coefficients. Every coefficient word is a
three-digit word of 24 bits: three digit fields of 8 bits at bits 7:0, 15:8
and 23:16. A digit field has bit 7 set when the digit is nonzero, bit 6 set
when it is negative, and bits 5:0 hold the position p as a 6-bit two's
complement number. The digit's value is ``(+1 or -1) * 2^(1-p)``, and a word's
value is the sum of its digits. Positions -8 to 31 are legal and weigh 2^9
down to 2^-30, so a word can reach 896 in magnitude. For example
``a_1 = -146`` is the digits -2^7, -2^4 and -2^1 at positions -6, -3 and 0
(``0xC0FDFA``). A digit with bit 5 clear has a position from 0 to 31.

Negative positions serve the feedforward words. With them a large
``alpha_i`` does not cap the state scale, because ``a_i = alpha_i 2^sigma_i``
can grow with ``sigma_i``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - meaning
   * - order code
     - 0 to 3 for orders 2, 4, 6, 8 (M = code + 1)
   * - ``sigma_i``
     - 5-bit state scale of resonator i, 0 to 31. Bits 3:0 are in ``CFG``
       bits 8+4(i-1) to 11+4(i-1), and bit 4 is ``CFG`` bit 23+i
   * - ``KC0``, ``KC1``
     - center coefficient, ``K_c = KC0 + KC1``
   * - ``D_i``
     - resonator offset, ``K_i = K_c + D_i``. Bit 24 of the register word is
       the band bit of a dual-band bank, which selects the second center
       ``KC2 + KC3`` for the resonator (see TX4D build, Dual-band banks)
   * - ``A_i``, ``B_i``
     - scaled feedforward coefficients ``a_i``, ``b_i``

Resonators above M are unused. Their states are zero, their constants are zero
and their overload detectors are masked. The words a bank *uses* are ``KC0``,
``KC1`` and ``D_i``, ``A_i``, ``B_i`` of resonators 1 to M, and only these are
read by preparation.

Scales above 15 are needed near the ends of the carrier range, where the state
maxima of an order-8 chain span more than 2^20 from the first resonator to the
last.

Some banks of the test families cannot run in this format. Their floating-point
loop without a threshold is unstable, with a quantizer input above 100 at every
input level from -40 to -6 dBFS:

* inverse Chebyshev 80 dB at 0.4, bandwidth 0.01, order 6 (about 2e6),
* inverse Chebyshev 80 dB at 0.02 and 0.48, order 6 at bandwidths 0.01 and
  0.02 (2e6 and 3e6), and orders 4 and 8 at bandwidth 0.02 (9e2 and 1e6).

Others have a stable floating-point loop that the widths of this
specification cannot hold without overload. These are the inverse Chebyshev
80 dB banks at 0.02 and 0.48 with bandwidth 0.01, at orders 4 and 8. Their F
rows sum to SF = 26.7 to 35.0, which caps the threshold exponent at 3
(``THR`` = 8.0), while the inputs of one step can move a state entry by
SG = 30.9 to 72.6, so the support rule (below) refuses them. Their scaled
states reach 7.7 to 54 from -40 to -20 dBFS. The floating-point figures are
those of ``make loop-edges`` and ``make loop-snr``, and the sums those of
``make loop3-study``.

Expansion engine
~~~~~~~~~~~~~~~~

Preparation derives the constant set of the inactive bank. It runs the
single-path recursion above on unit impulses in a wide word of 48 bits with 32
fraction bits. One step of the state vector is, for each resonator i,

::

    p_i' = - sum over the digits of K_c and D_i of (+/- rsh(p_i, p - 1))
           - q_i + rsh(p_(i-1), sigma_i - sigma_(i-1))
    q_i' = p_i

where ``rsh(p, p-1)`` multiplies p by the digit weight ``2^(1-p)`` with
rounding, each digit of ``KC0``, ``KC1`` and ``D_i`` contributing its own
rounded term, and for resonator 1 the last term is absent. The input impulse
``u = 1`` enters resonator 1 as ``2^(32 - sigma_1)``. The output ``c' s`` is
the sum over every digit of every ``A_i`` and ``B_i`` of
``+/- rsh(p_i or q_i, p - 1)``. The runs are

* for each state index l below 2M: start from ``e_l`` (the integer ``2^32`` in
  position l), record ``A^t e_l`` and ``c' A^t e_l`` for t = 0 to 23,
* for the input: start from ``b`` (``2^(32 - sigma_1)`` in position 0), record
  ``A^t b`` and ``c' A^t b`` for t = 0 to 30.

Preparation ends with ``STATUS.PREP_ERROR`` set and ``STATUS.READY`` clear
when any of these holds:

* a state word of a run leaves the 48-bit range (``A^t e_l`` for t = 0 to 23,
  ``A^t b`` for t = 0 to 30),
* a used word has a nonzero digit at a position from -32 to -9,
* ``sigma_(i-1) - sigma_i > 15`` for a used resonator i from 2 to M, because
  the engine shifts ``p_(i-1)`` left by at most 15 places,
* a rounded constant lies outside the 25-bit range (below),
* no threshold exponent qualifies (below),
* the input sum ``SG`` of the threshold rule is larger than the threshold
  ``THR`` (below).

The conditions have the codes 1 to 6 in the order of the list, and
``STATUS.PREP_CAUSE`` gives the code of one condition that holds, or 0 after
a preparation without error. A bank whose words break the format (codes 2 and
3) gets code 2 or 3, 2 when both hold, whatever the runs do, because the
engine cannot run the recursion of such a bank exactly. Any other bank gets the
first of codes 1, 4, 5 and 6 whose condition holds. In every case the whole
run still takes place. After a range or threshold
error the constants are written as computed. After any of the first three
conditions the constants and the threshold of that set are not specified.

The derived constants, each rounded from 32 to 18 fraction bits with
``rsh(w, 14)``, are

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - constant
     - count
     - definition
   * - ``F[i][l]``
     - 8 x 8
     - entry i of ``A^12 e_l``
   * - ``R_t[l]``, t = 12 to 23
     - 12 x 8
     - ``c' A^t e_l``
   * - ``G_t[i]``, t = 0 to 19
     - 20 x 8
     - entry i of ``A^t b``
   * - ``h_t``, t = 0 to 30
     - 31
     - ``c' A^t b``

Entries for state indices of 2M and above are zero.

The engine also derives one overload threshold per bank. With
``SF = max_i sum_l |F[i][l]|``, ``SG = max_i sum_t |G_t[i]|``,
``SR = max_t sum_l |R_t[l]|`` and ``SH = sum_t |h_t|``, all in constant LSBs,
the threshold exponent e is the largest integer from -8 to 5 for which

::

    SF * 2^e + 3 * SG + 2^7 <= 2^27
    SR * 2^e + 3 * SH + 2^20 + 2^7 <= 2^31

and the threshold is ``THR = 2^(18+e)`` LSBs. If no e qualifies, preparation
ends with ``PREP_ERROR``. It also ends with ``PREP_ERROR`` when ``SG > THR``,
and then the constants and ``THR`` are written as computed.

The second rule is the support rule at the band edges. ``SG`` is the largest
change that inputs of magnitude 1 can make to a state entry in one step of
three blocks, so with ``SG > THR`` a restarted loop can be driven past its own
threshold by the decisions alone and overloads again. Every bank of the four
test families at centers 0.02 and 0.48, with bandwidths 0.01 and 0.02 and
orders 2 to 8, whose floating-point loop is stable and which is not named
above is supported. Of the twelve test points every one is supported,
including the inverse Chebyshev point at order 6, whose loop is unstable
(above) and which therefore restarts at every input level.

The rule bounds every term of the block machine by its largest value. The
terms of the two inequalities stand for:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - term
     - reason
   * - ``SF * 2^e``, ``SR * 2^e``
     - state products. A state entry that passed the overload test is at most
       ``THR`` in magnitude.
   * - ``3 * SG``, ``3 * SH``
     - input and decision terms. ``x`` reaches 2 and ``y`` 1 in magnitude, and
       no tap is used for more than one x and one decision of one word, so the
       x and decision terms of a state entry are at most ``3 SG``, and those of
       a quantizer sum, with its hypothesis and in-block terms, at most
       ``3 SH``.
   * - ``2^20``
     - ``x_k`` plus ``d_k``, each at most 2 in magnitude.
   * - ``2^7``
     - rounding of the products and x partial sums, at most 74 LSBs for a
       state entry and 75 for a quantizer sum.
   * - ``2^27``
     - state bound, half the state range.
   * - ``2^31``
     - base bound, half the base range.

So for every legal input, every resolved state stays within ``2^27 - 54``
LSBs and fits the 28-bit state word, and every base word and every quantizer
sum stays within ``2^31 - 53`` LSBs and fits the 32-bit base word. The base
overload limit of ``2^30`` (below) lies under the base bound, so a base word
beyond the limit is flagged and never wraps. A partial word of the first tree
cycle holds at most eight products of a 25-bit constant with any 28-bit state
word, plus x and decision terms, which is below ``2^37`` in magnitude, so it
fits its 38-bit word whatever state it was computed from.

As an example, take the inverse Chebyshev 80 dB test point at 0.4 with
bandwidth 0.01 and order 4, with ``sigma = (0, 3)`` (``CFG = 0x00003001``).
Its sums are ``SF = 1205522``, ``SG = 6569192``, ``SR = 13236544`` and
``SH = 93768741`` LSBs (4.60, 25.06, 50.49 and 357.70). In loop units the two
left-hand sides at e = 5, the largest exponent, are 222.3 for the state
(bound 512) and 2,692.9 for the base (bound 8192), so e = 5 qualifies and
``THR = 2^23`` LSBs (32.0). ``SG`` is 0.78 ``THR``. The scaled state maxima
of its floating-point loop for a tone of 0.5 are 9.2 and 7.9, below that
threshold.

Preparation of any bank takes at most 4096 cycles from the request to
``STATUS.PREP_BUSY`` falling, and raises ``IRQ.PREP_DONE``. The all-zero
constant set active after reset has ``THR`` equal to ``2^23`` LSBs and every
constant zero.

Block machine
~~~~~~~~~~~~~

The state is kept at one block in three, the *state points*. Let n_R be the
block of the latest restart of a reset or sync load: block 3 after reset and
block ``V/4 + 3`` after a load at V. The *phase* of block n is the number of
blocks from n_R to n, taken modulo 3, where the number of blocks is the time
difference ``4n - 4n_R`` modulo 2^64 divided by 4. It therefore runs on
across the wrap of the timebase. The state points are the blocks of phase 0,
and ``W(M)`` is the resolved state word of state point M, a 28-bit vector.
For every block n, ``d(n)`` is 3 plus the phase of n, and
``m(n) = n - d(n)``, which is the latest state point at or below n - 3. For
the first blocks after n_R, ``m(n)`` lies before the restart, and the restart
rule drops its state product.

The quantities below are sums of exactly defined terms. The trees may add
them in any order, and every sum fits its word, so no wrapping is visible.

A *product* of a constant c (25 bits) and a state word s is defined by the
radix-4 signed digits of c, ``c_d = -2 c[2d+1] + c[2d] + c[2d-1]`` for d = 0
to 12 with ``c[-1] = 0`` and ``c[25] = c[24]`` (the sign extended):

::

    prod(c, s) = sum over d of c_d * rsh(s, 18 - 2d)

An *x partial sum* of a target word from one source block collects the x
terms of that block that the target includes (see Restart) and is rounded
once:

::

    xsum = rsh(sum of c * x_i, 18)       (c a constant, x_i with 18 fraction bits)

The resolved word holds every x term up to its state point and every decision
term up to two blocks before it. The decisions of the last two blocks of a
step are added in the next step, with the constants of their distance. For a
state point M, with all constants from the target's bank:

::

    W(M+3) = sum_l prod(F[.][l], W_l(M))
           + one xsum for each of blocks M, M+1, M+2 of G_(4M+11-s) x(s)
           - sum over samples s of blocks M-2, M-1, M of G_(4M+11-s) y(s)

Here ``G_t x`` means the vector constant ``G_t`` times ``x(s)``, each state
entry with its own xsum. The base word of lane k of block n, with
``m = m(n)`` and ``d = d(n)``, is

::

    B_k(n) = sum_l prod(R_(4d+k)[l], W_l(m))
           + one xsum for each of blocks m to n-1 of h_(4n+k-1-s) x(s)
           + x_k + xsum over block n of h_(k-1-i) x(4n+i), i < k
           + d_k
           - sum over samples s of blocks m-2 to n-2 of h_(4n+k-1-s) y(s)

where s runs over the samples of the named blocks and ``x_k``, ``d_k`` belong
to sample 4n + k. The quantizer of block n takes

::

    v_k(n) = B_k(n) - sum_(j=0..3) h_(k+3-j) y(4n-4+j) - sum_(i<k) h_(k-1-i) y(4n+i)
    y(4n+k) = +1 if v_k(n) >= 0, else -1

The decisions within a block and those of the block before are resolved by
the speculative quantizer from 240 candidate sums. For each of the sixteen
values of the previous block's decisions and each lane k it forms ``B_k(n)``
plus the *hypothesis word* ``- sum_j h_(k+3-j) y(4n-4+j)`` plus each
*in-block offset* ``- sum_(i<k) h_(k-1-i) y(4n+i)``, and compares the sum with
zero. A decision of 1 on ``out_lane`` means +1.

The *partial words* of the first tree cycle hold a part of a target word that
the no-wrap property also covers. For ``W(M+3)`` it is the state products,
the xsums of blocks M and M+1 and the decision terms of blocks M - 2 and
M - 1, and for ``B_k(n)`` the state products, the xsums of blocks m to
n - 2 and the decision terms of blocks m - 2 to n - 4. The restart rule
applies to them as to their target, except that an overload restart at lane 0
of block n is not yet applied to the partial word of ``B_k(n)``, nor one at
lane 0 of block M + 3 to that of ``W(M+3)``. Such a partial word is computed
as if that restart were not there and is then dropped from its target.

Restart
~~~~~~~

A restart at sample ρ with bank B makes the loop behave from ρ on as if the
state had been zero at ρ, using bank B. Samples below ρ finish with the older
state and bank. For a target word (a base word or quantizer sum of sample t,
or the resolved state of state point M) let ρ(t) be the latest restart at or
below t. For ``W(M)`` we use the latest restart at or below 4M - 1, and if a
restart lies exactly at 4M the state is zero. Then:

* every term whose source sample lies below ρ(t) is left out: the whole state
  product if ``4m < ρ(t)`` for the W used, x terms of samples below ρ(t), and
  decision terms of samples below ρ(t), including those of the hypothesis
  words and the in-block offsets,
* every constant is taken from the bank of ρ(t),
* ``x_k`` and ``d_k`` are always included.

An x partial sum therefore includes only the source samples at or above ρ(t)
before it is rounded. For ``W(M+3)`` the rule covers the three blocks of the
step and the two blocks before it whose decisions it adds. Four events
restart the loop:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - event
     - restart
   * - bank swap at T
     - at T with the prepared bank, which becomes the active bank
   * - overload flagged in the cycle that decides block c
     - at lane 0 of block c + 4 (sample 4c + 16) with the bank in effect there
   * - sync load at V
     - at sample V + 12 with the active bank, which is the bank in effect at
       the lane port in the last cycle before the load. A swap whose sample
       had not reached the lane port has no effect on any word
   * - reset
     - at sample 12 with the all-zero set

Two restarts can fall in one block. Each makes its own segment, so the one at
the higher lane decides the later state. At the same sample a bank swap wins
over an overload: one restart with the new bank. The decisions of the
samples before the restart of a reset or load (samples 0 to 11, or V to
V + 11) are not specified. They are muted on the lane port, and no later word
depends on them.

Overload
~~~~~~~~

``W(M)`` is resolved in the cycle that decides block M - 1. A state entry
below 2M with ``W_l > THR`` or ``W_l < -THR`` (THR of the bank that computed
``W(M)``) flags an overload in that cycle. The base word ``B_k(n)`` is tested
in the cycle that decides block n - 1: ``B_k >= 2^30`` or ``B_k < -2^30``
flags an overload. The carry-save halves of a base word are added in full
before the compare, so the flag depends on the value alone.

A flag in the cycle that decides block c restarts the loop at lane 0 of block
c + 4, counts once in ``CNT_OVERLOAD`` and raises ``IRQ.OVERLOAD``. Flags of
one cycle make one restart and one count. For a state flag, block M + 3 is the
first block whose base word or state is computed from ``W(M)``. A flag in one
of the three cycles before a load cycle (see Sync in the interface
specification) is dropped: it is not counted, raises no interrupt and
restarts nothing, because the blocks it tests are dropped by the load before
they reach the lane port. The thresholds guarantee that no resolved state,
base word, quantizer sum or partial word wraps. The restarted loop runs from
sample 4c + 16, sixteen samples after the start of the block decided in the
flag's cycle, well inside the 64-sample recovery target.

Dither
~~~~~~

Dither comes from one bit sequence ``b_0, b_1, ...``. The first 31 bits are
``DITHER_SEED`` bits 0 to 30, and ``b_n = b_(n-31) XOR b_(n-28)`` after that.
Let ``n = t - O`` be the number of samples from the origin O to sample t,
taken modulo 2^64 like every time difference (see Time order). Sample t from
O on (``n >= 0``) uses bits ``8n`` to ``8n+7`` as a signed 8-bit value r whose
bit i is ``b_(8n+i)`` (bit 7 the sign). Its dither is ``d = r << level`` when
dither is enabled at t, and 0 otherwise or before O. The origin is 16 after
reset and V + 16 after a sync load at V, so the samples V to V + 15 of a load
have no dither and n counts on across the wrap of the timebase (after a load
at ``V = 2^64 - 4096``, sample 0 has ``n = 4080``). The sequence advances
whether dither is enabled or not, and a dither command changes only the
enable and the level.
