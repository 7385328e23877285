// Two done ports offer, in one cycle, reports that find bursts of their tags on their taps, at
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
    for (int attempt = 0; attempt < 20 && !done; attempt++) begin
      int engines[2];
      sqs_cmd victims[2];
      longint first[$];
      longint second[$];
      sqs_cmd one[$];
      bit ok;
      int since;
      longint mark = cycle();
      log_pointer(since);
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
      if (first.size() == 1 && second.size() == 1) begin
        longint early = (first[0] < second[0]) ? first[0] : second[0];
        done = history[early].edone_valid[engines[0]] && history[early].edone_valid[engines[1]]
            && history[early].edone_tag[engines[0]] == victims[0].tag
            && history[early].edone_tag[engines[1]] == victims[1].tag;
      end
      if (!done) begin
        $display("PROTO_DONE attempt %0d: ports %0d and %0d did not offer the victims' reports in one cycle", attempt,
                 engines[0], engines[1]);
        env.wait_cycles(300);
        after_miss(EV_PROTO_DONE);
        continue;
      end
      $display("PROTO_DONE: tags %0d and %0d offered together on ports %0d and %0d, taken in cycles %0d and %0d",
               victims[0].tag, victims[1].tag, engines[0], engines[1], first[0], second[0]);
      judge_pair(victims, first[0], second[0], since);
    end
    check(done, "no two done ports offered PROTO_DONE reports in one cycle");
  endtask

  // The main lane takes the two reports in different cycles. The second one, taken right
  // after the first before the hold starts, finds the register full.
  task judge_pair(sqs_cmd victims[2], longint first, longint second, int since);
    longint early = (first < second) ? first : second;
    longint late = (first < second) ? second : first;
    check(late != early, $sformatf("two done reports taken in cycle %0d", early));
    wait_samples(early + 6);
    expect_low(1'b1, early + 2, early + 5, "first of two PROTO_DONE reports");
    if (late == early + 1) begin
      log_entry_t entry;
      bit ok;
      wait_cfs(200);
      check(cfs_seen > late + 4 && cfs_seen <= late + 4 + 8, $sformatf(
            "CSTS.CFS rose %0d cycles after the second report, LOST_ACTION is due in the fourth and CSTS.CFS within 8 after it",
            cfs_seen - late));
      find_entry(since, EV_LOST_ACTION, -1, entry, ok);
      check(ok, "no LOST_ACTION entry in the log");
      expect_fatal_state("LOST_ACTION");
      after_miss(EV_PROTO_DONE);
    end else begin
      env.wait_cycles(300);
      check(cfs_seen < 0, "CSTS.CFS rose after two PROTO_DONE reports not taken back to back");
      foreach (victims[i]) begin
        check(released_with(victims[i].tag, victims[i].gen, CAUSE_DATA_ERR, early), $sformatf(
              "PROTO_DONE: tag %0d not released with cause DATA_ERR", victims[i].tag));
      end
    end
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

// Two descriptor ports offer, in one cycle, descriptors for tags bound to other engines, at
// command severity for PROTO_BIND.
class sqs_test_bind_pair extends sqs_test_desc_check;
  function new(string name);
    super.new(name);
  endfunction

  task pair();
    bit done = 1'b0;
    for (int attempt = 0; attempt < 20 && !done; attempt++) begin
      sqs_cmd on_first[$];
      sqs_cmd on_second[$];
      sqs_cmd victims[2];
      longint first[$];
      longint second[$];
      int since;
      longint mark = cycle();
      log_pointer(since);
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
      if (first.size() > 0 && second.size() > 0) begin
        longint early = (first[0] < second[0]) ? first[0] : second[0];
        done = history[early].desc_valid[1] && history[early].desc_valid[0]
            && history[early].desc_tag[1] == victims[0].tag && history[early].desc_tag[0] == victims[1].tag;
      end
      if (!done) begin
        $display("PROTO_BIND attempt %0d: the two descriptors were not offered in one cycle", attempt);
        env.wait_cycles(300);
        after_miss(EV_PROTO_BIND);
        continue;
      end
      $display("PROTO_BIND: tags %0d and %0d offered together on ports 1 and 0, taken in cycles %0d and %0d",
               victims[0].tag, victims[1].tag, first[0], second[0]);
      judge_pair(victims, first[0], second[0], since);
    end
    check(done, "no two descriptor ports offered PROTO_BIND descriptors in one cycle");
  endtask

  // The main lane takes the two descriptors in different cycles. The second one, taken right
  // after the first before the hold starts, finds the register full.
  task judge_pair(sqs_cmd victims[2], longint first, longint second, int since);
    longint early = (first < second) ? first : second;
    longint late = (first < second) ? second : first;
    check(late != early, $sformatf("two descriptors taken in cycle %0d", early));
    wait_samples(early + 5);
    expect_low(1'b0, early + 2, early + 4, "first of two PROTO_BIND descriptors");
    if (late == early + 1) begin
      log_entry_t entry;
      bit ok;
      wait_cfs(200);
      check(cfs_seen > late + 3 && cfs_seen <= late + 3 + 8, $sformatf(
            "CSTS.CFS rose %0d cycles after the second descriptor, LOST_ACTION is due in the third and CSTS.CFS within 8 after it",
            cfs_seen - late));
      find_entry(since, EV_LOST_ACTION, -1, entry, ok);
      check(ok, "no LOST_ACTION entry in the log");
      expect_fatal_state("LOST_ACTION");
      after_miss(EV_PROTO_BIND);
    end else begin
      env.wait_cycles(300);
      check(cfs_seen < 0, "CSTS.CFS rose after two PROTO_BIND descriptors not taken back to back");
      foreach (victims[i]) begin
        check(released_with(victims[i].tag, victims[i].gen, CAUSE_DATA_ERR, early), $sformatf(
              "PROTO_BIND: tag %0d not released with cause DATA_ERR", victims[i].tag));
      end
    end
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
    tap_start.delete();
    tap_end.delete();

    // The first report is queued first and the second burst held at its handshake. The
    // ready knobs act one edge late, so a burst of another ID ahead of it gets a ready pulse
    // of exactly one cycle.
    for (int cycles = 0; cycles < 5000 && !lined_up; cycles++) begin
      int k;
      bit waiting;
      bit ready_now;
      bit other;
      env.wait_cycles(1);
      #0.01;
      k = report_index(d, victim.tag, victim.gen);
      if (at_end) begin
        ready_now = vif.i_tap_rready[e];
        waiting = vif.i_tap_rvalid[e] && vif.i_tap_rlast[e] && vif.i_tap_rid[e] == victim.tag
            && probe.tag_open[victim.tag] == 1;
        other = vif.i_tap_rvalid[e] && !waiting;
        if (k >= 0) cfg.rready_pct = (other && !ready_now) ? 100 : 0;
      end else begin
        ready_now = vif.i_tap_arready[e];
        waiting = vif.i_tap_arvalid[e] && vif.i_tap_arid[e] == victim.tag && probe.tag_open[victim.tag] == 0;
        other = vif.i_tap_arvalid[e] && vif.i_tap_arid[e] != victim.tag;
        cfg.arready_pct = (other && !ready_now) ? 100 : 0;
      end
      if (k >= 0 && waiting && !ready_now) begin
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
        $display("%s: attempt %0d on port %0d missed, report taken in cycle %0d", what, tries, d, taken);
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

  // a burst that starts or ends in the edge of the report is not open in its cycle
  task judge_edge(bit at_end, sqs_cmd victim, int d, longint taken, int since);
    log_entry_t entry;
    bit ok;
    string what = at_end ? "in the edge its burst ended" : "in the edge its burst started";
    find_entry(since, EV_PROTO_DONE, victim.tag, entry, ok);
    check(!ok, $sformatf("PROTO_DONE logged for the report of tag %0d taken %s", victim.tag, what));
    check(!released_with(victim.tag, victim.gen, CAUSE_DATA_ERR, taken), $sformatf(
          "tag %0d released with cause DATA_ERR after its report was taken %s", victim.tag, what));
    check(cfs_seen < 0, $sformatf("CSTS.CFS rose after a report taken %s", what));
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
