// CSTS.RDY falls within 3,000 cycles of CC.EN falling, with the table full and every
// data engine holding 32 bursts
class sqs_test_target_reset extends sqs_test_directed;
  localparam int LIMIT = 3000;
  localparam int BURSTS = 32;

  function new(string name);
    super.new(name);
    max_cycles = 120000;
  endfunction

  virtual function void configure();
    cfg.target_conditions();
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 1;
    cfg.burst_max = 64;
    cfg.eng_bursts = BURSTS;
    cfg.eng_depth = 8;
    cfg.early_cpl_pct = 0;
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 4;
    cfg.fetch_pct = 100;
    cfg.fetch_max = 16;
    cfg.msix_permille = 0;
    num_queues = (NUM_IOQ < 64) ? NUM_IOQ : 64;
    num_cqs = num_queues;
    cfg.sq_depth = NUM_TAGS / num_queues + 2;
  endfunction

  function int fewest_bursts();
    int fewest = BURSTS;
    for (int d = 0; d < NUM_DE; d++) begin
      if (probe.outstanding(d + 1) < fewest) begin
        fewest = probe.outstanding(d + 1);
      end
    end
    return fewest;
  endfunction

  virtual task body();
    int cycles;
    int latency;

    start();
    free_cq_post();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    for (
        cycles = 0;
        cycles < 40000 && !(probe.live_tags() == NUM_TAGS && fewest_bursts() >= BURSTS);
        cycles++
    ) begin
      env.wait_cycles(1);
    end
    check(probe.live_tags() == NUM_TAGS, $sformatf(
          "%0d commands in flight, %0d wanted", probe.live_tags(), NUM_TAGS));
    check(fewest_bursts() >= BURSTS, $sformatf(
          "a data engine holds only %0d bursts, %0d wanted", fewest_bursts(), BURSTS));
    $display(
        "measure: load built in %0d cycles, %0d commands in flight, at least %0d bursts per engine",
        cycles, probe.live_tags(), fewest_bursts());

    env.pcie.disable_ctrl();
    env.pcie.wait_rdy(1'b0, 20000);
    settle();
    latency = int'(probe.rdy_fall - probe.cc_off_at);
    figure("controller_reset", latency, "cycles", 0);
    check(probe.cc_off_at >= 0 && probe.rdy_fall > probe.cc_off_at && latency <= LIMIT, $sformatf(
          "CSTS.RDY fell %0d cycles after CC.EN, the target is %0d", latency, LIMIT));
    check(probe.cfs_rise < 0, "CSTS.CFS rose during the controller reset");
    ctrl_resets++;

    env.fetch.generate_on = 1'b0;
    cfg.sq_depth = 4;
    cfg.burst_max = 1;
    env.wait_cycles(10);
    enable();
    create_queues();
    traffic(2000);
    env.drain();
  endtask
endclass

// a delete of an SQ with 256 live tags reports done within 600 cycles of the later of its
// fence acknowledge and the last burst end of its tags
class sqs_test_target_delete extends sqs_test_directed;
  localparam int LIMIT = 600;
  localparam int TAGS = 256;

  function new(string name);
    super.new(name);
    max_cycles = 150000;
  endfunction

  virtual function void configure();
    cfg.target_conditions();
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.eng_bursts = 32;
    cfg.eng_depth = 8;
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 4;
    cfg.fetch_pct = 30;
    cfg.sq_depth = 16;
    cfg.fw_poll = 4;
    cfg.msix_permille = 0;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  function void timeline(longint started);
    longint first_cancel = -1;
    longint last_cancel = -1;
    longint last_flush = -1;
    longint first_abort = -1;
    longint last_abort = -1;
    int aborts = 0;
    foreach (probe.cancels[i]) begin
      if (probe.cancels[i].cycle >= started && probe.cancels[i].sqid == 1) begin
        if (first_cancel < 0) first_cancel = probe.cancels[i].cycle - started;
        last_cancel = probe.cancels[i].cycle - started;
      end
    end
    foreach (probe.edones[i]) begin
      if (probe.edones[i].cycle >= started && probe.edones[i].sqid == 1 && probe.edones[i].flushed) begin
        last_flush = probe.edones[i].cycle - started;
      end
    end
    foreach (probe.cqes[i]) begin
      if (probe.cqes[i].cycle >= started && probe.cqes[i].sqid == 1 && probe.cqes[i].status == status_of(
              CAUSE_SQ_DELETED
          )) begin
        if (first_abort < 0) first_abort = probe.cqes[i].cycle - started;
        last_abort = probe.cqes[i].cycle - started;
        aborts++;
      end
    end
    $display("timeline: cancels %0d..%0d, last flushed report %0d, %0d abort completions %0d..%0d",
             first_cancel, last_cancel, last_flush, aborts, first_abort, last_abort);
  endfunction

  // latency of one delete of SQ 1, from the later of its fence acknowledge and the
  // last burst or done report of its tags to the done entry
  task measure(bit busy, output int latency);
    int ticket;
    longint started;
    longint drained;
    longint written = -1;
    fw_done_t entry;

    if (busy) begin
      for (int i = 0; i < TAGS + 32; i++) begin
        void'(fetch_one(1));
      end
      for (int cycles = 0; cycles < 5000 && probe.live_tags(1) < TAGS; cycles++) begin
        env.wait_cycles(1);
      end
      check(probe.open_tags(1) > 0, "no burst in flight for SQ 1 when its delete starts");
    end else begin
      env.cp.hold_sq[1] = 1'b1;
      for (int i = 0; i < TAGS; i++) begin
        void'(fetch_one(1));
      end
      for (int cycles = 0; cycles < 5000 && parked_of(1) < TAGS; cycles++) begin
        env.wait_cycles(1);
      end
      for (int cycles = 0; cycles < 10000 && probe.live_tags(1) > parked_of(1); cycles++) begin
        env.wait_cycles(1);
      end
      check(probe.open_tags(1) == 0, "bursts in flight for SQ 1 when its idle delete starts");
    end
    check(probe.live_tags(1) >= TAGS, $sformatf(
          "SQ 1 holds %0d live tags, %0d wanted", probe.live_tags(1), TAGS));

    started = now();
    issue(OP_DELETE_SQ, 1, 0, 0, 0, ticket);
    await(ticket, 40000, entry);
    check(entry.result == RES_OK, $sformatf("DELETE_SQ 1 ended with result %0d", entry.result));

    drained = probe.fack_at[1];
    if (probe.last_end_sq[1] > drained) begin
      drained = probe.last_end_sq[1];
    end
    foreach (probe.edones[i]) begin
      if (probe.edones[i].cycle > drained && probe.edones[i].sqid == 1 && probe.edones[i].cycle >= started) begin
        drained = probe.edones[i].cycle;
      end
    end
    foreach (probe.fw_irq_rise[i]) begin
      if (written < 0 && probe.fw_irq_rise[i] > started) begin
        written = probe.fw_irq_rise[i];
      end
    end
    check(probe.fack_at[1] >= started && written > drained,
          "fence acknowledge or done entry not seen in order");
    timeline(started);
    latency = int'(written - drained);
    $display(
        "measure: %s delete, fence acknowledge %0d, last burst %0d, done %0d cycles after the push",
        busy ? "busy" : "idle", probe.fack_at[1] - started, probe.last_end_sq[1] - started,
        written - started);
    check(live_of(1) == 0, "commands of SQ 1 in flight after its delete");
    env.cp.release_sq(1);
    env.fw.create_queue(1, cq_of(1), 1'b0);
  endtask

  virtual task body();
    int busy;
    int idle;

    start();
    free_cq_post();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(3000);

    measure(1'b1, busy);
    figure("delete_with_bursts", busy, "cycles", 0);
    check(busy <= LIMIT, $sformatf(
          "delete with bursts in flight done %0d cycles after drain, the target is %0d", busy, LIMIT
          ));
    env.wait_cycles(2000);
    measure(1'b0, idle);
    figure("delete_without_bursts", idle, "cycles", 0);
    check(idle <= LIMIT, $sformatf(
          "delete without bursts done %0d cycles after its fence acknowledge, the target is %0d",
          idle,
          LIMIT
          ));
    env.drain();
    expect_abort_count(name);
  endtask
endclass

typedef struct {
  longint inserted;
  longint latency;
} command_latency_t;

// command latency of a range of SQs, from the insert handshake to the completion taken
// on o_cqe, as seen at the ports
class sqs_latency_meter;
  virtual sqs_eru_if vif;
  int first_sq;
  int last_sq;
  longint clock;
  int unmatched;

  longint taken_at[$];
  int taken_key[$];
  longint open_since[int][$];
  command_latency_t ended[$];

  function new(virtual sqs_eru_if vif, int first_sq, int last_sq);
    this.vif = vif;
    this.first_sq = first_sq;
    this.last_sq = last_sq;
  endfunction

  static function int key(int sqid, int cid);
    return (sqid << 16) | cid;
  endfunction

  function bit measured(int sqid);
    return sqid >= first_sq && sqid <= last_sq;
  endfunction

  function void clear();
    taken_at.delete();
    taken_key.delete();
    open_since.delete();
    unmatched = 0;
  endfunction

  function void observe();
    // responses follow the inserts in order
    if (vif.i_ins_valid && vif.o_ins_ready) begin
      taken_at.push_back(clock);
      taken_key.push_back(key(vif.i_ins_sqid, vif.i_ins_cid));
    end
    if (vif.o_ins_rsp_valid) begin
      if (taken_at.size() == 0) begin
        sqs_tb_log::error("insert response without a taken insert");
      end else begin
        longint at = taken_at.pop_front();
        int insert_key = taken_key.pop_front();
        if (vif.o_ins_rsp_ok && measured(insert_key >> 16)) begin
          open_since[insert_key].push_back(at);
        end
      end
    end

    if (vif.o_cqe_valid && vif.i_cqe_ready && measured(vif.o_cqe_sqid)) begin
      int cqe_key = key(vif.o_cqe_sqid, vif.o_cqe_cid);
      if (open_since.exists(cqe_key) && open_since[cqe_key].size() > 0) begin
        command_latency_t entry;
        entry.inserted = open_since[cqe_key].pop_front();
        entry.latency  = clock - entry.inserted;
        ended.push_back(entry);
      end else begin
        unmatched++;
      end
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.i_clk);
      clock++;
      if (vif.i_rst_n !== 1'b1) begin
        clear();
      end else begin
        observe();
      end
    end
  endtask

  // accepted commands inserted in [from, to) that have not completed
  function int open_between(longint from, longint to);
    int count = 0;
    foreach (open_since[k]) begin
      foreach (open_since[k][i]) begin
        count += (open_since[k][i] >= from && open_since[k][i] < to) ? 1 : 0;
      end
    end
    return count;
  endfunction

  // mean and nearest-rank 99th percentile of the commands inserted in [from, to)
  function void latency_of(longint from, longint to, output int count, output real mean,
                           output longint p99);
    longint values[$];
    real sum = 0.0;
    foreach (ended[i]) begin
      if (ended[i].inserted >= from && ended[i].inserted < to) begin
        values.push_back(ended[i].latency);
        sum += ended[i].latency;
      end
    end
    count = values.size();
    mean  = 0.0;
    p99   = 0;
    if (count == 0) begin
      return;
    end
    values.sort();
    mean = sum / count;
    p99  = values[(99*count+99)/100-1];
  endfunction
endclass

// the completions of 56 queues over 200,000 cycles stay within 3% of a baseline run while
// the other 8 are deleted and created again without pause
class sqs_test_target_isolation extends sqs_test_directed;
  localparam int WINDOW = 200000;
  localparam int CHURNED = 8;
  localparam real TOLERANCE = 3.0;

  // offered fetches per queue per 100,000 cycles
  int unsigned rate;
  sqs_rng offer[NUM_Q];
  bit churn_on;
  int churns;
  sqs_latency_meter meter;

  function new(string name);
    super.new(name);
    max_cycles = 2 * WINDOW + 120000;
  endfunction

  virtual function void configure();
    cfg.target_conditions();
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.eng_bursts = 32;
    cfg.eng_depth = 8;
    cfg.early_cpl_pct = 10;
    cfg.fetch_axi = 1'b0;
    cfg.fetch_latency = 4;
    cfg.msix_permille = 0;
    num_queues = (NUM_IOQ < 64) ? NUM_IOQ : 64;
    num_cqs = num_queues;
    // 512-byte commands, half reads and half writes, at 85% of the link in each direction
    rate = 100000 * 2 * 92 * 85 / (100 * 100 * 16 * num_queues);
  endfunction

  // each queue draws from its own generator, seeded alike in both runs, so the 56
  // measured queues are offered the same commands in the same cycles.
  task offer_traffic(int cycles);
    for (int q = 1; q <= num_queues; q++) begin
      offer[q] = new(env.seed, 500 + q);
    end
    repeat (cycles) begin
      @(posedge vif.i_clk);
      for (int q = 1; q <= num_queues; q++) begin
        if (offer[q].below(100000) < rate) begin
          void'(fetch_one(q));
        end
      end
    end
  endtask

  task churn(int q);
    while (churn_on) begin
      env.wait_cycles(rng.range(200, 2000));
      if (!churn_on) begin
        break;
      end
      run_op(OP_DELETE_SQ, q, 0, 0, 0, RES_OK, 40000);
      env.wait_cycles(rng.range(20, 400));
      env.fw.create_queue(q, cq_of(q), 1'b0);
      churns++;
    end
  endtask

  // latency of the commands of the untouched queues inserted in one run
  function void report_latency(string run, longint from);
    int count;
    real mean;
    longint p99;
    int open = meter.open_between(from, from + WINDOW);
    meter.latency_of(from, from + WINDOW, count, mean, p99);
    $display(
        "measure: %s run, %0d commands of queues %0d to %0d, latency mean %0.1f, 99th percentile %0d",
        run, count, CHURNED + 1, num_queues, mean, p99);
    check(count > 0, $sformatf("no command latency measured in the %s run", run));
    check(open == 0, $sformatf("%0d commands of the %s run never completed", open, run));
    check(meter.unmatched == 0, $sformatf(
          "%0d completions of queues %0d to %0d match no accepted insert",
          meter.unmatched,
          CHURNED + 1,
          num_queues
          ));
    figure({"latency_mean_", run}, mean, "cycles");
    figure({"latency_p99_", run}, p99, "cycles", 0);
  endfunction

  task settle_traffic();
    for (int cycles = 0; cycles < 40000 && env.ledger.count() > 0; cycles++) begin
      env.wait_cycles(1);
    end
    check(env.ledger.count() == 0, "commands still in flight between the two runs");
    env.wait_cycles(100);
  endtask

  virtual task body();
    longint base_start;
    longint churn_start;
    int base;
    int measured;
    real deviation;
    int worst_queue = 0;
    real worst = 0.0;
    longint base_from;
    longint churn_from;

    if (num_queues <= CHURNED) begin
      sqs_tb_log::error("this test needs more than 8 I/O queues");
      return;
    end
    start();
    meter = new(vif, CHURNED + 1, num_queues);
    fork
      meter.run();
    join_none
    free_cq_post();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b0;

    base_start = now();
    base_from = meter.clock;
    offer_traffic(WINDOW);
    settle_traffic();

    churn_start = now();
    churn_from = meter.clock;
    churn_on = 1'b1;
    for (int q = 1; q <= CHURNED; q++) begin
      fork
        automatic int victim = q;
        churn(victim);
      join_none
    end
    offer_traffic(WINDOW);
    churn_on = 1'b0;
    settle_traffic();

    base = probe.count_cqe(base_start, base_start + WINDOW, CHURNED + 1, num_queues);
    measured = probe.count_cqe(churn_start, churn_start + WINDOW, CHURNED + 1, num_queues);
    deviation = (base == 0) ? 100.0 : 100.0 * (measured - base) / base;
    for (int q = CHURNED + 1; q <= num_queues; q++) begin
      int  one = probe.count_cqe(base_start, base_start + WINDOW, q, q);
      int  two = probe.count_cqe(churn_start, churn_start + WINDOW, q, q);
      real part = (one == 0) ? 0.0 : 100.0 * (two - one) / one;
      if (part < 0 ? -part > worst : part > worst) begin
        worst = part < 0 ? -part : part;
        worst_queue = q;
      end
    end
    $display(
        "measure: %0d completions on queues %0d to %0d without deletes, %0d with %0d deletes of queues 1 to %0d",
        base, CHURNED + 1, num_queues, measured, churns, CHURNED);
    $display("measure: largest change of one queue %0.1f%% (SQ %0d)", worst, worst_queue);
    figure("isolation", deviation, "%");
    check(churns >= 2 * CHURNED, $sformatf("only %0d deletes in the measured run", churns));
    report_latency("baseline", base_from);
    report_latency("churn", churn_from);
    check(deviation <= TOLERANCE && deviation >= -TOLERANCE, $sformatf(
          "completions of the untouched queues changed by %0.2f%%, the target is %0.1f%%",
          deviation,
          TOLERANCE
          ));
    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_targets_test(string name);
  case (name)
    "target_reset": begin
      sqs_test_target_reset test = new(name);
      return test;
    end
    "target_delete": begin
      sqs_test_target_delete test = new(name);
      return test;
    end
    "target_isolation": begin
      sqs_test_target_isolation test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
