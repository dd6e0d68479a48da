Design review
=============

The architecture was reviewed before design by reviewers who took no part in it, working concrete
cases through it. A second reading of the plan against the requirements followed. Each row gives the
failing case found, its severity, the fix now in the specification or the reason for none, and the
test or run that covers it. Where the covering test is not yet written, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A deadline-cut occasion never reaches its last prep, so its bank is never released. Two such
       occasions hold both banks and the stream stalls forever. An occasion with no valid hypothesis
       does the same.
     - high
     - The running occasion releases its bank exactly once, when its last hypothesis leaves the prep
       stage, whatever the outcome, and in occasion cycle 1 when no hypothesis is valid.
     - ``tb_dr_deadline_cut``, ``tb_dr_all_invalid``
   * - DR-2
     - An abort of occasion n after its last prep frees the bank that occasion n+2 is filling.
     - high
     - Each bank carries its owning occasion's number, and a release names the occasion. An abort
       releases the bank only if the occasion has not released it before.
     - ``tb_abort_released``, ``tb2_abort_released``, ``tb_abort_filling``, ``model_selftest_s1``,
       ``model_selftest_s2``
   * - DR-3
     - An abort that names no occasion aborts the wrong one when written at an occasion boundary.
     - high
     - ABORT carries an occasion number, is accepted only for an occasion that started before the write
       and has not finished, and takes effect two cycles after the write. A verdict before that cycle
       keeps its outcome.
     - ``tb_abort_start_cycle``, ``tb_abort_last_record``, ``tb_abort_not_running``,
       ``tb_abort_verdict_end``, ``tb_abort_verdict_retry``, ``tb_abort_attempt_end``
   * - DR-4
     - A reset in mid-stream, with the demapper not reset, makes the tail of the cut occasion look like
       a whole occasion and shifts the pairing of arms and occasions.
     - high
     - TUSER marks the first beat. After reset or a stream error the intake drops beats until the next
       first beat.
     - ``tb_dr_reset_stream``, ``regs_reset_s1``
   * - DR-5
     - A reset of the dual-core build during a ring burst leaves the memory side out of step.
     - high
     - The AXI4 subordinate shares the reset, and a block-only reset is allowed only after QUIESCE
       reports idle, which covers every outstanding response.
     - ``tb2_reset_bursts``, ``tb2_reset_idle``, ``ring_wr_reset_s1``, ``ring_wr_reset_s2``
   * - DR-6
     - Records waiting in the reorder buffer took the next occasion's stamp and sizes.
     - high
     - Records are built complete in the scheduler, and reorder slots follow a free-running sequence
       number.
     - ``tb_dr_slow_reader``
   * - DR-7
     - A ring record issued but not yet answered lets a later record overwrite an unread slot.
     - high
     - The ring counts a record from the cycle its burst is issued, and RING_WR advances in order on
       each OKAY.
     - ``tb2_dr_ring_full`` (ring of 4 kept full with B latency 20 to 600), ``ring_wr_full_s1`` and
       ``ring_wr_full_s2`` (ring of 4 kept full with B latency 20 to 300)
   * - DR-8
     - The noise-only mean attempt length came to 0.63 to 0.68 of a full attempt, against 0.60.
     - high
     - S + D is at most 4 and single-child steps are merged, later S = 1 and D = 1 with pairs through
       the nodes of stages 1 to 5 that are neither Rate-0 nor Rate-1. The figure is measured by the
       reference model and the Python decoder, and a miss is listed as a known issue.
     - ``model_stats``, ``test_lengths`` of ``make py-check`` (run by ``make test``),
       ``make noise-stats``
   * - DR-9
     - Prep at one macro word a cycle and a serial frozen-set scan could not keep two cores busy.
     - high
     - Two macros per bank give 12 LLRs a cycle, the reliability scan takes 16 entries a cycle and
       L_full comes from population counts.
     - ``tb_measure`` and ``tb2_measure`` (occasion time and core and prep idle cycles in both builds)
   * - DR-10
     - The step loop with textbook min-sum came to 2.1 to 2.4 ns against 2.08 ns.
     - medium
     - f by parallel sign compares, g with both saturated sums and a late select, the step sequence
       computed ahead.
     - ``make synth``, which fails on a negative worst slack of ``ff_sc_core`` at 2,083 ps
   * - DR-11
     - With a stopped reader, records wait for reorder slots and start cycles depend on the reader.
     - low
     - Kept as backpressure by design. Nothing is lost, no attempt is stretched, and the reference model
       predicts the retire cycles from the window reads.
     - ``tb_dr_reader_stop``
   * - DR-12
     - About 18,000 flops per core and arrays near 4,096 bits were not budgeted.
     - low
     - Each core array is at most 4,096 bits. The core is budgeted at 56,000 registers, the plan's
       estimates of about 18,000 flops per core and about 38,000 more for the list mode. Those
       estimates leave out the pipeline and control registers. The step controllers read the node flags
       of their set rather than a copy, which keeps the core within the budget.
     - ``make synth``, which fails when ``ff_sc_core`` synthesizes to more registers than its budget

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - Bank 0 owned, bank 1 filling, and a first beat arrives. If accepted with nowhere to go, the
       beat is lost, the next occasion is dropped and every later arm pairs with the wrong LLRs.
     - high
     - The first beat is taken into a one-beat holding register, the filling occasion closes with
       STREAM_MARKER, TREADY stays low until the bank is released, and the held beat starts the new
       occasion.
     - ``tb_dr_bank_hold``, ``llr_buf_s1``
   * - R2-2
     - A merged step of a 64-LLR node and its 32-LLR child needs 96 elements and two operations in
       series, beyond 64 elements and a one-operation budget.
     - high
     - Merges are limited to nodes at stage 5 or below, so a merged cycle uses at most 48 elements. The
       two-operation path is synthesized at the slow corner.
     - ``make synth`` (worst slack of ``ff_sc_core``), ``model_stats``

