# Flatfish-SCF

Flatfish-SCF is a 5G NR PDCCH blind decoder in SystemVerilog. It takes the soft bits of one
monitoring occasion over AXI4-Stream, tries every candidate and DCI size as a hypothesis, decodes each
by order-1 SC-flip polar decoding or, per occasion, by CRC-aided list decoding of eight paths, with the
distributed CRC24C of TS 38.212 and eight RNTIs, and returns one 32-byte record per hypothesis. A scheduler with exact cycle rules starts an attempt only
when it fits before a programmed deadline.

```
 AXI4-Stream ──> ff_llr_buf ──> ff_rate_rec ──┬──> ff_sc_core x1 (ue) or x2 (ue2) ──> ff_hyp_sched ──> ff_dci_out
 8 x 6-bit LLRs   2 banks       ff_frozen ────┘    shared: ff_sc_dp, ff_psum, ff_crc   reorder buffer   duplicate check
                                                   SC-flip: ff_flip; list: ff_scl, ff_list
                     │                ^                                                   ^                │
 APB4 ──> ff_csr ────┴── shadow set ──┴── occasion start, prep, dispatch, retries, abort ─┘                ├─> 32-record FIFO on APB (ue)
 frame timer ──> stamp                                                                     irq            └─> AXI4 ring writer (ue2)
```

Both builds, `ff_scf_ue` and `ff_scf_ue2`, add the list mode of eight paths with its early stop to
release 1.0, and the ID register reports 0x4646_0101. Each core holds one datapath for both modes:
one stage memory of eight slices, one array of 64 elements, one partial-sum store and one CRC store,
with SC-flip on slot 0. The SC-flip mode decides, records and times every attempt exactly as in
release 1.0. This is release 1.1, synthesized, laid out whole at both corners, proved equal
after routing and run at gate level on this RTL (see Measured results).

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
  with an eight-RNTI mask and early stop, and one setup and one drain cycle around the steps of an
  attempt;
- order-1 flip retries, up to T = 8, from a flip list kept per input set, with each core alternating
  between its two input sets so that a retrying hypothesis never holds up the next one for more than
  one attempt;
- a list mode, chosen per occasion by the MODE register: CRC-aided list decoding of eight paths on
  the core's one datapath, with its own step controller (`ff_scl`), path metrics, failed paths flagged and kept, selection of
  the eight smallest metrics in two cycles at payload bits and CRC bits 0 to 7, the RNTI-scrambled
  CRC bits 8 to 23 checked in every path at its hard decision, so that a DCI sent to a neighbouring
  RNTI fails, eight stage slices addressed through a pointer table so that no LLR is copied, an early stop when no unflagged path stays within the bit index plus
  LIST_STOP, an attempt length that depends on N, K and the stop bit only, and a prep into a busy
  core timed late so that every list attempt ends within its L_full of its input being ready;
- the exact-cycle scheduler with the deadline check for every attempt (DEADLINE_SKIPPED,
  RETRIES_CUT), abort of a running occasion two cycles after the write, and an in-order reorder
  buffer;
- suppression of the same DCI found at two aggregation levels over overlapping CCEs, with a 16-entry
  table per occasion;
- in `ff_scf_ue2`, a ring writer with two staged records, two outstanding bursts, the ring-full rule
  counted from issue, and halt and retry on SLVERR or DECERR.

## Measured results

