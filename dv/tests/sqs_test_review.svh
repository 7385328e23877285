// common steps of the design review tests
class sqs_test_review extends sqs_test;
  int unsigned fake_serial;

  function new(string name);
    super.new(name);
    max_cycles = 300000;
    fake_serial = 0;
  endfunction

  function bit [STATUS_W-1:0] status_of(cause_e cause);
    return env.ledger.cause_status[cause];
  endfunction

  function int min_queues(int wanted);
    return (NUM_IOQ < wanted) ? NUM_IOQ : wanted;
  endfunction

  // a command in flight on SQ sqid, or on any SQ if sqid is negative
  function sqs_cmd live_cmd(int sqid, bit with_data);
    sqs_cmd found[$];
    foreach (env.cp.by_key[k]) begin
      sqs_cmd c = env.cp.by_key[k];
      if ((sqid >= 0 && c.sqid != sqid) || c.released || c.cpl_sent || c.aer) continue;
      if (with_data && !(c.kind != KIND_NONE && c.sent > 0 && c.done < c.num_desc)) continue;
      found.push_back(c);
    end
    if (found.size() == 0) return null;
    return found[rng.below(found.size())];
  endfunction

  task wait_live(int sqid, bit with_data, output sqs_cmd cmd, input int limit = 20000);
    int cycles = 0;
    cmd = live_cmd(sqid, with_data);
    while (cmd == null && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
      cmd = live_cmd(sqid, with_data);
    end
    if (cmd == null)
      sqs_tb_log::error($sformatf("no command in flight on SQ %0d within %0d cycles", sqid, limit));
  endtask

  // a copy of a command's fields that the command processor sends as if it still held it
  function sqs_cmd stale_copy(sqs_cmd c);
    sqs_cmd s = new();
    s.serial = 32'h00ff_0000 + fake_serial++;
    s.sqid = c.sqid;
    s.cid = c.cid;
    s.epoch = c.epoch;
    s.tag = c.tag;
    s.gen = c.gen;
    s.kind = c.kind;
    s.de = c.de;
    s.accepted = 1'b1;
    s.cpl_queued = 1'b1;
    s.num_desc = 1;
    s.bursts = new[1];
    s.bursts[0] = 1;
    return s;
  endfunction

  function void inject_desc(sqs_cmd s, int de);
    desc_item_t item;
    item.cmd = s;
    item.index = 0;
    item.serial = s.serial * 256;
    env.cp.desc_queue[de].insert(env.cp.desc_valid[de] ? 1 : 0, item);
  endfunction

  function void inject_cpl(sqs_cmd s, bit [STATUS_W-1:0] status);
    s.status = status;
    env.cp.cpl_queue.push_back(s);
    env.cp.cpl_due.push_back(env.cp.now);
  endfunction

  // the injected requests have been taken at their ports, and their drops counted
  task wait_taken(sqs_cmd s, bit with_desc, bit with_cpl, int limit = 20000);
    int cycles = 0;
    while (((with_desc && s.sent == 0) || (with_cpl && !s.cpl_sent)) && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
    end
    if ((with_desc && s.sent == 0) || (with_cpl && !s.cpl_sent))
      sqs_tb_log::error($sformatf("requests injected for tag %0d not taken within %0d cycles", s.tag,
                                  limit));
    env.wait_cycles(20);
  endtask

  // an insert that the fetch engine did not fetch
  function void inject_insert(int sqid, int cid, int epoch);
    sqs_cmd s = new();
    s.serial = 32'h00fe_0000 + fake_serial++;
    s.sqid = sqid;
    s.cid = cid;
    s.epoch = epoch;
    s.tag = -1;
    env.fetch.in_progress[sqid]++;
    env.fetch.ins_queue.push_back(s);
  endfunction

  task expect_drop_delta(int baseline[NUM_DROP], int expected[NUM_DROP], string where);
    int after[NUM_DROP];
    env.fw.read_drop_counts(after);
    foreach (after[k]) begin
      if (after[k] - baseline[k] != expected[k])
        sqs_tb_log::error($sformatf("%s: DROP_CNT%0d rose by %0d, expected %0d", where, k,
                                    after[k] - baseline[k], expected[k]));
    end
  endtask

  // other counters may move while a teardown drops the requests of its commands
  task expect_refusals(int baseline[NUM_DROP], int delta, string where);
    int after[NUM_DROP];
    env.fw.read_drop_counts(after);
    if (after[DROP_INS_REFUSED] - baseline[DROP_INS_REFUSED] != delta)
      sqs_tb_log::error($sformatf("%s: %0d inserts refused, expected %0d", where,
                                  after[DROP_INS_REFUSED] - baseline[DROP_INS_REFUSED], delta));
  endtask

  task wait_shst(bit [1:0] level, int limit);
    int cycles = 0;
    while (vif.o_csts_shst !== level && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (vif.o_csts_shst !== level)
      sqs_tb_log::error($sformatf("CSTS.SHST did not become %0d within %0d cycles", level, limit));
  endtask

  task wait_full_table(int limit);
    int stuck = 0;
    int cycles = 0;
    while (stuck < 20 && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
      if (vif.i_ins_valid === 1'b1 && vif.o_ins_ready === 1'b0) stuck++;
      else stuck = 0;
    end
    if (stuck < 20) sqs_tb_log::error($sformatf("table not full after %0d cycles", limit));
  endtask

  // the log entries of controller-fatal severity, to tell which event brought the block down
  task show_fatal(string where);
    bit [63:0] entries[$];
    int written;
    env.fw.read_log(entries, written);
    foreach (entries[i]) begin
      if (i < written && entries[i][37:36] == SEV_FATAL)
        $display("%s: fatal event class %0d source %0d %s %0d at cycle %0d", where,
                 entries[i][35:32], entries[i][42:38], entries[i][43] ? "QID" : "tag",
                 entries[i][55:44], entries[i][31:0]);
    end
  endtask

  task restart();
    enable();
    create_queues();
  endtask
endclass

// requests with an old epoch after their queue was deleted and created again
class sqs_test_stale_epoch extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.rd_latency = 300;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.early_cpl_pct = 0;
  endfunction

  virtual task body();
    int baseline[NUM_DROP];
    int expected[NUM_DROP];
    sqs_cmd old;
    sqs_cmd fresh;
    sqs_cmd stale;

    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);

    // the queue goes while commands of its old epoch are moving data
    wait_live(1, 1'b1, old);
    if (old == null) return;
    stale = stale_copy(old);
    env.fw.expect_result(OP_DELETE_SQ, 1, 0, 0, 0, RES_OK);
    env.fw.create_queue(1, cq_of(1), 1'b0);
    env.wait_cycles(2000);
    wait_live(1, 1'b1, fresh);
    if (fresh == null) return;
    if (fresh.epoch == stale.epoch)
      sqs_tb_log::error($sformatf("SQ 1 enabled again with its old epoch %0d", stale.epoch));

    // a late descriptor and completion of the old command, and the same for a live command
    // of the new epoch that carries the old epoch
    env.fw.read_drop_counts(baseline);
    inject_desc(stale, stale.de);
    inject_cpl(stale, 16'h0000);
    begin
      sqs_cmd mixed = stale_copy(fresh);
      mixed.epoch = stale.epoch;
      inject_desc(mixed, fresh.de);
      inject_cpl(mixed, 16'h0000);
      wait_taken(stale, 1'b1, 1'b1);
      wait_taken(mixed, 1'b1, 1'b1);
    end
    expected = '{default: 0};
    expected[DROP_DESC] = 2;
    expected[DROP_CPL] = 2;
    expect_drop_delta(baseline, expected, "stale epoch");
    env.drain();
  endtask
endclass

// a late descriptor after an abort, once the tag belongs to another command
class sqs_test_stale_gen extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    max_cycles = 300000 + 100 * NUM_TAGS;
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 4;
    cfg.fetch_max = 16;
    cfg.fetch_pct = 60;
    cfg.sq_depth = 32;
    cfg.rd_latency = 200;
    cfg.desc_max = 3;
    cfg.burst_max = 2;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 4;
    cfg.cpl_delay_max = 2;
    cfg.early_cpl_pct = 0;
    cfg.late_pct = 0;
  endfunction

  function bit reused(int tag, int gen);
    for (int g = 0; g < 16; g++) begin
      if (g != gen && env.ledger.live_by_key.exists(sqs_ledger::key(tag, g))) return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual task body();
    int aborted = 0;
    int baseline[NUM_DROP];
    int expected[NUM_DROP];

    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);

    for (int round = 0; round < 6; round++) begin
      sqs_cmd victim;
      sqs_cmd stale;
      int result;
      int cycles = 0;
      wait_live(-1, 1'b1, victim);
      if (victim == null) return;
      stale = stale_copy(victim);
      env.fw.run(OP_ABORT, victim.sqid, 0, 0, victim.cid, result);
      if (result != RES_OK) continue;
      aborted++;
      while (!reused(stale.tag, stale.gen) && cycles < 20000 + 20 * NUM_TAGS) begin
        env.wait_cycles(1);
        cycles++;
      end
      if (!reused(stale.tag, stale.gen)) begin
        sqs_tb_log::error($sformatf("tag %0d not given out again within %0d cycles", stale.tag,
                                    cycles));
        continue;
      end
      env.fw.read_drop_counts(baseline);
      inject_desc(stale, stale.de);
      inject_cpl(stale, 16'h0000);
      wait_taken(stale, 1'b1, 1'b1);
      expected = '{default: 0};
      expected[DROP_DESC] = 1;
      expected[DROP_CPL] = 1;
      expect_drop_delta(baseline, expected, $sformatf("late requests for tag %0d gen %0d", stale.tag,
                                                    stale.gen));
    end
    if (aborted == 0) sqs_tb_log::error("no ABORT found its command");

    // the command processor itself sends descriptors after releases
    cfg.late_pct = 100;
    for (int round = 0; round < 10; round++) begin
      sqs_cmd victim;
      int result;
      wait_live(-1, 1'b1, victim);
      if (victim == null) return;
      env.fw.run(OP_ABORT, victim.sqid, 0, 0, victim.cid, result);
      env.wait_cycles(rng.range(0, 300));
    end
    cfg.late_pct = 0;
    env.drain();
  endtask
endclass

// an AXI error on the last burst of a command whose completion is requested at once
class sqs_test_slverr_last extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    cfg.none_weight = 0;
    cfg.cpl_delay_max = 0;
    cfg.rd_latency = 60;
  endfunction

  function void data_errors(int permille);
    for (int d = 0; d < NUM_DE; d++) env.hosts[d + 1].slverr_permille = permille;
  endfunction

  // every command fetched in the window moves data into an error, so every completion of
  // the window carries the DATA_ERR status
  task window(string what, int early_pct, bit with_abort, output bit fatal);
    sqs_sb_pkg::sqs_scoreboard sb = sqs_sb_pkg::sqs_scoreboard::current;
    int total;
    int errs;
    int releases;
    env.drain();
    cfg.early_cpl_pct = early_pct;
    total = sb.sum_cqe();
    errs = sb.completions_with(status_of(CAUSE_DATA_ERR));
    releases = sb.sum_rel();
    fatal = 1'b0;
    data_errors(1000);
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(3000);
    env.fetch.generate_on = 1'b0;
    if (vif.o_csts_cfs === 1'b1) begin
      sqs_tb_log::error($sformatf("%s: controller-fatal event", what));
      show_fatal(what);
      data_errors(0);
      fatal = 1'b1;
      return;
    end
    env.drain();
    data_errors(0);
    total = sb.sum_cqe() - total;
    errs = sb.completions_with(status_of(CAUSE_DATA_ERR)) - errs;
    releases = sb.sum_rel() - releases;
    $display("%s: %0d completions, %0d with DATA_ERR, %0d releases", what, total, errs, releases);
    if (total == 0) sqs_tb_log::error($sformatf("%s: no command completed", what));
    if (errs != total)
      sqs_tb_log::error($sformatf("%s: %0d of %0d completions lack the DATA_ERR status", what,
                                  total - errs, total));
    if (!with_abort && releases != 0)
      sqs_tb_log::error($sformatf("%s: %0d releases with DONE_ERR logged only", what, releases));
  endtask

  virtual task body();
    bit [31:0] log_only;
    bit fatal;
    bring_up();
    create_queues();
    traffic(1000);
    window("completion before the done report", 100, 1'b1, fatal);
    if (!fatal) window("completion right after the done report", 0, 1'b1, fatal);
    log_only = severity & ~(32'h3 << (2 * EV_DONE_ERR));
    if (fatal) begin
      controller_reset("cc_en");
      restart();
    end
    env.fw.write_ok(sqs_fw::REG_SEVERITY, log_only);
    window("DONE_ERR logged only", 50, 1'b0, fatal);
    env.fw.write_ok(sqs_fw::REG_SEVERITY, severity);
    if (fatal) begin
      controller_reset("cc_en");
      restart();
    end
    traffic(1000);
    env.drain();
  endtask
endclass

// a delete, or a normal shutdown, while a fetch from the queue is half done
class sqs_test_half_fetch extends sqs_test_review;
  bit shutdown;

  function new(string name, bit shutdown);
    super.new(name);
    this.shutdown = shutdown;
  endfunction

  virtual function void configure();
    num_queues = min_queues(2);
    num_cqs = num_queues;
    cfg.fetch_axi = 1'b1;
    cfg.rd_latency = 300;
    cfg.fetch_pct = 40;
    cfg.fetch_max = 8;
    cfg.cpl_delay_max = 40;
  endfunction

  // commands whose fetch read is still in flight on SQ sqid (any SQ if negative)
  task wait_half(int sqid, output sqs_cmd half[$]);
    int cycles = 0;
    half.delete();
    while (half.size() == 0 && cycles < 20000) begin
      foreach (env.fetch.fetching[s])
      if (sqid < 0 || env.fetch.fetching[s].sqid == sqid) half.push_back(env.fetch.fetching[s]);
      if (half.size() == 0) env.wait_cycles(1);
      cycles++;
    end
    if (half.size() == 0) sqs_tb_log::error("no fetch in flight");
  endtask

  function void check_half(sqs_cmd half[$], string where);
    foreach (half[i]) begin
      if (!half[i].accepted)
        sqs_tb_log::error($sformatf("%s: command SQ %0d CID 0x%0h fetched before the fence was refused",
                                    where, half[i].sqid, half[i].cid));
      else if (env.ledger.busy(half[i].sqid, half[i].cid))
        sqs_tb_log::error($sformatf("%s: command SQ %0d CID 0x%0h has no completion", where,
                                    half[i].sqid, half[i].cid));
    end
  endfunction

  virtual task body();
    sqs_cmd half[$];
    int baseline[NUM_DROP];

    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(1500);

    if (!shutdown) begin
      for (int round = 0; round < 3; round++) begin
        env.fw.read_drop_counts(baseline);
        wait_half(1, half);
        env.fw.expect_result(OP_DELETE_SQ, 1, 0, 0, 0, RES_OK);
        check_half(half, "delete");
        expect_refusals(baseline, 0, "delete during a fetch");
        env.fw.create_queue(1, cq_of(1), 1'b0);
        env.wait_cycles(1000);
      end
      env.drain();
      return;
    end

    env.fw.read_drop_counts(baseline);
    wait_half(-1, half);
    begin
      int aborts = env.ledger.abort_completions;
      env.pcie.shutdown(1'b0);
      wait_shst(2'b10, 60000);
      if (vif.o_csts_cfs !== 1'b0 || vif.o_csts_rdy !== 1'b1)
        sqs_tb_log::error("normal shutdown ended with CSTS.CFS set or CSTS.RDY clear");
      check_half(half, "shutdown");
      if (env.ledger.abort_completions != aborts)
        sqs_tb_log::error("normal shutdown aborted commands");
    end
    env.fetch.generate_on = 1'b0;
    expect_refusals(baseline, 0, "shutdown during a fetch");
    controller_reset("cc_en");
    restart();
    traffic(2000);
    env.drain();
  endtask
endclass

// traffic on one queue only, so that inserts and unlinks meet on one list
class sqs_test_one_queue extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = 1;
    num_cqs = 1;
    cfg.fetch_pct = 60;
    cfg.fetch_max = 16;
    cfg.sq_depth = 64;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 6;
    cfg.cpl_delay_max = 0;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.rd_latency = 8;
    cfg.wr_latency = 2;
  endfunction

  virtual task body();
    int zero[NUM_DROP];
    bring_up();
    create_queues();
    traffic(20000);
    env.drain();
    zero = '{default: 0};
    expect_drop_counts(zero, "one queue");
    expect_abort_count("one queue");
  endtask
endclass

// several descriptors per command and done reports back to back on one engine
class sqs_test_back_to_back extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(2);
    num_cqs = num_queues;
    cfg.fetch_pct = 50;
    cfg.desc_max = 4;
    cfg.burst_max = 1;
    cfg.edone_gap_pct = 0;
    cfg.done_ready_pct = 100;
    cfg.edesc_ready_pct = 100;
    cfg.early_cpl_pct = 50;
    cfg.cpl_delay_max = 0;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.rd_latency = 8;
    cfg.wr_latency = 2;
    cfg.eng_depth = 8;
  endfunction

  virtual task body();
    int zero[NUM_DROP];
    bring_up();
    create_queues();
    traffic(20000);
    env.drain();
    zero = '{default: 0};
    expect_drop_counts(zero, "back to back");
  endtask
endclass

// ABORT against commands that may be completing at the same time, also in mid-burst
class sqs_test_abort_race extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.cpl_delay_max = 2;
    cfg.early_cpl_pct = 30;
    cfg.rd_latency = 100;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.late_pct = 50;
  endfunction

  virtual task body();
    int found = 0;
    int missed = 0;
    int result;
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    for (int round = 0; round < 40; round++) begin
      sqs_cmd victim;
      wait_live(-1, round % 2, victim);
      if (victim == null) return;
      env.fw.run(OP_ABORT, victim.sqid, 0, 0, victim.cid, result);
      if (result == RES_OK) found++;
      else if (result == RES_NOT_FOUND) missed++;
      else sqs_tb_log::error($sformatf("ABORT ended with result %0d", result));
      env.wait_cycles(rng.range(0, 100));
    end
    $display("aborts: %0d found, %0d not found", found, missed);
    if (found == 0) sqs_tb_log::error("no ABORT found its command");

    // no such command, and a queue that is not active
    env.fw.expect_result(OP_ABORT, 1, 0, 0, (env.fetch.next_cid[1] + 30000) % 65536, RES_NOT_FOUND);
    if (num_queues < NUM_IOQ) env.fw.expect_result(OP_ABORT, NUM_IOQ, 0, 0, 0, RES_NOT_FOUND);
    env.drain();
    expect_abort_count("abort race");
  endtask
endclass

// inserts after the fence acknowledge of a delete, and after the global fence acknowledge
class sqs_test_insert_fenced extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(2);
    num_cqs = num_queues;
    cfg.rd_latency = 400;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
  endfunction

  task count_proto(int sqid, output int count);
    bit [63:0] entries[$];
    int written;
    count = 0;
    env.fw.read_log(entries, written);
    foreach (entries[i]) begin
      if (i < written && entries[i][35:32] == EV_PROTO_INSERT && entries[i][43] &&
          entries[i][55:44] == 12'(sqid))
        count++;
    end
  endtask

  virtual task body();
    sqs_cmd busy;
    int baseline[NUM_DROP];
    int ticket;
    int old_epoch;
    int proto_first;
    int proto_last;
    fw_done_t entry;

    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);

    // SQ 1 is draining with its fence acknowledged while its bursts finish
    wait_live(1, 1'b1, busy);
    if (busy == null) return;
    count_proto(1, proto_first);
    old_epoch = env.fetch.epoch[1];
    env.fw.start(OP_DELETE_SQ, 1, 0, 0, 0, ticket);
    while (env.perf.fence_ack[1] < 0) env.wait_cycles(1);
    if (env.fw.done_by_ticket.exists(ticket))
      sqs_tb_log::error("delete of SQ 1 done before inserts after its fence could be tried");
    env.fw.read_drop_counts(baseline);
    inject_insert(1, 16'hfff0, old_epoch);
    inject_insert(1, 16'hfff1, (old_epoch + 1) % 16);
    env.wait_cycles(50);
    expect_refusals(baseline, 2, "inserts after the fence acknowledge");
    env.fw.wait_done(ticket, entry);
    if (entry.result != RES_OK) sqs_tb_log::error($sformatf("delete of SQ 1 ended %0d", entry.result));
    count_proto(1, proto_last);
    if (proto_last - proto_first != 2)
      sqs_tb_log::error($sformatf("%0d PROTO_INSERT events for SQ 1 in the log, expected 2",
                                  proto_last - proto_first));
    env.fw.create_queue(1, cq_of(1), 1'b0);
    env.wait_cycles(1000);

    // a normal shutdown with its global fence acknowledged
    env.pcie.shutdown(1'b0);
    while (vif.i_gfence_ack !== 1'b1) env.wait_cycles(1);
    env.fw.read_drop_counts(baseline);
    inject_insert(1, 16'hfff2, env.fetch.epoch[1]);
    env.wait_cycles(50);
    expect_refusals(baseline, 1, "insert after the global fence");
    wait_shst(2'b10, 60000);
    controller_reset("cc_en");
    restart();
    traffic(1000);
    env.drain();
  endtask
endclass

// deletes under traffic on a nearly full table, so walks meet completions on their own queue
class sqs_test_delete_busy extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.fetch_pct = 60;
    cfg.sq_depth = 40;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 4;
    cfg.cpl_delay_max = 3;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.rd_latency = 30;
  endfunction

  virtual task body();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      int q = 1 + rng.below(num_queues);
      env.wait_cycles(rng.range(100, 600));
      env.fw.expect_result(OP_DELETE_SQ, q, 0, 0, 0, RES_OK);
      if (env.ledger.count_sq(q) != 0)
        sqs_tb_log::error($sformatf("SQ %0d delete done with %0d commands in flight", q,
                                    env.ledger.count_sq(q)));
      env.fw.create_queue(q, cq_of(q), 1'b0);
    end
    env.drain();
  endtask
endclass

// engine resets while commands are RETIRING, then a delete of the queues they came from
class sqs_test_engine_reset extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.early_cpl_pct = 100;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.rd_latency = 200;
    cfg.eng_depth = 8;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
  endfunction

  virtual task body();
    sqs_sb_pkg::sqs_scoreboard sb = sqs_sb_pkg::sqs_scoreboard::current;
    int resets = 0;
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    for (int round = 0; round < 6; round++) begin
      int d = rng.below(NUM_DE);
      env.fw.expect_result(OP_RESET_ENGINE, 0, 0, d, 0, RES_OK);
      resets++;
      env.wait_cycles(rng.range(200, 800));
    end
    $display("%0d engine resets, %0d completions with the ENG_RESET status", resets,
             sb.completions_with(status_of(CAUSE_ENG_RESET)));
    if (sb.completions_with(status_of(CAUSE_ENG_RESET)) == 0)
      sqs_tb_log::error("no command was aborted by an engine reset");

    // engine reset, then at once a delete of a queue whose commands it flushed
    env.fw.expect_result(OP_RESET_ENGINE, 0, 0, 0, 0, RES_OK);
    env.fw.expect_result(OP_DELETE_SQ, 1, 0, 0, 0, RES_OK);
    env.fw.create_queue(1, cq_of(1), 1'b0);
    env.drain();
  endtask
endclass

// firmware commands that meet on one queue run in FIFO order
class sqs_test_fw_order extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(3);
    num_cqs = num_queues;
    cfg.rd_latency = 400;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
  endfunction

  virtual task body();
    sqs_cmd busy;
    int tickets[5];
    fw_result_e wanted[5];
    fw_done_t entry;

    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    wait_live(1, 1'b1, busy);
    if (busy == null) return;

    // the delete is still walking or draining when the others run
    env.fw.start(OP_DELETE_SQ, 1, 0, 0, 0, tickets[0]);
    env.fw.start(OP_DELETE_SQ, 1, 0, 0, 0, tickets[1]);
    env.fw.start(OP_CREATE_SQ, 1, cq_of(1), 0, 0, tickets[2]);
    env.fw.start(OP_ABORT, 1, 0, 0, busy.cid, tickets[3]);
    env.fw.start(OP_DELETE_CQ, 0, cq_of(1), 0, 0, tickets[4]);
    wanted = '{RES_OK, RES_REFUSED, RES_REFUSED, RES_NOT_FOUND, RES_REFUSED};
    foreach (tickets[i]) begin
      env.fw.wait_done(tickets[i], entry);
      if (entry.result != wanted[i])
        sqs_tb_log::error($sformatf("command %0d of the sequence ended %0d, expected %s", i,
                                    entry.result, wanted[i].name()));
    end

    // the same queue once it is deleted
    env.fw.expect_result(OP_DELETE_SQ, 1, 0, 0, 0, RES_OK);
    env.fw.expect_result(OP_ABORT, 1, 0, 0, busy.cid, RES_NOT_FOUND);
    env.fw.expect_result(OP_DELETE_CQ, 0, cq_of(1), 0, 0, RES_OK);
    env.fw.expect_result(OP_CREATE_SQ, 1, cq_of(1), 0, 0, RES_INVALID);
    env.fw.expect_result(OP_CREATE_CQ, 0, cq_of(1), 0, 0, RES_OK);
    env.fw.create_queue(1, cq_of(1), 1'b0);
    traffic(1000);
    env.drain();
  endtask
endclass

// a delete, and then a controller reset, while the table is full and an insert waits
class sqs_test_full_table extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(2);
    num_cqs = num_queues;
    max_cycles = 300000 + 100 * NUM_TAGS;
    cfg.fetch_pct = 60;
    cfg.fetch_max = 16;
    cfg.sq_depth = NUM_TAGS;
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 8 * NUM_TAGS;
  endfunction

  virtual task body();
    int refused;
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    wait_full_table(40000 + 40 * NUM_TAGS);
    env.fw.expect_result(OP_DELETE_SQ, 1, 0, 0, 0, RES_OK);
    env.fw.create_queue(1, cq_of(1), 1'b0);

    wait_full_table(40000 + 40 * NUM_TAGS);
    refused = env.fetch.refused;
    controller_reset("cc_en");
    if (env.fetch.refused == refused)
      sqs_tb_log::error("the insert waiting for a tag was not answered in the controller reset");
    cfg.cpl_delay_max = 3;
    restart();
    traffic(2000);
    env.drain();
  endtask
endclass

// a controller reset during a delete, an abort, an engine reset and a shutdown
class sqs_test_reset_during extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.rd_latency = 400;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
  endfunction

  virtual task body();
    sqs_cmd busy;
    sqs_cmd other;
    int tickets[3];
    fw_done_t entry;

    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    wait_live(1, 1'b1, busy);
    wait_live(-1, 1'b1, other);
    if (busy == null || other == null) return;
    env.fw.start(OP_DELETE_SQ, 1, 0, 0, 0, tickets[0]);
    env.fw.start(OP_ABORT, other.sqid, 0, 0, other.cid, tickets[1]);
    env.fw.start(OP_RESET_ENGINE, 0, 0, NUM_DE - 1, 0, tickets[2]);
    controller_reset("cc_en");
    env.fw.wait_done(tickets[0], entry);
    if (entry.result != RES_FLUSHED)
      sqs_tb_log::error($sformatf("delete cut by a controller reset ended %0d", entry.result));
    env.fw.wait_done(tickets[1], entry);
    if (!(entry.result inside {RES_OK, RES_NOT_FOUND, RES_FLUSHED}))
      sqs_tb_log::error($sformatf("abort cut by a controller reset ended %0d", entry.result));
    env.fw.wait_done(tickets[2], entry);
    if (!(entry.result inside {RES_OK, RES_FLUSHED}))
      sqs_tb_log::error($sformatf("engine reset cut by a controller reset ended %0d", entry.result));

    restart();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    env.pcie.shutdown(1'b0);
    wait_shst(2'b01, 100);
    controller_reset("cc_en");
    restart();
    traffic(2000);
    env.drain();
  endtask
endclass

// SLVERR on a CQ post write during a normal shutdown
class sqs_test_fatal_shutdown extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.rd_latency = 300;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
  endfunction

  virtual task body();
    longint error_cycle = -1;
    longint cycle = 0;
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    env.pcie.shutdown(1'b0);
    env.hosts[ENG_CQP].slverr_permille = 1000;
    while (vif.o_csts_cfs !== 1'b1 && cycle < 20000) begin
      @(posedge vif.i_clk);
      cycle++;
      if (error_cycle < 0 && vif.i_tap_bvalid[ENG_CQP] && vif.i_tap_bready[ENG_CQP] &&
          vif.i_tap_bresp[ENG_CQP] == 2'b10)
        error_cycle = cycle;
    end
    env.hosts[ENG_CQP].slverr_permille = 0;
    if (error_cycle < 0) sqs_tb_log::error("no CQ post write ended with SLVERR");
    else if (vif.o_csts_cfs !== 1'b1) sqs_tb_log::error("CSTS.CFS not set after the CQ post SLVERR");
    else begin
      if (cycle - error_cycle > 8)
        sqs_tb_log::error($sformatf("CSTS.CFS set %0d cycles after the SLVERR response",
                                    cycle - error_cycle));
      @(posedge vif.i_clk);
      if (vif.o_csts_shst !== 2'b10 || vif.o_gfence !== 1'b1 || vif.o_csts_rdy !== 1'b1)
        sqs_tb_log::error($sformatf("fatal event in shutdown left SHST %0d, o_gfence %0b, RDY %0b",
                                    vif.o_csts_shst, vif.o_gfence, vif.o_csts_rdy));
    end
    controller_reset("cc_en");
    restart();
    traffic(2000);
    env.drain();
  endtask
endclass

// host events that meet a running controller reset
class sqs_test_host_events extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.rd_latency = 200;
  endfunction

  virtual task body();
    bring_up();
    create_queues();
    traffic(1000);

    // CC.EN set again before the reset sequence has ended
    env.pcie.disable_ctrl();
    env.pcie.write(HREG_CC, env.pcie.cc | 32'h1);
    env.pcie.wait_rdy(1'b0, 50000);
    ctrl_resets++;
    env.pcie.wait_rdy(1'b1, 2000);
    foreach (queue_live[q]) queue_live[q] = 1'b0;
    create_queues();
    traffic(1000);

    // an NSSR during the sequence of CC.EN
    env.pcie.disable_ctrl();
    env.pcie.subsystem_reset();
    env.pcie.wait_rdy(1'b0, 50000);
    ctrl_resets++;
    if (vif.o_csts_nssro !== 1'b1) sqs_tb_log::error("CSTS.NSSRO not set by an NSSR during a reset");
    env.pcie.clear_nssro();
    restart();
    traffic(1000);

    // an FLR during the sequence of CC.EN
    env.pcie.disable_ctrl();
    env.pcie.flr();
    ctrl_resets++;
    if (vif.o_csts_rdy !== 1'b0) sqs_tb_log::error("CSTS.RDY set after an FLR during a reset");
    restart();
    traffic(1000);
    env.drain();
  endtask
endclass

// SLVERR on every read burst of two read engines
class sqs_test_error_storm extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = min_queues(4);
    num_cqs = num_queues;
    cfg.read_weight = 4;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.burst_max = 4;
    cfg.beat_errors = 1'b0;
    cfg.rd_latency = 40;
  endfunction

  virtual task body();
    bring_up();
    create_queues();
    for (int d = 0; d < NUM_DMA && d < 2; d++) env.hosts[d + 1].slverr_permille = 1000;
    traffic(8000);
    for (int d = 0; d < NUM_DMA && d < 2; d++) env.hosts[d + 1].slverr_permille = 0;
    env.drain();
    if (vif.o_csts_cfs !== 1'b0) sqs_tb_log::error("an error storm of command events became fatal");
  endtask
endclass

// ABORT of the newest command of a queue that holds most of the table
class sqs_test_abort_deep extends sqs_test_review;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    num_queues = 1;
    num_cqs = 1;
    cfg.admin_pct = 0;
    cfg.fetch_pct = 50;
    cfg.fetch_max = 16;
    cfg.sq_depth = NUM_TAGS;
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 8 * NUM_TAGS;
  endfunction

  virtual task body();
    sqs_cmd newest;
    int result;
    longint start;
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    while (env.ledger.count_sq(1) < NUM_TAGS * 7 / 8) env.wait_cycles(10);
    foreach (env.cp.by_key[k]) begin
      sqs_cmd c = env.cp.by_key[k];
      if (c.sqid == 1 && !c.cpl_sent && (newest == null || c.insert_cycle > newest.insert_cycle))
        newest = c;
    end
    start = env.cycle;
    env.fw.run(OP_ABORT, 1, 0, 0, newest.cid, result);
    $display("ABORT of the newest of %0d commands on SQ 1 ended %0d after %0d cycles",
             env.ledger.count_sq(1), result, env.cycle - start);
    if (result != RES_OK) sqs_tb_log::error($sformatf("ABORT of the newest command ended %0d", result));
    cfg.cpl_delay_max = 3;
    env.cp.complete_held();
    env.drain();
  endtask
endclass

function automatic sqs_test create_review_test(string name);
  case (name)
    "review_stale_epoch": begin
      sqs_test_stale_epoch test = new(name);
      return test;
    end
    "review_stale_gen": begin
      sqs_test_stale_gen test = new(name);
      return test;
    end
    "review_slverr_last": begin
      sqs_test_slverr_last test = new(name);
      return test;
    end
    "review_delete_fetch": begin
      sqs_test_half_fetch test = new(name, 1'b0);
      return test;
    end
    "review_shutdown_fetch": begin
      sqs_test_half_fetch test = new(name, 1'b1);
      return test;
    end
    "review_one_queue": begin
      sqs_test_one_queue test = new(name);
      return test;
    end
    "review_back_to_back": begin
      sqs_test_back_to_back test = new(name);
      return test;
    end
    "review_abort_race": begin
      sqs_test_abort_race test = new(name);
      return test;
    end
    "review_insert_fenced": begin
      sqs_test_insert_fenced test = new(name);
      return test;
    end
    "review_delete_busy": begin
      sqs_test_delete_busy test = new(name);
      return test;
    end
    "review_engine_reset": begin
      sqs_test_engine_reset test = new(name);
      return test;
    end
    "review_fw_order": begin
      sqs_test_fw_order test = new(name);
      return test;
    end
    "review_full_table": begin
      sqs_test_full_table test = new(name);
      return test;
    end
    "review_reset_during": begin
      sqs_test_reset_during test = new(name);
      return test;
    end
    "review_fatal_shutdown": begin
      sqs_test_fatal_shutdown test = new(name);
      return test;
    end
    "review_host_events": begin
      sqs_test_host_events test = new(name);
      return test;
    end
    "review_abort_deep": begin
      sqs_test_abort_deep test = new(name);
      return test;
    end
    "review_error_storm": begin
      sqs_test_error_storm test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
