Flatfish-SCF verification
=========================

Both builds are checked against one bit-accurate and cycle-accurate reference model, the SystemVerilog
package ``ff_model_pkg`` in ``dv/model``, written from the interface specification. The model covers
rate recovery, every decoding attempt with its flip list and retries, every list attempt with its
selections, the scheduler with the alternation rule between the two input sets of a core and the late
prep of list occasions, one or two cores, abort, the reorder buffer and the duplicate check with both
sinks. One top-level testbench, ``ff_scf_ue_tb``, runs both builds. Its file list for
``ff_scf_ue2`` defines ``FF_TB_UE2`` and connects an AXI4 memory responder with random latency to the
manager port, and a ring reader takes the records from memory as software would. The testbench steps
the model in lockstep with the design and compares every decision, list selection, attempt, prep,
record write, abort and retire, and every record read from the FIFO or the ring.

Test vectors are made at test time by a Python generator that encodes DCIs by TS 38.212 and sends them
over QPSK in AWGN. Its fixed-point decoder, which gives the BLER figures, is checked bit for bit
against the model at T = 8 (``py_model_trace_s1`` and ``py_model_trace_s2``). A second top-level
testbench checks the register file, the stream intake and the prep-stage records of ``ff_scf_ue``
against its own model. The units with the most logic have testbenches of their own. No expected value
is taken from the design.

Reference model
---------------

``ff_model_pkg`` gives the code of one (L, A) (N, mode, pre-frozen, frozen and schedule masks, roles,
step cycle of every bit and L_full by walking the schedule), rate recovery, one decoding attempt with
the distributed CRC, the RNTI mask and the flip list, the stream intake, the duplicate check, a
scheduler class that is stepped once per cycle with one or two cores, and a sink class that predicts
the retire cycle. The scheduler plans the retries of every hypothesis, runs them by the dispatch,
alternation and deadline rules, and applies every ABORT write that it is given in its access cycle.
The sink class holds the duplicate check's one record and either the FIFO writer with the FIFO level
(``ff_scf_ue``) or the two staging entries of the ring writer (``ff_scf_ue2``). In every cycle it
retires the head of the reorder buffer by the retire rule of the specification, so the scheduler's
prep stage sees the reorder buffer fill as the design's does. Its inputs are port events that the
testbench samples at the clock edge, as it samples the stream beats: the APB transfers, of which the
first access cycle of each record window read counts, and in ``ff_scf_ue2`` the rise of AWVALID for a
new burst and every write response with its BRESP. The model takes only the observed occasion starts
from the design, and the scoreboard checks each start against its own start rule. The API is
described in Reference model API, beside the package.

Its own tests are ``tb_model_selftest`` and ``tb_model_stats``. The first checks the tables, codes,
step walk (against a literal visit of the tree, the example of section Steps of the interface
specification and a single live leaf at N = 512), rate recovery and noiseless decoding through an encoder
written in the test, then flips,
retries, short flip lists, alternation on one and two cores, the order of record writes, aborts in
every phase and with a full reorder buffer, the duplicate check, the retires of a FIFO that fills
and is read, and of a ring with an OKAY, an error and a discarded response, and the intake. The
second measures targets on the model.

Vector generator
----------------

``dv/py/gen_vectors.py`` writes one text file per occasion with the register values, the DCIs sent,
the beats and one ``model`` line per hypothesis. It uses py3gpp 0.6.0 for the CRC, the interleaver
tables, the reliability sequence and QPSK, and builds the frozen set, the encoder and rate matching
itself, because py3gpp's encoder has no pre-frozen bits. The ``model`` line comes from the Python
fixed-point SC-flip decoder of ``decoder.py``, an implementation separate from ``ff_model_pkg``, and
gives the status, attempts, stop bit, flipped bit, RNTI entry, payload, L_full and the length of the
last attempt. Directed cases (``--case``) build occasions that reach a corner of the flip search, of
the duplicate check or of the measurement, and ``--mode trace`` writes the decoder's record of every
attempt of a set of blocks for the bit-for-bit check. The options, the file formats and the cases are
described in Python vector generator and models, beside the scripts.

``make test`` first runs the generator's self-checks (``test_nr_polar.py``, where py3gpp's own decoder
serves as the floating-point peer for N = 512 with repetition), the length check of
``test_lengths.py`` and a short BLER run of ``bler.py`` with its limits widened by 0.3 dB. The length
check takes every code of A = 12 to 140 at every L that gives a valid hypothesis, and for every
information or CRC bit as the stop bit it requires the decoder's attempt length to be at most the
length under the previous schedule (S = 2, D = 2, with the pair rule walked again by the test
itself). ``make bler`` runs the full sweep of the fixed-point decoder against a double-precision one.

``make noise-stats`` measures the noise-only mean attempt length over L_full with the Python decoder
at T = 0, for A = 40 and 64 at L = 2 and 8. Each draw has uniform integer input LLRs from -31 to 31
and a table of eight enabled random RNTIs, as in ``model_stats``. It decodes 200,000 draws per point
(``NOISE_DRAWS``) from a fixed seed, prints the mean and its standard error at each
point, and fails when the mean plus three standard errors exceeds 0.60 at any point or when a point
has fewer draws than asked for.

Testbenches
-----------

``ff_scf_ue_tb`` (``dv/tb``) drives the top with an AXI4-Stream source with random stalls, an APB4
master, a frame-timer model and a record reader that can read fast, with random gaps, or stop for a
set time. In ``ff_scf_ue`` the reader uses the record window. In ``ff_scf_ue2`` it reads RING_WR,
takes each record at RING_RD from the memory responder and writes RING_RD back. The responder
``ff_tb_axi_mem`` answers with random AWREADY and WREADY, a random response latency and, on request,
SLVERR or DECERR responses, and its reset follows the block's unless a test keeps it live. The
scoreboard runs ``ff_model_intake`` on the accepted beats and ``ff_model_sched`` in lockstep, reading
``dut.mon``, and checks every record that the reader hands it. ``ff_tb_monitor`` logs occasions,
preps, record writes, aborts and the attempts of every core for the directed checks and the
measurements. A test is a scenario chosen by ``+TEST``, and the scenarios that only the dual-core
build has are included under ``FF_TB_UE2``. The testbench is described in Top-level testbench,
beside it.

``tb_regs`` (``dv/tb_regs``) drives ``ff_scf_ue`` with its own register model and intake model and
checks, cycle by cycle, TREADY, occasion start, the occasion counter and every prep-stage record.
Records of INVALID and DEADLINE_SKIPPED hypotheses are predicted word for word, while hypotheses that
reach an attempt are only logged.

The unit testbenches are in ``dv/unit``: ``crc_flip`` (``ff_crc`` and ``ff_flip``), ``dci_out`` (with the
FIFO sink and with the ring sink), ``dup`` (``ff_dup``), ``frozen``, ``hyp_sched`` (with stand-ins for
the prep units and the cores, on one and two cores), ``llr_buf``, ``rate_rec``, ``ring_wr``
(``ff_ring_wr`` with its own memory and reader) and ``sc_core`` (the whole core, with vectors from
``gen_sc_core.py``). The ring sink of ``dci_out`` is chosen by the testbench's ``Ring`` parameter, which
``tb_dci_out_ring`` sets, as ``tb_hyp_sched_ue2`` sets two cores in ``tb_hyp_sched``. The ``dci_out``
and ``ring_wr`` testbenches include ``dv/unit/common/ff_unit_tb.svh`` for their clock, reset, error
count, watchdog and random records.

Expected values
---------------

======================================================  =================================================
Check                                                   Source of the expected value
======================================================  =================================================
every decision (bit, value, info flag, magnitude) and   ``ff_model_pkg``, stepped in lockstep
its cycle, attempt start with hypothesis and retry,
attempt stop and abort, prep start, record write,
occasion abort and bank release
every list selection (bit index, and the live flag,     ``ff_model_pkg``, stepped in lockstep
parent, bit, PM and failed flag of every slot) and its
cycle
retire into the duplicate check, in every cycle         ``ff_model_pkg``, its sink class fed with the
                                                        window reads, AWVALID and the write responses
STATUS.FIFO_LEVEL in every STATUS read of               the sink class, as it stands in the setup
``ff_scf_ue``                                           cycle of the read
every record read from the FIFO or the ring, in all     the record that the model retired in that
eight words                                             position, after its own duplicate check
duplicate rule on the records read (DUPLICATE, kept     the scoreboard's own application of the rule
hypothesis, unchecked flag)                             in read order, apart from the model
retry order (retry j follows a failed attempt j, no     scoreboard invariants, apart from the model
retry past T)
ABORT acceptance, ta, ABORTED records,                  the model, given every ABORT write in its
ERR.ABORT_IGNORED                                       access cycle
phase of an abort in the abort tests                    the monitor's events in ta
ring contents                                           the model's records, read at RING_RD from the
                                                        responder's memory
RING_WR                                                 the OKAY responses counted by the responder
bursts and AXI4 channels                                the responder, by the ring writer rules
FOUND and DUPLICATE pass CRC24C under their RNTI, no    bit-serial CRC of ``ff_tb_pkg`` on the decided
lower enabled RNTI matches, payload equals the decided  bits seen at the monitor
bits
status, attempts, stop bit, flipped bit, RNTI index,    ``model`` lines of the vector file (Python
payload, length of the last attempt and L_full          decoder)
transmitted DCI found (``+MUST_FIND``)                  ``dci`` lines of the vector file
TREADY and bank ownership in every cycle                scoreboard or ``tb_regs`` intake model
registers, PSLVERR, wait states, ERR, IRQ, STATUS       ``tb_regs`` register model, directed
                                                        expectations
every item of the Python decoder's trace                ``ff_model_pkg`` decoding the same input LLRs
unit outputs                                            model functions, the Python decoder
                                                        (``sc_core``), or the testbench's own model
======================================================  =================================================

The ring reader reads each record from the memory that the responder keeps. Bytes never written read
as a fill value and bytes of a burst answered with an error as a poison value, so a record that the
block did not write with an OKAY response cannot match. A RING_WR read must match the count of OKAY
responses around its read cycle and must never be more than a ring ahead of RING_RD. The responder
checks every burst at its issue, the first cycle of its AWVALID, against the ring writer's rules: its
AW fields, its address and pointer, room in the ring counted from issue, RING_ERROR clear, no
discarded response awaited, fewer than two bursts outstanding and the W beats of the burst before
accepted. It also checks that AW and W are held until accepted, WLAST and WSTRB, no AWVALID or WVALID
in reset or in the first cycle after it, BREADY low in reset and in that first cycle and high from the
second cycle on, and that a record written again after an error carries the same data.

For retries the model predicts every attempt of a hypothesis, its retry number and the decision that
it inverts, so the flip list of the design is checked through the decisions and the records. For
aborts the model decides whether an ABORT write is accepted and predicts ta, the attempts ended
without a verdict and every ABORTED record.

``tb_model_py`` reads the trace of the Python decoder and decodes the same input LLRs with
``ff_model_pkg``. It compares the channel LLRs after rate recovery, every decision with its step
cycle, the flip list, the stop bit with its step, the attempt length, pass, RNTI mask, RNTI index and
payload of every attempt, and the outcome of every block, and it stops at the first difference.

Invariants
----------

Apart from the model, the scoreboard checks that every hypothesis gets exactly one record, in
hypothesis order across occasions, that a core runs one attempt at a time, that no attempt of any core
ends and no FOUND, FAILED or DUPLICATE record completes after the deadline, that every reported DCI
passes the full CRC under its reported RNTI, and that DEADLINE_SKIPPED, ABORTED and INVALID records
carry no attempt fields. At the end the FIFO or the ring is empty, no burst is outstanding, nothing
runs, nothing is armed and ERR holds exactly the errors that the model predicts and the test caused,
less those that a W1C write cleared.
The RTL carries concurrent assertions at the end of each module, among them one bank release per
occasion, no attempt verdict after the deadline and no attempt launched that does not fit, no retry
past T, no start in an abort cycle, no allocation into a full reorder buffer or a busy slot, a kept
hypothesis before its duplicate, a stalled record held stable, the flip list sorted, one filling
bank at a time, no read and write on one bank in a cycle, and in the ring writer at most two
outstanding bursts and no issue while halted. The property module of the deadline rule,
``ff_deadline_props``, is bound into the scheduler of both builds (see Formal proofs), so every RTL
test also checks each attempt start and each cut at dispatch against DEADLINE and the L_full of its
hypothesis.

Tests
-----

``dv/tests.list`` includes the lists of the model, of the Python check, of the unit testbenches, of
the top-level tests of ``ff_scf_ue`` (``dv/tb/tests.list``), of ``ff_scf_ue2`` and the duplicate check
(``dv/tb/tests_ue2.list``) and of the register tests (``dv/tb_regs/tests.list``). These make up the CI
suite, which alone hits every cover point. ``dv/release.list`` holds the tests of
``make release-regression``, which runs outside CI for every release. Each of them repeats the purpose
of CI tests with more stimulus: the core unit tests of both modes over the random and list cases,
further seeds of the random top-level tests of ``ff_scf_ue`` (one of them from a random initial
state) and every value of LIST_STOP. The tables below mark them. A test marked
``random_start=MODULE`` runs with that module started from a random two-state value. Every test of
``ff_scf_ue_tb`` runs the model comparison and the invariants, and a test with vector files also
compares each record with the file's ``model`` lines unless it draws its own T. The names starting
with ``tb_`` run ``ff_scf_ue`` and those starting with ``tb2_`` run ``ff_scf_ue2``.

Model and decoder
~~~~~~~~~~~~~~~~~

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
model_selftest_s1, _s2                the model's tables, codes, step walk, rate recovery, noiseless
                                      decoding, flips, retries, alternation, aborts, duplicate check,
                                      the retire cycles of both sinks and intake
model_stats                           on the model, the mean attempt length over L_full on noise for
                                      A = 40, 64 at L = 2, 8, the time of a 64-hypothesis N = 512
                                      occasion on one and two cores, and its largest attempt latency at
                                      T = 0 and 8, over 4,000 draws with uniform LLRs, not AWGN
py_model_trace_s1, _s2                the Python decoder against the model at T = 8, item by item, over
                                      about 670 attempts a seed
====================================  ==================================================================

Unit tests
~~~~~~~~~~

Every ``ring_wr`` test compares AWVALID, AWADDR, the AW attributes, the W beats, BREADY, the RECORD,
OCC_DONE and error events, RING_WR and busy with the testbench's own model of the writer in every
cycle, and its reader checks every record in memory. The ``hyp_sched`` tests compare every prep,
attempt, record write, retire and bank release with the testbench's own cycle model of the scheduler,
while stand-ins for the prep units and the cores play scripted attempt lengths and outcomes.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
crc_flip_s1, _s2                      800 CRC attempts against a clause 7.3.2 CRC, and the flip list
                                      against a stable sort for every T
dci_out_s1, _s2                       FIFO sink: contents, the eight-word write rule, window latency,
                                      level, events, a full FIFO, reset with records in the FIFO, the
                                      writer and the duplicate check, and a record and a window read in
                                      the first cycle after reset
dci_out_ring_s1, _s2                  ring sink: records in memory in order behind the duplicate check
                                      and two staging entries, RECORD and OCC_DONE events, a window that
                                      answers empty with zero data
dci_out_ring_random_start             the same from a random initial state of ``ff_dci_out``
dup_s1, _s2                           every case of the duplicate rule (overlap at another L, same L,
                                      adjacent ranges, other RNTI, other size, one payload bit apart,
                                      first match in table order), a full table that still finds a
                                      duplicate and passes an unmatched FOUND record unchecked,
                                      hypothesis 0 emptying the table also when the occasion number
                                      repeats, 1,200 random records
                                      under sink stalls, the take and offer timing, reset with a record
                                      held
dup_random_start                      the same from a random initial state of ``ff_dup``
frozen_s1, _s2                        masks, roles, parameter word and done time for every A at every L,
                                      reset mid-prep, and aborts in every stage, each followed by a prep
                                      that must be exact
hyp_sched_basic                       a directed set with invalid hypotheses, cycle by cycle, and
                                      validity edges
hyp_sched_first_invalid               an invalid first hypothesis ends in cycle 1, and the next one is
                                      taken from its own candidate or from the next
hyp_sched_deadline                    dispatch skip meeting an invalid record, counter past the
                                      deadline, deadline 0, exact fit
hyp_sched_rob_full                    a sink that takes records every 100 cycles stalls the ninth
                                      decision
hyp_sched_back_to_back                normal, empty, all-invalid and quiesced occasions in a row
hyp_sched_retry                       T = 3 with a pass on retry 2 and the core alternating its sets, a
                                      retry and a first attempt ready in one cycle, retry 2 cut at two
                                      deadlines of which one fits retry 1 exactly, nine attempts at
                                      T = 8
hyp_sched_abort                       aborts in the first prep, in an attempt with the next prep in
                                      flight, around a retry, next to a passing attempt that ends in
                                      ta - 1 or in ta, after the last prep, twice, in the cycle of the
                                      last record, and with the prep stage waiting for a set
hyp_sched_abort_dispatch              a retry cut and a dispatch skip that fall in ta give ABORTED
                                      records and no dispatch decision, each against a run without the
                                      abort
hyp_sched_rob_shared                  records of an occasion that has finished hold reorder slots, so
                                      the next occasion's first decision waits for a retire and its
                                      records retire after them
hyp_sched_random_s1, _s2, _s3         twelve occasions of random sets, outcomes, flip lists, sink
                                      stalls, prep latencies and aborts
hyp_sched_retry_random_s1, _s2        30 occasions of short hypotheses with long flip lists and tight
                                      deadlines, so retries alternate, meet preps and are cut
hyp_sched_reset                       reset with records waiting for a slow sink, then a fresh occasion,
                                      three times
hyp_sched_saturation                  a sink held past counter saturation
hyp_sched_ue2_dual                    two cores: preps to the core with more free sets and to core 0 on
                                      a tie, verdicts of both cores written together, and an abort of
                                      three held sets in one cycle
hyp_sched_ue2_random_s1, _s2          the random test on two cores
hyp_sched_ue2_retry_random            the retry random test on two cores
hyp_sched_ue2_reset                   the reset test on two cores
llr_buf_s1, _s2                       stored LLRs, CCE counts and errors against its own intake model,
                                      holds, reset
rate_rec_s1, _s2                      channel LLRs against the model for all L and size corners,
                                      saturation, back to back, reset, and aborts in every phase, each
                                      followed by a prep that must be exact
ring_wr_basic                         100 records through a ring of 16
ring_wr_random_s1, _s2, _s3           four runs of 150 records each with random base, size, ready rates
                                      and response latency
ring_wr_random_start                  the same from a random initial state of ``ff_ring_wr``
ring_wr_full_s1, _s2                  a ring of four kept full by a slow reader with response latency
                                      of 20 to 300 cycles, which must hold a staged record back and reach
                                      two outstanding bursts
ring_wr_wrap                          rings of 4 to 4,096 records, each filled three times over, one
                                      ending at the top of the address space
ring_wr_error_s1, _s2                 20% of responses SLVERR or DECERR, clears at random times, an
                                      error with a burst behind it, and the OKAY of a discarded burst
                                      after RING_ERROR is cleared, also as a directed case at the end
ring_wr_error_move                    a range that fails every burst, cleared once and failing again,
                                      then the ring moved with records staged, which must reach the new
                                      range exactly once
ring_wr_reset_s1, _s2                 eight resets in mid-traffic, at least one with a burst outstanding,
                                      each followed by a record in the first cycle after reset, with
                                      AWVALID and WVALID low in reset and in that cycle
ring_wr_pointer_wrap                  66,000 records, so the pointers pass 65,536
sc_core_fixed                         27 fixed cases at T = 8, among them DCIs whose retry 1 passes and
                                      DCIs that pass on retry 3 or later. Every decision and its cycle,
                                      verdict and payload of every attempt against the model and the
                                      Python decoder, first attempts with one set loaded while the other
                                      decodes, retries with the two sets alternating, aborts at three
                                      points while the other set holds a pending retry, an aborted prep,
                                      an abort of an idle core, and reset mid-attempt
sc_core_rand2, _rand3                 the fixed cases with other noise, then 40 random cases
sc_core_t3                            the fixed cases with other noise at T = 3
====================================  ==================================================================

Top-level tests of both builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb_smoke, tb2_smoke                   one L = 8, A = 40 DCI must be found
tb_n128, _n256, _n512                 directed DCIs at 20 dB for N = 128, 256 and 512, each valid one
                                      must be found
tb2_n128_n256, tb2_n512               the same in ``ff_scf_ue2``, with attempts on both cores
tb_rm_boundary                        A = 23, 24, 70, 71 on both sides of the puncturing and shortening
                                      boundary
tb_rep_saturation                     L = 8 and 16 at 40 dB, repetition near saturation
tb_noisy_grid                         all L and five sizes at 0 dB with 30% stalls, against the model and
                                      the Python decoder only
tb_rnti, _rnti_n256                   the sent RNTI at each index, then disabled. The first requires an
                                      empty-mask stop
tb_noise                              eight noise occasions, requires a stop at the first CRC bit
tb_deadline, tb2_deadline             deadlines one cycle short and exact for the first and last
                                      hypothesis, in prep, and 0
