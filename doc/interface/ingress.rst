Lane ingress
------------

bw_ingress conditions the 16 lanes before the forward transform. It registers
the lane samples once, converts them to the stream format, removes the DC
offset of each lane, replaces dropped samples by zero and cancels one
narrowband tone. Beside the data path it keeps per-lane statistics for every
period, decides lane health and posts the lane mask and the lane flags of each
period to the period table. It takes one sample per lane on every clock and
never stalls.

In this section a clock is named by the sample whose framer sideband is on the
unit's ``s_*`` inputs in that clock (the input clock of the sample). The lane
data of that sample were on ``s_lane_tdata`` one clock earlier. A register
that is said to hold a value "from clock t" changes at the edge that ends
clock t-1. N is 2 to the power L, where L is ``cfg_log2n``.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_lane_tvalid``, ``s_lane_tdata``
     - in
     - LANES, 32 x LANES
     - Lane samples from the block's ports.
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``
     - in
     - 1, 1, 3, 12
     - Framer stream. It describes the lane sample of the previous clock.
   * - ``m_valid``, ``m_sop``, ``m_tag``, ``m_index``, ``m_data``
     - out
     - 1, 1, 3, 12, 32 x LANES
     - Conditioned stream to bw_fft.
   * - ``cfg_*``
     - in
     - see below
     - Settings from bw_csr, see Held settings.
   * - ``cmd_unmask``
     - in
     - LANES
     - One-clock pulse from the host that clears the named mask bits.
   * - ``table_mask``
     - in
     - 8 x LANES
     - Lane mask of every period table entry.
   * - ``mask_post_valid``, ``mask_post_tag``, ``mask_post_lanes``
     - out
     - 1, 3, LANES
     - Lane mask of a period, for its table entry.
   * - ``flag_valid``, ``flag_tag``, ``flag_dropout``, ``flag_saturation``
     - out
     - 1, 3, LANES, LANES
     - Lane flags of a period, for its table entry.
   * - ``tone_hint_valid``, ``tone_hint_bin``, ``tone_hint_tag``
     - in
     - 1, 12, 3
     - Strongest zeroed bin of a period and the period's tag, from bw_excise.
   * - ``fft_flag_valid``, ``fft_flag_tag``, ``fft_flag_overflow``
     - in
     - 1, 3, LANES
     - Overflow post of a frame, from bw_fft.
   * - ``lane_mask``, ``lane_power``, ``lane_variance``
     - out
     - LANES, 32 x LANES, 32 x LANES
     - Register outputs, see Lane statistics.
   * - ``lane_sat_count``, ``lane_drop_count``
     - out
     - 16 x LANES, 16 x LANES
     - Register outputs, see Lane statistics.
   * - ``event_lane_masked``
     - out
     - 1
     - One-clock pulse when the hardware masks a lane.
   * - ``tone_state``, ``tone_freq``
     - out
     - 2, 32
     - Register outputs, see Tone canceller.

Held settings
~~~~~~~~~~~~~

The unit works on a held copy of the ingress settings: ``cfg_dc_shift``,
``cfg_sat_limit``, ``cfg_drop_limit``, ``cfg_var_floor``,
``cfg_tone_enable``, ``cfg_tone_gain``, ``cfg_tone_release_level`` and
``cfg_tone_release_periods``. ``cfg_log2n`` is not part of it. The copy of
input clock t, H(t), is defined as follows:

* H(t) is the value on the ``cfg_*`` ports in clock t when ``s_valid`` is low
  in clock t, or when ``s_valid`` and ``s_sop`` are both high in clock t.
* Otherwise H(t) = H(t-1).
* In the first clock after reset, H(t-1) stands for the reset values of the
  ingress registers (DC shift 8, both limits 0xFFFF, floor 0 and every
  canceller setting 0).

Because a period opens with ``s_sop`` and ends before the next ``s_sop`` or
the next clock with ``s_valid`` low, H is constant over the input clocks of a
period. A setting that changes on the ports while a period runs reaches the
unit when the next period opens, or in the first clock with ``s_valid`` low
if that comes first.

Wherever this section names a ``cfg_*`` setting of the list, it means H. Work
that happens in an input clock t uses H(t): the conditioning of the sample and
the DC update of clock t, the clearing of the DC registers, and the clock by
clock rules of the canceller (the start, the hint test and the switch off with
``cfg_tone_enable`` low). The end-of-period work of a complete period uses
H(E), the copy of its last input clock E, even when it runs during the next
period:

