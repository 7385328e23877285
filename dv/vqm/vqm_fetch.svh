class vqm_grant;
  int unsigned serial;
  int fn;
  int pq;
  int first;
  int count;
  int next;
  int dropped;
  bit read_done;
  longint due;
endclass

typedef class vqm_env;

// fetch engine: reads the entries of each grant, inserts or drops each, then one return
class vqm_fetch extends sqs_engine_base;
  virtual sqs_vqm_if vqm;
  vqm_cfg vcfg;
  sqs_cp cp;
  sqs_ledger ledger;
  sqs_axi_check axi_check;
  vqm_mem mem;
  vqm_fn_host hosts[NUM_FN];

  bit enabled[NUM_PQ];
  bit fenced[NUM_PQ];
  int epoch[NUM_PQ];
  int fence_pending[NUM_PQ];
  int open_grants[NUM_PQ];

  vqm_grant grants[$];
  vqm_grant by_serial[int unsigned];
  sqs_cmd rsp_wait[$];
  int fret_queue[$];
  int fack_queue[$];
  bit fetch_ready;
  bit fret_valid;
  bit ins_valid;
  bit fack_valid;
  bit qctl_ready;
  bit gfence;
  bit gfence_ack;
  sqs_cmd ins_cmd;
  vqm_grant ins_grant;
  longint now;
  int unsigned serial;

  int grants_taken;
  int entries_read;
  int inserts;
  int refused;
  int dropped;
  int returns;
  int fence_acks;

  function new(virtual sqs_eru_if vif, virtual sqs_vqm_if vqm, vqm_cfg cfg, sqs_axi_master port, sqs_cp cp,
               sqs_ledger ledger, vqm_mem mem, longint unsigned seed);
    super.new(vif, cfg, port, ENG_FETCH, "FETCH", seed);
    this.vqm = vqm;
    vcfg = cfg;
    this.cp = cp;
    this.ledger = ledger;
    this.mem = mem;
    serial = 1;
  endfunction

  // an engine reset loses the reads under way, and their entries are dropped; every
  // grant still gets its return
  virtual function void clear();
    foreach (grants[i]) begin
      grants[i].read_done = 1'b1;
      grants[i].due = 0;
    end
    foreach (enabled[q]) begin
      enabled[q] = 0;
      fenced[q] = 1;
    end
  endfunction

  function void reset_all();
    grants.delete();
    by_serial.delete();
    rsp_wait.delete();
    fret_queue.delete();
    fack_queue.delete();
    foreach (enabled[q]) begin
      enabled[q] = 0;
      fenced[q] = 0;
      fence_pending[q] = 0;
      open_grants[q] = 0;
    end
    fetch_ready = 0;
    fret_valid = 0;
    ins_valid = 0;
    fack_valid = 0;
    qctl_ready = 0;
    gfence = 0;
    gfence_ack = 0;
    ins_cmd = null;
    reset();
  endfunction

  virtual function void on_quiesce();
  endfunction

  virtual function bit drained();
    return port.idle() && grants.size() == 0 && rsp_wait.size() == 0 && fret_queue.size() == 0;
  endfunction

  function void lost(int pq, int cid);
    foreach (hosts[f]) begin
      if (hosts[f] != null) begin
        hosts[f].note_lost(pq, cid);
      end
    end
  endfunction

  function void take_grant();
    vqm_grant grant = new();
    grant.serial = serial++;
    grant.fn = vqm.o_fetch_fn;
    grant.pq = vqm.o_fetch_pq;
    grant.first = vqm.o_fetch_first;
    grant.count = vqm.o_fetch_count;
    grants.push_back(grant);
    open_grants[grant.pq]++;
    grants_taken++;
    if (cfg.fetch_axi && !erst_req) begin
      sqs_burst burst = new();
      burst.id = grant.pq;
      burst.len = grant.count - 1;
      burst.cookie = grant.serial;
      by_serial[grant.serial] = grant;
      port.push(burst);
    end else begin
      grant.due = now + vcfg.grant_read_latency + cfg.fetch_latency;
    end
  endfunction

  function void sample(longint cycle);
    now = cycle;
    sample_handshake();
    gfence = vif.o_gfence;

    if (fetch_ready && vqm.o_fetch_valid) begin
      take_grant();
    end

    if (qctl_ready && vif.o_qctl_valid) begin
      int q = vif.o_qctl_qid;
      if (vif.o_qctl_op == QCTL_ENABLE) begin
        enabled[q] = 1;
        fenced[q] = 0;
        epoch[q] = vif.o_qctl_epoch;
        axi_check.note_enable(q);
      end else begin
        fenced[q] = 1;
        fence_pending[q]++;
      end
    end

    if (fack_valid && vif.o_fack_ready) begin
      void'(fack_queue.pop_front());
      fack_valid = 0;
      fence_acks++;
    end

    if (fret_valid && vqm.o_fret_ready) begin
      int pq = fret_queue.pop_front();
      fret_valid = 0;
      open_grants[pq]--;
      returns++;
    end

    if (ins_valid && vif.o_ins_ready) begin
      rsp_wait.push_back(ins_cmd);
      ins_valid = 0;
      ins_cmd = null;
      inserts++;
    end
    if (vif.o_ins_rsp_valid) begin
      if (rsp_wait.size() == 0) begin
        sqs_tb_log::error("insert response with no insert outstanding");
      end else begin
        sqs_cmd cmd = rsp_wait.pop_front();
        if (vif.o_ins_rsp_sqid != cmd.sqid || vif.o_ins_rsp_cid != cmd.cid) begin
          sqs_tb_log::error($sformatf("insert response for SQ %0d CID 0x%0h, expected SQ %0d CID 0x%0h",
                                      vif.o_ins_rsp_sqid, vif.o_ins_rsp_cid, cmd.sqid, cmd.cid));
        end
        if (vif.o_ins_rsp_ok) begin
          cmd.accepted = 1'b1;
          cmd.tag = vif.o_ins_rsp_tag;
          cmd.gen = vif.o_ins_rsp_gen;
          ledger.note_accepted(cmd);
          axi_check.note_alloc(cmd.tag, cmd.sqid, now);
          cp.accept(cmd);
        end else begin
          refused++;
          ledger.note_refused(cmd);
          lost(cmd.sqid, cmd.cid);
        end
      end
    end

    while (port.finished.size() > 0) begin
      sqs_burst burst = port.finished.pop_front();
      if (by_serial.exists(burst.cookie)) begin
        by_serial[burst.cookie].read_done = 1'b1;
        by_serial.delete(burst.cookie);
      end
    end
    foreach (grants[i]) begin
      if (!grants[i].read_done && !by_serial.exists(grants[i].serial) && grants[i].due <= now) begin
        grants[i].read_done = 1'b1;
      end
    end
  endfunction

  // entries of the oldest grant go out in order; an entry of a fenced SQ is dropped
  function void next_entry();
    vqm_grant grant;
    if (ins_valid || grants.size() == 0 || !grants[0].read_done) begin
      return;
    end
    grant = grants[0];
    while (grant.next < grant.count && !ins_valid) begin
      int index = (grant.first + grant.next) % 65536;
      int cid = mem.sq[grant.pq].exists(index) ? mem.sq[grant.pq][index] : 0;
      grant.next++;
      entries_read++;
      if (fenced[grant.pq] || !enabled[grant.pq] || gfence || erst_req || rng.permille(vcfg.drop_permille)) begin
        grant.dropped++;
        dropped++;
        lost(grant.pq, cid);
      end else if (ledger.busy(grant.pq, cid)) begin
        sqs_tb_log::error($sformatf("SQ %0d entry %0d CID 0x%0h fetched while that CID is in flight", grant.pq,
                                    index, cid));
        grant.dropped++;
        dropped++;
      end else begin
        sqs_cmd cmd = new();
        cmd.serial = grant.serial * 16 + grant.next;
        cmd.sqid = grant.pq;
        cmd.cid = cid;
        cmd.epoch = epoch[grant.pq];
        // a stale epoch makes sqs_eru refuse the insert
        if (rng.permille(vcfg.bad_epoch_permille)) begin
          cmd.epoch = (epoch[grant.pq] + 1) % 16;
        end
        cmd.tag = -1;
        cmd.fetch_cycle = now;
        ledger.note_fetch(cmd);
        ins_cmd = cmd;
        ins_valid = 1;
        vif.i_ins_sqid <= QID_W'(cmd.sqid);
        vif.i_ins_cid <= CID_W'(cmd.cid);
        vif.i_ins_epoch <= EPOCH_W'(cmd.epoch);
        vif.i_ins_aer <= 1'b0;
      end
    end
    if (grant.next == grant.count && !ins_valid) begin
      fret_queue.push_back(grant.pq);
      vqm.i_fret_pq <= PQ_W'(grant.pq);
      vqm.i_fret_count <= GCNT_W'(grant.count);
      vqm.i_fret_dropped <= GCNT_W'(grant.dropped);
      void'(grants.pop_front());
    end
  endfunction

  function void drive();
    if (!fret_valid && fret_queue.size() == 0) begin
      next_entry();
    end
    if (!fret_valid && fret_queue.size() > 0 && !rng.percent(vcfg.fret_gap_pct)) begin
      fret_valid = 1;
    end

    // fence acknowledge once every grant of the SQ has returned
    foreach (fence_pending[q]) begin
      if (fence_pending[q] > 0 && open_grants[q] == 0 && !fret_pending(q)) begin
        fence_pending[q]--;
        fack_queue.push_back(q);
      end
    end
    if (!fack_valid && fack_queue.size() > 0) begin
      fack_valid = 1;
      vif.i_fack_qid <= QID_W'(fack_queue[0]);
    end

    if (!gfence) begin
      gfence_ack = 0;
    end else if (grants.size() == 0 && !ins_valid && fret_queue.size() == 0) begin
      gfence_ack = 1;
    end

    fetch_ready = rng.percent(vcfg.fetch_ready_pct);
    if (vcfg.fetch_period > 0) begin
      fetch_ready = now % vcfg.fetch_period == 0;
    end
    qctl_ready = !erst_req && rng.percent(cfg.qctl_ready_pct);
    vqm.i_fetch_ready <= fetch_ready;
    vqm.i_fret_valid <= fret_valid;
    vif.i_qctl_ready <= qctl_ready;
    vif.i_ins_valid <= ins_valid;
    vif.i_fack_valid <= fack_valid;
    vif.i_gfence_ack <= gfence_ack;
    port.drive();
    drive_handshake();
  endfunction

  function bit fret_pending(int q);
    foreach (fret_queue[i]) begin
      if (fret_queue[i] == q) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass
