Nulling solver
--------------

bw_null turns one round of covariance estimates into one set of adapted
weights. For every subband it loads the estimate, factors it, and solves the
minimum-variance distortionless problem for each of the 64 directions of the
host bank in use. The arithmetic is fixed point, with a block exponent per
matrix, and is given here bit for bit, so that a model written from this
section produces exactly the weights, fallbacks and saturation counts of the
unit. Every accumulation is exact and every rounding is applied to an exact
value, so the order in which the unit performs the operations never changes a
result.

Notation
~~~~~~~~

All values are two's-complement integers. A value with ``f`` fraction bits
stands for the integer times 2^-f.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Definition
   * - ``rnd(x, s)``
     - for ``s > 0``, ``(x + 2^(s-1)) >> s`` with an arithmetic shift, which
       rounds to nearest with halves rounded up (towards plus infinity). For
       ``s <= 0``, ``x * 2^-s``, which is exact.
   * - ``sat(x, n)``
     - ``x`` clamped to ``-2^(n-1)`` .. ``2^(n-1) - 1``
   * - ``msb(x)``
     - for ``x > 0``, the position of the highest set bit, so
       ``2^msb(x) <= x < 2^(msb(x)+1)``
   * - complex ``rnd``, ``sat``
     - applied to the real and the imaginary part separately

Complex products are formed exactly, ``(a + jb)(c + jd) = (ac - bd) +
j(ad + bc)``, and ``conj(a + jb) = a - jb``.

Inputs
~~~~~~

For each subband the solver reads the 136 upper-triangle entries ``r(i, j)``,
``0 <= i <= j <= 15``, of the estimate as the covariance record carries them,
with 32-bit I and Q. Entry ``(i, j)`` is the sum of ``x_i conj(x_j)`` over the
block, where ``x_e`` is the bin of element ``e``. The record's block exponent
is not used, because the weights below do not change when the estimate is
multiplied by any positive number, and the solver normalizes each matrix on
its own.

bw_beam forms a beam as the sum of ``w_e x_e`` without a conjugate, so the
power of a beam with weights ``w`` is ``w^H conj(R) w``. The solver therefore
works on ``C = conj(R)``. Its lower triangle is the record's upper triangle as
it stands, and its diagonal is the real part of the record's diagonal:

.. code-block:: text

   C(i, j) = r(j, i)               for i > j   (32-bit I and Q)
   C(j, j) = Re r(j, j)                        (the imaginary part is ignored)

The quiescent weights ``w_e`` of a direction and subband are the codebook
words of the host bank that the round adapts, Q1.15 I and Q. Elements that
are masked in the round's lane mask, and elements that do not exist in the
build, are set to zero.

Normalization and loading
~~~~~~~~~~~~~~~~~~~~~~~~~

The matrix is scaled by a power of two so that its trace lies in
``[1/4, 1/2)`` with 23 fraction bits. With ``L`` the loading field of the
round:

.. code-block:: text

   T       = sum over j of C(j, j)                 (exact, 36 bits)
   if T <= 0: fallback of the subband
   e       = msb(T) - 21                           (-21 .. 14)
   a(i, j) = sat(rnd(C(i, j), e), 24)              for i > j, I and Q
   a(j, j) = sat(rnd(C(j, j), e), 24)
   T_a     = sum over j of a(j, j)
   delta   = rnd(T_a, 4 + L)
   a(j, j) = sat(a(j, j) + delta, 24)

The entries ``a`` have 23 fraction bits. ``delta`` is ``trace / 16 * 2^-L``
of the normalized matrix, rounded to its LSB. Note that ``e`` is the block
exponent of the matrix and that ``rnd`` with ``e <= 0`` is a left shift.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

The reciprocal square root takes a mantissa ``M`` with 24 fraction bits in
``[2^22, 2^24)``, which stands for ``m`` in ``[1/4, 1)``, and returns ``r``
with 22 fraction bits, close to ``1 / sqrt(m)`` in ``(1, 2]``. It starts from
a table of 48 entries indexed by ``M >> 18`` (16 to 63) and takes two Newton
steps:

.. code-block:: text

   r  = RSQRT_TABLE[M >> 18]
   repeat twice:
     t1 = rnd(r * r, 22)
     t2 = rnd(M * t1, 24)
     t3 = 3 * 2^22 - t2
     r  = rnd(r * t3, 23)

Entry ``i`` of the table is ``1 / sqrt((2i + 1) / 128)``, the value at the
middle of its interval, rounded to nearest with 22 fraction bits. Exactly, it
is the largest integer ``n`` with ``(2n - 1)^2 * (2i + 1) <= 2^53``. Entries
16, 17, 32 and 63 are 8,260,530, 8,021,043, 5,885,837 and 4,210,785.

Reciprocal
~~~~~~~~~~

The reciprocal takes a mantissa ``M`` with 24 fraction bits in
``[2^23, 2^24)``, which stands for ``m`` in ``[1/2, 1)``, and returns ``r``
with 22 fraction bits, close to ``1 / m`` in ``(1, 2]``. Its table has 64
entries indexed by bits 22 to 17 of ``M``:

