Periods and validity
--------------------

The block works in periods of N samples, with N set by ``FFT_SIZE``. bw_framer
keeps a flywheel counter of N clocks that is started and kept in phase by the
``trigger`` input, opens a period at every wrap of that counter, stamps it with
the trigger's timestamp, and decides at the end whether the period was valid,
paused or invalid. The rules below are exact to the clock, and a transaction
model must follow them to reproduce the period counters.

In this section clock t is the clock in which ``trigger`` is high, and i(t) is
the flywheel index of clock t while the framer is locked. The lane sample that
is on the lanes in clock t becomes sample i(t) of the running period. A period
that opens in clock t takes that clock's lane sample as its sample 0. ``tol``
is the value of ``TOLERANCE`` (0 to 255 clocks).

Only triggers in clocks where the framer sees ``CTRL.ENABLE`` set are seen (see
Disable for the clock of a write). A trigger while the block is disabled is
ignored and counted nowhere.

Flywheel and lock
~~~~~~~~~~~~~~~~~

After enable the framer is unlocked and no sample belongs to a period. The
first trigger after enable locks the framer and opens a period in its own
clock, with i(t) = 0. From then on the index counts 0 to N-1 and wraps, and
every clock with i = 0 (a wrap) opens the next period, so periods follow each
other without a gap. The first trigger after enable is a plain lock only when
the period table is empty. With periods of an earlier run still in the table,
it is a slip (see below).

Tolerance and on-time triggers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A wrap owns the triggers in the clocks from tol before it to tol after it. The
first trigger in that span is on time. The boundary stays on the flywheel in
every case, so an on-time trigger never moves the period's sample 0.

.. list-table::
   :header-rows: 1

   * - Trigger clock while locked
     - Condition
     - Outcome
   * - N - tol <= i(t) <= N-1 (early, tol > 0)
     - first trigger of the coming wrap
     - On time. The period opens at the wrap with this trigger's timestamp.
   * - i(t) = 0 (at the wrap)
     - no early trigger for this wrap
     - On time. The period opens in this clock with this timestamp.
   * - 1 <= i(t) <= tol (late)
     - the period opened at the wrap still waits for its trigger
     - On time. The timestamp of the running period is filled in.
   * - any other clock, or a second trigger of the same wrap
     -
     - Slip.

A period that opens at a wrap without its trigger is stamped 0 and waits.
A late trigger writes its timestamp into the entry at the end of its clock.
A trigger one sample early (i(t) = N-1) is therefore on time for every
``tol`` of 1 or more, and a slip with ``tol`` = 0.

Missing trigger
~~~~~~~~~~~~~~~

If the period opened at a wrap still has no trigger in the clock with
i = tol + 1, it is cancelled in that clock. The lane sample of that clock
belongs to no period (``valid`` falls), so the cancelled period has tol + 1
samples. Its entry is marked invalid, it is never counted as valid, invalid
or paused, ``CANCELLED`` is incremented, and the framer unlocks. The next
trigger relocks, and it is a slip. A trigger in the very clock of the cancel
is that relocking slip, in the same clock.

Slips
~~~~~

A slip resynchronizes the framer to the slipping trigger. The lane sample of
clock t becomes sample 0 of a new period, the flywheel restarts with
i(t) = 0, and the next wrap is at t + N. The running period, if any, ends with
the sample of clock t-1. A slip marks invalid:

* the period that it opens,
* the running period that it cuts short, and
* every earlier period whose frame has not completely left bw_fft, that is,
  every entry in use whose bw_fft post has not arrived by the end of clock t-1.

A period whose bw_fft post has arrived is never invalidated by a later slip, so
a period whose window may already be in bw_pdap keeps its state. When a slip
replaces a wrap for which an early on-time trigger is already pending, that
pending trigger is counted invalid at once, so that every trigger is still
counted exactly once. Every slip that opens a period increments ``SLIPS``. A
relock after a cancel, after a table-full refusal or after a re-enable with
periods in the table is a slip like any other.

The period table
~~~~~~~~~~~~~~~~

