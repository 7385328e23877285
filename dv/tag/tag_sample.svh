// every port of the table at one clock edge
class tag_sample;
  bit rst_n;

  bit ins_valid;
  bit ins_ready;
  int ins_sqid;
  int ins_cid;
  int ins_epoch;
  bit ins_aer;
  bit rsp_valid;
  bit rsp_ok;
  int rsp_tag;
  int rsp_gen;
  int rsp_sqid;
  int rsp_cid;

  bit [NUM_DE-1:0] desc_valid;
  bit [NUM_DE-1:0] desc_ready;
  int desc_tag[NUM_DE];
  int desc_gen[NUM_DE];
  int desc_sqid[NUM_DE];
  int desc_epoch[NUM_DE];
  logic [DESC_W-1:0] desc_payload[NUM_DE];
  bit [NUM_DE-1:0] edesc_valid;
  bit [NUM_DE-1:0] edesc_ready;
  int edesc_tag[NUM_DE];
  int edesc_gen[NUM_DE];
  logic [DESC_W-1:0] edesc_payload[NUM_DE];

  bit [NUM_DE-1:0] edone_valid;
  bit [NUM_DE-1:0] edone_ready;
  int edone_tag[NUM_DE];
  int edone_gen[NUM_DE];
  bit [NUM_DE-1:0] edone_flushed;
  bit [NUM_DE-1:0] edone_err;
  bit [NUM_DE-1:0] done_valid;
  bit [NUM_DE-1:0] done_ready;
  int done_tag[NUM_DE];
  int done_gen[NUM_DE];
  bit [NUM_DE-1:0] done_flushed;
  bit [NUM_DE-1:0] done_err;

  bit [NUM_DE-1:0] cancel_valid;
  bit [NUM_DE-1:0] cancel_ready;
  int cancel_tag[NUM_DE];
  int cancel_gen[NUM_DE];
  bit rel_valid;
  bit rel_ready;
  int rel_tag;
  int rel_gen;
  int rel_cause;

  bit cpl_valid;
  bit cpl_ready;
  int cpl_tag;
  int cpl_gen;
  int cpl_sqid;
  int cpl_cid;
  int cpl_epoch;
  int cpl_status;
  bit cqe_valid;
  bit cqe_ready;
  int cqe_cqid;
  int cqe_sqid;
  int cqe_cid;
  int cqe_status;
  int cqe_count;

  qstate_e sq_state[NUM_Q];
  int sq_epoch[NUM_Q];
  int sq_cqid[NUM_Q];
  bit [NUM_Q-1:0] sq_fenced;
  bit gfence_acked;
  int cause_status[NUM_CAUSE];

  bit abt_valid;
  bit abt_ready;
  int abt_tag;
  int abt_gen;
  cause_e abt_cause;

  bit [NUM_WALK-1:0] walk_start;
  int walk_sqid[NUM_WALK];
  bit [NUM_WALK-1:0] walk_find;
  int walk_cid[NUM_WALK];
  cause_e walk_cause[NUM_WALK];
  bit [NUM_WALK-1:0] walk_done;
  bit [NUM_WALK-1:0] walk_found;

  bit [NUM_DE-1:0] de_hold;
  bit silent;
  bit clear;
  bit clear_done;

  bit [NUM_Q-1:0] q_live;
  bit [NUM_Q-1:0] q_wdg_live;
  bit q_cpl_valid;
  int q_cpl_sqid;
  bit table_empty;
  bit drop_ins;
  bit drop_valid;
  int drop_kind;
  bit abort_emit;
  bit fence_valid;
  int fence_sqid;
  bit bind_valid;
  int bind_tag;
  int bind_gen;
  int bind_de;

  // any X or Z on a control output
  bit unknown;
  string unknown_name;

  function void flag(bit is_unknown, string name);
    if (is_unknown && !unknown) begin
      unknown = 1'b1;
      unknown_name = name;
    end
  endfunction

  function void sample (virtual tag_if vif);
    unknown = 1'b0;
    rst_n = vif.i_rst_n;

    ins_valid = vif.i_ins_valid;
    ins_ready = vif.o_ins_ready;
    ins_sqid = int'(vif.i_ins_sqid);
    ins_cid = int'(vif.i_ins_cid);
    ins_epoch = int'(vif.i_ins_epoch);
    ins_aer = vif.i_ins_aer;
    rsp_valid = vif.o_ins_rsp_valid;
    rsp_ok = vif.o_ins_rsp_ok;
    rsp_tag = int'(vif.o_ins_rsp_tag);
    rsp_gen = int'(vif.o_ins_rsp_gen);
    rsp_sqid = int'(vif.o_ins_rsp_sqid);
    rsp_cid = int'(vif.o_ins_rsp_cid);
    flag($isunknown(vif.o_ins_ready), "o_ins_ready");
    flag($isunknown(vif.o_ins_rsp_valid), "o_ins_rsp_valid");
    flag(vif.o_ins_rsp_valid === 1'b1 && $isunknown(
         {vif.o_ins_rsp_ok, vif.o_ins_rsp_tag, vif.o_ins_rsp_gen}), "o_ins_rsp fields");

    for (int d = 0; d < NUM_DE; d++) begin
      desc_valid[d] = vif.i_desc_valid[d];
      desc_ready[d] = vif.o_desc_ready[d];
      desc_tag[d] = int'(vif.i_desc_tag[d]);
      desc_gen[d] = int'(vif.i_desc_gen[d]);
      desc_sqid[d] = int'(vif.i_desc_sqid[d]);
      desc_epoch[d] = int'(vif.i_desc_epoch[d]);
      desc_payload[d] = vif.i_desc_payload[d];
      edesc_valid[d] = vif.o_edesc_valid[d];
      edesc_ready[d] = vif.i_edesc_ready[d];
      edesc_tag[d] = int'(vif.o_edesc_tag[d]);
      edesc_gen[d] = int'(vif.o_edesc_gen[d]);
      edesc_payload[d] = vif.o_edesc_payload[d];
      edone_valid[d] = vif.i_edone_valid[d];
      edone_ready[d] = vif.o_edone_ready[d];
      edone_tag[d] = int'(vif.i_edone_tag[d]);
      edone_gen[d] = int'(vif.i_edone_gen[d]);
      edone_flushed[d] = vif.i_edone_flushed[d];
      edone_err[d] = vif.i_edone_err[d];
      done_valid[d] = vif.o_done_valid[d];
      done_ready[d] = vif.i_done_ready[d];
      done_tag[d] = int'(vif.o_done_tag[d]);
      done_gen[d] = int'(vif.o_done_gen[d]);
      done_flushed[d] = vif.o_done_flushed[d];
      done_err[d] = vif.o_done_err[d];
      cancel_valid[d] = vif.o_cancel_valid[d];
      cancel_ready[d] = vif.i_cancel_ready[d];
      cancel_tag[d] = int'(vif.o_cancel_tag[d]);
      cancel_gen[d] = int'(vif.o_cancel_gen[d]);
      flag($isunknown(
           {vif.o_desc_ready[d], vif.o_edesc_valid[d], vif.o_edone_ready[d], vif.o_done_valid[d]}),
           $sformatf("handshakes of engine %0d", d));
      flag($isunknown(vif.o_cancel_valid[d]), $sformatf("o_cancel_valid[%0d]", d));
      flag(vif.o_edesc_valid[d] === 1'b1 && $isunknown(
           {vif.o_edesc_tag[d], vif.o_edesc_gen[d], vif.o_edesc_payload[d]}), $sformatf(
           "o_edesc fields of engine %0d", d));
      flag(vif.o_done_valid[d] === 1'b1 && $isunknown(
           {vif.o_done_tag[d], vif.o_done_gen[d], vif.o_done_flushed[d], vif.o_done_err[d]}),
           $sformatf("o_done fields of engine %0d", d));
      flag(vif.o_cancel_valid[d] === 1'b1 && $isunknown({vif.o_cancel_tag[d], vif.o_cancel_gen[d]}),
           $sformatf("o_cancel fields of engine %0d", d));
    end

    rel_valid = vif.o_rel_valid;
    rel_ready = vif.i_rel_ready;
    rel_tag   = int'(vif.o_rel_tag);
    rel_gen   = int'(vif.o_rel_gen);
    rel_cause = int'(vif.o_rel_cause);
    flag($isunknown(vif.o_rel_valid), "o_rel_valid");
    flag(vif.o_rel_valid === 1'b1 && $isunknown({vif.o_rel_tag, vif.o_rel_gen, vif.o_rel_cause}),
         "o_rel fields");

    cpl_valid = vif.i_cpl_valid;
    cpl_ready = vif.o_cpl_ready;
    cpl_tag = int'(vif.i_cpl_tag);
    cpl_gen = int'(vif.i_cpl_gen);
    cpl_sqid = int'(vif.i_cpl_sqid);
    cpl_cid = int'(vif.i_cpl_cid);
    cpl_epoch = int'(vif.i_cpl_epoch);
    cpl_status = int'(vif.i_cpl_status);
    cqe_valid = vif.o_cqe_valid;
    cqe_ready = vif.i_cqe_ready;
    cqe_cqid = int'(vif.o_cqe_cqid);
    cqe_sqid = int'(vif.o_cqe_sqid);
    cqe_cid = int'(vif.o_cqe_cid);
    cqe_status = int'(vif.o_cqe_status);
    cqe_count = int'(vif.o_cqe_count);
    flag($isunknown({vif.o_cpl_ready, vif.o_cqe_valid, vif.o_cqe_count}),
         "o_cpl_ready, o_cqe_valid or o_cqe_count");
    flag(vif.o_cqe_valid === 1'b1 && $isunknown(
         {vif.o_cqe_cqid, vif.o_cqe_sqid, vif.o_cqe_cid, vif.o_cqe_status}), "o_cqe fields");

    for (int s = 0; s < NUM_Q; s++) begin
      sq_state[s] = vif.i_sq_state[s];
      sq_epoch[s] = int'(vif.i_sq_epoch[s]);
      sq_cqid[s]  = int'(vif.i_sq_cqid[s]);
    end
    sq_fenced = vif.i_sq_fenced;
    gfence_acked = vif.i_gfence_acked;
    for (int c = 0; c < NUM_CAUSE; c++) begin
      cause_status[c] = int'(vif.i_cause_status[c]);
    end

    abt_valid = vif.i_abt_valid;
    abt_ready = vif.o_abt_ready;
    abt_tag   = int'(vif.i_abt_tag);
    abt_gen   = int'(vif.i_abt_gen);
    abt_cause = vif.i_abt_cause;
    flag($isunknown(vif.o_abt_ready), "o_abt_ready");

    for (int s = 0; s < NUM_WALK; s++) begin
      walk_start[s] = vif.i_walk_start[s];
      walk_sqid[s]  = int'(vif.i_walk_sqid[s]);
      walk_find[s]  = vif.i_walk_find[s];
      walk_cid[s]   = int'(vif.i_walk_cid[s]);
      walk_cause[s] = vif.i_walk_cause[s];
      walk_done[s]  = vif.o_walk_done[s];
      walk_found[s] = vif.o_walk_found[s];
    end
    flag($isunknown(vif.o_walk_done), "o_walk_done");

    de_hold = vif.i_de_hold;
    silent = vif.i_silent;
    clear = vif.i_clear;
    clear_done = vif.o_clear_done;
    flag($isunknown(vif.o_clear_done), "o_clear_done");

    q_live = vif.o_q_live;
    q_wdg_live = vif.o_q_wdg_live;
    q_cpl_valid = vif.o_q_cpl_valid;
    q_cpl_sqid = int'(vif.o_q_cpl_sqid);
    table_empty = vif.o_table_empty;
    drop_ins = vif.o_drop_ins;
    drop_valid = vif.o_drop_valid;
    drop_kind = int'(vif.o_drop_kind);
    abort_emit = vif.o_abort_emit;
    fence_valid = vif.o_evt_ins_fence_valid;
    fence_sqid = int'(vif.o_evt_ins_fence_sqid);
    bind_valid = vif.o_evt_bind_valid;
    bind_tag = int'(vif.o_evt_bind_tag);
    bind_gen = int'(vif.o_evt_bind_gen);
    bind_de = int'(vif.o_evt_bind_de);
    flag($isunknown({vif.o_q_live, vif.o_q_wdg_live, vif.o_q_cpl_valid, vif.o_table_empty}),
         "table view");
    flag($isunknown(
         {
           vif.o_drop_ins,
           vif.o_drop_valid,
           vif.o_abort_emit,
           vif.o_evt_ins_fence_valid,
           vif.o_evt_bind_valid
         }
         ), "drop and event pulses");
  endfunction

  // the valid and ready outputs that must stay low in reset
  function bit any_handshake_out();
    return ins_ready || rsp_valid || (|desc_ready) || (|edesc_valid) || (|edone_ready) ||
        (|done_valid) || (|cancel_valid) || rel_valid || cpl_ready || cqe_valid || abt_ready ||
        (|walk_done) || q_cpl_valid || drop_ins || drop_valid || abort_emit || fence_valid ||
        bind_valid;
  endfunction
