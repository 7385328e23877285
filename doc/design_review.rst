Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan, and again in a second reading of the plan
against the requirements. Each row gives a failing case that held for the plan,
its severity, the fix now in the design, and the test that covers it. The
tests are named as they appear in the test list of the Makefile. A row whose
test fails or does not exist yet is also listed in the README's known issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A fetch from SQ 17 is half done when its delete starts. With the epoch bumped at delete start the fetched command is refused and never completed. The same holds at the global fence of a normal shutdown.
     - high
     - The epoch advances at the fence acknowledge. Inserts, descriptors and completions with the current epoch are taken until then and the walk aborts them. The global fence has an acknowledge.
     - ``review_delete_fetch``, ``review_shutdown_fetch``, ``eru_delete_half_fetch``
   * - 2
     - Two done reports for one tag on consecutive cycles both read count 2 and write 1, and the tag sticks in RETIRING. A completion and an abort one cycle apart both see count 0 and complete twice.
     - high
     - Every stage-2 write of either lane is forwarded to a stage-1 read of the same entry.
     - ``tag_pairs``, ``tag_pairs_1024``, ``review_back_to_back``
   * - 3
     - SQ 5 holds P then T. Insert of N writes next[T] while the completion of T reads the old next[T]. The unlink links P to a stale pointer and N falls out of the list.
     - high
     - Same forwarding. The tail comes from the tail register, never from next of a tail entry.
     - ``tag_tail_unlink``, ``tag_tail_unlink_1024``, ``review_one_queue``
   * - 4
     - A delete walk holds Y as its next entry and loses the lane. Y completes, is freed and reused on SQ 5. The walk aborts SQ 5's command and never visits Z.
     - high
     - Every stage-2 unlink is compared with the four walk cursors. A matching cursor moves to the successor, or the walk ends at the tail.
     - ``tag_walk_cursor``, ``review_delete_busy``, ``eru_walk_churn``
   * - 5
     - Abort frees tag 9 while the command processor still reads its PRP list. Tag 9 is reused on the same SQ and epoch, and the late descriptor moves data for the new command.
     - high
     - A 4-bit generation per tag on insert responses, descriptors, done reports, completion requests and cancels, with mismatches dropped. A release stream tells the command processor of every abort.
     - ``review_stale_gen``
   * - 6
     - A delete walk cancels a tag that is ACTIVE at count 0. No done report comes, the tag stays ABORTING and the delete never ends. The same after RESET_ENGINE flushes its last descriptor.
     - high
     - An abort at count 0 completes and frees the tag in the same operation. ABORTING is entered only with bursts in flight.
     - ``tag_count_zero``, ``eru_delete_idle_tags``, ``eru_reset_engine_delete``, ``review_engine_reset``
   * - 7
     - WR0's last burst for tag T gets SLVERR. The done report and a success completion reach the lane before the error event, and the host is told success.
     - high
     - The done report carries the error flag and marks the record in the same operation. The completion then carries the data-transfer-error status.
     - ``tag_error_mark``, ``review_slverr_last``
   * - 8
     - CC.EN falls while tags are ABORTING. CQ post is quiesced, the completion buffer fills, the lane stalls, flushed done reports back up and the quiesce times out, turning an ordinary reset fatal.
     - high
     - From the start of a controller reset or fatal event the table emits nothing, frees count-0 tags silently and flushes its output buffers.
     - ``review_reset_during``, ``eru_reset_during_delete``, ``eru_cqp_error_shutdown``, ``review_fatal_shutdown``
   * - 9
     - The reset budget assumed a read engine drains at one beat per cycle, four times the link rate.
     - medium
     - Budget recomputed with a link-rate host model.
     - ``eru_target_reset`` (``make targets``)
   * - 10
     - 256 ACTIVE tags with one queued descriptor each take 512 lane operations, and a CQ post engine with 32 outstanding writes takes 3,200 cycles for 256 completions.
     - medium
     - Delete latency is counted from the later of the fence acknowledge and the last burst end. A walk wins at least half the contended lane. The CQ post rate is a condition of the target.
     - ``eru_target_delete`` (``make targets``)
   * - 11
     - Engines at one beat per cycle load the main lane with 1.5 operations per cycle, which the isolation and reset budgets cannot both assume.
     - medium
     - One link-rate host model for every target, about 0.35 lane operations per cycle.
     - ``eru_target_isolation`` (``make targets``)
   * - 12
     - Two read engines with SLVERR on every beat raise 32 events in 16 cycles. The log queues overflow and the lost entry, always fatal, brings the controller down.
     - medium
     - One event per burst. Actions use pending registers that never drop. Lost log entries are counted, and only a lost action is fatal.
     - ``eru_error_storm``
   * - 13
     - An ABORT that walks the SQ comparing CIDs was read as a loop that searches a RAM.
     - low
     - None. The walk visits one entry per lane cycle and shares the lane fairly, and Abort is a rare admin command.
     - ``eru_abort_long_list``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 14
     - RESET_ENGINE cuts short the descriptor in progress. Reported as done, the command completes with success and the host buffer has holes. A RETIRING tag whose last descriptor is flushed emits its stored success.
     - high
     - An engine reports as flushed every descriptor that quiesce cut short. A flushed report aborts a tag that is not ABORTING with cause engine reset and replaces a stored status.
     - ``eru_reset_engine_busy``, ``review_engine_reset``
   * - 15
     - After a quiesce timeout an engine is reset with a write burst half sent. Its next burst completes the old one at the old address, and late read beats reach a new command with the same tag.
     - high
     - The timeout raises a fatal event, but the stage is reset only once its tap shows no outstanding and no open burst. CSTS.RDY stays set until then.
     - ``eru_quiesce_timeout``, ``eru_qsc_timeout``
   * - 16
     - SQ 17 holds every tag, all QUEUED, and the fetch engine waits to insert one more. The fence acknowledge needs the insert, the insert a free tag, and the walk waits for the acknowledge. A controller reset sticks the same way.
     - high
     - The delete walk starts when the fence is sent and runs again after the acknowledge. In silent mode inserts are taken and refused without a tag.
     - ``eru_full_table_delete``, ``eru_full_table_reset``, ``review_full_table``
   * - 17
     - A cancel queued at WR0 for tag T is taken after T ended and was reused. The engine flushes the new command's data. An error abort raised from the tap, which has no generation, can hit T's next owner.
     - high
     - Cancels carry the generation and engines match it. Command-level AXI aborts come from the done report's error flag, which has a generation.
     - ``tag_fast_reuse``, ``review_stale_gen``, ``eru_abort_mid_burst``
   * - 18
     - DELETE_CQ and normal shutdown finish while completions for that CQ are still in the CQ post engine. The host frees the CQ and the entries land in freed memory.
     - high
     - Completions are counted per CQ from the completion output to the B response of their write. DELETE_CQ and normal shutdown wait for the count to be 0.
     - ``eru_delete_cq_unwritten``, ``eru_shutdown_unwritten``
   * - 19
     - A queue watchdog event on the admin queue, whose Asynchronous Event Request may stay open for days, deletes SQ 0 while CSTS still shows a healthy controller.
     - medium
     - A queue event on QID 0 is controller-fatal. Tags inserted as Asynchronous Event Requests are exempt from the watchdog.
     - ``eru_watchdogs``, ``eru_event_source_classes``

