// Two done ports take reports that find bursts of their tags on their taps in one cycle, at
// command severity for PROTO_DONE.
class sqs_test_done_pair extends sqs_test_done_busy;
  function new(string name);
    super.new(name);
  endfunction

  // both victims keep a burst open on their own engine while their first report waits
  task prepare_pair(output int engines[2], output sqs_cmd victims[2], output bit ok);
    ok = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      sqs_cmd found[$];
      int d;
      prepare(1, d, found, (slot == 1) ? engines[0] : -1);
      if (d < 0) begin
        if (slot == 1) env.engines[engines[0]].hold_reports = 1'b0;
        cfg.rready_pct = 100;
        return;
      end
      engines[slot] = d;
      victims[slot] = found[0];
    end
    ok = probe.tag_open[victims[0].tag] > 0 && probe.tag_open[victims[1].tag] > 0
        && report_index(engines[0], victims[0].tag, victims[0].gen) == 0
        && report_index(engines[1], victims[1].tag, victims[1].gen) == 0;
    if (!ok) begin
      foreach (engines[i]) env.engines[engines[i]].hold_reports = 1'b0;
      cfg.rready_pct = 100;
    end
  endtask

  task pair();
    bit done = 1'b0;
    int since;
    log_pointer(since);
    for (int attempt = 0; attempt < 20 && !done; attempt++) begin
      int engines[2];
      sqs_cmd victims[2];
      longint first[$];
      longint second[$];
      sqs_cmd one[$];
      bit ok;
      longint mark = cycle();
      prepare_pair(engines, victims, ok);
      if (!ok) continue;

      // both engines offer their report from the same edge on
      env.wait_cycles(1);
      #0.01;
      env.engines[engines[0]].hold_reports = 1'b0;
      env.engines[engines[1]].hold_reports = 1'b0;
      env.wait_cycles(20);
      cfg.rready_pct = 100;
      one.push_back(victims[0]);
      report_cycles(engines[0], one, mark, first);
      one[0] = victims[1];
      report_cycles(engines[1], one, mark, second);
      if (first.size() != 1 || second.size() != 1 || first[0] != second[0]) begin
        $display("PROTO_DONE attempt %0d: ports %0d and %0d took %0d and %0d reports of the victims (%s)", attempt,
                 engines[0], engines[1], first.size(), second.size(),
                 (first.size() == 1 && second.size() == 1) ? $sformatf("cycles %0d and %0d", first[0], second[0]) : "-");
        env.wait_cycles(300);
        after_miss(EV_PROTO_DONE);
        continue;
      end
      done = 1'b1;
      $display("PROTO_DONE: tags %0d and %0d taken on ports %0d and %0d in cycle %0d", victims[0].tag,
               victims[1].tag, engines[0], engines[1], first[0]);
      wait_samples(first[0] + 6);
      expect_low(1'b1, first[0] + 2, first[0] + 5, "two PROTO_DONE reports in one cycle");
      env.wait_cycles(300);
      judge_pair(victims, first[0], since);
    end
    check(done, "no two PROTO_DONE reports were taken in one cycle");
  endtask

  // outcome of two aborts of one source raised in the same cycle
  virtual task judge_pair(sqs_cmd victims[2], longint taken, int since);
  endtask

  virtual task body();
    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    set_severity(EV_PROTO_DONE, SEV_COMMAND);
    traffic(1000);
    pair();
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    cfg.eng_tag_serial = 1'b1;
    recover();
    traffic(1000);
    env.drain();
  endtask
endclass

// Two descriptor ports take descriptors for tags bound to other engines in one cycle, at
// command severity for PROTO_BIND.
class sqs_test_bind_pair extends sqs_test_desc_check;
  function new(string name);
    super.new(name);
  endfunction

  task pair();
    bit done = 1'b0;
    int since;
    log_pointer(since);
    for (int attempt = 0; attempt < 20 && !done; attempt++) begin
      sqs_cmd on_first[$];
      sqs_cmd on_second[$];
      sqs_cmd victims[2];
      longint first[$];
      longint second[$];
      longint mark = cycle();
      for (int cycles = 0; cycles < 20000 && (on_first.size() == 0 || on_second.size() == 0); cycles++) begin
        env.wait_cycles(1);
        running(0, on_first);
        running(1, on_second);
      end
      if (on_first.size() == 0 || on_second.size() == 0) break;
      victims[0] = on_first[0];
      victims[1] = on_second[0];

      // each descriptor goes to the port of the other victim, both offered from one edge
      for (int cycles = 0; cycles < 200 && (env.cp.desc_valid[0] || env.cp.desc_valid[1]); cycles++) begin
        env.wait_cycles(1);
        #0.01;
      end
      if (env.cp.desc_valid[0] || env.cp.desc_valid[1]) continue;
      inject_desc(victims[0], 1, 0);
      inject_desc(victims[1], 0, 0);
      for (int cycles = 0; cycles < 2000 && (first.size() == 0 || second.size() == 0); cycles++) begin
        env.wait_cycles(1);
        desc_cycles(1, victims[0].tag, victims[0].gen, mark, first);
        desc_cycles(0, victims[1].tag, victims[1].gen, mark, second);
      end
      if (first.size() == 0 || second.size() == 0 || first[0] != second[0]) begin
        $display("PROTO_BIND attempt %0d: descriptors taken %0d and %0d times (%s)", attempt, first.size(),
                 second.size(), (first.size() > 0 && second.size() > 0) ? $sformatf("cycles %0d and %0d", first[0], second[0]) : "-");
        env.wait_cycles(300);
        after_miss(EV_PROTO_BIND);
        continue;
      end
      done = 1'b1;
      $display("PROTO_BIND: tags %0d and %0d taken on ports 1 and 0 in cycle %0d", victims[0].tag,
               victims[1].tag, first[0]);
      wait_samples(first[0] + 5);
      expect_low(1'b0, first[0] + 2, first[0] + 4, "two PROTO_BIND descriptors in one cycle");
      env.wait_cycles(300);
      judge_pair(victims, first[0], since);
    end
    check(done, "no two PROTO_BIND descriptors were taken in one cycle");
  endtask

  virtual task judge_pair(sqs_cmd victims[2], longint taken, int since);
  endtask

  virtual task body();
    start();
    bring_up();
    create_queues();
    fork
      record();
    join_none
    set_severity(EV_PROTO_BIND, SEV_COMMAND);
    traffic(1000);
    pair();
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    recover();
    traffic(1000);
    env.drain();
  endtask
endclass

// A done report taken in the edge that starts or ends the only burst of its tag on the
// engine's tap, at command severity for PROTO_DONE.
class sqs_test_burst_edge extends sqs_test_done_busy;
  longint tap_start[$];
  longint tap_end[$];
  int watched_engine = -1;
  int watched_tag = -1;

  function new(string name);
    super.new(name);
  endfunction

  // handshakes of the watched tag on its tap, stamped with the cycle numbers of the history
  task watch_tap();
    forever begin
      bit start_seen;
      bit end_seen;
      int e;
      @(posedge vif.i_clk);
      e = watched_engine + ENG_RD0;
      start_seen = watched_engine >= 0 && vif.i_tap_arvalid[e] && vif.i_tap_arready[e]
          && vif.i_tap_arid[e] == watched_tag;
      end_seen = watched_engine >= 0 && vif.i_tap_rvalid[e] && vif.i_tap_rready[e] && vif.i_tap_rlast[e]
          && vif.i_tap_rid[e] == watched_tag;
      #0.001;
      if (start_seen) tap_start.push_back(cycle());
      if (end_seen) tap_end.push_back(cycle());
    end
  endtask

  function bit found_in(longint cycles[$], longint at);
    foreach (cycles[i]) if (cycles[i] == at) return 1'b1;
    return 1'b0;
  endfunction

  // One attempt. The report of the victim's first descriptor waits on its engine while the
  // burst of a second descriptor waits at the address or last data handshake, and both are
  // let go at one edge.
  task attempt(bit at_end, output bit done, output longint taken, output sqs_cmd victim, output int d);
    sqs_cmd found[$];
    longint reports[$];
    sqs_cmd one[$];
    longint mark = cycle();
    int e;
    bit lined_up = 1'b0;
    done = 1'b0;
    taken = -1;
    d = -1;
    for (int cycles = 0; cycles < 20000 && d < 0; cycles++) begin
      env.wait_cycles(1);
      for (int i = 0; i < NUM_DMA && d < 0; i++) begin
        running(i, found);
        if (found.size() > 0) d = i;
      end
    end
    if (d < 0) return;
    victim = found[0];
    e = d + ENG_RD0;
    #0.01;
    env.engines[d].hold_reports = 1'b1;
    if (at_end) cfg.rready_pct = 10;
    else cfg.arready_pct = 0;
    inject_desc(victim, d, 0);
    watched_engine = d;
    watched_tag = victim.tag;

    // the first report queued first, the second burst held at the handshake
    for (int cycles = 0; cycles < 5000 && !lined_up; cycles++) begin
      int k;
      bit waiting;
      env.wait_cycles(1);
      #0.01;
      k = report_index(d, victim.tag, victim.gen);
      if (at_end) begin
        if (k >= 0) cfg.rready_pct = 0;
        waiting = vif.i_tap_rvalid[e] && vif.i_tap_rlast[e] && vif.i_tap_rid[e] == victim.tag
            && probe.tag_open[victim.tag] == 1;
        if (k >= 0 && !waiting && vif.i_tap_rvalid[e]) cfg.rready_pct = 100;
      end else begin
        waiting = vif.i_tap_arvalid[e] && vif.i_tap_arid[e] == victim.tag && probe.tag_open[victim.tag] == 0;
        cfg.arready_pct = (vif.i_tap_arvalid[e] && !waiting) ? 100 : 0;
      end
      if (k >= 0 && waiting) begin
        edone_t entry = env.engines[d].reports[k];
        env.engines[d].reports.delete(k);
        env.engines[d].reports.push_front(entry);
        lined_up = 1'b1;
      end
    end
    if (lined_up) begin
      env.engines[d].hold_reports = 1'b0;
      cfg.rready_pct = 100;
      cfg.arready_pct = 100;
    end
    env.wait_cycles(20);
    env.engines[d].hold_reports = 1'b0;
    cfg.rready_pct = 100;
    cfg.arready_pct = 100;
    watched_engine = -1;
    if (!lined_up) return;
    one.push_back(victim);
    report_cycles(d, one, mark, reports);
    if (reports.size() != 1) return;
    taken = reports[0];
    done = found_in(at_end ? tap_end : tap_start, taken);
  endtask

  task edge_case(bit at_end);
    bit done = 1'b0;
    string what = at_end ? "in the edge its burst ends" : "in the edge its burst starts";
    for (int tries = 0; tries < 20 && !done; tries++) begin
      longint taken;
      sqs_cmd victim;
      int d;
      int since;
      log_pointer(since);
      attempt(at_end, done, taken, victim, d);
      if (!done) begin
        $display("%s: attempt %0d on port %0d, report taken in cycle %0d, tap handshakes %p %p", what, tries, d,
                 taken, tap_start, tap_end);
        env.wait_cycles(300);
        continue;
      end
      $display("done report of tag %0d on port %0d taken %s, cycle %0d", victim.tag, d, what, taken);
      wait_samples(taken + 6);
      env.wait_cycles(300);
      judge_edge(at_end, victim, d, taken, since);
    end
    check(done, $sformatf("no done report was taken %s", what));
  endtask

  virtual task judge_edge(bit at_end, sqs_cmd victim, int d, longint taken, int since);
  endtask

  virtual task body();
    start();
    bring_up();
    create_queues();
    fork
      record();
      watch_tap();
    join_none
    set_severity(EV_PROTO_DONE, SEV_COMMAND);
    traffic(1000);
    edge_case(1'b0);
    edge_case(1'b1);
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    cfg.eng_tag_serial = 1'b1;
    recover();
    traffic(1000);
    env.drain();
  endtask
endclass

function automatic sqs_test create_abort_edges_test(string name);
  case (name)
    "err_done_pair": begin
      sqs_test_done_pair test = new(name);
      return test;
    end
    "err_bind_pair": begin
      sqs_test_bind_pair test = new(name);
      return test;
    end
    "err_burst_edge": begin
      sqs_test_burst_edge test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