* the breach test of the lane statistics,
* the frequency step, the state change and the release test of the canceller,
  which take effect at E+64 (whether the canceller is still on in clock E+63
  remains a clock by clock rule).

A cut period has no end-of-period work that uses a setting.

Data path
~~~~~~~~~

The output stream is the input stream delayed by exactly 8 clocks. ``m_valid``,
``m_sop``, ``m_tag`` and ``m_index`` are the framer sideband of the input clock
8 clocks earlier. While ``m_valid`` is low, ``m_data`` is zero.

Each lane sample is converted and conditioned in this order:

#. The codes are I = ``tdata[11:0]`` and Q = ``tdata[27:16]``, both 12-bit
   two's complement. A sample with ``tvalid`` high and I or Q equal to -2,048
   or +2,047 is saturated. A sample with ``tvalid`` low is dropped.
#. Each component is shifted into the 16-bit format, x = code x 16 (code << 4).
#. The DC estimate is removed. With d the lane's DC register (below),
   y = sat16(x - ((d + 2^15) >> 16)), where >> is an arithmetic shift and
   sat16 clamps to -32,768 and +32,767.
#. The canceller term c (see Tone canceller) is subtracted,
   out = sat16(y - c). With the canceller off, c is zero and out equals y.
#. A dropped sample gives out = 0 on both components.

The output packs ``{Q[15:0], I[15:0]}`` per lane, lane i in bits ``32i+31`` to
``32i``.

DC tracking
~~~~~~~~~~~

Each lane has one 32-bit signed DC register per component, reset to zero. The
register holds the DC offset in units of 2^-16 of the 16-bit format. With
s = ``cfg_dc_shift`` between 1 and 15, the registers are updated after every
sample that has ``s_valid`` high and is neither dropped nor saturated:

   d' = d - (d >> s) + (x << (16 - s))

The update of a sample is used from the next sample on, so y of a sample uses
d before that sample's update. Dropped and saturated samples freeze both
components. With ``cfg_dc_shift`` = 0 the DC registers are cleared and held at
zero, so DC removal is off and y = x. This holds from the first input clock
whose H has a shift of 0, so the first sample of a period that opens with a
newly applied shift of 0 already has y = x.

A lane sample that belongs to no period, for example while the block is
disabled, has ``s_valid`` low and leaves the DC registers unchanged. The
clearing still applies in such clocks, so a commit of ``DC_SHIFT`` = 0 while
the block is disabled clears the registers even if a later commit sets a
nonzero shift before the next period opens.

Lane statistics
~~~~~~~~~~~~~~~

A period starts at an input clock with ``s_valid`` and ``s_sop`` high. It is
complete when its sample with ``s_index`` = N-1 arrives. It is cut when, before
that, a clock arrives with ``s_valid`` low or with ``s_sop`` high. Samples with
``s_valid`` high outside a period pass the data path but count nowhere. The
last input clock of a period (sample N-1, or the clock before the cut) is
called E below.

For every period and lane the unit accumulates over the period's samples, with
a dropped sample counted as I = Q = 0:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Width
   * - SI, SQ
     - sum of the I codes, sum of the Q codes
     - 24 bits, signed
   * - P
     - sum of I^2 + Q^2 of the codes
     - 36 bits, unsigned
   * - sat
     - number of saturated samples
     - 13 bits
   * - drop
     - number of dropped samples
     - 13 bits

The statistics of a complete period are computed from these exactly as
follows, with >> a right shift of the non-negative values:

.. list-table::
   :header-rows: 1

   * - Result
     - Formula
     - Width
   * - power
     - P >> L
     - 32
   * - variance
     - (P - ((SI^2 + SQ^2) >> L)) >> L
     - 32
   * - breach
     - sat > ``cfg_sat_limit``, or drop > ``cfg_drop_limit``, or variance <
       ``cfg_var_floor``
     - 1

The register outputs ``lane_power``, ``lane_variance``, ``lane_sat_count`` and
``lane_drop_count`` hold the results of the last complete period. The lanes are
computed one after the other, and lane l holds its new values from clock
E+11+l on. A cut period changes none of them.

Lane health and masking
~~~~~~~~~~~~~~~~~~~~~~~

Each lane has a breach history bit, reset to zero. When a period completes,
a lane whose breach is set in this period and in its history bit is masked,
and the history bit takes the period's breach. A cut period leaves the
history unchanged and masks nothing. Lanes that the hardware masks hold their
``lane_mask`` bit from clock E+30 on. ``event_lane_masked`` is high in clock
E+30 when at least one of these lanes was clear in ``lane_mask`` in clock E+29.

