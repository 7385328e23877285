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

// teardowns of four VFs taken offline together share a paced hardware command port in turn
class vqm_test_fn_teardown_paced extends vqm_test;
  localparam int VFS = 4;
  localparam int IO = 3;
  // A VF with a delete to send joins the turn of the function-reset engine within
  // JOIN cycles. The model takes a trigger up to 3 cycles before the design does.
  localparam int JOIN = 4;
  localparam int LAG = JOIN + 3;

  // queue pairs of each VF, its admin pair included
  int pairs[VFS+1] = '{default: IO + 1};
  // the other VFs are taken offline once VF 1 has no SQ left
  bit others_late = 0;
  bit sq_chosen[NUM_PQ];
  bit cq_chosen[NUM_PQ];

  function new(string name);
    super.new(name);
  endfunction

  // an SQ of the VF still exists, as the model sees it
  function bit has_sq(int fn);
    for (int q = env.model.base[fn]; q < env.model.base[fn] + env.model.count[fn]; q++) begin
      if (env.model.sq_live[q]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // the teardown of the VF has a delete to send that the engine has not chosen yet,
  // as the model sees it
  function bit has_delete(int fn);
    bit sq_any = 0;
    bit sq_left = 0;
    bit cq_left = 0;
    if (env.model.state[fn] != FN_RESETTING) begin
      return 0;
    end
    for (int q = env.model.base[fn]; q < env.model.base[fn] + env.model.count[fn]; q++) begin
      sq_any |= env.model.sq_live[q];
      sq_left |= env.model.sq_live[q] && !env.model.sq_dying[q] && !sq_chosen[q];
      cq_left |= env.model.cq_live[q] && !env.model.cq_dying[q] && !cq_chosen[q];
    end
    if (sq_any) begin
      return sq_left;
    end
    return cq_left && env.model.inflight[fn] == 0 && !env.model.range_busy(fn);
  endfunction

  // The engine takes the VFs with a delete in the order of their numbers, so a delete
  // chosen for VF b right after one for VF a passes over the VFs numbered between them,
  // or every other VF if b is a. None of those may wait with a delete. A VF waits once
  // it has had a delete of the kind it still has to send chosen, or once the model has
  // seen it with a delete to send for LAG cycles by the handoff of the delete for a,
  // because the engine chooses a command at the earliest in the cycle that it hands on
  // the one before.
  function void check_turns(int period, int fns[$], int ops[$], longint at[$], longint since[$][VFS+1]);
    int left_sq[VFS+1];
    int left_cq[VFS+1];
    bit sent_sq[VFS+1];
    bit sent_cq[VFS+1];
    int errors = 0;
    string text = "";
    for (int f = 1; f <= VFS; f++) begin
      left_sq[f] = pairs[f];
      left_cq[f] = pairs[f];
      sent_sq[f] = 0;
      sent_cq[f] = 0;
    end
    foreach (fns[i]) begin
      text = {text, $sformatf(" %0d%s", fns[i], (ops[i] == OP_DELETE_SQ) ? "s" : "c")};
    end
    $display("fn_teardown_paced: P = %0d, deletes by VF (s SQ, c CQ):%s", period, text);
    foreach (fns[i]) begin
      int b = fns[i];
      if (i > 0) begin
        int a = fns[i-1];
        for (int w = 1; w <= VFS; w++) begin
          bit passed = (w - a - 1 + VFS) % VFS < (b - a - 1 + VFS) % VFS;
          bit waiting = (sent_sq[w] && left_sq[w] > 0) || (sent_cq[w] && left_cq[w] > 0)
              || (since[i][w] >= 0 && since[i][w] + LAG <= at[i-1]);
          if ((passed || (a == b && w != b)) && waiting && errors++ < 8) begin
            sqs_tb_log::error($sformatf("P = %0d: delete %0d goes to VF %0d past VF %0d, which waits with a delete",
                                        period, i, b, w));
          end
        end
      end
      if (ops[i] == OP_DELETE_SQ) begin
        left_sq[b]--;
        sent_sq[b] = 1;
      end else begin
        left_cq[b]--;
        sent_cq[b] = 1;
      end
    end
    for (int f = 1; f <= VFS; f++) begin
      if (left_sq[f] != 0 || left_cq[f] != 0) begin
        sqs_tb_log::error($sformatf("P = %0d: VF %0d sent %0d DELETE_SQ and %0d DELETE_CQ, expected %0d each", period,
                                    f, pairs[f] - left_sq[f], pairs[f] - left_cq[f], pairs[f]));
      end
    end
  endfunction

  task wait_slot_empty();
    while (env.vif.hcmd_held === 1'b1 || env.vif.o_hcmd_valid === 1'b1) begin
      env.wait_cycles(1);
    end
  endtask

  task round(int period);
    int fns[$];
    int ops[$];
    longint at[$];
    longint since[$][VFS+1];
    longint ready_since[VFS+1] = '{default: -1};
    bit stop = 0;
    sq_chosen = '{default: 0};
    cq_chosen = '{default: 0};
    wait_slot_empty();
    env.vif.hcmd_gate <= 1'b0;
    env.vif.hcmd_paced <= 1'b1;
    env.wait_cycles(2);
    fork
      begin
        for (int f = 1; f <= VFS; f++) begin
          while (f == 2 && others_late && has_sq(1)) begin
            env.wait_cycles(1);
          end
          env.vfw.write_ok(fn_reg(f, FN_ONLINE), 32'h0);
          env.fn_hosts[f].forget();
        end
      end
      begin
        env.wait_cycles(50);
        for (int c = 0; !stop; c++) begin
          env.vif.hcmd_gate <= c % period == 0;
          @(posedge env.vif.i_clk);
        end
      end
      while (!stop) begin
        @(posedge env.vif.i_clk);
        for (int f = 1; f <= VFS; f++) begin
          if (!has_delete(f)) begin
            ready_since[f] = -1;
          end else if (ready_since[f] < 0) begin
            ready_since[f] = env.cycle;
          end
        end
        if (env.vif.ecmd_fire && env.vif.ecmd_op inside {OP_DELETE_SQ, OP_DELETE_CQ}) begin
          int f = env.vif.ecmd_fn;
          if (env.vif.ecmd_op == OP_DELETE_SQ) begin
            sq_chosen[env.vif.ecmd_pq] = 1;
          end else begin
            cq_chosen[env.vif.ecmd_pq] = 1;
          end
          if (f >= 1 && f <= VFS) begin
            string text = "";
            fns.push_back(f);
            ops.push_back(env.vif.ecmd_op);
            at.push_back(env.cycle);
            since.push_back(ready_since);
            for (int w = 1; w <= VFS; w++) begin
              text = {text, $sformatf(" %0d", ready_since[w])};
            end
            $display("fn_teardown_paced: cycle %0d delete %0d to VF %0d, VFs 1 to %0d with a delete since%s",
                     env.cycle, fns.size() - 1, f, VFS, text);
          end
        end
      end
      begin
        for (int f = 1; f <= VFS; f++) begin
          expect_state(f, FN_FAILED);
        end
        stop = 1;
      end
    join
    env.vif.hcmd_gate <= 1'b1;
    wait_slot_empty();
    env.vif.hcmd_paced <= 1'b0;
    check_turns(period, fns, ops, at, since);
  endtask

  task restart();
    for (int f = 1; f <= VFS; f++) begin
      env.vfw.write_ok(fn_reg(f, FN_ONLINE), 32'h1);
      enable_vf(f);
      for (int v = 1; v < pairs[f]; v++) begin
        create_io(f, v, 31, 31);
      end
    end
  endtask

  virtual task body();
    if (NUM_VF < VFS || NUM_PQ < (VFS + 1) * (IO + 1)) begin
      sqs_tb_log::error("the test needs four VFs with four PQs each");
      return;
    end
    standard_setup(VFS, IO);
    start_traffic();
    env.wait_cycles(1000);
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].traffic_on = 1'b0;
    end
    env.wait_cycles(3000);
    round(4);
    restart();
    round(5 + rng.below(4));
    drain();
  endtask
endclass

// VFs 2 to 4 with one I/O queue pair each reach their CQ deletes while VF 1 still
// deletes many CQs, and eight more VFs wait in a normal shutdown all the while
class vqm_test_fn_teardown_join extends vqm_test_fn_teardown_paced;
  localparam int LONG = 12;
  localparam int WAITERS = 8;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 2500;
    cfg.msix_pct = 0;
  endfunction

  // Commands in flight on VFs 5 to 12 complete late, so that their normal shutdowns
  // wait through the round. Their hosts ring no doorbell after the shutdown request,
  // because the cycle in which a shutdown wait ends is not specified.
  task hold_waiters();
    for (int f = VFS + 1; f <= VFS + WAITERS; f++) begin
      if (env.model.state[f] != FN_DISABLED) begin
        expect_state(f, FN_SHN_DONE);
        disable_vf(f);
      end
      enable_vf(f);
      create_io(f, 1, 31, 31);
    end
    start_traffic(VFS + 1, VFS + WAITERS);
    env.wait_cycles(1500);
    for (int f = VFS + 1; f <= VFS + WAITERS; f++) begin
      stop_traffic(f);
      env.fn_hosts[f].write_cc(32'h0000_4001);
      env.fn_hosts[f].forget();
    end
    env.wait_cycles(20);
    for (int f = VFS + 1; f <= VFS + WAITERS; f++) begin
      if (env.model.state[f] != FN_SHN_WAIT || env.model.inflight[f] == 0) begin
        sqs_tb_log::error($sformatf("VF %0d in %s with %0d commands in flight, expected a normal shutdown waiting",
                                    f, env.model.state[f].name(), env.model.inflight[f]));
      end
    end
  endtask

  virtual task body();
    pairs = '{default: 2};
    pairs[1] = LONG + 1;
    others_late = 1;
    if (NUM_VF < VFS + WAITERS || NUM_PQ < 1 + LONG + 1 + 2 * (VFS + WAITERS - 1)) begin
      sqs_tb_log::error($sformatf("the test needs %0d VFs and %0d PQs", VFS + WAITERS,
                                  1 + LONG + 1 + 2 * (VFS + WAITERS - 1)));
      return;
    end
    bring_up(1);
    for (int f = 1; f <= VFS + WAITERS; f++) begin
      setup_vf(f, (f <= VFS) ? pairs[f] : 2);
    end
    restart();
    hold_waiters();
    round(4);
    restart();
    hold_waiters();
    round(1);
    for (int f = VFS + 1; f <= VFS + WAITERS; f++) begin
      expect_state(f, FN_SHN_DONE);
    end
    drain();
  endtask
endclass

// CSTS.CFS of every enabled VF when the controller of sqs_eru becomes fatal or resets
class vqm_test_fatal_cfs extends vqm_test;
  localparam int BOUND = 1;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 2500;
    cfg.msix_pct = 0;
  endfunction

  task wait_model_state(int fn, fn_state_e want, int limit = 20000);
    for (int cycles = 0; cycles < limit && env.model.state[fn] != want; cycles++) begin
      env.wait_cycles(1);
    end
    if (env.model.state[fn] != want) begin
      sqs_tb_log::error($sformatf("VF %0d did not reach %s", fn, want.name()));
    end
  endtask

  // VF 1 READY with I/O, 2 in SHN_WAIT with commands in flight, 3 in ENABLING with the
  // done of its admin CQ create held, 4 in SHN_DONE and 5 in FAILED, each with CC.EN 1
  task set_states();
    env.fn_hosts[3].write_cc(32'h0);
    env.fn_hosts[3].forget();
    expect_state(3, FN_DISABLED);
    env.fn_hosts[4].write_cc(32'h0000_8001);
    env.fn_hosts[4].forget();
    expect_state(4, FN_SHN_DONE);
    env.vfw.write_ok(fn_reg(5, FN_ONLINE), 32'h0);
    env.fn_hosts[5].forget();
    expect_state(5, FN_FAILED);
    start_traffic(0, 2);
    env.wait_cycles(1500);
    stop_traffic(2);
    env.fn_hosts[2].write_cc(32'h0000_4001);
    wait_model_state(2, FN_SHN_WAIT);
    while (env.eif.o_hdone_valid === 1'b1) begin
      env.wait_cycles(1);
    end
    env.vif.hdone_gate <= 1'b0;
    env.fn_hosts[3].set_admin(vf_asqs, vf_acqs, admin_address(3, 0), admin_address(3, 1));
    env.fn_hosts[3].write_cc(32'h0000_0001);
    wait_model_state(3, FN_ENABLING);
    for (int cycles = 0; cycles < 1000 && env.model.enable_out[3] == 0; cycles++) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(10);
    for (int f = 1; f <= 5; f++) begin
      $display("fatal_cfs: VF %0d in %s with %0d commands in flight", f, env.model.state[f].name(),
               env.model.inflight[f]);
    end
    if (env.model.state[1] != FN_READY || env.model.state[2] != FN_SHN_WAIT || env.model.inflight[2] == 0
        || env.model.state[3] != FN_ENABLING || env.model.state[4] != FN_SHN_DONE
        || env.model.state[5] != FN_FAILED) begin
      sqs_tb_log::error("the VFs are not in the states of the case");
    end
  endtask

  // CFS of every VF with CC.EN 1 from the cycle after the controller shows a state other than
  // READY, SHN_WAIT and SHN_DONE, held for hold cycles
  task expect_cfs(string what, int hold);
    bit [NUM_VF-1:0] enabled = '0;
    ctrl_state_e state;
    int cycles = 0;
    int wrong = 0;
    for (int f = 1; f <= NUM_VF; f++) begin
      enabled[f-1] = env.model.cc[f][0];
    end
    while (env.vif.i_ctrl_state inside {CST_READY, CST_SHN_WAIT, CST_SHN_DONE} && cycles < 5000) begin
      @(posedge env.vif.i_clk);
      cycles++;
    end
    state = env.vif.i_ctrl_state;
    $display("fatal_cfs: %s, controller %s at cycle %0d, VFs with CC.EN 1: 0x%0h", what, state.name(), env.cycle,
             enabled);
    for (int c = 1; c <= BOUND + hold; c++) begin
      @(posedge env.vif.i_clk);
      if (c >= BOUND && (env.vif.o_vf_csts_cfs & enabled) != enabled) begin
        if (wrong == 0) begin
          state = env.vif.i_ctrl_state;
          sqs_tb_log::error($sformatf("%s: CSTS.CFS 0x%0h %0d cycles after the controller left the running states (now %s), expected 0x%0h set",
                                      what, env.vif.o_vf_csts_cfs, c, state.name(), enabled));
        end
        wrong++;
      end
    end
    if (wrong > 0) begin
      $display("fatal_cfs: %s: CSTS.CFS short in %0d of %0d cycles", what, wrong, hold + 1);
    end
  endtask

  task recover();
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].traffic_on = 1'b0;
    end
    env.fn_hosts[0].write_cc(32'h0);
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].forget();
    end
  endtask

  virtual task body();
    int vfs = 5;
    int stay;
    if (NUM_VF < vfs) begin
      sqs_tb_log::error("the test needs five VFs");
      return;
    end
    standard_setup(vfs, 1);

    // a parity flag of the PCIe core is controller-fatal
    set_states();
    stay = 200 + rng.below(401);
    fork
      begin
        env.eif.i_par_err[NUM_PAR-1] <= 1'b1;
        env.wait_cycles(2);
        env.eif.i_par_err[NUM_PAR-1] <= 1'b0;
      end
      expect_cfs("FATAL", stay);
    join
    if (env.vif.i_ctrl_state != CST_FATAL) begin
      sqs_tb_log::error($sformatf("controller in state %0d after the parity error", env.vif.i_ctrl_state));
    end
    env.vif.hdone_gate <= 1'b1;
    fork
      recover();
      expect_cfs("RESETTING after FATAL", 200);
    join
    env.wait_cycles(3000);

    // the same states again, then a controller reset from READY
    standard_setup(vfs, 1, 31, 31, 1'b0);
    set_states();
    fork
      recover();
      expect_cfs("RESETTING", 300);
    join
    env.vif.hdone_gate <= 1'b1;
    env.wait_cycles(3000);
    standard_setup(vfs, 1, 31, 31, 1'b0);
    start_traffic();
    env.wait_cycles(2000);
    drain();
  endtask
endclass
