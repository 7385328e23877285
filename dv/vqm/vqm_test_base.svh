// common steps of the system tests
class vqm_test;
  string name;
  vqm_cfg cfg;
  vqm_env env;
  sqs_rng rng;
  int max_cycles;
  bit [31:0] severity;
  int pf_asqs;
  int pf_acqs;
  int vf_asqs;
  int vf_acqs;
  int vf_count;
  int next_base;
  int resets;
  bit ends_drained;

  function new(string name);
    this.name = name;
    max_cycles = 400000;
    severity = 32'h001f_02f5;
    pf_asqs = 31;
    pf_acqs = 31;
    vf_asqs = 15;
    vf_acqs = 15;
    vf_count = 4;
    ends_drained = 1'b1;
  endfunction

  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  virtual function void report();
    if (env != null) begin
      env.summary();
    end
  endfunction

  function void randomize_knobs();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs could not be randomized");
    end
    $display("knobs: %s", cfg.describe());
    $display("knobs: %s", cfg.describe_vqm());
  endfunction

  function int vf_limit();
    return (NUM_VF < 4) ? NUM_VF : 4;
  endfunction

  function longint unsigned admin_address(int fn, bit cq);
    return 64'h0000_0010_0000_0000 | (longint'(fn) << 24) | (cq ? 64'h10_0000 : 64'h0);
  endfunction

  // reset, both firmware sides and the PF controller with its admin queue; the PF
  // range is narrowed first, because it may change only while the PF is disabled
  task bring_up(int pf_count = NUM_PQ, bit with_reset = 1'b1);
    if (with_reset) begin
      env.apply_reset();
    end
    env.fw.init(severity);
    env.vfw.write_ok(VREG_INT_ENABLE, 32'h1);
    if (pf_count != NUM_PQ) begin
      bit err;
      env.vfw.set_range(0, 0, pf_count, err);
      if (err) begin
        sqs_tb_log::error($sformatf("PF range of %0d PQs refused", pf_count));
      end
    end
    next_base = pf_count;
    enable_pf();
  endtask

  task enable_pf();
    vqm_fn_host host = env.fn_hosts[0];
    int cycles = 0;
    host.set_admin(pf_asqs, pf_acqs, admin_address(0, 0), admin_address(0, 1));
    host.write_cc(32'h0000_0001);
    while (env.eif.o_csts_rdy !== 1'b1 && cycles < 5000) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (env.eif.o_csts_rdy !== 1'b1) begin
      sqs_tb_log::error("PF CSTS.RDY did not rise");
      return;
    end
    env.wait_cycles(4);
    host.add_queue(0, 0, pf_asqs, pf_acqs);
  endtask

  // I/O queues per function that fit in the PQs, at most want
  function int io_queues_for(int vfs, int want);
    int room = NUM_PQ / (vfs + 1) - 1;
    return (room < want) ? ((room < 0) ? 0 : room) : want;
  endfunction

  task setup_vf(int fn, int count, int weight = 1);
    env.vfw.setup_fn(fn, next_base, count, weight);
    next_base += count;
  endtask

  task wait_vf_state(int fn, bit rdy, int limit = 20000);
    int cycles = 0;
    while (env.vif.o_vf_csts_rdy[fn-1] !== rdy && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (env.vif.o_vf_csts_rdy[fn-1] !== rdy) begin
      sqs_tb_log::error($sformatf("VF %0d CSTS.RDY did not become %0b within %0d cycles", fn, rdy, limit));
    end
  endtask

  // a VF left FAILED by a controller reset needs CC.EN cleared before it can be enabled again
  task enable_vf(int fn);
    vqm_fn_host host = env.fn_hosts[fn];
    bit [31:0] status;
    bit err;
    env.vfw.read(fn_reg(fn, FN_STATUS), status, err);
    if (status[3:0] != FN_DISABLED) begin
      host.write_cc(32'h0);
      expect_state(fn, FN_DISABLED);
    end
    host.set_admin(vf_asqs, vf_acqs, admin_address(fn, 0), admin_address(fn, 1));
    host.write_cc(32'h0000_0001);
    wait_vf_state(fn, 1'b1);
    if (env.vif.o_vf_csts_rdy[fn-1] === 1'b1) begin
      host.add_queue(0, env.model.base[fn], vf_asqs, vf_acqs);
    end
  endtask

  task create_io(int fn, int vqid, int sq_size, int cq_size);
    int result;
    env.vfw.run(OP_CREATE_CQ, fn, vqid, 0, cq_size, result);
    if (result != RES_OK) begin
      sqs_tb_log::error($sformatf("CREATE_CQ of function %0d VQID %0d ended %0d", fn, vqid, result));
      return;
    end
    env.vfw.run(OP_CREATE_SQ, fn, vqid, vqid, sq_size, result);
    if (result != RES_OK) begin
      sqs_tb_log::error($sformatf("CREATE_SQ of function %0d VQID %0d ended %0d", fn, vqid, result));
      return;
    end
    env.fn_hosts[fn].add_queue(vqid, env.model.base[fn] + vqid, sq_size, cq_size);
  endtask

  // PF plus VFs 1 to vfs with I/O queues on each
  task standard_setup(int vfs, int io_queues, int sq_size = 31, int cq_size = 31, bit with_reset = 1'b1);
    bring_up(io_queues + 1, with_reset);
    for (int f = 1; f <= vfs; f++) begin
      setup_vf(f, io_queues + 1);
    end
    for (int f = 1; f <= vfs; f++) begin
      enable_vf(f);
    end
    for (int f = 0; f <= vfs; f++) begin
      for (int v = 1; v <= io_queues; v++) begin
        create_io(f, v, sq_size, cq_size);
      end
    end
  endtask

  task start_traffic(int first_fn = 0, int last_fn = NUM_VF);
    for (int f = first_fn; f <= last_fn; f++) begin
      if (env.fn_hosts[f].qp.num() > 0) begin
        env.fn_hosts[f].traffic_on = 1'b1;
      end
    end
  endtask

  task stop_traffic(int fn);
    env.fn_hosts[fn].traffic_on = 1'b0;
  endtask

  // four-phase FLR of a VF, the request changing between clock edges
  task vf_flr(int fn, int limit = 50000, bit hold_ack = 0);
    int cycles = 0;
    stop_traffic(fn);
    @(posedge env.vif.i_clk);
    #(0.3 + 0.0001 * rng.range(0, 6000));
    env.vif.i_vf_flr_req[fn-1] = 1'b1;
    while (env.vif.o_vf_flr_ack[fn-1] !== 1'b1 && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (env.vif.o_vf_flr_ack[fn-1] !== 1'b1) begin
      sqs_tb_log::error($sformatf("VF %0d FLR acknowledge did not rise within %0d cycles", fn, limit));
    end
    env.fn_hosts[fn].forget();
    env.fn_hosts[fn].cc = 0;
    if (hold_ack) begin
      return;
    end
    flr_release(fn);
  endtask

  task flr_release(int fn);
    int cycles = 0;
    env.wait_cycles(rng.range(1, 20));
    #(0.3 + 0.0001 * rng.range(0, 6000));
    env.vif.i_vf_flr_req[fn-1] = 1'b0;
    while (env.vif.o_vf_flr_ack[fn-1] !== 1'b0 && cycles < 1000) begin
      env.wait_cycles(1);
      cycles++;
    end
    if (env.vif.o_vf_flr_ack[fn-1] !== 1'b0) begin
      sqs_tb_log::error($sformatf("VF %0d FLR acknowledge did not fall", fn));
    end
    resets++;
  endtask

  task expect_state(int fn, fn_state_e want, int limit = 20000);
    int cycles = 0;
    bit [31:0] value;
    bit err;
    forever begin
      env.vfw.read(fn_reg(fn, FN_STATUS), value, err);
      if (value[3:0] == want || cycles > limit) begin
        break;
      end
      env.wait_cycles(16);
      cycles += 16;
    end
    if (value[3:0] != want) begin
      sqs_tb_log::error($sformatf("function %0d in state %0d, expected %s", fn, value[3:0], want.name()));
    end
  endtask

  // counts back to zero once a function reset has ended
  task expect_idle_counts(int fn);
    int value;
    env.wait_cycles(8);
    env.vfw.read_value(fn_reg(fn, FN_INFLIGHT), value);
    if (value != 0) begin
      sqs_tb_log::error($sformatf("function %0d has %0d commands counted in flight after its reset", fn, value));
    end
  endtask

  // every counter read, which the model checks, and cleared
  task read_counters();
    int value;
    for (int k = 0; k < NUM_COUNT; k++) begin
      env.vfw.read_value(VREG_DB_DROP + 12'(4 * k), value);
      env.vfw.write_ok(VREG_DB_DROP + 12'(4 * k), 32'h0);
    end
  endtask

  task disable_vf(int fn);
    env.fn_hosts[fn].traffic_on = 1'b0;
    env.fn_hosts[fn].write_cc(32'h0);
    env.fn_hosts[fn].forget();
    expect_state(fn, FN_DISABLED);
    resets++;
  endtask

  // the next write of the engine for one function's CQ gets SLVERR
  task fail_next(int fn, int engine, int io);
    for (int f = 0; f < NUM_FN; f++) begin
      env.fn_hosts[f].traffic_on = (f == fn);
    end
    env.wait_cycles(400);
    env.hosts[engine].forced_resp = 2'b10;
    env.hosts[engine].forced_id = env.model.base[fn] + ((io > 0) ? 1 : 0);
    env.hosts[engine].forced_count = 1;
    for (int cycles = 0; cycles < 4000 && env.hosts[engine].forced_count > 0; cycles++) begin
      env.wait_cycles(1);
    end
    for (int cycles = 0; cycles < 20000; cycles++) begin
      if (env.eif.i_tap_bvalid[engine] && env.eif.i_tap_bready[engine] && env.eif.i_tap_bresp[engine] == 2'b10) begin
        break;
      end
      env.wait_cycles(1);
    end
    $display("SLVERR on engine %0d for ID %0d (function %0d) at cycle %0d", engine, env.eif.i_tap_bid[engine],
             env.model.owner(env.eif.i_tap_bid[engine]), env.model.cycle);
    env.hosts[engine].forced_id = -1;
    env.fn_hosts[fn].traffic_on = 1'b0;
    if (fn > 0) begin
      env.fn_hosts[fn].forget();
    end
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].completions_window = 0;
      if (f != fn && env.fn_hosts[f].qp.num() > 0) begin
        env.fn_hosts[f].traffic_on = 1'b1;
      end
    end
  endtask

  task drain();
    env.drain();
    env.wait_cycles(50);
    read_counters();
  endtask
endclass