Findings of the retry, abort and dual-core work
-----------------------------------------------

These cases came up while the specification of flip retries, abort, the duplicate check and the
ring writer was written and while its units, the model and the tests were built. They were not found
by a separate review.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - With T = 8 and a hypothesis that fails nine full attempts, a core that runs every retry before
       the next hypothesis starts that hypothesis's first attempt about 9 x 364 cycles after its LLRs
       were ready, far past 1,200.
     - high
     - A core takes the set that became ready first, so it alternates between its two input sets, and
       each set keeps its own flip list. An attempt waits for at most one attempt of the other set.
     - ``tb_measure_retry``, ``tb2_measure_retry``, ``hyp_sched_retry``, ``hyp_sched_retry_random_s1``,
       ``hyp_sched_retry_random_s2``, ``hyp_sched_ue2_retry_random``, the ``dispatch`` proof of
       ``make formal``
   * - R3-2
     - For L = 1 and K = 108 every position outside the pre-frozen set is an information bit, bit 0
       included, so a flipped bit of 0 in a record cannot mean "no flip".
     - low
     - The record's attempt count tells a retry from a first attempt, and the flipped bit is read only
       when attempts exceed one.
     - ``sc_core_fixed``, whose L = 1, A = 84 case (K = 108) has a first retry that flips bit 0 and
       checks the flipped bit of every attempt, 0 for the first
   * - R3-3
     - The ring writer gets SLVERR for record k while record k + 1 is outstanding. If software clears
       RING_ERROR before k + 1's OKAY arrives, that OKAY advances RING_WR over the failed record.
     - high
     - The responses of every burst outstanding at an error are discarded whenever they arrive, and
       the writer issues again only after the last of them.
     - ``ring_wr_error_s1`` and ``ring_wr_error_s2`` (each fails unless the OKAY of a discarded
       burst arrives after RING_ERROR is cleared and leaves RING_WR in place, and ends with a directed
       case of it), ``tb2_ring_error``, ``tb2_random_axi_errors``
   * - R3-4
     - An abort in the last cycles of a prep leaves rate recovery's registered channel write and a
       stale frozen-set done flag, which a later prep of the same set could meet.
     - medium
     - Every prep stage clears its valid bits on abort, outputs are gated in the abort cycle, and a
       later prep starts with a clearing write of the whole set. Assertions check one done per prep.
     - ``rate_rec_s1``, ``rate_rec_s2``, ``frozen_s1``, ``frozen_s2``, and the abort cases of
       ``sc_core_fixed``, ``sc_core_rand2``, ``sc_core_rand3`` and ``sc_core_t3``
   * - R3-5
     - A verdict in the cycle before an abort takes effect either ends its hypothesis or leads to a
       retry, and the plan did not say which record each gets.
     - medium
     - A verdict that ends its hypothesis keeps its record, and one that would lead to a retry makes
       the hypothesis ABORTED.
     - ``tb_abort_verdict_end``, ``tb_abort_verdict_retry``, ``tb_abort_attempt_end``

