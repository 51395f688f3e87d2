Arithmetic and operation order
==============================

Every signature the engine produces is a function of the key, the message and the
tape alone. Two signings of one input must agree to the last bit, because a
discrepancy of one unit in the last place at an integer center can reveal the key
("Do Not Disturb a Sleeping Falcon", Sections 4 and 5). This document therefore
fixes every floating-point operation and its order. The RTL, the reference model
and the tests follow it, and a build parameter never changes it.

Number format
-------------

Every value is IEEE 754 binary64. Each operation is rounded once, to nearest with
ties to even. Subnormal inputs and results are exact, and nothing is flushed to
zero. No operation is fused, so a product that feeds a sum is rounded before the
sum.

The notation below uses ``add(x, y)``, ``sub(x, y)``, ``mul(x, y)``,
``div(x, y)`` and ``sqrt(x)`` for the correctly rounded operations.
``half(x)`` is ``mul(x, 0.5)``, which is exact unless the result is subnormal.
``neg(x)`` flips the sign bit and is exact. A complex value ``c`` has the parts
``c.re`` and ``c.im``, and complex addition and subtraction act on each part.

.. code-block:: text

   cmul(a, b)  = ( sub(mul(a.re, b.re), mul(a.im, b.im)),
                   add(mul(a.re, b.im), mul(a.im, b.re)) )
   conj(b)     = ( b.re, neg(b.im) )
   cmulj(a, b) = cmul(a, conj(b))
   norm2(a)    = ( add(mul(a.re, a.re), mul(a.im, a.im)), +0 )

Polynomial layout
-----------------

A polynomial of degree ``n = 2^logn`` is held as ``n/2`` complex entries. In FFT
form entry ``k`` is the value at the ``k``-th root in Falcon's order. In
coefficient form entry ``k`` holds coefficient ``k`` as its real part and
coefficient ``k + n/2`` as its imaginary part. This is Falcon's half and half
layout, so a transform works in place. A polynomial of logn 1 is one entry, and
one of logn 0 is a single real.

Twiddle factors
---------------

The constant store holds the table ``gm[k]`` for ``k = 0 .. 1023``:

.. code-block:: text

   gm[k] = ( cos(pi * rev10(k) / 1024), sin(pi * rev10(k) / 1024) )

where ``rev10`` reverses the ten low bits of ``k``. Each part is the correctly
rounded binary64 value. ``gm[2].re`` is the rounded ``1/sqrt(2)``, written
``invsqrt2`` below, and ``invsqrt8 = half(invsqrt2)``, which is exact.

Transforms
----------

The forward FFT of ``F`` (entries ``F[0 .. n/2-1]``) runs ``logn - 1`` stages:

.. code-block:: text

   t = n/2
   for u = 1 .. logn-1:                 m = 2^u
       ht = t/2
       for i1 = 0 .. m/2-1:
           s = gm[m + i1]
           for j = i1*t .. i1*t + ht - 1:
               p = cmul(F[j + ht], s)
               F[j]      = F[j] + p
               F[j + ht] = F[j] - p       (old F[j])
       t = ht

The inverse FFT runs the stages in the other order and scales at the end:

.. code-block:: text

   t = 1, m = n
   for u = logn down to 2:
       dt = 2t
       for i1 = 0, 1, ... while i1*dt < n/2:
           s = conj(gm[m/2 + i1])
           for j = i1*dt .. i1*dt + t - 1:
               x = F[j], y = F[j + t]
               F[j]     = x + y
               F[j + t] = cmul(x - y, s)
       t = dt, m = m/2
   every part of every entry = mul(part, 2^(1 - logn))

Split and merge
---------------

Split takes a polynomial of logn ``L`` to two of logn ``L - 1``. For ``L >= 2``
and ``u = 0 .. n/4 - 1``, with ``a = F[2u]`` and ``b = F[2u + 1]``:

.. code-block:: text

   F0[u] = ( half(add(a.re, b.re)), half(add(a.im, b.im)) )
   F1[u] = half of each part of cmulj(a - b, gm[u + n/2])

Merge is the inverse. For ``u = 0 .. n/4 - 1``:

.. code-block:: text

   p         = cmul(F1[u], gm[u + n/2])
   F[2u]     = F0[u] + p
   F[2u + 1] = F0[u] - p

At ``L = 1`` split gives ``F0 = F[0].re`` and ``F1 = F[0].im``, and merge gives
``F[0] = (F0, F1)``.

Pointwise operations
--------------------

Addition, subtraction, ``cmul``, ``cmulj`` (Falcon's multiplication by the
adjoint) and ``norm2`` act on each entry. Scaling by a real constant ``c``
multiplies each part by ``c``. The operation ``tb0`` of ffSampling is, per entry,

