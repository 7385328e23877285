class tag_knobs;
  rand int unsigned insert_rate;
  rand int unsigned desc_rate;
  rand int unsigned cpl_rate;
  rand int unsigned early_cpl;
  rand int unsigned late_desc;
  rand int unsigned abort_rate;
  rand int unsigned stale_rate;
  rand int unsigned wrong_engine;
  rand int unsigned bad_insert;
  rand int unsigned err_rate;
  rand int unsigned flush_rate;
  rand int unsigned aer_rate;
  rand int unsigned delete_rate;
  rand int unsigned find_rate;
  rand int unsigned hold_rate;
  rand int unsigned gfence_rate;
  rand int unsigned ready_edesc;
  rand int unsigned ready_done;
  rand int unsigned ready_cancel;
  rand int unsigned ready_rel;
  rand int unsigned ready_cqe;
  rand int unsigned latency;
  rand int unsigned queues;
  rand int unsigned max_descs;

  // percent per cycle unless named per mille or per 10,000
  constraint rates_c {
    insert_rate inside {[20 : 90]};
    desc_rate inside {[10 : 60]};
    cpl_rate inside {[20 : 90]};
    early_cpl inside {[0 : 20]};
    late_desc inside {[0 : 10]};
    abort_rate inside {[0 : 30]};
    stale_rate inside {[0 : 15]};
    wrong_engine inside {[0 : 20]};
    bad_insert inside {[0 : 10]};
    err_rate inside {[0 : 40]};
    flush_rate inside {[0 : 20]};
    aer_rate inside {[0 : 10]};
    delete_rate inside {[0 : 40]};
    find_rate inside {[0 : 40]};
    hold_rate inside {[0 : 10]};
    gfence_rate inside {[0 : 5]};
    latency inside {[1 : 60]};
    max_descs inside {[1 : 6]};
  }

  constraint ready_c {
    ready_edesc inside {[30 : 100]};
    ready_done inside {[30 : 100]};
    ready_cancel inside {[30 : 100]};
    ready_rel inside {[30 : 100]};
    ready_cqe inside {[30 : 100]};
  }

  constraint queues_c {queues inside {[1 : NUM_Q]};}

  function string text();
    return $sformatf(
        "knobs: insert %0d%% desc %0d%% cpl %0d%% early %0d%% abort %0d/1000 stale %0d%% wrong engine %0d/1000 bad insert %0d%% err %0d/1000 flush %0d/1000 delete %0d/10000 find %0d/10000 hold %0d/10000 gfence %0d/10000 ready %0d/%0d/%0d/%0d/%0d latency %0d queues %0d",
        insert_rate,
        desc_rate,
        cpl_rate,
        early_cpl,
        abort_rate,
        stale_rate,
        wrong_engine,
        bad_insert,
        err_rate,
        flush_rate,
        delete_rate,
        find_rate,
        hold_rate,
        gfence_rate,
        ready_edesc,
        ready_done,
        ready_cancel,
        ready_rel,
        ready_cqe,
        latency,
        queues
    );
  endfunction
endclass

// ready with bursts of stalls; a stall never lasts more than 24 cycles
class tag_ready;
  int unsigned percent = 100;
  bit force_on;
  bit force_off;
  bit value;
  int low_run;
  int mode;

  function bit next();
    if (force_off) begin
      value = 1'b0;
      return value;
    end
    if (force_on) begin
      value = 1'b1;
      return value;
    end
    if ($urandom_range(0, 31) == 0) begin
      mode = $urandom_range(0, 2);
    end
    case (mode)
      0: value = $urandom_range(0, 99) < percent;
      1: value = 1'b1;
      default: value = ($urandom_range(0, 99) < percent / 2);
    endcase
    low_run = value ? 0 : low_run + 1;
    if (low_run > 24) begin
      value   = 1'b1;
      low_run = 0;
    end
    return value;
  endfunction
endclass

// neighbors' view of a command
class tag_cmd;
  int tag;
  int gen;
  int sqid;
  int cid;
  int epoch;
  bit aer;
  int engine = -1;
  int descs;
  int forwarded;
  int dones;
  longint last_desc;
  bit cpl_sent;
  bit released;
  bit ended;
  bit completed;
  int status_seen = -1;
  int cause_seen = -1;
  longint born;
endclass

class tag_req;
  op_kind_e kind;
  int engine;
  int tag;
  int gen;
  int sqid;
  int cid;
  int epoch;
  int status;
  logic [DESC_W-1:0] payload;
  bit flushed;
  bit err;
  bit aer;
  cause_e cause;
  tag_cmd cmd;
  bit stale;
  bit answered;
  bit accepted;
  longint taken = -1;
