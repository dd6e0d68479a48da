Flatfish-SCF design
===================

Both builds are a chain of units on one clock with one active-low asynchronous reset, held in one body
``ff_scf``. ``ff_llr_buf`` takes the stream into two LLR banks, ``ff_csr`` holds the working and shadow
sets, ``ff_hyp_sched`` walks the hypotheses of the running occasion and hands each to the prep stage,
where ``ff_rate_rec`` and ``ff_frozen`` fill a free input set of a core side by side. Each core
(``ff_sc_core``, one in ``ff_scf_ue`` and two in ``ff_scf_ue2``) decodes one attempt at a time, by
SC-flip or, in a list occasion, with its list engine ``ff_scl``. The scheduler writes each outcome into
its reorder buffer, and ``ff_dci_out`` passes retired records through the duplicate check into the FIFO
that software reads (ue) or the AXI4 ring writer (ue2). Every rule visible at the ports is in the
interface specification, which this document refers to by section title.

.. code-block:: text

   AXI4-Stream --> ff_llr_buf --pairs--> ff_rate_rec --+
                     |    ^                             +--> ff_sc_core (x1 or x2)
                full |    | take, release  ff_frozen --+       ^     |
                     v    |                   ^ prep       req |     | rsp
   APB <--> ff_csr --shadow--> ff_hyp_sched --+----------------+     |
              ^    abort      (ff_dispatch, ff_hyp_iter, ff_rob) <---+
              | window, ring           | rec
              +------ ff_dci_out <-----+ (ff_dup, then ff_rec_fifo or ff_ring_wr --> AXI4)

The build is set by one ``ff_cfg_t`` parameter (``CfgUe`` and ``CfgUe2``), and the bus structs are
type parameters with the defaults of ``ff_pkg``. Arrays over 4,096 bits are SRAM macros behind the
project's RAM wrappers, and every other array is flops. The tops also drive ``mon`` (``ff_mon_t``) for
the testbench, which carries no function.

Internal interfaces
-------------------

=====================  ========================  ==================================================================
Struct                 From, to                  Content
=====================  ========================  ==================================================================
``ff_set_t``           ff_csr, scheduler/core    shadow set: 64 candidates, 4 sizes, 8 RNTIs, T, deadline, MODE with LIST_STOP
``ff_bank_info_t``     ff_llr_buf, scheduler     next full bank in order: bank, occasion, C, stamp
``ff_bank_release_t``  scheduler, ff_llr_buf     bank and occasion number of a release
``ff_bank_rd_req_t``   ff_rate_rec, ff_llr_buf   read of one pair (12 LLRs) of a bank
``ff_prep_req_t``      scheduler, prep units     core, set, bank, start CCE, L, log2 N, E, K, A, rate-matching mode,
                                                 decoding mode
``ff_chan_wr_t``       ff_rate_rec, core         init, accumulate, three quad addresses with enables, 12 LLRs
``ff_setup_wr_t``      ff_frozen, core           one 64-bit word of the frozen mask, schedule mask, roles or
                                                 ``ff_setup_param_t`` (log2 N, K, A, CRC constant, L_full of the
                                                 set's mode, decoding mode)
``ff_attempt_req_t``   scheduler, core           set, sequence number, hypothesis, retry
``ff_attempt_rsp_t``   core, scheduler           verdict in the attempt's last cycle: pass, RNTI index, stop
                                                 bit, retry, flipped bit, next flip, payload
``ff_rec_t``           scheduler, ff_dci_out     complete ``ff_record_t`` and a last-of-occasion flag
``ff_occ_ref_t``       ff_csr, scheduler         abort request (w + 1), and back the occasion an abort may name
``ff_ring_cfg_t``      ff_csr, ff_dci_out        RING_BASE, RING_SIZE, RING_RD and the halt flag (ERR.RING_ERROR)
``ff_ring_status_t``   ff_dci_out, ff_csr        RING_WR, error event, writer empty
``ff_win_req_t``       ff_csr, ff_dci_out        record window read of one word, answered by ``ff_win_rsp_t``
=====================  ========================  ==================================================================

Tops
----

Both builds are one body, ``ff_scf``, which holds every unit and both port groups of the record sink.
Its parameters are the configuration ``Cfg`` and the bus structs of the stream, the APB completer and
the AXI4 manager. ``ff_scf_ue`` and ``ff_scf_ue2`` are thin tops that fix ``Cfg`` to ``CfgUe`` and
``CfgUe2``, pass their ports through and declare ``mon`` (``ff_mon_t``), which the body drives for the
testbench. ``ff_scf_ue`` ties the AXI4 response to zero and leaves the request unread, so its ports are
those of the single-core build alone. Each top has its own file list (``rtl/ff_scf_ue.f``,
``rtl/ff_scf_ue2.f``), which reads the shared list ``rtl/ff_scf.f`` with ``-f`` and adds the top. The
shared list names every unit of both builds, because ``ff_dci_out`` chooses its sink by a generate
branch.

The configuration reaches the units as follows.

=====================  ===================================================================
Field                  Effect
=====================  ===================================================================
``num_cores``          cores instantiated; the inputs of a missing core are tied to zero
``sink``               FIFO or ring writer in ``ff_dci_out``, register decode in ``ff_csr``
``fifo_records``       FIFO depth, and BUILD bits 15:8
``rob_depth``          reorder slots, and BUILD bits 23:16
``ring_outstanding``   bursts in flight, and BUILD bits 27:24
``dup_entries``        entries of the duplicate check
=====================  ===================================================================

The abort runs from ``ff_csr`` to the scheduler and from there to the datapath. The register file
registers an accepted ABORT as ``abort_o`` (valid in w + 1). The scheduler registers it again and drives
one ``abort_o`` in ta = w + 2, which goes to every core, ``ff_rate_rec`` and ``ff_frozen``. The
scheduler also drives ``abortable_o``, the running occasion that an ABORT may name, back to the register
file. The ring configuration and status run between ``ff_csr`` and ``ff_dci_out`` as
``ff_ring_cfg_t`` and ``ff_ring_status_t``. STATUS.IDLE is QUIESCE AND the scheduler's drained flag
AND NOT the sink's busy flag, which covers the duplicate check, staged records and outstanding bursts.

The body ends with the assertions that belong to the ports: TREADY, PREADY and ``irq_o`` low in reset,
PREADY only in an access phase and PSLVERR only with PREADY. In the ring build, AWVALID and WVALID are
checked low in reset and in the first cycle after it (a flop that sets one edge after reset marks that
cycle), BREADY low in reset and in that cycle and high after it, AW and W held with a stable payload
until ready, and two counters track W beats against AW handshakes and bursts against responses, so
that a W beat never comes before its burst, a burst is not issued before the W beats of the previous
one have all been accepted, and no more than ``ring_outstanding`` bursts await a response. A further
check holds ``(RING_WR - RING_RD) mod 65536`` at or under ``2^RING_SIZE``. In the FIFO build the AXI4
request and the ring status must stay zero.

ff_csr
------

The register file holds the working set and the shadow set (``ff_set_t``, 1,237 bits each), ARMED,
QUIESCE, a running HYP_COUNT, ERR, IRQ_STATUS, IRQ_ENABLE and the interrupt flop. HYP_COUNT is kept up
to date on every CAND write by adding the new mask's population and subtracting the old one, so an ARM
decides its refusal without a scan of the table. The shadow set is copied from the working set at the
edge that ends the occasion start cycle, and the scheduler and the core read it directly.

Register reads are decoded in the APB setup phase and registered, so the access phase only selects
between that word, PSLVERR and the window. A window read issues ``ff_win_req_t`` in its first access
cycle and returns the macro's word in the second. ERR takes a stream error at the edge after the one
that accepted its beat, because ``ff_llr_buf`` registers its error flags. PREADY, PSLVERR and PRDATA
are combinational from the request in the access cycle, so the APB input and output delays share one
cycle, and the write checks (strobe, range, ARMED, arm refusal) sit on that path. PREADY is the access
decode ANDed with ``ready_q``, a flop that reset clears and the first edge after reset sets, as for
BREADY, so ``rst_ni`` is not on an output path. A transfer whose setup phase lies in reset therefore
has its first access cycle with ``ready_q`` low and gets one wait state. Its read word is captured
again in that cycle, since the setup-phase capture was held in reset, and its write effects wait for
PREADY, because every write strobe of the register file is gated by ``ready_q``.


ABORT is accepted in its access cycle when ``abortable_i`` is valid and names the occasion written
in bits 7:0. The compare uses the scheduler's view of that cycle, so an occasion that starts in the
cycle of the write is not yet abortable, and one that finishes in it no longer is. An accepted write
sets the registered ``abort_o`` for one cycle with the occasion number, and any other ABORT write with
a full strobe sets ERR.ABORT_IGNORED in its access cycle. Neither case returns PSLVERR.

The ring registers are decoded only when ``Cfg.sink`` is the ring, and the record window only when
it is the FIFO, so the other build answers both ranges as unmapped. RING_BASE (bits 31:5), RING_SIZE
(reset 2) and RING_RD are flops that drive ``ring_cfg_o`` directly, and RING_WR reads the writer's
pointer. Like every other register, a ring register is read into the setup-phase register, so a read
returns the value of the cycle before the access. The refusal checks use the values of the access
cycle.

==============  =====================================================================================
Write           Refused with PSLVERR when
==============  =====================================================================================
RING_BASE       a burst is outstanding, RING_WR differs from RING_RD, or a record is staged while
                ERR.RING_ERROR is clear
RING_SIZE       as RING_BASE, or bits 3:0 are outside 2 to 12
RING_RD         ``(v - RING_RD) mod 65536`` exceeds ``(RING_WR - RING_RD) mod 65536``
RING_WR         always (read-only)
==============  =====================================================================================

The RING_RD check is two 16-bit subtractions and a compare on the PSLVERR path. ERR has eight bits. Bit
7 (RING_ERROR) is set by ``ring_status_i.error`` and is also ``ring_cfg_o.halt``, so a W1C of the bit
releases the writer from the next cycle, and an error response in the clearing cycle keeps it set and
the writer halted. ID is built from three named fields, 0x4646 (``FF``), major release 1 and minor
release 1, the same in both builds. BUILD is built from ``Cfg`` and reads 0x0008_2001 in ``ff_scf_ue``
and 0x0208_0006 in ``ff_scf_ue2``. STATUS.FIFO_LEVEL is forced to zero in the ring build. PSLVERR and
PRDATA are gated by PREADY, which keeps PSLVERR low while ``rst_ni`` is low and in the first cycle after
it. The module's own assertions cover the interrupt (it follows IRQ_STATUS AND IRQ_ENABLE of the
previous cycle), the abort (only after an ABORT write that named the abortable occasion), RING_SIZE in
range and a ring that moves only while the writer is idle.

