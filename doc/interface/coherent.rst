Coherent averaging
------------------

bw_coherent averages the complex delay window of each direction over K = 2^k
observations and writes every average to host memory as a coherent record on
record channel 3. The power profile of bw_pdap adds noise power with every
period. A coherent average adds the impulse responses themselves, so the
path-to-noise ratio grows by K, up to 24 dB at K = 256. Before a window is
added it is de-rotated by the phase of a carrier-offset tracker, because a
small offset between the transmitter's and the receiver's references turns the
whole response by the same angle from one period to the next.

bw_coherent takes the ``win`` stream of bw_ifft beside bw_detect and bw_dma.
It never holds the stream, never posts to the period table and sends no
release, because it reads a period's entry only at the window's first bin,
and the entry stays allocated until every release of the period has arrived.
With ``COH_CTRL.ENABLE`` clear and ``COH_CTRL.MODE`` off, which is the reset
state, it writes nothing and the rest of the block behaves exactly as without
it.

Observations and blocks
~~~~~~~~~~~~~~~~~~~~~~~

A window start is the clock in which a window's first bin (``sop``, index 0)
arrives from bw_ifft. Every period whose window starts is seen, whatever its
class. At the window start bw_coherent reads from the period's entry the
coherent settings (``BW_CFG_COH_*``), the sweep entries, the lane mask,
``table_invalid``, ``table_break``, the period number and the timestamp.

An observation is the window of one slot ``s`` in a period whose coherent
enable bit is set, whose ``table_invalid`` is low at the window start (a valid
or paused period) and whose sweep entry enables the slot. It belongs to
direction ``d = 16 * hi + s``, with ``hi`` the slot's ``BW_SWEEP_DIR_HI``.
Bank ``s`` holds the four directions that slot ``s`` can run. The 1,024 bins
of an observation arrive on consecutive clocks in order, which bw_ifft
guarantees for every valid period.

Each direction is in one of three states.

.. list-table:: Direction states
   :header-rows: 1

   * - State
     - Meaning
     - Left when
   * - empty
     - holds no block (after reset, after its record was handed over)
     - an observation arrives, which starts a block
   * - accumulating
     - holds a block of ``n`` observations, 1 <= n < 2^k, with its latched k
     - the block's 2^k-th observation has been added (ready), or an abort
       (empty)
   * - ready
     - holds a complete block that waits for its record
     - the record's last beat has been accepted by bw_dma (empty)

At the window start, for every observation in slot order:

* A ready direction skips the observation. Nothing is added and
  ``COH_SKIPPED`` rises by one.
* An empty direction starts a block. It latches ``k = min(COH_CTRL.K_LOG2,
  8)`` from the period's entry, the period number and the timestamp, and
  ``COH_BLOCKS`` rises by one. The observation is then added as below.
* An accumulating direction adds the observation.

An added observation raises ``COH_OBSERVED`` and the direction's count by one
at its window start. If the count reaches 2^k with the block's latched k, the
direction is ready for every later window start, and the period number, the
timestamp, the tracker frequency and the lock state of this last
observation's window start are kept for the header. Its record can start once
the observation's last bin has been written. A commit of a new k never
changes the k of a block that has already started. A direction whose record's
last beat is accepted in clock t is empty for every window start from clock
t + 1 on.

Periods that are invalid, periods with the coherent enable bit clear, and
slots that the sweep entry disables add nothing and skip nothing. A block
simply waits for its next observation.

Accumulation
~~~~~~~~~~~~

Every bin ``x = (x_I, x_Q)`` of an added observation is de-rotated by the
phasor of its period (see Tracker) and added to the direction's accumulator.
With ``c`` and ``sn`` the cosine and sine of the period's phase index, both
products exact:

.. code-block:: text

   r_I = (x_I * c  + x_Q * sn + 2^14) >> 15      (arithmetic shift)
   r_Q = (x_Q * c  - x_I * sn + 2^14) >> 15

``r_I`` and ``r_Q`` lie in -46,342 to 46,342 and are kept as 17-bit values.
The accumulator ``v`` of the bin holds 25-bit two's-complement I and Q:

