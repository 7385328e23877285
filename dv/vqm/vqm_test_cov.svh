// function-reset cases that the other system tests leave out
class vqm_test_cov extends vqm_test;
  string kind;

  function new(string name, string kind);
    super.new(name);
    this.kind = kind;
  endfunction

  // contexts are taken slowly, so that VFs enabled together wait for the output
  virtual function void configure();
    if (kind == "enable_together") begin
      cfg.actx_ready_pct = 25;
    end
  endfunction

  virtual task body();
    case (kind)
      "enable_fail": enable_fail();
      "enable_together": enable_together();
      "clear_disable": clear_disable();
      "cq_refused": cq_refused();
      default: sqs_tb_log::error({"no such case: ", kind});
    endcase
  endtask

  task wait_model_state(int fn, fn_state_e want, int limit = 20000);
    for (int cycles = 0; cycles < limit && env.model.state[fn] != want; cycles++) begin
      env.wait_cycles(1);
    end
    if (env.model.state[fn] != want) begin
      sqs_tb_log::error($sformatf("VF %0d did not reach %s", fn, want.name()));
    end
  endtask

  task expect_levels(int fn, bit rdy, bit cfs);
    if (env.vif.o_vf_csts_rdy[fn-1] !== rdy || env.vif.o_vf_csts_cfs[fn-1] !== cfs) begin
      sqs_tb_log::error($sformatf("VF %0d CSTS.RDY %b CFS %b, expected %b %b", fn, env.vif.o_vf_csts_rdy[fn-1],
                                  env.vif.o_vf_csts_cfs[fn-1], rdy, cfs));
    end
  endtask

  task run_eru(fw_op_e op, int sqid, int cqid, fw_result_e expected);
    int result;
    env.fw.run(op, sqid, cqid, 0, 0, result);
    if (result != int'(expected)) begin
      sqs_tb_log::error($sformatf("%s of SQ %0d CQ %0d at sqs_eru ended %0d, expected %s", op.name(), sqid, cqid,
                                  result, expected.name()));
    end
  endtask

  // The firmware of sqs_eru makes the CQ of VF 1's admin queue itself, so the
  // enable's CREATE_CQ ends INVALID and the VF fails. With the CQ deleted
  // again, the next enable runs.
  task enable_fail();
    int vfs = (NUM_VF < 2) ? NUM_VF : 2;
    int io = io_queues_for(vfs, 1);
    int fatal;
    bring_up(io + 1);
    for (int f = 1; f <= vfs; f++) begin
      setup_vf(f, io + 1);
    end
    if (vfs > 1) begin
      enable_vf(2);
      for (int v = 1; v <= io; v++) begin
        create_io(2, v, 31, 31);
      end
    end
    for (int v = 1; v <= io; v++) begin
      create_io(0, v, 31, 31);
    end
    start_traffic();
    env.wait_cycles(1000);

    run_eru(OP_CREATE_CQ, 0, env.model.base[1], RES_OK);
    env.fn_hosts[1].set_admin(vf_asqs, vf_acqs, admin_address(1, 0), admin_address(1, 1));
    env.fn_hosts[1].write_cc(32'h0000_0001);
    expect_state(1, FN_FAILED);
    env.wait_cycles(40);
    expect_levels(1, 1'b0, 1'b1);
    env.vfw.read_value(VREG_FN_FATAL, fatal);
    if (fatal != 0) begin
      sqs_tb_log::error($sformatf("FN_FATAL is %0d after a failed enable", fatal));
    end

    run_eru(OP_DELETE_CQ, 0, env.model.base[1], RES_OK);
    enable_vf(1);
    for (int v = 1; v <= io; v++) begin
      create_io(1, v, 31, 31);
    end
    start_traffic();
    env.wait_cycles(2000);
    drain();
  endtask

  // VFs enabled in consecutive host writes, so that their creates and admin
  // contexts meet, then reset together
  task enable_together();
    int vfs = vf_limit();
    int io = io_queues_for(vfs, 2);
    bring_up(io + 1);
    for (int f = 1; f <= vfs; f++) begin
      setup_vf(f, io + 1);
      env.fn_hosts[f].set_admin(vf_asqs, vf_acqs, admin_address(f, 0), admin_address(f, 1));
    end
    for (int v = 1; v <= io; v++) begin
      create_io(0, v, 31, 31);
    end
    for (int round = 0; round < 3; round++) begin
      for (int f = 1; f <= vfs; f++) begin
        void'(env.hw.post(f, 32'h14, 32'h0000_0001));
        env.fn_hosts[f].cc = 32'h0000_0001;
      end
      for (int f = 1; f <= vfs; f++) begin
        wait_vf_state(f, 1'b1);
        env.fn_hosts[f].add_queue(0, env.model.base[f], vf_asqs, vf_acqs);
      end
      for (int f = 1; f <= vfs; f++) begin
        for (int v = 1; v <= io; v++) begin
          create_io(f, v, 31, 31);
        end
      end
      start_traffic();
      env.wait_cycles(1500 + rng.below(1000));

      for (int f = 1; f <= vfs; f++) begin
        stop_traffic(f);
        void'(env.hw.post(f, 32'h14, (round == 1) ? 32'h0000_8001 : 32'h0));
        env.fn_hosts[f].forget();
      end
      for (int f = 1; f <= vfs; f++) begin
        if (round == 1) begin
          expect_state(f, FN_SHN_DONE);
          env.fn_hosts[f].write_cc(32'h0);
        end
        expect_state(f, FN_DISABLED);
        expect_idle_counts(f);
        env.fn_hosts[f].cc = 32'h0;
        resets++;
      end
    end
    drain();
  endtask

  // CC.EN of VF 1 falls with its completions held, and the controller reset
  // that follows ends its teardown at the queue clear: VF 1 ends in DISABLED
  // and VF 2, whose CC.EN is 1, in FAILED
  task clear_disable();
    int vfs = (NUM_VF < 2) ? NUM_VF : 2;
    int io = io_queues_for(vfs, 1);
    bit cleared = 0;
    bit resetting = 0;
    standard_setup(vfs, io);
    for (int v = 0; v <= io; v++) begin
      env.cp.hold_cpl_sq[env.model.base[1] + v] = 1'b1;
    end
    start_traffic();
    for (int cycles = 0; cycles < 5000 && env.model.inflight[1] < 8; cycles += 10) begin
      env.wait_cycles(10);
    end
    stop_traffic(1);
    env.fn_hosts[1].write_cc(32'h0);
    wait_model_state(1, FN_RESETTING);
    env.fn_hosts[0].write_cc(32'h0);
    for (int cycles = 0; cycles < 20000 && !cleared; cycles++) begin
      resetting = env.model.state[1] == FN_RESETTING;
      env.wait_cycles(1);
      cleared = env.vif.i_q_clear === 1'b1;
    end
    if (!cleared) begin
      sqs_tb_log::error("no queue clear after CC.EN of the PF fell");
    end else if (!resetting) begin
      sqs_tb_log::error("the teardown of VF 1 ended before the queue clear, the case was not reached");
    end
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].traffic_on = 1'b0;
      env.fn_hosts[f].forget();
    end
    for (int v = 0; v <= io; v++) begin
      env.cp.release_sq(env.model.base[1] + v);
    end
    expect_state(1, FN_DISABLED);
    env.wait_cycles(40);
    expect_levels(1, 1'b0, 1'b0);
    if (vfs > 1) begin
      expect_state(2, FN_FAILED);
      expect_levels(2, 1'b0, 1'b1);
    end

    env.wait_cycles(3000);
    standard_setup(vfs, io, 31, 31, 1'b0);
    start_traffic();
    env.wait_cycles(2000);
    drain();
  endtask

  // The firmware of sqs_eru binds an SQ of its own, in a PQ that no function
  // owns, to an I/O CQ of VF 1. The teardown of VF 1 then sends DELETE_CQ
  // again after each REFUSED, until that SQ is deleted.
  task cq_refused();
    int io = io_queues_for(1, 1);
    int cq;
    int spare;
    int sent = 0;
    standard_setup(1, io);
    cq = env.model.base[1] + 1;
    spare = next_base;
    if (io < 1 || spare >= NUM_PQ) begin
      sqs_tb_log::error("the test needs an I/O queue of VF 1 and a PQ outside every range");
      return;
    end
    run_eru(OP_CREATE_SQ, spare, cq, RES_OK);
    start_traffic();
    env.wait_cycles(1500);

    stop_traffic(1);
    env.fn_hosts[1].write_cc(32'h0);
    env.fn_hosts[1].forget();
    for (int cycles = 0; cycles < 20000 && sent < 3; cycles++) begin
      env.wait_cycles(1);
      if (env.vif.o_hcmd_valid === 1'b1 && env.vif.i_hcmd_ready === 1'b1 && env.vif.o_hcmd_op == OP_DELETE_CQ
          && int'(env.vif.o_hcmd_cqid) == cq) begin
        sent++;
      end
    end
    if (sent < 3) begin
      sqs_tb_log::error($sformatf("DELETE_CQ of CQ %0d sent %0d times while an SQ is bound to it", cq, sent));
    end
    if (env.model.state[1] != FN_RESETTING) begin
      sqs_tb_log::error($sformatf("VF 1 in %s while its CQ %0d is still bound", env.model.state[1].name(), cq));
    end

    run_eru(OP_DELETE_SQ, spare, 0, RES_OK);
    expect_state(1, FN_DISABLED);
    expect_idle_counts(1);
    resets++;
    enable_vf(1);
    for (int v = 1; v <= io; v++) begin
      create_io(1, v, 31, 31);
    end
    start_traffic();
    env.wait_cycles(2000);
    drain();
  endtask
endclass
