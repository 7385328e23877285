// random traffic with function resets of every kind, controller resets and i_rst_n
class vqm_test_random extends vqm_test;
  int vfs;
  int io;
  int rounds;
  int shn_timeout;

  function new(string name);
    super.new(name);
    max_cycles = 800000 + 20000 * NUM_VF;
    rounds = 16;
  endfunction

  // With many VFs the hosts would queue far more data than the engines move, which only
  // slows the run and makes every normal shutdown run into its timeout. Most commands then
  // carry no data, the SQs are smaller and the shutdown wait is shorter.
  virtual function void configure();
    randomize_knobs();
    if (NUM_VF > 15) begin
      cfg.none_weight = 4 * (cfg.read_weight + cfg.write_weight) + 1;
      cfg.submit_pct = 1 + cfg.submit_pct * 15 / NUM_VF;
      cfg.sq_size = 3 + cfg.sq_size % 13;
      shn_timeout = 6000;
      $display("knobs for %0d VFs: cp r/w/n %0d/%0d/%0d, submit %0d%%, sq %0d, SHN_TIMEOUT %0d", NUM_VF,
               cfg.read_weight, cfg.write_weight, cfg.none_weight, cfg.submit_pct, cfg.sq_size, shn_timeout);
    end
  endfunction

  task setup_all(bit with_reset = 1'b1);
    standard_setup(vfs, io, cfg.sq_size, cfg.cq_size, with_reset);
    if (shn_timeout > 0) begin
      env.vfw.write_ok(VREG_SHN_TIMEOUT, 32'(shn_timeout));
    end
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
          // a tail doorbell of the old SQ still queued on the shared host port would
          // land on the new one, so the create waits for the port to send it
          while (env.hw.holds(fn, 32'h1000 + 8 * v)) begin
            env.wait_cycles(1);
          end
          env.wait_cycles(4 + rng.below(300));
          env.vfw.expect_result(OP_CREATE_SQ, fn, v, v, cfg.sq_size, RES_OK);
          env.fn_hosts[fn].reuse_queue(v, cfg.sq_size);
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

  // VFs of one round reset together; at most a quarter of them so the rest carry traffic
  function void pick_group(ref int group[$]);
    int order[$];
    int size = 1 + rng.below((vfs < 8) ? 1 : vfs / 4);
    if (rng.percent(30) && vfs > 1 && size == 1) begin
      size = 2;
    end
    for (int f = 1; f <= vfs; f++) begin
      order.push_back(f);
    end
    for (int i = order.size() - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int keep = order[i];
      order[i] = order[j];
      order[j] = keep;
    end
    group.delete();
    for (int i = 0; i < size; i++) begin
      group.push_back(order[i]);
    end
  endfunction

  virtual task body();
    int rst_round;
    int ctrl_round;
    vfs = NUM_VF;
    io = io_queues_for(vfs, cfg.io_queues);
    // every run meets i_rst_n and a controller reset once, in rounds of its own
    rst_round = rng.below(rounds);
    ctrl_round = (rst_round + 1 + rng.below(rounds - 1)) % rounds;
    $display("random: %0d VFs with %0d I/O queues each, i_rst_n in round %0d, controller reset in round %0d", vfs,
             io, rst_round, ctrl_round);
    setup_all();
    for (int round = 0; round < rounds; round++) begin
      env.wait_cycles(300 + rng.below(1500));
      $display("random: round %0d at cycle %0d, %0d resets so far", round, env.cycle, resets);
      if (round == rst_round) begin
        env.apply_reset(2 + rng.below(6));
        setup_all();
      end else if (round == ctrl_round) begin
        // controller reset of sqs_eru, which takes every VF offline
        env.fn_hosts[0].write_cc(32'h0);
        foreach (env.fn_hosts[f]) begin
          env.fn_hosts[f].forget();
        end
        env.wait_cycles(3000);
        setup_all(1'b0);
      end else begin
        int group[$];
        pick_group(group);
        foreach (group[i]) begin
          automatic int fn = group[i];
          fork
            vf_round(fn);
          join_none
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
