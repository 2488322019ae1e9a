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

The model keeps every unit latency that it uses in one header, written from
the latency formulas of the specification, and it follows the period table
entry by entry. The release of an entry is only bounded by the specification
(bw_detect releases within 200 clocks of a period's done event), so a test
whose trigger or wrap decision falls within that spread fails with a message
that says so, and a scenario places its triggers clear of it.

Random tests draw the whole scenario from a seed: N, the Zadoff-Chu set,
paths, noise, a tone or none, lane faults, strobe errors, host memory timing
with an occasional write error, and commits in mid-run. Each seed is checked
bit for bit like a directed test.

The host memory model logs the clock of every write response. A record has
reached memory at the OKAY response that moves the ring's write pointer past
it, so the testbench measures the latency of every path record from its
period's last sample at the lane inputs to that clock. It also checks that
each ring's final write pointer and the ``DMA_ERROR`` registers agree with the
responses.

Coherent averaging
~~~~~~~~~~~~~~~~~~

The model gives every coherent record, the tracker registers and the coherent
counters, and they are compared like the other records. Every coherent test
also checks the two block counts of Coherent averaging, Counters and
invariants, from the registers alone: the observations, which are the valid
and paused periods times the enabled slots of a step, against ``COH_OBSERVED``
+ ``COH_SKIPPED``, and the blocks started against the records written, the
drops of channel 3 and the aborted blocks, with at most one open block per
direction of the build (4 x ``SLOTS``).

A second float64 script, ``dv/models/bw_coherent_chain.py``, takes the same
lane codes and the records of ring 3. For each record it averages the float
windows of the record's observations, each de-rotated by the exact phase of
the channel's carrier offset at its window start (m turns of the offset at the
m-th window start since reset), and reports the record's error energy against
its energy. It also measures the coherent gain against single-period
snapshots of the same direction, takes the lock period and the residual phase
error from reads of ``COH_STATUS`` and ``COH_ERROR`` once a period, and
measures the latency of each coherent record from its last observation's last
sample to the OKAY response that completes it.

The weak-path tests put the path 10 dB above the mean noise of one period's
delay window. The correlation over N samples and the beam over the lanes
raise a path over white noise by 10 log10(N x lanes), so each of these
scenarios sets the SNR per element 10 dB below that gain (-26.12 dB in the
reduced build at N = 1,024, -38.16 dB in the full build at N = 4,096) and sets
the path's level so that the noise stands at -12 dBFS at the lane inputs. The
chain measures the ratio on the run's snapshots of the path's direction, as
the mean power of the path's bin less the mean power of the last 256 bins,
over that mean, and fails the run outside 10 +/- 1 dB. At that SNR the phase
of a single window has about 13 degrees rms of noise, so ``COH_ERROR`` can't
show a residual of 3 degrees whatever the tracker does. These tests therefore
take the residual phase error from ``COH_PHASE``, read once a period, against
the channel's carrier phase at the window start before the read, less its
circular mean over the periods after the first locked read. The rms of
``COH_ERROR`` is printed beside it, and the tests at 10 dB per element keep
``COH_ERROR`` as their measure. The gain check takes the path's bin from the
summed locked records of a direction and measures the single-period
snapshots at that bin, so that a noise bin above the path in one period does
not raise the single-period ratio. With a tracker watch it keeps only the
blocks that start after the first locked read.

bw_coherent also has a testbench of its own, ``dv/unit/coherent``, with a
model written from the specification. It drives the period table and the
window stream directly, with back-to-back, spaced and cut windows and random
backpressure, and compares every record beat, the tracker outputs and the
counters, with the timing bounds of the specification checked as bounds. Its
cases are named after what they stress (``blocks``, ``saturation`` for the
25-bit range at K = 256, ``modes``, ``track_k1``, ``commit_k``, ``aborts``,
``skips``, ``reset``, ``random``, ``gate``, ``cordic_small`` for sums that
the CORDIC scales up, ``locked_shifts``, ``weak_lock`` and ``reference`` for
the long-term reference entries), and three run the 16-slot build.
``weak_lock`` runs the lock targets on one path per slot 10 dB above the
window's noise with the long-term reference, on five named channel seeds at
each offset, and every run must meet both targets. The
proof of one coherent bank in ``dv/formal/coherent`` shows that a ready
direction is never written by an observation and that every word of an added
observation is read once and written once, with the read never meeting a
pending write. Both are unbounded. That each write holds the old sum plus the
eight rotated bins is proved only to 32 steps, which does not reach a
block's second observation, so the addition to an old sum is checked in
simulation by the same checker.

Record writer
~~~~~~~~~~~~~

bw_dma has a testbench of its own, ``dv/unit/dma``. It drives the four record
sources, the window stream and the ring registers, answers the AXI4 master
with random backpressure and injected error responses, and compares every
record in host memory with the one it sent, beat for beat. Each case stresses
one rule (``full_ring``, ``priority``, ``wrap``, the error and restart cases,
``cut`` and ``short`` for cut windows, ``done_with_bin`` for done events that
come with a bin of their own window, ``reset``, ``late_rings``, the FIFO
cases and the coherent cases), and ``random`` also runs on the 16-slot
build. The expected snapshot of a cut window keeps the body beats that
entered the FIFO by the clock after the cut and holds zeros in the rest.
The cases named ``cov_`` also open channel 4 beside the other four and
check its records, drops and lost records against a model of its admission
rule: ``cov_random`` (on three more seeds and on the 16-slot build as well)
sends all five channels at once with random backpressure, error responses
and restarts, ``cov_fifo`` fills the covariance FIFO and ring,
``cov_reset`` resets the unit in mid-traffic and ``cov_priority`` checks
the burst priority. The other cases keep channel 4 closed. A second
testbench of the unit, ``tb_bw_dma_cov`` (``test-dma-cov``), sends
covariance records on channel 4 alone, with gaps, a slow host, back-to-back
records, a write error and a restart, and checks every record beat for
beat and that written and dropped records add up to the records sent. ``test-dma-cov-after-reset`` runs the
same testbench with one record whose first beat comes in the first clock
after reset, which the unit must drop and count.

