# Flatfish-SCF

Flatfish-SCF is a 5G NR PDCCH blind decoder in SystemVerilog. It takes the soft bits of one
monitoring occasion over AXI4-Stream, tries every candidate and DCI size as a hypothesis, decodes each
by order-1 SC-flip polar decoding with the distributed CRC24C of TS 38.212 and eight RNTIs, and
returns one 32-byte record per hypothesis. A scheduler with exact cycle rules starts an attempt only
when it fits before a programmed deadline.

```
 AXI4-Stream ──> ff_llr_buf ──> ff_rate_rec ──┬──> ff_sc_core x1 (ue) or x2 (ue2) ──> ff_hyp_sched ──> ff_dci_out
 8 x 6-bit LLRs   2 banks       ff_frozen ────┘    (ff_psum, ff_crc, ff_flip)          reorder buffer   duplicate check
                     │                ^                                                   ^                │
 APB4 ──> ff_csr ────┴── shadow set ──┴── occasion start, prep, dispatch, retries, abort ─┘                ├─> 32-record FIFO on APB (ue)
 frame timer ──> stamp                                                                     irq            └─> AXI4 ring writer (ue2)
```

The specification is [doc/interface.rst](doc/interface.rst) and the design is described in
[doc/design.rst](doc/design.rst). The review findings and the tests covering them are in
[doc/design_review.rst](doc/design_review.rst), and the verification plan is
[doc/verification.rst](doc/verification.rst).

## Features

Two builds share every unit and differ in one configuration struct: `ff_scf_ue` (file list
`rtl/ff_scf_ue.f`, one core, a 32-record FIFO read over APB) and `ff_scf_ue2` (`rtl/ff_scf_ue2.f`, two
cores fed by one prep stage, an AXI4 manager writing 32-byte records to a ring in memory).

- AXI4-Stream intake of eight 6-bit LLRs a beat, with the first-beat marker, partial-CCE, overflow,
  marker-inside-occasion and stray-beat errors, and two ping-pong LLR banks in the kit's SRAM macros;
- APB4 registers: eight RNTIs, four DCI sizes, 64 candidates, T, deadline, arming with its refusals, a
  shadow set per occasion, abort by occasion number, quiesce, error and interrupt status, and either
  the FIFO's eight-word window or the ring registers;
- hypothesis expansion, validity checks, rate recovery (repetition with saturating combining,
  puncturing, shortening, sub-block deinterleaving) and frozen-set derivation of TS 38.212, overlapped
  with decoding;
- SC decoding with 64 processing elements, 8-bit saturating min-sum, Rate-0 skipping and paired
  steps through the nodes of stages 1 to 5 that are neither Rate-0 nor Rate-1, the distributed CRC
  with an eight-RNTI mask and early stop;
- order-1 flip retries, up to T = 8, from a flip list kept per input set, with each core alternating
  between its two input sets so that a retrying hypothesis never holds up the next one for more than
  one attempt;
- the exact-cycle scheduler with the deadline check for every attempt (DEADLINE_SKIPPED,
  RETRIES_CUT), abort of a running occasion two cycles after the write, and an in-order reorder
  buffer;
- suppression of the same DCI found at two aggregation levels over overlapping CCEs, with a 16-entry
  table per occasion;
- in `ff_scf_ue2`, a ring writer with two staged records, two outstanding bursts, the ring-full rule
  counted from issue, and halt and retry on SLVERR or DECERR.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| N = 512 attempt, from its input being ready to its end, T = 0 | at most 1,200 cycles | 614 cycles at most in both builds; the attempt itself takes at most 347 (K = 164) | `make test` (`tb_measure`, `tb2_measure`) |
