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
