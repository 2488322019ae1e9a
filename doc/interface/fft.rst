Forward transforms
------------------

bw_fft holds ``LANES`` radix-2² single-path delay-feedback (R2²SDF) forward
FFTs that run in lockstep, one sample per lane per clock, with no stall. All
lanes share one set of frame counters and twiddle tables. The transform is a
decimation-in-frequency FFT of N = 2^n points, with n = ``cfg_log2n`` (10, 11
or 12). Smaller sizes bypass the leading stages of the pipeline. Samples enter
in natural order and bins leave in bit-reversed order. Every value is a 16-bit
two's-complement integer, and every stage rounds to nearest and saturates.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cfg_log2n``
     - in
     - 4
     - log2 N. Static while a frame is in the unit.
   * - ``table_cfg``
     - in
     - 8 x ``BW_CFG_W``
     - Period table configuration, read by tag (``BW_CFG_FFT_SCALE``).
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``
     - in
     - 1, 1, 3, 12
     - Input sideband. ``s_index`` is not used.
   * - ``s_data``
     - in
     - 32 x ``LANES``
     - Lane i in bits 32i+31 to 32i, packed ``{Q, I}``.
   * - ``m_valid``, ``m_sop``, ``m_tag``
     - out
     - 1, 1, 3
     - The input sideband, delayed by the latency.
   * - ``m_index``
     - out
     - 12
     - Bin number k of the output bin.
   * - ``m_data``
     - out
     - 32 x ``LANES``
     - Output bins, packed as the input.
   * - ``flag_valid``, ``flag_tag``
     - out
     - 1, 3
     - End of a period's output frame.
   * - ``flag_overflow``
     - out
     - ``LANES``
     - Saturation in the frame, one bit per lane.

Frames and order
~~~~~~~~~~~~~~~~

A frame starts with a sample that has ``s_valid`` and ``s_sop`` high, and the
sample that arrives p clocks later has position p. The frame ends after
position N-1, or earlier when ``s_valid`` falls or the next ``s_sop`` arrives,
and it is then short. bw_fft does not stall and does not look at ``s_valid``
inside the datapath. It delays ``s_valid``, ``s_sop`` and ``s_tag`` by exactly
the latency L(N) given below, so output position p of a frame leaves in the
clock L(N) clocks after input position p entered.

Bins leave in bit-reversed order. Output position p carries bin
k = bitrev_n(p), where bitrev_n reverses the n low bits, and ``m_index`` is k.
``m_index`` is counted from ``m_sop`` and is meaningful only with ``m_valid``.

Stages
~~~~~~

A transform of N = 2^n points runs n radix-2 stages. Stage s, for s = 0 to
n-1, has the span D = N / 2^(s+1) and combines positions p and p + D. The kind
of a stage is fixed by its span, so the stages of a smaller N are the trailing
stages of a larger one.

* A span with log2 D odd (2,048, 512, 128, 32, 8, 2) is a BF2I stage, a plain
  butterfly.
* A span with log2 D even (1,024, 256, 64, 16, 4, 1) is a BF2II stage. It
  turns the second operand by -j in the second half of every block of 4D, and
  it is followed by a twiddle multiply when D >= 4.

At N = 2,048 the first stage has the span 1,024. Its -j condition is never met
for positions below 2,048, so it is the radix-2 first stage, and its twiddle
multiply applies the radix-2 twiddles of a 2,048-point transform.

Bit s of the period's ``BW_CFG_FFT_SCALE`` field sets the scaling of stage s.
Bits n to 11 are ignored. Each stage reads its own bit from the entry of the
frame's tag when the frame's start reaches that stage, so frames with
different schedules can follow each other without a gap.

.. list-table:: Stage s and its span
   :header-rows: 1

   * - N
     - Stage 0
     - Stage 1
     - Stage 2
     - Stages 3 to n-1
     - Twiddle multiplies after
   * - 4,096
     - 2,048 (BF2I)
     - 1,024 (BF2II)
     - 512 (BF2I)
     - 256, 128, ..., 1
     - stages 1, 3, 5, 7, 9
   * - 2,048
     - 1,024 (radix-2)
     - 512 (BF2I)
     - 256 (BF2II)
     - 128, 64, ..., 1
     - stages 0, 2, 4, 6, 8
   * - 1,024
     - 512 (BF2I)
     - 256 (BF2II)
     - 128 (BF2I)
     - 64, 32, ..., 1
     - stages 1, 3, 5, 7

Arithmetic
~~~~~~~~~~

A frame is processed as an array x[0..N-1] of complex values with 16-bit
signed components, x[p] being the input sample at position p (I in bits 15:0
and Q in bits 31:16 of its lane). Stages are applied in order s = 0 to n-1,
and the output bin at position p is the final x[p]. In the rules below,
b_w(p) = floor(p / w) mod 2, ``>>`` is an arithmetic right shift, and
sat16(v) limits v to -32,768 to 32,767.

For every position p with b_D(p) = 0, stage s computes, with a = x[p] and
c = x[p + D]:

#. The second operand of a BF2II stage is turned by -j where b_2D(p) = 1,
   c' = (c.Q, -c.I). Otherwise c' = c. The turn is exact (17 bits).
#. The 17-bit sum u = a + c' and difference v = a - c', for I and Q.
#. Each of the four 17-bit components w is quantized. With scale bit s set,
   q = sat16((w + 1) >> 1), rounded half up. The limit takes effect only for
   w = 65,535, which needs an operand at -32,768. With the bit clear,
   q = sat16(w).