ff_llr_buf
----------

Each bank is two ``ff_ram_2048x39`` macros, one holding the even and one the odd six-LLR words, so a
pair of twelve LLRs is written or read in one cycle. A bank uses 864 pairs (96 CCEs of nine pairs),
and 36 of the 39 bits of a word. A gearbox turns eight lanes a beat into one pair every 1.5 beats
(phases empty, eight held, four held), and a registered write stage writes the pair one cycle after
its beat. Reads come from the bank that the running occasion owns, and writes go to the bank that is
filling, so the one-port macros never see both in a cycle. Read data leaves two cycles after the
request, the macro's cycle plus an output register (``BankReadLatency``).

The control state is the intake state (outside, filling, holding), per bank its state, occasion
number, CCE count and stamp, the next occasion number, the fill counters (CCE and position within a
CCE) and a one-beat holding register for a first beat that arrives while filling. TREADY is computed
from the next-state values and registered. The bank rules and errors are those of the interface
specification, sections Occasions and banks and Intake rules. A release is honoured only when its
occasion number matches the bank's owner.

ff_hyp_sched
------------

The scheduler keeps the occasion context (number, stamp, bank, C, a 20-bit saturating counter), the
prep stage (idle, decide, prep, done) with a countdown of ``P(L) - 2`` after the decision cycle, the
abort state and one ``ff_dispatch`` per core of the build. Occasion start is one combinational term of
ARMED, the next full bank, QUIESCE and ``finished``, and it is also the bank take. The occasion has
finished when the prep stage is done and every core is idle, which means both its sets are free and no
verdict record waits for its write cycle.

The prep stage decides on the current hypothesis of ``ff_hyp_iter`` when the reorder buffer has room,
and takes the first branch that holds in the order of the interface specification, section Prep stage.
A prep goes to the core with more free sets, core 0 on equal counts, and into set 0 when it is free and
set 1 otherwise. The record of every hypothesis is built in the decision cycle with every field known
then (occasion, hypothesis, size index, L, start CCE, A, stamp, cycle) and allocated in the reorder
buffer. An ABORTED, INVALID or DEADLINE_SKIPPED decision allocates a slot that is done at once.

Beside the counter the scheduler keeps ``remaining``, equal to ``max(0, DEADLINE - counter)``. It is
loaded with ``DEADLINE - 2`` in occasion cycle 1, the first cycle in which the shadow set is valid, and
counts down to zero. No set can be ready before cycle 73, so the first two cycles are never read. The
dispatch units compare ``remaining`` with L_full, which is an 11-bit compare and no 20-bit sum.

An ABORT request from ``ff_csr`` arrives in cycle w + 1. It is compared with the running occasion in
that cycle and the match is registered. The abort takes effect in the next cycle, ta, when the occasion
has not finished by then and is not being aborted already, and ``abort_o`` then goes to every core, to
``ff_rate_rec`` and ``ff_frozen``, to the dispatch units and to the reorder buffer. From ta the prep
stage takes the abort branch of its decision, and a prep in flight ends in ta. The bank is released in
ta unless the occasion released it before, and a later release by the prep stage is suppressed.
``abortable_o`` is high from the cycle after occasion start until the occasion has finished.

The monitor shows one record write a cycle. A verdict record (core 0 before core 1) comes first, then a
skip or cut at dispatch (core 0 before core 1), then the record of the prep stage. The ABORTED records
of the held sets are not shown, and ``occ_abort`` marks their cycle.

ff_dispatch
-----------

``ff_dispatch`` holds the two input sets of one core and the core's attempt control. A set is free or
holds a hypothesis, with its sequence number, hypothesis index, retry count, the stop bit and flipped
bit of its last attempt, and its L_full. The set is taken when the prep is decided and becomes ready in
the cycle after the prep's last cycle, or in the cycle after a failed attempt whose verdict carries
``next_flip``. One bit per core records which set became ready first. When both become ready in one
cycle it points at the set with the earlier hypothesis, which is always the retry. A free core takes
that set when both are ready, or the only ready set.

Each set has a flag ``fits`` that tells whether an attempt started in the current cycle ends by the
deadline. It is registered from ``L_full < remaining`` of the cycle before, which equals
``t + L_full <= DEADLINE`` in cycle t and holds through counter saturation, because ``remaining`` is
then zero. The launch decision therefore reads one flop behind a two-way select. A set that fits
starts its attempt with ``retry`` equal to its retry count. Otherwise the hypothesis ends in that
cycle, with DEADLINE_SKIPPED for a retry count of 0 and RETRIES_CUT for any other, carrying the
attempts made and the stop and flipped bit of the last attempt, and the set is free from the next
cycle.

A verdict that passes, or fails without ``next_flip``, writes status, attempts, RNTI index, stop bit,
flipped bit, completion cycle and payload into the slot in the attempt's last cycle, frees the set,
and marks the slot done a cycle later. That mark is the record write of the interface specification,
section Results and the reorder buffer. A failed verdict with ``next_flip`` increments the retry count,
keeps the stop and flipped bit and makes the set ready. In the cycle an abort takes effect the verdict
is ignored, no attempt starts, the core becomes idle and both sets are free from the next cycle. A
verdict of the cycle before keeps its mark, so a record that the abort does not cover is still written
in ta.

ff_hyp_iter
-----------

``ff_hyp_iter`` gives the current hypothesis and whether it is the last. It searches the 64
candidates' size masks for the first and the next set bit in two levels of eight, and it computes the
validity of every candidate and size in parallel, so the current hypothesis only selects flags. In the
cycle after occasion start it returns the first and the second position at once, and an advance in
that cycle is taken through a skip flag to keep it off the search path.

ff_rob
------

``ff_rob`` has eight slots of 256-bit records and a free-running 4-bit sequence number. A slot counts
from its allocation to its retire cycle. The allocated record is written one cycle after the decision
to keep the decision off the write enables of the whole array, and the head bypasses that register
when the slot retires in the next cycle. Results of both cores can arrive in one cycle, each for its
own slot, and the payload is masked to A bits on the result write.

An abort ends the slots of all held sets in one cycle. The scheduler passes the held flag and the
sequence number of every set, and each such slot gets status ABORTED, attempts, RNTI index, stop bit,
flipped bit and payload zero, and completion cycle ta, and is done at once. This write follows the late
allocation write in the same cycle, so it also covers a hypothesis whose prep was decided in ta - 1.
Records retire in sequence order through a valid and ready pair.

Scheduler assertions
~~~~~~~~~~~~~~~~~~~~

Every assertion of ff_hyp_sched, ff_dispatch and ff_rob is named. Beside the handshake and ordering checks they cover the
rules that the retry and abort logic must keep.

==============================  ===========================================================================
Assertion                       Rule
==============================  ===========================================================================
``a_free_not_ready``            a set is never both free and ready
``a_retry_limit``               the retry count of a ready set never exceeds T
``a_fits_rule``                 ``fits`` of the considered set equals ``t + L_full <= DEADLINE``
``a_launch_fits``               no attempt is launched that would end after the deadline
``a_no_launch_in_abort``        no attempt starts in ta
``a_no_attempt_after_abort``    no attempt or prep starts from ta until the occasion has finished
``a_abort_frees``               every set is free and the core idle in ta + 1
``a_remaining``                 ``remaining`` equals ``max(0, DEADLINE - counter)`` from cycle 2
``a_bank_released_once``        the bank of an occasion is released at most once
``a_finished_released``         a finished occasion owns no bank
``a_one_end_per_slot``          no slot receives two records in one cycle
``a_result_open_slot``          a record goes only to an allocated slot that is not done
``a_abort_open_slots``          an abort ends only allocated slots that are not done or ending
==============================  ===========================================================================

ff_rate_rec
-----------

Rate recovery holds only pipeline state. For a request in cycle 0 it clears the target set with an
``init`` write in cycle 1, requests the 9 L pairs of the hypothesis from cycle 1 on, one a cycle, and
writes each pair as three quads of four LLRs three cycles after its request. Repetition sets
``accumulate`` and wraps the quad address modulo N/4, so the saturating addition happens in the
channel set. Puncturing starts at quad (N - E)/4 and leaves the cleared positions at zero. Shortening
writes from quad 0 and then fills the remaining quads with +127 at three quads a cycle. The unit's own
assertion requires done within ``P(L) - 1`` cycles of the request. The channel write is registered
once more in the core before it reaches the set.

ff_frozen
---------

