SR-IOV queue manager interface specification
============================================

The SR-IOV queue manager (top module ``sqs_vqm``) makes one NVMe controller
built around Squaresail-ERU appear as one physical function (PF, function 0)
and ``NUM_VF`` virtual functions (VFs, functions 1 to ``NUM_VF``). Each
function has its own controller registers, admin queue and I/O queues, while
the queues, the in-flight table and the engines stay shared. The block owns
the doorbells of every function, translates function queue numbers to physical
queues, schedules fetch fairly across functions, keeps one function from using
the resources of another, and resets one VF while the others run. It moves no
data. This document states what is seen at the ports and registers and is the
reference for the testbench and the reference model. The ports that
Squaresail-ERU gained for this block are specified in the Squaresail-ERU
interface specification.

Clock, reset and parameters
---------------------------

There is one clock, ``i_clk`` (533 MHz, 1.875 ns), shared with Squaresail-ERU.
Every port is synchronous to it except ``i_vf_flr_req``, which passes through a
two-stage synchronizer.

``i_rst_n`` is synchronous and active low and resets the whole block. Every
valid and every ready output is low after each clock edge that samples
``i_rst_n`` low and after the first edge that samples it high. From the second
edge that samples it high every port works and the block is in its reset
state: every VF offline and disabled with its registers at 0, the PF range at
base 0 and count ``NUM_PQ``, every VF range at count 0, every minimum 0, every
cap ``NUM_TAGS``, every weight 1, no queue live, every count 0 and every FIFO
empty. An APB access in progress when ``i_rst_n`` falls is abandoned. In
practice the block and Squaresail-ERU share ``i_rst_n``.

The sizes are package parameters, set at compile time by macros. ``NUM_IOQ``
and ``NUM_TAGS`` are those of Squaresail-ERU.

========== ======= ================= =========================================
parameter  default tested at         meaning
========== ======= ================= =========================================
NUM_VF     15      1, 15, 63         virtual functions (macro ``SQS_NUM_VF``)
NUM_IOQ    64      1, 64, 128        I/O queue pairs of Squaresail-ERU
NUM_TAGS   1024    64, 1024, 4096    commands in flight
========== ======= ================= =========================================

NUM_VF 63 is used only with NUM_IOQ 128. Derived values: ``NUM_FN = NUM_VF+1``,
``NUM_PQ = NUM_IOQ+1`` physical queue pairs (PQs), ``FN_W = clog2(NUM_FN)``
and ``PQ_W = clog2(NUM_PQ)`` (each at least 1), ``SLOT_W = clog2(NUM_TAGS+1)``,
queue pointers and zero-based queue sizes of 16 bits.

Functions and physical queues
-----------------------------

PQ 0 is the PF's admin queue pair. PQs 1 to ``NUM_IOQ`` form a pool. Each
function owns a contiguous range of PQs given by a base and a count. A
function's queue number (VQID) ``v`` maps to PQ ``base + v`` and is valid while
``v < count``. VQID 0 of every function is its admin queue pair, so a VF needs
a count of at least 2 to run I/O. The PF's base is always 0. An SQ and the CQ
of the same VQID share one PQ number, and the SQ and CQ of one PQ are separate
queues of Squaresail-ERU (SQID and CQID equal to the PQ).

The owner of a PQ is the function whose range contains it. PQs in no range
have no owner. Ranges never overlap, so the owner is unique, and the reverse
translation is ``VQID = PQ - base[owner]``.

Ranges, minimums and caps are written by firmware only while the function is
quiet. The PF is quiet while Squaresail-ERU's controller is disabled. A VF is
quiet while it is offline and in state DISABLED, FAILED or FLR_DONE with no
live queue in its range. A write that breaks one of the rules below is refused
with PSLVERR and changes nothing:

* the function is not quiet (range, minimum and cap);
* the range ends past ``NUM_PQ``, overlaps another function's range, or is a
  VF range with base 0 (a VF range of count 0 is accepted with any base and
  reads back with base 0);
* the PF range has a base other than 0;
* a minimum would make the sum of every minimum exceed ``NUM_TAGS``, or is
  above the function's cap, or a cap is below the function's minimum or above
  ``NUM_TAGS``;
* a weight of 0.

Each VF is online or offline (the NVMe secondary controller state), set by
firmware at any time. Taking an enabled VF offline runs its function reset.
The PF is always online.

Squaresail-ERU's containment mask (``o_contain_mask``) has the bit of every PQ
owned by a VF set, and every other bit clear.

Ports
-----

Streams are valid/ready. Valid never waits for ready, and the payload is held
while valid is high and ready low. A stream without a ready signal transfers
in every cycle its valid is high.

APB4 and interrupt
~~~~~~~~~~~~~~~~~~

=================== ===== ===== ==============================================
port                dir   width meaning
=================== ===== ===== ==============================================
i_apb_psel          in    1     APB4 select
i_apb_penable       in    1     access phase
i_apb_pwrite        in    1     write
i_apb_paddr         in    12    byte address, bits 1:0 ignored
i_apb_pwdata        in    32    write data
i_apb_pstrb         in    4     byte strobes, every register takes a whole word
i_apb_pprot         in    3     ignored
o_apb_pready        out   1     access ends, after one or more wait cycles
o_apb_prdata        out   32    read data
o_apb_pslverr       out   1     access refused, see `Registers`_
o_irq               out   1     level, any enabled interrupt status bit set
=================== ===== ===== ==============================================

Host writes and function status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ===== ========= ==========================================
port                dir   width     meaning
=================== ===== ========= ==========================================
i_hw_valid          in    1         host write of any function
o_hw_ready          out   1         taken
i_hw_fn             in    FN_W      function number
i_hw_addr           in    13        byte offset in the function's register
                                    space, bits 1:0 ignored
i_hw_data           in    32        write data
o_hreg_valid        out   1         PF register write to Squaresail-ERU
i_hreg_ready        in    1         taken
o_hreg_addr         out   8         offset, bits 7:0 of the host offset
o_hreg_data         out   32        data as written
o_vf_csts_rdy       out   NUM_VF    CSTS.RDY of VF ``v`` at bit ``v-1``
o_vf_csts_cfs       out   NUM_VF    CSTS.CFS
o_vf_csts_shst      out   2*NUM_VF  CSTS.SHST
i_vf_flr_req        in    NUM_VF    FLR request level, asynchronous
o_vf_flr_ack        out   NUM_VF    FLR acknowledge level
=================== ===== ========= ==========================================

Fetch engine
~~~~~~~~~~~~

=================== ===== ========= ==========================================
port                dir   width     meaning
=================== ===== ========= ==========================================
o_fetch_valid       out   1         fetch grant
i_fetch_ready       in    1         taken
o_fetch_fn          out   FN_W      owner of the SQ
o_fetch_pq          out   PQ_W      SQ to fetch from
o_fetch_first       out   16        index of the first entry
o_fetch_count       out   4         entries, 1 to 8, never past the SQ's end
i_fret_valid        in    1         fetch return, one for every grant
o_fret_ready        out   1         taken
i_fret_pq           in    PQ_W      SQ of the grant
i_fret_count        in    4         entry count of the grant
i_fret_dropped      in    4         entries dropped without an insert
i_ins_rsp_valid     in    1         Squaresail-ERU insert response (snoop)
i_ins_rsp_ok        in    1         insert taken, 0 for a refusal
i_ins_rsp_sqid      in    PQ_W      SQ of the insert
o_actx_valid        out   1         admin context of a VF, at its enable
i_actx_ready        in    1         taken by the fetch and CQ post engines
o_actx_fn           out   FN_W      VF
o_actx_pq           out   PQ_W      PQ of its admin SQ and CQ (its base)
o_actx_sq_base      out   64        ASQ
o_actx_sq_size      out   12        AQA.ASQS, zero-based
o_actx_cq_base      out   64        ACQ
o_actx_cq_size      out   12        AQA.ACQS, zero-based
=================== ===== ========= ==========================================

The fetch engine reads the granted entries of each grant and offers each to
Squaresail-ERU's insert port in order, or drops it without an insert (after
the SQ's fence or a global fence, or on a fetch error). It then sends exactly
one fetch return for the grant. The returns of one SQ come in grant order, and
every return of an SQ comes before the fence acknowledge that the fetch engine
sends to Squaresail-ERU for that SQ. Every insert of a grant's entries is
offered before the grant's return.

Completions and CQ heads
~~~~~~~~~~~~~~~~~~~~~~~~

=================== ===== ========= ==========================================
port                dir   width     meaning
=================== ===== ========= ==========================================
i_cqe_valid         in    1         completion from Squaresail-ERU (``o_cqe``)
o_cqe_ready         out   1         taken
i_cqe_cqid          in    PQ_W      CQ (a PQ)
i_cqe_sqid          in    PQ_W      SQ (a PQ)
i_cqe_cid           in    16        command identifier
i_cqe_status        in    16        status
o_cqp_valid         out   1         completion to the CQ post engine
i_cqp_ready         in    1         taken
o_cqp_fn            out   FN_W      owner of the CQ
o_cqp_cq_pq         out   PQ_W      CQ
o_cqp_cq_vqid       out   PQ_W      CQ's VQID in its function
o_cqp_sq_vqid       out   PQ_W      SQ identifier of the entry (VQID)
o_cqp_sq_head       out   16        SQ head pointer of the entry
o_cqp_slot          out   16        CQ index the entry is written to
o_cqp_cid           out   16        command identifier
o_cqp_status        out   16        status
o_cqh_valid         out   1         CQ head, after a valid CQ head doorbell
i_cqh_ready         in    1         taken
o_cqh_pq            out   PQ_W      CQ
o_cqh_head          out   16        new head
=================== ===== ========= ==========================================

Squaresail-ERU control
~~~~~~~~~~~~~~~~~~~~~~

These ports connect by name to the ports of Squaresail-ERU with the same
meaning (``o_hcmd_*`` to ``i_hcmd_*``, ``i_fevt_*`` to ``o_fevt_*`` and so on).
``i_gfence`` is its ``o_gfence``, and ``i_adm_sq_size`` and ``i_adm_cq_size``
are its ``o_adm_sq_size`` and ``o_adm_cq_size``.

