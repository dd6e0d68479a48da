Flatfish-SCF verification
=========================

The ue build is verified against one bit-accurate and cycle-accurate reference model, the
SystemVerilog package ``ff_model_pkg`` in ``dv/model``, written from the interface specification. Test
vectors are made at test time by a Python generator that encodes DCIs by TS 38.212 and sends them over
QPSK in AWGN. A top-level testbench steps the model in lockstep with the design and compares every
decision, attempt, record write and retire. A second top-level testbench checks the register file, the
stream intake and the prep-stage records against its own model. The units with the most logic have
testbenches of their own. No expected value is taken from the design.

Reference model
---------------

``ff_model_pkg`` gives the code of one (L, A) (N, mode, pre-frozen, frozen and schedule masks, roles,
step cycle of every bit and L_full by walking the schedule), rate recovery, one decoding attempt with
the distributed CRC, the RNTI mask and the flip list, the stream intake, and a scheduler class that is
stepped once per cycle. The scheduler takes only the observed occasion starts and retire cycles from
the design, and the scoreboard checks each start against its own start rule. Its API is described in
Reference model API, beside the package. Its own tests are ``tb_model_selftest`` (tables, codes, rate recovery, noiseless
decoding through an encoder written in the test, flips, scheduling cycles and intake) and
``tb_model_stats`` (measured targets).

Vector generator
----------------

``dv/py/gen_vectors.py`` writes one text file per occasion with the register values, the DCIs sent,
the beats and one ``model`` line per hypothesis. It uses py3gpp 0.6.0 for the CRC, the interleaver
tables, the reliability sequence and QPSK, and builds the frozen set, the encoder and rate matching
itself, because py3gpp's encoder has no pre-frozen bits. The ``model`` line comes from the Python
fixed-point SC-flip model of ``decoder.py``, an implementation separate from ``ff_model_pkg``.
py3gpp's own decoder runs only in ``dv/py/test_nr_polar.py`` (N = 512 with repetition), and
``bler.py`` compares the fixed-point model with a double-precision one. Neither of these two runs in
``make test``. The generator's options and file format are described in Python vector generator and
models, beside the scripts.

Testbenches
-----------

``ff_scf_ue_tb`` (``dv/tb``) drives the top with an AXI4-Stream source with random stalls, an APB4
master, a frame-timer model and a record reader that can read fast, with random gaps, or stop for a
set time. The scoreboard runs ``ff_model_intake`` on the accepted beats and ``ff_model_sched`` in
lockstep, reading ``dut.mon``, and checks every record read from the window. ``ff_tb_monitor`` logs
attempts and decisions for the measurement test. A test is a task chosen by ``+TEST``.

``tb_regs`` (``dv/tb_regs``) drives the same top with its own register model and intake model and
checks, cycle by cycle, TREADY, occasion start, the occasion counter and every prep-stage record.
Records of INVALID and DEADLINE_SKIPPED hypotheses are predicted word for word, while hypotheses that
reach an attempt are only logged.

The unit testbenches are in ``dv/unit``: ``crc_flip`` (``ff_crc`` and ``ff_flip``), ``dci_out``,
``frozen``, ``hyp_sched`` (with stand-ins for the prep units and the core), ``llr_buf``, ``rate_rec``
and ``sc_core`` (the whole core, with vectors from ``gen_sc_core.py``).

Expected values
---------------

======================================================  =================================================
Check                                                   Source of the expected value
======================================================  =================================================
every decision (bit, value, info flag, magnitude) and   ``ff_model_pkg``, stepped in lockstep
its cycle, attempt start and stop, prep start, record
write, retire, bank release, record contents
FOUND passes CRC24C under its RNTI, no lower enabled    bit-serial CRC of ``ff_tb_pkg`` on the decided
RNTI matches, payload equals the decided bits           bits seen at the monitor
status, stop bit, RNTI index and payload                ``model`` lines of the vector file (Python model)
transmitted DCI found (``+MUST_FIND``)                  ``dci`` lines of the vector file
TREADY and bank ownership in every cycle                scoreboard or ``tb_regs`` intake model
registers, PSLVERR, ERR, IRQ, STATUS                    ``tb_regs`` register model, directed expectations
unit outputs                                            model functions, or the testbench's own model
======================================================  =================================================

Invariants
----------

