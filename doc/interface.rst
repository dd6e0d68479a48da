Flatfish-SCF interface specification
=====================================

Flatfish-SCF decodes the PDCCH of one monitoring occasion at a time. Soft bits arrive per CCE on an
AXI4-Stream port and are stored in one of two LLR banks. Software programs a working set of tables
over APB4 and arms it. When an armed set and a full bank are both present, an occasion starts: the
working set is copied to a shadow set, every candidate and DCI size pair becomes a hypothesis, and each
hypothesis is rate-recovered and decoded with a distributed CRC, by order-1 SC-flip or, when the
occasion is set to list mode, by a CRC-aided list decoder of eight paths. Every hypothesis
gets exactly one 32-byte record, and records leave in hypothesis order, through a FIFO read over APB in
the single-core build (top ``ff_scf_ue``) and through an AXI4 manager that writes a ring in memory in
the dual-core build (top ``ff_scf_ue2``).

This document fixes everything that is visible at the ports and registers, and every timing rule
needed to predict the start and stop cycle of every decoding attempt. Both builds follow every rule,
and the section Dual-core build gives what differs in ``ff_scf_ue2``.

.. code-block:: text

   AXI4-Stream --> LLR banks --> rate recovery --+--> SC core --> reorder --> FIFO --> APB
                       ^          frozen set ----+       ^          buffer
   APB --> registers --+--> shadow set --> scheduler ----+
   frame timer --------+

Ports
-----

All ports are synchronous to ``clk_i``. Bus request and response structs are type parameters of the
top, with the defaults of ``ff_pkg`` shown here.

================  =====  ===============  =================================================
Port              Dir    Type             Description
================  =====  ===============  =================================================
``clk_i``         in     logic            Clock, 480 MHz
``rst_ni``        in     logic            Asynchronous reset, active low
``llr_req_i``     in     ff_axis_req_t    TVALID, TDATA (48 bits), TUSER (1 bit), TLAST
``llr_rsp_o``     out    ff_axis_rsp_t    TREADY
``apb_req_i``     in     ff_apb_req_t     PSEL, PENABLE, PWRITE, PADDR (12 bits), PWDATA, PSTRB, PPROT
``apb_rsp_o``     out    ff_apb_rsp_t     PREADY, PRDATA, PSLVERR
``stamp_i``       in     ff_stamp_t       Frame timer: slot (8 bits) and symbol (4 bits)
``irq_o``         out    logic            Interrupt, level, active high
``axi_req_o``     out    ff_axi_req_t     ``ff_scf_ue2`` only: AW and W channels, BREADY
``axi_rsp_i``     in     ff_axi_rsp_t     ``ff_scf_ue2`` only: AWREADY, WREADY, B channel
================  =====  ===============  =================================================

Clock and reset
---------------

The block has one clock and one reset, so there is one reset domain. While ``rst_ni`` is low, TREADY
and PREADY are low and ``irq_o`` is low. Reset returns every unit to idle, drops any occasion in
progress without records, empties both LLR banks, the reorder buffer and the FIFO, and sets every
register to its reset value. An APB transfer in progress when ``rst_ni`` falls is abandoned, and the
master must start it again after reset. TREADY is registered, so it is still low in the first cycle
after ``rst_ni`` rises and rises in the next one.

PREADY is gated by a register that reset clears and that is set at the first rising edge of ``clk_i`` at
which ``rst_ni`` is high, as for BREADY (see Reset in the dual-core build). PREADY is therefore low
while ``rst_ni`` is low and in the first cycle after it rises, and can be high from the second cycle. A
transfer whose setup phase is the first cycle after reset is served as in any later cycle. A transfer whose setup phase lies in the last cycle of reset has its first access cycle
in the first cycle after reset and takes one wait state, with PREADY high in the second cycle. It reads
the register values of the first cycle after reset, and a write takes effect at the end of the access
cycle with PREADY high. A read of the record window with its setup phase in reset takes its one wait
state in the same cycle, so it has one wait state in all.

Soft values
-----------

An input LLR is a 6-bit two's complement value, positive meaning bit 0, already descrambled. Every
internal LLR is 8-bit two's complement and saturates at -127 and +127, so -128 never occurs. Saturating
addition is written ``sat(x) = min(127, max(-127, x))``.

LLR stream
----------

Beat format
~~~~~~~~~~~

TDATA carries eight LLRs, lane ``i`` in bits ``6i+5:6i``, lane 0 first in stream order. TUSER bit 0 is
set on the first beat of an occasion, and TLAST on its last beat. An occasion of C CCEs carries CCE 0
to C-1 in order, 108 LLRs each, packed eight to a beat across CCE boundaries, so it takes
``ceil(108 C / 8)`` beats. Lanes of the last beat past LLR ``108 C`` are ignored.

Occasions and banks
~~~~~~~~~~~~~~~~~~~

The intake numbers occasions in the order their first beats are accepted, from 0 after reset, modulo
256. Occasion ``k`` is written to bank ``k mod 2``. STATUS.NEXT_OCCASION is the number that the next
accepted first beat gets. It advances when a first beat is accepted, also into the holding register.
A bank is in one of four states.

=======  =====  =========================================================================
State    Code   Meaning
=======  =====  =========================================================================
free     0      holds nothing
filling  1      receives the beats of an occasion
full     2      holds a closed occasion that has not started
owned    3      holds the LLRs of the running occasion
=======  =====  =========================================================================

A bank becomes filling when the first beat of its occasion is written, full when its occasion closes,
owned at occasion start, and free when the running occasion releases it. The running occasion
releases its bank exactly once, in the first of these cycles: the cycle in which its last hypothesis
leaves the prep stage (see Scheduling), whatever that hypothesis's outcome, occasion cycle 1 when it has
no valid hypothesis, and the cycle in which an abort of the occasion takes effect (see Abort). The slot and symbol on ``stamp_i`` are latched in the cycle the first beat of an
occasion is accepted (for a held beat, the cycle it enters the holding register) and become the stamp of every record of that occasion.

Intake rules
~~~~~~~~~~~~

The intake is either outside an occasion, filling a bank, or holding a first beat.

- Outside an occasion, TREADY is high only when the bank of the next occasion is free. A beat with
  TUSER set is accepted and starts the next occasion. A beat without TUSER is accepted and dropped,
  and ERR.STREAM_STRAY is set.
- While filling, TREADY is high. A beat without TUSER is written, or dropped once 96 CCEs are complete
  (the overflow case below). A beat with TLAST closes the occasion.
- A beat with TUSER that arrives while filling is accepted into a one-beat holding register. The
  current occasion closes as if its previous beat had carried TLAST, and ERR.STREAM_MARKER is set.
  TREADY then stays low until the bank of the new occasion is free. The held beat becomes the first
  beat of that occasion in the cycle after the bank is released, or in the cycle after the beat was
  held when the bank is already free, and TREADY rises in the cycle after that. Nothing is lost and the pairing of arms and occasions is kept.
- After reset the intake is outside an occasion, so beats of an occasion that was cut by the reset are
  dropped until the next first beat.

An occasion that closes after B beats holds ``C = min(96, floor(8 B / 108))`` whole CCEs. When
``8 B - 108 floor(8 B / 108)`` is 8 or more and fewer than 96 CCEs are complete, the last CCE is
partial: its LLRs are ignored and ERR.STREAM_PARTIAL is set. Beats that start at or after LLR
``96 * 108`` of an occasion are accepted and dropped, and ERR.STREAM_OVERFLOW is set once for that
occasion. TREADY is registered and never depends on TVALID, TDATA, TUSER or TLAST in the same cycle.

Registers
---------

The APB4 completer has a 12-bit byte address and 32-bit data. Every access takes zero wait states
(PREADY high in the first access cycle), except a read of the record window and a transfer whose setup
phase lies in reset (see Clock and reset), which take exactly one wait state. PPROT is ignored. A write must have PSTRB equal to 4'b1111. An access that ends with
PSLVERR high changes no register, except the error flag that it sets, and reads as zero.

The setup cycle of a transfer is its cycle with PSEL high and PENABLE low. Its access cycles follow,
up to and including the one with PREADY high, and the access cycle of a transfer without wait states
is that one cycle. A register read returns the value that the register reads as in the setup cycle
(in the first cycle after reset for a setup cycle in reset),
so it includes every event of earlier cycles and none of the setup cycle or later. A write takes
effect at the end of its access cycle, and the register reads the new value from the next cycle. A
read of the record window is the exception, with the timing of Record window and FIFO sink.

