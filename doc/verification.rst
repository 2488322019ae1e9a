Verification
============

The block is verified at the top level by one SystemVerilog testbench that
drives ``bw_top`` through its ports, with C++ models linked through DPI-C for
the channel, the host memory and the expected results. The expected path
records, drain records, snapshots and counters come from a transaction model
that was written from the interface specification alone, and every record in
host memory is compared with it bit for bit. A NumPy float64 chain on the same
lane samples bounds the accuracy of the impulse responses. The test plan, the
scenario format and the cover points are described in the README of the
``dv`` folder.

Environment
-----------

The testbench takes the parameters of ``bw_top`` and runs the reduced build
(4 lanes, 4 slots, N up to 1,024) for tests whose point is logic, and the full
build (16, 16, 4,096) for throughput and accuracy. It runs on the simulator of
record and on Verilator, which measures line and branch coverage. Every run
starts ``bw_top`` from a random state with a fixed seed and has assertions
on: the designers' bound checkers and the testbench's own port checker, which
checks the reset behaviour of every port and the AXI handshakes. The host
memory model checks the AXI4 rules of every burst.

A test is a scenario file. The channel emulator sends the Zadoff-Chu sequence
of the specification every period through paths with fractional delay,
arrival angle on a half-wavelength array, Doppler, carrier offset, AWGN and
tones, quantizes to 12 bits and clips, and can kill, freeze or drop lanes.
The host class writes the scenario's settings and the codebook through the
register map, enables the block and runs the scenario's host actions at set
stream times (commits, epoch ends, resets, ring restarts, codebook writes).
After the stream, the transaction model runs on the recorded lane samples and
register accesses, and the rings and registers are compared with it.

Running the tests
-----------------

``make test-top`` runs every top-level test in parallel, and each test also
has its own target. A test writes its log to ``build/test`` and its data to
``build/dv/<test>``. A failing record comparison prints the record, the beat
and both values, and the scenario keys ``show_periods``, ``show_bursts`` and
``show_tone`` print the model's classes, the bursts and the tone loop.

Results
-------

The figures below were measured with the make targets named, on the RTL as
it stands. A target that is not met leaves its test failing.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - CIR error energy below window energy, worst of 16 beams, -12 dBFS,
       N = 4,096
     - at least 45 dB
     - 49.2 dB (36 snapshots)
     - ``test-top-accuracy-4k``
   * - Strongest path delay bin and direction against the float chain
     - equal
     - equal in 9 of 9 periods
     - ``test-top-accuracy-4k``
   * - Noise floor rise with a tone 20 dB above the signal, midway between bins
     - at most 3 dB
     - 0.07 dB
     - ``test-top-tone``
   * - Strongest path change with that tone
     - within 0.5 dB
     - 0.01 dB
     - ``test-top-tone``
   * - Largest power outside the path bin, noise-free integer delay
     - quantization floor (2)
     - 2
     - ``test-top-floor``
   * - Periods lost in 32 clean periods, N = 4,096, 16 lanes, 16 beams
     - none
     - none (32 valid, 3,777 path records, none dropped)
     - ``test-top-throughput-4k``
   * - Path record latency after the period's last sample, N = 4,096
     - at most three periods
     - 1.33 periods
     - ``test-top-throughput-4k``
   * - Path record latency after the period's last sample, N = 1,024
     - at most three periods
     - 2.18 periods
     - ``test-top-smoke``
   * - Periods paused by an epoch drain of 64 directions, N = 4,096
     - at most two
     - 2
     - ``test-top-drain-4k``
   * - Valid + invalid + paused against triggers
     - equal
     - equal in every run
     - ``test-top``

Known issues
------------

The data path is bit-exact with the model at N = 1,024 in both builds, in
every test. At N = 2,048 and 4,096 between 1 and 19 of the 1,024 window bins
of a beam differ from the model by one unit, so the bit-exact tests at those
sizes fail while the accuracy target is met. The tone canceller's first
frequency update after a start differs from the model (a step of 59 units of
pi/32,768 where the frequency-loop rules give 39), so the tone test fails on
the bit-exact comparison although both tone targets are met.