=================== ===== ========= ==========================================
port                dir   width     meaning
=================== ===== ========= ==========================================
o_hcmd_valid        out   1         hardware queue command
i_hcmd_ready        in    1         taken
o_hcmd_op           out   4         CREATE_SQ, CREATE_CQ, DELETE_SQ, DELETE_CQ
o_hcmd_ticket       out   4         ticket, returned with the done
o_hcmd_sqid         out   PQ_W      SQ of CREATE_SQ and DELETE_SQ
o_hcmd_cqid         out   PQ_W      CQ of CREATE_CQ and DELETE_CQ, bound CQ
                                    of CREATE_SQ
i_hdone_valid       in    1         done of a hardware command
o_hdone_ready       out   1         taken
i_hdone_ticket      in    4         ticket
i_hdone_op          in    4         op
i_hdone_qid         in    PQ_W      queue
i_hdone_result      in    3         result
i_ctrl_state        in    4         controller state
i_q_clear           in    1         pulse, every queue context cleared
i_gfence            in    1         global fetch fence level
i_adm_sq_size       in    12        PF admin SQ size, zero-based
i_adm_cq_size       in    12        PF admin CQ size, zero-based
i_cq_busy           in    NUM_PQ    per CQ, completion taken but not written
o_cqe_drop_valid    out   1         a completion taken on ``o_cqe`` dropped
o_cqe_drop_cqid     out   PQ_W      its CQ
o_contain_mask      out   NUM_PQ    PQs owned by a VF
i_fevt_valid        in    1         function event (contained event)
o_fevt_ready        out   1         taken
i_fevt_qid          in    PQ_W      its PQ
i_evs_valid         in    1         event stream
i_evs_class         in    4         class
i_evs_sev           in    2         severity taken
i_evs_func          in    1         contained event
i_evs_src           in    5         source
i_evs_qid_valid     in    1         event names a queue
i_evs_qid           in    PQ_W      queue
i_evs_tag_valid     in    1         event names a tag
i_evs_tag           in    TAG_W     tag
=================== ===== ========= ==========================================

A function event is taken in every cycle in which the event stream carries no
event that is not contained. Contained events on the event stream are left to
the function-event port.

Host register writes
--------------------

A host write at an offset below 0x1000 is a controller register write. A PF
write at an offset below 0x100 is passed unchanged to Squaresail-ERU on
``o_hreg_*`` (its CC, NSSR, AQA, ASQ and ACQ). Other PF offsets below 0x1000
are ignored. The host write stream waits while a PF write waits for
``i_hreg_ready``.

A VF keeps its own registers:

======== =========== ==========================================================
offset   register    fields kept
======== =========== ==========================================================
0x14     CC          EN (bit 0), SHN (bits 15:14)
0x24     AQA         ASQS (bits 11:0), ACQS (bits 27:16)
0x28     ASQ low     bits 31:0 of ASQ
0x2c     ASQ high    bits 63:32 of ASQ
0x30     ACQ low     bits 31:0 of ACQ
0x34     ACQ high    bits 63:32 of ACQ
======== =========== ==========================================================

Writes to any other VF offset below 0x1000, NSSR included, are ignored. The
VF registers reset to 0 with ``i_rst_n`` and when the VF's FLR is taken.
CSTS of a VF is seen only on the ``o_vf_csts_*`` levels.

Doorbells
---------

A host write at offset 0x1000 or above is a doorbell. For ``y = (offset -
0x1000) / 8``, offset ``0x1000 + 8y`` is the tail doorbell of SQ ``y`` and
``0x1004 + 8y`` the head doorbell of CQ ``y``, in VQIDs of the writing
function. The value is bits 15:0 of the data, bits 31:16 are ignored. The
doorbell path takes one write per cycle and checks each write in this order:

1. A doorbell of a function that does not accept doorbells is dropped and
   counted (DB_DROP). The PF accepts doorbells while Squaresail-ERU's
   controller state of the cycle before is READY or SHN_WAIT, a VF while its
   state is READY or SHN_WAIT. This includes every function under reset.
2. ``y`` not below the function's count, or a queue that does not exist:
   Invalid Doorbell Register.
3. A value above the queue's zero-based size: Invalid Doorbell Write Value.
4. A CQ head that moves past the CQ's posted tail: Invalid Doorbell Write
   Value. With ``n`` the CQ's entry count, ``dist(a, b) = (b - a) mod n``,
   head ``h``, posted tail ``t`` and value ``x``, the write is valid when
   ``dist(h, x) <= dist(h, t)``.

An invalid write changes nothing, is counted (DB_ERR), and pushes a record
(kind, function, ``y``, the whole 32-bit data) into the doorbell error FIFO.
If the FIFO is full the record is lost and counted (DB_LOST), and the
DB_LOST interrupt is set. Firmware posts the asynchronous event to the
function. A valid SQ tail write sets the SQ's tail. A valid CQ head write sets
the CQ's head, returns ``dist(h, x)`` credits to the CQ and sends the CQ and
its new head on ``o_cqh_*``. While ``o_cqh_valid`` waits, the next CQ head
doorbell write waits at its check, and every write behind it.

A queue exists from the cycle after its create is passed to Squaresail-ERU
(the ``o_hcmd`` handshake) until the cycle after its delete is done (the
``i_hdone`` handshake), and its pointers are 0 in its first cycle. A doorbell
checked in that first cycle is checked against the new queue. The PF's admin
SQ and CQ (PQ 0) exist from the cycle after Squaresail-ERU's controller state
becomes READY from ENABLING, with the sizes ``i_adm_sq_size`` and
``i_adm_cq_size``, until the state leaves READY, SHN_WAIT and SHN_DONE or
``i_q_clear`` pulses.