Every figure except those of `make bler`, which come from the Python decoders, was measured on this
RTL.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| N = 512 attempt, from its input being ready to its end, T = 0 | at most 1,200 cycles | 610 cycles at most in both builds; the attempt itself takes at most 345 (K = 164) | `make test` (`tb_measure`, `tb2_measure`) |
| N = 512 attempt, same, T = 8 with every attempt failing | at most 1,200 cycles | 610 cycles at most over 72 attempts, in both builds | `make test` (`tb_measure_retry`, `tb2_measure_retry`) |
| 64-hypothesis N = 512 occasion at T = 0, K = 164, `ff_scf_ue` | at most 78,000 cycles | 22,162 cycles | `make test` (`tb_measure`) |
| same occasion, `ff_scf_ue2` | at most 40,000 cycles | 11,202 cycles | `make test` (`tb2_measure`) |
| idle cycles in those occasions | none set | ue: core 82, prep stage 17,042 of 22,162; ue2: each core 162 of 11,202 | `make test` (`tb_measure`, `tb2_measure`) |
| noise-only mean attempt length over L_full, T = 0, mean (standard error) over 200,000 draws a point | at most 0.60, with the mean plus three standard errors | 0.5198 (0.0003) at A = 40, L = 2; 0.5619 (0.0003) at (40, 8); 0.5600 (0.0004) at (64, 2); 0.5954 (0.0003) at (64, 8) | `make noise-stats` |
| same ratio, reference model, 4,000 draws a point | at most 0.60 | 0.520, 0.562, 0.557, 0.597 | `make test` (`model_stats`) |
| fixed-point against double-precision decoder at 1% BLER, T = 0 | within 0.2 dB | -0.01 to +0.01 dB for A = 40, 64 at L = 2, 8 | `make bler` |
| fixed-point against double-precision decoder at 1% BLER, T = 8 | within 0.2 dB | -0.02 to +0.02 dB, same cases | `make bler` |
| gain of T = 8 over T = 0, fixed point | at least 0.2 dB | 0.70 to 0.90 dB, same cases | `make bler` |
| `ff_scf_ue` at the ASAP7 slow corner, 480 MHz, before layout | no negative slack | +292.4 ps worst slack, 64,769 flops, 384,301 cells (with a datapath per mode: +355.8 ps, 73,286 flops, 421,010 cells; release 1.0: +163.8 ps, 31,013 flops, 182,782 cells) | `make synth` |
| `ff_scf_ue2`, same corner and clock, before layout | no negative slack | +99.8 ps worst slack, 119,504 flops, 699,429 cells (with a datapath per mode: +290.4 ps, 136,550 flops, 784,970 cells; release 1.0: +232.3 ps, 52,311 flops, 312,649 cells) | `make synth` |
| `ff_sc_core` alone, same corner and clock, before layout | no negative slack, at most 56,000 registers (the plan's estimates) | +392.8 ps worst slack, 54,812 flops, 314,420 cells (with a datapath per mode: +494.3 ps, 63,339 flops, 364,240 cells; release 1.0: +90.5 ps with its observation port timed, 21,350 flops, 122,217 cells) | `make synth` |
| `ff_scf_ue` laid out whole, 2,083 ps: setup worst slack and TNS at the slow corner (WC), hold at WC and at the fast corner (BC) | no negative slack | setup +56.6 ps (WC), +453.1 ps (BC), TNS 0; hold +99.4 ps (WC), +21.6 ps (BC), TNS 0 | `make pnr` |
| `ff_scf_ue2`, same | no negative slack | setup +28.8 ps (WC), +458.9 ps (BC), TNS 0; hold +94.7 ps (WC), +14.9 ps (BC), TNS 0 | `make pnr` |
| cells without fill, area with macros, utilization | none set | ue: 590,436 cells, 84,775 um², 55.8%; ue2: 1,068,459 cells, 142,519 um², 56.7% | `make pnr` |
| routed nets, router DRC violations on the final wires, opens and other wiring faults | every net routed, no violation | ue: 579,398 of 579,398, 0, 0; ue2: 1,049,326 of 1,049,326, 0, 0 | `make pnr` |
| routed netlist against RTL | proved equal | both builds proved equal, macros compared at their pins | `make pnr` (`make lec`) |
| synthesized netlists in top-level tests, started from X | pass, control outputs known after reset | 9 tests of each build pass, one of them in each build a list occasion and two with the reorder buffer full; TREADY, PREADY, PSLVERR, the interrupt, AWVALID, WVALID and BREADY known from the first edge | `make pnr` (`make gls`) |
| line and branch coverage of `rtl/` under Verilator | at least 90% each | 97.5% of line points (785 of 805), 98.1% of branch points (877 of 894), over the tests that `make coverage` keeps (`make coverage-full` was not run on this RTL) | `make coverage` |
| cover points of the test plan under Verilator | every point hit that is not excluded | 132 of 132 hit, 7 excluded: three rate-matching cases that the code parameters never produce, and live counts 3, 5, 6 and 7, which a list that doubles at each split up to eight never holds | `make coverage` |
| `.ci/run` on a clean clone with an empty HOME, eight cores with nothing else running | at most 30 minutes | passed in 26 min 42 s on 2026-12-23, 142 min of user CPU time: `make formal` 199 s, `make check` 573 s, `make coverage` 725 s, `make mutants` 76 s, the rest 29 s | `.ci/run` |
| same, confined to two cores (`taskset -c 0,1`) | at most 100 minutes | passed in 61 min 35 s on 2026-12-23, 117 min of user CPU time: `make formal` 629 s, `make check` 1,491 s, `make coverage` 1,339 s, `make mutants` 183 s, the rest 55 s | `.ci/run` |

The figures in parentheses, from the RTL with a datapath per mode and from release 1.0, are given
for comparison. The core synthesized alone no longer
times its observation port, which exists only in that run and is removed in both tops. The three
`make bler` rows of SC-flip were measured for release 1.0 and not run again. The Python decoder they
come from is checked bit for bit against the reference model by every `make test`
(`py_model_trace_s1`, `py_model_trace_s2`).

### List mode

| Figure | Target | Measured | Make target |
|---|---|---|---|
| N = 512 list attempt, from its input being ready to its end, K = 164, L = 8 and 16 | at most 1,200 cycles | 955 cycles at most in both builds, which is L_full(list) | `make test` (`tb_measure_list`, `tb2_measure_list`) |
| 64-hypothesis N = 512 list occasion, K = 164, L = 16, `ff_scf_ue` | at most 78,000 cycles | 61,274 cycles | `make test` (`tb_measure_list`) |
| same occasion, `ff_scf_ue2` | at most 40,000 cycles | 30,866 cycles | `make test` (`tb2_measure_list`) |
| fixed-point list against the double-precision list model with the same early stop, Es/N0 difference at 1% BLER | within 0.2 dB | 0.01 dB at A = 40, L = 2; 0.04 at (40, 8); 0.00 at (64, 2); 0.02 at (64, 8) | `make bler` |
| Es/N0 at 1% BLER of SC-flip with T = 8 less that of the fixed-point list mode | above 0 at each point | 0.48, 0.47, 0.65 and 0.82 dB at the same four points | `make bler` |
| cost of the early stop at 1% BLER, list mode with LIST_STOP = 32 against 0xFFFF | none set | 0.00 dB at the four points | `make bler` |
| py3gpp's decoder with a list length of 8, Es/N0 at 1% BLER, 2,000 blocks a point | reported | -5.53 dB at (40, 8), -4.28 dB at (64, 8); fixed-point list -6.94 and -5.85 dB | `make bler` |
| false FOUND on noise-only list input, eight RNTIs enabled | at most 3 in 80,000 draws over the four points | 0 | `make noise-stats-list` |
| false FOUND for DCIs sent to an RNTI next to the one enabled, X xor d for d = 1 to 7 and SI-RNTI with P-RNTI enabled, A = 40 and 64, L = 4, 8 and 16, at two Es/N0 values a case where the DCI of the enabled RNTI misses at most 0.2% | none in 1,000 draws a point | 0 at each of the 96 points (the rule before the checks: 47,864 of 96,000, up to 1,000 of 1,000 a point at the higher Es/N0) | `make neighbour-stats` |
| noise-only mean list attempt over L_full(list), mean (standard error) over 20,000 draws a point, LIST_STOP = 32 | at most 0.60, with the mean plus three standard errors | 0.2804 (0.0003) at A = 40, L = 2; 0.2555 (0.0000) at (40, 8); 0.5674 (0.0012) at (64, 2); 0.2126 (0.0005) at (64, 8); the worst mean plus three standard errors is 0.5709 | `make noise-stats-list` |
| same ratio, reference model, 1,000 draws a point | at most 0.60, with the mean plus three standard errors | 0.281, 0.255, 0.559, 0.212 | `make test` (`model_stats_list`) |

The list figures come from the same kind of runs as those of SC-flip: the cycle counts of the RTL are
checked against the reference model, which the Python list decoder matches selection for selection
(`py_model_trace_list_s1`, `py_model_trace_list_s2`). The list BLER figures are over 20,000 blocks a
point. Checking CRC bits 8 to 23 instead of splitting on them moved the fixed-point list's 1% point by
0.23 dB at A = 40, L = 2, by 0.34 dB at (40, 8) and by at most 0.03 dB at A = 64, on the same draws,
because a check cannot correct a wrong RNTI-scrambled bit. `make neighbour-stats` fails on any FOUND
and when the enabled RNTI's own DCI misses more than 1% at a point.

The attempt and occasion figures are cycle counts of the RTL, checked cycle for cycle against the
reference model. The noise-only ratio of `make noise-stats` comes from the Python fixed-point decoder
`dv/py/decoder.py`, and `model_stats` gives the reference model's figure on its own draws. `make test`
checks that decoder bit for bit against the reference model at T = 8 (`py_model_trace_s1`,
`py_model_trace_s2`), and the RTL matches the model's attempt lengths in every test, so these figures
and the BLER figures (20,000 blocks a point) describe the specified decoder that the RTL matches.
Synthesis slacks are with ideal clocks before layout; the layout figures are after routing and
extraction.

## Known issues

| Issue | Reason |
|---|---|
| The proof of the stage-pointer rule (`make formal`, `list_ptr`) holds the shared datapath in list mode with no paired steps, so SC-flip's paired steps are checked only by the simulation assertions of the datapath. | The proof's properties describe list attempts. |
| The proofs of `m025` and `m062` cut `ff_psum`, `ff_crc` and `ff_sc_dp` under port rules that `make mutant-proofs` proves on two copies of each unit from reset (`scripts/port_rule_proof.sh`). The outputs of `ff_psum` other than `bit_o` depend on `flip_en_i` and `flip_index_i` only in cycles with `decide_i` high, and `bit_o` is compared only in those cycles. The outputs of `ff_crc` depend on `bit_i` only with `bit_valid_i` high, and those of `ff_sc_dp` on `next_merge_g_i` only with `next_merge_i` high. Each proof, and those of `m067` and `m068` over `ff_sc_dp`, reads an undefined mux input of the RTL as the other input of its mux, in both copies. | Those inputs sit on branches that cannot be taken. Left free in each copy, they kept the `ff_sc_dp` proof from deciding within 600 seconds, and the `ff_psum` and `ff_crc` proofs pass either way. Without the cuts the core's miter grows with the eight-slot stores. |
| py3gpp 0.6.0's `nrPolarDecode` takes a list length but decodes by plain SC, so its "list of eight" figures in `make bler` are an SC curve, close to the double-precision SC-flip model with T = 0, and no floating-point list peer from outside the project is run. Those figures come from a run before the early stop was added, which does not affect them. | No package served here has a list decoder for NR polar codes. The project's own double-precision list model is the peer of the fixed-point list mode. |
| The early stop is tuned for input LLRs that use the 6-bit range, as in the noise-only measure. Noise-only input at the LLR scale of a real receiver near the 1% point has small metrics, which the rule does not stop, and there the mean list attempt stays at 0.72 to 0.83 of L_full(list) (Python decoder, 2,000 draws a point, not a make target). | The bound grows by one LLR unit a bit whatever the input scale. LIST_STOP can be set for another demapper scale. |
| A deliberate fault that lets an abort in a selection cycle complete its slot-row copies is caught only by the engine's assertion `a_select_follows_leaf` (`tb_list_abort_select`, `tb2_list_abort_select`). | The next attempt sets every slot up again, so the copies have no effect that the ports or the model can see. |
| The noise-only ratio at A = 64, L = 8 is 0.5954 over 200,000 draws (`make noise-stats`), a margin of about 0.005 below 0.60. `model_stats` gives 0.597 on its 4,000 draws, whose spread is about 0.002, so a change of its random stream could take that regression check over the limit. | The margin comes from shortening every attempt by two cycles. The design description lists the other schedules that were estimated. |
| Several cover points are hit by one test alone in each build (the abort phases, the FIFO full with the reader stopped, the responder's ring points, the attempt timing cases, and in list mode the all-flagged fail at the last split, a pass exactly on the early-stop bound and a tie at the end), so a change to that test's stimulus fails the coverage gate. | Each such case needs a directed stimulus. |
| Hold repair inserts about 154,000 buffers in `ff_scf_ue` and 279,000 in `ff_scf_ue2` (sums of the flow's repair logs of `make pnr`), over a quarter of the cells. | The registers of the eight stage slices of `ff_sc_dp` are loaded straight from the processing elements, so at the fast corner each needs a hold buffer. How many of the buffers sit on those paths was not counted, and retiming those loads or skewing the clock tree was not tried for this release. |
| The gate-level runs use the synthesized netlist, not the routed one, and cannot see the observation points, so attempt starts, decisions and stops are checked only through the records. | The netlist keeps no `dut.mon`. The retire into the duplicate check is predicted from the ports as in the RTL runs, and a retire in another cycle shows through the records' completion cycles and STATUS.FIFO_LEVEL. |
| In `ff_scf_ue2` the model takes the cycles in which bursts are issued and answered from the AXI4 ports, so the issue cycle and the W beats are checked against the ring writer's rules by the memory responder, not predicted. The interrupt and ERR event cycles of the sinks are not compared with the model at the top level. | The retire rule needs only those handshakes; the rest is checked by the responder, the ring writer's unit tests and its proof. |
| The vectors of a succeeding flip on the last information or CRC bit, on each of CRC bits 0 to 7, and on leaves decided in a pair of steps are built by editing the LLRs of a clean codeword, not found by a noise search. | Noise never placed the last bit among the eight least reliable decisions in 400,000 draws, and a noise search of 2,048 draws per point found no succeeding flip on CRC bits 0 to 7. |
| The check of STATUS in the first cycle after reset in the top-level `reset` scenario probably starts its transfer one cycle late. | It follows the order in which the testbench releases the reset. The `reset_access` checks of `regs_reset_s1`, `tb_abort_after_reset` and `tb2_reset_bursts` time that cycle exactly. |
| The scheduler proofs assume the cores' verdict rule and read the hypothesis iterator through an abstraction whose rules the iterator proof does not derive. | Those rules are checked against the real iterator by the scheduler's unit tests. |
| The first step of an attempt is a g step when the left child of the root is Rate-0. The core handles that case, but no code of the specification produces it, so no test runs it. | Every K from 36 to 164 leaves a live leaf in the left half of the tree. |
| Two mutants are waived, `m025` and `m037` (see `dv/mutants.tsv`). | Both are equal to the design only in states reached from reset, which eqy cannot show. `make mutant-proofs` shows both equal from reset with SymbiYosys miters; the miter of `m025` keeps only the core's own logic, with every unit below it cut, and compares the response and monitor fields while they are qualified. |
| The design-review rows on the step-loop timing and the flop budget (DR-10, DR-12, R2-2) are covered by `make synth`, which fails on a negative worst slack of any of its three runs and on a core over its budget of 56,000 registers, but is a release run, not a test of `make test`, `make formal` or `make gls`. | Timing and size are measured by synthesis and layout. |
| `.ci/run` on eight cores took 26 min 42 s of its 30 minutes (see Measured results), a margin of about 11%, against 38 minutes to spare on two cores. A later run on the RTL that reads the flags of the input set, on an eight-core machine that gave every stage 1.3 to 1.7 times its earlier time (`make formal` 319 s, `make check` 798 s, `make coverage` 1,209 s), passed in 2,472 s, over the limit. | Most of its time is in `make check` (573 s) and `make coverage` (725 s), and the eight-core run spends 142 min of CPU time against 117 min on two cores. No stage was shortened for this release. |
| The setup margin of `ff_scf_ue2` after layout is +28.8 ps at the slow corner (was +46.5 ps), and its worst path before layout (+99.8 ps) runs from the log2 N of an input set through the past-N marks of the leaves, the flag trees and the set select of the step controller into the operand registers. | The controllers read the flags of their set instead of a copy, which takes the trees into the walk's paths. A form that marks the nodes past N after the trees, proved equal to this one, shortens that path but was not synthesized or laid out for this release. |
| The list length of `ff_frozen_len` repeats the shape of its SC-flip length stages instead of sharing a stage function. | Not yet tried. The CRC role decode, the stage offsets, the rate-matching index and the root operands each exist once in the shared units. |
| The proof of `ff_list` in `make formal` runs at 5-bit path metrics, bit index and LIST_STOP, 3-bit leaf LLRs and 5-bit penalties, and covers only attempts in which no path metric passes 31. It is split into 18 tasks, each assuming claims that another task proves. | A solver does not find the rank argument over 16 candidates in one run. At full width the metric bound is checked only by the assertions of the unit and top-level tests, which drive metrics up to 60,100. |
| The stage-pointer proof of `make formal` assumes the order in which the list controller walks the stages and hands out slices. | Those rules are checked against the real controller only by the assertions of the unit and top-level tests. |
| The gate-level list runs are one N = 512 list occasion in each build. Ties, the all-flagged stop, the early stop on noise and the mode changes run at RTL only. | A gate-level test of the list mode takes minutes on the dual-core netlist, and the netlist is proved equal to the RTL. |
| The list-mode reset tests (`tb_reset_list_attempt`, `tb_reset_list_select` and their `tb2_` forms) reset the block at one split of one noise occasion, on hypothesis 0 with the early stop off, the input stream idle and the other LLR bank empty. The testbench sees nothing while the reset is low, so the first and second selection cycles look alike from outside. | The tests show that the block recovers, not the state it held when the reset came. |
| `make lec` of `ff_scf_ue` ended once without an answer (exit 2), after the system had stopped an equivalence process for lack of memory beside two layout runs and a CI run. Run again with memory free, it proved the routed netlist equal in 9 minutes. | The machine's 23 GB are shared with the layout, which peaks near 11 GB for `ff_scf_ue2`. The setup repair after global route rebuilds some logic cones, which the router reports makes equivalence slower. |
| A record does not say which mode decoded it. A list record shows one attempt and no flipped bit, as does an SC-flip record that passed at its first attempt. | The record layout is that of release 1.0. Software knows the mode of each occasion from the MODE value it wrote before arming. |
| The testbench's timed register write accepts a write that lands one cycle after the cycle asked for without an error of its own. A timed ABORT still reports it, and the list-mode stress tests leave 12 cycles of margin. | Found after the tests were written. |
| A coverage exclusion drops every point on its line. The two lines excluded as the first step into the root's right child (`ff_sc_ctrl.sv`, `ff_list_ctrl.sv`) thereby also drop the other side of each select, which the tests hit; without them the branch figure would be 97.9% (879 of 898). | The coverage tool excludes by line. |
| In SC-flip mode with T of 1 or more, a DCI sent to an RNTI that differs from an enabled one in bit 0 alone (SI-RNTI against P-RNTI, for one) can end FOUND under the enabled one. Its first attempt fails at the last CRC bit, and when that decision is among the T least reliable, a retry flips it. The flip search of the requirements flips CRC bits too. | Found by reasoning. The Python SC-flip decoder at T = 8 gave no such FOUND in 96,000 draws at the points of `make neighbour-stats` (a run outside make), because the last CRC bits are seldom among the eight least reliable decisions. The list mode checks those bits instead of choosing them. |
| py3gpp's decoder serves as the floating-point peer only for L = 8 and 16. | py3gpp 0.6.0 has no pre-frozen bits, so its encoder and decoder do not follow TS 38.212 for puncturing and shortening. The generator builds those cases itself. |

## Build and test

The test command is `make check`, which runs `make lint` and `make elab` side by side and then
`make test`. `.ci/run` installs what the flow needs and runs `make formal` alone, then the test
command, `make coverage`, `make noise-stats`, `make noise-stats-list`, every mutant and
`make proof-record-check`. Each stage takes one job a core from `nproc`. The table marks the targets
of CI; the others run for a release.

| Target | What it does | CI |
|---|---|---|
| `make check` | `make lint` and `make elab` side by side, then `make test` | yes |
| `make lint` | Verilator `-Wall` and slang on both builds | yes |
| `make test` | every unit and top-level test of `dv/tests.list` on the simulator, both builds | yes |
| `make release-regression` | the tests of `dv/release.list` on the simulator, for a release | no |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net | yes |
| `make synth` | synthesis and timing at the ASAP7 slow corner, 480 MHz, of both tops and one core | no |
| `make coverage` | line and branch coverage with the same testbenches under Verilator, with a 90% gate, and the test plan's cover points, over the tests of `make test` but those of `dv/coverage_omit.txt`, which add no point | yes |
| `make coverage-full` | the same over every test of `make test` | no |
| `make coverage-pick` | `make coverage-full`, then the choice of the tests that `make coverage` leaves out | no |
| `make formal` | SymbiYosys proofs of the LLR banks, hypothesis iterator, scheduler in both configurations with the deadline rule, dispatch, ring writer, reorder buffer, flip list, duplicate check, list selection (`ff_list`) and the stage-pointer rule of the shared datapath (`ff_sc_dp`) | yes |
| `make gls` | top-level tests of both builds on the netlists of `make synth`, started from X | no |
| `make pnr` | synthesis, layout of both tops whole at both corners, the check of the layout reports, then `make lec` of each finished layout and `make gls` | no |
| `make lec` | equivalence of each routed netlist against its RTL | no |
| `make mutants` | planted one-line faults against their catching tests | yes |
| `make mutant-proofs` | equivalence proofs of the surviving mutants that are equal to the design, and the port-rule proofs, each pass recorded in `dv/proof_record.tsv` | no |
| `make proof-record-check` | each recorded pass of `make mutant-proofs` against the files that the proof reads now; fails on a changed or missing one | yes |
| `make bler` | full BLER sweep of the fixed-point against the double-precision decoder, in SC-flip and in list mode | no |
| `make noise-stats` | noise-only mean attempt length over L_full at the four points, with its standard error | yes |
| `make noise-stats-list` | the same for list mode at the reset value of LIST_STOP, and the false FOUND count over 80,000 noise-only list draws | yes |
| `make format-check` | Verible format check of the RTL and testbench | no |

`make release-regression` holds the tests that add stimulus to a purpose that `make test` already
checks. They are further seeds of the random top-level tests of `ff_scf_ue` (`tb_random_2`,
`tb_random_vec_2`, `tb_random_retry_2` and `tb_random_retry_random_start`), the core unit tests that
decode the random and list cases in both modes (`sc_core_rand2_modes`, `_rand3_modes` and
`_list_modes`) and the write of every LIST_STOP value (`tb_spec_mode_values`). They are kept out of CI
because they take a large share of its time, above all under coverage. Every cover point of the test
plan names a test that stays in CI. A release runs this target and `make coverage-full` beside the CI
targets.

`make coverage` leaves out the tests of `dv/coverage_omit.txt`, which `make coverage-pick` chose from
a run of every test because the tests that stay hit every line, branch and cover point that the whole
suite hits. On the release 1.1 RTL, 80 of the 337 tests stay, and the figures are the same as those
of `make coverage-full`. Every test still runs on the simulator in `make test`.

The mutant and port-rule proofs take about 18 minutes of CPU time, and each must finish within its
600-second limit of wall time, so they run for a release and whenever a file that one of them reads
changes. CI checks their record instead: `make proof-record-check` fails when a proof has no recorded
pass or when any file that it reads, the mutant's row and the proof script included, differs from the
one that it passed on.

Test vectors are generated at test time by `dv/py/gen_vectors.py` from py3gpp 0.6.0 and NumPy.
py3gpp's polar encoder ignores the pre-frozen bits of puncturing and shortening, so the generator
builds the frozen set itself and uses py3gpp for the CRC, the interleaver tables and the reliability
sequence. The tools and their versions are listed in [tools/README.rst](tools/README.rst). The release targets
(`make synth`, `make pnr`, `make lec` and `make gls`) take the ASAP7 platform and the layout flow from
the folder that FLOW_HOME names. The register
header for software is `sw/ff_scf_regs.h`.
