Covariance estimation and adaptive nulling
------------------------------------------

Excision removes interferers that occupy a few bins. A wideband interferer
from one direction, such as another transmitter in the band, fills every bin
and leaks into every beam through the sidelobes. The block can remove it in
space. bw_cov estimates the spatial covariance of the element bins in each of
the eight subbands, and bw_null replaces every codebook weight vector with the
minimum-variance distortionless (MVDR) vector computed from that estimate.
The adapted vector keeps the response of the quiescent beam in its own
direction and places nulls on strong sources that the quiescent beam does not
contain.

bw_cov takes the element bins between bw_excise and bw_beam, so excised bins
are already zero. bw_null solves a whole round of estimates at once and writes
the adapted weights of all 64 directions into one of two set banks in bw_beam.
A period uses either its quiescent weights from the codebook or the applied
set. Every block of estimates is also written to host memory as a covariance
record on record channel 4.

With ``COV_CTRL`` and ``COV_QUIET`` zero, which is their reset state, bw_cov
trains nothing and writes no record, bw_null solves nothing, every period uses
its quiescent weights, and the rest of the block behaves exactly as without
the feature.

Training periods
~~~~~~~~~~~~~~~~

A period trains when its entry has ``BW_CFG_COV_EST`` set and either
``BW_CFG_COV_MODE`` is 0 (every period trains) or ``BW_CFG_COV_QUIET`` is set
(only quiet periods train). Mode 0 suits interferers that are far stronger
per element than the sounding signal, which lies below the noise until
correlation. A strong path between two codebook directions is then partly
cancelled in its own beams, because the estimate contains it. Loading limits
that loss. Mode 1 avoids it. You set ``COV_QUIET`` for the periods in which
your transmitter is silent, so the estimate holds interference and noise
alone.

A quiet period is a period whose ``BW_CFG_COV_QUIET`` bit is set, whatever the
other covariance settings. It is invalid (see Periods and validity), so it is
kept out of the profile, detection, coherent averaging and snapshots, and it
is counted in ``INVALID`` and in ``COV_QUIET_PERIODS``.

Each training period trains one subband. bw_cov counts the training periods
that reach it since the last abort, starting at 0, and period number ``c`` of
that count trains subband ``c mod 8``. A period that trains subband ``b``
uses the bins ``k`` with ``k >> (log2(N) - 3) = b``, which are N/8 bins. In
arrival order these are the bins whose position has ``bitrev3(b)`` in its low
three bits, so one bin in eight belongs to the trained subband. Guard bins
and excised bins are used like any other bin.

For the trained bins the period sum of every element pair ``i <= j`` is
exact:

.. code-block:: text

   S_ij = sum over the trained bins of x_i * conj(x_j)
   Re S_ij = sum ( x_i.I * x_j.I + x_i.Q * x_j.Q )
   Im S_ij = sum ( x_i.Q * x_j.I - x_i.I * x_j.Q )

``x_e`` is the 16-bit bin of lane ``e`` on the ``exc`` stream. A lane that is
masked in the period, and every element at or above ``LANES``, is taken as
zero. There are 136 pairs, numbered row by row:

.. code-block:: text

   n(i, j) = 16 * i - i * (i - 1) / 2 + (j - i)        (0 <= i <= j <= 15)

Clean data
~~~~~~~~~~

A training period's sums are added to its subband's block only if its element
data was clean. bw_cov decides at the period's end, which is the clock in
which its last bin is on the ``exc`` stream, from ``table_element_fault`` of
its entry. That flag is set when the period was marked by a slip, cut short,
cancelled or cut by a disable, when a lane that is unmasked in the period had
a dropout, a saturated code or an FFT overflow, or when every lane is masked.
Every one of these is final at the period's bw_fft post, which comes before
its last bin leaves bw_excise. A beam or reference saturation, which makes
the period invalid later, leaves the element bins untouched and does not stop
training. A period that is not clean still counts as a training period for
the subband order.

Blocks and rounds
~~~~~~~~~~~~~~~~~

A block is 2^m clean training periods of one subband. m (0 to 7) is latched
from ``BW_CFG_COV_M`` of the block's first period, so a commit of a new m
reaches only blocks that start after it. A round is one block of every
subband. The subband's block is in one of three states.

.. list-table:: Block states
   :header-rows: 1

   * - State
     - Meaning
     - Left when
   * - empty
     - no clean period of the subband has been added in this round
     - a clean training period of the subband is added (open)
   * - open
     - holds n clean periods, 1 <= n < 2^m, and the latched m
     - the 2^m-th period is added (complete), or an abort (empty)
   * - complete
     - the block is complete and its estimate is in the round
     - the round ends (empty)

