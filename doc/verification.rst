Verification
============

The block is verified by simulation of the whole of ``sqs_eru`` in a
class-based testbench, with neighbor models on every port and a
transaction-level reference model that checks every output, and by a unit
testbench of the in-flight table. Every test of the test list runs in the
project simulator and in Verilator, with the same seeds and the same checks.
The testbenches are described in their own documents in ``dv/tb`` and
``dv/tag``, and the measurement of line and branch coverage in
`Coverage <coverage.rst>`_.

Test plan
---------

The test plan is a set of cover points. Each is a covergroup of the
testbench, placed in ``dv/cov`` and bound into the unit it watches, so that the
RTL holds none of them. A point is sampled at the ports of the block where the
event can be seen there, and otherwise at the named signals of the unit
(stage 2 of the in-flight table for tag phases, the walk cursors for fix-ups,
the controller state register for reset sources). The bins are counted from
Verilator's coverage data by ``make coverage``, which fails when a bin is
neither hit nor excluded. Every exclusion is a line of
``dv/cov/excluded_bins.txt`` with its reason.

================== ====================== ===========================================
file               bound into             covergroups
================== ====================== ===========================================
``sqs_cov_eru.sv`` ``sqs_eru``            ``cg_corner``, ``cg_collision``,
                                          ``cg_fw_result``, ``cg_reset_state``,
                                          ``cg_reset_work``, ``cg_sq_state``,
                                          ``cg_cq_state``, ``cg_qsc_timeout``,
                                          ``cg_sizes``
``sqs_cov_evt.sv`` ``sqs_evt``            ``cg_event_action``
``sqs_cov_tag.sv`` ``sqs_tag``            ``cg_tag_phase``, ``cg_tag_same``,
                                          ``cg_tag_collision``, ``cg_walk_fixup``
================== ====================== ===========================================

The top-level testbench binds all three files and the in-flight table's
testbench binds ``sqs_cov_tag.sv``, so the table's bins are hit by either.

Corner cases
~~~~~~~~~~~~

``cg_corner`` holds one bin for each corner case of the requirements. A delete
ends only when every burst of the SQ has ended, so no read data of the old
epoch can return once the SQ is created again. What still arrives for the old
epoch then are the command processor's descriptors and completion requests,
which the last bin counts.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - bin
     - hit when
     - test
   * - ``delete_during_half_fetch``
     - the FENCE of a delete is taken while a read of that SQ is outstanding
       on the fetch tap
     - ``eru_delete_half_fetch``
   * - ``abort_mid_burst``
     - a release with cause ABORT_REQ ends a tag whose cancel was taken while
       one of its bursts was open (AR to RLAST, AW to WLAST)
     - ``eru_abort_mid_burst``
   * - ``cc_en_clear_during_delete``
     - CC.EN falls while a delete slot runs
     - ``eru_reset_during_delete``
   * - ``cqp_slverr_in_normal_shutdown``
     - a B with SLVERR is taken on the CQ post tap in SHN_WAIT before silent
       mode
     - ``eru_cqp_error_shutdown``
   * - ``recreate_with_old_epoch_requests``
     - a descriptor or completion request with an earlier epoch is taken for
       an I/O SQ that is active again under a newer one
     - ``eru_recreate_stale``

Collisions
~~~~~~~~~~

Every row of the table of requests that meet, in the interface
specification, has a bin. The rows of the in-flight table are sampled in
``sqs_tag`` and the others at the block.

