// hardware commands, completion drops, containment and the event stream
class sqs_test_vqm_base extends sqs_test_event_base;
  function new(string name);
    super.new(name);
  endfunction

  function sqs_hcmd hw_issue(fw_op_e op, int sqid, int cqid, int delay = 0);
    return env.vqm.issue(op, sqid, cqid, delay);
  endfunction

  task hw_wait(sqs_hcmd cmd, int limit = 20000);
    for (int cycles = 0; cycles < limit && !cmd.done; cycles++) begin
      env.wait_cycles(1);
    end
    check(cmd.done, $sformatf("%s not done after %0d cycles", cmd.name(), limit));
  endtask

  // op, result and QID of the done entry as the command table gives them
  function void hw_check(sqs_hcmd cmd, fw_result_e expected);
    int qid = 0;
    if (cmd.op inside {OP_CREATE_CQ, OP_DELETE_CQ}) begin
      qid = cmd.cqid;
    end else if (cmd.op inside {OP_CREATE_SQ, OP_DELETE_SQ, OP_ABORT}) begin
      qid = cmd.sqid;
    end
    if (!cmd.done) begin
      return;
    end
    check(cmd.result == expected, $sformatf("%s ended %0d, expected %s", cmd.name(), cmd.result,
                                            expected.name()));
    check(cmd.op_seen == cmd.op, $sformatf("%s: done entry carries op %0d", cmd.name(), cmd.op_seen));
    if (expected != RES_FLUSHED) begin
      check(cmd.qid == qid, $sformatf("%s: done entry carries QID %0d, expected %0d", cmd.name(),
                                      cmd.qid, qid));
    end
  endfunction

  task hw_expect(fw_op_e op, int sqid, int cqid, fw_result_e expected, int limit = 20000);
    sqs_hcmd cmd = hw_issue(op, sqid, cqid);
    hw_wait(cmd, limit);
    hw_check(cmd, expected);
  endtask

  task hw_create_queues();
    for (int q = 1; q <= num_cqs; q++) begin
      hw_expect(OP_CREATE_CQ, 0, q, RES_OK);
    end
    for (int q = 1; q <= num_queues; q++) begin
      hw_expect(OP_CREATE_SQ, q, cq_of(q), RES_OK);
      queue_live[q] = 1'b1;
    end
  endtask

  // every SQ of the list with a burst open at once, then the data engines stalled
  task stall_open(int sqids[$], int limit);
    int missing = sqids.size();
    for (int cycles = 0; cycles < limit && missing > 0; cycles++) begin
      missing = 0;
      foreach (sqids[i]) begin
        if (probe.open_tags(sqids[i]) == 0) begin
          missing++;
          if (cycles % 8 == 0 && live_of(sqids[i]) < cfg.sq_depth) begin
            void'(fetch_one(sqids[i]));
          end
        end
      end
      if (missing > 0) begin
        env.wait_cycles(1);
      end
    end
    stall_data_engines(100000);
    check(missing == 0, $sformatf("%0d of the SQs %p without a burst open", missing, sqids));
  endtask

  function void end_stall();
    for (int d = 0; d < NUM_DE; d++) begin
      env.hosts[d+1].end_stall();
    end
  endfunction

  task wait_fence(int sqid, int limit);
    for (int cycles = 0; cycles < limit && probe.fence_at[sqid] < 0; cycles++) begin
      env.wait_cycles(1);
    end
    check(probe.fence_at[sqid] >= 0, $sformatf("no FENCE for SQ %0d", sqid));
  endtask

  task wait_idle(int limit);
    for (int cycles = 0; cycles < limit && (env.ledger.count() > 0 || !env.engines_idle()); cycles++) begin
      env.wait_cycles(1);
    end
  endtask

  task wait_fevts(int count, int limit);
    for (int cycles = 0; cycles < limit && env.vqm.fevts.size() < count; cycles++) begin
      env.wait_cycles(1);
    end
  endtask

  // one error response on the B of a completion of one CQ, or of an interrupt write
  task tap_fault(int e, int qid, bit [1:0] resp);
    int known = probe.burst_errors.size();
    env.fetch.generate_on = 1'b0;
    wait_idle(20000);
    env.hosts[e].forced_resp = resp;
    env.hosts[e].forced_count = 1;
    if (e == ENG_MSIX) begin
      env.msix.write_to(qid);
    end else begin
      for (int tries = 0; tries < 20 && !fetch_one(qid); tries++) begin
        env.wait_cycles(10);
      end
    end
    for (int cycles = 0; cycles < 5000 && probe.burst_errors.size() == known; cycles++) begin
      env.wait_cycles(1);
    end
    env.hosts[e].forced_count = 0;
    check(probe.burst_errors.size() > known && probe.burst_errors[known].id == qid, $sformatf(
          "no error response for QID %0d on engine %0d", qid, e));
  endtask

  function void check_no_fatal(string what);
    check(vif.o_csts_cfs === 1'b0 && vif.o_ctrl_state !== CST_FATAL, $sformatf(
          "%s: controller-fatal", what));
  endfunction
endclass

