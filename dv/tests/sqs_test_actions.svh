// the ports and outputs of one cycle, as the holds of the pending aborts are judged
typedef struct {
  bit [NUM_DE-1:0] edone_ready;
  bit [NUM_DE-1:0] edone_valid;
  bit [NUM_DE-1:0] edone_taken;
  bit [NUM_DE-1:0] edone_err;
  bit [NUM_DE-1:0] desc_valid;
  bit [NUM_DE-1:0] desc_ready;
  bit [NUM_DE-1:0] desc_taken;
  bit cpl_valid;
  int desc_tag[NUM_DE];
  int desc_gen[NUM_DE];
  int edone_tag[NUM_DE];
  int edone_gen[NUM_DE];
  bit [NUM_DE-1:0] done_valid;
  bit outputs_busy;
  bit cfs;
  bit rdy;
  bit gfence;
  bit parity;
  bit cc_enable;
} abort_sample_t;

typedef struct {
  int port;
  longint taken;
} abort_trigger_t;

// what the tests of the abort sources share: a record of every cycle, the protocol faults
// they inject and the checks of the holds
class sqs_test_abort_base extends sqs_test_event_base;
  localparam int IDLE_BEFORE = 2 * NUM_DMA + 5;

  abort_sample_t history[$];
  longint cfs_seen;
  bit recording;

  function new(string name);
    super.new(name);
    max_cycles = 600000;
  endfunction

  // the cycle of the last sample
  function longint cycle();
    return longint'(history.size()) - 1;
  endfunction

  task record();
    recording = 1'b1;
    cfs_seen = -1;
    forever begin
      abort_sample_t s;
      @(posedge vif.i_clk);
      s.edone_ready = vif.o_edone_ready;
      s.edone_valid = vif.i_edone_valid;
      s.edone_taken = vif.i_edone_valid & vif.o_edone_ready;
      s.edone_err = vif.i_edone_err;
      s.desc_valid = vif.i_desc_valid;
      s.desc_ready = vif.o_desc_ready;
      s.cpl_valid = vif.i_cpl_valid;
      s.desc_taken = vif.i_desc_valid & vif.o_desc_ready;
      for (int d = 0; d < NUM_DE; d++) begin
        s.desc_tag[d] = vif.i_desc_tag[d];
        s.desc_gen[d] = vif.i_desc_gen[d];
        s.edone_tag[d] = vif.i_edone_tag[d];
        s.edone_gen[d] = vif.i_edone_gen[d];
      end
      s.done_valid = vif.o_done_valid;
      s.outputs_busy = (|vif.o_cancel_valid) || vif.o_rel_valid || vif.o_cqe_valid;
      s.cfs = vif.o_csts_cfs;
      s.rdy = vif.o_csts_rdy;
      s.gfence = vif.o_gfence;
      s.parity = vif.i_par_err != '0;
      s.cc_enable = vif.i_hreg_valid && vif.o_hreg_ready && vif.i_hreg_addr == HREG_CC && vif.i_hreg_data[0];
      if (s.cfs && cfs_seen < 0) begin
        cfs_seen = history.size();
      end
      history.push_back(s);
    end
  endtask

  task wait_samples(longint upto);
    while (cycle() < upto) begin
      @(posedge vif.i_clk);
    end
    #0.01;
  endtask

  // the cancel, release and completion outputs were idle from `from` to `to`
  function bit idle(longint from, longint to);
    if (from < 0 || to > cycle()) return 1'b0;
    for (longint c = from; c <= to; c++) begin
      if (history[c].outputs_busy) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit released_with(int tag, int gen, cause_e cause, longint after);
    foreach (probe.rels[i]) begin
      if (probe.rels[i].tag == tag && probe.rels[i].gen == gen && probe.rels[i].cause == cause
          && probe.rels[i].cycle >= after) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task count_lost_actions(int since, output int lost);
    log_entry_t entries[$];
    lost = 0;
    read_new_log(since, entries);
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_LOST_ACTION) begin
        lost++;
        check(entries[i].level == SEV_FATAL, $sformatf("LOST_ACTION logged as %s",
                                                         describe_log(entries[i])));
      end
    end
  endtask

  // read commands whose last descriptor has a burst just started on its engine's tap
  function void running(int engine, output sqs_cmd found[$]);
    found.delete();
    foreach (env.cp.by_key[k]) begin
      sqs_cmd cmd = env.cp.by_key[k];
      if (cmd.kind == KIND_READ && cmd.num_desc > 0 && cmd.sent == cmd.num_desc && cmd.done < cmd.sent
          && !cmd.released && !cmd.cpl_queued && probe.tag_open[cmd.tag] > 0
          && now() - probe.tag_addr_at[cmd.tag] < 20 && (engine < 0 || cmd.de == engine)) begin
        found.push_back(cmd);
      end
    end
  endfunction

  // one more descriptor of a command on a port, ahead of what waits there
  function void inject_desc(sqs_cmd cmd, int port, int ahead);
    desc_item_t item;
    int index = cmd.bursts.size();
    cmd.bursts = new[index+1] (cmd.bursts);
    cmd.bursts[index] = 1;
    item.cmd = cmd;
    item.index = index;
    item.serial = cmd.serial * 256 + index;
    env.cp.desc_queue[port].insert((env.cp.desc_valid[port] ? 1 : 0) + ahead, item);
  endfunction

  // no request on a main-lane port other than the one named, from `from` to `to`
  function bit alone(bit done, int port, longint from, longint to);
    for (longint c = from; c <= to; c++) begin
      bit [NUM_DE-1:0] others_done = history[c].edone_valid;
      bit [NUM_DE-1:0] others_desc = history[c].desc_valid;
      if (done) others_done[port] = 1'b0;
      else others_desc[port] = 1'b0;
      if (others_done != '0 || others_desc != '0 || history[c].cpl_valid) return 1'b0;
    end
    return 1'b1;
  endfunction

  // valid and ready of a port, one pair a cycle, with the done output of its engine (d) and
  // the cancel, release and completion outputs (o) when busy, for a failure message
  function string trace(bit done, int port, longint from, longint to);
    string text = "";
    for (longint c = from; c <= to; c++) begin
      bit valid = done ? history[c].edone_valid[port] : history[c].desc_valid[port];
      bit ready = done ? history[c].edone_ready[port] : history[c].desc_ready[port];
      text = {text, $sformatf(" T+%0d:%0b%0b%s%s", c - from, valid, ready,
                              (done && history[c].done_valid[port]) ? "d" : "",
                              history[c].outputs_busy ? "o" : "")};
    end
    return text;
  endfunction

  // the first cycle from `from` on in which a port took a request
  function longint taken_at(bit done, int port, longint from);
    for (longint c = from; c <= cycle(); c++) begin
      if (done ? history[c].edone_taken[port] : history[c].desc_taken[port]) return c;
    end
    return -1;
  endfunction

  task wait_quiet_system(int limit);
    env.fetch.generate_on = 1'b0;
    for (int cycles = 0; cycles < limit && (env.ledger.count() > 0 || !env.engines_idle()); cycles++) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(50);
  endtask

  // the cycles in which the port took a descriptor of that tag and generation, after `from`
  function void desc_cycles(int port, int tag, int gen, longint from, output longint found[$]);
    found.delete();
    for (longint c = (from < 0) ? 0 : from; c <= cycle(); c++) begin
      if (history[c].desc_taken[port] && history[c].desc_tag[port] == tag
          && history[c].desc_gen[port] == gen) begin
        found.push_back(c);
      end
    end
  endfunction

  function string from_e(longint at, longint e);
    if (at < 0) return "never";
    return (at >= e) ? $sformatf("E+%0d", at - e) : $sformatf("E-%0d", e - at);
  endfunction

  // every port of a kind must show its ready low from `from` to `to`
  function void expect_low(bit done, longint from, longint to, string what);
    for (longint c = from; c <= to; c++) begin
      bit [NUM_DE-1:0] ready = done ? history[c].edone_ready : history[c].desc_ready;
      check(ready == '0, $sformatf("%s: %s ready 0x%0h in cycle T+%0d of the hold", what,
                                   done ? "done port" : "descriptor port", ready, c - (from - 2)));
    end
  endfunction