endclass

// every input of the table for the next cycle; each signal is written whole, once a cycle
class tag_inputs;
  logic rst_n;
  logic ins_valid;
  logic [QID_W-1:0] ins_sqid;
  logic [CID_W-1:0] ins_cid;
  logic [EPOCH_W-1:0] ins_epoch;
  logic ins_aer;
  logic [NUM_DE-1:0] desc_valid;
  logic [NUM_DE-1:0][TAG_W-1:0] desc_tag;
  logic [NUM_DE-1:0][GEN_W-1:0] desc_gen;
  logic [NUM_DE-1:0][QID_W-1:0] desc_sqid;
  logic [NUM_DE-1:0][EPOCH_W-1:0] desc_epoch;
  logic [NUM_DE-1:0][DESC_W-1:0] desc_payload;
  logic [NUM_DE-1:0] edesc_ready;
  logic [NUM_DE-1:0] edone_valid;
  logic [NUM_DE-1:0][TAG_W-1:0] edone_tag;
  logic [NUM_DE-1:0][GEN_W-1:0] edone_gen;
  logic [NUM_DE-1:0] edone_flushed;
  logic [NUM_DE-1:0] edone_err;
  logic [NUM_DE-1:0] done_ready;
  logic [NUM_DE-1:0] cancel_ready;
  logic rel_ready;
  logic cpl_valid;
  logic [TAG_W-1:0] cpl_tag;
  logic [GEN_W-1:0] cpl_gen;
  logic [QID_W-1:0] cpl_sqid;
  logic [CID_W-1:0] cpl_cid;
  logic [EPOCH_W-1:0] cpl_epoch;
  logic [STATUS_W-1:0] cpl_status;
  logic cqe_ready;
  qstate_e [NUM_Q-1:0] sq_state;
  logic [NUM_Q-1:0][EPOCH_W-1:0] sq_epoch;
  logic [NUM_Q-1:0][QID_W-1:0] sq_cqid;
  logic [NUM_Q-1:0] sq_fenced;
  logic gfence_acked;
  logic [NUM_CAUSE-1:0][STATUS_W-1:0] cause_status;
  logic abt_valid;
  logic [TAG_W-1:0] abt_tag;
  logic [GEN_W-1:0] abt_gen;
  cause_e abt_cause;
  logic [NUM_WALK-1:0] walk_start;
  logic [NUM_WALK-1:0][QID_W-1:0] walk_sqid;
  logic [NUM_WALK-1:0] walk_find;
  logic [NUM_WALK-1:0][CID_W-1:0] walk_cid;
  cause_e [NUM_WALK-1:0] walk_cause;
  logic [NUM_DE-1:0] de_hold;
  logic silent;
  logic clear;

  function new();
    desc_tag = '0;
    desc_gen = '0;
    desc_sqid = '0;
    desc_epoch = '0;
    desc_payload = '0;
    edone_tag = '0;
    edone_gen = '0;
    edone_flushed = '0;
    edone_err = '0;
    cpl_tag = '0;
    cpl_gen = '0;
    cpl_sqid = '0;
    cpl_cid = '0;
    cpl_epoch = '0;
    cpl_status = '0;
    ins_sqid = '0;
    ins_cid = '0;
    ins_epoch = '0;
    ins_aer = 1'b0;
    abt_tag = '0;
    abt_gen = '0;
    abt_cause = CAUSE_SQ_DELETED;
    walk_sqid = '0;
    walk_find = '0;
    walk_cid = '0;
    for (int s = 0; s < NUM_WALK; s++) begin
      walk_cause[s] = CAUSE_SQ_DELETED;
    end
  endfunction

  task apply(virtual tag_if vif);
    vif.i_rst_n <= rst_n;
    vif.i_ins_valid <= ins_valid;
    vif.i_ins_sqid <= ins_sqid;
    vif.i_ins_cid <= ins_cid;
    vif.i_ins_epoch <= ins_epoch;
    vif.i_ins_aer <= ins_aer;
    vif.i_desc_valid <= desc_valid;
    vif.i_desc_tag <= desc_tag;
    vif.i_desc_gen <= desc_gen;
    vif.i_desc_sqid <= desc_sqid;
    vif.i_desc_epoch <= desc_epoch;
    vif.i_desc_payload <= desc_payload;
    vif.i_edesc_ready <= edesc_ready;
    vif.i_edone_valid <= edone_valid;
    vif.i_edone_tag <= edone_tag;
    vif.i_edone_gen <= edone_gen;
    vif.i_edone_flushed <= edone_flushed;
    vif.i_edone_err <= edone_err;
    vif.i_done_ready <= done_ready;
    vif.i_cancel_ready <= cancel_ready;
    vif.i_rel_ready <= rel_ready;
    vif.i_cpl_valid <= cpl_valid;
    vif.i_cpl_tag <= cpl_tag;
    vif.i_cpl_gen <= cpl_gen;
    vif.i_cpl_sqid <= cpl_sqid;
    vif.i_cpl_cid <= cpl_cid;
    vif.i_cpl_epoch <= cpl_epoch;
    vif.i_cpl_status <= cpl_status;
    vif.i_cqe_ready <= cqe_ready;
    vif.i_sq_state <= sq_state;
    vif.i_sq_epoch <= sq_epoch;
    vif.i_sq_cqid <= sq_cqid;
    vif.i_sq_fenced <= sq_fenced;
    vif.i_gfence_acked <= gfence_acked;
    vif.i_cause_status <= cause_status;
    vif.i_abt_valid <= abt_valid;
    vif.i_abt_tag <= abt_tag;
    vif.i_abt_gen <= abt_gen;
    vif.i_abt_cause <= abt_cause;
    vif.i_walk_start <= walk_start;
    vif.i_walk_sqid <= walk_sqid;
    vif.i_walk_find <= walk_find;
    vif.i_walk_cid <= walk_cid;
    vif.i_walk_cause <= walk_cause;
    vif.i_de_hold <= de_hold;
    vif.i_done_hold <= '0;
    vif.i_silent <= silent;
    vif.i_clear <= clear;
  endtask
endclass
