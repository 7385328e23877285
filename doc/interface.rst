Squaresail-ERU interface specification
======================================

Squaresail-ERU (top module ``sqs_eru``) is the reset and error-recovery engine
of an NVMe controller. It keeps one record for every command in flight, sits in
line on the descriptor, descriptor-done and completion streams, and watches the
AXI port of every engine through passive taps. It moves no data. This document
states what is seen at the ports and registers, and is the reference for the
testbench and the reference model.

Clock, reset and parameters
---------------------------

There is one clock, ``i_clk`` (533 MHz, 1.875 ns). Every port, APB4 included,
is synchronous to it except ``i_flr_req``, which passes through a two-stage
synchronizer.

``i_rst_n`` is synchronous and active low and resets the whole block. Every
valid and every ready output is low after each clock edge that samples
``i_rst_n`` low and after the first edge that samples it high, so no port
accepts a transfer while the logic behind it is in reset. From the second edge
that samples ``i_rst_n`` high every port works: the
APB port answers, host register writes are taken and the controller is in the
disabled state with ``CC = 0``, every queue idle with epoch 0, every tag free,
every register at its reset value and the event log empty. Nothing relies on
the initial value of a flop or a RAM. The controller resets run by the block
(CC.EN, NSSR, FLR) are sequences, not clock-domain resets, and are described
under `Controller`_.

Arrays of more than 4,096 bits are held in fakeregfile_128x64 register file
macros. The block requires of the macro only one read port and one write port
with a bit mask per cycle, with the read data registered on the read clock. A
word is never read in the cycle it is written, so the macro may return
anything for such a read.

The sizes are package parameters of ``sqs_pkg``, set at compile time by the
macros ``SQS_NUM_TAGS``, ``SQS_NUM_IOQ`` and ``SQS_NUM_DMA``.

========== ======= ================= ==========================================
parameter  default tested at         meaning
========== ======= ================= ==========================================
NUM_TAGS   1024    64, 1024, 4096    commands in flight
NUM_IOQ    64      1, 64, 128        I/O queue pairs, QID 1 to NUM_IOQ
NUM_DMA    4       1, 4, 8           read engines, and as many write engines
DESC_W     128     128               descriptor payload, opaque to the block
========== ======= ================= ==========================================

Derived widths: ``TAG_W = clog2(NUM_TAGS)``, ``QID_W = clog2(NUM_IOQ+1)``
(at least 1), ``CID_W = 16``, ``EPOCH_W = 4``, ``GEN_W = 4``,
``STATUS_W = 16``, ``AXI_ID_W = max(TAG_W, QID_W)``, ``STRB_W = 32``.

Engines are numbered for the quiesce, reset and tap port groups:

======================= ========================== ====================
engine index            engine                     AXI ID on its port
======================= ========================== ====================
0                       SQ fetch                   SQID
1 to NUM_DMA            read engines RD0, RD1 ...  tag of the command
NUM_DMA+1 to 2*NUM_DMA  write engines WR0, WR1 ... tag of the command
2*NUM_DMA+1             CQ post                    CQID
2*NUM_DMA+2             MSI-X                      any
======================= ========================== ====================

The data engines alone have descriptor, done and cancel ports, numbered
``d = 0`` to ``2*NUM_DMA-1`` (RD0 first, WR0 at ``d = NUM_DMA``); data engine
``d`` is engine ``d+1``. Read engines read host memory over AXI and write
engines write it.

Streams
-------

Every stream is valid/ready. A transfer takes place in a cycle where both are
high. Valid never waits for ready, and once raised, valid and the payload hold
until the transfer, with two exceptions: the completion and release outputs are
flushed at the start of silent mode (see `Silent mode`_), the forwarded
descriptor, done report and cancel outputs at a table clear, the
queue-control output at ``o_q_clear`` (a command may still be taken in that
cycle), and the
function-event output (``o_fevt``) at the queue clear and the table clear of a
controller reset. Their valid may fall without a transfer there. Ready may depend on valid. Pulse outputs without
ready (the insert response, the event stream) are valid for one cycle and
cannot be refused, and pulse inputs without ready (the completion drop) are
always taken.

Top-level ports
---------------

APB4 firmware port
~~~~~~~~~~~~~~~~~~

=================== ===== ==== ===============================================
port                dir   bits meaning
=================== ===== ==== ===============================================
i_apb_psel          in    1    select
i_apb_penable       in    1    access phase
i_apb_pwrite        in    1    write
i_apb_paddr         in    12   byte address, bits 1:0 ignored
i_apb_pwdata        in    32   write data
i_apb_pstrb         in    4    byte strobes, all four must be set for a write
i_apb_pprot         in    3    ignored
o_apb_pready        out   1    high in every access phase (no wait states)
o_apb_prdata        out   32   read data, valid with pready
o_apb_pslverr       out   1    error, valid with pready
o_fw_irq            out   1    level, ``IRQ_STATUS & IRQ_ENABLE`` not zero
=================== ===== ==== ===============================================

An access takes effect at the clock edge that samples PSEL, PENABLE and
PREADY high, and only if that edge also samples ``i_rst_n`` high. A write with
a strobe other than 4'hf is ignored and answered with PSLVERR.

``o_apb_pready`` is low after every edge that samples ``i_rst_n`` low and
after the first edge that samples it high. An access that an edge sampling
``i_rst_n`` low meets before it has taken effect is abandoned, and has no
effect even when PREADY is high at that edge. The reset clears the address
taken in its setup phase, so the access cannot be resumed. The master may hold
the abandoned access phase while PREADY is low, and in the cycle after the
first edge that samples ``i_rst_n`` high it must drop PSEL or start a new
access with its setup phase. An access whose setup phase falls in that cycle
completes in the following cycle as usual.

Host registers and status
~~~~~~~~~~~~~~~~~~~~~~~~~

The PCIe core's BAR decoder forwards every host write to the NVMe controller
registers that the block owns. Writes are 32 bits wide.

=================== ===== ==== ===============================================
port                dir   bits meaning
=================== ===== ==== ===============================================
i_hreg_valid        in    1    host register write
o_hreg_ready        out   1    write taken
i_hreg_addr         in    8    byte offset in the controller register space
i_hreg_data         in    32   write data
o_csts_rdy          out   1    CSTS.RDY
o_csts_cfs          out   1    CSTS.CFS
o_csts_shst         out   2    CSTS.SHST
o_csts_nssro        out   1    CSTS.NSSRO
i_flr_req           in    1    FLR request level, asynchronous
o_flr_ack           out   1    FLR acknowledge level
=================== ===== ==== ===============================================

======== ========= ============================================================
offset   register  fields used
======== ========= ============================================================
0x14     CC        EN (bit 0), SHN (bits 15:14); other bits kept and ignored
0x1C     CSTS      writing 1 to bit 4 clears NSSRO
0x20     NSSR      the value 0x4E564D65 ("NVMe") starts a subsystem reset
0x24     AQA       ASQS (bits 11:0), ACQS (bits 27:16), zero-based sizes
0x28     ASQ       admin SQ base, low word
0x2C     ASQ       admin SQ base, high word
0x30     ACQ       admin CQ base, low word
0x34     ACQ       admin CQ base, high word
======== ========= ============================================================

Writes to other offsets are taken and ignored. ``o_hreg_ready`` is high except
in reset, in the cycle after it, and from an FLR request until its acknowledge
falls. AQA, ASQ and ACQ are taken at any time but only read when CC.EN rises.

SQ fetch engine
~~~~~~~~~~~~~~~

=================== ===== ========= ==========================================
port                dir   bits      meaning
=================== ===== ========= ==========================================
i_ins_valid         in    1         insert request
o_ins_ready         out   1         insert taken
i_ins_sqid          in    QID_W     SQ of the fetched command
i_ins_cid           in    16        command identifier
i_ins_epoch         in    4         SQ epoch the fetch engine holds
i_ins_aer           in    1         Asynchronous Event Request, watchdog-exempt
o_ins_rsp_valid     out   1         insert response, one per taken insert
o_ins_rsp_ok        out   1         1 accepted, 0 refused
o_ins_rsp_tag       out   TAG_W     tag given to the command
o_ins_rsp_gen       out   4         tag generation
o_ins_rsp_sqid      out   QID_W     echo of the request
o_ins_rsp_cid       out   16        echo of the request
o_qctl_valid        out   1         queue-control command
i_qctl_ready        in    1
o_qctl_op           out   1         0 ENABLE, 1 FENCE
o_qctl_qid          out   QID_W
o_qctl_epoch        out   4         epoch to use from now on (ENABLE)
i_fack_valid        in    1         fence acknowledge
o_fack_ready        out   1
i_fack_qid          in    QID_W
o_gfence            out   1         global fence level
i_gfence_ack        in    1         global fence acknowledge level
o_adm_sq_base       out   64        admin SQ base (from ASQ)
o_adm_sq_size       out   12        admin SQ size, zero-based (AQA.ASQS)
o_adm_cq_base       out   64        admin CQ base (from ACQ)
o_adm_cq_size       out   12        admin CQ size, zero-based (AQA.ACQS)
=================== ===== ========= ==========================================

