Record formats
--------------

The block writes five kinds of record into host memory: path records, PDAP
drain records, impulse-response snapshots, coherent records and covariance
records. Every record is built from 256-bit beats, and every beat is written
as 32 bytes in little-endian order, so bit ``8k`` of a beat is bit 0 of byte
``k``. A path record is one beat. Drain records, snapshots and coherent
records are a header beat followed by 128 body beats, 4,128 bytes in all. A
covariance record is a header beat followed by 34 body beats, 1,120 bytes.

Every header carries the record type in bits 3 to 0. Bits 7 to 4 hold the
slot, or the subband in a covariance record.
Bits that the tables below do not list are zero in every record.

.. list-table:: Record types
   :header-rows: 1

   * - Type
     - Record
   * - 1
     - Path record
   * - 2
     - PDAP drain record
   * - 3
     - Impulse-response snapshot
   * - 4
     - Coherent record
   * - 5
     - Covariance record

Path record
~~~~~~~~~~~

A path record describes one peak of one beam in one period. bw_detect emits
it, and the detection section gives the rules that decide which peaks are
reported and in which order.

.. list-table:: Path record
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - type
     - 1
   * - 7:4
     - slot
     - Slot ``s`` of the beam, 0 to 15.
   * - 13:8
     - direction
     - Codebook direction of the beam in the period, ``16 * hi + s``, where
       ``hi`` is the sweep entry's direction field.
   * - 16:14
     - rank
     - Position of the peak in the beam's list, 0 for the strongest.
   * - 17
     - paused
     - The period was paused. Records are only written for valid and paused
       periods, so a record with this bit clear belongs to a valid period.
   * - 31:24
     - set
     - Number of the set of adapted weights that the period used, 0 for its
       quiescent weights.
   * - 63:32
     - period
     - Period number from the period table.
   * - 127:64
     - timestamp
     - Trigger timestamp of the period.
   * - 137:128
     - bin
     - Window bin ``j`` of the peak, 0 to 1,023. The delay in samples from
       the start of the period is ``w0 + j``.
   * - 155:144
     - w0
     - Window start of the period.
   * - 191:160
     - power
     - Peak power ``I^2 + Q^2``, unsigned.
   * - 223:192
     - floor
     - Noise floor of the beam in the period, unsigned.
   * - 227:224
     - count
     - Number of the beam's peaks above the threshold in the period, 1 to 8.

PDAP drain record
~~~~~~~~~~~~~~~~~

A drain record holds the profile of one direction at the end of an epoch.
bw_pdap emits it as a header beat and 128 body beats.

.. list-table:: Drain record header
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - type
     - 2
   * - 7:4
     - slot
     - Bank ``s`` that holds the direction, which is the direction modulo 16.
   * - 13:8
     - direction
     - Codebook direction ``16 * hi + s``.
   * - 63:32
     - epoch
     - Epoch number. The first epoch after reset is 0.
   * - 95:64
     - periods
     - Number of periods that were added to this direction in the epoch.
   * - 127:96
     - last period
     - Period number of the last period added to this direction.
   * - 191:128
     - timestamp
     - Trigger timestamp of that last period.

Body beat ``i`` (0 to 127) holds window bins ``8i`` to ``8i+7``. Bin ``8i+b``
is the 32-bit unsigned accumulated power in bits ``32b+31`` to ``32b``.

Impulse-response snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~

A snapshot holds the complex delay window of one beam in one period. bw_dma
builds it from the window stream for each slot that the period's snapshot
selection names.

.. list-table:: Snapshot header
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - type
     - 3
   * - 7:4
     - slot
     - Slot ``s`` of the beam.
   * - 13:8
     - direction
     - Codebook direction of the beam in the period, ``16 * hi + s``.
   * - 17
     - paused
     - The period was paused.
   * - 18
     - short
     - The window was cut before its bin 1,023 arrived. The body is then
       partly zero, as given below.
   * - 31:24
     - set
     - Number of the set that the period used, 0 for its quiescent weights.
   * - 63:32
     - period
     - Period number.
   * - 127:64
     - timestamp
     - Trigger timestamp of the period.
   * - 139:128
     - w0
     - Window start of the period.

Body beat ``i`` (0 to 127) holds window bins ``8i`` to ``8i+7``. Bin ``8i+b``
is in bits ``32b+31`` to ``32b`` as ``{Q[15:0], I[15:0]}``, in the same
packing as the window stream.