tb_invalid                            every invalidity rule, with A = 84 and 85 at L = 1
tb_registers                          ID, BUILD, PSLVERR cases, arm refusals, ERR clear, working set
                                      locked while armed
tb_arm_race                           ARM written back to back across an occasion start, refused up to
                                      and including the start cycle and accepted after it
tb_w1c                                an ERR event in the cycle of its clearing write stays set, and one
                                      in the cycle before is cleared
tb_stream_errors, tb2_stream_errors   stray, partial, overflow, exactly 96 CCEs and missing TLAST, each
                                      followed by decodes
tb_dr_deadline_cut                    three deadline-cut occasions back to back, then a normal one
tb_dr_all_invalid                     an all-invalid occasion, one with no hypothesis, then normal ones
tb_dr_reset_stream                    reset in mid-stream with the source going on, later occasions must
                                      decode
tb_dr_slow_reader, tb2_slow_reader    a slow reader with 13- and 64-hypothesis occasions of different
                                      sizes queued
tb_dr_reader_stop, tb2_reader_stop    the reader stops for 20,000 cycles while three occasions run, with
                                      a ring of 16 records in ``ff_scf_ue2``
tb_dr_bank_hold, tb2_bank_hold        a first beat arrives with one bank owned and the other filling, a
                                      hold is required
tb_random_1, _2                       six random noise occasions with random T, 30% stalls, a random
                                      reader, and some deadlines at a fit edge, ``_2`` in the release
                                      regression
tb_random_vec_1, _2                   generator occasions with DCIs at 4 and 1 dB mixed with noise
                                      occasions, ``_2`` in the release regression
tb_random_retry_1, _2                 generator occasions with DCIs at 3 and 1 dB and noise occasions,
                                      each with a random T from 0 to 8, ``_2`` in the release
                                      regression
tb_random_abort                       six random noise occasions, each aborted with a probability of
                                      one half at a random point from 4 to 3,000 cycles after its start
tb_n128_random_start                  the stimulus of ``tb_n128`` from a random initial state
tb_reset_stream_random_start          the stimulus of ``tb_dr_reset_stream`` from a random initial state
tb_random_random_start                four random noise occasions from a random initial state
tb_random_retry_random_start          random T with generator occasions from a random initial state,
                                      in the release regression
tb_reset_prep, _attempt               reset during a prep or an attempt, then an access and a first beat
                                      in the first cycle after a second reset
tb2_reset_attempt                     the same during an attempt in ``ff_scf_ue2``
tb_reset_fifo                         the same with the first reset during a record window read
tb_reset_apb_in_flight                reset with an APB transfer in flight
tb_quiesce_irq                        QUIESCE holds an armed occasion, STATUS value, and each interrupt
                                      source and enable
tb_occasion_wrap                      260 occasions, most with no hypothesis, past the 8-bit occasion
                                      number
====================================  ==================================================================

The random initial state of the four ``random_start`` tests is that of ``ff_scf_ue``.

Flip retries
~~~~~~~~~~~~

Each flip test runs one occasion that reaches a corner of the flip search, and the tests without a
deadline edge follow it with a noise occasion of random candidates at T = 8. The occasion comes from
a directed case of the generator or, for the tests without vector files, from the testbench's own
search, which encodes DCIs itself, sends them through AWGN and keeps the first draw whose model
outcome shows the case. The case, or RETRIES_CUT in the ``_cut`` tests, must then show in the
design's own records and attempts.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb_flip_crc                           a retry whose flipped bit is a CRC bit passes under the RNTI sent
tb_flip_last_fits                     the retry that flips the last information or CRC bit passes, with
                                      T and DEADLINE set from the model's schedule so that it is the
                                      last retry that fits
tb_flip_last_cut                      the same occasion with DEADLINE one cycle less ends RETRIES_CUT
tb_flip_crc_fits, _cut                the same deadline edge with a CRC-bit flip found by the search
tb_flip_parity, tb2_flip_parity       eight hypotheses of one occasion, each passing by a retry that
                                      flips one of CRC bits 0 to 7 after its first attempt stopped at
                                      that bit's parity. The design's records must show all eight bits
tb_flip_parity_fits, _cut,            the deadline edge on the hypothesis of that occasion with the
tb2_flip_parity_fits, _cut            most retries, at the generator's T = 8
tb_paired_steps, tb2_paired_steps     leaves decided in a pair of steps: a first attempt that stops
                                      on an empty RNTI mask at one, a retry that flips a paired CRC bit
                                      after a parity stop there, and one that flips a paired payload bit
                                      in a code whose schedule holds every kind of absorbed step
tb_paired_steps_fits, _cut,           the deadline edge on the retry of that occasion that flips a paired
tb2_paired_steps_fits, _cut           bit, at the generator's T = 8
tb_mask_empty_first                   the first attempt stops on an empty RNTI mask before the last bit
tb_mask_empty_retry                   a retry stops on an empty RNTI mask before the last bit
tb_search_mask_empty                  the same case found by the search
tb_short_list                         FAILED with fewer than T retries because the first attempt stopped
                                      early, so the flip list is short
tb_search_short_list                  the same case found by the search
tb_search_info_flip                   a retry whose flipped bit is an information bit passes, found by the
                                      search
tb_search_final_fail_retry            a retry that decodes the DCI sent fails at the last bit, because the
                                      DCI was sent under a value one RNTI bit away from a table entry, in
                                      the bit that goes with the CRC bit decided last
====================================  ==================================================================

Aborts
~~~~~~

The tests that aim ta at a phase write ABORT so that ta falls in that phase of a noise occasion of
eight hypotheses at T = 8. The cycle comes from the model's schedule, which holds whatever the reader
does because the reorder buffer cannot fill, and the occasions behind the aborted one must decode as
usual. After the run the monitor must show that the abort took effect in that phase.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb_abort_prep                         ta during the prep of hypothesis 0
tb_abort_attempt                      ta in the middle of a first attempt
tb_abort_retry                        ta in the middle of a retry
tb_abort_filling                      ta in a first attempt while the next occasion of 96 CCEs streams
                                      into the other bank with 85% of its beats stalled
tb_abort_verdict_end                  ta in the cycle after an attempt that ends its hypothesis, whose
                                      record is kept
tb_abort_verdict_retry                ta in the cycle after a failed attempt that leads to a retry, so
                                      the hypothesis is ABORTED
tb_abort_attempt_end                  ta in the last cycle of an attempt, which ends without a verdict
tb_abort_released                     ta after the bank release, during an attempt, with the next
                                      occasion full and the one after it streaming into the released
                                      bank. Nothing is released, STATUS shows that bank still filling,
                                      its occasion decodes, and every record written from ta on is
                                      ABORTED
tb2_abort_released                    the same in ``ff_scf_ue2``
tb_abort_pair, tb2_abort_pair         ta in the cycle in which an information or CRC bit is decided
                                      inside a pair of steps, so the attempt ends without that decision
tb2_abort_core0, tb2_abort_core1      ta in the middle of an attempt on core 0 or on core 1
tb2_abort_prep                        ta during a prep on two cores
tb_abort_last_record                  ABORT in the cycle of the occasion's last record is accepted and
                                      has no effect
tb_abort_not_running                  ABORT before any occasion, of a later occasion and of a finished
                                      one sets ABORT_IGNORED
tb_abort_start_cycle                  ABORT in the start cycle of its occasion, reached by holding the
                                      last beat back, is ignored
tb_abort_after_reset                  ABORT with its setup phase in the last reset cycle takes one wait
                                      state, and ABORT with its setup phase in the first cycle after
                                      reset none, PREADY high in the second cycle after reset in both,
                                      and both are ignored. ID read with its setup phase in reset
tb_alt_modes, tb2_alt_modes,          ta in a retry of an SC-flip occasion and in a selection cycle of
tb_alt_modes_stall,                   a list occasion, each followed by an occasion of the other mode
tb2_alt_modes_stall                   on the same cores and sets (see List mode)
tb_quiesce_abort                      ABORT during a retry, with QUIESCE written in the cycle the abort
                                      takes effect. IDLE must not rise before the aborted occasion has
                                      finished and its records have left the reorder buffer, and the next
                                      armed occasion waits for QUIESCE to clear
====================================  ==================================================================

Dual-core build
~~~~~~~~~~~~~~~

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb2_out_of_order                      N = 512 hypotheses that pass, each followed by a short N = 128 one
                                      on noise, the second occasion at T = 4. Records must be written out
                                      of hypothesis order, with attempts on both cores
tb2_retries                           generator occasions at 2 dB with T = 8 against the model and the
                                      Python decoder, with a retry on each core
tb2_dr_ring_full                      a ring of four records kept full by a slow reader with response
                                      latency of 20 to 600 cycles, found full and gone round twice
tb2_ring_error                        SLVERR and DECERR, one with the next burst outstanding, one in the
                                      cycle of a W1C of RING_ERROR, which must stay set with nothing
                                      issued, and one in the cycle a burst is issued. Every failed record
                                      is written again with the same data
tb2_reset_bursts                      reset with bursts outstanding and the responder reset with the
                                      block, later occasions decode, then RING_WR reads with their setup
                                      phases in the last reset cycle (one wait state) and in the first
                                      cycle after another reset (none)
tb2_reset_idle                        QUIESCE until STATUS.IDLE, with no burst outstanding and every
                                      record answered, then a reset of the block alone with the responder
                                      live
tb2_quiesce                           responses held under QUIESCE, with no IDLE while bursts are
                                      outstanding and no RECORD or OCC_DONE before RING_WR advances, then
                                      an armed occasion that waits for QUIESCE to clear
tb2_registers                         ID, BUILD, the record window unmapped, RING_WR read-only,
                                      RING_SIZE bounds, RING_BASE low bits, RING_RD refusals, ring writes
                                      refused while records are staged, outstanding or unread, and a ring
                                      moved once empty
tb2_random_1                          six random noise occasions, with attempts on both cores
tb2_random_retry                      generator occasions at 2 dB and noise occasions, with random T
tb2_random_axi_errors                 six random noise occasions with 5% of bursts answered SLVERR or DECERR,
                                      the reader clearing RING_ERROR
tb2_random_random_start               four random occasions with random T from a random initial state of
                                      ``ff_scf_ue2``
====================================  ==================================================================

Duplicate check
~~~~~~~~~~~~~~~

Each duplicate test runs in both builds, with the same seed and generator case.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb_dup_levels, tb2_dup_levels         one DCI at L = 16 found again at L = 8 on its first eight CCEs,
                                      exactly one DUPLICATE
tb_dup_disjoint, tb2_dup_disjoint     one payload and RNTI on adjacent CCE ranges at L = 8 and 16, both
                                      FOUND
tb_dup_other_rnti                     one payload at L = 8 and 16 from CCE 0 under two RNTIs, both FOUND
tb2_dup_other_rnti                    the same in ``ff_scf_ue2``
tb_dup_full, tb2_dup_full             19 DCIs found. After 16 entries a FOUND record that matches an
                                      entry is still a DUPLICATE, and the unmatched one after it passes
                                      unchecked
====================================  ==================================================================

Review cases
~~~~~~~~~~~~

These tests build the failing cases of the review of retries, aborts, the duplicate check and the
sinks. Each one runs against the model like every other test, and also checks the outcome that the
case is about directly. The cases with exact cycles are placed with the model's schedule. The
dual-core cases with two cores in step use occasions whose LLRs are all zero, so that the length of
every attempt follows from its code. The test searches the codes for lengths that make the preps and
attempts line up, and checks the alignment with the model before it runs.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb_rv_abort_cut                       T = 1, a failed first attempt with last cycle te, and DEADLINE
                                      that would cut retry 1 in te + 1, which is ta. The hypothesis gets
                                      exactly one record, ABORTED in ta, and no retry starts
tb_rv_abort_skip                      hypothesis 1 ready before te, and DEADLINE that would skip it in
                                      ta = te + 1. Hypothesis 0 keeps its verdict of te, hypothesis 1 is
                                      ABORTED in ta and never starts
tb2_rv_abort_cut                      the same cut on both cores in one ta, from two codes whose first
                                      attempts end in the same cycle
tb2_rv_ring_move                      a ring on a range that answers every burst DECERR. After the
                                      first failure RING_ERROR is cleared once and the failed record
                                      fails again. RING_BASE and RING_SIZE writes are refused while the
                                      other burst's response is awaited and accepted once it is in,
                                      with records staged. After the clear every record is issued once
                                      into the new ring, from slot RING_WR on, and read in order
tb2_rv_ring_take                      RING_BASE written in the cycle in which the writer takes a record,
                                      with RING_WR equal to RING_RD and nothing staged. The write is
                                      accepted, and the record's burst is issued from the next cycle at
                                      the new base. Written one cycle later, with the record staged, it
                                      is refused and the burst uses the old base
tb2_rv_ring_retire                    sixteen INVALID records through the ring. Every retire follows
                                      from the duplicate check free in the cycle after the writer's
                                      take, and from a staging entry freed by a response in cycle r
                                      taking the next record in r + 1, with the response cycles taken
                                      from the responder
tb_rv_fifo_take                       ten INVALID records, a valid hypothesis and another INVALID one,
                                      with no window read. Every retire follows from the first word
                                      written in the cycle after the take and the writer free again from
                                      the cycle after the eighth word, and the valid hypothesis is
                                      prepped in the first cycle with fewer than 8 records held
tb_rv_dup_wrap, tb2_rv_dup_wrap       one DCI found at L = 4 in occasion 7, then 255 occasions without
                                      hypotheses, and the same DCI at L = 8 over the same CCEs in the
                                      next occasion numbered 7. Both records are FOUND
tb_rv_rob_share                       the FIFO full and an occasion of eight INVALID records held in the
                                      reorder buffer when the next occasion starts. No prep starts until
                                      a read frees the FIFO, the first prep of the next occasion is in
                                      the cycle after the first retire, and every held record leaves
                                      first
tb2_rv_rob_wait                       hypothesis 0 makes nine failing attempts while 1 to 7 are written.
                                      At every prep start fewer than 8 records are held, counted from the
                                      monitor, and hypothesis 8 is prepped only after hypothesis 0 has
                                      retired
tb_rv_dup_full_match,                 sixteen FOUND records fill the table, then a DCI of the first one
tb2_rv_dup_full_match                 at another level over the same CCEs (DUPLICATE, not unchecked),
                                      an unmatched FOUND record and an L = 16 DCI (both unchecked), and
                                      that DCI again at L = 8 (FOUND unchecked, since the unchecked
                                      record was not entered)
tb2_rv_record_lanes                   both cores' verdicts, a skip at dispatch and the prep stage's
                                      INVALID record written in one cycle x. The monitor shows core 0's
                                      record in x and none of the others in x or later, and the
                                      completion cycles place all four writes in x
====================================  ==================================================================

Attempt timing
~~~~~~~~~~~~~~

These tests place attempts at the edges of the rules of Attempt timing and of Dispatch and deadline,
where a change of S or D moves a start, a stop or a deadline fit by one cycle. Each one draws noise
occasions of four hypotheses at T = 8 until the model's schedule shows its case, and then requires
the attempts that the monitor sees to start and stop in exactly the predicted cycles and on the
predicted core, on top of the cycle-by-cycle comparison of every test. Every test runs in both builds,
as ``tb_at_`` and ``tb2_at_``.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb_at_back_to_back                    a first attempt whose set became ready while its core was busy,
                                      and a retry right after its failed attempt, each starting in the
                                      cycle after the last cycle of the attempt before it on that core
tb_at_abort_start, _first_step,       ta in the start cycle t of a first attempt that waited for its
_stop, _last                          core, in t + S, in the cycle that decides its stop bit, and in
                                      its last cycle. In t the attempt does not start, and otherwise it
                                      ends in ta without a verdict. Its hypothesis gets one ABORTED
                                      record of cycle ta
tb_at_abort_retry_start,              the same for a retry that waited for an attempt of the other set
_first_step, _stop, _last
tb_at_skip_then_retry                 DEADLINE one cycle short for the first attempt that a core
                                      considers in cycle t, which is DEADLINE_SKIPPED in t, while its
                                      other set holds a retry ready by t, which starts in t + 1
tb_at_cut_then_retry                  the same with a retry that is cut (RETRIES_CUT) in t
tb_at_first_fits, _first_cut          DEADLINE equal to the start cycle plus L_full of a first attempt
                                      that starts right after another attempt, so it starts in exactly
                                      that cycle, and one less, so it is DEADLINE_SKIPPED in that cycle
tb_at_retry_fits, _retry_cut          the same for a retry, which is RETRIES_CUT one cycle short
tb_at_first_crc                       the code whose first CRC bit in bit order is a parity bit with the
                                      fewest step cycles up to it. A first attempt stops there, and so
                                      does a retry right after an attempt that stopped there, and every
                                      attempt that stops there lasts S + q + D cycles
====================================  ==================================================================

No attempt can stop at the first information or CRC bit in bit order, because the DCI interleaver
puts a payload bit first in every valid code. ``tb_at_first_crc`` checks this over every valid L and
A, and finds the earliest parity stop at L = 1 and A = 12, in step cycle 14. All 32 tests fail in a
copy of the model whose S or D is one more than the design's, through the scoreboard's comparison
and, with that comparison's error limit lifted, through their own checks too.

``tb_rv6_verdict_and_skip`` and ``tb_rv6_verdict_and_cut``, with ``tb2_rv6_`` in the dual-core
build, make a core write two records in one cycle w. The attempt that ends a hypothesis has its last
cycle in w - 1, and DEADLINE is one cycle short for the first attempt (skip) or the retry (cut) of
the core's other set, which the core considers in w. The tests draw noise occasions of six
hypotheses, short and long codes in turn, at a random T from 1 to 8, until the model's schedule
shows the case on one core. After the run the verdict record must have completion cycle w - 1 and
the skip or cut record w, the attempt must not start, and the monitor must show the verdict's write
in w. The tests fail in a copy of the model that writes the skip or cut one cycle late, and in a copy
of the test that raises DEADLINE by one before the run, so that the case does not arise.

Registers
~~~~~~~~~

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
regs_map_s1, _s2                      reset values, every bit of the working set, RETRIES and SIZE
                                      bounds, HYP_COUNT
regs_arm_s1                           refusals, an ABORT that names no occasion, QUIESCE, 64 invalid
                                      hypotheses, writes in the occasion start cycle
regs_w1c_s1                           W1C with events around the clearing write, irq_o timing, RECORD
                                      and OCC_DONE
regs_stream_s1                        TREADY each cycle, reset, stray beats, partial and overflow edges,
                                      held first beats
regs_window_s1                        empty window, invalid records, rereads, deadline 0, a deadline
                                      inside the first prep
regs_reset_s1, _s2                    reset during a stream, a full FIFO, a held beat, a window wait and a
                                      register write, then a read and a write with their setup phases in
                                      the last reset cycle, each with one wait state
regs_random_start_s1                  the register and record window checks from a random initial state
                                      of ``ff_scf_ue``
regs_wrap_s1                          260 arms and occasions with deadline 0, records read back exactly
====================================  ==================================================================

List mode
~~~~~~~~~

List mode is checked by the means that check SC-flip mode. The reference model holds the list attempt
of the interface specification, sections List mode and List attempt timing, and the late prep of list
occasions. In every cycle the scoreboard compares ``list_select`` with its bit index, and the live flag,
parent, bit, PM and failed flag of every slot, with the model, beside the attempt starts and stops, the
records and every other event of the comparison. Every list field must read zero outside list
occasions, so each SC-flip test also checks that the list engine stays quiet. For the CRC check of a
list record the scoreboard follows the parents of the selections back from the winner to the bits of
its path. The Python generator holds a fixed-point list decoder, written from the same sections apart
from the model, and a double-precision one with the same rules for the BLER sweep.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
model_selftest_s1, _s2                also list mode on the model: the list walk against a literal visit
                                      of the tree and hand-worked cases, an independent list decoder
                                      written in the test, ties, flagged stops, frozen list leaves and
                                      the scheduling rules of list occasions
model_stats_list                      on the model in list mode: L_full(list), the noise-only mean list
                                      attempt over L_full(list), the 64-hypothesis N = 512 occasion on
                                      one and two cores, and the largest attempt latency with the late
                                      prep, over 1,000 draws
py_model_trace_list_s1, _s2           the Python list decoder against the model, item by item: every
                                      selection with each slot's parent, bit, PM and flag, the stop
                                      bit and the outcome of every block
list_s1, _s2, _s3                     ``ff_list`` against the testbench's own reference of the decoding
                                      rule: every input style, live count and halt phase, PMs well into
                                      the upper half of their range, low LLRs so that candidates tie,
                                      flagged parents and failing children, frozen leaves, Rate-0
                                      penalties between leaves, the all-flagged stop and the last bit.
                                      Three attempts in four end with a run of up to 16 checks, with
                                      frozen leaves and Rate-0 penalties between them, at every live
                                      count, so that checks raise flags, stop by the bound and with
                                      every slot flagged, and pass with a winner that is not slot 0 or
                                      not the lowest unflagged slot, or that ties with a later slot.
                                      Directed cases run the three worked examples of List mode, every
                                      slot flagged at a check by the child of its own hard decision, a
                                      check on the bound and one above it, and a tie of the smallest
                                      PMs at the last check with the slots out of PM order
