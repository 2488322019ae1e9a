Record writer
-------------

bw_dma writes path records, PDAP drain records, impulse-response snapshots,
coherent records and covariance records into five rings in host memory, one
ring per record channel, through the block's 256-bit AXI4 master. Each channel has its own FIFO, its own ring and
its own pointers. A record is either written whole or dropped whole, and every
dropped record is counted. The record layouts are given in the record formats
section.

.. list-table:: Record channels
   :header-rows: 1

   * - Channel
     - Records
     - Record size R
     - Source
     - FIFO
   * - 0
     - path records
     - 32 bytes (1 beat)
     - bw_detect, no backpressure
     - 128 beats
   * - 1
     - PDAP drain records
     - 4,128 bytes (129 beats)
     - bw_pdap, waits on ``s_drain_ready``
     - 256 beats
   * - 2
     - snapshots
     - 4,128 bytes (129 beats)
     - built by bw_dma from the window stream
     - 512 beats for each of the four selection entries
   * - 3
     - coherent records
     - 4,128 bytes (129 beats)
     - bw_coherent, waits on ``s_coh_ready``
     - 256 beats
   * - 4
     - covariance records
     - 1,120 bytes (35 beats)
     - bw_cov, no backpressure
     - 70 beats (two records)

The coherent and covariance channels have the following ports of their own.
Every per-channel port of the unit has one field for each of the five
channels, channel c in bits ``32c+31`` to ``32c`` (``64c+63`` to ``64c`` for
the ring base, bit c for the one-bit signals).

.. list-table:: Ports of channel 3
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_coh_valid``
     - in
     - 1
     - A coherent record beat is offered.
   * - ``s_coh_ready``
     - out
     - 1
     - The beat is accepted in this clock.
   * - ``s_coh_first``
     - in
     - 1
     - First beat of a record (the header).
   * - ``s_coh_last``
     - in
     - 1
     - Last beat of a record.
   * - ``s_coh_data``
     - in
     - 256
     - Beat data, written to memory unchanged.
   * - ``coh_written``
     - out
     - 32
     - Coherent records written with OKAY, wrapping.

.. list-table:: Ports of channel 4
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_cov_valid``
     - in
     - 1
     - A covariance record beat is offered. Every offered beat is taken.
   * - ``s_cov_first``
     - in
     - 1
     - First beat of a record (the header).
   * - ``s_cov_last``
     - in
     - 1
     - Last beat of a record.
   * - ``s_cov_data``
     - in
     - 256
     - Beat data, written to memory unchanged.
   * - ``cov_written``
     - out
     - 32
     - Covariance records written with OKAY, wrapping.

Rings and pointers
~~~~~~~~~~~~~~~~~~

You set up each ring with a base address and a size, and you consume records
by moving its read pointer. bw_dma keeps two pointers of its own for every
ring. The admit pointer marks the end of the space that has been given to
admitted records, and the write pointer marks the end of the records that
are completely in memory.

.. list-table:: Ring registers of channel c
   :header-rows: 1

   * - Register
     - Signal
     - Access
     - Description
   * - base
     - ``cfg_ring_base``
     - host
     - 64-bit byte address of the ring. Bits 4 to 0 are ignored, so the ring
       starts on a 32-byte boundary.
   * - size
     - ``cfg_ring_size``
     - host
     - Ring size in bytes. It must be a multiple of R and below 2^31.
       Bits 4 to 0 are ignored. A ring smaller than one record, or with
       bit 31 set, takes no records.
   * - read pointer
     - ``cfg_ring_read``
     - host
     - End of the records that you have consumed, in pointer format.
   * - write pointer
     - ``ring_write``
     - read-only
     - End of the records that are complete in memory.
   * - admit pointer
     - ``ring_admit``
     - read-only
     - End of the space given to admitted records.
   * - drops
     - ``ring_drops``
     - read-only
     - Records dropped since reset, 32 bits, wrapping.
   * - stopped
     - ``ring_stopped``
     - read-only
     - The channel is stopped by a write error.
   * - restart
     - ``cmd_ring_restart``
     - command
     - A one-clock pulse restarts the channel.