Writes are applied in order. Each write is checked against the effect of every
earlier write, completion and create, so two doorbells of one queue on
consecutive cycles behave as if they were far apart. A write is checked two
cycles after it is taken, against the function state of that cycle. A VF
register write changes the VF's state at the earliest in the cycle after that,
so a doorbell taken up to two cycles after a CC write of its function may
still be checked against the state before the CC write.

Fetch scheduling
----------------

The scheduler makes at most one grant per cycle. A grant names one SQ, its
owner, the index of the first entry and a count of 1 to 8 entries. An SQ is
eligible when all of the following hold:

* it exists and no delete has been sent for it, and no queue-severity event
  of Squaresail-ERU's event stream that is not contained has named it;
* its owner is granted fetch (see `Function reset`_) and ``i_gfence`` is low;
* its fetch head differs from its tail;
* its bound CQ exists and has at least one credit;
* its owner has at least one free slot.

The count is at most the smallest of 8, the entries from the fetch head to the
tail or to the end of the SQ (a grant never wraps), the owner's free slots and
the bound CQ's credits. The fetch head then advances by the count, wrapping to
0 past the SQ's last entry. Each grant is sized on the state left by every
grant before it, so back-to-back grants never exceed a limit. A queue that has
just been created gets no grant for three cycles.

A grant is sized in the cycle before it is first offered on ``o_fetch``.
Changes that raise a limit reach the sizing late, so a grant may be smaller
than the limit of its cycle, never larger. A change made by the event of cycle
``E`` below is seen by exactly the grants first offered in cycle ``E + n`` or
later, and by none offered earlier.

=============================== =============================== ============ ===
event                           cycle ``E``                     limit        n
=============================== =============================== ============ ===
fetch return with dropped       its ``i_fret`` handshake        free slots,  4
entries                                                         credits
refused insert                  ``i_ins_rsp_valid`` high with   free slots,  4
                                ``i_ins_rsp_ok`` low            credits
completion passed               first cycle it is offered on    free slots   4
                                ``o_cqp``
completion dropped              its ``o_cqe_drop_valid`` cycle  free slots,  4
                                                                credits
valid CQ head doorbell          first cycle its head is on      credits      4
                                ``o_cqh``
valid SQ tail doorbell          the cycle it is checked (see    entries      3
                                `Doorbells`_)
=============================== =============================== ============ ===

Of the free slots, the terms of the cap and the minimum (``cap[f] - count[f]``
and ``min[f] - count[f]``) follow at the ``n`` shown. The shared term
(``pool - pool_use``) follows one cycle later, at ``n = 5`` for the first four
events.

The SQ of a grant is chosen in the cycle before the grant is sized, and its
function in the cycle before that, each on the eligibility of the cycle before
it. A change that makes an SQ eligible therefore takes part in the choice of
the SQ from the grants first offered in cycle ``E + n + 2``, and one that
makes a function eligible in the choice of the function from ``E + n + 3``.
Two rules are applied again in the cycle in which a grant is sized. The
grant is made only if its SQ is still eligible then, and the admin SQ of the
chosen function takes the grant in place of an I/O SQ whenever it is eligible
then, so it is served first from the grants first offered in cycle
``E + n``. A choice that waits while ``o_fetch`` is held is made again in
every cycle that it waits, for the same function.

Functions are served by deficit round robin counted in commands. Each function
has a deficit, and each grant subtracts its count from its function's deficit.
The scheduler serves the eligible functions with a positive deficit in ring
order, staying on a function while its deficit is positive and it has an
eligible SQ. When no eligible function has a positive deficit, a new round
adds to the deficit of every eligible function its weight (1 to 255) times
the smallest power of two that makes every such deficit positive, so rounds
need no idle cycle and the shares follow the weights. The ring order then goes
on from the function after the one served last. Only a grant is a turn. The
cycles in which a grant waits on ``o_fetch`` for ``i_fetch_ready`` move the
ring on for no function, and a grant that the scheduler prepares but does not
offer, because it would be empty, is no longer allowed or gives way to the
admin SQ, leaves the turn with its function. The order of the grants
therefore does not depend on how often the fetch engine is ready. A function
that is not eligible while it still has entries waiting keeps its deficit, so
a function that waited for slots is served by its weight once slots are free.
A function with no entry waiting in any SQ has its deficit set to 0. Inside a
function the admin SQ is granted first whenever it is eligible, then the I/O
SQs in round robin, whose turn moves on only with a grant.

The grant order is not predicted exactly by the reference model. The model
checks every grant against the limits above, and the shares are a target.

Slots and credits
-----------------

In-flight slots are the tags of Squaresail-ERU. Each function has an in-flight
count, a reserved minimum and a cap. The shared pool is ``NUM_TAGS`` less the
sum of every minimum, and pool use is the sum over functions of the part of
their count above their minimum. The free slots of function ``f`` are

``min(cap[f] - count[f], max(0, min[f] - count[f]) + pool - pool_use)``,

or 0 where that is negative.