list_random_start                     the same from a random initial state of ``ff_list``
list_state_s1, _s2                    the list side of ``ff_crc`` and ``ff_psum`` against a reference
                                      that recomputes every path from its decided bits: the failure
                                      bits and the check mark of every split, the partial sums after
                                      every selection, and the RNTI index and payload of the winner,
                                      with slots kept in place at a check and the SC-flip inputs of
                                      ``ff_psum`` idle
list_state_random_start,              the same from a random initial state of ``ff_psum`` and of
list_state_random_start_crc           ``ff_crc``
list_chain_s1, _s2                    ``ff_list``, ``ff_crc`` and ``ff_psum`` chained as the core
                                      connects them, on payloads
                                      with their CRC sent through noise, leaf by leaf against the
                                      reference: every selection, the state of every path, passes,
                                      stops with every path flagged and failures at the last bit. One
                                      attempt in four is scrambled with an RNTI one to seven away from
                                      an enabled entry in its last three bits, and its payload must not
                                      pass
frozen_list_s1, _s2                   the preps of ``frozen_s1`` and ``_s2``, three in four in list
                                      mode, whose parameter word must carry the mode and the
                                      L_full(list) of the testbench's own walk
hyp_sched_list_late                   a prep held back by the late-prep rule and one taken exactly when
                                      the rule allows it, and the deadline fit of a list attempt with
                                      its L_full
hyp_sched_list_random_s1, _s2         random list occasions on one core against the testbench's model
hyp_sched_ue2_list_dual               two cores under the late-prep rule, with a tie between them
hyp_sched_ue2_list_random             random list occasions on two cores
sc_core_list                          the whole core with list cases of ``gen_sc_core.py``: every
                                      selection and its cycle, the verdict and payload against the
                                      Python list decoder, and aborts of a list attempt in its first
                                      step cycle, in its last cycle, in a second selection cycle and in
                                      any other cycle, each followed by an attempt of SC-flip mode on
                                      the other set and the list attempt again in full
sc_core_fixed_modes,                  the inputs of ``sc_core_fixed``, ``_rand2``, ``_rand3``, ``_t3``
sc_core_rand2_modes, _rand3_modes,    and ``sc_core_list``, every case decoded in both modes on one core
sc_core_t3_modes, _list_modes         without a reset, with every decision, selection and verdict
                                      against the model and the Python decoder of its mode. Each case
                                      runs on one set in one mode, then in the other and in the first
                                      again, SC-flip first for half of the cases and list first for the
                                      others. Only the parameter word is rewritten, in the cycle after
                                      the last attempt, and the next attempt starts in the cycle after
                                      that write. Pairs of cases then take turns on the two sets, each
                                      attempt starting in the cycle after the last one on the other set,
                                      which rewrote the idle set for its next mode in its own last
                                      cycle. Last, an SC-flip attempt of each case (retry 1 in the
                                      odd-numbered cases that have one) is aborted, its list attempt
                                      follows on the same set in the second cycle after ta, is aborted
                                      in turn, and every SC-flip attempt follows it in the same way. The
                                      monitor checks the start cycle of every attempt that directly
                                      follows another, and each kind of mode change must be seen.
                                      ``sc_core_rand2_modes``, ``_rand3_modes`` and ``_list_modes`` run
                                      in the release regression, and their single-mode tests stay in
                                      CI. A single-mode test decodes the same inputs with the same
                                      attempts in a fraction of the time, and it alone loads a set
                                      while the other decodes, aborts with a retry pending on the
                                      other set, aborts a prep and resets the core mid-attempt
====================================  ==================================================================

``make test`` also runs the list checks of ``test_lengths.py``. For every valid code they check that
the list length of every information or CRC bit as the stop bit follows the walk of the schedule mask,
that the walk is the same for every code of one N and K, so that L = 4 and 8 agree at N = 512, and
that L_full(list) is 325 at A = 12 and 955 at A = 140. On noise-only draws they check that the early
stop ends an attempt at the first split at which every unflagged path is above the bound, that it
changes no selection before that split, and that the double-precision decoder stops at the same bits
with the bound in its own units. A short list BLER run of ``bler.py`` follows, with its limits
widened as for SC-flip mode.

The top-level tests of list mode run in both builds, with the prefix ``tb_list_`` in ``ff_scf_ue`` and
``tb2_list_`` in ``ff_scf_ue2``. Since every prep start and attempt start is compared with the model
in its cycle, each of them also checks the late prep of list occasions. Their vector files are written
in list mode, so the ``model`` lines come from the Python list decoder and every record is compared
with them as well.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
tb_list_n512                          directed DCIs at 20 dB in list mode for L = 4, 8 and 16 and
                                      A = 12, 40, 64 and 140, each valid one must be found (in
                                      ``ff_scf_ue2`` on both cores)
tb_list_n128_n256                     the same for L = 1 and 2 and A = 12, 40, 85 and 140
tb_list_rep_saturation                L = 8 and 16 at 40 dB, with at least one channel LLR saturated by
                                      repetition
tb_list_random_1, _2                  random list occasions with stalls, a random reader and some
                                      deadlines on the edge, the first with generator DCIs at 2 dB, and
                                      in ``ff_scf_ue2`` the second with error and slow write responses
tb2_list_out_of_order                 ``ff_scf_ue2`` only: verdicts of the two cores out of hypothesis
                                      order in list mode
tb_list_noise                         noise-only occasions with every RNTI entry enabled, with at least
                                      one stop at a parity
tb_list_flagged_parity,               every kept path flagged before the last bit, by a parity of CRC
tb_list_flagged_mask                  bits 0 to 7 at a split or by empty RNTI masks at a check, so the
                                      attempt stops there
tb_list_rescue                        a DCI that SC-flip mode with T = 0 misses and list mode finds,
                                      from the generator's ``list_rescue`` case, decoded once in each
                                      mode
tb_list_two_rnti                      a DCI under entry 5 beside a payload one to three bits away whose
                                      CRC field under entry 2 is the same, with zero LLRs where the two
                                      codewords differ but one that leans toward the DCI, so that two
                                      unflagged paths under different RNTIs reach the last check and
                                      the DCI wins
tb_list_tie_end                       the same with every LLR zero where the codewords differ, so that
                                      the two unflagged paths end with equal smallest PMs and the lower
                                      slot wins
tb_list_ties                          low channel LLRs, so that many candidates meet with equal PMs
tb_list_dup_levels                    one DCI at L = 16 and 8 in list mode, exactly one DUPLICATE
tb_list_abort                         an abort in the middle of a list attempt, then an SC-flip
                                      occasion and a list occasion
tb_list_abort_select                  ta in the first and then in the second selection cycle of a split
                                      with eight live slots on core 0 and set 0, each followed by a list
                                      occasion and an SC-flip occasion on that core and set
tb_reset_list_attempt,                a reset of the block in a step cycle before a split from the middle
tb2_reset_list_attempt                of a list attempt with eight live slots on core 0 and set 0, then a
                                      list occasion and an SC-flip occasion on that core and set. The
                                      attempt must show the model's selections before the reset and no
                                      stop, and MODE must read its reset value
tb_reset_list_select,                 the same with the reset in the first and then in the second
tb2_reset_list_select                 selection cycle of the split, the second with a read of MODE in
                                      the first cycle after reset
tb_list_deadline_fits, _cut           DEADLINE equal to the start of a list attempt plus L_full(list),
                                      and one less, so it starts or is DEADLINE_SKIPPED
tb_list_from_flip, tb_list_to_flip    an occasion of one mode whose last attempt runs on core 0 and set
                                      0, then an occasion of the other mode, armed and loaded ahead,
                                      whose first attempt takes that core and set
tb_list_lengths                       clean DCIs at N = 512 for L = 4 and 8 with the same K, whose
                                      start and stop cycles must follow the model at both levels
tb_alt_modes, tb2_alt_modes           four generator occasions at -2 dB in SC-flip (T = 8), list,
                                      SC-flip and list mode on the same cores and sets, the first
                                      aborted in a retry and the second in a selection cycle of a split
                                      with eight live slots, each after a record of its occasion. Every
                                      occasion must give one record a hypothesis, the aborted ones
                                      exactly the records written by ta, the others a FOUND record, and
                                      the first attempt on each core and set after every mode change
                                      must follow the model
tb_alt_modes_stall,                   the same on another seed with ta in the first selection cycle,
tb2_alt_modes_stall                   stream stalls and a random reader, and in ``ff_scf_ue2`` slow
                                      AWREADY, WREADY and write responses
tb_list_neighbour,                    seven occasions with one RNTI entry X enabled, T = 0 and LIST_STOP
tb2_list_neighbour                    32, from the generator's ``list_neighbour`` case. The first
                                      candidate of each carries a DCI under X, the others DCIs under X
                                      xor d for d = 1 to 7 at L = 4, 8 and 16 and A = 40 and 64, and the
                                      last occasion a DCI under SI-RNTI 0xFFFF with P-RNTI 0xFFFE
                                      enabled. A coded 0 is sent as +8 and a 1 as -8, with Gaussian
                                      noise of standard deviation 8. Apart from the model, the test
                                      requires each DCI under the enabled entry FOUND with its entry and
                                      payload and every other record FAILED. On the design from before
                                      CRC bits 8 to 23 became checks, 37 and 36 of the 43 neighbours
                                      were FOUND, with the model and the generator in agreement
tb_measure_list                       the list figures below
====================================  ==================================================================

``tb_alt_modes`` and ``tb2_alt_modes`` were each run against two faults in a scratch copy of the
model, through ``ROOT`` as for the deliberate faults below, and both failed on both. In the first,
a list attempt decoded after an SC-flip attempt started slot 0 with the PM that the last list
attempt had left, which the scoreboard caught at the first selection of the first list occasion. In
the second, the model dispatched the first attempt of the second occasion one cycle late, which the
scoreboard caught at that attempt's start. ``tb_alt_modes`` was also run with the list abort written
one cycle late in a scratch copy of the test, which the model and the design agree on, and the test
failed on its own checks of ta, of the aborted attempt and of the selections shown before it. A
coverage build of the two tests alone under Verilator passed and hit the four points of
``cg_mode_abort`` and ``cg_mode_turns`` in each.

The property module of the deadline rule, ``ff_deadline_props``, also holds the late prep of list
occasions. ``a_list_prep_late`` requires that a list prep goes into a core whose other set is held
only when that set runs an attempt that started before the prep's first cycle and whose latest last
cycle is no later than the prep's last cycle, and ``a_left_match`` ties the count of ``ff_dispatch`` to
that attempt. They belong to the deadline task of ``make formal``, beside the cover point
``c_list_prep_late``, and every RTL test checks them through the bind.

``make gls`` runs ``gls_list_n512`` and ``gls2_list_n512``, the stimulus of ``tb_list_n512`` and
``tb2_list_n512``, on the synthesized netlists (see Gate-level runs).

The list mode has these figures. The occasion and latency figures are those of SC-flip mode at T = 0,
taken as the targets of list mode.

=========================================  ======================================  ==========================
Figure                                     Target                                  Run
=========================================  ======================================  ==========================
largest N = 512 list attempt latency,      1,200 cycles                            ``tb_measure_list``,
from input ready, K = 164, L = 8 and 16                                            ``tb2_measure_list``
64-hypothesis N = 512 list occasion,       78,000 cycles (``ff_scf_ue``), 40,000   the same
K = 164, start to last record written      (``ff_scf_ue2``)
fixed point against a double-precision     within 0.2 dB at 1% BLER, A = 40 and    ``make bler``
list decoder with the same rules           64 at L = 2 and 8
list mode against SC-flip mode at T = 8    1% BLER at a lower Es/N0 at each of     ``make bler``
                                           the four points
py3gpp's decoder given a list length of    reported beside the two above, no       ``make bler``
8, which decodes by plain SC               target
noise-only mean list attempt over          0.60, mean plus three standard errors   ``make noise-stats-list``,
L_full(list)                                                                       ``model_stats_list``
FOUND on noise-only input, eight RNTIs     at most 3 in 80,000 draws over the      ``make noise-stats-list``
enabled                                    four points
=========================================  ======================================  ==========================

Every list figure is taken with LIST_STOP at its reset value. ``make bler`` runs the list sweep after
the SC-flip one, and beside it the fixed-point list decoder with the early stop off, which gives the
cost of the stop. At L = 8 it also runs py3gpp's ``nrPolarDecode`` with a list length of 8 on the first
2,000 blocks of each point, followed by the full CRC check. py3gpp 0.6.0 takes the list length but
decodes by plain successive cancellation, so that figure is an SC curve and bounds no result. No list
decoder from outside the project is run, and the double-precision list model is the only peer of the
fixed-point list mode.
``make noise-stats-list`` decodes 20,000 draws a point (``NOISE_LIST_DRAWS``) with the Python list
decoder, as ``make noise-stats`` does for SC-flip mode. It fails when the mean list attempt over
L_full(list) plus three standard errors exceeds 0.60 at any point, on more than three FOUND over the
four points, and on a point with fewer draws than asked for. It then decodes the same draws with
LIST_STOP = 0xFFFF and judges the FOUND count alone against the same limit, because the attempts are
then longer than the length target allows. Either run fails when a worker process dies.

List early stop
~~~~~~~~~~~~~~~

The early stop of the interface specification, section List mode, is checked in every list test,
because the model applies it and the scoreboard compares every selection, stop bit and record. A list
test that does not name LIST_STOP runs at its reset value, and so do the list cases of
``sc_core_list``, which come from the Python list decoder. ``list_chain_s1`` and ``_s2`` run with the
early stop off, so that they keep reaching the last bit. A stop by the rule is told apart from the
all-flagged stop by the last selection that the monitor shows, in which some live slot is still
unflagged. The tests below aim at the rule itself.

====================================  ==================================================================
Test                                  What it checks
====================================  ==================================================================
list_s1, _s2, _s3                     also the early stop in ``ff_list``, with ``leaf_index_i`` and
                                      ``list_stop_i`` against the testbench's reference: PMs on the
                                      bound and one above it at a split, at a check and at the last
                                      split, a slot above the bound from the first split on with a
                                      frozen leaf before it that must not stop, a flagged candidate
                                      within the bound beside a clear one on it or just above it, the
                                      smallest bound, and the rule off at the largest index, where a
                                      16-bit bound would wrap
model_selftest_s1, _s2                also the early stop on the model: the bound met exactly and missed
                                      by one, a fail by the rule at the last split, no stop at a frozen
                                      list leaf or a Rate-0 node, LIST_STOP = 0xFFFF against the
                                      all-flagged rule alone, and lengths equal to L_list of the stop bit
py_model_trace_list_s1, _s2           the list trace also holds blocks of uniform noise, drawn as in
                                      ``make noise-stats-list``, which the rule stops. The test fails
                                      unless some block of the trace is stopped by the rule
tb_stop_first, tb2_stop_first         uniform noise that the early stop ends at the first split of its
                                      code, before any CRC bit, at the reset value
tb_stop_later, tb2_stop_later         uniform noise that the early stop ends at a split after the first
                                      and before the last, with an unflagged path over the bound
tb_stop_last, tb2_stop_last           a DCI that passes with the early stop off and that the rule at
                                      its reset value stops at the last check only, with an unflagged
                                      path over the bound. A codeword under an absent RNTI keeps the
                                      attempt within the bound until its mask empties at the last
                                      check, and the winner's excess comes from a frozen leaf after
                                      the last split, where no selection can drop it
tb_stop_check, tb2_stop_check         the DCI of ``tb_stop_last`` with the enabled entry two RNTI
                                      values away in place of one, so the path under the absent RNTI
                                      is flagged at CRC bit 22 and the rule stops the attempt at that
                                      check, before the last, with an unflagged path over the bound
tb_stop_flagged, tb2_stop_flagged     a DCI under an absent RNTI with an entry one bit away in the last
                                      CRC bit, where every live path is flagged at the last check, so
                                      the attempt fails there with no unflagged slot, at the reset
                                      value
tb_stop_edge, tb2_stop_edge           one DCI twice, first with LIST_STOP equal to the winner's PM less
                                      the last bit index, where it passes on the bound at the last
                                      check, then with one less, where the rule stops it at the last
                                      check with the winner's slot unflagged and one over the bound
tb_stop_off, tb2_stop_off             uniform noise with LIST_STOP = 0xFFFF, where at least one attempt
                                      must go on past a split at which the reset value would stop it
tb_winner_order, tb2_winner_order     two payloads with one CRC field under two enabled entries, where
                                      the frozen leaf after the last split charges the path ranked
                                      first there more than the other, so the attempt passes with a
                                      winner that is not the lowest unflagged slot
====================================  ==================================================================

The three worked examples of the interface specification, section List mode, run in ``ff_list`` as
directed cases of ``list_s1`` to ``_s3``, where the testbench's reference must give the slots of the
example and the unit must match the reference. The rules that they show are the rank with its tie
order, the flag of a failing child and its inheritance, the stop when no unflagged slot is within the
bound, and the check with its flag from the child of the hard decision. ``model_selftest_s1`` checks
these rules on the model, and each test fails unless it reaches tied selections, all-flagged stops
and PMs on the bound and one above it.

``regs_map_s1`` and ``_s2`` read the reset value of MODE with LIST_STOP. ``tb_spec_mode_values``, in
the release regression, writes every value of LIST_STOP once, with random bits 15:1 and bit 0 equal to
bit 0 of the value XOR its bit 8, so that each mode is written with half of the values, and checks that
bits 15:1 read zero whatever else is written.
``tb_spec_regs`` and ``tb2_spec_regs`` check the ID, the edges of LIST_STOP, each reserved bit
and the refused partial strobes in both builds, then run occasions with those values.
``tb_spec_to_list`` and ``tb_spec_to_flip``, with their ``tb2_`` twins, write MODE in the occasion start
cycle, in the next cycle and during attempts, and check that the running occasion keeps the mode it
took and the next one takes the new mode and LIST_STOP. ``tb_spec_list_records`` and
``tb2_spec_list_records`` decode list records field by field from the raw words at the boundary values
of hypothesis, aggregation level, RNTI entry, stop bit, CCE, duplicate table and deadline.
The ``tb_hunt_`` and ``tb2_hunt_`` tests run list occasions where several rules meet, in both builds
(scenario table in ``dv/tb/README.rst``). ``tb_hunt_codes`` covers the six code classes with every
RNTI entry, ``tb_hunt_stop_range`` LIST_STOP from 0 to 0xFFFF with the value at which the first split
stops, ``tb_hunt_mode_rob`` mode and LIST_STOP changes with the reorder buffer full, ``tb_hunt_abort_cut``
aborts and deadline cuts at the edges of preps, selections and verdicts, ``tb2_hunt_cores`` one core in
a long list attempt while the other finishes, is skipped or ends in the same cycle, and
``tb_hunt_collide`` payloads that share a CRC under two enabled RNTI entries. Each fails unless it
reaches the cases it names. The ``tb_reset_list_`` and ``tb2_reset_list_`` tests reset the block
during a list attempt (see the table above).

``model_stats_list`` is the regression of the
noise-only target. It runs in ``make test`` at the reset value on 1,000 draws a point and fails when
the mean list attempt over L_full(list) plus three standard errors exceeds 0.60 at any of the four
points, or when more than three of its 4,000 noise-only attempts end FOUND. ``make noise-stats-list``
measures the same figure on 20,000 draws a point with the Python decoder and runs in CI. Its figures
are in the design description, section List early stop.

Measured targets
~~~~~~~~~~~~~~~~

The latency of an attempt counts the cycles from its input being ready to its last cycle, both
included. The input of a first attempt is ready in the cycle after the last cycle of its prep, and
that of a retry in the cycle after the last cycle of the attempt before it. The testbench takes both
ends from the monitor, and the figure is the largest latency over every N = 512 attempt of the test,
retries included. Each measurement test prints its figures on lines starting with ``measured:`` and
fails when one misses its target.

=====================================  ================  ===========================================
Figure                                 Target            Tests
=====================================  ================  ===========================================
largest N = 512 attempt latency,       1,200 cycles      ``tb_measure``, ``tb2_measure``
T = 0
largest N = 512 attempt latency,       1,200 cycles      ``tb_measure_retry``, ``tb2_measure_retry``,
T = 8, every attempt failing                             ``tb_measure_retry_one_rnti``
64-hypothesis N = 512 occasion at      78,000 cycles     ``tb_measure``
T = 0, K = 164, start to last record
written, ``ff_scf_ue``
the same, ``ff_scf_ue2``               40,000 cycles     ``tb2_measure``
noise-only mean attempt length over    0.60              ``model_stats``, ``make noise-stats``
L_full, T = 0
=====================================  ================  ===========================================

``tb_measure`` and ``tb2_measure`` decode clean codewords at L = 8 for A = 12 to 140 in steps of 8,
then one occasion of 64 hypotheses at T = 0 and A = 140. ``tb_measure_retry`` and
``tb2_measure_retry`` run the generator's ``rnti_absent`` case, eight hypotheses at L = 8 and A = 140
whose DCIs are sent under RNTIs outside the table, so every attempt fails. Both input sets stay busy
and the next hypothesis is prepped during each first attempt, so a retry can wait for a whole attempt
of the other set, and the test fails when an attempt passes or when no such prep occurs.
``tb_measure_retry_one_rnti`` builds a similar occasion from a clean codeword and a single table entry
one RNTI bit away, in the bit of the CRC bit decided last. The BLER targets are measured on the
Python decoder by ``make bler``.