.. code-block:: text

   v = r          for the first observation of a block
   v = v + r      for every later observation

256 observations of the largest rotated value stay below 2^24, so an
accumulator never overflows. Accumulators are not cleared. The first
observation of a block writes its values over the old sums.

Records
~~~~~~~

A drain engine sends one coherent record for every ready direction to record
channel 3. Each record is a header beat and 128 body beats (see Record
formats). The body carries the block's average, rounded half up and saturated
at the latched k:

.. code-block:: text

   y   = (v + 2^(k-1)) >> k      for k >= 1 (arithmetic shift)
   y   = v                       for k = 0
   out = min(max(y, -32768), 32767)

for I and Q separately. The header counts the bins in which I, Q or both were
limited. The accumulators keep their sums after the drain, because the next
block's first observation compares with them (see Phase detector).

When several directions are ready and their last observations have been
written, the engine takes them in round-robin order of direction number,
starting after the direction whose record it sent last
(after direction 63 it goes on with 0, and after reset it starts with 0). A
record is started only when the previous one has been handed over. The engine
waits for ``m_coh_ready`` and never drops a beat. bw_dma decides whether the
record is written or dropped (see Record writer), and the direction becomes
empty in the clock after its last beat is accepted, in either case.

The record of a direction starts at most 16 clocks after the last bin of its
block's last observation arrives, when no other record is in progress. The engine reads the bank in the
clocks that the accumulation leaves free. While no observation is being added
to the bank of the direction in progress, it moves one beat per clock with
``m_coh_ready`` high, and while one is being added it moves at least three
beats in every four clocks.

Aborts
~~~~~~

A block is aborted when the response that it averages may have changed or its
time base is lost. At a window start whose period carries a break, or whose
lane mask differs from the lane mask of the previous window start, every
accumulating direction is aborted before the period's observations are
decided. An aborted direction becomes empty, its observations are discarded,
and ``COH_ABORTED`` rises by one for each aborted block. The abort also clears
the reference bit and the reference entries of every direction (see Phase
detector). Ready directions
keep their blocks and are drained as usual.

bw_framer sets ``table_break`` of a period that opens with a lock or a slip,
and of a period in whose opening a commit applies that changes a break
setting (see below). This covers every abort rule:

* a commit that changes a break setting, which carries its period's new
  settings,
* a slip, which opens its period with a slip,
* a disable, after which the first trigger with the block enabled again locks
  or slips, so the first period after it carries the break,
* a change of the lane mask, which is compared at the window start,
* a change of the period's weights, for which bw_framer also sets
  ``table_break`` (see Covariance estimation and adaptive nulling, Weights and
  coherent averaging).

The lane mask of the previous window start is 0 after reset.

A commit changes a break setting when the applied value of one of the
registers below, compared bit by bit in its fields, differs after the commit
from the value before it. A ``WIN_START`` that the window rule refuses keeps
its value and changes nothing.

.. list-table:: Break settings
   :header-rows: 1

   * - Registers
     - What they change
   * - ``FFT_SCALE``
     - the scaling of every element bin
   * - ``EXCISE_CTRL``, ``EXCISE_RATIO``
     - the bins that are zeroed
   * - ``BEAM_BANK``, ``BEAM_SHIFT``
     - the quiescent weights and the beam scaling
   * - ``SCHED_LEN``, ``SCHED_STEP_LO``, ``SCHED_STEP_HI``
     - the periods that observe each direction
   * - ``ZC_ROOT``, ``ZC_PRIME``, ``ZC_K0``, ``ZC_LEN``, ``ZC_SHIFT``,
       ``ZC_AMP``
     - the reference
   * - ``WIN_START``
     - the delay window
   * - ``COH_CTRL``, ``COH_SEED``
     - the block length, the enable and the de-rotation

