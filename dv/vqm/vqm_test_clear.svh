typedef struct {
  longint cycle;
  int pq;
  int slot;
  int cid;
} vqm_cqp_seen_t;

// completions of the PF and of a VF taken on o_cqe in the cycle of the queue clear
class vqm_test_cpl_at_clear extends vqm_test;
  int vfs;
  int io;
  int lead;
  longint clear_cycle;
  int clear_pq;
  int clear_cid;
  longint burst_start;
  int burst_sq;
  vqm_cqp_seen_t posts[$];

  function new(string name);
    super.new(name);
    lead = 8;
  endfunction

  // no-data commands completed at once, so that a released SQ fills o_cqe
  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.cpl_delay_max = 0;
    cfg.submit_pct = 100;
    cfg.msix_pct = 0;
  endfunction

  // the clear cycle and every completion handed to the CQ post engine
  task watch();
    forever begin
      @(negedge env.vif.i_clk);
      if (env.vif.i_rst_n === 1'b1) begin
        if (env.vif.i_cqe_valid && env.vif.o_cqe_ready && burst_start < 0 && env.vif.i_cqe_sqid == burst_sq) begin
          burst_start = env.cycle;
        end
        if (env.vif.i_q_clear) begin
          clear_cycle = env.cycle;
          clear_pq = -1;
          if (env.vif.i_cqe_valid && env.vif.o_cqe_ready) begin
            clear_pq = env.vif.i_cqe_cqid;
            clear_cid = env.vif.i_cqe_cid;
          end
        end
        if (env.vif.o_cqp_valid && env.vif.i_cqp_ready) begin
          posts.push_back('{env.cycle, env.vif.o_cqp_cq_pq, env.vif.o_cqp_slot, env.vif.o_cqp_cid});
        end
      end
    end
  endtask

  function int parked(int sq);
    int count = 0;
    foreach (env.cp.parked_cpl[i]) begin
      if (env.cp.parked_cpl[i].sqid == sq) begin
        count++;
      end
    end
    return count;
  endfunction

  // Completions of one I/O SQ are held back and then released in one burst, and the
  // PF's CC.EN falls so that the queue clear lands inside the burst. hit_fn is the
  // function whose completion was taken in the cycle of the clear, or -1.
  task automatic reset_in_burst(int fn, output int hit_fn);
    int sq = env.model.base[fn] + 1;
    longint recreate;
    int cycles = 0;
    int held;
    bit seen_clear = 1'b0;
    bit seen_new = 1'b0;
    hit_fn = -1;
    posts.delete();
    burst_sq = sq;
    burst_start = -1;
    clear_pq = -1;
    env.cp.hold_cpl_sq[sq] = 1'b1;
    env.fn_hosts[fn].traffic_on = 1'b1;
    while (parked(sq) < 24 && cycles < 6000) begin
      env.wait_cycles(1);
      cycles++;
    end
    env.fn_hosts[fn].traffic_on = 1'b0;

    // Head doorbells stop before the burst. A head doorbell next to the queue clear
    // is a case of its own, which this test leaves out.
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].read_cq = 1'b0;
    end
    env.wait_cycles(60);
    held = parked(sq);
    env.hw.no_gaps = 1'b1;
    env.cp.release_sq(sq);
    env.wait_cycles(lead);
    env.fn_hosts[0].write_cc(32'h0);
    env.hw.no_gaps = 1'b0;
    for (cycles = 0; cycles < 20000 && env.eif.o_csts_rdy !== 1'b0; cycles++) begin
      env.wait_cycles(1);
    end
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].forget();
      env.fn_hosts[f].read_cq = 1'b1;
    end
    $display("round for function %0d: %0d completions held, burst from cycle %0d, clear at cycle %0d, CQ %0d taken in it",
             fn, held, burst_start, clear_cycle, clear_pq);

    // aim the next round's clear ten cycles into its burst
    if (burst_start >= 0) begin
      lead += int'(burst_start - clear_cycle) + 10;
      lead = (lead < 1) ? 1 : (lead > 60) ? 60 : lead;
    end
    if (clear_pq >= 0) begin
      hit_fn = env.model.owner(clear_pq);
      foreach (posts[i]) begin
        if (posts[i].cycle > clear_cycle && posts[i].pq == clear_pq && posts[i].cid == clear_cid) begin
          seen_clear = 1'b1;
          if (posts[i].slot != 0) begin
            sqs_tb_log::error($sformatf("completion of CQ %0d CID 0x%0h taken in the clear cycle posted at slot %0d",
                                        clear_pq, clear_cid, posts[i].slot));
          end
        end
      end
      $display("completion of CQ %0d CID 0x%0h taken in the clear cycle %s", clear_pq, clear_cid,
               seen_clear ? "passed on" : "not passed on");
    end

    // queues created again, at first with no traffic, so nothing may reach the new CQs
    env.wait_cycles(500);
    recreate = env.cycle;
    standard_setup(vfs, io, 31, 31, 1'b0);
    env.wait_cycles(200);
    if (clear_pq >= 0) begin
      vqm_cqe_t entries[int] = env.mem.cq[clear_pq];
      foreach (entries[slot]) begin
        if (entries[slot].valid) begin
          sqs_tb_log::error($sformatf("CQ %0d holds an entry at slot %0d (CID 0x%0h) before any command after the re-create",
                                      clear_pq, slot, entries[slot].cid));
        end
      end
      foreach (posts[i]) begin
        if (posts[i].cycle > recreate && posts[i].pq == clear_pq) begin
          sqs_tb_log::error($sformatf("completion for CQ %0d CID 0x%0h at cycle %0d before any command after the re-create",
                                      clear_pq, posts[i].cid, posts[i].cycle));
        end
      end
    end

    // then with traffic: the first completion of that CQ lands at slot 0
    start_traffic();
    env.wait_cycles(1500);
    if (clear_pq >= 0) begin
      foreach (posts[i]) begin
        if (!seen_new && posts[i].cycle > recreate && posts[i].pq == clear_pq) begin
          seen_new = 1'b1;
          if (posts[i].slot != 0) begin
            sqs_tb_log::error($sformatf("first completion of CQ %0d after the re-create at slot %0d", clear_pq,
                                        posts[i].slot));
          end
        end
      end
      if (!seen_new) begin
        sqs_tb_log::error($sformatf("no completion of CQ %0d after the re-create", clear_pq));
      end
    end
    foreach (env.fn_hosts[f]) begin
      env.fn_hosts[f].traffic_on = 1'b0;
    end
    env.drain();
  endtask

  virtual task body();
    bit pf_hit = 1'b0;
    bit vf_hit = 1'b0;
    int hit_fn;
    vfs = (NUM_VF < 2) ? NUM_VF : 2;
    io = io_queues_for(vfs, 1);
    if (vfs == 0 || io == 0) begin
      sqs_tb_log::error("the test needs a VF and an I/O queue pair per function");
      return;
    end
    fork
      watch();
    join_none
    standard_setup(vfs, io);
    for (int round = 0; round < 16 && !(pf_hit && vf_hit); round++) begin
      reset_in_burst(pf_hit ? 1 : 0, hit_fn);
      pf_hit |= hit_fn == 0;
      vf_hit |= hit_fn > 0;
    end
    if (!pf_hit) begin
      sqs_tb_log::error("no PF completion was taken in the cycle of a queue clear");
    end
    if (!vf_hit) begin
      sqs_tb_log::error("no VF completion was taken in the cycle of a queue clear");
    end
    drain();
  endtask
endclass
