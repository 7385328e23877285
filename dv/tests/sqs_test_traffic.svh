// random traffic on many queues, with backpressure on every stream
class sqs_test_traffic extends sqs_test;
  int cycles;

  function new(string name);
    super.new(name);
    cycles = 30000;
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    num_queues = (NUM_IOQ < 32) ? NUM_IOQ : 32;
    num_cqs = (num_queues > 4) ? num_queues - rng.range(0, num_queues / 2) : num_queues;
    cfg.aer = rng.percent(50);
    $display("knobs: %s", cfg.describe());
  endfunction

  virtual task body();
    int zero[NUM_DROP];
    bring_up();
    create_queues();
    traffic(cycles);
    env.drain();
    zero = '{default: 0};
    expect_drop_counts(zero, "traffic");
    expect_abort_count("traffic");
    if (env.ledger.completions == 0 || env.ledger.abort_completions != 0) begin
      sqs_tb_log::error($sformatf("%0d completions, %0d of them aborts", env.ledger.completions,
                                  env.ledger.abort_completions));
    end
  endtask
endclass
