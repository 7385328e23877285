class vqm_hw_req;
  int fn;
  int addr;
  bit [31:0] data;
  bit done;
  longint taken;
endclass

// host write stream shared by every function, one write per handshake
class vqm_hw_port;
  virtual sqs_vqm_if vif;
  vqm_cfg cfg;
  sqs_rng rng;
  vqm_hw_req queue[$];
  bit valid;
  longint now;
  int writes;
  bit no_gaps;

  function new(virtual sqs_vqm_if vif, vqm_cfg cfg, longint unsigned seed);
    this.vif = vif;
    this.cfg = cfg;
    rng = new(seed, 60);
  endfunction

  function void reset();
    foreach (queue[i]) begin
      queue[i].done = 1'b1;
    end
    queue.delete();
    valid = 0;
  endfunction

  function vqm_hw_req post(int fn, int addr, bit [31:0] data);
    vqm_hw_req req = new();
    req.fn = fn;
    req.addr = addr;
    req.data = data;
    queue.push_back(req);
    return req;
  endfunction

  function bit holds(int fn, int addr);
    foreach (queue[i]) begin
      if (queue[i].fn == fn && queue[i].addr == addr) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void sample(longint cycle);
    now = cycle;
    if (valid && vif.o_hw_ready) begin
      vqm_hw_req req = queue.pop_front();
      req.done = 1'b1;
      req.taken = now;
      valid = 0;
      writes++;
    end
  endfunction

  function void drive();
    if (!valid && queue.size() > 0 && (no_gaps || !rng.percent(cfg.hw_gap_pct))) begin
      valid = 1;
      vif.i_hw_fn <= FN_W'(queue[0].fn);
      vif.i_hw_addr <= HADDR_W'(queue[0].addr);
      vif.i_hw_data <= queue[0].data;
    end
    vif.i_hw_valid <= valid;
  endfunction

  function bit idle();
    return queue.size() == 0 && !valid;
  endfunction
endclass

// one SQ and CQ pair of a function as its host driver sees them
class vqm_queue_pair;
  int vqid;
  int pq;
  int sq_size;
  int cq_size;
  int sq_tail;
  int cq_head;
  bit cq_phase;
  int unread;
  int next_cid;
  int inflight[int];
  int submitted;
  int completed;
endclass