The proofs in ``dv/formal/dma`` run the unit with its bound checker at small
sizes, and ``dv/formal/dma/README.rst`` lists every property, task, depth
and run time. The checker follows all five record channels, in simulation
and in the proofs. Record atomicity, pointers that move by whole records,
exact drop counts, the admission of covariance records at their first beat
into a FIFO of two records, and error isolation are proved unbounded by
k-induction. The progress bound of every channel and the open-record counts
of channels 3 and 4 are proved by k-induction on the condition of the
accounting invariants (the snapshot builder's pending writes, the unissued
beats, the FIFO room and the counts of the sources). Of these, the snapshot
builder's pending writes and the FIFO room are proved unbounded by
property-directed reachability, and the unissued beats and the counts of
the sources are checked to 13 steps and in every simulation but not proved
unbounded.

Nulling solver
~~~~~~~~~~~~~~

bw_null has a testbench of its own, ``dv/unit/null``. It hands rounds of
estimates to the unit, answers its estimate and codebook reads from
behavioural memories, drops the codebook port's ready at random or in set
patterns, and checks every set write bit for bit against a C++ reference of
Nulling solver, ``dv/models/bw_solver.cpp``, with the designers' checker
bound. The reference is a stateless function of one round, so that the
top-level transaction model can call the same code. The rounds are exact
covariance sums of a 16-element array with noise and interferers, and
rank-deficient, all-zero, identity, indefinite and full-range estimates,
with masked lanes (every mask of the reduced build), saturating weights,
every fallback reason, discards, busy set banks and resets. Each round is
also compared with float64 MVDR on ``conj(R)``, and
``test-null-reference-accuracy`` makes the same comparison for the reference
alone. Every case also checks the order that Nulling solver, Order and timing
gives: the diagonal
pairs first and then every pair in pair order, and the codebook reads and
set writes in direction and element order.

The corner cases drive a discard, a reset or a new handover in the very clock
in which the unit shows a handover, an estimate or codebook read, a write, a
fallback pulse or ``set_done``. Where the specification gives no outcome at
the unit, they follow the order of the transaction model. A discard acts in
the clock before its ``set_discard`` pulse, so a round handed over in the
clock of the pulse is taken and solved. A pulse in the clock of the last
write or of a fallback pulse abandons the set, and a round handed over in the
clock after a pulse is solved from its own estimate, whatever reads of the
abandoned round are still on their way. A round handed over in the clock of
``set_done`` is taken, unless ``set_waiting`` is high in that clock.

The period loads of N = 1,024 take 256 clocks of the codebook port in every
1,024 in steady operation, which is the condition of the 7,000-clock solve
target. After a burst of slips the loads can follow each other with only the
8-entry period table as a bound: eight loads back to back and then about one
load in every 290 clocks, with the life of an entry estimated from the
latencies of the transforms. ``test-null-port_storm`` measures the solve
time beyond the quarter share and holds it only to the rule that
``set_done`` comes in the clock after the last write.

.. list-table:: Solver figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Clocks from the handover to the last set write, codebook port taken
       one clock in four, or 256 clocks in every 1,024
     - under 7,000
     - 6,410, and 6,611
     - ``test-null-clocks``
   * - The same with the 256 clocks starting at eight phases of the
       handover (0 to 896 clocks after it)
     - under 7,000
     - 6,510 to 6,805, the worst with the loads starting 497 clocks after
       the handover
     - ``test-null-port_phase``
   * - The same with the port taken 512 or 768 clocks in every 1,024, or
       256 in every 290
     - none
     - 8,612, 8,868 and 9,808, each with ``set_done`` in the next clock
     - ``test-null-port_storm``
   * - The same with 256 clocks in every 1,024 until a burst of slips, then
       2,048 clocks and then 256 in every 290, the slips starting at the
       handover or 1,500 clocks after it
     - none
     - 11,561 and 11,608
     - ``test-null-port_storm``
   * - The same with eight slips alone 5,500 clocks after the handover, and
       the steady loads after them
     - none
     - 9,013
     - ``test-null-port_storm``
   * - The same with the set bank busy for 1,200 clocks from the first write
     - none
     - 7,568, with ``set_done`` at 7,569
     - ``test-null-busy_long``
   * - Worst weight vector error against float64, 1 to 3 interferers 20 to
       35 dB over the noise, L = 4 / 6 / 8 / 10
     - none
     - -72 / -64 / -55 / -44 dB
     - ``test-null-reference-accuracy``
   * - The same, three interferers 22.6 to 34.5 dB over the noise, one
       estimate, L = 10 / 11 / 12 / 13 / 14 / 15
     - none
     - -43.3 / -38.9 / -35.5 / -33.1 / -31.6 / -30.7 dB
     - ``test-null-accuracy_strong``
   * - The same, rank-2 estimate without noise, L = 0 / 10 / 14 / 15
     - none
     - -88 / -37 / -13 / -3.5 dB
     - ``test-null-reference-accuracy``
   * - The same, another rank-2 estimate without noise, L = 10 / 11 / 12 /
       13 / 14 / 15
     - none
     - -37.9 / -31.8 / -25.9 / -19.6 / -13.4 / -6.5 dB
     - ``test-null-accuracy_rank2``
   * - Weights more than 1 LSB from w, with R a multiple of the identity
     - none
     - 0 of 24,576 (none differ at all)
     - ``test-null-identity``

The specification sets no accuracy limit for the unit. The CIR target of
45 dB is held at the top level at the loading of
``test-top-covar-accuracy-4k`` (L = 8).

Covariance estimation and nulling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel emulator adds wideband interferers. Each is a complex Gaussian
source with a power relative to the signal per element, an arrival angle on
the same half-wavelength array as the paths, an optional band of bins and an
optional span of periods. Every bin of its band gets an independent Gaussian
value per period of the channel, turned by the array phase of that bin, so its
spatial signature squints across the band as a path's does. It is added after
the carrier offset, which belongs to the sounder. The channel can also keep
the transmitter silent in given periods, for quiet-period training.
``test-top-interferer-selftest`` checks the power of a source, that the lane
covariance of one source is the outer product of its steering vector, that
each bin carries the phase of its own frequency, that a subband stays nearly
rank one while the whole band does not, that the codebook beam of the
source's direction receives the most power, that two sources span exactly
their two steering vectors, and the band, span and silent periods.

