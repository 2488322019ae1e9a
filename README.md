# Broadway-CS

Broadway-CS is the receive processor of a 16-element wideband channel
sounder. It takes one complex sample per element per clock at 425 MHz,
transforms every element's period of N = 1,024, 2,048 or 4,096 samples,
excises narrowband interferers, forms 16 beams from a 64-direction codebook,
correlates each beam with an on-chip Zadoff-Chu reference, and returns each
beam's channel impulse response over a 1,024-bin delay window. From that
window it reports the strongest paths, accumulates power-delay-angle profiles
(PDAPs) and writes path records, profile drains and impulse-response
snapshots into host memory over AXI4. It also averages each direction's
impulse response coherently over 2^k periods, de-rotated by a carrier-offset
tracker, and writes the averages on a fourth record channel. It estimates the
spatial covariance of the element bins per subband, writes the estimates on a
fifth record channel, and replaces the codebook weights with MVDR weights
solved on chip from those estimates, which null wideband interferers.

This is version 1.2 of the block. It adds covariance estimation with adaptive
nulling of interferers to version 1.1, and a gated phase detector with a
long-term reference of each direction's strongest bins, a CORDIC that also
scales small sums up, and a second pair of loop shifts for the locked
carrier-offset tracker. Every feature below is built and tested at the top
level. With nulling, the detector gate, the long-term reference and the
locked shifts disabled, which is their reset state, every earlier test still
passes with its bit-exact checks. The full build meets 425 MHz in synthesis,
but by only a few picoseconds. The solver is still built from single
registers behind wide read multiplexers, so the reduced build is too large to
lay out, and the layout of the full forward transform does not close. The
misses and limits that remain are listed under known issues.

```text
              16 lanes (AXI4-Stream, 12-bit I/Q)          trigger + timestamp
                           |                                      |
                    +-------------+                        +-------------+
                    | bw_ingress  |<-- lane mask, flags -->|  bw_framer  |
                    | DC, health, |                        | period table|
                    | tone cancel |                        | and sets    |
                    +-------------+                        +-------------+
                           |                                      ^
                           |                                      | posts, releases
                    +-------------+   +-----------+   +---------+ |  +---------+
                    |   bw_fft    |-->| bw_excise |-->| bw_beam |-+->|  bw_zc  |
                    | 16 x R2²SDF |   | bin zeroing|  | 16 x 16 |    | ZC ref  |
                    +-------------+   +-----------+   +---------+    +---------+
                                            |           ^    |            |
                                            v       set |    | codebook   |
                                      +-----------+   +---------+         |
                          +-----------|  bw_cov   |-->| bw_null |         |
                          |  records  | covariance|   |  MVDR   |         |
                          |           +-----------+   +---------+         |
                          v                                               |
                    +-------------+   +-----------+   +---------+    +---------+
   AXI4 master <----|   bw_dma    |<--| bw_pdap   |<--|bw_detect|<---| bw_ifft |
   256-bit          | five rings  |   | 16 banks  |   | top-8   |    | window  |
                    +-------------+   +-----------+   +---------+    +---------+
                         ^    ^                                       |   |
                         |    |       +-------------+                 |   |
                         |    +-------| bw_coherent |<----------------+   |
                         |            | averaging,  |                     |
                         |            | CFO tracker |                     |
                         |            +-------------+                     |
                         +------------------- snapshots ------------------+

   AXI4-Lite ---> bw_csr (shadow registers, commit at the period boundary, counters, irq)
```

## Features

- 16 lanes at one sample per clock with DC removal, saturation and dropout
  counting, per-lane power and variance, two-strike lane masking and a
  one-tone canceller with a frequency-locked loop. The canceller starts from
  the strongest excised bin, or, after a frame in which the tone overflowed
  the forward transform, from a frequency that it measures itself from the
  lag-one and lag-16 products of every lane. The ingress settings are held per period,
  like every other setting.
- A flywheel period counter with trigger tolerance, late timestamp fill,
  cancel, slip and relock rules, and an 8-entry period table that carries
  every period's settings with its data.
- 16 forward and 16 inverse R2²SDF transforms at N = 1,024, 2,048 and 4,096,
  with bins in bit-reversed order through every frequency-domain stage.
- Excision of up to 16 bins per period against a sliding wideband mean.
- 16 beams from a double-buffered codebook of 64 directions x 16 elements x
  8 subbands, with a sweep schedule of up to 4 steps of 16.
- A Zadoff-Chu reference evaluated per bin with Barrett reduction, with no
  stored sequence, computed ahead of the beams so that no beam is delayed.
- Noise floor, top-8 peaks and path records per beam, 32-bit saturating PDAP
  banks with forwarding and lazy clear, and epoch drains.
- Coherent averaging of every direction's 1,024-bin window over K = 2^k
  observations (k from 0 to 8), in 25-bit accumulators that cannot
  overflow, with aborts on a commit, a slip, a disable or a lane mask change,
  skips of directions that still wait for their record, and one record per
  block rounded and saturated at the block's own k.
- A carrier-offset tracker shared by the whole array, off, fixed or
  tracking, with a phase detector that compares each window with the
  running sum and can gate out the bins whose reference is below a
  threshold, or compares it with a long-term reference of up to four strong
  bins per direction that is kept across block ends, a serial CORDIC that scales small and large sums alike, an
  error applied two window starts later, a second pair of loop shifts for
  the locked tracker, lock detection and a lock-loss interrupt.
- Covariance estimation of the element bins per subband: one subband per
  training period in round-robin order, every period or only the quiet
  periods that the host marks, 17 complex multiply-accumulators for the 136
  upper-triangle products, blocks of 2^m clean periods (m from 0 to 7)
  normalized by a power of two, rounds of all eight subbands, and one
  covariance record per block.
- An MVDR solver that takes each round with diagonal loading, factors it by
  Cholesky with table-seeded Newton reciprocals, and writes the adapted
  weights of all 64 directions into one of two set banks within 7,000
  clocks, with a fallback to the quiescent weights on a non-positive pivot.
  A period uses the applied set only if it was solved against the period's
  host bank and lane mask, a bank swap or mask change discards it, a hold
  bit keeps it, and a change of weights breaks coherent blocks. The host
  reads the applied set through the codebook window.