.. list-table::
   :header-rows: 1
   :widths: 38 36 26

   * - collision
     - bins
     - test
   * - insert and unlink on one queue in one cycle, also of the tail
     - ``cg_tag_collision``: ``insert_unlink_one_queue``,
       ``insert_unlink_tail``
     - ``tag_tail_unlink``
   * - two operations on one tag on consecutive cycles
     - ``cg_tag_same``: each pair of lane operations
     - ``tag_pairs``
   * - completion request and abort of one tag
     - ``cg_tag_collision``: ``completion_then_abort``,
       ``abort_then_completion``
     - ``tag_pairs``, ``review_abort_race``
   * - done report with ``err`` and a completion request
     - ``cg_tag_collision``: ``done_err_then_completion``
     - ``review_slverr_last``
   * - descriptor for an ABORTING or freed tag, or with an old generation
     - ``cg_tag_collision``: ``desc_aborting``, ``desc_freed``,
       ``desc_old_generation``
     - ``review_stale_gen``, ``eru_abort_mid_burst``
   * - insert on a draining SQ before its fence acknowledge
     - ``cg_collision``: ``insert_before_fence_ack``
     - ``eru_delete_half_fetch``
   * - insert after the fence acknowledge
     - ``cg_collision``: ``insert_after_fence_ack``
     - ``review_insert_fenced``
   * - request with an old epoch
     - ``cg_tag_collision``: ``desc_old_epoch``, ``completion_old_epoch``;
       ``cg_collision``: ``insert_old_epoch``
     - ``review_stale_epoch``, ``eru_stale_insert``
   * - unlink of the tag a walk visits next
     - ``cg_walk_fixup`` (below)
     - ``tag_walk_cursor``
   * - flushed report on a RETIRING tag
     - ``cg_tag_collision``: ``flushed_on_retiring``
     - ``tag_random``
   * - two firmware commands on one queue
     - ``cg_collision``: ``commands_on_one_queue``
     - ``eru_fw_results``
   * - delete while the table is full and the fetch engine waits for a tag
     - ``cg_collision``: ``delete_with_table_full``
     - ``eru_full_table_delete``
   * - controller reset during a delete, abort, engine reset or shutdown
     - ``cg_collision``: ``reset_during_delete``, ``reset_during_abort``,
       ``reset_during_engine_reset``, ``reset_during_shutdown``
     - ``eru_reset_matrix_*``
   * - controller reset while the fetch engine waits for a tag
     - ``cg_collision``: ``reset_while_insert_waits``
     - ``eru_full_table_reset``
   * - fatal event during a normal shutdown
     - ``cg_collision``: ``fatal_in_normal_shutdown``
     - ``eru_reset_matrix_fatal``
   * - CC.EN set while a reset sequence runs
     - ``cg_collision``: ``enable_during_reset``
     - ``eru_reset_matrix_cc_en``
   * - two host events during one reset sequence
     - ``cg_collision``: ``second_host_event``
     - ``eru_reset_matrix_nssr``
   * - a cancel for a tag that has been freed and reused
     - ``cg_collision``: ``cancel_of_reused_tag``
     - ``eru_cancel_reuse``
   * - AXI error on a burst of a RETIRING tag freed before the event acts
     - ``cg_tag_collision``: ``done_err_on_retiring``
     - ``review_slverr_last``

Firmware commands
~~~~~~~~~~~~~~~~~

``cg_fw_result`` crosses the op of every done entry (NOP, the six commands,
QUEUE_FAULT and the undefined codes 8 to 15) with its result, sampled where
the entry enters the done FIFO. The 17 pairs that the firmware command table
rules out are excluded. ``eru_fw_results`` reaches every other pair, FLUSHED
included, by queueing one command of each op behind an engine reset that
waits for a stalled engine and then clearing CC.EN.

Events
~~~~~~

``cg_event_action`` crosses the class of every event with its action, taken
from the severity after promotion (log only, abort of the command, queue
fault, controller-fatal), where the event is classified in ``sqs_evt``. The
pairs that promotion rules out are excluded: a tap error never aborts a command
by itself, events without a tag or SQ cannot be command or queue events, an
event of a tag has no SQ, and QSC_TIMEOUT and LOST_ACTION are always fatal.
Tap errors on the fetch engine become queue faults in ``eru_fetch_errors``,
and ``eru_lost_action`` loses an action by offering, on every descriptor port,
a descriptor for a tag bound to another engine while PROTO_BIND is a command
event, so that two of them are taken on consecutive cycles.

Reset sources
~~~~~~~~~~~~~

``cg_reset_state`` crosses each reset source with the controller state in
which it arrives: CC.EN falling, an NSSR write, an FLR request after its
synchronizer, a normal and an abrupt shutdown request, a controller-fatal
event, and ``i_rst_n`` falling. ``cg_reset_work`` crosses the same sources with
the work in progress: a teardown slot running DELETE_SQ, one running ABORT,
and RESET_ENGINE between its request and its end. Both are hit by the seven
``eru_reset_matrix_*`` tests, one per source, which bring the block into each
state under traffic and fire their source there. ENABLING lasts one cycle, so
a source that is not a host write is fired at six distances from the enabling
write. Against an ABORT they push two, the first for a command held 20 deep in
a list of at least 40 and the second for a CID that is not in flight, and fire
the source at the first one's abort completion, while the second still walks
the list.

In-flight table
~~~~~~~~~~~~~~~

``cg_tag_phase`` crosses each main-lane operation (descriptor, done report,
flushed done report, completion request, abort, walk step) with the phase of
the record it meets in stage 2, or ``stale`` when the tag is free or its
generation differs. ``cg_tag_same`` crosses the kinds of two operations on one
tag in consecutive cycles, which the forwarding must order. ``cg_walk_fixup``
counts the fix-ups of the walk cursors: a cursor moved to the successor of its
unlinked tag, a walk ended by the unlink of its tail, a walk started on a head
unlinked in the same cycle, a step dropped because stage 2 unlinks the tag that
it reads in stage 1, and a tail moved by an insert or an unlink while a walk
runs.