The scoreboard checks that every hypothesis gets exactly one record, in hypothesis order across
occasions, that no attempt starts while another runs, that no attempt ends and no FOUND or FAILED
record completes after the deadline, that every reported DCI passes the full CRC under its reported
RNTI, and that at the end the FIFO is empty, nothing runs, nothing is armed and ERR holds exactly the
errors the test caused. The RTL carries concurrent assertions at the end of each module, among them
one bank release per occasion and no finish while owning a bank, no attempt verdict after the
deadline, no allocation into a full reorder buffer or a busy slot, a stalled record held stable, the
flip list sorted, one filling bank at a time and no read and write on one bank in a cycle.

Tests
-----

``dv/tests.list`` includes the lists of the model, of the unit testbenches, of the top-level tests
(``dv/tb/tests.list``) and of the register tests (``dv/tb_regs/tests.list``). A test marked
``random_start=MODULE`` runs with that module started from a random two-state value. Every test of
``ff_scf_ue_tb`` runs the model comparison and the invariants, and a test with vector files also
compares each record with the file's ``model`` lines.

=======================  =========================================================================================
Test                     What it checks
=======================  =========================================================================================
model_selftest_s1, _s2   the model's tables, codes, step walk, rate recovery, noiseless decoding, flips and schedule
model_stats              mean attempt length over L_full on noise for A = 40, 64 at L = 2, 8, and the 64-hypothesis
                         occasion time; marked xfail, and its noise is uniform LLRs, not AWGN
crc_flip_s1, _s2         800 CRC attempts against a clause 7.3.2 CRC, and the flip list against a stable sort
dci_out_s1, _s2          FIFO contents, the eight-word write rule, window latency, level and events; no reset
frozen_s1, _s2           masks, roles, parameter word and done time for every A at every L, and reset mid-prep
hyp_sched_basic          a directed set with invalid hypotheses, cycle by cycle, and validity edges
hyp_sched_deadline       dispatch skip meeting an invalid record, counter past the deadline, deadline 0, exact fit
hyp_sched_rob_full       a sink that takes records every 100 cycles stalls the ninth decision
hyp_sched_back_to_back   normal, empty, all-invalid and quiesced occasions in a row
hyp_sched_random_s1-s3   random sets, outcomes, sink stalls and prep latencies against the model
hyp_sched_reset          reset with records waiting for a slow sink, then a fresh occasion
hyp_sched_saturation     a sink held past counter saturation
llr_buf_s1, _s2          stored LLRs, CCE counts and errors against its own intake model, holds, reset
rate_rec_s1, _s2         channel LLRs against the model for all L and size corners, saturation, back to back, reset
sc_core_fixed            23 fixed cases: every decision and its cycle, verdict and payload, one retry flipping
                         list entry 1, reset mid-attempt
sc_core_rand2, _rand3    the fixed cases with other noise, then 40 random cases
tb_smoke                 one L = 8, A = 40 DCI must be found
tb_n128, _n256, _n512    directed DCIs at 20 dB for N = 128, 256 and 512, each valid one must be found
tb_rm_boundary           A = 23, 24, 70, 71 on both sides of the puncturing and shortening boundary
tb_rep_saturation        L = 8 and 16 at 40 dB, repetition near saturation
tb_noisy_grid            all L and five sizes at 0 dB with 30% stalls, against model and Python model only
tb_rnti, _rnti_n256      the sent RNTI at each index, then disabled; the first requires an empty-mask stop
tb_noise                 eight noise occasions; requires a stop at the first CRC bit
tb_deadline              deadlines one cycle short and exact for the first and last hypothesis, in prep, and 0
tb_invalid               every invalidity rule, with A = 84 and 85 at L = 1
tb_registers             ID, BUILD, PSLVERR cases, arm refusals, ERR clear, working set locked while armed
tb_stream_errors         stray, partial, overflow, exactly 96 CCEs and missing TLAST, each followed by decodes
tb_dr_deadline_cut       three deadline-cut occasions back to back, then a normal one
tb_dr_all_invalid        an all-invalid occasion, one with no hypothesis, then normal ones
tb_dr_reset_stream       reset in mid-stream with the source going on; later occasions must decode
tb_dr_slow_reader        a slow reader with 13- and 64-hypothesis occasions of different sizes queued
tb_dr_reader_stop        the reader stops for 20,000 cycles while three occasions run
tb_dr_bank_hold          a first beat arrives with one bank owned and the other filling; a hold is required
tb_random_1, _2          six random noise occasions, stalls, a random reader, some deadlines at a fit edge
tb_random_vec_1, _2      generator occasions with DCIs at 4 and 1 dB mixed with noise occasions
tb_reset_prep, _attempt  reset during a prep or an attempt, then an access and a first beat in the first
                         cycle after a second reset