Each period owns one entry of the 8-entry period table for its whole life.
Entries are allocated in ring order, starting from entry 0 after reset. The
entry holds the period's number, its timestamp, its lane mask, its flags and a
copy of every period setting (the ``BW_CFG_*`` fields). Period numbers start
at 1 after reset and increase by one for every opened period, cancelled ones
included.

.. list-table:: Entry timing for a period opened in clock t
   :header-rows: 1

   * - Field
     - Written
   * - open, number, timestamp, slip mark, cleared flags and mask
     - at the end of clock t
   * - period settings and the sweep step
     - at the end of clock t+1, from the applied registers
   * - lane mask
     - when bw_ingress posts it
   * - lane and unit flags
     - when the units post them
   * - late timestamp
     - at the end of the late trigger's clock
   * - set decision (``table_set``, ``table_set_bank``, ``table_set_ready``)
     - at the end of clock t+1, or of the clock of the lane mask post when
       the period has a set to match (see Covariance estimation and adaptive
       nulling, Sets)

The entry's break flag (``table_break``) is set when the period opens with a
lock or a slip, or when a commit that changes a break setting (see Coherent
averaging, Aborts) applies in the clock in which it opens. It is written at
the end of clock t for a lock or a slip, and with the period settings at the
end of clock t+1 for a commit. bw_coherent aborts its blocks
at such a period (see Coherent averaging, Aborts). The break flag is also set,
at the end of the clock in which the set decision is written, when the
period's set number differs from that of the period opened before it, so a
change of weights breaks coherent blocks like a commit.