Limits of the checks
~~~~~~~~~~~~~~~~~~~~

Some checks are weaker than their names. The vector of ``tb_flip_last_fits`` and
``tb_flip_last_cut`` is not found by noise. The generator edits the LLRs of a clean codeword until
the last decision is among the eight least reliable and counts the DCI as sent under the RNTI whose
codeword differs from the first attempt's decisions in that bit only. The succeeding CRC-bit flips
that noise gives, in the generator's ``crc_flip`` case and in the search, are on CRC bits 8 to 23.
Those on CRC bits 0 to 7 (``tb_flip_parity`` and its variants) come from edited LLRs too, in which
only the positions that the flipped bit changes are weak or wrong. After a reset the top-level tests
check only the occasions that begin later, since the others lose their records. ``tb_regs`` predicts
no record of a hypothesis that reaches an attempt, and it runs ``ff_scf_ue`` only.

The memory responder checks that no burst is issued against the ring writer's rules, but not that a
burst is issued as soon as they allow, and it takes a RING_WR read that lags the OKAY responses by a
cycle. Both are checked exactly in the ``ring_wr`` tests and by the proof of ``ff_ring_wr``. The
retire cycle is predicted from the ports in every top-level test, but the sink class of
``ff_scf_ue2`` takes the issue and response cycles of the bursts as given, so the prediction of the
retire rests on the responder's check of each issue. The model does not predict the cycle in which a
burst is issued or its W beats.

Every top-level abort test aborts noise occasions, so no passing verdict meets an abort there.
``hyp_sched_abort`` covers that case in the unit test of the scheduler. A test that draws its own T
(``+RANDOM_T``) drops the generator's outcome of its vector occasions and compares them with the
reference model alone. The measurement tests use L = 8 only, and ``model_stats`` measures the same
latency on the model for a mix of L = 4, 8 and 16. ``model_stats`` compares its 4,000-draw mean with
0.60 without a margin for its spread, which is about 0.002, so only ``make noise-stats`` bounds the
mean.

Running
-------

============================  ==========================================================================
Target                        What it does
============================  ==========================================================================
``make lint``                 Verilator ``-Wall`` with ``lint/verilator.vlt`` and slang ``-Werror`` on
                              ``ff_scf_ue`` and ``ff_scf_ue2``
``make test``                 the register header check, the generator's self-checks and short BLER
                              run, then every test of ``TEST_LIST`` (``dv/tests.list``)
``make elab``                 synthesis lint of both builds, which fails on a latch, a combinational
                              loop, an undriven or multiply driven net, or any warning
``make synth``                synthesis and timing of ``ff_scf_ue``, ``ff_scf_ue2`` and ``ff_sc_core`` at
                              the ASAP7 slow corner and 480 MHz
``make gls``                  the tests of ``dv/tb/tests_gate.list`` on the netlists of ``make synth``
                              (see Gate-level runs)
``make formal``               the SymbiYosys proofs, each task a run of its own on ``FORMAL_JOBS``
                              jobs (one per core by default), longest first (see Formal proofs)
``make coverage``             the same tests under Verilator, then the line and branch coverage gate
                              (see Coverage)
``make release-regression``   the tests of ``dv/release.list``, which run for a release and not in CI
``make mutants``              the mutants of ``UNITS`` from ``dv/mutants.tsv`` against their catching tests
``make mutant-proofs``        the equivalence proofs of the surviving mutants and the port-rule proofs,
                              each pass recorded in ``dv/proof_record.tsv`` (see Proof record)
``make proof-record-check``   every recorded pass of ``make mutant-proofs`` against the files that the
                              proof reads now (see Proof record)
``make bler``                 the full BLER sweep of the fixed-point against the double-precision decoder
``make noise-stats``          the noise-only mean attempt length at the four points with the Python
                              decoder, against 0.60 with a margin of three standard errors
``make noise-stats-list``     the same for list mode at the reset value of LIST_STOP, which also fails
                              on the FOUND count, then the FOUND count alone with the early stop off
                              (see List mode)
``make format-check``         the Verible format check of the RTL and the testbenches
============================  ==========================================================================

``make test TEST_LIST=dv/tb/tests_ue2.list TEST_FILTER=tb2_smoke`` runs one top-level test. A test
passes when the simulator exits with 0 and prints ``TEST PASSED``, and a time-out fails it. A test
marked ``xfail`` is reported as an expected failure. Test folders are under ``build/test``. The first
``make test`` builds ``build/venv`` with py3gpp and NumPy for the generators.

``.ci/run`` installs the packages that the flow needs and checks that the open tools are present.
Every stage takes its jobs from ``nproc``, one a core, so that no stage shares a core with another
job and a time limit is never reached because of the machine's load. It first runs ``make formal``
alone on every core, because each task's limit is wall time from its own start. It then runs the test
command ``make check`` into ``build/ci.log``, which runs ``make lint`` and ``make elab`` side by side
and then ``make test``. Then come ``make coverage``, ``make noise-stats``, ``make noise-stats-list``,
``make mutants`` for every unit of ``MUTANT_UNITS`` and ``make proof-record-check`` (see Proof
record). Each stage prints its wall time, and the run ends with its total. The run fails when any
target fails or when the log holds no test summary line. ``make synth``, ``make gls``, ``make pnr``,
``make lec``, ``make bler``, ``make format-check``, ``make mutant-proofs``, ``make coverage-full`` and
``make release-regression`` are not run in CI; a release runs them.

A test's limit (``TEST_TIMEOUT``, 900 seconds by default) is CPU time of its simulation, with ten
times as much wall time behind it, and the reason of a failed test says which of the two ran out.

The register header and Python checks of ``make test`` hold one of the ``JOBS`` slots, in which the
BLER run also keeps its pool, and the tests take that slot over when the checks end. With a single
slot the checks run after the tests. The Python scripts start one worker process for each core that
they may use, or ``PY_JOBS`` (``JOBS`` by default) when that is fewer, and every process runs NumPy on
one BLAS thread.

``make test`` runs the register header and Python checks beside the tests, which start longest first
by the seconds of the last run in the test folder, and ``make coverage`` takes the same order from
that run, from which it also copies each test's generated inputs. The options of the coverage models
are given under Coverage. The simulator ends a run at its tenth error, so that a hung attempt whose
assertions fire in every cycle fails in seconds. ``make mutants`` runs no more simulations at once
than the cores that it may use, however large ``JOBS`` is. The baselines of the catching tests start
first, longest first, and the rows of a test start as soon as its baseline has passed, those of the
longest tests first. Each mutant run may use four times the seconds of its baseline in CPU time, at
least 180 seconds and at most ``TEST_TIMEOUT``.

Coverage
--------

``make coverage`` builds the testbenches with Verilator, with line, branch and user coverage and
with assertions on, and runs the tests of ``make test`` on the same seeds, apart from those listed in
``dv/coverage_omit.txt``. Every
variable starts from a random value drawn from the test's seed. Expression coverage is not collected,
because Verilator 5.052 evaluates its probes after an early return of a function and so dereferences
handles that the return guards. ``scripts/coverage_summary.sh`` then merges the data of all tests and
prints the line and branch points of every file of ``rtl/`` and their totals. A point is one place in
the source, and it counts as hit when any instance in any test reaches it. The testbench's
covergroups and cover properties are the cover points of the test plan (see Cover points). The
merged data, the sources annotated with their points and ``summary.txt`` are written to
``build/coverage``.

``dv/coverage_omit.txt`` is written by ``scripts/coverage_pick.py`` (``make coverage-pick``) from a
run of every test (``make coverage-full``). The script keeps every test that the cover point list
names, then adds the test with the most points not yet hit per CPU second until the kept tests hit
every line and branch point of ``rtl/`` and every cover point that the whole run hits, and lists the
others. The figures of ``make coverage`` can therefore never be higher than those of
``make coverage-full``, and they are equal on the RTL that the list was chosen on. A test that is new
since the last choice runs under coverage until the next one. A name in the list that the test list
lacks fails the target. On the release 1.1 RTL, 80 of the 337 tests stay, with 1,635 of the 6,132
CPU seconds of the coverage runs, and ``make coverage`` gave the same line and branch figures for every
file of ``rtl/`` and hit the same 128 cover points as ``make coverage-full``.
``make coverage-full`` runs in the release regression.

One model is built for each pair of file list and top among the tests, before the first test starts,
and every test of that pair runs on it. The models are built side by side, ``JOBS`` at a time, each
with an equal share of the ``JOBS`` as build jobs and at least one. Note that with one build job Verilator compiles all the
per-cycle code of a model in one compiler run. The per-cycle code and the Verilator runtime of the
core unit and register testbenches are compiled at ``-O1``, and everything else at ``-O0``. At
``-O1`` ``sc_core_fixed_modes`` and ``sc_core_t3_modes`` ran three times as fast with the same
coverage data, and so did ``regs_map_s1``. The top-level testbenches stay at ``-O0`` because their
main initial block becomes one coroutine of about 360,000 lines of C++. At ``-O1`` the compiler spent
more than 23 CPU minutes and 2.5 GB on the per-cycle code of the ``ff_scf_ue`` model, which holds that
coroutine, before the build was stopped, against 292 CPU seconds for the whole model at ``-O0``.

Toggle coverage is not collected, because the gate does not read it. It made up most of the points of
every model (91,758 toggle points against 5,744 line and branch points in the data of ``tb_smoke``).
Without it the two macro wrappers and the two build tops carry no point at all, so they are excluded
as whole files.

These options were compared with those of the previous release, which collected toggle coverage and
compiled only the core unit testbench at ``-O1``, on one test of each of five testbenches. Both sets
used the build and run commands of ``make coverage`` with one build job on two cores. For every test
the line and branch points of ``rtl/`` in ``coverage.dat``, with their counts in every instance, and
the counts of the cover points were identical. ``regs_map_s1`` was also compared with its model at
``-O0``, with the same result.

=================  ================  ======================  ======================
Test               Testbench         Build CPU s, previous   Run CPU s, previous
                                     and now                 and now
=================  ================  ======================  ======================
``tb_smoke``       ue top            325 and 292             4.2 and 1.6
``tb2_smoke``      ue2 top           461 and 492             7.1 and 3.2
``regs_map_s1``    ``tb_regs``       146 and 261             12.3 and 2.7
``sc_core_fixed``  ``tb_sc_core``    172 and 165             34.8 and 34.1
``ring_wr_basic``  ``tb_ring_wr``    25 and 21               0.07 and 0.02
=================  ================  ======================  ======================

The gate is 90% of the line points and, separately, 90% of the branch points of ``rtl/``, both counted
after the exclusions. The figures are always printed, and the target then fails if any of the following
holds:

- a testbench does not build, or a test fails, times out or prints no pass line (a test marked
  ``xfail`` may fail);
- a test passes but leaves no ``coverage.dat``;
- a file of ``rtl/`` has no coverage data of any kind and no exclusion;
- an exclusion has no reason, names a file outside ``rtl/``, or gives a line range that holds no point;
- either total is under the gate;
- a cover point of the test plan fails its check (see Cover points).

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
``ff_core_pkg.sv``     whole file    offset and index functions evaluated at elaboration only
``ff_ram_256x32.sv``   whole file    a macro wrapper of one instance and its assertions
``ff_ram_2048x39.sv``  whole file    the same
``ff_scf_ue.sv``       whole file    a build top of one instance and one assignment
``ff_scf_ue2.sv``      whole file    the same
``ff_list_ctrl.sv``    251           first step of a list attempt into the root's right child,
                                     which needs a Rate-0 left child of the root, and no code
                                     of the specification has one
``ff_sc_ctrl.sv``      270           the same first step of an SC-flip attempt
=====================  ============  =========================================================

Verilator 5.052 never counts the taken branch of an ``if`` whose body returns from a function, so
such branches read as missed although the tests take them. They are kept in the figures. In the run
below these were four branches of the Rate-0 penalty function, then in the list datapath and now in
``ff_sc_dp.sv``, and two of ``ff_list_ctrl.sv``.

The figures below come from the ``make coverage TEST_TIMEOUT=3000 JOBS=8`` of the ``.ci/run`` of the
release, on the RTL with one datapath per core and the list mode included, on eight cores beside
the layout runs.

===============================  ============================================================
Figure                           Result
===============================  ============================================================
tests                            345 passed, 0 failed, with no expected failure
line points of ``rtl/``          97.5% (776 of 796)
branch points of ``rtl/``        98.1% (877 of 894)
excluded points                  4 branch points, the two arms of the first-step select in
                                 ``ff_list_ctrl.sv`` and in ``ff_sc_ctrl.sv``
cover points                     128 of 128 hit, 7 excluded, 135 in the plan
===============================  ============================================================

An exclusion takes every point of its line, so the two exclusions also remove the else arm of each
select, which the tests hit. Without them the branch figure is 97.9% (879 of 898).

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the covergroups and cover properties of ``ff_tb_cover``, which
``ff_scf_ue_tb`` places beside its scoreboard in both builds. They sample what the testbench sees: the
ports, the records read from the sink, the model's events of each cycle and the scoreboard's intake
and abort bookkeeping. The model's events are read at the falling clock edge, after the scoreboard has
stepped the model for the cycle and compared it with ``dut.mon``, so an event that the design did not
show fails the test before it can count. The list-mode groups and ``cg_mode`` read the design itself:
the candidates and ranks of ``ff_list`` in the commit cycle of each selection, the slots that the
observation port shows with the selection, the verdict in the attempt's last cycle, and the start
request of ``ff_sc_core``, all at the falling edge of each core. The role of each list leaf (payload,
parity, check or frozen) comes from the model's code parameters, and the winner is found from the
slots shown, as the unflagged slot with the smallest PM. The gate-level testbench has none of these signals, so these groups are
not sampled there.

=================================  ==================================================================
Group                              Sampled from
=================================  ==================================================================
``cg_record``                      every record read from the FIFO or the ring, after the scoreboard
                                   has compared it with the model: status (kept apart per build),
                                   attempts, and the outcome of the duplicate check
``cg_prep``                        every prep start, with L, N and the rate matching of its
                                   hypothesis from the model
``cg_stop``                        every SC-flip attempt that ends with a verdict, by the model's role
                                   of its stop bit: a parity of CRC bits 0 to 7, an empty RNTI mask
                                   before the last bit, a pass, or a fail at the last information or
                                   CRC bit
``cg_flip``                        every retry start, by the role of the bit that it inverts, and
                                   every retry that passes
``cg_deadline``                    DEADLINE_SKIPPED written by the prep stage or at dispatch, and
                                   RETRIES_CUT
``cg_sets``                        every attempt start at which the other input set of the core held
                                   a ready attempt too, split by whether both became ready in the
                                   same cycle
``cg_abort``                       what the model shows under way in ta, and every ABORT write that
                                   the model ignores or that takes no effect
``cg_stream``                      the stream error events of the scoreboard's intake model
``cg_bank``                        a first beat held while the running occasion owns the bank that
                                   the beat waits for
``cg_ring``                        ``ff_scf_ue2`` only: the reader finding the ring full or going
                                   round it, and, at the responder, an error response in the cycle of
                                   a W1C of RING_ERROR and a burst issued in the cycle of an error
                                   response
``cg_cores``                       ``ff_scf_ue2`` only: records of both cores written in one cycle
``cg_timing``                      every attempt start in the cycle after an attempt end, a skip or
                                   a cut at dispatch on its core, every start, skip or cut at
                                   dispatch in a cycle that plus L_full is DEADLINE or one past it,
                                   and in ta an attempt in its first step cycle or in the cycle of its
                                   stop bit, or a free core with a ready set
``cg_list_select``                 every selection shown by a core's list engine, by its live count
``cg_list_flag``                   every slot shown flagged whose parent slot was unflagged, by the
                                   leaf: a split on a parity of CRC bits 0 to 7, or a check that
                                   emptied the RNTI mask
``cg_list_stop``                   every list attempt that ends with a verdict, by its last
                                   selection: every live slot flagged at a parity, at a check before
                                   the last or at the last check, a failed stop with an unflagged
                                   slot left, at the attempt's first split, at a later split, at a
                                   check before the last or at the last check, and a pass, also one
                                   whose winner's PM equals the bound of the last check
``cg_list_check``                  every check shown, and every pass whose winner is not slot 0 or is
                                   not the lowest unflagged slot
``cg_list_tie``                    every pair of live candidates of different parents with equal
                                   PM in the commit cycle of a split, so that the metric compare
                                   found them equal and the candidate index ordered them, with one
                                   kept and one dropped (``at_selection``) or both kept
                                   (``at_placement``), and every pass with another unflagged slot of
                                   the winner's PM
``cg_mode``                        every attempt start on a core whose previous start was on the same
                                   set and of the other mode, from SC-flip to list or back
``cg_mode_abort``                  every attempt start of the other mode on a set whose last attempt
                                   an abort ended, from SC-flip to list or back
``cg_mode_turns``                  every attempt start of the other mode on a set that has changed
                                   mode before since reset, so that its modes went SC-flip, list,
                                   SC-flip or list, SC-flip, list
``cg_list_reset``                  every reset of the block that falls in a list attempt of the
                                   model after its first split and before its last cycle, in a step
                                   cycle or in either selection cycle of a list leaf, from the
                                   model's state at the falling edge before the reset
``c_fifo_full_stopped``            ``ff_scf_ue`` only: a STATUS read at the APB port that shows 32
                                   records after the reader has stopped
``c_ring_slverr``,                 ``ff_scf_ue2`` only: SLVERR and DECERR write responses at the AXI4
``c_ring_decerr``                  port
=================================  ==================================================================

``dv/cover_points.txt`` lists every point by the name that the coverage data gives it, with the case
that it shows and the test that must hit it, or ``excluded:`` and the reason. The table below is that
file. After the line and branch figures, ``make coverage`` runs ``scripts/cover_points.sh`` on the
same file. It adds up the hits of each point over the merged data of all tests and prints them with
the number of tests that hit it. The counts are read from ``coverage.dat``, because Verilator's
``get_coverage()`` returns 0. The target fails if any of the following holds:

- a point of the list has no entry in the merged data, as when its build did not run;
- a point that is not excluded has no hit, or no hit in the test named for it;
- an excluded point is hit;
- the testbench has a cover point that the list does not name, or a line of the list does not parse.

Three points are excluded because the code parameters of the specification never produce them: with
E = 108 L, N = 128 and N = 256 are only reached with E below N, and N = 512 with E below N only at
L = 4, where every K punctures. Four points of ``cg_list_select`` are excluded because the rules of
list mode never produce them: the live count starts at 1 and a split makes it min(8, 2n), so a
selection has 1, 2, 4 or 8 live slots. A live count of 1 is seen only at a list leaf in the frozen
set before the first split, which some N = 512 codes have. An excluded point that is hit fails the
gate, so a test that reaches one of these cases is caught rather than counted.

In the release 1.1 run of ``make coverage`` (see Coverage) each of the 128 points that are not
excluded was hit, by the test named for it and in most cases by several, and none of the 7 excluded
points was hit. The named test is one that hit the point in that run. Some points are hit by one
directed test alone, such as the abort phases, ``c_fifo_full_stopped`` and the responder's points of
``cg_ring``, so a change to that test's stimulus can fail the gate. In list mode the pass on the bound
is hit only by ``tb_stop_edge`` and its ``tb2_`` form, which also stop at the last check with an
unflagged slot, as do ``tb_stop_last`` and its ``tb2_`` form. The tie at the end is hit only by
``tb_list_tie_end``, ``tb_hunt_collide`` and ``tb2_list_tie_end``.
The early stop at a check before the last is hit only by ``tb_stop_check`` and its ``tb2_`` form,
and the winner that is not the lowest unflagged slot only by ``tb_winner_order`` and its ``tb2_``
form. No other test hits either point, and a coverage run of these four tests alone hits both. The two points of ``cg_list_reset`` are hit by the list-mode reset tests.

.. csv-table:: Cover points of the test plan
   :file: ../dv/cover_points.txt
   :delim: |
   :header-rows: 1
   :widths: 40 40 20

Mutants
-------

Thirty one-line faults were drawn once across the units, half of them in control logic. Eight left the
table when their lines were rewritten (``m004``, ``m005``, ``m009``, ``m010``, ``m012``, ``m019``, ``m022``
and ``m039``), and a second draw added ten.

List mode added 2,678 lines to the RTL files of ``rtl/`` since release 1.0 (2,690 with the file lists),
which at one row for every 150 lines calls for 18 rows. A third draw added 18 rows (``m041`` to
``m058``), nine of them in control logic. It took its lines from the list engine (``ff_scl``,
``ff_list_ctrl``, ``ff_list_dp``, ``ff_list``, ``ff_list_crc`` and ``ff_list_sums``) and from the lines
that list mode added or changed in ``ff_sc_core``, ``ff_csr``, ``ff_hyp_sched``, ``ff_dispatch`` and
``ff_frozen_len``::

   scripts/mutants.py draw --count 18 --since <release 1.0 commit> --prefer list \
     --files "ff_scl ff_list_ctrl ff_list_dp ff_list ff_list_crc ff_list_sums ff_sc_core ff_csr ff_hyp_sched ff_dispatch ff_frozen_len"

