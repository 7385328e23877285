// controller reset by CC.EN, NSSR or FLR while commands, bursts and firmware commands
// are in flight. firmware commands taken or pending at the reset end FLUSHED, so each
// of them may end either way.
class sqs_test_ctrl_reset extends sqs_test;
  string kind;
  int rounds;
  int running;

  function new(string name, string kind);
    super.new(name);
    this.kind = kind;
    rounds = 3;
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    cfg.aer = 1'b1;
    num_queues = (NUM_IOQ < 16) ? NUM_IOQ : 16;
    num_cqs = num_queues;
    $display("knobs: %s", cfg.describe());
  endfunction

  task background_command();
    int result;
    int choice = rng.below(3);
    sqs_cmd cmd = env.ledger.pick(rng);
    if (choice == 0 && num_queues > 0) begin
      int q = rng.range(1, num_queues);
      env.fw.run(OP_DELETE_SQ, q, 0, 0, 0, result);
      if (!(result inside {RES_OK, RES_FLUSHED, RES_REFUSED})) begin
        sqs_tb_log::error($sformatf("DELETE_SQ %0d around a controller reset ended %0d", q, result));
      end
    end else if (choice == 1 && cmd != null) begin
      env.fw.run(OP_ABORT, cmd.sqid, 0, 0, cmd.cid, result);
      if (!(result inside {RES_OK, RES_NOT_FOUND, RES_FLUSHED})) begin
        sqs_tb_log::error($sformatf("ABORT around a controller reset ended %0d", result));
      end
    end else begin
      int de = rng.below(NUM_DE);
      env.fw.run(OP_RESET_ENGINE, 0, 0, de, 0, result);
      if (!(result inside {RES_OK, RES_FLUSHED})) begin
        sqs_tb_log::error($sformatf("RESET_ENGINE %0d around a controller reset ended %0d", de, result));
      end
    end
    running--;
  endtask

  virtual task body();
    bring_up();
    for (int round = 0; round < rounds; round++) begin
      int resets = env.perf.reset_latency.size();
      create_queues();
      traffic(rng.range(2000, 8000));
      if (env.ledger.count() == 0) begin
        sqs_tb_log::error("no command in flight when the reset starts");
      end
      if (rng.percent(60)) begin
        repeat (rng.range(1, 3)) begin
          running++;
          fork
            background_command();
          join_none
          env.wait_cycles(rng.range(0, 40));
        end
      end
      // CC.EN set again at once is acted on when the reset sequence ends
      if (kind == "cc_en" && rng.percent(30)) begin
        env.pcie.disable_ctrl();
        ctrl_resets++;
        enable();
        if (env.perf.reset_latency.size() != resets + 1) begin
          sqs_tb_log::error("CSTS.RDY did not fall between CC.EN cleared and set again");
        end
      end else begin
        controller_reset(kind);
        if (env.ledger.count() != 0) begin
          sqs_tb_log::error($sformatf("%0d commands still in flight after CSTS.RDY fell", env.ledger.count()));
        end
        env.axi_check.check_idle("controller reset");
        env.wait_cycles(rng.range(1, 50));
        enable();
      end
      while (running > 0) begin
        env.wait_cycles(10);
      end
      foreach (queue_live[q]) begin
        queue_live[q] = 1'b0;
      end
    end
    create_queues();
    traffic(5000);
    env.drain();
    expect_abort_count(kind);
  endtask
endclass

