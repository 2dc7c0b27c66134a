Reduction algorithm
===================

The engine computes the extended GCD with a carry-save, subtraction-based
reduction that follows "A 3.25 GHz Large-Integer Extended GCD Accelerator in
12 nm" (sections "Dataflow overview", "Critical path" and "How to know if
a > b"), but none of its sizes. This note gives the exact rules. The Python reference model
(``dv/model``) and the RTL both follow it, and where they disagree this text
decides.

Notation
--------

All values are integers of unbounded width unless a register width is named.
``x >> s`` is an arithmetic shift of a value that is exactly divisible by
``2**s``. ``tz(x)`` is the number of trailing zeros of ``x``, with ``tz(0)``
taken as infinite. ``bitlen(x)`` is the position of the highest set bit plus
one, with ``bitlen(0) = 0``. ``W`` is the build width and ``w`` the declared
width of the job, ``1 <= w <= W`` for the core and ``64 <= w <= W`` at the
descriptor.

Staging
-------

The inputs are ``A`` and ``B``. For XGCD they are the two operands. For INV
``A`` is the value ``x`` to invert and ``B`` is the modulus.

1. A job with ``A = 0`` or ``B = 0`` ends with ZERO_OPERAND, and a job with a
   bit set at position ``w`` or above in either input ends with RANGE_ERROR.
   RANGE_ERROR wins when both apply.
2. The common power is ``z = min(tz(A), tz(B))``. Both inputs are shifted right
   by ``z``.
3. When the shifted ``B`` is even, the two are exchanged and the swap bit is
   set. After this step the core's ``b0`` is odd.
4. The core's operands are ``a0`` and ``b0``. Both are at most ``w`` bits.

Start state
-----------

::

  a = a0      b = b0
  u = 1       m = 0        (u*a0 + m*b0 = a)
  y = 0       n = 1        (y*a0 + n*b0 = b)
  delta = sat(bitlen(a0) - bitlen(b0))

``delta`` is held in ``D = clog2(W) + 2`` bits, two's complement, and ``sat``
clamps a value into ``[-2**(D-1), 2**(D-1) - 1]``. Every update of delta
saturates.

Update rule
-----------

Each iteration applies the first of the following cases that holds. In every
case ``k`` is the unique integer in the stated range that makes the division
exact. Because ``b0`` is odd, ``b0*b0 = 1 (mod 8)``, so ``k`` is the stated
residue of ``-v*b0`` mapped into the range, where ``v`` is the Bezout value
being divided.

*Shift of a* (``a`` even, which includes ``a = 0``). ``s = min(tz(a), 3)``.

::

  k     = (-u*b0) mod 2**s, mapped into K(s)
  a     = a >> s
  u     = (u + k*b0) >> s
  m     = (m - k*a0) >> s
  delta = sat(delta - s)

*Shift of b* (``a`` odd, ``b`` even, which includes ``b = 0``).
``s = min(tz(b), 3)``.

::

  k     = (-y*b0) mod 2**s, mapped into K(s)
  b     = b >> s
  y     = (y + k*b0) >> s
  n     = (n - k*a0) >> s
  delta = sat(delta + s)

The ranges are ``K(1) = {0, 1}``, ``K(2) = {-1, 0, 1, 2}`` and
``K(3) = {-3, ..., 4}``.

*Sum or difference* (``a`` and ``b`` both odd). Exactly one of ``a + b`` and
``a - b`` is divisible by 4. When ``(a + b) mod 4 = 0`` the sum is used,
otherwise the difference. The two candidates of each Bezout pair are::

  ks = (-(u + y)*b0) mod 4, mapped into K(2)
  kd = (-(u - y)*b0) mod 4, mapped into K(2)

  SA = (a + b) / 4         DA = (a - b) / 4
  SU = (u + y + ks*b0) / 4 DU = (u - y + kd*b0) / 4
  SM = (m + n - ks*a0) / 4 DM = (m - n - kd*a0) / 4

``(m + n - ks*a0)`` is divisible by 4 whenever ``(u + y + ks*b0)`` is,
because ``b0`` is odd and the sum of the two Bezout identities holds. The same
applies to the difference.

