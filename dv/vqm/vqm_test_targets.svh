function automatic string fixed(real value);
  return $sformatf("%0.2f", value);
endfunction

// doorbells of several functions back to back
class vqm_target_doorbell extends vqm_test;
  function new(string name);
    super.new(name);
    ends_drained = 1'b0;
  endfunction

  virtual task body();
    int writes = 4000;
    int vfs = (NUM_VF < 2) ? NUM_VF : 2;
    vqm_hw_req first;
    vqm_hw_req last;
    standard_setup(vfs, io_queues_for(vfs, 1));
    env.wait_cycles(100);
    env.hw.no_gaps = 1'b1;
    for (int i = 0; i < writes; i++) begin
      int fn = i % (vfs + 1);
      // the tail is rewritten with its own value, so no grant follows
      last = env.hw.post(fn, 32'h1000, 32'(env.fn_hosts[fn].qp[0].sq_tail));
      if (i == 0) begin
        first = last;
      end
    end
    while (!last.done) begin
      env.wait_cycles(1);
    end
    env.hw.no_gaps = 1'b0;
    $display("FIGURE doorbell_rate %s writes_per_cycle", fixed(real'(writes) / real'(last.taken - first.taken + 1)));
    env.wait_cycles(20);
    read_counters();
  endtask
endclass

// completion shares of backlogged functions against their weights
class vqm_target_shares extends vqm_test;
  int window;
  int warmup;
  int vfs;

  function new(string name, int window);
    super.new(name);
    ends_drained = 1'b0;
    this.window = window;
    warmup = 20000;
    max_cycles = 2 * (window + warmup) + 100000;
  endfunction

  // commands without data that hold their tag for up to 3,000 cycles keep the table
  // full while completions come fast enough to measure a share
  virtual function void configure();
    cfg.target_conditions();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 3000;
    cfg.submit_pct = 100;
    cfg.db_batch = 8;
    cfg.hw_gap_pct = 0;
    cfg.msix_pct = 0;
    cfg.fw_poll = 200;
  endfunction

  function real measure_error(int weights[]);
    int total = 0;
    int weight_sum = 0;
    real worst = 0.0;
    for (int f = 0; f <= vfs; f++) begin
      total += env.fn_hosts[f].completions_window;
      weight_sum += weights[f];
    end
    for (int f = 0; f <= vfs; f++) begin
      real share = (total > 0) ? real'(env.fn_hosts[f].completions_window) / total : 0.0;
      real target = real'(weights[f]) / weight_sum;
      real error = 100.0 * ((share > target) ? share - target : target - share) / target;
      $display("function %0d weight %0d: %0d completions, share %0.4f, target %0.4f", f, weights[f],
               env.fn_hosts[f].completions_window, share, target);
      if (error > worst) begin
        worst = error;
      end
    end
    return worst;
  endfunction

  task phase(int weights[], string figure);
    real error;
    int occupancy = 0;
    for (int f = 0; f <= vfs; f++) begin
      env.vfw.write_ok(fn_reg(f, FN_WEIGHT), 32'(weights[f]));
    end
    env.wait_cycles(warmup);
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].completions_window = 0;
    end
    for (int i = 0; i < 10; i++) begin
      int total = 0;
      env.wait_cycles(window / 10);
      for (int f = 0; f <= vfs; f++) begin
        total += env.model.inflight[f];
      end
      occupancy += total;
    end
    $display("%s: %0d commands in flight on average, %0d tags", figure, occupancy / 10, sqs_pkg::NUM_TAGS);
    error = measure_error(weights);
    $display("FIGURE %s %s percent", figure, fixed(error));
    // the short run of the review case has its own, looser bound
    if (window < 100000 && error > 10.0) begin
      sqs_tb_log::error($sformatf("%s is %0.2f %%, above 10 %% over %0d cycles", figure, error, window));
    end
  endtask

  virtual task body();
    int weights[];
    int io;
    vfs = NUM_VF;
    io = io_queues_for(vfs, 3);
    standard_setup(vfs, io, 63, 255);
    for (int f = 0; f <= vfs; f++) begin
      env.fn_hosts[f].traffic_on = 1'b1;
    end
    weights = new[vfs + 1];
    foreach (weights[f]) begin
      weights[f] = 1;
    end
    phase(weights, "share_error_equal");
    foreach (weights[f]) begin
      weights[f] = 1 << (f % 4);
    end
    phase(weights, "share_error_weighted");
  endtask
endclass