- Five host rings through one AXI4 master, with whole-record drops, an admit
  pointer per ring, and per-channel error stop and restart. The coherent
  and covariance rings count every admitted record that an error stop or a
  restart loses.

The specification is [doc/interface.rst](doc/interface.rst). The signals
between units are described in [doc/microarchitecture.rst](doc/microarchitecture.rst),
the review of the plan in [doc/design_review.rst](doc/design_review.rst) and
the verification environment in [doc/verification.rst](doc/verification.rst).
Software sees the block through [sw/include/bw_regs.h](sw/include/bw_regs.h).

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one folder per unit, the shared include and the file lists (`rtl/bw_top.f`, assertions in `rtl/bw_top_sva.f`) |
| `dv/` | Unit testbenches (`dv/unit/`), the top-level testbench and C++ models (`dv/tb/`, `dv/models/`), test inputs (`dv/tests/cases/`), proofs (`dv/formal/`), the mutant table (`dv/mutants/`), coverage exclusions (`dv/coverage/`) and the gate-level reset test (`dv/gate/`) |
| `doc/` | The specification and the design documents |
| `syn/` | Constraints and the layout configuration |
| `sw/` | The C register header |
| `scripts/` | Generators of the constant tables, the mutant, coverage and summary scripts, and the reader of the layout reports |
| `tools/` | Everything that names the simulator, synthesis, layout and equivalence tools. See [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is:

```sh
make ci
```

It runs the six checks `lint`, `elab`, `test`, `formal`, `mutants` and
`coverage` in one job queue, with the jobs known to take longest started
first, and then reports each check as it would alone. Each check can also be
run by its own make target.

`lint` runs Verilator and slang on the shipped build (16 lanes, 16 slots,
N up to 4,096) and on the reduced build (4 lanes, 4 slots, N up to 1,024).
`elab` runs the synthesis tool's lint on both. `test` runs every unit test and
the top-level tests and ends with a line `N passed, N failed`. Tests listed in
`dv/known_failures.txt` run and are reported, but don't fail the run.
`formal` runs the SymbiYosys proofs in `dv/formal/`, and `mutants` applies
each deliberate test bug of the units listed in `dv/mutants/active_units.txt`
(every row of `dv/mutants/mutants.tsv`) to a copy of the tree, runs
against it the smallest test of its unit that catches it, and runs the eqy
proof of each mutant listed in `dv/mutants/proved.txt`. `coverage` builds the tests
again under Verilator and fails below 90% of the lines or branches of `rtl/`,
or on a cover point of the test plan that no run reaches, unless
`dv/coverage/exclusions` gives its reason. `.ci/run` installs what the flow
needs and runs the test command.

In `make ci` a test whose coverage run has exactly its sources, parameters,
plusargs and seed runs only once, under Verilator with coverage, and that
run's result is the test's result. These are the unit tests and the reduced
build's top-level tests that have no float chain or comparison step, except
the reset and interrupt tests, whose checks need four states. The other
tests run in the simulator, and `make test` runs every test in the
simulator. Note that a run under Verilator is two-state, so the checks of the
testbenches for unknown values act only in the simulator
([dv/README.rst](dv/README.rst) lists which tests run where). Where ccache is
installed, the coverage builds share one compile of Verilator's runtime.
`make ci` ends with its wall time and processor time, the processor time of
each check, and the ten jobs that took the most processor time.

Coherent averaging is off after reset. To use it, set up the ring of record
channel 3, write `COH_CTRL` with the enable bit, k and the tracker mode, and
`COH_SEED` with your estimate of the carrier offset in turns per period
(within a quarter turn per observation interval for tracking), then commit.
The registers and the record are specified in the Coherent averaging section
of the specification.

Covariance estimation and nulling are off after reset. To use them, set up
the ring of record channel 4, write `COV_CTRL` with the estimation and nulling
enable bits, the training mode, m and the loading L, then commit. Sets are
solved from the first complete round and applied from the next period that
opens after their completion. With nulling on, keep the codebook about 6 dB
below full scale, because adapted weights that pass 16 bits are saturated.
Set `COV_CTRL.HOLD` while coherent averaging runs, because a change of
weights aborts coherent blocks. The registers, the record and the solver's
arithmetic are specified in the Covariance estimation and adaptive nulling
and Nulling solver sections of the specification.

`make synth` synthesizes the full build at the slow corner. `make pnr` runs
five layouts, each through synthesis, layout with the stock flow from
`syn/config.mk` and `syn/bw_top.sdc`, the equivalence check of the routed
netlist and a summary of the reports: bw_framer alone as a quick check of the
flow, the reduced build (LANES=4 SLOTS=4 LOG2N_MAX=10), which holds every
unit with its RAM macros, bw_ifft with SLOTS=2 LOG2N_MAX=12, the smallest
transform whose longest delay line is built from four banks of the
256 x 256 RAM macro, as in the full build, bw_cov of the reduced build, and
one subband engine of the solver (bw_null_engine), whose eight copies hold
most of the solver's cells in either build. The layout of the reduced build
with bw_cov and bw_null has not been run to the end (see known issues).
`make pnr-fft` lays out the full bw_fft (LANES=16 LOG2N_MAX=12) on its own,
outside `make pnr`, because it takes about 40 minutes. `make pnr-gate` runs the smoke test and a reset test
on the synthesized netlist of the reduced build. The tools behind each step
are listed in [tools/README.rst](tools/README.rst).

## Measured results

Every figure below names the make target that measured it. The test,
formal, mutant and coverage figures come from one run of `.ci/run` on a clean
clone of commit a0c8a71, whose RTL, models and tests are those of this
version, with an empty HOME, on 8 cores with no other job on the machine. Each synthesis and layout figure
names the commit that it was measured on, and the RTL of the units in its
run is the same in this version.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| CIR error energy below window energy, worst of 16 beams, input 12 dB below full scale, N = 4,096 | at least 45 dB | 49.2 dB (36 snapshots) | `test-top-accuracy-4k` |
| Strongest path's delay bin and direction against the float chain | equal | equal in 9 of 9 periods | `test-top-accuracy-4k` |
| Periods lost over 32 clean periods, 16 lanes, 16 beams, N = 4,096 | none | none (3,777 path records, 0 dropped) | `test-top-throughput-4k` |
| Path record latency to the write response, N = 4,096 | within 3 periods | 1.35 periods | `test-top-throughput-4k` |
| Path record latency to the write response, N = 1,024, worst test with a steady host memory | within 3 periods | 2.39 periods | `test-top-exact-full-1k` |
| Periods paused by a 64-direction epoch drain, N = 4,096 | at most 2 | 2 | `test-top-drain-4k` |
| Periods paused by a 64-direction epoch drain, N = 2,048 and 1,024 | at most 2 | 4 and 9 (missed, see known issues) | `test-top-drain-2k`, `test-top-drain-1k` |
| Noise floor rise with a tone 20 dB above the signal, taken as the tone's power per element against the sounding signal's (signal RMS 28 dB below full scale, with noise of equal power), tone midway between bins 200 and 201, reduced build at N = 1,024 with every transform stage but the last halved (`FFT_SCALE` 0x1FF), tone on from the first sample, mean over the periods after the first 8 that report paths, against the same run without the tone | at most 3 dB | 0.07 dB | `test-top-tone` |
| Strongest path change with that tone, mean power of each period's strongest path over the same periods and runs | at most 0.5 dB | 0.01 dB | `test-top-tone` |
| Periods valid, noise floor rise and strongest path change with a tone of 849 codes per element (20 dB above the sounding signal of 60 codes rms per component, with noise of equal power) that overflows the forward transform at the specification's schedule (`FFT_SCALE` 0x01F, N = 1,024), its phase turning by 90 degrees from one element to the next, from period 6 on, measured over periods 14 to 20 against the same run without the tone: bins 162.5, 270.5 and 602.5 in the full build, bin 744.0 in the reduced build | every period valid, at most 3 dB, at most 0.5 dB | 7 of 7 valid in each run (valid from period 11 on), floor +0.02, +0.03, +0.02 and +0.01 dB, path +0.01, +0.01, +0.01 and -0.01 dB | `test-top-tone-overflow-162`, `-270`, `-602`, `-744` |
| Periods valid, noise floor rise and strongest path change with the same tone from period 6 on over a reference that fills part of the band, its phase turning by 0.3 rad from one element to the next, full build: bin 284.5 over 127 bins centred on bin 571 at N = 1,024 (`FFT_SCALE` 0x01F), and bin 758.5 over 509 bins centred on bin 1,270 at N = 2,048 (`FFT_SCALE` 0x03F), measured over periods 11 to 14 against the same run without the tone | every period valid, at most 3 dB, at most 0.5 dB | 4 of 4 valid in each run, floor +0.00 and +0.00 dB, path +0.00 and +0.00 dB | `test-top-tone-overflow-l127-1k`, `-l509-2k` |
| Power in the other delay bins, single noise-free path | quantization floor (at most 2) | at most 2 | `test-top-floor` |
| Valid + invalid + paused periods against triggers | equal | equal in every top-level test | `test` |
| Coherent records against the transaction model, tracker off, fixed and tracking | bit for bit | bit for bit in every coherent test, full and reduced build, and with the long-term reference in its take, update, release and clearing | `test-top-coh-exact_off`, `-exact_fixed`, `-exact_tracking`, `-exact_full`, `-exact_reference` |
| Coherent record error energy below record energy, fixed mode at a 2 kHz offset, K = 16, input 12 dB below full scale, N = 4,096, against a float64 average with exact phases | at least 45 dB | 48.8 dB, worst of 16 records | `test-top-coh-accuracy-4k` |
| Coherent gain of the strongest path over the record's tail noise, tracking at 2 kHz, K = 16, after lock | at least 11 dB above one period (12.0 ideal) | 11.82 dB (float64 average of the same observations 11.83 dB) | `test-top-coh-gain` |
| Lock from a zero seed, -5 and +5 kHz at N = 4,096 and 2 kHz at N = 1,024, with 10 dB SNR per element | within 32 periods | periods 22, 22 and 15 | `test-top-coh-lock-5k-neg`, `-lock-5k-pos`, `-lock-2k-1k` |
| Residual phase error after lock, same runs | below 3 degrees rms | 0.14, 0.11 and 0.28 degrees | same |
| Lock and residual phase error at K = 1, 2 kHz, N = 1,024 | within 32 periods, below 3 degrees | period 21, 0.32 degrees | `test-top-coh-c5-k1` |
| The same with the long-term reference enabled | within 32 periods, below 3 degrees | period 29, 0.42 degrees | `test-top-coh-c5-k1-reference` |
| Lock from a zero seed with the path 10 dB above the mean noise of one period's window and the long-term reference on, 2 kHz at N = 1,024 and -5 and +5 kHz at N = 4,096, five channel seeds each | within 32 periods on every seed | 2 kHz: periods 13, 26, 16, 14, 16; -5 kHz: 24, none in 44, 19, 19, 34; +5 kHz: 42, 23, 22, 37, 24 (missed on 4 of 15 seeds, see known issues) | `test-top-coh-lock-window-snr10`, `-5k-neg`, `-5k-pos` and their `-s<seed>` targets |
| Tracker phase against the carrier after lock, same runs | below 3 degrees rms on every seed | 2 kHz: 1.97, 2.92, 4.21, 2.77, 2.29; -5 kHz: 11.42, none, 4.19, 2.44, 1.26; +5 kHz: 0.62, 2.99, 2.35, 1.83, 1.77 degrees (missed on 3 seeds, and the late locks at +5 kHz leave 2 and 7 periods to measure, see known issues) | same |
| Coherent gain with the path 10 dB above the mean noise of one period's window, tracking at 2 kHz, K = 16, after lock | at least 11 dB above one period | 11.72 dB (float64 average of the same observations 11.75 dB) | `test-top-coh-gain-window-snr10` |
| Clock from each interrupt cause at the ports to its bit and `irq` | as specified | equal for `SLIP`, `CANCEL`, `TABLE_FULL`, `DMA_ERROR`, `COMMIT_APPLIED` and `WINDOW_REFUSED` | `test-top-corner-irq_clocks` |
| Observations skipped over 32 clean periods, N = 4,096, 16 beams, one-step schedule, K = 4, path records | none, every block written | none, 128 of 128 blocks written | `test-top-coh-throughput-4k` |
| Coherent record latency after the last observation's last sample, N = 4,096, no epoch drain | within 3 periods | 2.57 periods at w0 = 3,072, 1.85 at w0 = 0 | `test-top-coh-latency-4k`, `test-top-coh-throughput-4k` |
| Epoch drain of 64 directions meeting 16 block ends, N = 4,096, K = 4 | PDAP drain pauses at most 2 periods, skips measured | 2 periods paused, 17 observations skipped, waiting coherent records in memory 3.90 periods after their last sample | `test-top-coh-c3_epoch_drain` |
| Coherent counting invariants | hold | hold in every coherent test | `test` |
| Covariance records, sets, counters and every record with nulling on, against the transaction model | bit for bit | bit for bit in every covariance test, reduced and full build | `test-top-covar-exact` and the other `test-top-covar-*` targets |
| Noise floor rise of every beam whose main lobe holds no interferer, one wideband interferer 20 dB above the signal per element, every period training, N = 4,096, after the first set is used | at most 3 dB, strongest path within 0.5 dB | -0.03 dB, strongest path +0.00 dB; with nulling off +12.28 dB | `test-top-covar-null1-4k` |
| The same with two interferers from different directions | at most 3 dB, strongest path within 0.5 dB | +0.00 dB, strongest path +0.01 dB; with nulling off +14.84 dB | `test-top-covar-null2-4k` |
| An interferer two codebook steps from the strongest path, inside some beams' main lobes | measured | +0.46 dB outside the interferer's main lobes, +22.33 dB in the worst beam whose main lobe holds it, strongest path -0.00 dB | `test-top-covar-n3-mainlobe` |
| Quiet-period training, path 10 dB above the noise per element halfway between two codebook directions, one interferer | strongest path within 0.5 dB, floor rise at most 3 dB | path +0.02 dB, floor +0.15 dB; with nulling off +24.37 dB | `test-top-covar-quiet-4k` |
| The same case with every period training | measured | path -8.14 dB, floor +31.85 dB | `test-top-covar-quiet-4k` |
| CIR error energy below window energy with nulling on, input 12 dB below full scale, N = 4,096, against float64 MVDR weights from the block's own covariance records | at least 45 dB | 45.7 dB, worst of 32 snapshots | `test-top-covar-accuracy-4k` |
| Solve time of a round | within 7,000 clocks | last write 6,410 clocks after the handover, 6,611 with the codebook port taken 256 clocks in every 1,024, and 6,805 at the worst of eight phases of those 256 clocks; every set reported at 7,000 | `test-null-clocks`, `test-null-port_phase`, `test-top-covar-solve-1k` |
| First period that uses a set at N = 4,096, p the round's last training period | p + 5 at the latest | p + 4 for both sets | `test-top-covar-latency-4k` |
| Periods lost over 32 clean periods at N = 4,096 with 16 beams, estimation, nulling and coherent averaging with hold | none | none (4,096 path records, 0 dropped) | `test-top-covar-throughput-4k` |
| Covariance records beside an epoch drain and coherent records at K = 1, N = 1,024 | none dropped | 26 of 26 written | `test-top-covar-n4-drain-1k` |
| Covariance and set counting invariants | hold | hold in every covariance test | `test` |
| Solver weights against float64 MVDR weights of the same estimate, unit testbench | measured | -72 to -55 dB at L = 4 to 8 with 1 to 3 interferers 20 to 35 dB above the noise; with R a multiple of the identity, 0 of 24,576 weights differ from the quiescent ones | `test-null` |
| The same at L = 10 to 15, three interferers 22.6 to 34.5 dB above the noise | measured | -43.3, -38.9, -35.5, -33.1, -31.6 and -30.7 dB | `test-null-accuracy_strong` |
| The same at L = 10 to 15, noise-free rank-2 estimate | measured | -37.9, -31.8, -25.9, -19.6, -13.4 and -6.5 dB | `test-null-accuracy_rank2` |
| Drawn covariance scenarios against the transaction model, reduced build at N = 1,024: records, covariance records, sets, counters, status, interrupts and the counting rules | bit for bit, every seed | 7 of 7 seeds of the suite; seeds 1 to 60 run once, all pass | `test-top-random-covar-*` |
| Unit and top-level tests | all pass | 311 passed, 0 failed, and 9 known failures (`test-top-covar-accuracy-l12-4k`, `-l15-4k` and seven weak-path lock targets) | `test` |
| Worst setup slack at 425 MHz, slow corner, full build, synthesis layout estimate (with the 15% synthesis derate still applied) | 0 ps or more | +51.2 ps on commit 2580328, in a multiply of a solver engine's output scale | `synth` |
| Worst setup slack at 425 MHz, slow corner, full build, ideal clocks | 0 ps or more, total negative slack 0 | +60.2 ps, total negative slack 0, on a lane-health register of bw_ingress, in 7 min 3 s of wall time and 28 min of processor time with a peak of 19.2 GB, on commit 2580328 | `synth` |
| Cells, registers and area, full build | none stated | 4,982,097 cells, 845,288 registers, 1,382,934 um², on commit 2580328 | `synth` |
| Worst setup slack at 425 MHz, slow corner, bw_coherent alone at LANES=16 SLOTS=16, ideal clocks and layout estimate | 0 ps or more | +108.3 ps with ideal clocks (total negative slack 0), from a seed register to the tracker's phase register, and +3.2 ps with the estimate, in the slot sum tree; 389,578 cells, 87,658 registers; on commit 0ae88b6, whose bw_coherent is that of this version | `synth` with `SYNTH_TOP=bw_coherent SYNTH_PARAMS="LANES=16 SLOTS=16" SYNTH_RESET=rst` and `TOP_LIST` naming a list of `rtl/common.f`, `rtl/zc/bw_zc_sincos.v` and `rtl/coherent.f` |
| Worst setup slack at 425 MHz, slow corner, bw_ingress alone at LANES=16 LOG2N_MAX=12, ideal clocks and layout estimate | 0 ps or more | +106.0 ps with ideal clocks (total negative slack 0), on a canceller path, and +8.1 ps with the estimate, from the DC-free sample into a lag-one product; 299,847 cells, 48,859 registers; on commit 0ae88b6, whose bw_ingress is that of this version | `synth` with `SYNTH_TOP=bw_ingress SYNTH_PARAMS="LANES=16 LOG2N_MAX=12" SYNTH_RESET=rst` and `TOP_LIST` naming a list of `rtl/common.f` and `rtl/ingress.f` |
| Worst setup slack at 425 MHz, slow corner, bw_fft alone at LANES=16 LOG2N_MAX=12, ideal clocks and layout estimate | 0 ps or more | +15.8 ps with ideal clocks (total negative slack 0) and +19.1 ps with the estimate; 407,469 cells, 70,852 registers; on commit bb89d7c, whose bw_fft is that of this version | `synth` with `SYNTH_TOP=bw_fft SYNTH_PARAMS="LANES=16 LOG2N_MAX=12" SYNTH_RESET=rst` |
| bw_pdap forwarding and saturating write | proved | proved, unbounded | `formal` |
| bw_dma record atomicity, write pointer by whole records, drop and lost counts, admission of covariance records into a FIFO of two records, stop, restart and error isolation, all five channels | proved | proved unbounded by k-induction (depth 3), with a ring opened at any clock after reset; the open-record counts and read-pointer rule of channels 3 and 4 proved unbounded (depth 2) on the condition of the accounting invariants, of which the snapshot builder's pending writes and the FIFO room are proved unbounded and the unissued beats and the counts of the sources to 13 clocks, and to 15 clocks with no condition | `formal-dma` |
| bw_dma progress bound (every waiting channel granted a burst within 32 counted clocks, a record within 330), all five channels | proved | proved unbounded (depth 3), on the condition of the three accounting invariants that are proved to 13 clocks | `formal-dma` |
| Coherent bank: no ready direction written by an observation, every word of an added observation read once and written once, no read meeting a pending write | proved | proved unbounded on a bank with 16-bin windows; the written value (old sum plus the eight rotated bins) proved to 32 steps | `formal` |
| Solver: no set write meets a busy set bank or the bank of the applied set | proved | proved unbounded by k-induction (depth 12) | `formal` |
| Mutants killed by the smallest test of their unit that catches them | every row, at most 2 waived | 104 killed, 3 proved equivalent by eqy in the run (M67 at the reduced build, M76 and M83), 2 waived with eqy proofs run by hand (M05 and M25), of the 109 rows, in 1,512 s of processor time | `mutants` |
| Line and branch coverage of `rtl/`, cover points of the test plan | 90%, every point | 99.3% of 6,007 lines and 99.3% of 6,105 branches, 186 of 222 cover points hit, the rest excluded in `dv/coverage/exclusions` with their reasons, without the solver's unit runs | `coverage` |
| Time of the test command, 8 cores | within 30 minutes | 26 min 50 s, on commit a0c8a71 | `.ci/run` |
| Processor time of the test command, from the kernel's accounting of its jobs | under 120 minutes | 169.3 min on the same run (tests 62.5, coverage 45.3, proofs 33.7, mutants 25.2, lint, elaboration and reports 2.7) (missed, see known issues) | `ci` |
| Layout of the reduced build at 425 MHz | every net routed, no DRC, no negative slack at WC and BC, proved equal to the RTL | not run (missed, see known issues). Its synthesis (`synth` with `SYNTH_PARAMS="LANES=4 SLOTS=4 LOG2N_MAX=10"`, the netlist of `pnr-gate-smoke`) on commit 2580328 gives 2,472,681 cells, 417,017 registers and 492,115 um², with a peak of 8.2 GB, and meets 425 MHz by +60.8 ps (total negative slack 0) with ideal clocks and +15.4 ps with the layout estimate. Best layout figure, version 1.1 without bw_cov and bw_null: 739,503 cells and 90 macros, all 768,507 signal nets routed, 0 DRC, WC setup +192.8 / hold +5.5 ps, BC setup +901.2 ps, BC hold -10.8 ps on 83 endpoints, proved equal, 87 min | `pnr-reduced` |
| Layout of bw_framer alone at 425 MHz | as above | 26,382 cells, 2,970 um², all 25,149 signal nets routed, 0 DRC; WC setup +473.9 / hold +75.8 ps, BC setup +972.3 / hold +36.8 ps, total negative slack 0; proved equal; 3 min; on commit bb89d7c, whose bw_framer is the one of this version | `pnr-framer` |
| Layout of bw_ifft with SLOTS=2 LOG2N_MAX=12 at 425 MHz | as above | 89,357 cells and 10 macros, 36,819 um², all 96,234 signal nets routed, 0 DRC; WC setup +567.9 / hold +43.6 ps, BC setup +1,421.1 / hold +12.5 ps, total negative slack 0; proved equal; 6 min; on commit bb89d7c, whose bw_ifft is the one of this version | `pnr-ifft` |
| Layout of bw_cov of the reduced build, LANES=4 LOG2N_MAX=10, at 425 MHz | as above | 84,665 cells and 1 macro, 12,939 um², all 86,319 signal nets routed, 0 DRC; WC setup +511.5 / hold +39.6 ps, BC setup +1,120.6 / hold +12.4 ps, total negative slack 0; proved equal; 3 min; on commit 96a5700, whose bw_cov is the one of this version | `pnr-cov` |
| Layout of one solver engine, bw_null_engine with MACS=4, at 425 MHz | as above | 235,410 cells, 30,409 um², all 242,178 signal nets routed, 0 DRC; WC setup +274.3 / hold +49.2 ps, BC setup +1,117.5 / hold +19.8 ps, total negative slack 0; proved equal; 8 min; on commit 2580328 | `pnr-engine` |
| Layout of the full bw_fft, LANES=16 LOG2N_MAX=12, at 425 MHz | as above | not met (see known issues). On commit bb89d7c, whose bw_fft is the one of this version, with hold repaired to 12 ps above zero: 407,469 cells and 60 macros after synthesis, placed, clock tree built and hold repaired on 183 endpoints, but detailed routing stopped with 1,798 violations after 61 min, over the delay lines' RAM macros, so no final report and no equivalence check; 91 min, peak 8.6 GB. Best figure, with the flow's hold margin of zero on the RTL before the twiddle multiplies were split: 474,972 cells and 60 macros, all 499,851 signal nets routed, 0 DRC, WC setup +345.3 / hold +27.3 ps, BC setup +1,234.5 ps, BC hold -2.9 ps on 1 endpoint, a write data pin of a delay line's RAM macro, proved equal, 72 min | `pnr-fft` |
| Smoke test on the synthesized netlist of the reduced build, from X | passes | passes on the netlist of commit 2580328 (2,472,681 cells), 0 mismatches over 128 path records and 4 snapshots; 81 s, and 5 min 28 s with the synthesis of the netlist | `pnr-gate-smoke` |
| Control outputs known after reset, netlist started from X | every one | every one, in all 256 clocks after reset, on the same netlist; 8 s | `pnr-gate-reset` |

## Known issues

Each line is a known issue of this version and its reason. None of them
corrupts data or hangs the block.

- The test command takes 169.3 minutes of processor time and 27 minutes on
  8 cores (`.ci/run`, commit a0c8a71), against the targets of 120 minutes
  and half an hour. On two cores it could come close to CI's limit of two
  hours. The machine's speed varies between runs: the same proof of the
  coherent bank took 894 s in one run and 1,117 s in another half an hour
  later. The three tone-overflow reference runs that repeat one simulation
  and the mutant baselines that rerun unit tests are the next cuts, and have
  not been made. `make ci` prints its processor time, split by check, and
  its ten costliest jobs.
- A tone that clips the ADC on every lane gives a coarse frequency far from
  the tone once N grows: in the ingress unit testbench, a tone of 2,200
  codes at bin 300.3 starts 0.01 bins off at N = 1,024, 0.03 at 2,048 and
  4.3 at 4,096 (`test-ingress-reduced`, `-2k` and `-full`), mostly from the
  lanes' DC offsets under clipping. The
  block and its model agree bit for bit, and the specification sets no
  accuracy for this case. Clipped lanes are masked after two periods, which
  takes them out of the sum.
- With a reference that fills only part of the band, its own bins stand
  far above the mean bin power, and excision can zero them and hint them
  to the canceller. In runs of the transaction model alone, with the case of
  `test-top-tone-overflow-l127-1k` in the reduced build (127 bins at
  N = 1,024, `EXCISE_RATIO` 0x0400), two hints in a row on bin 552 started
  the canceller on the sounding signal, with and without the tone, and it
  released after two periods, so the periods are valid from number 12
  instead of 11. The block and the model agree with the specification,
  which does not say how to set `EXCISE_RATIO` for a narrow reference. No
  test in the suite runs this case in the reduced build.
- The specification does not say whether a tracked period stores its
  amplitude estimate when the canceller goes off in clock E+4 of that
  period. The block stores none, and no test drives that clock.
- The bw_dma unit testbench checks that snapshots written and dropped add up
  to those sent, so a snapshot that should be written and is dropped and
  counted instead would pass. The drops of a window that arrives while a cut
  window is still padding are not predicted exactly.
- With the path only 10 dB above the noise of one period's window, the
  carrier-offset tracker misses its lock targets at the top level on 7 of
  its 15 weak-path runs, even with the long-term reference on. The tests
  use the gate at 0.6 times the square root of `SLOT_FLOOR`, the
  specification's `REF_SHIFT` = 3, `COH_LOOP` of 2 and 4 and
  `COH_LOOP_LOCKED` of 4 and 6, and the lock threshold of 30 degrees over 8
  errors that they used before the reference. At 2 kHz (N = 1,024) seed 302
  leaves 4.21 degrees rms after lock. At -5 kHz (N = 4,096) seed 241 leaves
  11.42 degrees and seed 244 4.19, seed 242 never locks in 44 periods, and
  seed 246 locks in period 34. At +5 kHz seeds 243 and 246 lock in periods
  42 and 37 (`test-top-coh-lock-window-snr10-s302`, `-5k-neg`,
  `-5k-neg-s242`, `-s244`, `-s246`, `-5k-pos` and `-5k-pos-s246`, known
  failures). `test-top-coh-lock-window-snr10-5k-pos` passed on seed 243
  before the reference was enabled, with the running-sum detector, and now
  fails. Every run agrees with the transaction model bit for bit. The
  model's period notes of seed 243 show the likely cause: at each block's
  second observation, where the running sum holds one observation, noise
  bins pass the gate and take nearly all 64 entries before the path's bin,
  and the one-shot products of those entries add noise to the error of
  every block. The unit testbench, which drives windows directly with a path in every
  slot, locks within 28 periods and leaves at most 2.64 degrees rms on
  channel seeds 1 to 15 (`test-coherent-weak_lock`). Two other settings were
  tried in the transaction model alone on the same 15 seeds and were worse:
  the specification's full starting point with a lock threshold of 25
  degrees over 12 errors met both targets on 6 seeds, and a detector that
  compares with the running sum until lock and with the long-term reference
  after it left five seeds without lock in 44 periods.
- bw_null keeps its factors, quiescent weights and vectors (about 17 kbit
  per engine) in single registers behind read multiplexers of up to 128 to
  1, about 1.5 million cells in the full build, and its eight engines keep
  their 16-element size in the reduced build. Banks of flip-flops, one per
  lane, were tried for the matrices and vectors: one 16-element engine came
  to 160,177 cells against 201,065, short of the target of half the size,
  and the coverage build of the solver's unit testbench with them did not
  finish within the test command's limit of 20 minutes, so they are not in
  this version. Reaching half the size needs register-file macros with a
  read and a write port, which the RAM wrapper does not offer yet.
- The solver keeps about 21 bits of the trace in its 24-bit entries, so its
  weights depart from float64 MVDR weights more as the loading grows. With
  three interferers 22.6 to 34.5 dB above the noise they depart by -43.3 dB
  at L = 10 and -30.7 dB at L = 15 (`test-null-accuracy_strong`), and for a
  noise-free rank-2 estimate by -37.9 dB at L = 10 and -6.5 dB at L = 15
  (`test-null-accuracy_rank2`). The 45 dB CIR target is met at L = 8
  (`test-top-covar-accuracy-4k`) and missed in the same scenario at L = 12
  and L = 15, with 44.5 and 44.3 dB at the worst of 32 snapshots
  (`test-top-covar-accuracy-l12-4k`, `test-top-covar-accuracy-l15-4k`,
  known failures).
- The solver's unit tests are left out of `make coverage` and run in the
  simulator only, because the coverage build of their testbench did not
  finish within its 20-minute limit (Verilator writes the testbench's
  initial block as one coroutine of about six million lines). The solver's
  lines are covered by the top-level runs of the reduced build alone.
- Coherent record headers carry no set number, because every bit of that
  header is in use. A change of weights breaks a coherent block, so the set
  of a block is the set number of the path records and snapshots of its
  periods.
- With a full-scale codebook many adapted weights saturate (391 per set in
  the quiet-period case with every period training). The specification
  advises a codebook 6 dB below full scale with nulling, which nothing
  enforces.
- bw_cov's mapping of element pairs into record beats holds for builds of 4 and 16 lanes only. With nulling on, bw_beam
  waits for a period's lane mask before it loads the weights, which leaves
  less margin after a slip, and its codebook bank stays busy for periods
  that load from a set bank, so the host can see more refused writes than
  needed.
- No build with `MACS` other than 4 is tested. The clamps of the solver's
  scaling, the directions whose w^H u is not positive and a handover in the
  clock of a discard pulse while a solve runs have unit tests
  (`test-null-clamps`, `test-null-discard_handover_solving`). The specification gives no exact clock for the `SOLVING` and
  `WAITING` status bits, and gives the first codebook read's clock but not
  those of later directions, which the solver delays by one clock for every
  masked element. The solver's control module holds about 640 lines of
  logic, a little over the house limit.
- The 7,000-clock solve assumes that the period loads take at most a quarter
  of the codebook port. After a burst of slips at N = 1,024 they can take
  more, and in the unit testbench the last write then comes 8,612, 8,868 and
  9,808 clocks after the handover with the port taken 50%, 75% and 88% of
  the time, and 11,608 in a storm of slips (`test-null-port_storm`). That
  test holds each of these solves to the solver's schedule and checks that
  `round_ready` is low 8,192 clocks after the handover, where the next round
  of N = 1,024 with m = 0 completes, so that round is dropped and counted. At
  the top level the slips that lengthen a solve also abort the round being
  built, so no top-level test reaches a round that meets a busy solver.
  `test-top-covar-drop-1k` drops rounds with nulling disabled, and
  `test-top-covar-zero` and `test-top-random-covar-39` each drop a round
  that meets a waiting set.
- An epoch drain of 64 directions pauses 9 periods at N = 1,024 and 4 at
  N = 2,048, against the target of two periods, because 264 KB can't cross a
  256-bit port in two periods at those sizes (`test-top-drain-1k`,
  `test-top-drain-2k`). The two-period target is met at N = 4,096. When an
  epoch drain meets 16 block ends at N = 4,096, the coherent records wait
  behind it and reach memory 3.90 periods after their last sample, and 17
  observations are skipped (`test-top-coh-c3_epoch_drain`).
- The layout of the reduced build with bw_cov and bw_null has not been run
  (`pnr-reduced`). Its synthesis on commit 2580328 gives 2,472,681 cells and
  492,115 um², about three times the 739,503 cells of version 1.1, because
  the solver's eight engines keep their 16-element size in the reduced
  build. Scaled from the 7.7 GB and 87 minutes of the version 1.1 layout,
  it would need about three times the memory and time, more than the
  8-core, 23 GB machine has, and an earlier run was stopped in
  floorplanning. Engines sized by the build's lane count would bring the
  reduced build back near the size of version 1.1. bw_cov (`pnr-cov`) and
  one solver engine (`pnr-engine`) are laid out on their own instead and
  meet every target. The best layout of the reduced build remains that of
  version 1.1, which missed hold at the fast corner by 10.8 ps on 83
  endpoints with every net routed, no DRC and setup met at both corners.
  `syn/config.mk` repairs its hold to 12 ps above zero, which has not been
  run. The gate-level smoke and reset tests pass on the synthesized netlist
  of commit 2580328 (`pnr-gate-smoke`, `pnr-gate-reset`).
- The layout of the full bw_fft has not met its targets in two runs
  (`pnr-fft`). With the flow's hold margin of zero, on the RTL before the
  twiddle multiplies were split, every net routed with no DRC and setup met
  at both corners, but hold at the fast corner missed by 2.9 ps on a write
  data pin of a delay line's RAM macro. With hold repaired to 12 ps above
  zero, on commit bb89d7c, whose bw_fft is that of this version, detailed
  routing stopped after 61 minutes with 1,798 violations over the delay
  lines' RAM macros. A smaller hold margin or more room around the macros
  has not been tried.
- Synthesis trades every picosecond that a path has to spare for area, so
  the worst slack of each build ends within a few tens of picoseconds of
  zero, and the path that holds it moves between units from one run to the
  next. On nearly the same RTL, a change confined to bw_detect moved the full
  build from +15.9 to -18.1 ps with ideal clocks, on the output shift of the
  solver's scale, which had not changed (`make synth`, commits 96a5700 and
  0196f36). That shift is now decoded a clock ahead. The multiplies and
  accumulates of the covariance MAC lanes, the block engine's adds, the
  solver engines' diagonal load and trace, the long products and sums of the
  output scale and the detection tail sum are each split over two clocks.
  The solver's MAC lanes still hold a 24 x 24 multiply or a 54-bit add in a
  stage, and its pivot unit a 25 x 25 multiply. A later change anywhere can still move a path
  of an unchanged unit past the clock, which `make synth` of both builds
  shows. bw_fft alone has +15.8 ps with ideal clocks, and bw_ifft was not
  synthesized alone. The full build is not laid out as a whole, and no build
  uses the 2,048 x 39 RAM macro, because the RAM wrapper picks it only for
  words of about 39 bits or fewer.
- A covariance record whose first beat comes in the first clock after reset
  is dropped and counted, as the specification now says, because the FIFOs
  take no beat in that clock. The elaboration check warns that eight reads
  of per-channel arrays in `bw_dma_axi` could pass their fifth entry, which
  the channel numbers 0 to 4 never do.
- The bw_dma proof (`formal-dma`) proves unbounded, on all five channels,
  record atomicity, pointers that move by whole records, exact drop and
  lost-record counts, admission of covariance records at their first beat,
  stop, restart and error isolation, and the snapshot builder's pending
  writes and the FIFO room. The progress bound of all five channels and the
  open-record counts of channels 3 and 4 are proved unbounded on the
  condition of three accounting invariants (the unissued beats and the
  counts of the sources), which are proved only to 13 clocks. In the proof
  the rings of the path, drain, snapshot and coherent channels never hold
  more than their FIFOs, so none of their records is refused for its FIFO
  alone there. The proofs of bw_dma (13 min on two jobs) and bw_pdap (11 min)
  and the bounded value check of the coherent bank (10 min) are the longest
  jobs of the test command.
- The coherent bank proof checks the value of a write to 32 steps, which does
  not reach a block's second observation, so the addition to an old sum is
  checked in simulation only. The proof and several checkers read internal
  register names of bw_coherent_slot and bw_dma, so renaming them breaks the
  bind.