``m042`` left the table when ``list_stop`` of ``ff_scl`` was renamed ``list_done``, which changed its
line. A fourth draw over the same files with ``--count 2`` added ``m059`` in control logic and ``m060``
in the datapath, so list mode had 19 rows, nine of them in control logic. The script sorts a line by
the words it holds, so the two payload lines of ``m043`` and ``m048`` counted as control. With ``--prefer list`` the
catching test is one with ``list`` in its name wherever such a test compiles the file. The rows of the
list engine were drawn in the unit ``ff_scl`` and the others in ``ff_sc_core`` and ``ff_hyp_sched``.

The merge of the two decoders of the core into one datapath (``ff_sc_dp``), one partial-sum store
(``ff_psum``) and one CRC store (``ff_crc``) moved the lines of ``ff_list_dp``, ``ff_list_sums`` and
``ff_list_crc`` into those files and shifted lines in ``ff_sc_dp``, ``ff_psum`` and ``ff_sc_core``. Each
row whose line moved names the file and unit that now hold it. ``m048`` and ``m058`` left the table,
because the merge removed their lines from ``ff_sc_core`` and ``ff_scl``. List mode now has 17 rows,
eight of them in control logic, in the units ``ff_scl``, ``ff_sc_core``, ``ff_psum``, ``ff_crc`` and
``ff_hyp_sched``. Every one of these units is in ``MUTANT_UNITS``, so CI runs their rows.

``dv/mutants.tsv`` holds 60 rows, each with the test that must catch it. ``make mutants`` applies each
row to a copy of the RTL, compiles the copy alone and then runs the catching test on it. Each catching
test must first pass on the unchanged design. A copy that does not compile, a time-out of CPU or wall
time and a catching test that fails on the design all fail the run and never count as kills. A test
that stops on its own cycle watchdog does kill.

A catching test runs once on the unchanged design, however many rows name it, and its vector
generator runs once before that baseline. The baseline and every mutant run of the test read copies
of the generated files. A passing run of the test by ``make test`` in the same ``BUILD`` folder stands
for the baseline, and the log names that run, when it ran the same command on the same vectors byte
for byte and nothing under ``rtl/`` or ``dv/``, in its expanded file list, the simulator or the test
runner has changed since it started. In CI ``make test`` runs first, so no baseline runs again there.

The simulator's compile cache keys on the path of the file list. A baseline that does run expands its
list where ``make test`` does and compiles into the shared cache (``build/sim-cache``), so it reuses
the image of ``make test``. Every copy compiles into a cache in its own folder, which is deleted when
its runs end, because each copy would otherwise leave an image in the shared cache (284 MB for the
core unit testbench). ``MUTANT_ROWS`` keeps a run to the named rows, for example
``make mutants BUILD=build JOBS=2 MUTANT_ROWS="m041 m043"``. ``make mutants-draw`` adds the rows of a
further draw and never changes the existing ones. Both targets and ``make mutant-proofs`` keep their
copies, runs and proofs in ``mutants`` under the ``BUILD`` folder (``build/mutants`` by default), which
the Makefile passes to the scripts as ``MUTANT_WORK``.

In the last run every row was run on one core of a shared machine (``taskset -c 2 make mutants
JOBS=1``). With the catching tests already run in ``build/test`` as ``make test`` runs them, every
baseline was taken from there, and the run took 5 minutes 17 seconds and 5 minutes 11 seconds of CPU
time. Without them it took 9 minutes 15 seconds and 6 minutes of CPU time. Of the 60 rows, 50 are
killed, eight are proved equal and two are waived.

On the RTL with the merged datapath, the 13 rows whose lines moved (``m007``, ``m017``, ``m025``,
``m029``, ``m041``, ``m043``, ``m045``, ``m049``, ``m050``, ``m051``, ``m053``, ``m054`` and ``m057``)
were run again with ``make mutants JOBS=4`` and those rows in ``MUTANT_ROWS``. The run took 58 seconds
at a load average near 24. The four catching tests passed on the design first. Nine rows were killed,
each with exit code 1, and ``m025``, ``m029``, ``m049`` and ``m053`` survived as they did before the
merge, so no catching test changed. The other 36 rows were not run again on that RTL.

=========  ================  ============================  ==========================  ============
Row        Unit and kind     Line                          Catching test               Outcome
=========  ================  ============================  ==========================  ============
``m041``   ff_sc_core,       ``ff_sc_dp.sv`` 191           ``sc_core_list``            killed
           control
``m043``   ff_crc, control   ``ff_crc.sv`` 348             ``list_state_s1``           killed
``m044``   ff_hyp_sched,     ``ff_hyp_sched.sv`` 252       ``hyp_sched_list_late``     killed
           control
``m045``   ff_sc_core,       ``ff_sc_dp.sv`` 585           ``sc_core_list``            killed
           control
``m046``   ff_scl, control   ``ff_list_ctrl.sv`` 257       ``sc_core_list``            proved equal
``m047``   ff_scl, control   ``ff_list.sv`` 176            ``list_s1``                 killed
``m049``   ff_psum, control  ``ff_psum.sv`` 54             ``list_state_s1``           proved equal
``m050``   ff_sc_core,       ``ff_sc_dp.sv`` 150           ``sc_core_list``            killed
           datapath
``m051``   ff_sc_core,       ``ff_sc_dp.sv`` 91            ``sc_core_list``            killed
           datapath
``m052``   ff_scl, datapath  ``ff_list_ctrl.sv`` 333       ``sc_core_list``            proved equal
``m053``   ff_crc, datapath  ``ff_crc.sv`` 250             ``list_state_s1``           proved equal
``m054``   ff_sc_core,       ``ff_sc_dp.sv`` 105           ``sc_core_list``            killed
           datapath
``m055``   ff_scl, datapath  ``ff_list_ctrl.sv`` 64        ``tb_list_flagged_parity``  killed
``m056``   ff_scl, datapath  ``ff_list_ctrl.sv`` 313       ``sc_core_list``            killed
``m057``   ff_psum,          ``ff_psum.sv`` 122            ``list_state_s1``           killed
           datapath
``m059``   ff_sc_core,       ``ff_sc_core.sv`` 101         ``sc_core_list``            killed
           control
``m060``   ff_scl, datapath  ``ff_list_ctrl.sv`` 204       ``sc_core_list``            killed
=========  ================  ============================  ==========================  ============

Every kill of a list row ends with the simulator's exit code 1, from a failed assertion of the design
or an error of the testbench's scoreboard. ``m055`` breaks the Rate-0 flags of the list walk. Its row
names ``tb_list_flagged_parity``, whose scoreboard ends the run, in place of the drawn
``sc_core_list``. A run of ``sc_core_list`` by hand on a copy of ``m055`` also ended with exit code 1,
after 89 seconds, within the 164 seconds that ``make mutants`` gives that test. Of the 32 older rows, 29 are killed, ``m038`` by the directed test
``hyp_sched_first_invalid``.

The shared datapath added 1,423 lines to the RTL files and removed 1,561, against the RTL with a
datapath per mode, which at one row for every 150 added lines calls for ten rows. A fifth draw added
``m061`` to ``m070``, five of them in control logic, from the lines added or changed in the shared and
list units::

   scripts/mutants.py draw --count 10 --since <commit before the merge> \
     --files "ff_crc ff_psum ff_sc_core ff_sc_dp ff_sc_root ff_scl ff_list ff_list_ctrl ff_hyp_sched ff_csr"

The draw was made without ``--prefer list``, so every row first named an SC-flip test, and
``make mutants JOBS=3`` with those rows killed four of them. The six that survived sit on lines that
only list mode uses: the list branch of the core's step select, the Rate-0 penalty, the forwarding of
the narrow list reads and the child-fail rule of the CRC slots. Their rows now name ``sc_core_list``
or ``list_state_s1``, and a second run killed ``m061``, ``m066`` and ``m069``. ``m062``, ``m067`` and
``m068`` survive both tests, and ``make mutant-proofs`` proves them equal (below).

``m042`` was drawn in the third draw and dropped before the table was committed, when ``list_stop`` of
``ff_scl`` was renamed ``list_done``. The third draw, run again on the RTL before the rename, gives the
same rows, so ``m042`` is back in the table at its renamed line, and ``sc_core_list`` kills it.
``m048`` and ``m058`` stay out, because the merge removed their lines. The table now holds 60 rows.

=========  ================  ============================  ==========================  ============
Row        Unit and kind     Line                          Catching test               Outcome
=========  ================  ============================  ==========================  ============
``m042``   ff_scl, control   ``ff_scl.sv`` 223             ``sc_core_list``            killed
``m061``   ff_sc_core,       ``ff_sc_core.sv`` 240         ``sc_core_list``            killed
           control
``m062``   ff_sc_core,       ``ff_sc_core.sv`` 241         ``sc_core_list``            proved equal
           control
``m063``   ff_crc, control   ``ff_crc.sv`` 156             ``crc_flip_s1``             killed
``m064``   ff_crc, control   ``ff_crc.sv`` 136             ``crc_flip_s1``             killed
``m065``   ff_sc_core,       ``ff_sc_dp.sv`` 434           ``sc_core_fixed``           killed
           control
``m066``   ff_sc_core,       ``ff_sc_dp.sv`` 92            ``sc_core_list``            killed
           datapath
``m067``   ff_sc_core,       ``ff_sc_dp.sv`` 99            ``sc_core_list``            proved equal
           datapath
``m068``   ff_sc_core,       ``ff_sc_dp.sv`` 411           ``sc_core_list``            proved equal
           datapath
``m069``   ff_crc, datapath  ``ff_crc.sv`` 176             ``list_state_s1``           killed
``m070``   ff_crc, datapath  ``ff_crc.sv`` 375             ``crc_flip_s1``             killed
=========  ================  ============================  ==========================  ============

``m062`` sets the merge g that the core hands the datapath in list mode, where the core gives no
merge step. Its proof uses the miter of ``m025``, the logic of ``ff_sc_core`` alone with every unit
below it cut, and compares ``next_merge_g_i`` of ``ff_sc_dp`` only while ``next_merge_i`` is high,
under the port rule of ``ff_sc_dp`` proved below. With that input compared in every cycle the same
miter fails at step 1. ``m067`` changes the Rate-0 penalty's compare for two non-negative operands,
whose result is never read, and ``m068`` changes a forwarding condition only for stages 2 and 3, which
have one narrow chunk, so that both branches forward from chunk 0. Both are proved from reset through
``dp_equal`` (``dv/unit/sc_core``), which resets the miter of ``ff_sc_dp`` and its mutant in the first
cycle and leaves every input free after it. Run as the other harnesses are, the proof of ``m068`` ran
into the 600-second limit. With ``--mux-undef`` each copy reads an undefined mux input of the RTL as
the other input of its mux, as in the port-rule proofs, and each proof passed in about 5 minutes at a
load average near 20, most of it in reading the unit twice.

``make mutant-proofs`` proves ``m029``, ``m046``, ``m049``, ``m052``, ``m053``, ``m067`` and ``m068`` equal from reset for
every input sequence with SymbiYosys miters, and it shows
``m037`` and ``m025`` equal from reset under the rules of their users. ``m025`` and ``m037`` are the two
waivers, with their reasons in the table. Each SymbiYosys proof has a limit of 600 seconds. In three
runs in a row on a shared machine of eight cores, on the RTL before the CRC unit was shared by both
modes, every proof passed. The load average stood between 8 and 32 during the runs, and the third ran
beside three more runs of the same target. ``m037`` took 9 to 12 seconds, ``m025`` 9 to 14 seconds,
``m029`` 39 to 59 seconds and each list row 21 to 61 seconds. On the RTL with the shared CRC unit one
run passed in 4 minutes 10 seconds at a load average near 17, with 11 seconds for ``m037`` and for
``m025``, 105 seconds for ``m029`` and 56 and 59 seconds for the list rows. On the RTL with the merged
datapath, with ``m049`` and ``m053`` back in the target, one run of all seven proofs passed in 5 minutes
34 seconds at a load average between 39 and 44. ``m029`` took 100 seconds, ``m037`` 12, ``m025`` 7,
``m046`` 55, ``m049`` 42, ``m052`` 56 and ``m053`` 49. Most of that time goes to reading the design and
converting it for the engines, which decide every SymbiYosys proof in the first frame. ``m029`` was then
moved from eqy, which took 11 minutes of wall time (130 seconds of CPU time) on the eight-slot
``ff_crc`` at a load average near 45, to the from-reset harness ``crc_equal`` of ``m053``, where it
passed in 81 seconds (44 seconds of CPU time) at a load average between 20 and 36. The constant fits
in either width, so the mutant is equal from any state, and from reset in particular.

The list rows are proved through ``list_ctrl_equal`` (``dv/unit/list``), which instantiates the miter
of ``ff_list_ctrl`` and its mutant, resets both in the first cycle and leaves every input free after it. A later reset would bring
both copies back to the state of the first, so it is not applied. The miter compares every output bit
of the two copies from the second cycle on, and ABC's ``scorr`` and ``pdr`` prove it for every depth.
Every register of both copies is also an output of the miter (``gold.last_q`` and ``gate.last_q``, for
example), so a harness can assert invariants over the two copies beside the miter's own output.
``list_ctrl_equal`` asserts that every register the mutants leave alone is equal in both copies, that
``last_q`` differs only while ``issued_q`` is high and so it is not read, and that the walk holds at
most one stage, and stage 0 only with ``issued_q`` high. These are inductive, so ``scorr`` settles
every assertion before ``pdr`` starts, where ``pdr`` had to search for the invariant of ``m052``
before.
Both copies start with every register at zero. A register without reset would then start at zero
only, so each such register is cut. Its output becomes an input that both copies share and its next
value an output that the miter compares, which covers every start value that the two copies share.
``ff_list_ctrl`` has no such register.

``m049`` and ``m053`` are proved the same way through ``psum_equal`` and ``crc_equal``
(``dv/unit/sc_core``), which instantiate the miters of ``ff_psum`` and ``ff_crc`` and their mutants,
reset both in the first cycle and leave every input of both modes free after it. ``m049`` sets
``last_index_q`` to all ones at a start. That register is read only while ``first_q`` is low. A start
sets ``first_q``, and only a leaf of either mode (``decide_i`` or ``leaf_valid_i``) clears it, in the
same cycle in which it writes ``last_index_q``. ``psum_equal`` asserts that ``first_q`` is equal in both
copies and that ``last_index_q`` is equal while ``first_q`` is low. These are inductive, so the proof
closes in its first frame. Without them ``pdr`` found the invariant itself in frame 3, and the run took
74 seconds where it took 32 with them. The sums store of ``ff_psum`` has no reset, so it is cut as
described above. ``m053`` casts the start value 2 of the fetch index to KWidth - 1 bits in place of
KWidth + 1 bits. The constant fits in either, so both copies load the same value and ``crc_equal``
needs no invariant. The plain eqy mode also proved ``m053`` equal, in 1 minute 46 seconds where the
harness took 52 seconds, both at load averages between 24 and 40, so the target uses the harness.

The miters can fail, as copies of killed rows show:

==========  =======================  ===============================
Row         Harness                  Miter fails at step
==========  =======================  ===============================
``m056``    ``list_ctrl_equal``      1
``m060``    ``list_ctrl_equal``      2
``m057``    ``psum_equal``           1
``m043``    ``crc_equal``            3
``m066``    ``dp_equal``, with       1
            ``--mux-undef``
==========  =======================  ===============================

A copy of ``ff_psum`` whose leaf writes all ones to ``last_index_q`` fails the invariant of
``psum_equal`` at step 2, and a copy of ``ff_crc`` whose fetch index starts at 3 fails ``crc_equal`` at
step 7.

The miter of ``m037`` joins the whole of ``ff_frozen_roles`` and its mutant, which a harness resets in
the first cycle and drives as ``ff_frozen`` does. Every register of ``ff_frozen_roles`` has a reset.
``frozen_roles_equal`` asserts that every register other than ``kept_q`` and ``write_q`` is equal in
both copies, that every free slot of the packing ring holds 0, and that a run with K = KMax keeps all
eight lanes of every chunk before the last. It also bounds the cycles in which the mutant's extra lane
and its extra role in the ring may stand. Together these are inductive, so the proof closes in its
first frame and does not search the depth of a whole run. Without them the same miter was left to
ABC's ``pdr``, which took 3 minutes 13 seconds in one run and reached the 900-second limit in frame
38 in another. A copy of the mutant whose filter keeps only entries above the offset fails at step 3,
and a harness that asserts one role too many in the ring after the extra role fails at step 24.

``ff_sc_core`` is too large for that, so the miter of ``m025`` compares it through
``sc_core_observed`` (``dv/unit/sc_core``), which passes on the response fields only while the
response is valid and the monitor fields only while their flag is high, and starts an attempt only
while none runs and never in an abort cycle, as the scheduler does. The miter keeps only the logic of
``ff_sc_core`` itself. Every unit below it (``ff_chan_set``, ``ff_sc_ctrl``, ``ff_sc_dp``, ``ff_psum``,
``ff_crc``, ``ff_flip`` and the list engine ``ff_scl``) is cut: it becomes an empty box whose outputs
are shared inputs of both copies and whose inputs are compared, so the size of the miter does not
depend on those units. A cut may name ports that count only while one of the unit's inputs is high.
Such an input is compared only in those cycles, and such an output is shared only in those cycles and
free in each copy otherwise. ``ff_psum`` takes ``flip_en_i`` and ``flip_index_i`` and gives ``bit_o``
only in a cycle with ``decide_i`` high, and ``ff_crc`` reads ``bit_i`` only while ``bit_valid_i`` is
high, so these are the qualified ports, and the cut list is kept in ``MUTANT_CUT_m025`` of the
Makefile. Both copies start with every register at zero and a free reset. The proof fails as it
should in each of the cases below, the last of which flips first attempts:

===================================================================  ===================
Change                                                               Miter fails at step
===================================================================  ===================
``ff_psum`` and ``ff_crc`` cut without qualified ports               1
``ff_crc`` cut without its qualified port                            0
no rule on attempt starts in ``sc_core_observed``                    2
mutant copy with ``flip_en_q`` set from ``flip_select_valid`` alone  2
===================================================================  ===================

Each qualified cut stands for a rule of its unit, which ``scripts/port_rule_proof.sh`` proves on the
unit alone from the same cut entry, as the last lines of ``make mutant-proofs``. It joins two copies
of the unit in a SymbiYosys miter. Both copies share every input and start with every register at
zero under a free reset, and a register without reset is cut as above. A qualified input reaches each
copy only while its flag is high and is free in each copy otherwise. A qualified output is compared
only while the flag is high, and every other output in every cycle. No input is constrained, and
ABC's ``scorr`` closes each proof before ``pdr`` starts. The rules proved are these:

============  ================  ===============================  =================
Unit          Flag              Qualified inputs                 Qualified outputs
============  ================  ===============================  =================
``ff_psum``   ``decide_i``      ``flip_en_i``, ``flip_index_i``  ``bit_o``
``ff_crc``    ``bit_valid_i``   ``bit_i``
``ff_sc_dp``  ``next_merge_i``  ``next_merge_g_i``
============  ================  ===============================  =================

