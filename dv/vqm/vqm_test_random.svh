// random traffic with function resets of every kind, controller resets and i_rst_n
class vqm_test_random extends vqm_test;
  int vfs;
  int io;
  int rounds;

  function new(string name);
    super.new(name);
    max_cycles = 800000;
    rounds = 16;
  endfunction

  virtual function void configure();
    randomize_knobs();
  endfunction

  task setup_all(bit with_reset = 1'b1);
    standard_setup(vfs, io, cfg.sq_size, cfg.cq_size, with_reset);
    start_traffic();
  endtask

  task reenable(int fn);
    enable_vf(fn);
    for (int v = 1; v <= io; v++) begin
      create_io(fn, v, cfg.sq_size, cfg.cq_size);
    end
    env.fn_hosts[fn].traffic_on = 1'b1;
  endtask

  task vf_round(int fn);
    int action = rng.below(8);
    case (action)
      0: vf_flr(fn);
      1: begin
        env.fn_hosts[fn].write_cc(32'h0);
        env.fn_hosts[fn].forget();
        expect_state(fn, FN_DISABLED);
      end
      2: begin
        stop_traffic(fn);
        env.fn_hosts[fn].write_cc(32'h0000_4001);
        expect_state(fn, FN_SHN_DONE, 200000);
        env.fn_hosts[fn].forget();
        env.fn_hosts[fn].write_cc(32'h0);
        expect_state(fn, FN_DISABLED);
      end
      3: begin
        env.fn_hosts[fn].write_cc(32'h0000_8001);
        env.fn_hosts[fn].forget();
        expect_state(fn, FN_SHN_DONE);
        env.fn_hosts[fn].write_cc(32'h0);
        expect_state(fn, FN_DISABLED);
      end
      4: begin
        stop_traffic(fn);
        env.vfw.write_ok(fn_reg(fn, FN_ONLINE), 32'h0);
        env.fn_hosts[fn].forget();
        expect_state(fn, FN_FAILED);
        env.fn_hosts[fn].write_cc(32'h0);
        expect_state(fn, FN_DISABLED);
        env.vfw.write_ok(fn_reg(fn, FN_ONLINE), 32'h1);
      end
      5: begin
        if (io > 0) begin
          int v = 1 + rng.below(io);
          env.vfw.expect_result(OP_DELETE_SQ, fn, v, 0, 0, RES_OK);
          env.fn_hosts[fn].retire_queue(v);
          env.wait_cycles(rng.below(300));
          env.vfw.expect_result(OP_CREATE_SQ, fn, v, v, cfg.sq_size, RES_OK);
          env.fn_hosts[fn].reuse_queue(v, cfg.sq_size, cfg.cq_size);
        end
        return;
      end
      default: begin
        env.wait_cycles(500);
        return;
      end
    endcase
    expect_idle_counts(fn);
    resets++;
    reenable(fn);
  endtask

  virtual task body();
    vfs = (NUM_VF < 6) ? NUM_VF : 6;
    io = io_queues_for(vfs, cfg.io_queues);
    setup_all();
    for (int round = 0; round < rounds; round++) begin
      int pick = rng.below(40);
      env.wait_cycles(300 + rng.below(1500));
      if (pick == 0) begin
        // i_rst_n in mid-traffic
        env.apply_reset(2 + rng.below(6));
        setup_all();
      end else if (pick == 1) begin
        // controller reset of sqs_eru, which takes every VF offline
        env.fn_hosts[0].write_cc(32'h0);
        foreach (env.fn_hosts[f]) begin
          env.fn_hosts[f].forget();
        end
        env.wait_cycles(3000);
        setup_all(1'b0);
      end else begin
        int fn = 1 + rng.below(vfs);
        fork
          vf_round(fn);
        join_none
        if (rng.percent(30) && vfs > 1) begin
          vf_round(1 + (fn % vfs));
        end
        wait fork;
      end
    end
    drain();
    for (int f = 0; f <= vfs; f++) begin
      expect_idle_counts(f);
    end
  endtask
endclass
