# Kenton-PDCCH

Kenton-PDCCH is a 5G NR UE PDCCH blind-decoding engine in Verilog-2005. It
takes the demapped LLRs of the control region of up to four serving cells,
plans the candidates of every slot at the cell's slot tick, decodes them with
a CRC-aided list-8 polar decoder and posts every DCI whose CRC and RNTI match.
It runs on one clock, aimed at 450 MHz on ASAP7.

```
 slot tick ──► kpd_cfg ──► kpd_plan ──► windows ──────────► kpd_llrbuf ◄── LLR stream (AXI4-Stream)
                  ▲           │                               │ (4 buffers)
 APB4 ────────────┘           └─► descriptors, snapshots      ▼
                                     kpd_sched ──► kpd_gather ──► kpd_rr ──► kpd_scl ──► kpd_crc ──► results (AXI4-Stream)
                                        ▲         (descramble)   (rate      (list-8     (CRC, RNTI,    irq
                                        └──────── verdicts ◄──────recovery)  decoder)    queue) ◄──┘
```

## Documents

- `doc/interface.rst`: ports, LLR stream, slot tick, results, registers,
  configuration RAM, resets and the outcome where requests meet.
- `doc/specification.rst`: the behaviour that the RTL and the reference model
  implement, bit for bit.
- `doc/design_review.rst`: faults found in review and the tests that cover them.
- `doc/testplan.rst`, `doc/formal.rst`, `doc/mutants.rst`, `doc/bler.rst`: the
  test plan and cover points, the proofs, the mutant table (deliberate test
  bugs, applied to copies only) and the BLER comparison.
- `doc/known_issues.rst`: failing tests, missed targets, features not yet
  built and known weaknesses.
- `syn/README.rst`: synthesis constraints, macros and results.
- `sw/kpd_regs.h`: register header for software.
- `tools/README.rst`: which tool runs each step and their versions.

## Features

- Four serving cells, each with four BWPs of three CORESETs and ten search-space
  sets, in a shadow and an active configuration bank. A COMMIT copy takes
  effect at the cell's next slot tick.
- Per-slot planning: monitoring test from periodicity, offset and duration,
  occasions from the symbol bitmap, the QCL-TypeD rule within a cell and
  across a band group, windows of up to three symbols, the candidate hash with
  per-CORESET multiplier, modulus and seed, merging of identical decodes,
  blind-decode and CCE limits with whole-set rollback, overbooking on the
  primary cell, carrier-aggregation limits and the 3+1 size budget.
- Four LLR buffers with a written bit per REG row, eight contexts per cell
  with their own configuration snapshot, and decodes issued as soon as the
  symbols they need have arrived.
- Interleaved and non-interleaved CCE-to-REG mapping in PDCCH order, CORESETs
  off the 6-RB grid, and Gold descrambling 16 LLRs a cycle after a state jump.
- Polar rate recovery (repetition, puncturing, shortening) with the frozen
  set, and two Fast-SSCL list-8 decoders (rate-0, rate-1, repetition and SPC
  nodes) behind an in-order dispatcher.
- CRC-24 with RNTI unmasking and matching, padding check, SS-set choice,
  path-metric margin and a 16-entry result queue.

## Running the checks

```
make check
```

`make check` is the sign-off set that CI runs through `.ci/run`, which
installs py3gpp and NumPy first. It runs `make lint` (Verilator with `-Wall`
and slang on the RTL) and `make elab` (the synthesis tool's design rules: no
latch, combinational loop, undriven or multiply driven net), which must pass
outright, and then four groups in parallel:

- `make test`: the table check against py3gpp, every unit test, the
  top-level tests under Verilator and under the simulator, and the
  performance targets;
- `make coverage`: line and branch coverage of the RTL with the test plan's
  cover points;
- `make formal` and `make formal-sim`: the proofs, and the same properties as
  concurrent assertions in the simulator, with `make mutants-proofs` (the
  equivalence proofs of the mutants that no test can kill);
- `make mutants-ci`: the mutant table run against each unit's own tests.

It ends with one `N passed, M failed` line. A test listed in
`doc/known_issues.rst` is reported there and does not fail the run. Each
target can also be run alone. `make synth` synthesizes and times the whole
block, and `make bler` runs the BLER comparison (about 20 minutes). The tool
commands are in `tools/`.

## Measured results

Each figure names the make target that measured it. The customer's target is
in the last column.

| Figure | Result | Target | Target of `make` |
|---|---|---|---|
| Decode at N = 512, K = 164, first channel LLR to last path | 558 cycles | 640 (design budget 560) | `perf-decoder` |
| mu = 3 occasion, 20 decodes at N = 512, last result after the CORESET's last LLR | 6,158 cycles | 7,600 | `perf-occasion` |
| Four mu = 3 cells at their limits, 64 slots, skewed ticks, one window per cell and slot | 42.8 % of cycles with a decode in flight, TREADY never low | under 60 %, no backpressure | `perf-occupancy` |
| The same with four windows per cell and slot | 50.3 %, TREADY never low | under 60 %, no backpressure | `perf-occupancy` |
| Four simultaneous ticks with COMMIT to the last window published | 3,923 cycles | 4,000 | `perf-plan` |
| Gap to a floating-point list-8 decoder at 1 % BLER (K = 36/E = 216, K = 76/E = 432, K = 164/E = 864) | 0.076, 0.015, 0.024 dB | 0.25 dB | `bler` |
| Line and branch coverage of the RTL | 99.7 %, 99.4 % | 90 % | `coverage` |
| Worst setup slack at 450 MHz, slow corner, after synthesis (netlist; estimate with wires and clock tree) | -114.7 ps; +4 ps (missed, see known issues) | no negative slack | `synth` |

Synthesis and timing are in `syn/README.rst`, and everything that fails or
is not built yet is in `doc/known_issues.rst`. py3gpp 0.6.0 has no list
decoder (its polar decoder is plain SC) and no puncturing or shortening in
its rate matching, so the testbench and the BLER run carry their own
implementations of those, written from TS 38.212, and use py3gpp for the
CRC, the interleaver, the encoder where it applies, the reliability sequence
and the Gold sequence.