``ff_sc_dp`` loads ``next_merge_g_i`` into a register in every cycle, so the two copies can hold
different values there, but that register is read only in a cycle after one with ``next_merge_i``
high. The undefined mux inputs of the RTL lie on branches that cannot be taken (the fall-through of
a complete case, code after a function's return, a mux inside another on the same select), and each
is read as the other input of its mux in both copies. Left free in each copy, they kept the
``ff_sc_dp`` miter from deciding within the 600-second limit, and the ``ff_psum`` and ``ff_crc``
proofs also passed with them free. Two runs of each proof passed at load averages of about 10 to 25,
in 29 and 25 seconds for ``ff_psum``, 46 and 41 seconds for ``ff_crc``, and 5 minutes 22 seconds and
4 minutes 2 seconds for ``ff_sc_dp``, of which about two minutes go to reading and converting the
design. A copy of ``ff_psum`` that also sets ``pending_q`` from ``flip_en_i`` fails at step 1, and a
copy of ``ff_crc`` that takes a decision in every cycle of a run, whether ``bit_valid_i`` is high or
not, fails at step 4. A copy of ``ff_sc_dp`` whose paired elements select the merge g by the merge g
itself reached the 600-second limit, which the target counts as a failure, and a bounded run of the
same miter to depth 4 failed at step 1.

Proof record
~~~~~~~~~~~~

The mutant and port-rule proofs run in the release regression (``make mutant-proofs``), outside CI,
because together they take 15 to 33 minutes and each needs a core of its own to stay within its
600-second limit. CI runs ``make proof-record-check`` in their place. It takes seconds and fails
whenever a file that a proof reads has changed since the proof last passed, so that no proof is
trusted on RTL that it did not read. A change under a proof must therefore land with a new pass of
that proof in the record.

``dv/proof_record.tsv`` is written by ``make mutant-proofs`` and committed. The target removes a
proof's line before the proof starts and writes it again only when the proof passes, so a failure, a
time-out or an undecided proof leaves no line. The fingerprint is computed again after the pass, and
a proof whose inputs changed while it ran is not recorded. A line holds the proof's name, the SHA-256
of its fingerprint and its inputs, each with the first 16 hexadecimal digits of its own SHA-256. The
fingerprint covers these inputs:

- every RTL file on the proof's command line and, for a miter with cuts (``--observe``), the file of
  each cut module, whose header the proof reads;
- the harness or wrapper in ``dv/unit``;
- the mutant's row of ``dv/mutants.tsv``, by its text alone, because rows are only ever added;
- ``scripts/mutant_proof.sh`` and ``scripts/mutants.py``, which applies the mutant, or
  ``scripts/port_rule_proof.sh``;
- the command line itself, with its options (``--mux-undef``, ``--observe`` and the cut list) and the
  order of its files.

Each proof script lists these inputs when called with ``--inputs`` and the arguments of its proof, so
a file that a script comes to read enters the fingerprint with it. The versions of the open tools
are not part of it. ``make proof-record-check`` names the proof and each changed input when a proof of
the target has no line or a stale one. It also fails when an input cannot be read, when the table
does not hold the mutant's row exactly once, and when the record holds a proof that the target no
longer runs. ``make proof-m067`` runs and records one proof. On a copy of the tree with one character
of ``ff_crc.sv`` changed (the start value of the fetch index), the check failed in 3 seconds and named
``rtl/ff_crc.sv`` for ``m025``, ``m029``, ``m053``, ``m062`` and the ``ff_crc`` rule, the proofs that
read that file. A failing proof run on a copy removed its line.

``make mutant-proofs`` runs ``PROOF_JOBS`` proofs at once (``nproc`` by default), longest first. A proof
runs one process at a time, the reader and then ABC, so one proof a core never oversubscribes the
machine. The limit counts wall time, so nothing else should run beside the target.

The record was written by ``make mutant-proofs PROOF_JOBS=3`` on a shared machine of eight cores,
where other work held the load average between 30 and 37. The whole run took 17 minutes 8 seconds.
CPU time is user plus system time of the proof and its processes:

=================  ============  ============  ===========================
Proof              Wall (s)      CPU (s)       Outcome
=================  ============  ============  ===========================
``m025``           31            13            passed
``m029``           165           72            passed
``m037``           35            19            passed
``m046``           143           77            passed
``m049``           126           67            passed
``m052``           132           86            passed
``m053``           168           73            passed
``m062``           34            14            passed
``m067``           603           n/a           600-second limit
``m068``           603           n/a           600-second limit
``ff_psum`` rule   98            52            passed
``ff_crc`` rule    215           95            passed
``ff_sc_dp`` rule  603           280           600-second limit
=================  ============  ============  ===========================

The three proofs over ``ff_sc_dp`` ran out of their limit at about 40% of a core each, the two mutant
proofs while still reading the design and the rule while converting it for ABC. Their CPU time is not
counted where the limit ended the reader.

Formal proofs
-------------

``make formal`` proves ten units with SymbiYosys. For each unit, ``formal/`` holds a property module
(``ff_llr_buf_props``, ``ff_hyp_sched_props``, ``ff_hyp_iter_props``, ``ff_dispatch_props``,
``ff_ring_wr_props``, ``ff_rob_props``, ``ff_flip_props``, ``ff_dup_props``, ``ff_list_ptr_props`` and
``ff_list_props``)
that keeps a history of the unit's ports by the rules of the interface specification and checks the
ports and the unit's registers against it. A ``bind`` statement in the same file places the module in
every instance of the unit. The deadline rule has a property module of its own, ``ff_deadline_props``,
which ``dv/tb/ff_tb_bind.sv`` binds into every ``ff_hyp_sched``, and ``dv/tb/ff_tb_bind_list.sv``
binds ``ff_list_props`` into every ``ff_list``. The two are kept apart because the scheduler proof
reads the first without the list unit. A formal top per unit
(``ff_llr_buf_formal`` and so on) leaves every input free, starts in reset and lets reset be asserted
again in any later cycle. The design is read with ``SYNTHESIS`` defined, because its own assertions use
implications that the formal front end does not take.

Every property is a concurrent assertion of one expression, so the simulator runs the same modules. The
unit file lists of ``llr_buf``, ``ring_wr``, ``dci_out`` (ring sink), ``hyp_sched`` (scheduler, iterator,
dispatch, reorder buffer and the deadline rule), ``crc_flip``, ``sc_core``, ``dup`` and ``list``
(``ff_list`` alone and its chain with ``ff_crc`` and ``ff_psum``) read them, and there the constraints on the
inputs (names starting with ``m_``) are checked as assertions too. The top-level file list
``dv/tb/ff_tb.f`` reads ``ff_deadline_props``, ``ff_list_props`` and their bind file, so every RTL test
of both builds checks the deadline rule, the list selection and their constraints. The binds are left
out under ``FF_TB_GATE``, because the netlist keeps neither the scheduler nor ``ff_list``. The RTL file lists of the two builds
(``ff_scf_ue_tb.f`` and ``ff_scf_ue2_tb.f``) read ``ff_list_ptr_props`` in the same way, and its bind
is left out under ``FF_TB_GATE`` too. The gate-level lists do not read it.

Every proof is unbounded, by k-induction with smtbmc. The depth is that of the induction step, and the
base case is checked to the same depth. A cover task per unit must reach every cover point of the
property module within its depth, which shows that the constraints leave the cases of interest
reachable.

================  ====================================================  =====================  ==========
Unit              Size                                                  Proof                  Cover
================  ====================================================  =====================  ==========
``ff_llr_buf``    two banks, 8-bit occasion numbers, SRAM macros cut    depth 4, Bitwuzla      24 steps
                  with free read data
``ff_hyp_sched``  two cores with their dispatch units and the reorder     depth 4, Bitwuzla      16 steps,
                  buffer, iterator cut, prep length free, and the                              Yices
                  same with one core, as in ``ff_scf_ue``
``ff_hyp_iter``   as built, 64 candidates and 4 sizes, two shadow sets   depth 3, Yices         16 steps
                  chosen at each seek
``ff_dispatch``   one core with two input sets, deadline compare free   depth 4, Bitwuzla      16 steps
``ff_ring_wr``    two staging entries, two bursts, 16-bit pointers,     depth 8, Bitwuzla      24 steps
                  every RING_SIZE from 2 to 12
``ff_rob``        8 slots, 4-bit sequence numbers, two cores with two   depth 4, Bitwuzla      24 steps
                  input sets each
``ff_flip``       8 entries, every T from 0 to 8                        depth 4, Yices         16 steps
``ff_dup``        16 entries, and 2 entries                             depth 4, Bitwuzla,     16 steps,
                                                                        for each size          2 entries
``ff_sc_dp``      as built in list mode, elements cut with free         depth 4, Bitwuzla      12 steps
                  outputs, bit 0 of one slice entry chosen freely
                  and watched in all eight slices, step order free
                  within the walk rules, controller not read
``ff_list``       8 slots, 5-bit path metrics and bit index, 3-bit      depth 1 to 4 by step,  16 steps
                  leaf LLRs, 5-bit Rate-0 penalties, no path metric     Bitwuzla, step 7 on
                  above 31                                              Yices
================  ====================================================  =====================  ==========

The sizes of ``ff_ring_wr``, ``ff_rob`` and ``ff_flip`` are fixed by ``ff_pkg`` and are small enough to
prove as built. A ring of four records fills while two bursts are outstanding, and eight slots with two
cores let results, completions and aborts of different slots meet in one cycle. ``ff_dup`` is proved as
built and with two entries, the smallest table in which a full table meets a duplicate, and its cover
task runs at that size.

``ff_llr_buf`` is proved as built except for its four SRAM macros. The proof reads an empty blackbox in
place of the macro model behind ``ff_ram_2048x39``, and ``cutpoint -blackbox`` makes the read data of
every macro a free value in every cycle. The bank states, TREADY and the write enables at the macro
ports do not depend on that data, and the stored LLRs are left to the unit test. The CCE and position
counters keep their full width, since the induction does not need an occasion of 96 CCEs to be
reached. ``ff_dispatch`` is proved as built, with ``remaining``, L_full and T free, so the choice
between a start and a cut is unconstrained. Its properties take that choice from the ports and check
everything else, and the deadline rule itself is proved in the scheduler proof by
``ff_deadline_props``, where the counter, DEADLINE and L_full are those of the occasion.

``ff_hyp_sched`` is proved in the configuration of ``ff_scf_ue2``, with both dispatch units and the
reorder buffer as built and their property modules bound. The hypothesis iterator is replaced by an
empty blackbox whose outputs are cut free, and ``ff_hyp_sched_props`` constrains them by the rules
that the scheduler relies on (``m_iter_rules``): no hypothesis before the first occasion, a position
that holds until the prep stage advances, a next position after an advance from one that is not the
last and none after the last until the next occasion, at most 64 positions, any valid hypothesis
exactly when the first cycle has a position and no valid one when none is valid. The same rules are
checked against the real iterator in every ``hyp_sched`` unit test. The prep countdown register is cut
too, so a prep lasts any number of cycles from one. The shadow set, ARMED, QUIESCE, the full bank,
the done pulses of the prep units, L_full, the sink and the ABORT requests are free. The proof turns
the input constraints of ``ff_dispatch_props`` (``m_fill_fresh``, ``m_prep_done``) and of
``ff_rob_props`` (``m_alloc_room``, ``m_names``, ``m_result_late``) into assertions with ``chformal``,
so it shows that the scheduler keeps what the proofs of those two units assume. Only the cores'
constraint ``m_verdict_running`` stays an assumption. The proof runs twice, in the configuration of
``ff_scf_ue2`` (``prove``) and in that of ``ff_scf_ue`` (``prove_ue``), with the same properties. The cover
task runs in the two-core configuration only, because ``c_two_marks`` needs two cores.

``ff_deadline_props`` keeps its own occasion counter (0 in the start cycle, saturating at 0xFFFFF),
the L_full that the prep units deliver for each input set, and the attempts started from each set. It
checks that every attempt starts in a cycle t with ``t + L_full <= DEADLINE``, computed without
wrap-around, and that every cut at dispatch comes in a cycle in which ``t + L_full > DEADLINE`` and
writes DEADLINE_SKIPPED when no attempt of the hypothesis has started and RETRIES_CUT otherwise, with
the attempts made. Together with ``a_dispatch`` of ``ff_dispatch``, by which a free core with a ready
set starts or cuts it in that cycle, this is the rule of Dispatch and deadline, and no attempt ends
after the deadline. L_full is taken from the port in the cycle of the prep unit's done pulse, so the
property holds for any cycle table. DEADLINE and L_full are free apart from these constraints:
DEADLINE changes only in the cycle after occasion start, and the prep units deliver a nonzero L_full
exactly once for each prep, after its first cycle and no later than its last. A zero L_full is left
out because the scheduler decides one cycle ahead on a counter that has not saturated, so at a
saturated counter it would refuse an attempt of length 0 that the rule lets start. Every L_full of the
cycle table is at least S + D + 1.

``ff_hyp_iter`` is proved as built. Its formal top fixes two shadow sets and CCE counts in the first
cycle and picks one of them at every seek, so the set changes between occasions and holds within
one. ``ff_hyp_iter_props`` computes from the set which of the 256 candidate and size positions hold a
hypothesis and which of those are valid by the rules of Hypotheses, and checks that from the cycle
after a seek the iterator shows the first position, and after every advance the next one in
candidate order and then ascending size index, with its candidate entry, size index and SIZE entry,
its validity and the last flag, and no position after the last. So every hypothesis, valid or not, is
issued exactly once and in hypothesis order, and ANY_VALID matches the set. The scheduler proof cuts
the iterator and relies on ``m_iter_rules`` of ``ff_hyp_sched_props``, which this proof does not
derive. Those rules stay checked against the real iterator in every ``hyp_sched`` unit test.

``ff_sc_dp`` is proved for the rule of Stage slices and pointers in the design description: a slice
area that a slot's pointer entry names is not written while that slot can still read it. The formal
top ``ff_list_ptr_formal`` holds the datapath as built, in list mode and without pairs, with the step
inputs, selections and parents free. The 64 elements are read as an empty blackbox and cut, so every LLR written into a slice is a
value of the solver's choosing, and the datapath outputs stay open. What is left is the step decode,
the pointer table and bit 0 of every slice entry, which suffices because no enable or pointer depends
on the data. One of the 510 entries is chosen in the first cycle and watched in all eight slices.
``ff_list_ptr_props`` keeps a reference in which every slot holds a private copy of that entry,
written with what its own group of elements produces and copied from its parent at every selection,
as a datapath that copies LLRs would do. The slots checked are those descended from slot 0 since the
start, because only they can be live. The controller is not read, and the step order is free within
the walk rules that the pointer table relies on. The same module is bound into every ``ff_sc_dp``
of the ``sc_core`` unit tests and of the RTL top-level tests of both builds, where it watches all 510
entries at full width and checks the walk rules against ``ff_list_ctrl``. The properties describe
list attempts, so the bound module is held in reset from the first step cycle of an SC-flip attempt
to the next start. The operand select from the
slices to the element inputs is cut with the elements, and the design's own ``a_narrow_operands`` and
``a_wide_operands`` check it against a plain read through the pointer table in simulation. The cover
points are a read through another slot's slice, a write to an entry that another slot names, a read
by one of two slots that name each other's slices (a pointer swap without a copy), a write to an entry
that no slot names after a selection (a freed area), and a shared read past the first chunk of a
stage. ``a_reference``, ``a_own_after_write`` and ``a_one_path_before_split`` serve only the
induction.

``ff_list`` is proved for the selection of the interface specification, section List mode, with its
eight slots and 16 candidates as built and narrow words: 5-bit path metrics, bit index and LIST_STOP,
3-bit leaf LLRs and 5-bit Rate-0 penalties. The formal top ``ff_list_formal`` sets these through the
width parameters of the unit and leaves the leaf LLRs, failure bits, penalties, bit index, LIST_STOP,
start and halt free within the constraints below. ``ff_list_props`` forms the 16 candidates of every
leaf from the slot state that the unit shows, in one bit more than a path metric, ranks them by path
metric and then by candidate index, and holds them for the selection. The proof is unbounded in time
but bounded in its data. The constraints ``m_penalty_fits`` and ``m_leaf_fits`` keep the metric of
every live slot with its pending penalty, and every candidate metric, at or below 31, so attempts in
which a metric would pass 31 are not covered. At full width the same two constraints are checked in the
list unit tests and in every RTL top-level test, and ``list_s1`` drives path metrics up to 60,100.

The rank is a count over 16 candidates, and a solver does not find the counting argument in one run.
The proof therefore goes in ten steps, run as 17 tasks of ``formal/list.sby``. Each task proves its own
claims and takes the claims of earlier steps as assumptions. Every claim taken as given is proved in
its own task, so the result holds only when all 17 tasks pass. The claims of steps 0 to 8 belong to the
formal top, which reads the internal signals of ``ff_list`` and ``ff_list_props`` by hierarchical name.
They serve only the proof and are not run in the simulator. Their tasks remove the assertions of the
property module with ``chformal`` and keep its input constraints. The claims of steps 0 to 5 and 7 are
made in the cycle after a leaf. Step 8 runs to depth 3, so that its window reaches back to the leaf
cycle, because no claim ties the unit's own record of whether the pending leaf is a check to the
property module.

====  ================  ==================================================  ==============  =====
Step  Task              Claim                                               Given           Depth
====  ================  ==================================================  ==============  =====
0     ``prove_order``   the unit's candidate metrics, flags, open bits and  none            4
                        pairwise order equal those of the property module
1     ``prove_rank``    the unit's ranks equal those of the property        0               4
                        module
2     ``prove_rise``    a candidate ahead of another has the lower rank,    none            2
                        and every rank is below the candidate count
3     ``prove_step``    the rank of a candidate is one more than that of    none            2
                        the candidate just ahead of it
4     ``prove_ends``    the last candidate has the highest rank, and the    none            2
                        first of a set is ahead of the rest
5     ``prove_found0``  the first candidate and each next one behind it     2, 3, 4 and     2
      to                have ranks 0, 1, 2 and so on, one task for each     the ranks
      ``prove_found7``  rank up to 7                                        below
6     ``prove_state``   the leaf, selection, penalty and offset registers   0, 1, 2, 5      2
                        agree with the property module, the held order is
                        that of the metrics, dead slots hold zero, and 1,
                        2, 4 or 8 slots are live
7     ``prove_onto``    live candidates have distinct ranks and take every  2, 4, 5, 6      1
                        rank below their count
8     ``prove_select``  each slot takes one candidate exactly when it       0, 1, 2, 6, 7   3
                        becomes live, and the selection registers hold the
                        slots, metrics, flags and open bits of the model,
                        at a check the child of each slot's hard decision
9     ``prove``         the properties of ``ff_list_props``                 0 to 2, 5 to 8  2
====  ================  ==================================================  ==============  =====

A bank is owned in the sense of Occasions and banks: from the cycle after its occasion starts (the
bank take) until the cycle after the running occasion releases it, it holds the LLRs of that occasion
and of no other, and STATUS reads state 3 for it.

================  ==========================  ========================================================
Unit              Property                    Statement
================  ==========================  ========================================================
``ff_llr_buf``    ``a_bank_states``,          every bank's state and occasion number, and the next full
                  ``a_full_next``             bank offered to the scheduler, follow Occasions and banks
                                              and Intake rules, with occasion k in bank k mod 2
``ff_llr_buf``    ``a_one_owner``             at most one bank is owned
``ff_llr_buf``    ``a_owned_until_release``,  an owned bank stays owned until a release that names its
                  ``a_release_frees``         bank and occasion, and is free from the cycle after it, so
                                              it is released exactly once and a release naming another
                                              occasion changes nothing
``ff_llr_buf``    ``a_no_write_owned``        a macro write enable is high only for a filling or full
                                              bank, never for an owned or free one
``ff_llr_buf``    ``a_ready_rule``,           TREADY is high only while filling, or outside an occasion
                  ``a_ready_rises``           with the next occasion's bank free, and it is high in
                                              every such cycle but the first after reset
``ff_llr_buf``    ``a_hold_blocks``,          TREADY is low while a first beat is held, which covers
                  ``a_first_cycle_low``       both banks taken, and in the first cycle after reset
``ff_hyp_sched``  ``a_alloc_once``,           every hypothesis gets one reorder slot, in hypothesis
                  ``a_advance_after_alloc``   order, and the iterator moves on only after it
``ff_hyp_sched``  ``a_release_once``          an occasion releases its own bank and occasion number
                                              once at most
``ff_hyp_sched``  ``a_finish_complete``,      an occasion finishes only with its bank released, no
                  ``a_open_count``            hypothesis left and every record written, and every
                                              record not yet written is held by an input set or waits
                                              for its mark
``ff_hyp_sched``  ``m_fill_fresh``,           proved here as assertions: a prep goes into a free set
                  ``m_prep_done``,            with a fresh sequence number and ends only while in
                  ``m_alloc_room``,           flight, an allocation has room, and verdicts, cuts, marks
                  ``m_names``,                and aborts name only open sequence numbers, each once
                  ``m_result_late``
``ff_hyp_sched``  ``a_start_fits``            every attempt starts in a cycle t with
                                              ``t + L_full <= DEADLINE``, L_full being that of its
                                              hypothesis
``ff_hyp_sched``  ``a_cut_late``              every cut at dispatch comes in a cycle t with
                                              ``t + L_full > DEADLINE`` and writes DEADLINE_SKIPPED
                                              before the first attempt, RETRIES_CUT after it, with the
                                              attempts made
``ff_hyp_iter``   ``a_have``,                 from the cycle after a seek, a position is shown exactly
                  ``a_last``                  while one is left, and the last flag marks the last
``ff_hyp_iter``   ``a_position``              the position shown is the first of the set after a seek,
                                              and the next one in hypothesis order after an advance,
                                              with its candidate entry, size index and SIZE entry
``ff_hyp_iter``   ``a_invalid``,              the invalid flag follows the rules of Hypotheses, and
                  ``a_any_valid``             ANY_VALID tells whether the set holds a valid hypothesis
``ff_dispatch``   ``a_one_attempt``           an attempt starts only while none runs on the core
``ff_dispatch``   ``a_dispatch``              a free core with a ready set starts or cuts one in that
                                              cycle, the set that became ready first, or the earlier
                                              hypothesis when both became ready together, with its
                                              sequence number, hypothesis and retry count
``ff_dispatch``   ``a_wait_bound``            while a set stays ready, the other set is started or cut
                                              at most once
``ff_dispatch``   ``a_verdict_record``,       a verdict that ends its hypothesis writes FOUND or FAILED
                  ``a_cut_record``,           with the attempts made to the running set's sequence
                  ``a_no_other_record``,      number and marks it done in the next cycle, a cut writes
                  ``a_mark``                  DEADLINE_SKIPPED or RETRIES_CUT, and no other result is
                                              written
``ff_dispatch``   ``a_end_once``              from its fill, a set's hypothesis gets at most one verdict,
                                              cut or abort, and none reaches a set that holds no
                                              hypothesis
``ff_dispatch``   ``a_free_after_end``,       a set reads free exactly when its hypothesis has ended,
                  ``a_idle``                  a held set shows its sequence number to the abort, and the
                                              core reads idle only with both sets free and no mark
                                              pending
``ff_ring_wr``    ``a_issue_room``            at every issue, (I - RING_RD) mod 65536 is below
                                              2^RING_SIZE
``ff_ring_wr``    ``a_issue_rule``            an issue needs a staged record not yet issued,
                                              ERR.RING_ERROR clear, no discarded response awaited,
                                              fewer than two bursts outstanding and the W beats of the
                                              previous burst accepted
``ff_ring_wr``    ``a_outstanding``           at most two bursts are outstanding
``ff_ring_wr``    ``a_wr_okay_only``,         RING_WR advances by one on each OKAY response of a burst
                  ``a_events``                that is not discarded and at no other time, with the
                                              RECORD and RING_ERROR events
``ff_ring_wr``    ``a_wr_behind_issue``,      (I - RING_WR) mod 65536 is at most 2, and RING_WR lies
                  ``a_wr_unread``             between RING_RD and I
``ff_ring_wr``    ``a_w_after_aw``,           W beats follow their AW handshake, four to a burst with
                  ``a_w_last``,               WLAST on the last, and carry the record of the burst's
                  ``a_w_data``                pointer
``ff_ring_wr``    ``a_issue_address``,        AWADDR and the other AW signals of Ring writer
                  ``a_aw_fields``
``ff_ring_wr``    ``a_issue_bound``           a staged record is issued by the sixth cycle in a row
                                              with ring room, ERR.RING_ERROR clear, no discarded
                                              response awaited, fewer than two bursts outstanding, and
                                              AWREADY and WREADY high
``ff_rob``        ``a_retire_ready``          a record is offered when the oldest allocated sequence
                                              number has ended, and at no other time
``ff_rob``        ``a_retire_record``         the record carries the hypothesis, status, stop bit,
                                              flipped bit and last flag of the last write to its
                                              sequence number
``ff_rob``        ``a_alloc_ports``           the allocated sequence number, room and empty follow the
                                              allocations and retires
``ff_rob``        ``a_result_open_slot``      a result lands on a busy slot that is not done
``ff_rob``        ``a_abort_not_done``        an abort does not touch a slot that is done
``ff_flip``       ``a_sorted``                the valid entries form a prefix in ascending magnitude
``ff_flip``       ``a_ties_in_order``         equal magnitudes keep the order of insertion, checked
                                              while the indices inserted since the clear rise, as the
                                              decoder's do
``ff_flip``       ``a_depth_after_insert``,   after an insert the list holds at most T entries, and
                  ``a_fill_count``            min(inserts, T) when T has not changed since the clear
``ff_flip``       ``a_least_reliable``        no kept entry has a larger magnitude than one given up
                                              since the clear
``ff_flip``       ``a_select``                retry selection reads entry ``select - 1``
``ff_dup``        ``a_conservation``          records taken less records passed equals the record held
                                              (0 or 1), and the input is ready while none is held
``ff_dup``        ``a_offer_timing``          a record is offered from the second cycle after its take
``ff_dup``        ``a_record_kept``,          only a FOUND record changes, in status, kept hypothesis
                  ``a_only_found_changes``,   and unchecked flag only, and it passes as FOUND with the
                  ``a_found_outcome``         unchecked flag when the table is full and it matches no
                                              entry
``ff_dup``        ``a_table_bound``           the table holds at most 16 entries (2 in the small
                                              proof)
``ff_sc_dp``      ``a_read_own_path``         every read of a slot through its pointer entry returns
                                              the value of the slot's private copy, which is the last
                                              value that its own path wrote
``ff_sc_dp``      ``a_named_not_written``     an entry that a slot's pointer names is written only in
                                              a step that writes the slot's own slice too
``ff_sc_dp``      ``a_written_owner_only``    after a write of a slice entry, no other slot names that
                                              slice for the entry's stage
``ff_list``       ``a_select_timing``         a leaf taken in c is shown in c + 2 unless a start or
                                              halt comes in c + 1 or a halt in c + 2, and no selection
                                              is shown otherwise
``ff_list``       ``a_live_count``            a split leaves min(8, 2n) slots live, and a check or a
                                              frozen leaf leaves the live slots as they were
``ff_list``       ``a_kept_set``              after a split the live slots hold the candidates of rank
                                              0 to 7 and no other, each once, which are the eight
                                              smallest path metrics, and after a check the child of
                                              each slot's hard decision
``ff_list``       ``a_slot_placement``        slot r holds the live candidate of rank r, after a check
                                              the child 2r + d of its hard decision d, and after a
                                              frozen leaf the child of bit 0 of its own path
``ff_list``       ``a_check_placement``,      after a check every live slot r shows parent r and bit 1
                  ``a_check_live``            exactly when its leaf LLR is negative, and the live
                                              slots are those before the check
``ff_list``       ``a_kept_metrics``,         every live slot shows the path metric and flag of its
                  ``a_flag_inherited``        candidate, the flag being that of the parent or, at a
                                              split, a failing child
``ff_list``       ``a_kept_sorted``,          after a split the path metrics rise with the slot, and
                  ``a_tie_order``             equal metrics keep the candidate order
``ff_list``       ``a_early_stop``,           a split or a check stops the attempt when it is the last
                  ``a_pass``                  or when no kept candidate is unflagged with a PM of at
                                              most b + LIST_STOP, and it passes when it is the last and
                                              one is
``ff_list``       ``a_all_flagged_stop``      a split or a check with every kept candidate flagged
                                              stops and fails
``ff_list``       ``a_winner``,               the winner of a pass is unflagged and no unflagged slot
                  ``a_winner_smallest``,      has a smaller path metric or an equal one in a lower
                  ``a_winner_bound``          slot, which after a split is the lowest unflagged slot,
                                              and its path metric is within the bound
``ff_list``       ``a_charge_no_wrap``,       no path metric sum of the unit wraps, and no leaf
                  ``a_child_no_wrap``,        penalty exceeds half the leaf LLR range
                  ``a_leaf_penalty_bound``
================  ==========================  ========================================================

The inputs are constrained as follows, and ``ff_dup`` has no constraint:

- ``ff_llr_buf``: a take comes only while the next bank in order is full, and only when no bank stays
  owned past that cycle, so the running occasion has released its bank in the same cycle or before.
  Releases, reads and the stream are free.
- ``ff_hyp_sched``: the iterator rules above, and a verdict of a core only while an attempt runs on it,
  naming its sequence number and retry. For the deadline rule, DEADLINE changes only in the cycle after
  occasion start, and the prep units deliver a nonzero L_full exactly once in every prep, after its
  first cycle and no later than its last.
- ``ff_hyp_iter``: a seek comes only when no position is left and not in the cycle after a seek, an
  advance only while a position is shown, every valid SIZE entry has A from 12 to 140, and the bank
  holds at most 96 CCEs. The shadow set holds from the cycle after a seek to the next seek, which the
  formal top gives by construction and the unit tests check (``m_inputs_held``).
- ``ff_dispatch``: a fill goes into a set that holds no hypothesis, never in ta, with a sequence number
  that the other held set and a pending mark do not use. A prep ends only for a set whose prep is in
  flight, and a verdict comes only while an attempt runs and names its sequence number and retry.
  Aborts come in any cycle.
- ``ff_ring_wr``: RING_RD moves forward and never past RING_WR of the same cycle, which admits the
  register rule of Ring writer and the faster reader of the unit testbench. RING_SIZE stays within 2 to
  12, and RING_SIZE and RING_BASE change only while no burst is outstanding, RING_WR equals RING_RD,
  and nothing is staged or ERR.RING_ERROR is set. ERR.RING_ERROR is set in the cycle after an error event and rises at no other
  time. A write response comes only for a burst whose last W beat was accepted.
- ``ff_rob``: an allocation needs room. Results, completions and aborts name only sequence numbers that
  are allocated and have not ended, each at most once in a cycle, and a result never comes in the
  cycle after its allocation.
- ``ff_flip``: T is at most 8, and no insert comes in a clear cycle.
- ``ff_sc_dp``: no step lands in a start or selection cycle, and no start comes with a selection.
  No step is wide after the first selection. A step has one source stage and a chunk below the chunk
  count of that stage. After a start or a selection a stage is written from its first chunk upwards,
  and an entry is not read while a step that writes its stage has written a lower chunk but not yet
  the entry's own.
- ``ff_list``: a leaf comes only within an attempt, from the cycle after a start until the stop or a
  halt, never in a start cycle and not in the two cycles after another leaf. A Rate-0 penalty comes
  only within an attempt, and never with a leaf, in a start cycle or in the two cycles after a leaf.
  A start in those two cycles comes with a halt. The last leaf and every check are splits
  (``leaf_split_i`` is high), and LIST_STOP at a leaf equals its value in the cycle before. No live metric with its penalty and no candidate metric
  exceeds 31 (``m_penalty_fits``, ``m_leaf_fits``).

Each property module also ties the unit's registers to its history (``a_intake_match``,
``a_stage_match``, ``a_links_match``, ``a_sets_match``, ``a_counts_match``, ``a_slots_match``,
``a_state_match``, ``a_counter_match``, ``a_prep_match`` and similar), because the induction does not close without them, and ``a_model_sound``
states what the bank history of ``ff_llr_buf_props`` itself keeps, which only serves the induction.
In ``ff_list_props``, ``a_start_state``, ``a_live_shape``, ``a_live_held``, ``a_metrics_held`` and
``a_flags_held`` state the slot state after a start and between selections, where only a Rate-0
penalty changes a metric, one cycle after it arrives. The
cover points are a first beat held while both banks are taken, an occasion that finishes after verdicts,
one that finishes after an abort of held sets, marks of both cores in one cycle, a held beat opening its
occasion after a release, a release naming another occasion, a take in the cycle of a release, a write
to a bank that is already full, a start of a set that waited for the other, two sets becoming ready
together, a cut of a retry, an abort with both sets held and an attempt running, a mark in the cycle of
a fill, a full ring holding back a staged record, an error response behind a second burst and a later
OKAY, a retire with all eight slots used, results of both cores in one cycle, an abort of two held sets
and an abort in the cycle after an allocation, a full flip list giving up an entry and a tie in it, a
duplicate, a full table, a duplicate found in a full table and a table emptied by a new
occasion, an attempt that fits the deadline exactly, a first attempt skipped and a retry cut at
dispatch, in the iterator three advances in a row, a gap of more than eight candidates between two
positions, an occasion of six hypotheses with an invalid one, and a second occasion, and in the list
selection a pass and an all-flagged stop with eight live slots, an early stop with an unflagged slot
above the bound, one at the last split, a tie between children of different parents in a selection of
eight, a pass whose winner ties with another unflagged slot, a winner other than slot 0, a flag
inherited and a flag raised at a split, slot 0 taking the child of another slot, a frozen leaf with
eight live slots, a flag raised at a check whose hard decision is 1, an early stop at a check before
the last, and a pass at a check whose winner is not the lowest unflagged slot.

