// firmware ABORT and RESET_ENGINE commands under random traffic
class sqs_test_mixed extends sqs_test;
  int actions;
  int running;
  sqs_cmd aborted[$];

  function new(string name);
    super.new(name);
    actions = 40;
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    cfg.aer = 1'b1;
    cfg.late_pct = rng.range(0, 40);
    num_queues = (NUM_IOQ < 16) ? NUM_IOQ : 16;
    num_cqs = num_queues;
    $display("knobs: %s, late descriptors %0d%%", cfg.describe(), cfg.late_pct);
  endfunction

  task abort_one(sqs_cmd cmd);
    int result;
    env.fw.run(OP_ABORT, cmd.sqid, 0, 0, cmd.cid, result);
    if (result == RES_OK) begin
      aborted.push_back(cmd);
    end else if (result != RES_NOT_FOUND) begin
      sqs_tb_log::error($sformatf("ABORT of SQ %0d CID 0x%0h ended %0d", cmd.sqid, cmd.cid, result));
    end
    running--;
  endtask

  task reset_engine(int de);
    env.fw.expect_result(OP_RESET_ENGINE, 0, 0, de, 0, RES_OK);
    running--;
  endtask

  virtual task body();
    bring_up();
    create_queues();
    traffic(1000);
    for (int i = 0; i < actions; i++) begin
      while (running >= NUM_SLOTS) begin
        env.wait_cycles(10);
      end
      running++;
      if (rng.percent(75)) begin
        sqs_cmd cmd = env.ledger.pick(rng);
        if (cmd == null) begin
          running--;
        end else begin
          fork
            automatic sqs_cmd victim = cmd;
            abort_one(victim);
          join_none
        end
      end else begin
        fork
          automatic int de = rng.below(NUM_DE);
          reset_engine(de);
        join_none
      end
      env.wait_cycles(rng.range(20, 800));
    end
    while (running > 0) begin
      env.wait_cycles(10);
    end
    env.drain();
    foreach (aborted[i]) begin
      if (aborted[i].cqe_cycle == 0 || env.ledger.cause_of(aborted[i].cqe_status) != CAUSE_ABORT_REQ) begin
        sqs_tb_log::error($sformatf("SQ %0d CID 0x%0h found by ABORT but completed with status 0x%0h",
                                    aborted[i].sqid, aborted[i].cid, aborted[i].cqe_status));
      end
    end
    expect_abort_count("mixed");
    $display("mixed: %0d commands aborted by firmware", aborted.size());
  endtask
endclass

// AXI errors on the data engines under random traffic, with the default severities
class sqs_test_errors extends sqs_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    cfg.slverr_permille = rng.range(5, 30);
    cfg.decerr_permille = rng.range(0, 10);
    cfg.beat_errors = rng.percent(50);
    num_queues = (NUM_IOQ < 16) ? NUM_IOQ : 16;
    num_cqs = num_queues;
    $display("knobs: %s, errors %0d/%0d per mille", cfg.describe(), cfg.slverr_permille,
             cfg.decerr_permille);
  endfunction

  virtual task body();
    int events;
    bring_up();
    create_queues();
    traffic(15000);
    env.drain();
    expect_abort_count("errors");
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, events);
    if (events == 0) begin
      sqs_tb_log::error("no event counted with AXI errors injected");
    end
    if (vif.o_csts_cfs !== 1'b0) begin
      sqs_tb_log::error("data engine errors with command severity set CSTS.CFS");
    end
  endtask
endclass

// a controller-fatal parity event under traffic, then recovery by a controller reset
class sqs_test_fatal extends sqs_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    num_queues = (NUM_IOQ < 16) ? NUM_IOQ : 16;
    num_cqs = num_queues;
    $display("knobs: %s", cfg.describe());
  endfunction

  virtual task body();
    int source;
    int cycles;
    bit [31:0] status;
    bring_up();
    create_queues();
    traffic(rng.range(2000, 6000));
    source = rng.below(NUM_PAR);
    env.pulse_parity(source);
    cycles = 0;
    while ((vif.o_csts_cfs !== 1'b1 || vif.o_gfence !== 1'b1) && cycles < 50) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (cycles > 8) begin
      sqs_tb_log::error($sformatf("CSTS.CFS and the global fence %0d cycles after parity flag %0d", cycles,
                                  source));
    end
    env.wait_cycles(rng.range(100, 3000));
    env.fw.read_ok(sqs_fw::REG_STATUS, status);
    if (status[11:8] != CST_FATAL || status[1] != 1'b1 || vif.o_csts_rdy !== 1'b1) begin
      sqs_tb_log::error($sformatf("STATUS reads 0x%08h after a fatal event", status));
    end
    controller_reset("cc_en");
    enable();
    create_queues();
    traffic(4000);
    env.drain();
    expect_abort_count("fatal");
  endtask
endclass
