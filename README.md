# Broadway-CS

Broadway-CS is the receive processor of a 16-element wideband channel
sounder. It takes one complex sample per element per clock at 425 MHz,
transforms every element's period of N = 1,024, 2,048 or 4,096 samples,
excises narrowband interferers, forms 16 beams from a 64-direction codebook,
correlates each beam with an on-chip Zadoff-Chu reference, and returns each
beam's channel impulse response over a 1,024-bin delay window. From that
window it reports the strongest paths, accumulates power-delay-angle profiles
(PDAPs) and writes path records, profile drains and impulse-response
snapshots into host memory over AXI4.

This is version 1.0 of the block. Every feature below is built and tested,
the full build meets 425 MHz in synthesis, and the layout runs of `make pnr`
pass with their routed netlists proved equal to the RTL. The misses and
limits that remain are listed under known issues.

```text
              16 lanes (AXI4-Stream, 12-bit I/Q)          trigger + timestamp
                           |                                      |
                    +-------------+                        +-------------+
                    | bw_ingress  |<-- lane mask, flags -->|  bw_framer  |
                    | DC, health, |                        | period table|
                    | tone cancel |                        +-------------+
                    +-------------+                               ^
                           |                                      | posts, releases
                    +-------------+   +-----------+   +---------+ |  +---------+
                    |   bw_fft    |-->| bw_excise |-->| bw_beam |-+->|  bw_zc  |
                    | 16 x R2²SDF |   | bin zeroing|  | 16 x 16 |    | ZC ref  |
                    +-------------+   +-----------+   +---------+    +---------+
                                                                          |
                    +-------------+   +-----------+   +---------+    +---------+
   AXI4 master <----|   bw_dma    |<--| bw_pdap   |<--|bw_detect|<---| bw_ifft |
   256-bit          | three rings |   | 16 banks  |   | top-8   |    | window  |
                    +-------------+   +-----------+   +---------+    +---------+
                           ^                                              |
                           +------------------- snapshots ----------------+

   AXI4-Lite ---> bw_csr (shadow registers, commit at the period boundary, counters, irq)
```

## Features