Every task is a SymbiYosys run of its own, with one engine process and one Yosys thread, so it keeps
to one core. ``make formal`` starts the tasks on ``FORMAL_JOBS`` jobs, as many as ``nproc`` reports
unless set. The tasks of ``FORMAL_LONGEST`` go first, in the order of their measured CPU time, and the
rest follow in the order of their files. Each task stops after 150 seconds (300 for ``ff_hyp_iter``,
600 for ``ff_hyp_sched`` and ``ff_sc_dp``, 1,500 for ``ff_list``), counted from its own start, so a task
that waits for a job loses none of its limit. A task that ends in FAIL, UNKNOWN, TIMEOUT or ERROR fails
the target, and so does a task that leaves no status. The target prints the status, wall time, limit
and CPU time of every task. The logs are in ``build/formal``, one per task, with any counterexample
under ``build/formal/UNIT_TASK/engine_0``. No task writes a VCD file, which saves CI time, so a
counterexample or a cover trace is kept as a Yosys witness file and a Verilog testbench there.

The table gives the tasks that took more than a minute of CPU time in one run of
``make formal FORMAL_JOBS=2`` on two cores of a shared machine, at a load average of 2 to 5. The other
31 tasks took 447 seconds together, none more than 39. The whole target took 9 minutes 42 seconds
for 1,154 seconds of CPU time, and no task used more than 12% of its limit. Every task passed but
``list_prove_select``, which ended in UNKNOWN on a fault of ``ff_list`` at a check with fewer than
eight live slots, and passed in 20 seconds once the fault was mended. Because the tasks are started longest first, the wall time of the target is close to the
larger of the longest task and the total CPU time divided by the number of jobs. No run on eight jobs
was made.

=====================  ==========  ==========  ==========
Task                   Limit (s)   Wall (s)    CPU (s)
=====================  ==========  ==========  ==========
``list_prove_step``    1,500       178         178
``list_prove_rise``    1,500       133         132
``list_prove``         1,500       107         108
``list_cover``         1,500       88          92
``list_prove_onto``    1,500       68          68
``hyp_sched_prove``    600         67          68
``list_ptr_prove``     600         59          61
=====================  ==========  ==========  ==========

Every property of the table for ``ff_llr_buf``, ``ff_hyp_sched`` and ``ff_dispatch`` was seen to fail on
a one-line fault planted in a copy of its unit, in a bounded run of 10 to 20 steps from reset. Where
another assertion failed first, the run was repeated with that one turned into a cover point, so that
each property failed on its own. The faulty copies are not kept. The deadline properties
(``a_start_fits``, ``a_cut_late``) and the iterator's ``a_position`` were added later and were checked
the other way round: a copy of ``ff_deadline_props`` with the rule one cycle stricter failed
``hyp_sched_deadline``, ``tb_deadline``, ``tb_dr_deadline_cut``, ``tb_flip_crc_cut`` and ``tb2_deadline``, and a
copy of ``ff_hyp_iter_props`` that expected the next size index failed the iterator proof.

Three one-line faults in copies of the list datapath were each found by a bounded run of 12 steps
from reset, on the RTL before the datapath was shared, with a counterexample at step 5: a narrow write into the slice of the paired slot (q xor 1)
(``a_read_own_path``), a stage write that leaves the pointer entries as they were
(``a_written_owner_only`` and ``a_own_after_write``) and a selection in which every slot keeps its own
row (``a_reference``, an invariant kept for the induction). With every other assertion removed, the
last two failed ``a_read_own_path`` at steps 6 and 5. ``a_named_not_written`` compares the write
enables with the pointer entries only, and under the walk rules it follows from
``a_one_path_before_split``. No fault was tried for it. In the simulator, the first fault made
``a_read_own_path`` and ``a_reference`` of the bound module fail in ``sc_core_list``.

Four one-line faults in copies of ``ff_list`` were each found by a bounded run of 12 steps from reset
that checks every property of ``ff_list_props`` and takes no proof step as given. Ties between children
of different slots sent to the later slot failed ``a_slot_placement``, ``a_tie_order`` and
``a_winner_smallest`` at step 8. A child flag that ignores the flag of its parent failed
``a_flag_inherited`` at step 8. A winner one slot after the lowest unflagged slot failed ``a_winner`` and
``a_winner_smallest`` at step 5, and an early-stop bound one too large failed ``a_early_stop`` at step 5.
In the proof, the tasks that read the unit (steps 0, 1, 6, 8 and 9) were run on each fault. The first,
second and fourth faults end ``prove_order`` in UNKNOWN, and the third ends ``prove`` in UNKNOWN, each
with a counterexample to the induction, because the first failing trace is longer than the depth of
the task. The other tasks passed, ``prove`` among them for the faults that step 0 catches, since it
takes step 0 as given. Steps 2 to 5 and 7 concern the property module alone and were not run on the
faults. In the simulator, ``list_s1`` failed on each fault, both in the testbench's reference and in the
bound module (``a_tie_order``, ``a_flag_inherited``, ``a_winner`` and ``a_early_stop`` among others).
A copy of ``ff_list`` that keeps candidate 2r instead of 2r + d at a check, made by giving the unit
the magnitude of every leaf LLR at a check, failed ``list_s1`` at 839 selections of checks with eight
live slots, in the testbench's reference and in ``a_check_placement``, ``a_kept_set`` and
``a_kept_metrics``. The proof was not run on it.

Gate-level runs
---------------

``make gls`` runs the top-level testbench on the netlists that ``make synth`` writes for ``ff_scf_ue``
and ``ff_scf_ue2``. The netlist is simulated with the standard-cell Verilog models of the ASAP7 kit
(the RVT files and the empty models of the physical-only cells) and the simulation models of the
SRAM macros in ``dv/models``. Specify blocks are off, so the run has zero delays and checks no timing.
The simulator runs in four states and draws no random start, so every flop and memory word starts
unknown and only the reset makes it known. The target fails when a netlist is missing or older than
any RTL source, when a test fails or times out, and when a log lacks the pass line.

The file lists ``ff_scf_ue_gate_tb.f`` and ``ff_scf_ue2_gate_tb.f`` build the same testbench as the
RTL tests with ``FF_TB_GATE`` defined. They read ``ff_pkg`` and ``ff_tables_pkg`` for the types and
tables, and no RTL module. The tests are listed in ``dv/tb/tests_gate.list``. Each runs the stimulus
of the RTL test named after its prefix, without the expectations that need the observation points.

========================================  ============================================================
Test                                      Stimulus and what it must show
========================================  ============================================================
gls_smoke, gls2_smoke                     ``tb_smoke``, ``tb2_smoke``: one L = 8, A = 40 DCI must be found
gls_n512, gls2_n512                       ``tb_n512``, ``tb2_n512``: directed DCIs at L = 4, 8 and 16, each
                                          valid one must be found
gls_list_n512, gls2_list_n512             ``tb_list_n512``, ``tb2_list_n512``: the same in list mode, with
                                          the vector files of the Python list decoder
gls_flip_crc                              ``tb_flip_crc``: a retry that flips a CRC bit must pass, then a
                                          noise occasion at T = 8
gls2_dup_levels                           ``tb2_dup_levels``: one DCI at L = 16 and 8, exactly one DUPLICATE
gls_registers, gls2_registers             ``tb_registers``, ``tb2_registers``
gls_stream_errors, gls2_stream_errors     ``tb_stream_errors``, ``tb2_stream_errors``
gls_quiesce_irq                           ``tb_quiesce_irq``: QUIESCE, STATUS and every interrupt source
gls2_slow_reader                          ``tb2_slow_reader``: a slow ring reader with 13- and
                                          64-hypothesis occasions queued
gls_dr_slow_reader                        ``tb_dr_slow_reader``: a slow window reader with 13- and
                                          64-hypothesis occasions queued, the reorder buffer full
gls_dr_deadline_cut                       ``tb_dr_deadline_cut``: three deadline-cut occasions back to
                                          back, whose skipped records fill the reorder buffer
gls2_dr_ring_full                         ``tb2_dr_ring_full``: a ring of four records kept full, with
                                          response latency of 20 to 600 cycles, the reorder buffer full
gls2_ring_error                           ``tb2_ring_error``: SLVERR and DECERR responses with records
                                          staged and written again, the reorder buffer full
========================================  ============================================================

Every check made at the ports stays on. Each record read from the FIFO window or the ring is compared
in all eight words with the record that the model retired in that position, so its status, attempts,
stop and flipped bits, payload, stamp and completion cycle are checked against the model. Record
order, the duplicate rule, the deadline on completion cycles, the generator's outcome of every
hypothesis, ``+MUST_FIND``, TREADY against the bank ownership rules in every cycle, PSLVERR and the
wait states of every access, ERR at the end and, in ``ff_scf_ue2``, every check of the memory
responder are kept. Under ``FF_TB_GATE`` the testbench also asserts at every clock edge that TREADY,
PREADY, PSLVERR and ``irq_o``, and in ``ff_scf_ue2`` AWVALID, WVALID and BREADY, are neither X nor Z.
The clock starts after the reset has fallen, so these assertions hold from the first edge in reset
on. PRDATA must be known in every completed read, and the AW and W payloads while their valid is
high. In every run, gate-level or not, a record read with an X or Z bit fails.

The netlist has no ``dut.mon``, so the gate-level run cannot observe the following:

- prep starts, record writes into the reorder buffer, occasion aborts, and the attempt starts,
  decisions, stops and aborts of each core, which the RTL runs compare with the model in every cycle;
- the list selections, with the parent, bit, PM and flag of every slot, so a list attempt is checked
  through its record alone;
- the occasion start, so the model starts each occasion in the first cycle that the start rule
  allows, and a netlist that started in another cycle would show it only through the records;
- the retire into the duplicate check. The model predicts it from the window reads, AWVALID and the
  write responses as in the RTL runs, and a retire in another cycle shows through the records, since
  a full reorder buffer holds back the prep stage and so moves the completion cycles, and in
  ``ff_scf_ue`` through the FIFO level of every STATUS read;
- the invariants built on attempts: one attempt per core at a time, the retry order, no attempt
  ending after the deadline, and the attempt lengths against the generator's schedule;
- the checks of a FOUND or DUPLICATE record that rest on the bits its passing attempt decided: the
  payload against those bits, the full CRC24C under the reported RNTI, no lower enabled entry
  matching, and the reported entry enabled.

