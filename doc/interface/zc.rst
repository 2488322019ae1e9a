Zadoff-Chu reference
--------------------

bw_zc multiplies every beam by the conjugate of the transmitted Zadoff-Chu
sequence, one bin of every slot per clock. The reference is not stored. For
every bin it is evaluated from the bin number with exact modular arithmetic
and a sine and cosine table, because the bins arrive in bit-reversed order and
a phase recursion would need them in natural order. The reference is the same
for all slots of a bin.

Sequence and sign convention
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transmitter sends the Zadoff-Chu sequence of root ``u`` and length
``Nzc``

.. code-block:: text

   x_u(m) = exp(-j * pi * u * m * (m + 1) / Nzc),   m = 0 to Nzc - 1

mapped onto bins. bw_zc multiplies bin ``k`` of every beam by the conjugate
``conj(x_u(m))``, scaled by the amplitude register. ``Nzc`` is meant to be an
odd prime, but the unit evaluates the rules below for any ``Nzc`` from 1 to
4,095.

Period parameters
~~~~~~~~~~~~~~~~~

The parameters are read from the period's entry (``table_cfg`` at the tag of
the ``sop``) in the clock in which the ``sop`` is on ``lead_*`` (see below),
and they travel with the period's bins, so periods that are in the unit at the
same time each keep their own. The entry must hold the period's settings from
that clock on, and a later change of the entry does not reach the period.

.. list-table::
   :header-rows: 1

   * - Field
     - Symbol
     - Width
     - Meaning
   * - ``BW_CFG_ZC_ROOT``
     - u
     - 12
     - root
   * - ``BW_CFG_ZC_NZC``
     - Nzc
     - 12
     - sequence length. 0 gives a zero reference for every bin.
   * - ``BW_CFG_ZC_K0``
     - k0
     - 12
     - first occupied bin
   * - ``BW_CFG_ZC_LEN``
     - L
     - 13
     - number of occupied bins
   * - ``BW_CFG_ZC_SHIFT``
     - s
     - 12
     - cyclic shift of the sequence
   * - ``BW_CFG_ZC_RECIP``
     - R
     - 32
     - reciprocal ``floor(2^25 / Nzc)`` from bw_zc_recip
   * - ``BW_CFG_ZC_AMP``
     - A
     - 16
     - amplitude, unsigned, gain A / 65536

Bins outside a frame use the parameters of the last ``sop``, and bins before
the first ``sop`` after reset use Nzc = 0.

Early sideband
~~~~~~~~~~~~~~

The reference takes longer to evaluate than the multiply, so it is computed
ahead of the beams from an early copy of the stream's sideband on ``lead_*``.
``lead_valid``, ``lead_sop``, ``lead_tag`` and ``lead_index`` in clock t must
equal ``s_valid``, ``s_sop``, ``s_tag`` and ``s_index`` in clock t + LEAD,
except where a reset between the two clocks removes the bin from ``s_*``. The
reference of a bin is formed from its ``lead_*`` clock and meets the beam in
the clock after the beam enters, so no beam is delayed. LEAD must be 26 or
more, and a longer lead holds the finished reference for LEAD - 26 clocks.

In bw_top the early sideband is taken at the excision input, which leads the
beams by the latencies of bw_excise and bw_beam (23 + 7 = 30 clocks). Every
group of four slots reads its own registered copy of the reference.

Sequence index and phase
~~~~~~~~~~~~~~~~~~~~~~~~

For bin ``k`` (``s_index``), with all arithmetic on non-negative integers:

.. code-block:: text

   d  = (k - k0) mod N                 (12 bits, N = 2^cfg_log2n)
   occupied when d < L and Nzc != 0
   m  = (d + s) mod Nzc                (d + s < 2^13)
   p  = (u * (m * (m + 1) / 2)) mod Nzc

A bin that is not occupied is a guard bin and gets a zero reference. When
L > Nzc the sequence repeats cyclically across the occupied bins, and when
L >= N every bin is occupied. The phase of the reference is

.. code-block:: text

   theta = 2 * pi * p / Nzc

which equals the phase of ``conj(x_u(m))`` because ``m * (m + 1) / 2`` is an
integer.

Table address
~~~~~~~~~~~~~

The angle is rounded to the nearest step of a 4,096-step circle:

.. code-block:: text

   a = round(4096 * p / Nzc) mod 4096
     = ((floor(8192 * p / Nzc) + 1) >> 1) mod 4096

For odd Nzc no value lies halfway between two steps, so the rounding has no
ties. The quarter ``q = a[11:10]`` and the offset ``r = a[9:0]`` select the
table entries.

Sine and cosine table
~~~~~~~~~~~~~~~~~~~~~

The table holds a quarter circle, for r = 0 to 1,023:

.. code-block:: text

   C[r] = round(32767 * cos(2 * pi * r / 4096))
   S[r] = round(32767 * sin(2 * pi * r / 4096))

rounded to nearest. No entry lies within 10^-6 of a rounding tie, so any
double-precision evaluation gives the same table. It is a generated constant,
produced by the table generator in the scripts folder. The cosine ``c`` and
sine ``sn`` of the angle are

.. list-table::
   :header-rows: 1

   * - q
     - c
     - sn
   * - 0
     - C[r]
     - S[r]
   * - 1
     - -S[r]
     - C[r]
   * - 2
     - -C[r]
     - -S[r]
   * - 3
     - S[r]
     - -C[r]

