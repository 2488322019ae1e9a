Registers
---------

You control the block through its AXI4-Lite slave, which has a 16-bit byte
address and 32-bit data. The lower half of the address space (0x0000 to
0x7FFF) holds the registers, and the upper half (0x8000 to 0xFFFF) is a window
onto the beamforming codebook. The C header ``sw/include/bw_regs.h`` gives
every address and field below.

Access
~~~~~~

The slave takes one read and one write at a time, and each channel runs at one
access per clock while the host keeps ``rready`` and ``bready`` high. The
write address and the write data can arrive in either order or in the same
clock. Address bits 1:0 are ignored.

.. list-table::
   :header-rows: 1

   * - Access
     - Timing
   * - register read
     - ``rvalid`` in the clock after the ``ar`` handshake. The data is the
       value that the register holds in the handshake clock, before any
       change at its end.
   * - register write
     - The write takes effect at the end of the first clock that follows the
       acceptance of both ``aw`` and ``w`` and in which the ``b`` channel is
       free (``bvalid`` low or ``bready`` high). ``bvalid`` follows in the
       next clock.
   * - codebook read or write
     - Forwarded to bw_beam, one access at a time. The response follows
       bw_beam's answer, several clocks later. From the clock in which the
       access is forwarded until it is answered, the slave accepts no other
       access on the same channel.

``awready``, ``wready`` and ``arready`` are low while the block is in reset,
and an access in the first clock after reset is accepted normally. A read and
a write that take effect in the same clock on the same register are ordered
write after read: the read returns the old value.

Byte strobes apply to every register. Bytes whose strobe is low keep their
value, and for command and write-one-to-clear bits they write zero.

The slave answers SLVERR, and changes nothing, in these cases:

* an address in the register half that the table below does not list, or a
  lane or slot register beyond the build's ``LANES`` or ``SLOTS``,
* a write to a read-only register,
* a write to ``FFT_SIZE`` while it is locked, or with a size that the rule
  below refuses,
* a codebook access to the bank that the applied ``BEAM_BANK`` selects, a
  codebook write without all four strobes, or a codebook access that bw_beam
  answers with an error,
* a codebook write while ``HOST_BANK.ADAPTED`` is set.

A read that is answered with SLVERR returns zero data. Unused bits read as
zero and ignore writes.

Shadowed registers
~~~~~~~~~~~~~~~~~~

Most settings are shadowed. A write goes to the shadow copy, which is what a
read returns, and the block keeps using the applied copy until you commit.
Writing 1 to ``CTRL.COMMIT`` makes the commit pending. It applies at the next
period opening, once the ZC reciprocal for the last written ``ZC_PRIME`` is
ready, and then every shadowed register takes its shadow value in the same
clock. A write to ``ZC_PRIME`` with a strobe on byte 0 or 1 starts the
reciprocal. ``STATUS.RECIP_BUSY`` is high for the 27 clocks that follow the
clock of that write, and the new ``ZC_RECIP`` is readable from the clock after
them. A new write restarts the count. While ``CTRL.ENABLE`` is clear no period
opens, so a pending commit applies as soon as the reciprocal is ready.
``STATUS.COMMIT_PENDING`` reads 1 until the commit has applied, and
``IRQ_STATUS.COMMIT_APPLIED`` is set when it does. A second commit while one is
pending has no further effect, and shadow writes made while the commit is
pending apply with it. A shadow write that takes effect in the clock of the
application goes into the shadow only and applies with the next commit.

Each opened period copies the applied values of the period settings into its
entry of the period table, and every unit works on a period with that copy.
The tolerance, schedule and epoch settings are used directly in their applied
form. bw_ingress keeps a held copy of the ingress settings that takes the
applied values when a period opens at its input and in every clock without a
sample there, so every period, including the work that ends it, uses the
values that were applied when it opened (see Lane ingress, Held settings).