endclass

class tag_shared;
  tag_log log;
  tag_knobs knobs;
  tag_sample now;
  longint cycle;
  bit random_on;
  bit stop;
  bit freeze[NUM_Q];
  bit freeze_inserts;
  bit busy[NUM_Q];
  bit insert_busy;
  longint last_take[NUM_Q];
  longint last_insert;
  longint next_payload;

  function bit chance(int unsigned rate, int unsigned scale);
    return $urandom_range(0, scale - 1) < rate;
  endfunction
endclass

// queue contexts; every change waits until no request of its queue is near the pipeline
class tag_change;
  int sqid;
  bit all_queues;
  qstate_e state;
  bit set_state;
  bit fence_ack;
  bit create;
  int cqid;
  bit gfence;
  int stage;
  longint mark;
  bit done;
endclass

class tag_context;
  tag_shared shared;
  qstate_e state[NUM_Q];
  int epoch[NUM_Q];
  int cqid[NUM_Q];
  bit fenced[NUM_Q];
  bit gfence_acked;
  int cause_status[NUM_CAUSE];
  tag_change changes[$];
  longint gfence_until;

  localparam int SETTLE = 4;

  function new(tag_shared shared);
    this.shared = shared;
  endfunction

  function void reset(bit all_active);
    for (int s = 0; s < NUM_Q; s++) begin
      state[s]  = all_active ? Q_ACTIVE : Q_IDLE;
      epoch[s]  = $urandom_range(0, MAX_GEN - 1);
      cqid[s]   = $urandom_range(0, NUM_Q - 1);
      fenced[s] = 1'b0;
    end
    gfence_acked = 1'b0;
    changes.delete();
  endfunction

  // statuses of the abort causes are kept apart from the command processor's, which are below 8000
  function void pick_statuses();
    foreach (cause_status[c]) begin
      cause_status[c] = 16'h8000 | (c << 12) | $urandom_range(0, 16'h0fff);
    end
  endfunction

  function tag_change request(int sqid);
    tag_change change = new();
    change.sqid = sqid;
    changes.push_back(change);
    return change;
  endfunction

  function tag_change set_state(int sqid, qstate_e value);
    tag_change change = request(sqid);
    change.set_state = 1'b1;
    change.state = value;
    return change;
  endfunction

  function tag_change fence_ack(int sqid);
    tag_change change = request(sqid);
    change.fence_ack = 1'b1;
    return change;
  endfunction

  function tag_change create(int sqid, int new_cqid);
    tag_change change = request(sqid);
    change.create = 1'b1;
    change.cqid   = new_cqid;
    return change;
  endfunction

  function tag_change set_gfence(bit value);
    tag_change change = request(0);
    change.all_queues = 1'b1;
    change.gfence = value;
    return change;
  endfunction

  function bit settled(tag_change change);
    if (change.all_queues) begin
      return !shared.insert_busy && shared.cycle - shared.last_insert >= SETTLE;
    end
    return !shared.busy[change.sqid] && shared.cycle - shared.last_take[change.sqid] >= SETTLE;
  endfunction

  function void step();
    tag_change change;
    if (shared.random_on && !shared.stop && changes.size() == 0) begin
      if (!gfence_acked && shared.chance(shared.knobs.gfence_rate, 10000)) begin
        void'(set_gfence(1'b1));
        gfence_until = shared.cycle + $urandom_range(20, 300);
      end else if (gfence_acked && shared.cycle > gfence_until) begin
        void'(set_gfence(1'b0));
      end
    end
    if (changes.size() == 0) begin
      return;
    end
    change = changes[0];
    case (change.stage)
      0: begin
        if (change.all_queues) begin
          shared.freeze_inserts = 1'b1;
        end else begin
          shared.freeze[change.sqid] = 1'b1;
        end
        change.mark  = shared.cycle;
        change.stage = 1;
      end
      1: begin
        if (shared.cycle > change.mark && settled(change)) begin
          apply(change);
          change.mark  = shared.cycle;
          change.stage = 2;
        end
      end
      default: begin
        if (shared.cycle - change.mark >= SETTLE) begin
          if (change.all_queues) begin
            shared.freeze_inserts = 1'b0;
          end else begin
            shared.freeze[change.sqid] = 1'b0;
          end
          change.done = 1'b1;
          void'(changes.pop_front());
        end
      end
    endcase
  endfunction

  function void apply(tag_change change);
    int s = change.sqid;
    if (change.all_queues) begin
      gfence_acked = change.gfence;
    end else if (change.set_state) begin
      state[s] = change.state;
    end else if (change.fence_ack) begin
      epoch[s]  = (epoch[s] + 1) % MAX_GEN;
      fenced[s] = 1'b1;
    end else if (change.create) begin
      state[s]  = Q_ACTIVE;
      fenced[s] = 1'b0;
      cqid[s]   = change.cqid;
    end
  endfunction

  function bit takes_inserts(int sqid);
    return state[sqid] inside {Q_ACTIVE, Q_DRAINING} && !fenced[sqid] && !gfence_acked;
  endfunction

  function void drive(tag_inputs pins);
    for (int s = 0; s < NUM_Q; s++) begin
      pins.sq_state[s]  = state[s];
      pins.sq_epoch[s]  = EPOCH_W'(epoch[s]);
      pins.sq_cqid[s]   = QID_W'(cqid[s]);
      pins.sq_fenced[s] = fenced[s];
    end
    pins.gfence_acked = gfence_acked;
    for (int c = 0; c < NUM_CAUSE; c++) begin
      pins.cause_status[c] = STATUS_W'(cause_status[c]);
    end
  endfunction
