Beamforming
-----------

bw_beam forms one beam per slot from the excised bins of all lanes. For every
bin it multiplies each lane by a complex weight from the codebook and sums the
products over the lanes, so the unit performs LANES x SLOTS complex
multiply-accumulates per clock (256 in the shipped build). The weights depend
on the bin's subband, which corrects beam squint across the band. Bins arrive
in bit-reversed order, one bin of every lane per clock, and leave in the same
order with one bin of every slot per clock. Nothing stalls.

Weights
~~~~~~~

A weight is a complex value packed as ``{Q[15:0], I[15:0]}``. Each component
is a two's-complement fraction with one sign bit and 15 fractional bits
(Q1.15), so it ranges from -1 to 1 - 2^-15 with a step of 2^-15. The lane bins
use the same packing and are treated as plain 16-bit integers.

The codebook has two banks. Each bank holds one weight for every direction
``d`` (0 to 63), element ``e`` (0 to 15) and subband ``b`` (0 to 7). In the
reduced build only elements 0 to LANES-1 exist.

Subbands
~~~~~~~~

The subband of bin ``k`` is its top three bits for the configured N:

.. code-block:: text

   b = k >> (log2(N) - 3)

so subband 0 holds bins 0 to N/8 - 1 and subband 7 holds bins 7N/8 to N-1.
Because the bins arrive in bit-reversed order, the subband changes on every
clock.

Sweep schedule
~~~~~~~~~~~~~~

The sweep field ``BW_CFG_SWEEP`` of a period's entry holds one 3-bit entry for
every slot ``s``, in bits ``34 + 3s + 2`` to ``34 + 3s`` of the configuration.
Bit 2 enables the slot and bits 1:0 give ``hi``. An enabled slot runs
direction

.. code-block:: text

   d(s) = 16 * hi + s

so direction ``d`` always runs in slot ``d mod 16``. A disabled slot uses zero
weights, and its output is zero for every bin of the period.

Beam sum
~~~~~~~~

For a bin ``k`` of a period, with the lane inputs ``x[e]`` and the weights
``w[s][e] = W[bank][d(s)][e][b(k)]``, every slot computes its sum exactly, in
37 bits for 16 lanes:

.. code-block:: text

   P_re[s] = sum over e of ( w_I * x_I - w_Q * x_Q )
   P_im[s] = sum over e of ( w_I * x_Q + w_Q * x_I )

Lanes that are masked in the period (``table_mask`` of the period's tag) are
set to zero before the multiply, so they add nothing. The sum is then shifted,
rounded and saturated to 16 bits:

.. code-block:: text

   sh    = BW_CFG_BEAM_SHIFT                      (0 to 15)
   y     = (P + 2^(14 + sh)) >> (15 + sh)         (arithmetic shift)
   out   = min(max(y, -32768), 32767)

for each of ``P_re`` and ``P_im``. The rounding is to nearest, with halves
rounded up. With ``sh = 0`` a weight of 1 passes a lane at unit gain, so a
16-element beam whose weights all have unit magnitude can grow by up to
16 times (24 dB), and each step of ``sh`` halves the output.

The beam output ``{out_im, out_re}`` of slot ``s`` occupies bits
``32s + 31`` to ``32s`` of ``m_data``. ``m_data`` is undefined in clocks
where ``m_valid`` is low.

Saturation flag
~~~~~~~~~~~~~~~

A period's saturation flag is set if any component of any slot of any bin of
the period's frame was clipped, or if the period's weights were not ready
(see below). bw_beam posts the flag on ``flag_valid``, ``flag_tag`` and
``flag_saturation`` when the frame ends at its output. The post is a one-clock
pulse in the clock in which ``m_*`` first shows an item after the frame, which
is the next period's ``sop`` or the first clock with ``m_valid`` low. A frame
is the ``sop`` bin and the valid bins that follow it up to that point, so a
short frame is posted like a full one. A post is made for every ``sop`` that
leaves the unit.

Staging and active weights
~~~~~~~~~~~~~~~~~~~~~~~~~~

The weights of all slots, lanes and subbands for one period are held in
registers, the active set. A second register set, the staging set, is loaded
from the codebook for the next period while the current one runs, and the
active set takes it when the next period's ``sop`` enters the unit. The sop
bin is the first bin that uses the new weights. The mask and the output shift
are taken from the period's entry in the same clock.

The next period is the one whose tag follows the tag of the last ``sop`` that
entered bw_beam, in ring order (tag 0 after reset). Its load starts once both
of these hold:

* the current period's ``sop`` has entered the unit (or the unit has left
  reset), and
* the next tag's entry has been opened by bw_framer after that tag last
  entered the unit, its settings have been written, and its set decision has
  been written (``table_set_ready``).

With the covariance settings at their reset values the set decision is
written with the settings, so the load starts as it always did. A period
whose ``table_set`` is not zero loads from the set bank ``table_set_bank``
instead of the codebook, in the same order and at the same rate. Such a load
also waits for that set bank's ``set_bank_busy`` bit to be high (see Adapted
weights). The bit is already high from the clock after a set in that bank is
applied, and the wait is one clock at most.