Tests that wait for a monitor event (aborts aimed at a phase, resets in a prep or an attempt, the arm
race, the measurements) or that require one through an ``+EXPECT_`` plusarg, such as an empty-mask
stop or attempts on both cores, cannot run at gate level. The tests whose reorder buffer fills run
with ``+EXPECT_ROB_FULL``, so each fails unless all eight reorder slots were taken in some cycle.

For release 1.1, ``make gls JOBS=2`` ran on the netlists that ``make synth`` wrote of the release RTL
(375,700 cells for ``ff_scf_ue`` and 698,973 for ``ff_scf_ue2``), on a shared eight-core machine at a
load average between 13 and 19, beside two layout runs. All 18 tests passed, and the target took 5
minutes 7 seconds.
Each time below includes the vector generation and the compile of the netlist, which every test does
afresh. The target needs the netlists of ``make synth``, and neither runs in CI.

=======================  ======  =======  =====================================================
Test                     Result  Seconds  Records read
=======================  ======  =======  =====================================================
gls_smoke                pass    12
gls_n512                 pass    22
gls_flip_crc             pass    31
gls_registers            pass    14
gls_stream_errors        pass    29
gls_quiesce_irq          pass    14
gls_dr_slow_reader       pass    65       82, the reorder buffer full in 9,834 cycles
gls_dr_deadline_cut      pass    29       96, the reorder buffer full in 401 cycles
gls_list_n512            pass    25       24 in 12 list occasions, 12 of them FOUND
gls2_smoke               pass    17
gls2_n512                pass    36
gls2_dup_levels          pass    17
gls2_registers           pass    32
gls2_stream_errors       pass    58
gls2_slow_reader         pass    91
gls2_dr_ring_full        pass    33       48, the reorder buffer full in 5,707 cycles
gls2_ring_error          pass    45       74, the reorder buffer full in 1,562 cycles
gls2_list_n512           pass    27       24 in 12 list occasions, 12 of them FOUND
=======================  ======  =======  =====================================================

Layout and equivalence
----------------------

``make pnr`` lays out ``ff_scf_ue`` and ``ff_scf_ue2`` whole from the netlists of ``make synth``, with
the stock layout flow and the settings of ``syn/config.mk``. The period is 2,083 ps, and every port
except ``clk_i`` has a minimum and a maximum delay. Setup is repaired at the slow corner and hold at
the slow and the fast corner, before routing on estimated wires and after routing on extracted ones,
with the margins and hooks given in the design description, section Layout.
``syn/pnr_figures.tcl`` writes the figures of each corner, the routed nets and the clock
after the final report, and ``scripts/pnr_report.py`` fails the layout unless every net is routed,
the router reports no DRC violation and neither corner has negative setup or hold slack.

``make pnr`` then runs ``make lec``, which proves each routed netlist equal to the reference that
synthesis writes of its RTL, with the macros compared at their pins. Only a proof counts, and a run
that ends without an answer or runs out of its time budget fails. ``make pnr`` is not part of CI. The
figures of the layouts are in the design description, section Layout.

Release 1.0
-----------

The release RTL is the RTL of the commit that the README calls release 1.0. These runs were made on
it, and each passed.

===========================  ==============================================================================
Run                          Result
===========================  ==============================================================================
``make lint``                Verilator ``-Wall`` and slang clean on both builds
``make test``                236 passed, 0 failed, with no expected failure
``make elab``                no latch, loop, undriven or multiply driven net in either build
``make formal``              every proof and cover task passed
``make coverage``            97.3% of line points, 98.4% of branch points, 103 of 103 cover points hit, 3 excluded
``make noise-stats``         mean plus three standard errors at most 0.5964 at the four points
``make mutants``             29 of 32 killed, ``m029`` proved equal, ``m025`` and ``m037`` waived
``make mutant-proofs``       ``m029`` proved equal, ``m025`` and ``m037`` shown equal from reset
``make bler``                fixed point within 0.02 dB of double precision, T = 8 gains 0.70 to 0.90 dB
``make synth``               no negative slack in ``ff_scf_ue``, ``ff_scf_ue2`` or ``ff_sc_core``
``make pnr``                 both tops laid out whole, every net routed, no router DRC violation, no
                             negative setup or hold slack at either corner
``make lec``                 both routed netlists proved equal to the RTL
``make gls``                 8 of 8 tests of each build passed, two in each build with the reorder buffer full
===========================  ==============================================================================

The first eight make up ``.ci/run``, which was run on a clean clone of the release commit with an empty
HOME. Not run for the release: a DRC or LVS check beyond the router's own, a gate-level run of the
routed netlists or with delays, and a static timing run at corners other than the two of the layout.


Release 1.1
-----------

The release RTL is the RTL with one datapath per core, the same for both builds. No file of ``rtl/``
changed after the runs below, which were made on it.

===========================  ==============================================================================
Run                          Result
===========================  ==============================================================================
``make lint``                Verilator ``-Wall`` and slang clean on both builds
``make test``                345 passed, 0 failed, with no expected failure
``make elab``                no latch, loop, undriven or multiply driven net in either build
``make formal``              every proof and cover task passed, the 18 tasks of ``ff_list`` and the
                             stage-pointer proof of ``ff_sc_dp`` included
``make coverage``            345 tests passed; 97.5% of line points, 98.1% of branch points, 128 of
                             128 cover points hit, 7 excluded
``make noise-stats``         mean plus three standard errors at most 0.5964 at the four points
``make noise-stats-list``    mean plus three standard errors at most 0.5709 at the four points, 0 FOUND in 80,000 draws
``make mutants``             60 rows: 50 killed, 8 proved equal, ``m025`` and ``m037`` waived
``make mutant-proofs``       every one of the 10 mutant proofs and the three port-rule proofs passed
``make synth``               no negative slack: ``ff_scf_ue`` +295.4 ps, 375,700 cells; ``ff_scf_ue2``
                             +214.9 ps, 698,973 cells; ``ff_sc_core`` +425.9 ps, 322,871 cells
``make pnr``                 both tops laid out whole, every net routed, no router DRC violation, no
                             negative setup or hold slack at either corner (figures in the design
                             description, section Layout)
``make lec``                 both routed netlists proved equal to the RTL
``make gls``                 9 of 9 tests of each build passed, one list occasion and two with the reorder
                             buffer full in each build
===========================  ==============================================================================

The first nine make up ``.ci/run``, which ran on a clean clone with an empty HOME, on eight cores
beside the layout and equivalence runs, and took 96 minutes. Every stage passed but ``make
mutant-proofs``, which ran in the background beside the coverage runs, where the proof of ``m067``
spent 9 of its 10 minutes reading ``ff_sc_dp`` twice and ran out of time, so the proofs after it did
not run. ``.ci/run`` now runs the proofs last and alone, and the row above is from ``make
mutant-proofs`` run alone on the same RTL (every proof passed, 15 minutes 18 seconds at a load average
between 2 and 6, beside an equivalence run). The commits after that run change only ``.ci/run`` and
documents. ``make synth`` and ``make gls`` ran before the mutant draw and the layout hook, which
change no file of ``rtl/``.

The first layout of ``ff_scf_ue2`` missed setup at the slow corner by 5.4 ps, at an APB input path into
``ff_csr``. The second, with the setup repair after global route (``syn/pnr_setup.tcl``), passed, and
``ff_scf_ue`` was laid out again with it. The first ``make lec`` of ``ff_scf_ue`` on that layout ended
without an answer (exit 2) after the system had stopped one equivalence process for lack of memory
beside the layout and CI runs. Run again with more memory free, it proved the netlist equal in 9
minutes.

The same runs, but for the mutant draw over the shared units and the list-mode reset tests, were made
on the RTL with a datapath per mode before the datapath was shared, and passed. ``make bler`` was not
run again for release 1.1. Not run for the release: a DRC or LVS check beyond the router's own, a
gate-level run of the routed netlists or with delays, and a static timing run at corners other than
the two of the layout.

List checks of CRC bits 8 to 23
-------------------------------

The RTL with the list checks and the hold repair of both layout hooks to their margin was run as
follows. ``.ci/run`` ran on a clean clone of the RTL commit that keeps the live count at a check, with
an empty HOME, confined to four cores beside the two layouts, and passed in 2,135 s: 339 passed and 0
failed in ``make test``, 97.5% of line points and 98.1% of branch points, 130 of 130 cover points with
9 excluded, 50 mutants killed, 8 proved and 2 waived, and the recorded proofs current. The tests of
the stop at a check before the last and of the winner order (``tb_stop_check``, ``tb_winner_order`` and
their ``tb2_`` forms) were added after that clone and were run on their own. ``make release-regression``
passed on the RTL before the live-count commit. ``make synth``, ``make pnr``, ``make lec`` and ``make
gls`` ran on the final RTL: synthesis passed its slack checks and the register budget of 60,000 that
then stood, both routed netlists were proved equal, 9 of 9 gate-level tests of each build passed, and
the layout of ``ff_scf_ue`` missed hold at the fast corner by 0.7 ps. ``make bler`` ran in list mode
only, and ``make mutant-proofs`` ran only for the five proofs whose files changed.

Hold repair on routed wires
---------------------------

The layout flow gained the timing repair after detailed routing, and the register budget of the core
was set to the plan's 56,000. No file of ``rtl/`` changed. On the RTL of the list checks these runs
were made on an eight-core machine. ``make synth`` gave no negative slack in any of its three runs and
failed on the budget alone (57,350 registers). ``make pnr`` laid out both tops side by side, four
threads each, in 9 and 23 minutes, with every figure passing (design description, section Layout).
The repair after routing found a worst hold slack of -0.7 ps at the fast corner in ``ff_scf_ue`` and
+8.0 ps in ``ff_scf_ue2``, inserted 45 hold buffers in each, and left +19.5 and +23.8 ps after the
final extraction. ``make lec`` proved both routed netlists equal in 14 minutes, and ``make gls``
passed 9 of 9 tests of each build. ``.ci/run`` ran twice on a clean clone of the commit before the one
that adds this record, which changes documents only, with an empty HOME and nothing else running: on
eight cores it passed in 26 minutes 42 seconds, and confined to two cores in 61 minutes 35 seconds,
each with 343 tests passed and 0 failed, 97.5% of line points and 98.1% of branch points, 132 of 132
cover points with 7 excluded, and 50 mutants killed, 8 proved and 2 waived.
``make mutant-proofs``, ``make release-regression`` and ``make bler`` were not run, since no RTL,
proof, test or model file changed.

Node flags read from the input set
----------------------------------

The two step controllers read the node flags of the attempt's set in place of a copy taken at start,
and the release targets gained the checks of the final wires, the untimed corner, the clock
uncertainty and the failed constraint, and ``make pnr`` runs ``make gls``. On an eight-core machine,
``make test`` passed 343 of 343 tests, ``make lint`` passed, the mutants of the two controllers
(``m028``, ``m046``, ``m052``, ``m055``, ``m056`` and ``m060``) were killed or proved as before at
their new lines, and ``make mutant-proofs`` ran the four proofs whose files changed (``m025``,
``m046``, ``m052`` and ``m062``), which passed and were recorded. On a clean clone of the RTL and
script commits, plain ``make synth`` passed in 11 minutes (``ff_sc_core`` at 54,812 registers and
+392.8 ps, ``ff_scf_ue`` at +292.4 ps and ``ff_scf_ue2`` at +99.8 ps), and plain ``make pnr`` then
passed in 72 minutes: both layouts one after the other on four threads, every figure passing (design
description, section Layout), both routed netlists proved equal, and 9 of 9 gate-level tests of each
build. ``make release-regression``, ``make bler`` and ``make coverage-full`` were not run.

Not yet covered
---------------

- List mode is checked by the unit, model and top-level tests of ``make test`` and by the late-prep
  properties of the deadline proof, and at gate level by ``gls_list_n512`` and ``gls2_list_n512``. At
  gate level a list attempt shows only through its records, so no gate-level run checks the list
  selections, and no list test with noise, flagged stops, ties or the early stop runs on a netlist.
- The early stop is measured on the uniform noise of ``make noise-stats-list``. Noise-only input at the
  scale of a real receiver near the 1% point has small LLRs, which the rule seldom stops, and the mean
  list attempt there stays at 0.72 to 0.83 of L_full(list). That figure comes from a run of the Python
  list decoder that no make target repeats.

- The scheduler proof abstracts the hypothesis iterator by rules (``m_iter_rules``) that the proof of
  the iterator does not derive. The unit tests check them against the real iterator, and the cores'
  verdict rule is assumed. The cover task of the scheduler runs in the two-core configuration only.
- Several cover points are hit by one test alone (the abort phases, the FIFO full with the reader
  stopped, the responder's ring points, the attempt timing cases), so a change to that test's stimulus
  fails the gate.
- The gate-level runs use the synthesized netlist, not a routed one, and take no delays from the
  layout. No DRC or LVS check beyond the router's own was run on the layouts.
- The proofs of ``m025`` and ``m062`` cut every unit below ``ff_sc_core``, so they cover any leaf
  timing, LLRs, decided bits and verdicts that those units could give, and show the mutant equal in
  the qualified fields only. The port rules of ``ff_psum``, ``ff_crc`` and ``ff_sc_dp`` that the cuts
  rest on are proved (section Mutants) with each undefined mux input of the RTL read as the other
  input of its mux, as are the proofs of ``m067`` and ``m068``.
- The noise-only ratio of ``make noise-stats`` comes from the same Python decoder, tied to the RTL
  the same way. Its uniform integer LLRs follow ``model_stats``, not a channel model.
- In ``ff_scf_ue2`` the model takes the cycles in which bursts are issued and answered from the ports,
  so the issue cycle and the W beats are checked by the memory responder against the ring writer's
  rules and are not predicted. The cycles of the sinks' interrupt and ERR events are not compared with
  the model at the top level.
- The first step of an attempt is a g step when the root's left child is Rate-0. No code of the
  specification produces that case, so no test runs that branch of the core, and it is excluded
  from the coverage figures in both modes.
- The check of STATUS in the first cycle after reset in the ``reset`` scenario probably starts its
  transfer one cycle late, because of the order in which the testbench releases the reset. The
  ``reset_access`` checks of ``regs_reset_s1``, ``tb_abort_after_reset`` and ``tb2_reset_bursts`` time
  that cycle exactly.
- The BLER figures come from the Python fixed-point decoder in ``bler.py``, not from the RTL. The RTL
  is tied to that decoder through the reference model, against which ``py_model_trace_s1`` and
  ``py_model_trace_s2`` check the decoder bit for bit, and through the per-record comparison of the
  vector tests.


Deliberate faults of the list-mode tests
----------------------------------------

The faults below are deliberate test bugs, each a one-line change applied to a scratch copy of
``rtl/`` and never to the product RTL.

Every top-level list test of both builds was run against at least one fault: the ``tb_list_*`` and
``tb_measure_list`` lines of ``dv/tb/tests.list`` and the ``tb2_list_*`` and ``tb2_measure_list``
lines of ``dv/tb/tests_ue2.list``, 41 tests in all before the ``abort_select`` tests were added.
Each fault was applied to a copy of the tree, and the tests of its row were run there with
``scripts/run_tests.sh`` through ``ROOT``. A test kills a fault when the simulator reports a failed
assertion or the testbench fails on its own check or cycle watchdog. Every faulty copy compiled, and
no run reached the wall-clock limit. A test named without its prefix in the table was run in both
builds, as ``tb_list_*`` and ``tb2_list_*`` (``measure_list`` stands for ``tb_measure_list`` and
``tb2_measure_list``), and "all 41" names the whole set.

The campaign was run on an earlier RTL, before the early stop, on which all 41 tests pass without a
fault. The ``abort_select`` tests were written after the campaign to close the gap of the ``ff_scl``
fault, and were run against that fault alone on a later RTL that had the early stop, on which both
pass without a fault. Neither run was repeated on the release RTL. It differs from the first in the
early stop and from both in the second selection cycle of ``ff_list``, which now picks slot metrics
and flags from registered candidates, so the line of the winner fault (``winner_d``) no longer exists.
All of these RTLs had a datapath, partial sums and CRC of their own for each mode. The logic of the
faults in the list CRC and list sums now stands in ``ff_crc`` and ``ff_psum``, and the assertion
``a_split_in_run`` in ``ff_crc``. The table records what the tests caught on those earlier RTLs and
names the files as they were then.

.. list-table::
   :header-rows: 1
   :widths: 14 36 22 28

   * - File
     - Change
     - Tests run
     - Result
   * - ``ff_list.sv``
     - A tie between two slots goes to the higher slot (one subtracted from ``total``)
     - ties, tie_end, two_rnti
     - All 6 killed by the list observer, on the slot order
   * - ``ff_list.sv``
     - A child no longer inherits its parent's flag (``flag_q[p]`` dropped from ``child_flag``)
     - rescue, random_1, random_2, noise
     - All 8 killed by the list observer, on a lost flag
   * - ``ff_list.sv``
     - The Rate-0 penalty is dropped (``pm_charged`` keeps ``pm_q``)
     - n512, n128_n256, rep_saturation, measure_list
     - All 8 killed by the scoreboard, on a selection
   * - ``ff_list.sv``
     - The winner is always slot 0 (``winner_d`` set to 0)
     - All 41
     - tie_end killed in both builds by ``a_winner_open`` and the scoreboard's record check, the other
       39 survived
   * - ``ff_list_crc.sv`` (now ``ff_crc.sv``)
     - A parity fail is ignored (``child_fail_o`` held low on plain CRC bits)
     - flagged_parity, noise
     - All 4 killed by the scoreboard, on a selection
   * - ``ff_list_crc.sv`` (now ``ff_crc.sv``)
     - An empty RNTI mask is ignored (``child_fail_o`` held low on RNTI bits)
     - flagged_mask, two_rnti
     - All 4 killed by the scoreboard, on a selection
   * - ``ff_list_ctrl.sv``
     - One selection cycle instead of two (``gap_q`` loaded with ``SelectCycles - 1``)
     - lengths, deadline_fits, deadline_cut, abort
     - All 8 killed by ``a_leaf_then_selection``
   * - ``ff_list_ctrl.sv``
     - The walk runs on through a halt (``halt_i`` dropped from its stop condition)
     - abort
     - Both killed by ``a_split_in_run`` of ``ff_list_crc`` (now of ``ff_crc``)
   * - ``ff_list_sums.sv`` (now ``ff_psum.sv``)
     - The parent's row is not copied (``beta_q[r]`` read in place of the parent's row)
     - dup_levels, rescue, tb2_list_out_of_order
     - All 5 killed by the scoreboard, on a selection
   * - ``ff_scl.sv``
     - An abort no longer cancels the row copies (``!abort_i`` dropped from ``leaf_pipe_q``)
     - All 41, abort_select
     - All 41 survived. abort_select killed in both builds by ``a_select_follows_leaf``, in its run
       with ta in the first selection cycle
   * - ``ff_sc_core.sv``
     - The list engine's abort input is tied low
     - abort
     - Both killed by the scoreboard, on a selection after the abort
   * - ``ff_hyp_sched.sv``
     - A late prep is taken one cycle early (one added to the prep length in ``late_ok``)
     - All 41
     - 25 killed by the scoreboard, on a prep start. Survived in both builds: flagged_mask,
       flagged_parity, rescue, tie_end, two_rnti. Survived in ue2 alone: n512, n128_n256,
       rep_saturation, abort, from_flip. Survived in ue alone: to_flip
   * - ``ff_frozen.sv``
     - MODE is not latched into the set (``dec_mode_q`` keeps its old value)
     - from_flip, to_flip
     - All 4 killed by the list observer, on a decision in a list attempt
   * - ``ff_frozen_len.sv``
     - The list L_full is one cycle short (one subtracted from ``l_list``)
     - lengths, deadline_fits, deadline_cut
     - All 6 killed by the scoreboard, on a prep start
   * - ``ff_frozen_len.sv``
     - The list L_full is one cycle long (one added to ``l_list``)
     - lengths, deadline_fits, deadline_cut
     - All 6 killed by the scoreboard, on a prep start

Each of the 41 tests kills at least one fault. The flagged tests are killed by their own fault alone
(``flagged_parity`` by the ignored parity fail and ``flagged_mask`` by the ignored empty mask), as are
``tb2_list_n512``, ``tb2_list_n128_n256`` and ``tb2_list_rep_saturation`` (by the dropped Rate-0
penalty) and the mode change tests of one build each (``tb_list_to_flip`` and ``tb2_list_from_flip``,
by the unlatched MODE).

The fault in ``ff_scl`` survives the 41 tests because the one abort of the ``abort`` tests never
falls in a list leaf's cycle or the cycle after it, where ``a_select_follows_leaf`` would see a
selection without its leaf. The ``abort_select`` tests place ta in the first and then the second
selection cycle of a split with eight live slots on core 0 and set 0, and then decode a list
occasion and an SC-flip occasion there. The first run kills the fault through that assertion alone.
The scoreboard, the list observer and the two occasions that follow see no difference, and the run
with ta in the second selection cycle fires no check. The kill therefore rests on an assertion of
the design, and the testbench alone does not see this fault.

The winner fault is caught only in the ``tie_end`` tests, because no other test ends a passing list
attempt with slot 0 flagged. The unit tests of ``dv/unit/list`` and ``dv/unit/sc_core`` were not run
against these faults.
