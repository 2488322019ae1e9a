Broadway-CS microarchitecture
=============================

Broadway-CS is one synchronous pipeline clocked by ``clk`` at the per-element
sample rate. Every unit from the lane inputs to the delay window takes one
sample per lane, or one bin per beam, on every clock, with a fixed latency and
no stall. Only the record writer has flow control, and it absorbs the host
memory's backpressure by dropping whole records. Period boundaries, the period
tag and the bin index travel with the data, and every setting that a unit needs
for a period is read by tag from the period table, so a commit reaches each
unit exactly when that period's data does.

This page describes the signals between units. What you see at the block's
ports and registers is specified in the interface specification.

Units and streams
-----------------

.. code-block:: text

   lanes -> bw_ingress -> bw_fft -> bw_excise -> bw_beam -> bw_zc -> bw_ifft -+-> bw_detect -> bw_pdap -+
              ^  |                     |                                       |        |                 |
   trigger -> bw_framer (period table) <----- flags, masks, releases ------    +--------+--> bw_dma <-----+
              bw_csr (AXI4-Lite, shadow registers, counters, irq)                                AXI4 master

Every stream between units carries the same sideband beside its data.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - The clock carries a sample, bin or window bin of period ``tag``.
   * - ``sop``
     - 1
     - First sample, bin or window bin of a period. ``valid`` is high with it.
   * - ``tag``
     - 3
     - Index of the period's entry in the period table.
   * - ``index``
     - 12 (10 for the window)
     - Position of the item. See the table below.

.. list-table:: Streams
   :header-rows: 1

   * - Stream
     - From, to
     - Data
     - ``index``
   * - ``frm``
     - bw_framer to bw_ingress
     - none
     - sample number n, 0 to N-1
   * - ``ing``
     - bw_ingress to bw_fft
     - 16 lanes of 16-bit I and Q
     - sample number n
   * - ``fft``
     - bw_fft to bw_excise
     - 16 lanes of 16-bit I and Q
     - bin number k, in bit-reversed arrival order
   * - ``exc``
     - bw_excise to bw_beam
     - 16 lanes of 16-bit I and Q
     - bin number k
   * - ``bm``
     - bw_beam to bw_zc
     - 16 slots of 16-bit I and Q
     - bin number k
   * - ``zc``
     - bw_zc to bw_ifft
     - 16 slots of 16-bit I and Q
     - bin number k
   * - ``win``
     - bw_ifft to bw_detect, bw_coherent and bw_dma
     - 16 slots of 16-bit I and Q
     - window bin j, 0 to 1,023, in natural order
   * - ``pwr``
     - bw_detect to bw_pdap
     - 16 slots of 32-bit power
     - window bin j

A complex value is packed as ``{Q[15:0], I[15:0]}``, and lane or slot ``i``
occupies bits ``32i+31`` to ``32i``. Bin k arrives at position ``bitrev(k)`` of
its frame, where ``bitrev`` reverses the log2 N low bits.

While the framer is locked, periods follow each other without a gap and
``valid`` stays high. A period ends when the next ``sop`` arrives or when
``valid`` falls. A period that is cut short by a slip, or cancelled, therefore
reaches every unit as a short frame. Every unit must pass a short frame with
the same fixed latency as a full one, must never lock up on it, and restarts
its frame counters when the next ``sop`` reaches it. The contents of a short
frame, and of any frame that a restart overlaps, are undefined, and such
periods are classified invalid. Each unit delays the sideband by exactly its
own latency, so the position of every item within its frame is preserved.

The ``win`` stream has a completion event beside it. For every period whose
``sop`` reaches the bw_ifft output, bw_ifft emits exactly one ``done`` pulse
with the period's tag, after the last window bin or when the frame ends
without a complete window. ``done_complete`` is high only if all 1,024 window
bins of a full frame were output. bw_detect forwards the event with its
``pwr`` stream.

The period table
----------------

The period table is an 8-entry ring in bw_framer. Tags are allocated in ring
order and freed in the same order. When a period opens, bw_framer writes its
entry: the trigger timestamp, the period number, and the committed period
configuration (``BW_CFG_*`` in the shared definitions), including the sweep
step resolved to one entry per slot. The table is exported as flat vectors
indexed by tag (``table_cfg``, ``table_mask``, ``table_timestamp``,
``table_period``, ``table_invalid``, ``table_paused``, ``table_open``,
``table_break``).

Each unit latches the fields that it needs when a period's ``sop`` reaches
the stage that uses them: every FFT stage its own scaling bit, bw_excise its
ratio at its decision point, bw_beam its bank, sweep and shift when the
active weight set switches, bw_zc its parameters at its input, and the window
selector its start at the IFFT output.