Review of the reset and teardown changes
----------------------------------------

The changes of this release to the ordered reset and to teardown were reviewed
the same way, by working cycle-level cases through the specification and the
RTL. The two-step read of the live-value table, the takeover of a
single-engine reset and the explicit teardown waits held in every case worked,
which covered a RESET_ENGINE taken in the cycle each reset source starts, a
stale reset done, an insert in each insert-lane stage at the fence
acknowledge, and a completion in each buffer position when a list empties.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 20
     - RESET_ENGINE on WR0 is in its reset phase when an NSSR arrives. The single-engine sequence is frozen, so WR0's reset request stays high before the fetch stage has been reset, and the reset order is broken.
     - high
     - A controller reset takes over a single-engine reset in every phase. The single reset ends FLUSHED, its reset request falls in the next cycle, and the engine is reset again in its stage's turn once its old reset done has fallen.
     - ``eru_reset_nssr_seed29``, ``eru_erst_*``, ``review2_takeover_*``, proof ``sqs_dmq``
   * - 21
     - Teardown waited fixed counts for inserts still in the table's insert lane, for completions still buffered and for queue-context updates, and shutdown for a completion between the table and its port. A deeper pipeline in any of those units would let a delete report done with a completion of its SQ still unwritten.
     - medium
     - The table reports per-SQ insert and completion busy flags and the queue contexts a busy flag. Teardown and shutdown wait on them, and the units that own the remaining latencies assert them.
     - ``review2_delete_cqe``, ``review2_shutdown_cqe``, ``eru_delete_cq_unwritten``
   * - 22
     - An engine that never raises its reset done, or never lowers it or its quiesce acknowledge, stalls the controller reset sequence with no event, so CSTS.RDY never falls.
     - high
     - Every wait of the sequence is bounded by QSC_TIMEOUT. A wait that runs out raises a controller-fatal QSC_TIMEOUT naming the engine, and the stage is passed without cutting a transaction.
     - ``eru_settle_done_low``, ``eru_settle_held_msix``, ``eru_settle_held_write``, proof ``sqs_dmq``

