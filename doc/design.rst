Flatfish-SCF design
===================

The single-core build ``ff_scf_ue`` is a chain of units on one clock with one active-low asynchronous
reset. ``ff_llr_buf`` takes the stream into two LLR banks, ``ff_csr`` holds the working and shadow
sets, ``ff_hyp_sched`` walks the hypotheses of the running occasion and hands each to the prep stage,
where ``ff_rate_rec`` and ``ff_frozen`` fill a free input set of ``ff_sc_core`` side by side. The core
decodes one attempt at a time, the scheduler writes each outcome into its reorder buffer, and
``ff_dci_out`` moves retired records into the FIFO that software reads. Every rule visible at the
ports is in the interface specification, which this document refers to by section title.

.. code-block:: text

   AXI4-Stream --> ff_llr_buf --pairs--> ff_rate_rec --+
                     |    ^                             +--> ff_sc_core
                full |    | take, release  ff_frozen --+       ^     |
                     v    |                   ^ prep       req |     | rsp
   APB <--> ff_csr --shadow--> ff_hyp_sched --+----------------+     |
              ^                (ff_hyp_iter, ff_rob) <----------------+
              | window                 | rec
              +------ ff_dci_out <-----+

The build is set by one ``ff_cfg_t`` parameter (``CfgUe``: one core, FIFO sink, 32 records, 8 reorder
slots), and the bus structs are type parameters with the defaults of ``ff_pkg``. Arrays over 4,096
bits are SRAM macros behind the project's RAM wrappers, and every other array is flops. The scheduler
and the reorder buffer are written for two cores, and in this build the second core's entries are tied
off. The top also drives ``mon`` (``ff_mon_t``) for the testbench, which carries no function.

Internal interfaces
-------------------

=====================  ========================  ==================================================================
Struct                 From, to                  Content
=====================  ========================  ==================================================================
``ff_set_t``           ff_csr, scheduler/core    shadow set: 64 candidates, 4 sizes, 8 RNTIs, T, deadline
``ff_bank_info_t``     ff_llr_buf, scheduler     next full bank in order: bank, occasion, C, stamp
``ff_bank_release_t``  scheduler, ff_llr_buf     bank and occasion number of a release
``ff_bank_rd_req_t``   ff_rate_rec, ff_llr_buf   read of one pair (12 LLRs) of a bank
``ff_prep_req_t``      scheduler, prep units     core, set, bank, start CCE, L, log2 N, E, K, A, rate-matching mode
``ff_chan_wr_t``       ff_rate_rec, core         init, accumulate, three quad addresses with enables, 12 LLRs
``ff_setup_wr_t``      ff_frozen, core           one 64-bit word of the frozen mask, schedule mask, roles or
                                                 ``ff_setup_param_t`` (log2 N, K, A, CRC constant, L_full)
``ff_attempt_req_t``   scheduler, core           set, sequence number, hypothesis, retry
``ff_attempt_rsp_t``   core, scheduler           verdict in the attempt's last cycle: pass, RNTI index, stop
                                                 bit, retry, flipped bit, next flip, payload
``ff_rec_t``           scheduler, ff_dci_out     complete ``ff_record_t`` and a last-of-occasion flag
``ff_win_req_t``       ff_csr, ff_dci_out        record window read of one word, answered by ``ff_win_rsp_t``
=====================  ========================  ==================================================================

ff_csr
------

The register file holds the working set and the shadow set (``ff_set_t``, 1,220 bits each), ARMED,
QUIESCE, a running HYP_COUNT, ERR, IRQ_STATUS, IRQ_ENABLE and the interrupt flop. HYP_COUNT is kept up
to date on every CAND write by adding the new mask's population and subtracting the old one, so an ARM
decides its refusal without a scan of the table. The shadow set is copied from the working set at the
edge that ends the occasion start cycle, and the scheduler and the core read it directly.