``ff_frozen`` registers the hypothesis, derives the pre-frozen bounds of TS 38.212 clause 5.3.1.2 a
cycle later, and then starts the scan and the role filter side by side. ``ff_frozen_scan`` walks the
reliability order of N from the most reliable end, 16 ranks a cycle (8, 16 or 32 cycles), and finds the
rank of the K-th position outside the pre-frozen set by prefix counts. For N = 512 it does this for two
bound sets at once, the hypothesis's own and the partner case (L = 4 puncturing against L = 8
repetition), which gives the schedule mask of the interface specification, section Schedule mask.
``ff_frozen_roles`` filters the DCI interleaver for K, eight entries a cycle over 21 chunks, and packs
the roles eight to a 64-bit word. ``ff_frozen_mask`` then emits eight schedule words and eight frozen
words, one a cycle, from a per-lane table of rank and inverse sub-block index (``MaskRom`` in
``ff_frozen_pkg``). ``ff_frozen_len`` counts, per schedule word, the live nodes of stages 0 to 6 and the
pair nodes whose first step out is absorbed, adds two cycles per live stage-7 node and four per live
stage-8 node, and gives L_full of the set's mode (see Prep and scheduling in list mode). The parameter
word goes last. An assertion bounds done to 71 cycles after the request, inside the shortest prep of 72
cycles.

Storage is pipeline registers only (see Storage). The widest logic is the
16-lane prefix count of the scan and the 127-bit population count of the length unit, each in its own
stage.

Prep units at an abort
----------------------

``ff_rate_rec`` and ``ff_frozen`` take ``abort_i`` into every stage that holds a valid bit. Their
outputs are registered, so the value prepared in ta - 1 is gated with ``abort_i`` at the port, and
no bank read, channel write, setup write or done pulse leaves in ta. From ta + 1 every stage is
empty and a new request is taken in that cycle.

In ``ff_rate_rec`` the abort returns the sequencer to idle, clears the registered read request, the
two-entry read latency pipe, the registered channel write and done. Bank data that was requested
before ta still arrives from ``ff_llr_buf`` but finds no valid bit in the pipe and is dropped.

In ``ff_frozen`` the abort returns the state to idle and stops the derived start. Each sub-module
clears its own valid bits: the scan's fetch, eligibility and count stages and its done flag, the role
filter, its packing ring pointers and word valid, the mask pass and its word and done flags, and the
three stages of the length unit. The packing ring pointers are cleared too, because a ring left
half full would emit words with no prep running. The scan, role and length done flags each arrive
once per prep in a fixed state of ``ff_frozen``, and assertions check this, since a stale done from
an aborted prep is otherwise hidden whenever the threshold of the next scan is found early.

``ff_llr_buf`` needs no change. The scheduler may release the owned bank in ta, and the last read of
the aborted prep is in ta - 1, so its data leaves the macro in ta while the bank is still owned. A
held first beat opens the bank from ta + 1 and writes its first pair two cycles later. An added
assertion requires that no read of a bank is requested in the cycle of its release.

ff_sc_core
----------

The core owns two input sets (``ff_chan_set``), the datapath of both modes, the step controller, the
partial sums, the flip list, the distributed CRC of both modes and the list engine (see List engine).
Its attempt
control goes idle, first, run. For an attempt started in cycle t, the first step is chunk 0 of the step
out of the root, whose controls depend only on N and on whether the root's left child is Rate-0. While
the walk is idle the controller presents that step for the requested set, and the datapath reads its
root operands from both sets in the start cycle and picks one at the operand registers with the set
select, which arrives late in the cycle. The first step thus executes in t + 1, so S = 1. A leaf decided
in step cycle c goes to ``ff_crc`` in that cycle. ``ff_crc`` works out both outcomes of the next
decision from its registers (syndrome, RNTI mask, stop and pass), the decided bit selects one at the end
of c, and the verdict is registered there. The response is valid in c + 1 and is driven from registers,
so D = 1. The walk halts on the response, and a decision of cycle c + 1 reaches neither the CRC nor the
flip list. The core reads the RNTI table, T and LIST_STOP from the shadow set rather than from its input
sets, which holds because an occasion starts only after every attempt of the previous one has stopped.

``ff_chan_set`` is one input set: 512 channel LLRs of 8 bits in rate-matching order (4,096 flops), the
frozen and schedule masks (512 bits each), 21 role words of 64 bits and the parameter word. A channel
write reads, saturates and writes back three quads in one cycle. The core registers the write for a
cycle and decodes its three quad numbers into one-hot selects on the way (384 flops), so the set
reads and writes its quads with those selects. The datapath reads the channel LLRs
through the inverse sub-block interleaver, which is fixed wiring per N, so no deinterleaving pass is
needed.

``ff_sc_ctrl`` forms the Rate-0 flags of every node of stages 0 to 8 and the Rate-1 flags of stages 1
to 8 from the schedule masks of both sets, and the walk reads those of the set that it registers at
start. No copy is taken, because no setup word reaches a set from the start of an attempt on it to its
last cycle (``a_start_set_setup``, ``a_set_in_use_setup``), which the frozen mask, the roles and the
parameter word already rely on. Its walk state is the node last landed in (position and one-hot stage) and a chunk count for steps wider than 64 LLRs.
Each cycle it works out the step out of every stage at once from the four grandchildren flags and the
two Rate-1 flags around the position, picks the source stage (the current one, or after a leaf the
first ancestor with a live right child), and applies the pair rule of the interface specification,
section Steps. A step issued by the controller is never absorbed itself, so it pairs exactly when the
node it lands in is at stage 5 or below and not Rate-1, and the pair then lands in that node's first
live child. The result is
registered by the datapath, so the controller's lookahead never sits in the step loop.

``ff_sc_dp`` is the one datapath of the core, which both modes use (see Datapath below). It holds
eight stage slices, the pointer table of list mode, two 64-LLR operand registers and the 64
``ff_sc_pe`` elements. ``ff_sc_pe`` forms f by sign compares on the sum and the difference and g as
both saturated sums with the partial sum selecting last.

``ff_psum`` keeps the left-child partial sums of every stage (511 bits) for each of the eight list
slots, in one store that both modes use. An SC-flip attempt uses slot 0. Its decided bit, with the
flip injected when its index equals the selected flip index, waits one cycle in a pending register and
is folded into slot 0 on the read side, so the decision's fan-out to every stage stays out of the
cycle that produced it. In list mode every slot takes its parent's sums at a selection, with the
stages that the leaf opens cleared and the slot's own bit added (see Selection). Both folds use the
same registers of the newest leaf, its low index bits and the stages it opens. Slots 1 to 7 are held
during an SC-flip attempt, and a list attempt overwrites slot 0. The first leaf of every attempt opens
every stage, so from then on the store holds sums of the running attempt only.

In simulation ``ff_psum`` also keeps a freshness bit per entry and slot (``fresh_q``). It describes
``beta_o`` of the same cycle: every bit is cleared at an attempt start, a decision sets the stages it
opens in slot 0, and a selection gives every slot its parent's bits with the opened stages set.
Assertions in the unit check these rules, so a datapath can assert that every partial sum it reads
was written by the running attempt.

``ff_crc`` holds eight slots of a 24-bit syndrome, an RNTI mask and a 140-bit payload, and the pass
flag of SC-flip mode. An SC-flip attempt uses slot 0, and a list attempt every slot (see List engine,
section Selection). The mode is registered at the start. One role pipeline serves both modes. It
fetches roles two bits ahead and precomputes for the next bit its CRC column (``FF_CRC_COL``), its
parity select and the RNTI bits, and it moves on at each SC-flip decision or list selection. The
SC-flip decision logic runs from registers only, so both outcomes are ready before the bit arrives, and
two decisions in consecutive cycles work because each one updates the syndrome and the mask of slot 0
at the end of its own cycle. Payload bits are written by role one cycle after their decision, which
places the payload in order without a deinterleaving pass and keeps the late bit off 140 flops. The
last information or CRC bit is always a CRC bit (role K - 1), so the payload is complete when the
verdict is read. The RNTI index and payload leave the unit from the winner's slot, which is slot 0 in
SC-flip mode. ``ff_flip`` is an eight-entry sorted list of (index, magnitude) with one insertion a
cycle by parallel compares and a shift.

Three paths set the core's timing. The step loop runs from the operand registers through one PE (two
9-bit adders, saturation and the late select) and, in a paired cycle, a second PE, into the forwarding
select of the operand registers and into slice 0, with the partial sum arriving through the read-side
fold. The decided bit of a leaf
leaves the same loop as the select between the two precomputed outcomes of ``ff_crc``. The decision
enable runs from the registered set through the frozen bit of the leaf into ``ff_crc``'s role
pipeline. The channel write runs from the one-hot quad selects through a 128-way read and a saturating
add into the set's flops. With paired cycles on elements 0 to 47, ``make synth`` gave the core of
release 1.0 alone a worst slack of 90.5 ps at 2,083 ps, on the decision enable, with its observation
port still timed. In release 1.0 the step loop ran from the stage memory through the read select,
which the shared datapath moves into the cycle before the step.

Datapath
~~~~~~~~

``ff_sc_dp`` holds eight slices, one per list slot, each with the LLRs of stages 1 to 8 of one node
per stage (``NMax - 2`` = 510 LLRs of 8 bits, 4,080 flops), and the pointer table, with one row per
slot and one 3-bit entry per stage. SC-flip mode uses slice 0 alone and leaves the pointer table
unused. The core passes on the step of the controller of the running attempt, selected by the mode
registered at the start.

===========================  ====================================  ====================================
Part                         SC-flip mode                          List mode
===========================  ====================================  ====================================
step controller              ``ff_sc_ctrl``                        ``ff_list_ctrl``
stage slices                 slice 0                               slices 0 to 7 through the pointers
elements                     64 on one path, pairs on 0 to 47      64 on slot 0 up to and including
                                                                   the step into b0, then eight a slot