A new minimum takes effect at the end of its FN_MIN write. Every grant first
offered after the cycle in which the write ends (``o_apb_pready`` high) is
sized on it, while a grant offered up to that cycle may still be sized on the
minimum before the write. An accepted FN_MIN write ends two cycles later than
the other writes to the function table, so the shared pool has the new
minimum by then.

The count of a function rises by the count of each grant and falls by one for
every completion that ``sqs_vqm`` passes to the CQ post engine or drops, every
insert that Squaresail-ERU refuses (``i_ins_rsp_ok`` low) for one of its SQs,
and every entry that a fetch return reports dropped. ``i_q_clear`` sets every
count to 0. A count never falls below 0: a return or release of a grant made
before the queue clear that arrives after it changes nothing once the count is
0. CQ credits are clamped the same way at the zero-based size.

Each CQ has credits, ``size - (posted tail - head) - reserved`` in entries
with ``size`` zero-based, so a CQ is never handed more completions than it has
free entries. A grant reserves its count from the bound CQ of its SQ. A
completion passed to the CQ post engine turns one reserved entry into a posted
one and leaves the credits unchanged. Credits return with a valid CQ head
doorbell, and one at once for every refused insert, every dropped entry and
every completion dropped under a function reset. A CQ's credits are set to its
zero-based size at its creation.

The SQ head reported in a completion (``o_cqp_sq_head``) is the SQ's consumed
head, which advances by the count of each fetch return, so it never passes an
entry that has not been read. With ``P`` the cycle in which the completion is
first offered on ``o_cqp``, the head is read in cycle ``P - 1`` and includes
every fetch return whose ``i_fret`` handshake lies in cycle ``P - 3`` or
earlier and none of a later cycle.

Completions
-----------

Completions from Squaresail-ERU pass through a two-stage pipeline at one per
cycle. For a completion on CQ ``c`` and SQ ``s`` owned by function ``f``:

* If ``f`` drops completions (from the first cycle of its function reset)
  when the completion leaves the first stage, it is dropped:
  ``o_cqe_drop_valid`` reports CQ ``c`` to Squaresail-ERU in the next cycle,
  the slot and one credit return, and CPL_DROP is counted.
* Otherwise it moves to the second stage, which drives ``o_cqp``, with ``f``,
  ``c``, ``c - base[f]``, ``s - base[owner of s]``, the consumed head of
  ``s``, and the CQ's posted tail as the slot. The posted tail then advances,
  wrapping past the CQ's last entry, and the slot returns in the next cycle.

A completion already in the second stage when its function's reset starts is
passed to the CQ post engine. The posted tail of a CQ is 0 at its creation.
``i_q_clear`` sets every posted tail to 0, and a completion taken in its cycle
counts as taken before the clear, so it advances no tail and, if passed on,
carries slot 0. The PF's completions still pass after the controller leaves
READY, SHN_WAIT and SHN_DONE, and until the queue clear the tail of its admin
CQ wraps at ``i_adm_cq_size``.

Function reset
--------------

Every VF runs a controller state machine. Its state is seen in the register
view and decides its CSTS levels:

=========== ===== ===== ====== ===============================================
state       RDY   CFS   SHST   meaning
=========== ===== ===== ====== ===============================================
DISABLED    0     0     00     CC.EN is 0, or an FLR has ended
ENABLING    0     0     00     admin queues being created
READY       1     0     00     running
SHN_WAIT    1     0     01     normal shutdown, waiting for commands to end
SHN_DONE    1     0     10     shutdown complete, queues deleted
RESETTING   hold  hold  hold   teardown running, levels of the state before,
                               except that CFS is 1 from the cycle after
                               Squaresail-ERU leaves READY, SHN_WAIT or
                               SHN_DONE for RESETTING or FATAL with CC.EN 1
FAILED      0     1     00     fatal, enable refused, offline or PF reset
FLR_DONE    0     0     00     FLR taken, acknowledge high
=========== ===== ===== ====== ===============================================

Enable. When CC.EN rises in DISABLED, the VF goes to FAILED if it is offline,
if its count is 0, or if Squaresail-ERU's controller state is not READY.
Otherwise it enters ENABLING, creates its admin CQ (PQ ``base``, size
AQA.ACQS) and then its admin SQ (PQ ``base``, bound to that CQ, size
AQA.ASQS) through the hardware command port, sends the admin context on
``o_actx``, and enters READY in the cycle after the context is taken. A
create that does not end OK runs the teardown and ends in FAILED.

Teardown. CC.EN falling, an abrupt shutdown, a normal shutdown after its wait,
an FLR, taking the VF offline, and a fatal event all run the same teardown.
From its first cycle the VF is in RESETTING, gets no fetch grant, accepts no
doorbell, and has its completions dropped and new firmware commands refused.
Then:

1. wait until every firmware command of the VF already passed to
   Squaresail-ERU is done, and every command of an enable in progress;
2. send DELETE_SQ for every SQ of the VF that exists and has no delete sent;
3. wait until no SQ of the VF exists, its in-flight count is 0 and
   ``i_cq_busy`` is clear for every CQ of its range;
4. send DELETE_CQ for every CQ of the VF that exists;
5. wait until no CQ of the VF exists.