.. code-block:: text

   r  = RECIP_TABLE[M[22:17]]
   repeat twice:
     t  = rnd(M * r, 24)
     t2 = 2^23 - t
     r  = rnd(r * t2, 22)

Entry ``i`` is ``2^30 / (129 + 2i)`` rounded to nearest, halves up, which is
``floor((2^31 + 129 + 2i) / (258 + 4i))``. Entries 0, 1, 32 and 63 are
8,323,580, 8,196,502, 5,563,429 and 4,210,752.

Both tables are constant and are generated, with their check values, by
``scripts/gen_null_tables.py``.

Factorization
~~~~~~~~~~~~~

The loaded matrix is factored as ``A = L L^H`` column by column, for
``j`` from 0 to 15. Sums are exact, with 46 fraction bits (``a << 23`` puts
an entry on that grid), and fit in 54 bits:

.. code-block:: text

   D = (a(j, j) << 23) - sum over k < j of |l(j, k)|^2
   if D <= 0: fallback of the subband
   k_j = the smallest k >= 0 with D * 4^k >= 2^44        (0 .. 22)
   M_j = min(rnd(D * 4^k_j, 22), 2^24 - 1)
   r_j = RSQRT(M_j)

   for every i > j:
     X      = (a(i, j) << 23) - sum over k < j of l(i, k) * conj(l(j, k))
     l(i,j) = SCALE(X, j)

The pivot ``j`` is kept as the pair ``(r_j, k_j)``, which stands for
``1 / sqrt(D * 2^-46)`` = ``r_j * 2^-22 * 2^k_j``. The diagonal of ``L`` itself
is never formed. ``SCALE`` multiplies an exact sum by a pivot's reciprocal
square root, through a 24-bit value in both steps:

.. code-block:: text

   SCALE(X, j) = sat(rnd(sat(rnd(X, 23 - k_j), 24) * r_j, 22), 24)

The result has 23 fraction bits. The block exponent of the substitutions
below is ``K``, the largest ``k_j`` over the elements that exist in the build
and are not masked in the round's lane mask, or 0 if there is none. A masked
element has a zero row and column in the estimate, so its pivot is ``delta``
alone, and it would otherwise set ``K`` far above what the other elements
need. Its ``y`` and ``u`` are zero whatever ``K`` is.

Substitution
~~~~~~~~~~~~

For every direction the solver solves ``L y = w`` forward and ``L^H u = y``
backward. Both vectors are held scaled by powers of two that depend on ``K``,
with ``G1 = 4`` and ``G3 = 1`` guard bits, so that they fit in 24 bits:

.. code-block:: text

   forward, i from 0 to 15:
     X    = (w_i << (31 - K - G1)) - sum over k < i of l(i, k) * y_k
     y_i  = SCALE(X, i)

   backward, i from 15 down to 0:
     X    = rnd(y_i, K + G3 - 23) - sum over k > i of conj(l(k, i)) * u_k
     u_i  = SCALE(X, i)

``w_i`` has 15 fraction bits, so the first term of the forward sum is exact.
The first term of the backward sum is a left shift, because ``K <= 22``. ``y``
and ``u`` have 23 fraction bits and stand for ``L^-1 w * 2^-(K+G1)`` and
``A^-1 w * 2^-(2K+G1+G3)``.

Quadratic forms and scale
~~~~~~~~~~~~~~~~~~~~~~~~~

The distortionless scale is ``(w^H w) / (w^H u)``. Only the real part of
``w^H u`` is formed, because the exact value is real. The scale factors of
``u`` cancel in the ratio.

.. code-block:: text

   q = sum over e of (w_I^2 + w_Q^2)               (30 fraction bits, 36 bits)
   p = sum over e of (w_I * u_I + w_Q * u_Q)       (38 fraction bits, 46 bits)
   if p <= 0: the direction keeps its quiescent weights

   n_p = msb(p),  M_p = min(rnd(p, n_p - 23), 2^24 - 1)
   n_q = msb(q),  M_q = min(rnd(q, n_q - 23), 2^24 - 1)
   c   = rnd(M_q * RECIP(M_p), 24)                 (22 fraction bits)
   s   = n_p - n_q + 22

   w'_e = sat(rnd(u_e * c, s), 16)                 (I and Q, Q1.15)

``s`` lies between -13 and 66, and a negative ``s`` is a left shift. A
direction with ``p <= 0`` includes every direction whose quiescent weights are
all zero, and its output is then its quiescent weights ``w``, which is also
what a zero ``w`` gives.

Fallback and counts
~~~~~~~~~~~~~~~~~~~

When ``T <= 0`` or any pivot ``D <= 0``, which the loading prevents for every
estimate except one that is all zero, the whole subband of the set is written
with its quiescent weights ``w`` (masked elements zero). The fallback counter
rises by one for the subband, and no weight of that subband is counted as
saturated.

