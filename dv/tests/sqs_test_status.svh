// the levels of one cycle that the status tests judge
typedef struct {
  bit cc_write;
  bit [31:0] cc_data;
  bit q_clear;
  bit cqe_valid;
  bit cqe_taken;
  int cqe_cqid;
  bit [NUM_Q-1:0] cq_busy;
  bit [1:0] shst;
  bit [NUM_ENG-1:0] qsc_req;
  bit rdy;
  bit cfs;
  bit parity;
  bit fw_irq;
  bit gfence_ack;
} status_sample_t;

class sqs_test_status_base extends sqs_test_event_base;
  status_sample_t trace[$];

  function new(string name);
    super.new(name);
  endfunction

  // the index of the last sample, counted like the cycles of the abort tests
  function longint cycle();
    return longint'(trace.size()) - 1;
  endfunction

  task record();
    forever begin
      status_sample_t s;
      @(posedge vif.i_clk);
      s.cc_write = vif.i_hreg_valid && vif.o_hreg_ready && vif.i_hreg_addr == HREG_CC;
      s.cc_data = vif.i_hreg_data;
      s.q_clear = vif.o_q_clear;
      s.cqe_valid = vif.o_cqe_valid;
      s.cqe_taken = vif.o_cqe_valid && vif.i_cqe_ready;
      s.cqe_cqid = vif.o_cqe_cqid;
      s.cq_busy = vif.o_cq_busy;
      s.shst = vif.o_csts_shst;
      s.qsc_req = vif.o_qsc_req;
      s.rdy = vif.o_csts_rdy;
      s.cfs = vif.o_csts_cfs;
      s.parity = vif.i_par_err != '0;
      s.fw_irq = vif.o_fw_irq;
      s.gfence_ack = vif.i_gfence_ack;
      trace.push_back(s);
    end
  endtask

  // the first cycle from `from` on with a CC write taken, -1 if none
  function longint cc_write_at(longint from);
    for (longint c = from; c <= cycle(); c++) begin
      if (trace[c].cc_write) return c;
    end
    return -1;
  endfunction

  // right after a clock edge, once every model has driven its values for the next cycle
  task past_edge();
    @(posedge vif.i_clk);
    #0.1;
  endtask
endclass

