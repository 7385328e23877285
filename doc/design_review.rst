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

== ============================================ ====== =============================== ===================
#  failing case                                 sev.   fix                             covered by
== ============================================ ====== =============================== ===================
1  A fetch from SQ 17 is half done when its     high   The epoch advances at the fence (pending)
   delete starts. With the epoch bumped at             acknowledge. Inserts,
   delete start the fetched command is refused         descriptors and completions
   and never completed. The same holds at the          with the current epoch are
   global fence of a normal shutdown.                  taken until then and the walk
                                                       aborts them. The global fence
                                                       has an acknowledge.
2  Two done reports for one tag on consecutive  high   Every stage-2 write of either   (pending)
   cycles both read count 2 and write 1, and           lane is forwarded to a stage-1
   the tag sticks in RETIRING. A completion and        read of the same entry.
   an abort one cycle apart both see count 0
   and complete twice.
3  SQ 5 holds P then T. Insert of N writes      high   Same forwarding. The tail comes (pending)
   next[T] while the completion of T reads the         from the tail register, never
   old next[T]. The unlink links P to a stale          from next of a tail entry.
   pointer and N falls out of the list.
4  A delete walk holds Y as its next entry and  high   Every stage-2 unlink is         (pending)
   loses the lane. Y completes, is freed and           compared with the four walk
   reused on SQ 5. The walk aborts SQ 5's              cursors. A matching cursor
   command and never visits Z.                         moves to the successor, or the
                                                       walk ends at the tail.
5  Abort frees tag 9 while the command          high   A 4-bit generation per tag on   (pending)
   processor still reads its PRP list. Tag 9           insert responses, descriptors,
   is reused on the same SQ and epoch, and the         done reports, completion
   late descriptor moves data for the new              requests and cancels, with
   command.                                            mismatches dropped. A release
                                                       stream tells the command
                                                       processor of every abort.
6  A delete walk cancels a tag that is ACTIVE   high   An abort at count 0 completes   (pending)
   at count 0. No done report comes, the tag           and frees the tag in the same
   stays ABORTING and the delete never ends.           operation. ABORTING is entered
   The same after RESET_ENGINE flushes its             only with bursts in flight.
   last descriptor.
7  WR0's last burst for tag T gets SLVERR. The  high   The done report carries the     (pending)
   done report and a success completion reach          error flag and marks the
   the lane before the error event, and the            record in the same operation.
   host is told success.                               The completion then carries
                                                       the data-transfer-error status.
8  CC.EN falls while tags are ABORTING. CQ      high   From the start of a controller  (pending)
   post is quiesced, the completion buffer             reset or fatal event the table
   fills, the lane stalls, flushed done reports        emits nothing, frees count-0
   back up and the quiesce times out, turning          tags silently and flushes its
   an ordinary reset fatal.                            output buffers.
9  The reset budget assumed a read engine       medium Budget recomputed with a        (pending)
   drains at one beat per cycle, four times            link-rate host model.
   the link rate.
10 256 ACTIVE tags with one queued descriptor   medium Delete latency is counted from  (pending)
   each take 512 lane operations, and a CQ             the later of the fence
   post engine with 32 outstanding writes              acknowledge and the last burst
   takes 3,200 cycles for 256 completions.             end. A walk wins at least half
                                                       the contended lane. The CQ post
                                                       rate is a condition of the
                                                       target.
11 Engines at one beat per cycle load the main  medium One link-rate host model for    (pending)
   lane with 1.5 operations per cycle, which           every target, about 0.35 lane
   the isolation and reset budgets cannot              operations per cycle.
   both assume.
12 Two read engines with SLVERR on every beat   medium One event per burst. Actions    (pending)
   raise 32 events in 16 cycles. The log               use pending registers that
   queues overflow and the lost entry, always          never drop. Lost log entries
   fatal, brings the controller down.                  are counted, and only a lost
                                                       action is fatal.
13 An ABORT that walks the SQ comparing CIDs    low    None. The walk visits one       (pending)
   was read as a loop that searches a RAM.             entry per lane cycle and shares
                                                       the lane fairly, and Abort is a
                                                       rare admin command.
== ============================================ ====== =============================== ===================

Second review
-------------

== ============================================ ====== =============================== ===================
#  failing case                                 sev.   fix                             covered by
== ============================================ ====== =============================== ===================
14 RESET_ENGINE cuts short the descriptor in    high   An engine reports as flushed    (pending)
   progress. Reported as done, the command             every descriptor that quiesce
   completes with success and the host buffer          cut short. A flushed report
   has holes. A RETIRING tag whose last                aborts a tag that is not
   descriptor is flushed emits its stored              ABORTING with cause engine
   success.                                            reset and replaces a stored
                                                       status.
15 After a quiesce timeout an engine is reset   high   The timeout raises a fatal      (pending)
   with a write burst half sent. Its next              event, but the stage is reset
   burst completes the old one at the old              only once its tap shows no
   address, and late read beats reach a new            outstanding and no open burst.
   command with the same tag.                          CSTS.RDY stays set until then.
16 SQ 17 holds every tag, all QUEUED, and the   high   The delete walk starts when the (pending)
   fetch engine waits to insert one more. The          fence is sent and runs again
   fence acknowledge needs the insert, the             after the acknowledge. In
   insert a free tag, and the walk waits for           silent mode inserts are taken
   the acknowledge. A controller reset sticks          and refused without a tag.
   the same way.
17 A cancel queued at WR0 for tag T is taken    high   Cancels carry the generation    (pending)
   after T ended and was reused. The engine            and engines match it.
   flushes the new command's data. An error            Command-level AXI aborts come
   abort raised from the tap, which has no             from the done report's error
   generation, can hit T's next owner.                 flag, which has a generation.
18 DELETE_CQ and normal shutdown finish while   high   Completions are counted per CQ  (pending)
   completions for that CQ are still in the            from the completion output to
   CQ post engine. The host frees the CQ and           the B response of their write.
   the entries land in freed memory.                   DELETE_CQ and normal shutdown
                                                       wait for the count to be 0.
19 A queue watchdog event on the admin queue,   medium A queue event on QID 0 is       (pending)
   whose Asynchronous Event Request may stay           controller-fatal. Tags inserted
   open for days, deletes SQ 0 while CSTS              as Asynchronous Event Requests
   still shows a healthy controller.                   are exempt from the watchdog.
== ============================================ ====== =============================== ===================