The teardowns of several VFs run at once and share one command per cycle,
round robin in VF order over the VFs with a command to send. A VF joins the
turn at the latest 4 cycles after the wait of step 1 or 3 ends, and the turn
moves on only with a command sent. A delete that does not end
the queue (a refused DELETE_CQ, a FLUSHED result) is sent again once every
command of the VF is done. Only after step 5 does the
end state take effect, with its CSTS levels and FLR acknowledge. If a teardown
runs with nothing to delete, its end state takes effect at the earliest in the
cycle after it started.

======================== ===================================================
trigger                  end state
======================== ===================================================
CC.EN falls              DISABLED
CC.SHN written 10        SHN_DONE (abrupt shutdown)
normal shutdown ended    SHN_DONE
FLR request rises        FLR_DONE, VF registers reset to 0, acknowledge high
VF taken offline         FAILED
fatal event              FAILED
======================== ===================================================

CC.EN and CC.SHN act as levels: a VF in READY with SHN 01 enters SHN_WAIT,
also when SHN was written before or with EN, and CC.EN 1 in FLR_DONE starts an
enable once the FLR request falls. A trigger that arrives while a teardown
runs does not restart it, but it
changes the end state if it ranks higher: FLR, then CC.EN falling, then
fatal and offline, then shutdown. In FLR_DONE the acknowledge stays high until
the request falls, and the VF then enters DISABLED. CC.EN falling in FAILED,
SHN_DONE or ENABLING, and CC.EN 0 written in any state other than DISABLED,
runs the teardown to DISABLED (with nothing to delete in FAILED it takes one
cycle). A trigger in ENABLING waits for the enable's outstanding command, then
runs the teardown.

Normal shutdown. CC.SHN at 01 in READY enters SHN_WAIT. Fetch grants stop for
the VF, doorbells are still taken. When the VF's in-flight count is 0 and
``i_cq_busy`` is clear for every CQ of its range, or ``SHN_TIMEOUT`` cycles
after SHN_WAIT was entered, the teardown runs and ends in SHN_DONE. CC.SHN at
10 in READY or SHN_WAIT runs the teardown at once. SHN 00 or 11 starts
nothing, and a shutdown in progress or complete is not undone by it.

Fatal events. A function event taken on ``i_fevt`` makes the owner of its PQ
fatal if it is a VF. An event on the event stream that is not contained, of
command or queue severity, whose queue is the admin SQ of a VF (its base)
makes that VF fatal. A fatal VF in READY, SHN_WAIT or ENABLING runs
its teardown to FAILED, whose first cycle is at the latest the fourth after
the cycle in which the event is taken. Events on a VF's I/O queues stay with
the queue, as Squaresail-ERU handles them.

A VF is counted in FN_FATAL, and the FN_FATAL interrupt is set, when its
teardown ends in FAILED after a fatal event in ENABLING, READY, SHN_WAIT or
RESETTING, whichever trigger ranked first. This includes a teardown that the
queue clear ends. Several VFs that end so in one cycle are each counted.

Controller reset of Squaresail-ERU. When the controller state of
Squaresail-ERU leaves READY, SHN_WAIT and SHN_DONE for RESETTING or FATAL,
every VF goes offline, and every VF whose CC.EN is 1 sets CFS. The queue
clear (``i_q_clear``) ends every teardown in progress: a VF resetting for an
FLR enters FLR_DONE at the queue clear without waiting for the PF, and every
other VF enters FAILED if its CC.EN is 1, DISABLED if it is 0. A PF shutdown
stops every function's fetch through ``i_gfence``.

The PF's own controller is that of Squaresail-ERU. The PF is granted fetch
while the controller state is READY, accepts doorbells as above, and takes
firmware commands while the state is READY. Each of these follows the
controller state one cycle late.

Queue commands
--------------

Firmware pushes queue commands in function terms into an 8-entry FIFO (see
`Registers`_): op, function, VQID, bound CQ VQID (CREATE_SQ), zero-based size
(creates) and an 8-bit ticket. Each command ends with exactly one entry in the
8-entry done FIFO: ticket, op, function, VQID and result. A command is taken
from the FIFO only when the done FIFO has room for it and every command
already taken. A taken command is checked in this order:

1. op other than CREATE_SQ, CREATE_CQ, DELETE_SQ or DELETE_CQ, or a function
   above ``NUM_VF``: INVALID;
2. the function does not take commands (not READY, or under reset): REFUSED;
3. VQID 0 or not below the function's count, for CREATE_SQ a bound CQ VQID of
   0 or not below the count, for a create a size of 0: INVALID.

A command that passes is translated (``PQ = base + VQID``) and passed to
Squaresail-ERU's hardware command port, and its done entry carries
Squaresail-ERU's result. A command that fails gets its done entry without
reaching Squaresail-ERU and is counted (CMD_REFUSE).

The function-reset engine uses the same port. Its commands and the firmware
commands are merged round robin when both wait, up to 16 commands outstanding
at Squaresail-ERU. Each done is routed by its ticket to the done FIFO or to the
engine. Done entries enter the FIFO in the order their dones return.

A command that wins the merge while Squaresail-ERU's controller state is not
READY, SHN_WAIT or SHN_DONE never reaches Squaresail-ERU. It ends FLUSHED one
cycle later, as if Squaresail-ERU had flushed it. This ends the commands that a
queue clear leaves in the path of a teardown or enable it has ended. A command
already offered on ``o_hcmd`` stays offered until it is taken.

