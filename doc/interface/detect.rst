Detection
---------

bw_detect takes the delay window of every beam from the inverse transform,
computes the power of each window bin, estimates each beam's noise floor,
finds the strongest peaks and reports those above a threshold as path
records. It also passes the power of every window bin on to the PDAP
accumulators.

All 16 beams are processed in parallel, one window bin per beam per clock, so
windows can follow each other without a gap (N = 1,024 with ``w0 = 0``).
While one period's peaks are emitted, the next period's list fills.

Power
~~~~~

The power of window bin ``j`` of slot ``s`` is

.. code-block:: text

   p[s][j] = I * I + Q * Q

where ``I`` and ``Q`` are the 16-bit two's-complement components of the
window bin. The result is exact and unsigned, and it fits 32 bits because
its largest value is 2^31. The power of every slot is computed and passed
on, whether the slot is enabled or not.

The power stream to bw_pdap carries the same sideband as the window stream
(``valid``, ``sop``, ``tag``, ``index``) delayed by 3 clocks, and the done
event of every period is forwarded with the same delay.

Noise floor
~~~~~~~~~~~

The floor of a beam is the mean power over the tail of its window, the last
``T`` bins, where ``T = 64 << BW_CFG_DET_TAIL`` (64, 128, 256 or 512):

.. code-block:: text

   S[s]     = sum of p[s][j] for 1024 - T <= j <= 1023
   floor[s] = S[s] >> (6 + BW_CFG_DET_TAIL)

The sum is exact (41 bits), and the shift truncates. The floor fits 32 bits.

Peaks
~~~~~

Bin ``j`` of a beam is a peak when its power is greater than that of its left
neighbour and not less than that of its right neighbour:

.. code-block:: text

   p[j] > p[j-1]  and  p[j] >= p[j+1]

with ``p[-1] = 0`` and ``p[1024] = 0``. Bin 0 is therefore a peak when
``p[0] > 0`` and ``p[0] >= p[1]``, and bin 1,023 is a peak when
``p[1023] > p[1022]``. On a plateau of equal powers only its first bin can
be a peak. A peak always has a power of at least 1.

Each beam keeps a list of its 8 strongest peaks, sorted by descending power.
Among peaks of equal power the one at the lower bin ranks first, and a peak
that ties with the eighth entry of a full list is not taken. The list is
therefore the first 8 peaks when all peaks are sorted by descending power and
then by ascending bin. A beam with fewer than 8 peaks has a shorter list.

Threshold
~~~~~~~~~

``BW_CFG_DET_THRESH`` is an unsigned fixed-point factor with 8 integer and 8
fractional bits (Q8.8), so the threshold ranges from 0 to 255.996 times the
floor in steps of 1/256. A peak is above the threshold when

.. code-block:: text

   p * 256 > BW_CFG_DET_THRESH * floor

which is compared exactly, in 48 bits, with no division. The comparison is
strict, so with a floor of 0 every peak is above the threshold. Because the
list is sorted, the peaks above the threshold are ranks 0 to ``count - 1``,
where ``count`` (0 to 8) is the number of list entries above it.

Path records
~~~~~~~~~~~~

When the last window bin of a period has passed, every beam's list and floor
are frozen. bw_detect emits path records for the period when all of these
hold:

- The window was complete (``done_complete`` high).
- The period is valid or paused, which means ``table_invalid`` of its entry
  is low. The paused bit of every record is ``table_paused`` of the entry.
- ``BW_CFG_DET_EN`` is set in the period's configuration.

For such a period it emits one record for each peak above the threshold of
each slot that is enabled in the period's sweep entry (``BW_SWEEP_EN``).
Records are emitted in ascending slot order and, within a slot, in ascending
rank, which is descending power. The record format is given in the record
formats section.

Records leave on ``path_valid`` and ``path_data`` as one beat each, on
consecutive clocks within a slot and with one idle clock after each slot.
``path_valid`` has no ready, so bw_dma takes or drops every beat. The first
record of a period leaves within 48 clocks after its done event reaches
bw_detect, and the last within 200 clocks, so the records of a period are
always out before the next window ends.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Width
     - Description
   * - ``floor``
     - 32 x SLOTS
     - Latest floor of each slot, slot ``s`` in bits ``32s+31`` to ``32s``.
       The floor of slot ``s`` is updated for every complete window of a
       period that is not invalid and in which the slot is enabled, whether
       detection is enabled or not. The reset value is 0.
   * - ``path_count``
     - 32
     - Number of path records emitted since reset, modulo 2^32.

Periods without records
~~~~~~~~~~~~~~~~~~~~~~~

A period whose window is incomplete, which only happens to invalid periods,
emits no records and leaves the floor registers unchanged. So does an invalid
period with a complete window. A valid or paused period emits no records when
detection is disabled, when no slot is enabled, or when no peak is above the
threshold.

bw_detect releases the period's table entry once for every done event: for a
period with records, after its last record and within 200 clocks of its done
event, and for any other period within 200 clocks of its done event. Releases of different periods
can come in any order.

After reset the lists are empty, no records are pending, and ``floor`` and
``path_count`` are 0. A period whose window started before the reset ended
emits nothing.