The window rule w0 + 1,024 <= N is checked when the commit applies. If the
shadow ``WIN_START`` breaks it, the applied window start keeps its value,
``IRQ_STATUS.WINDOW_REFUSED`` is set and the rest of the commit applies.

The registers that are not shadowed (direct) take effect at the write: the
control bits, the interrupt registers, ``FFT_SIZE``, ``HOST_BANK`` and the
ring registers.

``COV_CTRL`` and ``COV_QUIET`` are shadowed like the rest. Their fields
``ESTIMATE``, ``NULL``, ``MODE``, ``M`` and ``QUIET`` are period settings and
travel in the period's entry (``BW_CFG_COV_*``). ``HOLD``, ``LOAD`` and
``NULL`` are also used in their applied form, when a set completes and when a
round is handed to the solver (see Covariance estimation and adaptive
nulling). A commit breaks coherent blocks only if it changes one of the
settings listed in Coherent averaging, Aborts, so a commit that only toggles
``COV_QUIET`` leaves them running.

Commands
~~~~~~~~

A W1 bit written as 1 sends its unit a one-clock command. With W the clock at
whose end the write takes effect, the command reaches the unit in clock W+1,
which is the first clock in which ``bvalid`` of the write is high. A command
is never refused or held, so a command that its unit ignores is lost.

.. list-table:: Clock of each command
   :header-rows: 1

   * - Command
     - Unit
     - Action
   * - ``CTRL.COMMIT``
     - bw_csr
     - The commit is pending from clock W+1. It applies at the first period
       opening in clock W+1 or later, or, while the block is disabled, in the
       first clock from W+1 on in which the reciprocal is ready.
   * - ``CTRL.EPOCH_END``
     - bw_pdap
     - ``cmd_epoch_end`` is high in clock W+1. When it ends an epoch, a
       read of ``STATUS`` with its handshake in clock W+2 or later returns
       ``DRAINING`` as 1.
   * - ``CTRL.RING_RESTART``
     - bw_dma
     - ``cmd_ring_restart`` is high in clock W+1 for each channel written
       with 1, and the channel is restarting from clock W+2.
   * - ``LANE_UNMASK``
     - bw_ingress
     - ``cmd_unmask`` is high in clock W+1, and the mask bits are clear at
       the end of it. A read of ``LANE_MASK`` with its handshake in clock W+2
       or later returns them clear, one clock later than for a register that
       the write sets itself.

What each command does when it meets another event is given in the section
of its unit. Note that ``CTRL.ENABLE`` is in byte 0 of ``CTRL`` together with
the commands, so every write of a command to ``CTRL`` writes ``ENABLE`` as
well. Write ``ENABLE`` as 1 with the command to keep the block running.

FFT size
~~~~~~~~

``FFT_SIZE`` holds log2 N. It accepts 10, 11 and 12 up to the build's
``LOG2N_MAX``. A write is refused with SLVERR while ``CTRL.ENABLE`` is set or
while the period table is not empty, if the value is not accepted, or if the
applied ``WIN_START`` would break the window rule with the new N.

Interrupt
~~~~~~~~~

``IRQ_STATUS`` holds sticky event bits. Writing 1 to a bit clears it, and an
event in the same clock as the clear sets it again. ``irq`` is high while any
bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``.

