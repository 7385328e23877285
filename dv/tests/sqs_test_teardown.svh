// delete of SQ 17 while the other queues carry traffic
class sqs_test_delete_busy extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  // first queue-control command for the SQ taken at or after a cycle, -1 if none
  function int qctl_since(int q, longint cycle);
    foreach (probe.qctl[i]) begin
      if (probe.qctl[i].qid == q && probe.qctl[i].cycle >= cycle) begin
        return i;
      end
    end
    return -1;
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    cfg.fetch_pct = 40;
    cfg.sq_depth = 24;
    cfg.read_weight = 3;
    cfg.write_weight = 3;
    cfg.none_weight = 1;
    cfg.rd_latency = 200;
    cfg.desc_max = 3;
    cfg.burst_max = 3;
    num_queues = (NUM_IOQ < 20) ? NUM_IOQ : 20;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = (NUM_IOQ < 17) ? NUM_IOQ : 17;
    sqs_cmd victims[$];
    bit allowed[NUM_Q];
    bit [STATUS_W-1:0] deleted[$];
    int epoch;
    int ticket;
    int others;
    int enable;
    longint started;
    longint created;
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    traffic(4000);

    // The descriptors of the SQ queue behind those of the other queues, which keep the
    // engines saturated, so with slow engine knobs its first bursts can come a whole turn
    // of the table later. The bound is well above that turn at the slowest knobs.
    wait_open(q, 2, 100000);
    commands_of(q, victims);

    // delete
    epoch   = env.fetch.epoch[q];
    started = now();
    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    await(ticket, 60000, entry);
    check(entry.result == RES_OK, $sformatf("DELETE_SQ %0d ended with result %0d", q, entry.result
          ));
    check(live_of(q) == 0, $sformatf(
          "%0d commands of SQ %0d in flight after its delete", live_of(q), q));
    deleted.push_back(status_of(CAUSE_SQ_DELETED));
    expect_ended(victims, deleted, 1'b1, "delete under traffic");
    allowed = '{default: 1'b0};
    allowed[q] = 1'b1;
    expect_cause_only(CAUSE_SQ_DELETED, allowed, started, "delete under traffic");
    check(probe.cancels.size() > 0 && probe.cancels[$].cycle >= started,
          "the delete cancelled no tag");
    others = probe.count_cqe(started, now(), 0, NUM_Q - 1) - probe.count_cqe(started, now(), q, q);
    check(NUM_IOQ == 1 || others > 0, "no other queue completed a command during the delete");
    $display(
        "measure: SQ %0d deleted in %0d cycles with %0d commands, %0d completions on other queues",
        q, entry.cycle - started, victims.size(), others);

    // the new incarnation uses the next epoch
    created = now();
    env.fw.create_queue(q, cq_of(q), 1'b0);

    // The done entry of a create does not wait for its ENABLE to be taken, and the
    // queue-control stream may be back-pressured, so the ENABLE can come later.
    enable = qctl_since(q, created);
    for (int cycles = 0; cycles < 1000 && enable < 0; cycles++) begin
      env.wait_cycles(1);
      enable = qctl_since(q, created);
    end
    check(enable >= 0 && probe.qctl[enable].op == QCTL_ENABLE
            && probe.qctl[enable].epoch == (epoch + 1) % 16,
          $sformatf("SQ %0d not enabled again with epoch %0d", q, (epoch + 1) % 16));
    traffic(3000);
    env.drain();
    expect_abort_count(name);
    check(probe.freed_open == 0, "a tag completed with bursts still open on its tap");
  endtask
endclass

// a fetch from the SQ is half done when its delete starts (design review finding 1)
class sqs_test_delete_half_fetch extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b1;
    cfg.rd_latency = 300;
    cfg.fetch_pct = 60;
    cfg.fetch_max = 16;
    cfg.sq_depth = 32;
    num_queues = (NUM_IOQ < 17) ? NUM_IOQ : 17;
    num_cqs = num_queues;
  endfunction

  int fetch_reads;

  function bit fetch_open(int q);
    foreach (env.fetch.fetching[serial]) begin
      if (env.fetch.fetching[serial].sqid == q) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // reads of the SQ on the fetch tap, from AR to the last R beat
  task watch_fetch(int q);
    forever begin
      @(posedge vif.i_clk);
      if (vif.i_tap_arvalid[ENG_FETCH] && vif.i_tap_arready[ENG_FETCH]
          && vif.i_tap_arid[ENG_FETCH] == AXI_ID_W'(q)) begin
        fetch_reads++;
      end
      if (vif.i_tap_rvalid[ENG_FETCH] && vif.i_tap_rready[ENG_FETCH] && vif.i_tap_rlast[ENG_FETCH]
          && vif.i_tap_rid[ENG_FETCH] == AXI_ID_W'(q) && fetch_reads > 0) begin
        fetch_reads--;
      end
    end
  endtask

  virtual task body();
    int q = num_queues;
    int ticket;
    int late = 0;
    fw_done_t entry;
    bit [STATUS_W-1:0] deleted[$];

    start();
    bring_up();
    create_queues();
    traffic(2000);

    // a fetch of the SQ must be under way on its tap, so the test starts one itself
    // whenever none is pending
    fork
      watch_fetch(q);
    join_none
    for (int cycles = 0; cycles < 5000 && fetch_reads == 0; cycles++) begin
      if (!fetch_open(q)) begin
        void'(fetch_one(q));
      end
      env.wait_cycles(1);
    end
    check(fetch_reads > 0, $sformatf("no fetch from SQ %0d in progress on the fetch tap", q));

    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    await(ticket, 60000, entry);
    check(entry.result == RES_OK, $sformatf("DELETE_SQ %0d ended with result %0d", q, entry.result
          ));
    check(probe.fence_at[q] >= 0 && probe.fack_at[q] > probe.fence_at[q],
          "fence or its acknowledge not seen");

    // inserts between the fence and its acknowledge are taken, then aborted unless they end first
    deleted.push_back(status_of(CAUSE_SQ_DELETED));
    foreach (probe.offered[i]) begin
      if (probe.offered[i].sqid == q && probe.offered[i].cycle > probe.fence_at[q]
          && probe.offered[i].cycle <= probe.fack_at[q]) begin
        probe_cqe_t cqe = probe.find_cqe(q, probe.offered[i].cid, probe.offered[i].cycle);
        late++;
        foreach (probe.inserts[k]) begin
          if (probe.inserts[k].sqid == q && probe.inserts[k].cid == probe.offered[i].cid
              && probe.inserts[k].cycle >= probe.offered[i].cycle && probe.inserts[k].cycle <= probe.offered[i].cycle + 4) begin
            check(probe.inserts[k].ok, $sformatf(
                  "insert of SQ %0d CID 0x%0h before the fence acknowledge refused",
                  q,
                  probe.offered[i].cid
                  ));
          end
        end
        // A late insert that ends before the walk that would visit it keeps its normal
        // completion. The reference model judges whether that end was allowed, so any other
        // status passes only while the model has found no fault.
        check(cqe.cycle >= 0 && (cqe.status == status_of(CAUSE_SQ_DELETED)
              || sqs_sb_pkg::sqs_scoreboard::current.errors() == 0), $sformatf(
              "late insert SQ %0d CID 0x%0h neither aborted with SQ_DELETED nor ended normally",
              q,
              probe.offered[i].cid
              ));
      end
    end
    check(late > 0, "no insert landed between the fence and its acknowledge");
    $display("measure: %0d inserts between fence and acknowledge, %0d cycles apart", late,
             probe.fack_at[q] - probe.fence_at[q]);
    check(live_of(q) == 0, $sformatf(
          "%0d commands of SQ %0d in flight after its delete", live_of(q), q));

    env.fw.create_queue(q, cq_of(q), 1'b0);
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// an Abort reaches a command while one of its bursts is half transferred
class sqs_test_abort_mid_burst extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.rready_pct = 10;
    cfg.wgap_pct = 85;
    cfg.rd_latency = 40;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 1;
    cfg.burst_max = 2;
    cfg.sq_depth = 8;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  // a data engine whose current burst has moved some but not all beats
  function int burst_in_progress(bit write, output int tag);
    for (int d = 0; d < NUM_DE; d++) begin
      int e = d + 1;
      if ((d >= NUM_DMA) != write) begin
        continue;
      end
      if (!write && probe.r_beats[e] >= 2 && probe.r_beats[e] <= 12 && probe.r_id[e] < NUM_TAGS
          && probe.tag_live[probe.r_id[e]]) begin
        tag = probe.r_id[e];
        return d;
      end
      if (write && probe.w_open[e] && probe.w_beats[e] >= 2 && probe.w_beats[e] <= 12 && probe.w_id[e] >= 0
          && probe.w_id[e] < NUM_TAGS && probe.tag_live[probe.w_id[e]]) begin
        tag = probe.w_id[e];
        return d;
      end
    end
    return -1;
  endfunction

  task abort_one(bit write);
    int d = -1;
    int tag;
    int gen;
    int sqid;
    int cid;
    int ticket;
    longint started;
    bit cancelled = 1'b0;
    bit released = 1'b0;
    probe_cqe_t cqe;
    fw_done_t entry;

    for (int cycles = 0; cycles < 8000 && d < 0; cycles++) begin
      env.wait_cycles(1);
      d = burst_in_progress(write, tag);
    end
    if (d < 0) begin
      sqs_tb_log::error($sformatf("no %s burst caught in progress", write ? "write" : "read"));
      return;
    end
    gen = probe.tag_gen[tag];
    sqid = probe.tag_sq[tag];
    cid = probe.tag_cid[tag];
    started = now();
    issue(OP_ABORT, sqid, 0, 0, cid, ticket);
    await(ticket, 20000, entry);
    check(entry.result == RES_OK, $sformatf(
          "ABORT SQ %0d CID 0x%0h mid-burst ended with result %0d", sqid, cid, entry.result));
    env.wait_cycles(600);

    foreach (probe.cancels[i]) begin
      if (probe.cancels[i].cycle >= started && probe.cancels[i].tag == tag && probe.cancels[i].gen == gen) begin
        cancelled = 1'b1;
        check(probe.cancels[i].de == d, $sformatf(
              "cancel of tag %0d went to engine %0d, its burst runs on %0d",
              tag,
              probe.cancels[i].de,
              d
              ));
      end
    end
    foreach (probe.rels[i]) begin
      if (probe.rels[i].cycle >= started && probe.rels[i].tag == tag && probe.rels[i].gen == gen) begin
        released = 1'b1;
        check(probe.rels[i].cause == CAUSE_ABORT_REQ, $sformatf(
              "tag %0d released with cause %0d", tag, probe.rels[i].cause));
      end
    end
    cqe = probe.find_cqe(sqid, cid, started);
    check(cancelled, $sformatf("no cancel for tag %0d generation %0d", tag, gen));
    check(released, $sformatf("no release for tag %0d generation %0d", tag, gen));
    check(cqe.cycle >= 0 && cqe.status == status_of(CAUSE_ABORT_REQ), $sformatf(
          "aborted SQ %0d CID 0x%0h not completed with the ABORT_REQ status", sqid, cid));
    $display(
        "measure: %s burst of tag %0d aborted, completion %0d cycles after the abort was pushed",
        write ? "write" : "read", tag, cqe.cycle - started);
  endtask

  virtual task body();
    start();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    for (int round = 0; round < 2; round++) begin
      abort_one(1'b0);
      abort_one(1'b1);
    end
    env.drain();
    expect_abort_count(name);
    check(probe.freed_open == 0, "a tag completed with bursts still open on its tap");
  endtask
endclass

// CC.EN clears while a delete has tags ABORTING (design review finding 8)
class sqs_test_reset_during_delete extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.rd_latency = 200;
    cfg.cqe_ready_pct = 25;
    cfg.desc_max = 3;
    cfg.burst_max = 3;
    cfg.early_cpl_pct = 30;
    cfg.sq_depth = 24;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = (NUM_IOQ < 5) ? NUM_IOQ : 5;
    int ticket;
    int written;
    log_entry_t entries[$];
    bit aborting = 1'b0;
    longint started;
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    traffic(4000);
    wait_open(q, 2, 5000);

    started = now();
    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    for (int cycles = 0; cycles < 3000 && !aborting; cycles++) begin
      env.wait_cycles(1);
      foreach (probe.cancels[i]) begin
        if (probe.cancels[i].cycle >= started && probe.cancels[i].sqid == q) begin
          aborting = 1'b1;
        end
      end
    end
    check(aborting, $sformatf("no tag of SQ %0d was cancelled by its delete", q));
    check(!env.fw.done_by_ticket.exists(ticket), "delete already done when CC.EN clears");

    host_reset("cc_en");
    await(ticket, 2000, entry);
    check(entry.result == RES_FLUSHED, $sformatf(
          "delete under a controller reset ended with result %0d", entry.result));
    check(probe.cfs_rise < 0, "CSTS.CFS rose during an ordinary controller reset");
    read_log(entries, written);
    foreach (entries[i]) begin
      check(
          entries[i].event_class != EV_QSC_TIMEOUT && entries[i].event_class != EV_LOST_ACTION && entries[i].level != SEV_FATAL,
          $sformatf("ordinary controller reset logged %s", describe_log(entries[i])));
    end
    $display("measure: CSTS.RDY fell %0d cycles after CC.EN cleared",
             probe.rdy_fall - probe.cc_off_at);

    enable();
    create_queues();
    traffic(3000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// a QID is created again while stale requests of its old epoch still arrive
class sqs_test_recreate_stale extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.late_pct = 100;
    cfg.fetch_axi = 1'b0;
    cfg.rd_latency = 400;
    cfg.read_weight = 1;
    cfg.write_weight = 0;
    cfg.none_weight = 0;
    cfg.desc_max = 3;
    cfg.burst_max = 2;
    cfg.sq_depth = 24;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = num_queues;
    int epoch;
    int ticket;
    int refused;
    int forwarded;
    int counts[NUM_DROP];
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    traffic(3000);
    check(live_of(q) > 0, $sformatf("no command of SQ %0d in flight", q));

    // a create behind the running delete is refused
    epoch = env.fetch.epoch[q];
    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    issue(OP_CREATE_SQ, q, cq_of(q), 0, 0, refused);
    expect_done(refused, RES_REFUSED, 20000, "CREATE_SQ during the delete");
    await(ticket, 60000, entry);
    check(entry.result == RES_OK, $sformatf("DELETE_SQ %0d ended with result %0d", q, entry.result
          ));
    for (int e = ENG_RD0; e < ENG_CQP; e++) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (probe.tag_open[t] > 0 && probe.tag_sq[t] == q && probe.tag_live[t]) begin
          sqs_tb_log::error($sformatf("tag %0d of deleted SQ %0d has bursts open", t, q));
          break;
        end
      end
    end

    // at once again, with the next epoch
    env.fw.create_queue(q, cq_of(q), 1'b0);
    check(
        probe.qctl[$].op == QCTL_ENABLE && probe.qctl[$].qid == q && probe.qctl[$].epoch == (epoch + 1) % 16,
        $sformatf(
        "SQ %0d enabled again with epoch %0d, expected %0d",
        q,
        probe.qctl[$].epoch,
        (epoch + 1) % 16
        ));
    traffic(4000);
    env.drain();
    env.fw.read_drop_counts(counts);
    check(env.cp.late_descs > 0, "no descriptor was sent after its command was released");
    check(counts[DROP_DESC] >= env.cp.late_descs, $sformatf(
          "DROP_CNT DESC is %0d, %0d stale descriptors were sent",
          counts[DROP_DESC],
          env.cp.late_descs
          ));
    forwarded = 0;
    for (int d = 0; d < NUM_DE; d++) begin
      forwarded += env.engines[d].descs_taken;
    end
    check(counts[DROP_DESC] + counts[DROP_DESC_SILENT] == env.cp.descs_sent - forwarded, $sformatf(
          "%0d descriptors sent, %0d forwarded, but DROP_CNT DESC is %0d",
          env.cp.descs_sent,
          forwarded,
          counts[DROP_DESC]
          ));
    expect_abort_count(name);
  endtask
endclass

// four deletes hold every teardown slot while a fifth and a create wait
class sqs_test_slots_full extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b0;
    cfg.rd_latency = 400;
    cfg.rready_pct = 40;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 2;
    cfg.burst_max = 4;
    cfg.sq_depth = 16;
    num_queues = 8;
    num_cqs = 8;
  endfunction

  function int done_index(int ticket);
    foreach (probe.done_reads[i]) begin
      if (probe.done_reads[i].data[7:0] == ticket && probe.done_reads[i].data[11:8] != OP_QUEUE_FAULT) begin
        return i;
      end
    end
    return -1;
  endfunction

  virtual task body();
    int tickets[6];
    int first = -1;
    bit [31:0] status;
    fw_done_t entry;

    if (NUM_IOQ < 9) begin
      sqs_tb_log::error("this test needs at least 9 I/O queues");
      return;
    end
    start();
    bring_up();
    create_queues();
    traffic(3000);
    for (int q = 1; q <= 4; q++) begin
      wait_open(q, 1, 5000);
    end

    // the host ports hold their responses, so no delete can end before all are pushed
    stall_data_engines(2000);
    for (int q = 1; q <= 5; q++) begin
      issue(OP_DELETE_SQ, q, 0, 0, 0, tickets[q-1]);
    end
    issue(OP_CREATE_CQ, 0, 9, 0, 0, tickets[5]);
    read_reg(sqs_fw::REG_FIFO_STATUS, status);
    for (int i = 0; i < 4; i++) begin
      check(!env.fw.done_by_ticket.exists(tickets[i]),
            "a delete ended before the queue of commands was built");
    end
    check(status[3:0] == 2, $sformatf(
          "command FIFO holds %0d with four slots busy, expected 2", status[3:0]));

    for (int i = 0; i < 6; i++) begin
      await(tickets[i], 60000, entry);
      check(entry.result == RES_OK, $sformatf("command %0d ended with result %0d", i, entry.result
            ));
    end
    for (int i = 0; i < 4; i++) begin
      int index = done_index(tickets[i]);
      if (first < 0 || (index >= 0 && index < first)) begin
        first = index;
      end
    end
    check(done_index(tickets[4]) > first, "the fifth delete ended before any of the first four");
    check(done_index(tickets[5]) > first,
          "the create behind the fifth delete ended before a slot was free");

    for (int q = 1; q <= 5; q++) begin
      check(live_of(q) == 0, $sformatf("commands of SQ %0d in flight after its delete", q));
      env.fw.create_queue(q, cq_of(q), 1'b0);
    end
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// delete while tags sit ACTIVE with no burst in flight (design review finding 6)
class sqs_test_delete_idle_tags extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.rd_latency = 60;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 2;
    cfg.early_cpl_pct = 0;
    cfg.sq_depth = 16;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = (NUM_IOQ < 2) ? 1 : 2;
    int ticket;
    int dropped_before[NUM_DROP];
    int dropped_after[NUM_DROP];
    int stale = 0;
    sqs_cmd idle[$];
    bit [STATUS_W-1:0] deleted[$];
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    env.cp.hold_cpl_sq[q] = 1'b1;
    env.fetch.generate_on = 1'b1;
    for (int cycles = 0; cycles < 10000 && idle.size() < 4; cycles++) begin
      env.wait_cycles(1);
      parked_cpls_of(q, idle);
    end
    check(idle.size() >= 4, $sformatf(
          "only %0d tags of SQ %0d reached ACTIVE at count 0", idle.size(), q));
    foreach (idle[i]) begin
      check(idle[i].num_desc > 0 && idle[i].done == idle[i].num_desc,
            "a held completion has descriptors in flight");
    end

    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    await(ticket, 20000, entry);
    check(entry.result == RES_OK, $sformatf(
          "DELETE_SQ %0d with idle tags ended with result %0d", q, entry.result));
    deleted.push_back(status_of(CAUSE_SQ_DELETED));
    expect_ended(idle, deleted, 1'b0, "delete with idle tags");
    check(live_of(q) == 0, $sformatf(
          "%0d commands of SQ %0d in flight after its delete", live_of(q), q));

    // the withheld completion requests are stale now and change nothing
    env.fw.read_drop_counts(dropped_before);
    foreach (idle[i]) begin
      if (stale < 3) begin
        env.cp.cpl_queue.push_back(idle[i]);
        env.cp.cpl_due.push_back(env.cp.now);
        stale++;
      end
    end
    env.wait_cycles(200);
    env.fw.read_drop_counts(dropped_after);
    check(dropped_after[DROP_CPL] - dropped_before[DROP_CPL] == stale, $sformatf(
          "%0d stale completion requests, DROP_CNT CPL rose by %0d",
          stale,
          dropped_after[DROP_CPL] - dropped_before[DROP_CPL]
          ));

    env.cp.release_sq(q);
    env.fw.create_queue(q, cq_of(q), 1'b0);
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// RESET_ENGINE flushes the last descriptors of some tags, then their SQ is deleted
class sqs_test_reset_engine_delete extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  function bit queued_at(int d, int q);
    foreach (env.engines[d].waiting[i]) begin
      if (probe.tag_sq[env.engines[d].waiting[i].tag] == q) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 4;
    cfg.burst_max = 2;
    cfg.eng_depth = 8;
    cfg.wr_latency = 60;
    cfg.sq_depth = 32;
    num_queues = (NUM_IOQ < 2) ? NUM_IOQ : 2;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = 1;
    int d = data_engine(1'b1, 0);
    int ticket;
    int flushed = 0;
    longint started;
    sqs_cmd victims[$];
    bit [STATUS_W-1:0] allowed[$];
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    traffic(2000);
    for (int cycles = 0; cycles < 5000 && !queued_at(d, q); cycles++) begin
      env.wait_cycles(1);
      if (cycles % 8 == 0) begin
        void'(fetch_one(q));
      end
    end
    check(queued_at(d, q), $sformatf("no descriptor of SQ %0d waits at engine %0d", q, d + 1));
    commands_of(q, victims);

    started = now();
    issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
    await(ticket, 20000, entry);
    check(entry.result == RES_OK, $sformatf(
          "RESET_ENGINE %0d ended with result %0d", d, entry.result));
    foreach (probe.edones[i]) begin
      if (probe.edones[i].cycle >= started && probe.edones[i].de == d && probe.edones[i].flushed
          && probe.edones[i].sqid == q) begin
        flushed++;
      end
    end
    check(flushed > 0, $sformatf("the engine reset flushed no descriptor of SQ %0d", q));

    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    await(ticket, 20000, entry);
    check(entry.result == RES_OK, $sformatf(
          "DELETE_SQ %0d after the engine reset ended with result %0d", q, entry.result));
    check(live_of(q) == 0, $sformatf(
          "%0d commands of SQ %0d in flight after its delete", live_of(q), q));
    allowed.push_back(status_of(CAUSE_ENG_RESET));
    allowed.push_back(status_of(CAUSE_SQ_DELETED));
    expect_ended(victims, allowed, 1'b1, "engine reset then delete");
    check(probe.count_status(status_of(CAUSE_ENG_RESET), started, q) > 0,
          "no command ended with the ENG_RESET status");

    env.fw.create_queue(q, cq_of(q), 1'b0);
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// completions on the walked queue while the table is nearly full (design review finding 4)
class sqs_test_walk_churn extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 3;
    cfg.cpl_delay_max = 60;
    cfg.early_cpl_pct = 50;
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 2;
    cfg.fetch_pct = 100;
    cfg.fetch_max = 16;
    cfg.rd_latency = 30;
    cfg.sq_depth = 2 * NUM_TAGS / 8 + 2;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int during = 0;
    int full = 0;
    bit allowed[NUM_Q];

    start();
    bring_up();
    create_queues();
    traffic(2000);
    for (int round = 0; round < 8; round++) begin
      int q = 1 + round % num_queues;
      int ticket;
      longint started;
      fw_done_t entry;

      for (
          int cycles = 0; cycles < 2000 && probe.live_tags() < NUM_TAGS - NUM_TAGS / 16; cycles++
      ) begin
        env.wait_cycles(1);
      end
      if (probe.live_tags() >= NUM_TAGS - NUM_TAGS / 16) begin
        full++;
      end
      started = now();
      issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
      await(ticket, 20000, entry);
      check(entry.result == RES_OK, $sformatf("DELETE_SQ %0d ended with result %0d", q, entry.result
            ));
      check(live_of(q) == 0, $sformatf(
            "%0d commands of SQ %0d in flight after its delete", live_of(q), q));
      allowed = '{default: 1'b0};
      allowed[q] = 1'b1;
      expect_cause_only(CAUSE_SQ_DELETED, allowed, started, "walk under completions");
      foreach (probe.cqes[i]) begin
        if (probe.cqes[i].cycle >= started && probe.cqes[i].sqid == q && env.ledger.cause_of(
                probe.cqes[i].status
            ) < 0) begin
          during++;
        end
      end
      env.fw.create_queue(q, cq_of(q), 1'b0);
    end
    check(full >= 4, $sformatf("the table was nearly full at only %0d of 8 deletes", full));
    check(during > 0, "no normal completion on a queue while its delete ran");
    $display("measure: %0d normal completions on walked queues during their deletes", during);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// ABORT of the newest command of a queue that holds nearly the whole table (finding 13)
class sqs_test_abort_long_list extends sqs_test_directed;
  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 1;
    cfg.fetch_pct = 100;
    cfg.fetch_max = 16;
    cfg.admin_pct = 0;
    cfg.sq_depth = NUM_TAGS - 24;
    num_queues = 1;
    num_cqs = 1;
  endfunction

  virtual task body();
    sqs_cmd list[$];
    sqs_cmd last;
    int ticket;
    int others;
    int held;
    longint started;
    probe_cqe_t cqe;
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    env.cp.hold_sq[1] = 1'b1;
    env.fetch.generate_on = 1'b1;
    for (int cycles = 0; cycles < 20000 && probe.live_tags(1) < NUM_TAGS - 24; cycles += 10) begin
      env.wait_cycles(10);
    end
    check(live_of(1) >= NUM_TAGS - 24, $sformatf("SQ 1 holds only %0d commands", live_of(1)));

    // the other queues run beside it
    cfg.sq_depth = 6;
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
    for (int q = 2; q <= num_queues; q++) begin
      env.fw.create_queue(q, q, 1'b1);
    end
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(3000);

    commands_of(1, list);
    last = list[$];
    held = list.size();
    started = now();
    issue(OP_ABORT, 1, 0, 0, last.cid, ticket);
    await(ticket, 40000, entry);
    check(entry.result == RES_OK, $sformatf(
          "ABORT of the last of %0d commands ended with result %0d", held, entry.result));
    cqe = probe.find_cqe(1, last.cid, started);
    check(cqe.cycle >= 0 && cqe.status == status_of(CAUSE_ABORT_REQ),
          "the last command was not aborted");
    check(live_of(1) == held - 1, $sformatf(
          "SQ 1 holds %0d commands after the abort, expected %0d", live_of(1), held - 1));
    others = probe.count_cqe(started, cqe.cycle, 2, NUM_Q - 1);
    check(NUM_IOQ == 1 || others > 0, "no other queue completed a command during the walk");
    $display(
        "measure: abort of command %0d of SQ 1 completed %0d cycles after its push, %0d other completions",
        held, cqe.cycle - started, others);

    env.cp.release_sq(1);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// RESET_ENGINE on WR2 under traffic
class sqs_test_reset_engine_busy extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.read_weight = 1;
    cfg.write_weight = 2;
    cfg.none_weight = 0;
    cfg.early_cpl_pct = 100;
    cfg.desc_max = 4;
    cfg.burst_max = 3;
    cfg.wgap_pct = 50;
    cfg.wr_latency = 30;
    cfg.eng_depth = 8;
    cfg.sq_depth = 24;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int d = data_engine(1'b1, 2);
    probe_done_t flushed[$];
    bit cut = 1'b0;
    bit retiring = 1'b0;

    start();
    bring_up();
    create_queues();
    traffic(3000);
    for (int attempt = 0; attempt < 6 && !(cut && retiring); attempt++) begin
      int ticket;
      int others = 0;
      longint started = now();
      fw_done_t entry;

      issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
      await(ticket, 20000, entry);
      check(entry.result == RES_OK, $sformatf(
            "RESET_ENGINE %0d ended with result %0d", d, entry.result));
      check(probe.qsc_rise[d+1] >= started && probe.erst_fall[d+1] > probe.qsc_rise[d+1],
            "the engine reset handshake was not seen");
      check(probe.descs_between(d, probe.qsc_rise[d+1] + 1, probe.erst_fall[d+1]) == 0,
            "descriptors taken for the engine while it was held for reset");
      for (int other = 0; other < NUM_DE; other++) begin
        if (other != d) begin
          others += probe.descs_between(other, probe.qsc_rise[d+1], probe.erst_fall[d+1]);
        end
      end
      check(NUM_DE == 1 || others > 0, "no other engine took a descriptor during the engine reset");
      foreach (probe.edones[i]) begin
        if (probe.edones[i].cycle >= started && probe.edones[i].de == d && probe.edones[i].flushed) begin
          flushed.push_back(probe.edones[i]);
          if (probe.edones[i].bursts > 0) begin
            cut = 1'b1;
          end
          if (probe.edones[i].requested) begin
            retiring = 1'b1;
          end
        end
      end
      env.wait_cycles(1000);
    end
    check(cut, "no descriptor was cut short in progress by the engine reset");
    check(retiring, "no RETIRING command had a descriptor flushed by the engine reset");
    $display("measure: %0d descriptors flushed by engine resets", flushed.size());

    env.drain();
    foreach (flushed[i]) begin
      probe_cqe_t cqe = probe.find_cqe(flushed[i].sqid, flushed[i].cid, flushed[i].cycle);
      check(cqe.cycle >= 0 && cqe.status == status_of(CAUSE_ENG_RESET), $sformatf(
            "SQ %0d CID 0x%0h, flushed by the engine reset, completed with status 0x%04h",
            flushed[i].sqid,
            flushed[i].cid,
            cqe.status
            ));
    end
    expect_abort_count(name);
  endtask
endclass

// a read engine stalls during a controller reset until its quiesce times out
class sqs_test_quiesce_timeout extends sqs_test_directed;
  localparam int TIMEOUT = 400;
  localparam int STALL = 3000;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.read_weight = 1;
    cfg.write_weight = 0;
    cfg.none_weight = 0;
    cfg.rd_latency = 100;
    cfg.desc_max = 2;
    cfg.burst_max = 4;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int e = ENG_RD0 + ((NUM_DMA > 1) ? 1 : 0);
    longint stalled;
    longint eligible;
    bit [31:0] irq;
    bit found = 1'b0;
    log_entry_t entries[$];
    int written;

    start();
    bring_up();
    create_queues();
    write_reg(sqs_fw::REG_QSC_TIMEOUT, TIMEOUT);
    traffic(2000);
    for (int cycles = 0; cycles < 5000 && probe.outstanding(e) == 0; cycles++) begin
      env.wait_cycles(1);
    end
    check(probe.outstanding(e) > 0, $sformatf("engine %0d has no burst outstanding", e));

    env.hosts[e].stall(STALL);
    stalled = now();
    env.pcie.disable_ctrl();
    env.pcie.wait_rdy(1'b0, 20000);
    settle();

    eligible = probe.erst_done_rise[ENG_FETCH];
    check(probe.cfs_rise >= 0 && probe.cfs_rise < probe.rdy_fall,
          "CSTS.CFS did not rise before CSTS.RDY fell");
    check(
        eligible >= 0 && probe.cfs_rise - eligible >= TIMEOUT - 2 && probe.cfs_rise - eligible <= TIMEOUT + 40,
        $sformatf(
        "quiesce timeout raised %0d cycles after the read stage became eligible, QSC_TIMEOUT is %0d",
        probe.cfs_rise - eligible,
        TIMEOUT
        ));
    check(probe.erst_rise[e] >= stalled + STALL,
          "the stuck engine was reset before its host port moved again");
    check(probe.erst_open[e] == 0, $sformatf(
          "the stuck engine was reset with %0d bursts open", probe.erst_open[e]));
    check(probe.rdy_fall > probe.erst_rise[e], "CSTS.RDY fell before the stuck engine was reset");
    check(vif.o_csts_cfs === 1'b0, "CSTS.CFS still set after the controller reset ended");
    $display(
        "measure: timeout %0d cycles after eligible, stuck engine reset %0d cycles after the stall, RDY fell %0d cycles after CC.EN",
        probe.cfs_rise - eligible, probe.erst_rise[e] - stalled, probe.rdy_fall - probe.cc_off_at);

    env.fw.read_ok(sqs_fw::REG_IRQ_STATUS, irq);
    check(irq[2], "IRQ_STATUS.FATAL not set by the quiesce timeout");
    read_log(entries, written);
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_QSC_TIMEOUT) begin
        found = 1'b1;
        check(entries[i].level == SEV_FATAL && entries[i].source == e, $sformatf(
              "quiesce timeout logged as %s", describe_log(entries[i])));
      end
    end
    check(found, "no QSC_TIMEOUT entry in the log");

    ctrl_resets++;
    env.wait_cycles(10);
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    enable();
    create_queues();
    traffic(2000);
    env.drain();
  endtask
endclass

// FLR or NSSR while RESET_ENGINE waits for a stalled engine
class sqs_test_host_reset_engine_reset extends sqs_test_directed;
  string kind;

  function new(string name, string kind);
    super.new(name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 2;
    cfg.burst_max = 3;
    cfg.sq_depth = 16;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int d = data_engine(1'b1, 0);
    int ticket;
    longint stalled;
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    traffic(2000);
    for (int cycles = 0; cycles < 5000 && probe.outstanding(d + 1) == 0; cycles++) begin
      env.wait_cycles(1);
    end
    env.hosts[d+1].stall(1500);
    stalled = now();
    issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
    for (int cycles = 0; cycles < 500 && !vif.o_qsc_req[d+1]; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_qsc_req[d+1] === 1'b1, "RESET_ENGINE raised no quiesce request");
    env.wait_cycles(50);
    check(!env.fw.done_by_ticket.exists(ticket), "RESET_ENGINE done while its engine is stalled");

    host_reset(kind);
    await(ticket, 2000, entry);
    check(entry.result == RES_FLUSHED, $sformatf(
          "RESET_ENGINE under %s ended with result %0d", kind, entry.result));
    check(probe.erst_open[d+1] == 0, "the stalled engine was reset with bursts open");
    check(probe.rdy_fall >= stalled + 1500,
          "CSTS.RDY fell while the stalled engine still had bursts open");

    env.wait_cycles(10);
    enable();
    create_queues();
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// every tag QUEUED on one SQ with an insert waiting, then a delete or a controller reset
class sqs_test_full_table extends sqs_test_directed;
  bit by_reset;

  function new(string name, bit by_reset);
    super.new(name);
    this.by_reset = by_reset;
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 2;
    cfg.fetch_pct = 100;
    cfg.fetch_max = 8;
    cfg.admin_pct = 0;
    cfg.sq_depth = NUM_TAGS + 16;
    num_queues = 1;
    num_cqs = 1;
  endfunction

  virtual task body();
    int waiting = 0;
    int ticket;
    int taken = 0;
    longint started;
    sqs_cmd victims[$];
    bit [STATUS_W-1:0] deleted[$];
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    env.cp.hold_sq[1] = 1'b1;
    env.fetch.generate_on = 1'b1;
    for (int cycles = 0; cycles < 20000 && waiting < 20; cycles++) begin
      env.wait_cycles(1);
      waiting = (vif.i_ins_valid && !vif.o_ins_ready) ? waiting + 1 : 0;
    end
    check(waiting >= 20, "no insert waiting for a tag");
    check(probe.live_tags(1) == NUM_TAGS, $sformatf(
          "%0d tags live on SQ 1, expected all %0d", probe.live_tags(1), NUM_TAGS));
    commands_of(1, victims);
    started = now();

    if (by_reset) begin
      host_reset("cc_en");
      foreach (probe.inserts[i]) begin
        if (probe.inserts[i].cycle > started) begin
          taken++;
          check(!probe.inserts[i].ok, "an insert was accepted during the controller reset");
        end
      end
      check(taken > 0, "the waiting insert was not taken during the controller reset");
      env.wait_cycles(10);
      enable();
      create_queues();
    end else begin
      issue(OP_DELETE_SQ, 1, 0, 0, 0, ticket);
      await(ticket, 20000, entry);
      check(entry.result == RES_OK, $sformatf(
            "DELETE_SQ 1 on a full table ended with result %0d", entry.result));
      foreach (probe.inserts[i]) begin
        if (probe.inserts[i].cycle > started && probe.inserts[i].cycle <= probe.fack_at[1]) begin
          taken++;
          check(probe.inserts[i].ok, "an insert before the fence acknowledge was refused");
        end
      end
      check(taken > 0, "the waiting insert was not taken before the fence acknowledge");
      deleted.push_back(status_of(CAUSE_SQ_DELETED));
      expect_ended(victims, deleted, 1'b0, "delete of a full table");
      check(live_of(1) == 0, $sformatf("%0d commands of SQ 1 in flight after its delete", live_of(1)
            ));
      env.fw.create_queue(1, 1, 1'b0);
    end
    cfg.sq_depth = 16;
    env.cp.release_sq(1);
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// DELETE_CQ reports done only after the B responses of the completions posted to it
class sqs_test_delete_cq_unwritten extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.wr_latency = 600;
    cfg.cqp_bursts = 32;
    cfg.read_weight = 1;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.sq_depth = 16;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = num_queues;
    int ticket;
    int unwritten;
    longint pushed;
    longint written = -1;
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    traffic(3000);
    run_op(OP_DELETE_SQ, q, 0, 0, 0, RES_OK, 60000);

    unwritten = probe.cqe_per_cq[q] - probe.b_per_cq[q];
    check(unwritten > 0, $sformatf("no completion to CQ %0d unwritten when its delete starts", q));
    pushed = now();
    issue(OP_DELETE_CQ, 0, q, 0, 0, ticket);
    await(ticket, 20000, entry);
    check(entry.result == RES_OK, $sformatf("DELETE_CQ %0d ended with result %0d", q, entry.result
          ));
    foreach (probe.fw_irq_rise[i]) begin
      if (written < 0 && probe.fw_irq_rise[i] > pushed) begin
        written = probe.fw_irq_rise[i];
      end
    end
    check(written > probe.last_b_cq[q], $sformatf(
          "DELETE_CQ %0d done at cycle %0d, its last B came at %0d", q, written, probe.last_b_cq[q]
          ));
    check(probe.cqe_per_cq[q] == probe.b_per_cq[q],
          "completions to the deleted CQ still unwritten after its delete");
    $display(
        "measure: %0d completions unwritten at DELETE_CQ, done %0d cycles after the push, %0d after the last B",
        unwritten, written - pushed, written - probe.last_b_cq[q]);

    env.fw.create_queue(q, q, 1'b1);
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// normal shutdown waits for completions that are posted but not yet written
class sqs_test_shutdown_unwritten extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.wr_latency = 600;
    cfg.cqp_bursts = 32;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 1;
    cfg.sq_depth = 16;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    longint last_b = -1;
    longint last_cqe;
    int posted = 0;
    int written = 0;

    start();
    bring_up();
    create_queues();
    traffic(3000);
    env.pcie.shutdown(1'b0);
    for (int cycles = 0; cycles < 100000 && vif.o_csts_shst !== SHST_COMPLETE; cycles++) begin
      env.wait_cycles(1);
    end
    settle();
    check(vif.o_csts_shst === SHST_COMPLETE, "normal shutdown did not complete");
    check(vif.o_csts_rdy === 1'b1 && vif.o_csts_cfs === 1'b0,
          "shutdown changed CSTS.RDY or CSTS.CFS");
    check(env.ledger.count() == 0, $sformatf(
          "shutdown complete with %0d commands in flight", env.ledger.count()));
    for (int q = 0; q < NUM_Q; q++) begin
      posted += probe.cqe_per_cq[q];
      written += probe.b_per_cq[q];
      if (probe.last_b_cq[q] > last_b) begin
        last_b = probe.last_b_cq[q];
      end
    end
    last_cqe = probe.cqes[$].cycle;
    check(posted == written, $sformatf(
          "shutdown complete with %0d completions unwritten", posted - written));
    check(probe.shst_done_at > last_b, "SHST complete before the last completion was written");
    check(last_b - last_cqe >= 400, "the last completion was written too soon to test the wait");
    $display(
        "measure: last completion taken %0d cycles before SHST complete, last B %0d cycles before",
        probe.shst_done_at - last_cqe, probe.shst_done_at - last_b);

    host_reset("cc_en");
    enable();
    create_queues();
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_teardown_test(string name);
  case (name)
    "delete_busy": begin
      sqs_test_delete_busy test = new(name);
      return test;
    end
    "delete_half_fetch": begin
      sqs_test_delete_half_fetch test = new(name);
      return test;
    end
    "abort_mid_burst": begin
      sqs_test_abort_mid_burst test = new(name);
      return test;
    end
    "reset_during_delete": begin
      sqs_test_reset_during_delete test = new(name);
      return test;
    end
    "recreate_stale": begin
      sqs_test_recreate_stale test = new(name);
      return test;
    end
    "slots_full": begin
      sqs_test_slots_full test = new(name);
      return test;
    end
    "delete_idle_tags": begin
      sqs_test_delete_idle_tags test = new(name);
      return test;
    end
    "reset_engine_delete": begin
      sqs_test_reset_engine_delete test = new(name);
      return test;
    end
    "walk_churn": begin
      sqs_test_walk_churn test = new(name);
      return test;
    end
    "abort_long_list": begin
      sqs_test_abort_long_list test = new(name);
      return test;
    end
    "reset_engine_busy": begin
      sqs_test_reset_engine_busy test = new(name);
      return test;
    end
    "quiesce_timeout": begin
      sqs_test_quiesce_timeout test = new(name);
      return test;
    end
    "flr_engine_reset": begin
      sqs_test_host_reset_engine_reset test = new(name, "flr");
      return test;
    end
    "nssr_engine_reset": begin
      sqs_test_host_reset_engine_reset test = new(name, "nssr");
      return test;
    end
    "full_table_delete": begin
      sqs_test_full_table test = new(name, 1'b0);
      return test;
    end
    "full_table_reset": begin
      sqs_test_full_table test = new(name, 1'b1);
      return test;
    end
    "delete_cq_unwritten": begin
      sqs_test_delete_cq_unwritten test = new(name);
      return test;
    end
    "shutdown_unwritten": begin
      sqs_test_shutdown_unwritten test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
