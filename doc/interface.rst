Broadway-CS interface specification
===================================

Broadway-CS is a receive processor for a 16-element wideband channel sounder.
It takes one complex sample per element per clock, transforms each element's
period of N samples, excises narrowband interferers, forms 16 beams from a
64-direction codebook, correlates every beam with a Zadoff-Chu reference,
returns each beam's channel impulse response over a 1,024-bin delay window,
reports the strongest paths, accumulates power-delay-angle profiles (PDAPs),
averages each direction's impulse response coherently with carrier-offset
tracking, estimates the spatial covariance of the elements and adapts the
beams to null wideband interferers, and writes path records, profile drains,
impulse-response snapshots, coherent averages and covariance estimates into
host memory.

This document specifies what you see at the ports and registers, in enough
detail to build a bit-accurate model of the block. The signals between units
are described in the microarchitecture document. A signal between units
reaches its receiver in the clock in which it is sent.

Ports
-----

The block has one clock and one reset. The top level ``bw_top`` takes three
parameters: ``LANES`` (16), ``SLOTS`` (16) and ``LOG2N_MAX`` (12). The
shipped build uses the values in parentheses. A reduced build with 4 lanes,
4 slots and N up to 1,024 is used for layout and fast tests.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Sample clock, 425 MHz.
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously.
   * - ``s_lane_tvalid``
     - in
     - LANES
     - Sample valid of each lane.
   * - ``s_lane_tdata``
     - in
     - 32 x LANES
     - Lane ``i`` in bits ``32i+31`` to ``32i``.
   * - ``s_lane_tready``
     - out
     - LANES
     - High whenever the block is out of reset.
   * - ``trigger``
     - in
     - 1
     - Period strobe, one clock wide.
   * - ``trigger_timestamp``
     - in
     - 64
     - Timestamp sampled with ``trigger``.
   * - ``s_axil_*``
     - in/out
     - 32-bit data, 16-bit address
     - AXI4-Lite control slave with the ``aw``, ``w``, ``b``, ``ar`` and ``r``
       channels. ``awprot`` and ``arprot`` are ignored.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - in/out
     - 256-bit data, 64-bit address, 4-bit ID
     - AXI4 master, write channels only.

Lane samples
------------

Each lane carries I in bits 11 to 0 and Q in bits 27 to 16 of ``tdata``, each
a 12-bit two's-complement code. Bits 15 to 12 and 31 to 28 are ignored.
``tready`` is high whenever the block is out of reset, so a clock with
``tvalid`` low on a lane is a dropout on that lane, never backpressure. The
codes -2,048 and +2,047 are saturated codes.

The sample that is on the lanes in the clock in which a trigger opens a period
is sample 0 of that period.

Reset
-----

The block has a single clock domain and a single reset. ``rst_n`` is asserted
asynchronously and released through the block's reset synchronizer, so the
logic leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.
While the synchronized reset is asserted, ``s_lane_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and the
master drives ``m_axi_awvalid`` and ``m_axi_wvalid`` low. An AXI4 master
transaction that is in flight when reset is asserted is abandoned, so the host
must quiesce the master before it resets the block. A reset returns every
register to its reset value, empties the period table and every FIFO, and
marks every PDAP and coherent direction empty, resets the carrier-offset
tracker, empties every covariance block and round, and discards every set of
adapted weights. The codebook memory and the set banks keep their contents. The
first access in the clock after reset ends is accepted normally. The outputs
are defined from the first rising edge of ``clk`` at which ``rst_n`` is low.

Accuracy and latency
--------------------

The accuracy target of the requirements (channel impulse response error
energy at least 45 dB below the window energy, at an input RMS 12 dB below
full scale) assumes gain settings that keep every stage near its full scale
without overflow. At N = 4,096 these are ``FFT_SCALE`` = 0x07F (the first
seven stages halved), ``BEAM_SHIFT`` = 2 and ``ZC_AMP`` = 0xFFFF. Halving
every stage instead (0xFFF) never overflows, but at N = 4,096 it leaves too
little signal above the rounding noise for the target.

The schedule follows one rule at every N: the first n - 5 stages are halved
and the last five are not. This gives 0x01F at N = 1,024 and 0x03F at
N = 2,048. ``FFT_SCALE`` resets to the schedule of the reset N
(``LOG2N_MAX``). When you select a smaller N, write its schedule too, because
the reset value then halves more stages than the rule does.

A single noise-free path at an integer delay leaves every other delay bin at
the quantization floor, which is a power of at most 2 (one LSB of the window
output in each component). This holds with DC removal off (``DC_SHIFT`` = 0)
and with the reference occupying every bin (L = N), because the DC tracker
and the guard bins both add energy of their own outside the path's bin.

A record has reached memory when the write response of its last burst has
returned OKAY, which is the clock in which the ring's write pointer moves past
it. The latency of a path record is counted from the period's last sample at
the lane inputs to that clock.

.. include:: interface/registers.rst

.. include:: interface/periods.rst

.. include:: interface/ingress.rst

.. include:: interface/fft.rst

.. include:: interface/excise.rst

.. include:: interface/beam.rst

.. include:: interface/zc.rst

.. include:: interface/ifft.rst

.. include:: interface/detect.rst

.. include:: interface/pdap.rst

.. include:: interface/coherent.rst

.. include:: interface/covariance.rst

.. include:: interface/solver.rst

.. include:: interface/records.rst

.. include:: interface/dma.rst