Review of the retry, abort and dual-core specification
------------------------------------------------------

The specification of flip retries, abort, the duplicate check and the ring writer was then reviewed by
a reviewer who took no part in it and was given only the requirements and the interface
specification. The cases worked included an abort against a retry's verdict, a duplicate across an
abort, a full ring with a reset, and the alternation of input sets at the deadline. The seven faults
below were reported with their failing cases. The reviewer also worked the abort timing table, a
verdict in the cycle before the abort, the error rollback of the ring writer, the ring-full rule and
the alternation at the deadline without finding a fault.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - A retry that would be cut, or a set that would be skipped, in the cycle ta in which an abort
       takes effect, could get both a RETRIES_CUT or DEADLINE_SKIPPED record and an ABORTED one,
       because the abort rule barred attempt starts only.
     - high
     - No dispatch decision (start, skip or cut) is made for the occasion from ta on. The dispatch
       unit already behaved so, and an assertion now checks it.
     - ``tb_rv_abort_cut``, ``tb_rv_abort_skip``, ``tb2_rv_abort_cut``, ``hyp_sched_abort_dispatch``
   * - R4-2
     - A ring range that answers every burst with DECERR kept its record staged forever. RING_BASE
       could not be moved while a record was staged, a reset of the block alone is not allowed then,
       so the occasion never finished and TREADY stayed low.
     - high
     - RING_BASE and RING_SIZE writes are also accepted while RING_ERROR is set, no burst is
       outstanding and RING_WR equals RING_RD. The staged records go to the new ring once RING_ERROR
       is cleared.
     - ``tb2_rv_ring_move``, ``ring_wr_error_move``
   * - R4-3
     - The cycle from taking a record to issuing its burst was not given, so a RING_BASE write in the
       take cycle could send the record to either ring, and the retire cycles under FIFO backpressure
       were open.
     - high
     - A record taken in cycle c is staged, or held by the FIFO writer, from c + 1, and its burst or
       first word comes in c + 1 at the earliest. A RING_BASE write in the take cycle is decided on
       the staging before the take and sends the record to the new ring.
     - ``tb_rv_fifo_take``, ``tb2_rv_ring_take``, ``tb2_rv_ring_retire``
   * - R4-4
     - The duplicate table was emptied on a change of occasion number. After 255 occasions without
       hypotheses the number repeats, and a valid DCI of the new occasion was reported as DUPLICATE
       of one found 256 occasions before.
     - high
     - The table is emptied when a record of hypothesis 0 arrives, which is the first record of every
       occasion that has hypotheses.
     - ``tb_rv_dup_wrap``, ``tb2_rv_dup_wrap``, ``dup_s1``
   * - R4-5
     - Several records written in one cycle share the single record-write field of the observation
       points, and the text did not say whether the others were shown later or dropped.
     - medium
     - The observation point shows the first write in the stated order and never the others.
     - ``tb2_rv_record_lanes``
   * - R4-6
     - Reorder-buffer occupancy and retire order were not defined for records of two occasions, so
       prep and attempt start cycles of the next occasion were open.
     - medium
     - One reorder buffer serves every occasion. A record counts from the prep-stage decision on its
       hypothesis until it retires, and records retire by occasion, then by hypothesis.
     - ``tb_rv_rob_share``, ``tb2_rv_rob_wait``, ``hyp_sched_rob_shared``
   * - R4-7
     - With the duplicate table full, a record was passed unchecked before it was compared, so the
       same DCI found at a second aggregation level was reported twice.
     - low
     - The record is compared with the table first, and only a record that matches no entry and
       cannot be entered passes unchecked.
     - ``tb_rv_dup_full_match``, ``tb2_rv_dup_full_match``, ``tb_dup_full``, ``tb2_dup_full``,
       ``dup_s1``

