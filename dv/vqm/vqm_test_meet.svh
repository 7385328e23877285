// the rows of the specification's table of requests that meet
class vqm_test_meet extends vqm_test;
  string row;
  int io;
  int vfs;

  function new(string name, string row);
    super.new(name);
    this.row = row;
  endfunction

  virtual function void configure();
    if (row == "same_cycle") begin
      randomize_knobs();
      cfg.drop_permille = 20;
      cfg.bad_epoch_permille = 20;
      cfg.fret_gap_pct = 0;
    end
    if (row == "refused_insert") begin
      cfg.drop_permille = 50;
      cfg.bad_epoch_permille = 50;
    end
  endfunction

  task setup();
    vfs = (NUM_VF < 2) ? NUM_VF : 2;
    io = io_queues_for(vfs, 2);
    standard_setup(vfs, io);
    start_traffic();
    env.wait_cycles(1000 + rng.below(1000));
  endtask

  task reenable(int fn);
    enable_vf(fn);
    for (int v = 1; v <= io; v++) begin
      create_io(fn, v, 31, 31);
    end
  endtask

  virtual task body();
    setup();
    case (row)
      "db_reset": db_reset();
      "create_flr": create_flr();
      "delete_teardown": delete_teardown();
      "grant_reset": grant_reset();
      "cpl_head": cpl_head();
      "head_beyond_tail": head_beyond_tail();
      "refused_insert": env.wait_cycles(6000);
      "cpl_under_reset": cpl_under_reset();
      "range_overlap": range_overlap();
      "ctrl_reset_vf_reset": ctrl_reset_vf_reset();
      "two_vf_reset": two_vf_reset();
      "same_cycle": env.wait_cycles(10000);
      "en_falls_enable": en_falls_enable();
      "flr_teardown": flr_teardown();
      default: sqs_tb_log::error({"no such row: ", row});
    endcase
    drain();
  endtask

  // a doorbell right behind the CC write that starts the reset is dropped
  task db_reset();
    vqm_hw_req last;
    env.hw.no_gaps = 1'b1;
    stop_traffic(1);
    env.wait_cycles(200);
    void'(env.hw.post(1, 32'h14, 32'h0));
    for (int i = 0; i < 4; i++) begin
      last = env.hw.post(1, 32'h1000, 32'h1);
    end
    while (!last.done) begin
      env.wait_cycles(1);
    end
    env.hw.no_gaps = 1'b0;
    env.fn_hosts[1].forget();
    expect_state(1, FN_DISABLED);
    read_counters();
    reenable(1);
  endtask

  // a create in flight when the FLR arrives is either refused or deleted by the teardown
  task create_flr();
    int ticket;
    vqm_done_t entry;
    int vqid = (io > 0) ? io : 1;
    stop_traffic(1);
    if (io > 0) begin
      env.vfw.expect_result(OP_DELETE_SQ, 1, vqid, 0, 0, RES_OK);
      env.fn_hosts[1].retire_queue(vqid);
      env.vfw.expect_result(OP_DELETE_CQ, 1, vqid, 0, 0, RES_OK);
    end
    fork
      env.vfw.start(OP_CREATE_CQ, 1, vqid, 0, 15, ticket);
      begin
        env.wait_cycles(rng.below(12));
        vf_flr(1);
      end
    join
    env.vfw.wait_done(ticket, entry);
    if (!(entry.result inside {RES_OK, RES_REFUSED, RES_FLUSHED})) begin
      sqs_tb_log::error($sformatf("create during FLR ended %0d", entry.result));
    end
    expect_idle_counts(1);
    reenable(1);
  endtask

  // firmware and teardown deletes of one SQ both reach sqs_eru
  task delete_teardown();
    int ticket;
    vqm_done_t entry;
    if (io == 0) begin
      return;
    end
    fork
      env.vfw.start(OP_DELETE_SQ, 1, 1, 0, 0, ticket);
      begin
        env.wait_cycles(rng.below(6));
        env.fn_hosts[1].write_cc(32'h0);
      end
    join
    env.vfw.wait_done(ticket, entry);
    env.fn_hosts[1].forget();
    expect_state(1, FN_DISABLED);
    expect_idle_counts(1);
    reenable(1);
  endtask

  // resets under full traffic at random moments
  task grant_reset();
    for (int i = 0; i < 6; i++) begin
      int fn = 1 + rng.below(vfs);
      env.fn_hosts[fn].write_cc(32'h0);
      env.fn_hosts[fn].forget();
      expect_state(fn, FN_DISABLED);
      expect_idle_counts(fn);
      reenable(fn);
      env.fn_hosts[fn].traffic_on = 1'b1;
      env.wait_cycles(rng.below(600));
    end
  endtask

  // one CQ under heavy traffic, a head doorbell after every entry
  task cpl_head();
    cfg.db_batch = 1;
    cfg.submit_pct = 90;
    env.wait_cycles(8000);
  endtask

  task head_beyond_tail();
    vqm_fn_host host = env.fn_hosts[1];
    if (!host.qp.exists(0)) begin
      return;
    end
    host.read_cq = 1'b0;
    env.wait_cycles(400);
    host.write(32'h1004, 32'((env.model.cq_tail[env.model.base[1]] + 2) % (vf_acqs + 1)));
    host.read_cq = 1'b1;
    env.wait_cycles(2000);
  endtask

  // completions of a VF under FLR are dropped and counted
  task cpl_under_reset();
    env.cp.hold_cpl_sq[env.model.base[1]] = 1'b1;
    env.wait_cycles(500);
    vf_flr(1);
    env.cp.release_sq(env.model.base[1]);
    expect_idle_counts(1);
    reenable(1);
  endtask

  task range_overlap();
    bit err;
    if (NUM_VF < 2) begin
      return;
    end
    stop_traffic(2);
    env.fn_hosts[2].write_cc(32'h0);
    env.fn_hosts[2].forget();
    expect_state(2, FN_DISABLED);
    env.vfw.write_ok(fn_reg(2, FN_ONLINE), 32'h0);
    env.vfw.set_range(2, env.model.base[1], 2, err);
    if (!err) begin
      sqs_tb_log::error("overlapping range taken");
    end
    env.vfw.set_range(2, 0, 2, err);
    if (!err) begin
      sqs_tb_log::error("VF range at base 0 taken");
    end
    env.vfw.set_range(2, NUM_PQ - 1, 2, err);
    if (!err) begin
      sqs_tb_log::error("range past the last PQ taken");
    end
    env.vfw.set_range(2, 0, 0, err);
    if (err) begin
      sqs_tb_log::error("empty VF range refused");
    end
    env.vfw.write(fn_reg(2, FN_WEIGHT), 32'h0, err);
    if (!err) begin
      sqs_tb_log::error("weight 0 taken");
    end
    env.vfw.write(fn_reg(2, FN_MIN), 32'(sqs_pkg::NUM_TAGS + 1), err);
    if (!err) begin
      sqs_tb_log::error("minimum above NUM_TAGS taken");
    end
    env.vfw.write(fn_reg(2, FN_CAP), 32'(sqs_pkg::NUM_TAGS + 1), err);
    if (!err) begin
      sqs_tb_log::error("cap above NUM_TAGS taken");
    end
  endtask

  // a PF controller reset during a VF FLR ends the VF reset at the queue clear
  task ctrl_reset_vf_reset();
    stop_traffic(1);
    env.cp.hold_cpl_sq[env.model.base[1]] = 1'b1;
    env.wait_cycles(300);
    fork
      vf_flr(1, 50000, 1'b1);
      begin
        env.wait_cycles(rng.below(8));
        env.fn_hosts[0].write_cc(32'h0);
      end
    join
    env.cp.release_sq(env.model.base[1]);
    flr_release(1);
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].forget();
    end
    env.wait_cycles(200);
    for (int f = 0; f <= vfs; f++) begin
      expect_idle_counts(f);
    end
  endtask

  task two_vf_reset();
    if (NUM_VF < 2) begin
      vf_flr(1);
      return;
    end
    fork
      vf_flr(1);
      vf_flr(2);
    join
    expect_idle_counts(1);
    expect_idle_counts(2);
    reenable(1);
    reenable(2);
  endtask

  // CC.EN falls while the enable's creates run
  task en_falls_enable();
    vqm_hw_req last;
    stop_traffic(1);
    env.fn_hosts[1].write_cc(32'h0);
    env.fn_hosts[1].forget();
    expect_state(1, FN_DISABLED);
    env.hw.no_gaps = 1'b1;
    void'(env.hw.post(1, 32'h14, 32'h1));
    repeat (rng.below(4)) begin
      void'(env.hw.post(1, 32'h18, 32'h0));
    end
    last = env.hw.post(1, 32'h14, 32'h0);
    while (!last.done) begin
      env.wait_cycles(1);
    end
    env.hw.no_gaps = 1'b0;
    expect_state(1, FN_DISABLED);
    expect_idle_counts(1);
    reenable(1);
  endtask

  // an FLR during a CC.EN teardown ends in FLR_DONE
  task flr_teardown();
    env.cp.hold_cpl_sq[env.model.base[1]] = 1'b1;
    env.wait_cycles(300);
    env.fn_hosts[1].write_cc(32'h0);
    vf_flr(1);
    env.cp.release_sq(env.model.base[1]);
    expect_state(1, FN_DISABLED);
    expect_idle_counts(1);
    reenable(1);
  endtask
endclass