Units post to the entry of a period by tag, with a one-clock ``valid`` pulse.

.. list-table::
   :header-rows: 1

   * - Post
     - From
     - When
   * - lane mask
     - bw_ingress
     - within 64 clocks after the period's ``sop`` leaves bw_ingress
   * - dropout and saturation per lane
     - bw_ingress
     - at the end of the period's input (last sample, or the frame cut)
   * - overflow per lane, frame left the FFT
     - bw_fft
     - when the period's output frame ends, full or short
   * - beam saturation
     - bw_beam
     - when the period's beam frame ends
   * - reference saturation
     - bw_zc
     - when the period's frame ends at its output
   * - class (paused or not)
     - bw_pdap
     - at the period's first window bin
   * - release
     - bw_detect, bw_pdap, bw_dma
     - after the unit's last use of the entry, once per ``done`` event

No unit reads the lane mask before the period's first bin leaves bw_fft.
bw_coherent reads the entry only at the period's first window bin and sends no
release, because the releases of bw_detect, bw_pdap and bw_dma all follow the
period's ``done`` event. An
entry is freed when all three releases have arrived. A period therefore keeps
its tag until its records are emitted, and a tag is never reused while data of
its earlier period is in flight.

Validity
--------

``table_invalid`` of an entry is high when the period slipped, or when any lane
that is unmasked in the period had a dropout, a saturated code or an FFT
overflow, or on a beam or reference saturation, or when every lane is masked.
Every flag is posted before the period's last bin leaves bw_zc, and the first
window bin leaves bw_ifft no earlier than the IFFT pipeline latency after that,
so the classification is final when bw_pdap reads it. bw_framer checks this
with an assertion: no post for a tag arrives after that tag's first window bin.

Coherent averaging
------------------

bw_coherent sits beside bw_detect on the ``win`` stream and hands its records
to bw_dma over a valid and ready stream (``coh``) with first and last flags,
like the PDAP drain. It consists of one bank per slot
(``bw_coherent_slot``: de-rotation, the read-modify-write of 4 directions x
1,024 bins of 25-bit I and Q in a single-port RAM of 512 words of 8 bins,
the per-direction states), the phase detector of each slot
(``bw_coherent_detector``: the products, the gate and the window sums), the
tracker with its serial CORDIC (``bw_coherent_tracker``,
``bw_coherent_cordic``) and the drain engine (``bw_coherent_drain``). The window stream is delayed inside the
unit by the few clocks that the tracker needs to form the period's phasor
after the window start. The phasor is looked up once per window and fanned
out to the slots through registered copies, one per group of four slots.

The bank word of a slot packs 8 bins as ``{Q[24:0], I[24:0]}`` per bin, 400
bits. The word is read two clocks before its first bin is added and written
once after its eighth bin, so the read-modify-write takes two of every eight
bank clocks, and a write waits until no other access of the bank lies within
four clocks of it. The drain engine reads in the clocks left free, at least
three in every four. Unlike the PDAP bank, the coherent bank needs no
forwarding path. A direction takes at most one observation per window, so the
read of a word comes at least 1,024 clocks after the write of the same word
by the previous observation, and the bank checker asserts that a read never
meets a pending write.

The de-rotation and the phase detector form each part of a complex product
(two 16 x 16 products and a constant) as the radix-4 rows of both products,
reduced to a carry-save pair in the multiply stage (``bw_coherent_product``),
and add the pair in the next stage with a prefix adder. A plain multiply
left its own carry chain in the multiply stage, which missed the clock in
synthesis of the unit.

The phase detector takes the rotated bin and the old sum at the accumulate
stage and needs four more stages: the shifted operands, the two product pairs
beside the two magnitudes of the reference, the bin terms beside the gate
decision, and the window sums. The gate compares max + min / 2 of the
magnitudes as two sums, each against the threshold, so that no stage holds
more than one 18-bit add and compare. The threshold is taken at the slot's
window start and moved to the gate stage with the window's first bin,
because at N = 1,024 the next window starts while the last bins of the
previous one are still in the detector. The CORDIC scales the sums up or
down by one bit per clock in its 25 normalizing clocks, so its schedule of 43
clocks is unchanged.