endclass

// SQ fetch engine
class tag_fetch;
  tag_shared shared;
  tag_context qctx;
  mailbox #(tag_cmd) to_cp;
  tag_req queue[$];
  tag_req waiting[$];
  bit cid_busy[longint];
  int taken;
  int accepted;
  int refused;

  function new(tag_shared shared, tag_context qctx);
    this.shared = shared;
    this.qctx = qctx;
    to_cp = new();
  endfunction

  function void reset();
    queue.delete();
    waiting.delete();
    cid_busy.delete();
  endfunction

  function longint key(int sqid, int cid);
    return longint'(sqid) << 16 | longint'(cid);
  endfunction

  function int free_cid(int sqid);
    int cid = $urandom_range(0, 16'hffff);
    while (cid_busy.exists(
        key(sqid, cid)
    )) begin
      cid = (cid + 1) & 16'hffff;
    end
    return cid;
  endfunction

  function tag_req push(int sqid, int cid, int epoch, bit aer);
    tag_req req = new();
    req.sqid = sqid;
    req.cid = cid;
    req.epoch = epoch;
    req.aer = aer;
    cid_busy[key(sqid, cid)] = 1'b1;
    queue.push_back(req);
    return req;
  endfunction

  function tag_req push_good(int sqid);
    return push(sqid, free_cid(sqid), qctx.epoch[sqid], shared.chance(shared.knobs.aer_rate, 100));
  endfunction

  function void completed(int sqid, int cid);
    cid_busy.delete(key(sqid, cid));
  endfunction

  function void update(tag_sample now);
    if (now.ins_valid && now.ins_ready) begin
      tag_req req = queue.pop_front();
      req.taken = shared.cycle;
      waiting.push_back(req);
      shared.last_take[req.sqid] = shared.cycle;
      shared.last_insert = shared.cycle;
      taken++;
    end
    if (now.rsp_valid && waiting.size() != 0) begin
      tag_req req = waiting.pop_front();
      req.answered = 1'b1;
      req.accepted = now.rsp_ok;
      if (now.rsp_ok) begin
        tag_cmd cmd = new();
        cmd.tag   = now.rsp_tag;
        cmd.gen   = now.rsp_gen;
        cmd.sqid  = req.sqid;
        cmd.cid   = req.cid;
        cmd.epoch = req.epoch;
        cmd.aer   = req.aer;
        cmd.born  = shared.cycle;
        req.cmd   = cmd;
        void'(to_cp.try_put(cmd));
        accepted++;
      end else begin
        completed(req.sqid, req.cid);
        refused++;
      end
    end
  endfunction

  function void make_requests();
    int candidates[$];
    int sqid;
    if (!shared.random_on || shared.stop || queue.size() != 0 || shared.freeze_inserts) begin
      return;
    end
    if (!shared.chance(shared.knobs.insert_rate, 100)) begin
      return;
    end
    for (int s = 0; s < shared.knobs.queues; s++) begin
      if (!shared.freeze[s] && (qctx.takes_inserts(
              s
          ) || shared.chance(
              shared.knobs.bad_insert, 100
          ))) begin
        candidates.push_back(s);
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    sqid = candidates[$urandom_range(0, candidates.size()-1)];
    if (shared.chance(shared.knobs.bad_insert, 100)) begin
      void'(push(sqid, free_cid(sqid), (qctx.epoch[sqid] + $urandom_range(0, 1)) % MAX_GEN, 1'b0));
    end else begin
      void'(push_good(sqid));
    end
  endfunction

  function void mark_busy();
    if (queue.size() != 0) begin
      shared.busy[queue[0].sqid] = 1'b1;
      shared.insert_busy = 1'b1;
    end
  endfunction

  function void drive(tag_inputs pins);
    if (queue.size() != 0) begin
      pins.ins_valid = 1'b1;
      pins.ins_sqid  = QID_W'(queue[0].sqid);
      pins.ins_cid   = CID_W'(queue[0].cid);
      pins.ins_epoch = EPOCH_W'(queue[0].epoch);
      pins.ins_aer   = queue[0].aer;
    end else begin
      pins.ins_valid = 1'b0;
    end
  endfunction