Review of the paired step schedule
----------------------------------

The step schedule was changed to pair the step into a node with the first step out of it, to shorten
the walk through the sparse part of the tree. The changed sections Steps and Attempt timing were
reviewed by a reviewer who took no part in them, given only the requirements and the interface
specification. The cases worked included pairs at stage boundaries, a chain of pair nodes, a pair
node whose left child is Rate-0, one decision per cycle, a retry's flip and the stop bit on a leaf
decided in a pair, an abort inside a four-cycle pair, L_full of an N = 32 code worked by hand, and the
dependence of the attempt length on N, K and the stop bit alone. One fault was reported.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - A pair whose parent is at stage 6, 7 or 8 computes 96 results a cycle in two operations in
       series (for example the g step into node (6,1) of N = 128 and the step into its first live
       child), beyond the 64 f/g elements of the core.
     - high
     - Pair nodes are limited to stages 1 to 5, so a pair uses elements 0 to 31 for its first
       operation and 32 to 47 for its second, and the core keeps 64 elements in all.
     - ``tb_paired_steps``, ``tb2_paired_steps``, ``tb_abort_pair``, ``sc_core_fixed``,
       ``sc_core_rand2``, ``sc_core_rand3``, ``sc_core_t3``, ``model_stats``, ``make synth`` (worst
       slack of ``ff_sc_core``)

Review of the setup and drain cycles
------------------------------------

