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
``make coverage``   the same tests under Verilator with random initial state, then line and branch
                    figures per file; test failures and low figures do not fail the target
``make mutants``    the mutants of ``UNITS`` from ``dv/mutants.tsv`` against their catching tests
``make bler``       the full BLER sweep of the fixed-point against the double-precision decoder
==================  ==================================================================================

``make test TEST_LIST=dv/tb/tests.list TEST_FILTER=tb_smoke`` runs one top-level test. A test passes
when the simulator exits with 0 and prints ``TEST PASSED``, and a time-out fails it. A test marked
``xfail`` is reported as an expected failure. Test folders are under ``build/test``. The first
``make test`` builds ``build/venv`` with py3gpp and NumPy for the generators.

Mutants
-------

Thirty one-line faults were drawn once across the units, half in control logic, and stand in
``dv/mutants.tsv`` with the test that must catch each. ``make mutants`` applies each to a copy of the
RTL and runs that test, and CI runs all of them. 27 are killed. ``m029`` (a cast width in ``ff_crc``)
is proved equal to the design by ``make mutant-proofs``. Two are waived with the reason in the table:
``m025`` rewrites a flip enable that the core overwrites before any use, and ``m022`` sits on a branch
that only a dual-core configuration reaches.

Not yet covered
---------------

- Flip retries: the scheduler issues retry 0 only, RETRIES_CUT is never produced, and the core's
  flip injection is tested for retry 1 in ``sc_core`` alone.
- Abort: ABORT only sets ERR.ABORT_IGNORED, and no test aborts an occasion.
- Duplicate suppression: not built, and no vector places one DCI at two levels.
- The dual-core build, the ring writer and the AXI4 memory responder do not exist yet.
- Formal proofs: there is no SymbiYosys target.
- Coverage gate: ``make coverage`` reports figures without a 90% gate, and the test plan has no cover
  points.
- The BLER figures come from the Python fixed-point decoder in ``bler.py``, which mirrors the
  specification. ``make test`` runs the generator's self-checks and a short BLER run with limits
  widened by 0.3 dB, and ``make bler`` runs the full sweep. The RTL itself is tied to that decoder only
  through the per-record comparison of the vector tests.
- ``tb_regs`` does not run under Verilator: its register reads return zero there, for a reason not yet
  found. The coverage figures therefore come from the other testbenches.

