typedef struct {
  longint cycle;
  int cqid;
  int sqid;
  int cid;
  bit [STATUS_W-1:0] status;
} probe_cqe_t;

typedef struct {
  longint cycle;
  int tag;
  int gen;
  int cause;
} probe_rel_t;

typedef struct {
  longint cycle;
  int de;
  int tag;
  int gen;
  bit flushed;
  bit err;
  int sqid;
  int cid;
  int bursts;
  bit requested;
} probe_done_t;

typedef struct {
  longint cycle;
  int eng;
  int id;
  bit write;
  bit [1:0] resp;
} probe_burst_t;

typedef struct {
  longint cycle;
  bit write;
  bit [11:0] addr;
  bit [31:0] data;
  bit slverr;
} probe_apb_t;

typedef struct {
  longint cycle;
  int op;
  int qid;
  int epoch;
} probe_qctl_t;

typedef struct {
  longint cycle;
  int sqid;
  int cid;
  bit ok;
  int tag;
  int gen;
} probe_ins_t;

// passive view of the ports for the directed tests, sampled on the rising edge
class sqs_probe;
  virtual sqs_eru_if vif;
  longint clock;
  longint since_reset;
  longint reset_clock;
  bit out_of_reset;

  // tags as the insert responses hand them out
  int tag_sq[NUM_TAGS];
  int tag_cid[NUM_TAGS];
  int tag_gen[NUM_TAGS];
  bit tag_live[NUM_TAGS];
  int tag_by_cid[int];
  longint tag_alloc[NUM_TAGS];
  int tag_bursts[NUM_TAGS];
  int tag_open[NUM_TAGS];
  longint tag_addr_at[NUM_TAGS];
  longint cpl_requested[int];
  int freed_open;

  probe_ins_t inserts[$];
  probe_ins_t offered[$];
  probe_cqe_t cqes[$];
  probe_rel_t rels[$];
  probe_done_t edones[$];
  probe_burst_t burst_errors[$];
  probe_apb_t apb[$];
  probe_apb_t done_reads[$];
  probe_qctl_t qctl[$];
  probe_done_t cancels[$];
  longint fw_irq_rise[$];

  int cqe_per_sq[NUM_Q];
  longint last_cqe_sq[NUM_Q];
  int cqe_per_cq[NUM_Q];
  int b_per_cq[NUM_Q];
  longint last_b_cq[NUM_Q];
  longint fack_at[NUM_Q];
  longint fence_at[NUM_Q];
  longint last_end_sq[NUM_Q];

  // taps
  int open_bursts[NUM_ENG];
  bit w_open[NUM_ENG];
  bit r_err[NUM_ENG];
  int r_beats[NUM_ENG];
  int r_id[NUM_ENG];
  int w_beats[NUM_ENG];
  int w_id[NUM_ENG];
  int aw_ids[NUM_ENG][$];
  longint last_handshake[NUM_ENG];
  longint drained_at[NUM_ENG];
  longint qsc_rise[NUM_ENG];
  longint erst_rise[NUM_ENG];
  longint erst_fall[NUM_ENG];
  int erst_open[NUM_ENG];
  int desc_taken[NUM_DE];
  longint desc_cycles[NUM_DE][$];
  longint erst_done_rise[NUM_ENG];

  // controller
  longint rdy_rise;
  longint rdy_fall;
  longint cfs_rise;
  longint gfence_rise;
  longint gack_rise;
  longint shst_done_at;
  longint cc_off_at;
  bit cc_en;
  bit prev_rdy;
  bit prev_cfs;
  bit prev_gfence;
  bit prev_gack;
  bit prev_irq;
  bit [1:0] prev_shst;
  bit [NUM_ENG-1:0] prev_qsc;
  bit [NUM_ENG-1:0] prev_erst;
  bit [NUM_ENG-1:0] prev_erst_done;

  function new(virtual sqs_eru_if vif);
    this.vif = vif;
    clear();
  endfunction

  function void clear();
    foreach (tag_sq[t]) begin
      tag_sq[t] = -1;
      tag_live[t] = 1'b0;
      tag_bursts[t] = 0;
      tag_open[t] = 0;
    end
    tag_by_cid.delete();
    cpl_requested.delete();
    foreach (cqe_per_sq[q]) begin
      cqe_per_sq[q] = 0;
      last_cqe_sq[q] = -1;
      cqe_per_cq[q] = 0;
      b_per_cq[q] = 0;
      last_b_cq[q] = -1;
      fack_at[q] = -1;
      fence_at[q] = -1;
      last_end_sq[q] = -1;
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      open_bursts[e] = 0;
      w_open[e] = 1'b0;
      r_err[e] = 1'b0;
      r_beats[e] = 0;
      w_beats[e] = 0;
      aw_ids[e].delete();
      last_handshake[e] = -1;
      drained_at[e] = -1;
      qsc_rise[e] = -1;
      erst_rise[e] = -1;
      erst_fall[e] = -1;
      erst_open[e] = 0;
      erst_done_rise[e] = -1;
    end
    rdy_rise = -1;
    rdy_fall = -1;
    cfs_rise = -1;
    gfence_rise = -1;
    gack_rise = -1;
    shst_done_at = -1;
    cc_off_at = -1;
    cc_en = 1'b0;
    prev_rdy = 1'b0;
    prev_cfs = 1'b0;
    prev_gfence = 1'b0;
    prev_gack = 1'b0;
    prev_irq = 1'b0;
    prev_shst = 2'b00;
    prev_qsc = '0;
    prev_erst = '0;
    prev_erst_done = '0;
  endfunction

  static function int key(int tag, int gen);
    return (gen << 16) | tag;
  endfunction

  static function int cid_key(int sqid, int cid);
    return (sqid << 16) | cid;
  endfunction

  function int descs_between(int de, longint from, longint to);
    int count = 0;
    for (int i = 0; i < desc_cycles[de].size(); i++) begin
      if (desc_cycles[de][i] >= from && desc_cycles[de][i] <= to) begin
        count++;
      end
    end
    return count;
  endfunction

  // log timestamp that an event flagged in a given probe cycle should carry
  function longint stamp_of(longint cycle);
    return cycle - reset_clock;
  endfunction

  function int outstanding(int e);
    return open_bursts[e] + (w_open[e] ? 1 : 0);
  endfunction

  function int live_tags(int sqid = -1);
    int count = 0;
    foreach (tag_live[t]) begin
      if (tag_live[t] && (sqid < 0 || tag_sq[t] == sqid)) begin
        count++;
      end
    end
    return count;
  endfunction

  function int open_tags(int sqid);
    int count = 0;
    foreach (tag_live[t]) begin
      if (tag_live[t] && tag_sq[t] == sqid && tag_open[t] > 0) begin
        count++;
      end
    end
    return count;
  endfunction

  // first completion of (sqid, cid) at or after a cycle, -1 in cycle if none
  function probe_cqe_t find_cqe(int sqid, int cid, longint after);
    probe_cqe_t none;
    none.cycle = -1;
    foreach (cqes[i]) begin
      if (cqes[i].sqid == sqid && cqes[i].cid == cid && cqes[i].cycle >= after) begin
        return cqes[i];
      end
    end
    return none;
  endfunction

  function int count_status(bit [STATUS_W-1:0] status, longint after = 0, int sqid = -1);
    int count = 0;
    foreach (cqes[i]) begin
      if (cqes[i].status == status && cqes[i].cycle >= after && (sqid < 0 || cqes[i].sqid == sqid)) begin
        count++;
      end
    end
    return count;
  endfunction

  function int count_cqe(longint from, longint to, int sqid_low, int sqid_high);
    int count = 0;
    foreach (cqes[i]) begin
      if (cqes[i].cycle >= from && cqes[i].cycle < to && cqes[i].sqid >= sqid_low && cqes[i].sqid <= sqid_high) begin
        count++;
      end
    end
    return count;
  endfunction

  function void end_burst(int e, int id, bit write, bit [1:0] resp);
    probe_burst_t burst;
    open_bursts[e]--;
    last_handshake[e] = clock;
    if (e >= ENG_RD0 && e < ENG_CQP && id < NUM_TAGS) begin
      tag_open[id]--;
      if (tag_sq[id] >= 0) begin
        last_end_sq[tag_sq[id]] = clock;
      end
    end
    if (e == ENG_CQP && write && id < NUM_Q) begin
      b_per_cq[id]++;
      last_b_cq[id] = clock;
    end
    if (resp != 2'b00) begin
      burst.cycle = clock;
      burst.eng = e;
      burst.id = id;
      burst.write = write;
      burst.resp = resp;
      burst_errors.push_back(burst);
    end
  endfunction

  function void sample_taps();
    for (int e = 0; e < NUM_ENG; e++) begin
      if (vif.i_tap_arvalid[e] && vif.i_tap_arready[e]) begin
        open_bursts[e]++;
        last_handshake[e] = clock;
        if (e >= ENG_RD0 && e < ENG_CQP && vif.i_tap_arid[e] < NUM_TAGS) begin
          tag_bursts[vif.i_tap_arid[e]]++;
          tag_open[vif.i_tap_arid[e]]++;
          tag_addr_at[vif.i_tap_arid[e]] = clock;
        end
      end
      if (vif.i_tap_awvalid[e] && vif.i_tap_awready[e]) begin
        open_bursts[e]++;
        last_handshake[e] = clock;
        aw_ids[e].push_back(vif.i_tap_awid[e]);
        if (e >= ENG_RD0 && e < ENG_CQP && vif.i_tap_awid[e] < NUM_TAGS) begin
          tag_bursts[vif.i_tap_awid[e]]++;
          tag_open[vif.i_tap_awid[e]]++;
          tag_addr_at[vif.i_tap_awid[e]] = clock;
        end
      end
      if (vif.i_tap_rvalid[e] && vif.i_tap_rready[e]) begin
        last_handshake[e] = clock;
        r_id[e] = vif.i_tap_rid[e];
        r_beats[e]++;
        if (vif.i_tap_rresp[e] != 2'b00) begin
          r_err[e] = 1'b1;
        end
        if (vif.i_tap_rlast[e]) begin
          end_burst(e, vif.i_tap_rid[e], 1'b0, r_err[e] ? 2'b10 | vif.i_tap_rresp[e] : 2'b00);
          r_err[e]   = 1'b0;
          r_beats[e] = 0;
        end
      end
      if (vif.i_tap_wvalid[e] && vif.i_tap_wready[e]) begin
        last_handshake[e] = clock;
        w_open[e] = !vif.i_tap_wlast[e];
        w_beats[e] = vif.i_tap_wlast[e] ? 0 : w_beats[e] + 1;
        w_id[e] = (aw_ids[e].size() > 0) ? aw_ids[e][0] : -1;
        if (vif.i_tap_wlast[e] && aw_ids[e].size() > 0) begin
          void'(aw_ids[e].pop_front());
        end
      end
      if (vif.i_tap_bvalid[e] && vif.i_tap_bready[e]) begin
        end_burst(e, vif.i_tap_bid[e], 1'b1, vif.i_tap_bresp[e]);
      end
      if (outstanding(e) == 0 && drained_at[e] < 0) begin
        drained_at[e] = clock;
      end else if (outstanding(e) > 0) begin
        drained_at[e] = -1;
      end
      if (vif.o_qsc_req[e] && !prev_qsc[e]) begin
        qsc_rise[e] = clock;
      end
      if (vif.o_erst_req[e] && !prev_erst[e]) begin
        erst_rise[e] = clock;
        erst_open[e] = outstanding(e);
      end
      if (!vif.o_erst_req[e] && prev_erst[e]) begin
        erst_fall[e] = clock;
      end
      if (vif.i_erst_done[e] && !prev_erst_done[e]) begin
        erst_done_rise[e] = clock;
      end
    end
    prev_qsc = vif.o_qsc_req;
    prev_erst = vif.o_erst_req;
    prev_erst_done = vif.i_erst_done;
  endfunction

  function void sample_streams();
    probe_ins_t ins;
    if (vif.i_ins_valid && vif.o_ins_ready) begin
      ins.cycle = clock;
      ins.sqid  = vif.i_ins_sqid;
      ins.cid   = vif.i_ins_cid;
      offered.push_back(ins);
    end
    if (vif.o_ins_rsp_valid) begin
      ins.cycle = clock;
      ins.sqid = vif.o_ins_rsp_sqid;
      ins.cid = vif.o_ins_rsp_cid;
      ins.ok = vif.o_ins_rsp_ok;
      ins.tag = vif.o_ins_rsp_tag;
      ins.gen = vif.o_ins_rsp_gen;
      inserts.push_back(ins);
      if (ins.ok) begin
        tag_sq[ins.tag] = ins.sqid;
        tag_cid[ins.tag] = ins.cid;
        tag_gen[ins.tag] = ins.gen;
        tag_live[ins.tag] = 1'b1;
        tag_alloc[ins.tag] = clock;
        tag_bursts[ins.tag] = 0;
        tag_by_cid[cid_key(ins.sqid, ins.cid)] = ins.tag;
      end
    end
    if (vif.o_qctl_valid && vif.i_qctl_ready) begin
      probe_qctl_t entry;
      entry.cycle = clock;
      entry.op = vif.o_qctl_op;
      entry.qid = vif.o_qctl_qid;
      entry.epoch = vif.o_qctl_epoch;
      qctl.push_back(entry);
      if (entry.op == QCTL_FENCE) begin
        fence_at[entry.qid] = clock;
      end
    end
    if (vif.i_fack_valid && vif.o_fack_ready && vif.i_fack_qid < NUM_Q) begin
      fack_at[vif.i_fack_qid] = clock;
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (vif.i_desc_valid[d] && vif.o_desc_ready[d]) begin
        desc_taken[d]++;
        desc_cycles[d].push_back(clock);
      end
      if (vif.i_edone_valid[d] && vif.o_edone_ready[d]) begin
        probe_done_t done;
        done.cycle = clock;
        done.de = d;
        done.tag = vif.i_edone_tag[d];
        done.gen = vif.i_edone_gen[d];
        done.flushed = vif.i_edone_flushed[d];
        done.err = vif.i_edone_err[d];
        done.sqid = tag_sq[done.tag];
        done.cid = tag_cid[done.tag];
        done.bursts = tag_bursts[done.tag];
        done.requested = cpl_requested.exists(key(done.tag, done.gen));
        edones.push_back(done);
      end
      if (vif.o_cancel_valid[d] && vif.i_cancel_ready[d]) begin
        probe_done_t cancel;
        cancel.cycle = clock;
        cancel.de = d;
        cancel.tag = vif.o_cancel_tag[d];
        cancel.gen = vif.o_cancel_gen[d];
        cancel.sqid = tag_sq[cancel.tag];
        cancel.cid = tag_cid[cancel.tag];
        cancels.push_back(cancel);
      end
    end
    if (vif.o_cqe_valid && vif.i_cqe_ready) begin
      probe_cqe_t cqe;
      cqe.cycle = clock;
      cqe.cqid = vif.o_cqe_cqid;
      cqe.sqid = vif.o_cqe_sqid;
      cqe.cid = vif.o_cqe_cid;
      cqe.status = vif.o_cqe_status;
      cqes.push_back(cqe);
      if (cqe.sqid < NUM_Q) begin
        cqe_per_sq[cqe.sqid]++;
        last_cqe_sq[cqe.sqid] = clock;
      end
      if (cqe.cqid < NUM_Q) begin
        cqe_per_cq[cqe.cqid]++;
      end
      // the completion output is buffered, so the tag may already hold a new command.
      if (tag_by_cid.exists(cid_key(cqe.sqid, cqe.cid))) begin
        int tag = tag_by_cid[cid_key(cqe.sqid, cqe.cid)];
        if (tag_live[tag] && tag_sq[tag] == cqe.sqid && tag_cid[tag] == cqe.cid) begin
          if (tag_open[tag] > 0) begin
            freed_open++;
          end
          tag_live[tag] = 1'b0;
        end
        tag_by_cid.delete(cid_key(cqe.sqid, cqe.cid));
      end
    end
    if (vif.i_cpl_valid && vif.o_cpl_ready) begin
      cpl_requested[key(vif.i_cpl_tag, vif.i_cpl_gen)] = clock;
    end
    if (vif.o_rel_valid && vif.i_rel_ready) begin
      probe_rel_t rel;
      rel.cycle = clock;
      rel.tag   = vif.o_rel_tag;
      rel.gen   = vif.o_rel_gen;
      rel.cause = vif.o_rel_cause;
      rels.push_back(rel);
    end
  endfunction

  function void sample_control();
    if (vif.i_apb_psel && vif.i_apb_penable && vif.o_apb_pready) begin
      probe_apb_t access;
      access.cycle  = clock;
      access.write  = vif.i_apb_pwrite;
      access.addr   = vif.i_apb_paddr;
      access.data   = vif.i_apb_pwrite ? vif.i_apb_pwdata : vif.o_apb_prdata;
      access.slverr = vif.o_apb_pslverr;
      apb.push_back(access);
      if (!access.write && access.addr == 12'h020 && access.data[31]) begin
        done_reads.push_back(access);
      end
    end
    if (vif.i_hreg_valid && vif.o_hreg_ready) begin
      if (vif.i_hreg_addr == HREG_CC) begin
        if (cc_en && !vif.i_hreg_data[0]) begin
          cc_off_at = clock;
        end
        cc_en = vif.i_hreg_data[0];
      end else if (vif.i_hreg_addr == HREG_NSSR && vif.i_hreg_data == NSSR_KEY) begin
        cc_off_at = clock;
        cc_en = 1'b0;
      end
    end
    if (vif.o_csts_rdy && !prev_rdy) begin
      rdy_rise = clock;
    end
    if (!vif.o_csts_rdy && prev_rdy) begin
      rdy_fall = clock;
      foreach (tag_live[t]) begin
        tag_live[t] = 1'b0;
      end
      tag_by_cid.delete();
    end
    if (vif.o_csts_cfs && !prev_cfs) begin
      cfs_rise = clock;
    end
    if (vif.o_gfence && !prev_gfence) begin
      gfence_rise = clock;
    end
    if (vif.i_gfence_ack && !prev_gack) begin
      gack_rise = clock;
    end
    if (vif.o_csts_shst == SHST_COMPLETE && prev_shst != SHST_COMPLETE) begin
      shst_done_at = clock;
    end
    if (vif.o_fw_irq && !prev_irq) begin
      fw_irq_rise.push_back(clock);
    end
    prev_rdy = vif.o_csts_rdy;
    prev_cfs = vif.o_csts_cfs;
    prev_gfence = vif.o_gfence;
    prev_gack = vif.i_gfence_ack;
    prev_shst = vif.o_csts_shst;
    prev_irq = vif.o_fw_irq;
  endfunction

  task run();
    forever begin
      @(posedge vif.i_clk);
      clock++;
      if (vif.i_rst_n !== 1'b1) begin
        out_of_reset = 1'b0;
        since_reset  = 0;
        clear();
        continue;
      end
      if (out_of_reset) begin
        since_reset++;
      end else begin
        reset_clock = clock;
      end
      out_of_reset = 1'b1;
      sample_taps();
      sample_streams();
      sample_control();
    end
  endtask
endclass

typedef struct {
  longint stamp;
  int event_class;
  int level;
  int source;
  bit qid_kind;
  int id;
  bit [63:0] raw;
} log_entry_t;

typedef enum int {
  OWNER_TAG,
  OWNER_SQ,
  OWNER_DATA_TAP,
  OWNER_OTHER
} owner_e;

// severity after promotion, as the specification states it
function automatic int promoted_severity(int event_class, int table_level, owner_e owner, int qid);
  int level = (event_class == EV_QSC_TIMEOUT || event_class == EV_LOST_ACTION) ? SEV_FATAL : table_level;
  if (level == SEV_COMMAND) begin
    if (owner == OWNER_TAG) begin
      return SEV_COMMAND;
    end
    if (owner == OWNER_DATA_TAP) begin
      return SEV_LOG;
    end
    level = SEV_QUEUE;
  end
  if (level == SEV_QUEUE) begin
    return (owner == OWNER_SQ && qid != 0) ? SEV_QUEUE : SEV_FATAL;
  end
  return level;
endfunction

function automatic log_entry_t decode_log(bit [63:0] raw);
  log_entry_t entry;
  entry.raw = raw;
  entry.stamp = raw[31:0];
  entry.event_class = raw[35:32];
  entry.level = raw[37:36];
  entry.source = raw[42:38];
  entry.qid_kind = raw[43];
  entry.id = raw[55:44];
  return entry;
endfunction

function automatic string describe_log(log_entry_t entry);
  return $sformatf(
      "class %0d severity %0d source %0d %s %0d at %0d",
      entry.event_class,
      entry.level,
      entry.source,
      entry.qid_kind ? "QID" : "tag",
      entry.id,
      entry.stamp
  );
endfunction

// shared steps of the teardown, target, event and register tests
class sqs_test_directed extends sqs_test;
  sqs_probe probe;

  function new(string name);
    super.new(name);
  endfunction

  task start();
    probe = new(vif);
    fork
      probe.run();
    join_none
  endtask

  // lets the probe see the edge that a wait on the ports just ended on
  task settle();
    env.wait_cycles(2);
  endtask

  function void check(bit condition, string text);
    if (!condition) begin
      sqs_tb_log::error(text);
    end
  endfunction

  // one measured figure, gathered by the test runner into its summary
  function void figure(string name, real value, string unit, int digits = 1);
    string number = $sformatf($sformatf("%%0.%0df", digits), value);
    $display("FIGURE %s %s %s", name, number, unit);
  endfunction

  function bit [STATUS_W-1:0] status_of(cause_e cause);
    return env.ledger.cause_status[cause];
  endfunction

  function longint now();
    return probe.clock;
  endfunction

  // one fetch on a chosen SQ, if the fetch engine has it enabled
  function bit fetch_one(int sqid);
    return env.fetch.start_fetch_on(sqid);
  endfunction

  function int parked_of(int sqid);
    int count = 0;
    foreach (env.cp.parked[i]) begin
      if (env.cp.parked[i].sqid == sqid) begin
        count++;
      end
    end
    return count;
  endfunction

  // the command parked at a given place among those of the SQ, oldest first
  function sqs_cmd held_command(int sqid, int index);
    int seen = 0;
    foreach (env.cp.parked[i]) begin
      if (env.cp.parked[i].sqid == sqid) begin
        if (seen == index) begin
          return env.cp.parked[i];
        end
        seen++;
      end
    end
    return null;
  endfunction

  function void parked_cpls_of(int sqid, output sqs_cmd list[$]);
    list.delete();
    foreach (env.cp.parked_cpl[i]) begin
      if (env.cp.parked_cpl[i].sqid == sqid) begin
        list.push_back(env.cp.parked_cpl[i]);
      end
    end
  endfunction

  // firmware commands

  task issue(fw_op_e op, int sqid, int cqid, int engine, int cid, output int ticket);
    env.fw.start(op, sqid, cqid, engine, cid, ticket);
  endtask

  task await(int ticket, int limit, output fw_done_t entry);
    int cycles = 0;
    while (!env.fw.done_by_ticket.exists(
        ticket
    ) && cycles < limit) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    if (!env.fw.done_by_ticket.exists(ticket)) begin
      sqs_tb_log::error(
          $sformatf("firmware command with ticket %0d not done after %0d cycles", ticket, limit));
      entry.ticket = ticket;
      entry.result = -1;
      entry.cycle  = -1;
      return;
    end
    entry = env.fw.done_by_ticket[ticket];
    env.fw.pending--;
  endtask

  task expect_done(int ticket, fw_result_e expected, int limit, string what);
    fw_done_t entry;
    await(ticket, limit, entry);
    if (entry.result >= 0 && entry.result != expected) begin
      sqs_tb_log::error(
          $sformatf("%s ended with result %0d, expected %s", what, entry.result, expected.name()));
    end
  endtask

  task run_op(fw_op_e op, int sqid, int cqid, int engine, int cid, fw_result_e expected,
              int limit = 20000);
    int ticket;
    issue(op, sqid, cqid, engine, cid, ticket);
    expect_done(ticket, expected, limit, $sformatf(
                "%s SQ %0d CQ %0d engine %0d CID 0x%0h", op.name(), sqid, cqid, engine, cid));
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] value);
    env.fw.read_ok(addr, value);
  endtask

  task write_reg(bit [11:0] addr, bit [31:0] value);
    env.fw.write_ok(addr, value);
  endtask

  task dump_log(string why);
    log_entry_t entries[$];
    int written;
    read_log(entries, written);
    $display("log after %s: %0d entries written", why, written);
    foreach (entries[i]) begin
      $display("  %s", describe_log(entries[i]));
    end
  endtask

  task read_log(output log_entry_t entries[$], output int written);
    bit [63:0] raw[$];
    int valid;
    env.fw.read_log(raw, written);
    entries.delete();
    valid = (written >= LOG_DEPTH) ? LOG_DEPTH : written;
    for (int i = 0; i < valid; i++) begin
      entries.push_back(decode_log(raw[(written-valid+i)%LOG_DEPTH]));
    end
  endtask

  // log entries written after a known write pointer, oldest first
  task read_new_log(int since, output log_entry_t entries[$]);
    bit [63:0] raw[$];
    int written;
    int fresh;
    env.fw.read_log(raw, written);
    fresh = (written - since + 128) % 128;
    if (fresh > LOG_DEPTH) begin
      sqs_tb_log::error($sformatf(
                        "%0d log entries since the last look, more than the log holds", fresh));
      fresh = LOG_DEPTH;
    end
    entries.delete();
    for (int i = 0; i < fresh; i++) begin
      entries.push_back(decode_log(raw[(since+i)%LOG_DEPTH]));
    end
  endtask

  task log_pointer(output int written);
    bit [31:0] value;
    read_reg(sqs_fw::REG_LOG_WPTR, value);
    written = value[6:0];
  endtask

  task wait_for(ref bit flag, input int limit, input string what);
    int cycles = 0;
    while (!flag && cycles < limit) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    if (!flag) begin
      sqs_tb_log::error($sformatf("%s not seen within %0d cycles", what, limit));
    end
  endtask

  // the commands of one SQ that the ledger holds, oldest insert first
  function void commands_of(int sqid, output sqs_cmd list[$]);
    int cid;
    list.delete();
    if (env.ledger.inflight[sqid].first(cid)) begin
      do begin list.push_back(env.ledger.inflight[sqid][cid]);
          end while (env.ledger.inflight[sqid].next(cid));
    end
    list.sort(item) with (item.serial);
  endfunction

  // every command of the list ended once, with one of the given causes or normally
  function void expect_ended(sqs_cmd list[$], bit [STATUS_W-1:0] statuses[$], bit normal_ok,
                             string where);
    int bad = 0;
    foreach (list[i]) begin
      probe_cqe_t cqe;
      bit fits = 1'b0;
      if (!list[i].accepted) begin
        continue;
      end
      cqe = probe.find_cqe(list[i].sqid, list[i].cid, list[i].insert_cycle);
      if (cqe.cycle < 0) begin
        bad++;
        if (bad <= 3) begin
          sqs_tb_log::error($sformatf(
                            "%s: SQ %0d CID 0x%0h (tag %0d) has no completion",
                            where,
                            list[i].sqid,
                            list[i].cid,
                            list[i].tag
                            ));
        end
        continue;
      end
      foreach (statuses[k]) begin
        if (cqe.status == statuses[k]) begin
          fits = 1'b1;
        end
      end
      if (normal_ok && env.ledger.cause_of(cqe.status) < 0) begin
        fits = 1'b1;
      end
      if (!fits) begin
        bad++;
        if (bad <= 3) begin
          sqs_tb_log::error($sformatf(
                            "%s: SQ %0d CID 0x%0h completed with status 0x%04h",
                            where,
                            list[i].sqid,
                            list[i].cid,
                            cqe.status
                            ));
        end
      end
    end
  endfunction

  // abort completions of one cause only for the given SQs
  function void expect_cause_only(cause_e cause, bit allowed[NUM_Q], longint after, string where);
    foreach (probe.cqes[i]) begin
      if (probe.cqes[i].cycle >= after && probe.cqes[i].status == status_of(
              cause
          ) && (probe.cqes[i].sqid >= NUM_Q || !allowed[probe.cqes[i].sqid])) begin
        sqs_tb_log::error($sformatf(
                          "%s: SQ %0d CID 0x%0h completed with the %s status",
                          where,
                          probe.cqes[i].sqid,
                          probe.cqes[i].cid,
                          cause.name()
                          ));
        return;
      end
    end
  endfunction

  task host_reset(string kind);
    controller_reset(kind);
    settle();
  endtask

  // a controller reset after a fatal event or a test step, then queues and traffic again
  task recover(string kind = "cc_en");
    host_reset(kind);
    env.wait_cycles(10);
    enable();
    create_queues();
  endtask

  // waits until the SQ has tags with bursts open on a tap, and fetches for it on the
  // side so that the wait does not depend on how the fetch engine picks its queues.
  task wait_open(int sqid, int wanted, int limit);
    for (int cycles = 0; cycles < limit && probe.open_tags(sqid) < wanted; cycles++) begin
      env.wait_cycles(1);
      if (cycles % 8 == 0 && live_of(sqid) < cfg.sq_depth) begin
        void'(fetch_one(sqid));
      end
    end
    check(probe.open_tags(sqid) >= wanted, $sformatf(
          "SQ %0d has %0d tags with bursts open, %0d wanted", sqid, probe.open_tags(sqid), wanted));
  endtask

  function void stall_data_engines(int cycles);
    for (int d = 0; d < NUM_DE; d++) begin
      env.hosts[d+1].stall(cycles);
    end
  endfunction

  // completion writes go on a link of their own that is never ticked and never runs
  // dry, so the CQ post engine takes one completion per cycle as the target
  // conditions state. A 16-byte entry is 3% of the data of a 512-byte command.
  function void free_cq_post();
    sqs_link own = new(1, 1);
    own.tokens = 32'hffff_ffff;
    env.hosts[ENG_CQP].link_wr = own;
    cfg.cqp_bursts = 32;
  endfunction

  // with the SQ's completion requests held, waits until it has gone that long without
  // a completion (commands already past their request may still complete meanwhile)
  task wait_quiet(int sqid, int cycles, int limit);
    int waited = 0;
    while (now() - probe.last_cqe_sq[sqid] < cycles && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    check(now() - probe.last_cqe_sq[sqid] >= cycles, $sformatf(
          "SQ %0d still completing after %0d cycles", sqid, limit));
  endtask

  function int live_of(int sqid);
    return env.ledger.count_sq(sqid);
  endfunction

  function int data_engine(bit write, int index);
    return (write ? NUM_DMA : 0) + ((index < NUM_DMA) ? index : NUM_DMA - 1);
  endfunction
endclass