Insert responses come in the order the inserts were taken, each at most 4
cycles after its insert, and are never back-pressured. ``o_ins_ready`` is low
while no tag is free, except in silent mode. An accepted insert is answered with
``ok = 1``, the tag and its generation. A refused insert is answered with
``ok = 0``, takes no tag and counts in ``DROP_CNT[INS_REFUSED]``. An insert is
refused when any of these holds:

* the block is in silent mode;
* the SQ is neither active nor draining;
* ``i_ins_epoch`` is not the SQ's epoch;
* the SQ's fence has been acknowledged since it was last enabled;
* the global fence is raised and acknowledged.

An insert refused while either of the last two reasons holds also raises the
event PROTO_INSERT, whatever other reasons hold too.

A queue-control ENABLE tells the fetch engine to start fetching the SQ with the
given epoch. A FENCE tells it to stop fetching the SQ. The fetch engine
answers every FENCE with one fence acknowledge for that QID, once every command
it fetched from the SQ has been inserted (or refused) and none is in progress.
It may still insert commands fetched before the acknowledge. A fence
acknowledge for a QID that has no fence outstanding is dropped and counted in
``DROP_CNT[FENCE_ACK]``.

The global fence is a four-phase pair. ``o_gfence`` rises to stop all fetching, and it is high whenever
the controller is disabled, from ``i_rst_n`` on.
The fetch engine raises ``i_gfence_ack`` once nothing is in progress and every
fetched command has been inserted or refused, and holds it while ``o_gfence``
is high. ``o_gfence`` falls when the controller is next enabled, and
``i_gfence_ack`` then falls.

``o_adm_*`` hold the values of AQA, ASQ and ACQ captured when CC.EN last rose.
They are stable while CSTS.RDY is set.

Data path: descriptors, done reports, cancels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All ports below are arrays over the data engines, index ``d``.

=================== ===== ========= ==========================================
port                dir   bits      meaning
=================== ===== ========= ==========================================
i_desc_valid        in    1         descriptor from the command processor
o_desc_ready        out   1
i_desc_tag          in    TAG_W
i_desc_gen          in    4
i_desc_sqid         in    QID_W
i_desc_epoch        in    4
i_desc_payload      in    DESC_W    opaque
o_edesc_valid       out   1         descriptor forwarded to data engine d
i_edesc_ready       in    1
o_edesc_tag         out   TAG_W
o_edesc_gen         out   4
o_edesc_payload     out   DESC_W
i_edone_valid       in    1         done report from data engine d
o_edone_ready       out   1
i_edone_tag         in    TAG_W
i_edone_gen         in    4
i_edone_flushed     in    1         descriptor flushed, not carried out
i_edone_err         in    1         a burst of it ended with SLVERR or DECERR
o_done_valid        out   1         done report to the command processor
i_done_ready        in    1
o_done_tag          out   TAG_W
o_done_gen          out   4
o_done_flushed      out   1
o_done_err          out   1
o_cancel_valid      out   1         cancel of one command at data engine d
i_cancel_ready      in    1
o_cancel_tag        out   TAG_W
o_cancel_gen        out   4
=================== ===== ========= ==========================================

A descriptor is one unit of data movement for a command, which the engine
carries out as one or more AXI bursts using the tag as AXI ID. The engine
sends exactly one done report for every descriptor it was given, after the last
of its bursts has ended (WLAST sent and B received, or every R beat taken), or
with ``flushed = 1`` if it did not carry the descriptor out in full. A
descriptor that quiesce or a cancel cut short is reported flushed, including
the one in progress when the quiesce came. An engine carries out the
descriptors of one tag one at a time: it starts the first burst of a
descriptor only after the done report of the previous descriptor of that tag
has been taken, so a done report never finds bursts of its tag on the tap. ``err`` is set when any burst of the
descriptor ended with SLVERR or DECERR.

On a cancel the engine flushes every queued descriptor of that tag and
generation and ends the one in progress at the next burst boundary (a started
write burst is finished to WLAST with zero strobes), reporting each flushed.
A cancel names the generation, so an engine ignores a cancel for a tag that has
since been reused. A data engine has bursts outstanding for at most 32 tags at
a time, and at most 255 bursts of one tag.

Release and completion
~~~~~~~~~~~~~~~~~~~~~~

=================== ===== ========= ==========================================
port                dir   bits      meaning
=================== ===== ========= ==========================================
o_rel_valid         out   1         a command ended by abort
i_rel_ready         in    1
o_rel_tag           out   TAG_W
o_rel_gen           out   4
o_rel_cause         out   3         abort cause
i_cpl_valid         in    1         completion request from the command
o_cpl_ready         out   1         processor
i_cpl_tag           in    TAG_W
i_cpl_gen           in    4
i_cpl_sqid          in    QID_W
i_cpl_cid           in    16
i_cpl_epoch         in    4
i_cpl_status        in    16        status field of the completion entry
o_cqe_valid         out   1         completion to the CQ post engine
i_cqe_ready         in    1
o_cqe_cqid          out   QID_W     CQ bound to the SQ
o_cqe_sqid          out   QID_W
o_cqe_cid           out   16
o_cqe_status        out   16
=================== ===== ========= ==========================================

The CQ post engine writes every completion it takes as its own AXI write burst
with AWID equal to the CQID. The block counts, per CQ, the completions taken
on ``o_cqe`` minus the B responses seen on the CQ post tap with that ID.
The CQ post engine holds at most 4*NUM_TAGS-1 completions of one CQ taken on
``o_cqe`` and not yet written.

Quiesce, reset and taps
~~~~~~~~~~~~~~~~~~~~~~~

All ports below are arrays over the engines, index ``e``.

=================== ===== ========= ==========================================
port                dir   bits      meaning
=================== ===== ========= ==========================================
o_qsc_req           out   1         quiesce request level
i_qsc_ack           in    1         quiesce acknowledge level
o_erst_req          out   1         engine reset request level
i_erst_done         in    1         engine reset done level
i_tap_ar*           in              ARVALID, ARREADY, ARID
i_tap_r*            in              RVALID, RREADY, RID, RLAST, RRESP
i_tap_aw*           in              AWVALID, AWREADY, AWID
i_tap_w*            in              WVALID, WREADY, WLAST, WSTRB
i_tap_b*            in              BVALID, BREADY, BID, BRESP
i_par_err           in    NUM_PAR   parity flags, one per engine, then the
                                    command processor, then the PCIe core
=================== ===== ========= ==========================================

Quiesce is four-phase. On ``o_qsc_req`` the engine starts no new burst,
finishes every started write burst to WLAST with zero strobes, takes every read
beat still due, reports every descriptor it holds as flushed, and raises
``i_qsc_ack``, which it holds while the request is high. An engine is drained
when it has acknowledged and its tap shows no outstanding burst (AR or AW taken
and the last R beat or the B response not yet taken) and no open write burst
(W beats sent without WLAST).

Engine reset is four-phase too. ``o_erst_req`` is raised only on a drained
engine. The engine returns to its reset state, raises ``i_erst_done`` and
holds it while the request is high. When the block lowers ``o_erst_req`` and
``o_qsc_req`` the engine lowers both acknowledges and runs again. When the
block lowers ``o_erst_req`` alone, the engine lowers ``i_erst_done``, keeps
``i_qsc_ack`` high and stays quiesced. A request that has fallen rises again
only after the engine has lowered the matching acknowledge.

The block assumes that the R beats of different bursts are not interleaved on
one engine's port.

Queue manager ports
~~~~~~~~~~~~~~~~~~~

These ports connect the SR-IOV queue manager ``sqs_vqm``. With
``i_hcmd_valid`` and ``i_cqe_drop_valid`` held at 0 and ``i_contain_mask`` at
0, the block behaves exactly as without them, and the outputs below only
report. Their rules are under `Queue manager port rules`_.

=================== ===== ========== =========================================
port                dir   bits       meaning
=================== ===== ========== =========================================
i_hcmd_valid        in    1          hardware queue command
o_hcmd_ready        out   1          command taken
i_hcmd_op           in    4          op code, as in ``CMD``
i_hcmd_ticket       in    HTICKET_W  ticket, returned on ``o_hdone``
i_hcmd_sqid         in    QID_W      SQ (CREATE_SQ, DELETE_SQ)
i_hcmd_cqid         in    QID_W      CQ (CREATE_CQ, DELETE_CQ, and the CQ to
                                     bind for CREATE_SQ)