tb_reset_fifo            the same with the first reset during a record window read
tb_reset_apb_in_flight   reset with an APB transfer in flight
tb_quiesce_irq           QUIESCE holds an armed occasion, STATUS value, and each interrupt source and enable
tb_occasion_wrap         260 occasions, most with no hypothesis, past the 8-bit occasion number
tb_measure               N = 512 attempt within 1,200 cycles of its set being ready, 64-hypothesis occasion under
                         78,000 cycles; L = 8 and T = 0 only
regs_map_s1, _s2         reset values, every bit of the working set, RETRIES and SIZE bounds, HYP_COUNT
regs_arm_s1              refusals, ABORT, QUIESCE, 64 invalid hypotheses, writes in the occasion start cycle
regs_w1c_s1              W1C with events around the clearing write, irq_o timing, RECORD and OCC_DONE
regs_stream_s1           TREADY each cycle, reset, stray beats, partial and overflow edges, held first beats
regs_window_s1           empty window, invalid records, rereads, deadline 0, a deadline inside the first prep
regs_reset_s1, _s2       reset during a stream, a full FIFO, a held beat, a window wait and a register write
regs_random_start_s1     a run from the simulator's initial state, which the simulator command leaves unrandomized
regs_wrap_s1             260 arms and occasions with deadline 0, records read back exactly
=======================  =========================================================================================

Some checks are weaker than their names. The flip list is filled in every attempt but no retry is ever
issued at the top level, so RETRIES values in the random tests have no effect. After a reset the
top-level tests check only the occasions that begin later, since the others lose their records.
``tb_measure`` covers L = 8 only. ``tb_regs`` predicts no record of a hypothesis that reaches an
attempt.

Running
-------

==================  ==================================================================================
Target              What it does
==================  ==================================================================================
``make lint``       Verilator ``-Wall`` with ``lint/verilator.vlt`` and slang ``-Werror`` on the ue build
``make test``       the register header check, then every test of ``TEST_LIST`` (``dv/tests.list``)
``make elab``       the synthesis front end on the whole design; any warning fails
``make synth``      synthesis and timing of ``ff_scf_ue`` and ``ff_sc_core`` at the slow corner
``make coverage``   the same tests under Verilator, then the line and branch coverage gate (see Coverage)
``make mutants``    the mutants of ``UNITS`` from ``dv/mutants.tsv`` against their catching tests
``make bler``       the full BLER sweep of the fixed-point against the double-precision decoder
==================  ==================================================================================

``make test TEST_LIST=dv/tb/tests.list TEST_FILTER=tb_smoke`` runs one top-level test. A test passes
when the simulator exits with 0 and prints ``TEST PASSED``, and a time-out fails it. A test marked
``xfail`` is reported as an expected failure. Test folders are under ``build/test``. The first
``make test`` builds ``build/venv`` with py3gpp and NumPy for the generators.

Coverage
--------

``make coverage`` builds every testbench of ``TEST_LIST`` with Verilator, with line, branch, toggle and
user coverage and with assertions on, and runs the same tests as ``make test`` on the same seeds. Every
variable starts from a random value drawn from the test's seed. Expression coverage is not collected,
because Verilator 5.052 evaluates its probes after an early return of a function and so dereferences
handles that the return guards. ``scripts/coverage_summary.sh`` then merges the data of all tests and
prints the line and branch points of every file of ``rtl/`` and their totals. A point is one place in
the source, and it counts as hit when any instance in any test reaches it. Toggle and user points are
kept in the merged data but are not gated. The merged data, the sources annotated with their points
and ``summary.txt`` are written to ``build/coverage``.

The gate is 90% of the line points and, separately, 90% of the branch points of ``rtl/``, both counted
after the exclusions. The figures are always printed, and the target then fails if any of the following
holds:

- a testbench does not build, or a test fails, times out or prints no pass line (a test marked
  ``xfail`` may fail);
- a test passes but leaves no ``coverage.dat``;
- a file of ``rtl/`` has no coverage data of any kind and no exclusion;
- an exclusion has no reason, names a file outside ``rtl/``, or gives a line range that holds no point;
- either total is under the gate.

``dv/coverage_exclusions.txt`` holds one exclusion a line: a file, optionally a line or a line range,
and the reason. Only points that no shipped build can reach are excluded, and the summary counts the
excluded points of each file. A whole file is excluded only when it holds no point at all. Constant
functions that run only during elaboration are kept out in the RTL itself, between
``verilator coverage_off`` and ``verilator coverage_on`` comments, as in ``ff_frozen_pkg.sv``.

