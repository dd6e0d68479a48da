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
     - ``tb_abort_released``, ``tb2_abort_released``, ``tb_abort_filling``, model self-test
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
     - ``tb2_reset_bursts``, ``tb2_reset_idle``, ``ring_wr`` unit tests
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
     - ``tb2_dr_ring_full``, ``ring_wr`` unit tests (ring of 4 kept full with B latency 20 to 300)
   * - DR-8
     - The noise-only mean attempt length came to 0.63 to 0.68 of a full attempt, against 0.60.
     - high
     - S + D is 4 and single-child steps are merged. The figure is measured by the reference model,
       and a miss is listed as a known issue.
     - ``model_stats``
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
     - ``make synth`` (core)
   * - DR-11
     - With a stopped reader, records wait for reorder slots and start cycles depend on the reader.
     - low
     - Kept as backpressure by design. Nothing is lost, no attempt is stretched, and the reference model
       takes the retire cycles as input.
     - ``tb_dr_reader_stop``
   * - DR-12
     - About 18,000 flops per core and arrays near 4,096 bits were not budgeted.
     - low
     - Each core array is at most 4,096 bits, and the synthesis report lists flops and cells.
     - ``make synth``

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
     - ``make synth`` (core), ``model_stats``

Findings of the retry, abort and dual-core work
-----------------------------------------------

These cases were found while the specification of flip retries, abort, the duplicate check and the
ring writer was written and built, by the people writing the units, the model and the tests. They were
not found by a separate review.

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
     - ``tb_measure_retry``, ``tb2_measure_retry``, ``hyp_sched`` alternation tests
   * - R3-2
     - For L = 1 and K = 108 every position outside the pre-frozen set is an information bit, bit 0
       included, so a flipped bit of 0 in a record cannot mean "no flip".
     - low
     - The record's attempt count tells a retry from a first attempt, and the flipped bit is read only
       when attempts exceed one.
     - ``sc_core_fixed``
   * - R3-3
     - The ring writer gets SLVERR for record k while record k + 1 is outstanding. If software clears
       RING_ERROR before k + 1's OKAY arrives, that OKAY advances RING_WR over the failed record.
     - high
     - The responses of every burst outstanding at an error are discarded whenever they arrive, and
       the writer issues again only after the last of them.
     - ``ring_wr`` unit tests, ``tb2_ring_error``, ``tb2_random_axi_errors``
   * - R3-4
     - An abort in the last cycles of a prep leaves rate recovery's registered channel write and a
       stale frozen-set done flag, which a later prep of the same set could meet.
     - medium
     - Every prep stage clears its valid bits on abort, outputs are gated in the abort cycle, and a
       later prep starts with a clearing write of the whole set. Assertions check one done per prep.
     - ``rate_rec`` and ``frozen`` unit tests, ``sc_core`` abort cases
   * - R3-5
     - A verdict in the cycle before an abort takes effect either ends its hypothesis or leads to a
       retry, and the plan did not say which record each gets.
     - medium
     - A verdict that ends its hypothesis keeps its record, and one that would lead to a retry makes
       the hypothesis ABORTED.
     - ``tb_abort_verdict_end``, ``tb_abort_verdict_retry``, ``tb_abort_attempt_end``