Only the host clears a mask bit, with ``cmd_unmask``. A bit that the hardware
sets in the same clock as a host unmask stays set:

   lane_mask' = (lane_mask & ~cmd_unmask) | hardware_set

A ``LANE_UNMASK`` write reaches the unit in the clock after the one at whose
end it takes effect (see Registers, Commands). For a lane that the hardware
masks at the end of a period, a write that takes effect at the end of clock
E+28 or earlier therefore leaves the lane masked, and a write at the end of
E+29 or later unmasks it. An unmask leaves the history bit as it is, so a lane
that breached in its last complete period is masked again when it breaches
in the next one. A pulse on a lane that is not masked has no effect.

For every period, the unit posts the lane mask to the period's entry at input
clock S+40, where S is the input clock of the period's ``s_sop``, that is 32
clocks after the ``sop`` leaves bw_ingress. ``mask_post_lanes`` is
``lane_mask`` as it stands in that clock. A lane that breaches in periods P-1
and P is therefore masked in the entry of period P+1. A host unmask applies to
every period whose post comes after it. The post at input clock S+40 shows an
unmask whose write takes effect at the end of clock S+38 or earlier. A write
at the end of S+39 or later misses it.

Period flags
~~~~~~~~~~~~

For every period, complete or cut, the unit posts the lane flags at clock E+2.
``flag_dropout`` of a lane is set when the period had a dropped sample on it,
and ``flag_saturation`` when it had a saturated sample.

Tone canceller
~~~~~~~~~~~~~~

The canceller removes one tone from every lane. A shared numerically
controlled oscillator (NCO) runs at the tone frequency. Each lane correlates
its DC-free samples y with the NCO over each period to estimate the tone's
complex amplitude, and subtracts that amplitude times the NCO over the next
period. A frequency-locked loop corrects the NCO from the phase drift between
the two halves of each period. The estimate is always taken from y, before the
subtraction, so it sees the whole tone.

The canceller has three states, reported in ``tone_state``.

.. list-table::
   :header-rows: 1

   * - Value
     - State
     - Meaning
   * - 0
     - off
     - Nothing is subtracted. Reset state.
   * - 1
     - acquiring
     - Running, frequency error not yet small.
   * - 2
     - locked
     - Running, last frequency error below 1/32 bin.

NCO
^^^

The NCO has a 32-bit phase accumulator phi and a 32-bit frequency register f,
both reset to zero. ``tone_freq`` is f, in units of 2^-32 cycles per sample,
so bin k of an N-point transform is k << (32 - L). Phi advances on every
clock, whatever the stream does: phi(t+1) = phi(t) + f(t) mod 2^32. The sample
of input clock t uses phi(t).

The NCO output of a phase is c = T(a + 256 mod 1024) and s = T(a), with
a = phi[31:22]. T is a quarter-wave table. For a = 256q + r, with q = a[9:8]
and r = a[7:0]:

.. list-table::
   :header-rows: 1

   * - q
     - T(a)
   * - 0
     - Q(r)
   * - 1
     - Q(256 - r)
   * - 2
     - -Q(r)
   * - 3
     - -Q(256 - r)

with Q(i) = round(32,767 sin(pi i / 512)) for i = 0 to 256. No entry lies
within 10^-6 of a rounding tie, so any correct rounding of the formula gives
the same table.

Correlation
^^^^^^^^^^^

For every sample of a period, on each lane, the unit forms

   rI = (yI c + yQ s + 2^14) >> 15,  rQ = (yQ c - yI s + 2^14) >> 15

which are 18-bit signed values (y is zero for a dropped sample). It sums them
into Z1 for the first half of the period (``s_index`` < N/2) and into Z2 for
the second half. Z1 and Z2 are 29-bit signed complex sums. When the period
completes, the lane's new amplitude estimate is

   A = sat17((Z1 + Z2 + 2^(L-1)) >> L)

for each component, where sat17 clamps to -65,536 and +65,535.

Cancellation
^^^^^^^^^^^^

A period is tracked when the canceller is on from clock S+1, where S is the
input clock of its ``sop``, until clock E+4 without going off in between. A
period that opened while the canceller was off, including the period before a
start, is never tracked, because its correlation used another frequency.