The transaction model gives every covariance record, the sets, the set number
of every period, path record and snapshot, and the covariance counters and
status. It forms each training period's exact sums from the element bins after
excision, follows the block states, aborts, normalization and rounds of
Covariance estimation and adaptive nulling, and solves each round with the
solver reference of the unit testbench (``dv/models/bw_solver.cpp``) against
the codebook bank as it stood at the handover. It keeps every codebook write
with its clock, so a bank that is rewritten after use gives each period the
weights that it loaded. A set completes 7,000 clocks after its handover and is
applied, held back or discarded by the rules of Sets and Hold, and a change of
set breaks coherent blocks. The period's lane mask is posted 40 clocks after
its sop reaches bw_ingress, where the set decision is made.

Every covariance test checks records and registers bit for bit like the other
tests, and the three counting rules (``COV_STARTED`` against completed,
aborted and open blocks, ``COV_BLOCKS`` against records written and dropped,
``COV_SETS`` against applied, discarded and waiting sets) from the registers
alone. Each read of ``COV_SET`` and of the ``SOLVING`` and ``WAITING`` bits is
compared with the model's timeline unless an edge lies within 3 clocks, and
each read of the applied set through the codebook window is compared with the
model's weights. The path records give the first period that used each set,
which is held to p + 5 where the scenario asks for it.

The element bins of the other covariance scenarios stay below about half of
full scale, so hardly any product of their sums reaches 2^28.
``test-top-covar-full-scale-1k`` scales only the first four stages of the
forward transform and sends one path with a flat spectrum at 8.5 dB below full
scale, with no transform overflow and no clipped code. The largest bin
component of each lane then lies between 0.76 and 0.91 of full scale, and
about a third of the products lie above 2^28.

Two scripts measure the targets. ``dv/models/bw_null_compare.py`` takes a run
without interferers, a run with nulling and any number of measured runs, and
compares the mean floor of every direction and the mean strongest path over
the periods that used a set. A direction whose main lobe, out to its first
nulls, holds an interferer is reported but not held to the floor limit. The
float chain applies float64 MVDR weights, computed by ``dv/models/bw_mvdr.py``
from the covariance records that the block wrote into ring 4, in place of the
codebook for every period that used a set. ``test-top-mvdr-selftest`` checks
that step alone: white noise keeps the quiescent weights, ``w'^H w = w^H w``,
a null forms toward an interferer with the beam sum of bw_beam and not toward
its mirror, and the weights do not depend on the scale of the estimate.

Every scenario can also run on the model alone, without the RTL, with
``make top-model-run-<scenario>`` (``BUILD_SIZE=full`` for the full build).
The target replays the testbench's settings, codebook and writes at their
stream times, prints the model's sets and notes and writes the float chain's
data from the model's own snapshots. Its ring comparisons have no block to
compare with and mean nothing.

Drawn covariance scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~

``test-top-random-covar-<seed>`` draws a scenario from its seed on top of
``random_covar.scn`` and runs it in the reduced build at N = 1,024. The
generator first draws the base scenario of the other random tests, over 40
to 64 periods instead of 8 to 12, then coherent averaging in about three seeds
in ten (the draw of the coherent random tests), and then the covariance part:

* estimation on, nulling on in three seeds in four, hold in one in five,
  training mode 1 in about a third, m from 0 to 7 (0 in half the seeds, 1 in
  a quarter, 2 in one in ten and 3 to 7 in the rest) and L from 0 to 15,
* 0 to 2 wideband interferers 6 to 25 dB above the signal at angles within
  70 degrees of broadside, a quarter of them on a band of bins and a quarter
  on a span of periods, with the signal scaled so that the lanes carry 16 to
  26 dB below full scale and a saturated code stays out of reach,
* one to three spans of quiet periods in mode 1, and one in about a third of
  the mode 0 seeds, each set and cleared by a commit of ``COV_QUIET``, with the
  transmitter silent in the periods between,
* one to three commits of ``COV_CTRL`` in mid-run, each changing m, L, hold,
  nulling enable (a discard when it clears) or the mode (an abort),
* in half the seeds, a swap to codebook bank 0, which the testbench programs
  with a variant of the weights before the stream (``spare_bank``), and in
  some of them a rewrite of bank 1 and a swap back,
* in half the seeds, a lane that is dead for 3 to 6 periods and is masked by
  its variance, which the host unmasks later in most of them,
* host memory backpressure in about two seeds in three, a channel 4 ring of
  1 to 4 records that fills in two in five, with up to three host reads that
  free it, and an SLVERR on a channel 4 burst in about a third, followed by a
  ring restart in most of those,
* in about a third of the seeds, a reset in the first third of the run, with
  a read and a write offered in the first clock after reset ends,
* two to six reads of ``COV_SET`` and ``COV_STATUS`` at drawn times, and in
  half the seeds three reads of the applied set through the codebook window
  and a write there, which must get SLVERR.

The block has a single reset, so the drawn reset covers every unit at once.
The harness prints a line that sums up the covariance draw, then the whole
drawn scenario, at the start of the run, and leaves the scenario in
``scenario.scn``.

Each seed is compared like the directed covariance tests: every ring, every
covariance record, the set number of every path record and snapshot, the
counters and status registers, ``IRQ_STATUS`` and ``irq``, the reads of
``COV_SET``, ``COV_STATUS`` and the applied set against the model's timeline,
and the three counting rules with the count of quiet periods. With coherent
averaging on, the coherent records and block counts are checked too.

Some of this is compared loosely, as in the drawn coherent scenarios:

* Only the periods after the last reset are compared, because the model starts
  there. The configuration after a reset programs all 64 directions and takes
  about 16 periods, so the reset is drawn early.
* When the model has to guess whether a coherent direction was still ready
  at a window start, ``COH_BLOCKS``, ``COH_OBSERVED``, ``COH_SKIPPED``,
  ``COH_ABORTED`` and the tracker registers are not compared, and the block
  balance is held to within one block per guess. ``COH_ABORTED`` joined that
  list with these scenarios, because a guessed skip can hide a block that a
  later change of weights aborts (seed 1 met it).
* The rewrite of bank 1 holds the control bus for about 16 periods, so the
  events drawn after it run late, and the model takes them at the clocks that
  the testbench notes. A quiet span whose two commits both land behind the
  rewrite, or behind one pending commit, leaves no quiet period.