The attempt was then cut to one setup cycle and one drain cycle (S = 1, D = 1). The changed text was
reviewed by a reviewer who took no part in it and was given only the requirements and the sections
Tree and arithmetic, Steps, Attempt timing, Distributed CRC and stop, Flip list, Dispatch and
deadline, Results and the reorder buffer, and Abort. The cases worked included a retry right after
its failed attempt, an attempt of the other set behind it, a skip or cut of the other set after a
verdict, an abort in the start, first step, stop-bit and last cycles of an attempt, the earliest and
the last stop bit, a stop and a flip at a leaf decided in a pair, a flip of the stop bit, and the
budgets of the throughput and occasion targets. Five findings were reported. R6-1, and the origin of
t in R6-5, were already answered by sections the reviewer was not given, and the text now points to
them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - A shadow set with no RNTI entry enabled starts every attempt with an empty mask, which never
       becomes empty, so the stop bit, the length and the retries are open.
     - low
     - None needed. The case cannot arise, because an ARM is refused when no RNTI entry is enabled
       and the working set cannot be written while armed. Distributed CRC and stop now says so.
     - ``regs_arm_s1``, ``tb_registers``
   * - R6-2
     - A core's attempt ends its hypothesis in t_e, and in t_e + 1 the core skips or cuts its other
       set, so it writes two records in one cycle, where the text spoke only of one record per core.
       A design with one write port per core would delay one of them.
     - low
     - Results and the reorder buffer states that a core can write the verdict record and a skip or
       cut of its other set in one cycle, and that every record has its own slot, so all are written
       in that cycle. A row of Where requests meet gives the case.
     - ``tb_rv6_verdict_and_skip``, ``tb_rv6_verdict_and_cut``, ``tb2_rv6_verdict_and_skip``,
       ``tb2_rv6_verdict_and_cut``
   * - R6-3
     - The retry decision was said to be taken in the last cycle on a list that holds the stop bit,
       which enters the list only at the end of that cycle.
     - low
     - The decision is defined on the list as the first attempt leaves it. A failed first attempt
       needs entry 1 only, which that list has whenever T is at least 1. No behaviour changes.
     - ``tb_flip_parity``, ``tb2_flip_parity``, ``tb_at_back_to_back``, ``tb2_at_back_to_back``,
       ``tb_at_first_crc``, ``tb2_at_first_crc``, ``tb_short_list``
   * - R6-4
     - For N = 256 and 512 the setup cycle was said to read the operands of the first step, which
       can mean all 512 LLRs in one cycle or chunk 0 alone.
     - low
     - Attempt timing names chunk 0 in the setup cycle, and every later chunk of a step out of the
       root is read in the cycle before the one that computes it. The reads are not seen at the
       ports, and the tests check the cycles that they allow.
     - ``tb_n512``, ``tb2_n512``, ``tb_at_abort_first_step``, ``tb2_at_abort_first_step``,
       ``tb_at_back_to_back``, ``model_selftest_s1``
   * - R6-5
     - The deadline check did not say where t is counted from, so two readers could differ by one at
       every boundary, and it did not say whether a last cycle equal to DEADLINE is allowed.
     - low
     - Scheduling already counts every cycle from 0 at occasion start. Dispatch and deadline now
       says so and states that a started attempt ends by DEADLINE - 1 and has its record written by
       DEADLINE, so an attempt whose last cycle could be DEADLINE is not started.
     - ``tb_at_first_fits``, ``tb_at_first_cut``, ``tb_at_retry_fits``, ``tb_at_retry_cut``,
       ``tb2_at_first_fits``, ``tb2_at_first_cut``, ``tb2_at_retry_fits``, ``tb2_at_retry_cut``,
       ``hyp_sched_deadline``

Review of the list mode plan
----------------------------