.. code-block:: text

   tb0 = add(cmul(t1 - z1, l10), t0)

that is the subtraction first, the product next and the addition last.

Key expansion
-------------

LOAD_KEY converts ``f``, ``g``, ``F`` and ``G`` exactly to binary64 and takes
their forward FFTs. The basis is

.. code-block:: text

   b00 = FFT(g)    b01 = neg(FFT(f))    b10 = FFT(G)    b11 = neg(FFT(F))

The Gram matrix follows Falcon's order, one pointwise operation at a time:

.. code-block:: text

   g00 = add(norm2(b00), norm2(b01))
   g01 = add(cmulj(b00, b10), cmulj(b01, b11))
   g11 = add(norm2(b10), norm2(b11))

The LDL step on one entry, with ``g00``, ``g01`` and ``g11`` at that entry,
divides through one reciprocal:

.. code-block:: text

   m   = add(mul(g00.re, g00.re), mul(g00.im, g00.im))
   m   = div(1.0, m)
   bq  = ( mul(g00.re, m), mul(neg(g00.im), m) )
   mu  = cmul(g01, bq)
   d11 = g11 - cmulj(mu, g01)
   l10 = conj(mu)

The tree is built as in Falcon's ``ffLDL_fft``. The node of logn ``L`` stores
``l10`` (``n/2`` entries), then its left subtree and then its right subtree. The
left subtree is built from the split of ``d00 = g00`` and the right one from the
split of ``d11``. Inside a subtree the Gram matrix is ``[[g0, g1], [adj(g1), g0]]``,
so the LDL step runs with ``g00 = g11 = g0`` and ``g01 = g1``. A node of logn 0 is
a leaf that holds ``d00``. A tree of logn ``L`` holds ``(L + 1) * 2^L`` words, and
a node of logn 1 is the four words ``l10.re, l10.im, leaf_left, leaf_right``.

Each leaf is then normalized:

.. code-block:: text

   leaf = mul(sqrt(leaf), inv_sigma[logn])

with ``inv_sigma`` from the constant row of the key's logn.

Key checks
----------

LOAD_KEY marks a region VALID only when all of the following hold, and returns
INVALID with the region wiped otherwise:

* no coefficient of ``NTT(f)`` is zero, so ``f`` is invertible mod ``q``;
* ``NTT(f) * NTT(G) - NTT(g) * NTT(F)`` is zero at every point;
* every normalized leaf is finite and positive, ``mul(leaf, sigma_min) <= 1.0``
  and ``mul(leaf, sigma_max) >= 1.0``.

The last check bounds every later SIGN on the key, because SamplerZ then always
receives a standard deviation in ``[sigma_min, sigma_max]``.

Signing
-------

The target of a message is ``c = HashToPoint(salt || message)``. With
``iq = 1/q`` from the constant store,

.. code-block:: text

   C  = FFT(c)
   t0 = scale(cmul(C, b11), iq)
   t1 = scale(cmul(C, b01), neg(iq))

ffSampling then returns ``(z0, z1)``, and the signature vector is computed from
``t - z`` in FFT form:

.. code-block:: text

   d0 = t0 - z0                         d1 = t1 - z1
   v0 = add(cmul(d0, b00), cmul(d1, b10))
   v1 = add(cmul(d0, b01), cmul(d1, b11))
   s1 = rint(IFFT(v0))                  s2 = rint(IFFT(v1))

where ``rint`` rounds each real to the nearest integer with ties to even. The
signature is accepted when ``||s1||^2 + ||s2||^2`` is at most the squared bound
of the logn. Otherwise the job restarts ffSampling with the same target and the
tape continuing where it stopped. Before release the engine checks
``s1 + s2 * h = c mod q`` and the bound again on rf_ntt (verify-after-sign).

ffSampling
----------

For a node of logn ``L >= 3`` with targets ``t0`` and ``t1``:

.. code-block:: text

   (a, b) = split(t1)
   z1     = merge(ffSampling(a, b, right child))
   tb     = tb0(t0, t1, z1, l10)
   (c, d) = split(tb)
   z0     = merge(ffSampling(c, d, left child))

A node of logn 2 is handled whole with the inline formulas of Falcon's tree mode,
which "Do Not Disturb a Sleeping Falcon", Section 6.1, gives as Listings 3 and 4.
They differ from the general split and merge in rounding, and the engine uses
them at every logn 2 node and nowhere else. For a two-entry input ``t``
with ``a = t[0]`` and ``b = t[1]``:

.. code-block:: text

   lsplit(t):  w0 = half(add(a.re, b.re))        w1 = half(add(a.im, b.im))
               c  = a - b
               w2 = mul(add(c.re, c.im), invsqrt8)
               w3 = mul(sub(c.im, c.re), invsqrt8)

   lmerge((w0, w1), (w2, w3)):
               cr = mul(sub(w2, w3), invsqrt2)
               ci = mul(add(w2, w3), invsqrt2)
               entry 0 = (add(w0, cr), add(w1, ci))
               entry 1 = (sub(w0, cr), sub(w1, ci))

The node of logn 2 with tree node ``(l10, left, right)``, where each child is
``(l, leaf_left, leaf_right)``, runs:

.. code-block:: text

   (w0, w1, w2, w3) = lsplit(t1)
   (y2, y3) = pair(w2, w3, right.leaf_right)
   (x0, x1) = add(cmul((w2 - y2, w3 - y3), right.l), (w0, w1))
   (y0, y1) = pair(x0, x1, right.leaf_left)
   z1       = lmerge((y0, y1), (y2, y3))
   tb       = tb0(t0, t1, z1, l10)            (two entries)
   (w0, w1, w2, w3) = lsplit(tb)
   (y2, y3) = pair(w2, w3, left.leaf_right)
   (x0, x1) = add(cmul((w2 - y2, w3 - y3), left.l), (w0, w1))
   (y0, y1) = pair(x0, x1, left.leaf_left)
   z0       = lmerge((y0, y1), (y2, y3))

The sampled integers enter the arithmetic as exact binary64 values. Independent
operations may run in any order or in parallel, because none of them changes
another's operands.

SamplerZ
--------

The sampler follows the SamplerZ of the Falcon specification as restated in
"Do Not Disturb a Sleeping Falcon", Algorithm 3: shift to the fractional part,
base sample, sign bit, and Bernoulli acceptance on ``exp(-x)`` scaled by
``sigma_min / sigma``. The leaf value is ``isigma = 1 / sigma``.

For one call with center ``mu``:

.. code-block:: text

   s   = floor(mu)                            (integer)
   r   = sub(mu, s)
   dss = half(mul(isigma, isigma))
   ccs = mul(isigma, sigma_min)

One trial consumes one tape record ``(B, b, U)``:

.. code-block:: text

   z0 = number of i in 0..17 with B < CDT[i]  (72-bit unsigned)
   z  = b + (2b - 1) * z0
   d  = sub(z, r)
   x  = sub(mul(mul(d, d), dss), mul(z0 * z0, inv_2sigma2_max))

and accepts when ``BerExp(x, ccs, U)`` holds, returning ``s + z``. BerExp is
64-bit fixed point, with the thirteen coefficients ``C[0..12]`` of the constant
store and all integer arithmetic modulo ``2^64``:

.. code-block:: text

   si = trunc(mul(x, inv_ln2))                (x >= 0)
   rr = sub(x, mul(si, ln2))
   si = min(si, 63)
   zz = trunc(mul(rr, 2^63)) << 1
   y  = C[0]
   for u = 1 .. 12:  y = C[u] - hi64(zz * y)
   zz = trunc(mul(ccs, 2^63)) << 1
   y  = hi64(zz * y)
   w  = ((y << 1) - 1) >> si
   accept when U < w

``hi64`` is the upper half of the exact 128-bit product. ``mul(v, 2^63)`` is exact
for these operands.

Tape
----

The tape is the SHAKE256 output stream of the job's tape seed, read as 18-byte
records. ``B`` is the little-endian value of bytes 0 to 8, ``b`` is bit 0 of
byte 9 and ``U`` is the little-endian value of bytes 10 to 17.

SamplerZ is always called in pairs that share ``isigma``. Round ``k`` of a pair
uses record ``2k`` for the first call and record ``2k + 1`` for the second. Each
call keeps the result of its first accepting round, and the pair ends with round
``m``, the first by which both calls have accepted. The pair consumes exactly
``2(m + 1)`` records, and the next pair starts at the following record. A pair
that has not finished after 64 rounds stops, and the job completes LIMIT.

Lanes may read records ahead and run trials speculatively. Results of records
beyond the end of a pair are discarded, and those records are used again by the
next pair of the same job. The tape position, the sampled values and therefore
the signature do not depend on the number of lanes or pipes. Every buffer of
read-ahead records is flushed at the start and end of every job, on abort and on
reset.

Number-theoretic transform
--------------------------

Integer work is done modulo ``q`` (12,289 for Falcon, any odd prime below
``2^14`` with a primitive ``2n``-th root of unity) on rf_ntt. The constant store
holds the forward table ``NTT_TW[k] = 7^rev10(k) mod q`` and the inverse table
``NTT_ITW[k] = 7^(-rev10(k)) mod q`` for ``k = 0 .. 2^MAX_LOGN - 1``, in plain form, with
``rev10`` as for the twiddle factors.

