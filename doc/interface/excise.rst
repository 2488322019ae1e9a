Narrowband excision
-------------------

bw_excise zeroes the bins that hold a narrowband interferer. For every bin it
forms the array bin power over the lanes that are unmasked in the period, and
compares it with the mean power of its neighbours in arrival order. A bin
whose power exceeds a set ratio times that mean is a candidate, and at most 16
candidates per period are zeroed on every lane. The unit takes one bin per
lane on every clock, delays the stream by a fixed latency and never stalls.

Bins arrive in bit-reversed order, and ``s_index`` carries the natural bin
number k. The position of a bin is its place in arrival order within its
frame, counted from 0 at ``s_sop``. Neighbours in arrival order lie across the
whole band, so the mean is a wideband reference that the tone's own leakage
can't raise.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``, ``s_data``
     - in
     - 1, 1, 3, 12, 32 x LANES
     - Bins from bw_fft.
   * - ``m_valid``, ``m_sop``, ``m_tag``, ``m_index``, ``m_data``
     - out
     - 1, 1, 3, 12, 32 x LANES
     - Bins to bw_beam.
   * - ``cfg_log2n``
     - in
     - 4
     - L, with N = 2^L.
   * - ``table_cfg``, ``table_mask``
     - in
     - 8 x 242, 8 x LANES
     - Period configuration and lane mask of every period table entry.
   * - ``tone_hint_valid``, ``tone_hint_bin``, ``tone_hint_tag``
     - out
     - 1, 12, 3
     - Strongest zeroed bin of a period and the period's tag, to bw_ingress.
   * - ``stat_valid``, ``stat_zeroed``, ``stat_over``
     - out
     - 1, 5, 12
     - Counts of a period, to bw_csr.

Latency and frames
~~~~~~~~~~~~~~~~~~

The output stream is the input stream delayed by exactly 23 clocks, with the
data of zeroed bins replaced by zero on every lane. ``m_data`` is zero while
``m_valid`` is low. A frame is complete when the bin at position N-1 passes.
A frame that is cut short (by a new ``s_sop`` or by ``s_valid`` falling)
passes with the same latency and is zeroed by the same rules, but it posts no
counts, sends no hint and leaves the prior list (below) unchanged. The
budget and the counts restart at every ``s_sop``, so the unit can't lock up.

Bin power
~~~~~~~~~

The lane mask of a period is read from ``table_mask`` by ``s_tag`` in the
clock of its ``s_sop``, when its first bin leaves bw_fft. A set bit means that
the lane is masked. For the bin at position j, with I and Q the 16-bit
components of lane l:

   P(j) = (sum over unmasked lanes of I^2 + Q^2) >> 8

P is 28 bits wide (26 bits in the 4-lane build). A clock with ``s_valid`` low
has P = 0. The look-ahead sum of a bin is the sum of the powers of the 8
stream positions after it, A(j) = P(j+1) + ... + P(j+8), and the look-back sum
is B(j) = P(j-8) + ... + P(j-1). Both count clocks, not bins, so in a cut
frame they include whatever the neighbouring clocks carry. The mean excludes
the bin itself:

.. list-table::
   :header-rows: 1

   * - Position
     - Mean M(j)
   * - j < 8
     - A(j) >> 3
   * - 8 <= j < N - 8
     - (A(j) + B(j)) >> 4
   * - j >= N - 8
     - B(j) >> 3

Candidates
~~~~~~~~~~

The ratio R is ``BW_CFG_EXCISE_RATIO`` of the period's configuration, an
unsigned 16-bit value in units of 1/256 (8 integer and 8 fraction bits, so
0x0400 is a ratio of 4, about 6 dB). A bin is a candidate when
``BW_CFG_EXCISE_EN`` is set and

   P(j) x 256 > R x M(j)

which is evaluated exactly on integers, with no divide. Both fields are read
by ``s_tag`` when the period's ``sop`` reaches the decision point, 15 clocks
after it arrives, and hold for the whole frame. With ``BW_CFG_EXCISE_EN``
clear there are no candidates, so the data pass unchanged.

Budget
~~~~~~

At most 16 bins are zeroed per frame. The prior list holds the natural bin
numbers of the 16 strongest candidates of the last complete frame (fewer if
it had fewer candidates). Its bins are served first, and the rest of the
budget goes to new candidates in arrival order. Because a prior bin can
arrive after many new candidates, budget is reserved for the prior bins that
are still to come.

At ``sop`` the count of zeroed bins Z is 0 and the reserve V is the length of
the prior list. Every bin is then decided in arrival order:

.. list-table::
   :header-rows: 1

   * - Bin
     - Candidate
     - Action
   * - in the prior list
     - yes
     - zeroed, Z += 1, V -= 1
   * - in the prior list
     - no
     - passed, V -= 1
   * - not in the prior list
     - yes, Z + V < 16
     - zeroed, Z += 1
   * - not in the prior list
     - yes, Z + V = 16
     - passed, counted over the budget
   * - not in the prior list
     - no
     - passed

Z + V never exceeds 16, so a prior bin that is a candidate again is always
zeroed. The unit also holds if a bin number repeats within a frame, which the
block never sends: V never falls below 0, and a prior bin is zeroed only while
Z is below 16. A prior bin that is no longer a candidate frees its reserve only when
it passes, so a new candidate that arrives earlier can be counted over the
budget although the frame ends with fewer than 16 zeroed bins.

The strongest candidates of a frame are ranked by P, zeroed or not, and an
equal P ranks the earlier bin higher. When the frame completes, its 16
strongest become the prior list of the next frame.

Counts and hint
~~~~~~~~~~~~~~~

For every complete frame, ``stat_valid`` is high for one clock, 23 clocks after
the bin at position N-1 arrives (when that bin leaves), with ``stat_zeroed`` =
Z (0 to 16) and ``stat_over`` = the number of candidates counted over the
budget. If Z > 0, ``tone_hint_valid`` is high in the same clock, with
``tone_hint_bin`` the bin with the largest P among the zeroed bins (the
earliest of equal ones) and ``tone_hint_tag`` the frame's tag.
