// one queue command of the hardware port, from its offer to its done entry
class sqs_hcmd;
  fw_op_e op;
  int ticket;
  int sqid;
  int cqid;
  longint not_before;
  longint offered;
  longint taken;
  longint done_at;
  bit done;
  int result;
  int op_seen;
  int qid;

  function new(fw_op_e op, int ticket, int sqid, int cqid);
    this.op = op;
    this.ticket = ticket;
    this.sqid = sqid;
    this.cqid = cqid;
    offered = -1;
    taken = -1;
    done_at = -1;
    result = -1;
  endfunction

  function string name();
    return $sformatf("hardware %s ticket %0d SQ %0d CQ %0d", op.name(), ticket, sqid, cqid);
  endfunction
endclass

typedef struct {
  longint cycle;
  int qid;
} fevt_seen_t;

typedef struct {
  longint cycle;
  int event_class;
  int level;
  bit func;
  int source;
  bit qid_valid;
  int qid;
  bit tag_valid;
  int tag;
} evs_seen_t;

// the SR-IOV queue manager's side of the ports: hardware commands with their done
// entries, function events and the event stream
class sqs_vqm;
  virtual sqs_eru_if vif;
  sqs_axi_check axi_check;
  sqs_ledger ledger;
  sqs_rng rng;
  longint now;

  sqs_hcmd waiting[$];
  sqs_hcmd current;
  sqs_hcmd open[$];
  sqs_hcmd ended[$];
  int next_ticket;
  int lost;

  int unsigned hdone_ready_pct;
  bit hdone_hold;
  bit hdone_ready;
  int unsigned fevt_ready_pct;
  bit fevt_hold;
  bit fevt_ready;

  fevt_seen_t fevts[$];
  evs_seen_t evs[$];
  longint q_clears[$];
  int fevt_dropped;
  longint rst_high_at;
  bit rst_high;
  bit fevt_was_valid;
  int fevt_was_qid;

  function new(virtual sqs_eru_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed, 3200);
    hdone_ready_pct = 100;
    fevt_ready_pct = 100;
    hdone_ready = 1;
    fevt_ready = 1;
  endfunction

  // i_rst_n ends every command in the block without a done entry; an offer on the
  // port stays up
  function void reset();
    lost += open.size();
    open.delete();
    evs.delete();
    fevt_was_valid = 0;
  endfunction

  function sqs_hcmd issue(fw_op_e op, int sqid, int cqid, int delay = 0);
    sqs_hcmd cmd = new(op, next_ticket, sqid, cqid);
    next_ticket = (next_ticket + 1) % (1 << HTICKET_W);
    cmd.not_before = now + delay;
    waiting.push_back(cmd);
    return cmd;
  endfunction

  function int held();
    return open.size();
  endfunction

  function void sample(longint cycle);
    now = cycle;

    // A random start state leaves the outputs arbitrary up to and including the first edge
    // that samples i_rst_n low, so nothing is taken from them before that edge has passed.
    if (!vif.reset_seen) begin
      return;
    end

    if (current != null && vif.i_hcmd_valid && vif.o_hcmd_ready) begin
      current.taken = now;
      open.push_back(current);
      current = null;
    end
    if (hdone_ready && vif.o_hdone_valid) begin
      take_done();
    end
    if (vif.i_rst_n !== 1'b1) begin
      rst_high = 0;
      return;
    end
    if (!rst_high) begin
      rst_high = 1;
      rst_high_at = now;
    end
    if (fevt_was_valid && !vif.o_fevt_valid) begin
      fevt_dropped++;
    end
    fevt_was_valid = vif.o_fevt_valid && !fevt_ready;
    if (fevt_ready && vif.o_fevt_valid) begin
      fevts.push_back('{now, int'(vif.o_fevt_qid)});
    end
    if (vif.o_q_clear) begin
      q_clears.push_back(now);
    end
    if (vif.o_evs_valid) begin
      evs_seen_t entry;
      entry.cycle = now;
      entry.event_class = vif.o_evs_class;
      entry.level = vif.o_evs_sev;
      entry.func = vif.o_evs_func;
      entry.source = vif.o_evs_src;
      entry.qid_valid = vif.o_evs_qid_valid;
      entry.qid = vif.o_evs_qid;
      entry.tag_valid = vif.o_evs_tag_valid;
      entry.tag = vif.o_evs_tag;
      evs.push_back(entry);
    end
  endfunction

  // a done entry goes to the oldest command taken with its ticket
  function void take_done();
    int ticket = vif.o_hdone_ticket;
    foreach (open[i]) begin
      if (open[i].ticket == ticket) begin
        sqs_hcmd cmd = open[i];
        cmd.done = 1;
        cmd.done_at = now;
        cmd.result = vif.o_hdone_result;
        cmd.op_seen = vif.o_hdone_op;
        cmd.qid = vif.o_hdone_qid;
        open.delete(i);
        ended.push_back(cmd);
        if (cmd.result == RES_OK) begin
          case (cmd.op)
            OP_CREATE_CQ: axi_check.note_cq_created(cmd.qid);
            OP_DELETE_CQ: axi_check.note_cq_deleted(cmd.qid);
            OP_DELETE_SQ: axi_check.note_sq_deleted(cmd.qid, now);
            OP_CREATE_SQ: ledger.sq_cq[cmd.sqid] = cmd.cqid;
            default: ;
          endcase
        end
        return;
      end
    end
    sqs_tb_log::error($sformatf("o_hdone ticket %0d with no hardware command open", ticket));
  endfunction

  function void drive();
    if (current == null && waiting.size() > 0 && waiting[0].not_before <= now) begin
      current = waiting.pop_front();
      current.offered = now + 1;
    end
    vif.i_hcmd_valid <= current != null;
    if (current != null) begin
      vif.i_hcmd_op <= current.op;
      vif.i_hcmd_ticket <= HTICKET_W'(current.ticket);
      vif.i_hcmd_sqid <= QID_W'(current.sqid);
      vif.i_hcmd_cqid <= QID_W'(current.cqid);
    end
    hdone_ready = !hdone_hold && rng.percent(hdone_ready_pct);
    fevt_ready = !fevt_hold && rng.percent(fevt_ready_pct);
    vif.i_hdone_ready <= hdone_ready;
    vif.i_fevt_ready <= fevt_ready;
  endfunction
endclass
