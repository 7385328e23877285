class tag_model;
  tag_log log;

  // firmware table and queue contexts as the table sees them
  int cause_status[NUM_CAUSE];
  int ctx_cqid[NUM_Q];

  // allocation
  int fill;
  int last_gen[NUM_TAGS];
  tag_life newest[NUM_TAGS];
  tag_life free_queue[$];
  int next_life_id;

  // lives whose outputs are not all seen
  tag_life by_tag[NUM_TAGS][$];
  tag_life by_key[longint][$];
  tag_life sq_list[NUM_Q][$];
  tag_life active[int];
  tag_life open[int];

  tag_insert inserts[$];
  bit silent_cancels[longint];
  tag_walk walks[$];
  tag_walk slot_walk[NUM_WALK];
  int next_walk_id;

  // outputs of operations, in the order the operations were taken
  tag_mark order[NUM_STREAMS][NUM_ORDER_KEYS][$];

  // counters: lower and upper bounds of what the table must report
  int drop_low[NUM_DROP];
  int drop_high[NUM_DROP];
  int drop_seen[NUM_DROP];
  int emit_low;
  int emit_high;
  int emit_seen;
  int qcpl_low[NUM_Q];
  int qcpl_high[NUM_Q];
  int qcpl_seen[NUM_Q];
  int cqe_seen[NUM_Q];
  int refused;
  int drop_ins_seen;
  int abort_cqe_seen;
  bit flushed;
  int fence_events[$];
  int fence_required[$];
  int bind_tag[$];
  int bind_gen[$];
  int bind_engine[$];
  int bind_other[$];
  bit bind_required[$];

  // live view
  int live_low[NUM_Q];
  int live_high[NUM_Q];
  int wdg_low[NUM_Q];
  int wdg_high[NUM_Q];
  int ins_live[NUM_Q];
  int ins_wdg[NUM_Q];
  int empty_for[NUM_Q];
  int live_for[NUM_Q];
  int wdg_empty_for[NUM_Q];
  int wdg_live_for[NUM_Q];
  int table_empty_for;
  int table_live_for;

  // statistics
  int cpl_normal;
  int cpl_abort;
  int max_worlds;

  localparam int VIEW_LAG = 5;

  function new(tag_log log);
    this.log = log;
    reset_table();
  endfunction

  // reset and table clear
  function void reset_table();
    fill = 0;
    foreach (last_gen[tag]) begin
      last_gen[tag] = -1;
      newest[tag]   = null;
      by_tag[tag].delete();
    end
    free_queue.delete();
    by_key.delete();
    silent_cancels.delete();
    foreach (sq_list[s]) begin
      sq_list[s].delete();
      live_low[s] = 0;
      live_high[s] = 0;
      wdg_low[s] = 0;
      wdg_high[s] = 0;
      ins_live[s] = 0;
      ins_wdg[s] = 0;
      empty_for[s] = 0;
      live_for[s] = 0;
      wdg_empty_for[s] = 0;
      wdg_live_for[s] = 0;
    end
    active.delete();
    open.delete();
    inserts.delete();
    walks.delete();
    foreach (slot_walk[s]) begin
      slot_walk[s] = null;
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int key = 0; key < NUM_ORDER_KEYS; key++) begin
        order[stream][key].delete();
      end
    end
    table_empty_for = 0;
    table_live_for  = 0;
  endfunction

  function void reset_counters();
    foreach (drop_low[kind]) begin
      drop_low[kind]  = 0;
      drop_high[kind] = 0;
      drop_seen[kind] = 0;
    end
    foreach (qcpl_low[s]) begin
      qcpl_low[s]  = 0;
      qcpl_high[s] = 0;
      qcpl_seen[s] = 0;
      cqe_seen[s]  = 0;
    end
    emit_low = 0;
    emit_high = 0;
    emit_seen = 0;
    abort_cqe_seen = 0;
    flushed = 1'b0;
    refused = 0;
    drop_ins_seen = 0;
    fence_events.delete();
    fence_required.delete();
    bind_tag.delete();
    bind_gen.delete();
    bind_engine.delete();
    bind_other.delete();
    bind_required.delete();
  endfunction

  // record rules for one possible history

  function void end_normal(tag_life life, tag_world world, int status, longint seq, bit silent);
    tag_item_t item;
    world.live = 1'b0;
    world.ended_at = life.op_cycles.size();
    world.end_seq = seq;
    if (silent) begin
      return;
    end
    item.status = world.err_mark ? cause_status[CAUSE_DATA_ERR] : status;
    item.cqid = ctx_cqid[life.sqid];
    item.abort_class = 0;
    item.seq = seq;
    world.due[STREAM_CQE].push_back(item);
    world.completions++;
  endfunction

  function void end_abort(tag_life life, tag_world world, cause_e cause, longint seq, bit silent);
    tag_item_t item;
    world.live = 1'b0;
    world.ended_at = life.op_cycles.size();
    world.end_seq = seq;
    world.cause = cause;
    if (silent) begin
      return;
    end
    item.status = cause_status[cause];
    item.cqid = ctx_cqid[life.sqid];
    item.abort_class = 1;
    item.seq = seq;
    world.due[STREAM_CQE].push_back(item);
    item = '{default: 0};
    item.cause = cause;
    item.seq = seq;
    world.due[STREAM_REL].push_back(item);
    world.abort_emits++;
    world.completions++;
  endfunction

  function void abort_world(tag_life life, tag_world world, cause_e cause, longint seq, bit silent);
    tag_item_t item;
    if (world.phase == PH_ABORTING) begin
      return;
    end
    if (world.phase == PH_QUEUED || world.count == 0) begin
      end_abort(life, world, cause, seq, silent);
      return;
    end
    world.phase = PH_ABORTING;
    world.cause = cause;
    item.engine = world.engine;
    item.seq = seq;
    // the specification does not say whether silent mode also holds back cancels, so both pass
    if (silent) begin
      silent_cancels[tag_key(life.tag, life.gen)] = 1'b1;
      return;
    end
    world.due[STREAM_CANCEL].push_back(item);
  endfunction

  function void step_desc(tag_life life, tag_world world, tag_op op);
    tag_item_t item;
    bit others_hold;
    world.bind_hint = 0;
    if (!world.live) begin
      world.drops[DROP_DESC]++;
      return;
    end
    others_hold = op.sqid == life.sqid && op.epoch == life.epoch && op.epoch == op.sq_epoch &&
        world.phase != PH_ABORTING && world.count < 255;
    if (world.bound && world.engine != op.engine) begin
      world.bind_hint = (others_hold && !op.silent) ? 2 : 1;
      world.drops[DROP_DESC]++;
      return;
    end
    if (!others_hold) begin
      world.drops[DROP_DESC]++;
      return;
    end
    if (op.silent) begin
      world.drops[DROP_DESC_SILENT]++;
      return;
    end
    item.engine = op.engine;
    item.payload = op.payload;
    item.seq = op.seq;
    world.due[STREAM_EDESC].push_back(item);
    world.count++;
    world.bound  = 1'b1;
    world.engine = op.engine;
    if (world.phase == PH_QUEUED) begin
      world.phase = PH_ACTIVE;
    end
  endfunction

  function void step_done(tag_life life, tag_world world, tag_op op, ref tag_world extra[$]);
    tag_item_t item;
    if (!world.live || !world.bound || world.engine != op.engine || world.count == 0) begin
      world.drops[DROP_DONE]++;
      return;
    end
    world.count--;
    if (op.err) begin
      world.err_mark = 1'b1;
    end
    if (!op.silent) begin
      item.engine = op.engine;
      item.flushed = op.flushed;
      item.err = op.err;
      item.seq = op.seq;
      world.due[STREAM_DONE].push_back(item);
    end
    if (op.flushed && world.phase != PH_ABORTING) begin
      world.phase = PH_ABORTING;
      world.cause = CAUSE_ENG_RESET;
      // the specification leaves open whether this abort also cancels at the engine
      if (world.count > 0) begin
        tag_world twin = world.copy();
        item = '{default: 0};
        item.engine = op.engine;
        item.seq = op.seq;
        twin.due[STREAM_CANCEL].push_back(item);
        extra.push_back(twin);
      end
    end
    if (world.count == 0) begin
      if (world.phase == PH_ABORTING) begin
        end_abort(life, world, world.cause, op.seq, op.silent);
      end else if (world.phase == PH_RETIRING) begin
        end_normal(life, world, world.status, op.seq, op.silent);
      end
    end
  endfunction

  function void step_cpl(tag_life life, tag_world world, tag_op op);
    if (!world.live || op.sqid != life.sqid || op.cid != life.cid || op.epoch != life.epoch ||
        op.epoch != op.sq_epoch || !(world.phase inside {PH_QUEUED, PH_ACTIVE})) begin
      world.drops[DROP_CPL]++;
      return;
    end
    if (world.count == 0) begin
      end_normal(life, world, op.status, op.seq, op.silent);
    end else begin
      world.phase  = PH_RETIRING;
      world.status = op.status;
    end
  endfunction

  function void step(tag_life life, tag_world world, tag_op op, ref tag_world extra[$]);
    case (op.kind)
      KIND_DESC: step_desc(life, world, op);
      KIND_DONE: step_done(life, world, op, extra);
      KIND_CPL:  step_cpl(life, world, op);
      default: begin
        if (world.live) begin
          abort_world(life, world, op.cause, op.seq, op.silent);
        end
      end
    endcase
  endfunction

  function void apply_visit(tag_life life, tag_world world, int index);
    tag_walk walk = life.visits[index].walk;
    if (!world.live || world.phase == PH_ABORTING) begin
      return;
    end
    if (walk.find && life.cid != walk.cid) begin
      return;
    end
    abort_world(life, world, walk.find ? CAUSE_ABORT_REQ : walk.cause, WALK_STEP, 1'b0);
    world.effect.push_back(index);
  endfunction

  // every order in which the walk steps still to come may follow the last event
  function void spawn(tag_life life, tag_world world, ref tag_world out[$]);
    foreach (world.pending[i]) begin
      tag_world next = world.copy();
      int index = next.pending[i];
      next.pending.delete(i);
      apply_visit(life, next, index);
      out.push_back(next);
      spawn(life, next, out);
    end
  endfunction

  // bookkeeping after any change to a life

  function void settle(tag_life life, longint seq);
    tag_world unique_worlds[$];
    string keys[string];
    bit live_all = 1'b1;
    bit live_any = 1'b0;
    bit owes = 1'b0;

    // a retired life has already given its counts
    if (life.retired) begin
      return;
    end
    if (life.worlds.size() > 1) begin
      foreach (life.worlds[i]) begin
        string key = life.worlds[i].key();
        if (!keys.exists(key)) begin
          keys[key] = "";
          unique_worlds.push_back(life.worlds[i]);
        end
      end
      life.worlds = unique_worlds;
    end
    if (life.worlds.size() > max_worlds) begin
      max_worlds = life.worlds.size();
    end

    // order marks for outputs of this operation
    if (seq >= 0) begin
      bit marked[longint];
      foreach (life.worlds[w]) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          for (int i = 0; i < life.worlds[w].due[stream].size(); i++) begin
            tag_item_t item = life.worlds[w].due[stream][i];
            if (item.seq == seq) begin
              int key = order_key(stream_e'(stream), item);
              longint id = longint'(stream) * 64 + key;
              if (!marked.exists(id)) begin
                tag_mark mark = new();
                marked[id] = 1'b1;
                mark.life  = life;
                mark.seq   = seq;
                order[stream][key].push_back(mark);
              end
            end
          end
        end
      end
    end

    // counters of single histories are final
    if (life.worlds.size() == 1) begin
      tag_world world = life.worlds[0];
      foreach (world.drops[kind]) begin
        drop_low[kind] += world.drops[kind];
        drop_high[kind] += world.drops[kind];
        world.drops[kind] = 0;
      end
      emit_low += world.abort_emits;
      emit_high += world.abort_emits;
      world.abort_emits = 0;
      qcpl_low[life.sqid] += world.completions;
      qcpl_high[life.sqid] += world.completions;
      world.completions = 0;
      open.delete(life.id);
    end else begin
      open[life.id] = life;
    end

    foreach (life.worlds[i]) begin
      live_all &= life.worlds[i].live;
      live_any |= life.worlds[i].live;
      owes |= !life.worlds[i].owes_nothing();
    end
    set_live(life, live_all, live_any);

    // a tag ended by an operation in every history waits in the free queue in that order
    if (!live_any && !life.in_free_queue && !life.freed) begin
      longint end_seq = life.worlds[0].end_seq;
      bit same = 1'b1;
      foreach (life.worlds[i]) begin
        same &= life.worlds[i].end_seq == end_seq;
      end
      if (same && end_seq >= 0) begin
        int at = free_queue.size();
        while (at > 0 && free_queue[at-1].worlds[0].end_seq > end_seq) begin
          at--;
        end
        free_queue.insert(at, life);
        life.in_free_queue = 1'b1;
      end
    end

    if (!live_any && !owes) begin
      retire(life);
    end
  endfunction

  function void set_live(tag_life life, bit live_all, bit live_any);
    int s = life.sqid;
    if (life.retired) begin
      return;
    end
    live_low[s] += int'(live_all) - int'(life.live_all);
    live_high[s] += int'(live_any) - int'(life.live_any);
    if (!life.aer) begin
      wdg_low[s] += int'(live_all) - int'(life.live_all);
      wdg_high[s] += int'(live_any) - int'(life.live_any);
    end
    life.live_all = live_all;
    life.live_any = live_any;
    if (!live_any) begin
      for (int i = 0; i < sq_list[s].size(); i++) begin
        if (sq_list[s][i] == life) begin
          sq_list[s].delete(i);
          break;
        end
      end
    end
  endfunction

  function void retire(tag_life life);
    longint key = command_key(life.sqid, life.cid);
    if (life.worlds.size() > 1) begin
      foreach (drop_low[kind]) begin
        int low = life.worlds[0].drops[kind];
        int high = low;
        foreach (life.worlds[i]) begin
          low  = (life.worlds[i].drops[kind] < low) ? life.worlds[i].drops[kind] : low;
          high = (life.worlds[i].drops[kind] > high) ? life.worlds[i].drops[kind] : high;
        end
        drop_low[kind] += low;
        drop_high[kind] += high;
      end
      emit_low += min_emits(life);
      emit_high += max_emits(life);
      qcpl_low[life.sqid] += min_completions(life);
      qcpl_high[life.sqid] += max_completions(life);
    end
    open.delete(life.id);
    active.delete(life.id);
    life.retired = 1'b1;
    for (int i = 0; i < by_tag[life.tag].size(); i++) begin
      if (by_tag[life.tag][i] == life) begin
        by_tag[life.tag].delete(i);
        break;
      end
    end
    if (by_key.exists(key)) begin
      for (int i = 0; i < by_key[key].size(); i++) begin
        if (by_key[key][i] == life) begin
          by_key[key].delete(i);
          break;
        end
      end
      if (by_key[key].size() == 0) begin
        by_key.delete(key);
      end
    end
  endfunction

  function int min_emits(tag_life life);
    int low = life.worlds[0].abort_emits;
    foreach (life.worlds[i]) begin
      low = (life.worlds[i].abort_emits < low) ? life.worlds[i].abort_emits : low;
    end
    return low;
  endfunction

  function int max_emits(tag_life life);
    int high = life.worlds[0].abort_emits;
    foreach (life.worlds[i]) begin
      high = (life.worlds[i].abort_emits > high) ? life.worlds[i].abort_emits : high;
    end
    return high;
  endfunction

  function int min_completions(tag_life life);
    int low = life.worlds[0].completions;
    foreach (life.worlds[i]) begin
      low = (life.worlds[i].completions < low) ? life.worlds[i].completions : low;
    end
    return low;
  endfunction

  function int max_completions(tag_life life);
    int high = life.worlds[0].completions;
    foreach (life.worlds[i]) begin
      high = (life.worlds[i].completions > high) ? life.worlds[i].completions : high;
    end
    return high;
  endfunction

  function longint command_key(int sqid, int cid);
    return longint'(sqid) * 65536 + longint'(cid);
  endfunction

  function longint tag_key(int tag, int gen);
    return longint'(tag) * MAX_GEN + longint'(gen);
  endfunction

  function int order_key(stream_e stream, tag_item_t item);
    case (stream)
      STREAM_REL: return 0;
      STREAM_CQE: return item.abort_class;
      default: return item.engine;
    endcase
  endfunction

  // keep only the histories that pass a test; an empty result is a design fault
  function bit keep_worlds(tag_life life, tag_world kept[$], string reason);
    if (kept.size() == 0) begin
      log.error($sformatf("%s: %s%s", life.text(), reason, life.worlds_text()));
      return 1'b0;
    end
    life.worlds = kept;
    settle(life, -1);
    return 1'b1;
  endfunction

  // main-lane operations

  function void take_op(tag_op op);
    tag_life life = newest[op.tag];
    tag_world next[$];
    tag_world all[$];
    int bind_all = 2;
    int bind_any = 0;

    while (life != null && life.gen != op.gen) begin
      life = older_life(life, op.gen);
    end
    if (life == null || !life.live_any) begin
      case (op.kind)
        KIND_DESC: begin
          drop_low[DROP_DESC]++;
          drop_high[DROP_DESC]++;
        end
        KIND_DONE: begin
          drop_low[DROP_DONE]++;
          drop_high[DROP_DONE]++;
        end
        KIND_CPL: begin
          drop_low[DROP_CPL]++;
          drop_high[DROP_CPL]++;
        end
        default: ;
      endcase
      log.debug($sformatf("%s taken, no live record", op.text()));
      return;
    end

    life.op_cycles.push_back(op.seq);
    foreach (life.worlds[i]) begin
      tag_world extra[$];
      step(life, life.worlds[i], op, extra);
      next.push_back(life.worlds[i]);
      foreach (extra[j]) next.push_back(extra[j]);
    end
    all = next;
    foreach (next[i]) begin
      if (next[i].pending.size() != 0) begin
        spawn(life, next[i], all);
      end
    end
    life.worlds = all;

    if (op.kind == KIND_DESC) begin
      foreach (next[i]) begin
        bind_any = (next[i].bind_hint > bind_any) ? next[i].bind_hint : bind_any;
        bind_all = (next[i].bind_hint < bind_all) ? next[i].bind_hint : bind_all;
      end
      if (bind_any != 0) begin
        bind_tag.push_back(op.tag);
        bind_gen.push_back(op.gen);
        bind_engine.push_back(op.engine);
        bind_other.push_back(next[0].engine);
        bind_required.push_back(bind_all == 2);
      end
    end
    log.debug($sformatf("%s taken for %s", op.text(), life.text()));
    settle(life, op.seq);
  endfunction

  // an older life of the same tag, for requests that carry its generation
  function tag_life older_life(tag_life life, int gen);
    for (int i = 0; i < by_tag[life.tag].size(); i++) begin
      if (by_tag[life.tag][i] != life && by_tag[life.tag][i].gen == gen) begin
        return by_tag[life.tag][i];
      end
    end
    return null;
  endfunction

  // inserts

  function void take_insert(int sqid, int cid, int epoch, bit aer, qstate_e state, int sq_epoch,
                            bit fenced, bit gfence_acked, bit silent, longint cycle);
    tag_insert ins = new();
    ins.sqid = sqid;
    ins.cid = cid;
    ins.epoch = epoch;
    ins.aer = aer;
    ins.cycle = cycle;
    ins.ok = !silent && state inside {Q_ACTIVE, Q_DRAINING} && epoch == sq_epoch && !fenced &&
        !gfence_acked;
    if (!ins.ok) begin
      refused++;
      if (fenced || gfence_acked) begin
        fence_events.push_back(sqid);
        fence_required.push_back(!silent);
      end
    end else begin
      ins_live[sqid]++;
      if (!aer) begin
        ins_wdg[sqid]++;
      end
    end
    inserts.push_back(ins);
  endfunction

  function void insert_response(bit ok, int tag, int gen, int sqid, int cid, longint cycle);
    tag_insert ins;
    if (inserts.size() == 0) begin
      log.error($sformatf("insert response (tag %0d) without an insert", tag));
      return;
    end
    ins = inserts.pop_front();
    if (ins.ok) begin
      ins_live[ins.sqid]--;
      if (!ins.aer) begin
        ins_wdg[ins.sqid]--;
      end
    end
    if (cycle - ins.cycle > 4) begin
      log.error($sformatf(
                "insert response %0d cycles after its insert (at most 4)", cycle - ins.cycle));
    end
    if (sqid != ins.sqid || cid != ins.cid) begin
      log.error($sformatf(
                "insert response echoes sqid %0d cid %h, the insert had sqid %0d cid %h",
                sqid,
                cid,
                ins.sqid,
                ins.cid
                ));
    end
    if (ok != ins.ok) begin
      log.error($sformatf(
                "insert sqid %0d cid %h epoch %0d answered %s, expected %s",
                ins.sqid,
                ins.cid,
                ins.epoch,
                ok ? "accepted" : "refused",
                ins.ok ? "accepted" : "refused"
                ));
      return;
    end
    if (ok) begin
      allocate(ins, tag, gen);
    end
  endfunction

  function void allocate(tag_insert ins, int tag, int gen);
    tag_life life;
    tag_world world = new();
    int expected_gen;

    if (fill < NUM_TAGS) begin
      if (tag != fill) begin
        log.error($sformatf("insert got tag %0d, but tag %0d has never been handed out", tag, fill
                  ));
      end
      fill = (tag >= fill) ? tag + 1 : fill;
      if (newest[tag] != null) begin
        release_tag(tag, ins.cycle);
      end
    end else begin
      release_tag(tag, ins.cycle);
    end

    expected_gen = (last_gen[tag] < 0) ? 0 : (last_gen[tag] + 1) % MAX_GEN;
    if (gen != expected_gen) begin
      log.error($sformatf(
                "tag %0d handed out with generation %0d, expected %0d", tag, gen, expected_gen));
    end
    last_gen[tag] = gen;

    life = new();
    life.id = next_life_id++;
    life.tag = tag;
    life.gen = gen;
    life.sqid = ins.sqid;
    life.cid = ins.cid;
    life.epoch = ins.epoch;
    life.aer = ins.aer;
    life.insert_cycle = ins.cycle;
    life.worlds.push_back(world);
    newest[tag] = life;
    by_tag[tag].push_back(life);
    by_key[command_key(ins.sqid, ins.cid)].push_back(life);
    sq_list[ins.sqid].push_back(life);
    active[life.id] = life;
    set_live(life, 1'b1, 1'b1);
    log.debug($sformatf("insert gives %s", life.text()));

    foreach (walks[i]) begin
      tag_walk walk = walks[i];
      if (walk.sqid == ins.sqid && (!walk.done || walk.finish > ins.cycle) &&
          (!walk.find || walk.cid == ins.cid)) begin
        int index = add_visit(life, walk, ins.cycle <= walk.start - 3);
        if (walk.done) begin
          finish_visit(life, index);
        end
      end
    end
  endfunction

  // the previous life of a reused tag must have ended before the insert was taken
  function void release_tag(int tag, longint insert_cycle);
    tag_life old = newest[tag];
    tag_world kept[$];
    int earlier = 0;
    if (old == null) begin
      log.error($sformatf("tag %0d reused but never handed out", tag));
      return;
    end
    if (old.freed) begin
      log.error($sformatf("tag %0d handed out twice after %s ended", tag, old.text()));
      return;
    end
    old.freed = 1'b1;
    foreach (old.op_cycles[i]) begin
      earlier += (old.op_cycles[i] < insert_cycle);
    end
    foreach (old.worlds[i]) begin
      if (!old.worlds[i].live && old.worlds[i].ended_at <= earlier) begin
        kept.push_back(old.worlds[i]);
      end
    end
    if (!keep_worlds(
            old,
            kept,
            $sformatf(
                "handed out again by the insert at cycle %0d while live", insert_cycle)
        )) begin
      return;
    end
    if (old.in_free_queue) begin
      int at = -1;
      foreach (free_queue[i]) begin
        if (free_queue[i] == old) begin
          at = i;
          break;
        end
      end
      if (at > 0) begin
        log.error(
            $sformatf(
            "tag %0d handed out before tag %0d, which was freed earlier", tag, free_queue[0].tag));
      end
      for (int i = at; i >= 0; i--) begin
        free_queue.delete(i);
      end
      old.in_free_queue = 1'b0;
    end
  endfunction

  // walks

  function int add_visit(tag_life life, tag_walk walk, bit mandatory);
    tag_visit visit = new();
    tag_world all[$];
    int index = life.visits.size();
    visit.walk = walk;
    visit.mandatory = mandatory;
    life.visits.push_back(visit);
    walk.lives.push_back(life);
    walk.visit_index.push_back(index);
    foreach (life.worlds[i]) begin
      tag_world now = life.worlds[i].copy();
      apply_visit(life, now, index);
      all.push_back(now);
      spawn(life, now, all);
      life.worlds[i].pending.push_back(index);
      all.push_back(life.worlds[i]);
    end
    life.worlds = all;
    settle(life, -1);
    return index;
  endfunction

  function void finish_visit(tag_life life, int index);
    tag_world all[$];
    foreach (life.worlds[i]) begin
      tag_world world = life.worlds[i];
      int at = -1;
      foreach (world.pending[j]) begin
        if (world.pending[j] == index) begin
          at = j;
        end
      end
      if (at < 0) begin
        all.push_back(world);
        continue;
      end
      world.pending.delete(at);
      // a tag inserted behind a walk, or one after a find walk's match, may never be visited
      if (!life.visits[index].mandatory || life.visits[index].walk.find) begin
        tag_world never = world.copy();
        never.skipped.push_back(index);
        all.push_back(never);
      end
      apply_visit(life, world, index);
      all.push_back(world);
      spawn(life, world, all);
    end
    life.worlds = all;
    settle(life, -1);
  endfunction

  function void walk_start(int slot, int sqid, bit find, int cid, cause_e cause, longint cycle);
    tag_walk walk = new();
    tag_life candidates[$];
    if (slot_walk[slot] != null && !slot_walk[slot].done) begin
      log.error($sformatf("walk started on slot %0d while %s runs", slot, slot_walk[slot].text()));
    end
    walk.id = next_walk_id++;
    walk.slot = slot;
    walk.sqid = sqid;
    walk.find = find;
    walk.cid = cid;
    walk.cause = cause;
    walk.start = cycle;
    candidates = sq_list[sqid];
    foreach (candidates[i]) begin
      if (candidates[i].live_any && (!find || candidates[i].cid == cid)) begin
        void'(add_visit(candidates[i], walk, candidates[i].insert_cycle <= cycle - 3));
      end
    end
    walks.push_back(walk);
    slot_walk[slot] = walk;
    log.debug($sformatf("%s starts with %0d tags to visit", walk.text(), walk.lives.size()));
  endfunction

  function void walk_done(int slot, bit found, longint cycle);
    tag_walk walk = slot_walk[slot];
    if (walk == null || walk.done) begin
      log.error($sformatf("walk done on slot %0d, which runs no walk", slot));
      return;
    end
    walk.done   = 1'b1;
    walk.finish = cycle;
    walk.found  = found;
    foreach (walk.lives[i]) begin
      if (!walk.lives[i].retired) begin
        finish_visit(walk.lives[i], walk.visit_index[i]);
      end
    end
    log.debug($sformatf(
              "%s done after %0d cycles, found %0d", walk.text(), cycle - walk.start, found));
    resolve_find(walk);
  endfunction

  // a find walk aborts at most one command, the first live match, and only if it reports found
  function void resolve_find(tag_walk walk);
    int possible[$];
    int certain[$];
    bit waiting = 1'b0;
    int match;
    if (!walk.find || walk.settled) begin
      return;
    end
    foreach (walk.lives[i]) begin
      tag_life life = walk.lives[i];
      int with_effect = 0;
      foreach (life.worlds[w]) begin
        with_effect += life.worlds[w].has_effect(walk.visit_index[i]);
      end
      if (with_effect != 0) begin
        possible.push_back(i);
      end
      if (with_effect == life.worlds.size() && with_effect != 0) begin
        certain.push_back(i);
      end
    end
    if (certain.size() > 1) begin
      log.error($sformatf(
                "%s aborted %s and %s",
                walk.text(),
                walk.lives[certain[0]].text(),
                walk.lives[certain[1]].text()
                ));
      walk.settled = 1'b1;
      return;
    end
    if (certain.size() == 1) begin
      drop_effects(walk, certain[0], "the walk had already stopped");
    end
    if (!walk.done) begin
      return;
    end
    foreach (inserts[i]) begin
      waiting |= inserts[i].sqid == walk.sqid && inserts[i].ok;
    end
    if (!walk.found) begin
      passed_over(walk, walk.lives.size(), "the walk reported not found");
      walk.settled = 1'b1;
      return;
    end
    if (certain.size() == 1) begin
      match = certain[0];
    end else if (possible.size() == 1 && !waiting) begin
      match = possible[0];
    end else if (possible.size() == 0 && !waiting) begin
      log.error($sformatf("%s reported found but no command with that cid was aborted", walk.text()
                ));
      walk.settled = 1'b1;
      return;
    end else begin
      return;
    end
    begin
      tag_life life = walk.lives[match];
      tag_world kept[$];
      foreach (life.worlds[w]) begin
        if (life.worlds[w].has_effect(walk.visit_index[match])) begin
          kept.push_back(life.worlds[w]);
        end
      end
      void'(keep_worlds(life, kept, $sformatf("the only match of %s", walk.text())));
    end
    drop_effects(walk, match, "the walk had already stopped");
    passed_over(walk, match, $sformatf("the walk took a later match, %s", walk.lives[match].text()
                ));
    walk.settled = 1'b1;
  endfunction

  // matches in the list ahead of the one taken must have been visited and found ended or ABORTING
  function void passed_over(tag_walk walk, int limit, string reason);
    for (int i = 0; i < limit; i++) begin
      tag_life life = walk.lives[i];
      tag_world kept[$];
      int index = walk.visit_index[i];
      if (life.retired || !life.visits[index].mandatory) begin
        continue;
      end
      foreach (life.worlds[w]) begin
        if (!life.worlds[w].has_effect(index) && !life.worlds[w].was_skipped(index)) begin
          kept.push_back(life.worlds[w]);
        end
      end
      if (kept.size() != life.worlds.size()) begin
        void'(keep_worlds(life, kept,
                          $sformatf("a live match passed over by %s: %s", walk.text(), reason)));
      end
    end
  endfunction

  function void drop_effects(tag_walk walk, int keep, string reason);
    foreach (walk.lives[i]) begin
      if (i != keep && !walk.lives[i].retired) begin
        tag_life life = walk.lives[i];
        tag_world kept[$];
        foreach (life.worlds[w]) begin
          if (!life.worlds[w].has_effect(walk.visit_index[i])) begin
            kept.push_back(life.worlds[w]);
          end
        end
        if (kept.size() != life.worlds.size()) begin
          void'(keep_worlds(life, kept, $sformatf("aborted by %s, but %s", walk.text(), reason)));
        end
      end
    end
  endfunction

  function void tidy_walks(longint cycle);
    foreach (walks[i]) begin
      if (walks[i].find && !walks[i].settled) begin
        resolve_find(walks[i]);
      end
    end
    for (int i = walks.size() - 1; i >= 0; i--) begin
      if (walks[i].done && (walks[i].settled || !walks[i].find) && cycle - walks[i].finish > 8) begin
        walks.delete(i);
      end
    end
  endfunction

  // outputs

  function bit can_match(tag_life life, stream_e stream, tag_item_t item);
    foreach (life.worlds[i]) begin
      if (life.worlds[i].due[stream].size() != 0 && same_item(
              life.worlds[i].due[stream][0], item
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit same_item(tag_item_t due, tag_item_t seen);
    return due.engine == seen.engine && due.payload == seen.payload &&
        due.flushed == seen.flushed && due.err == seen.err && due.cause == seen.cause &&
        due.status == seen.status && due.cqid == seen.cqid;
  endfunction

  function void take_match(tag_life life, stream_e stream, tag_item_t item);
    tag_world kept[$];
    tag_item_t head;
    longint seq = 0;
    int key = 0;
    bit agree = 1'b1;
    foreach (life.worlds[i]) begin
      tag_world world = life.worlds[i];
      if (world.due[stream].size() != 0 && same_item(world.due[stream][0], item)) begin
        head = world.due[stream].pop_front();
        if (kept.size() == 0) begin
          seq = head.seq;
          key = order_key(stream, head);
        end else if (head.seq != seq || order_key(stream, head) != key) begin
          agree = 1'b0;
        end
        kept.push_back(world);
      end
    end
    void'(keep_worlds(life, kept, "no history owes this output"));
    if (stream == STREAM_CQE && key == 1) begin
      abort_cqe_seen++;
      cpl_abort++;
    end else if (stream == STREAM_CQE) begin
      cpl_normal++;
    end
    if (agree && seq >= 0) begin
      check_order(stream, key, seq, life);
    end
  endfunction

  // outputs of operations taken earlier must have left first
  function void check_order(stream_e stream, int key, longint seq, tag_life life);
    while (order[stream][key].size() != 0 && order[stream][key][0].seq <= seq) begin
      tag_mark mark = order[stream][key].pop_front();
      if (mark.seq < seq && !mark.life.retired) begin
        tag_world kept[$];
        foreach (mark.life.worlds[i]) begin
          bit owes = 1'b0;
          for (int j = 0; j < mark.life.worlds[i].due[stream].size(); j++) begin
            owes |= mark.life.worlds[i].due[stream][j].seq == mark.seq
                && order_key(stream, mark.life.worlds[i].due[stream][j]) == key;
          end
          if (!owes) begin
            kept.push_back(mark.life.worlds[i]);
          end
        end
        if (kept.size() != mark.life.worlds.size()) begin
          void'(keep_worlds(
              mark.life,
              kept,
              $sformatf(
                  "its output of the operation at cycle %0d was overtaken by that of %s (cycle %0d)",
                  mark.seq,
                  life.text(),
                  seq)
          ));
        end
      end
    end
  endfunction

  function void observe_tagged(stream_e stream, int tag, int gen, tag_item_t item);
    log.debug($sformatf("seen %s for tag %0d gen %0d", item_text(stream, item), tag, gen));
    // newest first: an old life of the same tag and generation may still hold an optional output
    for (int i = by_tag[tag].size() - 1; i >= 0; i--) begin
      if (by_tag[tag][i].gen == gen && can_match(by_tag[tag][i], stream, item)) begin
        take_match(by_tag[tag][i], stream, item);
        return;
      end
    end
    log.error($sformatf(
              "unexpected %s for tag %0d gen %0d%s",
              item_text(
                  stream, item
              ),
              tag,
              gen,
              tag_state_text(
                  tag
              )
              ));
  endfunction

  function string tag_state_text(int tag);
    string text;
    for (int i = 0; i < by_tag[tag].size(); i++) begin
      text = {text, "\n  ", by_tag[tag][i].text(), by_tag[tag][i].worlds_text()};
    end
    if (text.len() == 0) begin
      text = "\n  the tag owes no output";
    end
    return text;
  endfunction

  function void observe_edesc(int engine, int tag, int gen, longint payload);
    tag_item_t item;
    item.engine  = engine;
    item.payload = payload;
    observe_tagged(STREAM_EDESC, tag, gen, item);
  endfunction

  function void observe_done(int engine, int tag, int gen, bit flushed, bit err);
    tag_item_t item;
    item.engine = engine;
    item.flushed = flushed;
    item.err = err;
    observe_tagged(STREAM_DONE, tag, gen, item);
  endfunction

  function void observe_cancel(int engine, int tag, int gen);
    tag_item_t item;
    longint key = tag_key(tag, gen);
    item.engine = engine;
    if (silent_cancels.exists(key)) begin
      silent_cancels.delete(key);
      return;
    end
    observe_tagged(STREAM_CANCEL, tag, gen, item);
  endfunction

  function void observe_rel(int tag, int gen, int cause);
    tag_item_t item;
    item.cause = cause;
    observe_tagged(STREAM_REL, tag, gen, item);
  endfunction

  function void observe_cqe(int cqid, int sqid, int cid, int status);
    tag_item_t item;
    longint key = command_key(sqid, cid);
    item.status = status;
    item.cqid   = cqid;
    cqe_seen[sqid]++;
    log.debug($sformatf(
              "seen completion cqid %0d sqid %0d cid %h status %h", cqid, sqid, cid, status));
    if (by_key.exists(key)) begin
      for (int i = 0; i < by_key[key].size(); i++) begin
        if (can_match(by_key[key][i], STREAM_CQE, item)) begin
          take_match(by_key[key][i], STREAM_CQE, item);
          return;
        end
      end
    end
    log.error($sformatf(
              "unexpected completion cqid %0d sqid %0d cid %h status %h%s",
              cqid,
              sqid,
              cid,
              status,
              key_state_text(
                  key
              )
              ));
  endfunction

  function string key_state_text(longint key);
    string text;
    if (by_key.exists(key)) begin
      for (int i = 0; i < by_key[key].size(); i++) begin
        text = {text, "\n  ", by_key[key][i].text(), by_key[key][i].worlds_text()};
      end
    end
    if (text.len() == 0) begin
      text = "\n  no command with that sqid and cid owes a completion";
    end
    return text;
  endfunction

  function void observe_fence_event(int sqid);
    while (fence_events.size() != 0) begin
      int expected = fence_events.pop_front();
      bit required = fence_required.pop_front();
      if (expected == sqid) begin
        return;
      end
      if (required) begin
        log.error($sformatf(
                  "PROTO_INSERT for sqid %0d, expected one for sqid %0d first", sqid, expected));
        return;
      end
    end
    log.error($sformatf("PROTO_INSERT for sqid %0d without a refused insert after a fence", sqid));
  endfunction

  function void observe_bind_event(int tag, int gen, int engine);
    while (bind_tag.size() != 0) begin
      bit match = bind_tag[0] == tag && bind_gen[0] == gen &&
          (bind_engine[0] == engine || bind_other[0] == engine);
      bit required = bind_required[0];
      int expected = bind_tag[0];
      void'(bind_tag.pop_front());
      void'(bind_gen.pop_front());
      void'(bind_engine.pop_front());
      void'(bind_other.pop_front());
      void'(bind_required.pop_front());
      if (match) begin
        return;
      end
      if (required) begin
        log.error($sformatf("PROTO_BIND for tag %0d, expected one for tag %0d first", tag, expected
                  ));
        return;
      end
    end
    log.error($sformatf(
              "PROTO_BIND for tag %0d gen %0d engine %0d without a descriptor on a second engine",
              tag,
              gen,
              engine
              ));
  endfunction

  // silent mode flushes the completion and release buffers
  function void silent_begin();
    flushed = 1'b1;
    foreach (active[id]) begin
      tag_life life = active[id];
      foreach (life.worlds[i]) begin
        life.worlds[i].due[STREAM_CQE].delete();
        life.worlds[i].due[STREAM_REL].delete();
      end
      settle(life, -1);
    end
    for (int key = 0; key < NUM_ORDER_KEYS; key++) begin
      order[STREAM_CQE][key].delete();
      order[STREAM_REL][key].delete();
    end
  endfunction

  // per-cycle checks of the level outputs

  function void check_view(bit [NUM_Q-1:0] q_live, bit [NUM_Q-1:0] q_wdg_live, bit table_empty);
    int any_high = 0;
    int any_low = 0;
    for (int s = 0; s < NUM_Q; s++) begin
      bit maybe = live_high[s] + ins_live[s] > 0;
      bit surely = live_low[s] + ins_live[s] > 0;
      bit maybe_wdg = wdg_high[s] + ins_wdg[s] > 0;
      bit surely_wdg = wdg_low[s] + ins_wdg[s] > 0;
      empty_for[s] = maybe ? 0 : empty_for[s] + 1;
      live_for[s] = !surely ? 0 : live_for[s] + 1;
      wdg_empty_for[s] = maybe_wdg ? 0 : wdg_empty_for[s] + 1;
      wdg_live_for[s] = !surely_wdg ? 0 : wdg_live_for[s] + 1;
      any_high += live_high[s] + ins_live[s];
      any_low += live_low[s] + ins_live[s];
      if (q_live[s] && empty_for[s] > VIEW_LAG) begin
        log.error($sformatf(
                  "o_q_live[%0d] is set, but sqid %0d has had no live tag for %0d cycles",
                  s,
                  s,
                  empty_for[s]
                  ));
      end
      if (!q_live[s] && live_for[s] > VIEW_LAG) begin
        log.error($sformatf(
                  "o_q_live[%0d] is clear, but sqid %0d has held %0d live tags for %0d cycles",
                  s,
                  s,
                  live_low[s] + ins_live[s],
                  live_for[s]
                  ));
      end
      if (q_wdg_live[s] && wdg_empty_for[s] > VIEW_LAG) begin
        log.error($sformatf(
                  "o_q_wdg_live[%0d] is set, but sqid %0d has no live tag without AER", s, s));
      end
      if (!q_wdg_live[s] && wdg_live_for[s] > VIEW_LAG) begin
        log.error($sformatf(
                  "o_q_wdg_live[%0d] is clear, but sqid %0d holds live tags without AER", s, s));
      end
    end
    table_empty_for = (any_high > 0) ? 0 : table_empty_for + 1;
    table_live_for  = (any_low == 0) ? 0 : table_live_for + 1;
    if (!table_empty && table_empty_for > VIEW_LAG) begin
      log.error($sformatf(
                "o_table_empty is clear, but no tag has been live for %0d cycles", table_empty_for
                ));
    end
    if (table_empty && table_live_for > VIEW_LAG) begin
      log.error($sformatf("o_table_empty is set, but %0d tags are live", any_low));
    end
  endfunction

  // a completion taken before its queue's list emptied must still be visible to teardown
  function void check_cqe_cover(bit [NUM_Q-1:0] q_live, int cqe_count, bit cqe_valid,
                                longint cycle);
    if (cqe_count != 0 || cqe_valid) begin
      return;
    end
    for (int key = 0; key < 2; key++) begin
      for (int i = 0; i < order[STREAM_CQE][key].size(); i++) begin
        tag_mark mark = order[STREAM_CQE][key][i];
        tag_life life = mark.life;
        if (!life.retired && !q_live[life.sqid] && mark.seq <= cycle - 3 &&
            life.worlds.size() == 1 && life.worlds[0].due[STREAM_CQE].size() != 0 &&
            life.worlds[0].due[STREAM_CQE][0].seq == mark.seq) begin
          log.error($sformatf(
                    "o_q_live[%0d] and o_cqe_count are 0 while the completion of %s (taken at cycle %0d) has not left",
                    life.sqid,
                    life.text(),
                    mark.seq
                    ));
          life.worlds[0].due[STREAM_CQE].delete();
          settle(life, -1);
          return;
        end
      end
    end
  endfunction

  function void check_counts(bit final_check);
    for (int kind = 0; kind < NUM_DROP; kind++) begin
      int low = drop_low[kind];
      int high = drop_high[kind];
      foreach (open[id]) begin
        int world_low = open[id].worlds[0].drops[kind];
        int world_high = world_low;
        foreach (open[id].worlds[i]) begin
          int value = open[id].worlds[i].drops[kind];
          world_low  = (value < world_low) ? value : world_low;
          world_high = (value > world_high) ? value : world_high;
        end
        low += world_low;
        high += world_high;
      end
      if (drop_seen[kind] > high || (final_check && drop_seen[kind] < low)) begin
        drop_e name = drop_e'(kind);
        log.error($sformatf(
                  "%0d drops of kind %s reported, expected %0d%s",
                  drop_seen[kind],
                  name.name(),
                  low,
                  (low == high) ? "" : $sformatf(
                      " to %0d", high
                  )
                  ));
        drop_seen[kind] = (drop_seen[kind] > high) ? high : low;
      end
    end
    if (drop_ins_seen > refused || (final_check && drop_ins_seen != refused)) begin
      log.error($sformatf(
                "%0d refused inserts reported on o_drop_ins, %0d inserts were refused",
                drop_ins_seen,
                refused
                ));
      drop_ins_seen = refused;
    end
    begin
      int low = emit_low;
      int high = emit_high;
      foreach (open[id]) begin
        low += min_emits(open[id]);
        high += max_emits(open[id]);
      end
      // with a flush the count may stop at the completions that left the buffer
      if (flushed) begin
        low = abort_cqe_seen;
      end
      if (emit_seen > high || (final_check && emit_seen < low)) begin
        log.error($sformatf(
                  "%0d abort completions reported on o_abort_emit, expected %0d to %0d",
                  emit_seen,
                  low,
                  high
                  ));
        emit_seen = (emit_seen > high) ? high : low;
      end
    end
    if (final_check) begin
      for (int s = 0; s < NUM_Q; s++) begin
        int low = qcpl_low[s];
        int high = qcpl_high[s];
        foreach (open[id]) begin
          if (open[id].sqid == s) begin
            low += min_completions(open[id]);
            high += max_completions(open[id]);
          end
        end
        if (flushed) begin
          low = cqe_seen[s];
        end
        if (qcpl_seen[s] < low || qcpl_seen[s] > high || qcpl_seen[s] < cqe_seen[s]) begin
          log.error($sformatf(
                    "%0d completion pulses on o_q_cpl for sqid %0d, expected %0d to %0d (%0d left on o_cqe)",
                    qcpl_seen[s],
                    s,
                    low,
                    high,
                    cqe_seen[s]
                    ));
        end
      end
      foreach (fence_required[i]) begin
        if (fence_required[i]) begin
          log.error(
              $sformatf(
              "no PROTO_INSERT for a refused insert on sqid %0d after its fence", fence_events[i]));
          break;
        end
      end
      foreach (bind_required[i]) begin
        if (bind_required[i]) begin
          log.error($sformatf(
                    "no PROTO_BIND for tag %0d gen %0d on engine %0d",
                    bind_tag[i],
                    bind_gen[i],
                    bind_engine[i]
                    ));
          break;
        end
      end
    end
  endfunction

  // every output owed must have been seen; call with the table quiet
  function void check_quiet(bit expect_empty);
    int shown = 0;
    int missing = 0;
    int still_live = 0;
    if (inserts.size() != 0) begin
      log.error($sformatf("%0d inserts never answered", inserts.size()));
    end
    foreach (slot_walk[s]) begin
      if (slot_walk[s] != null && !slot_walk[s].done) begin
        log.error($sformatf("%s never ended", slot_walk[s].text()));
      end
    end
    foreach (active[id]) begin
      tag_life life = active[id];
      tag_world kept[$];
      foreach (life.worlds[i]) begin
        if (life.worlds[i].owes_nothing()) begin
          kept.push_back(life.worlds[i]);
        end
      end
      if (kept.size() == 0) begin
        missing++;
        if (shown < 5) begin
          shown++;
          log.error($sformatf("%s: outputs never seen%s", life.text(), life.worlds_text()));
        end
      end else begin
        life.worlds = kept;
        settle(life, -1);
      end
    end
    if (missing > shown) begin
      log.error($sformatf("%0d more tags owe outputs that never appeared", missing - shown));
    end
    if (expect_empty) begin
      foreach (active[id]) begin
        if (active[id].live_any) begin
          still_live++;
          if (still_live <= 5) begin
            log.error($sformatf(
                      "%s still live after the drain%s", active[id].text(), active[id].worlds_text()
                      ));
          end
        end
      end
    end
    check_counts(1'b1);
  endfunction

  function int live_count();
    int total = 0;
    foreach (live_high[s]) begin
      total += live_high[s];
    end
    return total;
  endfunction
endclass