// host driver of one function: SQ entries, tail doorbells, CQ reading, head doorbells
class vqm_fn_host;
  virtual sqs_vqm_if vif;
  vqm_cfg cfg;
  vqm_hw_port port;
  vqm_mem mem;
  sqs_rng rng;
  int fn;

  vqm_queue_pair qp[int];
  vqm_queue_pair retired[int];
  int pq_vqid[int];
  int stale;
  bit traffic_on;
  bit read_cq;
  bit [31:0] cc;
  int budget;

  int submitted;
  int completed;
  int lost;
  int forgotten;
  int completions_window;
  longint latencies[$];
  longint submit_cycle[int];
  longint now;

  function new(virtual sqs_vqm_if vif, vqm_cfg cfg, vqm_hw_port port, vqm_mem mem, int fn,
               longint unsigned seed);
    this.vif = vif;
    this.cfg = cfg;
    this.port = port;
    this.mem = mem;
    this.fn = fn;
    rng = new(seed, 100 + fn);
    read_cq = 1'b1;
    budget = -1;
  endfunction

  function void add_queue(int vqid, int pq, int sq_size, int cq_size);
    vqm_queue_pair pair = new();
    pair.vqid = vqid;
    pair.pq = pq;
    pair.sq_size = sq_size;
    pair.cq_size = cq_size;
    pair.cq_phase = 1'b1;
    mem.clear_pq(pq);
    qp[vqid] = pair;
    pq_vqid[pq] = vqid;
  endfunction

  function void remove_queue(int vqid);
    if (qp.exists(vqid)) begin
      forgotten += qp[vqid].inflight.num();
      pq_vqid.delete(qp[vqid].pq);
      qp.delete(vqid);
    end
  endfunction

  // a deleted SQ may still see completions of its commands, which sqs_eru aborts
  function void retire_queue(int vqid);
    if (qp.exists(vqid)) begin
      if (retired.exists(vqid)) begin
        foreach (retired[vqid].inflight[cid]) begin
          qp[vqid].inflight[cid] = retired[vqid].inflight[cid];
        end
      end
      retired[vqid] = qp[vqid];
      pq_vqid.delete(qp[vqid].pq);
      qp.delete(vqid);
    end
  endfunction

  // The SQ is created again on its old CQ, so the CQ's head and phase carry over.
  // The retired pair stays to take the aborted completions still in that CQ.
  function void reuse_queue(int vqid, int sq_size);
    vqm_queue_pair old = retired[vqid];
    vqm_queue_pair pair = new();
    pair.vqid = vqid;
    pair.pq = old.pq;
    pair.sq_size = sq_size;
    pair.cq_size = old.cq_size;
    pair.cq_head = old.cq_head;
    pair.cq_phase = old.cq_phase;
    pair.unread = old.unread;
    pair.next_cid = (old.next_cid + 4096) % 65536;
    mem.sq[old.pq].delete();
    qp[vqid] = pair;
    pq_vqid[old.pq] = vqid;
  endfunction

  // a function reset ends every command of the function without a completion
  function void forget();
    foreach (qp[v]) begin
      forgotten += qp[v].inflight.num();
    end
    qp.delete();
    retired.delete();
    pq_vqid.delete();
    traffic_on = 1'b0;
  endfunction

  function int outstanding();
    int total = 0;
    foreach (qp[v]) begin
      total += qp[v].inflight.num();
    end
    return total;
  endfunction

  // an entry dropped by the fetch engine or refused by sqs_eru never completes
  function void note_lost(int pq, int cid);
    int key = (pq << 16) | cid;
    if (pq_vqid.exists(pq) && qp[pq_vqid[pq]].inflight.exists(cid)) begin
      qp[pq_vqid[pq]].inflight.delete(cid);
      submit_cycle.delete(key);
      lost++;
    end
  endfunction

  function int pick_cid(vqm_queue_pair pair);
    int cid = pair.next_cid;
    while (pair.inflight.exists(cid)) begin
      cid = (cid + 1) % 65536;
    end
    pair.next_cid = (cid + 1) % 65536;
    return cid;
  endfunction

  function void tail_doorbell(vqm_queue_pair pair);
    void'(port.post(fn, 32'h1000 + 8 * pair.vqid, 32'(pair.sq_tail)));
  endfunction

  function void head_doorbell(vqm_queue_pair pair);
    void'(port.post(fn, 32'h1004 + 8 * pair.vqid, 32'(pair.cq_head)));
    pair.unread = 0;
  endfunction

  // entries of one SQ, then its tail doorbell
  function int submit(int vqid, int entries);
    vqm_queue_pair pair = qp[vqid];
    int done = 0;
    for (int i = 0; i < entries; i++) begin
      int cid;
      if (pair.inflight.num() >= pair.sq_size || budget == 0) begin
        break;
      end
      cid = pick_cid(pair);
      pair.inflight[cid] = pair.sq_tail;
      submit_cycle[(pair.pq << 16) | cid] = now;
      mem.sq[pair.pq][pair.sq_tail] = cid;
      pair.sq_tail = (pair.sq_tail + 1) % (pair.sq_size + 1);
      pair.submitted++;
      submitted++;
      done++;
      if (budget > 0) begin
        budget--;
      end
    end
    if (done > 0) begin
      tail_doorbell(pair);
    end
    return done;
  endfunction

  function void read_cqs();
    foreach (qp[v]) begin
      vqm_queue_pair pair = qp[v];
      int taken = 0;
      while (mem.cq[pair.pq].exists(pair.cq_head) && mem.cq[pair.pq][pair.cq_head].valid
             && mem.cq[pair.pq][pair.cq_head].phase == pair.cq_phase && taken < 4) begin
        vqm_cqe_t entry = mem.cq[pair.pq][pair.cq_head];
        take_entry(pair, entry);
        mem.cq[pair.pq][pair.cq_head].valid = 1'b0;
        pair.cq_head = (pair.cq_head + 1) % (pair.cq_size + 1);
        if (pair.cq_head == 0) begin
          pair.cq_phase = !pair.cq_phase;
        end
        pair.unread++;
        taken++;
      end
      if (pair.unread > 0 && (pair.unread >= int'(cfg.db_batch) || taken == 0)) begin
        head_doorbell(pair);
      end
    end
  endfunction

  function void take_entry(vqm_queue_pair cq_pair, vqm_cqe_t entry);
    vqm_queue_pair sq_pair;
    int key;
    if (retired.exists(entry.sq_vqid) && retired[entry.sq_vqid].inflight.exists(entry.cid)) begin
      retired[entry.sq_vqid].inflight.delete(entry.cid);
      stale++;
      return;
    end
    if (!qp.exists(entry.sq_vqid)) begin
      sqs_tb_log::error($sformatf("function %0d: CQ %0d entry names SQ %0d, which the host does not have",
                                  fn, cq_pair.vqid, entry.sq_vqid));
      return;
    end
    sq_pair = qp[entry.sq_vqid];
    if (!sq_pair.inflight.exists(entry.cid)) begin
      sqs_tb_log::error($sformatf("function %0d: completion for SQ %0d CID 0x%0h, which is not outstanding",
                                  fn, entry.sq_vqid, entry.cid));
      return;
    end
    if (entry.sq_head > sq_pair.sq_size) begin
      sqs_tb_log::error($sformatf("function %0d: SQ head %0d past the end of SQ %0d", fn, entry.sq_head,
                                  entry.sq_vqid));
    end
    sq_pair.inflight.delete(entry.cid);
    sq_pair.completed++;
    completed++;
    completions_window++;
    key = (sq_pair.pq << 16) | entry.cid;
    if (submit_cycle.exists(key)) begin
      latencies.push_back(now - submit_cycle[key]);
      submit_cycle.delete(key);
    end
  endfunction

  function void step(longint cycle);
    now = cycle;
    if (read_cq) begin
      read_cqs();
    end
    if (traffic_on && qp.num() > 0 && rng.percent(cfg.submit_pct)) begin
      int keys[$];
      foreach (qp[v]) begin
        keys.push_back(v);
      end
      void'(submit(keys[rng.below(keys.size())], rng.range(1, cfg.db_batch)));
    end
  endfunction

  // register writes and doorbells that a test sends itself
  task write(int addr, bit [31:0] data);
    vqm_hw_req req = port.post(fn, addr, data);
    while (!req.done) begin
      @(posedge vif.i_clk);
    end
  endtask

  task set_admin(int asqs, int acqs, longint unsigned asq, longint unsigned acq);
    write(32'h24, {4'h0, 12'(acqs), 4'h0, 12'(asqs)});
    write(32'h28, asq[31:0]);
    write(32'h2c, asq[63:32]);
    write(32'h30, acq[31:0]);
    write(32'h34, acq[63:32]);
  endtask

  task write_cc(bit [31:0] value);
    cc = value;
    write(32'h14, value);
  endtask
endclass