o_hdone_valid       out   1          done entry of a hardware command
i_hdone_ready       in    1
o_hdone_ticket      out   HTICKET_W  ticket of the command
o_hdone_op          out   4          op of the command
o_hdone_result      out   3          result, codes as in ``DONE``
o_hdone_qid         out   QID_W      QID, as in ``DONE``
o_ctrl_state        out   4          controller state (``STATUS[11:8]``)
o_q_clear           out   1          pulse: queue clear of a controller reset
o_cq_busy           out   NUM_IOQ+1  per CQ: a completion taken on ``o_cqe``
                                     is not yet written or dropped
i_cqe_drop_valid    in    1          pulse: one completion dropped after
                                     ``o_cqe``
i_cqe_drop_cqid     in    QID_W      its CQ
i_contain_mask      in    NUM_IOQ+1  per PQ (QID): contain its CQ events
o_fevt_valid        out   1          function event
i_fevt_ready        in    1
o_fevt_qid          out   QID_W      PQ (QID) of the function event
o_evs_valid         out   1          pulse: event stream, one per log entry
o_evs_class         out   4          event class
o_evs_sev           out   2          severity taken (after promotion)
o_evs_func          out   1          function event (contained)
o_evs_src           out   5          source, as in the log entry
o_evs_qid_valid     out   1          the event names a queue
o_evs_qid           out   QID_W      that queue (SQ, or CQ for CQ post and
                                     MSI-X events), 0 when none
o_evs_tag_valid     out   1          the event names a tag
o_evs_tag           out   TAG_W      that tag, 0 when none
=================== ===== ========== =========================================

``HTICKET_W = 4`` (``sqs_pkg``). A PQ (physical queue pair) of the queue
manager is a QID of this block.

Commands in flight
------------------

Records and phases
~~~~~~~~~~~~~~~~~~

Every accepted insert takes a tag and starts a record holding SQID, CID, epoch,
generation, phase, the bound data engine, a count of descriptors in flight, an
error mark, and a stored status or abort cause. The generation of a tag
advances by one (modulo 16) at every allocation. After ``i_rst_n`` and after a
table clear every tag has generation 0 and the first allocation of a tag gives
generation 0. Tags are handed out in the order 0, 1, 2, ... until every tag has
been used once, and after that in the order they were freed.

========= ================================== ==================================
phase     meaning                            leaves on
========= ================================== ==================================
QUEUED    inserted, no descriptor yet        descriptor (ACTIVE), completion
                                             request or abort (ended)
ACTIVE    descriptors forwarded              completion request: ended if the
                                             count is 0, else RETIRING; abort:
                                             ended if the count is 0, else
                                             ABORTING
ABORTING  abort taken, count above 0         count reaches 0: abort completion
RETIRING  completion taken, count above 0    count reaches 0: completion; or an
                                             abort or flushed report: ABORTING
========= ================================== ==================================

A command ends exactly once: the block emits its completion on ``o_cqe``,
and for an abort also its release on ``o_rel``, unlinks the tag from its SQ's
list and frees it, in one operation. In silent mode it frees the tag without
emitting anything. A tag is never freed with its count above 0.

Requests and their checks
~~~~~~~~~~~~~~~~~~~~~~~~~

A request is matched against the record of its tag. A tag is live from its
insert until it ends. The table carries out the request only if every check of
its row holds, and otherwise drops it, counts it in the named counter and
changes nothing else.

============ ===================================================== ============
request      checks                                                counter
============ ===================================================== ============
descriptor   tag live, generation, SQID and epoch equal the        DESC
             record's, epoch equal the SQ's current epoch, phase
             QUEUED, ACTIVE or RETIRING, tag unbound or bound to
             this engine, count below 255, not silent
done report  tag live, generation equal, bound to this engine,     DONE
             count above 0
completion   tag live, generation, SQID, CID and epoch equal the   CPL
request      record's, epoch equal the SQ's current epoch, phase
             QUEUED or ACTIVE
abort        tag live, generation equal                            none
============ ===================================================== ============

In silent mode a descriptor that passes the other checks is still dropped and
counted in DESC_SILENT. A descriptor for an unbound tag on a second engine is
counted in DESC and raises PROTO_BIND when the tag is bound to another engine.
PROTO_BIND is raised only for a descriptor that passes every other check of
its row.

What a request does:

* Descriptor: forwarded unchanged (tag, generation, payload) on
  ``o_edesc`` of the same engine. The count rises by one, the tag is bound to
  the engine, and QUEUED becomes ACTIVE.
* Done report: the count falls by one, ``err`` sets the error mark, and the
  report is forwarded on ``o_done`` of the same engine (not in silent mode). A
  report with ``flushed = 1`` on a tag that is not ABORTING aborts it with
  cause ENG_RESET, replacing a stored status, and sends no cancel (the engine
  that flushed is already emptying its queue). If the count reaches 0, an
  ABORTING tag ends with its abort completion and a RETIRING tag with its
  completion.
* Completion request: with count 0 the tag ends with a normal completion,
  otherwise it becomes RETIRING and stores the status.
* Abort (cause C): a QUEUED tag, or an ACTIVE tag with count 0, ends with an
  abort completion. An ACTIVE or RETIRING tag with count above 0 becomes
  ABORTING with cause C, and a cancel (tag, generation) goes to its engine. An
  abort of an ABORTING tag changes nothing.

A normal completion carries the requested status, or ``CAUSE_STATUS[DATA_ERR]``
if the error mark is set. An abort completion carries ``CAUSE_STATUS[C]`` and
is followed by a release with cause C. Every completion carries the SQID and
CID of the record and the CQID bound to the SQ when the completion enters the
output register (a cause-to-status table write does not change a completion
already there).

Abort causes:

===== ============ =========================================================
code  cause        raised by
===== ============ =========================================================
0     SQ_DELETED   delete of the SQ
1     ABORT_REQ    firmware ABORT command
2     DATA_ERR     command-level error event
3     ENG_RESET    flushed done report outside an abort
4     QUEUE_FAULT  queue-level error event
===== ============ =========================================================

Order and throughput
~~~~~~~~~~~~~~~~~~~~

The table has two lanes in a two-stage pipeline. The insert lane takes one
insert per cycle. The main lane takes one other operation per cycle, chosen
round robin among the descriptor ports, the done ports and the completion
port, alternating with walk steps while both wait, so that a walk wins at
least every second cycle that no abort takes. A walk step that is dropped
because its tag is unlinked in the same cycle is no win, so the walk keeps its
turn, also among several walks. An abort from event handling
wins over every other source, so that aborts raised by done reports can never
pile up behind them. From the second cycle of silent mode an abort needs no
room in any output buffer. A done or descriptor port held for a pending abort
(see `Severity and actions`_) is not served. Operations on one tag take effect in the
order the main lane takes them, and each sees the result of the one before,
also on consecutive cycles. Insert and unlink sustain one each per cycle
together. A main-lane operation is taken only when every output it may write
(the engine's descriptor or done buffer, the cancel buffer, the completion and
release buffers) has room, so an operation never stalls after it is taken. A
descriptor port whose engine is held for an engine reset is not served.

Completions leave in the order they are emitted. Normal and abort completions
are merged round robin, so completions of different tags may be reordered
relative to their requests. Done reports leave each engine's port in order.

Walks
~~~~~

A walk visits the tags of one SQ's list from its head, one per main-lane
operation. A delete walk aborts every tag it visits with its cause (tags
already ABORTING are passed over) and ends at the tail of the list. A find
walk compares each tag's CID with the one sought, aborts the first live match
that is not already ABORTING with cause ABORT_REQ and stops (found), or ends at
the tail (not found). A tag that ends while a walk is about to visit it is
skipped, and the walk goes on to its successor, so a walk never visits a tag
twice or a tag of another queue, and never misses a tag that was in the list
when the walk began and is still in it. Tags inserted behind the walk may or
may not be visited.

Silent mode
~~~~~~~~~~~

Silent mode starts with a controller reset, a shutdown that aborts commands, or
a controller-fatal event, and ends when the table is cleared. In silent mode
the table emits no completion and no release, flushes its completion and
release buffers, drops descriptors and does not forward done reports. Done
reports still lower the counts. A tag whose count is or reaches 0 and that is
ended by a completion request, an abort or a done report is freed without
output. An abort of a tag with bursts in flight makes it ABORTING but sends no
cancel, because every engine is being quiesced and flushes its descriptors
anyway. Inserts are taken whether or not a tag is free and are refused.

Queues
------

Contexts and epochs
~~~~~~~~~~~~~~~~~~~

Each SQ and CQ (QID 0 to NUM_IOQ) has a state (idle, active, draining,
deleted) and a 4-bit epoch. Each SQ holds its bound CQID. After ``i_rst_n``
every queue is idle with epoch 0.