- At the top level the beams saturate, which invalidates the period, before
  a window passes about 31,000 in magnitude, so `test-top-coh-c1_k256` drives
  the coherent sums to 7.9 million. The full 25-bit range is exercised by the
  unit testbench of bw_coherent.
- Whether a coherent direction is still ready at a window start depends on
  the clock at which bw_dma took its record's last beat, which host memory
  does not always show. Where the model has to guess such a decision
  (`test-top-coh-c2_commit_k`, `test-top-coh-c4_slverr` and some drawn
  scenarios), the run compares the coherent counters and tracker registers
  with the model only loosely, and the block balance to within one open block
  per guess. The order of the records in the coherent ring is checked against
  the round-robin rule only by the unit testbench.
- The interrupt output and `IRQ_STATUS` are compared in every top-level test.
  The bits whose cause is seen at the ports are compared at the clock that
  the specification gives, but `LANE_MASKED`, `IFFT_SATURATION`,
  `EPOCH_DRAINED`, `EXCISE_OVER` and `COH_UNLOCK` have no clock, so the model
  lets them set up to 3 clocks after their event, and a bit whose event clock
  it cannot decide at a read (mostly `IFFT_SATURATION` of a cut window) is
  left out of that read. Most scenarios keep `irq` high through
  `COMMIT_APPLIED`, so only `test-top-corner-irq_clocks` shows the exact
  clocks on `irq`.
