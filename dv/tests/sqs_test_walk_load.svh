// port events of the delete rounds, on a clock of their own
class sqs_walk_watch;
  virtual sqs_eru_if vif;
  sqs_ledger ledger;
  longint clock;

  int key_sq[int];
  longint fence_at[NUM_Q];
  longint fack_at[NUM_Q];
  longint rel_first[NUM_Q];
  longint rel_last[NUM_Q];
  int rel_count[NUM_Q];
  int abort_count[NUM_Q];
  int normal_count[NUM_Q];
  longint hdone_at[int];
  longint hcmd_taken[$];
  longint cmd_writes[$];
  longint irq_rise[$];
  longint cpl_takes[$];
  longint rel_cycles[$];
  int rel_sqs[$];
  bit loaded[longint];
  bit prev_irq;

  function new(virtual sqs_eru_if vif, sqs_ledger ledger);
    this.vif = vif;
    this.ledger = ledger;
    restart();
  endfunction

  function void restart();
    foreach (fence_at[q]) begin
      fence_at[q] = -1;
      fack_at[q] = -1;
      rel_first[q] = -1;
      rel_last[q] = -1;
      rel_count[q] = 0;
      abort_count[q] = 0;
      normal_count[q] = 0;
    end
    hdone_at.delete();
    hcmd_taken.delete();
    cmd_writes.delete();
    irq_rise.delete();
    cpl_takes.delete();
    rel_cycles.delete();
    rel_sqs.delete();
    loaded.delete();
  endfunction

  static function int key(int tag, int gen);
    return (gen << 16) | tag;
  endfunction

  function void observe();
    if (vif.o_ins_rsp_valid && vif.o_ins_rsp_ok) begin
      key_sq[key(vif.o_ins_rsp_tag, vif.o_ins_rsp_gen)] = vif.o_ins_rsp_sqid;
    end
    if (vif.o_qctl_valid && vif.i_qctl_ready && vif.o_qctl_op == QCTL_FENCE && vif.o_qctl_qid < NUM_Q) begin
      fence_at[vif.o_qctl_qid] = clock;
    end
    if (vif.i_fack_valid && vif.o_fack_ready && vif.i_fack_qid < NUM_Q) begin
      fack_at[vif.i_fack_qid] = clock;
    end
    if (vif.o_rel_valid && vif.i_rel_ready && vif.o_rel_cause == CAUSE_SQ_DELETED) begin
      int k = key(vif.o_rel_tag, vif.o_rel_gen);
      if (key_sq.exists(k)) begin
        int q = key_sq[k];
        if (rel_first[q] < 0) begin
          rel_first[q] = clock;
        end
        rel_last[q] = clock;
        rel_count[q]++;
        rel_cycles.push_back(clock);
        rel_sqs.push_back(q);
      end
    end
    if (vif.i_cpl_valid && vif.o_cpl_ready) begin
      cpl_takes.push_back(clock);
    end
    if (vif.o_cqe_valid && vif.i_cqe_ready && vif.o_cqe_sqid < NUM_Q) begin
      if (vif.o_cqe_status == ledger.cause_status[CAUSE_SQ_DELETED]) begin
        abort_count[vif.o_cqe_sqid]++;
      end else if (ledger.cause_of(vif.o_cqe_status) < 0) begin
        normal_count[vif.o_cqe_sqid]++;
      end
    end
    if (vif.o_hdone_valid && vif.i_hdone_ready && !hdone_at.exists(int'(vif.o_hdone_ticket))) begin
      hdone_at[int'(vif.o_hdone_ticket)] = clock;
    end
    if (vif.i_hcmd_valid && vif.o_hcmd_ready) begin
      hcmd_taken.push_back(clock);
    end
    if (vif.i_apb_psel && vif.i_apb_penable && vif.o_apb_pready && vif.i_apb_pwrite
        && vif.i_apb_paddr == sqs_fw::REG_CMD) begin
      cmd_writes.push_back(clock);
    end
    if (vif.o_fw_irq && !prev_irq) begin
      irq_rise.push_back(clock);
    end
    prev_irq = vif.o_fw_irq;
    if ((&vif.i_edone_valid) && vif.i_cpl_valid) begin
      loaded[clock] = 1'b1;
    end
  endfunction

  function int loaded_between(longint from, longint to);
    int count = 0;
    for (longint c = from; c <= to; c++) begin
      count += loaded.exists(c);
    end
    return count;
  endfunction

  task run();
    forever begin
      @(posedge vif.i_clk);
      clock++;
      if (vif.i_rst_n === 1'b1) begin
        observe();
      end
    end
  endtask
endclass

// DELETE_SQ walks while every done port and the completion port offer a request
// in every cycle, with the deleted queue's own completion requests at its list head
class sqs_test_delete_under_load extends sqs_test_vqm_base;
  // The specification gives no cycle count for the fence to the first step, the
  // second walk, the completion output, or the done entry and its interrupt, so
  // they share one allowance.
  localparam int TAIL = 32;

  // Release lag of a walk step picked in the cycle after a port takes a request. It
  // only aims the racing requests, so a wrong value costs races, not checks.
  localparam int STEP_LAG = 2;

  sqs_walk_watch watch;
  sqs_cmd staged;
  bit racing_on;
  int victims_each;
  int cpl_load;
  int reports_each;
  int load_sqs[$];

  function new(string name);
    super.new(name);
    max_cycles = 300000;
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 2;
    cfg.fetch_max = 16;
    cfg.admin_pct = 0;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.desc_gap_pct = 0;
    cfg.early_cpl_pct = 0;
    cfg.cpl_delay_max = 0;
    cfg.cpl_gap_pct = 0;
    cfg.status_pct = 0;
    cfg.done_ready_pct = 100;
    cfg.rel_ready_pct = 100;
    cfg.edesc_ready_pct = 100;
    cfg.edone_gap_pct = 0;
    cfg.cancel_ready_pct = 100;
    cfg.cqe_ready_pct = 100;
    cfg.qctl_ready_pct = 100;
    cfg.fack_delay_max = 2;
    cfg.eng_depth = 8;
    cfg.eng_running = 8;
    cfg.eng_bursts = 32;
    cfg.rd_latency = 20;
    cfg.wr_latency = 10;
    cfg.msix_permille = 0;
    cfg.fw_poll = 4;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;

    // sizes that leave room in the table for two victims and the held load
    victims_each = (NUM_TAGS >= 1024) ? 64 : NUM_TAGS / 5;
    cpl_load = (NUM_TAGS >= 1024) ? 48 : NUM_TAGS / 10;
    reports_each = (NUM_TAGS - 2 * victims_each - cpl_load - 8) / NUM_DE;
    if (reports_each > 40) begin
      reports_each = 40;
    end
  endfunction

  function int parked_total(int sqids[$]);
    int count = 0;
    foreach (sqids[i]) begin
      sqs_cmd list[$];
      parked_cpls_of(sqids[i], list);
      count += list.size();
    end
    return count;
  endfunction

  function int reports_held();
    int count = 0;
    foreach (env.engines[d]) begin
      count += env.engines[d].reports.size();
    end
    return count;
  endfunction

  function int fewest_reports();
    int fewest = env.engines[0].reports.size();
    foreach (env.engines[d]) begin
      if (env.engines[d].reports.size() < fewest) begin
        fewest = env.engines[d].reports.size();
      end
    end
    return fewest;
  endfunction

  // moves a held completion request to the port queue
  function void unpark(sqs_cmd cmd);
    for (int i = 0; i < env.cp.parked_cpl.size(); i++) begin
      if (env.cp.parked_cpl[i] == cmd) begin
        env.cp.parked_cpl.delete(i);
        env.cp.parked_delay.delete(i);
        env.cp.queue_cpl(cmd, 0);
        return;
      end
    end
  endfunction

  task wait_until_parked(int sqids[$], int wanted, string what);
    int parked = parked_total(sqids);
    for (int cycles = 0; cycles < 20000 && parked < wanted; cycles++) begin
      env.wait_cycles(1);
      parked = parked_total(sqids);
    end
    check(parked >= wanted, $sformatf(
          "%s: %0d of %0d commands at count 0 with the completion held", what, parked, wanted));
  endtask

  // victims first, then completions and done reports of the other queues, all held
  task build_load(int victims[$], output sqs_cmd ordered[$], output sqs_cmd fillers[$]);
    int reports = reports_each * NUM_DE;
    int cycles = 0;

    // victims
    foreach (victims[i]) begin
      env.cp.hold_cpl_sq[victims[i]] = 1'b1;
      repeat (victims_each) begin
        void'(fetch_one(victims[i]));
      end
    end
    wait_until_parked(victims, victims_each * victims.size(), "victims");

    // completion requests of other queues
    foreach (load_sqs[i]) begin
      env.cp.hold_cpl_sq[load_sqs[i]] = 1'b1;
    end
    for (int i = 0; i < cpl_load; i++) begin
      void'(fetch_one(load_sqs[i%load_sqs.size()]));
    end
    wait_until_parked(load_sqs, cpl_load, "completion load");
    foreach (load_sqs[i]) begin
      env.cp.hold_cpl_sq[load_sqs[i]] = 1'b0;
    end

    // done reports of other queues
    foreach (env.engines[d]) begin
      env.engines[d].hold_reports = 1'b1;
    end
    for (int i = 0; i < reports; i++) begin
      void'(fetch_one(load_sqs[i%load_sqs.size()]));
    end
    while (reports_held() < reports && cycles < 20000) begin
      env.wait_cycles(1);
      cycles++;
    end
    check(reports_held() >= reports, $sformatf(
          "%0d of %0d done reports held in the engines", reports_held(), reports));

    // list order of the victims, then the held completions of the other queues
    ordered.delete();
    foreach (victims[i]) begin
      sqs_cmd list[$];
      parked_cpls_of(victims[i], list);
      list.sort(item) with (item.serial);
      foreach (list[k]) begin
        ordered.push_back(list[k]);
      end
    end
    fillers.delete();
    foreach (load_sqs[i]) begin
      sqs_cmd list[$];
      parked_cpls_of(load_sqs[i], list);
      foreach (list[k]) begin
        fillers.push_back(list[k]);
      end
    end
    $display(
        "measure: %0d victim commands, %0d held completions, %0d held done reports (fewest %0d on one engine)",
        ordered.size(), fillers.size(), reports_held(), fewest_reports());
  endtask

  function void release_load(sqs_cmd fillers[$]);
    foreach (fillers[i]) begin
      unpark(fillers[i]);
    end
    foreach (env.engines[d]) begin
      env.engines[d].hold_reports = 1'b0;
    end
  endfunction

  // The victim whose walk step would be picked in the cycle after the completion
  // port's turn after next. With every port busy the port is served once in a round
  // of the done ports, alternating with walk steps, and a walk keeps one step in two
  // cycles. Walks take turns from the one after the walk that released last.
  function sqs_cmd racer(sqs_cmd order[$], int victims[$]);
    sqs_cmd open[NUM_Q][$];
    int used[NUM_Q];
    int takes = watch.cpl_takes.size();
    int rels = watch.rel_cycles.size();
    int period = 2 * (NUM_DE + 1);
    int turn = 0;
    int steps;
    longint next_take;
    if (takes == 0 || rels == 0) begin
      return null;
    end
    next_take = watch.cpl_takes[takes-1] + period;
    if (next_take <= watch.clock) begin
      next_take = watch.clock + 1;
    end
    steps = int'(next_take + period + 1 + STEP_LAG - watch.rel_cycles[rels-1]) / 2;
    foreach (order[i]) begin
      if (!order[i].released && !order[i].cpl_sent) begin
        open[order[i].sqid].push_back(order[i]);
      end
    end
    foreach (victims[i]) begin
      used[victims[i]] = 0;
      if (victims[i] == watch.rel_sqs[rels-1]) begin
        turn = i;
      end
    end
    for (int k = 0; k < steps; k++) begin
      int tries = 0;
      do begin
        turn = (turn + 1) % victims.size();
        tries++;
      end while (used[victims[turn]] >= open[victims[turn]].size() && tries <= victims.size());
      if (tries > victims.size()) begin
        return null;
      end
      used[victims[turn]]++;
    end
    if (steps < 1) begin
      return null;
    end
    return open[victims[turn]][used[victims[turn]]-1];
  endfunction

  // takes back the staged victim request if it still waits behind the presented one
  function void unstage();
    if (staged == null) begin
      return;
    end
    for (int i = 1; i < env.cp.cpl_queue.size(); i++) begin
      if (env.cp.cpl_queue[i] == staged) begin
        env.cp.cpl_queue.delete(i);
        env.cp.cpl_due.delete(i);
        env.cp.parked_cpl.push_back(staged);
        env.cp.parked_delay.push_back(0);
        break;
      end
    end
    staged = null;
  endfunction

  // Runs on the falling edge, away from the models, and puts the chosen victim
  // request right behind the one the completion port presents.
  task race(sqs_cmd order[$], int victims[$]);
    while (racing_on) begin
      sqs_cmd pick;
      @(negedge vif.i_clk);
      unstage();
      if (!racing_on || !env.cp.cpl_valid) begin
        continue;
      end
      pick = racer(order, victims);
      if (pick == null) begin
        continue;
      end
      for (int i = 0; i < env.cp.parked_cpl.size(); i++) begin
        if (env.cp.parked_cpl[i] == pick) begin
          env.cp.parked_cpl.delete(i);
          env.cp.parked_delay.delete(i);
          pick.status = env.cp.pick_status();
          env.cp.cpl_queue.insert(1, pick);
          env.cp.cpl_due.insert(1, env.cp.now);
          staged = pick;
          break;
        end
      end
    end
    unstage();
  endtask

  // A completion request with the epoch from before the fence acknowledge is stale,
  // so the fetch engine holds the acknowledge as for a fetch still in progress until
  // every victim command has ended.
  task hold_fence_ack(int victims[$]);
    int left = 1;
    int cycles = 0;
    while (left > 0 && cycles < 40000) begin
      env.wait_cycles(1);
      cycles++;
      left = 0;
      foreach (victims[i]) begin
        left += env.ledger.count_sq(victims[i]);
      end
    end
    foreach (victims[i]) begin
      env.fetch.in_progress[victims[i]]--;
    end
  endtask

  task settle_load(int victims[$]);
    int cycles = 0;
    foreach (victims[i]) begin
      env.cp.release_sq(victims[i]);
    end
    foreach (load_sqs[i]) begin
      env.cp.release_sq(load_sqs[i]);
    end
    while ((env.ledger.count() > 0 || !env.engines_idle()) && cycles < 50000) begin
      env.wait_cycles(1);
      cycles++;
    end
    check(env.ledger.count() == 0, $sformatf(
          "%0d commands still in flight after the round", env.ledger.count()));
  endtask

  // one round: the victims deleted at once, each done entry judged against the walk bound
  task round(string what, int victims[$], bit hardware);
    sqs_cmd ordered[$];
    sqs_cmd fillers[$];
    sqs_hcmd hcmds[$];
    longint done_at[$];
    longint first_fence = -1;
    longint first_rel = -1;
    longint last_rel = -1;
    longint start = -1;
    int steps = 0;
    int normal = 0;
    int aborted = 0;
    int wanted = victims_each * victims.size();
    int others = victims.size() - 1;
    int span_bound;
    int done_bound;
    int busy;
    bit [STATUS_W-1:0] deleted[$];

    build_load(victims, ordered, fillers);
    watch.restart();
    release_load(fillers);
    racing_on = 1'b1;
    foreach (victims[i]) begin
      env.fetch.in_progress[victims[i]]++;
    end
    fork
      race(ordered, victims);
      hold_fence_ack(victims);
    join_none

    // deletes
    if (hardware) begin
      foreach (victims[i]) begin
        hcmds.push_back(hw_issue(OP_DELETE_SQ, victims[i], 0));
      end
      if (victims.size() == 1) begin
        hcmds.push_back(hw_issue(OP_DELETE_SQ, victims[0], 0));
      end
      foreach (hcmds[i]) begin
        hw_wait(hcmds[i], 40000);
      end
      settle();
      foreach (victims[i]) begin
        hw_check(hcmds[i], RES_OK);
        done_at.push_back(-1);
        if (watch.hdone_at.exists(hcmds[i].ticket)) begin
          done_at[i] = watch.hdone_at[hcmds[i].ticket];
        end
      end
      if (victims.size() == 1) begin
        hw_check(hcmds[1], RES_REFUSED);
      end
      start = (watch.hcmd_taken.size() > 0) ? watch.hcmd_taken[0] : -1;
    end else begin
      int ticket;
      fw_done_t entry;
      longint irq = -1;
      issue(OP_DELETE_SQ, victims[0], 0, 0, 0, ticket);
      await(ticket, 40000, entry);
      settle();
      check(entry.result == RES_OK, $sformatf(
            "%s: DELETE_SQ %0d ended with result %0d", what, victims[0], entry.result));
      start = (watch.cmd_writes.size() > 0) ? watch.cmd_writes[$] : -1;
      foreach (watch.irq_rise[i]) begin
        if (irq < 0 && watch.irq_rise[i] > start) begin
          irq = watch.irq_rise[i];
        end
      end
      done_at.push_back(irq);
    end

    racing_on = 1'b0;
    env.wait_cycles(2);

    // outcomes
    deleted.push_back(status_of(CAUSE_SQ_DELETED));
    expect_ended(ordered, deleted, 1'b1, what);
    foreach (victims[i]) begin
      int q = victims[i];
      check(live_of(q) == 0, $sformatf(
            "%s: %0d commands of SQ %0d in flight after its delete", what, live_of(q), q));
      check(watch.rel_count[q] == watch.abort_count[q], $sformatf(
            "%s: SQ %0d has %0d SQ_DELETED completions and %0d releases",
            what,
            q,
            watch.abort_count[q],
            watch.rel_count[q]
            ));
      check(watch.fence_at[q] >= 0, $sformatf("%s: no FENCE for SQ %0d", what, q));
      steps += watch.rel_count[q];
      normal += watch.normal_count[q];
      aborted += watch.abort_count[q];
      if (watch.fence_at[q] >= 0 && (first_fence < 0 || watch.fence_at[q] < first_fence)) begin
        first_fence = watch.fence_at[q];
      end
      if (watch.rel_first[q] >= 0 && (first_rel < 0 || watch.rel_first[q] < first_rel)) begin
        first_rel = watch.rel_first[q];
      end
      if (watch.rel_last[q] > last_rel) begin
        last_rel = watch.rel_last[q];
      end
    end
    check(aborted + normal == wanted, $sformatf(
          "%s: %0d aborted and %0d completed of %0d victim commands", what, aborted, normal, wanted
          ));
    check(steps > 0 && first_fence >= 0, $sformatf("%s: no walk step seen", what));

    // Between two kept steps the lane takes at most one other operation, plus one
    // cycle for every step dropped on a tag unlinked in that cycle, and only a
    // victim's own completion request unlinks one. The other delete's second walk
    // may take one turn on its empty list.
    span_bound = 2 * steps + normal - 2 + 2 * others;
    check(steps > 0 && last_rel - first_rel <= span_bound, $sformatf(
          "%s: %0d walk steps with %0d racing completions took %0d cycles from first to last release, at most %0d allowed",
          what,
          steps,
          normal,
          last_rel - first_rel,
          span_bound
          ));

    // Walks take turns and a dropped step keeps its walk's turn, so while both walks
    // of a pair run, no walk keeps two steps in a row.
    if (victims.size() == 2) begin
      int a = victims[0];
      int b = victims[1];
      longint from = (watch.rel_first[a] > watch.rel_first[b]) ? watch.rel_first[a] : watch.rel_first[b];
      longint to = (watch.rel_last[a] < watch.rel_last[b]) ? watch.rel_last[a] : watch.rel_last[b];
      int repeats = 0;
      for (int i = 1; i < watch.rel_cycles.size(); i++) begin
        if (watch.rel_cycles[i-1] >= from && watch.rel_cycles[i] <= to
            && watch.rel_sqs[i] == watch.rel_sqs[i-1]) begin
          repeats++;
        end
      end
      check(
          repeats == 0, $sformatf(
          "%s: %0d times a walk kept two steps in a row while the other walk waited", what, repeats
          ));
    end

    // From the first fence, which starts its walk at once, to each done entry. The
    // second walk waits for the fence acknowledge as well.
    done_bound = 2 * wanted - normal + 1 + 2 * others;
    foreach (victims[i]) begin
      if (watch.fack_at[victims[i]] - first_fence > done_bound) begin
        done_bound = int'(watch.fack_at[victims[i]] - first_fence);
      end
    end
    done_bound += TAIL;
    foreach (done_at[i]) begin
      check(first_fence >= 0 && done_at[i] >= 0 && done_at[i] - first_fence <= done_bound,
            $sformatf(
            "%s: done entry of SQ %0d %0d cycles after the first fence, at most %0d allowed",
            what,
            victims[i],
            done_at[i] - first_fence,
            done_bound
            ));
    end

    // the load must cover every cycle of the walks
    busy = watch.loaded_between(first_rel, last_rel);
    check(steps > 0 && busy == last_rel - first_rel + 1, $sformatf(
          "%s: done ports and completion port all offering in %0d of %0d cycles of the walks",
          what,
          busy,
          last_rel - first_rel + 1
          ));

    $display(
        "measure: %s, %0d victims, %0d walk steps, %0d own completions, %0d cycles first to last release (bound %0d)",
        what, wanted, steps, normal, last_rel - first_rel, span_bound);
    foreach (done_at[i]) begin
      $display(
          "measure: %s, SQ %0d done %0d cycles after the first fence (bound %0d), command taken %0d cycles before it",
          what, victims[i], done_at[i] - first_fence, done_bound, first_fence - start);
    end

    settle_load(victims);
    foreach (victims[i]) begin
      env.fw.create_queue(victims[i], cq_of(victims[i]), 1'b0);
    end
  endtask

  virtual task body();
    int single[$];
    int pair  [$];

    start();
    watch = new(vif, env.ledger);
    fork
      watch.run();
    join_none
    free_cq_post();
    bring_up();
    create_queues();
    for (int q = 3; q <= num_queues; q++) begin
      load_sqs.push_back(q);
    end
    if (load_sqs.size() == 0) begin
      load_sqs.push_back(0);
    end

    single.push_back(1);
    round("one delete", single, 1'b0);

    // with one I/O queue the second delete of the pair is refused
    pair.push_back(1);
    if (NUM_IOQ >= 2) begin
      pair.push_back(2);
    end
    round("two deletes", pair, 1'b1);

    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_walk_load_test(string name);
  case (name)
    "delete_under_load": begin
      sqs_test_delete_under_load test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
