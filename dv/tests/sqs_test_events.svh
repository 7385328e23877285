typedef struct {
  longint trigger;
  owner_e owner;
  int source;
  int other_source;
  int qid;
  int tag;
  int gen;
  int sqid;
  int cid;
  bit tap;
} event_cause_t;

// what the events tests share: severity table edits, log lookups and the actions
class sqs_test_event_base extends sqs_test_directed;
  bit [31:0] severity_default;

  function new(string name);
    super.new(name);
    severity_default = 32'h001f_02f5;
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 10;
    cfg.fetch_axi = 1'b0;
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    cfg.none_weight = 1;
    cfg.desc_max = 1;
    cfg.burst_max = 2;
    cfg.rd_latency = 40;
    cfg.sq_depth = 8;
    cfg.msix_permille = 0;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  function bit [31:0] with_severity(int event_class, int level);
    bit [31:0] value = severity_default;
    value[2*event_class+:2] = 2'(level);
    return value;
  endfunction

  task set_severity(int event_class, int level);
    write_reg(sqs_fw::REG_SEVERITY, with_severity(event_class, level));
  endtask

  // first log entry of a class among those written since a pointer, with an optional ID
  task find_entry(int since, int event_class, int id, output log_entry_t found, output bit ok);
    log_entry_t entries[$];
    ok = 1'b0;
    read_new_log(since, entries);
    foreach (entries[i]) begin
      if (!ok && entries[i].event_class == event_class && (id < 0 || entries[i].id == id)) begin
        found = entries[i];
        ok = 1'b1;
      end
    end
  endtask

  task wait_cfs(int limit);
    for (int cycles = 0; cycles < limit && vif.o_csts_cfs !== 1'b1; cycles++) begin
      env.wait_cycles(1);
    end
    settle();
  endtask

  // CSTS.CFS and o_gfence within 8 cycles of the cycle that carried the error
  // (o_gfence may already be high, as in a shutdown)
  function void expect_fence_latency(longint trigger, string what);
    longint fence = probe.gfence_rise;
    check(probe.cfs_rise >= trigger && probe.cfs_rise - trigger <= 8, $sformatf(
          "%s: CSTS.CFS rose %0d cycles after the error, 8 allowed", what, probe.cfs_rise - trigger
          ));
    check(fence < trigger && vif.o_gfence === 1'b1 || fence >= trigger && fence - trigger <= 8,
          $sformatf("%s: o_gfence rose %0d cycles after the error, 8 allowed", what, fence - trigger
          ));
  endfunction

  task expect_fatal_state(string what);
    bit [31:0] status;
    bit [31:0] irq;
    read_reg(sqs_fw::REG_STATUS, status);
    read_reg(sqs_fw::REG_IRQ_STATUS, irq);
    check(status[1] && status[12] && status[11:8] == CST_FATAL && status[0], $sformatf(
          "%s: STATUS reads 0x%08h after a fatal event", what, status));
    check(irq[2], $sformatf("%s: IRQ_STATUS.FATAL not set", what));
    check(vif.o_gfence === 1'b1, $sformatf("%s: o_gfence low after a fatal event", what));
  endtask

  // an SQ torn down by a queue event reports an unsolicited done entry
  task expect_queue_fault(int qid, int limit, string what);
    bit seen = 1'b0;
    for (int cycles = 0; cycles < limit && !seen; cycles++) begin
      env.wait_cycles(1);
      foreach (env.fw.unsolicited[i]) begin
        if (env.fw.unsolicited[i].qid == qid && env.fw.unsolicited[i].ticket == 0
            && env.fw.unsolicited[i].op == OP_QUEUE_FAULT) begin
          seen = 1'b1;
        end
      end
    end
    check(seen, $sformatf("%s: no QUEUE_FAULT done entry for SQ %0d", what, qid));
    env.fw.unsolicited.delete();
  endtask

  // a queue watchdog event needs Q_WDG cycles without a completion on its SQ
  task check_queue_watchdog(int since, int limit, string what);
    log_entry_t entries[$];
    read_new_log(since, entries);
    foreach (entries[i]) begin
      longint last = -1;
      if (entries[i].event_class != EV_Q_WDG) begin
        continue;
      end
      foreach (probe.cqes[k]) begin
        if (probe.cqes[k].sqid == entries[i].id && probe.stamp_of(
                probe.cqes[k].cycle
            ) <= entries[i].stamp) begin
          last = probe.stamp_of(probe.cqes[k].cycle);
        end
      end
      check(last < 0 || entries[i].stamp - last >= limit - 2, $sformatf(
            "%s: queue watchdog event on SQ %0d at %0d, %0d cycles after its last completion (Q_WDG %0d)",
            what,
            entries[i].id,
            entries[i].stamp,
            entries[i].stamp - last,
            limit
            ));
    end
  endtask

  // one data burst with an error response on the given engine
  task tap_error(int e, bit [1:0] resp, output event_cause_t cause);
    int known = probe.burst_errors.size();
    if (resp == 2'b11) begin
      env.hosts[e].decerr_permille = 1000;
    end else begin
      env.hosts[e].slverr_permille = 1000;
    end
    for (int cycles = 0; cycles < 5000 && probe.burst_errors.size() == known; cycles++) begin
      env.wait_cycles(1);
    end
    env.hosts[e].decerr_permille = 0;
    env.hosts[e].slverr_permille = 0;
    cause.trigger = -1;
    foreach (probe.burst_errors[i]) begin
      if (i >= known && cause.trigger < 0 && probe.burst_errors[i].eng == e) begin
        cause.trigger = probe.burst_errors[i].cycle;
        cause.tag = probe.burst_errors[i].id;
      end
    end
    check(cause.trigger >= 0, $sformatf("no error response on engine %0d", e));
    cause.tap = 1'b1;
    cause.source = e;
    cause.qid = cause.tag;
    if (e >= ENG_RD0 && e < ENG_CQP && cause.tag >= 0 && cause.tag < NUM_TAGS) begin
      cause.owner = OWNER_DATA_TAP;
      cause.gen   = probe.tag_gen[cause.tag];
      cause.sqid  = probe.tag_sq[cause.tag];
      cause.cid   = probe.tag_cid[cause.tag];
    end else if (e == ENG_FETCH) begin
      cause.owner = OWNER_SQ;
    end else begin
      cause.owner = OWNER_OTHER;
    end
  endtask
endclass

// every event class at every severity: its log entry and its action
class sqs_test_event_matrix extends sqs_test_event_base;
  int classes[$];

  function new(string name, int classes[$]);
    super.new(name);
    this.classes = classes;
    max_cycles   = 600000;
  endfunction

  // a read command whose burst has just started and is not yet reported done
  function sqs_cmd pick_running();
    foreach (env.cp.by_key[k]) begin
      sqs_cmd cmd = env.cp.by_key[k];
      if (cmd.kind == KIND_READ && cmd.num_desc > 0 && cmd.sent == cmd.num_desc && cmd.done < cmd.sent
          && !cmd.released && !cmd.cpl_queued && probe.tag_open[cmd.tag] > 0
          && now() - probe.tag_addr_at[cmd.tag] < 20) begin
        return cmd;
      end
    end
    return null;
  endfunction

  task provoke(int event_class, output event_cause_t cause);
    cause.trigger = -1;
    cause.tap = 1'b0;
    cause.qid = -1;
    cause.tag = -1;
    cause.source = -1;
    cause.other_source = -1;
    case (event_class)
      EV_SLVERR: tap_error(ENG_RD0, 2'b10, cause);
      EV_DECERR: tap_error(ENG_WR0, 2'b11, cause);
      EV_DONE_ERR: begin
        int known = probe.edones.size();
        event_cause_t tap;
        tap_error(ENG_RD0, 2'b10, tap);
        for (int cycles = 0; cycles < 2000 && cause.trigger < 0; cycles++) begin
          env.wait_cycles(1);
          foreach (probe.edones[i]) begin
            if (i >= known && cause.trigger < 0 && probe.edones[i].err) begin
              cause.trigger = probe.edones[i].cycle;
              cause.tag = probe.edones[i].tag;
              cause.gen = probe.edones[i].gen;
              cause.sqid = probe.edones[i].sqid;
              cause.cid = probe.edones[i].cid;
              cause.source = probe.edones[i].de + 1;
            end
          end
        end
        check(cause.trigger >= 0, "no done report with the error flag");
        cause.owner = OWNER_TAG;
        cause.tap   = 1'b1;
      end
      EV_PARITY: begin
        cause.source = ENG_CQP;
        @(posedge vif.i_clk);
        vif.i_par_err[ENG_CQP] <= 1'b1;
        @(posedge vif.i_clk);
        vif.i_par_err[ENG_CQP] <= 1'b0;
        settle();
        cause.trigger = now() - 2;
        cause.owner = OWNER_OTHER;
        cause.tap = 1'b1;
      end
      EV_ENG_WDG: begin
        int e = ENG_RD0;
        write_reg(sqs_fw::REG_ENG_WDG, 300);
        for (int cycles = 0; cycles < 5000 && probe.outstanding(e) == 0; cycles++) begin
          env.wait_cycles(1);
        end
        env.hosts[e].stall(700);
        cause.trigger = now();
        env.wait_cycles(400);
        write_reg(sqs_fw::REG_ENG_WDG, 0);
        cause.source = e;
        cause.owner  = OWNER_OTHER;
      end
      EV_Q_WDG: begin
        int q = 1;
        sqs_cmd stuck[$];
        write_reg(sqs_fw::REG_Q_WDG, 600);
        env.cp.hold_cpl_sq[q] = 1'b1;
        for (int cycles = 0; cycles < 3000 && stuck.size() == 0; cycles++) begin
          env.wait_cycles(1);
          parked_cpls_of(q, stuck);
        end
        check(stuck.size() > 0, "no completion of SQ 1 could be held back");
        cause.trigger = now();
        env.wait_cycles(1200);
        wait_quiet(q, 600 + 2 * NUM_Q + 40, 5000);
        write_reg(sqs_fw::REG_Q_WDG, 0);
        env.cp.release_sq(q);
        cause.source = 31;
        cause.qid = q;
        cause.sqid = q;
        cause.owner = OWNER_SQ;
      end
      EV_PROTO_INSERT: begin
        int q = 1;
        env.pcie.shutdown(1'b0);
        for (int cycles = 0; cycles < 20000 && vif.o_csts_shst !== SHST_COMPLETE; cycles++) begin
          env.wait_cycles(1);
        end
        check(vif.o_csts_shst === SHST_COMPLETE, "normal shutdown did not complete");
        // a fetch engine that breaks the fence: one insert after its acknowledge
        env.fetch.ins_queue.push_back(env.fetch.new_cmd(q, 1'b0));
        for (int cycles = 0; cycles < 200 && cause.trigger < 0; cycles++) begin
          env.wait_cycles(1);
          if (probe.inserts.size() > 0 && probe.inserts[$].sqid == q && probe.inserts[$].cycle > now() - 3) begin
            cause.trigger = probe.inserts[$].cycle;
            check(!probe.inserts[$].ok,
                  "an insert after the global fence acknowledge was accepted");
          end
        end
        check(cause.trigger >= 0, "the insert after the fence acknowledge was not answered");
        cause.source = ENG_FETCH;
        cause.qid = q;
        cause.sqid = q;
        cause.owner = OWNER_SQ;
      end
      EV_PROTO_DONE: begin
        // slow R beats keep the first descriptor's burst open while the second one
        // starts. An attempt counts only if the second burst was on the tap at least two
        // cycles before the first done report, since a same-cycle handshake is not defined.
        // an engine that breaks the one-descriptor-per-tag rule is what raises the event
        cfg.eng_tag_serial = 1'b0;
        cfg.rready_pct  = 10;
        cfg.eng_bursts  = 64;
        cfg.eng_running = 8;
        for (int attempt = 0; attempt < 6 && cause.trigger < 0; attempt++) begin
          sqs_cmd victim = pick_running();
          for (int cycles = 0; cycles < 5000 && victim == null; cycles++) begin
            env.wait_cycles(1);
            victim = pick_running();
          end
          if (victim != null) begin
            desc_item_t item;
            int before_done = probe.edones.size();
            longint done_at = -1;
            victim.bursts = new[255] (victim.bursts);
            victim.bursts[254] = 1;
            item.cmd = victim;
            item.index = 254;
            item.serial = victim.serial * 256 + 254;
            env.cp.desc_queue[victim.de].insert(env.cp.desc_valid[victim.de] ? 1 : 0, item);
            for (int cycles = 0; cycles < 5000 && done_at < 0; cycles++) begin
              env.wait_cycles(1);
              for (int i = before_done; i < probe.edones.size(); i++) begin
                if (done_at < 0 && probe.edones[i].tag == victim.tag && probe.edones[i].gen == victim.gen) begin
                  done_at = probe.edones[i].cycle;
                end
              end
            end
            if (done_at >= 0 && probe.tag_open[victim.tag] > 0 && probe.tag_addr_at[victim.tag] + 2 <= done_at) begin
              cause.trigger = done_at;
              cause.tag = victim.tag;
              cause.gen = victim.gen;
              cause.sqid = victim.sqid;
              cause.cid = victim.cid;
              cause.source = victim.de + 1;
            end
          end
        end
        check(cause.trigger >= 0,
              "no done report arrived while its tag had another burst on the tap");
        cfg.rready_pct = 100;
        cfg.eng_bursts = 8;
        cfg.eng_running = 4;
        cause.owner = OWNER_TAG;
      end
      EV_PROTO_BIND: begin
        // The descriptor goes to a port with nothing queued whose engine has room, and the
        // attempt counts only if the victim still had bursts on its tap when it was taken.
        for (int attempt = 0; attempt < 8 && cause.trigger < 0; attempt++) begin
          sqs_cmd victim = pick_running();
          int other = -1;
          for (int cycles = 0; cycles < 5000 && other < 0; cycles++) begin
            if (victim != null) begin
              for (int i = 1; i < NUM_DE && other < 0; i++) begin
                int port = (victim.de + i) % NUM_DE;
                if (env.cp.desc_queue[port].size() == 0 && !env.cp.desc_valid[port]
                    && env.engines[port].waiting.size() + 1 < cfg.eng_depth) begin
                  other = port;
                end
              end
            end
            if (other < 0) begin
              env.wait_cycles(1);
              victim = pick_running();
            end
          end
          if (other >= 0) begin
            desc_item_t item;
            int known = probe.desc_taken[other];
            bit live = 1'b0;
            victim.bursts = new[256] (victim.bursts);
            victim.bursts[255] = 1;
            item.cmd = victim;
            item.index = 255;
            item.serial = victim.serial * 256 + 255;
            env.cp.desc_queue[other].push_back(item);
            for (int cycles = 0; cycles < 2000 && probe.desc_taken[other] == known; cycles++) begin
              env.wait_cycles(1);
              live = probe.tag_open[victim.tag] > 0;
            end
            if (live && probe.desc_taken[other] != known) begin
              cause.trigger = now();
              cause.tag = victim.tag;
              cause.gen = victim.gen;
              cause.sqid = victim.sqid;
              cause.cid = victim.cid;
              cause.source = other + 1;
              cause.other_source = victim.de + 1;
            end else begin
              env.wait_cycles(400);
            end
          end
        end
        check(cause.trigger >= 0, "no descriptor for a tag bound to another engine was taken while the tag ran");
        cause.owner = OWNER_TAG;
      end
      EV_QSC_TIMEOUT: begin
        int e = ENG_RD0;
        write_reg(sqs_fw::REG_QSC_TIMEOUT, 300);
        for (int cycles = 0; cycles < 5000 && probe.outstanding(e) == 0; cycles++) begin
          env.wait_cycles(1);
        end
        env.hosts[e].stall(1500);
        cause.trigger = now();
        env.pcie.disable_ctrl();
        wait_cfs(5000);
        cause.source = e;
        cause.owner  = OWNER_OTHER;
      end
      default:
      sqs_tb_log::error($sformatf("class %0d cannot be raised from the ports", event_class));
    endcase
  endtask

  task one_case(int event_class, int level);
    int expected;
    int written;
    int events_before;
    int events_after;
    bit [31:0] value;
    bit ok;
    log_entry_t entry;
    event_cause_t cause;
    string what = $sformatf("class %0d at severity %0d", event_class, level);

    set_severity(event_class, level);
    read_reg(sqs_fw::REG_SEVERITY, value);
    check(value == (with_severity(event_class, level) | 32'h000f_0000), $sformatf(
          "%s: SEVERITY reads 0x%08h", what, value));
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    log_pointer(written);
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, events_before);

    provoke(event_class, cause);
    expected = promoted_severity(event_class, level, cause.owner, cause.qid);
    if (expected == SEV_FATAL) begin
      wait_cfs(3000);
    end else begin
      env.wait_cycles(400);
    end

    // log entry
    find_entry(
        written, event_class,
        (cause.owner == OWNER_OTHER) ? -1 : ((cause.owner == OWNER_SQ) ? cause.qid : cause.tag),
        entry, ok);
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, events_after);
    check(events_after > events_before, $sformatf("%s: EVENT_CNT did not rise", what));
    check(ok, $sformatf("%s: no log entry", what));
    if (ok) begin
      $display("%s: logged %s", what, describe_log(entry));
      check(entry.level == expected, $sformatf(
            "%s: logged with severity %0d, expected %0d", what, entry.level, expected));
      if (cause.source >= 0) begin
        check(entry.source == cause.source || entry.source == cause.other_source, $sformatf(
              "%s: logged with source %0d, expected %0d", what, entry.source, cause.source));
      end
      case (cause.owner)
        OWNER_TAG, OWNER_DATA_TAP: begin
          check(!entry.qid_kind && entry.id == cause.tag, $sformatf(
                "%s: logged for %s %0d, expected tag %0d",
                what,
                entry.qid_kind ? "QID" : "tag",
                entry.id,
                cause.tag
                ));
        end
        OWNER_SQ: begin
          check(entry.qid_kind && entry.id == cause.qid, $sformatf(
                "%s: logged for %s %0d, expected QID %0d",
                what,
                entry.qid_kind ? "QID" : "tag",
                entry.id,
                cause.qid
                ));
        end
        default: begin
          check(
              !entry.qid_kind && entry.id == 0, $sformatf(
              "%s: logged for %s %0d, expected none", what, entry.qid_kind ? "QID" : "tag", entry.id
              ));
        end
      endcase
      // the parity pulse is timed by this thread, so its cycle is known to a cycle or two
      if (cause.tap && cause.trigger >= 0) begin
        longint stamp = probe.stamp_of(cause.trigger);
        int slack = (event_class == EV_PARITY) ? 2 : 0;
        check(entry.stamp >= stamp - slack && entry.stamp <= stamp + slack, $sformatf(
              "%s: timestamp %0d, the event was flagged at %0d", what, entry.stamp, stamp));
      end
    end
    read_reg(sqs_fw::REG_IRQ_STATUS, value);
    check(value[1], $sformatf("%s: IRQ_STATUS.EVENT not set", what));
    check_queue_watchdog(written, 600, what);

    // action
    case (expected)
      SEV_FATAL: begin
        check(vif.o_csts_cfs === 1'b1, $sformatf("%s: CSTS.CFS not set", what));
        if (cause.tap && event_class != EV_QSC_TIMEOUT) begin
          expect_fence_latency(cause.trigger, what);
        end
        if (event_class == EV_QSC_TIMEOUT) begin
          env.pcie.wait_rdy(1'b0, 20000);
          settle();
          ctrl_resets++;
          env.wait_cycles(10);
          enable();
          create_queues();
        end else begin
          expect_fatal_state(what);
          recover();
        end
      end
      SEV_QUEUE: begin
        check(vif.o_csts_cfs === 1'b0, $sformatf("%s: CSTS.CFS set by a queue event", what));
        if (vif.o_csts_cfs === 1'b1) begin
          dump_log(what);
        end
        expect_queue_fault(cause.qid, 20000, what);
        if (event_class == EV_PROTO_INSERT) begin
          recover();
        end else begin
          env.fw.create_queue(cause.qid, cq_of(cause.qid), 1'b0);
        end
      end
      SEV_COMMAND: begin
        probe_cqe_t cqe;
        cqe.cycle = -1;
        check(vif.o_csts_cfs === 1'b0, $sformatf("%s: CSTS.CFS set by a command event", what));
        for (int cycles = 0; cycles < 5000 && cqe.cycle < 0; cycles += 10) begin
          env.wait_cycles(10);
          cqe = probe.find_cqe(cause.sqid, cause.cid, cause.trigger - 2000);
        end
        cqe = probe.find_cqe(cause.sqid, cause.cid, cause.trigger - 2000);
        check(cqe.cycle >= 0 && cqe.status == status_of(CAUSE_DATA_ERR), $sformatf(
              "%s: SQ %0d CID 0x%0h not ended with the DATA_ERR status", what, cause.sqid, cause.cid
              ));
        if (event_class == EV_PROTO_BIND || event_class == EV_PROTO_DONE) begin
          bit released = 1'b0;
          foreach (probe.rels[i]) begin
            if (probe.rels[i].tag == cause.tag && probe.rels[i].gen == cause.gen
                && probe.rels[i].cause == CAUSE_DATA_ERR) begin
              released = 1'b1;
            end
          end
          check(released, $sformatf("%s: tag %0d not released with cause DATA_ERR", what, cause.tag
                ));
        end
      end
      default: begin
        check(vif.o_csts_cfs === 1'b0, $sformatf("%s: CSTS.CFS set by a logged event", what));
        if (event_class == EV_PROTO_INSERT) begin
          recover();
        end
        if (event_class == EV_DONE_ERR) begin
          probe_cqe_t cqe;
          cqe.cycle = -1;
          for (int cycles = 0; cycles < 5000 && cqe.cycle < 0; cycles += 10) begin
            env.wait_cycles(10);
            cqe = probe.find_cqe(cause.sqid, cause.cid, cause.trigger - 2000);
          end
          cqe = probe.find_cqe(cause.sqid, cause.cid, cause.trigger - 2000);
          check(cqe.cycle >= 0 && cqe.status == status_of(CAUSE_DATA_ERR), $sformatf(
                "%s: SQ %0d CID 0x%0h with an error mark not completed with the DATA_ERR status",
                what,
                cause.sqid,
                cause.cid
                ));
        end
      end
    endcase
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    env.wait_cycles(200);
  endtask

  virtual task body();
    start();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(1000);
    foreach (classes[i]) begin
      if (classes[i] == EV_QSC_TIMEOUT) begin
        one_case(classes[i], SEV_LOG);
        continue;
      end
      for (int level = SEV_LOG; level <= SEV_FATAL; level++) begin
        one_case(classes[i], level);
      end
    end
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// CSTS.CFS and o_gfence within 8 cycles of a fatal tap error on every engine, with the
// worst case of each kind of engine as a figure
class sqs_test_fatal_fence extends sqs_test_event_base;
  string kinds[5] = '{"fetch", "read", "write", "cq_post", "msix"};
  longint worst_cfs[5];
  longint worst_gfence[5];

  function new(string name);
    super.new(name);
    severity_default = 32'h001f_02ff;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_axi = 1'b1;
    cfg.msix_permille = 100;
    severity = 32'h001f_02ff;
  endfunction

  function int kind_of(int e);
    if (e == ENG_FETCH) return 0;
    if (e < ENG_WR0) return 1;
    if (e < ENG_CQP) return 2;
    if (e == ENG_CQP) return 3;
    return 4;
  endfunction

  task one_error(int e, bit [1:0] resp);
    event_cause_t cause;
    longint cfs;
    longint gfence;
    string what = $sformatf("fatal %s on engine %0d", (resp == 2'b11) ? "DECERR" : "SLVERR", e);
    tap_error(e, resp, cause);
    wait_cfs(100);
    expect_fence_latency(cause.trigger, what);
    cfs = probe.cfs_rise - cause.trigger;
    gfence = probe.gfence_rise - cause.trigger;
    $display("measure: %s, CSTS.CFS %0d and o_gfence %0d cycles after the error", what, cfs,
             gfence);
    check(cause.trigger >= 0 && cfs >= 0 && gfence >= 0, $sformatf(
          "%s: CSTS.CFS or o_gfence did not rise after the error", what));
    if (cfs > worst_cfs[kind_of(e)]) begin
      worst_cfs[kind_of(e)] = cfs;
    end
    if (gfence > worst_gfence[kind_of(e)]) begin
      worst_gfence[kind_of(e)] = gfence;
    end
    expect_fatal_state(what);
    recover();
    env.wait_cycles(500);
  endtask

  virtual task body();
    int first_of_kind[$];
    first_of_kind = '{ENG_FETCH, ENG_RD0, ENG_WR0, ENG_CQP, ENG_MSIX};
    foreach (kinds[k]) begin
      worst_cfs[k] = -1;
      worst_gfence[k] = -1;
    end
    start();
    bring_up();
    create_queues();
    env.fetch.generate_on = 1'b1;
    env.msix.generate_on  = 1'b1;
    env.wait_cycles(1000);

    // SLVERR on every engine, then DECERR on one of each kind
    for (int e = 0; e < NUM_ENG; e++) begin
      one_error(e, 2'b10);
    end
    foreach (first_of_kind[i]) begin
      one_error(first_of_kind[i], 2'b11);
    end

    foreach (kinds[k]) begin
      figure({"fence_cfs_", kinds[k]}, worst_cfs[k], "cycles", 0);
      figure({"fence_gfence_", kinds[k]}, worst_gfence[k], "cycles", 0);
    end
    env.drain();
  endtask
endclass

// SLVERR on a CQ post write while a normal shutdown waits (design review finding 8)
class sqs_test_cqp_error_shutdown extends sqs_test_event_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct  = 30;
    cfg.wr_latency = 300;
    cfg.cqp_bursts = 32;
    cfg.sq_depth   = 16;
  endfunction

  virtual task body();
    event_cause_t cause;
    log_entry_t entries[$];
    int written;

    start();
    bring_up();
    create_queues();
    traffic(3000);
    env.pcie.shutdown(1'b0);
    env.wait_cycles(20);
    check(vif.o_csts_shst === SHST_PROCESSING,
          "shutdown not in progress when the error is injected");
    tap_error(ENG_CQP, 2'b10, cause);
    wait_cfs(100);
    expect_fence_latency(cause.trigger, "SLVERR on CQ post in shutdown");
    check(vif.o_csts_shst === SHST_COMPLETE, "the fatal event did not end the shutdown");
    check(probe.shst_done_at >= cause.trigger && probe.shst_done_at - cause.trigger <= 8, $sformatf(
          "SHST complete %0d cycles after the fatal error", probe.shst_done_at - cause.trigger));
    expect_fatal_state("SLVERR on CQ post in shutdown");

    // every engine drains and acknowledges its quiesce without a timeout
    for (int cycles = 0; cycles < 10000 && vif.i_qsc_ack != {NUM_ENG{1'b1}}; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_qsc_req == {NUM_ENG{1'b1}} && vif.i_qsc_ack == {NUM_ENG{1'b1}},
          "the engines did not all drain after the fatal event");
    env.wait_cycles(vif.o_csts_rdy ? 20000 : 0);
    read_log(entries, written);
    foreach (entries[i]) begin
      check(entries[i].event_class != EV_QSC_TIMEOUT && entries[i].event_class != EV_LOST_ACTION,
            $sformatf("logged %s after the fatal error", describe_log(entries[i])));
    end
    check(vif.o_csts_rdy === 1'b1, "CSTS.RDY fell without a controller reset");

    recover();
    traffic(2000);
    env.drain();
  endtask
endclass

// SLVERR on every read burst of two engines (design review finding 12)
class sqs_test_error_storm extends sqs_test_event_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fetch_pct = 60;
    cfg.read_weight = 4;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.burst_max = 1;
    cfg.rd_latency = 20;
    cfg.eng_bursts = 32;
    cfg.sq_depth = 16;
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int storm[$];
    int events_before;
    int events_after;
    int lost_before;
    int lost_after;
    int tap_events = 0;
    int done_events = 0;
    int written;
    longint started;
    longint stopped;
    bit [31:0] status;
    probe_done_t marked[$];
    log_entry_t entries[$];

    storm.push_back(ENG_RD0);
    if (NUM_DMA > 1) begin
      storm.push_back(ENG_RD0 + 1);
    end
    start();
    bring_up();
    create_queues();
    traffic(1000);
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, events_before);
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost_before);

    started = now();
    foreach (storm[i]) begin
      env.hosts[storm[i]].slverr_permille  = 1000;
      env.hosts[storm[i]].error_every_beat = 1'b1;
    end
    env.wait_cycles(3000);
    foreach (storm[i]) begin
      env.hosts[storm[i]].slverr_permille  = 0;
      env.hosts[storm[i]].error_every_beat = 1'b0;
    end
    env.drain();
    stopped = now();

    foreach (probe.burst_errors[i]) begin
      if (probe.burst_errors[i].cycle >= started) begin
        tap_events++;
      end
    end
    foreach (probe.edones[i]) begin
      if (probe.edones[i].cycle >= started && probe.edones[i].err) begin
        done_events++;
        marked.push_back(probe.edones[i]);
      end
    end
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, events_after);
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost_after);
    $display(
        "measure: %0d error bursts, %0d done reports with the error flag, %0d events, %0d log entries lost",
        tap_events, done_events, events_after - events_before, lost_after - lost_before);
    check(tap_events >= 50, $sformatf("only %0d error bursts in the storm", tap_events));
    check(events_after - events_before == tap_events + done_events, $sformatf(
          "EVENT_CNT rose by %0d for %0d error bursts and %0d error done reports",
          events_after - events_before,
          tap_events,
          done_events
          ));

    // no action lost and none escalated
    check(probe.cfs_rise < 0, "CSTS.CFS rose during the error storm");
    read_reg(sqs_fw::REG_STATUS, status);
    check(status[11:8] == CST_READY, $sformatf(
          "controller state %0d after the error storm", status[11:8]));
    read_log(entries, written);
    foreach (entries[i]) begin
      check(entries[i].event_class != EV_LOST_ACTION && entries[i].level != SEV_FATAL, $sformatf(
            "the error storm logged %s", describe_log(entries[i])));
    end
    check(env.fw.unsolicited.size() == 0, "the error storm tore down a queue");
    foreach (marked[i]) begin
      probe_cqe_t cqe = probe.find_cqe(marked[i].sqid, marked[i].cid, marked[i].cycle - 4000);
      check(cqe.cycle >= 0 && cqe.status == status_of(CAUSE_DATA_ERR), $sformatf(
            "SQ %0d CID 0x%0h with an error burst completed with status 0x%04h",
            marked[i].sqid,
            marked[i].cid,
            cqe.status
            ));
    end
    expect_abort_count(name);
  endtask
endclass

// the log wraps and entries that find their queue full are counted as lost
class sqs_test_log_wrap extends sqs_test_event_base;
  localparam int ROUNDS = 10;
  localparam int SINGLES = 80;

  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    int events_before;
    int events_after;
    int lost_before;
    int lost_after;
    int written_before;
    int written_after;
    int raised = ROUNDS * NUM_PAR + SINGLES;
    int logged;
    longint first;
    longint last;
    bit [31:0] irq;
    log_entry_t entries[$];
    int written;

    start();
    bring_up();
    create_queues();
    set_severity(EV_PARITY, SEV_LOG);
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, events_before);
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost_before);
    log_pointer(written_before);

    @(posedge vif.i_clk);
    first = now() + 1;
    // every source at once, faster than the log drains
    repeat (ROUNDS) begin
      vif.i_par_err <= '1;
      @(posedge vif.i_clk);
      vif.i_par_err <= '0;
      @(posedge vif.i_clk);
    end

    // then one source at a time, slow enough to log all of them
    env.wait_cycles(50);
    for (int i = 0; i < SINGLES; i++) begin
      vif.i_par_err[i%NUM_PAR] <= 1'b1;
      @(posedge vif.i_clk);
      vif.i_par_err[i%NUM_PAR] <= 1'b0;
      env.wait_cycles(3);
    end
    last = now();
    env.wait_cycles(200);

    env.fw.read_counter(sqs_fw::REG_EVENT_CNT, events_after);
    env.fw.read_counter(sqs_fw::REG_LOST_CNT, lost_after);
    log_pointer(written_after);
    logged = raised - (lost_after - lost_before);
    $display("measure: %0d parity events, %0d logged, %0d lost, write pointer %0d to %0d", raised,
             logged, lost_after - lost_before, written_before, written_after);
    check(events_after - events_before == raised, $sformatf(
          "EVENT_CNT rose by %0d for %0d parity events", events_after - events_before, raised));
    check(lost_after > lost_before, "no log entry was lost by a burst of parity events");
    check((written_before + logged) % 128 == written_after, $sformatf(
          "LOG_WPTR is %0d, %0d entries logged from %0d", written_after, logged, written_before));
    check(logged > LOG_DEPTH, "the burst of events did not wrap the log");
    read_reg(sqs_fw::REG_IRQ_STATUS, irq);
    check(irq[3] && irq[1], $sformatf("IRQ_STATUS reads 0x%0h, EVENT and LOST expected", irq));

    read_log(entries, written);
    check(entries.size() == LOG_DEPTH, "the log does not hold 64 entries after wrapping");
    foreach (entries[i]) begin
      check(
          entries[i].event_class == EV_PARITY && entries[i].level == SEV_LOG && entries[i].source < NUM_PAR,
          $sformatf("entry %0d is %s", i, describe_log(entries[i])));
      check(entries[i].stamp >= probe.stamp_of(first) - 2 && entries[i].stamp <= probe.stamp_of(last
            ) + 200, $sformatf("entry %0d has timestamp %0d outside the burst", i, entries[i].stamp
            ));
      if (i > 0) begin
        check(entries[i].stamp >= entries[i-1].stamp, $sformatf(
              "entry %0d is older than the one before", i));
      end
    end
    check(vif.o_csts_cfs === 1'b0, "logged events raised a fatal error");
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    traffic(1000);
    env.drain();
  endtask
endclass

// the engine and queue watchdogs at their thresholds, and the exempt AER command
class sqs_test_watchdogs extends sqs_test_event_base;
  localparam int ENG_LIMIT = 400;
  localparam int Q_LIMIT = 1000;

  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.aer = 1'b1;
    cfg.admin_pct = 0;
    cfg.rd_latency = 40;
  endfunction

  task count_class(int since, int event_class, int id, output int count);
    log_entry_t entries[$];
    count = 0;
    read_new_log(since, entries);
    foreach (entries[i]) begin
      if (entries[i].event_class == event_class && (id < 0 || entries[i].id == id)) begin
        count++;
      end
    end
  endtask

  task engine_stall(int cycles, bit fires);
    int e = ENG_RD0;
    int written;
    int count;
    log_pointer(written);
    for (int wait_cycles = 0; wait_cycles < 5000 && probe.outstanding(e) == 0; wait_cycles++) begin
      env.wait_cycles(1);
    end
    env.hosts[e].stall(cycles);
    env.wait_cycles(cycles + 100);
    count_class(written, EV_ENG_WDG, -1, count);
    check(fires ? count > 0 : count == 0, $sformatf(
          "engine stalled %0d cycles with ENG_WDG %0d: %0d events", cycles, ENG_LIMIT, count));
  endtask

  task queue_stall(int cycles, bit fires);
    int q = 1;
    int written;
    int count;
    sqs_cmd stuck[$];
    log_pointer(written);
    env.cp.hold_cpl_sq[q] = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 3000 && stuck.size() == 0; wait_cycles++) begin
      env.wait_cycles(1);
      parked_cpls_of(q, stuck);
    end
    check(stuck.size() > 0, "no completion of SQ 1 could be held back");
    env.fetch.generate_on = 1'b0;
    wait_quiet(q, cycles, 5000);
    env.cp.release_sq(q);
    env.wait_cycles(200);
    env.fetch.generate_on = 1'b1;
    count_class(written, EV_Q_WDG, q, count);
    check(fires ? count > 0 : count == 0, $sformatf(
          "SQ %0d held %0d cycles with Q_WDG %0d: %0d events", q, cycles, Q_LIMIT, count));
  endtask

  // one SQ stuck for a long time while the others keep completing: only it may fire
  task one_stuck_queue();
    int q = 1;
    int written;
    int count;
    sqs_cmd stuck[$];
    log_entry_t entries[$];
    log_pointer(written);
    env.cp.hold_cpl_sq[q] = 1'b1;
    env.wait_cycles(8 * Q_LIMIT);
    env.cp.release_sq(q);
    env.wait_cycles(200);
    read_new_log(written, entries);
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_Q_WDG) begin
        count++;
        check(entries[i].id == q, $sformatf(
              "queue watchdog event on SQ %0d while only SQ %0d was stuck", entries[i].id, q));
      end
    end
    check(count > 0, $sformatf(
          "SQ %0d stuck for %0d cycles raised no queue watchdog event", q, 8 * Q_LIMIT));
    check_queue_watchdog(written, Q_LIMIT, "one stuck queue");
  endtask

  // a queue that was idle for longer than the threshold and then gets one command
  // that completes at once has had no live tag without a completion for that long.
  task idle_queue();
    int q = num_queues;
    int written;
    int count;
    env.fetch.generate_on = 1'b0;
    for (int cycles = 0; cycles < 20000 && live_of(q) > 0; cycles++) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(2 * Q_LIMIT);
    log_pointer(written);
    check(fetch_one(q), $sformatf("SQ %0d not enabled at the fetch engine", q));
    env.wait_cycles(500);
    count_class(written, EV_Q_WDG, q, count);
    check(count == 0, $sformatf(
          "%0d queue watchdog events for SQ %0d, whose one command followed %0d idle cycles",
          count,
          q,
          2 * Q_LIMIT
          ));
    env.fetch.generate_on = 1'b1;
  endtask

  virtual task body();
    int written;
    int count;

    start();
    bring_up();
    create_queues();
    severity_default = with_severity(EV_ENG_WDG, SEV_LOG);
    severity_default[2*EV_Q_WDG+:2] = SEV_LOG;
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    env.fetch.generate_on = 1'b1;
    env.wait_cycles(1000);

    write_reg(sqs_fw::REG_ENG_WDG, ENG_LIMIT);
    engine_stall(ENG_LIMIT - 60, 1'b0);
    engine_stall(ENG_LIMIT + 60, 1'b1);
    write_reg(sqs_fw::REG_ENG_WDG, 0);
    engine_stall(ENG_LIMIT + 60, 1'b0);

    write_reg(sqs_fw::REG_Q_WDG, Q_LIMIT);
    queue_stall(Q_LIMIT - 100, 1'b0);
    queue_stall(Q_LIMIT + 2 * NUM_Q + 40, 1'b1);
    check_queue_watchdog(0, Q_LIMIT, "queue watchdog");
    one_stuck_queue();
    idle_queue();

    // the AER command on the admin queue stays open past the threshold at full severity
    severity_default = 32'h001f_02f5;
    write_reg(sqs_fw::REG_SEVERITY, severity_default);
    log_pointer(written);
    check(env.cp.held.size() > 0 && env.cp.held[0].sqid == 0 && env.cp.held[0].aer,
          "no AER command held on SQ 0");
    env.wait_cycles(3 * Q_LIMIT);
    count_class(written, EV_Q_WDG, 0, count);
    check(count == 0, $sformatf(
          "%0d queue watchdog events on SQ 0 holding only its AER command", count));
    check(vif.o_csts_cfs === 1'b0, "CSTS.CFS set while the AER command was open");
    write_reg(sqs_fw::REG_Q_WDG, 0);
    env.drain();
  endtask
endclass

function automatic sqs_test create_events_test(string name);
  case (name)
    "event_tap_classes": begin
      sqs_test_event_matrix test = new(name, '{EV_SLVERR, EV_DECERR, EV_DONE_ERR});
      return test;
    end
    "event_source_classes": begin
      sqs_test_event_matrix test = new(name, '{EV_PARITY, EV_ENG_WDG, EV_Q_WDG, EV_QSC_TIMEOUT});
      return test;
    end
    "event_proto_classes": begin
      sqs_test_event_matrix test = new(name, '{EV_PROTO_INSERT, EV_PROTO_DONE, EV_PROTO_BIND});
      return test;
    end
    "fatal_fence": begin
      sqs_test_fatal_fence test = new(name);
      return test;
    end
    "cqp_error_shutdown": begin
      sqs_test_cqp_error_shutdown test = new(name);
      return test;
    end
    "error_storm": begin
      sqs_test_error_storm test = new(name);
      return test;
    end
    "log_wrap": begin
      sqs_test_log_wrap test = new(name);
      return test;
    end
    "watchdogs": begin
      sqs_test_watchdogs test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
