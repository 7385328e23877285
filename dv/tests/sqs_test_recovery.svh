// queue faults pile up while every teardown slot waits on stalled bursts
class sqs_test_queue_fault_backlog extends sqs_test_event_base;
  localparam int Q_LIMIT = 1000;
  localparam int STALL = 5000;
  localparam int QUEUES = 8;
  localparam int SLOTS = 4;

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
  task faulted_queues(int since, output int order[$]);
    log_entry_t entries[$];
    bit seen[int];
    read_new_log(since, entries);
    order.delete();
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_Q_WDG && !seen.exists(entries[i].id)) begin
        seen[entries[i].id] = 1'b1;
        order.push_back(entries[i].id);
      end
    end
  endtask

  function int fault_entries(int qid);
    int count = 0;
    foreach (env.fw.unsolicited[i]) begin
      if (env.fw.unsolicited[i].op == OP_QUEUE_FAULT && env.fw.unsolicited[i].qid == qid) begin
        count++;
        check(env.fw.unsolicited[i].ticket == 0 && env.fw.unsolicited[i].result == RES_OK,
              $sformatf(
              "QUEUE_FAULT entry of SQ %0d with ticket %0d and result %0d",
              qid,
              env.fw.unsolicited[i].ticket,
              env.fw.unsolicited[i].result
              ));
      end
    end
    return count;
  endfunction

  virtual task body();
    int written;
    int order[$];
    int waiting;
    sqs_cmd commands[NUM_Q][$];

    if (num_queues < SLOTS + 3) begin
      check(1'b0, $sformatf(
            "%0d I/O queues, %0d needed to queue faults behind busy slots", num_queues, SLOTS + 3));
      return;
    end

    start();
    bring_up();
    write_reg(sqs_fw::REG_Q_WDG, Q_LIMIT);
    create_queues();
    traffic(2000);
    for (int q = 1; q <= num_queues; q++) begin
      wait_open(q, 1, 5000);
    end

    // every SQ stops completing at once
    log_pointer(written);
    env.fw.unsolicited.delete();
    stall_data_engines(STALL);
    env.fetch.generate_on = 1'b0;

    // four teardowns hold the slots and the rest wait as pending faults
    for (int cycles = 0; cycles < STALL - 500 && order.size() < num_queues; cycles += 50) begin
      env.wait_cycles(50);
      faulted_queues(written, order);
    end
    check(vif.o_csts_cfs === 1'b0, "CSTS.CFS set by queue watchdog events");
    check(env.fw.unsolicited.size() == 0, $sformatf(
          "%0d teardowns ended while their bursts were stalled", env.fw.unsolicited.size()));
    waiting = order.size() - SLOTS;
    $display("measure: %0d queue faults raised during the stall, %0d waiting for a slot",
             order.size(), waiting);
    check(waiting >= 3, $sformatf("only %0d queue faults waited for a slot, 3 wanted", waiting));
    for (int q = 1; q <= num_queues; q++) begin
      commands_of(q, commands[q]);
    end
    write_reg(sqs_fw::REG_Q_WDG, 0);

    // the stall ends, the slots free up and take the waiting faults
    for (int cycles = 0; cycles < 40000; cycles += 50) begin
      if (env.fw.unsolicited.size() >= order.size()) begin
        break;
      end
      env.wait_cycles(50);
    end
    foreach (order[i]) begin
      int count = fault_entries(order[i]);
      check(count == 1, $sformatf(
            "SQ %0d: %0d QUEUE_FAULT done entries, one expected", order[i], count));
    end
    check(vif.o_csts_cfs === 1'b0, "CSTS.CFS set after the queue faults");

    // each faulted SQ ended every command and takes a new create
    env.wait_cycles(500);
    foreach (order[i]) begin
      int q = order[i];
      bit [STATUS_W-1:0] statuses[$] = '{status_of(CAUSE_QUEUE_FAULT)};
      expect_ended(commands[q], statuses, 1'b1, $sformatf("SQ %0d after its queue fault", q));
      env.fw.create_queue(q, cq_of(q), 1'b0);
    end
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// RESET_ENGINE on a read engine whose host port stalls past QSC_TIMEOUT
class sqs_test_reset_engine_timeout extends sqs_test_event_base;
  localparam int TIMEOUT = 300;
  localparam int STALL = 2000;

  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.rd_latency = 60;
    cfg.desc_max = 2;
    cfg.burst_max = 3;
  endfunction

  virtual task body();
    int d = data_engine(1'b0, 0);
    int e = d + 1;
    int ticket;
    int written;
    longint issued;
    longint stalled;
    fw_done_t entry;
    log_entry_t found;
    bit ok;

    start();
    bring_up();
    create_queues();
    write_reg(sqs_fw::REG_QSC_TIMEOUT, TIMEOUT);
    traffic(2000);
    for (int cycles = 0; cycles < 5000 && probe.outstanding(e) == 0; cycles++) begin
      env.wait_cycles(1);
    end
    check(probe.outstanding(e) > 0, $sformatf("engine %0d has no burst outstanding", e));

    log_pointer(written);
    env.hosts[e].stall(STALL);
    stalled = now();
    issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
    issued = now();
    for (int cycles = 0; cycles < 500 && !vif.o_qsc_req[e]; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_qsc_req[e] === 1'b1, "RESET_ENGINE raised no quiesce request");

    // the drain times out while the bursts are held by the host port
    wait_cfs(TIMEOUT + 400);
    check(vif.o_csts_cfs === 1'b1, $sformatf(
          "CSTS.CFS low %0d cycles after the engine quiesce started, QSC_TIMEOUT is %0d",
          now() - probe.qsc_rise[e],
          TIMEOUT
          ));
    check(probe.cfs_rise - probe.qsc_rise[e] >= TIMEOUT - 2, $sformatf(
          "CSTS.CFS rose %0d cycles after the engine quiesce started, QSC_TIMEOUT is %0d",
          probe.cfs_rise - probe.qsc_rise[e],
          TIMEOUT
          ));
    find_entry(written, EV_QSC_TIMEOUT, -1, found, ok);
    check(ok && found.level == SEV_FATAL && found.source == e, ok ? $sformatf(
          "quiesce timeout logged as %s", describe_log(found)) : "no QSC_TIMEOUT entry in the log");

    // no reset reaches the engine while its bursts are held
    env.wait_cycles(int'(stalled + STALL - now()) + 200);
    check(
        probe.erst_rise[e] < issued || probe.erst_rise[e] >= stalled + STALL, $sformatf(
        "engine %0d reset %0d cycles into a %0d-cycle stall", e, probe.erst_rise[e] - stalled, STALL
        ));
    check(probe.erst_open[e] == 0, $sformatf(
          "engine %0d reset with %0d bursts open", e, probe.erst_open[e]));

    // the timed-out reset holds its phase until a controller reset flushes it
    check(!env.fw.done_by_ticket.exists(ticket), $sformatf(
          "RESET_ENGINE %0d ended before the controller reset that follows its timeout", d));
    recover();
    await(ticket, 2000, entry);
    check(entry.result == RES_FLUSHED, $sformatf(
          "RESET_ENGINE %0d after a quiesce timeout ended with result %0d, expected FLUSHED", d,
          entry.result));
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_recovery_test(string name);
  case (name)
    "queue_fault_backlog": begin
      sqs_test_queue_fault_backlog test = new(name);
      return test;
    end
    "reset_engine_timeout": begin
      sqs_test_reset_engine_timeout test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
