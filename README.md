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
  pointer per ring, per-channel error stop and restart, and a header flag for
  a snapshot whose window was cut.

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
the layout of the reduced build (LANES=4 SLOTS=4 LOG2N_MAX=10), which holds
every unit with its RAM macros, and of bw_framer alone as a quick check of the
flow: synthesis, layout with the stock flow from `syn/config.mk` and
`syn/bw_top.sdc`, the equivalence check of the routed netlist and a summary of
the reports. `make pnr-gate` runs the smoke test and a reset test on the
synthesized netlist of the reduced build. The tools behind each step are
listed in [tools/README.rst](tools/README.rst).

## Measured results

Every figure below names the make target that measured it. The figures of
`synth` and `pnr` come from single runs on this version of the RTL, except
where a row says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| CIR error energy below window energy, worst of 16 beams, input 12 dB below full scale, N = 4,096 | at least 45 dB | 49.2 dB | `test-top-accuracy-4k` |
| Strongest path's delay bin and direction against the float64 chain | equal | equal in 9 of 9 periods | `test-top-accuracy-4k` |
| Periods lost over 32 clean periods, 16 lanes, 16 beams, N = 4,096 | none | none (3,777 path records, 0 dropped) | `test-top-throughput-4k` |
| Path record latency to the write response, N = 4,096 | within 3 periods | 1.35 periods | `test-top-throughput-4k` |
| Path record latency to the write response, N = 1,024, worst test with a steady host memory | within 3 periods | 2.39 periods | `test-top-exact-full-1k` |
| Periods paused by a 64-direction epoch drain, N = 4,096 | at most 2 | 2 | `test-top-drain-4k` |
| Periods paused by a 64-direction epoch drain, N = 2,048 and 1,024 | none stated | 4 and 9 | `test-top-drain-2k`, `test-top-drain-1k` |
| Noise floor rise with a tone 20 dB above the signal | at most 3 dB | 0.07 dB | `test-top-tone` |
| Strongest path change with that tone | at most 0.5 dB | 0.01 dB | `test-top-tone` |
| Power in the other delay bins, single noise-free path | quantization floor (at most 2) | at most 2 | `test-top-floor` |
| Valid + invalid + paused periods against triggers | equal | equal in every top-level test | `test` |
| Worst setup slack at 425 MHz, slow corner, full build, ideal clocks | 0 ps or more | +63.0 ps, total negative slack 0 | `synth` |
| Worst setup slack at 425 MHz, slow corner, full build, synthesis layout estimate | 0 ps or more | -92.6 ps with the synthesis derate of 15% still applied (see known issues) | `synth` |
| Cells, registers and area, full build | none stated | 2.62 M cells, 436,525 registers, 822,597 um² | `synth` |
| bw_pdap forwarding and saturating write | proved | proved, unbounded | `formal` |
| bw_dma record atomicity, write pointer by whole records, drop count, error isolation | proved | proved to a depth of 15 clocks, where a cover trace completes a record on all three channels | `formal` |
| Mutants killed by their unit's own test | 30, at most 2 waived | 28 killed, and 2 proved equivalent with eqy and waived (proofs rerun on this RTL by `scripts/mutants/prove.sh`) | `mutants` |
| Line and branch coverage of `rtl/`, cover points of the test plan | 90%, every point | 97.7% and 98.0%, 92 of 99 cover points hit and 7 excluded with their reasons | `coverage` |
| Layout of the reduced build at 425 MHz | every net routed, no DRC, no negative slack at WC and BC | 639,304 cells and 72 macros, 172,613 um², all 658,884 signal nets routed, 0 DRC; WC setup +227.7 / hold +20.8 ps, BC setup +896.1 / hold +5.8 ps, total negative slack 0 | `pnr-reduced` |
| Layout of bw_framer alone at 425 MHz | as above, and proved equal to the RTL | 17,018 cells, 0 DRC, WC setup +847.0 / hold +48.8 ps, BC setup +1,139.9 / hold +25.1 ps, proved equal (run before the fan-out limit joined the constraints) | `pnr-framer` |
| Equivalence of the routed reduced build with its RTL | proved | no answer: an earlier run on one thread used up its budget of 3,600 s, and the run on this RTL was stopped before it ended (see known issues) | `pnr-reduced` |
| Smoke test on the synthesized netlist of the reduced build, from X | passes | passes, 0 mismatches | `pnr-gate-smoke` |
| Control outputs known after reset, netlist started from X | every one | 21 of 21, in all 256 clocks after reset | `pnr-gate-reset` |

## Known issues

Each line is a known issue of this version and its reason.

- The synthesis layout estimate of the full build misses 425 MHz by 92.6 ps
  on the saturating accumulate of the PDAP banks (`synth`). Synthesis builds
  with a late derate of 15% so that its ideal-clock timing meets the clock,
  and it reports its layout estimate with that derate still applied. Two
  restructurings of the accumulator add made it slower and were not kept.
  The reduced build's layout meets the clock at both corners.
- The equivalence check of the routed reduced build (about 640,000 cells)
  has not given an answer (`pnr-reduced`): an earlier run on one thread used
  up its budget of 3,600 s, and the run on this RTL was stopped before it
  ended. The layout sign-off of the whole block is therefore not complete.
  bw_framer alone is proved (`pnr-framer`). The check should be run unit by
  unit, or from reset with more threads. For this reason this version is not
  yet released as 1.0.
- No layout run uses the 2,048 x 39 RAM macro of the full build's largest
  delay lines, and the full build itself is synthesized but not laid out.
- An epoch drain of 64 directions pauses 9 periods at N = 1,024 and 4 at
  N = 2,048, because 264 KB can't cross a 256-bit port in two periods at
  those sizes (`test-top-drain-1k`, `test-top-drain-2k`). The two-period
  figure holds at N = 4,096.
- The bw_dma proof is bounded at 15 clocks on a reduced build. Its cover trace
  completes a snapshot record only for a cut window, because a whole window
  needs about 36 clocks. The progress bound (every beat of an admitted record
  issued within 330 clocks while the slave is ready) is checked only in
  simulation, because it lies beyond the proof's depth.
- The block never writes a snapshot with the short bit set: a window is cut
  only by a slip or disable, which marks its period invalid before its first
  window bin, and invalid periods take no snapshot. The bit is exercised in
  the bw_dma unit test, and `test-top-corner-snapshot_slip` checks that the
  snapshots around a slip stay whole.
- Line coverage fell from 99.4% to 97.7% after the restructuring.
  Verilator counts none of the lines of the carry-save modules of bw_beam and
  bw_zc as reached, although every bit-exact test runs through them.
- After a long disable with a nonzero DC shift, the transaction model and the
  block differ by a few codes, because the model skips the lane samples of a
  disabled block while the DC tracker keeps running. This was found while
  the coverage scenarios were written, and those keep the DC shift at zero
  across their long disables.
- The excision look-ahead (11,264 bits) and the active and staging beam
  weights (131,072 bits, read in parallel every clock) are flip-flops rather
  than RAM macros, although each holds more than 4,096 bits.
- Mutant M23 was recorded as a datapath line by the drawing script, although
  `valid3_reg` is control. The table is kept as drawn.