A training period of a subband whose block is complete adds nothing. The
first period added to an empty block starts it (``COV_STARTED`` rises). The
period that makes it complete raises ``COV_BLOCKS`` and sends the block's
covariance record to bw_dma. ``COV_TRAINED`` counts the periods added to a
block.

When the eighth block of a round completes, the round is complete, and all
eight blocks are empty for the next period. The round is then handed to
bw_null or dropped (see Solving a round). Every block completion, and the
round's handover or drop, happens in clock E + 384, where E is the period's
end at bw_cov (``BW_COV_DONE_DELAY`` in the shared definitions). The
covariance record's 35 beats follow on consecutive clocks from then.

Normalization
~~~~~~~~~~~~~

The block sum ``B_ij`` of each pair is the exact sum of its periods' sums. A
component fits in 49 bits. When the block completes, it is scaled by a power
of two. With D the largest diagonal sum ``Re B_ii`` of the block, the exponent
is

.. code-block:: text

   e = 0                       if D < 2^30
   e = bitlength(D) - 30       otherwise            (0 to 18)

and every component becomes

.. code-block:: text

   v = B                       if e = 0
   v = (B + 2^(e-1)) >> e      otherwise (arithmetic shift)

Because no component of a covariance sum exceeds D in magnitude, every ``v``
lies within -2^30 to 2^30. The estimate of subband b in a round is its block's
136 values ``v`` and its exponent ``e``. The estimate that they stand for is
``v * 2^e / (2^m * N/8)`` per bin and period, and you use the same formula on
the record.

Aborts
~~~~~~

An abort empties every open block, discards the blocks of the round that is
being built, including the complete ones, and restarts the subband order at
0. ``COV_ABORTED`` rises by one for each open block. A round that was already
handed to bw_null is not touched. A block that the previous period completes
is completed before an abort of the next period acts, and its record is
written.

bw_cov aborts at the start of every period whose ``table_cov_abort`` is set,
before the period's own sums. bw_framer sets that flag when:

* the period opens with a lock or a slip (a slip, a relock after a cancel or a
  full table, and the first period after the block is enabled again),
* its ``BW_CFG_COV_EST`` or ``BW_CFG_COV_MODE`` differs from that of the
  period opened before it, which covers a commit of the estimator's settings
  and turning estimation off,
* its lane mask differs from the lane mask of the period opened before it.

The values of the period before the first one after reset are zero. A commit
of m, L, hold or nulling enable does not abort.

Counts
~~~~~~

Once the block is idle, every block that was started is complete, aborted or
open:

.. code-block:: text

   COV_STARTED = COV_BLOCKS + COV_ABORTED + COV_STATUS.OPEN

Every completed block offers exactly one record to channel 4, which writes it
or drops it and counts it in that ring's ``RING_DROPS``. Channel 4 also counts
as a drop every admitted record that it will not write with OKAY, as
channel 3 does, so once no record is in flight

.. code-block:: text

   COV_BLOCKS = COV_WRITTEN + RING_DROPS (channel 4)

Every round that completes is either handed over or dropped, so once the
counter has taken the last drop

.. code-block:: text

   rounds = handovers + COV_ROUNDS_DROPPED

where rounds counts the rounds completed since reset and handovers the
clocks since reset in which ``round_valid`` is high.

Solving a round
~~~~~~~~~~~~~~~

The estimate memory holds two rounds. bw_cov builds a round in one half
while bw_null may solve the round in the other. bw_null reports on its
registered output ``round_ready`` whether a round handed over in that clock
would be solved. It is low after nulling has been disabled in the applied
``COV_CTRL``, while a set waits (see Sets), while the solver still works on
the previous round and in the two clocks after it finishes, in the clocks
that Nulling solver, Round offer gives.

In the clock in which a round completes, bw_cov looks at ``round_ready``:

* High: the round is handed over (``round_valid``), and the next round is
  built in the other half.
* Low: the round is dropped. It is not handed over, no set comes of it, and
  ``COV_ROUNDS_DROPPED`` rises by one. The next round is built in the same
  half, over the dropped one.

Either way the next round starts at once, and the records of the dropped
round's blocks are written as usual. Because the half that was handed over
last is never written until another round has been handed over, a round
that is being built never overwrites the round that is being solved.

