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
  one-tone canceller with a frequency-locked loop.
- A flywheel period counter with trigger tolerance, late timestamp fill,
  cancel, slip and relock rules, and an 8-entry period table that carries
  every period's settings with its data.
- 16 forward and 16 inverse R2²SDF transforms at N = 1,024, 2,048 and 4,096,
  with bins in bit-reversed order through every frequency-domain stage.
- Excision of up to 16 bins per period against a sliding wideband mean.
- 16 beams from a double-buffered codebook of 64 directions x 16 elements x
  8 subbands, with a sweep schedule of up to 4 steps of 16.
- A Zadoff-Chu reference evaluated per bin with Barrett reduction, with no
  stored sequence.
- Noise floor, top-8 peaks and path records per beam, 32-bit saturating PDAP
  banks with forwarding and lazy clear, and epoch drains.
- Three host rings through one AXI4 master, with whole-record drops, an admit
  pointer per ring and per-channel error stop and restart.

The specification is [doc/interface.rst](doc/interface.rst). The signals
between units are described in [doc/microarchitecture.rst](doc/microarchitecture.rst),
the review of the plan in [doc/design_review.rst](doc/design_review.rst) and
the verification environment in [doc/verification.rst](doc/verification.rst).
Software sees the block through [sw/include/bw_regs.h](sw/include/bw_regs.h).

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one folder per unit, the shared include and the file lists (`rtl/bw_top.f`, assertions in `rtl/bw_top_sva.f`) |
| `dv/` | Unit testbenches (`dv/unit/`), the top-level testbench and C++ models (`dv/tb/`, `dv/models/`), test inputs (`dv/tests/cases/`), proofs (`dv/formal/`) and the mutant table (`dv/mutants/`) |
| `doc/` | The specification and the design documents |
| `syn/` | Constraints and the layout configuration |
| `sw/` | The C register header |
| `scripts/` | Generators of the constant tables, and the mutant and summary scripts |
| `tools/` | Everything that names the simulator, synthesis, layout and equivalence tools. See [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is:

```sh
make lint elab test formal mutants
```

`lint` runs Verilator and slang on the shipped build (16 lanes, 16 slots,
N up to 4,096) and on the reduced build (4 lanes, 4 slots, N up to 1,024).
`elab` runs the synthesis tool's lint on both. `test` runs every unit test and
the top-level tests and ends with a line `N passed, N failed`. Tests listed in
`dv/known_failures.txt` run and are reported, but don't fail the run.
`formal` runs the SymbiYosys proofs in `dv/formal/`, and `mutants` applies
each of the 30 deliberate test bugs in `dv/mutants/mutants.tsv` to a copy of
the tree and runs its unit's own test against it. `make synth` and
`make coverage` are separate targets. `.ci/run` installs what the flow needs
and runs the test command.

## Measured results

Every figure below names the make target that measured it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| CIR error energy below window energy, worst of 16 beams, input 12 dB below full scale, N = 4,096 | at least 45 dB | 49.2 dB | `test-top-accuracy-4k` |
| Strongest path's delay bin and direction against the float64 chain | equal | equal in 9 of 9 periods | `test-top-accuracy-4k` |
| Periods lost over 32 clean periods, 16 lanes, 16 beams, N = 4,096 | none | none (3,777 path records, 0 dropped) | `test-top-throughput-4k` |
| Path record latency to the write response, N = 4,096 | within 3 periods | 1.33 periods | `test-top-throughput-4k` |
| Path record latency to the write response, N = 1,024, worst test | within 3 periods | 2.44 periods | `test` (top-level tests) |
| Periods paused by a 64-direction epoch drain, N = 4,096 | at most 2 | 2 | `test-top-drain-4k` |
| Periods paused by a 64-direction epoch drain, N = 2,048 and 1,024 | none stated | 4 and 9 | `test-top-drain-2k`, `test-top-drain-1k` |
| Noise floor rise with a tone 20 dB above the signal | at most 3 dB | 0.07 dB | `test-top-tone` |
| Strongest path change with that tone | at most 0.5 dB | 0.01 dB | `test-top-tone` |
| Power in the other delay bins, single noise-free path | quantization floor (at most 2) | at most 2 | `test-top-floor` |
| Valid + invalid + paused periods against triggers | equal | equal in every top-level test | `test` |
| Worst setup slack at 425 MHz, slow corner, full build, synthesis layout estimate | 0 ps or more | +75 ps | `synth` |
| Worst setup slack at 425 MHz, slow corner, full build, ideal clocks | 0 ps or more | -318 ps | `synth` |
| Cells and area, full build | none stated | 2.31 M cells, 796,135 um² | `synth` |
| bw_pdap forwarding and saturating write | proved | proved, unbounded | `formal` |
| bw_dma record atomicity and write pointer by whole records | proved | proved to a depth of 12 clocks | `formal` |
| Mutants killed by their unit's own test | 30, at most 2 waived | 28, and 2 proved equivalent with eqy and waived | `mutants` |
| Line and branch coverage of `rtl/` | 90% | 99.4% and 99.4% (cover points still missing, see below) | `coverage` |


## Known issues

Each line is a known issue of this version and its reason.

- Timing is not signed off. Synthesis meets 425 MHz by its own layout
  estimate (+75 ps), but the ideal-clock report of the same netlist shows
  -318 ps on the IFFT twiddle multiplies and the ingress DC loop, where a
  shared operand drives all 16 lanes without buffering. Place and route,
  the equivalence check of the routed netlist and the gate-level test are
  not built yet, so there is no `make pnr` target.
- An epoch drain of 64 directions pauses 9 periods at N = 1,024 and 4 at
  N = 2,048, because 264 KB can't cross a 256-bit port in two periods at
  those sizes (`test-top-drain-1k`, `test-top-drain-2k`). The two-period
  figure holds at N = 4,096.
- `make coverage` fails on 14 test-plan cover points, although line and
  branch coverage of `rtl/` is 99.4% and 99.4% over 56 Verilator runs. The
  target counts a cover point for every instance of a checker, and most of
  the 14 are reached only in the unit tests, not in the block's own instance
  (back-to-back AXI4-Lite accesses, full FIFOs in bw_dma, a refused codebook
  access). Two are reached nowhere: back-to-back path-record emission in
  bw_detect and an incomplete window in bw_pdap. The forwarding line of the
  PDAP bank is reached only by its proof, and the canceller's branch for a
  zero drift sum by no test. Coverage is therefore not yet part of the CI
  run.
- The bw_dma proof is bounded at 12 clocks on a reduced build and never
  reaches a snapshot record. That every beat of an admitted record is
  eventually written is checked only in simulation.
- Three pipeline alignment delays and the beam weight sets are flip-flops
  rather than RAM macros although each holds more than 4,096 bits: the
  excision look-ahead (9,216 bits), the reference delay in bw_zc (11,264
  bits) and the active and staging weights (131,072 bits, read in parallel
  every clock).
- The transaction model applies the ingress settings once per period while
  the hardware uses them each clock, so the top-level tests change those
  settings only while the block is disabled. A full period table is tested
  only in the bw_framer unit test.
- A snapshot of a window that a slip cut short is written with a zero-padded
  body and has no header flag that marks it.
- The reset value of `FFT_SCALE` (every stage halved) never overflows but
  is too coarse for the accuracy target at N = 4,096. Program the schedule
  given in the specification's accuracy section.
- Mutant M23 was recorded as a datapath line by the drawing script, although
  `valid3_reg` is control. The table is kept as drawn, so the split is 15
  and 15 as recorded and 16 and 14 by the corrected rule.