A bit is set at the end of a clock, so a read of ``IRQ_STATUS`` with its
handshake in the next clock or later returns it as 1, and ``irq`` rises in
that same next clock when the bit is enabled. ``irq`` has no register of its
own. A write to ``IRQ_ENABLE`` or ``IRQ_STATUS`` that takes effect at the end
of clock W therefore changes ``irq`` in clock W+1, and a clear at the end of
clock W leaves a bit set if that bit is also set at the end of clock W.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``SLIP``
     - a trigger slipped
   * - 1
     - ``CANCEL``
     - a period was cancelled
   * - 2
     - ``TABLE_FULL``
     - a trigger was refused because the period table was full
   * - 3
     - ``LANE_MASKED``
     - bw_ingress masked a lane
   * - 4
     - ``IFFT_SATURATION``
     - bw_ifft saturated
   * - 5
     - ``EPOCH_DRAINED``
     - an epoch drain finished
   * - 6
     - ``DMA_ERROR``
     - a record channel stopped on an error response
   * - 7
     - ``COMMIT_APPLIED``
     - a commit applied
   * - 8
     - ``WINDOW_REFUSED``
     - a commit kept the old window start
   * - 9
     - ``EXCISE_OVER``
     - a period had more excision candidates than the budget
   * - 10
     - ``COH_UNLOCK``
     - the carrier-offset tracker went from locked to unlocked
   * - 11
     - ``SET_APPLIED``
     - a set of adapted weights was applied
   * - 12
     - ``FALLBACK``
     - a subband of a set fell back to its quiescent weights

Where the cause of a bit is seen at the ports, the bit follows it after a
fixed number of clocks. In the table below t is the clock of the cause, and
the bit reads 1 and ``irq`` rises (when enabled) from the clock given.

.. list-table:: Clock of each interrupt whose cause is seen at the ports
   :header-rows: 1

   * - Bit
     - Cause in clock t
     - Bit and ``irq`` from
   * - ``SLIP``
     - A trigger that is a slip and opens a period (see Periods and
       validity, Slips), including the relock after a cancel, a refusal or
       a re-enable with periods in the table. A slip that the full table
       refuses sets ``TABLE_FULL`` instead.
     - t+2
   * - ``CANCEL``
     - The cancel of a period that still waits for its trigger, in the clock
       with i = tol + 1, or in the clock in which the framer acts on a
       disable (see Periods and validity, Missing trigger and Disable).
     - t+2
   * - ``TABLE_FULL``
     - A trigger that the full table refuses, or, for an early on-time
       trigger that is pending, the clock of its wrap (i = 0) when the table
       is full there (see Periods and validity, Table full).
     - t+2
   * - ``DMA_ERROR``
     - The handshake of a write response with ``bresp`` SLVERR or DECERR on
       the AXI4 master, when the channel of its ``bid`` is not stopped
       already (see Record writer, Errors, stop and restart). A response on a
       stopped channel sets nothing.
     - t+3
   * - ``COMMIT_APPLIED``
     - The clock in which a commit applies, which is a period opening, or
       while the block is disabled the first clock in which the reciprocal
       is ready (see Commands).
     - t+1
   * - ``WINDOW_REFUSED``
     - The clock in which a commit applies with a ``WIN_START`` that breaks
       the window rule.
     - t+1

The causes of ``LANE_MASKED``, ``IFFT_SATURATION``, ``EPOCH_DRAINED``,
``EXCISE_OVER`` and ``COH_UNLOCK`` are decided inside the block, from the
period data or the state of a drain or of the tracker, and the clock at which
these bits are set is not specified. They follow the same rules for reads,
clears and ``irq`` once they are set.

Codebook window
~~~~~~~~~~~~~~~

Byte addresses 0x8000 to 0xFFFF reach one 32-bit weight each, ``{Q, I}`` with
16 bits each, in the bank that ``HOST_BANK.BANK`` selects. With
``HOST_BANK.ADAPTED`` set, the window shows the applied set of adapted weights
instead, read only (see Covariance estimation and adaptive nulling, Reading
the applied set), and the bank rules below do not apply to it. The word address
``byte_address[14:2]`` is ``{direction[5:0], element[3:0], subband[2:0]}``.
An access, read or write, to the bank that the applied ``BEAM_BANK`` selects
gets SLVERR at once and is not passed on. Every other access is passed to
bw_beam, which answers it, and an error answer becomes SLVERR. bw_beam refuses
an access to a bank while a period in flight still reads it (see
``STATUS.BANK_BUSY``). To change weights you write the bank that is not in
use, then set ``BEAM_BANK`` to it and commit. After the commit the old bank
stays busy until the last period that reads it has loaded its weights.