The queue table follows the commands: a create makes its queue exist with its
size (and for an SQ its bound CQ) from the cycle after the handshake, and a
create that ends other than OK removes it again. A delete marks its queue as
dying at the handshake, and its done removes the queue, except a DELETE_CQ
refused by Squaresail-ERU, which leaves the CQ as it was. A done with result
FLUSHED changes nothing, and ``i_q_clear`` removes every queue. A create of a
queue that exists, a delete of a queue that does not exist or is dying, and
any command passed while Squaresail-ERU's controller state is RESETTING leave
the table as it is, and so do their dones.

Registers
---------

APB4 with 32-bit data. An access ends in its first access cycle, except a
write to the function table, which waits a few cycles for its checks. A read of an unmapped address returns 0 with PSLVERR, and a write to an
unmapped or read-only address is ignored with PSLVERR. A read of a write-only
register returns 0.

Global registers
~~~~~~~~~~~~~~~~

======= ============= ==== ==================================================
offset  name          type fields
======= ============= ==== ==================================================
0x000   INT_STATUS    W1C  0 DONE (done FIFO not empty), 1 DBERR (error FIFO
                           not empty), 2 DB_LOST (record lost), 3 FN_FATAL (a
                           VF made fatal by an event); bits 0 and 1 set again
                           while their FIFO is not empty
0x004   INT_ENABLE    RW   bits as INT_STATUS
0x008   SHN_TIMEOUT   RW   cycles of a VF normal shutdown wait, reset 0x10000
0x010   CMD_A         RW   3:0 op, 13:8 function, 31:24 ticket
0x014   CMD_B         RW   7:0 VQID, 23:16 bound CQ VQID
0x018   CMD_C         RW   15:0 zero-based size
0x01c   CMD_PUSH      WO   any write pushes CMD_A to CMD_C, PSLVERR when full
0x020   CMD_STATUS    RO   3:0 commands queued, 11:8 done entries held
0x030   DONE          RO   head of the done FIFO: 31 valid, 30:28 result,
                           27:24 op, 21:16 function, 15:8 VQID, 7:0 ticket
0x034   DONE_POP      WO   any write drops the head, ignored when empty
0x040   DBERR_INFO    RO   head of the error FIFO: 31 valid, 30 kind (0
                           Invalid Doorbell Register, 1 Invalid Doorbell
                           Write Value), 29:24 function, 8:0 doorbell index
0x044   DBERR_VALUE   RO   data of the head record
0x048   DBERR_POP     WO   any write drops the head, ignored when empty
0x080   DB_DROP       RC   doorbells dropped, function not accepting them
0x084   DB_ERR        RC   invalid doorbell writes
0x088   DB_LOST       RC   error records lost
0x08c   CPL_DROP      RC   completions dropped under a function reset
0x090   FETCH_DROP    RC   fetch returns with dropped entries
0x094   INS_REFUSE    RC   inserts refused by Squaresail-ERU
0x098   CMD_REFUSE    RC   firmware commands failed by the checks
0x09c   FN_FATAL      RC   VFs that entered FAILED on a fatal event
======= ============= ==== ==================================================

A write with any byte strobe low is ignored with PSLVERR. The bits of CMD_A to
CMD_C outside their fields read back as written and are not used by the push.
Fields wider than the configuration needs read their upper bits as 0. RC
counters are 32 bits, saturate, and clear on a write of any value. A clearing
write clears the events of its setup cycle and earlier. An event in its access
cycle counts after the clear.

Function table
~~~~~~~~~~~~~~

Function ``f`` has eight words at ``0x800 + 32f``. Functions above
``NUM_VF`` are unmapped.

====== ============= ==== ===================================================
offset name          type fields
====== ============= ==== ===================================================
0x00   FN_ONLINE     RW   0 online (VF), reads 1 and ignores writes for the PF
0x04   FN_RANGE      RW   7:0 base PQ, 23:16 count (checked, see above)
0x08   FN_MIN        RW   reserved minimum of slots (checked)
0x0c   FN_CAP        RW   cap of slots (checked)
0x10   FN_WEIGHT     RW   7:0 weight, 1 to 255
0x14   FN_STATUS     RO   3:0 state, 4 RDY, 5 CFS, 7:6 SHST (VF CSTS
                          levels; the PF reads state 2 while the controller
                          of Squaresail-ERU is READY, else 0, and 7:4 as 0)
0x18   FN_INFLIGHT   RO   in-flight count
====== ============= ==== ===================================================

A write to the function table may take several cycles. Its PSLVERR reflects
the checks of `Functions and physical queues`_.

State values: DISABLED 0, ENABLING 1, READY 2, SHN_WAIT 3, SHN_DONE 4,
RESETTING 5, FAILED 6, FLR_DONE 7.

Where requests meet
-------------------

================================================ ============================
collision                                        outcome
================================================ ============================
doorbell and the start of its function's reset   reset first, doorbell dropped
in one cycle
firmware create for a VF and that VF's FLR       created before the FLR is
                                                 taken: the teardown deletes
                                                 it; after: REFUSED
firmware delete and teardown delete of one SQ    the teardown waits for the
                                                 firmware delete, then finds
                                                 the SQ gone
