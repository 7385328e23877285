// I/O SQs of one VF served in turn while the fetch engine takes a grant once every P cycles
class vqm_test_sched_paced extends vqm_test;
  localparam int QUEUES = 4;
  localparam int GRANTS = 200;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.fetch_axi = 1'b0;
    cfg.hw_gap_pct = 0;
    cfg.msix_pct = 0;
  endfunction

  // grants of the VF's I/O SQs over the next count grants, each SQ within one grant of the others
  task measure(int period, int fn);
    int first = env.model.base[fn] + 1;
    int counts[QUEUES];
    int order[$];
    int spread_at = -1;
    cfg.fetch_period = period;
    env.wait_cycles(100);
    while (order.size() < GRANTS) begin
      @(posedge env.vif.i_clk);
      if (env.vif.o_fetch_valid && env.vif.i_fetch_ready) begin
        int q = env.vif.o_fetch_pq - first;
        int low;
        int high;
        if (q < 0 || q >= QUEUES) begin
          continue;
        end
        counts[q]++;
        order.push_back(q + 1);
        low = counts[0];
        high = counts[0];
        foreach (counts[i]) begin
          low = (counts[i] < low) ? counts[i] : low;
          high = (counts[i] > high) ? counts[i] : high;
        end
        if (high - low > 1 && spread_at < 0) begin
          spread_at = order.size();
        end
      end
    end
    $display("sched_paced: P = %0d, grants to SQs 1 to 4: %0d %0d %0d %0d", period, counts[0], counts[1], counts[2],
             counts[3]);
    if (spread_at >= 0) begin
      string text = "";
      for (int i = 0; i < 32 && i < order.size(); i++) begin
        text = {text, $sformatf(" %0d", order[i])};
      end
      sqs_tb_log::error($sformatf("P = %0d: after grant %0d one SQ is more than one grant ahead of another; first grants:%s",
                                  period, spread_at, text));
    end
  endtask

  virtual task body();
    int fn = 1;
    if (NUM_PQ < QUEUES + 2) begin
      sqs_tb_log::error("the test needs five PQs for the VF");
      return;
    end
    bring_up(1);
    setup_vf(fn, QUEUES + 1);
    enable_vf(fn);
    for (int v = 1; v <= QUEUES; v++) begin
      create_io(fn, v, 4095, 4095);
    end

    // every SQ holds far more entries than the grants of both periods take
    for (int v = 1; v <= QUEUES; v++) begin
      void'(env.fn_hosts[fn].submit(v, 2000));
    end
    env.wait_cycles(20);
    measure(4, fn);
    measure(12, fn);
    cfg.fetch_period = 0;
    drain();
  endtask
endclass

// no grant for an SQ whose bound CQ does not exist while its create is at sqs_eru
class vqm_test_sq_cq_absent extends vqm_test;
  function new(string name);
    super.new(name);
  endfunction

  // CREATE_SQ of VQID 1 bound to cq_vqid, answered 400 cycles after it is passed on, with
  // a tail doorbell of 5 while it waits
  task absent_cq(int fn, int cq_vqid);
    int pq = env.model.base[fn] + 1;
    int ticket;
    int granted = 0;
    int cycles = 0;
    vqm_done_t entry;
    env.vif.hdone_gate <= 1'b0;
    env.vfw.start(OP_CREATE_SQ, fn, 1, cq_vqid, 31, ticket);
    while (!env.model.sq_live[pq] && cycles < 2000) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (!env.model.sq_live[pq]) begin
      sqs_tb_log::error($sformatf("CREATE_SQ of PQ %0d not passed to sqs_eru", pq));
    end
    fork
      env.fn_hosts[fn].write(32'h1000 + 8 * 1, 32'd5);
      for (int c = 0; c < 400; c++) begin
        @(posedge env.vif.i_clk);
        if (env.vif.o_fetch_valid && env.vif.i_fetch_ready && env.vif.o_fetch_pq == pq) begin
          granted++;
          sqs_tb_log::error($sformatf("grant of %0d entries for PQ %0d, whose bound CQ %0d does not exist",
                                      env.vif.o_fetch_count, pq, env.model.base[fn] + cq_vqid));
        end
      end
    join
    env.vif.hdone_gate <= 1'b1;
    env.vfw.wait_done(ticket, entry);
    $display("sq_cq_absent: SQ bound to CQ VQID %0d: %0d grants, create ended %0d", cq_vqid, granted, entry.result);
    if (entry.result == RES_OK) begin
      sqs_tb_log::error("CREATE_SQ bound to a CQ that does not exist ended OK");
    end
  endtask

  virtual task body();
    int fn = 1;
    if (NUM_PQ < 12) begin
      sqs_tb_log::error("the test needs twelve PQs");
      return;
    end
    bring_up(8);
    setup_vf(fn, 4);
    enable_vf(fn);

    // a CQ never created, then one created and deleted before
    absent_cq(fn, 2);
    env.vfw.expect_result(OP_CREATE_CQ, fn, 3, 0, 31, RES_OK);
    env.vfw.expect_result(OP_DELETE_CQ, fn, 3, 0, 0, RES_OK);
    absent_cq(fn, 3);

    // the VF still runs I/O on a queue pair of its own
    create_io(fn, 1, 31, 31);
    start_traffic(fn, fn);
    env.wait_cycles(2000);
    drain();
  endtask
endclass

// FN_MIN of an offline VF raised while three VFs hold nearly every slot
class vqm_test_fn_min_pool extends vqm_test;
  localparam int ROUNDS = 40;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 2500;
    cfg.submit_pct = 100;
    cfg.db_batch = 4;
    cfg.hw_gap_pct = 0;
    cfg.msix_pct = 0;
  endfunction

  function int held();
    int total = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      total += env.model.inflight[f];
    end
    return total;
  endfunction

  virtual task body();
    int vfs = 3;
    int quiet_fn = 4;
    int io = io_queues_for(vfs, 10);
    int reached = 0;
    if (NUM_VF < 4 || io < 1) begin
      sqs_tb_log::error("the test needs four VFs");
      return;
    end
    bring_up(1);
    for (int f = 1; f <= vfs; f++) begin
      setup_vf(f, io + 1);
    end
    env.vfw.write_ok(fn_reg(quiet_fn, FN_ONLINE), 32'h0);
    for (int f = 1; f <= vfs; f++) begin
      enable_vf(f);
      for (int v = 1; v <= io; v++) begin
        create_io(f, v, 63, 255);
      end
    end
    start_traffic(1, vfs);
    env.wait_cycles(4000);

    for (int round = 0; round < ROUNDS; round++) begin
      int minimum = 269 + rng.below(289);
      if (held() > sqs_pkg::NUM_TAGS - minimum) begin
        reached++;
      end
      $display("fn_min_pool: FN_MIN %0d written with %0d slots held", minimum, held());
      env.vfw.write_ok(fn_reg(quiet_fn, FN_MIN), 32'(minimum));
      env.wait_cycles(200 + rng.below(600));
      env.vfw.write_ok(fn_reg(quiet_fn, FN_MIN), 32'h0);
      env.wait_cycles(800 + rng.below(800));
    end
    $display("fn_min_pool: %0d of %0d writes met more slots held than the new pool", reached, ROUNDS);
    if (reached == 0) begin
      sqs_tb_log::error("no FN_MIN write met a full pool");
    end
    drain();
  endtask
endclass