// FLR acknowledge after the last burst of 256 commands of a VF with 8 I/O queues
class vqm_target_flr extends vqm_test;
  function new(string name);
    super.new(name);
    ends_drained = 1'b0;
  endfunction

  virtual function void configure();
    cfg.target_conditions();
    cfg.submit_pct = 100;
    cfg.db_batch = 8;
  endfunction

  virtual task body();
    int queues = io_queues_for(1, 8);
    longint request;
    longint ack;
    longint bursts_end;
    standard_setup(1, queues, 63, 255);
    start_traffic(1, 1);
    for (int cycles = 0; cycles < 40000 && env.model.inflight[1] < 256; cycles++) begin
      env.wait_cycles(1);
    end
    stop_traffic(1);
    $display("VF 1 has %0d commands in flight at its FLR", env.model.inflight[1]);
    request = env.model.cycle;
    fork
      vf_flr(1, 50000, 1'b1);
    join_none
    while (env.vif.o_vf_flr_ack[0] !== 1'b1 && env.model.cycle - request < 50000) begin
      env.wait_cycles(1);
    end
    ack = env.model.cycle;
    wait fork;
    bursts_end = (env.model.last_burst[1] > request) ? env.model.last_burst[1] : request;
    $display("FIGURE flr_ack_after_bursts %0d cycles", ack - bursts_end);
    flr_release(1);
    expect_idle_counts(1);
  endtask
endclass

// completions and latency of the PF and ten VFs while four VFs churn through FLRs and one stops reading
class vqm_target_isolation extends vqm_test;
  int window;
  int measured[$];

  function new(string name, int window);
    super.new(name);
    ends_drained = 1'b0;
    this.window = window;
    max_cycles = 2 * window + 200000;
    pf_asqs = 127;
    pf_acqs = 255;
    vf_asqs = 127;
    vf_acqs = 255;
  endfunction

  // a load well below what the block serves, so that completions follow submissions
  virtual function void configure();
    cfg.target_conditions();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 300;
    cfg.submit_pct = 1;
    cfg.db_batch = 2;
    cfg.fw_poll = 100;
  endfunction

  function void clear_window();
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].completions_window = 0;
      env.fn_hosts[f].latencies.delete();
    end
  endfunction

  function void tally(output int completions, output longint p99);
    longint all[$];
    completions = 0;
    foreach (measured[i]) begin
      completions += env.fn_hosts[measured[i]].completions_window;
      foreach (env.fn_hosts[measured[i]].latencies[k]) begin
        all.push_back(env.fn_hosts[measured[i]].latencies[k]);
      end
    end
    all.sort();
    p99 = (all.size() > 0) ? all[(all.size() * 99) / 100] : 0;
  endfunction

  task churn(int fn, ref bit stop, input int io);
    while (!stop) begin
      env.wait_cycles(2000 + rng.below(4000));
      vf_flr(fn);
      enable_vf(fn);
      for (int v = 1; v <= io; v++) begin
        create_io(fn, v, 127, 255);
      end
      env.fn_hosts[fn].traffic_on = 1'b1;
    end
  endtask

  virtual task body();
    int io;
    int base_count;
    int churn_count;
    longint base_p99;
    longint churn_p99;
    bit stop;
    if (NUM_VF < 15) begin
      sqs_tb_log::error("the isolation target needs 15 VFs");
      return;
    end
    // queues deep enough that a host never waits for room in them
    io = io_queues_for(15, 3);
    standard_setup(15, io, 127, 255);
    measured.push_back(0);
    for (int f = 6; f <= 15; f++) begin
      measured.push_back(f);
    end
    start_traffic();
    env.wait_cycles(5000);
    clear_window();
    env.wait_cycles(window);
    tally(base_count, base_p99);

    stop = 1'b0;
    env.fn_hosts[5].read_cq = 1'b0;
    clear_window();
    fork
      churn(1, stop, io);
      churn(2, stop, io);
      churn(3, stop, io);
      churn(4, stop, io);
    join_none
    env.wait_cycles(window);
    tally(churn_count, churn_p99);
    stop = 1'b1;
    wait fork;
    $display("baseline %0d completions, p99 %0d cycles; under churn %0d completions, p99 %0d cycles", base_count,
             base_p99, churn_count, churn_p99);
    $display("FIGURE isolation_completions %s percent",
             fixed(100.0 * (real'(churn_count) - base_count) / ((base_count > 0) ? base_count : 1)));
    $display("FIGURE isolation_p99 %s percent",
             fixed(100.0 * (real'(churn_p99) - base_p99) / ((base_p99 > 0) ? base_p99 : 1)));
  endtask
endclass