All three pointers have one format. Bits 30 to 0 hold a byte offset from the
base, which is always a multiple of R, and bit 31 is a wrap bit that toggles
each time the pointer passes the end of the ring. The ring is empty when the
read pointer equals the write pointer, and full when the offsets are equal and
the wrap bits differ. A record at offset ``o`` occupies bytes ``base + o`` to
``base + o + R - 1``. Every pointer moves one record at a time by the same
rule:

.. code-block:: text

   next(p) = (p.offset + R >= size) ? {~p.wrap, 0} : {p.wrap, p.offset + R}

Records therefore never straddle the end of the ring. Reset sets the admit and
write pointers of every channel to 0, and the read pointer must be 0 in the
first clock after reset as well, which the ring registers of bw_csr give.

To consume records, you read them from your read pointer up to the write
pointer and then write the new read pointer. The read pointer must only move
forward, and never past the write pointer. bw_dma registers the read pointer
and the size before using them, so space that you free, or a new size, is seen
one clock after the register changes. Change base and size only while the ring
is empty and no record is in flight, which is the case after reset, and at
least one clock before the next record arrives. The address of a burst is
formed from the base as it was in the clock in which the burst's first beat
entered the FIFO or in a later clock, so a ring that was idle since reset
uses the base that you set up afterwards.

Admission and drops
~~~~~~~~~~~~~~~~~~~

A record is admitted only when the channel is running and both its FIFO and
its ring have room for all of it. The FIFOs take no beat in the first clock
after reset, so a covariance record whose first beat comes in that clock is
dropped whole and counted (bw_cov sends no beat then). Admission moves the admit pointer by one
record, and the record is written at the old admit pointer. The ring has room
when the bytes between the read pointer and the admit pointer leave at least R
bytes free:

.. code-block:: text

   used = (admit.wrap == read.wrap) ? admit.offset - read.offset
                                    : size - read.offset + admit.offset
   room = (size - used >= R)

A channel is running when it is neither stopped nor restarting. A record that
is not admitted is dropped whole, nothing of it is written, and the channel's
drop count rises by one. The channels decide as follows.

Path records
   A beat on ``s_path_valid`` is one record. It is decided in the clock after
   it arrives. It is admitted when the channel is running, the path FIFO holds
   fewer than 128 beats and the ring has room. Otherwise it is dropped.

Drain records
   A drain record is the beats from one with ``s_drain_first`` set to the
   next with ``s_drain_last`` set, and the source must send exactly 129
   beats for every record. The record is decided
   when its first beat is accepted. It is admitted when the channel is running
   and the ring has room, and its beats then enter the drain FIFO, with
   ``s_drain_ready`` low while that FIFO is full. A full FIFO therefore makes
   the source wait, and only a full ring or a channel that is not running
   drops a drain record. The beats of a dropped record are accepted at one
   beat per clock and discarded, so the source never waits for them. A beat
   that arrives outside a record (before any first beat) is discarded and not
   counted.

Snapshots
   The snapshot section below gives the rule, which needs room in the entry's
   own FIFO for the whole record.

Coherent records
   The coherent stream (``s_coh_valid``, ``s_coh_ready``, ``s_coh_first``,
   ``s_coh_last``, ``s_coh_data``) follows the drain rule exactly, with its
   own FIFO of 256 beats. A record is the beats from one with
   ``s_coh_first`` set to the next with ``s_coh_last`` set, and the source
   must send exactly 129 beats for every record. The record is decided when
   its first beat is accepted and admitted when channel 3 is running and its
   ring has room. Its beats then enter the coherent FIFO, with
   ``s_coh_ready`` low while that FIFO is full. The beats of a dropped
   record are accepted at one beat per clock, discarded and counted once.

Covariance records
   bw_cov sends the 35 beats of a record on 35 consecutive clocks, from one
   with ``s_cov_first`` set to one with ``s_cov_last`` set, and never waits.
   The record is decided in the clock of its first beat. It is admitted when
   channel 4 is running, its ring has room, and its FIFO of 70 beats has room
   for 35 beats on top of every beat that it holds. Otherwise it is dropped
   whole, its beats are discarded and it is counted once. A record therefore
   enters the FIFO whole or not at all. bw_cov completes at most one block
   per period, so two records of room cover a burst of completions while a
   higher channel holds the bus.