A read of ``STATUS`` returns bw_beam's ``bank_busy`` (see Beamforming, Bank
rules) of its handshake clock as ``BANK_BUSY``. Let t be the clock in which
the first period with the new bank opens, which is the clock in which the
commit applies while the block runs.

.. list-table:: ``BANK_BUSY`` around a bank swap
   :header-rows: 1

   * - Bit
     - Rises
     - Falls
   * - new bank
     - in clock t+2
     - in the first clock in which the period table is empty, or as the old
       bank of a later swap
   * - old bank
     - (high before the swap)
     - in clock t+2 if every open period that reads the old bank has loaded
       its weights by then, otherwise in the first clock in which none of
       them holds the bank busy any more

When the commit applies in clock t, in clock t+1 the bit of the bank of the
last period that opened before t is high, even if the table was empty at t,
and the bit of the new bank is still low. A write to the new bank that bw_beam
accepts in clock t or earlier is carried out, and the period that opens in
clock t loads the weight that it wrote. No access is accepted in clock t+1.
Every later access to the new bank gets SLVERR, from bw_csr if the new bank is
already the applied one when bw_csr checks the access, and otherwise from
bw_beam. An access to the old bank gets SLVERR from bw_beam while the old
bank's bit is 1 in the clock of the accept. A refused access leaves the
codebook unchanged.

A swap that is committed while the block is disabled applies in clock a
without opening a period (see Commands). Every access to the new bank that
bw_csr checks in clock a+1 or later gets SLVERR from bw_csr. bw_csr checks a
read in the clock of its ``ar`` handshake, and a write in every clock from the
first in which it could take effect as a register write until it is passed to
bw_beam. The old bank's bit falls in clock a+2 if no open period still reads
the old bank by then (a period reads it until its weights are ready, its
``sop`` has entered bw_beam or its entry is freed), and otherwise in the first
clock in which none of them holds it busy. It is already low if the period
table is empty. An access to the old bank gets SLVERR from bw_beam if the old
bank's bit is high in the clock of the accept, and is carried out otherwise.
Until a period opens with the new bank after you enable the block, the new
bank's bit is high only while an open period still reads that bank. It rises
two clocks after that opening, as in the table. If a later commit selects the
old bank again while the block is still disabled and the table still holds a
period, the old bank's bit is high again from the second clock after that
commit applies.

Register map
~~~~~~~~~~~~

Access types: RW read and write, RO read only, W1 write 1 for a one-clock
command (reads 0), W1C write 1 to clear. Shadowed registers are marked S and
apply at the commit. Direct registers are marked D.

.. list-table:: Control and status
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x000
     - ``ID``
     - 31:0
     - 0x4257_0001 (``BW``, version 1)
     - RO
     - constant
   * - 0x004
     - ``PARAMS``
     - 7:0, 15:8, 19:16, 23:20
     - ``LANES``, ``SLOTS``, ``LOG2N_MAX``, table depth (8)
     - RO
     - build
   * - 0x008
     - ``CTRL``
     - 0
     - ``ENABLE``
     - RW D
     - 0
   * -
     -
     - 1
     - ``COMMIT`` (reads 1 while pending)
     - W1
     - 0
   * -
     -
     - 2
     - ``EPOCH_END``, ends the PDAP epoch
     - W1
     - 0
   * -
     -
     - 8:4
     - ``RING_RESTART``, one bit per record channel, channel c in bit 4 + c
     - W1
     - 0
   * - 0x00C
     - ``STATUS``
     - 0, 1, 2, 3
     - ``LOCKED``, ``TABLE_EMPTY``, ``COMMIT_PENDING``, ``RECIP_BUSY``
     - RO
     - 0, 1, 0, 0
   * -
     -
     - 4, 6:5
     - ``DRAINING``, ``BANK_BUSY`` (bit per bank)
     - RO
     - 0
   * -
     -
     - 11:8, 13:12, 14
     - ``RING_STOPPED`` of channels 0 to 3, ``TONE_STATE``, ``RING_STOPPED``
       of channel 4
     - RO
     - 0
   * - 0x010
     - ``IRQ_STATUS``
     - 12:0
     - event bits
     - W1C
     - 0
   * - 0x014
     - ``IRQ_ENABLE``
     - 12:0
     - enable per event bit
     - RW D
     - 0
   * - 0x018
     - ``FFT_SIZE``
     - 3:0
     - log2 N
     - RW D, locked
     - ``LOG2N_MAX``
   * - 0x01C
     - ``TOLERANCE``
     - 7:0
     - trigger tolerance in clocks
     - RW S
     - 4
   * - 0x020
     - ``FFT_SCALE``
     - 11:0
     - scale-by-half schedule, one bit per FFT stage
     - RW S
     - see below