The forward transform is Cooley-Tukey with its output in bit-reversed order. A
stage with ``2^s`` blocks uses ``NTT_TW[2^s + i]`` for block ``i``, so output
``j`` is the value of the polynomial at ``psi^(2 rev(j) + 1)`` with
``psi = 7^(1024/n) mod q``. The inverse transform is Gentleman-Sande with
``NTT_ITW[n/(2t) + i]`` and a final multiplication by ``1/n mod q`` from the
constant row of the logn. Products are reduced by Barrett reduction with
``floor(2^32 / q)``.

Verification computes ``s1 = c - s2 * h`` centered into ``(-q/2, q/2]``, adds
``||s1||^2`` and ``||s2||^2`` and fails when the sum exceeds the squared bound of
the logn or the accumulator saturates. A VERIFY also fails when a coefficient of
``h`` is at least ``q`` or a coefficient of ``s2`` lies outside
``[-(q-1)/2, (q-1)/2]``.

Hash-to-point
-------------

HashToPoint squeezes SHAKE256 output as 16-bit big-endian values. A value below
``k * q``, with ``k = floor(65536 / q)``, is accepted and reduced mod ``q``, and
any other value is skipped. ``n`` accepted values form ``c``. This holds for any
odd modulus below ``2^14``.

Salt and tape seed
------------------

SIGN takes 104 bytes from the TRNG stream. The first 40 are the salt and the next
64 are the tape seed.

SIGN_DET uses the fixed salt of deterministic Falcon: the version byte 0, the
logn byte, the ASCII string ``FALCON_DET`` and zero bytes up to 40. Its tape seed
is the first 64 bytes of

.. code-block:: text

   SHAKE256(logn byte || key image || message)

The key image is the LOAD_KEY source image as read. LOAD_KEY absorbs the logn
byte and the key image into a sponge and saves the state with the key (the
deterministic prefix). SIGN_DET restores that state into sponge 2, and the
message is read once. Each message block is absorbed into sponge 0 (after the
salt, for the target) and into sponge 2 (for the seed) as it arrives, so one
target always gets one tape. The seed is squeezed from sponge 2, and sponge 0
is then started again on the seed to produce the tape.

Limits
------

A job stops with LIMIT when the count of norm restarts reaches the RESTART_LIMIT
register or when one pair reaches 64 rounds. Nothing is released (Interface,
section Status codes).

Key generation
--------------

KEYGEN draws candidates ``(f, g)`` from a SHAKE256 stream, applies the checks
below in their order, and solves the NTRU equation ``f G - g F = q`` for the
first candidate that passes every check. A rejected candidate is replaced by
the next one from the same stream. The solve uses exact integers and a fixed
schedule per logn, and its only binary64 steps are the Babai reduction factors,
whose operation order is given here. The key is therefore a function of the
seed and logn alone.

Keygen stream
-------------

Sponge 0 absorbs the domain byte ``0x06``, the logn byte and the 48-byte seed,
in that order, and is then squeezed. The output is read as 64-bit words, each
the little-endian value of the next 8 bytes. Candidate ``c`` (counted from 0)
takes words ``2048c`` to ``2048c + 2047``. With ``k = 2^(10 - logn)``,
coefficient ``i`` of ``f`` is the sum of the base samples of words
``2048c + k*i`` to ``2048c + k*i + k - 1``, and coefficient ``i`` of ``g`` the sum
of those of words ``2048c + 1024 + k*i`` onwards. Every candidate takes exactly
2,048 words, whatever check rejects it.

Base key distribution
---------------------

A base sample follows the discrete Gaussian over the integers with
``sigma0 = 1.17 sqrt(q / 2048)`` (about 2.866). The sum of ``k`` samples then has
the standard deviation ``1.17 sqrt(q / 2n)`` of the Falcon specification. One
word ``w`` gives one sample:

.. code-block:: text

   r  = w mod 2^63
   z0 = number of i in 0..25 with r < KT[i]   (63-bit unsigned)
   sample = z0 when bit 63 of w is 0, else -z0

Every comparison is made on every word, so the time does not depend on the
value. The table ``KT`` has 26 entries of 63 bits, each held as two 32-bit
words in the constant store:

.. code-block:: text

   KT[i] = round(2^63 * P(|Z| > i))       i = 0 .. 25

where ``Z`` has the distribution above and ``round`` is to nearest. It is
computed with 300-bit arithmetic from ``rho(z) = exp(-z^2 / (2 sigma0^2))`` with
``P(|Z| > i) = 2 sum(rho(z), z > i) / (rho(0) + 2 sum(rho(z), z > 0))``. Entry 26
would be zero. ``KT[0]`` is ``7939503266454131880``, ``KT[1]`` is
``5523404881908747892`` and ``KT[25]`` is ``4``. The model generates the table
for the constant image.