reads and writes             wide (64 LLRs a cycle)                wide up to b0, then narrow
partial sums read            slot 0 on 64 lanes                    every slot on its eight lanes
leaf output                  ``flip_leaf_o``, slot 0               ``list_leaf_o``, every slot
Rate-0 penalties             not used                              ``penalty_o``, eight a slot
===========================  ====================================  ====================================

Both controllers present the first step of the requested set while they are idle, and they agree on
every field that the first step uses. The select may therefore be stale in the start cycle, which
keeps the mode decode off the start's fan-out into the datapath. The step's valid bit is the OR of the
two controllers' valid bits, because only the controller of the attempt's mode issues a step after the
start cycle. The SC-flip walk still starts with every attempt and is halted in the first step cycle of
a list attempt.

The pointer-table write of an attempt's first step must not depend on the mode of the attempt before
it. The write stage is registered in the start cycle from the step that the select passes on, which
may be the other controller's, so this holds only because both first steps are the same: a wide step
out of the root of the requested set (N is at least 128, so it never pairs and is never Rate-0). The
start also resets every pointer row to its own slot in that cycle, so the write sets entries that
already name their own slice. From the first step cycle on, the select is the registered mode of the
attempt.

The operands of every step are fetched into the operand registers in the cycle before it, so the
elements start from flops. The first step takes chunk 0 of the root operands of both sets and picks
one with the set of the start request at the registers. Later root chunks come from the channel set of
the attempt, on 64 lanes or on eight lanes that every slot shares. ``ff_sc_root`` is the channel wiring
of these reads through the inverse sub-block interleaver, instantiated for each set's first step and
for each width. A wide step reads slice 0 on 64 lanes. A narrow step reads in two levels: each slice
picks the stage and chunk, and each slot then picks a slice by the pointer entry that the step will
find, after the row copy or the stage write of the current cycle.

When the next step reads LLRs that the current step writes, the operand is taken from the element
outputs instead of the slices. This happens for the first chunk of a step out of the node just
stepped into. In SC-flip mode it also happens for a step out of the node that a pair lands in, whose
LLRs leave elements 32 to 47, and for the g step out of the middle node of a pair that landed in a
leaf.

In a paired cycle elements 0 to 31 take the first operation and elements 32 to 47 a second one on
their outputs, selected at their inputs, with zero partial sums for the second one. Both results are
written to slice 0, since a later g step out of the middle node reads its LLRs. A narrow step writes
the same stage and chunk of every slice, each slice from its own group of eight elements, and a wide
step writes slice 0 alone. Partial sums are read in the step cycle.

A leaf step gives each slot its leaf LLR from element 0 of its group, and gives slot 0 the LLR of
element 32 in a paired cycle. The leaf valid bit is registered once for each mode from the registered
mode, so the SC-flip partial sums, CRC and flip lists never see a list leaf and ``ff_list`` never sees
an SC-flip leaf, with no gate added to the decision path.

Simulation-only assertions at the end of ``ff_sc_dp`` keep one bit per slice entry, cleared at every
attempt start and set by every write of the entry. Every entry that a wide or a narrow read takes
must have its bit set, so no LLR of an earlier attempt or of the other mode is ever read. In the same
way ``ff_sc_dp`` marks, per slot, the partial sums that a g step takes, and an assertion of
``ff_sc_core`` requires each of them to be fresh in ``ff_psum``. Further
assertions compare the registered operands with a plain read of the slices in the step cycle, which
checks the forwarding, and check the row copies of the pointer table. The stage-pointer properties
(Flatfish-SCF verification, section Formal proofs) are bound to ``ff_sc_dp`` and held in reset from
the first step cycle of an SC-flip attempt to the next start, since they describe list attempts.

Synthesis of the core alone (``make build/synth/ff_sc_core/report.txt``) gave the figures below at
the slow corner and 2,083 ps, beside those of the earlier core, which had a datapath, partial sums and
CRC of its own for each mode.

=========================================================  ==================  ==============
Figure                                                     Datapath per mode   Shared units
=========================================================  ==================  ==============
cells                                                      364,240             314,420
registers                                                  63,339              54,812
worst slack                                                +494.3 ps           +392.8 ps
=========================================================  ==================  ==============

The cells of the core with shared units take 45,304.7 um^2. With one datapath the worst path of the
report runs from the attempt's set register into the operand registers of the datapath. The step loop from the operand registers through the elements back to them is not
the worst path of the core. Before the two step controllers read the flags of their set in place of a
copy taken at start, the core held 57,350 registers and its worst slack was +361.7 ps.

Step schedule
~~~~~~~~~~~~~

Early termination on noise stops near the first CRC parity bits, which lie in the sparse part of the
tree, about a third of the way through the information bits in decoding order. There the walk runs
long paths through nodes with few live leaves, while the dense end of the tree is made of Rate-1
subtrees. Candidate schedules were compared by the noise-only mean attempt length as a share of
L_full, estimated from their cycle rules and the stop bits of the fixed-point decoder on 20,000
noise-only draws per point. These estimates were made outside the build and are not produced by a make
target. The requirement is at most 0.60 at every point, and the core is held to 64 f/g elements and
two operations in series in a cycle.

=============================================================  ========  ========  ========  ========  ===============
Schedule                                                       A 40 L 2  A 40 L 8  A 64 L 2  A 64 L 8  L_full A 64 L 8
=============================================================  ========  ========  ========  ========  ===============
Pairs through single-child nodes of stages 1 to 5 (previous)   0.533     0.579     0.578     0.607     207
Pairs through every node of stages 1 to 5                      0.567     0.621     0.600     0.646     158
Pairs through nodes of stages 1 to 5 not Rate-1 (built)        0.528     0.569     0.567     0.600     196
Same, and through nodes at most 7/8 live only                  0.528     0.569     0.565     0.598     197
Pairs through single-child nodes of stages 1 to 8              0.530     0.570     0.576     0.603     205
Pairs through every node not Rate-1, stages 1 to 8             0.521     0.554     0.562     0.590     191
Pairs through every node, stages 1 to 8                        0.559     0.605     0.595     0.635     153
Three steps a cycle along single-child chains, stages 1 to 3   0.529     0.568     0.565     0.600     201
Single-leaf nodes of stages 2 to 6 as a sum tree in 2 cycles   0.520     0.568     0.578     0.597     202
Root steps on 256 elements                                     0.533     0.562     0.578     0.595     201
=============================================================  ========  ========  ========  ========  ===============

Only the first four rows fit the element and depth limits. A pair whose middle node is at stage 6 or
above computes 96 LLRs a cycle, the three-step cycles and the sum tree put three or more operations in
series, and the wide root needs 256 elements. Pairing inside Rate-1 subtrees shortens the dense end,
and so the full attempt, more than the noise-only mean, and the ratio rises, so the built schedule
takes steps inside Rate-1 subtrees one at a time. The rows above were estimated with S + D = 4, and the
built pair rule then gave 0.5996 at A = 64, L = 8 over 200,000 draws, with a standard error of 0.0003,
which does not clear 0.60 by three standard errors.

A shorter setup and drain was therefore compared on the same 200,000 draws a point. Since the stop bit
does not depend on the schedule, each rule was applied to the same stop bits, and the paired
differences have standard errors under 0.00005. These estimates were made outside the build.

==========================================  ========  ========  ========  ========  ===============
Rule, with the built pair rule              A 40 L 2  A 40 L 8  A 64 L 2  A 64 L 8  L_full A 64 L 8
==========================================  ========  ========  ========  ========  ===============
S + D = 4 (previous)                        0.5265    0.5678    0.5644    0.5996    196
S + D = 3                                   0.5230    0.5648    0.5620    0.5975    195
S = 1, D = 1 (built)                        0.5195    0.5618    0.5595    0.5954    194
S + D = 1                                   0.5159    0.5588    0.5570    0.5933    193
Pairs at most 7/8 live, S + D = 4           0.5265    0.5678    0.5627    0.5978    197
Pairs at most 7/8 live, S = 1, D = 1        0.5195    0.5618    0.5578    0.5937    195
==========================================  ========  ========  ========  ========  ===============

S = 1 and D = 1 clear the target at every point and shorten every attempt by two cycles, so no attempt
gets longer. The density limit adds a cycle to some full attempts and gains only 0.0017 at A = 64, so
it was not built. A setup cycle of zero would need the input set chosen a cycle before the start. On
the built schedule ``make noise-stats`` measures 0.5198, 0.5619, 0.5600 and 0.5954 at the four points
over 200,000 draws each, with standard errors of 0.0003 to 0.0004, and the reference model gives 0.520,
0.562, 0.557 and 0.597 over its 4,000 draws (``make test``, ``model_stats``).

Flip lists and retries
~~~~~~~~~~~~~~~~~~~~~~

The core keeps one ``ff_flip`` list for each input set. A list is cleared when a first attempt on its
set passes its first cycle, t + 1, and only a first attempt on that set inserts into it. The clear
waits for t + 1 because the start request already drives the walk state, the first step and the
CRC, and no leaf is decided before t + 4. Insertions follow their decisions by one
cycle, from a registered copy of the decision, so the stop bit enters the list at the end of the
attempt's last cycle. Retries
read the list of their own set and never write it, so an attempt on the other set may run between a
first attempt and each of its retries, as the alternation of Dispatch and deadline requires.

