// VF enable, disable, normal and abrupt shutdown, FLR, offline and fatal, under traffic
class vqm_test_vf_states extends vqm_test;
  int io;

  function new(string name);
    super.new(name);
  endfunction

  task reenable(int fn);
    enable_vf(fn);
    for (int v = 1; v <= io; v++) begin
      create_io(fn, v, 31, 31);
    end
    env.fn_hosts[fn].traffic_on = 1'b1;
    env.wait_cycles(800 + rng.below(800));
  endtask

  task after_reset(int fn, fn_state_e want);
    env.fn_hosts[fn].forget();
    expect_state(fn, want);
    expect_idle_counts(fn);
    resets++;
  endtask

  virtual task body();
    int vfs = (NUM_VF < 2) ? NUM_VF : 2;
    int fn = 1;
    bit [31:0] data;
    bit err;
    io = io_queues_for(vfs, 2);
    standard_setup(vfs, io);
    start_traffic();
    env.wait_cycles(1500);

    // CC.EN falling
    env.fn_hosts[fn].write_cc(32'h0);
    after_reset(fn, FN_DISABLED);
    reenable(fn);

    // normal shutdown, then CC.EN falling from SHN_DONE
    stop_traffic(fn);
    env.fn_hosts[fn].write_cc(32'h0000_4001);
    wait_shst(fn, 2'b10);
    after_reset(fn, FN_SHN_DONE);
    env.fn_hosts[fn].write_cc(32'h0);
    expect_state(fn, FN_DISABLED);
    reenable(fn);

    // abrupt shutdown under traffic
    env.fn_hosts[fn].write_cc(32'h0000_8001);
    wait_shst(fn, 2'b10);
    after_reset(fn, FN_SHN_DONE);
    env.fn_hosts[fn].write_cc(32'h0);
    expect_state(fn, FN_DISABLED);
    reenable(fn);

    // FLR under traffic
    vf_flr(fn);
    expect_state(fn, FN_DISABLED);
    expect_idle_counts(fn);
    reenable(fn);

    // taken offline under traffic
    stop_traffic(fn);
    env.vfw.write_ok(fn_reg(fn, FN_ONLINE), 32'h0);
    after_reset(fn, FN_FAILED);
    if (env.vif.o_vf_csts_cfs[fn-1] !== 1'b1) begin
      sqs_tb_log::error("CSTS.CFS not set after the VF was taken offline");
    end
    env.fn_hosts[fn].write_cc(32'h0);
    expect_state(fn, FN_DISABLED);

    // an enable while offline fails
    env.fn_hosts[fn].write_cc(32'h1);
    expect_state(fn, FN_FAILED);
    env.fn_hosts[fn].write_cc(32'h0);
    expect_state(fn, FN_DISABLED);
    env.vfw.write_ok(fn_reg(fn, FN_ONLINE), 32'h1);
    reenable(fn);

    // a contained write error makes the VF fatal
    fail_next(fn, ENG_CQP, io);
    expect_state(fn, FN_FAILED);
    if (env.vif.o_vf_csts_cfs[fn-1] !== 1'b1) begin
      sqs_tb_log::error("CSTS.CFS not set after a fatal event of the VF");
    end
    begin
      int fatal;
      env.vfw.read_value(VREG_FN_FATAL, fatal);
      if (fatal != 1) begin
        sqs_tb_log::error($sformatf("FN_FATAL is %0d after one fatal VF", fatal));
      end
      env.vfw.write_ok(VREG_FN_FATAL, 32'h0);
    end
    expect_idle_counts(fn);
    env.fn_hosts[fn].write_cc(32'h0);
    expect_state(fn, FN_DISABLED);
    reenable(fn);

    // the range, minimum and cap of a running VF are refused
    env.vfw.write(fn_reg(fn, FN_CAP), 32'd16, err);
    if (!err) begin
      sqs_tb_log::error("cap of a running VF taken");
    end
    env.vfw.read(fn_reg(fn, FN_STATUS), data, err);
    drain();
  endtask

  task wait_shst(int fn, bit [1:0] shst, int limit = 40000);
    int cycles = 0;
    while (env.vif.o_vf_csts_shst[fn-1] !== shst && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (env.vif.o_vf_csts_shst[fn-1] !== shst) begin
      sqs_tb_log::error($sformatf("VF %0d CSTS.SHST did not become %b", fn, shst));
    end
  endtask
endclass

// a fatal VF whose teardown is ended by the queue clear of a controller reset
class vqm_test_fn_fatal_ctrl_reset extends vqm_test;
  function new(string name);
    super.new(name);
  endfunction

  task wait_resetting(int fn, int limit = 20000);
    for (int cycles = 0; cycles < limit && env.model.state[fn] != FN_RESETTING; cycles++) begin
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    int vfs = (NUM_VF < 2) ? NUM_VF : 2;
    int io = io_queues_for(vfs, 1);
    int fatal;
    bit [31:0] status;
    bit err;
    standard_setup(vfs, io);
    start_traffic();
    env.wait_cycles(1500);

    // the PF's CC.EN falls as soon as the fatal teardown of VF 1 has started
    fork
      fail_next(1, ENG_CQP, io);
      begin
        wait_resetting(1);
        env.fn_hosts[0].write_cc(32'h0);
      end
    join
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].traffic_on = 1'b0;
      env.fn_hosts[f].forget();
    end
    expect_state(1, FN_FAILED);
    if (env.model.fatal_cleared[1] == 0) begin
      sqs_tb_log::error("the fatal teardown of VF 1 ended before the queue clear, the case was not reached");
    end
    if (env.model.cnt_lo[CNT_FN_FATAL] != 1) begin
      sqs_tb_log::error($sformatf("model counts %0d fatal VFs, expected 1", env.model.cnt_lo[CNT_FN_FATAL]));
    end

    // the model checks the counter and the interrupt bit
    env.vfw.read_value(VREG_FN_FATAL, fatal);
    env.vfw.read(VREG_INT_STATUS, status, err);
    $display("FN_FATAL %0d, INT_STATUS 0x%0h after the controller reset", fatal, status);
    env.vfw.write_ok(VREG_FN_FATAL, 32'h0);
    env.vfw.write_ok(VREG_INT_STATUS, 32'h8);
    env.vfw.read(VREG_INT_STATUS, status, err);

    // recovery with the PF and both VFs
    env.wait_cycles(3000);
    standard_setup(vfs, io, 31, 31, 1'b0);
    start_traffic();
    env.wait_cycles(2000);
    drain();
  endtask
endclass

// FN_MIN raised while the other functions hold every slot
class vqm_test_fn_min_write extends vqm_test;
  function new(string name);
    super.new(name);
  endfunction

  // no-data commands that hold their tag keep the table full
  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 600;
    cfg.submit_pct = 100;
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
    int io = io_queues_for(2, 16);
    int quiet_fn = (NUM_VF < 2) ? 0 : 2;
    int reached = 0;
    if (quiet_fn == 0) begin
      sqs_tb_log::error("the test needs two VFs");
      return;
    end
    bring_up(io + 1);
    setup_vf(1, io + 1);
    setup_vf(quiet_fn, 1);
    env.vfw.write_ok(fn_reg(quiet_fn, FN_ONLINE), 32'h0);
    enable_vf(1);
    for (int f = 0; f <= 1; f++) begin
      for (int v = 1; v <= io; v++) begin
        create_io(f, v, 63, 255);
      end
    end
    start_traffic(0, 1);
    env.wait_cycles(4000);

    // each write takes slots from the pool while grants wait for every returned one
    for (int round = 0; round < 12; round++) begin
      int minimum = 64 + rng.below(sqs_pkg::NUM_TAGS / 2);
      if (held() > sqs_pkg::NUM_TAGS - minimum) begin
        reached++;
      end
      env.vfw.write_ok(fn_reg(quiet_fn, FN_MIN), 32'(minimum));
      env.wait_cycles(200 + rng.below(1500));
      env.vfw.write_ok(fn_reg(quiet_fn, FN_MIN), 32'h0);
      env.wait_cycles(300 + rng.below(1500));
    end
    $display("fn_min_write: %0d of 12 writes met more slots in use than the new pool", reached);
    if (reached == 0) begin
      sqs_tb_log::error("no FN_MIN write met a full pool");
    end
    drain();
  endtask
endclass