Candidate checks
----------------

The checks run in the order below, and the first that fails names the reason
of the rejection. The first three use integers and are evaluated while the
coefficients are sampled.

#. Every coefficient of ``f`` and ``g`` lies in ``[-(2^(b-1) - 1), 2^(b-1) - 1]``,
   where ``b`` is the width of ``f`` and ``g`` in the standard's key encoding
   (8 at logn 2 to 5, 7 at logn 6 and 7, 6 at logn 8 and 9, and 5 at logn 10).
#. Exactly one of ``f`` and ``g`` has an odd coefficient sum, so the squared
   norm of ``(g, -f)`` is odd ("Do Not Disturb a Sleeping Falcon", Section 7.1).
#. ``||f||^2 + ||g||^2 <= 16822``, which is ``floor(1.17^2 q)``.
#. The squared Gram-Schmidt norm of the second basis vector is at most
   ``GS_BOUND``, the binary64 value nearest to ``16822.4121`` (``1.17^2 q``).
#. No coefficient of ``NTT(f)`` mod ``q`` is zero.

The Gram-Schmidt norm uses ``||(q f*/(f f* + g g*), q g*/(f f* + g g*))||^2``,
which equals ``(2/n) * sum(q^2 / D[j])`` over the ``n/2`` entries of the FFT
form, with ``D = f f* + g g*``. With the forward FFT of this document:

.. code-block:: text

   A = FFT(f), B = FFT(g)
   acc = +0
   for j = 0 .. n/2 - 1:
       d   = add(norm2(A[j]).re, norm2(B[j]).re)
       acc = add(acc, div(151019521.0, d))      (q^2, exact)
   gs = mul(acc, 2^(1 - logn))

The candidate passes when ``gs <= GS_BOUND``. The sum runs in the order of
``j`` and is never split between pipes.

Solver arithmetic
-----------------

An exact integer of the solver has a bit bound ``B`` from the schedule and fits
when ``-2^B <= x < 2^B``. It is held either as ``W = floor(B / 31) + 1`` words of
31 bits in two's complement (word 0 least significant), or as its residues
modulo the first ``K`` primes of the prime list, where ``K`` is the fewest primes
whose product exceeds ``2^(B + 1)``. Any value that fits its bound is then
represented exactly in both forms.

The prime list holds the primes ``p = 1 mod 2048`` below ``2^31`` in decreasing
order, from ``p_0 = 2147473409``. 2048 is ``2^(MAX_LOGN + 1)`` at the largest
MAX_LOGN, and a smaller build uses the first primes of the same list, so that
its keys are the same. Every prime of the list is above ``2^30``. For each prime
the root ``psi_p`` is ``t^((p - 1) / 2048)`` for the smallest ``t >= 2`` whose
result satisfies ``psi_p^1024 = p - 1``, which makes it a primitive 2048-th
root of unity.

The NTT modulo ``p`` is the number-theoretic transform of this document with
``p`` in place of ``q`` and ``psi_p`` in place of 7, with the tables
``psi_p^rev10(k)`` and ``psi_p^-rev10(k)``. The lanes multiply in Montgomery form
with ``R = 2^32``, ``mont(a, b) = a b R^-1 mod p``, and the residue constants
of the prime table are stored in that form. The forward transform of degree ``m`` takes
the value at ``psi^(2 rev(j) + 1)`` to output ``j``, so outputs ``2i`` and ``2i + 1``
are the values at a root and at its negative. The solver uses two facts of this
order. The field norm ``N(a)(x^2) = a(x) a(-x)`` of degree ``m/2`` has output ``i``
equal to ``A[2i] A[2i + 1]``, and the lift ``a'(x^2) b(-x)`` of an ``a'`` of degree
``m/2`` has output ``j`` equal to ``A'[j >> 1] B[j ^ 1]``.

Residues of words are formed from the top word down, ``r = r * 2^31 + w mod p``.
Words of residues are formed by the mixed-radix CRT over the primes
``p_0 .. p_(K-1)`` with the constants ``c_j = (p_0 p_1 ... p_(j-1))^-1 mod p_j``:

.. code-block:: text

   x = r_0
   for j = 1 .. K - 1:
       s = (r_j - (x mod p_j)) * c_j mod p_j
       x = x + s * (p_0 p_1 ... p_(j-1))
   x = x - P  when x > (P - 1) / 2,  P = p_0 p_1 ... p_(K-1)