- 16 lanes at one sample per clock with DC removal, saturation and dropout
  counting, per-lane power and variance, two-strike lane masking and a
  one-tone canceller with a frequency-locked loop. The ingress settings are
  held per period, like every other setting.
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
- Three host rings through one AXI4 master, with whole-record drops, an admit
  pointer per ring, and per-channel error stop and restart.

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
make lint elab test formal mutants coverage
```

`lint` runs Verilator and slang on the shipped build (16 lanes, 16 slots,
N up to 4,096) and on the reduced build (4 lanes, 4 slots, N up to 1,024).
`elab` runs the synthesis tool's lint on both. `test` runs every unit test and
the top-level tests and ends with a line `N passed, N failed`. Tests listed in
`dv/known_failures.txt` run and are reported, but don't fail the run.
`formal` runs the SymbiYosys proofs in `dv/formal/`, and `mutants` applies
each of the 30 deliberate test bugs in `dv/mutants/mutants.tsv` to a copy of
the tree and runs its unit's own test against it. `coverage` builds the tests
again under Verilator and fails below 90% of the lines or branches of `rtl/`,
or on a cover point of the test plan that no run reaches, unless
`dv/coverage/exclusions` gives its reason. `.ci/run` installs what the flow
needs and runs the test command.

`make synth` synthesizes the full build at the slow corner. `make pnr` runs
three layouts, each through synthesis, layout with the stock flow from
`syn/config.mk` and `syn/bw_top.sdc`, the equivalence check of the routed
netlist and a summary of the reports: bw_framer alone as a quick check of the
flow, the reduced build (LANES=4 SLOTS=4 LOG2N_MAX=10), which holds every
unit with its RAM macros, and bw_ifft with SLOTS=2 LOG2N_MAX=12, the smallest
transform whose longest delay line is built from four banks of the
256 x 256 RAM macro, as in the full build. `make pnr-fft` lays out the full
bw_fft (LANES=16 LOG2N_MAX=12) on its own, outside `make pnr`, because it
takes about 40 minutes. `make pnr-gate` runs the smoke test and a reset test
on the synthesized netlist of the reduced build. The tools behind each step
are listed in [tools/README.rst](tools/README.rst).

## Measured results

Every figure below names the make target that measured it. The figures of
`synth` and `pnr` come from single runs on this version of the RTL, except
where a row says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| CIR error energy below window energy, worst of 16 beams, input 12 dB below full scale, N = 4,096 | at least 45 dB | 49.2 dB (36 snapshots) | `test-top-accuracy-4k` |
| Strongest path's delay bin and direction against the float64 chain | equal | equal in 9 of 9 periods | `test-top-accuracy-4k` |
| Periods lost over 32 clean periods, 16 lanes, 16 beams, N = 4,096 | none | none (32 valid, 3,777 path records, 0 dropped) | `test-top-throughput-4k` |
| Path record latency to the write response, N = 4,096 | within 3 periods | 1.35 periods | `test-top-throughput-4k` |
| Path record latency to the write response, N = 1,024, worst test with a steady host memory | within 3 periods | 2.39 periods | `test-top-exact-full-1k` |
| Periods paused by a 64-direction epoch drain, N = 4,096 | at most 2 | 2 | `test-top-drain-4k` |
| Periods paused by a 64-direction epoch drain, N = 2,048 and 1,024 | at most 2 | 4 and 9 (missed, see known issues) | `test-top-drain-2k`, `test-top-drain-1k` |
| Noise floor rise with a tone 20 dB above the signal | at most 3 dB | 0.07 dB | `test-top-tone` |
| Strongest path change with that tone | at most 0.5 dB | 0.01 dB | `test-top-tone` |
| Power in the other delay bins, single noise-free path | quantization floor (at most 2) | at most 2 | `test-top-floor` |
| Valid + invalid + paused periods against triggers | equal | equal in every top-level test | `test` |
| Unit and top-level tests | all pass | 117 passed, 0 failed, 64 of them top-level tests; no test is listed as a known failure | `test` |
| Worst setup slack at 425 MHz, slow corner, full build, synthesis layout estimate (with the 15% synthesis derate still applied) | 0 ps or more | +52.7 ps | `synth` |
| Worst setup slack at 425 MHz, slow corner, full build, ideal clocks | 0 ps or more | +34.0 ps, total negative slack 0 | `synth` |
| Cells, registers and area, full build | none stated | 2.59 M cells, 437,517 registers, 819,697 um² | `synth` |
| bw_pdap forwarding and saturating write | proved | proved, unbounded | `formal` |
| bw_dma record atomicity, write pointer by whole records, drop count, error isolation | proved | proved unbounded by k-induction on a reduced build, except the issue count and the snapshot FIFO room, which are proved to a depth of 15 clocks. A cover trace writes a snapshot record of a whole window at clock 33 | `formal` |
| Mutants killed by their unit's own test | 30, at most 2 waived | 28 killed, and 2 proved equivalent with eqy and waived (`scripts/mutants/prove.sh`, rerun for M05 after the PDAP add was split; the ingress RTL of M25 is unchanged since its proof) | `mutants` |
| Line and branch coverage of `rtl/`, cover points of the test plan | 90%, every point | 100.0% of 3,068 lines and 99.9% of branches (3,614 of 3,616), 92 of 99 cover points hit and 7 excluded with their reasons | `coverage` |
| Layout of the reduced build at 425 MHz | every net routed, no DRC, no negative slack at WC and BC, proved equal to the RTL | 630,352 cells and 72 macros, 172,508 um², all 658,651 signal nets routed, 0 DRC; WC setup +264.0 / hold +28.3 ps, BC setup +887.6 / hold +6.3 ps, total negative slack 0; proved equal; 46 min | `pnr-reduced` |
| Layout of bw_framer alone at 425 MHz | as above | 19,145 cells, 2,136 um², all 18,067 signal nets routed, 0 DRC; WC setup +801.0 / hold +66.7 ps, BC setup +1,115.5 / hold +30.5 ps, total negative slack 0; proved equal; 7 min | `pnr-framer` |
| Layout of bw_ifft with SLOTS=2 LOG2N_MAX=12 at 425 MHz | as above | 83,482 cells and 10 macros, 36,068 um², all 88,011 signal nets routed, 0 DRC; WC setup +311.4 / hold +49.2 ps, BC setup +1,373.2 / hold +12.8 ps, total negative slack 0; proved equal; 9 min | `pnr-ifft` |
| Layout of the full bw_fft, LANES=16 LOG2N_MAX=12, at 425 MHz | as above | 489,227 cells and 60 macros, 202,533 um², all 502,745 signal nets routed, 0 DRC; WC setup +427.3 / hold +36.0 ps, BC setup +1,323.1 / hold +3.1 ps, total negative slack 0; proved equal; 42 min. Run with the same settings before the target took its name | `pnr-fft` |
| Smoke test on the synthesized netlist of the reduced build, from X | passes | passes, 0 mismatches | `pnr-gate-smoke` |
| Control outputs known after reset, netlist started from X | every one | 21 of 21, in all 256 clocks after reset | `pnr-gate-reset` |

## Known issues

Each line is a known issue of this version and its reason. None of them
corrupts data or hangs the block.

- An epoch drain of 64 directions pauses 9 periods at N = 1,024 and 4 at
  N = 2,048, against the target of two periods, because 264 KB can't cross a
  256-bit port in two periods at those sizes (`test-top-drain-1k`,
  `test-top-drain-2k`). The two-period target is met at N = 4,096.
- The full build is synthesized and timed (`synth`) but not laid out as a
  whole. Its transforms are laid out at LOG2N_MAX=12 as the full bw_fft
  (`pnr-fft`) and as bw_ifft with two slots (`pnr-ifft`). The 16-slot bw_ifft
  is not laid out. No build uses the 2,048 x 39 RAM macro, because the RAM
  wrapper picks it only for words of about 39 bits or fewer.
- The bw_dma proof leaves the issue count and the snapshot FIFO room bounded
  at 15 clocks, because the snapshot builder's pending writes have no
  invariant yet. The proof opens the rings only in reset. The progress bound
  (every beat of an admitted record issued within 330 clocks while the slave
  is ready) is checked only in simulation.
- The block never writes a snapshot with the short bit set: a window is cut
  only by a slip or disable, which marks its period invalid before its first
  window bin, and invalid periods take no snapshot. The bit is exercised in
  the bw_dma unit test, and `test-top-corner-snapshot_slip` checks that the
  snapshots around a slip stay whole.
- After a swap of the codebook banks that is committed while the block is
  disabled and the period table still holds periods, both banks refuse every
  host access until the table is empty.
- The excision look-ahead (11,264 bits) and the active and staging beam
  weights (131,072 bits, read in parallel every clock) are flip-flops rather
  than RAM macros, although each holds more than 4,096 bits.
- No test places a commit within 27 clocks of a `ZC_PRIME` write, so the
  commit's wait for the reciprocal is not checked at its edge.
- The interrupt output and `IRQ_STATUS` are compared only in scenarios with
  the key `check_irq`.
- Verilator places no line point in continuous assignments, so the
  carry-save adders are checked by the bit-exact tests, not measured by line
  coverage. Constant functions that only set parameters are excluded from
  line coverage by name.
- The test command (`.ci/run`) took 35 minutes on 8 cores, over the aim of
  half an hour: about 2 minutes for lint and elab, 9 for the tests, 5 for the
  proofs, 13 for the mutants and 6 for coverage.
- Mutant M23 was recorded as a datapath line by the drawing script, although
  `valid3_reg` is control. The table is kept as drawn.