#. x[p] takes the quantized sum and x[p + D] the quantized difference.

After a BF2II stage with D >= 4, every position p is multiplied by the twiddle
of exponent e(p) = (p mod D) x (b_2D(p) + 2 b_D(p)) x (1024 / D), which is
below 3,072. With (C, S) = T(e(p)) from the twiddle table and x[p] = (a.I, a.Q):

#. The two 33-bit sums, exact from 32-bit products:
   r = a.I x C + a.Q x S and i = a.Q x C - a.I x S.
#. x[p] = (sat16((r + 2^14) >> 15), sat16((i + 2^14) >> 15)).

This is the product of x[p] with exp(-j 2 pi e / 4,096) in Q15, rounded half
up. The saturations in step 3 of the butterfly and in the twiddle multiply are
the only ones in the unit. The result of an unscaled N-point transform is the
DFT X[k] = sum x[m] exp(-j 2 pi m k / N), and each scaled stage halves it.

Twiddle table
~~~~~~~~~~~~~

For e = 0 to 4,095, T(e) = (C, S) with

* C = lim(round(32768 x cos(2 pi e / 4096))),
* S = lim(round(32768 x sin(2 pi e / 4096))),

where round is to the nearest integer (no value of the table is a tie) and lim
limits to -32,767 to 32,767 at both ends. The limit changes every entry that
rounds to +32,768 or -32,768, not only the exact values 1 and -1:

* C for e = 4,093 to 4,095 and 0 to 3 (+32,768 becomes 32,767),
* C for e = 2,045 to 2,051 (-32,768 becomes -32,767),
* S for e = 1,021 to 1,027 (+32,768 becomes 32,767),
* S for e = 3,069 to 3,075 (-32,768 becomes -32,767).

The exponents 2,045 to 2,051 occur in the twiddle multiplies of the 2,048 and
4,096-point transforms, so a model that leaves C at -32,768 there differs from
the hardware by one unit in some bins. The script ``scripts/gen_twiddle.py`` writes the first octant (e = 0 to
512) into ``rtl/xform/bw_xform_twiddle_table.vh``, and the hardware unfolds the
other octants by symmetry. The script checks that the unfolded table equals
the formula for every e, so you can model the table from the formula alone.
bw_ifft uses the same table.

Overflow flag
~~~~~~~~~~~~~

Any saturation in the computation of a lane's frame (step 3 of a butterfly,
scaled or not, or a twiddle multiply) sets that lane's overflow bit of the
frame. In the clock after the last bin of a frame's output, bw_fft posts
``flag_valid`` with the frame's ``flag_tag`` and ``flag_overflow``. The
last bin is position N-1, or for a short frame the last position before
``m_valid`` fell or the next ``m_sop`` arrived. Every frame whose ``s_sop``
entered is posted exactly once, full or short, and the post also tells
bw_framer that the frame has left the unit.

Latency
~~~~~~~

Each stage takes D + 2 clocks, each twiddle multiply 3, and the input and
output registers one each. With t(n) = floor((n - 1) / 2) twiddle multiplies,

L(N) = N + 2n + 3 t(n) + 1.

.. list-table::
   :header-rows: 1

   * - N
     - L(N), clocks
   * - 1,024
     - 1,057
   * - 2,048
     - 2,086
   * - 4,096
     - 4,136

Short frames, restarts and size changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stage keeps a position counter that restarts when a frame's start
reaches it and otherwise runs on every clock, whether or not ``s_valid`` is
high. A short frame therefore passes with the same latency, its sideband and
flag post come out as for a full frame, and nothing waits for the missing
samples. The bins of a short frame are undefined.

A frame is computed exactly as above when it is full and every ``s_sop`` that
enters before its last bin leaves enters a multiple of N clocks after its own.
A start at any other time restarts each stage when it reaches it, and the bins
and overflow bits of the frames that are still in the unit are undefined. The
frame that the start begins is exact if it meets the rule itself. The
sideband, the ``m_index`` count and the flag posts keep their timing in every
case.

``cfg_log2n`` may change only while no frame is in the unit. The unit takes
it through a register, so the first sample of the next frame must enter at
least one clock after the change. That frame is exact.

While ``rst`` is high, ``m_valid`` and ``flag_valid`` are low. After reset the
unit emits no ``m_valid`` until the first frame that entered after reset
reaches the output.

Delay lines
~~~~~~~~~~~

The feedback loop of a stage of span D is D clocks long. The butterfly takes
two of them, so the delay line holds D - 2 samples. A sample is the data of
every lane (33 bits a lane, the overflow bit included) and its sideband of
5 bits. A line of more than 4,096 bits is one single-port RAM through the RAM
wrapper, with words of two samples and reads and writes on alternate clocks,
and the shorter lines are registers. With 16 lanes the stages of span 16 and
above use RAMs.

.. list-table:: Delay line RAMs at 16 lanes
   :header-rows: 1

   * - Span D
     - Words
     - Word width, bits
   * - 2,048
     - 1,022
     - 1,066
   * - 1,024
     - 510
     - 1,066
   * - 512, 256, 128, 64, 32, 16
     - 254, 126, 62, 30, 14, 6
     - 1,066

A line of D - 2 samples in W words gives 2W + 1 clocks through the RAM and one
output register. The line keeps a bit that is set once every word has been
written after reset, and until then it returns no ``valid``, so RAM contents
from before reset never reach the outputs.
