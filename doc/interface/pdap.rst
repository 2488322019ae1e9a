PDAP accumulation
-----------------

bw_pdap accumulates the power-delay-angle profile (PDAP) of every direction
over an epoch of periods and drains it to host memory at the end of the epoch.
It holds one bank per slot. Each bank stores 4 directions x 1,024 window bins
of 32-bit unsigned accumulators, 512 words of 8 bins in a single-port RAM.
Direction ``16 * hi + s`` lives in bank ``s`` as direction index ``hi``, and
bin ``j`` of it is lane ``j mod 8`` of word ``128 * hi + j / 8``.

Accumulation
~~~~~~~~~~~~

A period's window is added to slot ``s`` when the period is valid (not
invalid and not paused) and the slot is enabled in the period's sweep entry
(``BW_SWEEP_EN``). It is added to direction index ``hi = BW_SWEEP_DIR_HI`` of
the slot's entry. Invalid and paused periods, and disabled slots, leave the
banks unchanged.

For every bin of an added window, with ``p`` the bin's power from bw_detect
and ``v`` the accumulator:

.. code-block:: text

   v = min(v + p, 2^32 - 1)

The addition is exact before the limit is applied. An addition saturates when
``v + p > 2^32 - 1``, and every saturated addition increments
``saturation_count`` by one. The counter stops at 2^32 - 1.

Clearing is lazy. Each bank keeps an empty bit for each of its 4 directions,
and every direction is empty after reset. The first window added to an empty
direction writes its powers (``v = p``) instead of adding them and clears the
empty bit. A drained direction is marked empty again.

For each direction bw_pdap also keeps the number of periods added in the
epoch, and the period number and timestamp of the last one, taken from the
period table when the window's first bin arrives. They go into the drain
record's header.

The RAM is read one word ahead of the word's first bin, the 8 bins are added
as they arrive on consecutive clocks, and the word is written once. A word
that is read while its previous sum is still waiting to be written takes that
sum instead of the RAM contents, so windows of one direction can follow each
other without a gap. This requires that the bins of an added window arrive on
consecutive clocks in order 0 to 1,023, which bw_ifft guarantees for every
valid period.

Classification
~~~~~~~~~~~~~~

In the clock after a period's first window bin reaches bw_pdap, bw_pdap
reports the period's class on ``class_valid``, ``class_tag`` and
``class_paused``. ``class_paused`` is high when ``draining`` is high in the
clock of that first bin and the period is not invalid. The period is then
paused for its whole window, even if the drain completes before the window
ends. A period whose frame ends before its window starts has no first window
bin and gets no class report.

bw_pdap releases a period's table entry in the clock after its done event
arrives, once for every done event.

Epochs
~~~~~~

An epoch ends in one of two ways:

- By count. bw_pdap counts the periods that it adds (valid periods, whether
  or not any slot is enabled), starting from 0 at reset and at every epoch
  end. When ``cfg_epoch_len`` is not 0 and the first window bin of a valid
  period brings the count to ``cfg_epoch_len`` or more, the epoch ends with
  that period's window. With ``cfg_epoch_len = 0`` epochs end only by
  command.
- By command. ``cmd_epoch_end`` ends the epoch with the window in progress,
  or at once when no window is being added. A command while ``draining`` is
  high is ignored.

``draining`` rises in the clock after the epoch end is decided. The window in
progress when the epoch end is decided is still added, and every window whose
first bin arrives while ``draining`` is high is paused. A command in the clock
of a window's first bin ends the epoch with that window.

``cmd_epoch_end`` is high in the clock after the one at whose end the write of
``CTRL.EPOCH_END`` takes effect (see Registers, Commands). bw_pdap acts on it
whether or not the block is enabled. A command in the clock in which the
epoch ends by count makes no second end. The epoch ends once, with that
period's window, and its drain raises ``epoch_count`` by one. A command that
is ignored because ``draining`` is high is not kept for later. In the clock in
which a drain completes ``draining`` is already low, so a command in that clock
ends the epoch that has just begun. A command in the clock before is ignored.

Drain
~~~~~

The drain starts once every word of the epoch's last window has been
written. Its first beat is valid at most 10 clocks after the clock of the
window's last bin, or after the decision when no window was being added. It
emits one drain record for every direction that is not empty, in ascending
direction number (``16 * hi + s``), and marks each drained direction empty.
A record is a header beat (``m_drain_first`` high) and 128 body beats, the
last with ``m_drain_last`` high. The formats are given in the record formats
section. The epoch number in the headers is ``epoch_count`` before the drain.

The drain channel is a valid and ready handshake. ``m_drain_valid`` stays
high and the beat stays unchanged until ``m_drain_ready`` is high. With
``m_drain_ready`` held high the drain moves one beat per clock with no idle
clock between records, so ``D`` directions take ``129 * D`` clocks from the
first beat to the last. At N = 4,096, 64 directions take 8,256 clocks plus at
most 10 to start, within the 11,264 clocks between the end of the epoch's last
window and the window two periods later, so at most two periods are paused.

The drain completes two clocks after the clock in which its last beat is
accepted. In that clock ``draining`` is low, ``event_drained`` pulses for one
clock, and ``epoch_count`` has incremented. An epoch in which no direction
received data drains no records and completes at most 10 clocks after the
decision or the end of the window in progress.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Width
     - Description
   * - ``epoch_count``
     - 32
     - Number of completed drains since reset, modulo 2^32.
   * - ``draining``
     - 1
     - An epoch end is pending or its drain is running.
   * - ``saturation_count``
     - 32
     - Number of saturated additions since reset, stops at 2^32 - 1.
   * - ``event_drained``
     - 1
     - One-clock pulse when a drain completes.

Reset
~~~~~

Reset stops a drain at once. ``m_drain_valid`` is low from the first clock of
reset, a record that was being drained is cut, and bw_dma, which is reset
with it, discards the part that it holds. After reset every direction is
empty, the counters are 0, and no epoch end is pending. The RAM contents are
not cleared, and the empty bits make them unused.
