// queue create and delete through the firmware registers while the other queues run
class sqs_test_queue extends sqs_test;
  int deletes;
  int running;

  function new(string name);
    super.new(name);
    deletes = 24;
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    num_queues = (NUM_IOQ < 16) ? NUM_IOQ : 16;
    num_cqs = num_queues;
    $display("knobs: %s", cfg.describe());
  endfunction

  // outcomes that do not depend on timing
  task check_refusals();
    if (NUM_IOQ >= 2) begin
      env.fw.expect_result(OP_CREATE_SQ, 1, cq_of(1), 0, 0, RES_REFUSED);
      env.fw.expect_result(OP_DELETE_CQ, 0, cq_of(1), 0, 0, RES_REFUSED);
    end
    env.fw.expect_result(OP_CREATE_SQ, 0, 1, 0, 0, RES_INVALID);
    env.fw.expect_result(OP_CREATE_CQ, 0, 0, 0, 0, RES_INVALID);
    env.fw.expect_result(OP_DELETE_SQ, 0, 0, 0, 0, RES_INVALID);
    if (NUM_IOQ < 255) begin
      env.fw.expect_result(OP_DELETE_SQ, NUM_IOQ + 1, 0, 0, 0, RES_INVALID);
    end
    if (num_queues < NUM_IOQ) begin
      env.fw.expect_result(OP_DELETE_SQ, NUM_IOQ, 0, 0, 0, RES_OK);
      env.fw.expect_result(OP_CREATE_SQ, NUM_IOQ, NUM_IOQ, 0, 0, RES_INVALID);
    end
  endtask

  // delete one SQ and its CQ under traffic, then create both again
  task cycle_queue(int q);
    env.fw.expect_result(OP_DELETE_SQ, q, 0, 0, 0, RES_OK);
    if (env.ledger.count_sq(q) != 0) begin
      sqs_tb_log::error($sformatf("SQ %0d delete done with %0d of its commands in flight", q,
                                  env.ledger.count_sq(q)));
    end
    env.fw.expect_result(OP_DELETE_CQ, 0, q, 0, 0, RES_OK);
    env.wait_cycles(rng.range(0, 200));
    env.fw.expect_result(OP_CREATE_CQ, 0, q, 0, 0, RES_OK);
    env.fw.create_queue(q, q, 1'b0);
    queue_live[q] = 1'b1;
    running--;
  endtask

  virtual task body();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(2000);
    check_refusals();
    for (int i = 0; i < deletes; i++) begin
      int q = rng.range(1, num_queues);
      while (running >= NUM_SLOTS || !queue_live[q]) begin
        env.wait_cycles(20);
        q = rng.range(1, num_queues);
      end
      queue_live[q] = 1'b0;
      running++;
      fork
        automatic int victim = q;
        cycle_queue(victim);
      join_none
      env.wait_cycles(rng.range(50, 1500));
    end
    while (running > 0) begin
      env.wait_cycles(20);
    end
    env.drain();
    expect_abort_count("queue");
    if (env.perf.deletes.size() == 0) begin
      sqs_tb_log::error("no delete latency was measured");
    end
  endtask
endclass