Three more flags serve the covariance estimator. ``table_element_fault`` is
set when the period was marked by a slip, cut short, cancelled or cut by a
disable, when a lane that is unmasked in the period had a dropout, a
saturated code or an FFT overflow, or when every lane is masked. It is
``table_invalid`` without the beam and reference saturations and without the
quiet bit. ``table_cov_abort`` is set when the period opens with a lock or a
slip (at the end of clock t), when its ``BW_CFG_COV_EST`` or
``BW_CFG_COV_MODE`` differs from that of the period opened before it (at the
end of clock t+1), or when its lane mask differs from that of the period
opened before it (at the end of the mask post's clock). ``table_set`` holds
the number of the set that the period uses, 0 for its quiescent weights, and
``table_set_bank`` the set bank that holds it. ``table_set_ready`` is set when
the decision has been written. The values of the period before the first one
after reset are zero.

The sweep step advances by one for every opened period and wraps at
``SCHED_LEN`` steps (0 is taken as 1, and values over 4 as 4). The period in
whose entry a commit applies always gets step 0, and a commit that applies
while the block is disabled makes the next opened period start at step 0. The
first period after reset gets step 0. The entry's sweep field holds the chosen
step's entry for each slot.

An entry is freed at the end of the clock in which the last of its three
releases arrives (bw_detect, bw_pdap and bw_dma each release every period
once). It can be allocated again from the next clock.

Table full
~~~~~~~~~~

A period can only open if the next entry in ring order is free. When it is not,
the table is full and the framer refuses the period:

* A trigger that would open a period is counted in ``TABLE_FULL`` and as
  invalid, and opens nothing. It is not counted as a slip.
* At a wrap the framer opens nothing. The running period is complete and
  stays as it is. An early trigger pending for that wrap, or a trigger in the
  wrap's own clock, is counted in ``TABLE_FULL`` and as invalid.
* A slip trigger while locked still ends the running period, which becomes
  invalid because it is cut short.

In every case the framer unlocks and stays unlocked until an entry frees. The
next trigger after that relocks as a slip.

Disable
~~~~~~~

The framer acts on a write to ``CTRL.ENABLE`` in the clock after the one at
whose end the write takes effect (see Registers, Access), which is the clock
in which the commands of the same write reach their units (see Registers,
Commands). The trigger and the lane sample of that clock are already judged by
the new value. A disable therefore ignores a trigger in that clock and ends
the running period with the sample of the clock before, and an enable sees a
trigger in that clock.

Clearing ``CTRL.ENABLE`` unlocks the framer. If the running period had fewer
than N samples by then, it is cut short and invalid, and it is cancelled if it
had no trigger yet. A pending early trigger is counted invalid. The entries in
the table stay until their releases arrive.

While the framer is unlocked, which includes every clock in which the block is
disabled, no lane sample belongs to a period, and bw_ingress receives the
sample with ``s_valid`` low. The clock by clock rules of bw_ingress still run
in these clocks on the held settings, which take a commit that applies while
the block is disabled at once (see Lane ingress, Held settings).

Validity and classification
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A period is invalid when any of the following holds:

* it was marked by a slip, cut short, cancelled or cut by a disable,
* a lane that is unmasked in the period had a dropout, a saturated code or an
  FFT overflow in it,
* bw_beam or bw_zc saturated on it,
* every lane is masked in it,
* it is quiet (``BW_CFG_COV_QUIET`` is set).

bw_pdap reports at the period's first window bin whether the period is paused.
The framer counts the period at that report, with the precedence invalid, then
paused, then valid. The units post every flag before that report, and the
framer's checker fails on a post for a period that has already been
classified. A period that had a trigger but never reaches a window is counted
invalid when its entry is freed. A cancelled period is counted nowhere. Each
trigger seen while enabled therefore ends up in exactly one of ``VALID``,
``INVALID`` and ``PAUSED``, and once the table is empty and no early trigger
is pending, ``VALID`` + ``INVALID`` + ``PAUSED`` = ``TRIGGERS``.

.. list-table:: Where each trigger is counted
   :header-rows: 1

   * - Trigger
     - Counted as
     - When
   * - opens a period, or fills a late timestamp
     - the period's class
     - at the class report, or invalid when the entry frees without one
   * - early trigger replaced by a slip, or pending at a disable
     - invalid
     - at once
   * - refused because the table is full
     - invalid and table-full
     - at once

Period counters
~~~~~~~~~~~~~~~

The counters are 32 bits wide, wrap, and are cleared only by reset. A counter
reads its new value from the second clock after the event (for a release, the
second clock after the last release).

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``TRIGGERS``
     - triggers seen while enabled
   * - ``VALID``, ``INVALID``, ``PAUSED``
     - classified triggers, as above
   * - ``SLIPS``
     - slip triggers that opened a period
   * - ``CANCELLED``
     - periods cancelled for a missing trigger or cut without one
   * - ``TABLE_FULL``
     - triggers refused because the table was full
   * - ``LAST_PERIOD``
     - number of the last opened period, 0 before the first
   * - ``COV_QUIET_PERIODS``
     - quiet periods counted in ``INVALID``, in the same clock

When requests meet
~~~~~~~~~~~~~~~~~~

Commit against a period boundary
   A commit applies on the clock edge at which bw_csr sees the period opening,
   provided that the commit is pending before that clock and the ZC
   reciprocal is ready. If the write of ``CTRL.COMMIT`` completes in the same
   clock as the opening, the commit applies at the next opening. The opened
   period's entry gets the applied values.

Hardware mask against host unmask
   If bw_ingress masks a lane in the same clock as the host's
   ``LANE_UNMASK`` write reaches it, the lane stays masked. That is the
   write that takes effect at the end of clock E+28, where E is the period's
   last input clock at bw_ingress (see Lane ingress, Lane health and masking).

Write to N against periods in flight
   ``FFT_SIZE`` can only be written while ``CTRL.ENABLE`` is clear and the
   period table is empty. At any other time the write gets SLVERR and N keeps
   its value, so N never changes under a period in flight.

Codebook write against the bank in use
   A write to the bank of the applied ``BEAM_BANK`` is refused by bw_csr in
   the clock that it would be forwarded. A write to the other bank while a
   period in flight still reads it is refused by bw_beam in the clock of its
   accept. Either way it gets SLVERR and the codebook is unchanged.

Late trigger against cancel
   A trigger in clock i = tol is on time. A trigger in clock i = tol + 1 is a
   slip that relocks the framer in the clock of the cancel.

Stream timing
~~~~~~~~~~~~~

The framer's ``frm`` stream is registered. Its ``valid``, ``sop``, ``tag``
and ``index`` in clock t+1 describe the lane sample of clock t, and bw_ingress
registers the lanes once to keep them aligned with it. ``index`` is the
sample's position in its period. A period that opens at a wrap or on a slip
has ``sop`` on its sample 0.