endclass

// data engine
class tag_engine;
  tag_shared shared;
  int index;
  tag_req held[$];
  longint due[$];
  tag_req queue[$];
  tag_ready edesc_ready;
  tag_ready cancel_ready;
  bit hold;
  bit paused;
  int reports;
  int received;

  function new(tag_shared shared, int index);
    this.shared  = shared;
    this.index   = index;
    edesc_ready  = new();
    cancel_ready = new();
  endfunction

  function void reset();
    held.delete();
    due.delete();
    queue.delete();
    hold = 1'b0;
  endfunction

  function tag_req report(int tag, int gen, bit flushed, bit err);
    tag_req req = new();
    req.kind = KIND_DONE;
    req.engine = index;
    req.tag = tag;
    req.gen = gen;
    req.flushed = flushed;
    req.err = err;
    queue.push_back(req);
    return req;
  endfunction

  function tag_req report_next(bit flushed, bit err);
    tag_req desc;
    if (held.size() == 0) begin
      return null;
    end
    desc = held.pop_front();
    void'(due.pop_front());
    return report(desc.tag, desc.gen, flushed || desc.flushed, err);
  endfunction

  function void update(tag_sample now);
    if (now.edone_valid[index] && now.edone_ready[index]) begin
      tag_req req = queue.pop_front();
      req.taken = shared.cycle;
      reports++;
    end
    if (now.edesc_valid[index] && now.edesc_ready[index]) begin
      tag_req desc = new();
      desc.tag = now.edesc_tag[index];
      desc.gen = now.edesc_gen[index];
      desc.flushed = hold;
      held.push_back(desc);
      received++;
      due.push_back(shared.cycle + $urandom_range(1, shared.knobs.latency));
    end
    if (now.cancel_valid[index] && now.cancel_ready[index]) begin
      foreach (held[i]) begin
        if (held[i].tag == now.cancel_tag[index] && held[i].gen == now.cancel_gen[index]) begin
          held[i].flushed = 1'b1;
          if (due[i] > shared.cycle + 3) begin
            due[i] = shared.cycle + $urandom_range(0, 3);
          end
        end
      end
    end
    if (hold) begin
      foreach (held[i]) begin
        held[i].flushed = 1'b1;
      end
    end
  endfunction

  function void make_requests(tag_cmd history[$]);
    if (paused || queue.size() != 0) begin
      return;
    end
    if (shared.random_on && !shared.stop && history.size() != 0 && shared.chance(
            shared.knobs.stale_rate, 4000
        )) begin
      tag_cmd old = history[$urandom_range(0, history.size()-1)];
      void'(report(old.tag, old.gen, $urandom_range(0, 1), 1'b0));
      return;
    end
    if (held.size() != 0 && (due[0] <= shared.cycle || hold)) begin
      bit flushed = shared.chance(shared.knobs.flush_rate, 1000);
      bit err = shared.chance(shared.knobs.err_rate, 1000);
      void'(report_next(flushed, err));
    end
  endfunction

  function bit idle();
    return held.size() == 0 && queue.size() == 0;
  endfunction

  function void drive(tag_inputs pins);
    pins.edesc_ready[index] = edesc_ready.next();
    pins.cancel_ready[index] = cancel_ready.next();
    pins.de_hold[index] = hold;
    if (queue.size() != 0) begin
      pins.edone_valid[index] = 1'b1;
      pins.edone_tag[index] = TAG_W'(queue[0].tag);
      pins.edone_gen[index] = GEN_W'(queue[0].gen);
      pins.edone_flushed[index] = queue[0].flushed;
      pins.edone_err[index] = queue[0].err;
    end else begin
      pins.edone_valid[index] = 1'b0;
    end
  endfunction
endclass