// every op of the hardware port alone, with each result the command table gives it
class sqs_test_vqm_ops extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    bit [31:0] value;
    int irqs;
    int aborts;
    int busy_sq;
    int busy_cq;
    sqs_hcmd first;
    sqs_hcmd second;
    fw_op_e others[$];

    start();
    bring_up();
    irqs = probe.fw_irq_rise.size();

    // CQs
    hw_expect(OP_CREATE_CQ, 0, 1, RES_OK);
    hw_expect(OP_CREATE_CQ, 0, 1, RES_INVALID);
    hw_expect(OP_CREATE_CQ, 0, 0, RES_INVALID);
    if (NUM_IOQ + 1 < (1 << QID_W)) begin
      hw_expect(OP_CREATE_CQ, 0, NUM_IOQ + 1, RES_INVALID);
    end

    // SQs
    hw_expect(OP_CREATE_SQ, 1, 1, RES_OK);
    hw_expect(OP_CREATE_SQ, 1, 1, RES_REFUSED);
    hw_expect(OP_CREATE_SQ, 2, 3, RES_INVALID);
    hw_expect(OP_CREATE_SQ, 0, 1, RES_INVALID);
    if (NUM_IOQ + 1 < (1 << QID_W)) begin
      hw_expect(OP_CREATE_SQ, NUM_IOQ + 1, 1, RES_INVALID);
    end
    hw_expect(OP_DELETE_CQ, 0, 1, RES_REFUSED);
    hw_expect(OP_DELETE_SQ, 3, 0, RES_OK);
    hw_expect(OP_DELETE_SQ, 0, 0, RES_INVALID);
    if (NUM_IOQ + 1 < (1 << QID_W)) begin
      hw_expect(OP_DELETE_SQ, NUM_IOQ + 1, 0, RES_INVALID);
    end
    hw_expect(OP_DELETE_SQ, 1, 0, RES_OK);
    hw_expect(OP_DELETE_SQ, 1, 0, RES_OK);
    hw_expect(OP_DELETE_CQ, 0, 1, RES_OK);
    hw_expect(OP_DELETE_CQ, 0, 1, RES_INVALID);
    hw_expect(OP_DELETE_CQ, 0, 0, RES_INVALID);

    // the other op codes end INVALID, an ABORT included
    others = '{OP_NOP, OP_ABORT, OP_RESET_ENGINE, OP_QUEUE_FAULT};
    for (int op = 8; op < 16; op++) begin
      others.push_back(fw_op_e'(op));
    end
    foreach (others[i]) begin
      hw_expect(others[i], 1, 1, RES_INVALID);
    end

    // under traffic: an ABORT aborts nothing, and commands meet a running teardown
    busy_sq = 2;
    busy_cq = 2;
    hw_expect(OP_CREATE_CQ, 0, busy_cq, RES_OK);
    hw_expect(OP_CREATE_SQ, busy_sq, busy_cq, RES_OK);
    num_queues = 2;
    num_cqs = 2;
    hw_expect(OP_CREATE_CQ, 0, 1, RES_OK);
    hw_expect(OP_CREATE_SQ, 1, 1, RES_OK);
    traffic(2000);
    aborts = probe.count_status(status_of(CAUSE_ABORT_REQ));
    hw_expect(OP_ABORT, busy_sq, 0, RES_INVALID);
    env.wait_cycles(500);
    check(probe.count_status(status_of(CAUSE_ABORT_REQ)) == aborts,
          "a hardware ABORT aborted a command");

    env.fetch.generate_on = 1'b0;
    stall_open('{busy_sq}, 20000);
    first = hw_issue(OP_DELETE_SQ, busy_sq, 0);
    wait_fence(busy_sq, 2000);
    hw_expect(OP_DELETE_SQ, busy_sq, 0, RES_REFUSED);
    hw_expect(OP_CREATE_SQ, busy_sq, busy_cq, RES_REFUSED);
    hw_expect(OP_DELETE_CQ, 0, busy_cq, RES_REFUSED);
    check(!first.done, "DELETE_SQ ended with bursts of its SQ stalled");
    end_stall();
    hw_wait(first);
    hw_check(first, RES_OK);
    hw_expect(OP_DELETE_SQ, busy_sq, 0, RES_OK);
    hw_expect(OP_CREATE_SQ, busy_sq, busy_cq, RES_OK);

    // no firmware done entry and no interrupt from the hardware port
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value[11:8] == 0, $sformatf("FIFO_STATUS shows %0d firmware done entries", value[11:8]));
    read_reg(sqs_fw::REG_IRQ_STATUS, value);
    check(value[0] == 1'b0, "IRQ_STATUS.DONE set by hardware commands");
    check(probe.fw_irq_rise.size() == irqs, "o_fw_irq rose for hardware commands");
    check(env.fw.done_by_ticket.size() == 0, "firmware read a done entry of a hardware command");

    traffic(2000);
    env.drain();
  endtask
endclass

// o_hdone held: 8 commands at most, firmware commands go on, then random backpressure
class sqs_test_vqm_backpressure extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    sqs_hcmd cmds[$];
    fw_result_e expected[$];
    bit state[NUM_Q];
    int cqs = (NUM_IOQ < 12) ? NUM_IOQ : 12;

    start();
    bring_up();
    env.vqm.hdone_hold = 1'b1;
    for (int q = 1; q <= 10 && q <= NUM_IOQ; q++) begin
      cmds.push_back(hw_issue(OP_CREATE_CQ, 0, q));
    end
    env.wait_cycles(300);
    check(env.vqm.held() == ((cmds.size() < 8) ? cmds.size() : 8), $sformatf(
          "%0d hardware commands taken with o_hdone held, 8 allowed", env.vqm.held()));
    run_op(OP_CREATE_CQ, 0, NUM_IOQ, 0, 0, RES_OK, 2000);
    run_op(OP_DELETE_CQ, 0, NUM_IOQ, 0, 0, RES_OK, 2000);

    env.vqm.hdone_hold = 1'b0;
    foreach (cmds[i]) begin
      hw_wait(cmds[i], 2000);
      hw_check(cmds[i], RES_OK);
      if (i > 0) begin
        check(cmds[i].done_at > cmds[i-1].done_at, $sformatf(
              "done entry of ticket %0d before that of ticket %0d", cmds[i].ticket, cmds[i-1].ticket));
      end
    end

    // creates and deletes on a few CQs with a slow done port; each result follows
    // from the state the commands before it left
    env.vqm.hdone_ready_pct = 20;
    for (int q = 1; q <= cqs; q++) begin
      state[q] = (q <= 10);
    end
    cmds.delete();
    for (int i = 0; i < 60; i++) begin
      int q = 1 + rng.below(cqs);
      fw_op_e op = rng.percent(50) ? OP_CREATE_CQ : OP_DELETE_CQ;
      cmds.push_back(hw_issue(op, 0, q));
      if (op == OP_CREATE_CQ) begin
        expected.push_back(state[q] ? RES_INVALID : RES_OK);
      end else begin
        expected.push_back(state[q] ? RES_OK : RES_INVALID);
      end
      state[q] = (op == OP_CREATE_CQ);
    end
    foreach (cmds[i]) begin
      hw_wait(cmds[i], 20000);
      hw_check(cmds[i], expected[i]);
    end
    env.vqm.hdone_ready_pct = 100;
  endtask
endclass

// the merge of the two command sources, with four teardown slots held busy so that
// both sources wait for the same free slot
class sqs_test_vqm_arbitration extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    num_queues = (NUM_IOQ < 12) ? NUM_IOQ : 12;
    num_cqs = 2;
  endfunction

  // four deletes of SQs with bursts stalled, from one source, hold every slot
  task fill_slots(int sqids[4], bit from_hw, output sqs_hcmd hw[$], output int tickets[$]);
    env.fetch.generate_on = 1'b0;
    stall_open('{sqids[0], sqids[1], sqids[2], sqids[3]}, 20000);
    foreach (sqids[i]) begin
      if (from_hw) begin
        hw.push_back(hw_issue(OP_DELETE_SQ, sqids[i], 0));
      end else begin
        int ticket;
        issue(OP_DELETE_SQ, sqids[i], 0, 0, 0, ticket);
        tickets.push_back(ticket);
      end
      wait_fence(sqids[i], 2000);
    end
  endtask

  // one round: a firmware and a hardware DELETE_SQ wait for a slot; the source not
  // taken last must get it first
  task round(int fill[4], bit fill_hw, int fw_sq, int hw_sq);
    sqs_hcmd hw[$];
    int tickets[$];
    int ticket;
    sqs_hcmd cmd;
    bit same = fw_sq == hw_sq;
    string what = $sformatf("slots filled from the %s, firmware DELETE_SQ %0d, hardware DELETE_SQ %0d",
                            fill_hw ? "hardware port" : "firmware FIFO", fw_sq, hw_sq);

    foreach (fill[i]) begin
      probe.fence_at[fill[i]] = -1;
    end
    probe.fence_at[fw_sq] = -1;
    probe.fence_at[hw_sq] = -1;
    fill_slots(fill, fill_hw, hw, tickets);
    issue(OP_DELETE_SQ, fw_sq, 0, 0, 0, ticket);
    cmd = hw_issue(OP_DELETE_SQ, hw_sq, 0);
    env.wait_cycles(300);
    check(probe.fence_at[fw_sq] < 0 && probe.fence_at[hw_sq] < 0 && !cmd.done && cmd.taken < 0,
          $sformatf("%s: a delete started with every slot busy", what));
    end_stall();
    foreach (hw[i]) begin
      hw_wait(hw[i]);
      hw_check(hw[i], RES_OK);
    end
    foreach (tickets[i]) begin
      expect_done(tickets[i], RES_OK, 20000, $sformatf("DELETE_SQ %0d", fill[i]));
    end
    hw_wait(cmd);
    if (same) begin
      // the hardware command goes first after firmware filled the slots
      hw_check(cmd, fill_hw ? RES_REFUSED : RES_OK);
      expect_done(ticket, fill_hw ? RES_OK : RES_REFUSED, 20000, what);
    end else begin
      hw_check(cmd, RES_OK);
      expect_done(ticket, RES_OK, 20000, what);
      if (fill_hw) begin
        check(probe.fence_at[fw_sq] < probe.fence_at[hw_sq], $sformatf(
              "%s: hardware FENCE at %0d before the firmware one at %0d", what,
              probe.fence_at[hw_sq], probe.fence_at[fw_sq]));
      end else begin
        check(probe.fence_at[hw_sq] < probe.fence_at[fw_sq], $sformatf(
              "%s: firmware FENCE at %0d before the hardware one at %0d", what,
              probe.fence_at[fw_sq], probe.fence_at[hw_sq]));
      end
    end
    wait_idle(20000);
  endtask

  task recreate(int first, int last);
    for (int q = first; q <= last; q++) begin
      hw_expect(OP_CREATE_SQ, q, cq_of(q), RES_OK);
    end
  endtask

  virtual task body();
    sqs_hcmd cmd;
    int ticket;

    start();
    bring_up();
    hw_create_queues();

    round('{1, 2, 3, 4}, 1'b1, 5, 6);
    recreate(1, 6);
    round('{1, 2, 3, 4}, 1'b0, 5, 6);
    recreate(1, 6);
    round('{1, 2, 3, 4}, 1'b0, 7, 7);
    recreate(1, 4);
    recreate(7, 7);
    round('{1, 2, 3, 4}, 1'b1, 8, 8);
    recreate(1, 4);
    recreate(8, 8);

    // one after the other on one queue: each sees the state the other left
    hw_expect(OP_DELETE_SQ, 9, 0, RES_OK);
    cmd = hw_issue(OP_CREATE_SQ, 9, cq_of(9));
    hw_wait(cmd);
    run_op(OP_CREATE_SQ, 9, cq_of(9), 0, 0, RES_REFUSED);
    hw_check(cmd, RES_OK);
    run_op(OP_DELETE_SQ, 10, 0, 0, 0, RES_OK);
    issue(OP_CREATE_SQ, 10, cq_of(10), 0, 0, ticket);
    expect_done(ticket, RES_OK, 2000, "firmware CREATE_SQ 10");
    hw_expect(OP_CREATE_SQ, 10, cq_of(10), RES_REFUSED);

    traffic(2000);
    env.drain();
  endtask
endclass

// hardware deletes of SQs with live tags under traffic: the walks, the abort
// completions and the done entry after the last burst
class sqs_test_vqm_delete_live extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 40;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.sq_depth = 16;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = (NUM_IOQ < 4) ? NUM_IOQ : 4;
  endfunction

  virtual task body();
    bit [STATUS_W-1:0] statuses[$];
    start();
    bring_up();
    hw_create_queues();
    traffic(3000);
    statuses = '{status_of(CAUSE_SQ_DELETED), status_of(CAUSE_ENG_RESET), status_of(CAUSE_DATA_ERR)};
    for (int round = 0; round < 12; round++) begin
      int q = 1 + (round * 3) % num_queues;
      sqs_cmd list[$];
      sqs_hcmd cmd;
      longint since = now();
      wait_open(q, 2, 20000);
      commands_of(q, list);
      cmd = hw_issue(OP_DELETE_SQ, q, 0);
      hw_wait(cmd, 50000);
      hw_check(cmd, RES_OK);
      check(probe.fence_at[q] >= since, $sformatf("no FENCE for the hardware delete of SQ %0d", q));
      check(probe.open_tags(q) == 0, $sformatf("SQ %0d deleted with bursts open", q));
      expect_ended(list, statuses, 1'b1, $sformatf("hardware delete of SQ %0d", q));
      check(probe.count_status(status_of(CAUSE_SQ_DELETED), since, q) > 0, $sformatf(
            "hardware delete of SQ %0d with live tags ended no command with SQ_DELETED", q));
      env.wait_cycles(rng.range(0, 300));
      hw_expect(OP_CREATE_SQ, q, cq_of(q), RES_OK);
      env.wait_cycles(500);
    end
    env.drain();
  endtask
endclass

// a hardware command in the first cycle after i_rst_n, and commands met by a
// controller reset, taken during it and in its first cycle after
class sqs_test_vqm_reset extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = 2;
  endfunction

  task first_after_rst_n();
    sqs_hcmd cmd;
    longint high_at;
    @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b0;
    cmd = hw_issue(OP_CREATE_CQ, 0, 1);
    repeat (8) @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b1;
    hw_wait(cmd, 100);
    high_at = env.vqm.rst_high_at;
    check(cmd.taken == high_at + 2, $sformatf(
          "hardware command offered through i_rst_n taken %0d cycles after the first edge with i_rst_n high, 2 expected",
          cmd.taken - high_at));
    hw_check(cmd, RES_OK);
  endtask

  virtual task body();
    sqs_hcmd slot[$];
    sqs_hcmd blocked;
    sqs_hcmd early;
    sqs_hcmd during;
    sqs_hcmd after;
    sqs_hcmd held;
    int ticket;
    int clears;

    start();
    first_after_rst_n();
    env.fw.init(severity);
    enable();
    hw_expect(OP_CREATE_CQ, 0, 2, RES_OK);
    for (int q = 1; q <= num_queues; q++) begin
      hw_expect(OP_CREATE_SQ, q, cq_of(q), RES_OK);
      queue_live[q] = 1'b1;
    end
    traffic(2000);

    // four teardowns stalled, a fifth hardware delete and a firmware one waiting
    env.fetch.generate_on = 1'b0;
    stall_open('{1, 2, 3, 4}, 20000);
    for (int q = 1; q <= 4; q++) begin
      slot.push_back(hw_issue(OP_DELETE_SQ, q, 0));
      wait_fence(q, 2000);
    end
    env.vqm.hdone_hold = 1'b1;
    held = hw_issue(OP_DELETE_CQ, 0, 3);
    for (int cycles = 0; cycles < 200 && held.taken < 0; cycles++) begin
      env.wait_cycles(1);
    end
    blocked = hw_issue(OP_DELETE_SQ, 5, 0);
    issue(OP_DELETE_SQ, 6, 0, 0, 0, ticket);
    env.wait_cycles(50);
    check(blocked.taken < 0, "a hardware DELETE_SQ taken with every slot busy");

    // a reset takes every command over; one more is offered from its start
    clears = env.vqm.q_clears.size();
    env.pcie.disable_ctrl();
    end_stall();
    during = hw_issue(OP_CREATE_CQ, 0, 3);
    for (int cycles = 0; cycles < 50000 && vif.o_ctrl_state !== CST_DISABLED; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_ctrl_state === CST_DISABLED, "controller reset did not end");
    after = hw_issue(OP_CREATE_CQ, 0, 1);
    env.vqm.hdone_hold = 1'b0;
    foreach (slot[i]) begin
      hw_wait(slot[i]);
      hw_check(slot[i], RES_FLUSHED);
    end
    hw_wait(blocked);
    hw_check(blocked, RES_FLUSHED);
    hw_wait(held);
    hw_check(held, RES_INVALID);
    hw_wait(during);
    hw_check(during, RES_FLUSHED);
    hw_wait(after);
    hw_check(after, RES_OK);
    expect_done(ticket, RES_FLUSHED, 20000, "firmware DELETE_SQ pending at the reset");
    check(env.vqm.q_clears.size() == clears + 1, $sformatf("%0d o_q_clear pulses for one reset",
                                                          env.vqm.q_clears.size() - clears));
    ctrl_resets++;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    env.wait_cycles(20);

    // recovery through the hardware port
    enable();
    hw_expect(OP_CREATE_CQ, 0, 2, RES_OK);
    for (int q = 1; q <= num_queues; q++) begin
      hw_expect(OP_CREATE_SQ, q, cq_of(q), RES_OK);
    end
    traffic(2000);
    env.drain();
  endtask
endclass

// o_ctrl_state against STATUS in every state, and one o_q_clear per controller reset
class sqs_test_vqm_ctrl_view extends sqs_test_vqm_base;
  int seen[16];

  function new(string name);
    super.new(name);
  endfunction

  task look(int reads);
    bit [31:0] value;
    repeat (reads) begin
      read_reg(sqs_fw::REG_STATUS, value);
      seen[value[11:8]]++;
    end
  endtask

  task one_reset(string kind);
    int clears = env.vqm.q_clears.size();
    fork
      controller_reset(kind);
      begin
        for (int i = 0; i < 40 && vif.o_csts_rdy === 1'b1; i++) begin
          look(1);
        end
      end
    join
    env.wait_cycles(10);
    check(env.vqm.q_clears.size() == clears + 1, $sformatf(
          "%s reset: %0d o_q_clear pulses", kind, env.vqm.q_clears.size() - clears));
    look(3);
  endtask

  virtual task body();
    int clears;
    start();
    env.apply_reset();
    env.fw.init(severity);
    look(3);
    enable();
    look(3);
    create_queues();
    traffic(1000);
    look(5);
    one_reset("cc_en");

    enable();
    create_queues();
    traffic(1000);
    env.pcie.shutdown(1'b0);
    look(10);
    for (int cycles = 0; cycles < 20000 && vif.o_csts_shst !== SHST_COMPLETE; cycles++) begin
      env.wait_cycles(1);
    end
    look(3);
    one_reset("nssr");

    enable();
    create_queues();
    traffic(1000);
    env.pcie.shutdown(1'b1);
    look(10);
    one_reset("flr");

    enable();
    create_queues();
    traffic(500);
    env.pulse_parity(NUM_ENG);
    wait_cfs(100);
    look(5);
    one_reset("cc_en");

    // i_rst_n is no controller reset
    enable();
    clears = env.vqm.q_clears.size();
    env.apply_reset();
    ctrl_resets = 0;
    env.wait_cycles(20);
    check(env.vqm.q_clears.size() == clears, "o_q_clear pulsed for i_rst_n");
    env.fw.init(severity);
    enable();
    look(3);

    foreach (seen[s]) begin
      if (seen[s] != 0) begin
        $display("STATUS read %0d times in controller state %0d", seen[s], s);
      end
    end
    foreach (seen[s]) begin
      if (s inside {CST_DISABLED, CST_READY, CST_SHN_WAIT, CST_SHN_DONE, CST_RESETTING, CST_FATAL}) begin
        check(seen[s] > 0, $sformatf("STATUS never read in controller state %0d", s));
      end
    end
    create_queues();
    traffic(1000);
    env.drain();
  endtask
endclass

// completion drops: o_cq_busy under traffic, a drop with a B of its CQ, a drop after a
// reset cleared the count, and DELETE_CQ and a normal shutdown waiting on the bits
class sqs_test_vqm_cq_drop extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 30;
    cfg.wr_latency = 60;
    cfg.cqp_bursts = 16;
  endfunction

  task wait_held(int cqid, int count, int limit);
    for (int cycles = 0; cycles < limit && env.cqp.held[cqid] < count; cycles++) begin
      env.wait_cycles(1);
    end
    check(env.cqp.held[cqid] >= count, $sformatf("CQ %0d: %0d completions held, %0d wanted", cqid,
                                                  env.cqp.held[cqid], count));
  endtask

  virtual task body();
    int c;
    int s;
    int busy_low;
    int held;
    sqs_hcmd cmd;
    longint drops_before;

    start();
    bring_up();
    hw_create_queues();

    // drops at random, then only in the cycle of a B of the same CQ
    env.cqp.drop_pct = 30;
    traffic(4000);
    env.cqp.drop_with_b = 1'b1;
    traffic(4000);
    env.cqp.drop_with_b = 1'b0;
    env.cqp.drop_pct = 0;
    env.fetch.generate_on = 1'b0;
    wait_idle(20000);
    env.wait_cycles(200);
    check(env.cqp.drops_sent > 0, "no completion dropped");
    check(env.cqp.drops_with_b > 0, "no drop in the cycle of a B response of its CQ");
    check(env.cqp.drops_with_cqe > 0, "no drop in the cycle of a completion of its CQ");
    check(vif.o_cq_busy === '0, $sformatf("o_cq_busy 0x%0h with every completion written or dropped",
                                          vif.o_cq_busy));
    $display("%0d drops, %0d with a B and %0d with a completion of their CQ", env.cqp.drops_sent,
             env.cqp.drops_with_b, env.cqp.drops_with_cqe);

    // DELETE_CQ waits until the last completion of the CQ is dropped
    s = 1;
    c = cq_of(s);
    for (int q = 1; q <= num_queues; q++) begin
      if (cq_of(q) == c && q != s) begin
        hw_expect(OP_DELETE_SQ, q, 0, RES_OK, 50000);
      end
    end
    env.cqp.hold[c] = 1'b1;
    env.fetch.generate_on = 1'b1;
    wait_held(c, 3, 20000);
    hw_expect(OP_DELETE_SQ, s, 0, RES_OK, 50000);
    cmd = hw_issue(OP_DELETE_CQ, 0, c);
    env.wait_cycles(400);
    check(!cmd.done, $sformatf("DELETE_CQ %0d ended with %0d completions unwritten", c,
                               env.cqp.held[c]));
    check(vif.o_cq_busy[c] === 1'b1, $sformatf("o_cq_busy[%0d] low with completions held", c));
    env.cqp.hold[c] = 1'b0;
    drops_before = env.cqp.drops_sent;
    env.cqp.release_held(c, 1'b1);
    hw_wait(cmd);
    hw_check(cmd, RES_OK);
    check(env.cqp.drops_sent > drops_before, "DELETE_CQ ended before the drops");

    // a normal shutdown waits on the count too
    env.fetch.generate_on = 1'b0;
    wait_idle(20000);
    c = cq_of(2);
    env.cqp.hold[c] = 1'b1;
    env.fetch.generate_on = 1'b1;
    wait_held(c, 2, 20000);
    env.pcie.shutdown(1'b0);
    env.wait_cycles(2000);
    check(vif.o_csts_shst === SHST_PROCESSING, $sformatf(
          "normal shutdown state %0d with completions of CQ %0d held", vif.o_csts_shst, c));
    env.cqp.hold[c] = 1'b0;
    env.cqp.release_held(c, 1'b1);
    for (int cycles = 0; cycles < 2000 && vif.o_csts_shst !== SHST_COMPLETE; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_csts_shst === SHST_COMPLETE, "normal shutdown not complete after the drops");
    recover();

    // completions held across a controller reset are dropped after it
    c = cq_of(3);
    env.cqp.hold[c] = 1'b1;
    traffic(10);
    wait_held(c, 2, 20000);
    held = env.cqp.held[c];
    controller_reset("cc_en");
    env.cqp.hold[c] = 1'b0;
    env.wait_cycles(20);
    repeat (held) begin
      env.cqp.drops.push_back('{c, env.cqp.now});
    end
    busy_low = 0;
    for (int cycles = 0; cycles < 100; cycles++) begin
      env.wait_cycles(1);
      if (vif.o_cq_busy !== '0) begin
        busy_low++;
      end
    end
    check(busy_low == 0, "a drop after a controller reset raised o_cq_busy");
    env.wait_cycles(10);
    enable();
    hw_create_queues();
    traffic(2000);
    env.drain();
  endtask
endclass

// containment of CQ post and MSI-X tap errors on the PQs of the mask
class sqs_test_vqm_contain extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.msix_permille = 0;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  // a contained event: logged with severity 2, on the stream once, one function event
  task expect_contained(int e, int qid, int cls, int since, int fevts, string what);
    log_entry_t found;
    bit ok;
    int events = 0;
    env.wait_cycles(50);
    check_no_fatal(what);
    find_entry(since, cls, qid, found, ok);
    check(ok && found.level == SEV_QUEUE && found.source == e && found.qid_kind, $sformatf(
          "%s: logged as %s", what, ok ? describe_log(found) : "nothing"));
    foreach (env.vqm.evs[i]) begin
      if (env.vqm.evs[i].func && env.vqm.evs[i].qid == qid && env.vqm.evs[i].source == e
          && env.vqm.evs[i].event_class == cls) begin
        events++;
        check(env.vqm.evs[i].level == SEV_QUEUE && env.vqm.evs[i].qid_valid
              && !env.vqm.evs[i].tag_valid, $sformatf("%s: stream entry with severity %0d", what,
                                                        env.vqm.evs[i].level));
      end
    end
    check(events == 1, $sformatf("%s: %0d function events on the stream", what, events));
    wait_fevts(fevts, 200);
    check(env.vqm.fevts.size() == fevts && env.vqm.fevts[fevts-1].qid == qid, $sformatf(
          "%s: %0d function events, the last for QID %0d", what, env.vqm.fevts.size(),
          env.vqm.fevts.size() > 0 ? env.vqm.fevts[$].qid : -1));
    env.vqm.evs.delete();
  endtask

  task expect_released(string what);
    wait_cfs(200);
    check(vif.o_csts_cfs === 1'b1, $sformatf("%s: not controller-fatal", what));
    recover();
    env.vqm.evs.delete();
  endtask

  virtual task body();
    int since;
    int fevts;
    int completions;
    bit [31:0] value;
    logic [NUM_Q-1:0] mask = '0;

    start();
    bring_up();
    create_queues();
    for (int q = 1; q <= 3 && q <= NUM_IOQ; q++) begin
      mask[q] = 1'b1;
    end
    vif.i_contain_mask <= mask;
    traffic(1000);

    // SLVERR on the CQ post tap at command severity, DECERR at queue severity, and the
    // same on the MSI-X tap
    log_pointer(since);
    tap_fault(ENG_CQP, 1, 2'b10);
    expect_contained(ENG_CQP, 1, EV_SLVERR, since, 1, "CQ post SLVERR on PQ 1");
    set_severity(EV_DECERR, SEV_QUEUE);
    log_pointer(since);
    tap_fault(ENG_CQP, 2, 2'b11);
    expect_contained(ENG_CQP, 2, EV_DECERR, since, 2, "CQ post DECERR on PQ 2");
    log_pointer(since);
    tap_fault(ENG_MSIX, 3, 2'b11);
    expect_contained(ENG_MSIX, 3, EV_DECERR, since, 3, "MSI-X DECERR on PQ 3");
    log_pointer(since);
    tap_fault(ENG_MSIX, 1, 2'b10);
    expect_contained(ENG_MSIX, 1, EV_SLVERR, since, 4, "MSI-X SLVERR on PQ 1");
    read_reg(sqs_fw::REG_IRQ_STATUS, value);
    check(!value[2], "IRQ_STATUS.FATAL set by contained events");

    // the other queues run on
    completions = probe.cqe_per_sq[4 <= NUM_IOQ ? 4 : 1];
    traffic(2000);
    check(probe.cqe_per_sq[4 <= NUM_IOQ ? 4 : 1] > completions, "no completions after the contained events");

    // held port: merges and lowest QID first
    env.vqm.fevt_hold = 1'b1;
    fevts = env.vqm.fevts.size();
    tap_fault(ENG_MSIX, 1, 2'b10);
    tap_fault(ENG_MSIX, 3, 2'b10);
    tap_fault(ENG_CQP, 2, 2'b10);
    tap_fault(ENG_MSIX, 3, 2'b10);
    tap_fault(ENG_CQP, 1, 2'b10);
    env.wait_cycles(50);
    check(vif.o_fevt_valid === 1'b1 && vif.o_fevt_qid == 1, "QID 1 not offered on a held o_fevt");
    env.vqm.fevt_hold = 1'b0;
    wait_fevts(fevts + 3, 100);
    env.wait_cycles(50);
    check(env.vqm.fevts.size() == fevts + 3, $sformatf("%0d function events for three PQs",
                                                      env.vqm.fevts.size() - fevts));
    for (int i = 0; i < 3 && fevts + i < env.vqm.fevts.size(); i++) begin
      check(env.vqm.fevts[fevts+i].qid == i + 1, $sformatf("function event %0d for QID %0d", i,
                                                          env.vqm.fevts[fevts+i].qid));
    end
    check_no_fatal("merged function events");
    env.vqm.evs.delete();

    // a log-only class is not contained
    set_severity(EV_SLVERR, SEV_LOG);
    fevts = env.vqm.fevts.size();
    log_pointer(since);
    tap_fault(ENG_CQP, 1, 2'b10);
    env.wait_cycles(50);
    check(env.vqm.fevts.size() == fevts, "function event for a log-only class");
    foreach (env.vqm.evs[i]) begin
      check(!env.vqm.evs[i].func && env.vqm.evs[i].level == SEV_LOG, "log-only event on the stream as a function event");
    end
    write_reg(sqs_fw::REG_SEVERITY, severity_default);

    // a pending function event is cleared by the queue clear
    env.vqm.fevt_hold = 1'b1;
    fevts = env.vqm.fevts.size();
    tap_fault(ENG_CQP, 2, 2'b10);
    env.wait_cycles(20);
    check(vif.o_fevt_valid === 1'b1, "no function event offered");
    controller_reset("cc_en");
    env.wait_cycles(10);
    check(vif.o_fevt_valid === 1'b0, "function event still offered after a controller reset");
    env.vqm.fevt_hold = 1'b0;
    env.wait_cycles(50);
    check(env.vqm.fevts.size() == fevts, "function event delivered after the queue clear");
    settle();
    env.wait_cycles(10);
    enable();
    create_queues();
    traffic(500);

    // released: mask bit clear, PQ 0, and severity fatal
    if (NUM_IOQ >= 4) begin
      tap_fault(ENG_CQP, 4, 2'b10);
      expect_released("CQ post SLVERR on PQ 4, mask bit clear");
    end
    vif.i_contain_mask <= mask | 1;
    tap_fault(ENG_MSIX, 0, 2'b10);
    expect_released("MSI-X SLVERR on PQ 0");
    set_severity(EV_SLVERR, SEV_FATAL);
    tap_fault(ENG_CQP, 1, 2'b10);
    expect_released("CQ post SLVERR on PQ 1 at severity fatal");
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    check(env.vqm.fevts.size() == fevts, "function event for a released event");

    traffic(1000);
    env.drain();
  endtask
endclass

// the event stream against the log, with events lost from their queues
class sqs_test_vqm_evs extends sqs_test_vqm_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_axi = 1'b1;
    cfg.msix_permille = 0;
  endfunction

  // every log entry written since a pointer against the stream entries of that time
  task compare(int since, int first, string what);
    log_entry_t entries[$];
    read_new_log(since, entries);
    check(env.vqm.evs.size() - first == entries.size(), $sformatf(
          "%s: %0d log entries, %0d on the event stream", what, entries.size(),
          env.vqm.evs.size() - first));
    foreach (entries[i]) begin
      evs_seen_t e;
      bit has_tag;
      bit func;
      if (first + i >= env.vqm.evs.size()) begin
        break;
      end
      e = env.vqm.evs[first+i];
      has_tag = entries[i].event_class inside {EV_DONE_ERR, EV_PROTO_DONE, EV_PROTO_BIND}
          || entries[i].event_class inside {EV_SLVERR, EV_DECERR} && entries[i].source >= ENG_RD0
          && entries[i].source < ENG_CQP;
      func = entries[i].event_class inside {EV_SLVERR, EV_DECERR} && entries[i].level == SEV_QUEUE
          && entries[i].source inside {ENG_CQP, ENG_MSIX};
      check(e.event_class == entries[i].event_class && e.level == entries[i].level
            && e.source == entries[i].source && e.func == func, $sformatf(
            "%s: log %s, stream class %0d severity %0d source %0d function %0b", what,
            describe_log(entries[i]), e.event_class, e.level, e.source, e.func));
      check(e.qid_valid == (entries[i].qid_kind && entries[i].id <= NUM_IOQ)
            && e.qid == (e.qid_valid ? entries[i].id : 0), $sformatf(
            "%s: log %s, stream QID %0b/%0d", what, describe_log(entries[i]), e.qid_valid, e.qid));
      check(e.tag_valid == has_tag && e.tag == (has_tag ? entries[i].id : 0), $sformatf(
            "%s: log %s, stream tag %0b/%0d", what, describe_log(entries[i]), e.tag_valid, e.tag));
    end
  endtask

  virtual task body();
    int since;
    int first;
    int raised;
    int lost;
    int raised_after;
    int lost_after;
    int written;
    event_cause_t cause;
    logic [NUM_Q-1:0] mask = '0;

    start();
    bring_up();
    create_queues();
    mask[1] = 1'b1;
    vif.i_contain_mask <= mask;
    traffic(1000);

    // one of each: data tap and done report, fetch tap, parity, contained CQ post
    log_pointer(since);
    first = env.vqm.evs.size();
    set_severity(EV_PARITY, SEV_LOG);
    env.pulse_parity(NUM_ENG + 1);
    tap_error(ENG_RD0, 2'b10, cause);
    env.wait_cycles(cfg.rd_latency + 200);
    tap_error(ENG_WR0, 2'b11, cause);
    env.wait_cycles(cfg.wr_latency + 200);
    set_severity(EV_SLVERR, SEV_LOG);
    tap_error(ENG_FETCH, 2'b10, cause);
    env.wait_cycles(cfg.rd_latency + 200);
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    tap_fault(ENG_CQP, 1, 2'b10);
    env.wait_cycles(100);
    check_no_fatal("event stream, one of each");
    compare(since, first, "one of each");

    // a storm on every data engine loses entries from the log and from the stream
    log_pointer(since);
    first = env.vqm.evs.size();
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, raised);
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost);
    set_severity(EV_PARITY, SEV_LOG);
    repeat (8) begin
      vif.i_par_err <= '1;
      @(posedge vif.i_clk);
      vif.i_par_err <= '0;
      @(posedge vif.i_clk);
    end
    env.wait_cycles(200);
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, raised_after);
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost_after);
    log_pointer(written);
    $display("storm: %0d events raised, %0d lost, %0d on the stream", raised_after - raised,
             lost_after - lost, env.vqm.evs.size() - first);
    check(lost_after > lost, "no log entry lost in the storm");
    check(env.vqm.evs.size() - first == (raised_after - raised) - (lost_after - lost), $sformatf(
          "%0d stream entries for %0d events raised and %0d lost", env.vqm.evs.size() - first,
          raised_after - raised, lost_after - lost));
    check((written - since + 128) % 128 == (env.vqm.evs.size() - first) % 128, $sformatf(
          "LOG_WPTR moved by %0d, %0d entries on the stream", (written - since + 128) % 128,
          env.vqm.evs.size() - first));
    write_reg(sqs_fw::REG_SEVERITY, severity_default);

    // the last 64 entries against the stream
    log_pointer(since);
    first = env.vqm.evs.size();
    traffic(200);
    set_severity(EV_PARITY, SEV_LOG);
    repeat (3) begin
      env.pulse_parity(0);
      env.wait_cycles(5);
    end
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    compare(since, first, "after the storm");
    env.drain();
  endtask
endclass

function automatic sqs_test create_vqm_test(string name);
  case (name)
    "vqm_port_ops": begin
      sqs_test_vqm_ops test = new(name);
      return test;
    end
    "vqm_port_backpressure": begin
      sqs_test_vqm_backpressure test = new(name);
      return test;
    end
    "vqm_port_arbitration": begin
      sqs_test_vqm_arbitration test = new(name);
      return test;
    end
    "vqm_port_delete_live": begin
      sqs_test_vqm_delete_live test = new(name);
      return test;
    end
    "vqm_port_reset": begin
      sqs_test_vqm_reset test = new(name);
      return test;
    end
    "vqm_port_ctrl_view": begin
      sqs_test_vqm_ctrl_view test = new(name);
      return test;
    end
    "vqm_port_cq_drop": begin
      sqs_test_vqm_cq_drop test = new(name);
      return test;
    end
    "vqm_port_contain": begin
      sqs_test_vqm_contain test = new(name);
      return test;
    end
    "vqm_port_evs": begin
      sqs_test_vqm_evs test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