Changes of release 1.1
----------------------

The changes of release 1.1 to the single-engine reset, to firmware commands
that meet a controller reset and to the end of a normal shutdown are listed in
the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 23
     - RESET_ENGINE on RD0, whose engine never raises its reset done, or never lowers it or its quiesce acknowledge once both requests have fallen. Only the drain of a single-engine reset had a timeout, so the command waits with no event, the descriptor port of RD0 is never served again and CSTS shows a healthy controller until the host resets it.
     - high
     - Each of the three waits of a single-engine reset is bounded by QSC_TIMEOUT. A wait that runs out raises a controller-fatal QSC_TIMEOUT naming the engine, and the reset then holds its phase until the controller reset ends the command FLUSHED. No engine is reset after a drain timeout of a single-engine reset.
     - ``eru_erst_stuck_done_low``, ``eru_erst_stuck_done_high``, ``eru_erst_stuck_ack_high``, ``eru_reset_engine_timeout``, proof ``sqs_dmq``
   * - 24
     - Firmware pushes RESET_ENGINE while CC.EN falls, with the done FIFO full. The command leaves the command FIFO only after the sequence and then resets the engine, while the same command taken inside the sequence ends FLUSHED, so firmware cannot know which. A command pending when the sequence starts can run after it the same way.
     - medium
     - Every command pushed before a controller reset ends is flushed when it leaves the command FIFO. The register block counts those commands at the head of the FIFO. A normal shutdown does not act on a single-engine reset, also one taken in the cycle the shutdown starts.
     - ``eru_erst_pushed``, ``eru_erst_cc_en``, ``eru_erst_nssr``, ``eru_erst_flr``, ``eru_erst_shutdown_normal``
   * - 25
     - The idle condition of a normal shutdown had to hold for 4 cycles in a row. The count hid no gap, because the insert and completion busy flags overlap the table's live count, but it delayed SHN_DONE and made the rule depend on a pipeline depth.
     - low
     - The count is removed. SHN_DONE follows the first cycle in which the condition holds, which cannot fall again once the fence is acknowledged and the table is empty.
     - ``eru_shutdown_normal``, ``eru_shutdown_unwritten``, ``review2_shutdown_cqe``, ``review_shutdown_fetch``, ``eru_reset_matrix_shn_normal``