``FFT_SCALE`` resets to a schedule that halves every stage but the last five
at the reset N, which is the build's ``LOG2N_MAX``. It is 0x01F when
``LOG2N_MAX`` is 10, 0x03F when it is 11 and 0x07F when it is 12.

.. list-table:: Ingress
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x040
     - ``DC_SHIFT``
     - 3:0
     - DC tracking shift
     - RW S
     - 8
   * - 0x044
     - ``SAT_LIMIT``
     - 15:0
     - saturated codes per period before a lane breaches
     - RW S
     - 0xFFFF
   * - 0x048
     - ``DROP_LIMIT``
     - 15:0
     - dropouts per period before a lane breaches
     - RW S
     - 0xFFFF
   * - 0x04C
     - ``VAR_FLOOR``
     - 31:0
     - variance below which a lane breaches as stuck
     - RW S
     - 0
   * - 0x050
     - ``TONE_CTRL``
     - 0, 7:4, 11:8
     - ``ENABLE``, ``GAIN``, ``RELEASE_PERIODS``
     - RW S
     - 0
   * - 0x054
     - ``TONE_RELEASE``
     - 31:0
     - amplitude level below which the canceller releases
     - RW S
     - 0
   * - 0x058
     - ``TONE_STATUS``
     - 1:0
     - canceller state (off, acquiring, locked)
     - RO
     - 0
   * - 0x05C
     - ``TONE_FREQ``
     - 31:0
     - canceller frequency
     - RO
     - 0
   * - 0x060
     - ``LANE_MASK``
     - LANES-1:0
     - lanes masked by the hardware
     - RO
     - 0
   * - 0x064
     - ``LANE_UNMASK``
     - LANES-1:0
     - unmask the lanes written with 1
     - W1
     - 0

.. list-table:: Excision and beamforming
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x080
     - ``EXCISE_CTRL``
     - 0
     - ``ENABLE``
     - RW S
     - 0
   * - 0x084
     - ``EXCISE_RATIO``
     - 15:0
     - excision threshold ratio
     - RW S
     - 0
   * - 0x088
     - ``EXCISE_STAT``
     - 4:0, 27:16
     - bins zeroed and candidates over the budget in the last period
     - RO
     - 0
   * - 0x0C0
     - ``BEAM_BANK``
     - 0
     - codebook bank used by the beams
     - RW S
     - 0
   * - 0x0C4
     - ``BEAM_SHIFT``
     - 3:0
     - beam output shift
     - RW S
     - 0
   * - 0x0C8
     - ``HOST_BANK``
     - 0, 1
     - ``BANK``, the codebook bank reached through the window, and
       ``ADAPTED``, which shows the applied set there instead
     - RW D
     - 1, 0
   * - 0x0CC
     - ``SCHED_LEN``
     - 2:0
     - number of sweep steps, 1 to 4
     - RW S
     - 1
   * - 0x0D0 + 8t
     - ``SCHED_STEP_LO`` (t = 0 to 3)
     - 4s+2:4s
     - entry of slot s, s = 0 to 7
     - RW S
     - see below
   * - 0x0D4 + 8t
     - ``SCHED_STEP_HI`` (t = 0 to 3)
     - 4s+2:4s
     - entry of slot 8+s, s = 0 to 7
     - RW S
     - see below