grant and the start of a function reset in one   reset first, no new grant;
cycle                                            a grant already offered on
                                                 ``o_fetch`` stays offered
                                                 until taken
completion and CQ head doorbell on one CQ in one both counted, credits exact
cycle
CQ head doorbell beyond the posted tail          Invalid Doorbell Write Value,
                                                 no credit
refused insert or dropped entry                  slot and credit return at once
completion of a function under reset             dropped, slot and credit
                                                 return, drop reported
range write overlapping another function         refused, PSLVERR, no change
controller reset of Squaresail-ERU during a VF   the VF reset ends at the
reset                                            queue clear
two VFs reset at once                            both progress, one command per
                                                 cycle round robin
fetch return, refused insert, completion and     every change applied, counts
grant on one function in one cycle               exact
CC.EN falls during an enable                     enable commands end, then the
                                                 teardown deletes
FLR during a CC.EN teardown                      teardown runs on, ends in
                                                 FLR_DONE
================================================ ============================

Targets
-------

The targets are measured by ``make test`` with the real Squaresail-ERU and its
neighbor models at the default sizes, and are listed in the targets list of
the testbench.

* Doorbells: one write per cycle sustained.
* Scheduling: one grant per cycle. With every function backlogged, the table
  full, minimums at 0 and no cap reached, each function's share of
  completions over 100,000 cycles is within 5% of its weight's share, for
  equal weights and for weights 1, 2, 4 and 8 repeated.
* VF FLR: a VF with 8 I/O queue pairs and 256 commands in flight raises its
  FLR acknowledge within 1,000 cycles after the last burst of its commands
  ends.
* Isolation: while 4 of the 15 VFs are repeatedly reset by FLR and
  re-enabled, and a fifth stops reading its CQ, completions of the PF and the
  other 10 VFs stay within 3% of a baseline over 200,000 cycles, and their
  99th-percentile command latency within 10%.
* Timing: 533 MHz on ASAP7 at every tested size (``make synth`` of
  ``sqs_vqm``).

Units and internal interfaces
-----------------------------

========== ==================================================================
unit       job
========== ==================================================================
map        function table, checks of its writes, owner of every PQ,
           containment mask
host       host write decode, VF registers, doorbell pipeline, SQ tails and CQ
           heads
sched      fetch scheduler, fetch heads, consumed heads, in-flight counts,
           pool use, CQ credits
fn         VF state machines, FLR synchronizers, function-reset engine, admin
           contexts, per-function permissions
cmd        firmware command FIFO and checks, merge with the engine's commands,
           ticket table, done routing and FIFO, queue table
cpl        completion pipeline, posted tails, drops and releases
csr        APB registers, doorbell error FIFO, counters, interrupt
========== ==================================================================

The signals between units, named as in ``sqs_vqm``. Arrays are indexed by
function or by PQ. Every array output is a register output unless noted.

================================= ======== ==================================
signal                            from, to meaning
================================= ======== ==================================
cfg_valid/fn/field/data           csr, map function table write, held until
                                           cfg_done
cfg_done, cfg_err                 map, csr write ended, refused
fn_online, fn_base, fn_count,     map, all function table
fn_min, fn_cap, fn_weight
pq_owner, pq_owned                map, all owner function of each PQ, PQ in
                                           a range
fn_quiet                          fn, map  function may have its range,
                                           minimum and cap written
all_offline                       fn, map  pulse, every VF offline
fn_db_ok                          fn, host function accepts doorbells
fn_grant_ok                       fn,      function may be granted fetch
                                  sched
fn_cpl_drop                       fn, cpl  function's completions dropped
fn_cmd_ok                         fn, cmd  function takes firmware commands
fn_state, fn_fatal,               fn, csr  state view, VFs whose teardown
vf_fatal_end                               ended in FAILED after a fatal
                                           event (a bit each and their OR)
vf_reg_clear                      fn, host pulse, reset the VF's registers
vf_cc_en, vf_cc_shn, vf_asqs,     host, fn VF register values
vf_acqs, vf_asq, vf_acq
sq_live, sq_dying, sq_size,       cmd, all queue table
sq_cq, cq_live, cq_dying,
cq_size
sq_create, cq_create              cmd, all pulse with PQ, queue created
                                           (pointers, credits and tails
                                           restart)
fw_idle                           cmd, fn  no firmware command of the
                                           function at Squaresail-ERU
ecmd_*                            fn, cmd  engine command (op, function, PQ,
                                           bound CQ, size), valid/ready
edone_*                           cmd, fn  done of an engine command, no
                                           ready
fw push, done pop                 csr, cmd firmware FIFOs
sq_tail                           host,    SQ tails
                                  sched
cq_adv_valid/pq/delta             host,    credits returned by a valid CQ
                                  sched    head doorbell, no ready
cq_tail                           cpl,     posted tails
                                  host
sq_head                           sched,   consumed heads
                                  cpl
fn_inflight                       sched,   in-flight counts
                                  fn, csr
rel_valid/sq_pq/cq_pq/dropped     cpl,     one completion passed or dropped,
                                  sched    no ready
dberr_valid, dberr                host,    error record, no ready
                                  csr
count_pulse                       all, csr one pulse per counted event
shn_timeout                       csr, fn  SHN_TIMEOUT
================================= ======== ==================================