* CREATE_CQ makes an idle or deleted CQ active.
* CREATE_SQ needs an active CQ and an idle or deleted SQ. It binds the SQ to
  the CQ, makes it active, clears its fence status and sends ENABLE with the
  SQ's epoch on the queue-control stream.
* DELETE_SQ makes an active SQ draining and sends FENCE. At the fence
  acknowledge the SQ's epoch advances by one and the SQ counts as fenced.
  The SQ becomes deleted when its teardown ends.
* DELETE_CQ makes an active CQ deleted and advances its epoch.
* A controller reset advances every SQ and CQ epoch by one and makes every
  queue idle.
* CC.EN rising makes SQ 0 and CQ 0 active, binds SQ 0 to CQ 0 and sends
  ENABLE for QID 0 with its current epoch.

A request that carries an epoch from before the queue's last fence
acknowledge or controller reset is stale. An epoch wraps after 16 advances, so
a stale request must be consumed before its queue has been deleted or reset 16
more times. A generation likewise wraps after 16 allocations of one tag, so a
stale request for a tag must be consumed before the tag is allocated 16 more
times.

Firmware commands
~~~~~~~~~~~~~~~~~

Firmware pushes commands through ``CMD`` and reads their results from
``DONE``. Each command carries an 8-bit ticket and ends with exactly one done
entry (ticket, op, result, QID). Commands start in FIFO order. Commands of
the hardware command port (see `Hardware command port`_) are merged with the
FIFO head and run by the same rules; their done entries go to ``o_hdone``. A command leaves
the command FIFO only when the done FIFO has room for its entry. Creates and
CQ deletes end within a few cycles. DELETE_SQ, ABORT and queue faults take one
of four teardown slots and run at the same time as later commands. While all
four slots are busy, a command that needs one waits at the head of the FIFO,
and so do the commands behind it. A DELETE_SQ or ABORT needs a slot when its
SQ is active as it reaches the head of the FIFO. A delete or abort that has
left the FIFO keeps its slot from then on, so a queue fault cannot take it.

============ ============================================== ===================
op           outcome                                        result
============ ============================================== ===================
CREATE_CQ    CQ idle or deleted: made active                OK
             otherwise, or QID 0, or QID above NUM_IOQ      INVALID
CREATE_SQ    SQ idle or deleted and its CQ active           OK
             SQ active or draining (also mid-teardown)      REFUSED
             CQ not active, SQID or CQID 0, or either       INVALID
             above NUM_IOQ
DELETE_SQ    SQ active: teardown, then deleted              OK
             SQ deleted or idle                             OK, at once
             SQ draining (another delete running)           REFUSED
             QID 0 or above NUM_IOQ                         INVALID
DELETE_CQ    no bound SQ active or draining and every       OK
             completion to it written (count 0)
             a bound SQ active or draining                  REFUSED
             QID 0 or above NUM_IOQ, or CQ not active       INVALID
ABORT        live command with that SQID and CID found      OK
             SQ not active, or no such command              NOT_FOUND
RESET_ENGINE data engine quiesced, reset and restarted      OK
             engine argument 2*NUM_DMA or above             INVALID
any          pushed before a controller reset ends, and     FLUSHED
             not reported when it starts
============ ============================================== ===================

A DELETE_CQ that finds its bound SQs idle or deleted waits for the CQ's
completion count to reach 0 before it reports done. The admin queue is never
deleted by a firmware command.

Where several outcomes apply, the checks are made in this order: a QID out of
range (or 0) gives INVALID, then a queue in the wrong state gives REFUSED,
then a CQ that is not active gives INVALID. The op codes NOP, QUEUE_FAULT and
8 to 15 pushed by firmware end INVALID. The QID of a done entry is the CQID for
CREATE_CQ and DELETE_CQ, the SQID for CREATE_SQ, DELETE_SQ and ABORT, and 0
otherwise.

A controller reset ends FLUSHED every command pushed before the sequence ends,
that is up to the edge at which STATUS leaves RESETTING (the edge of step 5).
This includes a command pushed while the sequence runs and a command that
waits in the command FIFO for room in the done FIFO until after the sequence.
A done entry already offered to the done FIFO when a controller reset starts
keeps its result. A RESET_ENGINE taken during a fatal state or an abrupt
shutdown waits until a controller reset flushes it.

Teardown of an SQ
~~~~~~~~~~~~~~~~~

A delete slot makes the SQ draining, sends the fence and starts a delete walk
(cause SQ_DELETED) at once, so tags that are QUEUED or at count 0 are freed
even while the fetch engine waits for a free tag. After the fence acknowledge,
once every insert taken up to it is in the SQ's list, it runs a second delete
walk, which takes the commands inserted in the meantime. Tags with bursts in
flight become ABORTING and get a cancel, and each leaves the list when its
count reaches 0. The slot then waits until the list is empty and every
completion of the SQ has been taken by the CQ post engine, makes the SQ
deleted and writes the done entry. Firmware must post the host's Delete
completion only after it has read that entry.

A queue fault (from event handling) runs the same teardown with cause
QUEUE_FAULT, leaves the SQ deleted and writes an unsolicited done entry with
op QUEUE_FAULT, ticket 0, result OK and the QID, or result FLUSHED if a
controller reset cut the teardown short. A queue fault on an SQ that is not
active is dropped without a done entry.

An ABORT slot runs a find walk on the SQ's list.

RESET_ENGINE quiesces one data engine while the others run. Its descriptor
port is not served from the quiesce request until the engine is back. Every
descriptor it reports flushed aborts its tag with cause ENG_RESET (unless the
tag is already ABORTING). Once the engine has drained it is reset, both
requests fall, and the command ends OK when the engine has lowered both
acknowledges.

A RESET_ENGINE ends FLUSHED if a controller reset sequence runs at any time
between its push and the offer of its done entry, and otherwise OK (INVALID
for an engine argument of 2*NUM_DMA or above). A normal shutdown does not act
on it, also when the command is taken in the cycle the shutdown starts. An
abrupt shutdown or a controller-fatal event holds it in its phase until that
controller reset comes (see `Controller reset`_).

Each of the three waits of a single-engine reset is bounded by its own count
of ``QSC_TIMEOUT`` cycles, started when the wait starts.

======= ============================== =========================================
wait    starts                         ends when
======= ============================== =========================================
drain   the command is taken           the engine has drained and has
                                       ``i_erst_done`` low
reset   the reset request rises        the engine raises ``i_erst_done``
release both requests fall             the engine has lowered ``i_qsc_ack`` and
                                       ``i_erst_done``
======= ============================== =========================================

A wait that has not ended within ``QSC_TIMEOUT`` cycles raises one QSC_TIMEOUT
event naming the engine, as a stage of the controller sequence does, and the
event is controller-fatal. The single-engine reset then stays in its phase with
its requests held, so an engine whose reset done is missing is held in reset
and no engine is reset without its quiesce acknowledge. The command ends
FLUSHED at the controller reset that the host issues after the fatal event.

Controller
----------

States
~~~~~~

==== =========== ===========================================================
code state       meaning
==== =========== ===========================================================
0    DISABLED    CC.EN is 0, CSTS.RDY is 0
1    ENABLING    CC.EN has risen, the admin queue is being loaded
2    READY       CC.EN is 1, CSTS.RDY is 1, commands run
3    SHN_WAIT    shutdown in progress, CSTS.SHST = 1
4    SHN_DONE    shutdown complete, CSTS.SHST = 2
5    RESETTING   controller reset sequence running
6    FATAL       controller-fatal event seen, CSTS.CFS = 1
==== =========== ===========================================================

Enable
~~~~~~

When a CC write sets EN in DISABLED, the block captures AQA, ASQ and ACQ on
``o_adm_*``, makes queue 0 active and sends ENABLE for QID 0, lowers
``o_gfence``, and sets CSTS.RDY within 8 cycles of the write when
``i_qctl_ready`` is high. A CC write that sets EN while a reset sequence runs
takes effect when the sequence ends.

A controller-fatal event wins over an enable that has not yet set CSTS.RDY.
The enable starts in cycle E, the cycle after the CC write (or the first cycle
after the reset sequence it waited for). It lowers ``o_gfence`` and loads the
admin queue in E+1 and sets CSTS.RDY in E+2. If CSTS.CFS rises in
E+2 or earlier, CSTS.RDY is not set and the state becomes FATAL, which only a
controller reset leaves. If CSTS.CFS is already high in E+1, the enable has no
effect at all: ``o_adm_*`` keep their values, queue 0 is not made active, no
ENABLE is sent and ``o_gfence`` stays high. If it rises in E+2, the admin
queue has been loaded and ENABLE for QID 0 is sent as usual, and
``o_gfence`` is low in E+1 alone. CC.EN stays 1 in both cases.

Controller reset
~~~~~~~~~~~~~~~~