Register reads are decoded in the APB setup phase and registered, so the access phase only selects
between that word, PSLVERR and the window. A window read issues ``ff_win_req_t`` in its first access
cycle and returns the macro's word in the second. ERR takes a stream error at the edge after the one
that accepted its beat, because ``ff_llr_buf`` registers its error flags. PREADY, PSLVERR and PRDATA
are combinational from the request in the access cycle, so the APB input and output delays share one
cycle, and the write checks (strobe, range, ARMED, arm refusal) sit on that path.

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
prep stage (idle, decide, prep, done) with a countdown of ``P(L) - 2`` after the decision cycle, and
per core and input set its free and ready flags, sequence number, hypothesis and the latest start
cycle ``deadline - L_full``. That last value is captured when ``ff_frozen`` reports done, so dispatch
compares the counter with one register instead of adding L_full in the dispatch cycle. Occasion start
is one combinational term of ARMED, the next full bank, QUIESCE and ``finished``, and it is also the
bank take. The record of each hypothesis is built in the decision cycle with every field known then
(occasion, hypothesis, size index, L, start CCE, A, stamp, cycle) and allocated in the reorder buffer.
An attempt's verdict writes status, attempts, RNTI index, stop bit, completion cycle and payload into
the slot in its last cycle, and the slot is marked done a cycle later, which is the record write of
the interface specification, section Results and the reorder buffer.

``ff_hyp_iter`` gives the current hypothesis and whether it is the last. It searches the 64
candidates' size masks for the first and the next set bit in two levels of eight, and it computes the
validity of every candidate and size in parallel, so the current hypothesis only selects flags. In the
cycle after occasion start it returns the first and the second position at once, and an advance in
that cycle is taken through a skip flag to keep it off the search path.

``ff_rob`` has eight slots of 256-bit records and a free-running 4-bit sequence number. A slot counts
from its allocation to its retire cycle. The allocated record is written one cycle after the decision
to keep the decision off the write enables of the whole array, and the head bypasses that register
when the slot retires in the next cycle. Records retire in sequence order through a valid and ready
pair, and the payload is masked to A bits on the result write.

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
reliability order of N from the most reliable end, 16 ranks a cycle (8, 16 or 32 cycles), and finds
the rank of the K-th position outside the pre-frozen set by prefix counts. For N = 512 it does this
for two bound sets at once, the hypothesis's own and the partner case (L = 4 puncturing against L = 8
repetition), which gives the schedule mask of the interface specification, section Schedule mask.
``ff_frozen_roles`` filters the DCI interleaver for K, eight entries a cycle over 21 chunks, and packs
the roles eight to a 64-bit word. ``ff_frozen_mask`` then emits eight schedule words and eight frozen
words, one a cycle, from a per-lane table of rank and inverse sub-block index (``MaskRom`` in
``ff_frozen_pkg``). ``ff_frozen_len`` counts, per schedule word, the live nodes of stages 0 to 6 and
the merged steps, adds two cycles per live stage-7 node and four per live stage-8 node, and gives
L_full. The parameter word goes last. An assertion bounds done to 71 cycles after the request, inside
the shortest prep of 72 cycles.

Storage is pipeline registers only (1,385 flops over the five modules). The widest logic is the
16-lane prefix count of the scan and the 127-bit population count of the length unit, each in its own
stage.

ff_sc_core
----------

The core owns two input sets (``ff_chan_set``), the step controller, the datapath, the partial sums,
the distributed CRC and the flip list. Its attempt control goes idle, prime, run. For an attempt
started in cycle t, the controller computes the first step in t + 1, the datapath registers it, and
the first step executes in t + 2, so S = 2. A leaf decided at the end of step cycle c is registered in
c + 1 towards ``ff_crc`` and ``ff_flip``, the CRC verdict is registered in c + 2, and the response is
valid in that cycle, so D = 2. The walk halts on the response, and decisions of cycles c + 1 and c + 2
reach neither the CRC nor the flip list. The core reads the RNTI table and T from the shadow set
without a copy, which holds because an occasion starts only after every attempt of the previous one
has stopped.

``ff_chan_set`` is one input set: 512 channel LLRs of 8 bits in rate-matching order (4,096 flops), the
frozen and schedule masks (512 bits each), 21 role words of 64 bits and the parameter word. A channel
write reads, saturates and writes back three quads in one cycle. The datapath reads the channel LLRs
through the inverse sub-block interleaver, which is fixed wiring per N, so no deinterleaving pass is
needed.

``ff_sc_ctrl`` registers the Rate-0 flags of every node of stages 0 to 8 (1,022 bits) from the
schedule mask of the attempt's set at start. Its walk state is the node last landed in (position and
one-hot stage) and a chunk count for steps wider than 64 LLRs. Each cycle it works out the step out of
every stage at once from the four grandchildren flags around the position, picks the source stage (the
current one, or after a leaf the first ancestor with a live right child), and applies the merge rule
of the interface specification, section Steps. The result is registered by the datapath, so the
controller's lookahead never sits in the step loop.