PSLVERR is returned for a write with another PSTRB, a write to a read-only register, an access to an
unmapped address, a write to the working set while ARMED is set, a refused ARM, a write of RETRIES
with T (bits 3:0) above 8, a write of a SIZE entry with VALID set and A outside 12 to 140, a read of
the record window while the FIFO is empty, and the refused ring register writes of Ring writer. The
record window is unmapped in ``ff_scf_ue2``, and the ring registers are unmapped in ``ff_scf_ue``.

The working set is RETRIES, DEADLINE, MODE, SIZE, RNTI and CAND. Reads always return the working set.

========  ==============  ======  =============================================================  =============
Offset    Name            Access  Fields                                                         Reset
========  ==============  ======  =============================================================  =============
0x000     ID              RO      31:16 identifier 0x4646, 15:8 major and 7:0 minor release      0x46460101
0x004     BUILD           RO      1:0 cores, 2 sink (0 FIFO, 1 ring), 15:8 FIFO records,         build value
                                  23:16 reorder slots, 27:24 outstanding bursts
0x008     CTRL            RW      0 ARM (write 1 arms, reads ARMED), 1 QUIESCE                   0
0x00C     STATUS          RO      0 ARMED, 1 RUNNING, 2 IDLE, 5:4 bank 0 state,                  0
                                  7:6 bank 1 state, 15:8 last started occasion,
                                  21:16 FIFO level, 31:24 number of the next first beat
0x010     ABORT           WO      7:0 occasion number                                            0
0x014     ERR             W1C     see below                                                      0
0x018     IRQ_STATUS      W1C     0 RECORD, 1 OCC_DONE, 2 ERROR                                  0
0x01C     IRQ_ENABLE      RW      0 RECORD, 1 OCC_DONE, 2 ERROR                                  0
0x020     RETRIES         RW      3:0 T, flip retries per hypothesis (0 to 8)                    0
0x024     DEADLINE        RW      19:0 deadline in occasion cycles                               0xFFFFF
0x028     HYP_COUNT       RO      8:0 hypotheses in the working set                              0
0x02C     MODE            RW      0 decoding mode (0 SC-flip, 1 list), 31:16 LIST_STOP,          0x00200000
                                  early-stop offset of list attempts
0x030     RING_BASE       RW      31:5 ring base address (``ff_scf_ue2``)                        0
0x034     RING_SIZE       RW      3:0 log2 of the ring's records, 2 to 12 (``ff_scf_ue2``)       2
0x038     RING_RD         RW      15:0 read pointer (``ff_scf_ue2``)                             0
0x03C     RING_WR         RO      15:0 write pointer (``ff_scf_ue2``)                            0
0x040+4i  SIZE i (i<4)    RW      7:0 A, 31 VALID                                                0
0x060+4i  RNTI i (i<8)    RW      15:0 RNTI, 31 ENABLE                                           0
0x100+4i  CAND i (i<64)   RW      4:0 L, 14:8 start CCE, 19:16 size mask                         0
0x200+4w  RECORD w (w<8)  RO      word w of the record at the FIFO head (see Record window and   0
                                  FIFO sink)
========  ==============  ======  =============================================================  =============

Unlisted bits read as zero and ignore writes. Reads of ABORT return zero. ID reads 0x4646_0101 in both
builds, which is release 1.1. BUILD reads 0x0008_2001 in ``ff_scf_ue`` (one core, FIFO of 32 records, 8
reorder slots) and 0x0208_0006 in ``ff_scf_ue2`` (two cores, ring, 8 reorder slots, 2 outstanding
bursts).