A sweep entry has bit 2 set to enable the slot, and bits 1:0 select direction
16 x bits + s for slot s. After reset step 0 enables every slot with
direction s, and steps 1 to 3 are zero. Entries of slots beyond ``SLOTS`` read
as zero.

.. list-table:: Zadoff-Chu reference
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x100
     - ``ZC_ROOT``
     - 11:0
     - root u
     - RW S
     - 0
   * - 0x104
     - ``ZC_PRIME``
     - 11:0
     - prime length Nzc. A write starts the reciprocal.
     - RW S
     - 0
   * - 0x108
     - ``ZC_K0``
     - 11:0
     - first occupied bin k0
     - RW S
     - 0
   * - 0x10C
     - ``ZC_LEN``
     - 12:0
     - occupied length L
     - RW S
     - 0
   * - 0x110
     - ``ZC_SHIFT``
     - 11:0
     - cyclic shift s
     - RW S
     - 0
   * - 0x114
     - ``ZC_AMP``
     - 15:0
     - reference amplitude
     - RW S
     - 0
   * - 0x118
     - ``ZC_RECIP``
     - 31:0
     - reciprocal of the last written ``ZC_PRIME``
     - RO
     - 0

.. list-table:: Window, detection, snapshots and epochs
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x140
     - ``WIN_START``
     - 11:0
     - first delay bin w0 of the window
     - RW S
     - 0
   * - 0x144
     - ``DET_CTRL``
     - 0, 5:4
     - ``ENABLE``, ``TAIL`` (T = 64 x 2^TAIL bins)
     - RW S
     - 0
   * - 0x148
     - ``DET_THRESH``
     - 15:0
     - detection threshold factor
     - RW S
     - 0
   * - 0x14C
     - ``SNAP_SEL``
     - 19:0
     - four snapshot entries of 5 bits, ``{enable, slot[3:0]}``
     - RW S
     - 0
   * - 0x150
     - ``EPOCH_LEN``
     - 15:0
     - valid periods per epoch
     - RW S
     - 0
   * - 0x154
     - ``PATH_COUNT``
     - 31:0
     - path records emitted
     - RO
     - 0
   * - 0x158
     - ``EPOCH_COUNT``
     - 31:0
     - epochs drained
     - RO
     - 0
   * - 0x15C
     - ``PDAP_SAT_COUNT``
     - 31:0
     - PDAP accumulator saturations
     - RO
     - 0