=====================  ============  =========================================================
File                   Lines         Reason
=====================  ============  =========================================================
``ff_pkg.sv``          whole file    types, constants and functions that are only used in
                                     continuous assignments, which carry no points
``ff_tables_pkg.sv``   whole file    generated constant tables
=====================  ============  =========================================================

Mutants
-------

Thirty one-line faults were drawn once across the units, half in control logic, and stand in
``dv/mutants.tsv`` with the test that must catch each. ``make mutants`` applies each to a copy of the
RTL and runs that test, and CI runs all of them. 27 are killed. ``m029`` (a cast width in ``ff_crc``)
is proved equal to the design by ``make mutant-proofs``. Two are waived with the reason in the table:
``m025`` rewrites a flip enable that the core overwrites before any use, and ``m022`` sits on a branch
that only a dual-core configuration reaches.

Formal proofs
-------------

``make formal`` proves four units with SymbiYosys. For each unit, ``formal/`` holds a property module
(``ff_ring_wr_props``, ``ff_rob_props``, ``ff_flip_props`` and ``ff_dup_props``) that keeps a history of
the unit's ports by the rules of the interface specification and checks the ports and the unit's
registers against it. A ``bind`` statement in the same file places the module in every instance of the
unit. A formal top per unit (``ff_ring_wr_formal`` and so on) leaves every input free, starts in reset
and lets reset be asserted again in any later cycle. The design is read with ``SYNTHESIS`` defined,
because its own assertions use implications that the formal front end does not take.

Every property is a concurrent assertion of one expression, so the simulator runs the same modules.
The unit file lists of ``ring_wr``, ``dci_out`` (ring sink), ``hyp_sched``, ``crc_flip``, ``sc_core`` and
``dup`` read them, and there the constraints on the inputs (names starting with ``m_``) are checked as
assertions too.

Every proof is unbounded, by k-induction with smtbmc. The depth is that of the induction step, and the
base case is checked to the same depth. A cover task per unit must reach every cover point of the
property module within its depth, which shows that the constraints leave the cases of interest
reachable.

==============  ====================================================  =====================  ==========
Unit            Size                                                  Proof                  Cover
==============  ====================================================  =====================  ==========
``ff_ring_wr``  two staging entries, two bursts, 16-bit pointers,     depth 8, Bitwuzla      24 steps
                every RING_SIZE from 2 to 12
``ff_rob``      8 slots, 4-bit sequence numbers, two cores with two   depth 4, Bitwuzla      24 steps
                input sets each
``ff_flip``     8 entries, every T from 0 to 8                        depth 4, Yices         16 steps
``ff_dup``      16 entries, and 2 entries                             depth 4, Bitwuzla,     16 steps,
                                                                      for each size          2 entries
==============  ====================================================  =====================  ==========

The sizes of ``ff_ring_wr``, ``ff_rob`` and ``ff_flip`` are fixed by ``ff_pkg`` and are small enough to
prove as built. A ring of four records fills while two bursts are outstanding, and eight slots with two
cores let results, completions and aborts of different slots meet in one cycle. ``ff_dup`` is proved as
built and with two entries, the smallest table in which a full table meets a duplicate, and its cover
task runs at that size.

==============  ==========================  ========================================================
Unit            Property                    Statement
==============  ==========================  ========================================================
``ff_ring_wr``  ``a_issue_room``            at every issue, (I - RING_RD) mod 65536 is below
                                            2^RING_SIZE
``ff_ring_wr``  ``a_issue_rule``            an issue needs a staged record not yet issued,
                                            ERR.RING_ERROR clear, no discarded response awaited,
                                            fewer than two bursts outstanding and the W beats of the
                                            previous burst accepted
``ff_ring_wr``  ``a_outstanding``           at most two bursts are outstanding
``ff_ring_wr``  ``a_wr_okay_only``,         RING_WR advances by one on each OKAY response of a burst
                ``a_events``                that is not discarded and at no other time, with the
                                            RECORD and RING_ERROR events
``ff_ring_wr``  ``a_wr_behind_issue``,      (I - RING_WR) mod 65536 is at most 2, and RING_WR lies
                ``a_wr_unread``             between RING_RD and I
``ff_ring_wr``  ``a_w_after_aw``,           W beats follow their AW handshake, four to a burst with
                ``a_w_last``,               WLAST on the last, and carry the record of the burst's
                ``a_w_data``                pointer
``ff_ring_wr``  ``a_issue_address``,        AWADDR and the other AW signals of Ring writer
                ``a_aw_fields``