MODE chooses the decoding of every hypothesis of the occasion that latches it (see Occasion start and
List mode). LIST_STOP is the offset of the early stop of list attempts and is latched with the rest of
MODE, so one offset holds for the whole occasion. Any value of bit 0 and of LIST_STOP is accepted, and
bits 15:1 read as zero and ignore writes. MODE resets to 0x0020_0000, which is SC-flip mode with
LIST_STOP at 32. LIST_STOP is not used in SC-flip mode, and RETRIES keeps its write rules in list mode
but is not used there. A write must carry all 32 bits (PSTRB 4'b1111), so every write of MODE sets
LIST_STOP too, and software that changes the mode alone must read MODE first and write LIST_STOP back.
LIST_STOP counts in units of the input LLR, like PM. Its reset value was chosen for inputs that use
the full 6-bit range, as in the noise-only measure of the design description, and a demapper that
scales its LLRs differently needs another value.

ERR bits are set by events and cleared by writing one. An event in the cycle of a clearing write keeps
the bit set. A stream error is an event in the cycle after the beat that causes it (for a partial CCE,
the beat with TLAST or the held first beat, and a held first beat that itself carries TLAST counts
from the cycle in which it is written into its bank), so its bit reads as set from the second cycle after that
beat. An ARM refusal and an ABORT write are events in the cycle of their access, and an empty window
read is an event in its second access cycle.

===  =================  =========================================================================
Bit  Name               Event
===  =================  =========================================================================
0    STREAM_PARTIAL     an occasion closed with a partial last CCE
1    STREAM_OVERFLOW    an occasion carried more than 96 CCEs
2    STREAM_MARKER      a first beat arrived inside an occasion
3    STREAM_STRAY       a beat without TUSER arrived outside an occasion
4    ARM_REFUSED        an ARM write was refused
5    ABORT_IGNORED      an ABORT write named no running occasion
6    FIFO_EMPTY         the record window was read while the FIFO was empty
7    RING_ERROR         an AXI4 write response was SLVERR or DECERR (``ff_scf_ue2``)
===  =================  =========================================================================

IRQ_STATUS bits are set by events and cleared by writing one, with the same rule for an event in the
clearing cycle. RECORD is set when a record enters the FIFO (in ``ff_scf_ue2``, when RING_WR advances
over it). OCC_DONE is set when the last record of an occasion enters the FIFO (advances RING_WR), or in
occasion cycle 1 of an occasion with no hypotheses. ERROR is set in
every cycle in which any ERR event occurs. ``irq_o`` is registered and equals the OR of IRQ_STATUS AND
IRQ_ENABLE of the previous cycle.

STATUS.RUNNING is high from the start cycle of an occasion, which a read set up in that cycle already
sees, until it has finished (see Scheduling).
STATUS.IDLE is high while QUIESCE is set, no occasion runs, the reorder buffer is empty, the duplicate
check holds no record and the sink holds none (in ``ff_scf_ue``, no record is being written into the
FIFO; in ``ff_scf_ue2``, no record is staged and no burst is outstanding). STATUS.FIFO_LEVEL reads zero
in ``ff_scf_ue2``.

Arming
~~~~~~

HYP_COUNT is the sum over all 64 CAND entries of the number of bits set in the size mask. An ARM write
is refused, with PSLVERR and ERR.ARM_REFUSED, when ARMED is already set, when HYP_COUNT exceeds 64, or
when no RNTI entry is enabled. An accepted ARM sets ARMED from the cycle after its access. ARMED is
cleared in the cycle after the occasion start that takes the set. The n-th accepted ARM pairs with the
n-th occasion on the stream. QUIESCE stops occasions from starting while it is set, from the cycle after
the access cycle of the CTRL write that sets it, and an occasion that is running finishes normally.
CTRL is one register, so an ARM write also writes QUIESCE from its bit 1.

An ABORT write names an occasion by its number, and its effect is given in Abort.

Hypotheses
----------

At occasion start the working set is copied into the shadow set, which the occasion uses throughout.
Hypotheses are numbered from 0 in CAND order, and within a candidate by ascending size index, over the
set bits of each size mask. A hypothesis of candidate c and size index z has L = CAND c.L, start CCE
s = CAND c.start, A = SIZE z.A and K = A + 24. It is invalid, and gets an INVALID record without any
attempt, when any of these holds:

- L is not 1, 2, 4, 8 or 16;
- ``s + L`` exceeds C, the whole CCEs loaded in the occasion's bank;
- SIZE z is not valid;
- fewer than K positions remain outside the pre-frozen set, which for these aggregation levels happens
  exactly when L = 1 and K > 108.

Code parameters
---------------

For a valid hypothesis E = 108 L. N follows TS 38.212 clause 5.3.1 with n_min = 5, n_max = 9 and
R_min = 1/8, which for K from 36 to 164 gives N = 128 for L = 1, 256 for L = 2 and 512 for L = 4, 8 and
16. Rate matching is repetition when E >= N, puncturing when 16 K <= 7 E, and shortening otherwise
(TS 38.212 clause 5.4.1.1). The pre-frozen set and the frozen set follow TS 38.212 clause 5.3.1.2,
with ``n_PC = 0``. The sub-block interleaver J(n) is the one of TS 38.212 clause 5.4.1.1. Bit-interleaving
of coded bits is not used (``I_BIL = 0``).

Channel LLRs
~~~~~~~~~~~~

The hypothesis reads LLRs ``e_0`` to ``e_(E-1)``, which are LLRs 0 to 107 of CCE s, then of CCE s+1,
and so on. Rate recovery builds N channel LLRs ``y_0`` to ``y_(N-1)`` in rate-matching order:

- repetition: ``y_n = sat(sum of e_k over k < E with k mod N = n)``, the sum saturating after every
  addition in increasing k;
- puncturing: ``y_n = 0`` for ``n < N - E`` and ``y_n = e_(n-N+E)`` otherwise;
- shortening: ``y_n = e_n`` for ``n < E`` and ``y_n = +127`` otherwise.

The LLR of codeword bit ``d_J(n)`` is ``y_n``. Because every input is at most 32 in magnitude and a
position is hit at most four times, repetition saturates only at -128, which becomes -127.

Schedule mask
~~~~~~~~~~~~~

The schedule mask decides which leaves the decoder skips. For N = 128 and 256 it is the frozen set of
the hypothesis. For N = 512 it is the intersection of the frozen sets for L = 4 (E = 432) and L = 8
(E = 864) at the same K, so that one schedule serves L = 4, 8 and 16. A leaf that is in the frozen set
but not in the schedule mask is decoded and forced to 0.

Decoding
--------

Tree and arithmetic
~~~~~~~~~~~~~~~~~~~

The code tree has the root at stage ``n = log2 N`` and leaves at stage 0. Node ``(s, j)`` covers bits
``j 2^s`` to ``(j + 1) 2^s - 1`` and holds ``2^s`` LLRs ``alpha``. The root's ``alpha_m`` is the LLR of
``d_m``. With ``h = 2^(s-1)`` the children of a node are computed as

- left child: ``f(alpha_i, alpha_(i+h)) = (sign(a) xor sign(b)) ? -min(|a|, |b|) : min(|a|, |b|)``;
- right child: ``g(alpha_i, alpha_(i+h), beta_i) = beta_i ? sat(b - a) : sat(b + a)``, with
  ``a = alpha_i`` and ``b = alpha_(i+h)``,

where ``beta`` are the partial sums of the left child, and the partial sums of a node are
``[beta_left xor beta_right, beta_right]``. A leaf's bit is 1 when its LLR is negative and 0 otherwise,
except that a leaf in the frozen set is 0. Its reliability is the magnitude of its 8-bit LLR.

Steps
~~~~~

A node is Rate-0 when every leaf it covers is in the schedule mask, and Rate-1 when none of them is.
This section and Attempt timing give the steps and cycles of SC-flip mode, and List attempt timing
gives those of list mode. A Rate-0 node is skipped with no cycles, and its partial sums are zero. The
decoder visits the root, and a
visit of a node at stage ``s >= 1`` does, in order: if the left child is not Rate-0, an f step into it and
a visit of it; then, if the right child is not Rate-0, a g step into it and a visit of it. The first step
out of a node is the step into its first child that is not Rate-0, which is the f step into the left
child, or the g step into the right child when the left child is Rate-0 (its partial sums are then
zero). A step into a node at stage ``s`` computes its ``2^s`` LLRs, 64 a cycle, and takes
``ceil(2^s / 64)`` cycles: one cycle into stages 0 to 6, two into stage 7 and four into stage 8.

A pair node is a node at stage 1 to 5 that is neither Rate-0 nor Rate-1. The step into a node Y is
absorbed when all of the following hold:

- the parent P of Y is a pair node;
- the step into Y is the first step out of P;
- the step into P is not absorbed.

Steps out of the root or out of a node at stage 6 or above are never absorbed, and neither is a g step
into a right child whose left sibling is not Rate-0, because it is not the first step out of its parent.
An absorbed step takes no cycles of its own. It is computed in the cycle of the step into P, so the two
form a pair, and both write their LLRs. A pair computes at most 32 + 16 LLRs, two operations in series
on 48 of the 64 elements. Along a path of pair nodes the steps therefore pair up from the top down, and
inside a Rate-1 node every step takes its own cycles. A leaf's bit is decided at the end of the last
cycle of the step that produced its LLR, or of the pair that contains that step, and at most one bit is
decided per cycle.

For example, let a node X at stage 3 have live leaves 3, 5, 6 and 7 (counted within X), and let the step
into X not be absorbed. The step into X and the step into its left child form cycle 1. The step into the
stage-1 node of leaves 2 and 3 and the step into leaf 3 form cycle 2, and leaf 3 is decided. The g step
into X's right child and the step into the stage-1 node of leaves 4 and 5 form cycle 3. The step into
leaf 5 is not absorbed, because the step into its parent was, and takes cycle 4. The node of leaves 6
and 7 is Rate-1, so its g step in, the step into leaf 6 and the step into leaf 7 take cycles 5, 6 and 7.

Attempt timing
~~~~~~~~~~~~~~

An attempt that starts in cycle ``t`` takes ``S = 1`` setup cycle, the start cycle itself, in which
its input set is chosen and the operands of chunk 0 of its first step are read from that set. Its
steps follow in order from cycle ``t + 1``, one step cycle after another with no gap. A step that
reads the channel LLRs of the set (a step out of the root) reads the operands of each later chunk in
the cycle before the one that computes it, so no step waits for its operands. The first step is the
first step out of the root, so cycle ``t + 1`` computes chunk 0 of the f step into the root's left
child, or of the g step into its right child if the left child is Rate-0. For every code of Code
parameters (K from 36 to 164, L from 1 to 16) the left child of the root has a leaf outside the
schedule mask, so the first step is always the f step, and it takes cycle ``t + 1`` for N = 128,
cycles ``t + 1`` and ``t + 2`` for N = 256 and cycles ``t + 1`` to ``t + 4`` for N = 512. No leaf is
decided before cycle ``t + 4``.

Let q be the number of step cycles up to and including the one in which the stop bit is decided, which
is the sum of the cycles of every step that is not absorbed, in visit order, up to the step that
produced the stop bit's LLR. The stop bit is decided in cycle ``t + q``, and the verdict of the attempt
is taken at the end of that cycle. The attempt's last cycle is ``t + S + q - 1 + D = t + q + 1`` with
``D = 1``, and its length is ``S + q + D = q + 2``. The steps stop with the last cycle, so at most one
bit is decided after the stop bit, in the last cycle, and it is discarded. The full length
``L_full(N, K)`` is the length when the stop bit is the last information or CRC bit in bit order, which
is also the last step of the schedule. With no skipping, an N = 512 attempt would take 1,032 step
cycles, since a tree without Rate-0 nodes has no pair nodes.

Distributed CRC and stop
~~~~~~~~~~~~~~~~~~~~~~~~

The K bits outside the frozen set are the information and CRC bits. The k-th of them in bit order
carries ``c_Pi(k)``, where Pi is the DCI interleaver of TS 38.212 clause 5.3.1.1 for this K
(``Pi(k) = Pi_max(m) - (164 - K)`` over the entries of ``Pi_max`` not less than ``164 - K``, in order).
Role ``Pi(k) < A`` is payload bit ``a_Pi(k)``, and role ``Pi(k) >= A`` is CRC bit ``i = Pi(k) - A``.

A 24-bit syndrome starts at the CRC of the 24 leading ones of TS 38.212 clause 7.3.2 for this A, and
every payload bit ``a_j`` decided as 1 adds ``x^(A+23-j) mod g(x)``, with g the CRC24C generator. When
CRC bit i is decided, its parity is the syndrome's coefficient for CRC bit i (the coefficient of
``x^(23-i)``) xor the decided bit.