A set waits only until the next period opens, so a round meets a waiting
set only after the periods have stopped, for example when the block is
disabled or the triggers cease. A round meets a busy solver only when a
solve takes longer than a round, which can happen at N = 1,024 with m = 0
when the period loads take more than a quarter of the codebook port (see
Nulling solver).

The round is solved against the codebook bank that the applied
``BEAM_BANK`` selects at the handover (the set's host bank) and against the
lane mask of the round's training periods (the set's mask). L is taken from
the applied ``COV_CTRL.LOAD`` at the handover.

For subband s and direction d, with ``w`` the quiescent weights of direction d
and subband s in the host bank, masked elements set to zero, and ``R`` the
estimate of subband s:

.. code-block:: text

   C   = conj(R)
   C_L = C + delta * I,   delta = (trace(C) / 16) * 2^-L
   u   = C_L^-1 * w
   w'  = u * (w^H w) / (w^H u)

The conjugate is needed because bw_beam sums ``w_e x_e`` without conjugating
the weight, so the output power of a beam is ``w^H conj(R) w``. Then
``w'^H w = w^H w``, and where ``C_L`` is a multiple of the identity, ``w'``
equals ``w``. Nulling solver gives every width and rounding of this
computation, bit for bit. A subband whose factorization meets a pivot that is
zero or negative is written as a copy of its quiescent weights, with masked
elements zero, and counts as one fallback. A weight whose I or Q is limited
to 16 bits counts as one saturated weight. The clamps in the solver's
scaling and the directions whose ``w^H u`` is not positive, which keep their
quiescent weights, are counted as Nulling solver defines them. bw_csr adds a
set's fallbacks to ``COV_FALLBACK``, its saturated weights to
``COV_SATURATED``, its clamps to ``COV_CLAMPED`` and its non-positive
directions to ``COV_NONPOSITIVE`` in the clock in which bw_null reports the
set complete, and sets ``IRQ_STATUS.FALLBACK`` in that clock if the set had a
fallback. This holds whether the set is then kept or discarded at once. A
solve that is abandoned counts nothing.

An adapted weight keeps the quiescent beam's gain in its own direction, but
its elements can grow well past the quiescent ones. With a codebook at full
scale, a weight that moves only slightly from its quiescent value can
saturate. Keep the codebook 6 dB below full scale when you use nulling, and
expect saturated weights mainly in directions whose main lobe holds an
interferer.

bw_null reads each codebook word of the host bank once per round, through
bw_beam's load port in the clocks that the period loads leave free, and it
writes the set into the set bank that holds no applied set. A set completes
when its last weight has been written, and bw_null reports it exactly
7,000 clocks after the handover (``BW_NULL_SOLVE_CLOCKS``), or in the clock
after its last write if that is later. A fixed report time makes the first
period that uses a set independent of the load traffic.

Sets
~~~~

A set is the adapted weights of all 64 directions, 16 elements and 8
subbands from one round. Each set gets a number when it completes: 1 for the
first set after reset, then one more than the previous set's number, with 255
followed by 1. Number 0 stands for the quiescent weights.

A completed set is discarded at once, and counted in ``COV_SETS_DISCARDED``,
if in the clock of its completion the applied ``COV_CTRL.HOLD`` is set,
nulling is disabled in the applied ``COV_CTRL``, the applied ``BEAM_BANK``
differs from the set's host bank, or the lane mask of the last posted period
differs from the set's mask. Otherwise it waits. The first period that opens
in a later clock applies it: it becomes the applied set, the set that was
applied before is released, ``COV_SET`` shows its number, ``COV_SETS_APPLIED``
rises and ``IRQ_STATUS.SET_APPLIED`` is set.

Each period takes the set that is applied when it opens. It uses that set if
its ``BW_CFG_COV_NULL`` is set, its ``BW_CFG_BEAM_BANK`` is the set's host
bank, its lane mask is the set's mask, and the set is applied in the clock in
which the decision is written and not discarded in that clock. Otherwise, or when no set is
applied, it uses its quiescent weights. bw_framer writes the decision into the
entry (``table_set``, the set number or 0) at the end of clock t+1 for a
period opened in clock t when the period has no set to use, its nulling bit
is clear or its bank differs from the set's host bank, and otherwise at the
end of the clock in which bw_ingress posts the period's lane mask. Every period that uses a set raises ``COV_ADAPTED``. Path
records, snapshots and the period's entry carry its set number.