``ff_ring_wr``  ``a_issue_bound``           a staged record is issued by the sixth cycle in a row
                                            with ring room, ERR.RING_ERROR clear, no discarded
                                            response awaited, fewer than two bursts outstanding, and
                                            AWREADY and WREADY high
``ff_rob``      ``a_retire_ready``          a record is offered when the oldest allocated sequence
                                            number has ended, and at no other time
``ff_rob``      ``a_retire_record``         the record carries the hypothesis, status, stop bit,
                                            flipped bit and last flag of the last write to its
                                            sequence number
``ff_rob``      ``a_alloc_ports``           the allocated sequence number, room and empty follow the
                                            allocations and retires
``ff_rob``      ``a_result_open_slot``      a result lands on a busy slot that is not done
``ff_rob``      ``a_abort_not_done``        an abort does not touch a slot that is done
``ff_flip``     ``a_sorted``                the valid entries form a prefix in ascending magnitude
``ff_flip``     ``a_ties_in_order``         equal magnitudes keep the order of insertion, checked
                                            while the indices inserted since the clear rise, as the
                                            decoder's do
``ff_flip``     ``a_depth_after_insert``,   after an insert the list holds at most T entries, and
                ``a_fill_count``            min(inserts, T) when T has not changed since the clear
``ff_flip``     ``a_least_reliable``        no kept entry has a larger magnitude than one given up
                                            since the clear
``ff_flip``     ``a_select``                retry selection reads entry ``select - 1``
``ff_dup``      ``a_conservation``          records taken less records passed equals the record held
                                            (0 or 1), and the input is ready while none is held
``ff_dup``      ``a_offer_timing``          a record is offered from the second cycle after its take
``ff_dup``      ``a_record_kept``,          only a FOUND record changes, in status, kept hypothesis
                ``a_only_found_changes``,   and unchecked flag only, and it passes as FOUND with the
                ``a_found_outcome``         unchecked flag when the table is full
``ff_dup``      ``a_table_bound``           the table holds at most 16 entries (2 in the small
                                            proof)
==============  ==========================  ========================================================

The inputs are constrained as follows, and ``ff_dup`` has no constraint:

- ``ff_ring_wr``: RING_RD moves forward and never past RING_WR of the same cycle, which admits the
  register rule of Ring writer and the faster reader of the unit testbench. RING_SIZE stays within 2 to
  12, and RING_SIZE and RING_BASE change only while nothing is staged, no burst is outstanding and
  RING_WR equals RING_RD. ERR.RING_ERROR is set in the cycle after an error event and rises at no other
  time. A write response comes only for a burst whose last W beat was accepted.
- ``ff_rob``: an allocation needs room. Results, completions and aborts name only sequence numbers that
  are allocated and have not ended, each at most once in a cycle, and a result never comes in the
  cycle after its allocation.
- ``ff_flip``: T is at most 8, and no insert comes in a clear cycle.

Each property module also ties the unit's registers to its history (``a_counts_match``,
``a_slots_match``, ``a_state_match`` and similar), because the induction does not close without them.
The cover points are a full ring holding back a staged record, an error response behind a second
burst and a later OKAY, a retire with all eight slots used, results of both cores in one cycle, an
abort of two held sets and an abort in the cycle after an allocation, a full flip list giving up an
entry and a tie in it, a duplicate, a full table and a table emptied by a new occasion.

A task that ends in FAIL, UNKNOWN, TIMEOUT or ERROR fails the target, and each task stops after 150
seconds. The logs are in ``build/formal``, with any counterexample under
``build/formal/UNIT_TASK/engine_0``. The whole target takes about 40 seconds on two cores.

Not yet covered
---------------

- Flip retries: the scheduler issues retry 0 only, RETRIES_CUT is never produced, and the core's
  flip injection is tested for retry 1 in ``sc_core`` alone.
- Abort: ABORT only sets ERR.ABORT_IGNORED, and no test aborts an occasion.
- Duplicate suppression: not built, and no vector places one DCI at two levels.
- The dual-core build, the ring writer and the AXI4 memory responder do not exist yet.
- Formal proofs: there is no SymbiYosys target.
- Cover points: the test plan has none, so ``make coverage`` gates line and branch points only.
- The BLER figures come from the Python fixed-point decoder in ``bler.py``, which mirrors the
  specification. ``make test`` runs the generator's self-checks and a short BLER run with limits
  widened by 0.3 dB, and ``make bler`` runs the full sweep. The RTL itself is tied to that decoder only
  through the per-record comparison of the vector tests.

