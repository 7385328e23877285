module sqs_tag
  import sqs_pkg::*;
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

  typedef struct packed {
    logic [QID_W-1:0]   sqid;
    logic [CID_W-1:0]   cid;
    logic [EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0]   gen;
    logic               aer;
  } rec_static_t;

  // status holds the stored completion status, or the cause while ABORTING
  typedef struct packed {
    logic                   live;
    phase_e                 phase;
    logic                   bound;
    logic [DE_W-1:0]        de;
    logic [BURST_CNT_W-1:0] count;
    logic                   err;
    logic [STATUS_W-1:0]    status;
  } rec_dyn_t;

  typedef enum logic [2:0] {
    LANE_DESC  = 3'd0,
    LANE_DONE  = 3'd1,
    LANE_CPL   = 3'd2,
    LANE_ABORT = 3'd3,
    LANE_WALK  = 3'd4
  } lane_op_e;

  localparam int STATIC_W = $bits(rec_static_t);
  localparam int DYN_W = $bits(rec_dyn_t);
  localparam int NUM_REST = 2 * NUM_DE + 1;
  localparam int REST_CPL = 2 * NUM_DE;
  localparam int EDESC_DEPTH = 2;
  localparam int DONE_DEPTH = 2;
  localparam int CANCEL_DEPTH = 3;
  localparam int EDESC_W = TAG_W + GEN_W + DESC_W;
  localparam int DONE_W = TAG_W + GEN_W + 2;
  localparam int CANCEL_W = TAG_W + GEN_W;
  localparam int CAUSE_W = $bits(cause_e);
  localparam logic [BURST_CNT_W-1:0] COUNT_MAX = '1;

  logic                                                           awake_r;
  logic                                                           alive_r;
  logic                                                           silent_r;

  // insert lane
  logic                                                           free_avail;
  logic        [           TAG_W-1:0]                             free_tag;
  logic        [           GEN_W-1:0]                             free_gen;
  logic                                                           ins_take;
  logic                                                           ins_state_ok;
  logic                                                           ins_epoch_ok;
  logic                                                           ins_fenced;
  logic                                                           ins_accept;
  logic                                                           ins_fence_refusal;
  logic                                                           ins_s2_valid_r;
  logic                                                           ins_s2_ok_r;
  logic                                                           ins_s2_fence_r;
  logic        [           TAG_W-1:0]                             ins_s2_tag_r;
  logic        [           GEN_W-1:0]                             ins_s2_gen_r;
  logic        [           QID_W-1:0]                             ins_s2_sqid_r;
  logic        [           CID_W-1:0]                             ins_s2_cid_r;
  logic        [         EPOCH_W-1:0]                             ins_s2_epoch_r;
  logic                                                           ins_s2_aer_r;
  logic                                                           ins_commit;
  rec_static_t                                                    ins_static;
  rec_dyn_t                                                       ins_dyn;

  // output room
  logic        [          NUM_DE-1:0][ $clog2(EDESC_DEPTH+1)-1:0] edesc_count;
  logic        [          NUM_DE-1:0][  $clog2(DONE_DEPTH+1)-1:0] done_count;
  logic        [          NUM_DE-1:0][$clog2(CANCEL_DEPTH+1)-1:0] cancel_count;
  logic        [          NUM_DE-1:0]                             edesc_push_ready;
  logic        [          NUM_DE-1:0]                             done_push_ready;
  logic        [          NUM_DE-1:0]                             cancel_push_ready;
  logic        [          NUM_DE-1:0]                             edesc_room_r;
  logic        [          NUM_DE-1:0]                             done_room_r;
  logic                                                           cancel_room_r;
  logic        [          NUM_DE-1:0]                             edesc_room_nxt;
  logic        [          NUM_DE-1:0]                             done_room_nxt;
  logic                                                           cancel_room_nxt;
  logic                                                           s2_abort_like;
  logic                                                           s1_abort_like;
  logic                                                           norm_reserved;
  logic                                                           norm_taken;
  logic                                                           abort_reserved;
  logic                                                           abort_taken;
  logic                                                           norm_room;
  logic                                                           abort_room;

  // arbitration
  logic        [        NUM_REST-1:0]                             rest_req;
  logic        [        NUM_REST-1:0]                             rest_grant;
  logic        [$clog2(NUM_REST)-1:0]                             rest_grant_idx;
  logic                                                           rest_any;
  logic        [        NUM_WALK-1:0]                             walk_req;
  logic        [        NUM_WALK-1:0]                             walk_grant;
  logic        [          SLOT_W-1:0]                             walk_grant_idx;
  logic                                                           walk_any;
  logic                                                           walk_turn_r;
  logic                                                           pick_abort;
  logic                                                           pick_walk;
  logic                                                           pick_rest;
  logic                                                           abort_ok;

  // stage 1
  logic                                                           s1_valid;
  logic                                                           s1_keep;
  lane_op_e                                                       s1_kind;
  logic        [           TAG_W-1:0]                             s1_tag;
  logic        [           TAG_W-1:0]                             s1_rest_tag;
  logic        [           TAG_W-1:0]                             s1_walk_tag;
  logic        [           GEN_W-1:0]                             s1_gen;
  logic        [           QID_W-1:0]                             s1_sqid;
  logic        [         EPOCH_W-1:0]                             s1_epoch;
  logic        [           CID_W-1:0]                             s1_cid;
  logic        [        STATUS_W-1:0]                             s1_status;
  logic        [            DE_W-1:0]                             s1_de;
  logic                                                           s1_flushed;
  logic                                                           s1_err;
  logic        [         CAUSE_W-1:0]                             s1_cause;
  logic        [          SLOT_W-1:0]                             s1_slot;
  logic                                                           s1_find;
  logic        [          DESC_W-1:0]                             s1_payload;

  // stage 2
  logic                                                           s2_valid_r;
  lane_op_e                                                       s2_kind_r;
  logic        [           TAG_W-1:0]                             s2_tag_r;
  logic        [           GEN_W-1:0]                             s2_gen_r;
  logic        [           QID_W-1:0]                             s2_sqid_r;
  logic        [         EPOCH_W-1:0]                             s2_epoch_r;
  logic        [           CID_W-1:0]                             s2_cid_r;
  logic        [        STATUS_W-1:0]                             s2_status_r;
  logic        [            DE_W-1:0]                             s2_de_r;
  logic                                                           s2_flushed_r;
  logic                                                           s2_err_r;
  cause_e                                                         s2_cause_r;
  logic        [          SLOT_W-1:0]                             s2_slot_r;
  logic                                                           s2_find_r;
  logic        [          DESC_W-1:0]                             s2_payload_r;
  logic        [        STATIC_W-1:0]                             mem_static;
  logic        [           DYN_W-1:0]                             mem_dyn;
  logic        [           TAG_W-1:0]                             mem_next;
  logic        [           TAG_W-1:0]                             mem_prev;
  rec_static_t                                                    rec_s;
  rec_dyn_t                                                       rec_d;
  logic        [       TAG_CNT_W-1:0]                             fill;
  logic                                                           s2_written_r;
  logic                                                           s2_live;
  logic        [         EPOCH_W-1:0]                             s2_sq_epoch;
  logic                                                           id_ok;
  logic                                                           desc_ok;
  logic                                                           done_ok;
  logic                                                           cpl_ok;

  // stage 2 outcome
  rec_dyn_t                                                       dyn_new;
  logic                                                           dyn_wr;
  logic                                                           end_tag;
  logic                                                           end_abort;
  cause_e                                                         end_cause;
  logic        [        STATUS_W-1:0]                             end_status;
  logic                                                           end_err;
  logic                                                           abort_req;
  cause_e                                                         abort_cause;
  logic                                                           cancel;
  logic                                                           fwd_desc;
  logic                                                           fwd_done;
  logic                                                           drop;
  drop_e                                                          drop_kind;
  logic                                                           bind_evt;
  logic                                                           step_found;
  logic                                                           unl_valid;
  logic                                                           norm_push;
  logic                                                           abort_push;
  logic        [          NUM_DE-1:0]                             edesc_push;
  logic        [          NUM_DE-1:0]                             done_push;
  logic        [          NUM_DE-1:0]                             cancel_push;

  // lists and walks
  logic                                                           unl_head;
  logic                                                           unl_tail;
  logic                                                           unl_link_en;
  logic                                                           ins_link_en;
  logic        [           TAG_W-1:0]                             ins_link_prev;
  logic        [           NUM_Q-1:0][                 TAG_W-1:0] q_head;
  logic        [           NUM_Q-1:0][                 TAG_W-1:0] q_tail;
  logic        [        NUM_WALK-1:0]                             walk_active;
  logic        [        NUM_WALK-1:0][                 TAG_W-1:0] walk_addr;
  logic        [        NUM_WALK-1:0]                             walk_keep;
  logic        [        NUM_WALK-1:0][                 QID_W-1:0] walk_sqid;
  logic        [        NUM_WALK-1:0]                             walk_find;
  logic        [        NUM_WALK-1:0][                 CID_W-1:0] walk_cid;
  cause_e      [        NUM_WALK-1:0]                             walk_cause;

  // pulses
  logic                                                           drop_valid_r;
  drop_e                                                          drop_kind_r;
  logic                                                           bind_valid_r;
  logic        [           TAG_W-1:0]                             bind_tag_r;
  logic        [           GEN_W-1:0]                             bind_gen_r;
  logic        [            DE_W-1:0]                             bind_de_r;
  logic                                                           clear_done_r;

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
      .i_free_tag  (s2_tag_r),
      .i_free_gen  (rec_s.gen + 1'b1),
      .o_avail     (free_avail),
      .o_tag       (free_tag),
      .o_gen       (free_gen),
      .o_fill      (fill),
      .i_take      (ins_accept)
  );

  // Every main-lane operation is taken only with room for whatever it may push,
  // so stage 2 never stalls. Room is worked out a cycle ahead from the counts,
  // less the pops of this cycle, plus the operations in both stages.
  assign s2_abort_like = s2_valid_r && (s2_kind_r == LANE_ABORT || s2_kind_r == LANE_WALK);
  assign s1_abort_like = s1_valid && (s1_kind == LANE_ABORT || s1_kind == LANE_WALK);
  assign norm_reserved = s2_valid_r && (s2_kind_r == LANE_DONE || s2_kind_r == LANE_CPL);
  assign norm_taken = s1_valid && (s1_kind == LANE_DONE || s1_kind == LANE_CPL);
  assign abort_reserved = s2_abort_like || (s2_valid_r && s2_kind_r == LANE_DONE);
  assign abort_taken = s1_abort_like || (s1_valid && s1_kind == LANE_DONE);

  always_comb begin
    cancel_room_nxt = 1'b1;
    for (int d = 0; d < NUM_DE; d++) begin
      edesc_room_nxt[d] = 32'(edesc_count[d])
          + 32'(s2_valid_r && s2_kind_r == LANE_DESC && s2_de_r == DE_W'(d))
          + 32'(s1_valid && s1_kind == LANE_DESC && s1_de == DE_W'(d))
          - 32'(o_edesc_valid[d] && i_edesc_ready[d]) < EDESC_DEPTH;
      done_room_nxt[d] = 32'(done_count[d])
          + 32'(s2_valid_r && s2_kind_r == LANE_DONE && s2_de_r == DE_W'(d))
          + 32'(s1_valid && s1_kind == LANE_DONE && s1_de == DE_W'(d))
          - 32'(o_done_valid[d] && i_done_ready[d]) < DONE_DEPTH;
      cancel_room_nxt &= 32'(cancel_count[d]) + 32'(s2_abort_like) + 32'(s1_abort_like)
          - 32'(o_cancel_valid[d] && i_cancel_ready[d]) < CANCEL_DEPTH;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edesc_room_r  <= '1;
      done_room_r   <= '1;
      cancel_room_r <= 1'b1;
    end else begin
      edesc_room_r  <= edesc_room_nxt;
      done_room_r   <= done_room_nxt;
      cancel_room_r <= cancel_room_nxt;
    end
  end

  // requests
  // An operation taken in the cycle of a table clear is carried out on the
  // cleared table, which keeps the clear off the read address path. A silent
  // abort pushes neither a completion nor a cancel and needs no room.
  // Room is waived a cycle after silent mode starts and until a cycle after it
  // ends, which keeps i_silent off the read address path. Silent mode ends two
  // cycles after a clear, and every buffer is empty then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silent_r <= 1'b0;
    end else begin
      silent_r <= i_silent;
    end
  end

  assign abort_ok = silent_r || (cancel_room_r && abort_room);

  always_comb begin
    for (int d = 0; d < NUM_DE; d++) begin
      rest_req[d] = alive_r && i_desc_valid[d] && !i_de_hold[d] && (silent_r || edesc_room_r[d]);
      rest_req[NUM_DE+d] = alive_r && i_edone_valid[d]
          && (silent_r || (done_room_r[d] && norm_room && abort_room));
    end
    rest_req[REST_CPL] = alive_r && i_cpl_valid && (silent_r || norm_room);
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      walk_req[slot] = alive_r && walk_active[slot] && abort_ok;
    end
  end

  sqs_rr_arb #(
      .N(NUM_REST)
  ) u_rest_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rest_req),
      .i_advance  (pick_rest),
      .o_grant    (rest_grant),
      .o_grant_idx(rest_grant_idx),
      .o_any      (rest_any)
  );

  sqs_rr_arb #(
      .N(NUM_WALK)
  ) u_walk_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (walk_req),
      .i_advance  (pick_walk),
      .o_grant    (walk_grant),
      .o_grant_idx(walk_grant_idx),
      .o_any      (walk_any)
  );

  // lane choice
  // An abort wins whenever it can go, and walks take turns with the other
  // sources. Every abort follows a done report or a lane event, which bounds
  // how long aborts can hold a walk off.
  assign pick_abort = alive_r && i_abt_valid && abort_ok;
  assign pick_walk  = !pick_abort && walk_any && (!rest_any || walk_turn_r);
  assign pick_rest  = !pick_abort && rest_any && !pick_walk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_turn_r <= 1'b0;
    end else if (!pick_abort && walk_any && rest_any) begin
      walk_turn_r <= !pick_walk;
    end
  end

  assign o_desc_ready  = pick_rest ? rest_grant[NUM_DE-1:0] : '0;
  assign o_edone_ready = pick_rest ? rest_grant[2*NUM_DE-1:NUM_DE] : '0;
  assign o_cpl_ready   = pick_rest && rest_grant[REST_CPL];
  assign o_abt_ready   = pick_abort;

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

  // done ports follow the descriptor ports in the request vector
  assign s1_slot = walk_grant_idx;
  assign s1_de = (32'(rest_grant_idx) < NUM_DE) ? DE_W'(rest_grant_idx)
      : DE_W'(32'(rest_grant_idx) - NUM_DE);
  assign s1_valid = pick_abort || pick_walk || pick_rest;
  assign s1_tag = pick_walk ? s1_walk_tag : s1_rest_tag;

  always_comb begin
    if (pick_walk) begin
      s1_kind = LANE_WALK;
    end else if (pick_abort) begin
      s1_kind = LANE_ABORT;
    end else if (|rest_grant[NUM_DE-1:0]) begin
      s1_kind = LANE_DESC;
    end else if (|rest_grant[2*NUM_DE-1:NUM_DE]) begin
      s1_kind = LANE_DONE;
    end else begin
      s1_kind = LANE_CPL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_kind_r  <= LANE_DESC;
    end else begin
      s2_valid_r <= s1_valid && s1_keep;
      if (s1_valid) begin
        s2_kind_r <= s1_kind;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_tag_r     <= s1_tag;
      s2_gen_r     <= s1_gen;
      s2_sqid_r    <= s1_sqid;
      s2_epoch_r   <= s1_epoch;
      s2_cid_r     <= s1_cid;
      s2_status_r  <= s1_status;
      s2_de_r      <= s1_de;
      s2_flushed_r <= s1_flushed;
      s2_err_r     <= s1_err;
      s2_cause_r   <= cause_e'(s1_cause);
      s2_slot_r    <= s1_slot;
      s2_find_r    <= s1_find;
    end
    if (s1_valid && s1_kind == LANE_DESC) begin
      s2_payload_r <= s1_payload;
    end
  end

  // A tag at or above the fill counter has not been written since the last
  // reset or clear, so its record is ignored whatever the RAM holds.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_written_r <= 1'b0;
    end else begin
      s2_written_r <= (TAG_CNT_W'(s1_tag) < fill) && !i_clear;
    end
  end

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
      .i_main_dyn_en  (s2_valid_r && (dyn_wr || end_tag)),
      .i_main_tag     (s2_tag_r),
      .i_main_dyn     (dyn_new),
      .i_main_link_en (unl_link_en),
      .i_main_prev    (mem_prev),
      .i_main_next    (mem_next)
  );

  // stage 2 checks
  assign rec_s   = rec_static_t'(mem_static);
  assign rec_d   = rec_dyn_t'(mem_dyn);
  assign s2_live = s2_written_r && rec_d.live;

  always_comb begin
    s2_sq_epoch = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      s2_sq_epoch |= {EPOCH_W{s2_sqid_r == QID_W'(q)}} & i_sq_epoch[q];
    end
  end

  assign id_ok = s2_live && (s2_gen_r == rec_s.gen);
  assign desc_ok = id_ok && (s2_sqid_r == rec_s.sqid) && (s2_epoch_r == rec_s.epoch)
      && (s2_epoch_r == s2_sq_epoch) && (rec_d.phase != PH_ABORTING)
      && (!rec_d.bound || rec_d.de == s2_de_r) && (rec_d.count != COUNT_MAX);
  assign done_ok = id_ok && rec_d.bound && (rec_d.de == s2_de_r) && (rec_d.count != '0);
  assign cpl_ok = id_ok && (s2_sqid_r == rec_s.sqid) && (s2_cid_r == rec_s.cid)
      && (s2_epoch_r == rec_s.epoch) && (s2_epoch_r == s2_sq_epoch)
      && (rec_d.phase == PH_QUEUED || rec_d.phase == PH_ACTIVE);

  // stage 2 decision
  always_comb begin
    dyn_new     = rec_d;
    dyn_wr      = 1'b0;
    end_tag     = 1'b0;
    end_abort   = 1'b0;
    end_cause   = s2_cause_r;
    end_status  = rec_d.status;
    end_err     = rec_d.err;
    abort_req   = 1'b0;
    abort_cause = s2_cause_r;
    cancel      = 1'b0;
    fwd_desc    = 1'b0;
    fwd_done    = 1'b0;
    drop        = 1'b0;
    drop_kind   = DROP_DESC;
    bind_evt    = 1'b0;
    step_found  = 1'b0;

    case (s2_kind_r)
      LANE_DESC: begin
        bind_evt = id_ok && rec_d.bound && (rec_d.de != s2_de_r);
        if (desc_ok && !i_silent) begin
          fwd_desc      = 1'b1;
          dyn_wr        = 1'b1;
          dyn_new.count = rec_d.count + 1'b1;
          dyn_new.bound = 1'b1;
          dyn_new.de    = s2_de_r;
          if (rec_d.phase == PH_QUEUED) begin
            dyn_new.phase = PH_ACTIVE;
          end
        end else begin
          drop      = 1'b1;
          drop_kind = desc_ok ? DROP_DESC_SILENT : DROP_DESC;
        end
      end

      LANE_DONE: begin
        if (done_ok) begin
          fwd_done      = !i_silent;
          dyn_wr        = 1'b1;
          dyn_new.count = rec_d.count - 1'b1;
          dyn_new.err   = rec_d.err || s2_err_r;
          if (s2_flushed_r && rec_d.phase != PH_ABORTING) begin
            dyn_new.phase  = PH_ABORTING;
            dyn_new.status = STATUS_W'(CAUSE_ENG_RESET);
          end
          if (rec_d.count == BURST_CNT_W'(1)
              && (dyn_new.phase == PH_ABORTING || dyn_new.phase == PH_RETIRING)) begin
            end_tag    = 1'b1;
            end_abort  = dyn_new.phase == PH_ABORTING;
            end_cause  = cause_e'(dyn_new.status[CAUSE_W-1:0]);
            end_status = dyn_new.status;
            end_err    = dyn_new.err;
          end
        end else begin
          drop      = 1'b1;
          drop_kind = DROP_DONE;
        end
      end

      LANE_CPL: begin
        if (!cpl_ok) begin
          drop      = 1'b1;
          drop_kind = DROP_CPL;
        end else if (rec_d.count == '0) begin
          end_tag    = 1'b1;
          end_status = s2_status_r;
        end else begin
          dyn_wr         = 1'b1;
          dyn_new.phase  = PH_RETIRING;
          dyn_new.status = s2_status_r;
        end
      end

      LANE_ABORT: begin
        abort_req = id_ok;
      end

      LANE_WALK: begin
        if (s2_find_r) begin
          step_found  = (rec_s.cid == s2_cid_r) && (rec_d.phase != PH_ABORTING);
          abort_req   = step_found;
          abort_cause = CAUSE_ABORT_REQ;
        end else begin
          abort_req = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // an abort ends the tag at once unless bursts are in flight
    if (abort_req) begin
      if (rec_d.phase == PH_QUEUED || (rec_d.phase == PH_ACTIVE && rec_d.count == '0)) begin
        end_tag   = 1'b1;
        end_abort = 1'b1;
        end_cause = abort_cause;
      end else if (rec_d.phase != PH_ABORTING) begin
        dyn_wr         = 1'b1;
        dyn_new.phase  = PH_ABORTING;
        dyn_new.status = STATUS_W'(abort_cause);
        cancel         = !i_silent;
      end
    end

    if (end_tag) begin
      dyn_new.live = 1'b0;
    end
  end

  // stage 2 pushes
  assign unl_valid  = s2_valid_r && end_tag;
  assign norm_push  = unl_valid && !end_abort && !i_silent;
  assign abort_push = unl_valid && end_abort && !i_silent;

  always_comb begin
    for (int d = 0; d < NUM_DE; d++) begin
      edesc_push[d]  = s2_valid_r && fwd_desc && (s2_de_r == DE_W'(d));
      done_push[d]   = s2_valid_r && fwd_done && (s2_de_r == DE_W'(d));
      cancel_push[d] = s2_valid_r && cancel && (rec_d.de == DE_W'(d));
    end
  end

  sqs_tag_list u_list (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_unl_valid    (unl_valid),
      .i_unl_sqid     (rec_s.sqid),
      .i_unl_tag      (s2_tag_r),
      .i_unl_prev     (mem_prev),
      .i_unl_next     (mem_next),
      .i_unl_aer      (rec_s.aer),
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
      .i_step_valid(s2_valid_r && s2_kind_r == LANE_WALK),
      .i_step_slot (s2_slot_r),
      .i_step_tag  (s2_tag_r),
      .i_step_found(step_found),
      .i_step_next (mem_next),
      .i_unl_valid (unl_valid),
      .i_unl_tag   (s2_tag_r),
      .i_unl_sqid  (rec_s.sqid),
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
        .i_push_data ({s2_tag_r, s2_gen_r, s2_payload_r}),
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
        .i_push_data ({s2_tag_r, s2_gen_r, s2_flushed_r, s2_err_r}),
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
        .i_push_data ({s2_tag_r, rec_s.gen}),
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
      .i_norm_sqid     (rec_s.sqid),
      .i_norm_cid      (rec_s.cid),
      .i_norm_status   (end_status),
      .i_norm_err      (end_err),
      .i_abort_valid   (abort_push),
      .i_abort_tag     (s2_tag_r),
      .i_abort_gen     (rec_s.gen),
      .i_abort_sqid    (rec_s.sqid),
      .i_abort_cid     (rec_s.cid),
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
      drop_valid_r <= s2_valid_r && drop;
      drop_kind_r  <= drop_kind;
      bind_valid_r <= s2_valid_r && bind_evt;
      clear_done_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    bind_tag_r <= s2_tag_r;
    bind_gen_r <= s2_gen_r;
    bind_de_r  <= s2_de_r;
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
        open_r[s2_tag_r] <= 1'b0;
      end
    end
  end

  a_insert_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_commit |-> !open_r[ins_s2_tag_r]);
  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_event |-> open_r[s2_tag_r]);
  a_end_is_unlink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_event == unl_valid);
  a_end_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(norm_push && abort_push));
  a_free_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unl_valid |-> (s2_kind_r == LANE_DONE) ? rec_d.count == 8'd1 : rec_d.count == '0);
  a_aborting_has_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_live && rec_d.phase == PH_ABORTING |-> rec_d.count != '0);
  a_empty_matches_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_empty == (open_r == '0));
  a_walk_on_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_kind_r == LANE_WALK |-> s2_live && rec_s.sqid == s2_sqid_r);
  a_insert_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_accept |-> free_avail);
  a_edesc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (edesc_push & ~edesc_push_ready) == '0);
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_push & ~done_push_ready) == '0);
  a_cancel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cancel_push & ~cancel_push_ready) == '0);
  a_one_lane_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pick_abort, pick_walk, pick_rest}
  ));
  a_abort_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alive_r && i_abt_valid && abort_ok |-> o_abt_ready);
  a_walk_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_any && rest_any && pick_rest ##1 walk_any && rest_any && !pick_abort |-> pick_walk);
  a_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> o_edesc_valid == '0 && o_done_valid == '0 && o_cancel_valid == '0);
  a_silent_no_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_silent |-> cancel_push == '0);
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
      unl_valid && !i_silent |-> o_sq_cpl_busy[rec_s.sqid]);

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