CC.EN falling (a CC write with EN 0 while EN was 1), an NSSR write of
0x4E564D65 and an FLR request all start the same sequence, from any state:

1. ``o_gfence`` rises, silent mode starts, every firmware command taken or
   pending ends FLUSHED, every teardown slot is ended, and every queue epoch
   advances with every queue made idle.
2. Every quiesce request rises at once.
3. Engine resets follow strictly in the order fetch, read engines, write
   engines, CQ post, MSI-X. A stage is reset once every engine in it has
   drained and the previous stage has raised its reset done, or as described
   under `Sequence timeouts`_. The engines of one stage are reset together.
4. After the MSI-X reset is done, every quiesce and reset request falls and
   the table is cleared. The clear frees every tag, restarts the generations
   at 0 and empties the forwarded descriptor, done report and cancel outputs,
   so nothing from before the reset can match a new command. A main-lane
   request taken in the cycle of the clear is dropped as one for a free tag.
5. CSTS.RDY, CSTS.CFS and CSTS.SHST clear, the state becomes DISABLED and
   silent mode ends.

For NSSR, CC is cleared to 0 when the write is taken and CSTS.NSSRO is set at
step 5, so a CC write that sets EN during the sequence enables the controller
after it. For FLR, CC,
AQA, ASQ and ACQ are cleared to 0 at step 5 and ``o_flr_ack`` rises. While the
acknowledge is high the block stays disabled and takes no host register write.
When ``i_flr_req`` falls, ``o_flr_ack`` falls and host writes are taken again.

A single-engine reset (RESET_ENGINE) never breaks this order. The sequence
starts in the cycle the CC or NSSR write is taken, or for FLR in the cycle the
request leaves the synchronizer, the second cycle after the first one with
``i_flr_req`` high. In every phase of a single reset (taken in that same cycle, draining, in
reset, or releasing) the sequence takes over from it at step 1:

* the single reset is abandoned and its command ends FLUSHED;
* its engine's ``o_erst_req``, if high, falls in the cycle after the sequence
  starts, while its ``o_qsc_req`` stays high;
* the engine is reset again in the turn of its stage, and its reset request
  rises only after the engine has lowered ``i_erst_done`` from the abandoned
  reset, so a done left high from that reset never counts for the stage.

A single reset taken in the cycle the sequence starts raises its engine's
``o_qsc_req`` in the next cycle, ahead of the other quiesce requests. One that
was releasing has already lowered both requests, and its engine's
``o_qsc_req`` rises with the others, or later once the engine has lowered
``i_qsc_ack``.

An abrupt shutdown or a controller-fatal event raises every quiesce request
but resets no engine. A single-engine reset running then stays in its phase,
with its requests held, until a controller reset takes over from it as above.
When the clock edge that takes the CC write with SHN = 10 is also the first
edge at which a releasing engine shows both acknowledges low, either outcome
is allowed, so the command can end OK or stay in its phase and end FLUSHED.
A normal shutdown leaves a single-engine reset to run to its end.

Sequence timeouts
~~~~~~~~~~~~~~~~~

Each stage of step 3 waits twice, and each wait is bounded by its own count of
``QSC_TIMEOUT`` cycles, started when the wait starts.

====== ======================================= ================================
wait   starts                                  ends when
====== ======================================= ================================
drain  the sequence starts (fetch stage), or   every engine of the stage has
       the reset wait of the previous stage    drained and has ``i_erst_done``
       ends                                    low
reset  the reset requests of the stage rise    every engine whose reset request
                                               rose has raised ``i_erst_done``
====== ======================================= ================================

An engine that still holds ``i_qsc_ack`` high from an earlier quiesce gets no
quiesce request, so it cannot drain. One that still holds ``i_erst_done`` high
from an earlier reset holds the drain wait as well.

A wait that has not ended within ``QSC_TIMEOUT`` cycles raises one QSC_TIMEOUT
event, naming the lowest-numbered engine of the stage that the wait still
waits on. The event is always controller-fatal. The sequence then goes on as
if the stage had reported:

* After a drain timeout the stage is reset once the taps of all its engines
  show no outstanding and no open burst, so that no AXI transaction is cut.
  The reset request rises for every engine of the stage whose quiesce request
  is high and whose ``i_erst_done`` is low, with or without its quiesce
  acknowledge. Every other engine of the stage gets no reset request in this
  sequence and is not waited for. One that held ``i_qsc_ack`` high gets its
  quiesce request once it lowers the acknowledge, as in any quiesce.
* After a reset timeout the stage counts as reset and the next stage becomes
  eligible. The reset requests of the stage stay high, so an engine whose
  done is missing is held in reset.

The requests of an engine passed over in this way fall at step 4 with all the
others. The stages keep their order, because a stage is reset only after the
reset wait of the previous stage has ended. Step 4 follows only once the
event has reached the controller, so CSTS.CFS is set before it clears at step
5. CSTS.RDY stays set until step 5.

Shutdown
~~~~~~~~

A CC write with SHN = 01 (normal) in READY sets SHST to 01 and raises
``o_gfence``. Once ``i_gfence_ack`` is high, the block waits until the table
is empty with no insert still being entered, every completion has been taken
on ``o_cqe`` and every CQ's completion count is 0, all in one cycle,
then sets SHST to 10 (SHN_DONE). No count of cycles is added, because the
condition cannot fall again once it holds: the fence acknowledge stops inserts,
and a table with no live tag emits no completion. ``SHN_TIMEOUT`` bounds the
whole normal shutdown. Its count starts in the cycle in which the CC write is
taken and runs through the wait for ``i_gfence_ack`` and the wait for the empty
table. If SHST is not yet 10 when it expires, the rest is handled as an abrupt
shutdown.

A CC write with SHN = 10 (abrupt) in READY or SHN_WAIT sets SHST to 01,
raises ``o_gfence``, starts silent mode and raises every quiesce request. Once
every engine has drained, SHST becomes 10 (SHN_DONE).

Shutdown leaves CSTS.RDY set. A controller-fatal event during a shutdown ends
it at once with SHST = 10 and CFS = 1. Only a controller reset leaves SHN_DONE.
SHN = 11 is ignored.

Controller-fatal events
~~~~~~~~~~~~~~~~~~~~~~~

A controller-fatal event sets CSTS.CFS and raises ``o_gfence`` within 8 cycles
of the tap handshake that carried the error (or of the cycle the event's
source flagged it), starts silent mode and raises every quiesce request. The
state becomes FATAL, CSTS.RDY stays set and only a controller reset leaves it.
A controller-fatal event raised while a reset sequence runs (a quiesce
timeout, for example) is logged and sets IRQ_STATUS.FATAL and CSTS.CFS, but
the sequence goes on and clears CSTS.CFS at its end. A fatal event in DISABLED or
SHN_DONE also moves the state to FATAL.

Events and the log
------------------

Event classes
~~~~~~~~~~~~~

===== ============= ======================================= ==================
class name          raised when                             attributed to
===== ============= ======================================= ==================
0     SLVERR        last beat of an R burst or a B with     engine and AXI ID
                    SLVERR (and no DECERR) on a tap
1     DECERR        the same with DECERR                    engine and AXI ID
2     PARITY        a parity flag is high (one event per    source
                    rising edge)
3     ENG_WDG       an engine with work outstanding shows   engine
                    no tap handshake for ENG_WDG cycles
4     Q_WDG         an SQ with live, non-exempt tags has    SQ
                    had no completion for Q_WDG cycles
5     PROTO_INSERT  insert refused after a fence            SQ
                    acknowledge
6     PROTO_DONE    done report for a tag with bursts on    tag, generation
                    the engine's tap
7     PROTO_BIND    descriptor for a tag bound to another   tag, generation
                    engine
8     QSC_TIMEOUT   quiesce or engine reset timeout         engine
9     LOST_ACTION   an abort found its source's pending     none
                    register full
10    DONE_ERR      done report taken with ``err = 1``      tag, generation
===== ============= ======================================= ==================

The AXI ID names the tag on a data engine (without a generation), the SQ on
the fetch engine and the CQ on the CQ post engine. A fetch tap event with an
SQID above NUM_IOQ has no SQ. An R burst raises at most one
event, at its RLAST beat, if any of its beats had an error response.

Severity and actions
~~~~~~~~~~~~~~~~~~~~

``SEVERITY`` gives each class a severity: log only (0), command (1), queue (2)
or controller-fatal (3). QSC_TIMEOUT and LOST_ACTION are always fatal. The
severity is then promoted:

* a command event without a tag and generation becomes a queue event (tap
  errors on data engines are command events of the done report instead: their
  tap event is logged only, and the abort comes from DONE_ERR);
* a queue event without an SQ becomes controller-fatal; this includes events
  attributed to a CQ, to MSI-X, to a data engine's tag, and to no source;
* a queue event on QID 0 becomes controller-fatal.