// normal or abrupt shutdown under traffic, then a controller reset. an open AER keeps
// the table from emptying, so a normal shutdown with one runs into SHN_TIMEOUT.
class sqs_test_shutdown extends sqs_test;
  bit abrupt;
  int shn_timeout;

  function new(string name, bit abrupt);
    super.new(name);
    this.abrupt = abrupt;
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    num_queues = (NUM_IOQ < 16) ? NUM_IOQ : 16;
    num_cqs = num_queues;
    shn_timeout = cfg.aer ? rng.range(500, 4000) : 32'h0001_0000;
    $display("knobs: %s", cfg.describe());
  endfunction

  task wait_shst(int limit);
    int cycles = 0;
    while (vif.o_csts_shst !== SHST_COMPLETE && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
      if (cycles == 1 && vif.o_csts_shst !== SHST_PROCESSING && vif.o_csts_shst !== SHST_COMPLETE) begin
        sqs_tb_log::error($sformatf("CSTS.SHST is %0d after the shutdown request", vif.o_csts_shst));
      end
    end
    if (vif.o_csts_shst !== SHST_COMPLETE) begin
      sqs_tb_log::error($sformatf("shutdown not complete after %0d cycles", limit));
    end
    $display("measure: %s shutdown complete %0d cycles after the request", abrupt ? "abrupt" : "normal",
             cycles);
  endtask

  virtual task body();
    bring_up();
    env.fw.set_timeouts(shn_timeout, 32'h0000_4000, 0, 0);
    create_queues();
    traffic(rng.range(3000, 8000));
    env.pcie.shutdown(abrupt);
    wait_shst(100000);
    if (vif.o_csts_rdy !== 1'b1 || vif.o_csts_cfs !== 1'b0) begin
      sqs_tb_log::error("shutdown changed CSTS.RDY or CSTS.CFS");
    end
    if (!abrupt && !cfg.aer) begin
      if (env.ledger.count() != 0) begin
        sqs_tb_log::error($sformatf("normal shutdown complete with %0d commands in flight", env.ledger.count()));
      end
      env.axi_check.check_idle("normal shutdown", 1'b0);
    end
    env.wait_cycles(rng.range(10, 200));
    if (vif.o_csts_shst !== SHST_COMPLETE) begin
      sqs_tb_log::error("CSTS.SHST left complete without a controller reset");
    end
    controller_reset("cc_en");
    enable();
    create_queues();
    traffic(5000);
    env.drain();
    expect_abort_count("shutdown");
  endtask
endclass

// a read engine's host port stalls during a controller reset. the quiesce times out,
// which is controller-fatal, and the stage is reset once its bursts have ended.
class sqs_test_qsc_timeout extends sqs_test;
  int qsc_timeout;
  int stall;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    cfg.read_weight = 10;
    cfg.write_weight = 2;
    cfg.eng_bursts = 16;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
    qsc_timeout = rng.range(100, 600);
    stall = qsc_timeout + cfg.rd_latency + rng.range(500, 2000);
    $display("knobs: %s, QSC_TIMEOUT %0d, stall %0d", cfg.describe(), qsc_timeout, stall);
  endfunction

  virtual task body();
    int engine = ENG_RD0;
    int resets;
    int cycles;
    bit cfs_seen;
    bit found;
    int written;
    bit [63:0] entries[$];

    bring_up();
    env.fw.set_timeouts(32'h0001_0000, qsc_timeout, 0, 0);
    create_queues();
    traffic(rng.range(2000, 5000));
    for (int e = ENG_RD0; e < ENG_WR0; e++) begin
      if (env.axi_check.reads[e].size() > env.axi_check.reads[engine].size()) begin
        engine = e;
      end
    end
    if (env.axi_check.reads[engine].size() == 0) begin
      sqs_tb_log::error("no read burst open to stall");
    end
    env.hosts[engine].stall(stall);
    resets = env.perf.reset_latency.size();
    env.pcie.disable_ctrl();
    cycles = 0;
    cfs_seen = 1'b0;
    while (vif.o_csts_rdy === 1'b1 && cycles < stall + 20000) begin
      cfs_seen |= vif.o_csts_cfs === 1'b1;
      env.wait_cycles(1);
      cycles++;
    end
    ctrl_resets++;
    if (vif.o_csts_rdy !== 1'b0) begin
      sqs_tb_log::error("CSTS.RDY did not fall after the stall ended");
    end
    if (!cfs_seen) begin
      sqs_tb_log::error($sformatf("no controller-fatal event while engine %0d was stalled", engine));
    end
    if (cycles < stall - 20) begin
      sqs_tb_log::error($sformatf("CSTS.RDY fell %0d cycles after the reset started, before the stall of %0d ended",
                                  cycles, stall));
    end
    if (vif.o_csts_cfs !== 1'b0) begin
      sqs_tb_log::error("CSTS.CFS still set after the controller reset");
    end

    env.fw.read_log(entries, written);
    // the other read engines share the link and may time out first
    found = 1'b0;
    foreach (entries[i]) begin
      if (entries[i][35:32] == EV_QSC_TIMEOUT && entries[i][42:38] >= ENG_RD0 && entries[i][42:38] < ENG_WR0) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      sqs_tb_log::error("no QSC_TIMEOUT entry for a read engine in the log");
    end

    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    enable();
    create_queues();
    traffic(3000);
    env.drain();
  endtask
endclass