The plan of the list mode of eight paths was reviewed before design by a reviewer who took no part in
it and had the requirements, the release 1.0 specification and the plan. The reviewer worked cases
through it with a short list decoder written to the plan's rules. The plan was changed for each
finding before the specification's List mode and List attempt timing sections were written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LM-1
     - A = 40, L = 8 on noise. CRC bits 3 to 23 come last with no payload bit between them. Once four
       paths or fewer remain, keeping eight children and dropping those that fail keeps one passing
       child of every parent at every CRC bit, so the list never empties and the best path passes the
       full CRC. 91 to 99 of 100 noise draws ended FOUND at the four points.
     - high
     - Failing children are flagged, not dropped, and flags are inherited. Selection uses the path
       metric alone, the attempt stops when every kept path is flagged, and the winner is the
       unflagged path with the smallest metric.
     - ``make noise-stats-list`` (false FOUND count over 80,000 draws, first with the early stop at
       its reset value, then with LIST_STOP = 0xFFFF and the FOUND count alone judged),
       ``tb_list_noise``, ``tb2_list_noise``, ``tb_list_flagged_parity``,
       ``tb_list_flagged_mask``, ``tb2_list_flagged_parity``, ``tb2_list_flagged_mask``, ``list_s1``,
       ``list_s2``, ``list_s3``,
       ``tb_hunt_collide`` (a flagged path of lower PM loses to an unflagged one under another entry)
   * - LM-2
     - ``ff_scf_ue``, list occasion, A = 140, L = 8. Hypothesis 1 is prepared into the second set while
       hypothesis 0 runs, then waits for its core and ends some 1,820 cycles after its input was ready,
       against the 1,200-cycle bound.
     - high
     - In a list occasion the prep into a set of a busy core is timed so that it ends no earlier than
       the latest last cycle of the running attempt (Prep stage).
     - ``tb_measure_list``, ``tb2_measure_list``, ``hyp_sched_list_late``,
       ``hyp_sched_ue2_list_dual``, ``a_list_prep_late`` in the ``hyp_sched`` proof of ``make formal``,
       ``tb_hunt_abort_cut``, ``tb2_hunt_abort_cut``, ``tb2_hunt_cores`` (late preps under aborts,
       deadlines and one idle core, in lockstep with the model)
   * - LM-3
     - The noise-only ratio target was only reported for list mode. With the flag rule alone the
       noise-only mean list attempt is 0.72 to 0.83 of L_full(list), because no path is flagged
       before the first CRC bit.
     - medium
     - The 0.60 target holds for list mode with the same margin. The early stop of List mode (PM of
       every unflagged path above the bit index plus LIST_STOP) brings it to 0.21 to 0.57.
     - ``make noise-stats-list``, ``model_stats_list``, ``make bler`` (list sweep with the early stop
       at its reset value), ``tb_stop_first``, ``tb2_stop_first``, ``tb_stop_off``, ``tb2_stop_off``,
       ``tb_hunt_stop_range``, ``tb2_hunt_stop_range`` (LIST_STOP from 0 to 0xFFFF)
   * - LM-4
     - A = 140, K = 164, N = 512. The first leaf outside the schedule mask is an information bit at
       L = 8 and pre-frozen at L = 4. Steps of 64 elements while one slot is live would make the
       attempt length depend on L.
     - medium
     - Steps take 64 LLRs a cycle only up to and including the first leaf outside the schedule mask,
       and 8 a slot after it whatever the live count. Every timing rule refers to the schedule mask.
     - ``tb_list_lengths``, ``tb2_list_lengths``, ``test_lengths`` of ``make py-check``,
       ``frozen_list_s1``, ``frozen_list_s2``,
       ``tb_hunt_codes``, ``tb2_hunt_codes`` (every code class, lengths against the step walk)
   * - LM-5
     - The plan's test of sets of both modes held on one core cannot be built, because an occasion
       starts only after the previous one has finished. The real risk is stale flip lists, flags,
       path metrics and pointer rows at a mode change.
     - low
     - The claim was dropped. Mode changes are tested as back-to-back occasions.
     - ``tb_list_from_flip``, ``tb_list_to_flip``, ``tb2_list_from_flip``, ``tb2_list_to_flip``,
       ``tb_list_abort``, ``tb2_list_abort``, ``tb_list_abort_select``, ``tb2_list_abort_select``,
       ``tb_reset_list_attempt``, ``tb2_reset_list_attempt``, ``tb_reset_list_select``,
       ``tb2_reset_list_select`` (a reset in a list walk and in a selection cycle, then a list and
       an SC-flip occasion on the same core and set),
       ``tb_hunt_mode_rob``, ``tb2_hunt_mode_rob`` (mode changes with the reorder buffer full),
       ``tb_hunt_abort_cut``, ``tb2_hunt_abort_cut`` (aborted list occasions before SC-flip ones),
       ``tb_alt_modes``, ``tb2_alt_modes`` and their ``_stall`` variants (four occasions of
       alternating mode on the same cores, aborted in both modes), the ``sc_core_*_modes`` core unit
       tests (every case in both modes on one instance)

Review of the list early stop
-----------------------------