Actions: log only writes the log entry. A command event aborts its tag and
generation with cause DATA_ERR through the main lane. A queue event sets the
SQ's pending bit, which a free teardown slot takes (QUEUE_FAULT teardown). A
controller-fatal event acts as described under `Controller-fatal events`_.
Actions never wait behind the log. DONE_ERR is raised for every done report
taken with ``err = 1``, also one that the table drops, because the abort it
makes is itself checked against the record.

Command events come from three kinds of source, and each source holds one
pending abort: the done reports of each data engine (DONE_ERR), the done-busy
check (PROTO_DONE, one source for all engines) and the descriptor check
(PROTO_BIND, one source for all descriptor ports). An event reaches its
pending register in a fixed cycle after the request that raised it was taken
(cycle T below). The table takes one pending abort per cycle, round robin
among the sources and ahead of all other work, when every cancel output and
the release and completion outputs have room for whatever the abort may write.
From the second cycle of silent mode it needs no room. An abort leaves its
pending register in the cycle the table takes it, at the earliest in the cycle
after it reached it.

While a source's abort is on its way or pending, the ports that feed the
source are held not ready:

============== =================================== ======= ========= ==========
source         raises an abort (taken in cycle T)  reaches ports     held from
               when SEVERITY gives the class       pending held
               command (1)
============== =================================== ======= ========= ==========
done reports   a report on port d with             T+1     done d    T+1
of engine d    ``err = 1`` (DONE_ERR)
done-busy      a report on any port that finds     T+4     every     T+2
check          bursts of its tag on its engine's           done port
               tap (PROTO_DONE)
descriptor     a descriptor for a tag bound to     T+3     every     T+2
check          another engine (PROTO_BIND)                 desc port
============== =================================== ======= ========= ==========

A held port has its ready low from the cycle given in the table up to and
including the cycle in which the abort leaves its pending register (for an
abort that merges or is dropped, the cycle it reaches the register), so its
ready is high again at the earliest in T+3 for a done report, T+6 for the
done-busy check and T+5 for the descriptor check. The abort leaves that
early when the cancel, release and completion outputs are idle (valid low) in
the 2*NUM_DMA+5 cycles before T and from T on, and no other abort reaches a
pending register in that time. However long the outputs are busy, the hold
ends at the latest once all of them have been idle for 2*NUM_DMA+5 cycles in
a row after T. A port that is not held takes one request per cycle as usual.

An event for the tag and generation already pending merges with it. An event
for another tag or generation that finds its source's abort pending is
dropped, the pending abort is kept, and the dropped action raises LOST_ACTION
in the cycle the event reaches its pending register. Because of the holds
this happens in two cases only, both fixed by the ports:

* A done report taken in the cycle right after a report that raised a
  PROTO_DONE abort, when it raises a PROTO_DONE abort for another tag or
  generation (on any engine). LOST_ACTION is raised in the fourth cycle after
  the second report.
* A descriptor taken in the cycle right after a descriptor that raised a
  PROTO_BIND abort, when it raises a PROTO_BIND abort for another tag or
  generation. LOST_ACTION is raised in the third cycle after the second
  descriptor.

The abort of a done report with ``err = 1`` is never lost, and neither is the
first of two consecutive PROTO_DONE or PROTO_BIND aborts. LOST_ACTION is
controller-fatal and sets CSTS.CFS within 8 cycles of the cycle it is raised.

Watchdogs are off while their timeout register is 0. The queue watchdog
sweeps the SQs one per cycle. Its count for an SQ runs only while the SQ has
live tags that are not exempt, and restarts at every completion of the SQ and
whenever it has none. Tags inserted with ``i_ins_aer`` set are not
counted as live by it. A watchdog fires once per stall: ENG_WDG again only
after a tap handshake of the engine, Q_WDG again only after a completion of
the SQ.

Log
~~~

Every event, whatever its severity, is written to a 64-entry log of 64-bit
entries, one entry per cycle, from small per-source queues (two entries each). An event that
finds its queue full is counted in ``LOST_CNT`` and not logged. Its action is
taken all the same, so a burst of events (the tap errors of a failing engine,
for example) can cost log entries, but a full log queue never raises
LOST_ACTION or any other event. The log wraps
and ``LOG_WPTR`` counts the entries written.

======== ====================================================================
bits     field
======== ====================================================================
31:0     timestamp, cycles since ``i_rst_n`` rose (wraps)
35:32    class
37:36    severity after promotion
42:38    source: engine index, NUM_ENG for the command processor,
         NUM_ENG+1 for the PCIe core, 31 for none
43       ID kind: 0 tag, 1 QID
55:44    tag or QID
63:56    0
======== ====================================================================

The timestamp is the value of a counter that is 0 in the cycle that ends with
the first edge that samples ``i_rst_n`` high, taken in the cycle the event's
source flagged it (the tap handshake, the first cycle of a parity flag, the
last cycle of a watchdog period). For the checks of a request taken in cycle
T, DONE_ERR is stamped T, PROTO_INSERT T+1, PROTO_BIND T+2 and PROTO_DONE
T+3. Done-busy hits of several ports in one cycle are stamped one per cycle,
the last at the latest in T+2+2*NUM_DMA. Events without a tag or QID (parity, ENG_WDG, QSC_TIMEOUT,
LOST_ACTION, MSI-X taps) log ID kind 0 and ID 0. The source of PROTO_INSERT is
0 (fetch), of Q_WDG and LOST_ACTION 31, and of DONE_ERR, PROTO_DONE and
PROTO_BIND the engine index of the data engine whose port carried the request. A tap event on a data engine that
the severity table classes as command is logged with severity 0, because its
action comes from the DONE_ERR event of the done report.

The queue watchdog sweeps one SQ per cycle, so it fires between Q_WDG and
``Q_WDG + 2*(NUM_IOQ+1) + 4`` cycles after an SQ's last completion.

Registers
---------

APB addresses are byte offsets. Every register is 32 bits. Unlisted addresses
return PSLVERR and read 0. Reserved bits read 0. Writes to read-only registers
are ignored without an error, and CMD reads 0. Each IRQ_STATUS bit is set in
the cycle after its cause, and a cause in the same cycle as a clear wins.

====== ================ ==== =========== =====================================
offset name             type reset       fields
====== ================ ==== =========== =====================================
0x000  ID               RO   0x53514552  block identifier
0x004  CFG              RO   sizes       NUM_TAGS [15:0], NUM_IOQ [23:16],
                                         NUM_DMA [31:24]
0x008  STATUS           RO   0           CSTS.RDY [0], CSTS.CFS [1],
                                         CSTS.SHST [3:2], CSTS.NSSRO [4],
                                         controller state [11:8], fatal [12]
0x010  CMD_ARG0         RW   0           SQID [7:0], CQID [15:8],
                                         data engine index d [19:16]
0x014  CMD_ARG1         RW   0           CID [15:0]
0x018  CMD              WO   0           op [3:0], ticket [15:8]; a write
                                         pushes op, ticket, CMD_ARG0 and
                                         CMD_ARG1 into the command FIFO
0x01C  FIFO_STATUS      RO   0           command FIFO count [3:0], done FIFO
                                         count [11:8]
0x020  DONE             RO   0           a read pops the done FIFO: valid
                                         [31], ticket [7:0], op [11:8],
                                         result [14:12], QID [23:16]; a read
                                         of an empty FIFO returns 0
0x030  IRQ_STATUS       W1C  0           DONE [0], EVENT [1], FATAL [2],
                                         LOST [3]
0x034  IRQ_ENABLE       RW   0           same bits
0x040  CAUSE_STATUS0-7  RW   0           16-bit status [15:0] for abort cause
       (0x040 to 0x05C)                  0 to 7, one register each
0x060  SEVERITY         RW   0x001F02F5  class k at [2k+1:2k]; classes 8
                                         and 9 read 3 and ignore writes;
                                         classes 11 to 15 are stored and
                                         have no effect
0x080  SHN_TIMEOUT      RW   0x00010000  cycles
0x084  QSC_TIMEOUT      RW   0x00004000  cycles
0x088  ENG_WDG          RW   0           cycles, 0 off
0x08C  Q_WDG            RW   0           cycles, 0 off
0x100  DROP_CNT0-7      RO   0           stale and refused requests per kind
       (0x100 to 0x11C)
0x120  ABORT_CNT        RO   0           abort completions taken on ``o_cqe``
0x124  EVENT_CNT        RO   0           events raised
0x128  LOST_CNT         RO   0           log entries lost
0x140  LOG_WPTR         RO   0           entries written [6:0], modulo 128;
                                         the next entry goes to index [5:0]
0x400  LOG              RO   0           entry i low word at 0x400 + 8i,
       (0x400 to 0x5FC)                  high word at 0x404 + 8i