* A drawn error address that no burst reaches, as with a large m or a reset
  before it, leaves channel 4 running, and a restart drawn before the error
  leaves the channel stopped to the end. Both are valid runs.
* A host memory that can't take a beat per clock, because it holds few bursts
  at once and answers each after a long latency, makes the end of a drain as
  uncertain as a stall does. The span after a drain's earliest end in which
  the model takes a period's class from its own records grows by the
  memory's slowdown. An epoch command that reaches bw_pdap in that span is
  lost if the drain still runs, and the model decides it from the epoch
  numbers and last periods of the drain records in ring 1. Where the ring
  does not show it, as after a stop of the drain channel, the model takes the
  command as it did before, and notes the guess. Seed 20, run beyond the
  suite, needed both.
* The observations of coherent averaging are left to the model's own count
  when a commit in mid-run changes the sweep schedule (seed 8, run beyond the
  suite, changes ``SCHED_LEN``).
* When the last window of an epoch adds to no slot, because no slot is
  enabled in its sweep step, it writes no word, and the specification bounds
  the start of the drain only from above. The drain can then start at its
  decision, so the model takes the class of the next periods from their own
  records, as near any drain's end, and keeps its earlier estimate for a
  period without records (seeds 25 and 34, run beyond the suite).
* When the model guesses a coherent handover, the number of coherent records
  that the block hands over is held to within one record per guess, since a
  guess can start or hide a block (seeds 29 and 43, run beyond the suite).

The seeds in ``dv/top.mk`` were chosen from their printed draws, before any
of them ran, for the spread of what they draw. Seed 24 was added for hold
with a set to discard. The last column is from the runs of the RTL as it
stands, in which every seed passed. Seeds 1 to 60 were also run once each
with the model as it stands, and all of them passed, in 71 s or less each on
the shared machine. Of those runs, 13 applied at least one set, 9 discarded
a set for hold, 21 reset the block and took the first accesses after it, 9
stopped channel 4 with an error, 14 dropped covariance records, and 3 of
the 34 that read the applied set found one applied.

.. list-table:: Drawn covariance seeds
   :header-rows: 1

   * - Seed
     - Draw
     - Reached in the run
   * - 1
     - mode 1, m = 1, L = 9, coherent averaging, no interferer, two quiet
       spans, three commits of ``COV_CTRL``, a bank swap, a ring of 3 records
     - 25 quiet periods, 10 blocks with 7 dropped on the full ring, 7
       aborted, one set waiting at the end
   * - 2
     - mode 0, m = 0, L = 5, nulling off at first, 2 interferers, a lane mask
       and unmask, a ring of 4 records, SLVERR on channel 4, window reads
     - ring 4 stopped by the error, 21 of 23 records dropped, set 1 applied
       and released by the lane mask, three reads of the applied set
       answered with its weights
   * - 4
     - mode 0, m = 0, L = 11, 1 interferer, quiet periods, a lane mask,
       SLVERR and a restart, a reset in period 9, window reads
     - first accesses after reset taken, 10 blocks after the reset, no set
       before the end, and no error response after the reset, so the restart
       found channel 4 running
   * - 5
     - m = 7, L = 4, 1 interferer, hold set by a commit, a bank swap, a lane
       mask and unmask, a ring of 3 records, SLVERR and a restart, a reset in
       period 13, window reads
     - first accesses after reset taken, 8 blocks open at the end, none
       complete, so the error address is never reached
   * - 13
     - mode 0, m = 0, L = 3, coherent averaging, 2 interferers, nulling
       cleared by a commit, a bank swap, a rewrite of bank 1 and a swap back,
       window reads
     - 50 records written, sets 1 and 2 applied, set 2 released by the
       commit, coherent blocks aborted by the set changes
   * - 24
     - mode 0, m = 0, L = 9, no interferer, hold set, then nulling cleared,
       then mode 1, a lane mask and unmask, window reads
     - set 1 discarded for hold, a solve abandoned by a lane mask post, 40
       records written
   * - 39
     - mode 0, m = 0, L = 12, coherent averaging, 2 interferers, a commit of
       m = 1, a bank swap, a rewrite of bank 1 and a swap back, a ring of 3
       records, SLVERR and a restart, window reads
     - ring 4 stopped by the error, sets 1 to 3 applied and set 4 waiting,
       set 2 released by the swap, three reads of the applied set answered
       with its weights

Running the tests
-----------------

``make test-top`` runs every top-level test, and each test also has its own
target. A test writes its log to ``build/test`` and its data to
``build/test/top_<run>``. A failing record comparison prints the record, the
beat and both values, and the scenario keys ``show_periods``, ``show_bursts``
and ``show_tone`` print the model's classes, the bursts and the tone loop. A
random test leaves its drawn scenario in ``scenario.scn`` beside its data, so
you can rerun it with these keys added. ``make coverage`` runs the tests that
``dv/top.mk``, ``dv/cover.mk`` and the unit makefiles list in ``COV_TESTS``
under Verilator. Each set of sources is built once and shared by its runs,
and the builds and runs go in parallel with ``JOBS``. The target fails when a
run fails or leaves no data, when line or branch coverage of ``rtl/`` is under
90%, when a cover point of a checker is in no build or is never hit, and when
an exclusion in ``dv/coverage/exclusions`` matches nothing. Every exclusion
gives its reason. An exclusion can name a function (``file:name``), which
suits a constant function that only sets parameters. Verilator places line
points in such a function although no run calls it, and the target fails if
a run ever reaches one of them.