Every lane keeps a stored amplitude, reset to zero. When a tracked period
completes, each lane that had neither a dropped nor a saturated sample in the
period replaces its stored amplitude with the new estimate, from clock E+5 on.
A lane with a dropped or saturated sample keeps its last good amplitude. A cut
period replaces nothing.

Each period is cancelled with the stored amplitudes as they stand in clock
S+4, where S is its ``sop`` input clock, for its whole length. With A the
amplitude and (c, s) the NCO output of the sample:

   cI = (AI c - AQ s + 2^14) >> 15,  cQ = (AI s + AQ c + 2^14) >> 15

and the output is sat16(y - c) as given under Data path. The amplitudes of
masked lanes are kept and used too, because bw_beam removes those lanes.

Coarse frequency
^^^^^^^^^^^^^^^^

A tone that overflows the forward transform leaves no bin that can be trusted,
because the bins of such a frame come from saturated butterflies. For a start
from such a frame the unit measures the tone's frequency from the samples
instead, at two lags. Over every period, each lane sums the products of each
sample with the sample one before it and with the sample 16 before it:

   RI += aI(n) aI(n-1) + aQ(n) aQ(n-1),  RQ += aQ(n) aI(n-1) - aI(n) aQ(n-1)

   PI += aI(n) aI(n-16) + aQ(n) aQ(n-16),  PQ += aQ(n) aI(n-16) - aI(n) aQ(n-16)

with a = y >> 4, an arithmetic shift that gives 12-bit signed values. n runs
over the samples of the period from ``s_index`` = 1 on for R and from
``s_index`` = 16 on for P, and a pair is left out when either of its samples
is dropped or saturated. RI, RQ, PI and PQ are 37-bit signed and restart with
every period.

The lag-one sum alone is not enough, because everything else on the lanes
adds its own correlation to it. A sounding signal whose reference fills L of
the N bins around bin k adds about sin(pi L/N) / (L sin(pi/N)) of its power
at the angle 2 pi k/N, so against a tone 20 dB stronger it turns the angle by
up to 0.01 rad, which is 1.6 bins at N = 1,024 and 6.5 bins at N = 4,096.
The lag-16 sum turns sixteen times faster with frequency, so the same
disturbance moves its estimate sixteen times less, at most 0.41 bins at
N = 4,096. It repeats every N/16 bins, and the lag-one estimate picks the
repeat.