Write pointer
~~~~~~~~~~~~~

Bursts of a channel are issued in ring order, one record after the other, and
all carry the channel number as ``awid``. Their responses therefore return in
issue order. The write pointer moves past a record when the response of the
burst that carries its last beat is OKAY and every earlier response of the
channel since reset or the last restart was OKAY as well. A path burst can
carry several records, and the write pointer then moves past all of them
together. The write pointer never moves while the channel is stopped. The new
value is visible in the second clock after the response handshake.

``coh_written`` counts the coherent records that the write pointer of
channel 3 has moved past. It is a 32-bit count that wraps, returns to 0 at
reset and not at a restart, and rises by one in the same clock as the write
pointer moves. ``cov_written`` counts the records of channel 4 in the same
way.

The AXI4 master
~~~~~~~~~~~~~~~

The master uses the write channels only. ``bready`` is high whenever the
block is out of reset, and ``bready``, ``awvalid`` and ``wvalid`` are low
during reset.

.. list-table:: Fixed attributes of every burst
   :header-rows: 1

   * - Signal
     - Value
     - Meaning
   * - ``awid``
     - c
     - channel number, 0 to 4
   * - ``awsize``
     - 5
     - 32 bytes per beat
   * - ``awburst``
     - 1
     - INCR
   * - ``awcache``
     - 0010
     - normal, non-cacheable, non-bufferable, so that OKAY means the data is
       in memory
   * - ``awprot``
     - 010
     - unprivileged, non-secure, data
   * - ``wstrb``
     - all ones
     - every byte of every beat is written

A burst holds at most 16 beats, never crosses a 4 KB address boundary and never
crosses the end of a ring. A drain, snapshot, coherent or covariance burst
stays within one record,
and its length is the smallest of 16, the beats left in the record and the
beats left before the next 4 KB boundary. Such a burst is issued only when all
of its beats are in the FIFO. A path burst takes every record that is waiting
in the path FIFO, up to the smallest of 16, the beats before the next 4 KB
boundary and the records before the end of the ring.

Arbitration is per burst with a fixed priority, which is not the order of the
channel numbers:

.. list-table:: Burst priority
   :header-rows: 1

   * - Priority
     - Channel
   * - 1 (highest)
     - 0, path records
   * - 2
     - 4, covariance records
   * - 3
     - 1, PDAP drain records
   * - 4
     - 3, coherent records
   * - 5 (lowest)
     - 2, snapshots

Covariance records rank above the PDAP drain so that the sources that wait
never starve them. They are at most 35 beats per period, which costs an epoch
drain at N = 4,096 at most 70 of its spare clocks.

A channel that has beats waiting in its FIFO and can issue holds off
every lower channel, also in the clocks in which it is still working out its
next burst. Each channel can have up to 8 bursts issued and waiting for their
responses, and up to 8 granted bursts of all channels can wait to present
their last beat. With the burst whose last beat is on the write data channel,
up to 9 bursts can have their address issued before their last beat is
accepted. Write data follows the order of the addresses, and a beat can be
presented before its address has been accepted.

Progress
~~~~~~~~

A channel waits for a burst while it is running and its FIFO holds a whole
record that is not yet in a burst (one beat for path records, and for snapshots
a record whose window has ended). Clocks in which ``m_axi_awready`` or
``m_axi_wready`` is low do not count, and neither do clocks in which a running
channel of higher priority has beats waiting in its FIFO or six or more of the
channel's own bursts wait for their responses. A waiting channel is granted a
burst before 33 such clocks have passed in a row. A record of 129 beats takes
at most 10 bursts, so when none of those conditions arises while it waits, all
of its beats are issued within 330 clocks. This holds for each of the five
channels. A stopped channel does not count as a waiting higher channel, so a
write error on one channel never holds up the other three.

Snapshots
~~~~~~~~~