- Some cover points are reached only in the instances of one testbench and
  not in those of the others: the gate, CORDIC and locked-shift points of
  the coherent checkers only in the coherent unit testbench, several
  bw_cov and bw_null points only in their unit testbenches, and the points
  of the other record channels only outside the channel 4 testbench. They
  are excluded in the instances that miss them, each with its reason.
- The block never writes a snapshot with the short bit set: a window is cut
  only by a slip or disable, which marks its period invalid before its first
  window bin, and invalid periods take no snapshot. The bit is exercised in
  the bw_dma unit test, and `test-top-corner-snapshot_slip` checks that the
  snapshots around a slip stay whole. A done event in the same clock as a bin
  of its own window, which bw_ifft never sends, is reached only by the
  `done_with_bin` case of the bw_dma unit test and by the proof's cover task.
- The excision look-ahead (11,264 bits) and the active and staging beam
  weights (131,072 bits, read in parallel every clock) are flip-flops rather
  than RAM macros, although each holds more than 4,096 bits.
- Verilator places no line point in continuous assignments, so the
  carry-save adders are checked by the bit-exact tests, not measured by line
  coverage. Constant functions that only set parameters are excluded from
  line coverage by name.
- Mutant M23 was recorded as a datapath line by the drawing script, although
  `valid3_reg` is control. The table is kept as drawn. Mutant M44 left the
  table because its line, a default that every field of the coherent header
  overwrote, was removed as dead code, and M47 was drawn in its place.