// command processor
class tag_cp;
  tag_shared shared;
  tag_context qctx;
  tag_fetch fetch;
  mailbox #(tag_cmd) from_fetch;
  tag_cmd cmds[$];
  tag_cmd current[NUM_TAGS];
  tag_cmd by_key[longint];
  tag_cmd history[$];
  tag_req desc_queue[NUM_DE][$];
  tag_req cpl_queue[$];
  tag_ready done_ready[NUM_DE];
  tag_ready rel_ready;
  tag_ready cqe_ready;

  function new(tag_shared shared, tag_context qctx, tag_fetch fetch);
    this.shared = shared;
    this.qctx   = qctx;
    this.fetch  = fetch;
    from_fetch  = fetch.to_cp;
    foreach (done_ready[d]) begin
      done_ready[d] = new();
    end
    rel_ready = new();
    cqe_ready = new();
  endfunction

  function void reset();
    tag_cmd cmd;
    while (from_fetch.try_get(
        cmd
    )) begin
    end
    cmds.delete();
    by_key.delete();
    history.delete();
    foreach (current[t]) begin
      current[t] = null;
    end
    foreach (desc_queue[d]) begin
      desc_queue[d].delete();
    end
    cpl_queue.delete();
  endfunction

  function void finish(tag_cmd cmd);
    if (cmd.ended) begin
      return;
    end
    cmd.ended = 1'b1;
    foreach (cmds[i]) begin
      if (cmds[i] == cmd) begin
        cmds.delete(i);
        break;
      end
    end
    by_key.delete(fetch.key(cmd.sqid, cmd.cid));
    history.push_back(cmd);
    if (history.size() > 64) begin
      void'(history.pop_front());
    end
  endfunction

  function tag_req desc(tag_cmd cmd, int engine);
    tag_req req = new();
    req.kind = KIND_DESC;
    req.engine = engine;
    req.cmd = cmd;
    req.tag = cmd.tag;
    req.gen = cmd.gen;
    req.sqid = cmd.sqid;
    req.epoch = cmd.epoch;
    req.payload = {$urandom, $urandom, shared.next_payload};
    shared.next_payload++;
    if (cmd.engine < 0) begin
      cmd.engine = engine;
    end
    desc_queue[engine].push_back(req);
    return req;
  endfunction

  function tag_req cpl(tag_cmd cmd, int status);
    tag_req req = new();
    req.kind = KIND_CPL;
    req.cmd = cmd;
    req.tag = cmd.tag;
    req.gen = cmd.gen;
    req.sqid = cmd.sqid;
    req.cid = cmd.cid;
    req.epoch = cmd.epoch;
    req.status = status;
    cmd.cpl_sent = 1'b1;
    cpl_queue.push_back(req);
    return req;
  endfunction

  function int pick_status();
    return $urandom_range(0, 16'h7fff);
  endfunction

  // stale request
  function void make_stale(tag_req req);
    tag_cmd old;
    case ($urandom_range(
        0, 4
    ))
      0: req.gen = (req.gen + MAX_GEN - $urandom_range(1, 3)) % MAX_GEN;
      1: req.epoch = (req.epoch + 1) % MAX_GEN;
      2: req.sqid = (req.sqid + 1) % NUM_Q;
      3: req.cid = req.cid ^ 1;
      default: begin
        if (history.size() != 0) begin
          old = history[$urandom_range(0, history.size()-1)];
          req.tag = old.tag;
          req.gen = old.gen;
          req.sqid = old.sqid;
          req.cid = old.cid;
          req.epoch = old.epoch;
        end else begin
          req.gen = (req.gen + MAX_GEN - 1) % MAX_GEN;
        end
      end
    endcase
    req.stale = 1'b1;
  endfunction

  function tag_cmd pick(bit for_cpl, int engine);
    if (cmds.size() == 0) begin
      return null;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      tag_cmd cmd = cmds[$urandom_range(0, cmds.size()-1)];
      if (cmd.released || shared.freeze[cmd.sqid]) begin
        continue;
      end
      if (for_cpl) begin
        // descriptors the table dropped never come back, so wait only for those it forwarded
        bit data_done = cmd.dones >= cmd.forwarded && shared.cycle - cmd.last_desc > 8;
        bit overdue = shared.cycle - cmd.born > 4000;
        if (!cmd.cpl_sent && (data_done || overdue || shared.chance(
                shared.knobs.early_cpl, 100
            ))) begin
          return cmd;
        end
      end else begin
        bit engine_ok = cmd.engine < 0 || cmd.engine == engine || shared.chance(
            shared.knobs.wrong_engine, 1000
        );
        bit phase_ok = !cmd.cpl_sent || shared.chance(shared.knobs.late_desc, 100);
        if (engine_ok && phase_ok && cmd.descs < shared.knobs.max_descs) begin
          return cmd;
        end
      end
    end
    return null;
  endfunction

  function void update(tag_sample now);
    tag_cmd cmd;
    while (from_fetch.try_get(
        cmd
    )) begin
      cmds.push_back(cmd);
      current[cmd.tag] = cmd;
      by_key[fetch.key(cmd.sqid, cmd.cid)] = cmd;
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (now.desc_valid[d] && now.desc_ready[d]) begin
        tag_req req = desc_queue[d].pop_front();
        req.taken = shared.cycle;
        shared.last_take[req.sqid%NUM_Q] = shared.cycle;
        if (!req.stale && req.cmd != null) begin
          req.cmd.descs++;
          req.cmd.last_desc = shared.cycle;
        end
      end
      if (now.edesc_valid[d] && now.edesc_ready[d]) begin
        cmd = current[now.edesc_tag[d]];
        if (cmd != null && cmd.gen == now.edesc_gen[d]) begin
          cmd.forwarded++;
        end
      end
      if (now.done_valid[d] && now.done_ready[d]) begin
        cmd = current[now.done_tag[d]];
        if (cmd != null && cmd.gen == now.done_gen[d]) begin
          cmd.dones++;
        end
      end
    end
    if (now.cpl_valid && now.cpl_ready) begin
      tag_req req = cpl_queue.pop_front();
      req.taken = shared.cycle;
      shared.last_take[req.sqid%NUM_Q] = shared.cycle;
    end
    if (now.rel_valid && now.rel_ready) begin
      cmd = current[now.rel_tag];
      if (cmd != null && cmd.gen == now.rel_gen) begin
        cmd.released   = 1'b1;
        cmd.cause_seen = now.rel_cause;
      end
    end
    if (now.cqe_valid && now.cqe_ready) begin
      longint key = fetch.key(now.cqe_sqid, now.cqe_cid);
      if (by_key.exists(key)) begin
        by_key[key].completed   = 1'b1;
        by_key[key].status_seen = now.cqe_status;
        finish(by_key[key]);
      end
      fetch.completed(now.cqe_sqid, now.cqe_cid);
    end
  endfunction

  function void make_requests();
    if (!shared.random_on || shared.stop) begin
      return;
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (desc_queue[d].size() == 0 && shared.chance(shared.knobs.desc_rate, 100)) begin
        tag_cmd cmd = pick(1'b0, d);
        if (cmd != null) begin
          tag_req req = desc(cmd, d);
          if (shared.chance(shared.knobs.stale_rate, 100)) begin
            make_stale(req);
          end
        end
      end
    end
    if (cpl_queue.size() == 0 && shared.chance(shared.knobs.cpl_rate, 100)) begin
      tag_cmd cmd = pick(1'b1, 0);
      if (cmd != null) begin
        tag_req req = cpl(cmd, pick_status());
        if (shared.chance(shared.knobs.stale_rate, 100)) begin
          make_stale(req);
          cmd.cpl_sent = 1'b0;
        end
      end
    end
  endfunction

  function void mark_busy();
    foreach (desc_queue[d]) begin
      if (desc_queue[d].size() != 0) begin
        shared.busy[desc_queue[d][0].sqid%NUM_Q] = 1'b1;
      end
    end
    if (cpl_queue.size() != 0) begin
      shared.busy[cpl_queue[0].sqid%NUM_Q] = 1'b1;
    end
  endfunction

  function tag_cmd find_cmd(int sqid);
    tag_cmd found[$];
    foreach (cmds[i]) begin
      if (cmds[i].sqid == sqid && !cmds[i].released) begin
        found.push_back(cmds[i]);
      end
    end
    return (found.size() == 0) ? null : found[$urandom_range(0, found.size()-1)];
  endfunction

  function void drive(tag_inputs pins);
    for (int d = 0; d < NUM_DE; d++) begin
      if (desc_queue[d].size() != 0) begin
        tag_req req = desc_queue[d][0];
        pins.desc_valid[d] = 1'b1;
        pins.desc_tag[d] = TAG_W'(req.tag);
        pins.desc_gen[d] = GEN_W'(req.gen);
        pins.desc_sqid[d] = QID_W'(req.sqid);
        pins.desc_epoch[d] = EPOCH_W'(req.epoch);
        pins.desc_payload[d] = req.payload;
      end else begin
        pins.desc_valid[d] = 1'b0;
      end
      pins.done_ready[d] = done_ready[d].next();
    end
    if (cpl_queue.size() != 0) begin
      tag_req req = cpl_queue[0];
      pins.cpl_valid = 1'b1;
      pins.cpl_tag = TAG_W'(req.tag);
      pins.cpl_gen = GEN_W'(req.gen);
      pins.cpl_sqid = QID_W'(req.sqid);
      pins.cpl_cid = CID_W'(req.cid);
      pins.cpl_epoch = EPOCH_W'(req.epoch);
      pins.cpl_status = STATUS_W'(req.status);
    end else begin
      pins.cpl_valid = 1'b0;
    end
    pins.rel_ready = rel_ready.next();
    pins.cqe_ready = cqe_ready.next();
  endfunction
endclass

// event handling
class tag_events;
  tag_shared shared;
  tag_cp cp;
  tag_req queue[$];

  function new(tag_shared shared, tag_cp cp);
    this.shared = shared;
    this.cp = cp;
  endfunction

  function void reset();
    queue.delete();
  endfunction

  function tag_req abort(int tag, int gen, cause_e cause);
    tag_req req = new();
    req.kind  = KIND_ABORT;
    req.tag   = tag;
    req.gen   = gen;
    req.cause = cause;
    queue.push_back(req);
    return req;
  endfunction

  function void update(tag_sample now);
    if (now.abt_valid && now.abt_ready) begin
      tag_req req = queue.pop_front();
      req.taken = shared.cycle;
    end
  endfunction

  function void make_requests();
    tag_cmd cmd;
    if (!shared.random_on || shared.stop || queue.size() != 0 || !shared.chance(
            shared.knobs.abort_rate, 1000
        )) begin
      return;
    end
    if (cp.history.size() != 0 && shared.chance(shared.knobs.stale_rate, 100)) begin
      cmd = cp.history[$urandom_range(0, cp.history.size()-1)];
    end else if (cp.cmds.size() != 0) begin
      cmd = cp.cmds[$urandom_range(0, cp.cmds.size()-1)];
    end
    if (cmd != null) begin
      void'(abort(cmd.tag, cmd.gen, cause_e'($urandom_range(0, 4))));
    end
  endfunction

  function void drive(tag_inputs pins);
    if (queue.size() != 0) begin
      pins.abt_valid = 1'b1;
      pins.abt_tag   = TAG_W'(queue[0].tag);
      pins.abt_gen   = GEN_W'(queue[0].gen);
      pins.abt_cause = queue[0].cause;
    end else begin
      pins.abt_valid = 1'b0;
    end
  endfunction
endclass

// teardown slots
class tag_teardown;
  tag_shared shared;
  tag_context qctx;
  tag_fetch fetch;
  tag_cp cp;
  tag_engine engines[NUM_DE];

  bit slot_busy[NUM_WALK];
  bit slot_walking[NUM_WALK];
  int slot_sqid[NUM_WALK];
  bit start_now[NUM_WALK];
  bit start_find[NUM_WALK];
  int start_cid[NUM_WALK];
  cause_e start_cause[NUM_WALK];
  longint walk_started[NUM_WALK];
  int walks_on_sq[NUM_Q];
  bit last_found[NUM_WALK];
  int walks_done;
  int finds_found;
  longint longest_walk;

  // delete sequence of each SQ
  int stage[NUM_Q];
  int stage_slot[NUM_Q];
  longint stage_time[NUM_Q];
  tag_change stage_change[NUM_Q];
  int deletes_done;

  longint hold_until[NUM_DE];
  int holds_done;

  function new(tag_shared shared, tag_context qctx, tag_fetch fetch, tag_cp cp);
    this.shared = shared;
    this.qctx = qctx;
    this.fetch = fetch;
    this.cp = cp;
  endfunction

  function void reset();
    foreach (slot_busy[s]) begin
      slot_busy[s] = 1'b0;
      slot_walking[s] = 1'b0;
      start_now[s] = 1'b0;
    end
    foreach (stage[q]) begin
      stage[q] = 0;
      walks_on_sq[q] = 0;
    end
  endfunction

  function int free_slot();
    foreach (slot_busy[s]) begin
      if (!slot_busy[s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  function void start(int slot, int sqid, bit find, int cid, cause_e cause);
    slot_busy[slot] = 1'b1;
    slot_walking[slot] = 1'b1;
    slot_sqid[slot] = sqid;
    start_now[slot] = 1'b1;
    start_find[slot] = find;
    start_cid[slot] = cid;
    start_cause[slot] = cause;
    walks_on_sq[sqid]++;
  endfunction

  function bit idle();
    foreach (stage[q]) begin
      if (stage[q] != 0) begin
        return 1'b0;
      end
    end
    foreach (slot_busy[s]) begin
      if (slot_busy[s]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void update(tag_sample now);
    for (int s = 0; s < NUM_WALK; s++) begin
      if (now.walk_start[s]) begin
        walk_started[s] = shared.cycle;
      end
      if (now.walk_done[s] && slot_walking[s]) begin
        slot_walking[s] = 1'b0;
        last_found[s]   = now.walk_found[s];
        walks_on_sq[slot_sqid[s]]--;
        walks_done++;
        if (start_find[s]) begin
          finds_found += now.walk_found[s];
        end
        if (shared.cycle - walk_started[s] > longest_walk) begin
          longest_walk = shared.cycle - walk_started[s];
        end
        if (start_find[s] || !owned(s)) begin
          slot_busy[s] = 1'b0;
        end
      end
    end
  endfunction

  function bit owned(int slot);
    foreach (stage[q]) begin
      if (stage[q] >= 2 && stage[q] <= 5 && stage_slot[q] == slot) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void begin_delete(int sqid);
    stage[sqid] = 1;
    stage_change[sqid] = qctx.set_state(sqid, Q_DRAINING);
  endfunction

  function void step_delete(int q, tag_sample now);
    case (stage[q])
      1: begin
        if (stage_change[q].done) begin
          stage[q] = 2;
        end
      end
      2: begin
        int slot = free_slot();
        if (slot >= 0 && walks_on_sq[q] < 2) begin
          stage_slot[q] = slot;
          start(slot, q, 1'b0, 0, $urandom_range(0, 1) ? CAUSE_SQ_DELETED : CAUSE_QUEUE_FAULT);
          stage_time[q] = shared.cycle + $urandom_range(5, 200);
          stage[q] = 3;
        end
      end
      3: begin
        if (shared.cycle >= stage_time[q]) begin
          stage_change[q] = qctx.fence_ack(q);
          stage[q] = 4;
        end
      end
      4: begin
        int slot = stage_slot[q];
        if (stage_change[q].done && !slot_walking[slot] && !start_now[slot]) begin
          start(slot, q, 1'b0, 0, start_cause[slot]);
          stage[q] = 5;
        end
      end
      5: begin
        int slot = stage_slot[q];
        if (!slot_walking[slot] && !start_now[slot]) begin
          slot_busy[slot] = 1'b0;
          stage[q] = 6;
        end
      end
      6: begin
        if (!now.q_live[q] && now.cqe_count == 0 && !now.cqe_valid) begin
          stage_change[q] = qctx.set_state(q, Q_DELETED);
          stage_time[q] = shared.cycle + $urandom_range(10, 100);
          stage[q] = 7;
        end
      end
      7: begin
        bit waiting = 1'b0;
        foreach (fetch.cid_busy[key]) begin
          waiting |= (key >> 16) == q;
        end
        if (stage_change[q].done && shared.cycle >= stage_time[q] && !waiting) begin
          stage_change[q] = qctx.create(q, $urandom_range(0, NUM_Q - 1));
          stage[q] = 8;
        end
      end
      default: begin
        if (stage_change[q].done) begin
          stage[q] = 0;
          deletes_done++;
        end
      end
    endcase
  endfunction

  function void make_requests(tag_sample now);
    for (int q = 0; q < NUM_Q; q++) begin
      if (stage[q] != 0) begin
        step_delete(q, now);
      end
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (engines[d].hold && shared.cycle >= hold_until[d] && engines[d].idle()) begin
        engines[d].hold = 1'b0;
        holds_done++;
      end
    end
    if (!shared.random_on || shared.stop) begin
      return;
    end
    if (shared.chance(shared.knobs.delete_rate, 10000)) begin
      int q = $urandom_range(0, shared.knobs.queues - 1);
      if (stage[q] == 0 && qctx.state[q] == Q_ACTIVE && !qctx.fenced[q]) begin
        begin_delete(q);
      end
    end
    if (shared.chance(shared.knobs.find_rate, 10000)) begin
      int q = $urandom_range(0, shared.knobs.queues - 1);
      int slot = free_slot();
      if (slot >= 0 && walks_on_sq[q] < 2 && qctx.state[q] == Q_ACTIVE) begin
        tag_cmd cmd = cp.find_cmd(q);
        int cid = (cmd != null && $urandom_range(
            0, 3
        ) != 0) ? cmd.cid : $urandom_range(
            0, 16'hffff
        );
        start(slot, q, 1'b1, cid, CAUSE_ABORT_REQ);
      end
    end
    if (shared.chance(shared.knobs.hold_rate, 10000)) begin
      int d = $urandom_range(0, NUM_DE - 1);
      if (!engines[d].hold) begin
        engines[d].hold = 1'b1;
        hold_until[d]   = shared.cycle + $urandom_range(10, 100);
      end
    end
  endfunction

  function void drive(tag_inputs pins);
    for (int s = 0; s < NUM_WALK; s++) begin
      pins.walk_start[s] = start_now[s];
      if (start_now[s]) begin
        pins.walk_sqid[s]  = QID_W'(slot_sqid[s]);
        pins.walk_find[s]  = start_find[s];
        pins.walk_cid[s]   = CID_W'(start_cid[s]);
        pins.walk_cause[s] = start_cause[s];
      end
      start_now[s] = 1'b0;
    end
  endfunction
endclass