In cycle t + 1 of retry r the core selects entry r of the attempt's list and registers the flip index
and an enable. ``ff_psum`` inverts the leaf decision when its index equals the flip index, and that
inverted bit is the one that enters the pending partial sum, ``ff_crc`` and ``mon.bit_value``. In the
attempt's last cycle the core reads entry r + 1 of the same list for ``next_flip``, which is high when
that entry is present and r + 1 <= T. The stop bit of a first attempt is still being inserted then,
and it always gives the list entry 1, so ``next_flip`` of a first attempt also counts the insertion
in progress. The response's stop bit is the registered index of the newest information decision. ``flip_bit`` is
the registered flip index for a retry and 0 for a first attempt.

The two lists add 136 flops, and the select is a two-way multiplexer after the list read, off the
step loop.

The start request of an attempt is the core's widest fan-out, and it arrives from the scheduler late
in its cycle. The list clears therefore use the registered set and retry of cycle t + 1, and ``ff_crc``
loads its syndrome, RNTI mask and payload in t + 1 only, so the start request clears nothing but the
pass flag there. The first decision reaches ``ff_crc`` in t + 4 at the earliest, after its role
pipeline has filled in t + 2, so both moves are free. The start request itself reaches the datapath
only as the step's valid bit and the reset of the pointer rows, because the controller presents the
first step whenever its walk is idle.

Abort
~~~~~

``abort_i`` is high in cycle ta. In that cycle the core withholds the verdict (``finish`` is gated, so
``attempt_rsp_o.valid`` and ``mon.attempt_stop`` stay low even when ta would have been the last
cycle), raises ``mon.attempt_abort`` when it was in its first cycle or running, halts the step
controller and returns to idle at the end of ta. An attempt that started in ta - 1 has executed its
first step in ta and ends there. The controller's halt input takes the OR of the verdict and the
abort, so no step is issued in ta and no leaf appears in ta + 1. A decision of cycle ta is shown on the
monitor but is not passed to the CRC or the flip lists, which keeps a stale insertion from meeting the
clear of a first attempt that starts in ta + 1. The CRC, the partial sums and the walk state are left
as they are, since the next start sets all of them up again. An aborted retry leaves its list
unchanged, and an aborted first attempt leaves a partial list that the next first attempt on that
set clears.

The core's registered channel write can still carry a write issued by rate recovery in ta - 1, which
lands in the set at the end of ta. The set is free only from ta + 1, and any later prep of it starts
with an ``init`` write that clears all 512 LLRs and rewrites every setup word, so nothing of the
dropped prep is read. An assertion requires that no channel or setup write arrives in ta.

List engine
-----------

List mode is decoded by ``ff_scl`` in the core, which holds the list walk and the selection and
shares the datapath, the partial sums and the CRC with SC-flip mode. The shared units are
``ff_sc_dp``, ``ff_psum`` and ``ff_crc``. Each starts with every attempt, and SC-flip mode uses
slot 0 of each. The step controllers, the flip lists and the
selection are separate, as the table shows. Both modes also use the core's two input sets, their
setup words (frozen mask, schedule mask, roles and parameter word) and the attempt control with its
start request, abort and response.

==================  ===========  ===================================================================
Unit                Mode         Content
==================  ===========  ===================================================================
``ff_sc_dp``        both         eight stage slices, the pointer table, the 64 elements and the
                                 root operands (``ff_sc_root``), see Datapath
``ff_psum``         both         partial sums of eight slots, SC-flip mode on slot 0
``ff_crc``          both         syndrome, RNTI mask and payload of eight slots, the two-outcome
                                 verdict of SC-flip mode on slot 0
``ff_sc_ctrl``      SC-flip      the walk with its pair rule and the Rate-0 and Rate-1 flags
``ff_flip``         SC-flip      one flip list for each input set
``ff_list_ctrl``    list         the walk of the interface specification, section List attempt
                                 timing, with the Rate-0 flags of the schedule mask, the walk mode,
                                 chunk counts and the wait for selection
``ff_list``         list         path metrics and failed flags, the 16 candidates, the kept eight
                                 and their slots, the stop and the winner
==================  ===========  ===================================================================

``ff_sc_core`` reads the mode of the requested set from ``dec_mode`` of its parameter word in the
start cycle, starts ``ff_list_ctrl`` and ``ff_list`` only for a list set, and registers the mode,
which then selects the step passed to the datapath, the stop that ends the attempt, and the verdict
and monitor fields that leave the core. The SC-flip walk starts with every attempt, which keeps the
mode decode off the start's fan-out into the walk registers, and a list attempt halts it in its first
step cycle, before it can reach a leaf. ``ff_scl`` passes the steps of ``ff_list_ctrl`` to
``ff_sc_dp`` and takes back the leaf LLRs and Rate-0 penalties of every slot, and its selection
drives the row copies of the pointer table and the slot copies of ``ff_psum`` and ``ff_crc``.
Assertions require that the SC-flip walk decides no leaf in a list attempt and is idle after its
first cycle, and that the list engine shows no selection or stop in an SC-flip attempt.

Stage slices and pointers
~~~~~~~~~~~~~~~~~~~~~~~~~

The entry of a slot for a stage in the pointer table of ``ff_sc_dp`` names the slice from which that
slot reads the stage.

Slot q writes a stage only into its own slice q and sets its entry for that stage to q. It reads a
stage from the slice that its entry names. At a selection, slot r takes the whole pointer row of its
parent, so the new paths read their parents' LLRs where they lie, and no LLR is copied. This is safe
because every live slot takes the same step in the same cycle. A step into stage s reads stage s + 1
and writes only stage s, and the stage-s LLRs of a node are not written again until the walk has
left that node. The next write of stage s is therefore a step that every slot takes together, and it
points every entry of stage s back to its own slice. A slice area that another slot's entry names is
never overwritten while that slot can still read it.

Up to and including the step into b0 all 64 elements work on slot 0, so those steps take the cycles
of SC-flip steps without pairs. From the next step each group of eight elements works on its own
slot, and a step into stage s takes ``ceil(2^s / 8)`` cycles whether the slot is live or not,
because the number of live slots depends on the frozen set of the hypothesis and the length must
not. For the same reason the step into a Rate-0 node after b0 is computed and not skipped. It writes
its stage like any other step. Each element forms ``max(0, -alpha_i)`` of its output from its own
operands, beside the element, so that the penalty waits neither for the element's output nor for its
fan-out into the slices, and each group sums its eight into ``penalty_i`` of ``ff_list`` (10 bits a
slot). An assertion compares every such penalty with the element's output. A stage-0 step gives each
slot one leaf LLR, from element 0 of its group, which goes to ``ff_list`` as ``leaf_llr_i`` without
being stored. Wide steps read and write slice 0 alone.

Walk
~~~~

``ff_list_ctrl`` reads the Rate-0 flags of every node of the attempt's set in the same way as
``ff_sc_ctrl``, and needs no Rate-1 flags, since list mode has no pairs. Its state is the target node of the current step, its chunk count, the walk mode and a
two-cycle gap after every list leaf. The walk mode is wide up to and including the step into b0 and
narrow after it, and it chooses both the chunk width (64 or 8) and whether a Rate-0 child is skipped
or stepped into. Whether a leaf splits is read from the frozen mask of the running set at the leaf
pair that holds the walk position. A list leaf raises ``leaf_valid_i`` of ``ff_list`` and
``ff_psum`` in its step cycle c, with ``leaf_split_i`` when the leaf is outside the frozen set
of the hypothesis, and a split also raises ``split_i`` of ``ff_crc``. ``ff_crc`` marks the leaf of
an RNTI-scrambled CRC bit with ``check_o``, from the role it has fetched for the next split, and the
engine passes it to ``leaf_check_i`` of ``ff_list`` at splits only, because that role runs ahead of
the frozen leaves. The walk halts on the
stop from ``ff_list`` and on an abort.

Selection
~~~~~~~~~

A leaf stepped in cycle c is selected in c + 1 and c + 2.

=====  ======================================================================================
Cycle  ``ff_list``
=====  ======================================================================================
c      registers each slot's leaf LLR, the two failure bits of its children from
       ``ff_crc`` and the 28 differences between the PMs of every pair of slots
c + 1  forms the penalties and the 16 candidate metrics and flags, orders every pair of
       candidates, counts each candidate's rank, places the kept eight and registers each
       slot's live bit, parent and bit, with the metric and flag of every candidate and
       whether each kept candidate is open
c + 2  drives ``select_o``, the live bits, parents and bits from registers, picks each
       slot's PM and flag from the registered candidates, forms the stop, the pass and the
       winner, and loads the picked PMs and flags into the slot registers
=====  ======================================================================================

Taking the PM differences in c leaves one addition per candidate pair in c + 1: the registered
difference of the two parents plus the penalty of one child less that of the other, whose sign gives
the order. Two children of one slot are ordered by the sign of its LLR alone, the child of the hard
decision first and the child of bit 0 on an LLR of zero. The rank of a candidate is a 16-input count
of the live candidates ahead of it, and slot r takes the candidate of rank r. At a frozen leaf slot
r takes its own child of bit 0 instead, and at a check its own child of the hard decision, whose
penalty is zero. The parent and bit of slot r name its candidate, so in c + 2
the PM and flag of the slot are a 16-input multiplexer of candidate registers, and the stop is a NOR
of the 16 registered open bits. After a split the lowest unflagged slot has the smallest PM, because
the slots are in rank order. A check keeps the slots in place, and penalties of frozen leaves and
Rate-0 steps since the last split may have reordered them, so in c + 1 each slot's kept candidate is
also compared with the other unflagged kept candidates through the same pairwise orders, and the slot
that none of them precedes is registered as the winner of the check. The pass comes only at the last
information or CRC bit, which is always a check. The penalty of a Rate-0 step comes from an adder tree at the
end of its step cycle, so it is registered and added to the PM registers in the next cycle. A leaf
stepped in that next cycle takes its pair differences from the metrics with the penalty added, and
assertions keep Rate-0 steps out of the leaf and selection cycles. An abort in c or c + 1 keeps the
new state from being registered, and one in c + 2 gates ``select_o``, so no selection is shown in
ta.