A window is cut when a slip or a disable ends its period early. bw_dma sees
this as the period's done event, or the next window's first bin, arriving
before window bin 1,023, and writes the snapshot whole with the short bit
set. A body beat holds its bins if it entered the record writer's FIFO by
the clock after the cut, and is zero otherwise (Record writer, Snapshots).
When the cut comes in the clock after bin m-1, with m below 1,024, body beat
``i`` therefore holds its bins when ``8i + 16 <= m``, the last 8 to 15 bins
that arrived are zero as well, and every body beat is zero when m is below
16. The header fields other than short are those of a
whole window, except that the paused bit is read when the cut is seen if m is
below 16.

Note that the block as a whole never writes a snapshot with the short bit set.
A snapshot is taken only of a period that is valid or paused when its first
window bin arrives, and the slip or disable that can cut a window has marked
its period invalid long before that. The bit keeps the record writer's own
rule for a cut window, which its unit test checks.

Coherent record
~~~~~~~~~~~~~~~

A coherent record holds the average of one block of 2^k observations of one
direction. bw_coherent emits it as a header beat and 128 body beats (see
Coherent averaging).

.. list-table:: Coherent record header
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - type
     - 4
   * - 7:4
     - slot
     - Bank ``s`` that holds the direction, which is the direction modulo 16.
   * - 13:8
     - direction
     - Codebook direction ``16 * hi + s``.
   * - 15:14
     - mode
     - Tracker mode of the block's last observation (0 off, 1 fixed,
       2 tracking).
   * - 19:16
     - k
     - The block's latched k, 0 to 8. The block holds 2^k observations.
   * - 20
     - locked
     - The tracker was locked at the window start of the last observation.
   * - 31:21
     - saturated
     - Number of bins, 0 to 1,024, in which I, Q or both were limited to 16
       bits.
   * - 63:32
     - first period
     - Period number of the block's first observation.
   * - 95:64
     - last period
     - Period number of the block's last observation.
   * - 159:96
     - first timestamp
     - Trigger timestamp of the first observation's period.
   * - 223:160
     - last timestamp
     - Trigger timestamp of the last observation's period.
   * - 255:224
     - frequency
     - Tracker frequency ``f`` at the window start of the last observation.

Body beat ``i`` (0 to 127) holds window bins ``8i`` to ``8i+7``. Bin ``8i+b``
is in bits ``32b+31`` to ``32b`` as ``{Q[15:0], I[15:0]}`` of the rounded
average, in the packing of the snapshots.

A coherent record header has no free bit, so it carries no set number. A
change of weights breaks every coherent block (see Covariance estimation and
adaptive nulling, Weights and coherent averaging), so every observation of a
block used the same weights as its first period, whose path records and
snapshots carry the set number.

Covariance record
~~~~~~~~~~~~~~~~~

A covariance record holds one block of covariance estimates of one subband.
bw_cov emits it when the block completes (see Covariance estimation and
adaptive nulling).

.. list-table:: Covariance record header
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - type
     - 5
   * - 6:4
     - subband
     - Subband b of the block, 0 to 7.
   * - 10:8
     - m
     - The block's latched m. The block holds 2^m periods.
   * - 12
     - mode
     - ``BW_CFG_COV_MODE`` of the block's last period.
   * - 20:16
     - exponent
     - The block exponent e, 0 to 18.
   * - 27:24
     - log2 N
     - FFT size of the block's last period. A period trains N/8 bins.
   * - 63:32
     - first period
     - Period number of the block's first period.
   * - 95:64
     - last period
     - Period number of the block's last period.
   * - 111:96
     - lane mask
     - Lane mask of the block's periods, lane e in bit 96 + e, set for a
       masked lane.
   * - 191:128
     - first timestamp
     - Trigger timestamp of the first period.
   * - 255:192
     - last timestamp
     - Trigger timestamp of the last period.

Body beat r (0 to 33), which is beat 1 + r of the record, holds the pairs
4r to 4r+3 in the order n(i, j) of the covariance section. Pair 4r+q is in
bits ``64q+63`` to ``64q`` as ``{Im[31:0], Re[31:0]}``, the two's-complement
scaled values v of the pair's imaginary and real parts. Pairs of elements at or above
``LANES``, and of masked lanes, are zero.
