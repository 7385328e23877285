// queue faults held back behind four busy teardown slots, so that their pick
// takes turns with the head of the command FIFO
class sqs_test_fault_wait extends sqs_test_event_base;
  localparam int Q_LIMIT = 1000;
  localparam int STALL = 5000;
  localparam int QUEUES = 8;
  localparam int SLOTS = 4;

  int written;
  int order[$];

  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.admin_pct = 0;
    cfg.none_weight = 0;
    cfg.fetch_pct = 30;
    cfg.sq_depth = 8;
    num_queues = (NUM_IOQ < QUEUES) ? NUM_IOQ : QUEUES;
    num_cqs = num_queues;
  endfunction

  // SQs with a queue watchdog entry in the log since the pointer, in log order
  task faulted_queues(output int found[$]);
    log_entry_t entries[$];
    bit seen[int];
    read_new_log(written, entries);
    found.delete();
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_Q_WDG && !seen.exists(entries[i].id)) begin
        seen[entries[i].id] = 1'b1;
        found.push_back(entries[i].id);
      end
    end
  endtask

  // every SQ stops completing until enough faults wait behind the slots
  task hold_faults(int waiting);
    log_pointer(written);
    env.fw.unsolicited.delete();
    stall_data_engines(STALL);
    env.fetch.generate_on = 1'b0;
    for (int cycles = 0; cycles < STALL - 1000 && order.size() < SLOTS + waiting; cycles += 50) begin
      env.wait_cycles(50);
      faulted_queues(order);
    end
    check(order.size() >= SLOTS + waiting, $sformatf(
          "%0d queue faults raised during the stall, %0d wanted", order.size(), SLOTS + waiting));
    check(env.fw.unsolicited.size() == 0, $sformatf(
          "%0d teardowns ended while their bursts were stalled", env.fw.unsolicited.size()));
  endtask

  // the stall ends and the slots take the waiting faults, all but the given number
  task release_faults(int dropped);
    write_reg(sqs_fw::REG_Q_WDG, 0);
    env.wait_cycles(100);
    faulted_queues(order);
    for (int cycles = 0; cycles < 40000 && env.fw.unsolicited.size() < order.size() - dropped;
         cycles += 50) begin
      env.wait_cycles(50);
    end
    check(env.fw.unsolicited.size() >= order.size() - dropped, $sformatf(
          "%0d QUEUE_FAULT done entries, %0d expected", env.fw.unsolicited.size(),
          order.size() - dropped));
    check(vif.o_csts_cfs === 1'b0, "CSTS.CFS set after the queue faults");
  endtask

  task set_up();
    start();
    bring_up();
    write_reg(sqs_fw::REG_Q_WDG, Q_LIMIT);
    create_queues();
    traffic(2000);
    for (int q = 1; q <= num_queues; q++) begin
      wait_open(q, 1, 5000);
    end
  endtask

  // faulted SQs are created again and carry traffic
  task finish();
    env.wait_cycles(500);
    foreach (order[i]) begin
      env.fw.create_queue(order[i], cq_of(order[i]), 1'b0);
    end
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// DELETE_CQ reaches its bound-SQ check while a queue fault holds every other turn
class sqs_test_fault_wait_delete_cq extends sqs_test_fault_wait;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    int spare = num_queues + 1;
    int tickets[$];
    int ticket;
    fw_done_t entry;

    if (num_queues < SLOTS + 2 || NUM_IOQ <= num_queues) begin
      check(1'b0, $sformatf("%0d I/O queues, %0d needed", NUM_IOQ, SLOTS + 3));
      return;
    end
    set_up();
    run_op(OP_CREATE_CQ, 0, spare, 0, 0, RES_OK);
    hold_faults(2);

    // a CQ with no SQ and one whose SQ waits for its fault to be taken
    issue(OP_DELETE_CQ, 0, spare, 0, 0, ticket);
    tickets.push_back(ticket);
    issue(OP_DELETE_CQ, 0, cq_of(order[SLOTS]), 0, 0, ticket);
    tickets.push_back(ticket);
    foreach (tickets[i]) begin
      await(tickets[i], 2000, entry);
    end
    check(env.fw.unsolicited.size() == 0, "a queue fault was taken before the stall ended");

    release_faults(0);
    finish();
  endtask
endclass

// DELETE_SQ of an SQ whose queue fault waits for a slot: the delete waits at
// the head of the FIFO, and the fault finds its SQ no longer active
class sqs_test_fault_wait_delete_sq extends sqs_test_fault_wait;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    int victim;
    int ticket;
    fw_done_t entry;

    if (num_queues < SLOTS + 2) begin
      check(1'b0, $sformatf("%0d I/O queues, %0d needed", num_queues, SLOTS + 2));
      return;
    end
    set_up();
    hold_faults(2);
    victim = order[order.size()-1];
    issue(OP_DELETE_SQ, victim, 0, 0, 0, ticket);
    env.wait_cycles(200);
    check(!env.fw.done_by_ticket.exists(ticket), $sformatf(
          "DELETE_SQ of SQ %0d ended while every slot was busy", victim));

    release_faults(1);
    await(ticket, 40000, entry);
    finish();
  endtask
endclass

// data engines that present a read and a write burst with one tag in one cycle
class sqs_test_tap_pairs extends sqs_test_directed;
  int pairs[NUM_ENG];

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.eng_both_ways = 1'b1;
    cfg.fetch_pct = 30;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 2;
    cfg.burst_max = 4;
    cfg.rd_latency = 40;
    cfg.arready_pct = 100;
    cfg.awready_pct = 100;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  // address handshakes of one ID on both channels of a data engine, with no
  // burst of that ID open on the engine before
  task count_pairs();
    int open[int];
    forever begin
      @(posedge vif.i_clk);
      for (int e = ENG_RD0; e < ENG_CQP; e++) begin
        bit ar = vif.i_tap_arvalid[e] && vif.i_tap_arready[e];
        bit aw = vif.i_tap_awvalid[e] && vif.i_tap_awready[e];
        int ar_key = (e << 16) | int'(vif.i_tap_arid[e]);
        int aw_key = (e << 16) | int'(vif.i_tap_awid[e]);
        if (ar && aw && ar_key == aw_key && !open.exists(ar_key)) begin
          pairs[e]++;
        end
        if (ar) begin
          open[ar_key] = open.exists(ar_key) ? open[ar_key] + 1 : 1;
        end
        if (aw) begin
          open[aw_key] = open.exists(aw_key) ? open[aw_key] + 1 : 1;
        end
        if (vif.i_tap_rvalid[e] && vif.i_tap_rready[e] && vif.i_tap_rlast[e]) begin
          close(open, (e << 16) | int'(vif.i_tap_rid[e]));
        end
        if (vif.i_tap_bvalid[e] && vif.i_tap_bready[e]) begin
          close(open, (e << 16) | int'(vif.i_tap_bid[e]));
        end
      end
    end
  endtask

  function void close(ref int counts[int], input int key);
    if (counts.exists(key)) begin
      counts[key]--;
      if (counts[key] == 0) begin
        counts.delete(key);
      end
    end
  endfunction

  virtual task body();
    start();
    fork
      count_pairs();
    join_none
    bring_up();
    create_queues();
    traffic(5000);
    env.drain();
    for (int e = ENG_RD0; e < ENG_CQP; e++) begin
      $display("measure: engine %0d, %0d read and write pairs of a new ID", e, pairs[e]);
    end
    check(pairs[ENG_RD0] > 0 && pairs[ENG_CQP-1] > 0,
          "no read and write pair of a new ID on the first read or the last write engine");
  endtask
endclass

// queue faults and deletes from both command sources wait for a teardown slot,
// and slots freed one at a time in cycles of either parity go to the two sides
// in turn
class sqs_test_qf_turn extends sqs_test_directed;
  localparam int SLOTS = 4;
  localparam int WAITING = 3;
  localparam int QUEUES = SLOTS + 2 * WAITING;
  localparam int LIMIT = 4000;

  int fault_q[WAITING];
  int delete_q[WAITING];
  int hw_q;

  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b1;
    cfg.fetch_pct = 20;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 1;
    cfg.desc_max = 1;
    cfg.burst_max = 2;
    cfg.rd_latency = 40;
    cfg.sq_depth = 8;
    cfg.fack_delay_max = 0;
    cfg.qctl_ready_pct = 100;
    cfg.msix_permille = 0;
    num_queues = QUEUES;
    num_cqs = QUEUES;
  endfunction

  function bit is_fault_q(int q);
    foreach (fault_q[i]) begin
      if (fault_q[i] == q) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // SQs fenced on the queue-control stream since an index of the probe's record
  function void fences_since(int from, output int found[$]);
    found.delete();
    for (int i = from; i < probe.qctl.size(); i++) begin
      if (probe.qctl[i].op == QCTL_FENCE) begin
        found.push_back(probe.qctl[i].qid);
      end
    end
  endfunction

  // The fetch engine model acknowledges a fence only once no fetch of the SQ is
  // in progress, so one counted in progress holds the teardown at its fence.
  function void hold_fence(int q);
    env.fetch.in_progress[q]++;
  endfunction

  function void release_fence(int q);
    env.fetch.in_progress[q]--;
  endfunction

  task wait_fences(int from, int wanted, output int found[$]);
    for (int cycles = 0; cycles < LIMIT; cycles++) begin
      fences_since(from, found);
      if (found.size() >= wanted) begin
        break;
      end
      env.wait_cycles(1);
    end
    fences_since(from, found);
  endtask

  // a SLVERR on a fetch read names the SQ and becomes a queue fault
  task fault_by_fetch(int q);
    int written;
    bit seen = 1'b0;
    log_pointer(written);
    env.hosts[ENG_FETCH].slverr_permille = 1000;
    check(fetch_one(q), $sformatf("no fetch started on SQ %0d", q));
    for (int cycles = 0; cycles < LIMIT && env.fetch.fetching.num() > 0; cycles++) begin
      env.wait_cycles(1);
    end
    env.hosts[ENG_FETCH].slverr_permille = 0;
    env.wait_cycles(50);
    begin
      log_entry_t entries[$];
      read_new_log(written, entries);
      foreach (entries[i]) begin
        if (entries[i].event_class == EV_SLVERR && entries[i].qid_kind && entries[i].id == q) begin
          seen = 1'b1;
        end
      end
    end
    check(seen, $sformatf("no SLVERR logged for the fetch of SQ %0d", q));
  endtask

  // frees the slot of one SQ in a cycle of the given parity and returns the SQ
  // whose teardown took it
  task free_slot(int q, int parity, output int taker);
    int from = probe.qctl.size();
    int found[$];
    string side;
    while (now() % 2 != parity) begin
      env.wait_cycles(1);
    end
    release_fence(q);
    wait_fences(from, 1, found);
    env.wait_cycles(200);
    fences_since(from, found);
    taker = -1;
    if (found.size() != 1) begin
      check(1'b0, $sformatf("%0d teardowns started after the slot of SQ %0d was freed, one expected",
                            found.size(), q));
    end else begin
      taker = found[0];
    end
    if (is_fault_q(taker)) begin
      side = "queue fault";
    end else if (taker == hw_q) begin
      side = "hardware command";
    end else begin
      side = "firmware command";
    end
    $display("measure: slot of SQ %0d freed on parity %0d, taken by SQ %0d (%s)", q, parity, taker,
             side);
  endtask

  virtual task body();
    int tickets[int];
    int ticket;
    int found[$];
    int taker;
    int parities[2*WAITING] = '{0, 1, 1, 0, 0, 1};
    int frees[$];
    int next_delete = 0;
    sqs_hcmd hw_delete;
    fw_done_t entry;

    if (NUM_IOQ < QUEUES) begin
      check(1'b0, $sformatf("%0d I/O queues, %0d needed", NUM_IOQ, QUEUES));
      return;
    end
    // The firmware FIFO is taken last before the slots run out, so the
    // hardware port goes first among the commands, then the FIFO in order.
    for (int i = 0; i < WAITING; i++) begin
      fault_q[i] = SLOTS + 1 + i;
    end
    hw_q = SLOTS + WAITING + 2;
    delete_q = '{hw_q, SLOTS + WAITING + 1, SLOTS + WAITING + 3};

    start();
    bring_up();
    create_queues();
    traffic(1500);
    env.fetch.generate_on = 1'b0;
    for (int cycles = 0; cycles < 20000 && env.ledger.count() > 0; cycles++) begin
      env.wait_cycles(1);
    end
    check(env.ledger.count() == 0, "commands still in flight before the slots were filled");
    for (int q = 1; q <= QUEUES; q++) begin
      hold_fence(q);
    end

    // four slow deletes take every slot
    begin
      int from = probe.qctl.size();
      for (int q = 1; q <= SLOTS; q++) begin
        issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
        tickets[q] = ticket;
      end
      wait_fences(from, SLOTS, found);
      check(found.size() == SLOTS, $sformatf("%0d of %0d deletes started", found.size(), SLOTS));
    end

    // queue faults, then deletes at the head of the FIFO, all waiting for a slot
    begin
      int from = probe.qctl.size();
      foreach (fault_q[i]) begin
        fault_by_fetch(fault_q[i]);
      end
      foreach (delete_q[i]) begin
        if (delete_q[i] == hw_q) begin
          hw_delete = env.vqm.issue(OP_DELETE_SQ, hw_q, 0);
        end else begin
          issue(OP_DELETE_SQ, delete_q[i], 0, 0, 0, ticket);
          tickets[delete_q[i]] = ticket;
        end
      end
      env.wait_cycles(300);
      fences_since(from, found);
      check(found.size() == 0, $sformatf("%0d teardowns started with every slot busy", found.size()));
      check(env.fw.unsolicited.size() == 0, "a queue fault ended with every slot busy");
    end

    // A command was taken last, so the queue faults go first. Each later slot
    // goes to the other side.
    for (int q = 1; q <= SLOTS; q++) begin
      frees.push_back(q);
    end
    for (int i = 0; i < 2 * WAITING; i++) begin
      bit fault_turn = (i % 2 == 0);
      free_slot(frees[i], parities[i], taker);
      if (taker < 0) begin
        break;
      end
      check(is_fault_q(taker) == fault_turn, $sformatf(
            "slot %0d went to SQ %0d, but the %s had the turn", i, taker,
            fault_turn ? "queue faults" : "commands"));
      if (!is_fault_q(taker)) begin
        check(taker == delete_q[next_delete], $sformatf(
              "the delete of SQ %0d started before that of SQ %0d", taker, delete_q[next_delete]));
        next_delete++;
      end
      frees.push_back(taker);
    end

    // every teardown ends, the SQs come back and carry traffic
    for (int q = 1; q <= QUEUES; q++) begin
      release_fence(q);
    end
    foreach (tickets[q]) begin
      await(tickets[q], 40000, entry);
      check(entry.result == RES_OK, $sformatf("DELETE_SQ of SQ %0d ended with result %0d", q,
                                              entry.result));
    end
    for (int cycles = 0; cycles < 40000 && !hw_delete.done; cycles++) begin
      env.wait_cycles(1);
    end
    check(hw_delete.done && hw_delete.result == RES_OK, $sformatf(
          "%s ended with result %0d", hw_delete.name(), hw_delete.result));
    for (int cycles = 0; cycles < 40000 && env.fw.unsolicited.size() < WAITING; cycles++) begin
      env.wait_cycles(1);
    end
    check(env.fw.unsolicited.size() == WAITING, $sformatf(
          "%0d QUEUE_FAULT done entries, %0d expected", env.fw.unsolicited.size(), WAITING));
    foreach (env.fw.unsolicited[i]) begin
      check(is_fault_q(env.fw.unsolicited[i].qid) && env.fw.unsolicited[i].result == RES_OK,
            $sformatf("QUEUE_FAULT entry for SQ %0d with result %0d", env.fw.unsolicited[i].qid,
                      env.fw.unsolicited[i].result));
    end
    env.wait_cycles(200);
    for (int q = 1; q <= QUEUES; q++) begin
      env.fw.create_queue(q, cq_of(q), 1'b0);
    end
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_waits_test(string name);
  case (name)
    "fault_wait_delete_cq": begin
      sqs_test_fault_wait_delete_cq test = new(name);
      return test;
    end
    "fault_wait_delete_sq": begin
      sqs_test_fault_wait_delete_sq test = new(name);
      return test;
    end
    "tap_pairs": begin
      sqs_test_tap_pairs test = new(name);
      return test;
    end
    "qf_turn": begin
      sqs_test_qf_turn test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