A commit that changes none of them breaks no block. This covers
``TOLERANCE``, the ingress settings, ``DET_CTRL``, ``DET_THRESH``,
``SNAP_SEL``, ``EPOCH_LEN``, ``COH_LOOP``, ``COH_LOCK``, ``COH_GATE``,
``COH_LOOP_LOCKED``, ``COV_CTRL`` and ``COV_QUIET``. In particular you can
mark every fourth period quiet by committing ``COV_QUIET`` alone, and the
blocks keep running. A quiet period is invalid, so it adds nothing, and its
blocks wait for their next observation. Note that every commit starts the
sweep at step 0 (see Periods and validity, The period table), so with a
schedule of more than one step a commit that breaks nothing can still change
which period observes a direction next. Each observation is de-rotated by
its own period's phase, so the block stays coherent.

Tracker
~~~~~~~

One tracker serves the whole array. It holds the phase ``theta`` and the
frequency ``f``, both 32-bit fractions of a turn (2^32 is one turn, taken
modulo 2^32, ``f`` read as two's complement). The tracker advances at every
window start, including the window starts of invalid periods, with the mode,
seed and shifts of that period's entry.

.. list-table:: Tracker modes (``COH_CTRL.MODE``)
   :header-rows: 1

   * - Mode
     - Name
     - At every window start
   * - 0 (and 3)
     - off
     - ``theta = 0``, ``f`` unchanged
   * - 1
     - fixed
     - ``f = COH_SEED``, ``theta = theta + f``
   * - 2
     - tracking
     - as given below

In tracking mode, with ``e`` the phase error to be applied (see below) as a
16-bit signed fraction of a turn, ``E = e * 2^16`` as a 32-bit value, and
``>>`` an arithmetic shift:

.. code-block:: text

   first window start in tracking mode:   f = COH_SEED
                                          theta = theta + f
   with an error e to apply:              f = f + (E >> KI)
                                          theta = theta + f + (E >> KP)
   otherwise:                             theta = theta + f

The first window start in tracking mode is one whose period's mode is tracking
while the mode of the previous window start was not, or the first window start
after reset.

``KP`` and ``KI`` are the fields of ``COH_LOOP`` in the period's entry, or
those of ``COH_LOOP_LOCKED`` when that register's ``ENABLE`` is set in the
period's entry and the tracker is locked at the window start. The lock state
at a window start is the one that the errors final before that clock have
left (see Lock). For the window start of period p that covers the errors of
the windows up to p - 2 at N = 1,024 and up to p - 1 at N = 2,048 and 4,096.
A narrower pair once locked lowers the residual phase error of a weak path,
and the wider pair keeps the pull-in fast. With ``ENABLE`` clear, which is its
reset state, the locked pair is never used.

The error of the window of period p is applied at the window start two window
starts later (p + 2), because at N = 1,024 the next window follows without a
gap and the error is not ready in time. A window with no contribution to the
phase detector has no error, and the tracker coasts at p + 2. At a window
start whose period carries a break, every error that has not been applied yet,
including the one due at that window start, is discarded. Errors are applied
only at window starts in tracking mode.

The phase index of a window is ``a = ((theta + 2^19) >> 20) mod 4096``, with
``theta`` as the window start has left it. ``c`` and ``sn`` are the cosine and
sine of angle ``2 * pi * a / 4096`` from the sine and cosine table of the
Zadoff-Chu reference section (quarter ``a[11:10]``, offset ``a[9:0]``). Every
bin of every slot of the window is de-rotated by that phasor, whether or not
the period is added.

Phase detector
~~~~~~~~~~~~~~

Each direction has a reference bit. It is set when an observation has been
added to the direction and cleared by reset and by every abort. An added
observation of a direction whose reference bit is set at its window start
contributes to the phase detector. For such an observation, each bin's rotated
value ``r`` is compared with the accumulator ``w`` as it was before the add.
Within a block that is the running sum, and at a block's first observation it
is the previous block's final sum, which the drain left in place.

Let ``m`` be the number of observations in ``w``: the block's count before the
add for an accumulating direction, or 2^k with the previous block's k for an
empty one. With ``q = floor(log2(m))``:

.. code-block:: text

   a_I = r_I >> 1          a_Q = r_Q >> 1          (16-bit)
   b_I = w_I >> (q + 2)    b_Q = w_Q >> (q + 2)    (16-bit)
   P_I = a_I * b_I + a_Q * b_Q
   P_Q = a_Q * b_I - a_I * b_Q

Only bins whose reference holds signal contribute. The gate compares an
estimate ``g`` of the magnitude of ``b`` with the threshold ``G``, the
``THRESHOLD`` field of ``COH_GATE`` in the period's entry. With ``|b_I|`` and
``|b_Q|`` the absolute values as 17-bit unsigned numbers:

.. code-block:: text

   g = max(|b_I| + (|b_Q| >> 1), |b_Q| + (|b_I| >> 1))      (17-bit, at most 49,152)
   the bin passes when g >= G

``g`` is max + min / 2 with the half truncated, which is between 1.00 and 1.12
times the magnitude of ``b``. Because ``b`` is ``w`` shifted by ``q + 2``, the
reference of a path whose window value has magnitude ``A`` in every
observation has a magnitude of ``A`` times ``m / 2^(q+2)``, between ``A / 4``
and ``A / 2``, whatever the number of observations in ``w``. At a block's
first observation ``m`` is the previous block's 2^k, so the reference is
``A / 4``. The noise of a reference falls with ``m``: a window bin whose noise
has an rms magnitude of ``sigma`` gives a reference noise of about
``sigma / (4 sqrt(m))`` for ``m`` of a power of two. With ``G = 0`` every bin
passes and the detector is the one of earlier versions.

The sums ``S_I`` and ``S_Q`` of ``P`` over every passing bin of every
contributing observation of one window are exact (48-bit). A window has an
error when at least one bin of a contributing observation passes the gate,
even if the sums are zero. A window in which no bin passes has no error, and
the tracker coasts for it as for a window without a contribution. With the
long-term reference enabled, the passing bins are the bins compared with a
reference entry instead (see Long-term reference).

To choose ``G``, take the noise floor of the beam (``SLOT_FLOOR``, the mean
power of the window's tail bins, see Detection) as ``sigma^2``. For a path
10 dB above the window's noise, about ``0.6 sqrt(floor)`` is a starting
point. A noise bin then passes only when its reference holds a single
observation (a block's second) and the noise exceeds about 2.2 ``sigma``,
which is rare, while the path's reference of about 0.8 ``sigma`` passes in
most observations.

Long-term reference
~~~~~~~~~~~~~~~~~~~

The running sum restarts at every block, so a detector that compares with it
measures how the phase moved over the last few observations rather than the
phase itself. On a weak path that lets the tracker phase wander after lock.
The long-term reference keeps, for a few strong bins of each direction, an
average of the rotated values that outlives the blocks. It is enabled by
``COH_GATE.REF_ENABLE`` in the period's entry, which is clear after reset.

Each direction has four reference entries, numbered 0 to 3.

.. list-table:: Reference entry
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``V``
     - 1
     - the entry is in use
   * - ``J``
     - 10
     - window bin of the entry
   * - ``U_I``, ``U_Q``
     - 24 each
     - two's-complement reference value, in units of 2^-8 of ``a``
   * - ``n``
     - 3
     - updates since the entry was taken, saturating at 7

Reset and every abort clear ``V`` of every entry of every direction, at the
same window starts that clear the reference bits, whatever the class of the
period and its ``REF_ENABLE``. A commit that breaks the blocks (see Aborts)
therefore clears the entries too, because the response that they hold may
have changed with it. Nothing else clears an entry. Block ends, skips, a
change of k, windows of invalid periods and windows whose ``REF_ENABLE`` is
clear leave the entries as they are.

In a window whose entry has ``REF_ENABLE`` clear, the entries are neither read
nor changed, and the detector works as above. In a window with ``REF_ENABLE``
set, every contributing observation (an added observation of a direction whose
reference bit is set at its window start) takes its bins in index order, and
each bin ``j`` is handled by the first rule that applies, with the entries as
the bins before ``j`` have left them:

1. A bin with an entry of the direction that has ``V`` set and ``J = j`` is
   compared with that entry and always passes:

   .. code-block:: text

      b_I = U_I >> 8          b_Q = U_Q >> 8          (16-bit)
      P_I = a_I * b_I + a_Q * b_Q
      P_Q = a_Q * b_I - a_I * b_Q

   with ``a = r >> 1`` as above. The entry is then updated from the same bin,
   with ``L`` the field ``COH_GATE.REF_SHIFT`` of the period's entry:

   .. code-block:: text

      s = min(n + 1, L)
      D = a * 2^8 - U          (25-bit, for I and Q)
      U = U + (D >> s)         (arithmetic shift)
      n = min(n + 1, 7)

   If the gate estimate ``g`` of the updated ``(U_I >> 8, U_Q >> 8)`` is then
   below ``G``, the entry is freed (``V = 0``).

2. A bin without such an entry whose ``b = w >> (q + 2)`` passes the gate
   (``g >= G``) takes the lowest-numbered entry of the direction with ``V``
   clear, if there is one: ``V = 1``, ``J = j``, ``U = a * 2^8``, ``n = 0``.
   The bin does not pass in this observation.

3. Any other bin does not pass.

So the first update of an entry averages two observations, the next ones
weigh the newest observation by 1/4, 1/8 and so on down to 2^-L, and ``L = 0``
keeps only the latest observation. ``U`` stays in the range of ``a * 2^8``
and ``D`` in 25 bits. An entry is taken when ``b``, which lies between a
quarter and half of the path's window value ``A``, reaches ``G``, and freed
when its own value, about ``A / 2``, falls below ``G``, so a path that was
taken keeps its entry unless it loses half its level. A noise bin that passes
the gate by chance is usually freed at its first update.

The entries hold the phase of the de-rotated response, so the detector then
compares each window with an average over the last 2^L windows or so, across
block ends, and ``COH_ERROR`` is close to the tracker's phase error itself
rather than to its change. Set ``G`` as described above before you enable the
reference, because with ``G = 0`` every bin passes and the entries hold the
first four bins of the window. For a path 10 dB above the mean noise of one
period's window, ``REF_SHIFT = 3``, ``COH_LOOP`` of 2 and 4,
``COH_LOOP_LOCKED`` of 4 and 6, and a lock threshold of 4,551 (25 degrees)
with a count of 12 are a starting point.

The angle of ``S`` is found by a vectoring CORDIC in exact integer
arithmetic. The sums are first scaled by a power of two, up or down, so that
the larger component lies between 2^21 and 2^22 in magnitude, which keeps the
angle's precision when few bins pass:

.. code-block:: text

   n = smallest n >= -22 with both S_I >> n and S_Q >> n in -2^22 .. 2^22 - 1
   X = S_I >> n,  Y = S_Q >> n,  Z = 0      (for n < 0, a left shift by -n)
   if X < 0:  X = -X,  Y = -Y,  Z = 32768
   for i = 0 to 15:
       if Y >= 0:  X, Y, Z = X + (Y >> i), Y - (X >> i), Z + T[i]
       else:       X, Y, Z = X - (Y >> i), Y + (X >> i), Z - T[i]
   e = Z as a 16-bit signed value (modulo 2^16)

with ``T[i] = round(65536 * atan(2^-i) / (2 * pi))``: 8192, 4836, 2555, 1297,
651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0. ``X`` and ``Y`` need 26 bits.
Because the sums are 48 bits, ``n`` is at most 25. Sums whose components are
both in -2^21 .. 2^21 - 1 give another ``e`` than in earlier versions, which
used ``n = 0`` for them. The error ``e`` is the angle of ``S`` in units of
2^-16 turn. It is final at most 160 clocks after the window's last bin
arrives, and ``COH_ERROR`` shows it from then on.

Lock
~~~~

Lock is detected on the errors of windows in tracking mode. With ``T`` the
threshold and ``C`` the count of ``COH_LOCK`` (a count of 0 is taken as 1),
an error with ``|e| < T`` counts towards lock and any other error towards
loss, and each kind of error clears the other kind's run. The tracker is locked
after C errors in a row below the threshold, and unlocked after C errors in a
row at or above it. When the tracker goes from locked to unlocked,
``IRQ_STATUS.COH_UNLOCK`` is set. A window without an error changes nothing.
At every window start whose mode is not tracking, the tracker is unlocked,
both runs are cleared and no interrupt is raised. The lock state changes when
the error becomes final. An error that becomes final after a window start
whose mode is not tracking is ignored by the lock, so leaving tracking mode
never raises the interrupt through an error that is still in flight. At
N = 1,024 the error of a window always becomes final after the next window
start, and at N = 2,048 and 4,096 before it, because the gap between windows
is then N - 1,024 clocks.

Counters and invariants
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Counter
     - Rises by one for
   * - ``COH_BLOCKS``
     - every block started
   * - ``COH_OBSERVED``
     - every observation added
   * - ``COH_SKIPPED``
     - every observation skipped because its direction was ready
   * - ``COH_ABORTED``
     - every block aborted
   * - ``COH_WRITTEN``
     - every coherent record that the write pointer of channel 3 passes

The counters are 32 bits and wrap. Records that bw_dma drops, including those
lost to an error stop or to a restart of channel 3, are counted in
``RING_DROPS`` of channel 3. Two invariants hold at every clock in which no
window is being added and no record is in progress or in bw_dma:

.. code-block:: text

   observations = COH_OBSERVED + COH_SKIPPED
   COH_BLOCKS   = COH_WRITTEN + RING_DROPS(3) + COH_ABORTED + open

where observations counts the observations as defined above since reset, and
open is the number of directions that are accumulating or ready.

When requests meet
~~~~~~~~~~~~~~~~~~

An observation of a ready direction
   It is skipped and counted. The direction's next block starts at its first
   observation after the record has been handed over.

A break, a mask change and a block end in one period
   The abort is decided at the window start, before the observations. Blocks
   that became ready at the end of the previous window are kept, and the
   period's observations start new blocks.

A commit of k while blocks wait for their records
   Every ready block keeps the k latched at its first observation, which sets
   its shift and its header. The commit aborts only accumulating blocks.

An epoch drain and a block end together
   bw_dma serves the PDAP drain before coherent records, so the coherent
   records wait. Observations that meet a ready direction meanwhile are
   skipped and counted.

An error stop of channel 3
   The drain engine goes on handing records over, bw_dma drops them whole and
   counts them, so every ready direction becomes empty and nothing waits.

Reset
~~~~~

Reset empties every direction, clears every reference bit, every reference
entry and the lane mask of the previous window start, sets ``theta``, ``f``
and the last error to 0, unlocks the tracker, discards pending errors and
clears the counters.
``m_coh_valid`` is low from the first clock of reset, and a record that was
being handed over is cut, which bw_dma, reset with it, discards. The
accumulators are not cleared, and the empty states make them unused. The
first window start after reset sees the reset state.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1
     - clock and synchronous reset, active high
   * - ``table_cfg``, ``table_mask``, ``table_timestamp``, ``table_period``,
       ``table_invalid``, ``table_break``
     - in
     - per entry
     - period table, read at the window start
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``, ``s_data``
     - in
     - 1, 1, 3, 10, 32 x SLOTS
     - ``win`` stream of bw_ifft
   * - ``cfg_lock_threshold``, ``cfg_lock_count``
     - in
     - 16, 8
     - applied ``COH_LOCK`` fields
   * - ``m_coh_valid``, ``m_coh_ready``, ``m_coh_first``, ``m_coh_last``,
       ``m_coh_data``
     - out, in, out, out, out
     - 1, 1, 1, 1, 256
     - coherent records to bw_dma channel 3. A beat stays unchanged while
       ``m_coh_valid`` is high and ``m_coh_ready`` low
   * - ``tracker_phase``, ``tracker_frequency``, ``tracker_error``,
       ``tracker_locked``
     - out
     - 32, 32, 16, 1
     - ``theta`` and ``f`` after the latest window start, the latest final
       error and the lock state
   * - ``event_unlock``
     - out
     - 1
     - one-clock pulse when the tracker goes from locked to unlocked
   * - ``count_blocks``, ``count_observed``, ``count_skipped``,
       ``count_aborted``
     - out
     - 32 each
     - the counters above

The parameters are ``LANES`` and ``SLOTS``. ``tracker_phase`` and
``tracker_frequency`` take their new values at most 8 clocks after the window
start.