A snapshot holds the delay window of one slot in one period. The period's
``BW_CFG_SNAP`` field holds four selection entries, entry k in bits 5k+4 to
5k, each ``{enable, slot}``. An entry is taken when its enable bit is set and
its slot is below ``SLOTS``, and only when ``table_invalid`` of the period's
entry is low at the first window bin. Two entries can name the same slot.

The four entries are decided one per clock, entry k in the clock k+2 clocks
after the window's first bin, so the records of a period enter the ring in
entry order. Each entry has its own FIFO of 512 beats. Entry k is admitted when
the snapshot channel is running, the ring has room, its FIFO has room for 129
beats on top of every beat reserved for records of that entry that have not
yet left the FIFO, and no earlier window is still being padded (see below).
Otherwise it is dropped and counted on channel 2.

.. list-table:: Header fields taken from the period's entry
   :header-rows: 1

   * - Field
     - Source
     - Read
   * - slot
     - the selection entry
     - at the first window bin
   * - direction
     - ``16 * hi + slot``, with ``hi`` the slot's ``BW_SWEEP_DIR_HI`` in
       ``BW_CFG_SWEEP``, whether or not the slot is enabled
     - at the first window bin
   * - period, timestamp, w0
     - ``table_period``, ``table_timestamp``, ``BW_CFG_WIN_START``
     - at the first window bin
   * - paused
     - ``table_paused``
     - 16 clocks after the first window bin

The paused bit is read late because bw_pdap posts the class at the period's
first bin in the power stream, which lags the window stream.

Body beat i holds window bins 8i to 8i+7 of the slot as they arrive on
``s_win_data``. The header enters the entry's FIFO 16 clocks after the first
window bin, and body beat i 8i+17 clocks after it.

The short bit is only known when the window ends, so a snapshot's bursts wait
for it. No burst of a snapshot is issued before the second clock after bin
1,023 of its window, or the first bin or done event that cuts the window,
arrives. Snapshots that were admitted earlier are not held up by a later
window.

A window normally ends with bin 1,023. It is cut when the next window's first
bin, or the done event of its own period, arrives first. A done event in the
same clock as a bin of its own window cuts the window before that bin, which
then counts as not arrived, even when it is bin 1,023. The header of every
snapshot of a cut window has its short bit set. Every body beat that
has not entered the FIFO by the clock after the cut is written as zeros, at
one beat per clock, so the record stays whole. If the window is cut before its
bin 15, the header is written then, with the paused bit of that clock, and
every body beat is zero. Entries that are not yet decided when the window is
cut are neither admitted nor counted. While the padding runs, a new window
takes no snapshots and its taken entries are counted as drops. A cut window
only happens to a period that is invalid.

For every done event on ``s_win_done_valid``, bw_dma gives one release of the
same tag in the next clock. Its last use of the entry is the read of the
paused bit, or the done event itself when that comes first.

Errors, stop and restart
~~~~~~~~~~~~~~~~~~~~~~~~

A response of SLVERR or DECERR stops the channel of its ``bid`` if that
channel is not stopped already. In the second clock after the response
handshake, ``ring_stopped`` of the channel rises and ``event_error`` pulses for one
clock, with ``error_channel``, ``error_resp`` and ``error_addr`` giving the
channel, the response and the address of the failing burst. These outputs
hold until the next stop. A stopped channel issues no new address after the
clock in which ``ring_stopped`` rises. Its bursts that were already issued
still send their data and take their responses, which are not reported. Its
write pointer stays where it is, its admitted records stay in its FIFO, and
every record that arrives while it is stopped is dropped and counted. EXOKAY
is taken as OKAY.

The host restarts a channel with a one-clock pulse on ``cmd_ring_restart``.
From the next clock the channel is restarting. It admits nothing, issues no
new bursts and waits until every burst that it has issued has sent its data and
had its response. Then its FIFOs are emptied at one beat per clock. In the
clock after they are empty, the admit pointer equals the write pointer and
``ring_stopped`` is low, and from the clock after that the channel admits
records again. Records that were admitted but not completely written are lost,
and their space is reused. A restart pulse while a restart is in progress has
no further effect.