``ff_sc_dp`` holds the stage memory ``alpha`` for stages 1 to 8 (510 LLRs, 4,080 flops) and the root
operands, which are read from the channel set a cycle ahead into two 64-LLR registers. Its step
controls (one-hot stage and chunk selects for reads and writes) are decoded a cycle ahead. In a step
cycle the 64 ``ff_sc_pe`` elements compute f or g on up to 64 pairs, and in a merged cycle elements 32
to 47 take a second operation on the first one's outputs. ``ff_sc_pe`` forms f by sign compares on the
sum and the difference and g as both saturated sums with the partial sum selecting last.

``ff_psum`` keeps the left-child partial sums of every stage (511 bits). The decided bit, with the
flip injected when its index equals the selected flip index, waits one cycle in a pending register and
is folded into the sums on the read side, so the decision's fan-out to every stage stays out of the
cycle that produced it.

``ff_crc`` holds the 24-bit syndrome, the RNTI mask, the pass flag and the 140-bit payload. It fetches
roles two bits ahead and precomputes for the next bit its CRC column (``FF_CRC_COL``), its parity
select and the RNTI bits, so the decision cycle is one AND-XOR reduction, the mask update and the stop
test. Payload bits are written by role, which places the payload in order without a deinterleaving
pass. ``ff_flip`` is an eight-entry sorted list of (index, magnitude) with one insertion a cycle by
parallel compares and a shift. It is filled during attempts with retry 0 and read at prime for a
retry, but the scheduler issues retry 0 only, so no flip is injected in this build.

Two paths set the core's timing. The step loop runs from the stage memory through the read select,
one PE (two 9-bit adders, saturation and the late select) and, in a merged cycle, a second PE back to
the stage memory, with the partial sum arriving through the read-side fold. The channel write runs
from the core's registered write through three 7-bit quad decodes over 128 quads and a saturating add
into the set's flops.

ff_dci_out
----------

The sink holds one record in a 256-bit register and writes it as eight words into an ``ff_ram_256x32``
macro (32 records of 8 words), one word in each cycle in which the FIFO has room and no window request
is present. It takes the next record in the cycle after the last word. Its state is the write and read
pointers, the level, the word count and the registered RECORD and OCC_DONE events. A window read uses
the macro port in its request cycle and answers in the next. Payload deinterleaving is done in
``ff_crc``, and duplicate suppression is not built.

RAM wrappers and tables
-----------------------

``ff_ram_2048x39`` and ``ff_ram_256x32`` wrap the ASAP7 macros ``fakeram7_2048x39`` and
``fakeram7_256x32`` with a request, write enable, address, write data and read data valid one cycle
after a read request. Their simulation models in ``dv/models`` check that the enables are known. The
constant tables of ``ff_tables_pkg`` (reliability sequence, sub-block pattern, DCI interleaver, CRC
columns and ones constants) are generated by ``scripts/gen_tables.py``, and ``ff_frozen_pkg`` derives
the per-N reliability order and the mask table from them at elaboration.

Storage
-------

The figures count the declared flops of the synthesized code, including the reserved and constant bits
that synthesis removes.

=====================================  ===========  ===========================================
Unit                                   Flops        Macro bits
=====================================  ===========  ===========================================
ff_csr                                 2,498
ff_llr_buf                             377          319,488 (4 x 2048 x 39), 124,416 used
ff_hyp_sched                           254
ff_hyp_iter                            20
ff_rob                                 2,340
ff_rate_rec                            179
ff_frozen and its four sub-modules     1,385
ff_sc_core control                     184
ff_chan_set, two sets                  13,056
ff_sc_ctrl                             1,062
ff_sc_dp                               5,227
ff_psum                                540
ff_crc                                 275
ff_flip                                136
ff_dci_out                             281          8,192 (256 x 32)
Total                                  27,814       327,680
=====================================  ===========  ===========================================

Of the scheduler's flops, 91 belong to the second core's sets and are constant in this build. The core
holds 20,480 of the flops. Its largest arrays are one set's channel LLRs (4,096 bits) and the stage
memory (4,080 bits), both at or under the macro threshold.