Queues, quiesce and sizes
~~~~~~~~~~~~~~~~~~~~~~~~~

``cg_sq_state`` and ``cg_cq_state`` count every legal change of an SQ and a
CQ context, the admin queue apart. ``cg_qsc_timeout`` counts a quiesce timeout
in each stage of the ordered reset (fetch, read engines, write engines, CQ
post, MSI-X) and in a single-engine reset of a read and a write engine, all
hit by ``eru_quiesce_stages``. ``cg_sizes`` counts the sizes of each build of
the top-level testbench, so its bins are hit only when ``make coverage`` runs
the tests at 64 and 4,096 tags, 1 and 128 queues and 1 and 8 engines.

Abort sources
~~~~~~~~~~~~~

The reference model expects the ready of every done and descriptor port low
in the cycles that the pending-abort rules of the specification fix, from the
first cycle of a hold to the earliest cycle in which its abort can leave. It
predicts LOST_ACTION only for two protocol aborts of one source taken in
consecutive cycles, and a controller-fatal event without a cause is an error,
also after a burst of tap events. An error report that finds every output idle
and meets no other request must let the next report of its port through three
cycles after it.

=========================== ====================================================
test                        stimulus
=========================== ====================================================
``eru_err_held_outputs``    error reports on every data engine while a delete
                            fills the cancel buffers, with the completions of
                            SQ 2 held, so that every error report of SQ 2 must
                            release its tag with cause DATA_ERR
``eru_err_desc_check``      PROTO_BIND at command severity: the hold of every
                            descriptor port, the abort of the tag, and two
                            descriptors of one tag in consecutive cycles, which
                            merge
``eru_err_done_busy``       PROTO_DONE at command severity: the hold of every
                            done port, and two reports of different tags in
                            consecutive cycles, which raise LOST_ACTION
``eru_err_hold_end``        the end of a hold with every output idle, after an
                            error report and after a PROTO_BIND descriptor,
                            next request taken in T+3 and T+5
``eru_hold_end_proto_done`` a PROTO_DONE report with every output idle and
                            reports waiting on two other done ports from T+2,
                            the first taken in T+6
``eru_event_tap_burst``     tap errors on the fetch, data and CQ post engines
                            and parity flags on every source, all logged only,
                            with more than 16 tap events in 64 cycles and lost
                            log entries
``eru_fatal_enable``        a parity flag from three cycles before to three
                            cycles after the CC write that sets EN, each
                            outcome judged by the cycle in which CSTS.CFS rises
=========================== ====================================================

Counts, shutdown and register fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================== ====================================================
test                        stimulus
=========================== ====================================================
``eru_cq_count_clear``      a completion taken on ``o_cqe`` in the cycle of
                            ``o_q_clear`` and never written, then the CQ
                            recreated and deleted, which must end OK
``eru_shn_table_full``      a normal shutdown with the table full and one insert
                            waiting, so the fence is never acknowledged,
                            SHN_DONE by the abrupt handling after SHN_TIMEOUT
``eru_fatal_irq_again``     three parity flags (READY, FATAL after FATAL is
                            cleared, during a reset sequence), each setting
                            IRQ_STATUS.FATAL three cycles after the flag
``eru_done_qid_wide``       every firmware command with SQID or CQID 134 at 64
                            queues and 8 at one queue (``_small``), the done
                            entry carrying the whole argument
``tag_walk_turn_1024``      completion requests racing a delete walk at its list
                            head, with one walk and with two, the walk's kept
                            steps counted against the requests taken
``eru_delete_under_load``   one DELETE_SQ, then two at once, while every done
                            port and the completion port offer a request in
                            every cycle and completion requests race the walk
                            at its next tag, the walk steps held to the bound
                            that the main lane's turn gives and two walks
                            alternating (``_small`` at 64/1/1)
``eru_qf_turn``             queue faults and deletes from both command sources
                            waiting for teardown slots freed one at a time at
                            both cycle parities, the takers alternating
``ram_*``                   reads and writes of one macro word in one cycle, at
                            one address and at two, with a macro model that
                            returns X for such a read
=========================== ====================================================

Queue manager ports
~~~~~~~~~~~~~~~~~~~

The ports for the SR-IOV queue manager are checked by the reference model in
every top-level test. It merges hardware commands with the firmware commands
in the order they are taken and predicts each done entry on ``o_hdone``, and
keeps the count of unwritten completions per CQ from ``o_cqe``, the CQ post B
responses and the completion drops, against which ``o_cq_busy`` is checked in
every cycle. It expects one ``o_q_clear`` pulse in the cycle after each
controller reset starts, compares ``o_ctrl_state`` with every STATUS read, and
predicts the function events of contained tap errors. Every entry of the event
stream is compared with the LOG_WPTR reads and with the log entry at its index.
The ``eru_vqm_port_*`` tests drive the ports through the queue manager model of
the testbench:

================================ ====================================================
test                             stimulus
================================ ====================================================
``eru_vqm_port_ops``             each op of the hardware port alone, with every result
                                 of the command table, an ABORT under traffic, and
                                 commands meeting a teardown held by stalled engines
``eru_vqm_port_backpressure``    ``o_hdone`` held with ten commands offered, a
                                 firmware command meanwhile, then 60 creates and
                                 deletes with a slow done port
``eru_vqm_port_arbitration``     a firmware and a hardware DELETE_SQ waiting for one
                                 of four busy slots, after either source filled them,
                                 on two queues and on one; creates of one SQ from
                                 both sources in turn
``eru_vqm_port_delete_live``     hardware deletes of SQs with bursts open under
                                 traffic, and their recreation
``eru_vqm_port_reset``           a command offered through ``i_rst_n``, commands in
                                 slots, waiting and done met by CC.EN falling, one
                                 offered during the reset and one after it
``eru_vqm_port_ctrl_view``       STATUS read in every state through shutdowns, a fatal
                                 event and the three controller resets, and
                                 ``i_rst_n``
``eru_vqm_port_cq_drop``         random drops, drops in the cycle of a B of their CQ,
                                 DELETE_CQ and a normal shutdown waiting for held
                                 completions, and drops after a reset cleared the count
``eru_vqm_port_contain``         SLVERR and DECERR on the CQ post and MSI-X taps of
                                 masked PQs, merges and order on a held ``o_fevt``, a
                                 queue clear with an event pending, and the released
                                 cases (mask bit clear, PQ 0, log-only and fatal
                                 severity)
``eru_vqm_port_evs``             one event of each kind of source, and parity bursts
                                 that lose log entries, compared with the log
================================ ====================================================

SR-IOV queue manager
--------------------

``sqs_vqm`` is verified in a system testbench with the real ``sqs_eru``, in
``dv/vqm``. The neighbor models of the top-level testbench are reused, and
host drivers per function, a fetch engine that takes grants and a CQ post
engine take the place of those that the queue manager now faces. A
transaction-level reference model written from the queue manager's interface
specification checks every output and register read, and grants against the
limits rather than in order. Isolation between functions, one completion per
fetched command and the counts after each function reset are checked beside
it. The tests cover the register and command checks, every VF state change,
each row of the table of requests that meet, the design review rows 14 to 18,
``i_rst_n`` and random resets at 1, 15 and 63 VFs. The four targets print
figures that the targets list bounds, and so does the scheduler's unit test.

============================ ====================================================
test                         stimulus
============================ ====================================================
``vqm_sched_paced``          four full I/O SQs of one VF and a fetch engine that
                             takes a grant one cycle in 4 and in 12, the SQs
                             granted in turn
``vqm_sched_ring_weighted``  three and then five VFs at unequal weights with a
                             fetch engine ready at five rates, every grant's
                             function as the deficit round robin gives it
``vqm_sched_admin_first``    admin tail doorbells inside bursts on three I/O
                             SQs of a VF and of the PF, with grants held half
                             of the time, the admin SQ granted first and the
                             I/O SQs in turn at the cycles the specification
                             gives
``vqm_sq_cq_absent``         an SQ bound to a CQ never created, and to one
                             deleted, with a tail doorbell while the create
                             waits, no grant
``vqm_fn_min_pool``          FN_MIN of an offline VF raised and cleared while
                             three VFs hold nearly every slot, every grant
                             checked against the limits, assertions on
``vqm_fn_teardown_paced``    four VFs taken offline with the command port
                             closed, then open one cycle in 4 and in 5 to 8, the
                             deletes sent in turn
``vqm_reset_first_writes``   range, minimum and cap writes to VFs 7 and 15 from
                             the first cycle after ``i_rst_n``, each taken
``vqm_fatal_cfs``            VFs in READY, SHN_WAIT, ENABLING, SHN_DONE and
                             FAILED while Squaresail-ERU goes to FATAL and to
                             RESETTING, CFS from the next cycle
============================ ====================================================

========================= ====================== ==============
figure                    test                   bound
========================= ====================== ==============
doorbell_rate             vqm_target_doorbell    at least 1
share_error_equal         vqm_target_shares      at most 5 %
share_error_weighted      vqm_target_shares      at most 5 %
flr_ack_after_bursts      vqm_target_flr         at most 1,000
sched_grant_rate          vqm_sched              at least 1
sched_sparse_grant_rate   vqm_sched              at least 1
isolation_completions     vqm_target_isolation   within 3 %
isolation_p99             vqm_target_isolation   within 10 %
========================= ====================== ==============