A weight is counted as saturated when the ``sat`` of the output clamps its I
part, its Q part or both, and it counts once.

A subband of a set is counted as clamped when any other ``sat`` of its solve
limits a value: the normalization of an entry, the loading of a diagonal
entry, or either ``sat`` of a ``SCALE`` in the factorization or the
substitutions, in the real or the imaginary part. The imaginary part of a
diagonal entry is ignored and is not checked. A subband counts once however
many values it clamps. These clamps can act only when the estimate is not
positive semidefinite or when ``y`` or ``u`` exceeds the range that the guard
bits leave, which happens only when the smallest eigenvalue of ``A`` is far
below its smallest pivot.

A direction is counted as nonpositive in a subband when ``p <= 0`` while
``q > 0``, that is, when it keeps quiescent weights that are not all zero.
A subband that falls back counts neither a clamp nor a nonpositive direction.

The solver reports the two counts of a set in the clock of its ``set_done``,
on ``event_clamped`` (subbands, 0 to 8) and ``event_nonpositive``
(directions summed over the subbands, 0 to 512). Both are zero in every other
clock, so a set that is discarded before ``set_done`` reports nothing.

Accuracy
~~~~~~~~

With ``R`` a positive multiple of the identity, the pivots are equal, every
``l(i, j)`` is zero, and ``w'`` equals ``w`` within one LSB in each of I and
Q. The difference comes from the roundings of ``SCALE`` and of ``c``.

The 24-bit entries keep about 21 bits of the normalized estimate. An
eigenvalue of ``A`` smaller than about ``2^-18`` of its trace is therefore
not resolved. Loading with ``L <= 14`` keeps every eigenvalue above that, and
at the interferer levels of the feature's targets the noise eigenvalues lie
well above it.

Example
~~~~~~~

``R = 1000 I``, ``L = 4``, and a direction with ``w_0 = 16384 - 8192j`` and
every other element zero:

.. list-table::
   :header-rows: 1

   * - Step
     - Values
   * - normalization
     - ``T = 16,000``, ``e = -8``, ``a(j, j) = 256,000``, ``delta = 16,000``,
       loaded diagonal 272,000
   * - every pivot
     - ``D = 2,281,701,376,000``, ``k_j = 2``, ``M_j = 8,704,000``,
       table entry 5,797,323, ``r_j = 5,823,182``, ``K = 2``
   * - forward, element 0
     - ``X = 549,755,813,888 - 274,877,906,944j``, ``y_0 = 363,949 - 181,974j``
   * - backward, element 0
     - ``X = 381,628,186,624 - 190,813,569,024j``, ``u_0 = 252,646 - 126,322j``
   * - scale
     - ``q = 335,544,320``, ``p = 5,174,181,888``, ``n_p = 32``, ``n_q = 28``,
       ``M_p = 10,105,824``, ``RECIP(M_p) = 6,963,188``,
       ``M_q = 10,485,760``, ``c = 4,351,993``, ``s = 26``
   * - output
     - ``w'_0 = 16384 - 8192j``, every other element zero

Round offer
~~~~~~~~~~~

The solver offers to take a round on ``round_ready``, a register output. It
is high in a clock in which a round handed over would be solved, and low in
these clocks:

- the clock after a reset clock,
- every clock in which ``status_solving`` is high,
- the two clocks after the last step of a solve, the first of which carries
  ``set_done`` unless a discard pulse falls in it,
- the clock after one in which nulling was disabled or ``set_waiting`` was
  high.

A round that is handed over while ``round_ready`` is high is solved, unless
nulling is disabled or a set starts to wait in that very clock, which
bw_framer's timing of ``set_waiting`` rules out. A round handed over while
nulling is enabled and no set waits, in a clock in which the solver is idle or
receives a discard pulse, is solved too. Every other round is dropped without
a count.

Order and timing
~~~~~~~~~~~~~~~~

The solver reads the 16 diagonal pairs of the round first, for the trace,
then all 136 pairs in pair order. It reads the codebook words of the host
bank in direction order, and within a direction in element order, skipping
the elements that are masked or do not exist. The first codebook read is
requested two clocks after the handover, one clock later for each masked
element below the lowest active element. The directions are read in groups of
four, and the reads of a group start once the forms and output of the group
two before it are done, because the two groups share a buffer. The solver
writes the set in direction order, and within a direction in element order,
one write of all eight subbands per element. A write waits in a
queue of eight while ``set_bank_busy`` of its bank is high, and the solver
stops issuing weights while the queue is full.

.. list-table:: Solve time
   :header-rows: 1

   * - Measurement
     - Clocks after the handover
     - Make target
   * - last set write, codebook port taken one clock in four
     - 6,410
     - ``make test-null-clocks``
   * - last set write, codebook port taken 256 clocks in every 1,024
     - 6,611
     - ``make test-null-clocks``
   * - ``set_done``
     - 7,000
     - ``make test-null-clocks``

