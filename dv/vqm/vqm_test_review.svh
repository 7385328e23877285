// the design review cases of the queue manager
class vqm_test_review extends vqm_test;
  string kind;
  int io;

  function new(string name, string kind);
    super.new(name);
    this.kind = kind;
    max_cycles = 600000;
  endfunction

  virtual function void configure();
    if (kind == "flr_256") begin
      cfg.cqp_half_rate = 1'b1;
    end
  endfunction

  virtual task body();
    case (kind)
      "flr_256": flr_256();
      "cq_head": cq_head();
      "slverr": slverr();
      "sq_recreate": sq_recreate();
      default: sqs_tb_log::error({"no such case: ", kind});
    endcase
  endtask

  // a VF with up to 8 I/O queues and 256 commands held in flight, reset three ways
  task flr_256();
    int queues = io_queues_for(2, 8);
    int held;
    for (int round = 0; round < 3; round++) begin
      if (round == 0) begin
        standard_setup((NUM_VF < 2) ? NUM_VF : 2, queues, 63, 63);
      end else begin
        enable_vf(1);
        for (int v = 1; v <= queues; v++) begin
          create_io(1, v, 63, 63);
        end
      end
      for (int v = 0; v <= queues; v++) begin
        env.cp.hold_cpl_sq[env.model.base[1] + v] = 1'b1;
      end
      start_traffic();
      cfg.submit_pct = 80;
      held = 0;
      for (int cycles = 0; cycles < 20000 && held < 256; cycles += 50) begin
        env.wait_cycles(50);
        held = env.model.inflight[1];
      end
      stop_traffic(1);
      $display("VF 1 holds %0d commands in flight before its reset, round %0d", held, round);
      for (int v = 0; v <= queues; v++) begin
        env.cp.release_sq(env.model.base[1] + v);
      end
      case (round)
        0: vf_flr(1);
        1: begin
          env.fn_hosts[1].write_cc(32'h0);
          env.fn_hosts[1].forget();
          expect_state(1, FN_DISABLED);
        end
        default: begin
          env.fn_hosts[1].write_cc(32'h0000_8001);
          env.fn_hosts[1].forget();
          expect_state(1, FN_SHN_DONE);
          env.fn_hosts[1].write_cc(32'h0);
          expect_state(1, FN_DISABLED);
        end
      endcase
      expect_idle_counts(1);
      env.wait_cycles(500);
    end
    drain();
  endtask

  // a head past the posted tail on one VF while the others run
  task cq_head();
    int vfs = (NUM_VF < 3) ? NUM_VF : 3;
    int pq;
    vqm_fn_host host = env.fn_hosts[1];
    io = io_queues_for(vfs, 1);
    standard_setup(vfs, io, 15, 15);
    start_traffic();
    env.wait_cycles(1500);
    pq = env.model.base[1];
    host.read_cq = 1'b0;
    env.wait_cycles(300);
    host.write(32'h1004, 32'((env.model.cq_tail[pq] + 8) % (vf_acqs + 1)));
    env.wait_cycles(20);
    begin
      bit [31:0] info;
      bit err;
      env.vfw.read(VREG_DBERR_INFO, info, err);
      if (!info[31] || !info[30]) begin
        sqs_tb_log::error($sformatf("DBERR_INFO 0x%0h after a head past the posted tail", info));
      end
      env.vfw.write_ok(VREG_DBERR_POP, 32'h1);
    end
    host.read_cq = 1'b1;
    env.wait_cycles(3000);
    drain();
  endtask

  // SLVERR on a VF's CQ post write and on its MSI-X write stays with the VF;
  // on the PF it is controller-fatal
  task slverr();
    int vfs = (NUM_VF < 3) ? NUM_VF : 3;
    io = io_queues_for(vfs, 1);
    standard_setup(vfs, io);
    cfg.msix_pct = 100;
    start_traffic();
    env.wait_cycles(1000);
    fail_next(1, ENG_CQP, io);
    if (vfs >= 2) begin
      fail_next(2, ENG_MSIX, io);
    end
    env.wait_cycles(3000);
    for (int f = 0; f <= vfs; f++) begin
      if (f > 0 && f <= 2 && env.vif.o_vf_csts_cfs[f-1] !== 1'b1) begin
        sqs_tb_log::error($sformatf("VF %0d CSTS.CFS not set after its write error", f));
      end
      if (f != 1 && f != 2 && env.fn_hosts[f].completions_window == 0) begin
        sqs_tb_log::error($sformatf("function %0d stopped after another function's write error", f));
      end
    end
    if (env.eif.o_csts_cfs !== 1'b0) begin
      sqs_tb_log::error("a VF's write error was controller-fatal");
    end
    fail_next(0, ENG_CQP, io);
    env.wait_cycles(3000);
    if (env.eif.o_csts_cfs !== 1'b1) begin
      sqs_tb_log::error("SLVERR on the PF's CQ post write was not controller-fatal");
    end
  endtask

  // an SQ on a shared CQ deleted and recreated under load, credits checked each time
  task sq_recreate();
    int fn = 1;
    int cq;
    int queues = io_queues_for(1, 3);
    if (queues < 2) begin
      standard_setup(1, queues);
      start_traffic();
      env.wait_cycles(2000);
      drain();
      return;
    end
    bring_up(1);
    setup_vf(fn, queues + 1);
    enable_vf(fn);
    cq = env.model.base[fn] + 1;
    env.vfw.expect_result(OP_CREATE_CQ, fn, 1, 0, 31, RES_OK);
    for (int v = 1; v <= queues; v++) begin
      env.vfw.expect_result(OP_CREATE_SQ, fn, v, 1, 15, RES_OK);
      env.fn_hosts[fn].add_queue(v, env.model.base[fn] + v, 15, 31);
    end
    cfg.drop_permille = 30;
    cfg.submit_pct = 70;
    start_traffic();
    for (int round = 0; round < 12; round++) begin
      int v = 2 + rng.below(queues - 1);
      env.wait_cycles(300 + rng.below(500));
      env.vfw.expect_result(OP_DELETE_SQ, fn, v, 0, 0, RES_OK);
      env.fn_hosts[fn].retire_queue(v);
      env.wait_cycles(rng.below(200));
      env.vfw.expect_result(OP_CREATE_SQ, fn, v, 1, 15, RES_OK);
      env.fn_hosts[fn].reuse_queue(v, 15);
    end
    cfg.drop_permille = 0;
    drain();
    if (env.model.credits[cq] != 31) begin
      sqs_tb_log::error($sformatf("CQ %0d has %0d credits when idle, expected 31", cq, env.model.credits[cq]));
    end
  endtask
endclass