endclass

// Error reports of the engines while every cancel output is held full by a delete walk: the
// next report of an engine waits until the outputs move, no action is lost and every error
// report of SQ 2, whose completions are held, releases its tag with cause DATA_ERR.
class sqs_test_err_held_outputs extends sqs_test_abort_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 60;
    cfg.fetch_axi = 1'b1;
    cfg.sq_depth = 48;
    cfg.read_weight = 1;
    cfg.write_weight = 0;
    cfg.none_weight = 0;
    cfg.desc_max = 3;
    cfg.burst_max = 4;
    cfg.rd_latency = 300;
    cfg.early_cpl_pct = 0;
    cfg.msix_permille = 0;
    num_queues = (NUM_IOQ < 2) ? NUM_IOQ : 2;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = 1;
    int held_q = num_queues;
    int ticket;
    int since;
    int lost;
    int first;
    int err_reports = 0;
    int released = 0;
    int longest = 0;
    int longest_port = -1;
    longint started;
    longint freed;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    traffic(1000);
    log_pointer(since);

    // A pending abort that has no room stops the main lane, so the error reports of SQ 2
    // come from commands whose bursts are already under way. No engine takes a cancel, so
    // the delete walk fills the cancel buffers.
    cfg.cancel_ready_pct = 0;
    for (int cycles = 0; cycles < 40000 && (probe.open_tags(q) + probe.open_tags(held_q) < 10 || probe.open_tags(held_q) < 3); cycles++) begin
      env.wait_cycles(1);
      if (cycles % 8 == 0) begin
        if (live_of(q) < cfg.sq_depth) void'(fetch_one(q));
        if (live_of(held_q) < cfg.sq_depth) void'(fetch_one(held_q));
      end
    end
    check(probe.open_tags(q) + probe.open_tags(held_q) >= 10 && probe.open_tags(held_q) >= 3, $sformatf(
          "SQ %0d and SQ %0d have %0d and %0d tags with bursts open, 10 and 3 of SQ %0d wanted", q, held_q,
          probe.open_tags(q), probe.open_tags(held_q), held_q));
    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    env.wait_cycles(100);
    started = cycle();
    first = probe.edones.size();

    // SQ 2 keeps its completions from here, so an abort always finds its record live
    env.cp.hold_cpl_sq[held_q] = 1'b1;
    for (int d = 0; d < NUM_DE; d++) begin
      env.hosts[d+1].slverr_permille = 1000;
    end
    env.wait_cycles(2000);
    for (int d = 0; d < NUM_DE; d++) begin
      env.hosts[d+1].slverr_permille = 0;
    end
    freed = cycle();
    cfg.cancel_ready_pct = 100;
    env.wait_cycles(2000);
    expect_done(ticket, RES_OK, 60000, "DELETE_SQ of SQ 1");

    // the longest a report waited on a port after an error report of that port
    for (int d = 0; d < NUM_DE; d++) begin
      longint after_err = -1;
      int run = 0;
      for (longint c = started; c <= freed; c++) begin
        if (history[c].edone_taken[d]) begin
          after_err = history[c].edone_err[d] ? c : -1;
          run = 0;
        end else if (after_err >= 0 && history[c].edone_valid[d] && !history[c].edone_ready[d]) begin
          run++;
          if (run > longest) begin
            longest = run;
            longest_port = d;
          end
        end
      end
    end
    for (int i = first; i < probe.edones.size(); i++) begin
      probe_done_t done = probe.edones[i];
      if (!done.err) continue;
      err_reports++;
      if (done.sqid == held_q) begin
        probe_cqe_t cqe = probe.find_cqe(done.sqid, done.cid, done.cycle);
        check(released_with(done.tag, done.gen, CAUSE_DATA_ERR, done.cycle), $sformatf(
              "error report of cycle %0d on engine %0d: tag %0d of SQ %0d not released with cause DATA_ERR (completion request %0b, completion at %0d status 0x%0h)",
              done.cycle, done.de, done.tag, held_q, done.requested, cqe.cycle, cqe.status));
        released++;
      end
    end
    $display("measure: %0d error reports, %0d of them on SQ %0d, longest wait of a done port %0d cycles (port %0d)",
             err_reports, released, held_q, longest, longest_port);
    check(released >= 2, $sformatf("only %0d error reports on SQ %0d", released, held_q));
    check(longest >= 500, $sformatf(
          "no done port stayed not ready while its error abort waited for the cancel outputs (longest %0d cycles)",
          longest));
    check(cfs_seen < 0, "CSTS.CFS rose while error aborts waited for the cancel outputs");
    count_lost_actions(since, lost);
    check(lost == 0, $sformatf("%0d LOST_ACTION entries in the log", lost));

    env.cp.release_sq(held_q);
    traffic(1000);
    env.drain();
  endtask