.. list-table:: Coherent averaging
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x180
     - ``COH_CTRL``
     - 0, 7:4, 9:8
     - ``ENABLE``, ``K_LOG2`` (k, values over 8 taken as 8), ``MODE`` (0 off,
       1 fixed, 2 tracking, 3 taken as off)
     - RW S
     - 0
   * - 0x184
     - ``COH_SEED``
     - 31:0
     - frequency seed in turns per window start, 2^32 a turn
     - RW S
     - 0
   * - 0x188
     - ``COH_LOOP``
     - 4:0, 12:8
     - ``KP`` and ``KI``, the proportional and integral shifts
     - RW S
     - 2, 3
   * - 0x18C
     - ``COH_LOCK``
     - 15:0, 23:16
     - ``THRESHOLD`` in 2^-16 turn, ``COUNT`` of errors in a row
     - RW S
     - 546, 8
   * - 0x190
     - ``COH_FREQ``
     - 31:0
     - tracker frequency ``f``
     - RO
     - 0
   * - 0x194
     - ``COH_PHASE``
     - 31:0
     - tracker phase ``theta``
     - RO
     - 0
   * - 0x198
     - ``COH_ERROR``
     - 31:0
     - last phase error ``e``, sign-extended
     - RO
     - 0
   * - 0x19C
     - ``COH_STATUS``
     - 0
     - ``LOCKED``
     - RO
     - 0
   * - 0x1A0
     - ``COH_BLOCKS``
     - 31:0
     - blocks started
     - RO
     - 0
   * - 0x1A4
     - ``COH_OBSERVED``
     - 31:0
     - observations added
     - RO
     - 0
   * - 0x1A8
     - ``COH_SKIPPED``
     - 31:0
     - observations skipped
     - RO
     - 0
   * - 0x1AC
     - ``COH_ABORTED``
     - 31:0
     - blocks aborted
     - RO
     - 0
   * - 0x1B0
     - ``COH_WRITTEN``
     - 31:0
     - coherent records written
     - RO
     - 0
   * - 0x1B4
     - ``COH_GATE``
     - 15:0, 16, 19:17
     - ``THRESHOLD`` of the phase detector's gate, compared with the
       reference magnitude ``g`` (0 lets every bin pass), ``REF_ENABLE`` of
       the long-term reference, and its ``REF_SHIFT`` ``L``
     - RW S
     - 0, 0, 0
   * - 0x1B8
     - ``COH_LOOP_LOCKED``
     - 4:0, 12:8, 16
     - ``KP`` and ``KI`` while the tracker is locked, and ``ENABLE`` of this
       pair
     - RW S
     - 2, 3, 0

``COH_CTRL``, ``COH_SEED``, ``COH_LOOP``, ``COH_GATE`` and ``COH_LOOP_LOCKED``
are period settings and travel in the period's entry (``BW_CFG_COH_*``).
``COH_LOCK`` is used in its applied form when an error becomes final.
``COH_FREQ`` and ``COH_PHASE`` change at most 8 clocks after a window start,
and ``COH_ERROR`` and ``COH_STATUS`` when an error becomes final (see
Coherent averaging).

.. list-table:: Covariance estimation and nulling
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x1C0
     - ``COV_CTRL``
     - 0, 1, 2, 3
     - ``ESTIMATE``, ``NULL`` (nulling enable), ``HOLD``, ``MODE`` (0 every
       period trains, 1 quiet periods train)
     - RW S
     - 0
   * -
     -
     - 6:4, 11:8
     - ``M`` (block of 2^m periods), ``LOAD`` (L)
     - RW S
     - 0
   * - 0x1C4
     - ``COV_QUIET``
     - 0
     - ``QUIET``, the period is quiet
     - RW S
     - 0
   * - 0x1C8
     - ``COV_SET``
     - 7:0
     - number of the applied set, 0 for none
     - RO
     - 0
   * - 0x1CC
     - ``COV_STATUS``
     - 0, 1, 7:4, 11:8
     - ``SOLVING``, ``WAITING`` (a set waits), ``OPEN`` (open blocks),
       ``COMPLETE`` (complete blocks of the round being built)
     - RO
     - 0
   * - 0x1D0
     - ``COV_STARTED``
     - 31:0
     - blocks started
     - RO
     - 0
   * - 0x1D4
     - ``COV_BLOCKS``
     - 31:0
     - blocks completed
     - RO
     - 0
   * - 0x1D8
     - ``COV_ABORTED``
     - 31:0
     - blocks aborted
     - RO
     - 0
   * - 0x1DC
     - ``COV_WRITTEN``
     - 31:0
     - covariance records written with OKAY
     - RO
     - 0
   * - 0x1E0
     - ``COV_TRAINED``
     - 31:0
     - training periods added to a block
     - RO
     - 0
   * - 0x1E4
     - ``COV_QUIET_PERIODS``
     - 31:0
     - quiet periods, also counted in ``INVALID``
     - RO
     - 0
   * - 0x1E8
     - ``COV_SETS_APPLIED``
     - 31:0
     - sets applied
     - RO
     - 0
   * - 0x1EC
     - ``COV_SETS_DISCARDED``
     - 31:0
     - completed sets discarded before they were applied
     - RO
     - 0
   * - 0x1F0
     - ``COV_FALLBACK``
     - 31:0
     - subbands of sets that fell back to quiescent weights
     - RO
     - 0
   * - 0x1F4
     - ``COV_SATURATED``
     - 31:0
     - adapted weights limited to 16 bits
     - RO
     - 0
   * - 0x1F8
     - ``COV_ADAPTED``
     - 31:0
     - periods that used a set
     - RO
     - 0
   * - 0x1FC
     - ``COV_SETS``
     - 31:0
     - sets completed
     - RO
     - 0
   * - 0x2C0
     - ``COV_ROUNDS_DROPPED``
     - 31:0
     - rounds completed while the solver was not ready, and not solved
     - RO
     - 0
   * - 0x2C4
     - ``COV_CLAMPED``
     - 31:0
     - clamps in the solver's scaling
     - RO
     - 0
   * - 0x2C8
     - ``COV_NONPOSITIVE``
     - 31:0
     - directions whose ``w^H u`` was not positive, which kept their
       quiescent weights
     - RO
     - 0