- For i < 8 a parity of 1 stops the attempt as failed.
- For i >= 8 every RNTI in the mask whose bit ``15 - (i - 8)`` differs from the parity leaves the mask
  (RNTI bit 15 goes with CRC bit 8). The attempt stops as failed when the mask becomes empty.

The mask starts as the set of enabled RNTI entries of the shadow set. It is never empty at the
start, because an ARM is refused when no RNTI entry is enabled (see Arming) and the working set
cannot be written while it is armed. An attempt passes when its last information or CRC bit is
decided with no failure and the mask not empty. The matched RNTI is the lowest index left in the
mask, and the payload is ``a_0`` to ``a_(A-1)`` as decided.

Flip list
~~~~~~~~~

During the first attempt of a hypothesis every information or CRC decision up to and including the stop
bit is offered to the flip list. The list keeps the T smallest reliabilities in ascending order. A new
decision whose reliability equals one already in the list goes after it. Retry r (1 to T) decodes
again from bit 0 with the decision of list entry r inverted, that is, the leaf of that bit index is
decided as the opposite of the bit that its LLR gives (so as 1 for an LLR of zero), and the partial sums and the CRC take the inverted bit. A
retry stops by the same rules as a first attempt, including the RNTI mask emptying, and leaves the list
unchanged. T is RETRIES of the shadow set.

Attempt j of a hypothesis (attempt 1 is the first attempt, attempt r + 1 is retry r) that fails leads
to retry j when j <= T and the list has an entry j. Otherwise the hypothesis ends as FAILED. The list
has fewer than T entries when the first attempt decided fewer than T information or CRC bits up to its
stop bit. A hypothesis ends as FOUND at the first attempt that passes. The list of a hypothesis is kept
with its input set (see Dispatch and deadline), so the core keeps two lists, one for each set.

The stop bit of a first attempt enters the list at the end of the attempt's last cycle, which is
also the cycle in which the retry decision of a failed attempt is taken. The decision is defined on
the list as the first attempt leaves it, stop bit included. A failed first attempt needs entry 1,
which that list has whenever T is at least 1 because the stop bit itself is offered, so a failed
first attempt leads to retry 1 whenever T is at least 1. A retry starts in the cycle after the last
cycle of the attempt before it at the earliest, so the retry, and the decision after it, read the
complete list.

The flip list and the retries belong to SC-flip mode. A hypothesis of a list occasion has exactly one
attempt (see List mode).

List mode
~~~~~~~~~

When bit 0 of MODE in the shadow set is 1, every hypothesis of the occasion is decoded by one list
attempt. The code parameters, the channel LLRs, the schedule mask, the f and g arithmetic and the
rules of the distributed CRC are those of the sections above. The attempt follows up to eight decoding
paths in slots 0 to 7, keeps the eight best candidates at every payload bit and at CRC bits 0 to 7, and
checks CRC bits 8 to 23 in every path.

A list leaf is a leaf outside the schedule mask, and b0 is the first list leaf in bit order, which is
the first leaf that the attempt decides. Only slot 0 is live until b0 has been decided, and the live
slots are always slots 0 to n - 1 for a live count n from 1 to 8. Each slot holds a path metric PM,
a failed flag, the partial sums of its path, a CRC syndrome, an RNTI mask and the payload bits decided
on its path. At the start of the attempt slot 0 has PM 0, its flag clear, and the syndrome and RNTI
mask with which an SC-flip attempt starts (see Distributed CRC and stop). PM is an unsigned 16-bit
value and cannot overflow, because 512 leaves of at most 127 each sum to at most 65,024.

Deciding bit d on a leaf whose LLR in that slot is lambda costs a penalty of ``max(0, -lambda)`` for
d = 0 and ``max(0, lambda)`` for d = 1, which is ``|lambda|`` when d differs from the leaf's hard
decision and 0 otherwise. Leaves and Rate-0 nodes are handled as follows.

==========================================  ==========================================================
Node                                        Handling
==========================================  ==========================================================
Rate-0 node reached before b0 is decided    skipped with no cycles and no penalty, as in SC-flip mode
Rate-0 node at stage s reached after b0     stepped into in every live slot, which computes its
is decided                                  ``2^s`` LLRs ``alpha``. It is not visited below, its
                                            partial sums are zero, and the PM of every live slot gains
                                            the sum of ``max(0, -alpha_i)`` over its LLRs
list leaf in the frozen set (N = 512 only)  decided 0 in every live slot with its penalty. Every slot
                                            stays where it is, with its flag unchanged
payload bit or CRC bit i < 8                a split (below)
CRC bit i >= 8                              a check (below)
==========================================  ==========================================================

At a split every live slot p gives two candidates ``c = 2p + d``, for d = 0 and 1. Candidate c has
``PM_c = PM_p + penalty(d)`` with the LLR of slot p, and its partial sums, syndrome, RNTI mask and
payload are those of slot p with bit d folded in by the rules of Distributed CRC and stop. Its flag
is set when the flag of slot p is set or when bit d fails on slot p:

- CRC bit i with i < 8 fails when its parity (the coefficient of slot p's syndrome for CRC bit i, xor
  d) is 1;
- a payload bit never fails.

The rank of candidate c is the number of candidates c' of live slots with ``PM_c' < PM_c``, or with
``PM_c' = PM_c`` and ``c' < c``. The flags play no part in it. The candidates of rank 0 to 7 are kept,
the candidate of rank r becomes slot r, and the live count becomes ``min(8, 2n)``. A flagged path
therefore stays in the list and keeps splitting, and the splits evolve as those of a list decoder
which checks its CRC only at the end.

A check is a leaf that carries CRC bit i >= 8, which the RNTI scrambles. It is not split, so that the
list checks the RNTI bits instead of choosing them. In every live slot p the leaf is decided as its
hard decision d in that slot (1 when its LLR in slot p is negative), with a penalty of 0, so PM is
unchanged. Slot p keeps candidate ``c = 2p + d``, whose partial sums, syndrome, RNTI mask and payload
are those of slot p with bit d folded in. Its RNTI mask is that of slot p less every RNTI whose bit
``15 - (i - 8)`` differs from the parity, and its flag is set when the flag of slot p is set or when
that mask is empty. Every slot stays where it is and the live count is unchanged.

After the selection of a split or a check at bit index b (the index of its leaf, 0 to N - 1), the
attempt stops as failed, with this leaf as its stop bit, when no live slot is both unflagged and has
``PM <= b + LIST_STOP``, where the bound is a 17-bit sum that cannot overflow. This early stop
includes the case in which every live slot is flagged, which stops the attempt whatever the value of
LIST_STOP. The rule is applied after the selection of every split and every check, the last one
included, and never at a list leaf in the frozen set or at a Rate-0 node, so the stop bit is always a
split or a check.

The last information or CRC bit in bit order is always CRC bit 23, a check, and the attempt stops at it
in any case. It fails when the rule above stops it. Otherwise it passes, and the winner is the unflagged
slot with the smallest PM, ties going to the lowest slot. The winner's PM is then at most
``b + LIST_STOP``. Leaves in the frozen set and Rate-0 nodes between the last split and the last check charge
their penalties slot by slot, so the slots need not be in PM order there. The matched RNTI is the lowest
index left in the winner's mask, and the payload is the winner's ``a_0`` to ``a_(A-1)``. Leaves after
the last information or CRC bit are never decided.

LIST_STOP = 0xFFFF turns the early stop off, because the bound is then at least 65,535 and no PM
exceeds 65,024. The attempt then stops before the last information or CRC bit only when every live
slot is flagged.

The examples below show two of the live slots only, to keep them short. In a real attempt eight slots
are live at every CRC bit, because the first CRC bit comes after at least five splits. For example, let
two slots be live at CRC bit i < 8, slot 0 with PM 5 and slot 1 with PM 7, both unflagged. In slot 0 the
leaf's LLR is +3 and the syndrome coefficient of bit i is 0, and in slot 1 they are -1 and 1. The
candidates rank as follows.