The load reads the bank ``BW_CFG_BEAM_BANK`` and the sweep field of that
entry, which do not change while the entry is open. It reads one RAM word of
eight weights (all subbands of one direction and element) per clock, in the
order slot 0 element 0, slot 0 element 1, and so on, and it reads nothing for a
disabled slot.

The timing is exact. Let c be the clock in which the current period's ``sop``
is on ``s_*`` and o the first clock in which the next entry's ``table_open``
bit is high. The next period's weights are ready for a ``sop`` that enters in
clock max(c, o) + SLOTS x LANES + 4 or later (max(c, o) + 260 in the shipped
build). A host access to the loaded bank that bw_beam accepts in clock
max(c, o) - 1 holds the RAM port for one more clock, and the weights are then
ready one clock later. In steady operation the next entry opens about N clocks before its
``sop`` arrives, so the load finishes with a wide margin at every N.

Weights not ready
~~~~~~~~~~~~~~~~~

When a period's ``sop`` enters the unit before its load has finished, or with
a tag other than the one that was loaded, the period's weights are not ready.
This only happens after a slip or a cut-short period. Such a period is handled
deterministically:

* every slot outputs zero for every bin of the period,
* its saturation flag is posted set, so the period is invalid, and
* the load in progress is abandoned, and the next load is for the tag that
  follows the one that arrived.

Codebook access
~~~~~~~~~~~~~~~

The host reaches the codebook through the ``cb_*`` port from bw_csr, one
access at a time. ``cb_addr`` is ``{direction[5:0], element[3:0],
subband[2:0]}`` and ``cb_bank`` selects the bank. A request is accepted in a
clock in which ``cb_valid`` and ``cb_ready`` are high, and bw_beam answers each
accepted request with exactly one ``cb_rsp_valid`` pulse.

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - read
     - 3 clocks after the accept, with the weight in ``cb_rsp_rdata``
   * - write
     - 3 clocks after the accept, ``cb_rsp_rdata`` is zero. The weight is
       written into its 8-weight RAM word by a read-modify-write, and the
       other seven weights of the word are unchanged.
   * - refused
     - 2 clocks after the accept, with ``cb_rsp_error`` set and
       ``cb_rsp_rdata`` zero. Nothing is written.

``cb_ready`` is high when no access is in progress. It is low while ``rst``
is high, from the accept until the response, and in the first clock in which
an entry's ``table_open`` bit is high, because that entry's settings are only
written at the end of that clock. An access is refused when its bank is busy
in the clock of the accept, or when its element does not exist in the build.
The next request can be accepted in the clock after the response.

Bank rules
~~~~~~~~~~

``bank_busy[b]`` is high while bank ``b`` is in use:

* it is the bank of the most recently opened entry, from the clock after the
  entry opens, the period table has at least one open entry, and
  ``cfg_bank`` was ``b`` in the clock before, or
* an open period whose load has not finished and whose ``sop`` has not
  entered bw_beam reads it.

``cfg_bank`` is the applied ``BEAM_BANK``. With o the first clock in which an
entry's ``table_open`` bit is high, the entry counts as the most recently
opened one from clock o+1, so in clock o the first rule still names the bank of
the entry that opened before it, if any, even if no other entry is open. A
period stops reading its bank in the first clock in which its weights are
ready, or in the clock after its ``sop`` enters bw_beam or its entry is freed.

While the block runs, every commit applies at a period opening, and the entry
that opens then takes the new ``BEAM_BANK``. The first rule therefore holds
the bank of the most recently opened entry busy for as long as the table is
not empty. After a swap the bank that was left stays busy until the last
period that reads it has loaded its weights. Once the table is empty, both
banks are free.

A commit made while the block is disabled changes ``cfg_bank`` without
opening a period. If it applies in clock a, ``cfg_bank`` takes the new value
in clock a+1, and from clock a+2 the first rule no longer holds the bank of the
most recently opened entry. That bank then stays busy only while an open
period still reads it. The new bank becomes busy in clock o+1 of the first
entry that opens with it. A later commit that selects the bank of the most
recently opened entry again makes the first rule hold that bank busy from the
second clock after the commit applies, as long as the table is not empty.

bw_csr refuses an access to the applied ``BEAM_BANK`` on its own, because the
next period to open will read that bank, and after a commit made while the
block is disabled bw_beam does not hold it busy until that period opens.

To change weights while the block runs, you write the bank that is not busy,
commit a swap to it, and wait for ``bank_busy`` of the old bank to fall before
you write that one.

When requests meet
~~~~~~~~~~~~~~~~~~

Codebook write against a period opening
   A write to bank ``b`` that is accepted in the clock before an entry with
   bank ``b`` opens completes before that period's load reads the bank, so the
   period uses the written weight. An access cannot be accepted in the clock
   after the opening, and from the next clock the bank is busy.

Bank swap and schedule step on the same boundary
   Both are fields of the same entry and are read by the same load, so the
   first bin of the period uses the new bank and the new directions.

Load against an early ``sop``
   The ``sop`` wins. The period's weights are not ready, as above.

