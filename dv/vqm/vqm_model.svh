class vqm_fw_cmd;
  int ticket;
  int op;
  int fn;
  int vqid;
  int cq_vqid;
  int size;
  int result;
  bit either;
  longint taken_at;
  bit complete;
  longint done_cycle;
endclass

class vqm_hcmd;
  int op;
  int qid;
  int cqid;
  int fn;
  bit firmware;
  bit ambiguous;
  vqm_fw_cmd fw;
endclass

typedef struct {
  int fn;
  int cq;
  int cq_vqid;
  int sq;
  int sq_vqid;
  int cid;
  int status;
  int sq_head;
} vqm_cpl_t;

// a raise of a limit and the cycle it is counted from
typedef struct {
  longint at;
  int amount;
} vqm_raise_t;

typedef struct {
  bit kind;
  int fn;
  int index;
  bit [31:0] value;
} vqm_dberr_t;

// transaction-level reference model of sqs_vqm, sampled between clock edges
class vqm_model;
  // The reset engine may take about a cycle per function to end a teardown that has
  // nothing to delete, and the specification gives only its earliest cycle, so the
  // VF's levels and state are allowed to trail the model by that much more.
  localparam int SETTLE = 24 + NUM_FN;

  virtual sqs_vqm_if vif;
  virtual sqs_eru_if eif;
  vqm_cqp cqp;
  sqs_axi_check axi_check;
  sqs_ledger ledger;
  longint cycle;
  int checks;
  int longest_trail;

  // function table
  bit online[NUM_FN];
  int base[NUM_FN];
  int count[NUM_FN];
  int min_slots[NUM_FN];
  int cap[NUM_FN];
  int weight[NUM_FN];
  longint table_changed;

  // function registers and states
  bit [31:0] cc[NUM_FN];
  bit [31:0] aqa[NUM_FN];
  bit [63:0] asq[NUM_FN];
  bit [63:0] acq[NUM_FN];
  fn_state_e state[NUM_FN];
  fn_state_e end_state[NUM_FN];
  fn_state_e levels_of[NUM_FN];
  int end_rank[NUM_FN];
  bit fatal_cause[NUM_FN];
  int fatal_cleared[NUM_FN];
  bit cfs_forced[NUM_FN];
  int enable_step[NUM_FN];
  int enable_out[NUM_FN];
  int fw_out[NUM_FN];
  longint reset_start[NUM_FN];
  longint state_changed[NUM_FN];
  longint uncertain_until[NUM_FN];
  longint shn_start[NUM_FN];
  bit flr_level[NUM_FN];
  longint flr_change[NUM_FN];
  int inflight[NUM_FN];
  vqm_raise_t slot_raises[NUM_FN][$];
  longint inflight_changed[NUM_FN];
  int mismatch[NUM_FN];
  int resets_done[NUM_FN];

  // queue table and pointers
  bit sq_live[NUM_PQ];
  bit sq_dying[NUM_PQ];
  longint sq_dying_at[NUM_PQ];
  bit sq_fault[NUM_PQ];
  int sq_size[NUM_PQ];
  int sq_cq[NUM_PQ];
  int sq_tail[NUM_PQ];
  int fetch_head[NUM_PQ];
  int consumed[NUM_PQ];
  vqm_raise_t consumed_steps[NUM_PQ][$];
  int consumed_old[NUM_PQ];
  int tail_seen[NUM_PQ];
  vqm_raise_t tail_steps[NUM_PQ][$];
  bit cq_live[NUM_PQ];
  bit cq_dying[NUM_PQ];
  int cq_size[NUM_PQ];
  int cq_head[NUM_PQ];
  int cq_tail[NUM_PQ];
  int credits[NUM_PQ];
  vqm_raise_t credit_raises[NUM_PQ][$];
  bit pq_open[NUM_PQ];
  longint queue_changed[NUM_PQ];
  bit ctrl_closed[NUM_PQ];
  longint q_clear_at;
  int grant_counts[NUM_PQ][$];
  int tag_sq[int];
  longint last_burst[NUM_FN];

  // controller view
  ctrl_state_e ctrl;
  longint ctrl_changed;
  bit gfence_last;
  longint gfence_rose;

  // commands
  vqm_fw_cmd fifo[$];
  vqm_fw_cmd expected_fw[$];
  vqm_fw_cmd done_list[$];
  vqm_fw_cmd last_read;
  vqm_hcmd tickets[int];

  // streams
  vqm_cpl_t cpl_stage[$];
  vqm_cpl_t cpl_queue[$];
  int cqh_queue[$];
  int cqh_pq_queue[$];
  int cqh_credit_queue[$];
  bit cqh_offered;
  bit [39:0] hreg_queue[$];
  bit fetch_offered;
  bit hcmd_offered;
  longint hcmd_offer_at;
  bit cqp_offered;

  // registers
  vqm_dberr_t dberr[$];
  bit dberr_unsure;
  int dberr_extra;
  int maybe_tail[int];
  int maybe_head_pq[$];
  int maybe_head[$];
  vqm_dberr_t db_pending[$];
  longint db_due[$];
  longint dberr_changed;
  int cnt_lo[NUM_COUNT];
  int cnt_hi[NUM_COUNT];
  bit [3:0] int_enable;
  bit fatal_int;
  longint fatal_int_changed;
  bit [31:0] shn_timeout;
  bit [31:0] cmd_a;
  bit [31:0] cmd_b;
  bit [31:0] cmd_c;

  // statistics
  int grants;
  int granted_entries[NUM_FN];
  int posted[NUM_FN];
  int drops;
  int doorbells;
  int db_errors;

  function new(virtual sqs_vqm_if vif, virtual sqs_eru_if eif);
    this.vif = vif;
    this.eif = eif;
    reset_block();
  endfunction

  function void error(string text);
    sqs_tb_log::error({"vqm model: ", text});
  endfunction

  function void reset_block();
    for (int f = 0; f < NUM_FN; f++) begin
      online[f] = (f == 0);
      base[f] = 0;
      count[f] = (f == 0) ? NUM_PQ : 0;
      min_slots[f] = 0;
      cap[f] = sqs_pkg::NUM_TAGS;
      weight[f] = 1;
      cc[f] = 0;
      aqa[f] = 0;
      asq[f] = 0;
      acq[f] = 0;
      state[f] = FN_DISABLED;
      end_state[f] = FN_DISABLED;
      levels_of[f] = FN_DISABLED;
      end_rank[f] = 0;
      fatal_cause[f] = 0;
      cfs_forced[f] = 0;
      enable_step[f] = 0;
      enable_out[f] = 0;
      fw_out[f] = 0;
      inflight[f] = 0;
      mismatch[f] = 0;
      uncertain_until[f] = cycle + 4;
      state_changed[f] = cycle;
      inflight_changed[f] = cycle;
      slot_raises[f].delete();
    end
    for (int q = 0; q < NUM_PQ; q++) begin
      remove_sq(q);
      remove_cq(q);
      pq_open[q] = 0;
      grant_counts[q].delete();
    end
    tag_sq.delete();
    ctrl = CST_DISABLED;
    ctrl_changed = cycle;
    q_clear_at = -100000;
    gfence_last = 0;
    fifo.delete();
    expected_fw.delete();
    done_list.delete();
    tickets.delete();
    last_read = null;
    cpl_stage.delete();
    cpl_queue.delete();
    cqh_queue.delete();
    cqh_pq_queue.delete();
    cqh_credit_queue.delete();
    cqh_offered = 0;
    hreg_queue.delete();
    fetch_offered = 0;
    hcmd_offered = 0;
    cqp_offered = 0;
    dberr.delete();
    dberr_unsure = 0;
    dberr_extra = 0;
    maybe_tail.delete();
    maybe_head_pq.delete();
    maybe_head.delete();
    db_pending.delete();
    db_due.delete();
    foreach (cnt_lo[k]) begin
      cnt_lo[k] = 0;
      cnt_hi[k] = 0;
    end
    int_enable = 0;
    fatal_int = 0;
    fatal_int_changed = cycle;
    shn_timeout = 32'h10000;
    cmd_a = 0;
    cmd_b = 0;
    cmd_c = 0;
    table_changed = cycle;
  endfunction

  function void remove_sq(int q);
    if (sq_live[q]) begin
      queue_changed[q] = cycle;
    end
    sq_live[q] = 0;
    sq_dying[q] = 0;
    sq_fault[q] = 0;
    sq_size[q] = 0;
    sq_tail[q] = 0;
    tail_seen[q] = 0;
    tail_steps[q].delete();
    fetch_head[q] = 0;
    consumed[q] = 0;
    consumed_old[q] = 0;
    consumed_steps[q].delete();
  endfunction

  function void remove_cq(int q);
    if (cq_live[q]) begin
      queue_changed[q] = cycle;
    end
    cq_live[q] = 0;
    cq_dying[q] = 0;
    cq_size[q] = 0;
    cq_head[q] = 0;
    cq_tail[q] = 0;
    credits[q] = 0;
    credit_raises[q].delete();
    foreach (cqh_pq_queue[i]) begin
      if (cqh_pq_queue[i] == q) begin
        cqh_credit_queue[i] = 0;
      end
    end
  endfunction

  function void create_sq(int q, int size, int cq);
    remove_sq(q);
    maybe_tail.delete(q);
    ctrl_closed[q] = 0;
    queue_changed[q] = cycle;
    sq_live[q] = 1;
    sq_size[q] = size;
    sq_cq[q] = cq;
    pq_open[q] = 1;
  endfunction

  function void create_cq(int q, int size);
    remove_cq(q);
    ctrl_closed[q] = 0;
    queue_changed[q] = cycle;
    cq_live[q] = 1;
    cq_size[q] = size;
    credits[q] = size;
    pq_open[q] = 1;
    if (cqp != null) begin
      cqp.created(q, size);
    end
  endfunction

  // ownership and limits
  function int owner(int pq);
    for (int f = 0; f < NUM_FN; f++) begin
      if (count[f] > 0 && pq >= base[f] && pq < base[f] + count[f]) begin
        return f;
      end
    end
    return -1;
  endfunction

  // Returned slots reach the grants of cycle E + 4 in the own terms and E + 5 in the
  // shared term, so the grants of this cycle are sized as if the later ones were still out.
  function int hidden_slots(int f, int lag);
    int sum = 0;
    while (slot_raises[f].size() > 0 && slot_raises[f][0].at + 5 <= cycle) begin
      void'(slot_raises[f].pop_front());
    end
    for (int i = 0; i < slot_raises[f].size(); i++) begin
      if (slot_raises[f][i].at + lag > cycle) begin
        sum += slot_raises[f][i].amount;
      end
    end
    return sum;
  endfunction

  function int free_slots(int f);
    int pool = sqs_pkg::NUM_TAGS;
    int use_count = 0;
    int own = inflight[f] + hidden_slots(f, 4);
    int room;
    int slots;
    for (int g = 0; g < NUM_FN; g++) begin
      int seen = inflight[g] + hidden_slots(g, 5);
      pool -= min_slots[g];
      if (seen > min_slots[g]) begin
        use_count += seen - min_slots[g];
      end
    end
    room = min_slots[f] - own;
    if (room < 0) begin
      room = 0;
    end
    slots = cap[f] - own;
    if (room + pool - use_count < slots) begin
      slots = room + pool - use_count;
    end
    return (slots < 0) ? 0 : slots;
  endfunction

  // CQ head credits are out of sight until their head is first offered on o_cqh
  function int hidden_credits(int cq);
    int sum = 0;
    while (credit_raises[cq].size() > 0 && credit_raises[cq][0].at + 4 <= cycle) begin
      void'(credit_raises[cq].pop_front());
    end
    for (int i = 0; i < credit_raises[cq].size(); i++) begin
      sum += credit_raises[cq][i].amount;
    end
    foreach (cqh_pq_queue[i]) begin
      if (cqh_pq_queue[i] == cq) begin
        sum += cqh_credit_queue[i];
      end
    end
    return sum;
  endfunction

  function int tail_for_grant(int pq);
    while (tail_steps[pq].size() > 0 && tail_steps[pq][0].at + 3 <= cycle) begin
      tail_seen[pq] = tail_steps[pq][0].amount;
      void'(tail_steps[pq].pop_front());
    end
    return tail_seen[pq];
  endfunction

  // the SQ head of a completion counts the fetch returns up to three cycles before its offer
  function int head_for_completion(int sq);
    while (consumed_steps[sq].size() > 0 && consumed_steps[sq][0].at + 3 <= cycle) begin
      consumed_old[sq] = consumed_steps[sq][0].amount;
      void'(consumed_steps[sq].pop_front());
    end
    return consumed_old[sq];
  endfunction

  // credits never pass the zero-based size, also for returns after a queue clear
  function void return_credits(int cq, int amount);
    int was = credits[cq];
    credits[cq] += amount;
    if (credits[cq] > cq_size[cq]) begin
      if (cycle - q_clear_at > 5000 && cq_live[cq]) begin
        error($sformatf("CQ %0d: %0d credits, above its size %0d", cq, credits[cq], cq_size[cq]));
      end
      credits[cq] = cq_size[cq];
    end
    if (credits[cq] > was) begin
      credit_raises[cq].push_back('{at: cycle, amount: credits[cq] - was});
    end
  endfunction

  function void count_event(count_e kind, bit maybe = 1'b0);
    if (!maybe) begin
      cnt_lo[kind]++;
    end
    cnt_hi[kind]++;
  endfunction

  function void set_inflight(int f, int delta);
    int was;
    if (f < 0) begin
      return;
    end
    was = inflight[f];
    inflight[f] += delta;
    inflight_changed[f] = cycle;
    // returns of grants made before a queue clear may still arrive after it
    if (inflight[f] < 0) begin
      if (cycle - q_clear_at > 5000) begin
        error($sformatf("function %0d: in-flight count below 0", f));
      end
      inflight[f] = 0;
    end
    if (inflight[f] < was) begin
      slot_raises[f].push_back('{at: cycle, amount: was - inflight[f]});
    end
  endfunction

  function bit uncertain(int f);
    return cycle <= uncertain_until[f];
  endfunction

  function bit recent(longint at, int cycles = 2);
    return cycle - at <= cycles;
  endfunction

  function bit db_ok(int f);
    if (f == 0) begin
      return ctrl inside {CST_READY, CST_SHN_WAIT};
    end
    return state[f] inside {FN_READY, FN_SHN_WAIT};
  endfunction

  function bit grant_ok(int f);
    if (f == 0) begin
      return ctrl == CST_READY;
    end
    return state[f] == FN_READY;
  endfunction

  function bit quiet(int f);
    if (f == 0) begin
      return ctrl == CST_DISABLED;
    end
    if (online[f] || !(state[f] inside {FN_DISABLED, FN_FAILED, FN_FLR_DONE})) begin
      return 0;
    end
    for (int q = base[f]; q < base[f] + count[f]; q++) begin
      if (sq_live[q] || cq_live[q]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // a doorbell is checked two cycles after it is taken, so one near a state change
  // may see either state
  function void set_state(int f, fn_state_e next);
    state[f] = next;
    state_changed[f] = cycle;
    uncertain_until[f] = cycle + 3;
  endfunction

  // function reset triggers, ranked FLR, CC.EN falling, fatal and offline, shutdown
  function void trigger(int f, reset_cause_e cause);
    int rank;
    fn_state_e target;
    case (cause)
      RC_FLR: begin rank = 4; target = FN_FLR_DONE; end
      RC_DISABLE: begin rank = 3; target = FN_DISABLED; end
      RC_FATAL, RC_OFFLINE: begin rank = 2; target = FN_FAILED; end
      default: begin rank = 1; target = FN_SHN_DONE; end
    endcase
    if (cause == RC_FATAL && state[f] inside {FN_ENABLING, FN_READY, FN_SHN_WAIT, FN_RESETTING}) begin
      fatal_cause[f] = 1;
    end
    if (state[f] == FN_RESETTING) begin
      if (rank > end_rank[f]) begin
        end_rank[f] = rank;
        end_state[f] = target;
      end
      return;
    end
    case (state[f])
      FN_READY, FN_SHN_WAIT, FN_ENABLING: ;
      FN_DISABLED: if (cause != RC_FLR) return;
      FN_FAILED, FN_SHN_DONE, FN_FLR_DONE: if (!(cause inside {RC_FLR, RC_DISABLE, RC_OFFLINE})) return;
      default: return;
    endcase
    if (cause == RC_OFFLINE && !cc[f][0]) begin
      return;
    end
    levels_of[f] = state[f];
    end_rank[f] = rank;
    end_state[f] = target;
    reset_start[f] = cycle;
    set_state(f, FN_RESETTING);
    // a fatal event passes the owner lookup of its queue first, so the reset starts up to
    // four cycles after the model sees it
    uncertain_until[f] = cycle + ((cause == RC_FATAL) ? 4 : 3);
  endfunction

  function bit range_busy(int f);
    for (int q = base[f]; q < base[f] + count[f]; q++) begin
      if (vif.i_cq_busy[q]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit range_has_queue(int f, bit sq_only);
    for (int q = base[f]; q < base[f] + count[f]; q++) begin
      if (sq_live[q] || (!sq_only && cq_live[q])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void end_teardown(int f);
    fn_state_e target = end_state[f];
    if (target == FN_FAILED && fatal_cause[f]) begin
      count_event(CNT_FN_FATAL);
      fatal_int = 1;
      fatal_int_changed = cycle;
    end
    fatal_cause[f] = 0;
    if (target == FN_FLR_DONE) begin
      cc[f] = 0;
      aqa[f] = 0;
      asq[f] = 0;
      acq[f] = 0;
    end
    for (int q = base[f]; q < base[f] + count[f]; q++) begin
      pq_open[q] = 0;
    end
    enable_step[f] = 0;
    cfs_forced[f] = 0;
    resets_done[f]++;
    set_state(f, target);
  endfunction

  // the teardown ends once its commands are done and nothing of the function is left
  function void teardowns();
    for (int f = 1; f < NUM_FN; f++) begin
      if (state[f] == FN_SHN_WAIT && ((inflight[f] == 0 && !range_busy(f))
          || cycle - shn_start[f] >= longint'(shn_timeout))) begin
        trigger(f, RC_SHN);
      end
      if (state[f] == FN_RESETTING && cycle > reset_start[f] && fw_out[f] == 0 && enable_out[f] == 0
          && !range_has_queue(f, 0) && inflight[f] == 0 && !range_busy(f)) begin
        end_teardown(f);
      end
      if (state[f] == FN_FLR_DONE && !flr_level[f] && cycle - flr_change[f] > 2) begin
        set_state(f, FN_DISABLED);
      end
    end
  endfunction

  // CSTS levels and FLR acknowledge, allowed to trail the model by a few cycles
  function void levels();
    for (int f = 1; f < NUM_FN; f++) begin
      fn_state_e shown = (state[f] == FN_RESETTING) ? levels_of[f] : state[f];
      bit rdy = shown inside {FN_READY, FN_SHN_WAIT, FN_SHN_DONE};
      bit cfs = (shown == FN_FAILED);
      bit [1:0] shst = (shown == FN_SHN_WAIT) ? 2'b01 : ((shown == FN_SHN_DONE) ? 2'b10 : 2'b00);
      bit ack = (state[f] == FN_FLR_DONE);
      bit seen_cfs = vif.o_vf_csts_cfs[f-1];
      if (cfs_forced[f] && state[f] == FN_RESETTING) begin
        cfs = 1'b1;
      end
      if (vif.o_vf_csts_rdy[f-1] !== rdy || seen_cfs !== cfs || vif.o_vf_csts_shst[f-1] !== shst
          || vif.o_vf_flr_ack[f-1] !== ack) begin
        mismatch[f]++;
        if (mismatch[f] == SETTLE) begin
          error($sformatf("VF %0d: RDY %b CFS %b SHST %b ack %b, expected %b %b %b %b in state %s", f,
                          vif.o_vf_csts_rdy[f-1], seen_cfs, vif.o_vf_csts_shst[f-1], vif.o_vf_flr_ack[f-1],
                          rdy, cfs, shst, ack, state[f].name()));
        end
      end else begin
        if (mismatch[f] > longest_trail) begin
          longest_trail = mismatch[f];
        end
        mismatch[f] = 0;
      end
    end
  endfunction

  // controller state of sqs_eru and its queue clear
  function void controller();
    ctrl_state_e next = vif.i_ctrl_state;
    if (next != ctrl) begin
      if (ctrl == CST_ENABLING && next == CST_READY) begin
        create_cq(0, vif.i_adm_cq_size);
        create_sq(0, vif.i_adm_sq_size, 0);
      end
      if (ctrl inside {CST_READY, CST_SHN_WAIT, CST_SHN_DONE} && !(next inside {CST_READY, CST_SHN_WAIT, CST_SHN_DONE})) begin
        remove_sq(0);
        remove_cq(0);
        if (next inside {CST_RESETTING, CST_FATAL}) begin
          for (int f = 1; f < NUM_FN; f++) begin
            online[f] = 0;
            if (cc[f][0]) begin
              trigger(f, RC_OFFLINE);
              cfs_forced[f] = state[f] == FN_RESETTING;
            end
            uncertain_until[f] = cycle + 4;
          end
        end
      end
      ctrl = next;
      ctrl_changed = cycle;
      uncertain_until[0] = cycle + 3;
    end
  endfunction

  // a hardware command taken in the cycle of the queue clear comes before it
  function void queue_clear();
    if (vif.i_q_clear) begin
      // a doorbell checked in the cycle of the clear still sees its queue
      doorbells_due();
      q_clear_at = cycle;
      for (int q = 0; q < NUM_PQ; q++) begin
        // sqs_eru drains its engines after the queue clear, so their bursts are its own to check
        ctrl_closed[q] = 1;
        remove_sq(q);
        remove_cq(q);
        grant_counts[q].delete();
      end
      for (int f = 0; f < NUM_FN; f++) begin
        inflight[f] = 0;
        inflight_changed[f] = cycle;
        slot_raises[f].delete();
        if (f > 0 && state[f] == FN_RESETTING) begin
          if (fatal_cause[f]) begin
            fatal_cleared[f]++;
          end
          if (end_state[f] != FN_FLR_DONE) begin
            end_state[f] = cc[f][0] ? FN_FAILED : FN_DISABLED;
          end
          fw_out[f] = 0;
          enable_out[f] = 0;
          end_teardown(f);
        end
        if (f > 0 && state[f] == FN_ENABLING) begin
          enable_out[f] = 0;
        end
      end
    end
  endfunction

  // hardware commands and their dones
  function bit fw_match(vqm_fw_cmd cmd, int op, int qid, int cqid);
    int pq = base[cmd.fn] + cmd.vqid;
    if (cmd.op != op || pq != qid) begin
      return 0;
    end
    return op != OP_CREATE_SQ || base[cmd.fn] + cmd.cq_vqid == cqid;
  endfunction

  function void hcmd();
    vqm_hcmd entry = new();
    int found = -1;
    entry.op = vif.o_hcmd_op;
    entry.qid = (entry.op inside {OP_CREATE_CQ, OP_DELETE_CQ}) ? vif.o_hcmd_cqid : vif.o_hcmd_sqid;
    entry.cqid = vif.o_hcmd_cqid;
    entry.fn = owner(entry.qid);
    if (tickets.exists(vif.o_hcmd_ticket)) begin
      error($sformatf("hardware command ticket %0d used while outstanding", vif.o_hcmd_ticket));
    end
    foreach (expected_fw[i]) begin
      if (found < 0 && fw_match(expected_fw[i], entry.op, entry.qid, entry.cqid)) begin
        found = i;
      end
    end
    for (int i = 0; i < found; i++) begin
      if (!expected_fw[i].either) begin
        found = -1;
      end
    end
    if (found >= 0) begin
      entry.firmware = 1;
      entry.fw = expected_fw[found];
      for (int i = 0; i < found; i++) begin
        expected_fw[i].result = RES_REFUSED;
        expected_fw[i].complete = 1;
        expected_fw[i].done_cycle = cycle;
      end
      for (int i = 0; i <= found; i++) begin
        void'(expected_fw.pop_front());
      end
      fw_out[entry.fw.fn]++;
      foreach (tickets[t]) begin
        if (tickets[t].op == entry.op && tickets[t].qid == entry.qid) begin
          entry.ambiguous = 1;
          tickets[t].ambiguous = 1;
        end
      end
    end else begin
      engine_command(entry);
    end
    case (entry.op)
      OP_CREATE_SQ: begin
        create_sq(entry.qid, entry.firmware ? entry.fw.size : aqa[entry.fn][11:0], entry.cqid);
        if (ledger != null) begin
          ledger.sq_cq[entry.qid] = entry.cqid;
        end
      end
      OP_CREATE_CQ: create_cq(entry.qid, entry.firmware ? entry.fw.size : aqa[entry.fn][27:16]);
      OP_DELETE_SQ: begin
        sq_dying[entry.qid] = 1;
        sq_dying_at[entry.qid] = cycle;
      end
      OP_DELETE_CQ: cq_dying[entry.qid] = 1;
      default: error($sformatf("hardware command with op %0d", entry.op));
    endcase
    tickets[vif.o_hcmd_ticket] = entry;
  endfunction

  // a command of the function-reset engine: enable creates or teardown deletes
  function void engine_command(vqm_hcmd entry);
    int f = entry.fn;
    fw_op_e op = fw_op_e'(entry.op);
    string what = $sformatf("%s of PQ %0d (CQ %0d)", op.name(), entry.qid, entry.cqid);
    if (f <= 0) begin
      error({"engine command ", what, " for a PQ that no VF owns"});
      return;
    end
    // a command offered before a queue clear stays offered until it is taken
    if (hcmd_offer_at <= q_clear_at) begin
      return;
    end
    case (entry.op)
      OP_CREATE_CQ: begin
        if (state[f] != FN_ENABLING || entry.qid != base[f] || enable_step[f] != 0) begin
          error($sformatf("engine %s, VF %0d in %s at enable step %0d", what, f, state[f].name(), enable_step[f]));
        end
        enable_step[f] = 1;
        enable_out[f]++;
      end
      OP_CREATE_SQ: begin
        if (state[f] != FN_ENABLING || entry.qid != base[f] || entry.cqid != base[f] || enable_step[f] != 2) begin
          error($sformatf("engine %s, VF %0d in %s at enable step %0d", what, f, state[f].name(), enable_step[f]));
        end
        enable_step[f] = 3;
        enable_out[f]++;
      end
      OP_DELETE_SQ: begin
        if (state[f] != FN_RESETTING && !recent(state_changed[f])) begin
          error($sformatf("engine %s while VF %0d is in %s", what, f, state[f].name()));
        end else if (!sq_live[entry.qid] || sq_dying[entry.qid]) begin
          error($sformatf("engine %s of an SQ that does not exist or is being deleted (queue clear at cycle %0d, controller %s since cycle %0d, offered from cycle %0d)",
                          what, q_clear_at, ctrl.name(), ctrl_changed, hcmd_offer_at));
        end else if (fw_out[f] > 0 || enable_out[f] > 0) begin
          error($sformatf("engine %s with %0d firmware and %0d enable commands of VF %0d outstanding", what,
                          fw_out[f], enable_out[f], f));
        end
      end
      OP_DELETE_CQ: begin
        if (state[f] != FN_RESETTING) begin
          error($sformatf("engine %s while VF %0d is in %s", what, f, state[f].name()));
        end else if (!cq_live[entry.qid] || cq_dying[entry.qid]) begin
          error({"engine ", what, " of a CQ that does not exist or is being deleted"});
        end else if (range_has_queue(f, 1) || inflight[f] > 0) begin
          error($sformatf("engine %s while VF %0d has an SQ or %0d commands in flight", what, f, inflight[f]));
        end
      end
      default: ;
    endcase
  endfunction

  function void hdone();
    int ticket = vif.i_hdone_ticket;
    int result = vif.i_hdone_result;
    vqm_hcmd entry;
    if (!tickets.exists(ticket)) begin
      error($sformatf("done for ticket %0d, which has no command", ticket));
      return;
    end
    entry = tickets[ticket];
    tickets.delete(ticket);
    if (result != RES_FLUSHED) begin
      case (entry.op)
        OP_CREATE_SQ: if (result != RES_OK) remove_sq(entry.qid);
        OP_CREATE_CQ: if (result != RES_OK) remove_cq(entry.qid);
        OP_DELETE_SQ: remove_sq(entry.qid);
        OP_DELETE_CQ: if (result == RES_REFUSED) cq_dying[entry.qid] = 0; else remove_cq(entry.qid);
        default: ;
      endcase
    end
    if (entry.firmware) begin
      entry.fw.result = entry.ambiguous ? -1 : result;
      entry.fw.complete = 1;
      entry.fw.done_cycle = cycle;
      if (fw_out[entry.fw.fn] > 0) begin
        fw_out[entry.fw.fn]--;
      end
      note_deleted(entry, result);
      return;
    end
    note_deleted(entry, result);
    if (entry.fn > 0 && entry.op inside {OP_CREATE_SQ, OP_CREATE_CQ}) begin
      int f = entry.fn;
      if (enable_out[f] > 0) begin
        enable_out[f]--;
      end
      if (result != RES_OK) begin
        if (state[f] == FN_ENABLING) begin
          trigger(f, RC_FATAL);
          fatal_cause[f] = 0;
        end
      end else if (entry.op == OP_CREATE_CQ && enable_step[f] == 1) begin
        enable_step[f] = 2;
      end else if (entry.op == OP_CREATE_SQ && enable_step[f] == 3) begin
        enable_step[f] = 4;
      end
    end
  endfunction

  // the AXI checker blocks a deleted queue's IDs once its delete is done
  function void note_deleted(vqm_hcmd entry, int result);
    if (axi_check == null || result != RES_OK) begin
      return;
    end
    case (entry.op)
      OP_DELETE_SQ: axi_check.note_sq_deleted(entry.qid, cycle);
      OP_DELETE_CQ: axi_check.note_cq_deleted(entry.qid);
      OP_CREATE_CQ: axi_check.note_cq_created(entry.qid);
      default: ;
    endcase
  endfunction

  // firmware commands are taken in order while the done FIFO has room for them
  function void take_commands();
    while (fifo.size() > 0 && done_list.size() < DONE_DEPTH) begin
      vqm_fw_cmd cmd = fifo.pop_front();
      bit valid_op = cmd.op inside {OP_CREATE_SQ, OP_CREATE_CQ, OP_DELETE_SQ, OP_DELETE_CQ};
      bit create = cmd.op inside {OP_CREATE_SQ, OP_CREATE_CQ};
      done_list.push_back(cmd);
      if (!valid_op || cmd.fn > NUM_VF) begin
        fail_command(cmd, RES_INVALID);
      end else if (!((cmd.fn == 0) ? ctrl == CST_READY : state[cmd.fn] == FN_READY)) begin
        fail_command(cmd, RES_REFUSED);
      end else if (cmd.vqid == 0 || cmd.vqid >= count[cmd.fn]
                   || (cmd.op == OP_CREATE_SQ && (cmd.cq_vqid == 0 || cmd.cq_vqid >= count[cmd.fn]))
                   || (create && cmd.size == 0)) begin
        fail_command(cmd, RES_INVALID);
      end else begin
        cmd.either = uncertain(cmd.fn) || recent(state_changed[cmd.fn], 3);
        cmd.taken_at = cycle;
        expected_fw.push_back(cmd);
      end
    end
  endfunction

  function void fail_command(vqm_fw_cmd cmd, int result);
    cmd.result = result;
    cmd.complete = 1;
    cmd.done_cycle = cycle;
    count_event(CNT_CMD_REFUSE);
  endfunction

  // host writes, in order
  function void host_write();
    int f = vif.i_hw_fn;
    int addr = {vif.i_hw_addr[HADDR_W-1:2], 2'b00};
    bit [31:0] data = vif.i_hw_data;
    if (f > NUM_VF) begin
      error($sformatf("host write for function %0d", f));
      return;
    end
    if (addr >= 32'h1000) begin
      vqm_dberr_t write;
      write.fn = f;
      write.index = addr;
      write.value = data;
      db_pending.push_back(write);
      db_due.push_back(cycle + 2);
    end else if (f == 0) begin
      if (addr < 32'h100) begin
        hreg_queue.push_back({addr[7:0], data});
      end
    end else begin
      // VF register writes take effect in order with the doorbells, two cycles after they are taken
      vqm_dberr_t write;
      write.fn = f;
      write.index = addr;
      write.value = data;
      db_pending.push_back(write);
      db_due.push_back(cycle + 2);
    end
  endfunction

  function void vf_register(int f, int addr, bit [31:0] data);
    case (addr)
      32'h14: begin
        bit was_en = cc[f][0];
        cc[f] = data & 32'h0000_c001;
        if (!data[0] && state[f] != FN_DISABLED) begin
          trigger(f, RC_DISABLE);
        end else if (data[0] && !was_en && state[f] == FN_DISABLED) begin
          if (!online[f] || count[f] == 0 || ctrl != CST_READY) begin
            set_state(f, FN_FAILED);
          end else begin
            set_state(f, FN_ENABLING);
            enable_step[f] = 0;
          end
        end else if (data[0] && data[15:14] == 2'b01 && state[f] == FN_READY) begin
          set_state(f, FN_SHN_WAIT);
          shn_start[f] = cycle;
        end else if (data[0] && data[15:14] == 2'b10 && state[f] inside {FN_READY, FN_SHN_WAIT}) begin
          trigger(f, RC_SHN);
        end
      end
      32'h24: aqa[f] = data & 32'h0fff_0fff;
      32'h28: asq[f][31:0] = data;
      32'h2c: asq[f][63:32] = data;
      32'h30: acq[f][31:0] = data;
      32'h34: acq[f][63:32] = data;
      default: ;
    endcase
  endfunction

  function void db_error(bit kind, int f, int index, bit [31:0] value);
    vqm_dberr_t record;
    db_errors++;
    count_event(CNT_DB_ERR);
    if (dberr.size() >= DBERR_DEPTH) begin
      count_event(CNT_DB_LOST);
      return;
    end
    // records the model left out may have filled the FIFO
    if (dberr.size() + dberr_extra >= DBERR_DEPTH) begin
      count_event(CNT_DB_LOST, 1'b1);
    end
    record.kind = kind;
    record.fn = f;
    record.index = index;
    record.value = value;
    dberr.push_back(record);
    dberr_changed = cycle;
  endfunction

  function int ring_dist(int a, int b, int n);
    return ((b - a) % n + n) % n;
  endfunction

  // a doorbell is checked two cycles after it is taken
  function void doorbells_due();
    while (db_due.size() > 0 && db_due[0] <= cycle) begin
      vqm_dberr_t write = db_pending.pop_front();
      void'(db_due.pop_front());
      if (write.index >= 32'h1000) begin
        doorbell(write.fn, write.index, write.value);
      end else begin
        vf_register(write.fn, write.index, write.value);
      end
    end
  endfunction

  function void doorbell(int f, int addr, bit [31:0] data);
    int index = (addr - 32'h1000) / 8;
    bit is_cq = addr[2];
    int pq = base[f] + index;
    int value = data[15:0];
    // The model applies the handshakes of a cycle before its doorbells, which the queue
    // table of that cycle does not show yet, so a queue created or removed in the same
    // cycle may be seen either way. A change one cycle earlier is exact.
    bit near_change = pq < NUM_PQ && queue_changed[pq] == cycle;
    doorbells++;
    if (near_change) begin
      count_event(CNT_DB_ERR, 1'b1);
      dberr_unsure = 1;
      dberr_extra++;
    end
    // a doorbell next to a state change may still be taken; its effect is kept aside
    if (!db_ok(f)) begin
      count_event(CNT_DB_DROP, uncertain(f));
      if (uncertain(f) && index < count[f] && pq < NUM_PQ && value <= (is_cq ? cq_size[pq] : sq_size[pq])) begin
        if (is_cq && cq_live[pq]) begin
          maybe_head_pq.push_back(pq);
          maybe_head.push_back(value);
        end else if (!is_cq && sq_live[pq]) begin
          maybe_tail[pq] = value;
        end
      end
      return;
    end
    if (uncertain(f)) begin
      count_event(CNT_DB_DROP, 1'b1);
    end
    if (index >= count[f] || pq >= NUM_PQ || (is_cq ? !cq_live[pq] : !sq_live[pq])) begin
      if (near_change) begin
        db_errors++;
        return;
      end
      db_error(DBERR_INVALID_REG, f, index, data);
      return;
    end
    if (value > (is_cq ? cq_size[pq] : sq_size[pq])) begin
      db_error(DBERR_INVALID_VALUE, f, index, data);
      return;
    end
    if (is_cq) begin
      int n = cq_size[pq] + 1;
      if (ring_dist(cq_head[pq], value, n) > ring_dist(cq_head[pq], cq_tail[pq], n)) begin
        db_error(DBERR_INVALID_VALUE, f, index, data);
        return;
      end
      credits[pq] += ring_dist(cq_head[pq], value, n);
      cqh_credit_queue.push_back(ring_dist(cq_head[pq], value, n));
      cq_head[pq] = value;
      cqh_queue.push_back(value);
      cqh_pq_queue.push_back(pq);
    end else begin
      sq_tail[pq] = value;
      tail_steps[pq].push_back('{at: cycle, amount: value});
    end
  endfunction

  // a grant is checked against the state before the events of its own cycle
  function void grant();
    int f = vif.o_fetch_fn;
    int pq = vif.o_fetch_pq;
    int first = vif.o_fetch_first;
    int n = vif.o_fetch_count;
    int cq;
    int waiting;
    int to_end;
    grants++;
    checks++;
    if (pq >= NUM_PQ || owner(pq) != f) begin
      error($sformatf("grant names function %0d for PQ %0d, owned by %0d", f, pq, (pq < NUM_PQ) ? owner(pq) : -1));
      return;
    end
    if (!pq_open[pq] || !sq_live[pq] || (sq_dying[pq] && !recent(sq_dying_at[pq])) || sq_fault[pq]) begin
      error($sformatf("grant for SQ %0d, which is %s", pq, !sq_live[pq] ? "not live" : (sq_fault[pq] ? "faulted" : "being deleted")));
      return;
    end
    // the FLR request passes a synchronizer, so the reset starts a few cycles after the model sees it
    if (!grant_ok(f) && !recent(state_changed[f]) && !uncertain(f) && !(f == 0 && recent(ctrl_changed))) begin
      error($sformatf("grant for SQ %0d of function %0d, which may not be granted fetch (%s for %0d cycles)", pq, f,
                      (f == 0) ? ctrl.name() : state[f].name(), cycle - state_changed[f]));
    end
    if (vif.i_gfence && gfence_last && !recent(gfence_rose)) begin
      error($sformatf("grant for SQ %0d under the global fence", pq));
    end
    cq = sq_cq[pq];
    waiting = ring_dist(fetch_head[pq], tail_for_grant(pq), sq_size[pq] + 1);
    if (maybe_tail.exists(pq) && n > waiting) begin
      sq_tail[pq] = maybe_tail[pq];
      tail_seen[pq] = maybe_tail[pq];
      tail_steps[pq].delete();
      waiting = ring_dist(fetch_head[pq], sq_tail[pq], sq_size[pq] + 1);
    end
    to_end = sq_size[pq] + 1 - fetch_head[pq];
    if (first != fetch_head[pq]) begin
      error($sformatf("grant for SQ %0d from entry %0d, the fetch head is %0d", pq, first, fetch_head[pq]));
    end
    if (n < 1 || n > GRANT_MAX || n > waiting || n > to_end) begin
      error($sformatf("grant of %0d entries of SQ %0d from %0d, tail %0d (%0d seen by the grant), size %0d", n, pq,
                      first, sq_tail[pq], tail_seen[pq], sq_size[pq]));
    end
    if (n > free_slots(f)) begin
      error($sformatf("grant of %0d entries to function %0d with %0d free slots (count %0d, min %0d, cap %0d)", n,
                      f, free_slots(f), inflight[f], min_slots[f], cap[f]));
    end
    if (!cq_live[cq] || n > credits[cq] - hidden_credits(cq)) begin
      error($sformatf("grant of %0d entries of SQ %0d with %0d credits on CQ %0d, %0d of them returned too late",
                      n, pq, credits[cq], cq, hidden_credits(cq)));
    end
    fetch_head[pq] = (first + n) % (sq_size[pq] + 1);
    credits[cq] -= n;
    set_inflight(f, n);
    grant_counts[pq].push_back(n);
    granted_entries[f] += n;
  endfunction

  function void fetch_return();
    int pq = vif.i_fret_pq;
    int n = vif.i_fret_count;
    int dropped = vif.i_fret_dropped;
    int f = owner(pq);
    if (grant_counts[pq].size() > 0) begin
      void'(grant_counts[pq].pop_front());
    end
    consumed[pq] = (consumed[pq] + n) % (sq_size[pq] + 1);
    consumed_steps[pq].push_back('{at: cycle, amount: consumed[pq]});
    if (dropped > 0) begin
      count_event(CNT_FETCH_DROP);
      set_inflight(f, -dropped);
      return_credits(sq_cq[pq], dropped);
    end
  endfunction

  function void insert_response();
    int pq = vif.i_ins_rsp_sqid;
    if (vif.i_ins_rsp_ok) begin
      tag_sq[eif.o_ins_rsp_tag] = pq;
      return;
    end
    count_event(CNT_INS_REFUSE);
    set_inflight(owner(pq), -1);
    return_credits(sq_cq[pq], 1);
  endfunction

  // a completion taken from sqs_eru waits in the first stage, then is dropped or moves on
  function void completion_taken();
    vqm_cpl_t cpl;
    int f;
    int sq_owner;
    cpl.cq = vif.i_cqe_cqid;
    cpl.sq = vif.i_cqe_sqid;
    f = owner(cpl.cq);
    sq_owner = owner(cpl.sq);
    cpl.fn = f;
    cpl.cid = vif.i_cqe_cid;
    cpl.status = vif.i_cqe_status;
    cpl.cq_vqid = cpl.cq - ((f >= 0) ? base[f] : 0);
    cpl.sq_vqid = cpl.sq - ((sq_owner >= 0) ? base[sq_owner] : 0);
    cpl_stage.push_back(cpl);
  endfunction

  function bit may_drop(int f);
    return f > 0 && (state[f] == FN_RESETTING || uncertain(f) || recent(state_changed[f], 3));
  endfunction

  function bit may_pass(int f);
    return f <= 0 || state[f] != FN_RESETTING || recent(reset_start[f], 3) || uncertain(f);
  endfunction

  function void completion_dropped();
    vqm_cpl_t cpl;
    if (cpl_stage.size() == 0) begin
      error("o_cqe_drop_valid with no completion taken");
      return;
    end
    cpl = cpl_stage.pop_front();
    if (vif.o_cqe_drop_cqid != cpl.cq || !may_drop(cpl.fn)) begin
      error($sformatf("completion of SQ %0d CQ %0d CID 0x%0h dropped as CQ %0d, function %0d in %s", cpl.sq, cpl.cq,
                      cpl.cid, vif.o_cqe_drop_cqid, cpl.fn, (cpl.fn >= 0) ? state[cpl.fn].name() : "-"));
    end
    drops++;
    count_event(CNT_CPL_DROP);
    set_inflight(cpl.fn, -1);
    return_credits(cpl.cq, 1);
  endfunction

  function void completion_offer();
    int pq = vif.o_cqp_cq_pq;
    int slot = vif.o_cqp_slot;
    int n = cq_size[pq] + 1;
    if (cpl_stage.size() == 0) begin
      error("completion on o_cqp with none taken from sqs_eru");
    end else begin
      vqm_cpl_t cpl = cpl_stage.pop_front();
      cpl.sq_head = head_for_completion(cpl.sq);
      set_inflight(cpl.fn, -1);
      if (!may_pass(cpl.fn)) begin
        error($sformatf("completion of SQ %0d CQ %0d passed while function %0d resets", cpl.sq, cpl.cq, cpl.fn));
      end
      cpl_queue.push_back(cpl);
    end
    // a completion in the pipeline when a queue clear ends its function's reset still comes out,
    // and the PF's completions after its controller leaves READY are checked by sqs_eru's side
    if ((!pq_open[pq] && ctrl_closed[pq] && recent(q_clear_at, 3))
        || (owner(pq) == 0 && !(ctrl inside {CST_READY, CST_SHN_WAIT, CST_SHN_DONE}))) begin
      return;
    end
    if (!pq_open[pq] || !cq_live[pq]) begin
      error($sformatf("completion offered for CQ %0d, which %s (function %0d in %s since cycle %0d)", pq,
                      pq_open[pq] ? "does not exist" : "belongs to a function after its reset", owner(pq),
                      (owner(pq) >= 0) ? state[owner(pq)].name() : "-", (owner(pq) >= 0) ? state_changed[owner(pq)] : 0));
      return;
    end
    if (slot != cq_tail[pq]) begin
      error($sformatf("completion for CQ %0d at slot %0d, posted tail %0d", pq, slot, cq_tail[pq]));
    end
    if ((slot + 1) % n == cq_head[pq]) begin
      error($sformatf("completion for CQ %0d at slot %0d with head %0d, the CQ is full", pq, slot, cq_head[pq]));
    end
    cq_tail[pq] = (slot + 1) % n;
  endfunction

  function void completion_passed();
    vqm_cpl_t cpl;
    if (cpl_queue.size() == 0) begin
      error("completion on o_cqp with none taken from sqs_eru");
      return;
    end
    cpl = cpl_queue.pop_front();
    checks++;
    if (vif.o_cqp_fn != cpl.fn || vif.o_cqp_cq_pq != cpl.cq || vif.o_cqp_cq_vqid != cpl.cq_vqid
        || vif.o_cqp_sq_vqid != cpl.sq_vqid || vif.o_cqp_cid != cpl.cid || vif.o_cqp_status != cpl.status) begin
      error($sformatf("o_cqp fn %0d CQ %0d/%0d SQ %0d CID 0x%0h status 0x%0h, expected fn %0d CQ %0d/%0d SQ %0d CID 0x%0h status 0x%0h",
                      vif.o_cqp_fn, vif.o_cqp_cq_pq, vif.o_cqp_cq_vqid, vif.o_cqp_sq_vqid, vif.o_cqp_cid,
                      vif.o_cqp_status, cpl.fn, cpl.cq, cpl.cq_vqid, cpl.sq_vqid, cpl.cid, cpl.status));
    end
    if (sq_size[cpl.sq] > 0 && vif.o_cqp_sq_head != cpl.sq_head) begin
      error($sformatf("o_cqp SQ head %0d of SQ %0d, expected %0d (consumed head now %0d)", vif.o_cqp_sq_head, cpl.sq,
                      cpl.sq_head, consumed[cpl.sq]));
    end
    posted[(cpl.fn >= 0) ? cpl.fn : 0]++;
  endfunction

  function void cq_head_offer();
    int pq = vif.o_cqh_pq;
    if (cqh_queue.size() > 0 && pq == cqh_pq_queue[0] && vif.o_cqh_head == cqh_queue[0] && cqh_credit_queue[0] > 0) begin
      credit_raises[pq].push_back('{at: cycle, amount: cqh_credit_queue[0]});
      cqh_credit_queue[0] = 0;
    end
  endfunction

  function void cq_head_out();
    if (cqh_queue.size() == 0 || vif.o_cqh_pq != cqh_pq_queue[0] || vif.o_cqh_head != cqh_queue[0]) begin
      foreach (maybe_head[i]) begin
        if (maybe_head_pq[i] == vif.o_cqh_pq && maybe_head[i] == vif.o_cqh_head) begin
          int pq = maybe_head_pq[i];
          int n = cq_size[pq] + 1;
          credits[pq] += ring_dist(cq_head[pq], maybe_head[i], n);
          cq_head[pq] = maybe_head[i];
          maybe_head.delete(i);
          maybe_head_pq.delete(i);
          return;
        end
      end
    end
    if (cqh_queue.size() == 0) begin
      error($sformatf("o_cqh for CQ %0d with no valid head doorbell", vif.o_cqh_pq));
      return;
    end
    if (vif.o_cqh_pq != cqh_pq_queue[0] || vif.o_cqh_head != cqh_queue[0]) begin
      error($sformatf("o_cqh CQ %0d head %0d, expected CQ %0d head %0d", vif.o_cqh_pq, vif.o_cqh_head,
                      cqh_pq_queue[0], cqh_queue[0]));
    end
    void'(cqh_queue.pop_front());
    void'(cqh_pq_queue.pop_front());
    void'(cqh_credit_queue.pop_front());
  endfunction

  function void admin_context();
    int f = vif.o_actx_fn;
    if (f < 1 || f > NUM_VF || state[f] != FN_ENABLING || enable_step[f] != 4) begin
      error($sformatf("admin context for function %0d in %s", f, (f <= NUM_VF) ? state[f].name() : "-"));
      return;
    end
    if (vif.o_actx_pq != base[f] || vif.o_actx_sq_base != asq[f] || vif.o_actx_cq_base != acq[f]
        || vif.o_actx_sq_size != aqa[f][11:0] || vif.o_actx_cq_size != aqa[f][27:16]) begin
      error($sformatf("admin context of VF %0d: PQ %0d ASQ 0x%0h/%0d ACQ 0x%0h/%0d", f, vif.o_actx_pq,
                      vif.o_actx_sq_base, vif.o_actx_sq_size, vif.o_actx_cq_base, vif.o_actx_cq_size));
    end
    set_state(f, FN_READY);
  endfunction

  function void hreg_out();
    bit [39:0] seen = {vif.o_hreg_addr, vif.o_hreg_data};
    if (hreg_queue.size() == 0) begin
      error($sformatf("PF register write 0x%02h on o_hreg with no host write", vif.o_hreg_addr));
    end else if (hreg_queue[0] != seen) begin
      error($sformatf("o_hreg 0x%02h 0x%08h, expected 0x%02h 0x%08h", seen[39:32], seen[31:0], hreg_queue[0][39:32],
                      hreg_queue[0][31:0]));
      void'(hreg_queue.pop_front());
    end else begin
      void'(hreg_queue.pop_front());
    end
  endfunction

  // a function event makes its VF fatal; the stream's own events act only when not contained
  function void event_in();
    bit plain = vif.i_evs_valid && !vif.i_evs_func;
    if (vif.i_fevt_valid && !plain && !vif.o_fevt_ready) begin
      error($sformatf("function event for PQ %0d not taken with no other event on the stream", vif.i_fevt_qid));
    end
    if (vif.i_fevt_valid && vif.o_fevt_ready) begin
      int f = (vif.i_fevt_qid < NUM_PQ) ? owner(vif.i_fevt_qid) : -1;
      if (f > 0) begin
        trigger(f, RC_FATAL);
      end
    end
    if (plain && vif.i_evs_qid_valid && vif.i_evs_qid < NUM_PQ) begin
      int q = vif.i_evs_qid;
      if (vif.i_evs_sev inside {SEV_COMMAND, SEV_QUEUE}) begin
        for (int f = 1; f < NUM_FN; f++) begin
          if (count[f] > 0 && base[f] == q) begin
            trigger(f, RC_FATAL);
          end
        end
      end
      if (vif.i_evs_sev == SEV_QUEUE) begin
        sq_fault[q] = 1;
      end
    end
  endfunction

  function void flr_levels();
    for (int f = 1; f < NUM_FN; f++) begin
      bit level = vif.i_vf_flr_req[f-1];
      if (level !== flr_level[f]) begin
        flr_level[f] = level;
        flr_change[f] = cycle;
        uncertain_until[f] = cycle + 5;
        if (level) begin
          trigger(f, RC_FLR);
        end
      end
    end
  endfunction

  // isolation of the AXI traffic of functions after their reset
  function void taps();
    for (int e = ENG_RD0; e < ENG_CQP; e++) begin
      int tag = -1;
      if (eif.i_tap_rvalid[e] && eif.i_tap_rready[e] && eif.i_tap_rlast[e]) begin
        tag = eif.i_tap_rid[e];
      end
      if (eif.i_tap_bvalid[e] && eif.i_tap_bready[e]) begin
        tag = eif.i_tap_bid[e];
      end
      if (tag >= 0 && tag_sq.exists(tag) && owner(tag_sq[tag]) >= 0) begin
        last_burst[owner(tag_sq[tag])] = cycle;
      end
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      int id = -1;
      if (eif.i_tap_arvalid[e] && eif.i_tap_arready[e]) begin
        id = eif.i_tap_arid[e];
      end
      if (eif.i_tap_awvalid[e] && eif.i_tap_awready[e]) begin
        id = eif.i_tap_awid[e];
      end
      if (id < 0) begin
        continue;
      end
      if (e == ENG_FETCH || e == ENG_CQP || e == ENG_MSIX) begin
        if (id < NUM_PQ && !pq_open[id] && !ctrl_closed[id]) begin
          error($sformatf("AXI access of engine %0d for PQ %0d, which no live function owns", e, id));
        end
      end else if (tag_sq.exists(id) && !pq_open[tag_sq[id]] && !ctrl_closed[tag_sq[id]]) begin
        error($sformatf("AXI access of engine %0d for tag %0d of SQ %0d after its function's reset", e, id, tag_sq[id]));
      end
    end
  endfunction

  function void contain_mask();
    logic [NUM_PQ-1:0] mask = '0;
    if (recent(table_changed, 4)) begin
      return;
    end
    for (int f = 1; f < NUM_FN; f++) begin
      for (int q = base[f]; q < base[f] + count[f] && q < NUM_PQ; q++) begin
        mask[q] = 1'b1;
      end
    end
    if (vif.o_contain_mask !== mask) begin
      error($sformatf("containment mask 0x%0h, expected 0x%0h", vif.o_contain_mask, mask));
      table_changed = cycle;
    end
  endfunction

  // every cycle: the events of the coming clock edge, then the checks
  function void sample();
    cycle++;
    if (vif.i_rst_n !== 1'b1) begin
      reset_block();
      return;
    end
    if (!vif.rst_n_d1 || !vif.rst_n_d2) begin
      return;
    end
    // a grant is sized before the controller change of its own cycle
    if (vif.o_fetch_valid && !fetch_offered) begin
      grant();
    end
    controller();
    fetch_offered = vif.o_fetch_valid && !vif.i_fetch_ready;
    if (vif.i_gfence && !gfence_last) begin
      gfence_rose = cycle;
    end
    gfence_last = vif.i_gfence;
    if (vif.i_hdone_valid && vif.o_hdone_ready) begin
      hdone();
    end
    if (vif.o_hcmd_valid && !hcmd_offered) begin
      hcmd_offer_at = cycle;
    end
    hcmd_offered = vif.o_hcmd_valid && !vif.i_hcmd_ready;
    if (vif.o_hcmd_valid && vif.i_hcmd_ready) begin
      hcmd();
    end
    queue_clear();
    if (vif.i_fret_valid && vif.o_fret_ready) begin
      fetch_return();
    end
    if (vif.i_ins_rsp_valid) begin
      insert_response();
    end
    if (vif.o_cqe_drop_valid) begin
      completion_dropped();
    end
    if (vif.o_cqp_valid && !cqp_offered) begin
      completion_offer();
    end
    cqp_offered = vif.o_cqp_valid && !vif.i_cqp_ready;
    if (vif.o_cqp_valid && vif.i_cqp_ready) begin
      completion_passed();
    end
    if (vif.i_cqe_valid && vif.o_cqe_ready) begin
      completion_taken();
    end
    if (vif.o_cqh_valid && !cqh_offered) begin
      cq_head_offer();
    end
    cqh_offered = vif.o_cqh_valid && !vif.i_cqh_ready;
    if (vif.o_cqh_valid && vif.i_cqh_ready) begin
      cq_head_out();
    end
    if (vif.o_actx_valid && vif.i_actx_ready) begin
      admin_context();
    end
    if (vif.o_hreg_valid && vif.i_hreg_ready) begin
      hreg_out();
    end
    doorbells_due();
    if (vif.i_hw_valid && vif.o_hw_ready) begin
      host_write();
    end
    if (vif.i_apb_psel && vif.i_apb_penable && vif.o_apb_pready) begin
      apb(vif.i_apb_pwrite, vif.i_apb_paddr, vif.i_apb_pwdata, vif.o_apb_prdata, vif.o_apb_pslverr);
    end
    event_in();
    flr_levels();
    take_commands();
    teardowns();
    levels();
    taps();
    contain_mask();
  endfunction

  `include "vqm_model_regs.svh"

  function int report();
    $display("vqm model: %0d grants, %0d doorbells (%0d invalid), %0d completions dropped, %0d checks", grants,
             doorbells, db_errors, drops, checks);
    $display("vqm model: CSTS levels trailed the model by up to %0d cycles", longest_trail);
    return 0;
  endfunction
endclass