In c + 2 the engine copies the pointer rows, lets ``ff_crc`` and ``ff_psum`` take the
parent state with the new bit, and prepares the step of c + 3, which reads the new partial sums. These
copies are enabled by the engine's own two-stage leaf pipeline rather than by ``select_o``, which
keeps the abort input off their enables. A copy in the cycle of an abort is discarded with the
attempt. A frozen list leaf goes through the same cycles with every slot its own parent and bit 0, so
the schedule does not depend on whether the leaf splits.

In list mode ``ff_crc`` fetches the role of the next split through its three-stage pipeline, which
fills in the two cycles after the start and moves on at each selection, and it forms both outcomes of
that split for every slot from registers, so ``child_fail_o`` is ready in c. At the selection each slot
takes its parent's syndrome, mask and payload with its bit folded in. The RNTI index and payload of the
winner are valid in the cycle after the stop and go to the core's response, so D = 1 holds as in
SC-flip mode. ``ff_psum`` folds each slot's new bit into its parent's partial sums at the end of
c + 2, clearing the stages that the leaf opens, so ``beta_o`` is valid from c + 3. The slot copies in
both units are multiplexers of eight inputs in front of every register, driven by the parent indices
from the registers of ``ff_list``.

List early stop
~~~~~~~~~~~~~~~

A list attempt also stops as failed at a split or check of bit index b when every live slot is flagged
or has a PM above ``b + LIST_STOP``. The bound grows by one PM unit a bit, which at the four measured points
lies between the slow growth of the correct path's metric and the fast growth of the metrics of paths
through noise. It is applied at splits and checks only, so the stop bit is a leaf outside the frozen
set and the attempt length keeps depending on N, K and the stop bit alone. With ``LIST_STOP`` at 0xFFFF no PM can pass the bound
and the early stop is off.

``ff_list`` treats a kept candidate that is above the bound like a flagged one. In c it registers
``b + LIST_STOP - PM`` of every live slot, and in c + 1 each candidate compares its penalty with the
difference of its parent, beside the pairwise orders. A candidate that is kept, unflagged and within
the bound is open, and the attempt stops when no candidate is open. The double-precision model uses
the bound divided by the demapper's four input steps per LLR unit.

The candidates below were compared on the same draws: the 20,000 noise-only draws a point of the
noise figure, and 5,000 blocks at each of four Es/N0 values around the 1% point for the BLER cost.
A stop only turns FOUND into FAILED, so no candidate can raise the false FOUND count, which is 0 in
80,000 draws without a further stop. PM below is the smallest PM of the unflagged live slots, and a
cost shown as > 0.3 means that 1% BLER was not reached within the measured range. No make target
gives the two tables, which were measured while CRC bits 8 to 23 were still split. Only the first row (LIST_STOP = 0xFFFF) and the rows of a bound in b can be
rerun, with the ``--list-stop`` option of ``noise_stats.py`` and ``bler.py``.

================================================  ============  ============  ============  ============
Rule, noise-only mean attempt over L_full(list)   A 40, L 2     A 40, L 8     A 64, L 2     A 64, L 8
================================================  ============  ============  ============  ============
all slots flagged (no further rule)               0.720(1)      0.791(1)      0.766(1)      0.825(1)
PM > 200 at every split                           0.296(0)      0.255(0)      0.477(1)      0.110(0)
PM > 300 at every split                           0.396(1)      0.255(0)      0.754(1)      0.226(0)
PM > 200 from the first CRC bit on                0.446(0)      0.555(0)      0.512(0)      0.574(0)
PM > 24 times the mean channel LLR magnitude      0.435(1)      0.259(0)      0.765(1)      0.254(0)
PM - A/4 > 32 for every slot (see below)          0.465(2)      0.244(1)      0.750(1)      0.159(1)
PM > 3 times the count of list leaves decided     0.077(0)      0.073(0)      0.067(0)      0.056(0)
PM > b                                            0.213(1)      0.255(0)      0.400(1)      0.174(1)
PM > b + 16                                       0.253(0)      0.255(0)      0.480(1)      0.194(1)
PM > b + 32 (reset value)                         0.280(0)      0.256(0)      0.567(1)      0.213(0)
================================================  ============  ============  ============  ============

The figure in parentheses is the standard error in units of the last digit.

================================================  ============  ============  ============  ============
Rule, BLER cost at 1% of the fixed-point model    A 40, L 2     A 40, L 8     A 64, L 2     A 64, L 8
================================================  ============  ============  ============  ============
PM > 200 at every split                           0.01 dB       > 0.3 dB      0.00 dB       > 0.3 dB
PM > 300 at every split                           0.00 dB       0.07 dB       0.00 dB       > 0.3 dB
PM > 200 from the first CRC bit on                0.01 dB       > 0.3 dB      0.00 dB       > 0.3 dB
PM > 24 times the mean channel LLR magnitude      0.34 dB       > 0.3 dB      0.00 dB       > 0.3 dB
PM - A/4 > 32 for every slot                      0.01 dB       0.04 dB       0.00 dB       0.01 dB
PM > 3 times the count of list leaves decided     > 0.3 dB      > 0.3 dB      > 0.3 dB      > 0.3 dB
PM > b                                            0.00 dB       0.00 dB       0.00 dB       0.00 dB
PM > b + 16                                       0.00 dB       0.00 dB       0.00 dB       0.00 dB
PM > b + 32                                       0.00 dB       0.00 dB       0.00 dB       0.00 dB
================================================  ============  ============  ============  ============

A fixed threshold cannot serve all four points. Noise-only metrics at A = 64, L = 2 stay below 250
until past 60% of the attempt, while correct paths at L = 8 near -7 dB reach 350, because the
demapper's LLRs there are mostly noise. Scaling by the mean channel LLR magnitude fails at L = 8 for
the same reason. In the path-relative rule, A is the sum of the magnitudes of the leaf and Rate-0 LLRs
on the slot's own path. It costs little but never stops A = 64, L = 2, whose metrics are small beside
the magnitudes of its many information leaves. A bound proportional to the leaves decided is too low
at the first splits. The bound in the bit index separates noise from the correct path at all four
points. The offset trades the noise figure at A = 64, L = 2 against a loss at high Es/N0, where a few
wrong LLRs at full scale can take a correct path of a short or shortened code past a low bound. At
an offset of 16 the rule stopped 14 of 3,000 correct blocks at A = 64, L = 1 and 6 dB, and none at
32. Offsets of 48 or more miss 0.60 at A = 64, L = 2 (0.645 at 48).

The reset value of 32 gives these figures, from ``make noise-stats-list`` (20,000 draws a point, 8 s
on two processes) and from ``bler.py --mode list --full --jobs 3`` (20,000 blocks a
point, 377 s on three processes). All Es/N0 values are at 1% BLER. Checking CRC bits 8 to 23 cost
0.23 dB of the fixed-point list at A = 40, L = 2, 0.34 dB at (40, 8) and at most 0.03 dB at A = 64
against splitting them, on the same draws, because a check never corrects a wrong RNTI-scrambled bit.

=======  ==========  ===========  ===========  ===========  ============  ========  ==========
Point    Noise-only  Mean + 3 SE  Fixed list   Without the  Double list   SC-flip   Cost of
         mean                                  early stop   (same rule)   T = 8     the stop
=======  ==========  ===========  ===========  ===========  ============  ========  ==========
40, 2    0.2804      0.2814       -0.65 dB     -0.65 dB     -0.65 dB      -0.17 dB  0.00 dB
40, 8    0.2555      0.2556       -6.94 dB     -6.94 dB     -6.99 dB      -6.47 dB  0.00 dB
64, 2    0.5674      0.5709       0.83 dB      0.83 dB      0.84 dB       1.48 dB   0.00 dB
64, 8    0.2126      0.2139       -5.85 dB     -5.85 dB     -5.87 dB      -5.03 dB  0.00 dB
=======  ==========  ===========  ===========  ===========  ============  ========  ==========

No noise-only draw of the 80,000 ended FOUND. Away from the four points, 10,000 blocks a point at N =
128 (A = 12 to 64, L = 1) and at A = 100 and 140 with L = 2 lost at most 6 correct blocks to the rule
at any of the Es/N0 values measured (2 to 7 dB). The largest loss was at A = 140, L = 2 and 5 dB,
where the errors went from 52 to 58. The rule acts on loud noise. Noise-only input taken through the
demapper at the Es/N0 of the 1% point gives LLRs so small that the rule seldom fires, and its mean
attempt stays at 0.72 to 0.83 of L_full(list), as without the rule. These figures away from the four
points come from runs that no make target repeats.

Prep and scheduling in list mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

MODE is a field of ``ff_set_t`` and is latched with the shadow set. The scheduler passes it to the
prep units as ``dec_mode`` of ``ff_prep_req_t``, and ``ff_frozen`` writes it into the parameter word
of the set, together with L_full of that mode. ``ff_frozen_len`` computes the list length from the
same schedule words as the SC-flip length. Each leaf of a word weighs its two selection cycles when
it is a list leaf, plus the cycles at eight LLRs a slot of the steps into the nodes of stages 0 to 5
that start at it and whose parent is not Rate-0. Each word gives four sums of these weights (every
leaf, the leaves after its first list leaf, those up to its last list leaf, and those between the
two), and the length adds, over the words, the sum that fits the position of b0 and of the last list
leaf. The steps along the path to b0 at 64 LLRs a cycle, S, D and the selection of b0 are a constant
per N, and the steps into nodes of stage 6 and up come from the Rate-0 flags of the words. The last
list leaf is the last information or CRC bit, since the schedule mask is the frozen set below N =
512 and leaf 511 is never pre-frozen at N = 512, and an assertion checks this on every prep.