Covariance records dropped are counted in ``RING_DROPS`` of channel 4. The
covariance counters are 32 bits wide, wrap, are cleared only by reset, and
read their new value from the second clock after the event.

.. list-table:: Record rings, channel c at 0x200 + 0x20 x c (0 path, 1 drain, 2 snapshot), channel 3 (coherent) at 0x280 and channel 4 (covariance) at 0x2A0
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x00, 0x04
     - ``RING_BASE_LO``, ``RING_BASE_HI``
     - 31:0
     - ring base address
     - RW D
     - 0
   * - 0x08
     - ``RING_SIZE``
     - 31:0
     - ring size
     - RW D
     - 0
   * - 0x0C
     - ``RING_READ``
     - 31:0
     - host read pointer
     - RW D
     - 0
   * - 0x10
     - ``RING_WRITE``
     - 31:0
     - hardware write pointer
     - RO
     - 0
   * - 0x14
     - ``RING_ADMIT``
     - 31:0
     - admit pointer
     - RO
     - 0
   * - 0x18
     - ``RING_DROPS``
     - 31:0
     - records dropped
     - RO
     - 0

.. list-table:: Record error, counters and statistics
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
   * - 0x260
     - ``DMA_ERROR``
     - 2:0, 5:4
     - channel and response of the last error
     - RO
     - 0
   * - 0x264, 0x268
     - ``DMA_ERROR_ADDR_LO``, ``_HI``
     - 31:0
     - burst address of the last error
     - RO
     - 0
   * - 0x300 to 0x318
     - ``TRIGGERS``, ``VALID``, ``INVALID``, ``PAUSED``, ``SLIPS``,
       ``CANCELLED``, ``TABLE_FULL``
     - 31:0
     - period counters, one word each in this order
     - RO
     - 0
   * - 0x31C
     - ``LAST_PERIOD``
     - 31:0
     - number of the last opened period
     - RO
     - 0
   * - 0x400 + 0x10 x l
     - ``LANE_POWER``
     - 31:0
     - mean power of lane l in the last period
     - RO
     - 0
   * - 0x404 + 0x10 x l
     - ``LANE_VARIANCE``
     - 31:0
     - variance of lane l in the last period
     - RO
     - 0
   * - 0x408 + 0x10 x l
     - ``LANE_COUNTS``
     - 15:0, 31:16
     - saturated codes and dropouts of lane l in the last period
     - RO
     - 0
   * - 0x500 + 4 x s
     - ``SLOT_FLOOR``
     - 31:0
     - last noise floor of slot s
     - RO
     - 0

The meaning and format of each unit setting and statistic, beyond its width,
are given in the section of the unit that uses it. The period counters are
defined in the section on periods and validity, and the ring pointers in the
record writer's section. The snapshot, detection, excision and ZC fields are
copied into the period entry at the ``BW_CFG_*`` positions of the shared
definitions.