The early stop of list attempts and its LIST_STOP field were reviewed by a reviewer who took no part
in them and had only the requirements and the changed sections of the specification (Registers, List
mode, List attempt timing). The reviewer worked cases through the text by hand.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - ES-1
     - The text gave no figure for the rule, and the bound grows by one LLR unit a bit whatever the
       input scale. The same channel realisation with every LLR doubled gets another stop bit, so a
       correct path can be stopped at one scale and decoded at another.
     - high
     - The offset was chosen on paired draws at the four points (design description, List early
       stop), where it costs no BLER at 1% and meets the noise-only target. Registers now says that
       LIST_STOP counts in input LLR units and that its reset value assumes inputs that use the 6-bit
       range. A bound counted from b0 was not taken, since the measured figures meet their targets.
       The dependence on the input scale is in the known issues.
     - ``make noise-stats-list`` and ``model_stats_list`` (noise-only target at the reset value),
       ``make bler``, which judges the BLER targets with the early stop and reports its cost against
       no stop without judging it. No run varies the input scale.
   * - ES-2
     - A driver that writes MODE = 0x0000_0001 to select list mode also writes LIST_STOP = 0, because
       a write must carry all four bytes, and the bound becomes b.
     - medium
     - Registers says that every MODE write sets LIST_STOP and that software changing the mode alone
       reads MODE first. The register header gives both fields.
     - ``regs_mode_s1``, ``tb_registers``, ``make regs-check`` (both fields in the header)
   * - ES-3
     - "When MODE of the shadow set is 1" can be read as a compare of the whole register, which fails
       for MODE = 0x0020_0001.
     - low
     - List mode now names bit 0 of MODE.
     - ``tb_list_n512``, ``tb2_list_n512`` (MODE written as 0x0020_0001, LIST_STOP at its reset
       value), ``gls_list_n512``, ``gls2_list_n512`` (``make gls``)
   * - ES-4
     - Both worked examples show two live slots at a parity bit and a last bit that is a parity bit,
       states that cannot occur, since eight slots are live at every CRC bit and the last bit is CRC
       bit 23.
     - low
     - The examples now say that they show two of the live slots, and the sentences about a last
       parity bit are gone.
     - No test runs the two examples. The rule they show is covered by ``list_s1`` and
       ``model_selftest_s1``.
   * - ES-5
     - "The cycles of every step up to the step into the stop bit" can be read as leaving that step
       out, which makes L_list one cycle shorter.
     - low
     - List attempt timing now says "up to and including".
     - ``tb_list_lengths``, ``tb2_list_lengths``, ``py_model_trace_list_s1``

Review of the shared datapath
-----------------------------

When the list mode was moved onto the SC-flip datapath, so that each core holds one stage memory, one
element array, one partial-sum store and one CRC store for both modes, the design description was
reviewed again by a reviewer who took no part in the change and read no RTL. The reviewer worked
mode changes, aborts, resets, forwarding and selection cases through the text and found no
functional fault. The rows below are what was found.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SD-1
     - Operands are now fetched in the cycle before their step, and the core selects the step of the
       running mode's controller. The path from the SC-flip walk state through the step decode, the
       mode select and the slice-0 read select into the operand registers was estimated at one or two
       cell levels more than the list path that had +92.6 ps after layout.
     - high
     - None needed. The core and both tops close at synthesis, and both tops close after layout at
       both corners (figures in the design description, section Layout).
     - ``make synth`` (worst slack of ``ff_sc_core``, ``ff_scf_ue``, ``ff_scf_ue2``), ``make pnr``
   * - SD-2
     - The CRC's role pipeline now moves on at an SC-flip decision or a list selection, which puts a
       gate on the late decision enable, the worst path of the release 1.0 core.
     - medium
     - None needed at synthesis. The list advance and copy sit in the early branch of each register.
     - ``make synth`` (worst slack of ``ff_sc_core``, ``ff_scf_ue``, ``ff_scf_ue2``)
   * - SD-3
     - The storage table of the list mode counted eight slices and eight partial-sum slots on top of
       the SC-flip arrays, about 4,600 bits too many once slice 0 and slot 0 are shared.
     - low
     - The table was recounted from the shared units.
     - ``make synth`` (register budget of ``ff_sc_core``, see DR-12)
   * - SD-4
     - The design description still said that the SC-flip units keep their code, that the partial
       sums and the CRC start only in SC-flip mode, and listed the removed list units.
     - low
     - One unit table and one statement of what is shared. The description also states why the
       first step's pointer-table write is right although the step select still follows the previous
       attempt's mode in the start cycle: both controllers present the same first step, a wide step
       out of the root, and the start resets every pointer row to its own slice.
     - ``tb_list_from_flip``, ``tb2_list_from_flip`` and the ``sc_core_*_modes`` tests (list
       attempts right after SC-flip ones on the same set), under the datapath's assertions that
       every stage entry and partial sum a step reads was written in its own attempt