In a list occasion the prep stage applies the rule of the interface specification, section Prep
stage. ``ff_dispatch`` keeps ``left_o``, the number of cycles from the current one to the latest
last cycle of the running attempt, loaded with L_full - 1 at the launch and counted down to zero. A
core whose sets are not both free takes a list prep only while it runs an attempt and the prep
length of the current hypothesis, from a constant table over L, is at least ``left_o``. This is an
11-bit compare per core, with no sum of occasion cycles. The core is chosen by the count of free
sets of the cores that may take the prep, which is the SC-flip choice over the usable sets. Dispatch
needs no other change for list mode, since a list set never becomes ready for a retry and its L_full
is that of its parameter word. An assertion of the scheduler (``a_list_set_taken``) requires that a
list set starts its attempt, or is skipped, in the cycle after its prep, unless an abort takes
effect.

Storage of the list engine
~~~~~~~~~~~~~~~~~~~~~~~~~~

Slot 0 of the stage slices, the partial sums and the CRC state is the storage of SC-flip mode, so
list mode adds slots 1 to 7 of each, the pointer table and the slot state of ``ff_list``. Counted from
the declarations of ``ff_sc_dp`` (``slice_q``, ``pointer_q``), ``ff_psum`` (``beta_q``), ``ff_crc``
(``syndrome_q``, ``mask_q``, ``payload_q``) and ``ff_list`` (``pm_q``, ``flag_q``, ``live_q``), these
arrays come to 33,677 flops per core.

=============================  ==========  ==========================================
Array                          Flops       Size
=============================  ==========  ==========================================
stage slices 1 to 7            28,560      7 slots x 510 LLRs x 8 bits
pointer table                  192         8 slots x 8 stages x 3 bits
partial sums of slots 1 to 7   3,577       7 slots x 511 bits
CRC state and payload          1,204       7 slots x (24 + 8 + 140) bits
path metrics, flags, live      144         8 slots x (16 + 1 + 1) bits
=============================  ==========  ==========================================

Pipeline and control registers come on top of these, among them the per-slot parity bits and winner
of ``ff_crc`` and the candidate registers of ``ff_list``. The list mode has no operand registers of
its own, since both modes use those of ``ff_sc_dp``. The arrays take a core from about 21,100 flops
to about 54,800, and ``ff_scf_ue2`` holds two such cores. Synthesis of the core alone counts 54,812
registers (see Datapath). Each slice is under the 4,096-bit macro threshold and stays in flops.

ff_dup
------

The duplicate check sits in ``ff_dci_out`` between the reorder buffer and the sink. It holds one
record (``ff_rec_t``) and a table of ``Cfg.dup_entries`` (16) entries in flops, each with the
hypothesis index, size index, RNTI index, 140 payload bits, L and start CCE of a FOUND record. Its
state is empty, compare or offer.

========  ====================================================================================
Cycle     Action
========  ====================================================================================
x         ``rec_ready_o`` is high, the record is taken into the holding register
x + 1     every entry is compared in parallel and the 16 match bits and the full flag are
          registered; a record of hypothesis 0 empties the table
x + 2     the first matching entry in table order gives the kept hypothesis, and the record is
          offered with ``rec_valid_o``
y         the sink accepts it, a FOUND record that matched no entry is written at the end of
          the table unless it is full, and ``rec_ready_o`` is high again from y + 1
========  ====================================================================================

An entry matches when it is valid (below the entry count), its size index, RNTI index and payload
equal the record's, its L differs, and the CCE ranges overlap, that is ``s_e < s_r + L_r`` and
``s_r < s_e + L_e`` on 8-bit sums. The compare cycle holds one 140-bit equality and two 8-bit
additions per entry, and the offer cycle a 16-bit priority select and a 6-bit multiplexer in front of
the sink's own register. A table holding 16 entries is still searched, and only a FOUND record that
matches none of its entries gets the unchecked flag. The table is emptied on hypothesis 0 rather than
on a change of occasion number, because the number repeats after 256 occasions and an occasion without
hypotheses writes no record. ``busy_o`` is high from x + 1 to y.

ff_dci_out
----------

The record sink is ``ff_dup`` followed by one of two sinks, chosen by ``Cfg.sink``: ``ff_rec_fifo``
in ``ff_scf_ue`` and ``ff_ring_wr`` in ``ff_scf_ue2``. Both sinks take ``ff_rec_t`` through the same
valid and ready pair, so the duplicate check sees no difference between the builds. The outputs of the
sink that is not built are tied off. In ``ff_scf_ue2`` a window request is answered one cycle later as
empty and ``level_o`` is zero, and in ``ff_scf_ue`` the ring status and every AXI4 output are zero.
``busy_o`` is the OR of the busy flags of the duplicate check and the sink, and it is the sink's part
of STATUS.IDLE.

The FIFO sink holds one record in a 256-bit register and writes it as eight words into an
``ff_ram_256x32`` macro (32 records of 8 words), one word in each cycle in which the FIFO has room and
no window request is present. It takes the next record in the cycle after the last word. Its state is
the write and read pointers, the level, the word count and the registered RECORD and OCC_DONE events.
A window read uses the macro port in its request cycle and answers in the next. Payload deinterleaving
is done in ``ff_crc``.

Ring writer
~~~~~~~~~~~

``ff_ring_wr`` stages two records in flops (``stage_data_q``, 512 bits) as a two-entry queue with a
head index and a count. A record is taken whenever the count is below two, and an entry is freed only
by the OKAY response of its burst, so ``rec_ready_o`` depends on registered state alone. The count
``issued_q`` says how many entries from the head have a burst that will be answered. The issue pointer
I is kept as its own register rather than as RING_WR plus ``issued_q``, so that the ring-full test is
one 16-bit subtraction of RING_RD and a mask of the bits at and above RING_SIZE.

The issue decision is combinational from registers in the same cycle, and AWVALID is that decision,
so a burst is issued in exactly the cycle in which the rules of the interface specification, section
Ring writer, hold. The decision never reads an AXI4 input of the same cycle, which makes these
readings of the rules exact:

- a burst counts as outstanding up to and including the cycle of its write response, so a response
  frees room for a new issue from the next cycle;
- the W beats of the previous burst count as accepted from the cycle after the handshake of the last
  beat;
- a burst may be issued in the cycle of an error response, and it then counts among the bursts still
  outstanding at that point.

AWADDR is ``RING_BASE + 32 (I mod 2^RING_SIZE)``, formed by a 27-bit addition on the slot address.
The address and the entry of a burst are registered in its issue cycle and shown from those registers
while AWVALID waits for AWREADY, because an error response in that time moves I back to RING_WR. The
AW channel and the W channel never overlap. The W beats run from the cycle after the AW handshake,
with a 2-bit beat counter selecting 64 bits of the staged record, and WLAST marks beat 3. With AWREADY
and WREADY high, a burst takes five cycles from issue to the cycle in which the next one may be
issued, which is slower than the duplicate check can deliver records and far faster than an occasion
needs.

Write responses are matched in order. ``stale_q`` counts the outstanding responses that belong to
bursts issued before an error. A response that is not stale and is OKAY or EXOKAY advances RING_WR and
the head, and raises ``record_event_o`` and, for the last record of an occasion,
``occ_done_event_o``. A response that is not stale and is SLVERR or DECERR raises
``ring_status_o.error``, clears ``issued_q``, sets I to RING_WR and marks every burst still
outstanding as stale, including one issued in that cycle. The three events are combinational from the
B channel, so ERR.RING_ERROR and IRQ_STATUS.RECORD are set at the edge that ends the response cycle,
in the same cycle in which RING_WR shows the new value. The register file returns ERR.RING_ERROR as
``ring_cfg_i.halt``, and the writer issues again once that bit is clear and ``stale_q`` is zero, from
the head, which holds the failed record.

BREADY comes from a flop that the reset clears and every later edge sets, to keep the reset net off
the output port. It is low in the first cycle after reset and high from the second. No write response
can be due in that first cycle, because the subordinate is reset with the block or no burst was
outstanding. The staging count is zero in that first cycle, so AWVALID and WVALID stay low without a
gate of their own. Reset drops the staged records and the outstanding bursts, which is safe only
because the subordinate is reset with the block or the block was idle.

The assertions at the end of the module cover the AXI4 handshakes (AWVALID and WVALID held with a
stable payload, no W beat together with AWVALID, WLAST on beat 3 only, BREADY low in reset and in the
first cycle after it and high later), the limits (two staged records, ``Cfg.ring_outstanding`` bursts,
no response without an outstanding burst) and the pointers (I minus RING_WR equals ``issued_q``,
RING_WR and I never more than 2^RING_SIZE records ahead of RING_RD, no issue while halted).

The latest path of the sink starts at the RING_BASE and RING_SIZE registers of ``ff_csr`` and runs
through the mask and the slot addition to AWADDR. The B channel reaches the register file through two
gates to the ERR and IRQ_STATUS flops.

RAM wrappers and tables
-----------------------

``ff_ram_2048x39`` and ``ff_ram_256x32`` wrap the ASAP7 macros ``fakeram7_2048x39`` and
``fakeram7_256x32`` with a request, write enable, address, write data and read data valid one cycle
after a read request. Their simulation models in ``dv/models`` check that the enables are known. The
constant tables of ``ff_tables_pkg`` (reliability sequence, sub-block pattern, DCI interleaver, CRC
columns and ones constants) are generated by ``scripts/gen_tables.py``, and ``ff_frozen_pkg`` derives
the per-N reliability order and the mask table from them at elaboration.

