module sqs_tag
  import sqs_pkg::*;
  import sqs_tag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // inserts from the fetch engine
    input  logic               i_ins_valid,
    output logic               o_ins_ready,
    input  logic [  QID_W-1:0] i_ins_sqid,
    input  logic [  CID_W-1:0] i_ins_cid,
    input  logic [EPOCH_W-1:0] i_ins_epoch,
    input  logic               i_ins_aer,
    output logic               o_ins_rsp_valid,
    output logic               o_ins_rsp_ok,
    output logic [  TAG_W-1:0] o_ins_rsp_tag,
    output logic [  GEN_W-1:0] o_ins_rsp_gen,
    output logic [  QID_W-1:0] o_ins_rsp_sqid,
    output logic [  CID_W-1:0] o_ins_rsp_cid,

    // descriptors from the command processor
    input  logic [NUM_DE-1:0]              i_desc_valid,
    output logic [NUM_DE-1:0]              o_desc_ready,
    input  logic [NUM_DE-1:0][  TAG_W-1:0] i_desc_tag,
    input  logic [NUM_DE-1:0][  GEN_W-1:0] i_desc_gen,
    input  logic [NUM_DE-1:0][  QID_W-1:0] i_desc_sqid,
    input  logic [NUM_DE-1:0][EPOCH_W-1:0] i_desc_epoch,
    input  logic [NUM_DE-1:0][ DESC_W-1:0] i_desc_payload,

    // descriptors to the data engines
    output logic [NUM_DE-1:0]             o_edesc_valid,
    input  logic [NUM_DE-1:0]             i_edesc_ready,
    output logic [NUM_DE-1:0][ TAG_W-1:0] o_edesc_tag,
    output logic [NUM_DE-1:0][ GEN_W-1:0] o_edesc_gen,
    output logic [NUM_DE-1:0][DESC_W-1:0] o_edesc_payload,

    // done reports from the data engines
    input  logic [NUM_DE-1:0]            i_edone_valid,
    output logic [NUM_DE-1:0]            o_edone_ready,
    input  logic [NUM_DE-1:0][TAG_W-1:0] i_edone_tag,
    input  logic [NUM_DE-1:0][GEN_W-1:0] i_edone_gen,
    input  logic [NUM_DE-1:0]            i_edone_flushed,
    input  logic [NUM_DE-1:0]            i_edone_err,

    // done reports to the command processor
    output logic [NUM_DE-1:0]            o_done_valid,
    input  logic [NUM_DE-1:0]            i_done_ready,
    output logic [NUM_DE-1:0][TAG_W-1:0] o_done_tag,
    output logic [NUM_DE-1:0][GEN_W-1:0] o_done_gen,
    output logic [NUM_DE-1:0]            o_done_flushed,
    output logic [NUM_DE-1:0]            o_done_err,

    // cancels to the data engines
    output logic [NUM_DE-1:0]            o_cancel_valid,
    input  logic [NUM_DE-1:0]            i_cancel_ready,
    output logic [NUM_DE-1:0][TAG_W-1:0] o_cancel_tag,
    output logic [NUM_DE-1:0][GEN_W-1:0] o_cancel_gen,

    // releases to the command processor
    output logic               o_rel_valid,
    input  logic               i_rel_ready,
    output logic   [TAG_W-1:0] o_rel_tag,
    output logic   [GEN_W-1:0] o_rel_gen,
    output cause_e             o_rel_cause,

    // completion requests from the command processor
    input  logic                i_cpl_valid,
    output logic                o_cpl_ready,
    input  logic [   TAG_W-1:0] i_cpl_tag,
    input  logic [   GEN_W-1:0] i_cpl_gen,
    input  logic [   QID_W-1:0] i_cpl_sqid,
    input  logic [   CID_W-1:0] i_cpl_cid,
    input  logic [ EPOCH_W-1:0] i_cpl_epoch,
    input  logic [STATUS_W-1:0] i_cpl_status,

    // completions to the cq post engine
    output logic                o_cqe_valid,
    input  logic                i_cqe_ready,
    output logic [   QID_W-1:0] o_cqe_cqid,
    output logic [   QID_W-1:0] o_cqe_sqid,
    output logic [   CID_W-1:0] o_cqe_cid,
    output logic [STATUS_W-1:0] o_cqe_status,
    output logic [         2:0] o_cqe_count,

    // queue contexts and firmware tables
    input qstate_e [    NUM_Q-1:0]               i_sq_state,
    input logic    [    NUM_Q-1:0][ EPOCH_W-1:0] i_sq_epoch,
    input logic    [    NUM_Q-1:0][   QID_W-1:0] i_sq_cqid,
    input logic    [    NUM_Q-1:0]               i_sq_fenced,
    input logic                                  i_gfence_acked,
    input logic    [NUM_CAUSE-1:0][STATUS_W-1:0] i_cause_status,

    // aborts from event handling
    input  logic               i_abt_valid,
    output logic               o_abt_ready,
    input  logic   [TAG_W-1:0] i_abt_tag,
    input  logic   [GEN_W-1:0] i_abt_gen,
    input  cause_e             i_abt_cause,

    // walks from teardown
    input  logic   [NUM_WALK-1:0]            i_walk_start,
    input  logic   [NUM_WALK-1:0][QID_W-1:0] i_walk_sqid,
    input  logic   [NUM_WALK-1:0]            i_walk_find,
    input  logic   [NUM_WALK-1:0][CID_W-1:0] i_walk_cid,
    input  cause_e [NUM_WALK-1:0]            i_walk_cause,
    output logic   [NUM_WALK-1:0]            o_walk_done,
    output logic   [NUM_WALK-1:0]            o_walk_found,

    // controller
    input  logic [NUM_DE-1:0] i_de_hold,
    input  logic [NUM_DE-1:0] i_done_hold,
    input  logic              i_silent,
    input  logic              i_clear,
    output logic              o_clear_done,

    // table view
    output logic [NUM_Q-1:0] o_q_live,
    output logic [NUM_Q-1:0] o_q_wdg_live,
    output logic             o_q_cpl_valid,
    output logic [QID_W-1:0] o_q_cpl_sqid,
    output logic             o_table_empty,
    output logic [NUM_Q-1:0] o_sq_ins_busy,
    output logic [NUM_Q-1:0] o_sq_cpl_busy,
    output logic             o_cpl_busy,

    // drops and events
    output logic              o_drop_ins,
    output logic              o_drop_valid,
    output drop_e             o_drop_kind,
    output logic              o_abort_emit,
    output logic              o_evt_ins_fence_valid,
    output logic  [QID_W-1:0] o_evt_ins_fence_sqid,
    output logic              o_evt_bind_valid,
    output logic  [TAG_W-1:0] o_evt_bind_tag,
    output logic  [GEN_W-1:0] o_evt_bind_gen,
    output logic  [ DE_W-1:0] o_evt_bind_de
);

  localparam int EDESC_W = TAG_W + GEN_W + DESC_W;
  localparam int DONE_W = TAG_W + GEN_W + 2;
  localparam int CANCEL_W = TAG_W + GEN_W;
  localparam int CAUSE_W = $bits(cause_e);

  logic                                            awake_r;
  logic                                            alive_r;

  // insert lane
  logic                                            free_avail;
  logic        [    TAG_W-1:0]                     free_tag;
  logic        [    GEN_W-1:0]                     free_gen;
  logic                                            ins_take;
  logic                                            ins_state_ok;
  logic                                            ins_epoch_ok;
  logic                                            ins_fenced;
  logic                                            ins_accept;
  logic                                            ins_fence_refusal;
  logic                                            ins_s2_valid_r;
  logic                                            ins_s2_ok_r;
  logic                                            ins_s2_fence_r;
  logic        [    TAG_W-1:0]                     ins_s2_tag_r;
  logic        [    GEN_W-1:0]                     ins_s2_gen_r;
  logic        [    QID_W-1:0]                     ins_s2_sqid_r;
  logic        [    CID_W-1:0]                     ins_s2_cid_r;
  logic        [  EPOCH_W-1:0]                     ins_s2_epoch_r;
  logic                                            ins_s2_aer_r;
  logic                                            ins_commit;
  rec_static_t                                     ins_static;
  rec_dyn_t                                        ins_dyn;

  // output room
  logic        [   NUM_DE-1:0][ EDESC_COUNT_W-1:0] edesc_count;
  logic        [   NUM_DE-1:0][  DONE_COUNT_W-1:0] done_count;
  logic        [   NUM_DE-1:0][CANCEL_COUNT_W-1:0] cancel_count;
  logic        [   NUM_DE-1:0]                     edesc_push_ready;
  logic        [   NUM_DE-1:0]                     done_push_ready;
  logic        [   NUM_DE-1:0]                     cancel_push_ready;
  logic                                            norm_reserved;
  logic                                            norm_taken;
  logic                                            abort_reserved;
  logic                                            abort_taken;
  logic                                            norm_room;
  logic                                            abort_room;

  // arbitration
  logic        [ NUM_REST-1:0]                     rest_grant;
  logic        [ NUM_WALK-1:0]                     walk_grant;
  logic        [   SLOT_W-1:0]                     walk_grant_idx;
  logic                                            pick_abort;
  logic                                            pick_walk;

  // stage 1
  logic                                            s1_valid;
  logic        [     DE_W-1:0]                     s1_de;
  logic                                            s1_keep;
  lane_op_e                                        s1_kind;
  logic        [    TAG_W-1:0]                     s1_tag;
  logic        [    TAG_W-1:0]                     s1_rest_tag;
  logic        [    TAG_W-1:0]                     s1_walk_tag;
  logic        [    GEN_W-1:0]                     s1_gen;
  logic        [    QID_W-1:0]                     s1_sqid;
  logic        [  EPOCH_W-1:0]                     s1_epoch;
  logic        [    CID_W-1:0]                     s1_cid;
  logic        [ STATUS_W-1:0]                     s1_status;
  logic                                            s1_flushed;
  logic                                            s1_err;
  logic        [  CAUSE_W-1:0]                     s1_cause;
  logic        [   SLOT_W-1:0]                     s1_slot;
  logic                                            s1_find;
  logic        [   DESC_W-1:0]                     s1_payload;

  // record read in stage 1
  logic        [ STATIC_W-1:0]                     mem_static;
  logic        [    DYN_W-1:0]                     mem_dyn;
  logic        [    TAG_W-1:0]                     mem_next;
  logic        [    TAG_W-1:0]                     mem_prev;
  logic        [    QID_W-1:0]                     rec_sqid;
  logic        [    CID_W-1:0]                     rec_cid;
  logic        [    GEN_W-1:0]                     rec_gen;
  logic                                            rec_aer;
  logic        [TAG_CNT_W-1:0]                     fill;

  // stage 2 operation
  logic                                            s2_valid;
  lane_op_e                                        s2_kind;
  logic        [    TAG_W-1:0]                     s2_tag;
  logic        [    GEN_W-1:0]                     s2_gen;
  logic        [     DE_W-1:0]                     s2_de;
  logic                                            s2_flushed;
  logic                                            s2_err;
  logic        [   SLOT_W-1:0]                     s2_slot;
  logic        [   DESC_W-1:0]                     s2_payload;

  // stage 2 outcome
  logic                                            dyn_en;
  logic                                            may_end;
  logic        [    DYN_W-1:0]                     dyn_new;
  logic                                            step_valid;
  logic                                            drop_valid;
  drop_e                                           drop_kind;
  logic                                            bind_valid;
  cause_e                                          end_cause;
  logic        [ STATUS_W-1:0]                     end_status;
  logic                                            end_err;
  logic                                            step_found;
  logic                                            unl_valid;
  logic                                            norm_push;
  logic                                            abort_push;
  logic        [   NUM_DE-1:0]                     edesc_push;
  logic        [   NUM_DE-1:0]                     done_push;
  logic        [   NUM_DE-1:0]                     cancel_push;

  // lists and walks
  logic                                            unl_head;
  logic                                            unl_tail;
  logic                                            unl_link_en;
  logic                                            ins_link_en;
  logic        [    TAG_W-1:0]                     ins_link_prev;
  logic        [    NUM_Q-1:0][         TAG_W-1:0] q_head;
  logic        [    NUM_Q-1:0][         TAG_W-1:0] q_tail;
  logic        [ NUM_WALK-1:0]                     walk_active;
  logic        [ NUM_WALK-1:0][         TAG_W-1:0] walk_addr;
  logic        [ NUM_WALK-1:0]                     walk_keep;
  logic        [ NUM_WALK-1:0][         QID_W-1:0] walk_sqid;
  logic        [ NUM_WALK-1:0]                     walk_find;
  logic        [ NUM_WALK-1:0][         CID_W-1:0] walk_cid;
  cause_e      [ NUM_WALK-1:0]                     walk_cause;

  // pulses
  logic                                            drop_valid_r;
  drop_e                                           drop_kind_r;
  logic                                            bind_valid_r;
  logic        [    TAG_W-1:0]                     bind_tag_r;
  logic        [    GEN_W-1:0]                     bind_gen_r;
  logic        [     DE_W-1:0]                     bind_de_r;
  logic                                            clear_done_r;

  // no port takes a transfer in reset or in the cycle after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
      alive_r <= 1'b0;
    end else begin
      awake_r <= 1'b1;
      alive_r <= awake_r;
    end
  end

  // insert checks
  always_comb begin
    ins_state_ok = 1'b0;
    ins_epoch_ok = 1'b0;
    ins_fenced   = 1'b0;
    for (int q = 0; q < NUM_Q; q++) begin
      if (i_ins_sqid == QID_W'(q)) begin
        ins_state_ok = (i_sq_state[q] == Q_ACTIVE) || (i_sq_state[q] == Q_DRAINING);
        ins_epoch_ok = i_ins_epoch == i_sq_epoch[q];
        ins_fenced   = i_sq_fenced[q];
      end
    end
  end

  // In silent mode inserts are taken and refused even with no tag free, so
  // that a fetch engine waiting for a tag can finish and acknowledge its fence.
  assign o_ins_ready = alive_r && !i_clear && (i_silent || free_avail);
  assign ins_take = i_ins_valid && o_ins_ready;
  assign ins_fence_refusal = ins_fenced || i_gfence_acked;
  assign ins_accept = ins_take && !i_silent && ins_state_ok && ins_epoch_ok && !ins_fence_refusal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_s2_valid_r <= 1'b0;
      ins_s2_ok_r    <= 1'b0;
      ins_s2_fence_r <= 1'b0;
    end else begin
      ins_s2_valid_r <= ins_take;
      ins_s2_ok_r    <= ins_accept;
      ins_s2_fence_r <= ins_take && ins_fence_refusal;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ins_take) begin
      ins_s2_tag_r   <= free_tag;
      ins_s2_gen_r   <= free_gen;
      ins_s2_sqid_r  <= i_ins_sqid;
      ins_s2_cid_r   <= i_ins_cid;
      ins_s2_epoch_r <= i_ins_epoch;
      ins_s2_aer_r   <= i_ins_aer;
    end
  end

  assign ins_commit = ins_s2_ok_r && !i_clear;

  always_comb begin
    ins_static.sqid  = ins_s2_sqid_r;
    ins_static.cid   = ins_s2_cid_r;
    ins_static.epoch = ins_s2_epoch_r;
    ins_static.gen   = ins_s2_gen_r;
    ins_static.aer   = ins_s2_aer_r;
    ins_dyn          = '0;
    ins_dyn.live     = 1'b1;
    ins_dyn.phase    = PH_QUEUED;
  end

  assign o_ins_rsp_valid = ins_s2_valid_r;
  assign o_ins_rsp_ok = ins_s2_ok_r;
  assign o_ins_rsp_tag = ins_s2_tag_r;
  assign o_ins_rsp_gen = ins_s2_gen_r;
  assign o_ins_rsp_sqid = ins_s2_sqid_r;
  assign o_ins_rsp_cid = ins_s2_cid_r;
  assign o_drop_ins = ins_s2_valid_r && !ins_s2_ok_r;
  assign o_evt_ins_fence_valid = ins_s2_fence_r;
  assign o_evt_ins_fence_sqid = ins_s2_sqid_r;

  // the list counts an insert at the end of its stage 2
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      o_sq_ins_busy[q] = ins_commit && (ins_s2_sqid_r == QID_W'(q));
    end
  end

  sqs_tag_free u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_free_valid(unl_valid),
      .i_free_tag  (s2_tag),
      .i_free_gen  (rec_gen + 1'b1),
      .o_avail     (free_avail),
      .o_tag       (free_tag),
      .o_gen       (free_gen),
      .o_fill      (fill),
      .i_take      (ins_accept)
  );

  // main-lane arbitration and output room
  sqs_tag_arb u_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alive         (alive_r),
      .i_silent        (i_silent),
      .i_desc_valid    (i_desc_valid),
      .i_de_hold       (i_de_hold),
      .i_done_hold     (i_done_hold),
      .o_desc_ready    (o_desc_ready),
      .i_edone_valid   (i_edone_valid),
      .o_edone_ready   (o_edone_ready),
      .i_cpl_valid     (i_cpl_valid),
      .o_cpl_ready     (o_cpl_ready),
      .i_abt_valid     (i_abt_valid),
      .o_abt_ready     (o_abt_ready),
      .i_walk_active   (walk_active),
      .i_edesc_count   (edesc_count),
      .i_edesc_pop     (o_edesc_valid & i_edesc_ready),
      .i_done_count    (done_count),
      .i_done_pop      (o_done_valid & i_done_ready),
      .i_cancel_count  (cancel_count),
      .i_cancel_pop    (o_cancel_valid & i_cancel_ready),
      .i_norm_room     (norm_room),
      .i_abort_room    (abort_room),
      .o_norm_reserved (norm_reserved),
      .o_norm_taken    (norm_taken),
      .o_abort_reserved(abort_reserved),
      .o_abort_taken   (abort_taken),
      .i_s2_valid      (s2_valid),
      .i_s2_kind       (s2_kind),
      .i_s2_de         (s2_de),
      .o_pick_abort    (pick_abort),
      .o_pick_walk     (pick_walk),
      .o_rest_grant    (rest_grant),
      .o_walk_grant    (walk_grant),
      .o_walk_grant_idx(walk_grant_idx),
      .o_valid         (s1_valid),
      .o_kind          (s1_kind),
      .o_de            (s1_de)
  );

  // stage 1 operation and read address
  always_comb begin
    s1_rest_tag = '0;
    s1_walk_tag = '0;
    s1_gen      = '0;
    s1_sqid     = '0;
    s1_epoch    = '0;
    s1_cid      = '0;
    s1_status   = '0;
    s1_flushed  = 1'b0;
    s1_err      = 1'b0;
    s1_cause    = '0;
    s1_find     = 1'b0;
    s1_payload  = '0;
    s1_keep     = 1'b1;
    if (pick_walk) begin
      s1_keep = 1'b0;
      for (int slot = 0; slot < NUM_WALK; slot++) begin
        s1_walk_tag |= {TAG_W{walk_grant[slot]}} & walk_addr[slot];
        s1_sqid |= {QID_W{walk_grant[slot]}} & walk_sqid[slot];
        s1_cid |= {CID_W{walk_grant[slot]}} & walk_cid[slot];
        s1_cause |= {CAUSE_W{walk_grant[slot]}} & walk_cause[slot];
        s1_find |= walk_grant[slot] && walk_find[slot];
        s1_keep |= walk_grant[slot] && walk_keep[slot];
      end
    end else if (pick_abort) begin
      s1_rest_tag = i_abt_tag;
      s1_gen      = i_abt_gen;
      s1_cause    = i_abt_cause;
    end else begin
      for (int d = 0; d < NUM_DE; d++) begin
        s1_rest_tag |= {TAG_W{rest_grant[d]}} & i_desc_tag[d];
        s1_rest_tag |= {TAG_W{rest_grant[NUM_DE+d]}} & i_edone_tag[d];
        s1_gen |= {GEN_W{rest_grant[d]}} & i_desc_gen[d];
        s1_gen |= {GEN_W{rest_grant[NUM_DE+d]}} & i_edone_gen[d];
        s1_sqid |= {QID_W{rest_grant[d]}} & i_desc_sqid[d];
        s1_epoch |= {EPOCH_W{rest_grant[d]}} & i_desc_epoch[d];
        s1_payload |= {DESC_W{rest_grant[d]}} & i_desc_payload[d];
        s1_flushed |= rest_grant[NUM_DE+d] && i_edone_flushed[d];
        s1_err |= rest_grant[NUM_DE+d] && i_edone_err[d];
      end
      s1_rest_tag |= {TAG_W{rest_grant[REST_CPL]}} & i_cpl_tag;
      s1_gen |= {GEN_W{rest_grant[REST_CPL]}} & i_cpl_gen;
      s1_sqid |= {QID_W{rest_grant[REST_CPL]}} & i_cpl_sqid;
      s1_epoch |= {EPOCH_W{rest_grant[REST_CPL]}} & i_cpl_epoch;
      s1_cid |= {CID_W{rest_grant[REST_CPL]}} & i_cpl_cid;
      s1_status |= {STATUS_W{rest_grant[REST_CPL]}} & i_cpl_status;
    end
  end

  assign s1_slot = walk_grant_idx;
  assign s1_tag  = pick_walk ? s1_walk_tag : s1_rest_tag;

  // records and links
  sqs_tag_mem #(
      .STATIC_W(STATIC_W),
      .DYN_W   (DYN_W)
  ) u_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_rd_en        (s1_valid),
      .i_rd_tag       (s1_tag),
      .o_static       (mem_static),
      .o_dyn          (mem_dyn),
      .o_next         (mem_next),
      .o_prev         (mem_prev),
      .i_ins_en       (ins_commit),
      .i_ins_tag      (ins_s2_tag_r),
      .i_ins_static   (ins_static),
      .i_ins_dyn      (ins_dyn),
      .i_ins_link_en  (ins_link_en),
      .i_ins_link_prev(ins_link_prev),
      .i_main_dyn_en  (dyn_en),
      .i_main_tag     (s2_tag),
      .i_main_dyn     (dyn_new),
      .i_main_link_en (unl_link_en),
      .i_main_prev    (mem_prev),
      .i_main_next    (mem_next)
  );

  // stage 2 checks and decision
  sqs_tag_decide u_decide (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_silent     (i_silent),
      .i_s1_valid   (s1_valid),
      .i_s1_keep    (s1_keep),
      .i_s1_kind    (s1_kind),
      .i_s1_tag     (s1_tag),
      .i_s1_gen     (s1_gen),
      .i_s1_sqid    (s1_sqid),
      .i_s1_epoch   (s1_epoch),
      .i_s1_cid     (s1_cid),
      .i_s1_status  (s1_status),
      .i_s1_de      (s1_de),
      .i_s1_flushed (s1_flushed),
      .i_s1_err     (s1_err),
      .i_s1_cause   (cause_e'(s1_cause)),
      .i_s1_slot    (s1_slot),
      .i_s1_find    (s1_find),
      .i_s1_payload (s1_payload),
      .i_fill       (fill),
      .i_static     (mem_static),
      .i_dyn        (mem_dyn),
      .i_sq_epoch   (i_sq_epoch),
      .o_valid      (s2_valid),
      .o_kind       (s2_kind),
      .o_tag        (s2_tag),
      .o_gen        (s2_gen),
      .o_de         (s2_de),
      .o_flushed    (s2_flushed),
      .o_err        (s2_err),
      .o_slot       (s2_slot),
      .o_payload    (s2_payload),
      .o_rec_sqid   (rec_sqid),
      .o_rec_cid    (rec_cid),
      .o_rec_gen    (rec_gen),
      .o_rec_aer    (rec_aer),
      .o_dyn_en     (dyn_en),
      .o_may_end    (may_end),
      .o_dyn        (dyn_new),
      .o_end        (unl_valid),
      .o_norm_push  (norm_push),
      .o_abort_push (abort_push),
      .o_end_cause  (end_cause),
      .o_end_status (end_status),
      .o_end_err    (end_err),
      .o_edesc_push (edesc_push),
      .o_done_push  (done_push),
      .o_cancel_push(cancel_push),
      .o_step_valid (step_valid),
      .o_step_found (step_found),
      .o_drop       (drop_valid),
      .o_drop_kind  (drop_kind),
      .o_bind       (bind_valid)
  );


  sqs_tag_list u_list (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_unl_valid    (unl_valid),
      .i_unl_sqid     (rec_sqid),
      .i_unl_tag      (s2_tag),
      .i_unl_prev     (mem_prev),
      .i_unl_next     (mem_next),
      .i_unl_aer      (rec_aer),
      .o_unl_head     (unl_head),
      .o_unl_tail     (unl_tail),
      .o_unl_link_en  (unl_link_en),
      .i_ins_valid    (ins_commit),
      .i_ins_sqid     (ins_s2_sqid_r),
      .i_ins_tag      (ins_s2_tag_r),
      .i_ins_aer      (ins_s2_aer_r),
      .o_ins_link_en  (ins_link_en),
      .o_ins_link_prev(ins_link_prev),
      .o_head         (q_head),
      .o_tail         (q_tail),
      .o_q_live       (o_q_live),
      .o_q_wdg_live   (o_q_wdg_live),
      .o_table_empty  (o_table_empty)
  );

  sqs_tag_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_start     (i_walk_start),
      .i_sqid      (i_walk_sqid),
      .i_find      (i_walk_find),
      .i_cid       (i_walk_cid),
      .i_cause     (i_walk_cause),
      .o_done      (o_walk_done),
      .o_found     (o_walk_found),
      .o_active    (walk_active),
      .o_addr      (walk_addr),
      .o_keep      (walk_keep),
      .o_sqid      (walk_sqid),
      .o_find      (walk_find),
      .o_cid       (walk_cid),
      .o_cause     (walk_cause),
      .i_head      (q_head),
      .i_tail      (q_tail),
      .i_ins_valid (ins_commit),
      .i_ins_sqid  (ins_s2_sqid_r),
      .i_ins_tag   (ins_s2_tag_r),
      .i_q_live    (o_q_live),
      .i_step_valid(step_valid),
      .i_step_slot (s2_slot),
      .i_step_tag  (s2_tag),
      .i_step_found(step_found),
      .i_step_next (mem_next),
      .i_unl_valid (unl_valid),
      .i_unl_tag   (s2_tag),
      .i_unl_sqid  (rec_sqid),
      .i_unl_prev  (mem_prev),
      .i_unl_next  (mem_next),
      .i_unl_head  (unl_head),
      .i_unl_tail  (unl_tail)
  );

  // Engine-side buffers are emptied by a table clear, because generations
  // restart at 0 and a stale entry could match a new command. Their valid is
  // also dropped in the cycle of the clear, so no entry leaves in it.
  for (genvar d = 0; d < NUM_DE; d++) begin : g_de
    logic                edesc_valid;
    logic                done_valid;
    logic                cancel_valid;
    logic [ EDESC_W-1:0] edesc_data;
    logic [  DONE_W-1:0] done_data;
    logic [CANCEL_W-1:0] cancel_data;

    sqs_fifo #(
        .WIDTH(EDESC_W),
        .DEPTH(EDESC_DEPTH)
    ) u_edesc (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_clear),
        .i_push_valid(edesc_push[d]),
        .o_push_ready(edesc_push_ready[d]),
        .i_push_data ({s2_tag, s2_gen, s2_payload}),
        .o_pop_valid (edesc_valid),
        .i_pop_ready (i_edesc_ready[d]),
        .o_pop_data  (edesc_data),
        .o_count     (edesc_count[d])
    );

    sqs_fifo #(
        .WIDTH(DONE_W),
        .DEPTH(DONE_DEPTH)
    ) u_done (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_clear),
        .i_push_valid(done_push[d]),
        .o_push_ready(done_push_ready[d]),
        .i_push_data ({s2_tag, s2_gen, s2_flushed, s2_err}),
        .o_pop_valid (done_valid),
        .i_pop_ready (i_done_ready[d]),
        .o_pop_data  (done_data),
        .o_count     (done_count[d])
    );

    sqs_fifo #(
        .WIDTH(CANCEL_W),
        .DEPTH(CANCEL_DEPTH)
    ) u_cancel (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_clear),
        .i_push_valid(cancel_push[d]),
        .o_push_ready(cancel_push_ready[d]),
        .i_push_data ({s2_tag, rec_gen}),
        .o_pop_valid (cancel_valid),
        .i_pop_ready (i_cancel_ready[d]),
        .o_pop_data  (cancel_data),
        .o_count     (cancel_count[d])
    );

    assign o_edesc_valid[d] = edesc_valid && !i_clear;
    assign o_done_valid[d] = done_valid && !i_clear;
    assign o_cancel_valid[d] = cancel_valid && !i_clear;
    assign {o_edesc_tag[d], o_edesc_gen[d], o_edesc_payload[d]} = edesc_data;
    assign {o_done_tag[d], o_done_gen[d], o_done_flushed[d], o_done_err[d]} = done_data;
    assign {o_cancel_tag[d], o_cancel_gen[d]} = cancel_data;
  end

  // completions and releases
  sqs_tag_cpl u_cpl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_silent        (i_silent),
      .i_norm_reserved (norm_reserved),
      .i_norm_taken    (norm_taken),
      .i_abort_reserved(abort_reserved),
      .i_abort_taken   (abort_taken),
      .o_norm_room     (norm_room),
      .o_abort_room    (abort_room),
      .i_norm_valid    (norm_push),
      .i_norm_sqid     (rec_sqid),
      .i_norm_cid      (rec_cid),
      .i_norm_status   (end_status),
      .i_norm_err      (end_err),
      .i_abort_valid   (abort_push),
      .i_abort_tag     (s2_tag),
      .i_abort_gen     (rec_gen),
      .i_abort_sqid    (rec_sqid),
      .i_abort_cid     (rec_cid),
      .i_abort_cause   (end_cause),
      .o_cqe_valid     (o_cqe_valid),
      .i_cqe_ready     (i_cqe_ready),
      .o_cqe_cqid      (o_cqe_cqid),
      .o_cqe_sqid      (o_cqe_sqid),
      .o_cqe_cid       (o_cqe_cid),
      .o_cqe_status    (o_cqe_status),
      .o_cqe_count     (o_cqe_count),
      .o_rel_valid     (o_rel_valid),
      .i_rel_ready     (i_rel_ready),
      .o_rel_tag       (o_rel_tag),
      .o_rel_gen       (o_rel_gen),
      .o_rel_cause     (o_rel_cause),
      .i_sq_cqid       (i_sq_cqid),
      .i_cause_status  (i_cause_status),
      .o_q_cpl_valid   (o_q_cpl_valid),
      .o_q_cpl_sqid    (o_q_cpl_sqid),
      .o_abort_emit    (o_abort_emit),
      .i_stage_valid   (may_end && !i_silent),
      .i_stage_sqid    (rec_sqid),
      .o_sq_busy       (o_sq_cpl_busy),
      .o_busy          (o_cpl_busy)
  );

  // drops and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
      drop_kind_r  <= DROP_INS_REFUSED;
      bind_valid_r <= 1'b0;
      clear_done_r <= 1'b0;
    end else begin
      drop_valid_r <= drop_valid;
      drop_kind_r  <= drop_kind;
      bind_valid_r <= bind_valid;
      clear_done_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    bind_tag_r <= s2_tag;
    bind_gen_r <= s2_gen;
    bind_de_r  <= s2_de;
  end

  assign o_drop_valid = drop_valid_r;
  assign o_drop_kind = drop_kind_r;
  assign o_evt_bind_valid = bind_valid_r;
  assign o_evt_bind_tag = bind_tag_r;
  assign o_evt_bind_gen = bind_gen_r;
  assign o_evt_bind_de = bind_de_r;
  assign o_clear_done = clear_done_r;