``make ci`` runs a test only once when its coverage run has the same
sources, parameters, plusargs and seed, apart from the random start and the
data folder. The test's target then waits for the coverage run and takes its
result, so a failure under Verilator fails the test. This holds for the unit
tests and for the reduced build's top-level tests without a float chain or
comparison step, which ``COV_SHARED_TOP`` in ``dv/cover.mk`` names. The
full build's tests and the tests with such a step run in the simulator as
before. Verilator runs two states, so a check for unknown values (``!==``,
``$isunknown`` or the testbench's unknown ``irq``) can't fail there. The
tests whose checks need four states (resets in mid-traffic, reset values and
the clocks of ``irq``) keep their run in the simulator, and
``COV_FOUR_STATE`` in ``dv/cover.mk`` names them. The Running section of
Top-level verification lists which tests run where. Run
``make test`` or the test's own target to run a test in the simulator.

Mutants
-------

The mutants are deliberate test bugs. ``dv/mutants/mutants.tsv`` holds one
row for each, with the line's old and new text and the smallest test of its
unit that catches it. ``scripts/mutants/draw.py`` drew the lines with
``shuf`` from a committed random source, half in control logic, and took
each fault from a fixed list of operators. A later draw only adds rows, and
the script finds each row's text again where its line has moved. Where the
text appears more than once in its file (M64), the mutant is applied at the
recorded line. If that line moves, the mutant run reports the row as gone
and the draw script stops, so that you set the line in the table by hand.

Rows M86 to M122 were not drawn. They were chosen by hand on lines that
later mends added or changed, and on clears of the transforms that act in
the clock of their event:

.. list-table::
   :header-rows: 1

   * - Rows
     - Lines
   * - M86 to M98
     - The DC clear, the coarse-frequency start, the hint tag of bw_excise,
       the snapshot abandon of bw_dma and the lock error of the coherent
       tracker
   * - M99 to M104
     - The lag-16 sums and the combination of the two angles of the coarse
       frequency
   * - M105 to M110
     - The restart, window and overflow clears of bw_fft, the transform
       stages and bw_ifft
   * - M111, M112
     - The clock in which bw_excise reads a period's ratio and enable
   * - M117
     - The lock state that a coherent header shows for its window start
   * - M118
     - The sign of the subtracted product in the carry-save multiply of a
       bw_cov MAC lane
   * - M119
     - The stage from which a solver engine's first pivot takes its loaded
       diagonal
   * - M120
     - The number of set writes in flight at which the solver stops issuing
       weights
   * - M121
     - The held carry of a long sum in the solver's output scale
   * - M122
     - The carry of the low half of a detection beam's tail sum

Each puts back the line's earlier form or plants a likely fault in it, such
as a dropped mask or term, a wrong sign, a sample shift off by one bit or a
stage off by one clock. They name the smallest test of their unit and run as
every other row does.

``make mutants`` runs the rows of the units listed in
``dv/mutants/active_units.txt``. Each catching test first runs on an
unchanged copy of the tree. Each mutant is then applied to a copy of its own
in ``build/mutants/<id>/``, and its test runs there. A mutant is killed only
when the test fails on its own checks, the assertions of the bound checkers
or the cycle watchdog. A build error or the 600 s time limit is not a kill.
To run one row, type ``make mutant-run-M59``.

A mutant that survives must be proved or waived:

* A mutant listed in ``dv/mutants/proved.txt`` counts as proved when its eqy
  proof in ``dv/mutants/equivalence`` passes. ``make mutants`` runs each of
  these proofs as a job of its own (``make mutant-prove-M67``), with one eqy
  job and the same 600 s limit, and a proof that fails, times out or can't
  run fails the target.
* A mutant listed in ``dv/mutants/waivers.txt`` is waived, with its reason.
  At most two can be waived.

Any other survivor fails the target. The README of
``dv/mutants/equivalence`` describes each proof and its run time.

Seven mutants of bw_ingress, bw_cov, bw_null, bw_dma and bw_coherent
survived the tests that they first ran against (every test of the unit,
except for M83, which ran against ``test-coherent-reference``, and M88 and
M92, which ran against ``test-ingress-reduced``). Two of them are now caught
by the solver's checker, two by new cases of the ingress testbench, and
three are proved equivalent:

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - Result
   * - M59
     - Entry reads are also added to the trace, after its exponent is taken
     - killed by ``trace_on_diagonal`` and ``trace_closed_after_exponent`` in
       ``test-null-pair``
   * - M60
     - The diagonal load runs once more after a reset or a discard
     - killed by ``load_after_last_entry`` in ``test-null-pair``
   * - M67
     - The start value of a constant function that its loop overwrites
     - proved equivalent by eqy on ``bw_cov_mac`` at the reduced build
       (``make mutant-prove-M67``)
   * - M76
     - A write response whose ID is not a channel number is no longer marked
     - proved equivalent by eqy on ``bw_dma_axi`` with a slave that answers
       only with the IDs 0 to 4 (``make mutant-prove-M76``)
   * - M83
     - The shift limit of a slot's long-term reference compares with ``<=``
       instead of ``<``
     - proved equivalent by eqy on ``bw_coherent_reference``
       (``make mutant-prove-M83``)
   * - M88
     - A lag-one pair whose earlier sample is saturated enters the lane sums
     - killed by ``burst periods start the canceller at the model's coarse
       frequency`` in ``test-ingress-reduced``, whose burst periods saturate
       one sample. Since the lag-16 sum sets the coarse frequency, the lag-one
       sum only picks among its repeats, so a small error in it no longer
       shows in the other cases.
   * - M92
     - Masked lanes enter the coarse sum
     - killed by ``masked lane left out of the coarse sum`` in
       ``test-ingress-reduced``

As far as a reading of the RTL shows, neither M59 nor M60 can be seen at
the unit's ports. The trace is not read
after its exponent is taken, and the next handover clears it. Every round
writes the whole diagonal in its entry reads before its own load, so the
extra load changes nothing that is used. The checker states the intent
instead: only diagonal reads enter the trace, none after its exponent, and
the load follows the round's last entry read.

M91 (an overflow on a masked lane sets the tag's overflow bit) and M93 (a
zero coarse sum stores the CORDIC's angle of zero input) were at first
caught only by assertions of the ingress checker. The case ``overflow on a
masked lane`` checked for a start before one could show, and its first
hinted period did not yet have the stuck lane masked. It now runs three
stuck periods before the posts and checks after the next period start. The
case ``zero lag sum`` was added, and the testbench now catches both mutants
on its own.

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
   * - Periods that stay valid from period 14 on, with a tone of 849 codes
       that overflows the transform from period 6 on, 20 dB above the
       signal, at bins 162.5, 270.5 and 602.5 in the full build and on bin
       744 in the reduced build, N = 1,024, ``FFT_SCALE`` 0x01F
     - every one, floor rise at most 3 dB, path change within 0.5 dB
     - 7 of 7 in each run, valid from period 11 on, with floor rises of
       0.02, 0.03, 0.02 and 0.01 dB and path changes of 0.01, 0.01, 0.01
       and -0.01 dB
     - ``test-top-tone-overflow-162``, ``-270``, ``-602``, ``-744``
   * - Periods that stay valid from period 11 on, with that tone from
       period 6 on over a reference that fills part of the band, its phase
       turning by 0.3 rad from one element to the next, full build: at bin
       284.5 over 127 bins centred on bin 571, N = 1,024, ``FFT_SCALE``
       0x01F, and at bin 758.5 over 509 bins centred on bin 1,270,
       N = 2,048, ``FFT_SCALE`` 0x03F
     - every one, floor rise at most 3 dB, path change within 0.5 dB
     - 4 of 4 in each run, valid from period 10 on, with floor rises and
       path changes of 0.00 dB in both
     - ``test-top-tone-overflow-l127-1k``, ``-l509-2k``
   * - Largest power outside the path bin, noise-free integer delay
     - quantization floor (2)
     - 2
     - ``test-top-floor``
   * - Periods lost in 32 clean periods, N = 4,096, 16 lanes, 16 beams
     - none
     - none (32 valid, 3,777 path records, none dropped)
     - ``test-top-throughput-4k``
   * - Path record latency to the OKAY response, after the period's last
       sample, N = 4,096
     - at most three periods
     - 1.35 periods (5,510 clocks), 1.34 under a 64-direction drain
     - ``test-top-throughput-4k``, ``test-top-drain-4k``
   * - Path record latency to the OKAY response, after the period's last
       sample, N = 1,024
     - at most three periods
     - 2.27 periods (2,327 clocks) in the reduced build, 2.39 in the full
       build with drains
     - ``test-top-smoke``, ``test-top-exact-full-1k``
   * - Periods paused by an epoch drain of 64 directions, N = 4,096
     - at most two
     - 2
     - ``test-top-drain-4k``
   * - Periods paused by an epoch drain of 64 directions, N = 2,048
     - at most two (missed, see below)
     - 4
     - ``test-top-drain-2k``
   * - Periods paused by an epoch drain of 64 directions, N = 1,024
     - at most two (missed, see below)
     - 9
     - ``test-top-drain-1k``
   * - Coherent record error energy below record energy, worst of 16
       records, fixed mode at a 2 kHz offset, K = 16, -12 dBFS, N = 4,096
     - at least 45 dB
     - 48.8 dB
     - ``test-top-coh-accuracy-4k``
   * - Coherent gain of the strongest path over the tail-window noise,
       tracking at 2 kHz, K = 16, after lock
     - at least 11 dB (12.0 ideal)
     - 11.82 dB (float64 average of the same observations 11.83 dB)
     - ``test-top-coh-gain``
   * - Lock from a zero seed and residual phase error after it, -5 and
       +5 kHz at N = 4,096, 2 kHz at N = 1,024, SNR 10 dB per element
     - within 32 periods, below 3 degrees rms
     - periods 22, 22 and 15, residual 0.14, 0.11 and 0.28 degrees
     - ``test-top-coh-lock-5k-neg``, ``-lock-5k-pos``, ``-lock-2k-1k``
   * - Lock and residual phase error at K = 1, 2 kHz, N = 1,024
     - within 32 periods, below 3 degrees rms
     - period 21, 0.32 degrees
     - ``test-top-coh-c5-k1``
   * - Path over the mean noise of one period's window in the weak-path
       scenarios
     - 10 dB, checked to +/- 1 dB
     - 9.41 to 10.14 dB in the 15 lock runs, 9.88 dB in the gain run
     - ``test-top-coh-lock-window-snr10-5k-neg``, ``-5k-pos``,
       ``test-top-coh-lock-window-snr10``, their ``-s<seed>`` targets,
       ``test-top-coh-gain-window-snr10``
   * - Lock from a zero seed at a window SNR of 10 dB with the long-term
       reference, -5 and +5 kHz at N = 4,096, 2 kHz at N = 1,024, five
       channel seeds each
     - within 32 periods on every seed
     - missed on 4 of 15 seeds (see below)
     - ``test-top-coh-lock-window-snr10-5k-neg``, ``-5k-pos``,
       ``test-top-coh-lock-window-snr10`` and their ``-s<seed>`` targets
   * - Tracker phase against the carrier after lock, same runs
     - below 3 degrees rms on every seed
     - missed on 3 of the 14 seeds that lock (see below)
     - same
   * - Coherent gain at a window SNR of 10 dB, tracking at 2 kHz, K = 16,
       blocks after lock
     - at least 11 dB
     - 11.72 dB (float64 average of the same observations 11.75 dB)
     - ``test-top-coh-gain-window-snr10``
   * - Clock from each interrupt cause at the ports to its bit and ``irq``
     - as the specification gives
     - equal for ``SLIP``, ``CANCEL``, ``TABLE_FULL``, ``DMA_ERROR``,
       ``COMMIT_APPLIED`` and ``WINDOW_REFUSED``
     - ``test-top-corner-irq_clocks``
   * - Observations skipped over 32 clean periods, N = 4,096, 16 beams, one
       step, K = 4, with path records
     - none, every block written
     - none, 128 of 128 blocks written
     - ``test-top-coh-throughput-4k``
   * - Coherent record latency to the OKAY response after the last
       observation's last sample, N = 4,096, w0 = 3,072
     - at most three periods
     - 2.57 periods (10,538 clocks), 1.85 with w0 = 0
     - ``test-top-coh-latency-4k``, ``test-top-coh-throughput-4k``
   * - An epoch drain of 64 directions meeting the end of 16 blocks, N =
       4,096, K = 4
     - drain pauses at most two periods, skips measured
     - 2 periods paused, 17 observations skipped, coherent records
       3.90 periods after their last sample
     - ``test-top-coh-c3_epoch_drain``
   * - Drawn scenarios bit-exact with the model
     - every seed
     - 9 of 9 seeds in the suite
     - ``test-top-random-*``
   * - Drawn covariance scenarios bit-exact with the model, with the
       covariance and coherent counting rules, reduced build, N = 1,024
     - every seed
     - 7 of 7 seeds in the suite, and 60 of 60 seeds (1 to 60) run once
     - ``test-top-random-covar-*``
   * - Valid + invalid + paused against triggers
     - equal
     - equal in every run
     - ``test-top``

The coherent figures come from runs of their own targets, one each, on the
first RTL of coherent averaging, and not from a run of the whole suite, and
the figures of the tone that overflows the transform from runs of their own
targets on the RTL whose coarse frequency takes the lag-one and lag-16
sums. The other figures above come from one run of ``make test`` on the
version 1.0 RTL, in which all 117 tests passed, 64 of them top-level tests. Earlier, on
the RTL before its timing restructuring, reduced-build seeds 1 to 40 and
full-build seeds 1 to 8 of the random test were run once beyond the suite,
and all of them passed. Those extra seeds were not run again.

The last run of the whole ``make coverage`` target, inside ``.ci/run`` on 8
cores, took 380 s. It reached every one of the 3,068 measured lines of
``rtl/``, 3,614 of its 3,616 branches (99.9%), and 92 of the 99 cover points
in their instances. The other seven are excluded in
``dv/coverage/exclusions`` with their reasons, among them the full-rate point
of the snapshot FIFOs and the back-to-back emission of bw_detect, which the
block's own inputs cannot reach.

The carry-save adder bw_csa, which bw_beam and bw_zc share, holds no
measured line. Its logic is made of continuous assignments, in which
Verilator places no line or branch point, and the 18 lines that it counted
were the bodies of the two constant functions that size the adder tree. Verilator instruments a
constant function although it is evaluated only at elaboration, so those
lines could never be reached. They are excluded by function name, together
with the four other constant functions that only set parameters (in
bw_beam_slot, bw_zc, bw_ram_sp and bw_csr_regs), which accounted for the
other 35 lines missed before. The adders themselves are checked by the
bit-exact tests, which run through them in the reduced and the full build.

Covariance estimation and nulling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floor and path figures are the means over the periods that used a set,
against the run without interferers.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Floor rise, one interferer 20 dB above the signal, outside the path's
       main lobe, N = 4,096
     - at most 3 dB
     - -0.03 dB (7 periods, 16 directions)
     - ``test-top-covar-null1-4k``
   * - Strongest path change with that interferer
     - within 0.5 dB
     - 0.00 dB
     - ``test-top-covar-null1-4k``
   * - Floor rise with that interferer and the feature off
     - measured
     - 12.28 dB
     - ``test-top-covar-null1-4k``
   * - Floor rise and path change, two interferers
     - at most 3 dB, within 0.5 dB
     - 0.00 dB, 0.01 dB
     - ``test-top-covar-null2-4k``
   * - Floor rise with two interferers and the feature off
     - measured
     - 14.84 dB
     - ``test-top-covar-null2-4k``
   * - Floor rise of the beams whose main lobe holds no interferer, and of
       those whose main lobe holds it (reported only), interferer at sine
       10.5/32
     - at most 3 dB, none
     - 0.46 dB, 22.33 dB
     - ``test-top-covar-n3-mainlobe``
   * - Strongest path change and floor rise, quiet-period training, a path
       10 dB above the noise per element halfway between two directions,
       against the run without the interferer and with nulling off
     - within 0.5 dB, at most 3 dB
     - 0.02 dB, 0.15 dB
     - ``test-top-covar-quiet-4k``
   * - The same case with every period training
     - measured
     - path -8.14 dB, floor 31.85 dB
     - ``test-top-covar-quiet-4k``
   * - The same case with nulling off
     - measured
     - path 0.04 dB, floor 24.37 dB
     - ``test-top-covar-quiet-4k``
   * - First period that uses a set, N = 4,096, m = 0
     - p + 5 at the latest
     - p + 4 (both sets)
     - ``test-top-covar-latency-4k``
   * - Set reported after its round's handover, N = 1,024, m = 0, full build
     - within 7,000 clocks
     - 7,000 clocks (15 reads of ``COV_STATUS`` agree with the model)
     - ``test-top-covar-solve-1k``
   * - CIR error energy below window energy, worst of 16 beams, nulling on,
       input 12 dB below full scale, N = 4,096
     - at least 45 dB
     - 45.7 dB (32 snapshots)
     - ``test-top-covar-accuracy-4k``
   * - Periods lost in 32 clean periods, N = 4,096, estimation, nulling and
       coherent averaging with hold
     - none
     - none (32 valid, no observation skipped)
     - ``test-top-covar-throughput-4k``

Known issues
------------

The drawn covariance scenarios are not in ``COV_TESTS``, like the drawn
coherent scenarios, so the coverage target does not run them. The model
reports a set exactly 7,000 clocks after its handover, so a solver that
reports later shows up as records and counters that differ from the model.

In ``test-top-covar-n3-mainlobe`` the quiescent beams that point at the
interferer saturate, so periods 1 to 11 of the run with the interferer are
invalid. The comparison uses the periods that used the set, which are valid.

With every period training, the path between directions 2 and 3 is in the
estimate, and the adapted weights of those two directions grow to about four
times their quiescent magnitude, so they saturate against a codebook 6 dB
below full scale (391 saturated weights per set). The loss of the path and
the rise of the floor in that measured run come from this saturation and from
the path's cancellation in its own beams, which were not measured apart.


An epoch drain of all 64 directions pauses 9 periods at N = 1,024 and 4 at
N = 2,048, because 8,256 beats can't cross a 256-bit port in two periods at
those sizes. The two-period target is met at N = 4,096.

The nulling solver's accuracy falls with L because the normalized entries
keep about 21 bits: with three strong interferers from -43.3 dB at L = 10 to
-30.7 dB at L = 15, and for a rank-2 estimate without noise by about 6 dB
per step, to -13.4 dB at L = 14 and -6.5 dB at L = 15. The specification
sets no accuracy limit for the unit, so these figures are reported only.
With a weight error of -43 dB at L = 10 the top-level CIR target of 45 dB is
at risk for L of 10 or more, which no top-level test runs.

The 7,000-clock solve target assumes that the period loads take at most a
quarter of the codebook port. With loads back to back after slips the last
write comes up to 11,608 clocks after the handover
(``test-null-port_storm``), more than the eight periods of a round at
N = 1,024. Every slip aborts the blocks of the round being built, and the
period that a slip opens does not train, so by the rules of Aborts the next
round is handed over at least nine periods (9,216 clocks) after the last
slip. Eight slips alone leave the solve 9,013 clocks long, and longer runs
of slips push the next round out further, so the solve is done before it.
This was reasoned from the specification and the unit's figures, not run at
the top level.

The model takes the class of a period whose first window bin falls near a
drain's end from the paused bit of that period's own records, because the
drain's end depends on the host memory's timing. The host programs only the
codebook directions of the scenario's sweep steps, and the random scenarios
switch only to those directions.

Under the current rules a snapshot is taken only for a period that is not
invalid at its first window bin, and a window can only be cut by a slip or a
disable that ends its own period early, which marks the period invalid first.
The short bit of the snapshot header is therefore modelled but never set in a
top-level test. ``test-top-corner-snapshot_slip`` checks that slips during
selected windows leave every snapshot whole with the bit clear.

The testbench notes a control write in the clock of its write response,
one clock after the write takes effect, unless the scenario sets
``exact_write_clock``. The model turns either count into the clock in which
the write takes effect and applies every rule of Registers, Commands from
there. ``test-top-corner-recip_edge`` places the reciprocal's ready clock
one clock before, on and one clock after the opening at which a pending commit
can apply.

The specification gives the clock from the cause at the ports to the bit for
``SLIP``, ``CANCEL``, ``TABLE_FULL``, ``DMA_ERROR``, ``COMMIT_APPLIED`` and
``WINDOW_REFUSED``, and the model compares those bits and ``irq`` at exactly
that clock. ``LANE_MASKED``, ``IFFT_SATURATION``, ``EPOCH_DRAINED``,
``EXCISE_OVER`` and ``COH_UNLOCK`` have no clock in the specification, so the
model lets each of them set up to three clocks after the event that it places.
``irq`` is compared in every clock with the registers of the clock before,
with no allowance. Most scenarios leave ``COMMIT_APPLIED`` set and enabled,
so their ``irq`` stays high and shows no clock. Only
``test-top-corner-irq_clocks`` clears the bits after each cause, so that the
rise of ``irq`` shows the clock of each of the six bits.

The lock targets at a window SNR of 10 dB are missed on 7 of the 15 runs.
Each case runs on five channel seeds with the long-term reference enabled,
and every run agrees with the model bit for bit. The table gives each seed's
lock period, the tracker phase against the carrier after lock, the number of
periods that it was measured over, and the rms of ``COH_ERROR`` after lock.
The first seed of each case is the scenario's own.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Seed
     - Lock period
     - Tracker phase after lock
     - ``COH_ERROR``
   * - 2 kHz, N = 1,024
     - 226, 301, 302, 303, 304
     - 13, 26, 16, 14, 16
     - 1.97 (31), 2.92 (18), 4.21 (28), 2.77 (30), 2.29 (28) degrees rms
     - 17.2, 20.9, 17.4, 13.3, 13.5 degrees rms
   * - -5 kHz, N = 4,096
     - 241, 242, 244, 245, 246
     - 24, none in 44 periods, 19, 19, 34
     - 11.42 (20), none, 4.19 (25), 2.44 (25), 1.26 (10) degrees rms
     - 29.5, none, 16.9, 14.2, 19.2 degrees rms
   * - +5 kHz, N = 4,096
     - 243, 244, 245, 246, 247
     - 42, 23, 22, 37, 24
     - 0.62 (2), 2.99 (21), 2.35 (22), 1.83 (7), 1.77 (20) degrees rms
     - 7.8, 14.5, 14.6, 19.8, 15.4 degrees rms

A run fails its phase target also when fewer than 8 periods follow the lock,
as on seeds 243 and 246 at +5 kHz, which lock too late anyway.

The coherent gain at that SNR holds on every seed tried: 11.72, 11.41 and
11.65 dB on seeds 227 (suite), 228 and 229, with the reference disabled.

The lock tests set the gate to 0.6 times the square root of ``SLOT_FLOOR``
(77 at N = 1,024 and 38 at N = 4,096), and ``REF_SHIFT`` = 3, ``COH_LOOP``
of 2 and 4 and ``COH_LOOP_LOCKED`` of 4 and 6 as the specification suggests
for this SNR. They keep the lock threshold of 30 degrees over 8 errors that
they had before the reference, where the specification now suggests 25
degrees over 12, which was not run at the top level. Before the reference, the same
scenarios ran the running-sum detector with ``COH_LOOP`` 3/4 and
``COH_LOOP_LOCKED`` 5/5, and left 23.9 degrees rms at -5 kHz on seed 241 and
3.41 at 2 kHz on seed 226, while seed 243 passed at +5 kHz with 1.40
degrees. The scenario that the earlier version ran at this SNR drove the
noise to +14 dBFS, so every sample clipped and every period was invalid, and
its failure to lock said nothing about the detector.

Before a valid period's window can pass about 31,000 in magnitude the beams
saturate, which makes the period invalid. ``test-top-coh-c1_k256`` therefore
turns a value of about (21,900, 21,900) onto the axis, and its sums reach
7.9 million, inside 24 bits. The 25-bit range is left to the unit testbench
of bw_coherent, which drives windows of (30,000, 30,000).

The model keeps every accepted codebook write with the clock at which it
takes effect, and each period takes the bank as it stood at its opening, so a
bank that is rewritten after use gives earlier periods their old weights.
``test-top-corner-bank_swap_disabled`` still writes the old weight back
after its accepted write, from the time when the model kept one codebook
state for the whole run.

The interferers of the channel emulator are drawn afresh for every period of
the channel and are circular within it, so each bin is an exact plane wave
and a period that starts off the channel's period grid sees a jump in the
interference at the grid edge. The covariance scenarios keep their triggers
on the grid. The model compares the ``OPEN`` and ``COMPLETE`` fields of
``COV_STATUS`` only at the end of a run, and ``SOLVING``, ``WAITING`` and
``COV_SET`` at every read.

Whether a coherent direction is still ready at a window start depends on the
clock at which bw_dma accepted its record's last beat, which host memory does
not always show. When the model has to guess such a decision, as on seeds 1
and 2 of ``test-top-random-coh``, the run does not compare the coherent counts
and the tracker registers with the model, and the block balance and the
number of coherent records are checked to within one per guess.

Tests that fail on the RTL as it stands are listed with their reasons in
``dv/known_failures.txt``.