Constraints
-----------

One SDC serves every synthesized top. It gives the stream, APB, stamp and interrupt ports a maximum
delay of 30% of the 2,083 ps period and a minimum of 20 ps. The AXI4 ports get their own variables,
at the same values, so that the interconnect's share can be changed alone. The AXI4 port lists
are taken with ``get_ports -quiet`` and are empty in ``ff_scf_ue`` and ``ff_sc_core``, so those tops
skip the two AXI4 groups without a warning. ``make synth`` builds ``ff_scf_ue``, ``ff_scf_ue2`` and
``ff_sc_core``.

Layout
------

Both tops are laid out whole, each from its netlist of ``make synth``, by the stock OpenROAD flow on
the ASAP7 platform with one configuration (``syn/config.mk``) and the SDC of synthesis. The Makefile
gives the flow the top's name and netlist, and ``make pnr`` lays out ``ff_scf_ue``, then
``ff_scf_ue2``, checks each layout's reports and runs the equivalence check.

========================================  =========================================  ======================================
Setting                                   Value                                      Reason
========================================  =========================================  ======================================
``CORNER``, ``CORNERS``                   ``WC``; ``WC BC``                          setup at the slow corner, hold at both
``WC_LIB_FILES``, ``BC_LIB_FILES``        RVT NLDM cells and the macros              the macros are timed at both corners
``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``  ``fakeram7_2048x39``, ``fakeram7_256x32``  LLR banks and record FIFO
``MACRO_PLACE_HALO``                      2 x 2 um
``GDS_ALLOW_EMPTY``                       ``fake.*``                                 the kit's macros have no layout
``CORE_UTILIZATION``                      45%, aspect ratio 1
``PLACE_DENSITY``                         0.60                                       the platform's default
``SETUP_SLACK_MARGIN``                    60 ps                                      timing is repaired on estimated wires
``HOLD_SLACK_MARGIN``                     30 ps                                      the same
``RESET_TREE_BUILT``                      set                                        the SDC then times ``rst_ni``
``POST_CTS_TCL``                          ``syn/pnr_hold.tcl``                       hold repair past the stock buffer cap
``POST_GLOBAL_ROUTE_TCL``                 ``syn/pnr_setup.tcl``                      setup repair to 120 ps and hold repair
                                                                                     to its margin before routing
``ROUTED_HOLD_MARGIN``                    10 ps                                      hold margin on the routed wires
``POST_DETAIL_ROUTE_TCL``                 ``tools/pnr_route.tcl``                    setup and hold repair on the extracted
                                                                                     routed wires, then routing again
``POST_FINAL_REPORT_TCL``                 ``syn/pnr_figures.tcl``                    slacks per corner and unrouted nets
========================================  =========================================  ======================================

Beside the stock repairs, three hooks repair timing. The registers of the eight stage slices of
``ff_sc_dp`` are loaded straight from the elements, so each of them needs a hold buffer at the fast
corner, more than the stock repair inserts. ``syn/pnr_hold.tcl`` therefore repairs hold again after the clock tree, to
``HOLD_SLACK_MARGIN`` whenever the worst hold slack is below it, with buffers allowed up to half the
instance count, and legalizes the placement. The APB write paths into ``ff_csr`` need some 250 ps of
delay for hold against the propagated clock, so hold buffers can push them past setup. The setup
margins keep room on those paths while hold is padded.

Detailed routing takes up to about 80 ps from the estimated setup slack of the APB input paths.
``syn/pnr_setup.tcl`` therefore repairs setup once more after global route, to 120 ps on the
estimated wires, keeping every hold buffer. It then repairs hold to ``HOLD_SLACK_MARGIN`` whenever
the worst hold slack is below it, because the setup repair can give hold slack back, and writes the
route guides anew after either repair.

The routed clock and data wires still move hold slack by more than its margin at some ends, among
them the write data pins of the LLR banks. After detailed routing, ``tools/pnr_route.tcl`` extracts
the routed wires, repairs setup to zero slack and hold to ``ROUTED_HOLD_MARGIN`` where either falls
short, and routes the changed nets again with the options of the stock routing step. The final
report extracts the wires once more, and its figures are the ones checked.

A layout passes only if every signal net is routed, the router finds no DRC violation and no open,
dead end, ring or joint on the final wires, no setup or hold slack is negative at either corner, no
corner is left untimed, the clock keeps its uncertainty, the clock period is 2,083 ps, and every input except
``clk_i`` and every output has both a minimum and a maximum delay. ``scripts/pnr_report.py`` reads
these from the flow's reports and fails on a missing report or figure.

Both tops pass. The figures below are from ``make pnr`` on the current RTL, with setup at the slow
corner (``WC``) and hold at both, after extraction of the routed wires. The two layouts ran one after
the other on four threads each of an eight-core machine, in 14 and 34 minutes.

====================================  =======================  =======================
Figure                                ``ff_scf_ue``            ``ff_scf_ue2``
====================================  =======================  =======================
setup worst slack, TNS at ``WC``      +56.6 ps, 0              +28.8 ps, 0
hold worst slack, TNS at ``WC``       +99.4 ps, 0              +94.7 ps, 0
setup worst slack, TNS at ``BC``      +453.1 ps, 0             +458.9 ps, 0
hold worst slack, TNS at ``BC``       +21.6 ps, 0              +14.9 ps, 0
standard cells without fill           590,436                  1,068,459
area of cells and macros              84,775 um^2              142,519 um^2
utilization                           55.8%                    56.7%
signal nets routed                    579,398 of 579,398       1,049,326 of 1,049,326
router DRC violations                 0                        0
wiring faults                         0                        0
====================================  =======================  =======================

Hold repair inserted about 154,000 buffers in ``ff_scf_ue`` and about 279,000 in ``ff_scf_ue2``, summed
over the repair steps of the flow's logs, of which 33 in ``ff_scf_ue`` after detailed routing and none
in ``ff_scf_ue2``, where the repair after routing found no hold slack below its margin.

The latest path of ``ff_scf_ue`` starts at an APB input and ends at the read data register of
``ff_csr``, and that of ``ff_scf_ue2`` at a working-set register of ``ff_csr``. The inputs' minimum
delay of 20 ps is taken against a clock that reaches the registers later at the fast corner, so hold
repair pads these paths with buffers that the slow corner then pays for. In both tops the worst hold
path at the fast corner runs from a write data register of ``ff_llr_buf`` into an LLR bank macro.

Paths that miss the clock are fixed in the RTL, by pipelining or by moving logic, never by a longer
period. The SDC holds two exceptions, each with its reason in a comment beside it. The path from
``rst_ni`` is false before layout, because the reset net has no buffer tree until placement. Paths to
the observation port of ``ff_sc_core`` are false, because that port exists only when the core is
synthesized alone and is removed in both tops. Every exception added later must carry its reason in
the same way.

Each routed netlist is proved equal to its RTL by ``make lec``, which ``make pnr`` runs after the
layouts. The reference is the flat word-level copy of the RTL that synthesis writes, the macros are
compared at their pins, and registers may be merged or moved. Only a proof counts. A run that ends
without an answer or runs out of its time budget is a failure.

Storage
-------

The figures count the declared flops of the synthesized code, including the reserved and constant bits
that synthesis removes.

=====================================  ===========  ===========================================
Unit                                   Flops        Macro bits
=====================================  ===========  ===========================================
ff_csr                                 2,498
ff_llr_buf                             377          319,488 (4 x 2048 x 39), 124,416 used
ff_hyp_sched                           94
ff_dispatch, per core                  106
ff_hyp_iter                            20
ff_rob                                 2,340
ff_rate_rec                            179
ff_frozen and its four sub-modules     1,385
ff_sc_core control                     184
ff_chan_set, two sets                  13,056
ff_sc_ctrl                             1,572
ff_sc_dp                               5,222
ff_psum                                540
ff_crc                                 275
ff_flip, two lists                     272
ff_dup                                 2,897
ff_rec_fifo (ue)                       281          8,192 (256 x 32)
ff_ring_wr (ue2)                       593
=====================================  ===========  ===========================================

The core figures are per core, and ``ff_scf_ue2`` holds two. Without the list engine a core holds
about 21,100 flops. Its largest arrays are one set's channel LLRs (4,096 bits) and each of the eight
stage slices (4,080 bits), all at or under the macro threshold.

The table was counted while release 1.0 was designed, and ``ff_chan_set``, ``ff_crc``, ``ff_csr``,
``ff_dup``, ``ff_hyp_sched``, ``ff_ring_wr``, ``ff_sc_core``, ``ff_sc_ctrl`` and ``ff_sc_dp`` changed
after the count and before that release. It is not recounted for release 1.1. The arrays that the list
engine adds to every core are given in List engine, section Storage of the list engine. Outside the
engine, a count of the elaborated RTL of both releases finds 334 more flops in ``ff_scf_ue``, of which
287 are in ``ff_frozen_len`` for the list length and 34 in ``ff_csr`` for MODE, and the rest in
``ff_dispatch``, ``ff_frozen`` and the core control.

The rows of ``ff_sc_dp``, ``ff_psum`` and ``ff_crc`` are those of SC-flip mode alone. These units now
also hold slots 1 to 7 of list mode, and synthesis of the core alone counts 54,812 registers, against
63,339 with a datapath per mode (see Datapath). The row of ``ff_sc_ctrl`` counts its copy of the flags,
which it no longer holds, and ``ff_list_ctrl`` holds no copy either.
