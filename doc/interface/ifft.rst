Inverse transforms and delay window
-----------------------------------

bw_ifft holds ``SLOTS`` decimation-in-time R2²SDF inverse FFTs that run in
lockstep, one bin per slot per clock, with no stall. They take the bins in the
bit-reversed order in which bw_fft produced them and give the time samples in
natural order. N = 2^n follows ``cfg_log2n`` as in bw_fft, and smaller sizes
bypass the trailing stages. Every stage scales by one half, so the result is
the inverse DFT with its 1/N. Inside, the data carries 20-bit components: one
headroom bit above the 16 bits of the input and three guard bits below, which
are rounded away once, at the delay window. The window passes 1,024
consecutive samples of each slot, starting at the period's window start.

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
     - Period table configuration, read by tag (``BW_CFG_WIN_START``).
   * - ``s_valid``, ``s_sop``, ``s_tag``, ``s_index``
     - in
     - 1, 1, 3, 12
     - Input sideband. ``s_index`` is not used.
   * - ``s_data``
     - in
     - 32 x ``SLOTS``
     - Slot i in bits 32i+31 to 32i, packed ``{Q, I}``.
   * - ``m_valid``, ``m_sop``, ``m_tag``
     - out
     - 1, 1, 3
     - Window bin valid, window bin 0, period tag.
   * - ``m_index``
     - out
     - 10
     - Window bin j.
   * - ``m_data``
     - out
     - 32 x ``SLOTS``
     - Window bins, packed as the input.
   * - ``done_valid``, ``done_tag``
     - out
     - 1, 3
     - The period's window ended or will not come.
   * - ``done_complete``
     - out
     - 1
     - All 1,024 window bins were output.
   * - ``event_saturation``
     - out
     - 1
     - A window bin saturated.

Frames and order
~~~~~~~~~~~~~~~~

Frames start, end and are short as in bw_fft. Input position p of a frame
carries bin k = bitrev_n(p), which is the order of the ``fft`` and ``zc``
streams. The transform's output sample at position p is time sample p of the
inverse DFT, and it reaches the window stage L(N) clocks after input position
p entered.

Stages
~~~~~~

The transform runs n stages in the order s = 0 to n-1, with the span
D = 2^s. The kind of a stage is fixed by its span, as in bw_fft.

* A span with log2 D even (1, 4, 16, 64, 256, 1,024) is a BF2II stage, and a
  twiddle multiply precedes it when D >= 4.
* A span with log2 D odd (2, 8, 32, 128, 512, 2,048) is a BF2I stage. It turns
  the second operand by +j where b_(D/2)(p) = 1.

At N = 2,048 the last stage has the span 1,024 and is the radix-2 last stage.
At N = 1,024 the last stage has the span 512.

Arithmetic
~~~~~~~~~~

A frame is processed as an array x[0..N-1] of complex values with 20-bit
signed components in units of 2^-3 of the input. The notation is that of
bw_fft.

#. Input position p gives x[p] = (I x 8, Q x 8).
#. For s = 0 to n-1, with D = 2^s:

   a. Before a BF2II stage with D >= 4, every position p is multiplied by the
      conjugate twiddle of exponent e(p) = (p mod D) x (b_2D(p) + 2 b_D(p)) x
      (1024 / D), with (C, S) = T(e(p)) from the twiddle table of bw_fft:
      r = a.I x C - a.Q x S and i = a.Q x C + a.I x S, exact from 36-bit
      products, and x[p] = ((r + 2^14) >> 15, (i + 2^14) >> 15).
   b. For every p with b_D(p) = 0, with a = x[p] and c = x[p + D], the second
      operand of a BF2I stage is turned by +j where b_(D/2)(p) = 1,
      c' = (-c.Q, c.I). Otherwise c' = c. Then x[p] = (a + c' + 1) >> 1 and
      x[p + D] = (a - c' + 1) >> 1 for I and Q, from exact 21-bit sums.

#. The window value of position p is y = (sat16((x.I + 4) >> 3),
   sat16((x.Q + 4) >> 3)), rounded half up.

Neither the butterflies nor the twiddle multiplies can leave 20 bits, so they
do not saturate. Every stage keeps the modulus of its inputs, apart from less
than one unit of rounding, and an input modulus is at most 32,768 x sqrt(2),
so every component stays below 2^19 in magnitude. The window rounding is the
only saturation. A component of the inverse DFT can exceed 32,767 only when
many bins near full scale line up in phase, which takes it up to about 41,700.
The product of a beam and the reference does not do this at its normal
levels, but a test can provoke it with such bins.

Delay window
~~~~~~~~~~~~

When a frame's position 0 reaches the window stage, the stage reads the window
start w0 (``BW_CFG_WIN_START``) from the entry of the frame's tag. Positions
w0 to w0 + 1,023 form the window, and window bin j is position w0 + j. A
window bin leaves with ``m_valid`` high, ``m_index`` = j, the frame's tag, and
``m_sop`` on j = 0, in the clock in which its position reaches the window
stage. Positions outside the window, positions after the frame ended and
positions N and above leave nothing.

``event_saturation`` is high in the clock of a window bin in which any I or Q
component of any slot saturated at the window rounding.

The window rule w0 + 1,024 <= N is enforced by the registers. If it is broken
anyway, the window bins from w0 to N-1 are output and the window is not
complete.

Done event
~~~~~~~~~~

For every frame whose start reaches the window stage, bw_ifft emits exactly
one ``done_valid`` pulse with ``done_tag`` set to the frame's tag:

* in the clock after window bin 1,023, with ``done_complete`` high, when the
  frame reached position w0 + 1,023 without ending,
* otherwise in the clock after the frame's last position (N-1, or the last
  position before ``s_valid`` fell or the next ``s_sop`` arrived), with
  ``done_complete`` low.

A frame that is cut after its window completed keeps its completed done. Such
a frame is short, so its bins are undefined and bw_framer marks its period
invalid.

Latency
~~~~~~~

Each stage takes D + 2 clocks, each twiddle multiply 3, and the input register
and the window stage one each. With t(n) = floor((n - 1) / 2) twiddle
multiplies, position p of a frame reaches the window stage

L(N) = N + 2n + 3 t(n) + 1

clocks after it entered, so window bin j of a frame whose ``s_sop`` entered in
clock T leaves in clock T + L(N) + w0 + j.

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

These follow bw_fft. A short frame passes with the same latency, and its
window bins are undefined. A frame is exact when it is full and every
``s_sop`` that enters before its last position reaches the window stage enters
a multiple of N clocks after its own. Otherwise its window bins are
undefined, while the frame that the restart begins is exact if it meets the
rule itself. The ``done`` event keeps its rules in every case. ``cfg_log2n``
may change only while no frame is in the unit, and as in bw_fft the next frame
must start at least one clock after the change.

While ``rst`` is high, ``m_valid``, ``done_valid`` and ``event_saturation``
are low. After reset the unit emits nothing until the first frame that entered
after reset reaches the window stage.

The delay lines are built as in bw_fft. A sample is 40 bits a slot and 5 bits
of sideband, so a RAM word of two samples is 1,290 bits wide at 16 slots, with
the same depths. The IFFT lines hold 2.6 Mbit at 16 slots, against 2.2 Mbit in
bw_fft.