- Mutants M59 and M60 of bw_null change nothing at the unit's ports, as far
  as a reading of the RTL shows. They are killed by three assertions of the
  solver's checker (`trace_on_diagonal`, `trace_closed_after_exponent`,
  `load_after_last_entry`), not by a port check, and the last of them holds
  the control's latency of three clocks. M67 is proved equivalent in the
  mutant run at the reduced build (4 lanes) only, because the proof of the
  full build took 21 minutes, past the run's limit of 600 s per job. The full
  build passed once by hand.
- M05 and M25 stay waived, with their eqy proofs run by hand, because
  neither fits the 600 s limit of a mutant job. M05 took 17 minutes at one
  job for this version, and M25 was not rerun.
- M76 of bw_dma and M83 of bw_coherent survive their tests and are proved
  equivalent by eqy in the mutant run. M76 is proved only with a slave that
  answers with the IDs 0 to 4, because the specification does not say what
  a response with any other ID does. Each proof needs about 3 minutes of
  processor time, but on a machine loaded several times over its cores the
  proofs took 412 s (M76) and 497 s (M83) in the run that passed, and the
  proof of M76 ran past the 600 s limit of a mutant job in an earlier run,
  which failed on it.
- The eight rows drawn on this version's new lines (M78 to M85) come from
  bw_csr_regs.v, bw_beam_loader.v, bw_null_mac.v and bw_coherent_reference.v.
  The draw also covered bw_cov.v and bw_csr_events.v, from whose new lines
  shuf picked none, and rtl/bw_top.v, whose new lines are declarations and
  port connections that take no fault. The draw script reads only the files in
  the unit folders of `rtl/`, so it would not find a line of
  `rtl/bw_top.v` in any case. The other new lines of bw_null and
  bw_coherent_detector.v were left out of the draw while they still
  changed.
- M12 and M52 left the table because the timing changes of this version
  removed their lines (the shared size register of bw_ifft and the carry
  chain adder of the phase detector), and M68 and M69 were drawn in their
  place. The text of M64, `if (gather) begin`, appears twice in
  bw_cov_block.v. The mutant is applied at its recorded line, and if that
  line moves, the draw script stops until the line is set in the table by
  hand.
- The drawn covariance scenarios (`test-top-random-covar-*`) compare only the
  periods after a mid-run reset, because the model starts there, and compare
  the coherent counters, tracker registers and number of coherent records
  only to within one per guess where the model has to guess a coherent
  handover. A rewrite of a whole codebook bank holds the control bus for
  about 16 periods, so the events drawn after it run late. With m of 3 or
  more no block completes in a run, and few runs read an applied set. Like
  the drawn coherent scenarios, they are not in the coverage runs.
- The specification bounds the start of a drain only from above when the
  epoch's last window adds to no slot. The block then starts the drain at
  the decision, so the next period is not paused, and the model takes that
  period's class from its own records.
- A write into a set bank that a period is loading is checked only by the
  set-bank unit testbench.