Latency
~~~~~~~

``m_valid``, ``m_sop``, ``m_tag``, ``m_index`` and ``m_data`` in clock t + 7
describe the bin that was on ``s_*`` in clock t, in every build. The latency
is the same for full and short frames. From the clock after ``rst`` is first high
until reset ends, ``m_valid``, ``flag_valid``, ``cb_rsp_valid``, ``null_cb_ready`` and
``null_cb_rvalid`` are low, and ``bank_busy`` and ``set_bank_busy`` are zero. A reset abandons any load and access in progress and
leaves the codebook unchanged.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cfg_log2n``
     - in
     - 4
     - log2 N, for the subband
   * - ``cfg_bank``
     - in
     - 1
     - applied ``BEAM_BANK``, for the bank rules
   * - ``table_open``, ``table_cfg``, ``table_mask``
     - in
     - by tag
     - period table: open bits, settings and lane masks
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``, ``s_data``
     - in
     - 1, 1, 3, 12, 32 x LANES
     - excised bins, ``s_index`` is the natural bin number k
   * - ``m_valid``, ``m_sop``, ``m_tag``, ``m_index``, ``m_data``
     - out
     - 1, 1, 3, 12, 32 x SLOTS
     - beams
   * - ``flag_valid``, ``flag_tag``, ``flag_saturation``
     - out
     - 1, 3, 1
     - saturation post for the period table
   * - ``bank_busy``
     - out
     - 2
     - bank in use, one bit per bank
   * - ``cb_valid``, ``cb_ready``, ``cb_write``, ``cb_bank``, ``cb_addr``,
       ``cb_wdata``
     - in, out, in, in, in, in
     - 1, 1, 1, 1, 13, 32
     - codebook request
   * - ``cb_rsp_valid``, ``cb_rsp_rdata``, ``cb_rsp_error``
     - out
     - 1, 32, 1
     - codebook response
   * - ``cb_adapted``
     - in
     - 1
     - the request reads the applied set, with ``cb_valid``
   * - ``table_set``, ``table_set_bank``, ``table_set_ready``
     - in
     - 8, 1, 1 by tag
     - set decision of each period
   * - ``set_applied_valid``, ``set_applied_bank``
     - in
     - 1, 1
     - applied set and its set bank, from bw_framer
   * - ``set_wr_valid``, ``set_wr_bank``, ``set_wr_enable``, ``set_wr_addr``,
       ``set_wr_data``
     - in
     - 1, 1, 8, 10, 256
     - set write from bw_null
   * - ``set_bank_busy``
     - out
     - 2
     - set bank in use, one bit per set bank
   * - ``null_cb_valid``, ``null_cb_ready``, ``null_cb_bank``,
       ``null_cb_addr``
     - in, out, in, in
     - 1, 1, 1, 10
     - solver codebook read, ``{direction, element}``
   * - ``null_cb_rvalid``, ``null_cb_rdata``
     - out
     - 1, 256
     - solver read data

Adapted weights
~~~~~~~~~~~~~~~

bw_beam holds two set banks of adapted weights beside the codebook. Each set
bank holds one weight for every direction, element and subband, in the
packing of the codebook. A set bank is eight RAMs, one per subband, of
64 x LANES words of 32 bits, so bw_null can write one subband without
touching the others.

bw_null writes a set through the ``set_wr_*`` port. A write is never refused
and takes effect at the end of its clock. ``set_wr_enable`` has one bit per
subband, and the weight of subband b is in bits ``32b + 31`` to ``32b`` of
``set_wr_data``. The address is ``{direction[5:0], element[3:0]}``.

``set_bank_busy[b]`` is a register. It is high in the clock after one in
which set bank b holds the applied set (``set_applied_valid`` and
``set_applied_bank`` from bw_framer), an open period whose load from it has
not finished has chosen it, or a host read of it is in progress. bw_null
writes only a set bank whose bit is low, and the checker asserts it.

bw_null reads the codebook through the ``null_cb_*`` port. A read is accepted
in a clock in which ``null_cb_valid`` and ``null_cb_ready`` are high. bw_beam
raises ``null_cb_ready`` only in clocks in which neither a period load nor a
host access uses the RAM of the requested bank, so the period loads never
wait for the solver. The 256-bit word, the eight subband weights of one
direction and element, is on ``null_cb_rdata`` with ``null_cb_rvalid`` exactly
3 clocks after the accept.

A host read with ``cb_adapted`` set reads the weight of the set bank that
holds the applied set, 3 clocks after the accept. It is refused, 2 clocks
after the accept, when no set is applied in the clock of the accept. A host
write with ``cb_adapted`` set never reaches bw_beam, because bw_csr refuses
it.

Codebook memory
~~~~~~~~~~~~~~~

Each bank is one RAM of 64 x LANES words of 256 bits. Word ``{d, e}`` holds
the eight subband weights of direction ``d`` and element ``e``, subband ``b``
in bits ``32b + 31`` to ``32b``. A reset leaves the contents unchanged, and
they are undefined after power-up until the host writes them.
