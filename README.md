# Flatfish-SCF

Flatfish-SCF is a 5G NR PDCCH blind decoder in SystemVerilog. It takes the soft bits of one
monitoring occasion over AXI4-Stream, tries every candidate and DCI size as a hypothesis, decodes each
by SC polar decoding with the distributed CRC24C of TS 38.212 and eight RNTIs, and returns one 32-byte
record per hypothesis. A scheduler with exact cycle rules starts an attempt only when it fits before
a programmed deadline.

```
 AXI4-Stream ──> ff_llr_buf ──> ff_rate_rec ──┬──> ff_sc_core ──────────────> ff_hyp_sched ──> ff_dci_out ──> APB
 8 x 6-bit LLRs   2 banks       ff_frozen ────┘    (ff_psum, ff_crc, ff_flip)   reorder buffer    32-record FIFO
                     │                ^                                            ^
 APB4 ──> ff_csr ────┴── shadow set ──┴── occasion start, prep, dispatch, deadline ─┘        irq
 frame timer ──> stamp
```

The specification is [doc/interface.rst](doc/interface.rst). The review findings and the tests
covering them are in [doc/design_review.rst](doc/design_review.rst).

## What works

The single-core build `ff_scf_ue` (file list `rtl/ff_scf_ue.f`):

- AXI4-Stream intake of eight 6-bit LLRs a beat, with the first-beat marker, partial-CCE, overflow,
  marker-inside-occasion and stray-beat errors, and two ping-pong LLR banks in the kit's SRAM macros;
- APB4 registers: eight RNTIs, four DCI sizes, 64 candidates, deadline, arming with its refusals, a
  shadow set per occasion, error and interrupt status, and a 32-record FIFO read through an eight-word
  window;
- hypothesis expansion, validity checks, rate recovery (repetition with saturating combining,
  puncturing, shortening, sub-block deinterleaving) and frozen-set derivation of TS 38.212, overlapped
  with decoding;
- SC decoding with 64 processing elements, 8-bit saturating min-sum, Rate-0 skipping and merged
  single-child steps, the distributed CRC with an eight-RNTI mask and early stop;
- the exact-cycle scheduler with the deadline check and an in-order reorder buffer.

Not built yet: flip retries (RETRIES is stored but every hypothesis makes one attempt), abort,
duplicate suppression, and the dual-core build `ff_scf_ue2` with its AXI4 ring writer.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| N = 512 attempt, from its channel LLRs being ready to its end | at most 1,200 cycles | 648 cycles at most; the attempt itself takes at most 364 (K = 164) | `make test` (`tb_measure`) |
| 64-hypothesis N = 512 occasion at T = 0, K = 164 | at most 78,000 cycles | 23,378 cycles | `make test` (`tb_measure`) |
| idle cycles in that occasion (prep overlapping decoding) | none set | core idle 82 cycles, prep stage idle 18,258 cycles of 23,378 | `make test` (`tb_measure`) |
| noise-only mean attempt length over L_full, T = 0 | at most 0.60 | 0.532 (A = 40, L = 2), 0.577 (40, 8), 0.574 (64, 2), 0.608 (64, 8) | `make test` (`model_stats`) |
| fixed-point against double-precision decoder at 1% BLER, T = 0 | within 0.2 dB | -0.01 to +0.01 dB for A = 40, 64 at L = 2, 8 | `make bler` |
| fixed-point against double-precision decoder at 1% BLER, T = 8 | within 0.2 dB | -0.02 to +0.02 dB, same cases | `make bler` |
| gain of T = 8 over T = 0, fixed point | at least 0.2 dB | 0.70 to 0.90 dB, same cases | `make bler` |
| `ff_scf_ue` at the ASAP7 slow corner, 480 MHz | no negative slack | +351 ps worst slack, 26,818 flops, 164,369 cells | `make synth` |
| `ff_sc_core` alone, same corner and clock | no negative slack | +139 ps worst slack, 20,363 flops, 116,189 cells | `make synth` |

The attempt and occasion figures are cycle counts of the RTL, checked cycle for cycle against the
reference model. The noise-only ratio comes from the reference model on 4,000 noise-only draws per
case, and the RTL matches the model's attempt lengths in the noise tests. The BLER figures come from
the Python fixed-point decoder `dv/py/decoder.py`, which mirrors the specification, at 20,000 blocks
a point. The RTL does not make flip retries yet, so the T = 8 figures describe the specified decoder,
not this RTL. Synthesis slacks are with ideal clocks before layout; no layout has been run.

## Known issues

| Issue | Reason |
|---|---|
| The noise-only mean attempt length at A = 64, L = 8 is 0.608 of a full attempt, above 0.60 (`model_stats`, marked as an expected failure). | The first CRC parity bits sit about halfway through the information bits in decoding order at K = 88. With merges limited to 48 elements the ratio cannot reach 0.60, and even S + D = 0 gives 0.601. |
| Flip retries are not built. RETRIES is stored and checked, but every hypothesis makes one attempt, so RETRIES_CUT never occurs. | The core's flip list and flip injection exist and are tested in the core's own testbench; the scheduler does not issue retries yet. |
| Abort is not built. An ABORT write only sets ERR.ABORT_IGNORED. | Later work. |
| Duplicate suppression is not built. The same DCI found at two levels gives two FOUND records. | Later work. |
| The dual-core build `ff_scf_ue2` and its AXI4 ring writer are not built. | Later work. |
| No layout, equivalence check, gate-level test or formal proof has been run, and `make pnr` does not exist. | Later work. The synthesis figures above are the only timing evidence. |
| `make coverage` reports line and branch figures but has no 90% gate and no cover points. | The gate comes with the remaining units. |
| The register testbench `tb_regs` fails under Verilator: its register reads return zero there. It passes on the project's simulator. | Not yet found. Coverage figures come from the other testbenches. |
| py3gpp's decoder serves as the floating-point peer only for L = 8 and 16. | py3gpp 0.6.0 has no pre-frozen bits, so its encoder and decoder do not follow TS 38.212 for puncturing and shortening. The generator builds those cases itself. |
| Two mutants are waived, `m022` and `m025` (see `dv/mutants.tsv`). | `m022` is on a branch that only a dual-core configuration reaches, and `m025` rewrites a value that is overwritten before use. |

## Build and test

The test command is `make lint test elab`. `.ci/run` installs what the flow needs, runs that command,
then every mutant and the mutant proof.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the ue build |
| `make test` | every unit and top-level test of `dv/tests.list` on the simulator |
| `make elab` | synthesis front end on the whole design: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis and timing at the ASAP7 slow corner, 480 MHz, of the ue top and one core |
| `make coverage` | line and branch coverage with the same testbench under Verilator |
| `make mutants` | planted one-line faults against their catching tests |
| `make mutant-proofs` | equivalence proof of the surviving mutant that is equal to the design |
| `make bler` | full BLER sweep of the fixed-point against the double-precision decoder |
| `make format-check` | Verible format check of the RTL and testbench |

Test vectors are generated at test time by `dv/py/gen_vectors.py` from py3gpp 0.6.0 and NumPy.
py3gpp's polar encoder ignores the pre-frozen bits of puncturing and shortening, so the generator
builds the frozen set itself and uses py3gpp for the CRC, the interleaver tables and the reliability
sequence. The tools and their versions are listed in [tools/README.rst](tools/README.rst). The register
header for software is `sw/ff_scf_regs.h`.