The long-term reference entries of a slot (``bw_coherent_reference``, 16
entries of 62 bits in registers, four per direction) sit beside the
detector. A bin is looked up among the entries of its direction one clock
before it reaches the detector, so that the entry's value can replace the
shifted old sum as the product operand in the detector's first stage. The
update then takes four stages: the difference to the rotated bin, the
shifted step and its add, the magnitudes of the moved value, and the gate
that frees the entry. Every write (update, free, take and the abort's clear)
is made from the stage after the gate, one bin per clock, so the choice of
the lowest free entry sees the write of the bin before. The only loop is
from the entries' in-use bits through that choice. The lookup can run ahead of the writes, because the bins
still in flight never change an entry that holds the looked-up bin: an entry
that holds bin j at the start of an observation changes only at bin j, and an
entry taken during the observation holds a bin that has already passed. The
abort's clear travels down the line with the window's first bin, so the last
bins of the previous window still update their entries first.

Covariance estimation and nulling
---------------------------------

bw_cov taps the ``exc`` stream between bw_excise and bw_beam and never holds
it. It reads the period's entry at the period's first bin and at its end, and,
like bw_coherent, it sends no release, because the entry stays allocated until
the window's releases long after. bw_null works between rounds only. It reads
the estimates from bw_cov, the quiescent weights through bw_beam's codebook,
and writes the set into bw_beam's set banks. bw_framer owns the applied set
and decides, period by period, which weights each period uses.

.. code-block:: text

   bw_excise --exc--+--> bw_beam (set banks) <--set writes-- bw_null
                    |        ^    |--codebook reads------->    ^  |
                    +--> bw_cov --round, estimate reads--------+  |
                           |                                      |
                           +--cov records--> bw_dma channel 4     |
   bw_framer: set decision per period <--set done / discard-------+

.. list-table:: Ports of bw_cov
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``, ``s_data``
     - in
     - 1, 1, 3, 12, 32 x LANES
     - the ``exc`` stream, shared with bw_beam
   * - ``cfg_log2n``
     - in
     - 4
     - log2 N, for the subband of a bin and the header
   * - ``table_cfg``, ``table_mask``, ``table_period``, ``table_timestamp``
     - in
     - by tag
     - covariance settings, lane mask and header fields of each period
   * - ``table_element_fault``, ``table_cov_abort``
     - in
     - 8, 8
     - the clean-data flag and the abort flag of each period
   * - ``round_valid``, ``round_half``, ``round_mask``, ``round_exponent``
     - out
     - 1, 1, LANES, 8 x 5
     - one-clock handover of a round, the estimate half that holds it, its
       lane mask and the exponent of each subband. The mask and exponents
       hold until the next handover.
   * - ``round_ready``
     - in
     - 1
     - registered by bw_null, high when a round handed over in the clock
       would be solved. A round that completes while it is low is dropped.
   * - ``est_rd_valid``, ``est_rd_half``, ``est_rd_pair``
     - in
     - 1, 1, 8
     - estimate read, never refused
   * - ``est_rd_data``
     - out
     - 8 x 64
     - the pair's scaled value ``{Im, Re}`` for subbands 0 to 7, subband b in
       bits ``64b + 63`` to ``64b``, 2 clocks after the read
   * - ``m_cov_valid``, ``m_cov_first``, ``m_cov_last``, ``m_cov_data``
     - out
     - 1, 1, 1, 256
     - covariance records into bw_dma channel 4, 35 beats on consecutive
       clocks, no ready
   * - ``event_started``, ``event_completed``, ``event_trained``,
       ``event_round_dropped``
     - out
     - 1, 1, 1, 1
     - one-clock pulses for the counters
   * - ``event_aborted``
     - out
     - 4
     - blocks aborted in the clock, 0 to 8
   * - ``status_open``, ``status_complete``
     - out
     - 4, 4
     - open blocks, and complete blocks of the round being built

The estimate memory holds two halves, one per round, and each half is eight
RAMs of 136 words of 64 bits, one per subband. bw_cov writes the half that is
being built, at most one subband at a time, and bw_null reads the other half
with the same address in all eight RAMs. The two never meet on one RAM.
The last block of a round completes in the clock of its handover, so its
record can't be read from the half that the solver then owns. bw_cov
therefore also writes every block's scaled pairs into a record buffer of its
own (34 words of 256 bits, 8.7 kbit), from which the record streams. The
block accumulators (8 x 136 pairs of 49-bit I and Q) are RAM as well, and the
period sums are staged so that the next period's products can start at its
first bin while the previous period's sums are added.

The products of a bin are formed by the multiply-accumulate lanes of
``bw_cov_mac`` (``bw_cov_mac_lane``, 17 in the full build). A lane takes one
complex product per clock in three stages. The first reduces the radix-4 rows
of both real products of a part (``ii + qq`` or ``qi - iq``) to one
carry-save pair, the second adds the pair, and the third accumulates the sum
into a ring of eight sums, one per phase. ``bw_cov_mac`` registers the
operands one clock ahead, from the bin being taken or from the next phase of
the bin in service, so the multiply starts from registers. The head of the
ring is cleared one clock ahead for the first bin of a period, so the
accumulate stage holds only its add.

Each 42-bit sum is kept as two halves of 21 bits in two rings. The low half is
added in the accumulate stage, and the high half is added with the registered
carry one clock later, in a ring that turns one clock behind the first. The
staged entries take the last bin's sums one clock after the accumulate, the
low half from the tail of the low ring and the high half straight from its
add.

The block engine adds each staged pair to its accumulator word in two clocks,
the low half as the word leaves the RAM and the high half with its carry one
clock later. The add pass therefore takes five clocks for every two words. The
normalization rounds each word in the same two halves, and the rounding half
is decoded from the exponent into a register, so the round adds no clock to
the normalization. The unit's checker asserts that the engine is idle when
the block's record starts. In the unit tests of the full build it is idle 59
clocks before then.

.. list-table:: Ports of bw_null
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cfg_null``, ``cfg_load``, ``cfg_bank``
     - in
     - 1, 4, 1
     - applied nulling enable, L and ``BEAM_BANK``, taken at the handover
   * - ``round_valid``, ``round_half``, ``round_mask``, ``round_exponent``
     - in
     - 1, 1, LANES, 8 x 5
     - round handover from bw_cov
   * - ``round_ready``
     - out
     - 1
     - registered. High in a clock in which a round handed over would be
       solved (see Nulling solver, Round offer)
   * - ``est_rd_valid``, ``est_rd_half``, ``est_rd_pair``, ``est_rd_data``
     - out, out, out, in
     - 1, 1, 8, 8 x 64
     - estimate reads
   * - ``null_cb_valid``, ``null_cb_ready``, ``null_cb_bank``,
       ``null_cb_addr``, ``null_cb_rvalid``, ``null_cb_rdata``
     - out, in, out, out, in, in
     - 1, 1, 1, 10, 1, 256
     - codebook reads through bw_beam, below the period loads
   * - ``set_wr_valid``, ``set_wr_bank``, ``set_wr_enable``, ``set_wr_addr``,
       ``set_wr_data``
     - out
     - 1, 1, 8, 10, 256
     - set writes into bw_beam
   * - ``set_bank_busy``
     - in
     - 2
     - set banks that must not be written
   * - ``set_applied_valid``, ``set_applied_bank``, ``set_waiting``
     - in
     - 1, 1, 1
     - from bw_framer. bw_null writes the set bank that does not hold the
       applied set, and starts no solve while a set waits.
   * - ``set_discard``
     - in
     - 1
     - one-clock pulse from bw_framer. bw_null abandons its solve and reads
       no codebook word from the next clock on. ``set_done`` is low in the
       clock of the pulse. A round handed over in the clock of the pulse is
       taken after the abandon, and the engines drop the estimate reads that
       are still on their way, so that none reaches the new round's trace.
   * - ``set_done``, ``set_done_bank``, ``set_done_host_bank``,
       ``set_done_mask``
     - out
     - 1, 1, 1, LANES
     - one-clock completion of a set, ``BW_NULL_SOLVE_CLOCKS`` after the
       handover
   * - ``event_fallback``, ``event_saturated``
     - out
     - 1, 4
     - a subband fell back (one pulse per subband), and the weights limited
       to 16 bits in the clock, 0 to 8, both as the set is written. bw_csr
       holds them and adds them to its counters only at ``set_done``, and
       clears them at ``set_discard`` and reset, so an abandoned solve counts
       nothing.
   * - ``event_clamped``, ``event_nonpositive``
     - out
     - 4, 10
     - the clamped subbands (0 to 8) and the nonpositive directions (0 to
       512) of a set, in the clock of ``set_done`` and zero in every other
       clock
   * - ``status_solving``
     - out
     - 1
     - a round is being solved

.. list-table:: New ports of bw_framer
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cfg_cov_hold``
     - in
     - 1
     - applied ``COV_CTRL.HOLD``
   * - ``set_done``, ``set_done_bank``, ``set_done_host_bank``,
       ``set_done_mask``
     - in
     - 1, 1, 1, LANES
     - set completion from bw_null
   * - ``set_discard``
     - out
     - 1
     - discard pulse to bw_null, one clock after a swap, a clear of nulling
       enable or a lane mask change
   * - ``set_applied_valid``, ``set_applied_bank``, ``set_applied_number``,
       ``set_waiting``
     - out
     - 1, 1, 8, 1
     - the applied set, and a set that waits for the next opening
   * - ``table_set``, ``table_set_bank``, ``table_set_ready``
     - out
     - 8 x 8, 8, 8
     - set decision of each entry
   * - ``table_element_fault``, ``table_cov_abort``
     - out
     - 8, 8
     - flags for bw_cov
   * - ``cov_counters``
     - out
     - 5 x 32
     - ``COV_QUIET_PERIODS``, ``COV_SETS_APPLIED``, ``COV_SETS_DISCARDED``,
       ``COV_SETS`` and ``COV_ADAPTED``, in this order from bit 0
   * - ``event_set_applied``
     - out
     - 1
     - one-clock pulse for ``IRQ_STATUS.SET_APPLIED``

``table_break`` keeps its meaning and also rises at a change of set number
between consecutive periods. bw_framer keeps the last posted lane mask and the
set number of the last decided period for the comparisons.

bw_beam gains the two set banks (two banks of eight subband RAMs of
64 x LANES words of 32 bits), the set write port, the solver's codebook read
port and the ``cb_adapted`` bit of the host port (see Beamforming, Adapted
weights). The loader reads the set bank of a period whose ``table_set`` is not
zero in place of the codebook. The solver's codebook reads take the RAM only
in clocks that the loader and the host leave free.

The set banks register every set write and write the RAM in the next clock,
with one register of the subband enables and the address for each set bank. A
RAM address pin is then fed through one short multiplexer from that register,
the loader's address or the host's address, and the set bank decode stays off
the path from the solver's write queue. No load or host read can use that set
bank in the clock of the delayed write, because bw_null writes only a set bank
whose ``set_bank_busy`` bit is low. That bit is already high in the clock
before a period's load first reads the set bank, because the load waits for
it. An adapted host read reads the set bank that holds the applied set, and
bw_null never writes that bank. The unit checker asserts this.
``set_bank_busy`` is registered in the loader, so the path from bw_framer's
set decisions through bw_null's write queue to the set write registers starts
at a register. The loader's choice between the set banks and the
codebook and the set banks' record of the bank that the load read are each
held once per subband, so that each register drives the data select of 32 bits
only.

bw_dma gains channel 4 with its FIFO of 70 beats (see Record writer), and
bw_csr gains the covariance registers, ring 4 and the two status bits. It
counts the pulses of bw_cov and bw_null itself, and reads the set counters
from bw_framer. bw_framer keeps the set logic in ``bw_framer_sets``.

bw_null has one engine per subband, and all eight run on one schedule from
``bw_null_control``, so a codebook word feeds all eight in the clock it
arrives and a set write carries all eight subbands of one direction and
element. An engine holds its loaded matrix and the factor in registers, four
multiply-accumulate lanes (``bw_null_mac``), one unit for the reciprocal and
the reciprocal square root (``bw_null_pivot``) and one for the two forms and
the output scale (``bw_null_scale``). A lane takes one complex product per
clock. The four real products, their combination and the accumulation are
one stage each, so a 24 x 24 multiply or a 54-bit add is all that a stage
holds, and the scaling by a pivot takes four more stages. Every multiplier of
a lane has its own copy of its operand registers, so that no operand net
drives the partial products of two multipliers.

The loading is added to the 16 diagonals in one clock and the sums are
saturated in the next. The first pivot is issued in that second clock and
takes its diagonal from the saturated sums through a bypass, so the split
costs the schedule no clock. The trace is accumulated in two halves of 18
bits, the carry of the low half reaching the high half a clock later, and the
halves are joined only where the exponent and the fallback test read the
trace.

The output scale forms its two long products, the solution by the reciprocal
and the weight by the solution, as half products in one clock and adds them
in the next, and it keeps its long sums as two halves with a held carry. It starts the output of a group one clock earlier
than the writes need, so every set write keeps its clock.

.. list-table:: Solver steps
   :header-rows: 1

   * - Step
     - Lanes
   * - trace, then every pair of the estimate, and the factorization,
       column by column, with the rows below the pivot on the four lanes
     - 1 for the pivot, 4 for the rows
   * - forward and backward substitution of four directions, one per lane,
       in 16 groups
     - 4
   * - forms, reciprocals and output of the previous group, beside the next
       group's substitutions
     - none (``bw_null_scale``)

The last product of a substitution row uses the element that the row before
has just solved. It waits until that element is written, 9 clocks after the
row before ended, and the other products of the row go ahead of it. The
codebook words of a group are read into one of two buffers while the group
before is solved, and the solutions of a group go to one of two banks while
the forms of the group before read the other. A group starts only when its
weights have arrived and the forms of the group two before it are done.
Writes pass through a queue of eight, which holds them while the set bank is
busy. The schedule issues a weight only while the queue has room for it.