Both lie in -32,767 to 32,767.

Reference
~~~~~~~~~

The amplitude scales the table value, rounding to nearest with halves rounded
up (arithmetic shift):

.. code-block:: text

   ref_I = (A * c  + 2^15) >> 16
   ref_Q = (A * sn + 2^15) >> 16

so the reference is ``(A / 65536) * exp(+j * theta)`` and each component lies
in -32,766 to 32,766. A guard bin has ``ref_I = ref_Q = 0``. The amplitude
gives a fine gain below 1 that complements the power-of-two beam shift.

Product
~~~~~~~

Every slot's beam bin ``(b_I, b_Q)`` is multiplied by the reference, and each
component is rounded and saturated to 16 bits:

.. code-block:: text

   z_re = b_I * ref_I - b_Q * ref_Q          (exact, 33 bits)
   z_im = b_I * ref_Q + b_Q * ref_I
   y    = (z + 2^14) >> 15                   (arithmetic shift)
   out  = min(max(y, -32768), 32767)

Slot ``s`` of ``m_data`` is ``{out_im, out_re}`` in bits ``32s + 31`` to
``32s``. ``m_data`` is undefined in clocks where ``m_valid`` is low.

Saturation flag
~~~~~~~~~~~~~~~

A period's flag is set if any component of any slot of any bin of its frame
was clipped. bw_zc posts it on ``flag_valid``, ``flag_tag`` and
``flag_saturation`` as a one-clock pulse in the clock in which ``m_*`` first
shows an item after the frame (the next ``sop`` or ``m_valid`` low), once for
every ``sop`` that leaves the unit, full or short.

Exact evaluation
~~~~~~~~~~~~~~~~

The reductions use Barrett's method with the period's reciprocal
``R = floor(2^25 / Nzc)`` (26 bits), and they are exact for every Nzc from 1
to 4,095. For a dividend ``x < 2^25``:

.. code-block:: text

   q_est = floor(x * R / 2^25)            q_est is q or q - 1
   r_est = (x - q_est * Nzc) mod 2^13     0 <= r_est < 2 * Nzc
   r     = r_est - Nzc if r_est >= Nzc, else r_est
   q     = q_est + 1   if r_est >= Nzc, else q_est

Only the low 13 bits of ``q_est * Nzc`` are formed, because ``r_est`` is below
2 x 4,095. A verification model may use plain integer division instead.

.. list-table:: Reductions for one bin
   :header-rows: 1

   * - Step
     - Dividend
     - Width
     - Result
   * - sequence index
     - d + s
     - 13
     - m, the remainder
   * - triangle
     - m * (m + 1) / 2
     - 23
     - the remainder t
   * - phase
     - u * t
     - 24
     - p, the remainder
   * - table address
     - 8192 * p
     - 25
     - floor(8192 p / Nzc), the quotient

Reciprocal
~~~~~~~~~~

bw_zc_recip computes the reciprocal when the host writes the prime length.
bw_csr instantiates it and copies its result into ``BW_CFG_ZC_RECIP`` of each
period's entry with the other ZC settings. It divides 2^25 by ``nzc`` with a
restoring shift-subtract division, one quotient bit per clock, most
significant bit first.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1
     - clock and synchronous reset
   * - ``start``
     - in
     - 1
     - samples ``nzc`` and starts a division. A start while busy restarts it.
   * - ``nzc``
     - in
     - 12
     - divisor
   * - ``busy``
     - out
     - 1
     - high from the clock after ``start`` for 26 clocks
   * - ``recip``
     - out
     - 32
     - ``floor(2^25 / nzc)``, updated in the clock in which ``busy`` falls

For ``nzc`` = 0 the result is 0x03FF_FFFF. ``recip`` is zero after reset and
keeps its last result while a new division runs.

Latency
~~~~~~~

``m_valid``, ``m_sop``, ``m_tag``, ``m_index`` and ``m_data`` in clock t + 4
describe the bin that was on ``s_*`` in clock t, for full and short frames
alike. From the clock after ``rst`` is first high until reset ends,
``m_valid`` and ``flag_valid`` are low. After reset the held parameters are
zero.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cfg_log2n``
     - in
     - 4
     - log2 N
   * - ``table_cfg``
     - in
     - by tag
     - period settings
   * - ``lead_valid``, ``lead_sop``, ``lead_tag``, ``lead_index``
     - in
     - 1, 1, 3, 12
     - sideband of the stream, LEAD clocks ahead of ``s_*``
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``, ``s_data``
     - in
     - 1, 1, 3, 12, 32 x SLOTS
     - beams, ``s_index`` is the natural bin number k
   * - ``m_valid``, ``m_sop``, ``m_tag``, ``m_index``, ``m_data``
     - out
     - 1, 1, 3, 12, 32 x SLOTS
     - beams times the reference
   * - ``flag_valid``, ``flag_tag``, ``flag_saturation``
     - out
     - 1, 3, 1
     - saturation post for the period table

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``SLOTS``
     - 16
     - beams per bin
   * - ``LOG2N_MAX``
     - 12
     - log2 of the largest N
   * - ``LEAD``
     - 26
     - clocks by which ``lead_*`` leads ``s_*``, 26 or more