Every result formed from residues is this centered value. It equals the exact
integer whenever that fits its bound, and a result that does not fit rejects
the candidate (reason ``size``).

Prime table
-----------

The constant store holds eight 32-bit words per prime, for as many primes as
the largest count in the schedule at MAX_LOGN (314 at MAX_LOGN 10, 159 at 9).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Word
     - Content
   * - 0
     - ``p``
   * - 1
     - ``-p^-1 mod 2^32``
   * - 2
     - ``R^2 mod p``
   * - 3
     - ``2^31 R mod p``, the word radix
   * - 4
     - ``psi_p R mod p``
   * - 5
     - ``psi_p^-1 R mod p``
   * - 6
     - ``c_j R mod p`` for the prime's index ``j`` (``R mod p`` at ``j = 0``)
   * - 7
     - ``2^-1 R mod p``, for the ``1/m`` of the inverse transform

NTRU solve
----------

The solve works on a tower of depths. Depth 0 holds ``f`` and ``g`` of degree
``n``, and depth ``d`` holds ``f_d = N(f_(d-1))`` and ``g_d = N(g_(d-1))`` of degree
``n / 2^d``, down to depth logn, where they are the resultants ``Rf`` and ``Rg``.
The steps run in this order, and each step rejects the candidate as the table
of failures states.

Descent. For ``d = 1 .. logn``, ``f_d`` and ``g_d`` are formed from the residues
of ``f_(d-1)`` and ``g_(d-1)`` modulo the "f, g primes" of depth ``d`` in the
schedule, and must fit the upper "f, g bits" of depth ``d``.

Resultants. ``Rf`` and ``Rg`` are positive, and exactly one of them is odd
because of the parity check. Their extended GCD gives the pair ``(u, v)`` with
``Rf u - Rg v = 1`` and ``0 <= u < Rg``, which is unique. A gcd other than 1
rejects the candidate (reason ``gcd``). The pair is defined by its value, so
any algorithm that reaches it serves. The engine runs the divsteps of Bernstein
and Yang ("Fast constant-time gcd computation and modular inversion", Section
11), whose decisions depend only on the low bits of the values. With ``O`` the
odd resultant and ``E`` the other, it starts from ``f = O``, ``g = E`` and
``delta = 1``, and each step is one of:

.. code-block:: text

   delta > 0 and g odd:  (delta, f, g) = (1 - delta, g, (g - f) / 2)
   g odd otherwise:      (delta, f, g) = (1 + delta, f, (g + f) / 2)
   g even:               (delta, f, g) = (1 + delta, f, g / 2)

It runs exactly ``31 R`` steps, with ``R = ceil(N / 31)`` and
``N = floor((49 d + 57) / 17)`` for ``d = 31 W - 1``, where ``W`` is the word
count of the resultants (Theorem 11.2 of that paper, valid for ``d >= 46``).
This brings every pair below ``2^d`` to ``g = 0`` and ``f = +-gcd``, and the gcd
is 1 exactly when ``f = +-1``. The cofactors of ``f`` are then reduced into
``0 <= u < Rg``. The step counts are 186, 279, 465, 744, 1,364, 2,511, 4,836,
9,486 and 18,693 at logn 2 to 10. ``F = q v`` and
``G = q u`` of degree 1 then satisfy the equation at depth logn.

Ascent. For ``d = logn - 1`` down to 0, with ``(F', G')`` the result of depth
``d + 1`` and ``(f, g) = (f_d, g_d)`` of degree ``m``:

.. code-block:: text

   F = F'(x^2) g(-x)        G = G'(x^2) f(-x)

formed from residues modulo the "lifted primes" of depth ``d``, which always fit
the "lifted bits". The Babai reduction then runs the steps of the depth.

Babai reduction
---------------

The approximation of an integer ``x`` held in ``W`` words is the binary64 value
nearest to ``floor(x / 2^(31 (W - T)))``, ties to even, with ``T = min(10, W)``.
It is defined on the value of the top ``T`` words and is the same whether they
are read from words or formed from residues. The approximations of ``f`` and
``g`` use their word count at the depth, ``W_fg``.

Every transform of depth ``d`` is taken at logn ``logm = logn - d``. Once per
depth:

.. code-block:: text

   a = FFT(approx(f)), b = FFT(approx(g))
   w[j] = div(1.0, add(norm2(a[j]).re, norm2(b[j]).re))

Step ``t`` has a word count ``W_t``, a shift ``s_t``, an exponent ``e_t`` and a
bound ``B_(t+1)``. They follow from the lifted bits ``B_0`` and the f, g bit range
``[lo, hi]`` of the depth:

.. code-block:: text

   s_0 = B_0 - lo
   W_t = floor(B_t / 31) + 1
   e_t = s_t - 31 (W_t - min(10, W_t)) + 31 (W_fg - min(10, W_fg))
   B_(t+1) = min(B_t, s_t + hi + 10)
   s_(t+1) = max(0, s_t - 25)

and the last step is the first one with ``s_t = 0``. Each step computes:

.. code-block:: text

   A = FFT(approx(F)), B = FFT(approx(G))        (W_t words)
   v[j] = add(cmulj(A[j], a[j]), cmulj(B[j], b[j]))
   v[j] = (mul(v[j].re, w[j]), mul(v[j].im, w[j]))
   y = IFFT(v)
   for every coefficient:  x = mul(y, 2^(-e_t))
                           reject unless -(2^31 - 1) < x < 2^31 - 1
                           k = rint(x)
   F = F - (k f) 2^(s_t)      G = G - (k g) 2^(s_t)

The products ``k f`` and ``k g`` are exact negacyclic products, which fit the
"k f primes" of the depth by construction. After the step ``F`` and ``G`` must
fit ``B_(t+1)``. The bound after the last step is the "F, G bits" of the depth.
The FFT and IFFT of logn 1 leave their single entry unchanged. Every factor
``k`` is an integer below ``2^31`` in magnitude, so it is exact both in binary64
and as a 32-bit signed word.

After depth 0 every coefficient of ``F`` and ``G`` must lie in ``[-127, 127]``,
the width of 8 bits of the standard's encoding for ``F`` and ``G`` at every logn.
The candidate is then the key.

Solver schedule
---------------

The sizes below depend only on logn and the depth, so every solve of one logn
runs the same operations. "f, g bits" is the range ``[lo, hi]`` of the bit length
of the coefficients of ``f_d`` and ``g_d``, the mean less and plus six standard
deviations over sampled candidates that pass the parity and norm checks, and
the encoding width at depth 0. "Lifted" refers to ``F`` and ``G`` before the
reduction, whose bound ``hi + B' + logn - d - 1`` (with ``B'`` the F, G bits of
depth ``d + 1``) holds for every input that fits. The F, G bits of depth logn are
``hi + 14``. "Steps" is the number of reduction steps. The prime counts are the
fewest primes of the list that hold the bound, and the model's schedule module
prints this table. Its count of lane operations, one modular or word product
each, is about 1.5 million for a solve at logn 9 and 4.9 million at logn 10
when ``f_d`` and ``g_d`` are formed again from depth 0 for every depth of the
ascent. The extended GCD runs on multipliers of its own and is not counted. The largest working set it estimates is 7,168 words at logn 10.