====== ================ ==== =========== =====================================

The default severities are SLVERR, DECERR and DONE_ERR command, PARITY and
ENG_WDG fatal, Q_WDG queue, the protocol classes log only. Counters wrap.
IRQ_STATUS.DONE is set when a done entry is written, EVENT when an event is
logged, FATAL for every controller-fatal event and LOST when a log entry is
lost. FATAL is set also while CSTS.CFS is already set, in the third cycle
after the cycle in which the event's source flagged it (the cycle of its log
timestamp). Outside a reset sequence, the event that sets CSTS.CFS sets FATAL
in the same cycle. A write to CMD with the command FIFO full returns PSLVERR
and pushes nothing. The SQID and CQID arguments and the QID of a done entry
are 8 bits wide whatever NUM_IOQ is, and a QID above NUM_IOQ makes a create or
delete INVALID and an ABORT NOT_FOUND.

Drop counter kinds:

===== ============ =============================================================
index kind         counted
===== ============ =============================================================
0     INS_REFUSED  refused inserts
1     DESC         dropped descriptors
2     DONE         dropped done reports
3     CPL          dropped completion requests
4     DESC_SILENT  descriptors dropped in silent mode
5     FENCE_ACK    fence acknowledges with no fence outstanding
===== ============ =============================================================

Queue manager port rules
------------------------

Hardware command port
~~~~~~~~~~~~~~~~~~~~~

``i_hcmd`` carries queue commands of ``sqs_vqm`` with a 4-bit ticket. It is a
valid/ready stream: once ``i_hcmd_valid`` is raised, it and the payload hold
until ``o_hcmd_ready`` takes the command. The ops are those of ``CMD``:
CREATE_SQ (1, with the CQ to bind in ``i_hcmd_cqid``), CREATE_CQ (2),
DELETE_SQ (3) and DELETE_CQ (4). Any other op is taken and ends INVALID
without any other effect. An ABORT ends INVALID without a walk; while its SQ
is active it is taken only once a teardown slot is free.

A hardware command is merged with the firmware command FIFO ahead of the
teardown sequencer and then runs exactly as the same command pushed through
``CMD``, with the same checks, results, slots and timing: the command table
under `Firmware commands`_ holds for it, QID 0 and QIDs above NUM_IOQ give
INVALID, a DELETE_SQ of an active SQ takes one of the four teardown slots and
waits at the port, without being taken, while all four are busy, and every
command taken or pending when a controller reset starts ends FLUSHED. A
hardware command taken while a controller reset sequence runs ends FLUSHED
at once, as a firmware command does.

Merge: at most one command, from one source, is taken per cycle. When both
the firmware FIFO head and ``i_hcmd`` could be taken in a cycle, the source
that was not taken last is taken (round robin); after ``i_rst_n`` the firmware
FIFO goes first. A source that cannot be taken (a DELETE_SQ of an active SQ
with every slot busy, no room for its done entry) does not hold up the other.
Queue faults and commands take turns. The turn passes to the other side only
when the side holding it is taken, a queue fault when its teardown starts or
it is dropped, and the commands when either source is taken. After
``i_rst_n`` the commands hold the turn. While the side holding the turn
cannot go, because it waits for a slot, for room for its done entry or for the
command before it, or has nothing to take, the other side goes instead and
the turn stays where it is. A side that holds the turn and waits for nothing
but a slot gets the next slot that frees, so a queue fault and a command that
both wait for a slot get the freed slots alternately. Commands start in the order
they are taken, whatever their source, and each sees the queue state left by
the one before it.

Every hardware command ends with exactly one entry on ``o_hdone`` (ticket, op,
result, QID as for ``DONE``) and never with an entry in the firmware done FIFO;
it sets no ``IRQ_STATUS`` bit. Firmware commands and queue faults never end on
``o_hdone``. ``o_hdone`` is a valid/ready stream whose entries leave in the
order the commands end. The block holds at most 8 hardware commands that have
not ended on ``o_hdone`` (taken and not yet answered, or answered and waiting
for ``i_hdone_ready``); ``o_hcmd_ready`` stays low while it holds 8, so a done
entry always has room and a slow ``i_hdone_ready`` never holds up a firmware
command, a slot or a controller reset. ``o_hcmd_ready`` and ``o_hdone_valid``
are low while ``i_rst_n`` is low and in the cycle after.

Controller view
~~~~~~~~~~~~~~~

``o_ctrl_state`` is the controller state of `States`_, the value of
``STATUS[11:8]`` in the same cycle. ``o_q_clear`` is high for one cycle at
step 1 of every controller reset sequence (CC.EN falling, NSSR, FLR), in the
cycle after the sequence starts; from the next cycle every queue is idle with
its epoch advanced. It does not pulse for ``i_rst_n``.

``o_cq_busy[q]`` is high from the cycle a completion for CQ q is taken on
``o_cqe`` until the CQ's count of unwritten completions is 0 again. The count
rises by one for every completion taken on ``o_cqe`` for q, and falls by one
for every B response on the CQ post tap with ID q and for every completion
drop reported for q; it never falls below 0 and a controller reset sets it to
0 at ``o_q_clear``. Completions taken, B responses and drops in the cycle of
``o_q_clear`` are cleared with the count, and ``o_cq_busy`` is low from the
second cycle after ``o_q_clear``. The bit falls at the latest in the second
cycle after the B response or drop that brings the count to 0. This is the
count that DELETE_CQ and a normal shutdown wait on.

Completion drops
~~~~~~~~~~~~~~~~

``sqs_vqm`` sits between ``o_cqe`` and the CQ post engine and may drop a
completion that it has taken from ``o_cqe`` instead of passing it on. It then
raises ``i_cqe_drop_valid`` for one cycle with the completion's CQID (the
``o_cqe_cqid`` it was taken with). The port has no ready and every drop is
counted. A drop stands for a completion that the CQ post engine will never
write, so it gets no B response either. Rule: a drop for CQ q may be reported
only for a completion of q taken on ``o_cqe`` in an earlier cycle, so that for
every CQ the B responses plus the drops never exceed the completions taken
(asserted). A drop for a CQ whose count is already 0, because a controller
reset cleared it after the completion was taken, changes nothing. A drop with a
CQID above NUM_IOQ is ignored (and breaks the rule). The drop has no other
effect: the completion has already ended its command.

Containment
~~~~~~~~~~~

``i_contain_mask`` holds one bit per PQ (QID). ``sqs_vqm`` sets the bits of the
PQs that belong to VFs. Bit 0 is ignored: the admin queue pair of the PF is
never contained.

An SLVERR or DECERR event on the CQ post tap (AXI ID: the CQID) or on the
MSI-X tap (AXI ID: the QID of the CQ it signals) is contained when all of
these hold:

* its AXI ID is a QID from 1 to NUM_IOQ whose bit in ``i_contain_mask`` was
  set in the cycle of the tap handshake that raised the event (the B
  response, or the RLAST beat of an R burst);
* ``SEVERITY`` gives its class command (1) or queue (2), so that it would
  become controller-fatal only because it names a CQ and no SQ.

A contained event takes severity queue (2) and is a function event: it is not
controller-fatal, sets no ``IRQ_STATUS.FATAL``, starts no teardown and aborts
no command. It is logged as every event, with severity 2, its engine as source,
ID kind 1 and the QID; it counts in ``EVENT_CNT``. Its QID becomes pending on
the function-event port. An event of a class whose severity is log only (0)
or controller-fatal (3), an event whose QID is not masked, and every other
event are handled as released; in particular MSI-X tap events that are not
contained log ID kind 0 and ID 0 as before.

``o_fevt`` offers each pending QID once, lowest QID first, as a valid/ready
stream; the QID's pending bit clears when it is taken. A function event
counts from the cycle after the tap handshake that raised it: it merges with
its QID pending, offered or taken in that cycle, and a queue clear or table
clear in that cycle clears it. Function events are never lost: they do not
depend on room in the log. The pending bits and the offer are cleared at the
queue clear (``o_q_clear``) and at the table clear of every controller reset,
and ``o_fevt_valid`` may fall there without a transfer. ``sqs_vqm`` then sets the VF's CSTS.CFS and runs its
teardown.

Event stream
~~~~~~~~~~~~

For every entry written to the log, ``o_evs_valid`` is high for one cycle, the
cycle the entry is written (``LOG_WPTR`` counts it from the next cycle), with
the entry's class, severity after promotion (2 for a contained event), and
source, and ``o_evs_func`` set for a contained event. The stream has no ready
and sees exactly what the log sees: an event lost from its log queue
(``LOST_CNT``) is not on the stream either, so a function event is delivered
reliably by ``o_fevt``, not by the stream.