``cmd_ring_restart`` is high in the clock after the one at whose end the write
of ``CTRL.RING_RESTART`` takes effect (see Registers, Commands). A channel need
not be stopped to be restarted. A running channel that is still writing ends
its writing in the same way. The records that it loses are not counted as
drops on channels 0 to 2, and channels 3 and 4 count them as described below. A running channel still admits in the clock of the pulse, so a record
that is decided in that clock can be admitted, and it is then lost because no
burst is issued for it before the FIFOs are emptied. A pulse in the last clock before
the channel admits again, in which ``ring_stopped`` is already low, still
belongs to the restart in progress and has no effect.

Lost coherent and covariance records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Channels 3 and 4 also count as a drop every record that they admitted but
will not write with OKAY, so that the block counts of bw_coherent and bw_cov
balance. Channels 0 to 2 do not. Channel 4 follows every rule of this section
that is given below for channel 3. bw_dma keeps the number of open records of channel 3, the
records that were admitted and that the write pointer has not yet moved past.
It rises by one at each admission and falls by one as the write pointer moves
past a record, so it always equals the records from the write pointer to the
admit pointer.

.. list-table:: Open records added to the drop count of channel 3
   :header-rows: 1

   * - Event
     - Records added
     - ``ring_drops`` shows them in
   * - Stop
     - every open record in the clock in which ``ring_stopped`` rises: those
       issued in whole or in part, those still in the FIFO and the one being
       received
     - the third clock after the response handshake, the clock after
       ``ring_stopped`` rises
   * - End of a restart
     - every open record, unless the channel stopped since the last restart
       or reset, whose stop has counted them already
     - the clock in which the admit pointer takes the write pointer

A record that is dropped in the same clock is counted as well, so the count can
rise by more than one in a clock. A restart of a channel 3 that was running
therefore counts the records that it loses, which the other channels do not.
When an error response of a burst issued before the restart stops the channel
during the restart, the stop counts the open records and the end of the
restart adds none.

When requests meet
~~~~~~~~~~~~~~~~~~

A record against a full ring
   Path records and snapshots are dropped and counted. A drain record is
   accepted at one beat per clock, discarded and counted. Records that arrive
   after you free space are admitted normally.

A record against a full FIFO
   Path records and snapshots are dropped and counted. A drain record waits.

Read pointer written in the clock of an admission
   The admission uses the read pointer of the clock before, so the space is
   seen one clock later.

An error during a drain
   The drain channel stops. The beats of the record being received are
   consumed and discarded, and the record is not counted because it was
   already admitted. Every later drain record is consumed at one beat per
   clock and counted, so bw_pdap finishes the drain and clears its banks
   without waiting. Path records and snapshots are still written.

A restart with bursts in flight
   The restart waits for their responses. An OKAY response still moves the
   write pointer. An error response stops the channel and is reported as
   described above unless the channel was stopped already, so you see an
   error of a burst that was issued before the restart. The restart still
   completes, and ``ring_stopped`` falls again at its end. The admit pointer
   then takes the write pointer, so a record whose bursts were only partly
   issued is not counted as written and its space is reused.

An error during coherent records
   Channel 3 stops as the drain channel does. The rest of the record being
   received is accepted and discarded, and every later coherent record is
   consumed at one beat per clock and counted. Channel 4 stops in the same
   way, and every covariance record that arrives while it is stopped is
   dropped and counted. The open records are counted
   as described under lost coherent records, so every admitted record ends
   either in ``coh_written`` or in the drop count.

A restart while a snapshot is being built
   The snapshot records of the channel that are being filled are abandoned in
   the clock of the pulse, and nothing more of them enters the FIFOs.

Two channels with a burst ready
   The path channel wins, then covariance records, then the drain channel,
   then coherent records, then snapshots, at every burst.

Reset in mid-traffic
   Everything in flight is abandoned, every FIFO is emptied, the pointers,
   drop counts, ``coh_written``, ``cov_written`` and error outputs return to 0, and
   ``awvalid`` and ``wvalid`` are low until reset ends. The host must quiesce
   the master first, as the reset section says.