endclass

// Descriptors for a tag bound to another engine at command severity: the descriptor ports are
// held from T+2 to T+4 and the tag is aborted, and a second such descriptor in the next cycle
// merges when it names the same tag and generation.
class sqs_test_desc_check extends sqs_test_abort_base;
  bit judge_end;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 5;
    cfg.read_weight = 1;
    cfg.write_weight = 0;
    cfg.none_weight = 0;
    cfg.rd_latency = 120;
  endfunction

  // victims are read commands on RD0, and their descriptors go to the port after it
  task pick(int wanted, output sqs_cmd victims[$]);
    for (int cycles = 0; cycles < 20000; cycles++) begin
      running(0, victims);
      if (victims.size() >= wanted) return;
      env.wait_cycles(1);
    end
    check(1'b0, $sformatf("fewer than %0d read commands with a burst open on RD0", wanted));
  endtask

  // a descriptor for a free tag, which the table drops
  function sqs_cmd unused_tag(sqs_cmd like, int index);
    sqs_cmd cmd = new();
    cmd.serial = 32'h00ff_0000 + index;
    cmd.sqid = like.sqid;
    cmd.epoch = like.epoch;
    cmd.tag = NUM_TAGS - 1 - index;
    while (cmd.tag > 0 && probe.tag_live[cmd.tag]) cmd.tag--;
    cmd.gen = probe.tag_gen[cmd.tag];
    cmd.kind = KIND_READ;
    cmd.de = -1;
    cmd.num_desc = 1000;
    cmd.bursts = new[1];
    cmd.bursts[0] = 1;
    return cmd;
  endfunction

  // nothing waits on the main lane or is about to
  function bit lane_empty();
    foreach (env.cp.desc_queue[d]) begin
      if (env.cp.desc_queue[d].size() > 0) return 1'b0;
    end
    return env.cp.cpl_queue.size() == 0 && vif.i_edone_valid == '0;
  endfunction

  // The main lane empties with no new commands, then fresh commands are fetched one at a time
  // until one reads on RD0. No done report is taken from then on, so no completion follows,
  // and the engines start the descriptors of a tag whose report they hold, so that no
  // descriptor port stays busy.
  task quiet_pick(output sqs_cmd victims[$]);
    victims.delete();
    env.fetch.generate_on = 1'b0;
    for (int cycles = 0; cycles < 20000 && !lane_empty(); cycles++) begin
      env.wait_cycles(1);
    end
    cfg.eng_tag_serial = 1'b0;
    foreach (env.engines[i]) env.engines[i].hold_reports = 1'b1;
    for (int cycles = 0; cycles < 4000 && victims.size() == 0; cycles++) begin
      if (cycles % 16 == 0) void'(fetch_one(1 + (cycles / 16) % num_queues));
      env.wait_cycles(1);
      running(0, victims);
    end
    for (int cycles = 0; cycles < 100 && !(idle(cycle() - IDLE_BEFORE - 2, cycle()) && lane_empty()); cycles++) begin
      env.wait_cycles(1);
    end
  endtask

  function void resume();
    if (!judge_end) return;
    foreach (env.engines[i]) env.engines[i].hold_reports = 1'b0;
    cfg.eng_tag_serial = 1'b1;
    env.fetch.generate_on = 1'b1;
  endfunction

  // The PROTO_BIND descriptor is followed by two the table drops. The first is taken in T+1,
  // before the hold, and the second in T+5 when every output stayed idle.
  task single(int attempt, output bit exact);
    sqs_cmd victims[$];
    longint taken[$];
    longint mark = cycle();
    longint next;
    longint last;
    int port = 1 % NUM_DE;
    exact = 1'b0;
    if (judge_end) quiet_pick(victims);
    else pick(1, victims);
    if (victims.size() == 0 || judge_end && probe.tag_open[victims[0].tag] == 0) begin
      resume();
      return;
    end
    inject_desc(victims[0], port, 0);
    inject_desc(unused_tag(victims[0], 2 * attempt), port, 1);
    inject_desc(unused_tag(victims[0], 2 * attempt + 1), port, 2);
    for (int cycles = 0; cycles < 2000 && taken.size() == 0; cycles++) begin
      env.wait_cycles(1);
      desc_cycles(port, victims[0].tag, victims[0].gen, mark, taken);
    end
    check(taken.size() == 1, "the descriptor for a tag bound to another engine was not taken");
    if (taken.size() == 0) begin
      resume();
      return;
    end
    wait_samples(taken[0] + 30);
    expect_low(1'b0, taken[0] + 2, taken[0] + 4, "PROTO_BIND");
    next = taken_at(1'b0, port, taken[0] + 1);
    last = (next < 0) ? -1 : taken_at(1'b0, port, next + 1);
    $display("PROTO_BIND on port %0d: taken in cycle %0d, the two after it in T+%0d and T+%0d (outputs idle %0b, alone on the main lane %0b)",
             port, taken[0], next - taken[0], last - taken[0], idle(taken[0] - IDLE_BEFORE, taken[0] + 5),
             alone(1'b0, port, taken[0] + 1, taken[0] + 5));
    if (idle(taken[0] - IDLE_BEFORE, taken[0] + 5) && alone(1'b0, port, taken[0] + 1, taken[0] + 5)) begin
      exact = 1'b1;
      if (judge_end) check(next == taken[0] + 1 && last == taken[0] + 5, $sformatf(
            "PROTO_BIND with every output idle: the next descriptors taken in T+%0d and T+%0d, T+1 and T+5 expected (valid, ready:%s)",
            next - taken[0], last - taken[0], trace(1'b0, port, taken[0], taken[0] + 7)));
    end
    resume();
    env.wait_cycles(300);
    check(released_with(victims[0].tag, victims[0].gen, CAUSE_DATA_ERR, taken[0]), $sformatf(
          "PROTO_BIND: tag %0d not released with cause DATA_ERR", victims[0].tag));
  endtask

  task merged();
    sqs_cmd victims[$];
    longint taken[$];
    longint mark;
    int port = 1 % NUM_DE;
    for (int attempt = 0; attempt < 10; attempt++) begin
      mark = cycle();
      pick(1, victims);
      if (victims.size() == 0) return;
      inject_desc(victims[0], port, 0);
      inject_desc(victims[0], port, 1);
      for (int cycles = 0; cycles < 2000 && taken.size() < 2; cycles++) begin
        env.wait_cycles(1);
        desc_cycles(port, victims[0].tag, victims[0].gen, mark, taken);
      end
      env.wait_cycles(300);
      check(taken.size() == 2, "the two descriptors for a tag bound to another engine were not taken");
      if (taken.size() == 2 && taken[1] == taken[0] + 1) begin
        $display("PROTO_BIND: descriptors of tag %0d taken in cycles %0d and %0d", victims[0].tag,
                 taken[0], taken[1]);
        check(cfs_seen < 0, "CSTS.CFS rose after two descriptors of one tag and generation");
        check(released_with(victims[0].tag, victims[0].gen, CAUSE_DATA_ERR, taken[0]), $sformatf(
              "PROTO_BIND: tag %0d not released with cause DATA_ERR", victims[0].tag));
        return;
      end
    end
    check(1'b0, "no two descriptors of one tag were taken in consecutive cycles");
  endtask

  virtual task body();
    int since;
    int lost;
    bit exact = 1'b0;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    set_severity(EV_PROTO_BIND, SEV_COMMAND);
    traffic(1000);
    log_pointer(since);
    for (int attempt = 0; attempt < 3; attempt++) begin
      single(attempt, exact);
    end
    merged();
    count_lost_actions(since, lost);
    check(lost == 0, $sformatf("%0d LOST_ACTION entries in the log", lost));
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    env.drain();
  endtask
endclass

// The end of a hold when every output is idle: an error report's port is ready again in T+3,
// so a report queued behind it on a held engine is taken then, and the descriptor ports after
// a PROTO_BIND descriptor are ready again in T+5.
class sqs_test_hold_end extends sqs_test_desc_check;
  function new(string name);
    super.new(name);
    judge_end = 1'b1;
  endfunction

  // Reports queue up on held engines, then one engine lets its reports go in a quiet system.
  // The next report is judged only if the outputs it may write are still idle in T+3.
  task quiet_reports();
    bit exact = 1'b0;
    for (int attempt = 0; attempt < 10 && !exact; attempt++) begin
      int d = -1;
      longint mark;
      longint first;
      longint second;
      wait_quiet_system(50000);
      foreach (env.engines[i]) begin
        env.engines[i].hold_reports = 1'b1;
        env.hosts[i+1].slverr_permille = 1000;
      end
      for (int i = 0; i < 10; i++) begin
        void'(fetch_one(1 + i % num_queues));
        env.wait_cycles(10);
      end
      for (int cycles = 0; cycles < 20000 && d < 0; cycles++) begin
        bit running = 1'b0;
        env.wait_cycles(1);
        foreach (env.engines[i]) begin
          if (env.engines[i].running_descs.size() > 0) running = 1'b1;
        end
        foreach (env.engines[i]) begin
          if (!running && d < 0 && env.engines[i].reports.size() >= 2 && env.engines[i].reports[0].err) d = i;
        end
      end
      foreach (env.engines[i]) begin
        env.hosts[i+1].slverr_permille = 0;
      end
      if (d >= 0) begin
        for (int cycles = 0; cycles < 2000 && !idle(cycle() - 30, cycle()); cycles++) begin
          env.wait_cycles(1);
        end
        mark = cycle();
        env.engines[d].hold_reports = 1'b0;
        env.wait_cycles(30);
        first = taken_at(1'b1, d, mark);
        second = (first < 0) ? -1 : taken_at(1'b1, d, first + 1);
        $display("quiet reports on engine %0d: taken in cycles %0d and %0d", d, first, second);
        if (first >= 0 && second >= 0 && history[first].edone_err[d] && idle(first - IDLE_BEFORE, first + 3)
            && alone(1'b1, d, first + 1, first + 3)) begin
          exact = 1'b1;
          check(second == first + 3, $sformatf(
                "the report after an error report with every output idle was taken in T+%0d, T+3 expected (valid, ready:%s)",
                second - first, trace(1'b1, d, first, first + 5)));
        end
      end
      foreach (env.engines[i]) begin
        env.engines[i].hold_reports = 1'b0;
      end
      env.wait_cycles(500);
    end
    check(exact, "no error report met every output idle with another report behind it");
    env.fetch.generate_on = 1'b1;
  endtask

  virtual task body();
    bit exact = 1'b0;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    traffic(1000);
    quiet_reports();
    set_severity(EV_PROTO_BIND, SEV_COMMAND);
    traffic(1000);
    for (int attempt = 0; attempt < 20 && !exact; attempt++) begin
      single(attempt, exact);
    end
    check(exact, "no PROTO_BIND descriptor found the outputs idle");
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    env.drain();
  endtask
endclass

// Two descriptors for tags bound to another engine taken in consecutive cycles: the second
// abort finds the register full, LOST_ACTION is raised in the third cycle after it and
// CSTS.CFS follows within 8 cycles.
class sqs_test_lost_bind extends sqs_test_abort_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 20;
    cfg.read_weight = 1;
    cfg.write_weight = 0;
    cfg.none_weight = 0;
    cfg.rd_latency = 120;
  endfunction

  virtual task body();
    int since;
    int lost;
    int port = 1 % NUM_DE;
    bit done = 1'b0;
    log_entry_t entry;
    bit ok;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    set_severity(EV_PROTO_BIND, SEV_COMMAND);
    traffic(1000);
    log_pointer(since);

    for (int attempt = 0; attempt < 10 && !done; attempt++) begin
      sqs_cmd victims[$];
      longint first[$];
      longint second[$];
      longint mark = cycle();
      for (int cycles = 0; cycles < 20000 && victims.size() < 2; cycles++) begin
        env.wait_cycles(1);
        running(0, victims);
      end
      if (victims.size() < 2) break;
      inject_desc(victims[0], port, 0);
      inject_desc(victims[1], port, 1);
      for (int cycles = 0; cycles < 2000 && (first.size() == 0 || second.size() == 0); cycles++) begin
        env.wait_cycles(1);
        desc_cycles(port, victims[0].tag, victims[0].gen, mark, first);
        desc_cycles(port, victims[1].tag, victims[1].gen, mark, second);
      end
      if (first.size() == 0 || second.size() == 0 || second[0] != first[0] + 1) begin
        env.wait_cycles(300);
        check(cfs_seen < 0, "CSTS.CFS rose after two descriptors not taken back to back");
        continue;
      end
      done = 1'b1;
      wait_cfs(200);
      $display("PROTO_BIND: tags %0d and %0d taken in cycles %0d and %0d, CSTS.CFS in cycle %0d",
               victims[0].tag, victims[1].tag, first[0], second[0], cfs_seen);
      expect_low(1'b0, first[0] + 2, first[0] + 4, "first PROTO_BIND");
      check(cfs_seen > second[0] + 3 && cfs_seen <= second[0] + 3 + 8, $sformatf(
            "CSTS.CFS rose %0d cycles after the second descriptor, LOST_ACTION is due in the third and CSTS.CFS within 8 after it",
            cfs_seen - second[0]));
      find_entry(since, EV_LOST_ACTION, -1, entry, ok);
      check(ok, "no LOST_ACTION entry in the log");
      if (ok) begin
        check(entry.level == SEV_FATAL && entry.source == 31 && entry.id == 0, $sformatf(
              "LOST_ACTION logged as %s", describe_log(entry)));
      end
      expect_fatal_state("LOST_ACTION");
    end
    check(done, "no two descriptors for tags bound to another engine were taken back to back");
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    recover();
    traffic(1000);
    env.drain();
  endtask
endclass

// Done reports that find a burst of their tag on the engine's tap, at command severity. Each
// victim gets a second descriptor on its engine, and the engine holds its done reports until
// the first one of every victim is queued while the second still has its burst open. One such
// report holds every done port from T+2 to T+5, and two of them for different tags taken in
// consecutive cycles lose the second abort, with LOST_ACTION in the fourth cycle after it.
class sqs_test_done_busy extends sqs_test_abort_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 20;
    cfg.read_weight = 1;
    cfg.write_weight = 0;
    cfg.none_weight = 0;
    cfg.rd_latency = 40;
    cfg.eng_tag_serial = 1'b0;
    cfg.eng_bursts = 64;
    cfg.eng_running = 8;
  endfunction

  function int report_index(int d, int tag, int gen);
    foreach (env.engines[d].reports[i]) begin
      if (env.engines[d].reports[i].tag == tag && env.engines[d].reports[i].gen == gen) return i;
    end
    return -1;
  endfunction

  // the reports of the victims go first, in the order of the victims
  task prepare(int wanted, output int d, output sqs_cmd victims[$]);
    d = -1;
    victims.delete();
    for (int cycles = 0; cycles < 20000 && d < 0; cycles++) begin
      env.wait_cycles(1);
      for (int e = 0; e < NUM_DMA && d < 0; e++) begin
        running(e, victims);
        if (victims.size() >= wanted) d = e;
      end
    end
    if (d < 0) return;
    while (victims.size() > wanted) void'(victims.pop_back());
    env.engines[d].hold_reports = 1'b1;
    cfg.rready_pct = 10;
    foreach (victims[i]) inject_desc(victims[i], d, i);
    for (int cycles = 0; cycles < 5000; cycles++) begin
      bit ready = 1'b1;
      env.wait_cycles(1);
      foreach (victims[i]) begin
        if (report_index(d, victims[i].tag, victims[i].gen) < 0 || probe.tag_open[victims[i].tag] == 0) ready = 1'b0;
      end
      if (ready) break;
    end
    for (int i = victims.size() - 1; i >= 0; i--) begin
      int k = report_index(d, victims[i].tag, victims[i].gen);
      if (k >= 0 && probe.tag_open[victims[i].tag] > 0) begin
        edone_t entry = env.engines[d].reports[k];
        env.engines[d].reports.delete(k);
        env.engines[d].reports.push_front(entry);
      end else begin
        d = -1;
      end
    end
  endtask

  task let_go(int d);
    env.engines[d].hold_reports = 1'b0;
    env.wait_cycles(20);
    cfg.rready_pct = 100;
  endtask

  // the cycles in which port d took reports of the victims, in their order
  function void report_cycles(int d, sqs_cmd victims[$], longint from, output longint found[$]);
    found.delete();
    foreach (victims[i]) begin
      for (longint c = from; c <= cycle(); c++) begin
        if (history[c].edone_taken[d] && history[c].edone_tag[d] == victims[i].tag
            && history[c].edone_gen[d] == victims[i].gen) begin
          found.push_back(c);
          break;
        end
      end
    end
  endfunction

  task single();
    bit done = 1'b0;
    for (int attempt = 0; attempt < 10 && !done; attempt++) begin
      int d;
      sqs_cmd victims[$];
      longint taken[$];
      longint mark = cycle();
      prepare(1, d, victims);
      if (d < 0) begin
        foreach (env.engines[i]) env.engines[i].hold_reports = 1'b0;
        cfg.rready_pct = 100;
        continue;
      end
      let_go(d);
      report_cycles(d, victims, mark, taken);
      if (taken.size() != 1) continue;
      done = 1'b1;
      wait_samples(taken[0] + 6);
      $display("PROTO_DONE: tag %0d taken on port %0d in cycle %0d", victims[0].tag, d, taken[0]);
      expect_low(1'b1, taken[0] + 2, taken[0] + 5, "PROTO_DONE");
      env.wait_cycles(300);
      check(released_with(victims[0].tag, victims[0].gen, CAUSE_DATA_ERR, taken[0]), $sformatf(
            "PROTO_DONE: tag %0d not released with cause DATA_ERR", victims[0].tag));
    end
    check(done, "no done report found a burst of its tag on the tap");
  endtask

  task lost();
    bit done = 1'b0;
    log_entry_t entry;
    bit ok;
    int since;
    log_pointer(since);
    for (int attempt = 0; attempt < 10 && !done; attempt++) begin
      int d;
      sqs_cmd victims[$];
      longint taken[$];
      longint mark = cycle();
      prepare(2, d, victims);
      if (d < 0) begin
        foreach (env.engines[i]) env.engines[i].hold_reports = 1'b0;
        cfg.rready_pct = 100;
        continue;
      end
      let_go(d);
      report_cycles(d, victims, mark, taken);
      if (taken.size() != 2 || taken[1] != taken[0] + 1) begin
        env.wait_cycles(300);
        check(cfs_seen < 0, "CSTS.CFS rose after two PROTO_DONE reports not taken back to back");
        continue;
      end
      done = 1'b1;
      wait_cfs(200);
      $display("PROTO_DONE: tags %0d and %0d taken on port %0d in cycles %0d and %0d, CSTS.CFS in cycle %0d",
               victims[0].tag, victims[1].tag, d, taken[0], taken[1], cfs_seen);
      check(cfs_seen > taken[1] + 4 && cfs_seen <= taken[1] + 4 + 8, $sformatf(
            "CSTS.CFS rose %0d cycles after the second report, LOST_ACTION is due in the fourth and CSTS.CFS within 8 after it",
            cfs_seen - taken[1]));
      find_entry(since, EV_LOST_ACTION, -1, entry, ok);
      check(ok, "no LOST_ACTION entry in the log");
      if (ok) begin
        check(entry.level == SEV_FATAL && entry.source == 31 && entry.id == 0, $sformatf(
              "LOST_ACTION logged as %s", describe_log(entry)));
      end
      expect_fatal_state("LOST_ACTION");
    end
    check(done, "no two PROTO_DONE reports were taken back to back");
  endtask

  virtual task body();
    int since;
    int lost_count;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    set_severity(EV_PROTO_DONE, SEV_COMMAND);
    traffic(1000);
    log_pointer(since);
    single();
    count_lost_actions(since, lost_count);
    check(lost_count == 0, $sformatf("%0d LOST_ACTION entries in the log", lost_count));
    check(cfs_seen < 0, "CSTS.CFS rose after a single PROTO_DONE report");
    lost();
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    cfg.eng_tag_serial = 1'b1;
    recover();
    traffic(1000);
    env.drain();
  endtask
endclass

// The end of a PROTO_DONE hold when every output is idle: a done report taken in T finds a
// burst of its tag open, and reports of two other engines wait from T+2. The first of them is
// taken in T+6, the first cycle the done ports may be ready again, and the other one later,
// as the main lane takes one request per cycle.
class sqs_test_hold_end_busy extends sqs_test_done_busy;
  localparam int IDLE_FIRST = 2 * NUM_DMA + 8;

  function new(string name);
    super.new(name);
  endfunction

  // a report at the head of engine e that raises no event: no error and no descriptor of its
  // tag left on any engine
  function bit quiet_head(int e, int victim_tag);
    foreach (env.engines[e].reports[i]) begin
      edone_t entry = env.engines[e].reports[i];
      bit busy = entry.err || entry.tag == victim_tag || probe.tag_open[entry.tag] > 0;
      foreach (env.engines[k]) begin
        foreach (env.engines[k].running_descs[j]) if (env.engines[k].running_descs[j].tag == entry.tag) busy = 1'b1;
        foreach (env.engines[k].waiting[j]) if (env.engines[k].waiting[j].tag == entry.tag) busy = 1'b1;
      end
      if (!busy) begin
        env.engines[e].reports.delete(i);
        env.engines[e].reports.push_front(entry);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task attempt(output bit exact);
    int d;
    int others[$];
    sqs_cmd victims[$];
    edone_t kept[$];
    longint taken = -1;
    longint first;
    longint second;
    bit hit = 1'b0;
    exact = 1'b0;

    foreach (env.engines[i]) env.engines[i].hold_reports = 1'b1;
    env.fetch.generate_on = 1'b1;
    prepare(1, d, victims);
    env.fetch.generate_on = 1'b0;
    if (d >= 0) begin
      for (int e = 0; e < NUM_DE && others.size() < 2; e++) begin
        if (e != d && !env.engines[e].edone_valid && quiet_head(e, victims[0].tag)) others.push_back(e);
      end
      for (int cycles = 0; cycles < 2000 && !idle(cycle() - IDLE_FIRST, cycle()); cycles++) begin
        env.wait_cycles(1);
      end
    end
    if (d < 0 || others.size() < 2 || probe.tag_open[victims[0].tag] == 0 || env.engines[d].edone_valid
        || !idle(cycle() - IDLE_FIRST, cycle())) begin
      $display("PROTO_DONE hold end: no setup (engine %0d, %0d other engines with a report)", d, others.size());
    end else begin
      // the victim's report alone on its engine, the other two let go after its take
      while (env.engines[d].reports.size() > 1) kept.push_back(env.engines[d].reports.pop_back());
      env.engines[d].hold_reports = 1'b0;
      for (int cycles = 0; cycles < 200 && !hit; cycles++) begin
        @(posedge vif.i_clk);
        hit = vif.i_edone_valid[d] && vif.o_edone_ready[d] && vif.i_edone_tag[d] == victims[0].tag;
      end
      #0.1;
      if (hit) taken = cycle();
      foreach (others[i]) env.engines[others[i]].hold_reports = 1'b0;
      env.engines[d].hold_reports = 1'b1;
      if (taken >= 0) begin
        wait_samples(taken + 12);
        first = taken_at(1'b1, others[0], taken + 1);
        second = taken_at(1'b1, others[1], taken + 1);
        if (second >= 0 && (first < 0 || second < first)) begin
          longint swap = first;
          first = second;
          second = swap;
        end
        $display("PROTO_DONE: tag %0d taken on port %0d in cycle %0d, reports of ports %0d and %0d taken in T+%0d and T+%0d",
                 victims[0].tag, d, taken, others[0], others[1], first - taken, second - taken);
        check(history[taken].edone_taken[d] && history[taken].edone_tag[d] == victims[0].tag,
              "the victim's report is not in the recorded cycle");
        check(history[taken + 2].edone_valid[others[0]] && history[taken + 2].edone_valid[others[1]]
              && !history[taken + 1].edone_valid[others[0]] && !history[taken + 1].edone_valid[others[1]],
              $sformatf("the reports of ports %0d and %0d do not wait from T+2", others[0], others[1]));
        if (idle(taken - IDLE_FIRST, taken + 5) && !history[taken].edone_err[d]) begin
          exact = 1'b1;
          expect_low(1'b1, taken + 2, taken + 5, "PROTO_DONE");
          check(first == taken + 6 && second > first, $sformatf(
                "PROTO_DONE with every output idle: the waiting reports taken in T+%0d and T+%0d, T+6 and after it expected (valid, ready:%s /%s)",
                first - taken, second - taken, trace(1'b1, others[0], taken, taken + 8),
                trace(1'b1, others[1], taken, taken + 8)));
        end
      end
    end
    while (kept.size() > 0) env.engines[d].reports.push_back(kept.pop_back());
    foreach (env.engines[i]) env.engines[i].hold_reports = 1'b0;
    cfg.rready_pct = 100;
    env.wait_cycles(500);
    if (taken >= 0) begin
      check(released_with(victims[0].tag, victims[0].gen, CAUSE_DATA_ERR, taken), $sformatf(
            "PROTO_DONE: tag %0d not released with cause DATA_ERR", victims[0].tag));
    end
  endtask

  virtual task body();
    bit exact = 1'b0;

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    set_severity(EV_PROTO_DONE, SEV_COMMAND);
    traffic(1000);
    for (int round = 0; round < 10 && !exact; round++) begin
      attempt(exact);
    end
    check(exact, "no PROTO_DONE report found every output idle with two reports waiting behind it");
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    cfg.eng_tag_serial = 1'b1;
    env.fetch.generate_on = 1'b1;
    traffic(1000);
    env.drain();
  endtask
endclass

// A burst of tap errors on the fetch, data and CQ post engines, logged only, while parity
// flags keep the log busy: entries are lost and counted, every error report still ends its
// command with the DATA_ERR status, and nothing is fatal.
class sqs_test_tap_burst extends sqs_test_abort_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 60;
    cfg.fetch_axi = 1'b1;
    cfg.read_weight = 2;
    cfg.write_weight = 1;
    cfg.none_weight = 3;
    cfg.burst_max = 1;
    cfg.rd_latency = 20;
    cfg.eng_bursts = 32;
    cfg.sq_depth = 16;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int since;
    int lost;
    int lost_before;
    int lost_after;
    int densest = 0;
    bit [31:0] table_value;
    int first;
    int marked = 0;
    longint started;
    longint window[$];

    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    traffic(1000);
    log_pointer(since);
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost_before);

    // tap errors and parity flags are logged only, and the parity flags of every source keep
    // the log busy, so the error reports of the data engines lose log entries
    table_value = severity_default;
    table_value[2*EV_SLVERR+:2] = 2'(SEV_LOG);
    table_value[2*EV_PARITY+:2] = 2'(SEV_LOG);
    write_reg(sqs_fw::REG_SEVERITY, table_value);
    started = now();
    first = probe.edones.size();
    for (int e = ENG_FETCH; e <= ENG_CQP; e++) begin
      env.hosts[e].slverr_permille = 1000;
      env.hosts[e].error_every_beat = 1'b1;
    end
    for (int round = 0; round < 600; round++) begin
      @(posedge vif.i_clk);
      vif.i_par_err <= (round % 2 == 0) ? '1 : '0;
    end
    @(posedge vif.i_clk);
    vif.i_par_err <= '0;
    env.wait_cycles(300);
    for (int e = ENG_FETCH; e <= ENG_CQP; e++) begin
      env.hosts[e].slverr_permille = 0;
      env.hosts[e].error_every_beat = 1'b0;
    end
    env.drain();
    write_reg(sqs_fw::REG_SEVERITY, severity_default);

    // the most tap events in any 64 cycles
    foreach (probe.burst_errors[i]) begin
      if (probe.burst_errors[i].cycle < started) continue;
      window.push_back(probe.burst_errors[i].cycle);
      while (window[0] < probe.burst_errors[i].cycle - 63) void'(window.pop_front());
      if (window.size() > densest) densest = window.size();
    end
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost_after);
    for (int i = first; i < probe.edones.size(); i++) begin
      probe_done_t done = probe.edones[i];
      probe_cqe_t cqe;
      if (!done.err) continue;
      marked++;
      cqe = probe.find_cqe(done.sqid, done.cid, done.cycle);
      check(cqe.cycle >= 0 && cqe.status == status_of(CAUSE_DATA_ERR), $sformatf(
            "error report of cycle %0d: SQ %0d CID 0x%0h not ended with the DATA_ERR status", done.cycle,
            done.sqid, done.cid));
    end
    $display("measure: at most %0d tap events in 64 cycles, %0d error reports, %0d log entries lost",
             densest, marked, lost_after - lost_before);
    check(densest >= 17, $sformatf("at most %0d tap events in 64 cycles", densest));
    check(lost_after > lost_before, "the burst lost no log entry");
    check(cfs_seen < 0, "CSTS.CFS rose during the burst of tap errors");
    count_lost_actions(since, lost);
    check(lost == 0, $sformatf("%0d LOST_ACTION entries in the log", lost));
  endtask
endclass

// A controller-fatal event flagged from three cycles before to three cycles after the CC write
// that sets EN in DISABLED. Where CSTS.CFS rises by the second cycle of the enable, CSTS.RDY is
// never set, and where it is high already in the first, the enable leaves no trace.
class sqs_test_fatal_enable extends sqs_test_abort_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    int kinds[3] = '{0, 0, 0};
    bit [31:0] status;

    start();
    env.apply_reset();
    env.fw.init(severity);
    fork
      record();
    join_none
    for (int offset = -3; offset <= 3; offset++) begin
      bit [63:0] sq_base = 64'h0000_0002_0000_0000 + (64'(offset + 4) << 16);
      bit [63:0] cq_base = 64'h0000_0003_0000_0000 + (64'(offset + 4) << 16);
      int enables = env.fetch.enables[0];
      longint base;
      longint write_at = -1;
      longint flag_at;
      longint cfs_at = -1;
      longint rdy_at = -1;
      longint gfence_low[$];
      string what = $sformatf("offset %0d", offset);

      env.pcie.write(HREG_AQA, aqa);
      env.pcie.write(HREG_ASQ_LO, sq_base[31:0]);
      env.pcie.write(HREG_ASQ_HI, sq_base[63:32]);
      env.pcie.write(HREG_ACQ_LO, cq_base[31:0]);
      env.pcie.write(HREG_ACQ_HI, cq_base[63:32]);
      env.wait_cycles(20);
      check(vif.o_ctrl_state === CST_DISABLED && vif.o_gfence === 1'b1, $sformatf(
            "%s: state %0d, o_gfence %0b before the enable", what, vif.o_ctrl_state, vif.o_gfence));

      // The write is posted between edges, so it is driven after the next edge and taken at the
      // one after. The flag is driven at an edge and sampled at the next.
      @(posedge vif.i_clk);
      #0.01;
      base = cycle();
      for (int step = 1; step <= 8; step++) begin
        @(posedge vif.i_clk);
        if (step == 4 + offset) vif.i_par_err[ENG_CQP] <= 1'b1;
        if (step == 5 + offset) vif.i_par_err[ENG_CQP] <= 1'b0;
        if (step == 3) begin
          #0.1;
          void'(env.pcie.post(HREG_CC, (env.pcie.cc & ~32'h0000_c000) | 32'h1));
        end
      end
      flag_at = base + 5 + offset;
      wait_samples(base + 200);
      for (longint c = base; c <= base + 200; c++) begin
        if (write_at < 0 && history[c].cc_enable) write_at = c;
        if (cfs_at < 0 && history[c].cfs) cfs_at = c;
        if (rdy_at < 0 && history[c].rdy) rdy_at = c;
        if (!history[c].gfence) gfence_low.push_back(c);
      end
      check(history[flag_at].parity && !history[flag_at-1].parity, $sformatf(
            "%s: parity flag not first high in cycle %0d", what, flag_at - base));
      check(write_at == base + 5, $sformatf("%s: CC write taken in cycle %0d, planned %0d", what,
                                            write_at - base, 5));
      check(cfs_at > flag_at && cfs_at <= flag_at + 8, $sformatf(
            "%s: CSTS.CFS rose %0d cycles after the parity flag", what, cfs_at - flag_at));
      $display("%s: CSTS.CFS rose in %s, CSTS.RDY in %s, o_gfence low in %0d cycles, ENABLE for QID 0 %s",
               what, from_e(cfs_at, write_at + 1), from_e(rdy_at, write_at + 1), gfence_low.size(),
               env.fetch.enables[0] != enables ? "sent" : "not sent");

      // the outcome follows from the cycle CSTS.CFS rose in, counted from E
      if (cfs_at - (write_at + 1) <= 1) begin
        kinds[0]++;
        check(rdy_at < 0, $sformatf("%s: CSTS.RDY set after CSTS.CFS was high in E+1", what));
        check(gfence_low.size() == 0, $sformatf("%s: o_gfence fell, CSTS.CFS was high in E+1", what));
        check(env.fetch.enables[0] == enables, $sformatf("%s: ENABLE sent, CSTS.CFS was high in E+1", what));
        check(vif.o_adm_sq_base !== sq_base && vif.o_adm_cq_base !== cq_base, $sformatf(
              "%s: admin queue outputs loaded, CSTS.CFS was high in E+1", what));
      end else if (cfs_at - (write_at + 1) == 2) begin
        kinds[1]++;
        check(rdy_at < 0, $sformatf("%s: CSTS.RDY set, CSTS.CFS rose in E+2", what));
        check(gfence_low.size() == 1 && gfence_low[0] == write_at + 2, $sformatf(
              "%s: o_gfence low in %0d cycles, only E+1 expected", what, gfence_low.size()));
        check(env.fetch.enables[0] == enables + 1, $sformatf("%s: no ENABLE for QID 0", what));
        check(vif.o_adm_sq_base === sq_base && vif.o_adm_cq_base === cq_base, $sformatf(
              "%s: admin queue outputs not loaded", what));
      end else begin
        kinds[2]++;
        check(rdy_at == write_at + 3, $sformatf("%s: CSTS.RDY set in %s, E+2 expected", what,
                                                from_e(rdy_at, write_at + 1)));
      end
      read_reg(sqs_fw::REG_STATUS, status);
      check(status[11:8] == CST_FATAL, $sformatf("%s: state %0d after the fatal event", what,
                                                 status[11:8]));
      check(vif.o_csts_cfs === 1'b1, $sformatf("%s: CSTS.CFS not set", what));

      // CC.EN is 1 in every case, so clearing it starts a controller reset
      env.pcie.disable_ctrl();
      for (int cycles = 0; cycles < 50000 && (vif.o_csts_cfs !== 1'b0 || vif.o_ctrl_state !== CST_DISABLED); cycles++) begin
        env.wait_cycles(1);
      end
      ctrl_resets++;
      env.wait_cycles(20);
      check(vif.o_csts_rdy === 1'b0 && vif.o_csts_cfs === 1'b0 && vif.o_ctrl_state === CST_DISABLED,
            $sformatf("%s: CSTS not cleared by the controller reset", what));
    end
    $display("measure: %0d offsets without effect of the enable, %0d with the admin queue loaded, %0d after CSTS.RDY",
             kinds[0], kinds[1], kinds[2]);

    // the controller still enables and runs afterwards
    enable();
    create_queues();
    traffic(1000);
    env.drain();
  endtask
endclass

function automatic sqs_test create_actions_test(string name);
  case (name)
    "err_held_outputs": begin
      sqs_test_err_held_outputs test = new(name);
      return test;
    end
    "err_desc_check": begin
      sqs_test_desc_check test = new(name);
      return test;
    end
    "err_hold_end": begin
      sqs_test_hold_end test = new(name);
      return test;
    end
    "lost_action": begin
      sqs_test_lost_bind test = new(name);
      return test;
    end
    "err_done_busy": begin
      sqs_test_done_busy test = new(name);
      return test;
    end
    "hold_end_proto_done": begin
      sqs_test_hold_end_busy test = new(name);
      return test;
    end
    "event_tap_burst": begin
      sqs_test_tap_burst test = new(name);
      return test;
    end
    "fatal_enable": begin
      sqs_test_fatal_enable test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