=========  ============  ====  ======================  ====  ========
Candidate  Parent, bit   PM    Parity                  Rank  New slot
=========  ============  ====  ======================  ====  ========
0          0, 0          5     0                       0     0
1          0, 1          8     1, flagged              2     2
2          1, 0          8     1, flagged              3     3
3          1, 1          7     0                       1     1
=========  ============  ====  ======================  ====  ========

Candidates 1 and 2 tie at PM 8, and candidate 1 takes the lower slot. Four slots are live and two of
them are unflagged. Slot 0 has PM 5, which is within the bound whenever ``b + LIST_STOP`` is 5 or
more, so the attempt goes on.

In a second example the split is CRC bit i < 8 at bit index b = 200, and LIST_STOP is 32, so the
bound is 232. Two slots are live and unflagged. Slot 0 has PM 220, a leaf LLR of +20 and a syndrome
coefficient of 1 for bit i, and slot 1 has PM 228, an LLR of -9 and a coefficient of 0.

=========  ============  ====  ======================  ====  ========
Candidate  Parent, bit   PM    Parity                  Rank  New slot
=========  ============  ====  ======================  ====  ========
0          0, 0          220   1, flagged              0     0
1          0, 1          240   0                       3     3
2          1, 0          237   0                       2     2
3          1, 1          228   1, flagged              1     1
=========  ============  ====  ======================  ====  ========

Slots 2 and 3 are unflagged, but their PMs of 237 and 240 exceed 232, so the attempt stops as failed
with bit 200 as its stop bit. With LIST_STOP at 37 or more, slot 2 is within the bound and the attempt
goes on.

In a third example the leaf is a check, CRC bit 23 at bit index b = 511, and one RNTI X is enabled and
left in the mask of both slots. Slot 0 has PM 40 and a leaf LLR of -5, so it decides 1, and its
parity for d = 1 differs from bit 0 of X. Slot 1 has PM 45 and a leaf LLR of +2, so it decides 0, and
its parity agrees with bit 0 of X. Slot 0 keeps candidate 1 with PM 40, flagged because its mask is
now empty, and slot 1 keeps candidate 2 with PM 45, unflagged. With LIST_STOP at 32 the bound is
543, so the attempt passes with slot 1 as the winner, under X. A path that agrees with X up to its
last RNTI bits only fails there, instead of winning with those bits inverted.

List attempt timing
~~~~~~~~~~~~~~~~~~~

A list attempt has no absorbed steps. The decoder visits the root, and a visit of a node at stage
``s >= 1`` takes its left child and then its right child. A child that is Rate-0 is skipped with no
cycles while b0 has not been decided. Otherwise the decoder steps into the child, by an f step into the
left child or a g step into the right one (with the partial sums of the left child, which are zero
when the left child is Rate-0), and then visits it unless it is Rate-0. The visit of a list leaf
decides it.

A step into a node at stage s computes its ``2^s`` LLRs in every live slot. The step into b0 and every
step before it take ``ceil(2^s / 64)`` cycles, since all 64 elements work on slot 0. Every later step
takes ``ceil(2^s / 8)`` cycles, with eight elements on each slot whatever the live count, and a step
into a Rate-0 node takes the cycles of any step into its stage.

=========  ============================  ===================
Stage s    Up to and including b0        After b0
=========  ============================  ===================
0 to 3     1                             1
4          1                             2
5          1                             4
6          1                             8
7          2                             16
8          4                             32
=========  ============================  ===================

A list leaf whose step takes cycle c is decided at the end of c. Cycles c + 1 and c + 2 are its two
selection cycles, in which no step runs, and the next step runs from c + 3. This holds for every list
leaf, a split, a check or a leaf in the frozen set, b0 included.

An attempt that starts in cycle t has its setup cycle in t (S = 1), as in Attempt timing, and its
steps follow from t + 1 with no gap other than the selection cycles. The first step is the f step into
the root's left child, so no leaf is decided before t + 4. Let q be the number of cycles from t + 1 up
to and including the second selection cycle of the stop bit, that is, the cycles of every step in
visit order up to and including the step into the stop bit, plus two for every list leaf up to and
including the stop bit. The verdict is taken at the end of cycle ``t + q``, the attempt's last cycle
is ``t + q + 1`` (D = 1) and its length is ``L_list(N, K, stop) = q + 2``. No leaf after the stop bit
is selected. The full length L_full(list) is L_list with the last information or CRC bit as the stop
bit.

The early stop adds no cycle and changes no length. Its stop bit is the split or check at which it is
applied, and its verdict is taken at the end of that leaf's second selection cycle, as for an attempt
that stops with every live slot flagged, so its length is L_list with that leaf as the stop bit.

Every rule of list timing refers to the schedule mask and never to the frozen set of the hypothesis,
so L_list depends on N, K and the stop bit only. At N = 512 it is the same for L = 4, 8 and 16, and
neither the live count nor the flags change it. The rules give these values of L_full(list).

=====  ===============  ===============  =====================
A      N = 128 (L = 1)  N = 256 (L = 2)  N = 512 (L = 4 to 16)
=====  ===============  ===============  =====================
12     207              244              325
40     316              379              470
64     397              468              591
100    invalid          626              797
140    invalid          774              955
=====  ===============  ===============  =====================

Scheduling
----------

All cycle figures below count from occasion start. The occasion counter is 0 in the start cycle,
counts every cycle and saturates at 0xFFFFF.

Occasion start
~~~~~~~~~~~~~~

An occasion starts in the first cycle in which all of these hold: ARMED is set, the bank of the next
occasion in order is full (from the cycle after the beat that closed it was accepted, which is the
held first beat of the next occasion when a first beat closed it), the previous occasion
has finished (from the cycle after its last record was written into the reorder buffer), and QUIESCE
is clear. In that cycle the shadow set is latched, the bank becomes owned and the record stamp and
occasion number are taken from the bank. MODE is latched with the shadow set, so one mode holds for
every hypothesis of the occasion.

Input sets
~~~~~~~~~~

Each core has two input sets (0 and 1). A set holds one hypothesis from the cycle its prep starts until
the hypothesis ends at that core, and it is free otherwise. Every set is free at occasion start. A set
becomes free again from the cycle after its hypothesis ends, which is the cycle after the last cycle of
its last attempt, the cycle after the cycle in which its hypothesis was skipped or cut at dispatch, or
the cycle after an abort took effect. A set takes the mode of its occasion with its hypothesis. Since an
occasion starts only after the previous one has finished, every set is free when the mode changes, so
a core never holds hypotheses of two modes. Nothing that an attempt of one mode leaves in a core is
read by an attempt of the other.

Prep stage
~~~~~~~~~~

One prep stage takes the hypotheses in order. It may decide on hypothesis h from cycle 1 for h = 0, and
from the cycle after it finished with h-1 otherwise. It decides in the first such cycle in which the
reorder buffer holds fewer than 8 records (see Results and the reorder buffer) and one of these holds,
checked in this order:

- the occasion is being aborted (from the cycle the abort takes effect): an ABORTED record is written in
  that cycle, and the stage is finished with h;
- h is invalid: an INVALID record is written in that cycle, and the stage is finished with h;
- the counter is greater than DEADLINE: a DEADLINE_SKIPPED record is written in that cycle, and the
  stage is finished with h;
- some core has a free input set: prep of h starts in that cycle, takes
  ``P(L) = max(9 L, 64) + 8`` cycles, and the stage is finished with h in its last cycle.

The prep goes to the core with more free sets, and to core 0 when both cores have the same number, and
within that core into set 0 if it is free and set 1 otherwise. The last hypothesis leaving the prep
stage releases the bank in the cycle the stage finishes with it, unless an abort released it before.

In a list occasion the prep of a hypothesis is timed late, so that it does not wait for its core. A
free set of core c is usable in cycle u for the prep of a hypothesis h, with ``P = P(L)`` of h, when
the other set of core c is free in u, or when it holds a hypothesis whose attempt started in a cycle
``t_y < u`` and ``u + P >= t_y + F_y``, with F_y the L_full(list) of that hypothesis. A free set is
therefore not usable while the hypothesis of the other set is in prep, or is ready and has not
started, which can only be the cycle in which it starts or is skipped. In the last branch above, a list occasion needs a usable set rather than a
free one. Among the cores that have a usable set, the prep goes to the one with more free sets, and to
core 0 when they have the same number, and within that core into set 0 if it is free and set 1
otherwise. The prep then ends no earlier than the latest last cycle of the attempt on the other set,
so every list attempt starts, or its hypothesis is skipped, in the cycle in which its set becomes
ready, and it ends within L_full(list) cycles of that cycle. SC-flip occasions keep the rule above.