`ifndef SYNTHESIS
  // one completion per inserted tag, tracked from what is pushed
  logic [NUM_TAGS-1:0] open_r;
  logic                end_event;
  assign end_event = norm_push || abort_push || (unl_valid && i_silent);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r <= '0;
    end else begin
      if (ins_commit) begin
        open_r[ins_s2_tag_r] <= 1'b1;
      end
      if (end_event) begin
        open_r[s2_tag] <= 1'b0;
      end
    end
  end

  a_insert_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_commit |-> !open_r[ins_s2_tag_r]);
  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_event |-> open_r[s2_tag]);
  a_end_is_unlink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_event == unl_valid);
  a_empty_matches_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_empty == (open_r == '0));
  a_insert_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_accept |-> free_avail);
  a_edesc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (edesc_push & ~edesc_push_ready) == '0);
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_push & ~done_push_ready) == '0);
  a_cancel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cancel_push & ~cancel_push_ready) == '0);
  a_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> o_edesc_valid == '0 && o_done_valid == '0 && o_cancel_valid == '0);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ins_ready && o_desc_ready == '0
      && o_edone_ready == '0 && !o_cpl_ready && !o_abt_ready);
  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ins_rsp_valid && o_edesc_valid == '0
      && o_done_valid == '0 && o_cancel_valid == '0 && !o_cqe_valid && !o_rel_valid);
  a_ins_busy_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_sq_ins_busy));
  a_end_cpl_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unl_valid && !i_silent |-> o_sq_cpl_busy[rec_sqid]);

  // an insert is counted, and a completion held, with no gap
  for (genvar q = 0; q < NUM_Q; q++) begin : g_busy_checks
    a_ins_busy_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ins_accept && i_ins_sqid == QID_W'(q) && !i_clear |=> o_sq_ins_busy[q] || i_clear);
    a_ins_busy_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_sq_ins_busy[q] |=> o_q_live[q]);
    a_cpl_busy_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_q_live[q] && !i_silent && !i_clear ##1 !o_q_live[q] |-> o_sq_cpl_busy[q]);
  end
`endif

endmodule