When ``delta >= 0``, ``a`` is replaced::

  sum:   a = SA, u = SU, m = SM
  diff:  a = DA, u = DU, m = DM
  delta = sat(delta - 1)

When ``delta < 0``, ``b`` is replaced. The sum candidates are shared with
``a``. The difference candidates are the negated ``a`` candidates, so
``b - a`` is formed rather than ``a - b``::

  sum:   b = SA,  y = SU,  n = SM
  diff:  b = -DA, y = -DU, n = -DM
  delta = sat(delta + 1)

Counting the choices for one Bezout variable gives 23 candidates: hold, 2 for a
shift by 1, 4 for a shift by 2, 8 for a shift by 3, 4 sums and 4 differences
(one per ``k`` of ``K(2)``, of which only the ``k`` that divides exactly is
ever selected).

Bounds
------

Between iterations ``|u|, |y| <= b0`` and ``|m|, |n| <= a0``, and ``a`` and
``b`` stay within ``[-2**w, 2**w]``. Before a shift by 3 with ``k = 4`` the
sum ``u + 4*b0`` can approach ``5*b0`` and ``m - 4*a0`` can approach
``-5*a0``, so the carry-save pairs of the Bezout variables are
``W + 4`` bits wide and those of ``a`` and ``b`` are ``W + 2`` bits wide. The
proofs at small W check these bounds.

Termination and the zero lag
----------------------------

Let ``T`` be the number of the first update after which ``a = 0`` or
``b = 0``. ``T`` is the job's iteration count. Both can never be zero
together, and the nonzero one is ``+g`` or ``-g`` where ``g`` is the GCD of
``a0`` and ``b0``.

The zero flag is computed from the registered state and registered itself, so
the control that is already in flight applies exactly ``ZERO_LAG = 2`` further
updates by the rule above. Every later cycle of the run is a hold. In
constant-time mode the run has exactly ``N_ct(w)`` update cycles, so the number
of updates after zero is ``min(2, N_ct(w) - T)``. In fast mode it is 2. The
lag updates keep both identities, and the final values below are taken from
the state after them. The reference model applies the same lag.

Final values
------------

With ``r = a + b`` after the last update (one of the two is zero)::

  sign = (r < 0)
  g'   = |r|
  cu   = u + y            coefficient of a0
  cm   = m + n            coefficient of b0
  if sign: cu = -cu, cm = -cm

Then ``cu*a0 + cm*b0 = g'`` and ``|cu| <= 2*b0``, ``|cm| <= 2*a0``.

The caller's results restore the staging steps::

  g  = g' << z
  if swap: b_a = cm, b_b = cu
  else:    b_a = cu, b_b = cm

so ``b_a*A + b_b*B = g``.

INV
---

For INV the coefficient of ``x`` is ``c = b_a``. When ``g != 1`` the job ends
with NOT_INVERTIBLE and the result field holds ``g``. Otherwise the result is
the one value of ``c - 2*M, c - M, c, c + M, c + 2*M`` that lies in
``[0, M)``, where ``M = B`` is the modulus. ``|c| <= 2*M``, so exactly one
candidate qualifies. ``M = 1`` gives 0.

Constant-time bound
-------------------

A constant-time job runs exactly ``N_ct(w)`` update cycles::

  N_ct(w) = w + floor(3*w/4)

which is ``floor(1.75*w)`` and is formed with a shift and two adds. The
exhaustive runs reach it exactly at several small widths (``w`` = 3 to 7,
9 and 10), so no smaller formula of this kind is safe. Its margin over
the worst case found by exhaustive runs and an adversarial search is reported
by ``make nct`` and listed in the README. Operand-value errors do not shorten
a constant-time job. When staging finds ZERO_OPERAND or RANGE_ERROR, the core
runs on ``a0 = b0 = 1`` and every result field is written as zero. The
iteration count of such a job is reported as 0, as for a fast job that did
not run. For INV
with ``g != 1`` the field holds ``g`` as in fast mode.

Fast mode
---------

A fast job stops once the zero flag has been seen, so its state has had
``T + 2`` updates. Its iteration count is ``T``. A fast job with ZERO_OPERAND
or RANGE_ERROR does not run the reduction and writes no result.
