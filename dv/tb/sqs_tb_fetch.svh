typedef class sqs_axi_check;
typedef class sqs_perf;

// SQ fetch engine
class sqs_fetch extends sqs_engine_base;
  sqs_cp cp;
  sqs_ledger ledger;
  sqs_axi_check axi_check;
  sqs_perf perf;

  bit enabled[NUM_Q];
  int epoch[NUM_Q];
  bit fenced[NUM_Q];
  int fence_pending[NUM_Q];
  int in_progress[NUM_Q];
  int next_cid[NUM_Q];

  sqs_cmd fetching[int unsigned];
  sqs_cmd local_fetch[$];
  longint local_due[$];
  sqs_cmd ins_queue[$];
  sqs_cmd rsp_wait[$];
  longint rsp_cycle[$];
  int fack_queue[$];
  longint fack_due[$];

  bit generate_on;
  bit gfence;
  bit gfence_ack;
  int gack_wait;
  bit qctl_ready;
  bit ins_valid;
  bit fack_valid;
  longint now;
  int unsigned serial;

  int fetched;
  int inserts;
  int refused;
  int fence_acks;
  int enables[NUM_Q];

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_axi_master port, sqs_cp cp,
               sqs_ledger ledger, longint unsigned seed);
    super.new(vif, cfg, port, ENG_FETCH, "FETCH", seed);
    this.cp = cp;
    this.ledger = ledger;
    serial = 1;
    foreach (next_cid[q]) begin
      next_cid[q] = 0;
    end
  endfunction

  virtual function void clear();
    foreach (enabled[q]) begin
      enabled[q] = 0;
      fenced[q] = 0;
      fence_pending[q] = 0;
      in_progress[q] = 0;
    end
    fetching.delete();
    local_fetch.delete();
    local_due.delete();
    ins_queue.delete();
    rsp_wait.delete();
    rsp_cycle.delete();
    while (fack_queue.size() > (fack_valid ? 1 : 0)) begin
      void'(fack_queue.pop_back());
      void'(fack_due.pop_back());
    end
  endfunction

  function void reset_all();
    fack_valid = 0;
    ins_valid = 0;
    qctl_ready = 0;
    gfence = 0;
    gfence_ack = 0;
    fack_queue.delete();
    fack_due.delete();
    reset();
  endfunction

  virtual function void on_quiesce();
  endfunction

  virtual function bit drained();
    return port.idle() && fetching.num() == 0 && local_fetch.size() == 0 && ins_queue.size() == 0
        && rsp_wait.size() == 0;
  endfunction

  function bit nothing_in_progress();
    return fetching.num() == 0 && local_fetch.size() == 0 && ins_queue.size() == 0
        && (!cfg.fack_after_rsp || rsp_wait.size() == 0);
  endfunction

  function int pick_cid(int q);
    int cid = next_cid[q];
    while (ledger.busy(q, cid)) begin
      cid = (cid + 1) % 65536;
    end
    next_cid[q] = (cid + 1) % 65536;
    return cid;
  endfunction

  function sqs_cmd new_cmd(int q, bit aer);
    sqs_cmd cmd = new();
    cmd.serial = serial++;
    cmd.sqid = q;
    cmd.cid = pick_cid(q);
    cmd.epoch = epoch[q];
    cmd.aer = aer;
    cmd.tag = -1;
    cmd.fetch_cycle = now;
    ledger.note_fetch(cmd);
    in_progress[q]++;
    fetched++;
    return cmd;
  endfunction

  function bit eligible(int q);
    return enabled[q] && !fenced[q] && ledger.count_sq(q) < cfg.sq_depth;
  endfunction

  function void start_fetch();
    int q = -1;
    if (rng.percent(cfg.admin_pct) && eligible(0)) begin
      q = 0;
    end else if (NUM_Q > 1) begin
      int start = 1 + rng.below(NUM_Q - 1);
      for (int i = 0; i < NUM_Q - 1 && q < 0; i++) begin
        int candidate = 1 + (start - 1 + i) % (NUM_Q - 1);
        if (eligible(candidate)) begin
          q = candidate;
        end
      end
    end
    if (q >= 0) begin
      void'(start_fetch_on(q));
    end
  endfunction

  // one fetch on a chosen SQ, for tests that pace each queue themselves
  function bit start_fetch_on(int q);
    sqs_cmd cmd;
    if (!enabled[q] || fenced[q] || gfence || qsc_req || erst_req) begin
      return 1'b0;
    end
    cmd = new_cmd(q, 1'b0);
    if (cfg.fetch_axi) begin
      sqs_burst burst = new();
      burst.id = q;
      burst.len = 1;
      burst.cookie = cmd.serial;
      fetching[cmd.serial] = cmd;
      port.push(burst);
    end else begin
      local_fetch.push_back(cmd);
      local_due.push_back(now + cfg.fetch_latency);
    end
    return 1'b1;
  endfunction

  // a fetch that returns after its SQ was fenced can be held back to widen the window
  // in which a half-done fetch meets the fence
  function void fetched_one(sqs_cmd cmd);
    if ((fenced[cmd.sqid] || gfence) && cfg.fenced_insert_delay > 0 && !cmd.insert_delayed) begin
      cmd.insert_delayed = 1'b1;
      local_fetch.push_back(cmd);
      local_due.push_back(now + cfg.fenced_insert_delay);
    end else begin
      ins_queue.push_back(cmd);
    end
  endfunction

  function void sample(longint cycle);
    now = cycle;
    sample_handshake();
    gfence = vif.o_gfence;

    // queue control
    if (qctl_ready && vif.o_qctl_valid) begin
      int q = vif.o_qctl_qid;
      if (q >= NUM_Q) begin
        sqs_tb_log::error($sformatf("queue control for QID %0d", q));
      end else if (vif.o_qctl_op == QCTL_ENABLE) begin
        enabled[q] = 1;
        fenced[q] = 0;
        epoch[q] = vif.o_qctl_epoch;
        enables[q]++;
        axi_check.note_enable(q);
        if (q == 0 && cfg.aer) begin
          ins_queue.push_back(new_cmd(0, 1'b1));
        end
      end else begin
        fenced[q] = 1;
        fence_pending[q]++;
      end
    end

    // fence acknowledge
    if (fack_valid && vif.o_fack_ready) begin
      perf.note_fence_ack(fack_queue[0], now);
      void'(fack_queue.pop_front());
      void'(fack_due.pop_front());
      fack_valid = 0;
      fence_acks++;
    end

    // insert and its response
    if (ins_valid && vif.o_ins_ready) begin
      sqs_cmd cmd = ins_queue.pop_front();
      cmd.insert_cycle = now;
      rsp_wait.push_back(cmd);
      rsp_cycle.push_back(now);
      ins_valid = 0;
      inserts++;
      if (!cfg.fack_after_rsp) begin
        in_progress[cmd.sqid]--;
      end
    end
    if (vif.o_ins_rsp_valid) begin
      if (rsp_wait.size() == 0) begin
        sqs_tb_log::error("insert response with no insert outstanding");
      end else begin
        sqs_cmd cmd = rsp_wait.pop_front();
        longint taken = rsp_cycle.pop_front();
        if (now - taken > 4) begin
          sqs_tb_log::error($sformatf("insert response %0d cycles after its insert", now - taken));
        end
        if (vif.o_ins_rsp_sqid != cmd.sqid || vif.o_ins_rsp_cid != cmd.cid) begin
          sqs_tb_log::error($sformatf("insert response for SQ %0d CID 0x%0h, expected SQ %0d CID 0x%0h",
                                      vif.o_ins_rsp_sqid, vif.o_ins_rsp_cid, cmd.sqid, cmd.cid));
        end
        if (cfg.fack_after_rsp) begin
          in_progress[cmd.sqid]--;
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
        end
      end
    end

    // fetch reads that have returned
    while (port.finished.size() > 0) begin
      sqs_burst burst = port.finished.pop_front();
      if (fetching.exists(burst.cookie)) begin
        fetched_one(fetching[burst.cookie]);
        fetching.delete(burst.cookie);
      end
    end
    while (local_fetch.size() > 0 && local_due[0] <= now) begin
      fetched_one(local_fetch.pop_front());
      void'(local_due.pop_front());
    end
  endfunction

  function void drive();
    // fence acknowledges once nothing of the SQ is in progress
    foreach (fence_pending[q]) begin
      if (fence_pending[q] > 0 && in_progress[q] == 0) begin
        fence_pending[q]--;
        fack_queue.push_back(q);
        fack_due.push_back(now + rng.range(0, cfg.fack_delay_max));
      end
    end
    if (!fack_valid && fack_queue.size() > 0 && fack_due[0] <= now) begin
      fack_valid = 1;
      vif.i_fack_qid <= QID_W'(fack_queue[0]);
    end

    if (!gfence) begin
      gfence_ack = 0;
      gack_wait = rng.range(0, cfg.gack_delay_max);
    end else if (!gfence_ack && nothing_in_progress()) begin
      if (gack_wait > 0) begin
        gack_wait--;
      end else begin
        gfence_ack = 1;
      end
    end

    if (generate_on && !gfence && !qsc_req && !erst_req && rng.percent(cfg.fetch_pct)
        && fetching.num() + local_fetch.size() < cfg.fetch_max) begin
      start_fetch();
    end

    if (!ins_valid && ins_queue.size() > 0 && !rng.percent(cfg.ins_gap_pct)) begin
      sqs_cmd cmd = ins_queue[0];
      ins_valid = 1;
      vif.i_ins_sqid <= QID_W'(cmd.sqid);
      vif.i_ins_cid <= CID_W'(cmd.cid);
      vif.i_ins_epoch <= EPOCH_W'(cmd.epoch);
      vif.i_ins_aer <= cmd.aer;
    end

    qctl_ready = !erst_req && rng.percent(cfg.qctl_ready_pct);
    vif.i_qctl_ready <= qctl_ready;
    vif.i_ins_valid <= ins_valid;
    vif.i_fack_valid <= fack_valid;
    vif.i_gfence_ack <= gfence_ack;
    port.drive();
    drive_handshake();
  endfunction
endclass