Dispatch and deadline
~~~~~~~~~~~~~~~~~~~~~

A set is ready when it holds an attempt that may start:

- the first attempt of its hypothesis, from the cycle after its prep's last cycle;
- retry j, from the cycle after the last cycle of the failed attempt j that leads to it (Flip list).

A core is free from the occasion start and again from the cycle after an attempt's last cycle. A
free core considers a ready set in the first cycle t in which one of its sets is ready, where t is
the occasion cycle, counted from 0 in the cycle in which the occasion starts (see Occasion start) as
the occasion counter is. When both sets are ready it takes the one that became ready first, and when
both became ready in the same cycle, the one whose hypothesis comes first. So a core alternates
between its sets whenever both hold an attempt, and an attempt never waits for more than one attempt
of the other set. If ``t + L_full <= DEADLINE``, computed without wrap-around, the attempt starts in
cycle t. Otherwise the hypothesis ends in cycle t, with a DEADLINE_SKIPPED record for a first
attempt and a RETRIES_CUT record for a retry, both written in cycle t, and the core may consider its
other set in cycle t + 1. L_full is that of the set's hypothesis, and every attempt, first or retry,
obeys this rule. An attempt that starts in t has its last cycle in ``t + L_full - 1`` at the latest,
so an attempt that is started ends by cycle DEADLINE - 1 and its record is written by cycle
DEADLINE. An attempt whose last cycle could be DEADLINE or later is not started, so no attempt ends
after the deadline.

In a list occasion a set is ready only for the first attempt of its hypothesis, since there are no
retries, and L_full is the L_full(list) of the hypothesis. A list hypothesis ends with the verdict of
its one attempt, or as DEADLINE_SKIPPED at dispatch, and never gets a RETRIES_CUT record.

Results and the reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An attempt whose last cycle is ``t_e`` and that ends its hypothesis writes its record into the
reorder buffer in cycle ``t_e + 1``: FOUND if it passed, FAILED if it failed and leads to no retry.
The core is free in that cycle and may skip or cut its other set in it, so one core can write two
records in one cycle, the record of the attempt that ended in the cycle before and a
DEADLINE_SKIPPED or RETRIES_CUT record of its other set. Records of the other core and of the prep
stage can fall in the same cycle too. Every record has its own slot, taken when the prep stage
decided on its hypothesis, so all of them are written in that cycle and none waits. Records retire
from the reorder buffer into the duplicate check in the order in which the prep stage decided on
their hypotheses, which is by occasion and then by hypothesis. A record retires in the first cycle
in which all of these hold:

- it was written into the reorder buffer in an earlier cycle;
- every record before it in that order retired in an earlier cycle;
- the duplicate check holds no record (see Duplicate check).

So at most one record retires per cycle, and the duplicate check takes the record in its retire cycle.
The reorder buffer is shared by all occasions. A record counts against its
8 slots from the cycle in which the prep stage decides on its hypothesis until the cycle in which it
retires, inclusive, whatever its occasion, so records of an earlier occasion that have not retired delay
the prep stage of the next one, and its records retire after them. An occasion has finished from the
cycle after its last record was written into the reorder buffer, and an occasion with no hypotheses has
finished from occasion cycle 2.

Abort
~~~~~

An ABORT write whose access cycle is w names occasion o (ABORT bits 7:0). It is accepted when o started
in a cycle before w and has not finished in cycle w. Otherwise it is ignored, and ERR.ABORT_IGNORED is
set in cycle w. An accepted abort takes effect in cycle ``ta = w + 2`` if o has not finished by then,
and has no effect otherwise. An abort of an occasion that is already being aborted is accepted and has
no further effect.

A hypothesis whose record was written before ta keeps it, and so does a hypothesis whose attempt had its
last cycle in ta - 1 and ends it, whose FOUND or FAILED record is written in ta as usual. In cycle ta:

- each core that runs an attempt ends it without a verdict, including an attempt that started in
  ta - 1, whose first step cycle is ta, and an attempt whose last cycle would have been ta, and is free
  from ta + 1;
- every hypothesis of o that holds an input set gets an ABORTED record, written in ta, including a
  hypothesis whose prep is in flight (its prep ends in ta) and one whose failed attempt ended in ta - 1
  and would lead to a retry;
- the bank of o is released if o has not released it yet;
- every input set is free from ta + 1, and no dispatch decision is made for o in ta or later, so no
  attempt of o starts and no hypothesis of o is skipped or cut at dispatch from ta on.

A list attempt is ended in the same way, also when ta falls in the selection cycles of a leaf, and
its hypothesis gets an ABORTED record.

From ta the prep stage writes an ABORTED record for each hypothesis that it has not finished with, by
the prep stage rules above, so one record a cycle at most while the reorder buffer has room. The
occasion then finishes as usual, and the next occasion, whose bank may be filling or full, starts by
the occasion start rule. The prep units and the cores leave nothing of o that a later prep or attempt
reads.

Duplicate check
~~~~~~~~~~~~~~~

Between the reorder buffer and the sink, every record passes the duplicate check. It keeps a table of
up to 16 found DCIs, each with the hypothesis index, size index, RNTI index, payload, L and start CCE of
a FOUND record. The table is emptied at reset and when a record with hypothesis index 0 arrives, which
is the first record of every occasion that has hypotheses. The occasion number is not compared, because
it repeats after 256 occasions and an occasion without hypotheses writes no record. A FOUND record is
handled in this order:

- when an entry has the same size index, the same RNTI index, the same payload (bits 0 to 139), a
  different L and a CCE range that overlaps the record's (the range of a hypothesis is s to s + L - 1),
  the record becomes DUPLICATE, with kept hypothesis set to the hypothesis index of the first such entry
  in table order, and is not entered;
- otherwise, when the table holds 16 entries, the record passes as FOUND with the unchecked flag set
  and is not entered, so a later duplicate of it is not detected;
- otherwise the record is entered at the end of the table and passes unchanged.

A full table is therefore still searched, and a DUPLICATE record never has the unchecked flag set.

Every other record passes unchanged. A DUPLICATE record keeps every other field of the FOUND record.
Since records arrive in hypothesis order, the kept hypothesis always comes before the duplicate.

The check holds one record at a time and passes it on with a fixed delay. With r the retire cycle of
a record and a the cycle in which the sink accepts it:

=============  ==================================================================================
Cycle          Duplicate check
=============  ==================================================================================
r              takes the record from the reorder buffer
r + 1          compares it with the table, and empties the table first when its hypothesis index is 0
r + 2 to a     offers the record to the sink, held unchanged until the sink accepts it (a >= r + 2)
a              enters a FOUND record that is neither DUPLICATE nor unchecked into the table
a + 1          holds no record, so the next record can retire in this cycle
=============  ==================================================================================

The compare in r + 1 therefore sees every earlier record of the occasion, and one record passes the
check every three cycles at most. The sink accepts the offered record by the rule of its build: in
``ff_scf_ue`` when the FIFO writer holds no record (Record window and FIFO sink), and in
``ff_scf_ue2`` when fewer than two records are staged in the ring writer (Ring writer). In either
build, a sink that stops accepting keeps the record in the duplicate check, which stops the retires,
which fills the reorder buffer and stops the prep stage.

Record window and FIFO sink
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``ff_scf_ue`` the records go from the duplicate check into a FIFO of 32 records, which software
reads through the record window (RECORD 0 to 7). A read of RECORD w returns word w of the record at
the FIFO head. A read of RECORD 7 pops that record, so eight reads in order consume one record, and any
word can be read any number of times before the pop. While the FIFO is empty a read returns zero with
PSLVERR and sets ERR.FIFO_EMPTY. STATUS.FIFO_LEVEL counts complete records.

The FIFO writer holds one record at a time. It accepts the record offered by the duplicate check in
any cycle in which it holds none, and holds it from the next cycle. It then writes the eight words of
the record into the FIFO, word 0 first, one word in each cycle in which both of these hold:

- STATUS.FIFO_LEVEL is below 32;
- no window read is in its first access cycle.

