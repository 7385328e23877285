class tag_env;
  virtual tag_if vif;
  tag_log log;
  tag_shared shared;
  tag_knobs knobs;
  tag_model model;
  tag_sample now;
  tag_sample previous;
  tag_inputs pins;
  tag_context qctx;
  tag_fetch fetch;
  tag_cp cp;
  tag_engine engines[NUM_DE];
  tag_events events;
  tag_teardown teardown;

  // controller
  bit rst_n;
  bit silent;
  bit clear_pulse;
  longint clear_sent = -1;
  int since_reset;

  longint last_progress;
  int ins_stalled;
  int silent_stalled;
  longint ins_takes;
  longint main_takes;
  longint walks_started;
  logic [DESC_W-1:0] payloads[longint];

  localparam int WATCHDOG = 3000;
  longint max_cycles = 2_000_000;

  function new(virtual tag_if vif, tag_log log, tag_knobs knobs);
    this.vif = vif;
    this.log = log;
    this.knobs = knobs;
    shared = new();
    shared.log = log;
    shared.knobs = knobs;
    model = new(log);
    now = new();
    previous = new();
    pins = new();
    shared.now = now;
    qctx = new(shared);
    fetch = new(shared, qctx);
    cp = new(shared, qctx, fetch);
    foreach (engines[d]) begin
      engines[d] = new(shared, d);
    end
    events = new(shared, cp);
    teardown = new(shared, qctx, fetch, cp);
    teardown.engines = engines;
    apply_knobs();
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  endfunction

  function void apply_knobs();
    foreach (engines[d]) begin
      engines[d].edesc_ready.percent = knobs.ready_edesc;
      engines[d].cancel_ready.percent = knobs.ready_cancel;
      cp.done_ready[d].percent = knobs.ready_done;
    end
    cp.rel_ready.percent = knobs.ready_rel;
    cp.cqe_ready.percent = knobs.ready_cqe;
  endfunction

  function void all_ready(bit on);
    foreach (engines[d]) begin
      engines[d].edesc_ready.force_on = on;
      engines[d].cancel_ready.force_on = on;
      cp.done_ready[d].force_on = on;
    end
    cp.rel_ready.force_on = on;
    cp.cqe_ready.force_on = on;
  endfunction

  function void all_stalled(bit off);
    foreach (engines[d]) begin
      engines[d].edesc_ready.force_off = off;
      engines[d].cancel_ready.force_off = off;
      cp.done_ready[d].force_off = off;
    end
    cp.rel_ready.force_off = off;
    cp.cqe_ready.force_off = off;
  endfunction

  function void forget_traffic();
    fetch.reset();
    cp.reset();
    foreach (engines[d]) begin
      engines[d].reset();
    end
    events.reset();
    teardown.reset();
    payloads.delete();
    foreach (shared.freeze[s]) begin
      shared.freeze[s] = 1'b0;
    end
    shared.freeze_inserts = 1'b0;
  endfunction

  // reset, queues left active
  task reset(int cycles = 4);
    rst_n  = 1'b0;
    silent = 1'b0;
    forget_traffic();
    qctx.reset(1'b1);
    qctx.pick_statuses();
    model.reset_table();
    model.reset_counters();
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  // Sample in mid-cycle, where every port already holds what the next edge takes, so both
  // simulators agree whatever order they resume the testbench in at the edge.
  task tick();
    drive();
    @(negedge vif.i_clk);
    begin
      tag_sample swap = previous;
      previous = now;
      now = swap;
      shared.now = now;
    end
    now.sample(vif);
    @(posedge vif.i_clk);
    shared.cycle++;
    log.cycle = shared.cycle;
    process();
  endtask

  task drive();
    pins.rst_n  = rst_n;
    pins.silent = silent;
    pins.clear  = clear_pulse;
    clear_pulse = 1'b0;
    qctx.drive(pins);
    fetch.drive(pins);
    cp.drive(pins);
    foreach (engines[d]) begin
      engines[d].drive(pins);
    end
    events.drive(pins);
    teardown.drive(pins);
    pins.apply(vif);
  endtask

  function void process();
    // the first edge with the reset low is the one that resets the flops
    if (!now.rst_n) begin
      if (!previous.rst_n && now.any_handshake_out()) begin
        log.error("a valid or ready output is high in reset");
      end
      since_reset = 0;
      return;
    end
    since_reset++;
    if (since_reset == 1 && now.any_handshake_out()) begin
      log.error("a valid or ready output is high in the first cycle after reset");
    end
    if (now.unknown) begin
      log.error($sformatf("%s unknown", now.unknown_name));
    end
    if (previous.rst_n) begin
      check_holds();
    end
    foreach (model.cause_status[c]) begin
      model.cause_status[c] = now.cause_status[c];
    end
    foreach (model.ctx_cqid[s]) begin
      model.ctx_cqid[s] = now.sq_cqid[s];
    end

    observe();
    model.check_view(now.q_live, now.q_wdg_live, now.table_empty);
    if (!now.silent) begin
      model.check_cqe_cover(now.q_live, now.cqe_count, now.cqe_valid, shared.cycle);
    end
    model.check_counts(1'b0);
    if (now.cqe_count > 7) begin
      log.error($sformatf("o_cqe_count is %0d", now.cqe_count));
    end
    if (now.cqe_valid && now.cqe_count == 0) begin
      log.error("o_cqe_valid is set with o_cqe_count 0");
    end

    takes();
    for (int s = 0; s < NUM_WALK; s++) begin
      if (now.walk_start[s]) begin
        model.walk_start(s, now.walk_sqid[s], now.walk_find[s], now.walk_cid[s], now.walk_cause[s],
                         shared.cycle);
        walks_started++;
      end
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (now.de_hold[d] != previous.de_hold[d]) begin
        log.debug($sformatf("engine %0d hold %0d", d, now.de_hold[d]));
      end
    end
    if (now.silent && !previous.silent) begin
      model.silent_begin();
    end
    if (now.clear) begin
      model.reset_table();
      clear_sent = shared.cycle;
    end
    if (clear_sent >= 0) begin
      if (now.clear_done) begin
        clear_sent = -1;
      end else if (shared.cycle - clear_sent >= 8) begin
        log.error("no o_clear_done within 8 cycles of i_clear");
        clear_sent = -1;
      end
    end
    model.tidy_walks(shared.cycle);

    fetch.update(now);
    cp.update(now);
    foreach (engines[d]) begin
      engines[d].update(now);
    end
    events.update(now);
    teardown.update(now);

    fetch.make_requests();
    cp.make_requests();
    foreach (engines[d]) begin
      engines[d].make_requests(cp.history);
    end
    events.make_requests();
    teardown.make_requests(now);
    foreach (shared.busy[s]) begin
      shared.busy[s] = 1'b0;
    end
    shared.insert_busy = 1'b0;
    fetch.mark_busy();
    cp.mark_busy();
    qctx.step();

    if (shared.cycle - last_progress > WATCHDOG) begin
      log.error($sformatf("no transfer on any port for %0d cycles: %s", WATCHDOG, state_text()));
      log.stop("hang");
    end
    if (shared.cycle > max_cycles) begin
      log.error($sformatf("the test ran past %0d cycles", max_cycles));
      log.stop("cycle limit");
    end
  endfunction

  // valid and payload hold until the transfer; the completion and release buffers may be flushed
  function void check_holds();
    for (int d = 0; d < NUM_DE; d++) begin
      if (previous.edesc_valid[d] && !previous.edesc_ready[d] && (!now.edesc_valid[d] ||
          now.edesc_tag[d] != previous.edesc_tag[d] || now.edesc_gen[d] != previous.edesc_gen[d] ||
          now.edesc_payload[d] != previous.edesc_payload[d])) begin
        log.error($sformatf("o_edesc[%0d] changed before its transfer", d));
      end
      if (previous.done_valid[d] && !previous.done_ready[d] && (!now.done_valid[d] ||
          now.done_tag[d] != previous.done_tag[d] || now.done_gen[d] != previous.done_gen[d] ||
          now.done_flushed[d] != previous.done_flushed[d] || now.done_err[d] != previous.done_err[d])) begin
        log.error($sformatf("o_done[%0d] changed before its transfer", d));
      end
      if (previous.cancel_valid[d] && !previous.cancel_ready[d] && (!now.cancel_valid[d] ||
          now.cancel_tag[d] != previous.cancel_tag[d] || now.cancel_gen[d] != previous.cancel_gen[d])) begin
        log.error($sformatf("o_cancel[%0d] changed before its transfer", d));
      end
      if (now.desc_valid[d] && now.desc_ready[d] && now.de_hold[d] && previous.de_hold[d]) begin
        log.error($sformatf("descriptor taken on engine %0d while it is held", d));
      end
    end
    if (!now.silent) begin
      if (previous.rel_valid && !previous.rel_ready && (!now.rel_valid ||
          now.rel_tag != previous.rel_tag || now.rel_gen != previous.rel_gen ||
          now.rel_cause != previous.rel_cause)) begin
        log.error("o_rel changed before its transfer");
      end
      if (previous.cqe_valid && !previous.cqe_ready && (!now.cqe_valid ||
          now.cqe_cqid != previous.cqe_cqid || now.cqe_sqid != previous.cqe_sqid ||
          now.cqe_cid != previous.cqe_cid || now.cqe_status != previous.cqe_status)) begin
        log.error("o_cqe changed before its transfer");
      end
    end
  endfunction

  function void observe();
    bit moved = 1'b0;
    if (now.rsp_valid) begin
      model.insert_response(now.rsp_ok, now.rsp_tag, now.rsp_gen, now.rsp_sqid, now.rsp_cid,
                            shared.cycle);
      moved = 1'b1;
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (now.edesc_valid[d] && now.edesc_ready[d]) begin
        longint id = longint'(now.edesc_payload[d][63:0]);
        if (!payloads.exists(id) || payloads[id] !== now.edesc_payload[d]) begin
          log.error($sformatf(
                    "o_edesc[%0d] payload %h was never taken on a descriptor port",
                    d,
                    now.edesc_payload[d]
                    ));
        end
        payloads.delete(id);
        model.observe_edesc(d, now.edesc_tag[d], now.edesc_gen[d], id);
        moved = 1'b1;
      end
      if (now.done_valid[d] && now.done_ready[d]) begin
        model.observe_done(d, now.done_tag[d], now.done_gen[d], now.done_flushed[d],
                           now.done_err[d]);
        moved = 1'b1;
      end
      if (now.cancel_valid[d] && now.cancel_ready[d]) begin
        model.observe_cancel(d, now.cancel_tag[d], now.cancel_gen[d]);
        moved = 1'b1;
      end
    end
    if (now.rel_valid && now.rel_ready) begin
      model.observe_rel(now.rel_tag, now.rel_gen, now.rel_cause);
      moved = 1'b1;
    end
    if (now.cqe_valid && now.cqe_ready) begin
      model.observe_cqe(now.cqe_cqid, now.cqe_sqid, now.cqe_cid, now.cqe_status);
      moved = 1'b1;
    end
    if (now.drop_valid) begin
      if (now.drop_kind >= NUM_DROP) begin
        log.error($sformatf("drop of kind %0d", now.drop_kind));
      end else begin
        model.drop_seen[now.drop_kind]++;
      end
    end
    if (now.drop_ins) begin
      model.drop_ins_seen++;
    end
    if (now.abort_emit) begin
      model.emit_seen++;
    end
    if (now.q_cpl_valid) begin
      if (now.q_cpl_sqid >= NUM_Q) begin
        log.error($sformatf("o_q_cpl for sqid %0d", now.q_cpl_sqid));
      end else begin
        model.qcpl_seen[now.q_cpl_sqid]++;
      end
    end
    if (now.fence_valid) begin
      model.observe_fence_event(now.fence_sqid);
    end
    if (now.bind_valid) begin
      model.observe_bind_event(now.bind_tag, now.bind_gen, now.bind_de);
    end
    for (int s = 0; s < NUM_WALK; s++) begin
      if (now.walk_done[s]) begin
        model.walk_done(s, now.walk_found[s], shared.cycle);
        moved = 1'b1;
      end
    end
    if (moved) begin
      last_progress = shared.cycle;
    end
  endfunction

  function tag_op make_op(op_kind_e kind);
    tag_op op = new();
    op.kind = kind;
    op.silent = now.silent;
    op.seq = shared.cycle;
    return op;
  endfunction

  function int sq_epoch_of(int sqid);
    return (sqid < NUM_Q) ? now.sq_epoch[sqid] : -1;
  endfunction

  function void takes();
    int main = 0;
    if (now.ins_valid && now.ins_ready) begin
      int s = now.ins_sqid;
      bit in_range = s < NUM_Q;
      model.take_insert(s, now.ins_cid, now.ins_epoch, now.ins_aer,
                        in_range ? now.sq_state[s] : Q_IDLE, in_range ? now.sq_epoch[s] : -1,
                        in_range ? now.sq_fenced[s] : 1'b0, now.gfence_acked, now.silent,
                        shared.cycle);
      ins_takes++;
      ins_stalled = 0;
      silent_stalled = 0;
      last_progress = shared.cycle;
    end else if (now.ins_valid) begin
      if (now.silent) begin
        silent_stalled++;
        if (silent_stalled > 3) begin
          log.error("insert not taken in silent mode");
          silent_stalled = 0;
        end
      end else if (free_tags() > 0) begin
        ins_stalled++;
        if (ins_stalled > 16) begin
          log.error($sformatf(
                    "insert held for %0d cycles while %0d tags are free", ins_stalled, free_tags()
                    ));
          ins_stalled = 0;
        end
      end else begin
        ins_stalled = 0;
      end
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (now.desc_valid[d] && now.desc_ready[d]) begin
        tag_op op = make_op(KIND_DESC);
        op.engine = d;
        op.tag = now.desc_tag[d];
        op.gen = now.desc_gen[d];
        op.sqid = now.desc_sqid[d];
        op.epoch = now.desc_epoch[d];
        op.sq_epoch = sq_epoch_of(op.sqid);
        op.payload = longint'(now.desc_payload[d][63:0]);
        payloads[op.payload] = now.desc_payload[d];
        model.take_op(op);
        main++;
      end
      if (now.edone_valid[d] && now.edone_ready[d]) begin
        tag_op op = make_op(KIND_DONE);
        op.engine = d;
        op.tag = now.edone_tag[d];
        op.gen = now.edone_gen[d];
        op.flushed = now.edone_flushed[d];
        op.err = now.edone_err[d];
        model.take_op(op);
        main++;
      end
    end
    if (now.cpl_valid && now.cpl_ready) begin
      tag_op op = make_op(KIND_CPL);
      op.tag = now.cpl_tag;
      op.gen = now.cpl_gen;
      op.sqid = now.cpl_sqid;
      op.cid = now.cpl_cid;
      op.epoch = now.cpl_epoch;
      op.sq_epoch = sq_epoch_of(op.sqid);
      op.status = now.cpl_status;
      model.take_op(op);
      main++;
    end
    if (now.abt_valid && now.abt_ready) begin
      tag_op op = make_op(KIND_ABORT);
      op.tag   = now.abt_tag;
      op.gen   = now.abt_gen;
      op.cause = now.abt_cause;
      model.take_op(op);
      main++;
    end
    if (main > 1) begin
      log.error($sformatf("the main lane took %0d operations in one cycle", main));
    end
    if (main != 0) begin
      main_takes += main;
      last_progress = shared.cycle;
    end
  endfunction

  // tags certainly free for the insert lane, less the inserts not yet answered
  function int free_tags();
    int free = NUM_TAGS - model.fill;
    foreach (model.free_queue[i]) begin
      free += (model.free_queue[i].worlds[0].end_seq <= shared.cycle - 8);
    end
    foreach (model.inserts[i]) begin
      free -= model.inserts[i].ok;
    end
    return free;
  endfunction

  task run(int cycles);
    repeat (cycles) begin
      tick();
      if (log.errors > 10) begin
        break;
      end
    end
  endtask

  function bit lane_idle();
    bit idle = cp.cpl_queue.size() == 0 && events.queue.size() == 0 && qctx.changes.size() == 0;
    foreach (cp.desc_queue[d]) begin
      idle &= cp.desc_queue[d].size() == 0;
    end
    foreach (engines[d]) begin
      idle &= engines[d].queue.size() == 0;
    end
    return idle;
  endfunction

  function bit requests_idle();
    bit idle = fetch.queue.size() == 0 && cp.cpl_queue.size() == 0 && events.queue.size() == 0 &&
        fetch.waiting.size() == 0 && qctx.changes.size() == 0;
    foreach (cp.desc_queue[d]) begin
      idle &= cp.desc_queue[d].size() == 0;
    end
    foreach (engines[d]) begin
      idle &= engines[d].queue.size() == 0;
    end
    return idle;
  endfunction

  // stop new work, end every command with delete walks and check that every output came
  task drain(int limit = 60000);
    longint started = shared.cycle;
    longint last_walk[NUM_Q];
    shared.stop = 1'b1;
    all_stalled(1'b0);
    all_ready(1'b1);
    foreach (engines[d]) begin
      engines[d].paused = 1'b0;
    end
    foreach (last_walk[q]) begin
      last_walk[q] = -1000;
    end
    while (shared.cycle - started < limit && log.errors <= 10) begin
      tick();
      // an insert may wait on a full table until the walks below free tags
      if (!teardown.idle() || !lane_idle()) begin
        continue;
      end
      if (model.active.num() == 0 && model.inserts.size() == 0 && now.table_empty) begin
        break;
      end
      if (model.live_count() == 0 && shared.cycle - last_progress > 200) begin
        break;
      end
      for (int q = 0; q < NUM_Q; q++) begin
        int slot = teardown.free_slot();
        if (slot >= 0 && (model.live_high[q] > 0 || now.q_live[q]) &&
            teardown.walks_on_sq[q] == 0 && shared.cycle - last_walk[q] > 200) begin
          teardown.start(slot, q, 1'b0, 0, CAUSE_SQ_DELETED);
          last_walk[q] = shared.cycle;
        end
      end
    end
    repeat (20) tick();
    foreach (model.active[id]) begin
      log.debug($sformatf(
                "left at the end: %s%s", model.active[id].text(), model.active[id].worlds_text()));
    end
    if (shared.cycle - started >= limit) begin
      log.error(
          $sformatf(
          "the table did not drain within %0d cycles: %0d live tags", limit, model.live_count()));
    end
    model.check_quiet(1'b1);
    if (!now.table_empty || now.q_live != 0) begin
      log.error(
          $sformatf(
          "after the drain o_table_empty is %0d and o_q_live is %h", now.table_empty, now.q_live));
    end
  endtask

  function string state_text();
    string text = $sformatf(
        "\n  %0d live tags, %0d inserts unanswered, %0d queue changes waiting",
        model.live_count(),
        model.inserts.size(),
        qctx.changes.size()
    );
    if (fetch.queue.size() != 0) begin
      text = {
        text, $sformatf("\n  insert sqid %0d waits, ready %0d", fetch.queue[0].sqid, now.ins_ready)
      };
    end
    foreach (cp.desc_queue[d]) begin
      if (cp.desc_queue[d].size() != 0) begin
        text = {
          text,
          $sformatf(
              "\n  descriptor on engine %0d waits, ready %0d, held %0d",
              d,
              now.desc_ready[d],
              now.de_hold[d]
          )
        };
      end
    end
    foreach (engines[d]) begin
      if (engines[d].queue.size() != 0) begin
        text = {
          text, $sformatf("\n  done report on engine %0d waits, ready %0d", d, now.edone_ready[d])
        };
      end
      if (engines[d].held.size() != 0) begin
        text = {
          text,
          $sformatf(
              "\n  engine %0d holds %0d descriptors%s%s",
              d,
              engines[d].held.size(),
              engines[d].paused ? ", paused" : "",
              engines[d].hold ? ", held" : ""
          )
        };
      end
    end
    if (cp.cpl_queue.size() != 0) begin
      text = {text, $sformatf("\n  completion request waits, ready %0d", now.cpl_ready)};
    end
    if (events.queue.size() != 0) begin
      text = {text, $sformatf("\n  abort waits, ready %0d", now.abt_ready)};
    end
    foreach (teardown.slot_walking[s]) begin
      if (teardown.slot_walking[s]) begin
        text = {
          text,
          $sformatf(
              "\n  walk on slot %0d (sqid %0d) since cycle %0d",
              s,
              teardown.slot_sqid[s],
              teardown.walk_started[s]
          )
        };
      end
    end
    foreach (teardown.stage[q]) begin
      if (teardown.stage[q] != 0) begin
        text = {text, $sformatf("\n  delete of sqid %0d at stage %0d", q, teardown.stage[q])};
      end
    end
    return text;
  endfunction

  function string stats();
    return $sformatf(
        {
          "%0d inserts (%0d accepted, %0d refused), %0d main-lane operations, ",
          "%0d normal and %0d abort completions, drops %p, ",
          "%0d walks (%0d finds found, longest %0d cycles), %0d deletes, %0d engine holds, ",
          "at most %0d open histories of one tag"
        },
        ins_takes,
        fetch.accepted,
        fetch.refused,
        main_takes,
        model.cpl_normal,
        model.cpl_abort,
        model.drop_seen,
        teardown.walks_done,
        teardown.finds_found,
        teardown.longest_walk,
        teardown.deletes_done,
        teardown.holds_done,
        model.max_worlds
    );
  endfunction
endclass
