// common steps of the top-level tests
class sqs_test;
  string name;
  virtual sqs_eru_if vif;
  sqs_tb_cfg cfg;
  sqs_env env;
  sqs_rng rng;

  int max_cycles;
  int num_queues;
  int num_cqs;
  bit [31:0] severity;
  bit [31:0] aqa;
  bit [63:0] asq;
  bit [63:0] acq;
  int ctrl_resets;
  bit queue_live[NUM_Q];

  function new(string name);
    this.name = name;
    max_cycles = 400000;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
    severity = 32'h001f_02f5;
    aqa = 32'h003f_003f;
    asq = 64'h0000_0001_1000_0000;
    acq = 64'h0000_0001_2000_0000;
  endfunction

  // knobs are set here, before the environment is built
  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  function int cq_of(int sqid);
    return 1 + (sqid - 1) % num_cqs;
  endfunction

  task bring_up(bit with_reset = 1'b1);
    if (with_reset) begin
      env.apply_reset();
    end
    env.fw.init(severity);
    enable();
  endtask

  task enable();
    int enables = env.fetch.enables[0];
    int cycles = 0;
    env.pcie.enable(aqa, asq, acq);
    env.pcie.wait_rdy(1'b1, 2000);
    while (env.fetch.enables[0] == enables && cycles < 2000) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (env.fetch.enables[0] == enables) begin
      sqs_tb_log::error("no queue-control ENABLE for the admin queue");
    end
    if (vif.o_adm_sq_base !== asq || vif.o_adm_cq_base !== acq || vif.o_adm_sq_size !== aqa[11:0]
        || vif.o_adm_cq_size !== aqa[27:16]) begin
      sqs_tb_log::error("admin queue outputs differ from AQA, ASQ and ACQ");
    end
    if (env.fetch.epoch[0] != ctrl_resets % 16) begin
      sqs_tb_log::error($sformatf("admin queue enabled with epoch %0d after %0d controller resets",
                                  env.fetch.epoch[0], ctrl_resets));
    end
  endtask

  task create_queues();
    for (int q = 1; q <= num_cqs; q++) begin
      env.fw.expect_result(OP_CREATE_CQ, 0, q, 0, 0, RES_OK);
    end
    for (int q = 1; q <= num_queues; q++) begin
      env.fw.create_queue(q, cq_of(q), 1'b0);
      queue_live[q] = 1'b1;
    end
  endtask

  task traffic(int cycles);
    env.fetch.generate_on = 1'b1;
    env.msix.generate_on = 1'b1;
    env.wait_cycles(cycles);
  endtask

  // CC.EN, NSSR and FLR take the same path
  task controller_reset(string kind);
    case (kind)
      "nssr": env.pcie.subsystem_reset();
      "flr": env.pcie.flr();
      default: env.pcie.disable_ctrl();
    endcase
    env.pcie.wait_rdy(1'b0, 50000);
    // the environment clears its ledger at this edge too, in either order
    env.wait_cycles(1);
    ctrl_resets++;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    if (kind == "nssr") begin
      if (vif.o_csts_nssro !== 1'b1) begin
        sqs_tb_log::error("CSTS.NSSRO not set after an NSSR reset");
      end
      env.pcie.clear_nssro();
      env.wait_cycles(2);
      if (vif.o_csts_nssro !== 1'b0) begin
        sqs_tb_log::error("CSTS.NSSRO still set after a write of 1 to CSTS bit 4");
      end
    end else if (vif.o_csts_nssro !== 1'b0) begin
      sqs_tb_log::error($sformatf("CSTS.NSSRO set after a %s reset", kind));
    end
    if (vif.o_csts_cfs !== 1'b0 || vif.o_csts_shst !== 2'b00) begin
      sqs_tb_log::error("CSTS.CFS or SHST not cleared by the controller reset");
    end
  endtask

  task expect_drop_counts(int expected[NUM_DROP], string where);
    int counts[NUM_DROP];
    env.fw.read_drop_counts(counts);
    foreach (counts[k]) begin
      if (counts[k] != expected[k]) begin
        sqs_tb_log::error($sformatf("%s: DROP_CNT%0d is %0d, expected %0d", where, k, counts[k], expected[k]));
      end
    end
  endtask

  task expect_abort_count(string where);
    int count;
    env.fw.read_counter(sqs_fw::REG_ABORT_CNT, count);
    if (count != env.ledger.abort_completions) begin
      sqs_tb_log::error($sformatf("%s: ABORT_CNT is %0d, %0d abort completions were seen", where, count,
                                  env.ledger.abort_completions));
    end
  endtask

  function void report();
    env.summary();
    foreach (env.perf.reset_latency[i]) begin
      $display("measure: controller reset, CSTS.RDY fell %0d cycles after the request",
               env.perf.reset_latency[i]);
    end
    foreach (env.perf.deletes[i]) begin
      $display("measure: delete of SQ %0d done %0d cycles after its last burst or fence acknowledge",
               env.perf.deletes[i].sqid, env.perf.deletes[i].latency);
    end
  endfunction
endclass