The writer holds no record from the cycle after the eighth word is written, and can accept the next
record in that cycle. With room in the FIFO and no window reads, a record accepted in cycle a has its
words written in cycles a + 1 to a + 8, and the next record is accepted in a + 9 at the earliest.

A window read takes exactly two access cycles, p with PREADY low and p + 1 with PREADY high. The read
is served at the FIFO memory in p, ahead of the writer, so the writer writes no word in p, whether the
FIFO is empty or not, and loses exactly one cycle for every window read. The FIFO is empty for a read
when STATUS.FIFO_LEVEL reads zero in p.

===================================================  ==========================================================
Event                                                Effect
===================================================  ==========================================================
eighth word written in cycle c                       FIFO_LEVEL counts the record from c + 1. The RECORD event,
                                                     and the OCC_DONE event for the last record of an occasion,
                                                     is in c + 1, so IRQ_STATUS reads it from c + 2.
window read with first access cycle p, FIFO not      PRDATA in p + 1 is word w of the record at the head in p
empty
read of RECORD 7 with first access cycle p, FIFO     the record is popped, and FIFO_LEVEL reads one lower from
not empty                                            p + 1
window read with first access cycle p, FIFO empty    PRDATA zero and PSLVERR in p + 1. The FIFO_EMPTY event is
                                                     in p + 1, so ERR reads it from p + 2.
a word of the writer due in p                        written in p + 1 instead, so an eighth word due in p
                                                     raises FIFO_LEVEL from p + 2
FIFO_LEVEL reads 32                                  the writer writes no word and keeps its record, so the
                                                     duplicate check keeps offering and nothing retires
===================================================  ==========================================================

A pop and the eighth word of a record never fall in one cycle, since the writer writes nothing in the
first access cycle of a window read. The FIFO level rises only with the writer's own eighth word, so
the room rule holds back word 0 alone. When a read of RECORD 7 lowers the level from 32 in p, a held
record has word 0 written in p + 1.

Records
-------

Every hypothesis gets exactly one record of eight 32-bit words. Word w is read at RECORD w in
``ff_scf_ue``, and is at byte ``4 w`` of the record's slot in the ring in ``ff_scf_ue2``.

====  =======  ================  ===========================================================
Word  Bits     Field             Content
====  =======  ================  ===========================================================
0     3:0      status            see the status table
0     7:4      attempts          attempts made, first attempt and retries (see below)
0     15:8     occasion          stream occasion number
0     21:16    hypothesis        hypothesis index within the occasion
0     23:22    size index        SIZE entry of the hypothesis
0     26:24    RNTI index        matched RNTI entry (FOUND, DUPLICATE), else 0
0     31:27    L                 aggregation level as programmed
1     6:0      start CCE         as programmed
1     7        unchecked         FOUND record not entered in the duplicate table, table full
1     15:8     A                 A of the SIZE entry as programmed
1     24:16    stop bit          bit index of the stop bit of the last attempt, else 0
2     8:0      flipped bit       bit inverted by the last attempt, 0 for a first attempt
2     15:10    kept hypothesis   DUPLICATE: hypothesis index of the record kept, else 0
2     23:16    slot              stamp of the occasion
2     27:24    symbol            stamp of the occasion
3-7   ...      payload           bit ``a_j`` at word ``3 + j / 32``, bit ``j mod 32``, for
                                 j < A on FOUND and DUPLICATE; every other payload bit is 0
7     31:12    completion cycle  see below
====  =======  ================  ===========================================================

Reserved bits are zero. A record whose attempts exceed one comes from a retry, and its flipped bit
names the bit that the last retry inverted, which can be bit 0 when bit 0 is an information bit.

=====  ================  =====================  =====================================================
Code   Status            Attempts, stop bit,    Completion cycle
                         flipped bit
=====  ================  =====================  =====================================================
1      FOUND             of the attempts made   last cycle of the passing attempt
2      FAILED            of the attempts made   last cycle of the last attempt
3      DEADLINE_SKIPPED  0                      cycle in which the record is written
4      RETRIES_CUT       of the attempts made   cycle in which the record is written
5      ABORTED           0                      cycle in which the record is written
6      INVALID           0                      cycle in which the record is written
7      DUPLICATE         as FOUND               as FOUND
=====  ================  =====================  =====================================================

FOUND means an attempt passed under the RNTI index given, and FAILED that every attempt failed.
DEADLINE_SKIPPED means that the first attempt could not fit before the deadline, or that the counter
had passed the deadline when the prep stage reached the hypothesis, and RETRIES_CUT that a retry could
not fit. ABORTED records come from an abort, INVALID from the rules of Hypotheses, and DUPLICATE from the
duplicate check. An ABORTED record has RNTI index, stop bit, flipped bit and payload zero.

In a list occasion a FOUND, FAILED or DUPLICATE record has attempts 1, the stop bit of the list attempt
and flipped bit 0, and RETRIES_CUT does not occur. The path metric of the winner is not reported,
because the record has no free field for it: words 0 to 7 are full apart from a few reserved bits.

Where requests meet
-------------------

==================================================  ===================================================
Case                                                Outcome
==================================================  ===================================================
APB setup phase in the last cycle of reset          one wait state, PREADY high in the second cycle
                                                    after reset
working-set write in the cycle of occasion start    refused with PSLVERR, since ARMED is still set
ARM write in the cycle of occasion start            refused with PSLVERR, since ARMED is still set
W1C write in the cycle of a new event               the bit stays set
record window read and record write to the FIFO     the read is served first, the writer waits a cycle
read of RECORD 7 and the eighth word of a record    cannot meet, since the writer waits for the read, and
                                                    the eighth word follows in the next cycle
bank release and a waiting first beat               the beat is taken from the cycle after release
first beat while filling and the other bank owned   beat held, occasion closed, TREADY low until free
both input sets of a core ready in one cycle        the set that became ready first, else the earlier
                                                    hypothesis
both cores with the same number of free sets        the prep goes to core 0
verdicts of both cores in one cycle                 both records written in the next cycle
verdict record of a core and a skip or cut of its   both written in that cycle, each in its own
other set in one cycle                              slot
ABORT of o in the start cycle of o                  ignored with ABORT_IGNORED, since o did not start
                                                    before the write
ABORT of o in the cycle o's last record is written  accepted, no effect, since o finished before ta
verdict in ta - 1 that ends its hypothesis          the record is kept
verdict in ta - 1 that leads to a retry             ABORTED
attempt whose last cycle is ta or later             ended without a verdict, ABORTED
set that a free core would skip or cut in ta        no dispatch decision, ABORTED
abort of o after its bank was released              no release, the other bank's occasion is untouched
RING_RD write in the cycle a burst is issued        the issue sees RING_RD before the write
RING_BASE write in the cycle the writer takes a     decided on the staging before the take, and an
record                                              accepted write sends the record to the new ring
SLVERR or DECERR and a W1C of RING_ERROR together   RING_ERROR stays set, the writer stays halted
list occasion after an SC-flip occasion, or the     starts only after the previous occasion has
reverse                                             finished, and its first attempt can start on the
                                                    core and set that the last attempt of the other
                                                    mode used, reading nothing that the other mode
                                                    left
ta in a list attempt, also in a selection cycle     ended without a verdict, ABORTED, no list_select
                                                    in ta
prep of a list hypothesis while the other set of    waits until the set is usable (Prep stage), and
its core runs an attempt                            the hypothesis stays first in prep order
==================================================  ===================================================

Observation points
------------------

The top drives a struct ``mon`` of type ``ff_mon_t`` that the testbench's monitor reads by hierarchical
reference (``dut.mon``). It carries no function and synthesis removes it.

=======================  ==================================================================
Field                    Meaning
=======================  ==================================================================
sched.occ_start          high in the start cycle of an occasion
sched.occasion           number of the running occasion
sched.cycle              occasion counter
sched.prep_start         high in the first cycle of a prep, with sched.prep_hyp
sched.record_write       high when a record is written into the reorder buffer, with
                         sched.record_hyp (see below for several records in one cycle)
sched.retire             high when a record retires into the duplicate check
sched.occ_abort          high in the cycle ta in which an abort takes effect
core[c].attempt_start    high in the first cycle of an attempt, with hyp and retry (0 for a
                         first attempt, j for retry j)
