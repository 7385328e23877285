package sqs_ref_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;

  typedef class sqs_ref_cmd;
  typedef class sqs_ref_fw;

  typedef enum int {
    REC_FREE,
    REC_QUEUED,
    REC_ACTIVE,
    REC_ABORTING,
    REC_RETIRING
  } rec_phase_e;

  typedef enum int {
    REQUEST_DESC,
    REQUEST_DONE,
    REQUEST_CPL,
    REQUEST_ABORT
  } op_kind_e;

  typedef enum int {
    VERDICT_OPEN,
    VERDICT_PASS,
    VERDICT_DROP,
    VERDICT_MIXED
  } verdict_e;

  typedef enum int {
    DOOM_DELETE,
    DOOM_FIND,
    DOOM_FAULT
  } doom_kind_e;

  parameter int MAX_STATES = 256;
  parameter int MAX_PEND = 64;
  parameter int STALE_WINDOW = 8;
  parameter int PORT_DONE0 = NUM_DE;
  parameter int PORT_CPL = 2 * NUM_DE;
  parameter int NUM_PORTS = 2 * NUM_DE + 1;
  parameter int IDLE_BEFORE_ABORT = 2 * NUM_DMA + 5;

  // sources of command events, each with one pending abort
  typedef enum int {
    SOURCE_DONE_ERR,
    SOURCE_DONE_BUSY,
    SOURCE_DESC_CHECK
  } abort_source_e;

  // one request seen at a main-lane port, or an abort raised inside the block
  class sqs_ref_op;
    int serial;
    op_kind_e kind;
    int port;
    int engine;
    int tag;
    int gen;
    int sqid;
    int cid;
    int epoch;
    logic [STATUS_W-1:0] status;
    bit flushed;
    bit err;
    logic [DESC_W-1:0] payload;
    cause_e cause;
    longint cycle;
    sqs_ref_op after;
    sqs_ref_cmd owner;
    verdict_e verdict;
    bit closed;
    bit lenient;
    bit counted;
    bit stale;

    function new(int serial, op_kind_e kind, longint cycle);
      this.serial = serial;
      this.kind = kind;
      this.cycle = cycle;
      port = -1;
      engine = -1;
      verdict = VERDICT_OPEN;
      cause = CAUSE_SQ_DELETED;
    endfunction

    function string describe();
      case (kind)
        REQUEST_DESC:
        return $sformatf("descriptor #%0d port %0d tag %0d gen %0d sqid %0d epoch %0d (cycle %0d)",
                         serial, engine, tag, gen, sqid, epoch, cycle);
        REQUEST_DONE:
        return $sformatf("done #%0d port %0d tag %0d gen %0d flushed %0b err %0b (cycle %0d)",
                         serial, engine, tag, gen, flushed, err, cycle);
        REQUEST_CPL:
        return $sformatf("completion request #%0d tag %0d gen %0d sqid %0d cid 0x%0h epoch %0d status 0x%0h (cycle %0d)",
                         serial, tag, gen, sqid, cid, epoch, status, cycle);
        default:
        return $sformatf("abort #%0d tag %0d gen %0d cause %0d (cycle %0d)", serial, tag, gen, cause,
                         cycle);
      endcase
    endfunction
  endclass

  // one possible content of a record, with the outputs it owes
  class sqs_ref_state;
    rec_phase_e phase;
    int count;
    int engine;
    bit err;
    logic [STATUS_W-1:0] status;
    cause_e cause;
    longint unsigned applied;
    longint unsigned passed;
    bit cqe_due;
    bit cqe_abort;
    bit cqe_by_cause;
    cause_e cqe_cause;
    logic [STATUS_W-1:0] cqe_status;
    bit rel_due;
    cause_e rel_cause;
    bit cancel_due;
    bit cancel_opt;
    int cancel_engine;

    function new();
      phase = REC_QUEUED;
      count = 0;
      engine = -1;
      err = 0;
      status = '0;
      cause = CAUSE_SQ_DELETED;
      applied = 0;
      passed = 0;
      cqe_due = 0;
      cqe_abort = 0;
      cqe_by_cause = 0;
      cqe_cause = CAUSE_SQ_DELETED;
      cqe_status = '0;
      rel_due = 0;
      rel_cause = CAUSE_SQ_DELETED;
      cancel_due = 0;
      cancel_opt = 0;
      cancel_engine = -1;
    endfunction

    function sqs_ref_state copy();
      sqs_ref_state c = new();
      c.phase = phase;
      c.count = count;
      c.engine = engine;
      c.err = err;
      c.status = status;
      c.cause = cause;
      c.applied = applied;
      c.passed = passed;
      c.cqe_due = cqe_due;
      c.cqe_abort = cqe_abort;
      c.cqe_by_cause = cqe_by_cause;
      c.cqe_cause = cqe_cause;
      c.cqe_status = cqe_status;
      c.rel_due = rel_due;
      c.rel_cause = rel_cause;
      c.cancel_due = cancel_due;
      c.cancel_opt = cancel_opt;
      c.cancel_engine = cancel_engine;
      return c;
    endfunction

    function bit same(sqs_ref_state o);
      return phase == o.phase && count == o.count && engine == o.engine && err == o.err &&
          status == o.status && cause == o.cause && applied == o.applied && passed == o.passed &&
          cqe_due == o.cqe_due && cqe_abort == o.cqe_abort && cqe_by_cause == o.cqe_by_cause &&
          cqe_cause == o.cqe_cause && cqe_status == o.cqe_status && rel_due == o.rel_due &&
          rel_cause == o.rel_cause && cancel_due == o.cancel_due && cancel_opt == o.cancel_opt &&
          cancel_engine == o.cancel_engine;
    endfunction

    function void end_normal();
      phase = REC_FREE;
      cqe_due = 1;
      cqe_abort = 0;
      cqe_by_cause = err;
      cqe_cause = CAUSE_DATA_ERR;
      cqe_status = status;
    endfunction

    function void end_abort();
      phase = REC_FREE;
      cqe_due = 1;
      cqe_abort = 1;
      cqe_by_cause = 1;
      cqe_cause = cause;
      rel_due = 1;
      rel_cause = cause;
    endfunction

    function logic [STATUS_W-1:0] cqe_value(logic [STATUS_W-1:0] table_value[NUM_CAUSE]);
      return cqe_by_cause ? table_value[cqe_cause] : cqe_status;
    endfunction

    function bit settled();
      return phase == REC_FREE && !cqe_due && !rel_due && !(cancel_due && !cancel_opt);
    endfunction

    function string describe();
      return $sformatf("%s count %0d engine %0d err %0b%s%s%s", phase.name(), count, engine, err,
                       cqe_due ? (cqe_abort ? " owes abort completion" : " owes completion") : "",
                       rel_due ? " owes release" : "",
                       (cancel_due && !cancel_opt) ? " owes cancel" : "");
    endfunction
  endclass

  // the records that one command in flight can still hold
  class sqs_ref_cmd;
    int serial;
    int tag;
    int gen;
    int sqid;
    int cid;
    int epoch;
    bit aer;
    longint cycle;
    longint stale_cycle;
    bit covered;
    bit gone;
    int cqe_seen;
    int rel_seen;
    sqs_ref_state states[$];
    sqs_ref_op pend[$];
    bit overflow;

    function new(int serial, int tag, int gen, int sqid, int cid, int epoch, bit aer,
                 longint cycle);
      sqs_ref_state s = new();
      this.serial = serial;
      this.tag = tag;
      this.gen = gen;
      this.sqid = sqid;
      this.cid = cid;
      this.epoch = epoch;
      this.aer = aer;
      this.cycle = cycle;
      stale_cycle = -1;
      states.push_back(s);
    endfunction

    function string name();
      return $sformatf("command sqid %0d cid 0x%0h tag %0d gen %0d (inserted cycle %0d)", sqid, cid,
                       tag, gen, cycle);
    endfunction

    function string dump();
      string text = "";
      foreach (states[i]) text = {text, "\n      ", states[i].describe()};
      return text;
    endfunction

    function int index_of(sqs_ref_op op);
      foreach (pend[k]) if (pend[k] == op) return k;
      return -1;
    endfunction

    // A request taken shortly before the fence acknowledge may be applied on either side of it,
    // so both outcomes stay possible.
    function int epoch_check(sqs_ref_op op);
      if (stale_cycle < 0) return 1;
      if (op.cycle >= stale_cycle + STALE_WINDOW) return 0;
      return 2;
    endfunction

    function bit applicable(sqs_ref_state s, int k);
      sqs_ref_op op = pend[k];
      if (s.applied[k]) return 0;
      if (op.kind == REQUEST_ABORT) begin
        if (op.closed) return 0;
        if (s.phase == REC_FREE || s.phase == REC_ABORTING) return 0;
        if (op.after != null) begin
          int a = index_of(op.after);
          if (a < 0 || !s.applied[a] || !s.passed[a]) return 0;
        end
        return 1;
      end
      for (int j = 0; j < k; j++) if (pend[j].port == op.port && !s.applied[j]) return 0;
      return 1;
    endfunction

    function void apply(sqs_ref_state s, int k, ref sqs_ref_state out[$]);
      sqs_ref_op op = pend[k];
      sqs_ref_state n;
      bit live = s.phase != REC_FREE;
      bit ok;
      int ep;
      case (op.kind)
        REQUEST_DESC: begin
          ok = live && op.gen == gen && op.sqid == sqid && op.epoch == epoch &&
              s.phase != REC_ABORTING && (s.engine < 0 || s.engine == op.engine) && s.count < 255;
          ep = epoch_check(op);
          if (ok && ep != 0) begin
            n = s.copy();
            n.applied[k] = 1;
            n.passed[k] = 1;
            n.count++;
            n.engine = op.engine;
            if (n.phase == REC_QUEUED) n.phase = REC_ACTIVE;
            out.push_back(n);
          end
          if (!ok || ep != 1) begin
            n = s.copy();
            n.applied[k] = 1;
            out.push_back(n);
          end
        end
        REQUEST_DONE: begin
          ok = live && op.gen == gen && s.engine == op.engine && s.count > 0;
          n = s.copy();
          n.applied[k] = 1;
          if (ok) begin
            n.passed[k] = 1;
            n.count--;
            if (op.err) n.err = 1;
            if (op.flushed && n.phase != REC_ABORTING) begin
              n.phase = REC_ABORTING;
              n.cause = CAUSE_ENG_RESET;
              if (!n.cancel_due) begin
                n.cancel_due = 1;
                n.cancel_opt = 1;
                n.cancel_engine = n.engine;
              end
            end
            if (n.count == 0) begin
              if (n.phase == REC_ABORTING) n.end_abort();
              else if (n.phase == REC_RETIRING) n.end_normal();
            end
          end
          out.push_back(n);
        end
        REQUEST_CPL: begin
          ok = live && op.gen == gen && op.sqid == sqid && op.cid == cid && op.epoch == epoch &&
              (s.phase == REC_QUEUED || s.phase == REC_ACTIVE);
          ep = epoch_check(op);
          if (ok && ep != 0) begin
            n = s.copy();
            n.applied[k] = 1;
            n.passed[k] = 1;
            n.status = op.status;
            if (n.count == 0) n.end_normal();
            else n.phase = REC_RETIRING;
            out.push_back(n);
          end
          if (!ok || ep != 1) begin
            n = s.copy();
            n.applied[k] = 1;
            out.push_back(n);
          end
        end
        default: begin
          n = s.copy();
          n.applied[k] = 1;
          n.passed[k] = 1;
          n.cause = op.cause;
          if (n.phase == REC_QUEUED || (n.phase == REC_ACTIVE && n.count == 0)) begin
            n.end_abort();
          end else begin
            n.phase = REC_ABORTING;
            if (!n.cancel_due || n.cancel_opt) begin
              n.cancel_due = 1;
              n.cancel_opt = 0;
              n.cancel_engine = n.engine;
            end
          end
          out.push_back(n);
        end
      endcase
    endfunction

    function void add_state(sqs_ref_state s);
      foreach (states[i]) if (states[i].same(s)) return;
      states.push_back(s);
    endfunction

    function void closure();
      int i = 0;
      sqs_ref_state next[$];
      while (i < states.size()) begin
        for (int k = 0; k < pend.size(); k++) begin
          if (applicable(states[i], k)) begin
            next.delete();
            apply(states[i], k, next);
            foreach (next[j]) add_state(next[j]);
          end
        end
        i++;
        if (states.size() > MAX_STATES) begin
          overflow = 1;
          return;
        end
      end
    endfunction

    function void add_op(sqs_ref_op op);
      op.owner = this;
      pend.push_back(op);
      closure();
    endfunction

    function bit all_applied(int k);
      foreach (states[i]) if (!states[i].applied[k]) return 0;
      return 1;
    endfunction

    function bit is_prereq(sqs_ref_op op);
      foreach (pend[k]) if (pend[k].after == op && !pend[k].closed) return 1;
      return 0;
    endfunction

    function void drop_bit(int k);
      foreach (states[i]) begin
        longint unsigned low = (64'd1 << k) - 1;
        states[i].applied = (states[i].applied & low) | ((states[i].applied >> (k + 1)) << k);
        states[i].passed = (states[i].passed & low) | ((states[i].passed >> (k + 1)) << k);
      end
      pend.delete(k);
    endfunction

    function void dedupe();
      sqs_ref_state kept[$];
      foreach (states[i]) begin
        bit dup = 0;
        foreach (kept[j]) if (kept[j].same(states[i])) dup = 1;
        if (!dup) kept.push_back(states[i]);
      end
      states = kept;
    endfunction

    // settle the verdict of every request applied in all states, then retire what no longer matters
    function void compact();
      for (int k = pend.size() - 1; k >= 0; k--) begin
        sqs_ref_op op = pend[k];
        bit retire = 0;
        if (op.kind == REQUEST_ABORT) begin
          retire = op.closed && !is_prereq(op);
        end else if (all_applied(k)) begin
          bit any_pass = 0;
          bit any_drop = 0;
          foreach (states[i]) begin
            if (states[i].passed[k]) any_pass = 1;
            else any_drop = 1;
          end
          if (op.verdict == VERDICT_OPEN && !(any_pass && any_drop))
            op.verdict = any_pass ? VERDICT_PASS : VERDICT_DROP;
          if (op.kind == REQUEST_CPL && op.verdict == VERDICT_OPEN) op.verdict = VERDICT_MIXED;
          retire = op.verdict != VERDICT_OPEN && !is_prereq(op);
        end
        if (retire) drop_bit(k);
      end
      dedupe();
    endfunction

    // a keep function returns 0 when no state agrees with the observation
    function int keep_applied(sqs_ref_op op, verdict_e want);
      sqs_ref_state kept[$];
      int k = index_of(op);
      if (k < 0) begin
        if (want == VERDICT_OPEN || op.verdict == want || op.verdict == VERDICT_MIXED) return 1;
        return 0;
      end
      foreach (states[i])
      if (states[i].applied[k] &&
          (want == VERDICT_OPEN || states[i].passed[k] == (want == VERDICT_PASS)))
        kept.push_back(states[i]);
      if (kept.size() == 0) return 0;
      states = kept;
      if (want != VERDICT_OPEN) op.verdict = want;
      compact();
      return 1;
    endfunction

    function int keep_cqe(logic [STATUS_W-1:0] status, logic [STATUS_W-1:0] table_value[NUM_CAUSE],
                          output bit was_abort, output bit mixed);
      sqs_ref_state kept[$];
      bit any_abort = 0;
      bit any_normal = 0;
      foreach (states[i])
      if (states[i].cqe_due && states[i].cqe_value(table_value) == status) begin
        sqs_ref_state n = states[i].copy();
        if (n.cqe_abort) any_abort = 1;
        else any_normal = 1;
        n.cqe_due = 0;
        kept.push_back(n);
      end
      was_abort = any_abort;
      mixed = any_abort && any_normal;
      if (kept.size() == 0) return 0;
      states = kept;
      compact();
      return 1;
    endfunction

    function int keep_rel(cause_e cause);
      sqs_ref_state kept[$];
      foreach (states[i])
      if (states[i].rel_due && states[i].rel_cause == cause) begin
        sqs_ref_state n = states[i].copy();
        n.rel_due = 0;
        kept.push_back(n);
      end
      if (kept.size() == 0) return 0;
      states = kept;
      compact();
      return 1;
    endfunction

    function int keep_cancel(int engine);
      sqs_ref_state kept[$];
      foreach (states[i])
      if (states[i].cancel_due && states[i].cancel_engine == engine) begin
        sqs_ref_state n = states[i].copy();
        n.cancel_due = 0;
        n.cancel_opt = 0;
        kept.push_back(n);
      end
      if (kept.size() == 0) return 0;
      states = kept;
      compact();
      return 1;
    endfunction

    // ended, and its completion already taken by the CQ post engine
    function int keep_completed();
      sqs_ref_state kept[$];
      foreach (states[i]) if (states[i].phase == REC_FREE && !states[i].cqe_due) kept.push_back(states[i]);
      if (kept.size() == 0) return 0;
      states = kept;
      compact();
      return 1;
    endfunction

    function int keep_free();
      sqs_ref_state kept[$];
      foreach (states[i]) if (states[i].phase == REC_FREE) kept.push_back(states[i]);
      if (kept.size() == 0) return 0;
      states = kept;
      compact();
      return 1;
    endfunction

    function int keep_settled();
      sqs_ref_state kept[$];
      foreach (states[i]) if (states[i].settled()) kept.push_back(states[i]);
      if (kept.size() == 0) return 0;
      states = kept;
      compact();
      return 1;
    endfunction

    function int keep_effect(sqs_ref_op op, bit want);
      sqs_ref_state kept[$];
      int k = index_of(op);
      if (k < 0) return want ? 0 : 1;
      foreach (states[i])
      if ((states[i].applied[k] && states[i].passed[k]) == want) kept.push_back(states[i]);
      if (kept.size() == 0) return 0;
      states = kept;
      op.closed = 1;
      compact();
      return 1;
    endfunction

    function void close_op(sqs_ref_op op);
      op.closed = 1;
      compact();
    endfunction

    function bit may_be_live();
      foreach (states[i]) if (states[i].phase != REC_FREE) return 1;
      return 0;
    endfunction

    function bit must_be_live();
      foreach (states[i]) if (states[i].phase == REC_FREE) return 0;
      return 1;
    endfunction

    function bit finished();
      if (covered) return 0;
      foreach (states[i]) if (!states[i].settled()) return 0;
      foreach (pend[k]) if (pend[k].kind != REQUEST_ABORT) return 0;
      return 1;
    endfunction

    function bit owes_cqe();
      foreach (states[i]) if (states[i].cqe_due) return 1;
      return 0;
    endfunction

    function bit owes_abort_cqe();
      foreach (states[i]) if (states[i].cqe_due && states[i].cqe_abort) return 1;
      return 0;
    endfunction
  endclass

  // aborts raised inside the block by a teardown or an ABORT find walk
  class sqs_ref_doom;
    doom_kind_e kind;
    int sqid;
    int cid;
    cause_e cause;
    sqs_ref_fw fw;
    sqs_ref_op ops[$];
    bit active;
    longint cycle;
  endclass

  // one firmware command from its push to its done entry
  class sqs_ref_fw;
    int op;
    int ticket;
    int sqid;
    int cqid;
    int engine;
    int cid;
    longint cycle;
    bit started;
    bit ended;
    bit any_result;
    bit flush_only;
    int results[$];
    bit teardown;
    bit async;
    sqs_ref_doom doom;
    bit must_flush;
    longint abandoned_at;
    int abandon_slack;
    bit hw;
    longint offered;
    bit waited;

    function string name();
      return $sformatf("%s command ticket %0d op %0d sqid %0d cqid %0d cid 0x%0h engine %0d",
                       hw ? "hardware" : "firmware", ticket, op, sqid, cqid, cid, engine);
    endfunction

    function bit allows(int result);
      if (any_result) return 1;
      foreach (results[i]) if (results[i] == result) return 1;
      return 0;
    endfunction
  endclass

  typedef struct {
    int sqid;
    int cid;
    int epoch;
    bit aer;
    longint cycle;
    int verdict;
    bit proto;
  } sqs_ref_ins_t;

  // cycles in which a port must show its ready low
  typedef struct {
    longint from;
    longint to;
  } sqs_ref_hold_t;

  // an abort of an event source on its way to its pending register
  typedef struct {
    abort_source_e source;
    int port;
    int tag;
    int gen;
    longint taken;
    longint reach;
    bit definite;
  } sqs_ref_pend_t;

  typedef struct {
    int op;
    int qid;
    int epoch;
    bit optional;
  } sqs_ref_qctl_t;

  typedef struct {
    bit rdy;
    bit cfs;
    logic [1:0] shst;
    bit nssro;
    bit flr_req;
    bit flr_ack;
    bit gfence;
    bit gack;
    bit hreg_ready;
    bit qctl_ready;
    logic [NUM_ENG-1:0] qsc_req;
    logic [NUM_ENG-1:0] qsc_ack;
    logic [NUM_ENG-1:0] erst_req;
    logic [NUM_ENG-1:0] erst_done;
    logic [63:0] adm_sq_base;
    logic [11:0] adm_sq_size;
    logic [63:0] adm_cq_base;
    logic [11:0] adm_cq_size;
    logic [NUM_DE-1:0] edesc_valid;
    logic [NUM_DE-1:0] done_valid;
    logic [NUM_DE-1:0] desc_taken;
    logic [NUM_DE-1:0] desc_valid;
    logic [NUM_DE-1:0] desc_ready;
    logic [NUM_DE-1:0] edone_valid;
    logic [NUM_DE-1:0] edone_ready;
    bit cpl_valid;
    logic [NUM_DE-1:0] cancel_valid;
    bit rel_valid;
    bit cqe_valid;
    logic [3:0] ctrl_state;
    bit q_clear;
    logic [NUM_Q-1:0] cq_busy;
    bit hcmd_ready;
    bit fevt_valid;
    bit fevt_ready;
    int fevt_qid;
  } sqs_ref_levels_t;

  // a log entry as the event stream shows it
  typedef struct {
    int cls;
    int sev;
    bit func;
    int src;
    bit qid_valid;
    int qid;
    bit tag_valid;
    int tag;
    longint cycle;
  } sqs_ref_evs_t;

  // a contained tap event, until the stream shows it
  typedef struct {
    int cls;
    int src;
    int qid;
    longint cycle;
  } sqs_ref_fn_t;

  class sqs_ref_model;
    longint now;
    int unsigned errors;
    int unsigned inv1_errors;
    int unsigned inv3_errors;
    int unsigned max_print = 40;
    int apply_window = 1024;
    int drop_latency = 64;
    int serial;
    bit verbose;

    // registers
    logic [STATUS_W-1:0] cause_status[NUM_CAUSE];
    logic [31:0] severity;
    logic [31:0] shn_timeout;
    logic [31:0] qsc_timeout;
    logic [31:0] eng_wdg;
    logic [31:0] q_wdg;
    logic [31:0] cmd_arg0;
    logic [31:0] cmd_arg1;
    logic [31:0] irq_enable;

    // queue contexts
    qstate_e sq_state[NUM_Q];
    int sq_epoch[NUM_Q];
    int sq_epoch_alt[NUM_Q];
    int sq_cqid[NUM_Q];
    bit sq_fenced[NUM_Q];
    bit sq_fence_out[NUM_Q];
    bit sq_fence_was_out[NUM_Q];
    bit sq_fence_seen[NUM_Q];
    longint sq_change[NUM_Q];
    longint sq_epoch_cycle[NUM_Q];
    bit sq_fault_maybe[NUM_Q];
    qstate_e cq_state[NUM_Q];
    int cq_count[NUM_Q];
    sqs_ref_doom dooms[$];
    sqs_ref_qctl_t qctl_exp[$];

    // in-flight table
    sqs_ref_cmd cur[NUM_TAGS];
    int alloc_count[NUM_TAGS];
    int fill;
    sqs_ref_cmd open_cmds[int];
    sqs_ref_op port_q[NUM_PORTS][$];
    sqs_ref_ins_t ins_q[$];
    longint gf_change;
    int history_sqcid[$];
    int history_seen[$];

    // counters as far as the ports show them
    longint drop_known[NUM_DROP];
    longint drop_maybe[NUM_DROP];
    longint drop_recent[NUM_DROP][$];
    longint abort_known;
    longint abort_maybe;

    // firmware commands
    sqs_ref_fw fw_q[$];
    sqs_ref_fw fw_wait[$];
    sqs_ref_fw fw_run[$];
    int fault_entries_maybe[NUM_Q];

    // controller
    logic [31:0] cc;
    logic [31:0] aqa;
    logic [31:0] asq_lo;
    logic [31:0] asq_hi;
    logic [31:0] acq_lo;
    logic [31:0] acq_hi;
    bit ready;
    bit en_pending;
    longint en_cycle;
    int en_slack;
    bit adm_known;
    logic [63:0] adm_sq_base;
    logic [11:0] adm_sq_size;
    logic [63:0] adm_cq_base;
    logic [11:0] adm_cq_size;
    bit seq_on;
    longint seq_cycle;
    int seq_slack;
    bit seq_nssr;
    bit seq_flr;
    bit seq_en_after;
    bit seq_released;
    longint seq_end_cycle;
    bit seq_end_pending;
    bit stage_done[5];
    // start of each stage's drain wait (index 5: the end of the MSI-X stage), the
    // first reset request of each stage and the last burst seen on its taps
    longint stage_open[6];
    longint stage_reset_at[5];
    longint stage_busy_at[5];
    longint qsc_timeout_max;
    bit seq_stall_seen;
    bit flr_hold;
    longint flr_drop_cycle;
    bit nssro_clear_pending;
    int shn;
    longint shn_cycle;
    bit shn_silent;
    bit shn_done;
    bit fatal_definite;
    longint fatal_cycle;
    bit fatal_seen;
    bit fatal_maybe;
    longint fatal_maybe_cycle;
    longint irq_fatal_at;
    longint irq_fatal_clear_at;
    bit en_exact;
    bit en_cancelled;
    bit en_gfence_low;
    logic [63:0] en_prev_sq_base;
    logic [63:0] en_prev_cq_base;
    qstate_e en_prev_sq0;
    qstate_e en_prev_cq0;
    longint outputs_busy_at;
    sqs_ref_pend_t abort_reach[$];
    sqs_ref_pend_t last_busy_abort;
    sqs_ref_pend_t last_bind_abort;
    sqs_ref_pend_t early_leave[$];
    sqs_ref_pend_t late_leave[$];
    sqs_ref_hold_t done_hold[NUM_DE][$];
    sqs_ref_hold_t desc_hold[NUM_DE][$];
    longint lost_due[$];
    int holds_seen;
    int early_leaves_seen;
    int late_leaves_seen;
    bit silent;
    longint silent_cycle;
    int reset_engines[int];
    bit erst_busy[NUM_ENG];
    longint erst_settled[NUM_ENG];
    longint one_wait_at[NUM_ENG];
    bit one_stall_seen[NUM_ENG];
    longint seq_loose_until;
    bit seq_erst[NUM_ENG];
    bit seq_done[NUM_ENG];
    sqs_ref_levels_t last;
    bit last_valid;
    longint qctl_stall;

    // engine taps
    int outstanding[NUM_ENG];
    bit write_open[NUM_ENG];
    bit read_err[NUM_ENG];
    bit read_dec[NUM_ENG];
    longint qsc_rise[NUM_ENG];
    int id_open[NUM_ENG][int];
    longint id_opened[NUM_ENG][int];
    int id_fresh[NUM_ENG][int];
    longint id_closed[NUM_ENG][int];

    // queue manager ports
    logic [NUM_Q-1:0] contain_mask;
    int hw_held;
    int hw_taken_now;
    longint hw_offer_at;
    bit last_hw;
    longint cq_zero_since[NUM_Q];
    longint qclear_from;
    longint qclear_to;
    bit qclear_seen;
    longint qclear_at;
    longint seq_end_at;
    bit fevt_pend[NUM_Q];
    longint fevt_pend_at[NUM_Q];
    bit fevt_may[NUM_Q];
    longint fevt_last_event[NUM_Q];
    longint fevt_offer_at;
    int fevt_offer_qid;
    sqs_ref_fn_t fn_events[$];
    longint evs_count;
    sqs_ref_evs_t log_copy[LOG_DEPTH];
    sqs_ref_evs_t log_prior[LOG_DEPTH];
    bit log_known[LOG_DEPTH];

    function new();
      reset_block();
    endfunction

    // reporting

    function void error(string text, int inv = 0);
      errors++;
      if (inv == 1) inv1_errors++;
      if (inv == 3) inv3_errors++;
      if (errors <= max_print) begin
        if (inv != 0) $error("model cycle %0d: INV%0d %s", now, inv, text);
        else $error("model cycle %0d: %s", now, text);
      end
    endfunction

    function void note(string text);
      if (verbose) $display("model cycle %0d: %s", now, text);
    endfunction

    // block reset

    function void reset_block();
      foreach (cause_status[i]) cause_status[i] = '0;
      severity = 32'h001F_02F5;
      shn_timeout = 32'h0001_0000;
      qsc_timeout = 32'h0000_4000;
      eng_wdg = 0;
      q_wdg = 0;
      cmd_arg0 = 0;
      cmd_arg1 = 0;
      irq_enable = 0;
      for (int q = 0; q < NUM_Q; q++) begin
        sq_state[q] = Q_IDLE;
        sq_epoch[q] = 0;
        sq_epoch_alt[q] = -1;
        sq_cqid[q] = 0;
        sq_fenced[q] = 0;
        sq_fence_out[q] = 0;
        sq_fence_was_out[q] = 0;
        sq_fence_seen[q] = 0;
        sq_change[q] = -1000;
        sq_epoch_cycle[q] = -1000;
        sq_fault_maybe[q] = 0;
        cq_state[q] = Q_IDLE;
        cq_count[q] = 0;
        fault_entries_maybe[q] = 0;
      end
      dooms.delete();
      qctl_exp.delete();
      for (int t = 0; t < NUM_TAGS; t++) begin
        cur[t] = null;
        alloc_count[t] = 0;
      end
      fill = 0;
      open_cmds.delete();
      for (int p = 0; p < NUM_PORTS; p++) port_q[p].delete();
      ins_q.delete();
      gf_change = -1000;
      for (int k = 0; k < NUM_DROP; k++) begin
        drop_known[k] = 0;
        drop_maybe[k] = 0;
        drop_recent[k].delete();
      end
      abort_known = 0;
      abort_maybe = 0;
      fw_q.delete();
      fw_wait.delete();
      fw_run.delete();
      cc = 0;
      aqa = 0;
      asq_lo = 0;
      asq_hi = 0;
      acq_lo = 0;
      acq_hi = 0;
      ready = 0;
      en_pending = 0;
      adm_known = 0;
      seq_on = 0;
      seq_end_pending = 0;
      seq_released = 0;
      seq_nssr = 0;
      seq_flr = 0;
      seq_en_after = 0;
      foreach (stage_done[i]) stage_done[i] = 0;
      flr_hold = 0;
      nssro_clear_pending = 0;
      shn = 0;
      shn_silent = 0;
      shn_done = 0;
      fatal_definite = 0;
      fatal_seen = 0;
      fatal_maybe = 0;
      fatal_maybe_cycle = -1000;
      irq_fatal_at = -1;
      irq_fatal_clear_at = -1;
      en_exact = 0;
      en_cancelled = 0;
      en_gfence_low = 0;
      outputs_busy_at = -1000;
      abort_reach.delete();
      last_busy_abort.taken = -1000;
      last_bind_abort.taken = -1000;
      early_leave.delete();
      late_leave.delete();
      foreach (done_hold[d]) begin
        done_hold[d].delete();
        desc_hold[d].delete();
      end
      lost_due.delete();
      flr_drop_cycle = -1000;
      silent = 0;
      reset_engines.delete();
      foreach (erst_busy[e]) begin
        erst_busy[e] = 0;
        erst_settled[e] = -1;
        seq_erst[e] = 0;
        seq_done[e] = 0;
        one_wait_at[e] = -1;
        one_stall_seen[e] = 0;
      end
      seq_loose_until = -1;
      last_valid = 0;
      qctl_stall = 0;
      for (int e = 0; e < NUM_ENG; e++) begin
        outstanding[e] = 0;
        write_open[e] = 0;
        read_err[e] = 0;
        read_dec[e] = 0;
        qsc_rise[e] = -1;
        id_open[e].delete();
        id_opened[e].delete();
        id_fresh[e].delete();
        id_closed[e].delete();
      end
      contain_mask = '0;
      hw_held = 0;
      hw_taken_now = 0;
      hw_offer_at = -1;
      last_hw = 1;
      foreach (cq_zero_since[q]) begin
        cq_zero_since[q] = -1000;
      end
      qclear_from = -1;
      qclear_to = -1;
      qclear_seen = 0;
      qclear_at = -1000;
      seq_end_at = -1000;
      foreach (fevt_pend[q]) begin
        fevt_pend[q] = 0;
        fevt_pend_at[q] = -1000;
        fevt_may[q] = 0;
        fevt_last_event[q] = -1000;
      end
      fevt_offer_at = -1;
      fevt_offer_qid = -1;
      fn_events.delete();
      evs_count = 0;
      foreach (log_known[i]) log_known[i] = 0;
    endfunction

    // helpers

    function int stage_of(int e);
      if (e == ENG_FETCH) return 0;
      if (e < ENG_WR0) return 1;
      if (e < ENG_CQP) return 2;
      if (e == ENG_CQP) return 3;
      return 4;
    endfunction

    function bit near(longint cycle, int window);
      return now - cycle < window;
    endfunction

    function bit silent_window();
      return silent && now - silent_cycle < 16;
    endfunction

    function void add_open(sqs_ref_cmd c);
      open_cmds[c.serial] = c;
    endfunction

    function void remember(sqs_ref_cmd c);
      history_sqcid.push_back(c.sqid * 65536 + c.cid);
      history_seen.push_back(c.cqe_seen);
      if (history_sqcid.size() > 512) begin
        void'(history_sqcid.pop_front());
        void'(history_seen.pop_front());
      end
    endfunction

    function void check_overflow(sqs_ref_cmd c);
      if (c.overflow) begin
        error($sformatf("model has too many possible states for %s; cover it", c.name()));
        cover_cmd(c);
      end
    endfunction

    function void maybe_finish(sqs_ref_cmd c);
      if (c.gone) return;
      check_overflow(c);
      if (c.finished()) begin
        c.gone = 1;
        remember(c);
        open_cmds.delete(c.serial);
      end
    endfunction

    function void cover_cmd(sqs_ref_cmd c);
      c.covered = 1;
      foreach (c.pend[k]) c.pend[k].lenient = 1;
      c.pend.delete();
      c.states.delete();
    endfunction

    function void cover_all(string why);
      int keys[$];
      foreach (open_cmds[s]) keys.push_back(s);
      foreach (keys[i]) if (!open_cmds[keys[i]].covered) cover_cmd(open_cmds[keys[i]]);
      foreach (dooms[i]) dooms[i].active = 0;
      note($sformatf("every command in flight is covered: %s", why));
    endfunction

    function void start_silent(string why);
      if (!silent) begin
        silent = 1;
        silent_cycle = now;
      end
      cover_all(why);
    endfunction

    // cause table and severities

    function int sev(int cls);
      if (cls == EV_QSC_TIMEOUT || cls == EV_LOST_ACTION) return 3;
      return int'(severity >> (2 * cls)) & 3;
    endfunction

    // firmware commands

    function void push_fw(int op, int ticket);
      sqs_ref_fw f = new();
      f.op = op;
      f.ticket = ticket;
      f.sqid = int'(cmd_arg0[7:0]);
      f.cqid = int'(cmd_arg0[15:8]);
      f.engine = int'(cmd_arg0[19:16]);
      f.cid = int'(cmd_arg1[15:0]);
      f.cycle = now;
      // A command pushed before the sequence ends is flushed. The first cycles of an FLR
      // sequence and the end of one that no status level marks are not seen exactly.
      if (seq_on) f.any_result = 1;
      if (seq_on && now - seq_cycle > seq_slack) f.flush_only = 1;
      if (!seq_on && now <= seq_loose_until) f.any_result = 1;
      fw_q.push_back(f);
      if (op == OP_RESET_ENGINE) reset_engines[ticket] = f.engine;
      if ((op == OP_DELETE_SQ) && f.sqid != 0 && f.sqid <= NUM_IOQ)
        f.doom = add_doom(DOOM_DELETE, f.sqid, 0, CAUSE_SQ_DELETED, f);
      if ((op == OP_ABORT) && f.sqid <= NUM_IOQ)
        f.doom = add_doom(DOOM_FIND, f.sqid, f.cid, CAUSE_ABORT_REQ, f);
      note($sformatf("pushed %s", f.name()));
    endfunction

    // a hardware command, at its handshake; it starts in the order taken, and one taken
    // during a reset sequence ends FLUSHED at once
    function void push_hw(int op, int ticket, int sqid, int cqid);
      sqs_ref_fw f = new();
      f.hw = 1;
      f.op = op;
      f.ticket = ticket;
      f.sqid = sqid;
      f.cqid = cqid;
      f.cycle = now;
      if (hw_held >= 8) error($sformatf("%s taken with 8 hardware commands held", f.name()));
      hw_held++;
      hw_taken_now++;
      f.offered = hw_offer_at;
      if (seq_on && now > seq_cycle + seq_slack) begin
        f.started = 1;
        f.results.push_back(RES_FLUSHED);
        fw_run.push_back(f);
        note($sformatf("taken in a reset sequence: %s", f.name()));
        return;
      end
      if (seq_on) f.any_result = 1;
      fw_q.push_back(f);
      if (op == OP_DELETE_SQ && sqid != 0 && sqid <= NUM_IOQ)
        f.doom = add_doom(DOOM_DELETE, sqid, 0, CAUSE_SQ_DELETED, f);
      note($sformatf("taken %s", f.name()));
    endfunction

    // teardown slots the model still counts as busy
    function int slots_busy();
      int n = 0;
      foreach (fw_run[i])
      if (!fw_run[i].ended && (fw_run[i].teardown || fw_run[i].op == OP_ABORT)) n++;
      foreach (dooms[i]) if (dooms[i].active && dooms[i].kind == DOOM_FAULT) n++;
      return n;
    endfunction

    // Start the commands of fw_q up to index k. A firmware command leaves its FIFO some
    // cycles after its push, or later when it waits for a slot, so for a hardware
    // command only the firmware commands that must have left before it are started
    // first; the others stay in place.
    function void take_through(int k, int trig_op = -1, int trig_result = -1);
      sqs_ref_fw target = fw_q[k];
      int stop = k;
      sqs_ref_fw picked[$];
      if (!target.hw) begin
        for (int i = 0; i <= k; i++) begin
          sqs_ref_fw f = fw_q.pop_front();
          if (i == k) exec(f, trig_op, trig_result);
          else exec(f, -1, -1);
        end
        return;
      end
      for (int i = 0; i < k; i++) begin
        sqs_ref_fw f = fw_q[i];
        if (f.hw) continue;
        if (f.cycle + 4 > target.cycle || f.waited ||
            f.op inside {OP_DELETE_SQ, OP_ABORT} && slots_busy() >= 4) begin
          stop = i;
          break;
        end
      end
      for (int i = 0; i < stop; i++) exec(fw_q.pop_front(), -1, -1);
      k -= stop;
      for (int i = 0; i <= k; i++) begin
        if (fw_q[i].hw) picked.push_back(fw_q[i]);
      end
      for (int i = k; i >= 0; i--) if (fw_q[i].hw) fw_q.delete(i);
      foreach (picked[i]) begin
        if (picked[i] == target) exec(picked[i], trig_op, trig_result);
        else exec(picked[i], -1, -1);
      end
    endfunction

    function sqs_ref_doom add_doom(doom_kind_e kind, int sqid, int cid, cause_e cause, sqs_ref_fw fw);
      sqs_ref_doom d = new();
      d.kind = kind;
      d.sqid = sqid;
      d.cid = cid;
      d.cause = cause;
      d.fw = fw;
      d.active = 1;
      d.cycle = now;
      dooms.push_back(d);
      foreach (open_cmds[s]) begin
        sqs_ref_cmd c = open_cmds[s];
        if (!c.covered && c.sqid == sqid && (kind != DOOM_FIND || c.cid == cid)) doom_cmd(d, c);
      end
      return d;
    endfunction

    function void doom_cmd(sqs_ref_doom d, sqs_ref_cmd c);
      sqs_ref_op op = new(serial++, REQUEST_ABORT, now);
      op.tag = c.tag;
      op.gen = c.gen;
      op.cause = d.cause;
      d.ops.push_back(op);
      c.add_op(op);
      check_overflow(c);
    endfunction

    function void retire_doom(sqs_ref_doom d);
      d.active = 0;
      foreach (d.ops[i]) if (d.ops[i].owner != null && !d.ops[i].owner.covered) begin
        d.ops[i].owner.close_op(d.ops[i]);
        maybe_finish(d.ops[i].owner);
      end
      foreach (dooms[i]) if (dooms[i] == d) begin
        dooms.delete(i);
        break;
      end
    endfunction

    function sqs_ref_doom teardown_of(int sqid);
      foreach (dooms[i])
      if (dooms[i].active && dooms[i].sqid == sqid && dooms[i].kind != DOOM_FIND &&
          (dooms[i].fw == null || dooms[i].fw.teardown))
        return dooms[i];
      return null;
    endfunction

    // teardown end, once the SQ list is empty and its completions have been taken
    function void end_teardown(sqs_ref_doom d, string why);
      int q = d.sqid;
      if (!sq_fenced[q] && !seq_on)
        error($sformatf("teardown of SQ %0d ended (%s) before its fence acknowledge", q, why));
      foreach (open_cmds[s]) begin
        sqs_ref_cmd c = open_cmds[s];
        if (!c.covered && c.sqid == q) begin
          if (!c.keep_completed())
            error($sformatf("%s: %s still has no completion:%s", why, c.name(), c.dump()), 1);
        end
      end
      retire_doom(d);
      if (sq_state[q] == Q_DRAINING) begin
        sq_state[q] = Q_DELETED;
        sq_change[q] = now;
      end
      prune();
    endfunction

    function void prune();
      int keys[$];
      foreach (open_cmds[s]) keys.push_back(s);
      foreach (keys[i]) maybe_finish(open_cmds[keys[i]]);
    endfunction

    // command at the head of the FIFO, run when an output or a done entry shows it ran
    function void exec(sqs_ref_fw f, int trig_op, int trig_result);
      int q = f.sqid;
      int c = f.cqid;
      sqs_ref_doom td;
      f.started = 1;
      last_hw = f.hw;
      if (f.any_result) begin
        f.async = 1;
        if (f.doom != null) retire_doom(f.doom);
        fw_run.push_back(f);
        return;
      end
      if (f.hw && !(f.op inside {OP_CREATE_SQ, OP_CREATE_CQ, OP_DELETE_SQ, OP_DELETE_CQ})) begin
        f.results.push_back(RES_INVALID);
        fw_wait.push_back(f);
        return;
      end
      case (f.op)
        OP_CREATE_CQ: begin
          if (c == 0 || c > NUM_IOQ || !(cq_state[c] inside {Q_IDLE, Q_DELETED}))
            f.results.push_back(RES_INVALID);
          else begin
            f.results.push_back(RES_OK);
            cq_state[c] = Q_ACTIVE;
          end
          fw_wait.push_back(f);
        end
        OP_CREATE_SQ: begin
          bit bad = q == 0 || q > NUM_IOQ || c > NUM_IOQ || cq_state[c] != Q_ACTIVE;
          td = (q <= NUM_IOQ) ? teardown_of(q) : null;
          if (td != null && (trig_op == QCTL_ENABLE || trig_result == RES_OK))
            end_teardown(td, $sformatf("SQ %0d recreated", q));
          if (q != 0 && q <= NUM_IOQ && sq_state[q] inside {Q_ACTIVE, Q_DRAINING}) begin
            f.results.push_back(RES_REFUSED);
            if (bad) f.results.push_back(RES_INVALID);
          end else if (bad) begin
            f.results.push_back(RES_INVALID);
          end else begin
            f.results.push_back(RES_OK);
            sq_state[q] = Q_ACTIVE;
            sq_cqid[q] = c;
            sq_fenced[q] = 0;
            sq_fence_out[q] = 0;
            sq_change[q] = now;
            qctl_exp.push_back('{QCTL_ENABLE, q, sq_epoch[q], 0});
          end
          fw_wait.push_back(f);
        end
        OP_DELETE_SQ: begin
          if (q == 0 || q > NUM_IOQ) begin
            f.results.push_back(RES_INVALID);
            fw_wait.push_back(f);
          end else if (sq_state[q] == Q_ACTIVE) begin
            sq_state[q] = Q_DRAINING;
            sq_change[q] = now;
            sq_fence_seen[q] = 0;
            f.teardown = 1;
            f.async = 1;
            f.results.push_back(RES_OK);
            qctl_exp.push_back('{QCTL_FENCE, q, 0, 0});
            fw_run.push_back(f);
          end else begin
            f.results.push_back(sq_state[q] == Q_DRAINING ? RES_REFUSED : RES_OK);
            if (sq_state[q] == Q_DRAINING) f.results.push_back(RES_OK);
            fw_wait.push_back(f);
          end
          if (!f.teardown && f.doom != null) retire_doom(f.doom);
        end
        OP_DELETE_CQ: begin
          bit busy = 0;
          bit maybe_free = 1;
          if (c == 0 || c > NUM_IOQ || cq_state[c] != Q_ACTIVE) f.results.push_back(RES_INVALID);
          else begin
            for (int s = 1; s < NUM_Q; s++)
            if (sq_cqid[s] == c && sq_state[s] inside {Q_ACTIVE, Q_DRAINING}) begin
              busy = 1;
              if (sq_state[s] == Q_ACTIVE) maybe_free = 0;
            end
            if (busy) begin
              f.results.push_back(RES_REFUSED);
              if (maybe_free) f.results.push_back(RES_OK);
            end else begin
              f.results.push_back(RES_OK);
              cq_state[c] = Q_DELETED;
            end
          end
          fw_wait.push_back(f);
        end
        OP_ABORT: begin
          if (q > NUM_IOQ || sq_state[q] != Q_ACTIVE) begin
            f.results.push_back(RES_NOT_FOUND);
            if (f.doom != null) begin
              foreach (f.doom.ops[i])
              if (f.doom.ops[i].owner != null && !f.doom.ops[i].owner.covered) begin
                if (!f.doom.ops[i].owner.keep_effect(f.doom.ops[i], 0))
                  error($sformatf("%s aborted by ABORT on SQ %0d that is not active",
                                  f.doom.ops[i].owner.name(), q));
              end
              retire_doom(f.doom);
            end
            fw_wait.push_back(f);
          end else begin
            f.results.push_back(RES_OK);
            f.results.push_back(RES_NOT_FOUND);
            f.async = 1;
            fw_run.push_back(f);
          end
        end
        OP_RESET_ENGINE: begin
          f.results.push_back(f.engine < NUM_DE ? RES_OK : RES_INVALID);
          f.async = 1;
          fw_run.push_back(f);
        end
        default: begin
          f.results.push_back(RES_INVALID);
          fw_wait.push_back(f);
        end
      endcase
    endfunction

    function void finish_fw(sqs_ref_fw f, int result, int qid);
      f.ended = 1;
      if (f.flush_only && result != RES_FLUSHED)
        error($sformatf("%s was pushed during a controller reset but ended with result %0d",
                        f.name(), result));
      if (f.hw) begin
        if (!f.allows(result))
          error($sformatf("%s ended with result %0d, expected one of %p", f.name(), result, f.results));
        if (f.any_result || !(f.op inside {OP_CREATE_SQ, OP_CREATE_CQ, OP_DELETE_SQ, OP_DELETE_CQ})) begin
          prune();
          return;
        end
      end
      if (f.op == OP_RESET_ENGINE && f.must_flush && result != RES_FLUSHED)
        error($sformatf("%s ended with result %0d, but a %s took over from it in cycle %0d", f.name(),
                        result, f.abandoned_at == seq_cycle ? "controller reset" :
                        "shutdown or fatal state", f.abandoned_at));
      if (!f.hw && !f.allows(result))
        error($sformatf("%s ended with result %0d, expected one of %p", f.name(), result, f.results));
      if (f.op == OP_RESET_ENGINE && !f.hw) reset_engines.delete(f.ticket);
      if (f.any_result) return;
      if (f.op inside {OP_CREATE_SQ, OP_DELETE_SQ, OP_ABORT} && qid != f.sqid)
        error($sformatf("%s: done entry carries QID %0d", f.name(), qid));
      if (f.op inside {OP_CREATE_CQ, OP_DELETE_CQ} && qid != f.cqid)
        error($sformatf("%s: done entry carries QID %0d", f.name(), qid));
      case (f.op)
        OP_DELETE_SQ: begin
          sqs_ref_doom td = teardown_of(f.sqid);
          if (f.teardown) begin
            if (f.doom != null && f.doom.active) end_teardown(f.doom, "DELETE_SQ done");
            if (!sq_fence_seen[f.sqid]) error($sformatf("%s done without a FENCE", f.name()));
          end else if (result == RES_OK && td != null) begin
            end_teardown(td, "delete of a deleted SQ");
          end
        end
        OP_CREATE_SQ: begin
          if (result == RES_OK && sq_state[f.sqid] != Q_ACTIVE) begin
            sqs_ref_doom td = teardown_of(f.sqid);
            if (td != null) end_teardown(td, "SQ recreated");
            sq_state[f.sqid] = Q_ACTIVE;
            sq_cqid[f.sqid] = f.cqid;
            sq_fenced[f.sqid] = 0;
            sq_change[f.sqid] = now;
            qctl_exp.push_back('{QCTL_ENABLE, f.sqid, sq_epoch[f.sqid], 0});
          end
        end
        OP_DELETE_CQ: begin
          if (result == RES_OK) begin
            cq_state[f.cqid] = Q_DELETED;
            if (cq_count[f.cqid] > 0)
              error($sformatf("%s ended OK with %0d completions of the CQ unwritten", f.name(),
                              cq_count[f.cqid]));
          end
        end
        OP_ABORT: begin
          if (f.doom != null) begin
            bit found = 0;
            foreach (f.doom.ops[i]) begin
              sqs_ref_op op = f.doom.ops[i];
              if (op.owner == null || op.owner.covered) begin
                if (op.owner != null) found = 1;
                continue;
              end
              if (result == RES_OK && !found && op.owner.keep_effect(op, 1)) begin
                found = 1;
              end else if (!op.owner.keep_effect(op, 0)) begin
                error($sformatf("ABORT ticket %0d reported %0d but %s was aborted by it", f.ticket,
                                result, op.owner.name()));
              end
            end
            if (result == RES_OK && !found)
              error($sformatf("%s reported OK but no command with that CID could be aborted",
                              f.name()));
            retire_doom(f.doom);
          end
        end
        default: ;
      endcase
      prune();
    endfunction

    function void done_entry(int ticket, int op, int result, int qid, bit hw = 0);
      bit pushed = 0;
      int first = -1;
      note($sformatf("%s done entry ticket %0d op %0d result %0d qid %0d", hw ? "hardware" : "firmware",
                     ticket, op, result, qid));
      // a QUEUE_FAULT that firmware pushed itself ends with its own ticket
      foreach (fw_wait[i]) if (fw_wait[i].hw == hw && fw_wait[i].ticket == ticket && fw_wait[i].op == op) pushed = 1;
      foreach (fw_q[i]) if (fw_q[i].hw == hw && fw_q[i].ticket == ticket && fw_q[i].op == op) pushed = 1;
      foreach (fw_run[i]) if (fw_run[i].hw == hw && fw_run[i].ticket == ticket && fw_run[i].op == op) pushed = 1;
      if (op == OP_QUEUE_FAULT && !pushed && hw) begin
        error($sformatf("queue fault done entry for QID %0d on o_hdone", qid));
        return;
      end
      if (op == OP_QUEUE_FAULT && !pushed) begin
        sqs_ref_doom td = (qid <= NUM_IOQ) ? teardown_of(qid) : null;
        if (td != null && td.kind == DOOM_FAULT) end_teardown(td, "queue fault done");
        else if (qid <= NUM_IOQ && fault_entries_maybe[qid] > 0) fault_entries_maybe[qid]--;
        else error($sformatf("queue fault done entry for QID %0d that had no queue fault", qid));
        return;
      end
      for (int pass = 0; pass < 2; pass++) begin
        first = -1;
        foreach (fw_wait[i]) if (first < 0 && fw_wait[i].hw == hw) first = i;
        foreach (fw_wait[i]) begin
          if (fw_wait[i].hw == hw && fw_wait[i].ticket == ticket && fw_wait[i].op == op) begin
            sqs_ref_fw f = fw_wait[i];
            if (i != first && !f.any_result && !fw_wait[first].any_result)
              error($sformatf("done entry for ticket %0d came before that of ticket %0d", ticket,
                              fw_wait[first].ticket));
            fw_wait.delete(i);
            finish_fw(f, result, qid);
            return;
          end
        end
        foreach (fw_run[i]) begin
          if (fw_run[i].hw == hw && fw_run[i].ticket == ticket && fw_run[i].op == op) begin
            sqs_ref_fw f = fw_run[i];
            fw_run.delete(i);
            finish_fw(f, result, qid);
            return;
          end
        end
        if (pass == 0) begin
          int own = -1;
          foreach (fw_q[i]) if (own < 0 && fw_q[i].hw == hw && fw_q[i].ticket == ticket && fw_q[i].op == op) own = i;
          if (own >= 0) take_through(own, -1, result);
          else if (!hw) while (fw_q.size() > 0) exec(fw_q.pop_front(), -1, -1);
        end
      end
      error($sformatf("done entry ticket %0d op %0d result %0d matches no command", ticket, op,
                      result));
    endfunction

    // pending and running commands may end FLUSHED after a controller reset
    function void flush_fw();
      foreach (fw_q[i]) fw_q[i].any_result = 1;
      foreach (fw_wait[i]) fw_wait[i].results.push_back(RES_FLUSHED);
      foreach (fw_run[i]) fw_run[i].results.push_back(RES_FLUSHED);
      foreach (dooms[i]) dooms[i].active = 0;
      dooms.delete();
      foreach (qctl_exp[i]) qctl_exp[i].optional = 1;
    endfunction

    // queue-control stream

    function void qctl(int op, int qid, int epoch);
      note($sformatf("qctl op %0d qid %0d epoch %0d", op, qid, epoch));
      for (int pass = 0; pass < 2; pass++) begin
        foreach (qctl_exp[i]) begin
          if (qctl_exp[i].op == op && qctl_exp[i].qid == qid) begin
            if (op == QCTL_ENABLE) check_enable_epoch(qid, epoch, qctl_exp[i].epoch);
            if (op == QCTL_FENCE) begin
              sq_fence_out[qid] = 1;
              sq_fence_seen[qid] = 1;
            end
            qctl_exp.delete(i);
            return;
          end
        end
        if (pass == 0) begin
          int own = -1;
          sqs_ref_fw skipped = null;
          foreach (fw_q[i])
          if (own < 0 && ((op == QCTL_ENABLE && fw_q[i].op == OP_CREATE_SQ && fw_q[i].sqid == qid) ||
                          (op == QCTL_FENCE && fw_q[i].op == OP_DELETE_SQ && fw_q[i].sqid == qid)) &&
              (!fw_q[i].hw || !fw_q[i].any_result))
            own = i;
          // a firmware command that waited for a slot and a hardware command offered
          // before it was taken met in one cycle: the source not taken last goes first,
          // and the firmware command follows in the next cycle, as it needs no slot now
          if (own >= 0 && !fw_q[own].hw && fw_q[own].waited && last_hw == 0) begin
            for (int i = own + 1; i < fw_q.size(); i++)
            if (fw_q[i].hw && fw_q[i].op == fw_q[own].op && fw_q[i].sqid == qid &&
                fw_q[i].offered < fw_q[i].cycle && !fw_q[i].any_result) begin
              skipped = fw_q[own];
              own = i;
              break;
            end
          end
          if (own >= 0) begin
            take_through(own, op, -1);
            foreach (fw_q[i]) if (skipped != null && fw_q[i] == skipped) begin
              fw_q.delete(i);
              exec(skipped, -1, -1);
              break;
            end
          end else while (fw_q.size() > 0) exec(fw_q.pop_front(), -1, -1);
        end
      end
      if (op == QCTL_FENCE && qid <= NUM_IOQ && sq_fault_maybe[qid]) begin
        start_fault(qid);
        foreach (qctl_exp[i])
        if (qctl_exp[i].op == op && qctl_exp[i].qid == qid) begin
          qctl_exp.delete(i);
          break;
        end
        sq_fence_out[qid] = 1;
        sq_fence_seen[qid] = 1;
        return;
      end
      error($sformatf("queue-control %s for QID %0d epoch %0d that no command asked for",
                      op == QCTL_ENABLE ? "ENABLE" : "FENCE", qid, epoch));
    endfunction

    // an ENABLE queued before a controller reset may still leave with the epoch it was queued with
    function void check_enable_epoch(int qid, int epoch, int expected);
      if (epoch == sq_epoch[qid] || epoch == expected) begin
        sq_epoch_alt[qid] = -1;
        return;
      end
      if (epoch == sq_epoch_alt[qid]) begin
        sq_epoch[qid] = epoch;
        sq_epoch_alt[qid] = -1;
        return;
      end
      error($sformatf("ENABLE for QID %0d carries epoch %0d, expected %0d", qid, epoch,
                      sq_epoch[qid]));
    endfunction

    function void fence_ack(int qid);
      if (qid <= NUM_IOQ && sq_fence_out[qid]) begin
        sq_fence_out[qid] = 0;
        sq_fenced[qid] = 1;
        sq_epoch[qid] = (sq_epoch[qid] + 1) % 16;
        sq_epoch_cycle[qid] = now;
        sq_change[qid] = now;
        foreach (open_cmds[s]) begin
          sqs_ref_cmd c = open_cmds[s];
          if (!c.covered && c.sqid == qid && c.stale_cycle < 0) begin
            c.stale_cycle = now;
            c.closure();
            check_overflow(c);
          end
        end
        note($sformatf("fence acknowledge SQ %0d, epoch now %0d", qid, sq_epoch[qid]));
        return;
      end
      if (qid <= NUM_IOQ && seq_on && near(seq_cycle, 16) && sq_fence_was_out[qid]) begin
        sq_fence_was_out[qid] = 0;
        sq_epoch_alt[qid] = (sq_epoch[qid] + 1) % 16;
        drop_maybe[DROP_FENCE_ACK]++;
        return;
      end
      if (pending_fence(qid)) drop_maybe[DROP_FENCE_ACK]++;
      else count_drop(DROP_FENCE_ACK, now);
    endfunction

    function bit pending_fence(int qid);
      foreach (fw_q[i]) if (fw_q[i].op == OP_DELETE_SQ && fw_q[i].sqid == qid) return 1;
      foreach (qctl_exp[i]) if (qctl_exp[i].op == QCTL_FENCE && qctl_exp[i].qid == qid) return 1;
      return sq_fault_maybe[qid];
    endfunction

    // queue faults

    function void start_fault(int qid);
      sqs_ref_doom d;
      if (qid == 0 || qid > NUM_IOQ) return;
      if (sq_state[qid] != Q_ACTIVE) begin
        fault_entries_maybe[qid]++;
        return;
      end
      d = add_doom(DOOM_FAULT, qid, 0, CAUSE_QUEUE_FAULT, null);
      sq_state[qid] = Q_DRAINING;
      sq_change[qid] = now;
      sq_fence_seen[qid] = 0;
      qctl_exp.push_back('{QCTL_FENCE, qid, 0, 0});
      note($sformatf("queue fault on SQ %0d", qid));
    endfunction

    // events that act

    // IRQ_STATUS.FATAL is set in the third cycle after every controller-fatal event
    function void fatal_irq();
      irq_fatal_at = now;
    endfunction

    function void raise_fatal(string why);
      if (seq_on) return;
      fatal_irq();
      if (!fatal_definite) begin
        fatal_definite = 1;
        fatal_cycle = now;
      end
      fatal_maybe = 1;
      start_silent(why);
      note($sformatf("controller-fatal event: %s", why));
    endfunction

    function void maybe_fatal(string why);
      fatal_maybe = 1;
      fatal_maybe_cycle = now;
      note($sformatf("controller-fatal event possible: %s", why));
    endfunction

    function void tap_event(int e, int id, int cls);
      int s = sev(cls);
      if (s == SEV_LOG) return;
      if (e inside {ENG_CQP, ENG_MSIX} && cls inside {EV_SLVERR, EV_DECERR} && s inside {SEV_COMMAND, SEV_QUEUE}
          && id >= 1 && id <= NUM_IOQ && contain_mask[id]) begin
        contained(e, id, cls);
        return;
      end
      if (e >= ENG_RD0 && e < ENG_CQP) begin
        if (s >= SEV_QUEUE) raise_fatal($sformatf("tap error on engine %0d", e));
        return;
      end
      if (e == ENG_FETCH && s != SEV_FATAL) begin
        if (id == 0 || id > NUM_IOQ) raise_fatal("tap error on the admin queue fetch");
        else if (!seq_on && !silent) begin
          if (sq_state[id] == Q_ACTIVE) start_fault(id);
          else begin
            sq_fault_maybe[id] = 1;
            fault_entries_maybe[id]++;
          end
        end
        return;
      end
      raise_fatal($sformatf("tap error on engine %0d", e));
    endfunction

    // APB

    function void apb(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                      logic [31:0] rdata, bit slverr, sqs_ref_levels_t lv);
      int a = int'(addr) & 12'hffc;
      bit mapped = a inside {12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h01c,
                             12'h020, 12'h030, 12'h034, 12'h060, 12'h080, 12'h084, 12'h088,
                             12'h08c, 12'h120, 12'h124, 12'h128, 12'h140} ||
          (a >= 12'h040 && a <= 12'h05c) || (a >= 12'h100 && a <= 12'h11c) ||
          (a >= 12'h400 && a <= 12'h5fc);
      if (!mapped) begin
        if (!slverr) error($sformatf("APB access to unmapped 0x%03h answered without PSLVERR", a));
        if (!write && rdata != 0) error($sformatf("APB read of unmapped 0x%03h returned 0x%08h", a, rdata));
        return;
      end
      if (write) begin
        if (strb != 4'hf) begin
          if (!slverr) error($sformatf("APB write to 0x%03h with strobes %b taken", a, strb));
          return;
        end
        if (a == 12'h018) begin
          if (slverr) begin
            int held = 0;
            foreach (fw_q[i]) if (!fw_q[i].hw) held++;
            foreach (fw_wait[i]) if (!fw_wait[i].hw) held++;
            foreach (fw_run[i]) if (!fw_run[i].hw) held++;
            if (held < 8) error($sformatf("CMD push refused with %0d commands outstanding", held));
          end else push_fw(int'(wdata[3:0]), int'(wdata[15:8]));
          return;
        end
        if (slverr) begin
          error($sformatf("APB write to 0x%03h answered with PSLVERR", a));
          return;
        end
        case (a)
          12'h010: cmd_arg0 = wdata & 32'h000f_ffff;
          12'h014: cmd_arg1 = wdata & 32'h0000_ffff;
          12'h030: if (wdata[2]) irq_fatal_clear_at = now;
          12'h034: irq_enable = wdata & 32'hf;
          12'h060: severity = (wdata & 32'hfff0_ffff) | 32'h000f_0000;
          12'h080: shn_timeout = wdata;
          12'h084: begin
            qsc_timeout = wdata;
            if (wdata > qsc_timeout_max) qsc_timeout_max = wdata;
          end
          12'h088: eng_wdg = wdata;
          12'h08c: q_wdg = wdata;
          default: if (a >= 12'h040 && a <= 12'h05c) cause_status[(a-12'h040)>>2] = wdata[15:0];
        endcase
        if (a == 12'h060 || a == 12'h088 || a == 12'h08c) fault_watch();
        return;
      end
      if (slverr) begin
        error($sformatf("APB read of 0x%03h answered with PSLVERR", a));
        return;
      end
      case (a)
        12'h000: expect_reg("ID", rdata, 32'h5351_4552);
        12'h004:
        expect_reg("CFG", rdata, {8'(NUM_DMA), 8'(NUM_IOQ), 16'(NUM_TAGS)});
        12'h008: begin
          logic [4:0] low = {lv.nssro, lv.shst, lv.cfs, lv.rdy};
          logic [4:0] prev = {last.nssro, last.shst, last.cfs, last.rdy};
          if (rdata[4:0] != low && rdata[4:0] != prev)
            error($sformatf("STATUS reads 0x%02h, CSTS ports show 0x%02h", rdata[4:0], low));
          if (rdata[11:8] !== lv.ctrl_state)
            error($sformatf("STATUS reads controller state %0d, o_ctrl_state shows %0d", rdata[11:8],
                            lv.ctrl_state));
        end
        12'h140: begin
          if (rdata[6:0] != 7'(evs_count))
            error($sformatf("LOG_WPTR reads %0d, the event stream has shown %0d entries (modulo 128)",
                            rdata[6:0], evs_count % 128));
        end
        12'h010: expect_reg("CMD_ARG0", rdata, cmd_arg0);
        12'h014: expect_reg("CMD_ARG1", rdata, cmd_arg1);
        12'h020: if (rdata[31]) done_entry(int'(rdata[7:0]), int'(rdata[11:8]), int'(rdata[14:12]), int'(rdata[23:16]));
        12'h030: begin
          if (irq_fatal_at >= 0 && irq_fatal_clear_at <= irq_fatal_at && now > irq_fatal_at + 3 && !rdata[2])
            error($sformatf("IRQ_STATUS reads 0x%0h, FATAL not set by the controller-fatal event of cycle %0d",
                            rdata, irq_fatal_at));
        end
        12'h034: expect_reg("IRQ_ENABLE", rdata, irq_enable);
        12'h060: expect_reg("SEVERITY", rdata, severity);
        12'h080: expect_reg("SHN_TIMEOUT", rdata, shn_timeout);
        12'h084: expect_reg("QSC_TIMEOUT", rdata, qsc_timeout);
        12'h088: expect_reg("ENG_WDG", rdata, eng_wdg);
        12'h08c: expect_reg("Q_WDG", rdata, q_wdg);
        12'h120: check_abort_count(rdata);
        default: begin
          if (a >= 12'h040 && a <= 12'h05c)
            expect_reg("CAUSE_STATUS", rdata, {16'h0, cause_status[(a-12'h040)>>2]});
          if (a >= 12'h100 && a <= 12'h11c) check_drop_count((a - 12'h100) >> 2, rdata);
          if (a >= 12'h400 && a <= 12'h5fc && a[2]) check_log_entry((a - 12'h400) >> 3, rdata);
        end
      endcase
    endfunction

    // the high word of a log entry against the stream entry that wrote its index
    function bit log_matches(sqs_ref_evs_t e, logic [31:0] high);
      if (int'(high[3:0]) != e.cls || int'(high[5:4]) != e.sev || int'(high[10:6]) != e.src) return 0;
      if (e.qid_valid) return high[11] && int'(high[23:12]) == e.qid;
      if (e.tag_valid) return !high[11] && int'(high[23:12]) == e.tag;
      return !(high[11] && int'(high[23:12]) <= NUM_IOQ);
    endfunction

    function void check_log_entry(int index, logic [31:0] high);
      sqs_ref_evs_t e = log_copy[index];
      if (!log_known[index]) return;
      if (log_matches(e, high)) return;
      if (e.cycle == now && log_matches(log_prior[index], high)) return;
      error($sformatf("LOG entry %0d high word 0x%08h, the event stream showed class %0d severity %0d source %0d qid %0b/%0d tag %0b/%0d",
                      index, high, e.cls, e.sev, e.src, e.qid_valid, e.qid, e.tag_valid, e.tag));
    endfunction

    // queue manager ports

    function void hdone(int ticket, int op, int result, int qid);
      if (hw_held > 0) hw_held--;
      done_entry(ticket, op, result, qid, 1);
    endfunction

    function void cq_fall(int cqid);
      if (cqid > NUM_IOQ || cq_count[cqid] == 0) return;
      cq_count[cqid]--;
      note($sformatf("CQ %0d count %0d", cqid, cq_count[cqid]));
      if (cq_count[cqid] == 0) cq_zero_since[cqid] = now;
    endfunction

    function void cqe_drop(int cqid);
      note($sformatf("completion drop CQ %0d, count %0d", cqid, cqid <= NUM_IOQ ? cq_count[cqid] : -1));
      cq_fall(cqid);
    endfunction

    // completions, B responses and drops of the cycle of the queue clear count before it
    function void clear_cq_counts(longint since);
      for (int q = 0; q < NUM_Q; q++) begin
        if (cq_count[q] > 0 || cq_zero_since[q] < since) cq_zero_since[q] = since;
        cq_count[q] = 0;
      end
    endfunction

    function void check_cq_busy(sqs_ref_levels_t lv);
      for (int q = 0; q < NUM_Q; q++) begin
        if (cq_count[q] > 0 && !lv.cq_busy[q] && !near(qclear_at, 3))
          error($sformatf("o_cq_busy[%0d] low with %0d completions unwritten", q, cq_count[q]));
        if (cq_count[q] == 0 && lv.cq_busy[q] && now >= cq_zero_since[q] + 2) begin
          error($sformatf("o_cq_busy[%0d] high %0d cycles after its count reached 0", q,
                          now - cq_zero_since[q]));
          // once for each time the count reaches 0
          cq_zero_since[q] = longint'(1) << 62;
        end
      end
    endfunction

    // o_q_clear pulses once per controller reset sequence, in the cycle after it starts
    function void check_q_clear(sqs_ref_levels_t lv);
      if (lv.q_clear) begin
        if (qclear_from < 0 || qclear_seen || now < qclear_from || now > qclear_to)
          error($sformatf("o_q_clear high with no controller reset starting (sequence of cycle %0d)",
                          seq_on ? seq_cycle : -1));
        qclear_seen = 1;
        qclear_at = now;
        clear_cq_counts(now);
        for (int q = 0; q < NUM_Q; q++) begin
          fevt_pend[q] = 0;
          fevt_may[q] = 0;
        end
      end else if (qclear_from >= 0 && !qclear_seen && now >= qclear_to) begin
        error($sformatf("no o_q_clear pulse for the controller reset of cycle %0d", seq_cycle));
        qclear_seen = 1;
      end
    endfunction

    function void check_ctrl_state(sqs_ref_levels_t lv);
      if (seq_on && !seq_end_pending && now > seq_cycle + seq_slack + 1 && lv.ctrl_state != CST_RESETTING)
        error($sformatf("o_ctrl_state %0d during a controller reset", lv.ctrl_state));
      if (!seq_on && !near(seq_end_at, 3) && lv.ctrl_state == CST_RESETTING)
        error("o_ctrl_state RESETTING with no controller reset running");
      if (lv.ctrl_state == CST_READY && !lv.rdy && !last.rdy)
        error("o_ctrl_state READY with CSTS.RDY low");
      if (lv.ctrl_state == CST_FATAL && !lv.cfs && !last.cfs)
        error("o_ctrl_state FATAL with CSTS.CFS low");
      if (lv.ctrl_state > CST_FATAL) error($sformatf("o_ctrl_state %0d is no state", lv.ctrl_state));
    endfunction

    // a contained tap event: queue severity, no action, a function event for its QID
    function void contained(int e, int id, int cls);
      sqs_ref_fn_t fn;
      fn.cls = cls;
      fn.src = e;
      fn.qid = id;
      fn.cycle = now;
      fn_events.push_back(fn);
      while (fn_events.size() > 0 && fn_events[0].cycle < now - 512) void'(fn_events.pop_front());
      fevt_last_event[id] = now;
      if (seq_on || near(qclear_at, 2)) fevt_may[id] = 1;
      else if (!fevt_pend[id]) begin
        fevt_pend[id] = 1;
        fevt_pend_at[id] = now;
      end
      note($sformatf("contained event class %0d engine %0d QID %0d", cls, e, id));
    endfunction

    function void fevt(sqs_ref_levels_t lv);
      int q = lv.fevt_qid;
      longint offered;
      if (lv.fevt_valid && (fevt_offer_at < 0 || fevt_offer_qid != q)) begin
        fevt_offer_at = now;
        fevt_offer_qid = q;
      end
      if (!(lv.fevt_valid && lv.fevt_ready)) return;
      offered = fevt_offer_at;
      fevt_offer_at = -1;
      if (q > NUM_IOQ || q == 0) begin
        error($sformatf("function event for QID %0d", q));
        return;
      end
      for (int p = 1; p < q; p++)
      if (fevt_pend[p] && fevt_pend_at[p] + 4 < offered)
        error($sformatf("function event for QID %0d offered while QID %0d was pending", q, p));
      if (fevt_pend[q]) begin
        fevt_pend[q] = 0;
        if (fevt_last_event[q] != fevt_pend_at[q] && now - fevt_last_event[q] <= 4) fevt_may[q] = 1;
      end else if (fevt_may[q]) fevt_may[q] = 0;
      else if (now - fevt_last_event[q] > 4)
        error($sformatf("function event for QID %0d with none pending", q));
    endfunction

    function void fevt_level(sqs_ref_levels_t lv, sqs_ref_levels_t p);
      if (p.fevt_valid && !p.fevt_ready && !lv.fevt_valid && !seq_on && !near(seq_end_at, 2) &&
          !near(qclear_at, 2))
        error($sformatf("o_fevt_valid fell without a transfer (QID %0d)", p.fevt_qid));
    endfunction

    // one entry of the event stream
    function void evs(sqs_ref_evs_t e);
      int index = int'(evs_count % LOG_DEPTH);
      log_prior[index] = log_copy[index];
      log_copy[index] = e;
      log_known[index] = 1;
      evs_count++;
      if (!e.qid_valid && e.qid != 0) error($sformatf("o_evs_qid %0d without its valid", e.qid));
      if (!e.tag_valid && e.tag != 0) error($sformatf("o_evs_tag %0d without its valid", e.tag));
      if (e.qid_valid && e.qid > NUM_IOQ) error($sformatf("o_evs_qid %0d above NUM_IOQ", e.qid));
      if (e.tag_valid && !(e.cls inside {EV_DONE_ERR, EV_PROTO_DONE, EV_PROTO_BIND} ||
                           e.cls inside {EV_SLVERR, EV_DECERR} && e.src >= ENG_RD0 && e.src < ENG_CQP))
        error($sformatf("o_evs_tag_valid for class %0d from source %0d", e.cls, e.src));
      if (e.cls inside {EV_DONE_ERR, EV_PROTO_DONE, EV_PROTO_BIND} && !e.tag_valid)
        error($sformatf("event stream entry of class %0d without its tag", e.cls));
      if (!e.func) return;
      if (e.sev != SEV_QUEUE || !e.qid_valid || e.tag_valid)
        error($sformatf("function event on the stream with severity %0d, qid %0b/%0d, tag valid %0b",
                        e.sev, e.qid_valid, e.qid, e.tag_valid));
      foreach (fn_events[i])
      if (fn_events[i].cls == e.cls && fn_events[i].src == e.src && fn_events[i].qid == e.qid) begin
        fn_events.delete(i);
        return;
      end
      error($sformatf("function event on the stream (class %0d source %0d QID %0d) that no contained event explains",
                      e.cls, e.src, e.qid));
    endfunction

    function void expect_reg(string name, logic [31:0] seen, logic [31:0] expected);
      if (seen !== expected)
        error($sformatf("%s reads 0x%08h, expected 0x%08h", name, seen, expected));
    endfunction

    function void fault_watch();
      if (q_wdg != 0 && sev(EV_Q_WDG) != SEV_LOG) begin
        for (int q = 1; q < NUM_Q; q++) sq_fault_maybe[q] = 1;
        maybe_fatal("queue watchdog on");
      end
      if (eng_wdg != 0 && sev(EV_ENG_WDG) != SEV_LOG) maybe_fatal("engine watchdog on");
    endfunction

    // drop and abort counters

    function void count_drop(int kind, longint cycle);
      drop_known[kind]++;
      drop_recent[kind].push_back(cycle);
      while (drop_recent[kind].size() > 0 && drop_recent[kind][0] < now - 4 * drop_latency)
        void'(drop_recent[kind].pop_front());
    endfunction

    function void drop_bounds(int kind, output longint low, output longint high);
      longint recent = 0;
      longint open_ops = 0;
      low = drop_known[kind];
      high = drop_known[kind] + drop_maybe[kind];
      for (int i = 0; i < drop_recent[kind].size(); i++) if (drop_recent[kind][i] > now - drop_latency) recent++;
      low -= recent;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < port_q[p].size(); i++) begin
          sqs_ref_op op = port_q[p][i];
          int k = drop_kind(op);
          if (op.lenient) begin
            if (k == kind || (k == DROP_DESC && kind == DROP_DESC_SILENT)) open_ops++;
          end else if (k == kind) begin
            if (op.verdict == VERDICT_DROP) begin
              high++;
              if (op.cycle <= now - drop_latency) low++;
            end else if (op.verdict != VERDICT_PASS) open_ops++;
          end
        end
      end
      if (kind == DROP_INS_REFUSED) open_ops += ins_q.size();
      if (kind == DROP_DESC || kind == DROP_DESC_SILENT) begin
        if (silent || seq_on || shn_silent) open_ops += 1 << 30;
      end
      high += open_ops;
    endfunction

    function int drop_kind(sqs_ref_op op);
      case (op.kind)
        REQUEST_DESC: return DROP_DESC;
        REQUEST_DONE: return DROP_DONE;
        default: return DROP_CPL;
      endcase
    endfunction

    function void check_drop_count(int kind, logic [31:0] seen);
      longint low;
      longint high;
      drop_bounds(kind, low, high);
      note($sformatf("DROP_CNT%0d reads %0d, bounds %0d to %0d", kind, seen, low, high));
      if (longint'(seen) < low || longint'(seen) > high)
        error($sformatf("DROP_CNT%0d reads %0d, expected %0d to %0d", kind, seen, low, high),
              (kind == DROP_DESC || kind == DROP_CPL || kind == DROP_DONE) ? 3 : 0);
    endfunction

    function void check_abort_count(logic [31:0] seen);
      longint high = abort_known + abort_maybe;
      foreach (open_cmds[s]) begin
        if (open_cmds[s].covered) high++;
        else if (open_cmds[s].owes_abort_cqe()) high++;
      end
      if (silent || seq_on || shn_silent || fatal_maybe) high += 1 << 30;
      if (longint'(seen) < abort_known || longint'(seen) > high)
        error($sformatf("ABORT_CNT reads %0d, expected %0d to %0d", seen, abort_known, high));
    endfunction

    // a request leaves its port queue once its outcome is known
    function void settle_port(int p);
      while (port_q[p].size() > 0) begin
        sqs_ref_op op = port_q[p][0];
        int k = drop_kind(op);
        if (op.lenient) begin
          if (p < PORT_CPL && !op.counted) break;
          drop_maybe[k]++;
          if (k == DROP_DESC) drop_maybe[DROP_DESC_SILENT]++;
        end else if (op.verdict == VERDICT_DROP) count_drop(k, op.cycle);
        else if (op.verdict == VERDICT_MIXED) drop_maybe[k]++;
        else if (op.verdict == VERDICT_OPEN) break;
        else if (op.verdict == VERDICT_PASS && p < PORT_CPL && !op.counted) break;
        void'(port_q[p].pop_front());
      end
    endfunction

    // inserts

    function int ins_verdict(int sqid, int epoch, output bit proto, output bit unsure);
      proto = 0;
      unsure = 0;
      if (silent || seq_on || shn_silent) begin
        unsure = silent_window() || (seq_on && near(seq_cycle, 16));
        return 0;
      end
      if (sqid > NUM_IOQ) return 0;
      unsure = near(sq_change[sqid], 8) || near(gf_change, 8) || sq_epoch_alt[sqid] >= 0 ||
          near(fatal_maybe_cycle, 12);
      if (!(sq_state[sqid] inside {Q_ACTIVE, Q_DRAINING})) return 0;
      if (epoch != sq_epoch[sqid]) begin
        if (epoch == sq_epoch_alt[sqid]) unsure = 1;
        return 0;
      end
      if (sq_fenced[sqid] || (last.gfence && last.gack)) begin
        proto = 1;
        return 0;
      end
      return 1;
    endfunction

    function void insert(int sqid, int cid, int epoch, bit aer);
      sqs_ref_ins_t r;
      bit proto;
      bit unsure;
      r.sqid = sqid;
      r.cid = cid;
      r.epoch = epoch;
      r.aer = aer;
      r.cycle = now;
      r.verdict = ins_verdict(sqid, epoch, proto, unsure);
      r.proto = proto;
      if (unsure) r.verdict = 2;
      ins_q.push_back(r);
    endfunction

    function void ins_rsp(bit ok, int tag, int gen, int sqid, int cid);
      sqs_ref_ins_t r;
      bit proto;
      bit unsure;
      int again;
      if (ins_q.size() == 0) begin
        error($sformatf("insert response (tag %0d sqid %0d cid 0x%0h) with no insert taken", tag,
                        sqid, cid));
        return;
      end
      r = ins_q.pop_front();
      if (sqid != r.sqid || cid != r.cid)
        error($sformatf("insert response echoes sqid %0d cid 0x%0h, insert was sqid %0d cid 0x%0h",
                        sqid, cid, r.sqid, r.cid));
      again = ins_verdict(r.sqid, r.epoch, proto, unsure);
      if (again != r.verdict || unsure) r.verdict = 2;
      if (r.verdict != 2 && ok != r.verdict)
        error($sformatf("insert sqid %0d cid 0x%0h epoch %0d %s, expected %s (SQ %s epoch %0d%s)",
                        r.sqid, r.cid, r.epoch, ok ? "accepted" : "refused",
                        r.verdict ? "accepted" : "refused", sq_state[r.sqid].name(),
                        sq_epoch[r.sqid], sq_fenced[r.sqid] ? ", fenced" : ""),
              (ok && r.epoch != sq_epoch[r.sqid]) ? 3 : 0);
      if (!ok) begin
        count_drop(DROP_INS_REFUSED, r.cycle);
        if (r.proto) proto_insert(r.sqid);
        return;
      end
      new_cmd(r, tag, gen);
    endfunction

    function void proto_insert(int sqid);
      int s = sev(EV_PROTO_INSERT);
      if (s == SEV_LOG) return;
      if (s == SEV_FATAL || sqid == 0) raise_fatal("PROTO_INSERT");
      else start_fault(sqid);
    endfunction

    function void new_cmd(sqs_ref_ins_t r, int tag, int gen);
      sqs_ref_cmd old;
      sqs_ref_cmd c;
      if (tag >= NUM_TAGS) begin
        error($sformatf("insert given tag %0d, beyond NUM_TAGS", tag));
        return;
      end
      if (fill < NUM_TAGS) begin
        if (tag != fill) error($sformatf("insert given tag %0d, expected %0d from the fill counter", tag, fill));
        fill = tag + 1;
      end
      if (gen != alloc_count[tag] % 16)
        error($sformatf("tag %0d given generation %0d, expected %0d", tag, gen,
                        alloc_count[tag] % 16));
      alloc_count[tag] = (alloc_count[tag] + 1) % 16;
      old = cur[tag];
      if (old != null && !old.gone && !old.covered) begin
        if (!old.keep_free())
          error($sformatf("tag %0d handed out again while %s is live:%s", tag, old.name(),
                          old.dump()), 1);
        maybe_finish(old);
      end

      // older commands with this tag and generation
      begin
        sqs_ref_cmd wrapped[$];
        same_tag(tag, gen, wrapped);
        foreach (wrapped[i])
        if (!wrapped[i].covered && !wrapped[i].gone && wrapped[i].keep_settled())
          maybe_finish(wrapped[i]);
      end

      c = new(serial++, tag, gen, r.sqid, r.cid, r.epoch, r.aer, now);
      if (r.epoch != sq_epoch[r.sqid]) c.stale_cycle = sq_epoch_cycle[r.sqid];
      cur[tag] = c;
      add_open(c);
      if (silent || seq_on || shn_silent) begin
        cover_cmd(c);
        return;
      end
      foreach (dooms[i])
      if (dooms[i].active && dooms[i].sqid == c.sqid &&
          (dooms[i].kind != DOOM_FIND || dooms[i].cid == c.cid))
        doom_cmd(dooms[i], c);
      note($sformatf("inserted %s", c.name()));
    endfunction

    // requests at the main-lane ports

    function sqs_ref_op request(op_kind_e kind, int port, int engine, int tag, int gen, int sqid,
                                int epoch);
      sqs_ref_op op = new(serial++, kind, now);
      sqs_ref_cmd c = (tag < NUM_TAGS) ? cur[tag] : null;
      op.port = port;
      op.engine = engine;
      op.tag = tag;
      op.gen = gen;
      op.sqid = sqid;
      op.epoch = epoch;
      op.stale = c == null || gen != c.gen ||
          (kind != REQUEST_DONE && (sqid > NUM_IOQ || epoch != sq_epoch[sqid]));
      port_q[port].push_back(op);
      if (c == null || !c.covered && !c.may_be_live()) begin
        op.verdict = VERDICT_DROP;
        if (silent || seq_on || shn_silent) op.lenient = 1;
        return op;
      end
      op.owner = c;
      if (c.covered) begin
        op.lenient = 1;
        return op;
      end
      return op;
    endfunction

    function void attach(sqs_ref_op op);
      if (op.owner == null || op.lenient) return;
      if (op.owner.covered) begin
        op.lenient = 1;
        return;
      end
      op.owner.add_op(op);
      check_overflow(op.owner);
    endfunction

    function void desc(int d, int tag, int gen, int sqid, int epoch, logic [DESC_W-1:0] payload);
      sqs_ref_op op = request(REQUEST_DESC, d, d, tag, gen, sqid, epoch);
      bit other = 0;
      bit every = 1;
      op.payload = payload;
      if (!op.lenient && op.owner != null) begin
        foreach (op.owner.states[i]) begin
          if (op.owner.states[i].engine >= 0 && op.owner.states[i].engine != d) other = 1;
          else every = 0;
        end
      end
      attach(op);
      if (other) begin
        if (sev(EV_PROTO_BIND) == SEV_COMMAND) source_event(SOURCE_DESC_CHECK, d, tag, gen, every);
        proto_event(op, EV_PROTO_BIND, every);
      end
    endfunction

    // protocol events attributed to a tag: command severity aborts it, anything higher is fatal
    function void proto_event(sqs_ref_op op, int cls, bit definite);
      if (sev(cls) == SEV_LOG) return;
      if (sev(cls) == SEV_COMMAND) begin
        sqs_ref_op abort = new(serial++, REQUEST_ABORT, now);
        abort.tag = op.tag;
        abort.gen = op.gen;
        abort.cause = CAUSE_DATA_ERR;
        op.owner.add_op(abort);
        check_overflow(op.owner);
      end else if (definite) raise_fatal(cls == EV_PROTO_DONE ? "PROTO_DONE" : "PROTO_BIND");
      else maybe_fatal(cls == EV_PROTO_DONE ? "PROTO_DONE" : "PROTO_BIND");
    endfunction

    function void edone(int d, int tag, int gen, bit flushed, bit err);
      sqs_ref_op op = request(REQUEST_DONE, PORT_DONE0 + d, d, tag, gen, 0, 0);
      int e = d + 1;
      bit busy_definite = 0;
      bit busy_maybe = 0;
      op.flushed = flushed;
      op.err = err;
      attach(op);

      // A burst that starts or ends on the tap in the edge of the done report may or may not
      // count as on the tap, so only a burst taken on an earlier edge and still open is certain.
      if (open_before(e, tag) > 0) busy_definite = 1;
      else if (id_open[e].exists(tag)) busy_maybe = 1;
      else if (id_closed[e].exists(tag) && id_closed[e][tag] == now) busy_maybe = 1;
      if ((busy_definite || busy_maybe) && sev(EV_PROTO_DONE) == SEV_COMMAND)
        source_event(SOURCE_DONE_BUSY, d, tag, gen, busy_definite);
      if ((busy_definite || busy_maybe) && !op.lenient && op.owner != null)
        proto_event(op, EV_PROTO_DONE, busy_definite);

      // reports that the table drops make an abort too
      if (err && sev(EV_DONE_ERR) == SEV_COMMAND) source_event(SOURCE_DONE_ERR, d, tag, gen, 1);
      if (err && !op.lenient && op.owner != null) begin
        if (sev(EV_DONE_ERR) == SEV_COMMAND) add_event_abort(op);
        else if (sev(EV_DONE_ERR) != SEV_LOG) maybe_fatal("DONE_ERR");
      end
    endfunction

    // An event of a command source reaches the source's pending register a fixed number of
    // cycles after its request, and the ports that feed the source hold their ready low from a
    // fixed cycle until the abort leaves the register, at the earliest in the cycle after.
    // An event that merges or is dropped holds them up to the cycle it reaches the register.
    function void source_event(abort_source_e source, int port, int tag, int gen, bit definite);
      sqs_ref_pend_t a;
      sqs_ref_pend_t prev;
      bit kept = 1;
      int from = (source == SOURCE_DONE_ERR) ? 1 : 2;
      a.source = source;
      a.port = port;
      a.tag = tag;
      a.gen = gen;
      a.taken = now;
      a.reach = now + ((source == SOURCE_DONE_ERR) ? 1 : ((source == SOURCE_DONE_BUSY) ? 4 : 3));
      a.definite = definite;
      abort_reach.push_back(a);
      if (source == SOURCE_DONE_ERR) begin
        add_hold(done_hold[port], now + from, a.reach + 1);
        early_leave.push_back(a);
        for (int i = late_leave.size() - 1; i >= 0; i--) if (late_leave[i].port == port) late_leave.delete(i);
        late_leave.push_back(a);
        return;
      end

      // only an event taken in the cycle right after another of its source can find the
      // register full, since the holds start one cycle later
      prev = (source == SOURCE_DONE_BUSY) ? last_busy_abort : last_bind_abort;
      if (prev.taken == now - 1 || prev.taken == now) begin
        kept = 0;
        if (prev.tag != tag || prev.gen != gen) begin
          if (prev.definite && definite && prev.taken == now - 1) begin
            lost_due.push_back(a.reach);
            note($sformatf("LOST_ACTION due in cycle %0d: %s abort for tag %0d gen %0d dropped",
                           a.reach, source.name(), tag, gen));
          end else maybe_fatal($sformatf("%s abort for tag %0d may find its register full",
                                         source.name(), tag));
        end
      end
      if (kept) begin
        if (source == SOURCE_DONE_BUSY) last_busy_abort = a;
        else last_bind_abort = a;
      end
      if (!definite) return;
      for (int d = 0; d < NUM_DE; d++) begin
        if (source == SOURCE_DONE_BUSY) add_hold(done_hold[d], now + from, kept ? a.reach + 1 : a.reach);
        else add_hold(desc_hold[d], now + from, kept ? a.reach + 1 : a.reach);
      end
    endfunction

    function void add_hold(ref sqs_ref_hold_t holds[$], input longint from, input longint to);
      sqs_ref_hold_t h;
      h.from = from;
      h.to = to;
      holds.push_back(h);
    endfunction

    function void check_holds(ref sqs_ref_hold_t holds[$], input bit ready, input string port);
      for (int i = holds.size() - 1; i >= 0; i--) begin
        if (now == holds[i].from) holds_seen++;
        if (now >= holds[i].from && now <= holds[i].to && ready)
          error($sformatf("%s ready high in cycle %0d of a hold from %0d to %0d for a pending abort",
                          port, now - holds[i].from, holds[i].from, holds[i].to));
        if (holds[i].to <= now) holds.delete(i);
      end
    endfunction

    // The abort of an error report leaves its register in the cycle after it arrives when the
    // cancel, release and completion outputs were idle long enough before the report and stay
    // idle, with no other abort arriving, so a report offered two cycles after the hold began
    // is taken. Ready follows the main lane's choice, so only a report that meets no other
    // request, walk or busy done output is judged.
    function void check_early_leave(sqs_ref_levels_t lv);
      for (int i = early_leave.size() - 1; i >= 0; i--) begin
        sqs_ref_pend_t a = early_leave[i];
        bit alone = 1;
        if (now < a.taken + 3) continue;
        early_leave.delete(i);
        if (now > a.taken + 3) continue;
        if (outputs_busy_at >= a.taken - IDLE_BEFORE_ABORT) continue;
        foreach (abort_reach[j])
        if ((abort_reach[j].taken != a.taken || abort_reach[j].source != a.source ||
             abort_reach[j].port != a.port) && abort_reach[j].reach >= a.taken - IDLE_BEFORE_ABORT &&
            abort_reach[j].reach <= a.taken + 2)
          alone = 0;
        if (!alone || silent || seq_on || shn_silent || fatal_maybe || fatal_definite || fatal_seen) continue;
        if (!judged_alone(a.port, lv)) continue;
        early_leaves_seen++;
        if (!lv.edone_ready[a.port])
          error($sformatf("done port %0d not ready 3 cycles after the error report of cycle %0d, whose abort had every output idle",
                          a.port, a.taken));
      end
      while (abort_reach.size() > 0 && abort_reach[0].reach < now - 4 * IDLE_BEFORE_ABORT)
        void'(abort_reach.pop_front());
    endfunction

    // a report offered on its port that meets no other request, walk, busy output, quiesce
    // or silent mode, so only a hold can keep it out
    function bit judged_alone(int port, sqs_ref_levels_t lv);
      if (silent || seq_on || shn_silent || fatal_maybe || fatal_definite || fatal_seen) return 0;
      if (lv.qsc_req[port+1] || lv.erst_req[port+1] || lv.done_valid[port]) return 0;
      if (lv.cancel_valid != 0 || lv.rel_valid || lv.cqe_valid) return 0;
      if (!lv.edone_valid[port] || (lv.edone_valid & ~(1 << port)) != 0 || lv.desc_valid != 0 ||
          lv.cpl_valid || dooms.size() != 0)
        return 0;
      return 1;
    endfunction

    // However long the outputs are busy, the hold of an error report ends once they have all
    // been idle for IDLE_BEFORE_ABORT cycles in a row after the report.
    function void check_late_leave(sqs_ref_levels_t lv);
      for (int i = late_leave.size() - 1; i >= 0; i--) begin
        sqs_ref_pend_t a = late_leave[i];
        if (now - outputs_busy_at <= IDLE_BEFORE_ABORT || now - a.taken <= IDLE_BEFORE_ABORT) continue;
        if (outputs_busy_at >= 0 && now - outputs_busy_at > 4 * IDLE_BEFORE_ABORT &&
            now - a.taken > 4 * IDLE_BEFORE_ABORT) begin
          late_leave.delete(i);
          continue;
        end
        if (!judged_alone(a.port, lv) || abort_may_go()) continue;
        late_leave.delete(i);
        late_leaves_seen++;
        if (!lv.edone_ready[a.port])
          error($sformatf("done port %0d still held for the error report of cycle %0d after every output was idle for %0d cycles",
                          a.port, a.taken, now - outputs_busy_at - 1));
      end
    endfunction

    // an abort that reached its register lately may take the main lane in this cycle
    function bit abort_may_go();
      foreach (abort_reach[j]) if (abort_reach[j].reach < now && abort_reach[j].reach >= now - IDLE_BEFORE_ABORT) return 1;
      return 0;
    endfunction

    function void add_event_abort(sqs_ref_op cause_op);
      sqs_ref_op op = new(serial++, REQUEST_ABORT, now);
      op.tag = cause_op.tag;
      op.gen = cause_op.gen;
      op.cause = CAUSE_DATA_ERR;
      op.after = cause_op;
      cause_op.owner.add_op(op);
      check_overflow(cause_op.owner);
    endfunction

    function void cpl(int tag, int gen, int sqid, int cid, int epoch, logic [STATUS_W-1:0] status);
      sqs_ref_op op = request(REQUEST_CPL, PORT_CPL, -1, tag, gen, sqid, epoch);
      op.cid = cid;
      op.status = status;
      if (op.owner != null && cid != op.owner.cid) op.stale = 1;
      attach(op);
    endfunction

    // outputs that answer a request on the same port, in order

    function bit fields_match(sqs_ref_op op, int tag, int gen, logic [DESC_W-1:0] payload,
                              bit flushed, bit err);
      if (op.tag != tag || op.gen != gen) return 0;
      if (op.kind == REQUEST_DESC) return op.payload == payload;
      return op.flushed == flushed && op.err == err;
    endfunction

    function bit can_pass(sqs_ref_op op);
      int k;
      if (op.lenient) return 1;
      if (op.verdict != VERDICT_OPEN) return op.verdict == VERDICT_PASS && !op.counted;
      if (op.owner == null) return 0;
      k = op.owner.index_of(op);
      if (k < 0) return 0;
      foreach (op.owner.states[i]) if (op.owner.states[i].applied[k] && op.owner.states[i].passed[k]) return 1;
      return 0;
    endfunction

    function void forwarded(int p, int tag, int gen, logic [DESC_W-1:0] payload, bit flushed,
                            bit err);
      int m = -1;
      string what = p < PORT_DONE0 ? "descriptor" : "done report";
      for (int i = 0; i < port_q[p].size(); i++) begin
        if (port_q[p][i].counted) continue;
        if (fields_match(port_q[p][i], tag, gen, payload, flushed, err) && can_pass(port_q[p][i])) begin
          m = i;
          break;
        end
      end
      if (m < 0) begin
        bit stale = 0;
        for (int i = 0; i < port_q[p].size(); i++)
        if (fields_match(port_q[p][i], tag, gen, payload, flushed, err) && port_q[p][i].stale)
          stale = 1;
        error($sformatf("%s tag %0d gen %0d forwarded on port %0d with no request that could pass",
                        what, tag, gen, p < PORT_DONE0 ? p : p - PORT_DONE0), stale ? 3 : 0);
        return;
      end
      for (int i = 0; i < m; i++) begin
        sqs_ref_op op = port_q[p][i];
        if (op.counted || op.lenient || op.verdict == VERDICT_DROP) continue;
        if (op.verdict == VERDICT_PASS) begin
          error($sformatf("%s forwarded out of order, %s was due first", what, op.describe()));
          op.counted = 1;
          continue;
        end
        if (op.owner == null || !op.owner.keep_applied(op, VERDICT_DROP)) begin
          error($sformatf("%s was skipped on its port but could not have been dropped%s",
                          op.describe(), op.owner != null ? op.owner.dump() : ""));
          op.verdict = VERDICT_DROP;
        end else maybe_finish(op.owner);
      end
      begin
        sqs_ref_op op = port_q[p][m];
        if (!op.lenient && op.verdict == VERDICT_OPEN) begin
          void'(op.owner.keep_applied(op, VERDICT_PASS));
          maybe_finish(op.owner);
        end
        op.verdict = VERDICT_PASS;
        op.counted = 1;
      end
      settle_port(p);
    endfunction

    function void edesc(int d, int tag, int gen, logic [DESC_W-1:0] payload);
      forwarded(d, tag, gen, payload, 0, 0);
    endfunction

    function void done_out(int d, int tag, int gen, bit flushed, bit err);
      forwarded(PORT_DONE0 + d, tag, gen, '0, flushed, err);
    endfunction

    // outputs of ended commands

    function void cqe(int cqid, int sqid, int cid, logic [STATUS_W-1:0] status);
      sqs_ref_cmd cands[$];
      if (cqid <= NUM_IOQ) begin
        cq_count[cqid]++;
        note($sformatf("CQ %0d count %0d", cqid, cq_count[cqid]));
      end
      foreach (open_cmds[s])
      if (open_cmds[s].sqid == sqid && open_cmds[s].cid == cid) cands.push_back(open_cmds[s]);
      foreach (cands[i]) begin
        sqs_ref_cmd c = cands[i];
        bit was_abort;
        bit mixed;
        if (c.covered) begin
          if (c.cqe_seen == 0) begin
            c.cqe_seen++;
            abort_maybe++;
            return;
          end
          continue;
        end
        if (c.keep_cqe(status, cause_status, was_abort, mixed)) begin
          c.cqe_seen++;
          if (mixed) abort_maybe++;
          else if (was_abort) abort_known++;
          if (cqid != sq_cqid[sqid])
            error($sformatf("completion of %s went to CQ %0d, SQ is bound to CQ %0d", c.name(), cqid,
                            sq_cqid[sqid]));
          maybe_finish(c);
          return;
        end
      end
      begin
        string why = "";
        int inv = 0;
        foreach (cands[i]) if (!cands[i].covered) why = {why, "\n    ", cands[i].name(), cands[i].dump()};
        foreach (history_sqcid[i])
        if (history_sqcid[i] == sqid * 65536 + cid && history_seen[i] > 0) inv = 1;
        for (int i = 0; i < port_q[PORT_CPL].size(); i++)
        if (port_q[PORT_CPL][i].sqid == sqid && port_q[PORT_CPL][i].cid == cid && port_q[PORT_CPL][i].stale)
          inv = 3;
        error($sformatf("completion CQ %0d SQ %0d CID 0x%0h status 0x%04h that no command owes%s",
                        cqid, sqid, cid, status, why), inv);
      end
    endfunction

    // A command that ended long ago can stay open while it might still owe a cancel, and its tag
    // and generation come round again after 16 allocations. Outputs go to the newest match first.
    function void same_tag(int tag, int gen, ref sqs_ref_cmd found[$]);
      found.delete();
      foreach (open_cmds[s])
      if (open_cmds[s].tag == tag && open_cmds[s].gen == gen) found.push_front(open_cmds[s]);
    endfunction

    function void rel(int tag, int gen, int cause);
      sqs_ref_cmd cands[$];
      same_tag(tag, gen, cands);
      foreach (cands[i]) begin
        sqs_ref_cmd c = cands[i];
        if (c.covered) begin
          if (c.rel_seen == 0) begin
            c.rel_seen++;
            return;
          end
          continue;
        end
        if (c.keep_rel(cause_e'(cause))) begin
          c.rel_seen++;
          maybe_finish(c);
          return;
        end
      end
      error($sformatf("release tag %0d gen %0d cause %0d that no command owes%s", tag, gen, cause,
                      (tag < NUM_TAGS && cur[tag] != null) ? cur[tag].dump() : ""));
    endfunction

    function void cancel(int d, int tag, int gen);
      sqs_ref_cmd cands[$];
      same_tag(tag, gen, cands);
      foreach (cands[i]) begin
        sqs_ref_cmd c = cands[i];
        if (c.covered) return;
        if (c.keep_cancel(d)) begin
          maybe_finish(c);
          return;
        end
      end
      error($sformatf("cancel tag %0d gen %0d on engine %0d that no abort explains", tag, gen, d));
    endfunction

    // host registers and the controller

    function void hreg(int addr, logic [31:0] data);
      case (addr)
        HREG_CC: begin
          bit old_en = cc[0];
          cc = data;
          if (old_en && !data[0]) start_seq(0, 0, "CC.EN cleared");
          else if (!old_en && data[0]) begin
            if (flr_racing() && !ready) begin
              // the block may still enable, with the epoch from before the reset, while
              // the FLR passes its synchronizer
              qctl_exp.push_back('{QCTL_ENABLE, 0, (sq_epoch[0] + 15) % 16, 1});
              seq_en_after = 1;
            end else if (seq_on) seq_en_after = 1;
            else start_enable(1);
          end else if (data[0] && !seq_on) begin
            if (data[15:14] == 2'b01 && ready && shn == 0) start_shn(1);
            else if (data[15:14] == 2'b10 && ready && (shn == 0 || (shn == 1 && !shn_done)))
              start_shn(2);
          end
        end
        HREG_CSTS: if (data[4]) nssro_clear_pending = 1;
        HREG_NSSR: if (data == NSSR_KEY) start_seq(1, 0, "NSSR");
        HREG_AQA: aqa = data;
        HREG_ASQ_LO: asq_lo = data;
        HREG_ASQ_HI: asq_hi = data;
        HREG_ACQ_LO: acq_lo = data;
        HREG_ACQ_HI: acq_hi = data;
        default: ;
      endcase
    endfunction

    // A fatal event that sets CSTS.CFS by the second cycle after the one following the CC
    // write wins over the enable, which then leaves the controller as it was if CSTS.CFS is
    // high already one cycle earlier.
    function void start_enable(bit exact);
      en_pending = 1;
      en_exact = exact;
      en_cancelled = 0;
      en_gfence_low = 0;
      en_cycle = now;
      en_slack = 0;
      en_prev_sq_base = last.adm_sq_base;
      en_prev_cq_base = last.adm_cq_base;
      en_prev_sq0 = sq_state[0];
      en_prev_cq0 = cq_state[0];
      adm_sq_base = {asq_hi, asq_lo};
      adm_sq_size = aqa[11:0];
      adm_cq_base = {acq_hi, acq_lo};
      adm_cq_size = aqa[27:16];
      sq_state[0] = Q_ACTIVE;
      cq_state[0] = Q_ACTIVE;
      sq_cqid[0] = 0;
      sq_fenced[0] = 0;
      sq_change[0] = now;
      // an ENABLE of an earlier enable that a controller reset flushed never comes
      for (int i = qctl_exp.size() - 1; i >= 0; i--) begin
        if (qctl_exp[i].optional && qctl_exp[i].op == QCTL_ENABLE && qctl_exp[i].qid == 0) begin
          qctl_exp.delete(i);
        end
      end
      qctl_exp.push_back('{QCTL_ENABLE, 0, sq_epoch[0], 0});
      note("enable");
    endfunction

    function void start_shn(int kind);
      if (shn == 0) shn_cycle = now;
      shn = kind;
      if (kind == 2) begin
        shn_silent = 1;
        // The levels of this cycle were seen first, so an engine whose last acknowledge falls at
        // the edge of the write is not abandoned and its reset may end either way. One that
        // still holds an acknowledge at that edge stays in its phase and must end FLUSHED.
        abandon_engine_resets(0);
        start_silent("abrupt shutdown");
      end
      note(kind == 1 ? "normal shutdown" : "abrupt shutdown");
    endfunction

    function void start_seq(bit nssr, bit flr, string why);
      if (nssr) seq_nssr = 1;
      if (flr) seq_flr = 1;
      if (seq_on) return;
      seq_on = 1;
      seq_cycle = now;
      seq_slack = flr ? 3 : 1;
      qclear_from = now + 1;
      qclear_to = flr ? now + 4 : now + 1;
      qclear_seen = 0;
      seq_released = 0;
      seq_end_pending = 0;
      foreach (stage_done[i]) stage_done[i] = 0;
      foreach (stage_open[i]) stage_open[i] = -1;
      foreach (stage_reset_at[i]) stage_reset_at[i] = -1;
      foreach (stage_busy_at[i]) stage_busy_at[i] = -1;
      stage_open[0] = now;
      qsc_timeout_max = qsc_timeout;
      seq_stall_seen = 0;
      en_pending = 0;
      en_cancelled = 0;
      foreach (seq_erst[e]) begin
        seq_erst[e] = 0;
        seq_done[e] = 0;
      end
      abandon_engine_resets(seq_slack - 1);
      start_silent(why);
      flush_fw();
      for (int q = 0; q < NUM_Q; q++) begin
        sq_fence_was_out[q] = sq_fence_out[q];
        sq_state[q] = Q_IDLE;
        sq_epoch[q] = (sq_epoch[q] + 1) % 16;
        sq_epoch_alt[q] = -1;
        sq_epoch_cycle[q] = now;
        sq_fenced[q] = 0;
        sq_fence_out[q] = 0;
        sq_change[q] = now;
        sq_fault_maybe[q] = 0;
        cq_state[q] = Q_IDLE;
      end
      note($sformatf("controller reset: %s", why));
    endfunction

    function void end_seq(bit exact);
      sqs_ref_fw cmds[$];
      // The sequence ended at the edge before this cycle when a status level fell or rose
      // with it, so a command pushed in this cycle runs. Otherwise the end is known only
      // to within the table clear.
      foreach (fw_q[i]) cmds.push_back(fw_q[i]);
      foreach (fw_run[i]) cmds.push_back(fw_run[i]);
      foreach (fw_wait[i]) cmds.push_back(fw_wait[i]);
      foreach (cmds[i]) begin
        if (!cmds[i].flush_only) continue;
        if (exact && cmds[i].cycle == now) begin
          cmds[i].flush_only = 0;
          cmds[i].any_result = 0;
        end else if (!exact && cmds[i].cycle >= now - 16) begin
          cmds[i].flush_only = 0;
        end
      end
      if (!exact) seq_loose_until = now + 16;
      for (int t = 0; t < NUM_TAGS; t++) begin
        cur[t] = null;
        alloc_count[t] = 0;
      end
      fill = 0;
      open_cmds.delete();
      // The clear emptied the forwarded outputs, so a descriptor or done report taken before it
      // is never forwarded. It is taken off its port, or a later one with the same tag and
      // generation (generations restart at 0) would be matched against it.
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < port_q[p].size(); i++) begin
          port_q[p][i].lenient = 1;
          if (p < PORT_CPL && port_q[p][i].cycle < now - 2) port_q[p][i].counted = 1;
        end
        settle_port(p);
      end
      clear_cq_counts(now);
      for (int q = 0; q < NUM_Q; q++) begin
        fevt_pend[q] = 0;
        fevt_may[q] = 0;
      end
      seq_end_at = now;
      if (seq_nssr) cc = 0;
      if (seq_flr) begin
        cc = 0;
        aqa = 0;
        asq_lo = 0;
        asq_hi = 0;
        acq_lo = 0;
        acq_hi = 0;
        flr_hold = 1;
      end
      seq_on = 0;
      silent = 0;
      shn = 0;
      shn_silent = 0;
      shn_done = 0;
      fatal_definite = 0;
      fatal_seen = 0;
      fatal_maybe = 0;
      ready = 0;
      note("controller reset done");
      if (seq_en_after && !seq_flr && !seq_nssr) begin
        seq_en_after = 0;
        if (cc[0]) start_enable(0);
      end
      seq_en_after = 0;
      seq_nssr = 0;
      seq_flr = 0;
    endfunction

    function bit drained(int e, sqs_ref_levels_t lv);
      return lv.qsc_ack[e] && outstanding[e] == 0 && !write_open[e];
    endfunction

    function bit all_drained(sqs_ref_levels_t lv);
      for (int e = 0; e < NUM_ENG; e++) if (!drained(e, lv)) return 0;
      return 1;
    endfunction

    // level outputs, once a cycle after every transfer of the cycle
    function void levels(sqs_ref_levels_t lv);
      sqs_ref_levels_t p;
      if (!last_valid) begin
        last = lv;
        last_valid = 1;
      end
      p = last;

      check_q_clear(lv);
      check_cq_busy(lv);
      check_ctrl_state(lv);
      fevt_level(lv, p);
      if (lv.hcmd_ready && hw_held - hw_taken_now >= 8)
        error("o_hcmd_ready high with 8 hardware commands held");
      hw_taken_now = 0;

      // command event sources
      while (lost_due.size() > 0 && lost_due[0] <= now) begin
        void'(lost_due.pop_front());
        raise_fatal("LOST_ACTION");
      end
      for (int d = 0; d < NUM_DE; d++) begin
        check_holds(done_hold[d], lv.edone_ready[d], $sformatf("done port %0d", d));
        check_holds(desc_hold[d], lv.desc_ready[d], $sformatf("descriptor port %0d", d));
      end
      check_early_leave(lv);
      check_late_leave(lv);
      if (lv.cancel_valid != 0 || lv.rel_valid || lv.cqe_valid) outputs_busy_at = now;

      if (lv.gack != p.gack) gf_change = now;
      if (lv.gfence != p.gfence) gf_change = now;
      if (!lv.qctl_ready) qctl_stall++;

      // global fence
      if (lv.gfence && !p.gfence &&
          !(seq_on || shn != 0 || fatal_maybe || fatal_definite || qsc_overdue(lv)))
        error("o_gfence rose with no shutdown, reset or fatal event");
      if (!lv.gfence && p.gfence && !(en_pending || ready || flr_racing()))
        error("o_gfence fell although the controller was not enabled");

      // enable
      if (en_pending && en_exact && now == en_cycle + 2) begin
        en_gfence_low = !lv.gfence;
        if (lv.cfs) begin
          en_pending = 0;
          en_cancelled = 1;
          sq_state[0] = en_prev_sq0;
          cq_state[0] = en_prev_cq0;
          for (int i = qctl_exp.size() - 1; i >= 0; i--)
          if (!qctl_exp[i].optional && qctl_exp[i].op == QCTL_ENABLE && qctl_exp[i].qid == 0) begin
            qctl_exp.delete(i);
            break;
          end
          if (lv.gfence !== 1'b1) error("o_gfence low after an enable that CSTS.CFS had cancelled");
          if (lv.adm_sq_base !== en_prev_sq_base || lv.adm_cq_base !== en_prev_cq_base)
            error("admin queue outputs loaded by an enable that CSTS.CFS had cancelled");
          note("enable cancelled by CSTS.CFS before it took effect");
        end else if (en_slack == 0 && lv.gfence)
          error($sformatf("o_gfence not lowered in the second cycle after the CC write of cycle %0d", en_cycle));
      end
      if (en_pending && en_exact && now == en_cycle + 3) begin
        if (lv.cfs) begin
          en_pending = 0;
          en_cancelled = 1;
          if (lv.rdy) error("CSTS.RDY set in the cycle CSTS.CFS rose during the enable");
          if (!en_gfence_low) error("o_gfence not low in the cycle before CSTS.CFS rose during the enable");
          if (lv.gfence !== 1'b1) error("o_gfence low in the cycle CSTS.CFS rose during the enable");
          if (lv.adm_sq_base !== adm_sq_base || lv.adm_sq_size !== adm_sq_size ||
              lv.adm_cq_base !== adm_cq_base || lv.adm_cq_size !== adm_cq_size)
            error("admin queue outputs not loaded by an enable that CSTS.CFS cancelled late");
          note("enable cancelled by CSTS.CFS after loading the admin queue");
        end else if (en_slack == 0 && !lv.rdy)
          error($sformatf("CSTS.RDY not set in the third cycle after the CC write of cycle %0d", en_cycle));
      end
      if (en_pending) begin
        if (!lv.qctl_ready) en_slack++;
        if (lv.rdy && !p.rdy) begin
          en_pending = 0;
          ready = 1;
          adm_known = 1;
        end else if (now > en_cycle + 8 + en_slack) begin
          error($sformatf("CSTS.RDY not set within 8 cycles of CC.EN (written cycle %0d)", en_cycle));
          en_pending = 0;
          ready = lv.rdy;
          adm_known = lv.rdy;
        end
      end else if (lv.rdy && !p.rdy && !flr_racing()) begin
        if (en_cancelled) error("CSTS.RDY rose after a controller-fatal event cancelled the enable");
        else error("CSTS.RDY rose without CC.EN being set");
        ready = 1;
      end
      if (lv.rdy && adm_known) begin
        if (lv.adm_sq_base !== adm_sq_base || lv.adm_sq_size !== adm_sq_size ||
            lv.adm_cq_base !== adm_cq_base || lv.adm_cq_size !== adm_cq_size) begin
          error($sformatf("admin queue outputs 0x%0h/%0d 0x%0h/%0d, expected 0x%0h/%0d 0x%0h/%0d",
                          lv.adm_sq_base, lv.adm_sq_size, lv.adm_cq_base, lv.adm_cq_size,
                          adm_sq_base, adm_sq_size, adm_cq_base, adm_cq_size));
          adm_known = 0;
        end
      end

      // fatal
      if (lv.cfs && !p.cfs) begin
        if (!(fatal_definite || fatal_maybe || seq_on || qsc_overdue(lv)))
          error("CSTS.CFS set with no controller-fatal cause");
        fatal_seen = 1;
        if (!seq_on) abandon_engine_resets(1);
        if (!seq_on) start_silent("CSTS.CFS");
        if (shn != 0) shn_done = 1;
      end
      if (fatal_definite && !fatal_seen && !seq_on && now > fatal_cycle + 8) begin
        error($sformatf("controller-fatal event of cycle %0d: CSTS.CFS not set within 8 cycles",
                        fatal_cycle));
        fatal_seen = 1;
      end
      if (fatal_definite && !seq_on && now == fatal_cycle + 9 && !lv.gfence)
        error("controller-fatal event: o_gfence not raised within 8 cycles");

      // shutdown
      if (lv.shst != p.shst) check_shst(lv, p);
      // SHN_TIMEOUT counts from the CC write of a normal shutdown, and the abrupt handling
      // then raises every quiesce request
      if (shn == 1 && !shn_silent && !shn_done && now - shn_cycle + 16 >= longint'(shn_timeout)) begin
        shn_silent = 1;
        start_silent("shutdown timeout");
      end
      if (shn == 1 && !shn_done && !seq_on && !fatal_seen && !fatal_maybe && !fatal_definite &&
          now == shn_cycle + longint'(shn_timeout) + 16) begin
        for (int e = 0; e < NUM_ENG; e++)
        if (!lv.qsc_req[e] && !engine_reset_asked(e))
          error($sformatf("normal shutdown of cycle %0d: no quiesce request to engine %0d after SHN_TIMEOUT (%0d cycles)",
                          shn_cycle, e, shn_timeout));
      end

      // nssro
      if (lv.nssro && !p.nssro && !(seq_end_pending && seq_nssr) && !(seq_on && seq_nssr))
        error("CSTS.NSSRO set without a subsystem reset");
      if (!lv.nssro && p.nssro) begin
        if (!nssro_clear_pending) error("CSTS.NSSRO cleared without a CSTS write");
        nssro_clear_pending = 0;
      end

      // host register port
      if (!lv.hreg_ready && !(lv.flr_req || p.flr_req || flr_hold || lv.flr_ack ||
                              near(flr_drop_cycle, 6)))
        error("o_hreg_ready low outside reset and FLR");
      if (lv.flr_ack && !p.flr_ack && !(flr_hold || seq_flr)) error("o_flr_ack rose without an FLR");
      if (!lv.flr_ack && p.flr_ack) begin
        if (lv.flr_req) error("o_flr_ack fell while the FLR request is still high");
        flr_hold = 0;
      end

      // quiesce and reset requests
      for (int e = 0; e < NUM_ENG; e++) begin
        if (lv.qsc_req[e] && !p.qsc_req[e]) begin
          qsc_rise[e] = now;
          if (!(seq_on || shn_silent || fatal_maybe || fatal_definite ||
                fatal_seen || engine_reset_asked(e)))
            error($sformatf("quiesce request to engine %0d with no reason", e));
        end
        if (lv.erst_req[e] && !p.erst_req[e]) check_erst(e, lv, p);
        if (lv.erst_done[e] && !p.erst_done[e] && seq_on && seq_erst[e]) seq_done[e] = 1;
        track_one_wait(e, lv, p);
        track_engine_reset(e, lv);
      end
      if (seq_on) track_stages(lv);
      for (int d = 0; d < NUM_DE; d++)
      if (lv.desc_taken[d] && lv.qsc_req[d+1] && p.qsc_req[d+1] && !seq_on && !shn_silent &&
          !fatal_seen && !fatal_maybe)
        error($sformatf("descriptor taken on port %0d while its engine is held for a reset", d));
      if (seq_on && stage_ok(4) && lv.qsc_req == 0 && lv.erst_req == 0 && !seq_end_pending) begin
        seq_end_pending = 1;
        seq_end_cycle = now;
      end
      if (seq_end_pending) begin
        if (!lv.rdy && !lv.cfs && lv.shst == 0 && (!seq_nssr || lv.nssro) && (!seq_flr || lv.flr_ack))
        begin
          seq_end_pending = 0;
          end_seq(p.rdy || p.cfs || p.shst != 0 || seq_nssr && !p.nssro || seq_flr && !p.flr_ack);
        end else if (now > seq_end_cycle + 16) begin
          error($sformatf("reset sequence: CSTS not cleared (RDY %0b CFS %0b SHST %0d NSSRO %0b FLR ack %0b) 16 cycles after the MSI-X reset",
                          lv.rdy, lv.cfs, lv.shst, lv.nssro, lv.flr_ack));
          seq_end_pending = 0;
          end_seq(0);
        end
      end else if (!lv.rdy && p.rdy && !seq_on) begin
        error("CSTS.RDY fell outside a controller reset");
        ready = 0;
      end

      // flr request, taken through a synchronizer
      if (lv.flr_req && !p.flr_req && !flr_hold) start_seq(0, 1, "FLR");
      if (!lv.flr_req && p.flr_req) flr_drop_cycle = now;

      last = lv;
    endfunction

    // An FLR reaches the block through its synchronizer, so an enable written just
    // before the request may still finish in the first cycles of the sequence.
    function bit flr_racing();
      return seq_on && seq_flr && now - seq_cycle <= seq_slack;
    endfunction

    // A RESET_ENGINE whose engine has not lowered every handshake level since the command
    // was pushed has not ended, so a controller reset, an abrupt shutdown or a fatal state
    // that meets it makes it end FLUSHED. The slack covers the cycles before the block acts.
    function void abandon_engine_resets(int slack);
      for (int d = 0; d < NUM_DE; d++) begin
        sqs_ref_fw cmds[$];
        foreach (fw_run[i])
        if (fw_run[i].op == OP_RESET_ENGINE && !fw_run[i].hw && fw_run[i].engine == d && !fw_run[i].ended)
          cmds.push_back(fw_run[i]);
        foreach (fw_q[i])
        if (fw_q[i].op == OP_RESET_ENGINE && !fw_q[i].hw && fw_q[i].engine == d && !fw_q[i].ended)
          cmds.push_back(fw_q[i]);
        foreach (cmds[i]) begin
          if (i == 0 && erst_settled[d+1] >= cmds[i].cycle) continue;
          if (cmds[i].must_flush) continue;
          cmds[i].must_flush = 1;
          cmds[i].abandoned_at = now;
          cmds[i].abandon_slack = (i == 0) ? slack : -1;
          note($sformatf("%s abandoned", cmds[i].name()));
        end
      end
    endfunction

    // every handshake level of a data engine low again ends its single-engine reset
    function void track_engine_reset(int e, sqs_ref_levels_t lv);
      bit busy = lv.qsc_req[e] || lv.erst_req[e] || lv.qsc_ack[e] || lv.erst_done[e];
      if (e >= ENG_RD0 && e < ENG_CQP && erst_busy[e] && !busy) begin
        erst_settled[e] = now;
        foreach (fw_run[i])
        if (fw_run[i].op == OP_RESET_ENGINE && fw_run[i].engine == e - 1 && fw_run[i].must_flush &&
            now <= fw_run[i].abandoned_at + fw_run[i].abandon_slack)
          fw_run[i].must_flush = 0;
        foreach (fw_q[i])
        if (fw_q[i].op == OP_RESET_ENGINE && fw_q[i].engine == e - 1 && fw_q[i].must_flush &&
            now <= fw_q[i].abandoned_at + fw_q[i].abandon_slack)
          fw_q[i].must_flush = 0;
      end
      erst_busy[e] = busy;
    endfunction

    // Waits of a single-engine reset, each bounded by QSC_TIMEOUT: the drain from the quiesce
    // request, the reset from the reset request and the release from the fall of both
    // requests. A wait that runs out raises a controller-fatal QSC_TIMEOUT, which then holds
    // the reset until a controller reset flushes it.
    function void track_one_wait(int e, sqs_ref_levels_t lv, sqs_ref_levels_t p);
      if (e < ENG_RD0 || e >= ENG_CQP) return;
      if (seq_on || shn_silent || fatal_seen || !engine_reset_asked(e)) begin
        one_wait_at[e] = -1;
        return;
      end
      if (lv.qsc_req[e] && !p.qsc_req[e] || lv.erst_req[e] != p.erst_req[e]) begin
        one_wait_at[e] = now;
      end else if (!lv.qsc_req[e] && !lv.erst_req[e] && !lv.qsc_ack[e] && !lv.erst_done[e]) begin
        one_wait_at[e] = -1;
      end
      if (one_wait_at[e] >= 0 && !one_stall_seen[e] && now - one_wait_at[e] > longint'(qsc_timeout) + 16)
      begin
        one_stall_seen[e] = 1;
        error($sformatf("single-engine reset of engine %0d waited %0d cycles with no QSC_TIMEOUT (QSC_TIMEOUT %0d)",
                        e, now - one_wait_at[e], qsc_timeout));
      end
    endfunction

    function bit one_overdue();
      for (int e = 0; e < NUM_ENG; e++)
      if (one_wait_at[e] >= 0 && now - one_wait_at[e] + 4 >= longint'(qsc_timeout)) return 1;
      return 0;
    endfunction

    function bit engine_reset_asked(int e);
      foreach (reset_engines[t]) if (reset_engines[t] + 1 == e) return 1;
      return 0;
    endfunction

    function bit qsc_overdue(sqs_ref_levels_t lv);
      for (int e = 0; e < NUM_ENG; e++)
      if (lv.qsc_req[e] && qsc_rise[e] >= 0 && now - qsc_rise[e] + 4 >= longint'(qsc_timeout))
        return 1;
      return one_overdue();
    endfunction

    // waits of the reset sequence: a drain wait from the stage becoming eligible, a
    // reset wait from its first reset request, each bounded by QSC_TIMEOUT
    function bit drain_overdue(int s);
      return stage_open[s] >= 0 && now - stage_open[s] + 4 >= longint'(qsc_timeout);
    endfunction

    function bit reset_overdue(int s);
      return stage_reset_at[s] >= 0 && now - stage_reset_at[s] + 4 >= longint'(qsc_timeout);
    endfunction

    function bit stage_ok(int s);
      return stage_done[s] || reset_overdue(s);
    endfunction

    // A stage has reported once every engine with a reset request of the sequence has
    // raised its done since. After a drain timeout an engine that cannot take a request (quiesce
    // request low or done high) is passed over, and a stage with no request at
    // all counts once its taps are idle.
    function void track_stages(sqs_ref_levels_t lv);
      for (int s = 0; s < 5; s++) begin
        bit any = 0;
        bit all = 1;
        if (stage_open[s] < 0) break;
        for (int e = 0; e < NUM_ENG; e++) begin
          if (stage_of(e) != s) continue;
          if (outstanding[e] != 0 || write_open[e]) stage_busy_at[s] = now;
          if (lv.erst_req[e] && seq_erst[e]) begin
            any = 1;
            if (stage_reset_at[s] < 0) stage_reset_at[s] = now;
            if (!seq_done[e]) all = 0;
          end else if (!drain_overdue(s) || lv.qsc_req[e] && !lv.erst_done[e]) begin
            all = 0;
          end
        end
        if (all && (any || stage_busy_at[s] < now)) stage_done[s] = 1;
        if (stage_ok(s) && stage_open[s+1] < 0) stage_open[s+1] = now;
      end
      check_stall(lv);
    endfunction

    // A wait past QSC_TIMEOUT with idle taps must have ended by a timeout, so a
    // sequence that stands still for longer has hung.
    function void check_stall(sqs_ref_levels_t lv);
      int s = 0;
      longint since;
      longint limit;
      if (seq_end_pending || seq_stall_seen) return;
      while (s < 5 && stage_ok(s)) s++;
      if (s == 5) begin
        since = stage_open[5];
        limit = 64;
      end else begin
        since = (stage_reset_at[s] >= 0) ? stage_reset_at[s] : stage_open[s];
        if (stage_busy_at[s] + 1 > since) since = stage_busy_at[s] + 1;
        limit = longint'(qsc_timeout_max) + 64;
      end
      if (since >= 0 && now - since > limit) begin
        seq_stall_seen = 1;
        error($sformatf("reset sequence stalled %s stage %0d for %0d cycles (QSC_TIMEOUT %0d)",
                        (s == 5) ? "after" : "in", (s == 5) ? 4 : s, now - since, qsc_timeout_max));
      end
    endfunction

    function void check_erst(int e, sqs_ref_levels_t lv, sqs_ref_levels_t p);
      int st = stage_of(e);
      bit overdue = qsc_rise[e] >= 0 && now - qsc_rise[e] + 4 >= longint'(qsc_timeout)
          || seq_on && drain_overdue(st);
      if (!lv.qsc_req[e]) error($sformatf("engine %0d reset without a quiesce request", e));
      if (outstanding[e] != 0 || write_open[e])
        error($sformatf("engine %0d reset with %0d bursts outstanding%s", e, outstanding[e],
                        write_open[e] ? " and a write burst open" : ""));
      if (!p.qsc_ack[e] && !overdue)
        error($sformatf("engine %0d reset before its quiesce acknowledge", e));
      if (!seq_on) return;

      // An engine reset asked by firmware and raised in the edge that starts the sequence was
      // decided before the sequence. The sequence abandons it and resets the engine again in
      // its stage's turn, so its reset done does not count for the stage.
      if (engine_reset_asked(e) && now - seq_cycle <= seq_slack) return;
      seq_erst[e] = 1;

      for (int s = 0; s < st; s++)
      if (!stage_ok(s)) error($sformatf("engine %0d reset before stage %0d finished its reset", e, s));
      for (int f = 0; f < NUM_ENG; f++)
      if (stage_of(f) == st && !lv.erst_req[f] && !overdue)
        error($sformatf("engines %0d and %0d of one stage not reset together", e, f));
    endfunction

    function void check_shst(sqs_ref_levels_t lv, sqs_ref_levels_t p);
      if (lv.shst == 0) begin
        if (!seq_on && !seq_end_pending) error("CSTS.SHST cleared outside a controller reset");
        return;
      end
      if (shn == 0 && !seq_on) begin
        error($sformatf("CSTS.SHST became %0d without a shutdown", lv.shst));
        return;
      end
      if (lv.shst == 2'b10) begin
        shn_done = 1;
        if (fatal_seen || lv.cfs || seq_on) return;
        if (shn == 2 || shn_silent) begin
          if (!all_drained(lv)) error("shutdown reported complete before every engine drained");
          return;
        end
        foreach (open_cmds[s]) begin
          sqs_ref_cmd c = open_cmds[s];
          if (!c.covered && !c.keep_completed())
            error($sformatf("normal shutdown complete while %s has no completion:%s", c.name(),
                            c.dump()), 1);
        end
        for (int q = 0; q < NUM_Q; q++)
        if (cq_count[q] > 0) error($sformatf("normal shutdown complete with CQ %0d count %0d", q, cq_count[q]));
        prune();
      end
    endfunction

    // taps

    function void open_id(int e, int id);
      outstanding[e]++;
      if (id_open[e].exists(id)) id_open[e][id]++;
      else id_open[e][id] = 1;
      if (id_opened[e].exists(id) && id_opened[e][id] == now) id_fresh[e][id]++;
      else begin
        id_opened[e][id] = now;
        id_fresh[e][id] = 1;
      end
    endfunction

    // bursts of an ID that were on the tap before this edge
    function int open_before(int e, int id);
      int n;
      if (!id_open[e].exists(id)) return 0;
      n = id_open[e][id];
      if (id_opened[e][id] == now) n -= id_fresh[e][id];
      return n;
    endfunction

    function void close_id(int e, int id);
      if (outstanding[e] > 0) outstanding[e]--;
      if (id_open[e].exists(id)) begin
        id_open[e][id]--;
        if (id_open[e][id] <= 0) begin
          id_open[e].delete(id);
          id_closed[e][id] = now;
        end
      end
    endfunction

    function void tap_ar(int e, int id);
      open_id(e, id);
    endfunction

    function void tap_aw(int e, int id);
      open_id(e, id);
    endfunction

    function void tap_w(int e, bit wlast);
      write_open[e] = !wlast;
    endfunction

    function void tap_r(int e, int id, bit rlast, logic [1:0] resp);
      if (resp[1]) read_err[e] = 1;
      if (resp == 2'b11) read_dec[e] = 1;
      if (rlast) begin
        close_id(e, id);
        if (read_err[e]) tap_event(e, id, read_dec[e] ? EV_DECERR : EV_SLVERR);
        read_err[e] = 0;
        read_dec[e] = 0;
      end
    endfunction

    function void tap_b(int e, int id, logic [1:0] resp);
      close_id(e, id);
      if (e == ENG_CQP) cq_fall(id);
      if (resp[1]) tap_event(e, id, resp == 2'b11 ? EV_DECERR : EV_SLVERR);
    endfunction

    function void parity(int source);
      if (sev(EV_PARITY) != SEV_LOG) fatal_irq();
      if (sev(EV_PARITY) != SEV_LOG) raise_fatal($sformatf("parity error from source %0d", source));
    endfunction

    // requests that must have been applied by now

    function void tick(sqs_ref_levels_t lv);
      if (slots_busy() >= 4)
        foreach (fw_q[i])
        if (!fw_q[i].hw && fw_q[i].op inside {OP_DELETE_SQ, OP_ABORT}) fw_q[i].waited = 1;
      now++;
      if (ins_q.size() > 0 && now - ins_q[0].cycle > 4) begin
        error($sformatf("insert of cycle %0d (sqid %0d cid 0x%0h) not answered within 4 cycles",
                        ins_q[0].cycle, ins_q[0].sqid, ins_q[0].cid));
        void'(ins_q.pop_front());
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_q[p].size() == 0) continue;
        age_port(p, lv);
      end
    endfunction

    function void age_port(int p, sqs_ref_levels_t lv);
      int last_known = -1;
      if (p == PORT_CPL) begin
        for (int i = 0; i < port_q[p].size(); i++) if (port_q[p][i].verdict != VERDICT_OPEN) last_known = i;
        for (int i = 0; i < port_q[p].size(); i++) begin
          sqs_ref_op op = port_q[p][i];
          if (i >= last_known && now - op.cycle <= apply_window) break;
          if (op.verdict == VERDICT_OPEN && !op.lenient && op.owner != null) begin
            if (!op.owner.keep_applied(op, VERDICT_OPEN))
              error($sformatf("%s could not have been applied:%s", op.describe(), op.owner.dump()));
            if (op.verdict == VERDICT_OPEN) op.verdict = VERDICT_MIXED;
            maybe_finish(op.owner);
          end
        end
        settle_port(p);
        return;
      end
      begin
        sqs_ref_op op = port_q[p][0];
        bit out_valid = p < PORT_DONE0 ? lv.edesc_valid[p] : lv.done_valid[p - PORT_DONE0];
        if (now - op.cycle <= apply_window || out_valid) return;
        if (op.lenient || op.counted) begin
          op.counted = 1;
          op.lenient = 1;
        end else if (op.verdict == VERDICT_PASS) begin
          error($sformatf("%s was never forwarded", op.describe()));
          op.counted = 1;
        end else if (op.verdict == VERDICT_OPEN) begin
          if (op.owner == null || !op.owner.keep_applied(op, VERDICT_DROP)) begin
            error($sformatf("%s was never forwarded, but could not have been dropped%s",
                            op.describe(), op.owner != null ? op.owner.dump() : ""));
            op.verdict = VERDICT_DROP;
          end else maybe_finish(op.owner);
        end
        settle_port(p);
      end
    endfunction

    // end of test checks
    function void final_check(bit drained_expected);
      int keys[$];
      if (!drained_expected) return;
      if (ins_q.size() > 0) error($sformatf("%0d inserts never answered", ins_q.size()));
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < port_q[p].size(); i++) begin
          sqs_ref_op op = port_q[p][i];
          if (op.lenient || op.counted || op.verdict == VERDICT_DROP || op.verdict == VERDICT_MIXED)
            continue;
          if (op.verdict == VERDICT_PASS && p < PORT_CPL) begin
            error($sformatf("%s was never forwarded", op.describe()));
            continue;
          end
          if (op.owner != null && !op.owner.covered) begin
            if (p < PORT_CPL) begin
              if (!op.owner.keep_applied(op, VERDICT_DROP))
                error($sformatf("%s was never forwarded", op.describe()));
            end else if (!op.owner.keep_applied(op, VERDICT_OPEN))
              error($sformatf("%s could not have been applied", op.describe()));
          end
        end
      end
      foreach (open_cmds[s]) keys.push_back(s);
      foreach (keys[i]) begin
        sqs_ref_cmd c = open_cmds[keys[i]];
        if (c.covered) continue;
        if (!c.keep_settled()) begin
          if (c.keep_completed())
            error($sformatf("%s completed but its release or cancel never came:%s", c.name(),
                            c.dump()));
          else error($sformatf("%s never completed:%s", c.name(), c.dump()), 1);
        end
        maybe_finish(c);
      end
      foreach (qctl_exp[i])
      if (!qctl_exp[i].optional)
        error($sformatf("queue-control %s for QID %0d never sent",
                        qctl_exp[i].op == QCTL_ENABLE ? "ENABLE" : "FENCE", qctl_exp[i].qid));
      foreach (fw_q[i]) if (fw_q[i].hw) error($sformatf("%s never ended", fw_q[i].name()));
      foreach (fw_wait[i]) if (fw_wait[i].hw) error($sformatf("%s never ended", fw_wait[i].name()));
      foreach (fw_run[i]) if (fw_run[i].hw) error($sformatf("%s never ended", fw_run[i].name()));
      foreach (fevt_pend[q]) if (fevt_pend[q]) error($sformatf("function event for QID %0d never delivered", q));
    endfunction

    // queries for tests

    function int live_commands(int sqid);
      int n = 0;
      foreach (open_cmds[s])
      if ((sqid < 0 || open_cmds[s].sqid == sqid) && !open_cmds[s].covered &&
          open_cmds[s].may_be_live())
        n++;
      return n;
    endfunction

    function int open_count();
      return open_cmds.size();
    endfunction
  endclass

endpackage