When a period completes, the unit adds the lane sums of the lanes that are
unmasked in it (``table_mask`` of the period's tag, read at E+4) into the
48-bit signed sums R and P. Each is normalized and turned into an angle
exactly as D in steps 3 and 4 of the frequency loop, taken as a
sign-extended 64-bit value, which gives theta1 from R and theta16 from P.
With f1 = theta1 << 16 modulo 2^32, the coarse frequency of the period is

* zero, if R is zero,
* f1, if R is not zero and P is zero,
* otherwise f1 + (e >> 4) modulo 2^32, where e = (theta16 << 16) - (f1 << 4)
  modulo 2^32, taken as a 32-bit signed value, with an arithmetic shift.

The coarse frequency is in the units of f, and its low 12 bits are zero. The
unit keeps one coarse frequency per period tag, and the one of a complete
period is stored under its tag from clock E+72 on. A cut period stores
nothing.

The unit also keeps one overflow bit per period tag. When bw_fft posts a
frame (``fft_flag_valid``), the bit of ``fft_flag_tag`` takes the OR of
``fft_flag_overflow`` over the lanes that are unmasked in that period
(``table_mask`` of the tag, in the post's clock), from the next clock on.
Both per-tag tables are zero after reset.

Start
^^^^^

bw_excise sends the strongest bin that it zeroed in a period as a hint, with
the period's tag g. A hint is overflowed when the overflow bit of g is set in
the hint's clock. The unit keeps the bin b1, the clock and the overflow bit of
the last hint. A new hint with bin b2 starts the canceller when all of these
hold:

* the canceller is off and ``cfg_tone_enable`` is high,
* a previous hint exists and arrived at most N + N/2 clocks before,
* the new hint or the previous one is overflowed, or b2 equals b1, b1 + 1 or
  b1 - 1, modulo N.

A tone midway between two bins can make the strongest bin alternate between
them, and it still starts. When the new hint or the previous one is
overflowed, the start frequency f0 is the coarse frequency of g as it stands
in the hint's clock. Otherwise it is the centre of the bin when b2 = b1, and
the midpoint of the two bins when they differ:

.. list-table::
   :header-rows: 1

   * - Case
     - f0
   * - b2 = b1
     - b1 << (32 - L)
   * - b2 = b1 + 1 mod N
     - (2 b1 + 1) << (31 - L), modulo 2^32
   * - b2 = b1 - 1 mod N
     - (2 b2 + 1) << (31 - L), modulo 2^32

A start waits for the next input clock S with ``s_valid`` and ``s_sop`` high.
From S+1 on, f = f0, the state is acquiring, every stored amplitude is zero
and the release count is zero. The period that opens at S therefore
subtracts nothing. A later qualifying hint before S replaces f0. Every hint
updates b1, its clock and its overflow bit, whatever the state.

Because f changes at S+1, the first sample that sees f0 is the one at S+2.
The samples at S and S+1 use phases that still advance by the old frequency,
phi(S) and phi(S+1) = phi(S) + f(S), and phi(S+2) = phi(S+1) + f0. These
phases enter the correlation of the start period, which is tracked.

Frequency loop
^^^^^^^^^^^^^^

When a tracked period completes, and no lane that is unmasked in it
(``table_mask`` of the period's tag, read at E+4) had a dropped or saturated
sample, the unit measures the drift between the half-period correlations of
each lane and sums it over the unmasked lanes. Multiplying each lane's second
half by the conjugate of its own first half keeps the sum from cancelling when
the lane amplitudes add to zero, for example a tone arriving at 30 degrees on a
half-wavelength array. A frequency error of e bins turns the second half by pi
e against the first, so a half-bin error reads as pi/2 and is unambiguous.

#. For each lane, h is the index of the highest set bit of the OR of
   v ^ (v >> 28) over the four 29-bit components v of Z1 and Z2 (h = -1 when
   all are zero). The lane shift is u = max(0, h - 14), and z1 = Z1 >> u,
   z2 = Z2 >> u are 16-bit signed.
#. Each unmasked lane adds z2 conj(z1) << 2u to the 64-bit signed sum D:
   DI += (z2I z1I + z2Q z1Q) << 2u, DQ += (z2Q z1I - z2I z1Q) << 2u.
#. If D is not zero, h is the index of
   the highest set bit of (DI ^ (DI >> 63)) | (DQ ^ (DQ >> 63)), t =
   max(0, h - 21), and x = DI >> t, y = DQ >> t.
#. A vectoring CORDIC gives the angle theta, a 16-bit signed value in units
   of pi/32,768. If x < 0, then x and y are negated and z starts at +32,768
   when the original y was zero or positive and at -32,768 otherwise, and
   else z starts at 0. Then for i = 0 to 13: if y >= 0, x, y, z become
   x + (y >> i), y - (x >> i), z + K(i), else x - (y >> i), y + (x >> i),
   z - K(i). The values are wide enough that nothing wraps. theta is z
   modulo 2^16, as a signed value. K(0) to K(13) are 8192, 4836, 2555, 1297,
   651, 326, 163, 81, 41, 20, 10, 5, 3, 1.
#. The frequency becomes f + ((theta << (17 - L)) >> g) modulo 2^32, with
   g = ``cfg_tone_gain`` and an arithmetic shift. With g = 0 a single step
   corrects the measured error.
#. The state becomes locked when the magnitude of theta is below 1,024, and
   a locked canceller returns to acquiring when it is 4,096 or more. When D
   is zero, neither the frequency nor the state changes.

Release
^^^^^^^

The release test runs in the same periods as the frequency loop, including
those where D is zero. It sums the power of the new amplitude estimates over
the unmasked lanes, M = sum of (AI^2 + AQ^2), saturated to 2^32 - 1. When M <
``cfg_tone_release_level`` the release count increases by one, and otherwise
it returns to zero. When the count reaches ``cfg_tone_release_periods`` (or
1, when that is zero), the canceller goes off.

The frequency update, the state change and the release of a period take effect
together, from clock E+64 on, provided the canceller is still on in clock E+63.
A release also clears every stored amplitude from E+64 on, so the first period
whose ``sop`` comes after that subtracts nothing. When ``cfg_tone_enable`` is
low, the canceller is off and every stored amplitude is zero from the next
clock on, and a pending start is dropped. The period that is running when the
canceller goes off keeps subtracting its amplitudes to its end. f keeps its
last value when the canceller goes off.

With the canceller off, or never started, the output is bit-identical to the
output of the same unit without a canceller.