core[c].decision         high when a leaf bit is decided in SC-flip mode, with bit_index,
                         bit_value, bit_info (1 for an information or CRC bit) and magnitude
                         (reliability, also for a forced frozen bit); bit_value is the decided
                         bit after a flip
core[c].attempt_stop     high in the last cycle of an attempt, with pass and stop_bit
core[c].attempt_abort    high in cycle ta when the core's attempt is ended by an abort; the
                         attempt then shows no attempt_stop
core[c].list_select      high in the second selection cycle of a list leaf, with bit_index set
                         to the leaf and the slot fields below
core[c].slot_live        bit r high when slot r is live after the selection
core[c].slot_parent      per slot, the slot p of the candidate that it took (its own slot for
                         a check or a leaf in the frozen set)
core[c].slot_bit         per slot, the bit decided on the leaf
core[c].slot_pm          per slot, the PM after the selection, including the leaf's penalty and
                         every Rate-0 penalty added before the leaf
core[c].slot_flag        per slot, the failed flag after the selection
=======================  ==================================================================

In list mode decision stays low, attempt_start shows retry 0, and attempt_stop, pass, stop_bit and
attempt_abort are as in SC-flip mode. list_select is raised for every list leaf up to and including the
stop bit, and in an attempt ended by an abort for every list leaf whose second selection cycle comes
before ta. The slot fields of a slot that is not live are zero, every slot field reads zero in a
cycle without list_select, and every list field reads zero in SC-flip mode.

When several records are written into the reorder buffer in one cycle, sched.record_write shows only
one of them, the first in this order: an attempt's record (core 0 before core 1), a skip or cut at
dispatch (core 0 before core 1), the prep stage's record. The others are not shown in that cycle or any
later one, and neither are the ABORTED records of hypotheses that hold a set when an abort takes effect
(see sched.occ_abort).

Decisions reported after the stop bit's cycle, which can only be in the attempt's last cycle, belong
to no attempt, nor do those reported in cycle ta of an attempt ended by an abort. Core 1 reads zero in ``ff_scf_ue``.

Dual-core build
---------------

``ff_scf_ue2`` has two cores, fed by the one prep stage by the rules of Prep stage, and each running
its own attempts, retries and aborts by the rules of Dispatch and deadline and Abort. The reorder
buffer takes verdicts from both cores, out of hypothesis order, and retires records in hypothesis order.
Its ports are those of ``ff_scf_ue`` with the AXI4 manager in place of the record window.

Ring writer
~~~~~~~~~~~

The ring writer writes each record as one burst into a ring of ``2^RING_SIZE`` records at RING_BASE in
memory. RING_RD and RING_WR are record pointers that count modulo 65,536, and the record with pointer p
is at address ``RING_BASE + 32 (p mod 2^RING_SIZE)``. The ring holds ``(RING_WR - RING_RD) mod 65536``
records that software has not read. Software reads records from RING_RD up to RING_WR and then writes
RING_RD.

The writer has two staging entries. It accepts the record offered by the duplicate check in any cycle
in which fewer than two records are staged, counted as the cycle begins, so a response in the same
cycle does not make room. A record accepted in cycle a is staged from a + 1 until the cycle of the OKAY
(or EXOKAY) response to its burst, inclusive, and the entry can accept the next record from the cycle
after that response. An error response and a discarded response free no entry.

The writer keeps an issue pointer I, equal to RING_WR at reset. It issues the burst of the oldest
staged record that has not been issued, with pointer I, in the first cycle in which all of these hold:

- ERR.RING_ERROR reads clear, and no discarded response is awaited (see below);
- fewer than two bursts are outstanding, a burst being outstanding from its issue cycle up to and
  including the cycle of its write response;
- ``(I - RING_RD) mod 65536 < 2^RING_SIZE``, so a record counts against the ring from the cycle its
  burst is issued and outstanding bursts never overwrite a record that software has not read;
- the AW handshake and every W beat of the previous burst have been accepted in earlier cycles.

A burst is issued in the cycle in which AWVALID rises for it, and I advances by one in that cycle. The
burst of a record accepted in cycle a is therefore issued in a + 1 at the earliest. With i the issue
cycle of a burst, its handshakes at the ports give every later cycle:

=====================================  ==========================================================
Step                                   Cycle
=====================================  ==========================================================
AW handshake                           first cycle from i with AWREADY high, h0
W beat b (0 to 3)                      presented from h0 + 1 for b = 0, and from the cycle after
                                       the handshake of beat b - 1 otherwise, held until WREADY
next burst issued                      from the cycle after the handshake of beat 3 at the
                                       earliest, h3 + 1
write response                         any cycle with BVALID high (BREADY is high), in issue order
OKAY response in cycle e               RING_WR one higher from e + 1, the RECORD event (and
                                       OCC_DONE for the last record of an occasion) in e, entry
                                       free from e + 1
=====================================  ==========================================================

With AWREADY and WREADY high, a burst occupies cycles i to i + 4 and the next one is issued in i + 5.
Because two bursts can be outstanding and two records staged, the writer accepts a third record only
after the OKAY response of the first, so a memory that answers late stops the duplicate check. A full
ring holds its records in staging in the same way, then in the duplicate check and the reorder buffer,
which delays later attempt starts but never stretches a running attempt.

===========  ===============================================================================
Signal       Value
===========  ===============================================================================
AWID         0
AWADDR       ``RING_BASE + 32 (I mod 2^RING_SIZE)``
AWLEN        3 (four beats)
AWSIZE       3 (eight bytes a beat)
AWBURST      INCR
AWCACHE      0b0010 (normal, non-cacheable, non-bufferable)
AWPROT       0
WDATA        beat b carries record words 2b (bits 31:0) and 2b + 1 (bits 63:32)
WSTRB        all ones
WLAST        on beat 3
BREADY       high from the second cycle after reset (see Reset in the dual-core build)
===========  ===============================================================================

AWVALID stays high until AWREADY, and responses come back in order, since every burst has ID 0. An
OKAY (or EXOKAY) response for the oldest outstanding burst advances RING_WR by one and frees that
record's staging entry. A SLVERR or DECERR response sets ERR.RING_ERROR, leaves RING_WR where it is and
sets I back to RING_WR. The responses of the bursts that are still outstanding at that point, including
a burst issued in the cycle of the error response, are discarded, so they are taken whenever they
arrive and change nothing. Once ERR.RING_ERROR has been cleared and every discarded response has arrived, the
staged records are issued again, the failed one first, so every record reaches the ring exactly once
with an OKAY response and RING_WR passes it only then. While the writer is halted it still accepts
records into free staging entries.

RING_WR, the RECORD and OCC_DONE events and the RING_ERROR event are all taken at the end of the
response cycle e, so RING_WR reads its new value from e + 1, the same cycle in which IRQ_STATUS.RECORD
or ERR.RING_ERROR first reads as set.

A write of RING_RD with value v is accepted when ``(v - RING_RD) mod 65536 <= (RING_WR - RING_RD) mod
65536``, and refused with PSLVERR otherwise. A write of RING_BASE or RING_SIZE is accepted when no burst
is outstanding, RING_WR equals RING_RD, and either nothing is staged or ERR.RING_ERROR is set. Otherwise
it is refused with PSLVERR, and a RING_SIZE write outside 2 to 12 is refused too. The duplicate check
and the reorder buffer may hold records during such a write, and those records go to the new ring, as
does a record that the writer takes in the access cycle of the write. Records that stay staged after an
error go there too: once ERR.RING_ERROR is cleared they are issued with pointer I = RING_WR, the failed
one first, at addresses of the new ring. This is how software leaves an address range that keeps
failing, because a reset of the block alone is not allowed while records are staged.

Reset in the dual-core build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset drops every staged record and every outstanding burst, and sets RING_WR, RING_RD and I to zero.
AWVALID, WVALID and BREADY are low while ``rst_ni`` is low and in the first cycle after it rises.
BREADY is registered. It rises at the first rising edge of ``clk_i`` at which ``rst_ni`` is high, so it
is high from the second cycle after ``rst_ni`` rises and stays high until the next reset. The AXI4
subordinate must be reset together with the block, as AXI4 requires. A reset of the block alone, with
the subordinate live, is allowed only after STATUS.IDLE has been read as one with QUIESCE set, so that no
burst is outstanding.