| N = 512 attempt, same, T = 8 with every attempt failing | at most 1,200 cycles | 614 cycles at most over 72 attempts, in both builds | `make test` (`tb_measure_retry`, `tb2_measure_retry`) |
| 64-hypothesis N = 512 occasion at T = 0, K = 164, `ff_scf_ue` | at most 78,000 cycles | 22,290 cycles | `make test` (`tb_measure`) |
| same occasion, `ff_scf_ue2` | at most 40,000 cycles | 11,266 cycles | `make test` (`tb2_measure`) |
| idle cycles in those occasions | none set | ue: core 82, prep stage 17,170 of 22,290; ue2: each core 162 of 11,266 | `make test` (`tb_measure`, `tb2_measure`) |
| noise-only mean attempt length over L_full, T = 0 | at most 0.60 | 0.527 (A = 40, L = 2), 0.568 (40, 8), 0.562 (64, 2), 0.602 (64, 8) | `make test` (`model_stats`) |
| fixed-point against double-precision decoder at 1% BLER, T = 0 | within 0.2 dB | -0.01 to +0.01 dB for A = 40, 64 at L = 2, 8 | `make bler` |
| fixed-point against double-precision decoder at 1% BLER, T = 8 | within 0.2 dB | -0.02 to +0.02 dB, same cases | `make bler` |
| gain of T = 8 over T = 0, fixed point | at least 0.2 dB | 0.70 to 0.90 dB, same cases | `make bler` |
| `ff_scf_ue` at the ASAP7 slow corner, 480 MHz, before layout | no negative slack | +324 ps worst slack, 30,652 flops, 178,937 cells | `make synth` |
| `ff_scf_ue2`, same corner and clock, before layout | no negative slack | +290 ps worst slack, 51,950 flops, 307,316 cells | `make synth` |
| `ff_sc_core` alone, same corner and clock, before layout | no negative slack | +71 ps worst slack, 20,990 flops, 118,328 cells | `make synth` |
| `ff_scf_ue` laid out whole, 2,083 ps: setup worst slack and TNS at the slow corner (WC), hold at WC and at the fast corner (BC) | no negative slack | setup +58.3 ps (WC), +452.8 ps (BC), TNS 0; hold +71.0 ps (WC), +16.9 ps (BC), TNS 0 | `make pnr` |
| `ff_scf_ue2`, same | no negative slack | setup +8.3 ps (WC), +439.2 ps (BC), TNS 0; hold +81.9 ps (WC), +12.7 ps (BC), TNS 0 | `make pnr` |
| cells without fill, area with macros, utilization | none set | ue: 271,064 cells, 46,262 um², 53.2%; ue2: 450,809 cells, 67,532 um², 54.0% | `make pnr` |
| routed nets and router DRC violations | every net routed, no violation | ue: 262,708 of 262,708, 0; ue2: 438,427 of 438,427, 0 | `make pnr` |
| routed netlist against RTL | proved equal | both builds proved equal, macros compared at their pins | `make pnr` (`make lec`) |
| synthesized netlists in top-level tests, started from X | pass, control outputs known after reset | 6 tests of each build pass; TREADY, PREADY, PSLVERR, the interrupt, AWVALID, WVALID and BREADY known from the first edge | `make gls` |
| line and branch coverage of `rtl/` over every test under Verilator | at least 90% each | 97.2% of line points (526 of 541), 98.5% of branch points (638 of 648) | `make coverage` |
| cover points of the test plan over every test under Verilator | every point hit that is not excluded | 91 of 91 hit, 3 excluded because the code parameters never produce them | `make coverage` |

The attempt and occasion figures are cycle counts of the RTL, checked cycle for cycle against the
reference model. The noise-only ratio comes from the reference model on 4,000 noise-only draws per
case, and the RTL matches the model's attempt lengths in the noise tests. The BLER figures come from
the Python fixed-point decoder `dv/py/decoder.py` at 20,000 blocks a point, and `make test` checks that
decoder bit for bit against the reference model at T = 8 (`py_model_trace_s1`, `py_model_trace_s2`),
so the figures describe the specified decoder that the RTL matches. Synthesis slacks are with ideal
clocks before layout; the layout figures are after routing and extraction.

## Known issues