Changes after release 1.1
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 26
     - WR0 reports tag 3 with ``err = 1`` and, two cycles later, tag 9 with ``err = 1``, while the release output is full. The abort of tag 3 still waits for room when that of tag 9 arrives, so tag 9 loses its abort and the controller goes fatal. With the release output free both aborts are taken. The room is not seen at the ports, so the reference model could not say which happens.
     - medium
     - The done port of an engine is held not ready from the cycle after a report with ``err = 1`` until its abort has left the pending register, so such an abort is never lost. The done-busy and descriptor checks hold every done or descriptor port from the second cycle after the request that raised their abort. A pending register no longer frees in the cycle its abort leaves, so the one request that can still slip through is lost whatever the room, and the ports alone decide LOST_ACTION.
     - ``eru_lost_action``, ``review_slverr_last``, ``eru_error_storm``, ``eru_event_proto_classes``
   * - 27
     - A parity error becomes controller-fatal in the cycle after the host sets CC.EN. The controller went FATAL and never set CSTS.RDY, while the same event one cycle later set both CSTS.RDY and CSTS.CFS, and the specification said neither.
     - low
     - A controller-fatal event that arrives before CSTS.RDY is set wins over the enable: the state becomes FATAL and CSTS.RDY stays 0 until a controller reset. If it arrives before the enable has started, the enable has no effect at all.
     - none yet

SR-IOV queue manager review
---------------------------

The plan for the SR-IOV queue manager was reviewed in the same way. Its rows
are numbered as in that review, and the tests run the whole of ``sqs_vqm``
with ``sqs_eru``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 14
     - An FLR of VF 3 deletes its last SQ. The delete walk frees 32 tags as their abort completions enter the output buffer of Squaresail-ERU, the delete is done, the CQ delete is taken at once and the acknowledge rises with 16 aborts still under way. They are written into the VF's CQ after the acknowledge, return slots after the counts had to be zero, and can land in a CQ created again on the same PQ. CC.EN falling on a VF posted up to 256 such completions.
     - high
     - From the first cycle of a teardown the completions of the function are dropped, with their slots and credits returned and each drop reported to Squaresail-ERU, so its unwritten-completion bits stay exact. CQ deletes, RDY, SHST and the acknowledge wait until the function's SQs are gone, its in-flight count is zero and none of its CQs has an unwritten completion.
     - ``vqm_review_flr_256``, ``vqm_meet_cpl_under_reset``
   * - 15
     - A guest writes CQ head 12 on a 16-entry CQ whose posted tail is 4. The value is below the size and was taken, the credits rose by 8, the next grants overfilled the CQ, and its completion blocked the single completion stream, which stalled every function.
     - high
     - A head may move only up to the posted tail of its CQ. A head beyond it is an Invalid Doorbell Write Value. Credits are the zero-based size less the posted entries and the reserved ones.
     - ``vqm_review_cq_head``, ``vqm_meet_head_beyond_tail``
   * - 16
     - A guest clears bus master enable while a completion is posted. The CQ post write returns SLVERR, Squaresail-ERU raises a controller-fatal event naming a CQ, and all 16 functions reset. An MSI-X write error had no queue at all and went the same way.
     - high
     - Squaresail-ERU has a containment mask, loaded with the PQs of the VFs. An event on a masked PQ that would be controller-fatal only because it names a CQ becomes a function event, and the queue manager sets the VF's CFS and runs its teardown. The MSI-X engine uses the PQ of the CQ it signals as AXI ID.
     - ``vqm_review_slverr``
   * - 17
     - SQ 2 is granted 8 entries against the credits of CQ 1 and is then deleted. The entries are dropped at the fence or refused, the slots return but the credits do not, and after a few such deletes the other SQs of CQ 1 are never granted again. The scheduler also kept granting an SQ whose delete was under way.
     - high
     - Every refused insert and every dropped entry returns one credit to the bound CQ. An SQ is not granted once its delete has been sent. The fetch engine sends the returns of an SQ before its fence acknowledge, so every grant is resolved before the SQ can be created again with another binding.
     - ``vqm_review_sq_recreate``, ``vqm_meet_refused_insert``
   * - 18
     - With every function backlogged and the quotas summing to the table size, every function sits at its quota, each freed slot goes back to the function that freed it, and the weights have no effect, so the shares miss the fairness target by a factor of 2 to 4.
     - medium
     - Each function has a reserved minimum and a cap, and the rest of the table is a shared pool granted by a deficit round robin that keeps a waiting function's deficit, so freed slots go by weight. The target is measured with the table full, the minimums at zero and no cap reached.
     - ``vqm_review_shares``, ``vqm_target_shares``