====  =====  ======  =========  ==========  ===========  ===========  ============  =============  =====  ==========  =========  ==========
logn  depth  degree  f, g bits  f, g words  f, g primes  lifted bits  lifted words  lifted primes  steps  k f primes  F, G bits  F, G words
====  =====  ======  =========  ==========  ===========  ===========  ============  =============  =====  ==========  =========  ==========
2     0      4       1-7        1           -            38           2             2              3      2           17         1
2     1      2       4-20       1           1            73           3             3              4      2           30         1
2     2      1       9-39       2           2            -            -             -              -      -           53         2
3     0      8       1-7        1           -            38           2             2              3      2           17         1
3     1      4       6-19       1           1            65           3             3              4      2           29         1
3     2      2       13-35      2           2            118          4             4              6      3           45         2
3     3      1       27-69      3           3            -            -             -              -      -           83         3
4     0      16      1-7        1           -            39           2             2              3      2           17         1
4     1      8       6-19       1           1            63           3             3              4      2           29         1
4     2      4       17-32      2           2            106          4             4              5      3           42         2
4     3      2       33-63      3           3            202          7             7              8      4           73         3
4     4      1       67-125     5           5            -            -             -              -      -           139        5
5     0      32      1-7        1           -            40           2             2              3      2           17         1
5     1      16      6-19       1           1            63           3             3              4      2           29         1
5     2      8       18-31      2           2            103          4             4              5      3           41         2
5     3      4       38-60      2           2            188          7             7              7      4           70         3
5     4      2       76-117     4           4            364          12            12             13     5           127        5
5     5      1       152-233    8           8            -            -             -              -      -           247        8
6     0      64      1-6        1           -            40           2             2              3      2           16         1
6     1      32      6-19       1           1            64           3             3              4      2           29         1
6     2      16      18-31      2           2            102          4             4              5      3           41         2
6     3      8       41-58      2           2            184          6             6              7      4           68         3
6     4      4       82-114     4           4            347          12            12             12     5           124        5
6     5      2       165-222    8           8            679          22            22             22     9           232        8
6     6      1       330-443    15          15           -            -             -              -      -           457        15
7     0      128     1-6        1           -            40           2             2              3      2           16         1
7     1      64      5-18       1           1            64           3             3              4      2           28         1
7     2      32      18-31      2           2            102          4             4              5      3           41         2
7     3      16      43-57      2           2            182          6             6              7      4           67         3
7     4      8       86-112     4           4            343          12            12             12     5           122        4
7     5      4       173-219    8           8            658          22            22             21     9           229        8
7     6      2       347-428    14          14           1298         42            42             40     15          438        15
7     7      1       695-856    28          28           -            -             -              -      -           870        29
8     0      256     1-5        1           -            40           2             2              3      2           15         1
8     1      128     5-18       1           1            65           3             3              4      2           28         1
8     2      64      18-31      2           2            103          4             4              5      3           41         2
8     3      32      44-57      2           2            182          6             6              7      4           67         3
8     4      16      89-111     4           4            341          12            12             12     5           121        4
8     5      8       179-217    8           8            654          22            22             20     9           227        8
8     6      4       359-425    14          14           1270         41            42             38     15          435        15
8     7      2       721-834    27          27           2515         82            82             73     28          844        28
8     8      1       1441-1667  54          54           -            -             -              -      -           1681       55
9     0      512     1-5        1           -            41           2             2              3      2           15         1
9     1      256     5-18       1           1            66           3             3              4      2           28         1
9     2      128     18-31      2           2            104          4             4              5      3           41         2
9     3      64      44-57      2           2            182          6             6              7      4           67         3
9     4      32      92-110     4           4            340          11            12             11     5           120        4
9     5      16      183-216    7           8            652          22            22             20     9           226        8
9     6      8       368-423    14          14           1265         41            41             37     15          433        14
9     7      4       737-830    27          27           2476         80            80             71     28          840        28
9     8      2       1478-1635  53          53           4918         159           159            139    54          1645       54
9     9      1       2956-3269  106         106          -            -             -              -      -           3283       106
10    0      1024    1-4        1           -            40           2             2              3      2           14         1
10    1      512     4-17       1           1            66           3             3              4      2           27         1
10    2      256     18-31      2           2            105          4             4              5      3           41         2
10    3      128     44-57      2           2            182          6             6              7      4           67         3
10    4      64      93-109     4           4            339          11            11             11     5           119        4
10    5      32      187-215    7           7            651          22            22             20     9           225        8
10    6      16      373-422    14          14           1263         41            41             37     15          432        14
10    7      8       748-828    27          27           2473         80            80             70     28          838        28
10    8      4       1499-1633  53          53           4875         158           158            137    54          1643       54
10    9      2       3004-3231  105         105          9706         314           314            270    106         3241       105
10    10     1       6007-6461  209         209          -            -             -              -      -           6475       209
====  =====  ======  =========  ==========  ===========  ===========  ============  =============  =====  ==========  =========  ==========

Key generation failures
-----------------------

A candidate is rejected by the first condition that holds, in the order of the
table. The completion's restart field counts the rejected candidates.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Reason
     - Condition
   * - ``range``
     - a coefficient of ``f`` or ``g`` outside the encoding width
   * - ``parity``
     - the coefficient sums of ``f`` and ``g`` of equal parity
   * - ``norm``
     - ``||f||^2 + ||g||^2 > 16822``
   * - ``gram-schmidt``
     - ``gs > GS_BOUND``, NaN included
   * - ``invertible``
     - a zero coefficient of ``NTT(f)`` mod ``q``
   * - ``size``
     - ``f_d`` or ``g_d`` outside its bound in the descent
   * - ``gcd``
     - ``gcd(Rf, Rg) != 1``
   * - ``size``
     - ``F`` or ``G`` of depth logn outside ``hi + 14`` bits
   * - ``reduction``
     - a scaled factor ``x`` outside ``(-(2^31 - 1), 2^31 - 1)``, NaN included
   * - ``size``
     - ``F`` or ``G`` outside ``B_(t+1)`` after a reduction step
   * - ``FG range``
     - a coefficient of the final ``F`` or ``G`` outside ``[-127, 127]``

Within the ascent the conditions are met depth by depth and step by step, and
the first one met rejects. The ``reduction`` condition is met when the
binary64 quotient loses more than about 28 of its 53 bits, which happens at the
deep depths of logn 10 where ``f f* + g g*`` spreads widely over the roots. In
the model, 18 of 150 candidates of logn 10 that passed the candidate checks
were rejected for it (13 at depth 8 and 5 at depth 7), and none of 150 at
logn 9. The key then goes to the expansion of LOAD_KEY with
its key checks. A failure there ends the job INVALID, because the expansion
has used the F sponges and the stream cannot continue.