``o_evs_qid_valid`` is set when the entry has ID kind 1 and an ID from 0 to
NUM_IOQ; ``o_evs_qid`` is then that QID: the SQ for fetch taps, Q_WDG and
PROTO_INSERT, the CQ for CQ post taps and contained MSI-X events.
``o_evs_tag_valid`` is set for DONE_ERR, PROTO_DONE and PROTO_BIND and for tap
events on a data engine; ``o_evs_tag`` is then the tag (the AXI ID of a data
engine tap). Otherwise the field is 0 and its valid is low.

Where requests meet
-------------------

========================================== ===================================
collision                                  outcome
========================================== ===================================
insert and unlink on one queue in one      both take effect, the list stays
cycle, also of the current tail            consistent, no stall
two operations on one tag on consecutive   the second sees the first's result
cycles
completion request and abort of one tag    the first through the main lane
                                           decides, exactly one completion
done report with ``err`` and a completion  the completion carries
request                                    CAUSE_STATUS[DATA_ERR]
descriptor for an ABORTING or freed tag,   dropped and counted
or with an old generation
insert on a draining SQ before its fence   accepted, then aborted by the walk
acknowledge                                if still in the table when the walk
                                           comes to it
insert after the fence acknowledge         refused, counted, PROTO_INSERT
request with an old epoch                  dropped and counted, no change
unlink of the tag a walk visits next       the walk moves to its successor
flushed report on a RETIRING tag           ABORTING with ENG_RESET, abort
                                           completion at count 0
two firmware commands on one queue         FIFO order, outcomes as in the
                                           firmware command table
delete while the table is full and the     the first walk frees QUEUED and
fetch engine waits for a tag               count-0 tags, so the insert and the
                                           fence acknowledge can complete
controller reset during a delete, abort,   the reset takes over, pending
engine reset or shutdown                   commands end FLUSHED
controller reset while the fetch engine    inserts are taken and refused in
waits for a tag                            silent mode
fatal event during a normal shutdown       the shutdown ends at once, CFS set
CC.EN set while a reset sequence runs      acted on when the sequence ends
firmware command pushed while a reset      FLUSHED, also when it leaves the
sequence runs                              command FIFO after the sequence
RESET_ENGINE taken in the cycle a normal   runs to its end and ends OK
shutdown starts
two host events (CC.EN, NSSR, FLR) during  one sequence runs; NSSRO and the
one reset sequence                         FLR acknowledge follow the events
                                           seen
a cancel for a tag that has been freed     the engine ignores it (generation)
and reused
AXI error on a burst of a tag that is      the tag is aborted only through its
RETIRING and freed before the event acts   done report, never from the tap
hardware and firmware command in one       round robin: the source not taken
cycle, also on one queue                   last is taken first (firmware
                                           first after ``i_rst_n``), the
                                           other in a later
                                           cycle; the second sees the first's
                                           result (e.g. two creates of one SQ:
                                           OK, then REFUSED)
hardware and firmware DELETE_SQ of one SQ  in the order taken; the second is
                                           REFUSED while the first's teardown
                                           runs, OK at once after it
hardware command during a controller       taken, ends FLUSHED on ``o_hdone``
reset sequence
hardware or firmware command and a queue   the side not taken last goes first
fault, both able to start                  (the queue fault after a command),
                                           and slots that free while both
                                           wait for one go to them in turn
completion drop and CQ post B response for both count, the count falls by two
one CQ in one cycle                        (not below 0)
completion drop and ``o_cqe`` transfer for both count
one CQ in one cycle
completion drop after a controller reset   ignored, the count stays 0
cleared its CQ's count
contained event and a controller-fatal     the fatal event acts as usual, the
event in one cycle                         function event is pending too and
                                           is cleared by the reset's queue
                                           clear
contained event on a CQ post or MSI-X tap  not contained: controller-fatal
whose class has severity 3
mask bit changing in the cycle of the tap  the bit of the handshake cycle
handshake                                  counts
function event for a PQ already pending,   merged, delivered once
offered on ``o_fevt`` or taken in the
cycle after the handshake
handshake in the cycle before a queue      cleared, not delivered
clear or table clear
========================================== ===================================

Target conditions
-----------------

The cycle targets of the requirements are measured with a host memory model
that carries 0.92 of a 256-bit beat per cycle in each direction (PCIe Gen5 x4
at 533 MHz, shared by the engines of that direction), 400 cycles of read
latency, 16-beat (512-byte) bursts, and a CQ post engine that takes one
completion per cycle.

Internal interfaces
-------------------

The units connect inside ``sqs_eru`` as follows. Every pulse is one cycle.
Every vector indexed by QID has NUM_IOQ+1 entries.

============================ ================================================
unit boundary                signals
============================ ================================================
sqs_qctx to all              ``sq_state``, ``sq_epoch``, ``sq_cqid``,
                             ``sq_fenced``, ``cq_state`` (flops), ``cq_busy``
                             (high from the cycle a completion to the CQ is
                             taken on ``o_cqe`` until its count is 0 again),
                             ``cq_any_busy`` and ``ctx_busy`` (a queue
                             command or controller pulse taken in this cycle,
                             not yet in the flops)
sqs_tdn to sqs_qctx          pulses ``cre_sq``, ``cre_cq``, ``del_sq_start``,
                             ``del_sq_end``, ``del_cq`` with QIDs, only when
                             ``qctl_space`` is high and the state allows them
sqs_rst to sqs_qctx          ``q_clear`` (controller reset), ``adm_load``
                             (CC.EN rising)
sqs_tdn to sqs_tag           ``walk_start[s]`` pulse with SQID, find flag,
                             CID and cause; ``walk_done[s]`` pulse with
                             ``walk_found[s]``; one walk per slot at a time
sqs_tag to sqs_tdn, sqs_evt  ``q_live`` (list not empty), ``q_wdg_live``,
                             ``q_cpl`` pulse with SQID on every completion
                             emitted, ``table_empty``
sqs_tag to sqs_tdn, sqs_rst  ``sq_ins_busy[q]``, high in the cycle after an
                             insert for SQ q is accepted (its stage 2). From
                             the next cycle the tag is counted in ``q_live``
                             and a walk started then visits it.
sqs_tag to sqs_tdn           ``sq_cpl_busy[q]``, high in the stage 2 of every
                             done report, completion request, abort or walk
                             step on a live tag of SQ q outside silent mode,
                             and after it until the completion that it emits
                             is taken on ``o_cqe``, inclusive. It is high for
                             that one cycle alone when the operation ends no
                             tag. A tag in stage 2 is still counted in
                             ``q_live``, so the two together show a command
                             without a gap.
sqs_tag to sqs_rst           ``cpl_busy``, any bit of ``sq_cpl_busy``
sqs_evt to sqs_tag           abort stream (tag, generation, cause);
                             ``edone_hold`` per data engine, and
                             ``bind_hold``, which joins ``de_hold`` for
                             every descriptor port
sqs_dmq to sqs_tag           ``de_hold`` per data engine
sqs_dmq to sqs_evt           done-busy events (engine, tag, generation) and
                             ``done_busy_pend``, high while a done-busy hit
                             waits for its turn
sqs_rst to sqs_tag           ``silent`` level, ``tbl_clear`` pulse answered
                             by ``clear_done`` within 8 cycles,
                             ``gfence_acked`` level
sqs_rst to sqs_dmq           ``quiesce_all`` and ``resetting`` levels,
                             ``reset_seq`` pulse answered by
                             ``reset_seq_done``; ``all_drained``
sqs_tdn to sqs_dmq           engine reset stream (data engine index),
                             answered by ``eng_rst_done``
sqs_evt to sqs_rst, sqs_dmq  ``fatal`` level, cleared by ``q_clear``
sqs_evt to sqs_csr           ``fatal_raised`` pulse, in the cycle after every
                             cycle that raises a controller-fatal event
sqs_evt to sqs_tdn           ``qfault_pend`` per QID, ``qfault_take`` pulse,
                             after which the bit of that QID is low in the
                             next cycle
sqs_csr to sqs_tdn           command stream and done stream, ``fwdone_free``,
                             ``cmd_stale`` (the command at the head was
                             pushed before the end of a controller reset)
top to sqs_tdn               hardware command port and ``o_hdone``; inside,
                             ``sqs_tdn_merge`` picks the firmware FIFO head or
                             the port for the head, one per cycle, and holds
                             the 8-entry hardware done FIFO and its credit;
                             the slots and the head route each done entry by
                             the source of their command
top to sqs_qctx              completion drop (``i_cqe_drop_*``), registered
                             like a CQ post B response before the counts
sqs_evt to top               ``o_fevt`` and ``o_evs``; inside, ``sqs_evt_fn``
                             takes the mask bit of each CQ post and MSI-X
                             tap handshake, keeps the pending function events
                             per QID and decodes the log writer's entry into
                             the event stream
sqs_csr to others            cause-to-status table, severities, timeouts
============================ ================================================