The applied set, a waiting set and the set being solved are discarded when
the weights that they were adapted from, or the array they were adapted for,
may have changed:

.. list-table:: Discards
   :header-rows: 1

   * - Event
     - Acts in
   * - a commit that changes ``BEAM_BANK`` (a bank swap)
     - the clock after the commit applies
   * - a commit that clears nulling enable
     - the clock after the commit applies
   * - a lane mask post that differs from the previous post, or from the
       applied set's mask
     - the clock of the post

A discard that acts in clock x leaves no applied or waiting set from clock
x+1, and bw_framer pulses ``set_discard`` to bw_null in clock x+1. An opening
in clock x takes no set.

bw_ingress posts the lane mask of every period that opens, so every period
gets its decision, including a period that is cut short.

A discarded waiting set is counted in ``COV_SETS_DISCARDED``. A discarded
applied set is released, and ``COV_SET`` reads 0. bw_null abandons the set
that it is solving, reads no codebook word after the clock of the
``set_discard`` pulse, and takes the next round. A pulse in the clock in
which the set would complete abandons it as well, so ``set_done`` stays low
and the set is neither completed nor counted. A lane mask post that
differs from the applied set's mask but not from the previous post discards
only the applied set. The periods then use their quiescent weights until
the next round has been solved. Note that the set of a period that opened
with the swapping commit is already decided as quiescent, because the discard
follows in the next clock and the period's bank differs from the set's.

Once no set waits:

.. code-block:: text

   COV_SETS = COV_SETS_APPLIED + COV_SETS_DISCARDED + COV_STATUS.WAITING

Hold
~~~~

With ``COV_CTRL.HOLD`` set, estimation, records and solving go on, but every
set that completes is discarded, so the applied set stays in place. Use hold
while coherent averaging runs, or choose an m that leaves the sets in place
for many coherent blocks.

Weights and coherent averaging
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A coherent average over a change of weights would mix two beam patterns.
bw_framer therefore also sets ``table_break`` of a period whose set number
differs from that of the period opened before it, when it writes the
decision. bw_coherent aborts its blocks at that period as at a commit (see
Coherent averaging, Aborts). Coherent records carry no set number, because
their header has no free bit. Every observation of a coherent block used the
weights of the block's first period. A period that follows one that produced no
window always opens with a lock or a slip and has the break anyway, so the
rule is the same as a comparison with the previous window start.

Reading the applied set
~~~~~~~~~~~~~~~~~~~~~~~

With ``HOST_BANK.ADAPTED`` set, a read through the codebook window returns
the weight of the applied set at the same word address
``{direction, element, subband}``, in the packing of the codebook. A subband
that fell back reads as its quiescent copy. A read gets SLVERR from bw_beam
when no set is applied in the clock of its accept. Every write with
``HOST_BANK.ADAPTED`` set gets SLVERR from bw_csr and changes nothing. To
read a set consistently, read ``COV_SET`` before and after the weights and
compare.

When requests meet
~~~~~~~~~~~~~~~~~~

Set completion against a period opening
   A set that completes in the clock of an opening is applied at the next
   opening.

Set completion against a discard
   A set that completes in the clock of a discard event is discarded and
   counted.

Abort against a completing block
   The previous period's completions stand (see Aborts).

Round completion against a busy solver
   The round is dropped and counted, and the next round is built in its
   half. The round that the solver works on is not touched.

Swap against a solve
   The solve is abandoned, so a weight that the host writes into the old bank
   after the swap never reaches a set, even if the solver reads it before
   the ``set_discard`` pulse.

Host read against a set change
   The read returns the weight of the set that is applied in the clock of
   its accept.

Reset
~~~~~

A reset empties every block and both rounds, abandons a solve, discards every
set and sets the next set number to 1. ``COV_SET`` reads 0 and every
covariance counter reads 0. The set banks keep their contents, but no period
uses them until a new set completes. In the first clock after reset no set is
applied, every period that opens uses its quiescent weights, an access is
accepted normally, and a window read with ``HOST_BANK.ADAPTED`` set gets
SLVERR.

.. list-table:: Ports in the first clock after reset
   :header-rows: 1

   * - Port
     - Clock after reset
   * - AXI4-Lite slave
     - accepts an access, which sees the reset values
   * - covariance record stream into bw_dma
     - no beat, because no block is open
   * - round handover, set completion, set writes
     - low, because nothing is built or solved
   * - solver codebook reads
     - low until the first round after reset is handed over
   * - period table set fields
     - 0 for every entry