// A completion that waits on o_cqe is taken in the cycle of o_q_clear, and the CQ post engine
// loses it in its reset. The clear covers it: o_cq_busy of its CQ is low from the second cycle
// after o_q_clear, and a DELETE_CQ of the CQ after the next enable ends OK at once.
class sqs_test_cq_count_clear extends sqs_test_status_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 0;
    cfg.admin_pct = 0;
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.early_cpl_pct = 0;
    cfg.aer = 1'b0;
    num_queues = 1;
    num_cqs = 1;
  endfunction

  virtual task body();
    int ticket;
    longint base;
    longint write_at;
    longint clear_at;
    longint busy_at = -1;
    longint pushed;
    int written;
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none

    // one command of SQ 1 whose completion waits on o_cqe
    cfg.cqe_ready_pct = 0;
    env.wait_cycles(20);
    check(fetch_one(1), "no fetch started on SQ 1");
    for (int cycles = 0; cycles < 2000 && vif.o_cqe_valid !== 1'b1; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_cqe_valid === 1'b1 && vif.o_cqe_cqid == 1, "no completion for CQ 1 waits on o_cqe");
    env.wait_cycles(10);

    // The CC write is driven after the next edge and taken at the one after, so o_q_clear is
    // high two cycles after it is posted. The CQ post engine starts no burst meanwhile.
    cfg.cqp_bursts = 0;
    written = probe.b_per_cq[1];
    past_edge();
    base = cycle();
    void'(env.pcie.post(HREG_CC, env.pcie.cc & ~32'h1));
    past_edge();
    cfg.cqe_ready_pct = 100;
    past_edge();
    cfg.cqe_ready_pct = 0;
    env.pcie.wait_rdy(1'b0, 50000);
    env.wait_cycles(1);
    ctrl_resets++;
    foreach (queue_live[q]) queue_live[q] = 1'b0;

    write_at = cc_write_at(base);
    clear_at = write_at + 1;
    check(write_at == base + 2, $sformatf("CC write taken %0d cycles after it was posted, 2 planned",
                                          write_at - base));
    check(trace[clear_at].q_clear, "o_q_clear not high in the cycle after the CC write");
    check(trace[clear_at].cqe_taken && trace[clear_at].cqe_cqid == 1,
          "the completion of CQ 1 was not taken in the cycle of o_q_clear");
    for (longint c = clear_at + 2; c <= cycle(); c++) begin
      if (busy_at < 0 && trace[c].cq_busy[1]) busy_at = c;
    end
    $display("CC write in cycle %0d, o_q_clear in %0d, completion taken in %0d, o_cq_busy[1] high after it in %0d",
             write_at, clear_at, trace[clear_at].cqe_taken ? clear_at : -1, busy_at);
    check(busy_at < 0, $sformatf("o_cq_busy[1] high in cycle %0d, %0d cycles after o_q_clear", busy_at,
                                 busy_at - clear_at));
    check(probe.b_per_cq[1] == written, "the completion taken with o_q_clear was written after all");

    cfg.cqp_bursts = 8;
    cfg.cqe_ready_pct = 100;
    enable();
    env.fw.create_queue(1, 1, 1'b1);
    run_op(OP_DELETE_SQ, 1, 0, 0, 0, RES_OK);
    pushed = env.fw.now;
    issue(OP_DELETE_CQ, 0, 1, 0, 0, ticket);
    await(ticket, 4000, entry);
    check(entry.result == RES_OK, $sformatf("DELETE_CQ 1 ended with result %0d", entry.result));
    if (entry.cycle < 0) return;
    check(entry.cycle - pushed <= 100, $sformatf("DELETE_CQ 1 done entry read %0d cycles after the push",
                                                 entry.cycle - pushed));
    for (longint c = clear_at + 2; c <= cycle(); c++) begin
      if (busy_at < 0 && trace[c].cq_busy[1]) busy_at = c;
    end
    check(busy_at < 0, $sformatf("o_cq_busy[1] high in cycle %0d, after o_q_clear in %0d", busy_at,
                                 clear_at));

    env.fw.create_queue(1, 1, 1'b1);
    queue_live[1] = 1'b1;
    cfg.fetch_pct = 30;
    traffic(2000);
    env.drain();
  endtask
endclass

// A normal shutdown with every tag live on commands that never finish and one more insert
// waiting for a tag. The fetch engine never acknowledges the global fence, so only
// SHN_TIMEOUT, counted from the CC write, ends the shutdown, by the abrupt handling.
class sqs_test_shn_table_full extends sqs_test_status_base;
  localparam int SHN_CYCLES = 500;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 2;
    cfg.fetch_pct = 100;
    cfg.fetch_max = 8;
    cfg.admin_pct = 0;
    cfg.aer = 1'b0;
    cfg.sq_depth = NUM_TAGS + 16;
    num_queues = 1;
    num_cqs = 1;
  endfunction

  function string after_write(longint at, longint write_at);
    return (at < 0) ? "never" : $sformatf("in W+%0d", at - write_at);
  endfunction

  virtual task body();
    int waiting = 0;
    longint write_at;
    longint first_qsc = -1;
    longint all_qsc = -1;
    longint done_at = -1;
    longint early = -1;
    longint acked = -1;
    bit [NUM_ENG-1:0] every = '1;

    start();
    bring_up();
    env.fw.set_timeouts(SHN_CYCLES, 32'h0000_4000, 0, 0);
    create_queues();
    fork
      record();
    join_none
    env.cp.hold_sq[1] = 1'b1;
    env.fetch.generate_on = 1'b1;
    for (int cycles = 0; cycles < 20000 && waiting < 20; cycles++) begin
      env.wait_cycles(1);
      waiting = (vif.i_ins_valid && !vif.o_ins_ready) ? waiting + 1 : 0;
    end
    check(waiting >= 20, "no insert waiting for a tag");
    check(probe.live_tags(1) == NUM_TAGS, $sformatf("%0d tags live on SQ 1, expected all %0d",
                                                    probe.live_tags(1), NUM_TAGS));

    env.pcie.shutdown(1'b0);
    past_edge();
    write_at = cc_write_at(0);
    while (write_at >= 0 && !(trace[write_at].cc_data[15:14] == 2'b01)) write_at = cc_write_at(write_at + 1);
    check(write_at >= 0, "the CC write with SHN = 01 was not seen");
    for (int cycles = 0; cycles < 4000 && (vif.o_csts_shst !== SHST_COMPLETE || cycle() < write_at + SHN_CYCLES + 100); cycles++) begin
      env.wait_cycles(1);
    end

    for (longint c = write_at + 1; c <= cycle(); c++) begin
      if (first_qsc < 0 && trace[c].qsc_req != '0) first_qsc = c;
      if (all_qsc < 0 && trace[c].qsc_req == every) all_qsc = c;
      if (done_at < 0 && trace[c].shst == SHST_COMPLETE) done_at = c;
      if (early < 0 && c >= write_at + 2 && c < write_at + SHN_CYCLES && trace[c].shst != SHST_PROCESSING) early = c;
      if (acked < 0 && c < write_at + SHN_CYCLES && trace[c].gfence_ack) acked = c;
    end
    $display("CC write with SHN = 01 in cycle %0d: quiesce requests first %s, all %s, SHST = 10 %s",
             write_at, after_write(first_qsc, write_at), after_write(all_qsc, write_at),
             after_write(done_at, write_at));
    check(acked < 0, $sformatf("i_gfence_ack rose %s with an insert waiting for a tag",
                               after_write(acked, write_at)));
    check(early < 0, $sformatf("CSTS.SHST %0d in W+%0d, before SHN_TIMEOUT", early < 0 ? 0 : trace[early].shst,
                               early - write_at));
    check(all_qsc >= 0 && first_qsc >= write_at + SHN_CYCLES - 1 && all_qsc <= write_at + SHN_CYCLES + 3,
          $sformatf("quiesce requests: first %s, all %s, SHN_TIMEOUT is %0d cycles",
                    after_write(first_qsc, write_at), after_write(all_qsc, write_at), SHN_CYCLES));
    check(done_at >= 0 && done_at <= write_at + SHN_CYCLES + 64, $sformatf(
          "CSTS.SHST = 10 %s, SHN_TIMEOUT is %0d cycles", after_write(done_at, write_at), SHN_CYCLES));
    check(vif.o_csts_rdy === 1'b1 && vif.o_csts_cfs === 1'b0, "shutdown changed CSTS.RDY or CSTS.CFS");

    // only a controller reset leaves SHN_DONE
    host_reset("cc_en");
    env.wait_cycles(10);
    cfg.sq_depth = 16;
    cfg.fetch_pct = 30;
    env.cp.release_sq(1);
    enable();
    create_queues();
    traffic(2000);
    env.drain();
  endtask
endclass

// Every controller-fatal event sets IRQ_STATUS.FATAL in the third cycle after its parity
// flag: the first one with CSTS.CFS, a second one in FATAL after firmware cleared the bit,
// and a third one while the controller reset that follows runs. Only FATAL is enabled, so
// o_fw_irq shows the cycle the bit is set.
class sqs_test_fatal_irq_again extends sqs_test_status_base;
  localparam int FATAL_DELAY = 3;

  function new(string name);
    super.new(name);
  endfunction

  // a one-cycle parity flag, then IRQ_STATUS read with its access phase in the ninth cycle
  // after the flag; returns the cycle o_fw_irq rose in, counted from the flag, or -1
  task flag_and_read(int source, output bit [31:0] irq, output longint flag_at, output longint irq_at);
    sqs_req req;
    past_edge();
    flag_at = cycle() + 1;
    vif.i_par_err[source] <= 1'b1;
    past_edge();
    vif.i_par_err[source] <= 1'b0;
    repeat (6) past_edge();
    req = env.fw.post(1'b0, sqs_fw::REG_IRQ_STATUS, 32'h0);
    env.fw.wait_req(req);
    irq = req.rdata;
    past_edge();
    irq_at = -1;
    for (longint c = flag_at; c <= cycle() && irq_at < 0; c++) begin
      if (trace[c].fw_irq) irq_at = c - flag_at;
    end
    check(trace[flag_at].parity && !trace[flag_at - 1].parity, "the parity flag is not in the planned cycle");
    check(!trace[flag_at - 1].fw_irq, "o_fw_irq high before the parity flag");
  endtask

  function string after_flag(longint at);
    return (at < 0) ? "never" : $sformatf("in F+%0d", at);
  endfunction

  task clear_fatal(string what);
    bit [31:0] irq;
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'h4);
    read_reg(sqs_fw::REG_IRQ_STATUS, irq);
    check(irq[3:0] == 4'h2, $sformatf("%s: IRQ_STATUS reads 0x%0h after a write of 0x4, 0x2 expected",
                                      what, irq));
  endtask

  task expect_parity_entry(int since, int source, string what);
    log_entry_t entry;
    bit ok;
    find_entry(since, EV_PARITY, -1, entry, ok);
    check(ok, $sformatf("%s: no PARITY entry in the log", what));
    if (ok) begin
      check(entry.level == SEV_FATAL && entry.source == source, $sformatf("%s: logged as %s", what,
                                                                          describe_log(entry)));
    end
  endtask

  virtual task body();
    bit [31:0] irq;
    bit [31:0] status;
    int since;
    longint flag_at;
    longint irq_at;
    longint cfs_at = -1;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    traffic(1000);
    env.fetch.generate_on = 1'b0;
    env.wait_cycles(200);
    env.fw.paused = 1'b1;
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h4);

    // first event, from READY
    log_pointer(since);
    flag_and_read(ENG_CQP, irq, flag_at, irq_at);
    for (longint c = flag_at; c <= cycle() && cfs_at < 0; c++) begin
      if (trace[c].cfs) cfs_at = c - flag_at;
    end
    $display("first parity flag: CSTS.CFS %s, o_fw_irq %s", after_flag(cfs_at), after_flag(irq_at));
    check(irq[3:0] == 4'h6, $sformatf("first parity flag: IRQ_STATUS reads 0x%0h, 0x6 expected",
                                      irq));
    check(irq_at == FATAL_DELAY && cfs_at == irq_at, $sformatf(
          "first parity flag: IRQ_STATUS.FATAL set %s, CSTS.CFS %s, both expected in F+%0d",
          after_flag(irq_at), after_flag(cfs_at), FATAL_DELAY));
    expect_fatal_state("first parity flag");
    expect_parity_entry(since, ENG_CQP, "first parity flag");

    // second event, in FATAL
    clear_fatal("FATAL");
    log_pointer(since);
    flag_and_read(PAR_CP, irq, flag_at, irq_at);
    $display("second parity flag: o_fw_irq %s", after_flag(irq_at));
    check(irq[3:0] == 4'h6, $sformatf("second parity flag in FATAL: IRQ_STATUS reads 0x%0h, 0x6 expected",
                                      irq));
    check(irq_at == FATAL_DELAY, $sformatf("second parity flag: IRQ_STATUS.FATAL set %s, F+%0d expected",
                                           after_flag(irq_at), FATAL_DELAY));
    expect_parity_entry(since, PAR_CP, "second parity flag");
    read_reg(sqs_fw::REG_STATUS, status);
    check(status[11:8] == CST_FATAL && vif.o_csts_cfs === 1'b1, $sformatf(
          "STATUS reads 0x%08h after the second parity flag", status));

    // third event, while a controller reset waits for the reset done of the MSI-X engine
    env.msix.hold_done = 1'b1;
    env.pcie.disable_ctrl();
    for (int cycles = 0; cycles < 2000 && vif.o_ctrl_state !== CST_RESETTING; cycles++) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(20);
    clear_fatal("RESETTING");
    log_pointer(since);
    flag_and_read(PAR_PCIE, irq, flag_at, irq_at);
    $display("parity flag in a controller reset: o_fw_irq %s", after_flag(irq_at));
    check(vif.o_ctrl_state === CST_RESETTING, "the controller reset ended before the third parity flag");
    check(irq[3:0] == 4'h6, $sformatf("parity flag in a controller reset: IRQ_STATUS reads 0x%0h, 0x6 expected",
                                      irq));
    check(irq_at == FATAL_DELAY, $sformatf(
          "parity flag in a controller reset: IRQ_STATUS.FATAL set %s, F+%0d expected",
          after_flag(irq_at), FATAL_DELAY));
    expect_parity_entry(since, PAR_PCIE, "parity flag in a controller reset");
    env.msix.hold_done = 1'b0;
    env.pcie.wait_rdy(1'b0, 50000);
    env.wait_cycles(1);
    ctrl_resets++;
    foreach (queue_live[q]) queue_live[q] = 1'b0;
    settle();
    check(vif.o_csts_cfs === 1'b0 && vif.o_ctrl_state === CST_DISABLED,
          "CSTS.CFS or the state not cleared by the controller reset");
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'h4);
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h1);
    env.fw.paused = 1'b0;

    enable();
    create_queues();
    traffic(1000);
    env.drain();
  endtask
endclass

// Firmware commands naming a queue above NUM_IOQ whose low QID_W bits name a real queue end
// with their result and the whole 8-bit QID, and leave that real queue alone.
class sqs_test_done_qid_wide extends sqs_test_status_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  task one(fw_op_e op, int sqid, int cqid, fw_result_e expected, int qid);
    int ticket;
    fw_done_t entry;
    issue(op, sqid, cqid, 0, 0, ticket);
    await(ticket, 4000, entry);
    $display("%s SQID %0d CQID %0d: result %0d, QID %0d", op.name(), sqid, cqid, entry.result, entry.qid);
    check(entry.result == expected && entry.qid == qid, $sformatf(
          "%s SQID %0d CQID %0d ended with result %0d QID %0d, expected %s QID %0d", op.name(), sqid,
          cqid, entry.result, entry.qid, expected.name(), qid));
  endtask

  virtual task body();
    int wide = (NUM_IOQ == 1) ? 8 : 134;

    start();
    bring_up();
    create_queues();
    traffic(1000);
    check(wide > NUM_IOQ && wide < 256, $sformatf("QID %0d is no QID above NUM_IOQ", wide));

    one(OP_DELETE_SQ, wide, 0, RES_INVALID, wide);
    one(OP_CREATE_SQ, wide, 1, RES_INVALID, wide);
    one(OP_ABORT, wide, 0, RES_NOT_FOUND, wide);
    one(OP_CREATE_CQ, 0, wide, RES_INVALID, wide);
    one(OP_DELETE_CQ, 0, wide, RES_INVALID, wide);

    // every queue still runs
    traffic(2000);
    env.drain();
  endtask
endclass

function automatic sqs_test create_status_test(string name);
  case (name)
    "cq_count_clear": begin
      sqs_test_cq_count_clear test = new(name);
      return test;
    end
    "shn_table_full": begin
      sqs_test_shn_table_full test = new(name);
      return test;
    end
    "fatal_irq_again": begin
      sqs_test_fatal_irq_again test = new(name);
      return test;
    end
    "done_qid_wide": begin
      sqs_test_done_qid_wide test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