| Issue | Reason |
|---|---|
| The noise-only mean attempt length at A = 64, L = 8 is 0.602 of a full attempt, above 0.60 (`model_stats`, marked as an expected failure). | Two schedules were built. Pairs through every node below the root that is neither Rate-0 nor Rate-1 gave 0.591, but pairs out of stages 6 to 8 need 96 f/g results a cycle, beyond the 64 elements of the core. Pairs limited to stages 1 to 5, which fit in 48 of the 64 elements, give 0.602. The figure sits on the limit: the same 4,000-draw statistic under Verilator, whose random stream differs, gives 0.597 (`make coverage`, where `model_stats` shows as an expected failure that passed). Pairing inside Rate-1 subtrees as well would shorten a full attempt at A = 64, L = 8 from 196 to 158 cycles but raise the ratio to 0.646, so it was not taken. The estimates of each schedule are in the design description. |
| Several cover points are hit by one test alone (the abort phases, the FIFO full with the reader stopped, the responder's ring points), so a change to that test's stimulus fails the coverage gate. | Each such case needs a directed stimulus. |
| `ff_scf_ue2` has only +8.3 ps of setup slack after layout. Its worst path runs from an APB input to a register of `ff_csr`, where hold buffers take 1,302 ps of 1,783 ps of cell delay. | The ports' minimum input delay of 20 ps is taken against a clock that arrives 160 to 220 ps later at the fast corner, so hold repair pads every APB input path. Timing is repaired before detailed routing only, so both layouts pass on the setup and hold margins of the configuration (60 and 30 ps). |
| The gate-level runs compare records and ports but not the observation points, which the netlist does not keep. Tests whose reorder buffer fills (a slow reader, long runs of skipped or invalid records) fail at gate level on the completion-cycle field, and fail the same way on the RTL with the gate-level testbench, so they are left out of `make gls`. | Without the observation points the testbench cannot see the retire cycle, and the model retires each record as soon as it is written. |
| The vectors of a succeeding flip on the last information or CRC bit, on each of CRC bits 0 to 7, and on leaves decided in a pair of steps are built by editing the LLRs of a clean codeword, not found by a noise search. | Noise never placed the last bit among the eight least reliable decisions in 400,000 draws, and a noise search of 2,048 draws per point found no succeeding flip on CRC bits 0 to 7. |
| The reference model takes the cycle in which each record retires into the sink from the design's observation point, so the sink's take and write timing is checked only by `tb_rv_fifo_take`, `tb2_rv_ring_take` and `tb2_rv_ring_retire`. The specification does not give the cycle in which a read of RECORD 7 lowers FIFO_LEVEL, nor which cycle of a window read the FIFO writer waits in. | The retire cycle under window reads is therefore not predicted. |
| The scheduler proof covers the configuration of `ff_scf_ue2` only. The hypothesis iterator and the deadline rule of dispatch are not proved, and the cores' verdict rule is assumed. | The one-core scheduler, the iterator and the deadline rule are checked by unit tests and simulation assertions only. |
| PREADY is driven from `rst_ni` and the access decode, which puts the reset net on an output port, as BREADY did before it was given a register. | Left as it is, because a register would add a wait state to an access in the first cycle after reset, which the specification and the register tests fix. |
| Two mutants are waived, `m025` and `m037` (see `dv/mutants.tsv`). | Both are equal to the design only in states reached from reset, which eqy cannot show because it compares from any matching state. `m037` is shown equal from reset by a SymbiYosys miter in `make mutant-proofs`. For `m025`, eqy on the whole core did not finish, and no proof from reset was run. |
| py3gpp's decoder serves as the floating-point peer only for L = 8 and 16. | py3gpp 0.6.0 has no pre-frozen bits, so its encoder and decoder do not follow TS 38.212 for puncturing and shortening. The generator builds those cases itself. |

## Build and test

The test command is `make lint test elab`. `.ci/run` installs what the flow needs, runs that command,
then `make formal`, `make coverage`, every mutant and the mutant proofs.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | every unit and top-level test of `dv/tests.list` on the simulator, both builds |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis and timing at the ASAP7 slow corner, 480 MHz, of both tops and one core |
| `make coverage` | line and branch coverage with the same testbenches under Verilator, with a 90% gate, and the test plan's cover points |
| `make formal` | SymbiYosys proofs of the LLR banks, scheduler, dispatch, ring writer, reorder buffer, flip list and duplicate check |
| `make gls` | top-level tests of both builds on the netlists of `make synth`, started from X |
| `make pnr` | synthesis, layout of both tops whole at both corners, the check of the layout reports, then `make lec` |
| `make lec` | equivalence of each routed netlist against its RTL |
| `make mutants` | planted one-line faults against their catching tests |
| `make mutant-proofs` | equivalence proofs of the surviving mutants that are equal to the design |
| `make bler` | full BLER sweep of the fixed-point against the double-precision decoder |
| `make format-check` | Verible format check of the RTL and testbench |

Test vectors are generated at test time by `dv/py/gen_vectors.py` from py3gpp 0.6.0 and NumPy.
py3gpp's polar encoder ignores the pre-frozen bits of puncturing and shortening, so the generator
builds the frozen set itself and uses py3gpp for the CRC, the interleaver tables and the reliability
sequence. The tools and their versions are listed in [tools/README.rst](tools/README.rst). The register
header for software is `sw/ff_scf_regs.h`.
