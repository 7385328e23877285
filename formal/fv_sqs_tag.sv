`include "fv_check.svh"

module fv_sqs_tag
  import sqs_pkg::*;
#(
    localparam int FV_CID_W   = 1,
    localparam int FV_EPOCH_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_ins_valid,
    input logic [     QID_W-1:0] i_ins_sqid,
    input logic [  FV_CID_W-1:0] i_ins_cid,
    input logic [FV_EPOCH_W-1:0] i_ins_epoch,
    input logic                  i_ins_aer,

    input logic [NUM_DE-1:0]                 i_desc_valid,
    input logic [NUM_DE-1:0][     TAG_W-1:0] i_desc_tag,
    input logic [NUM_DE-1:0][     GEN_W-1:0] i_desc_gen,
    input logic [NUM_DE-1:0][     QID_W-1:0] i_desc_sqid,
    input logic [NUM_DE-1:0][FV_EPOCH_W-1:0] i_desc_epoch,
    input logic [NUM_DE-1:0]                 i_edesc_ready,

    input logic [NUM_DE-1:0]            i_edone_valid,
    input logic [NUM_DE-1:0][TAG_W-1:0] i_edone_tag,
    input logic [NUM_DE-1:0][GEN_W-1:0] i_edone_gen,
    input logic [NUM_DE-1:0]            i_edone_flushed,
    input logic [NUM_DE-1:0]            i_edone_err,
    input logic [NUM_DE-1:0]            i_done_ready,
    input logic [NUM_DE-1:0]            i_cancel_ready,

    input logic                  i_rel_ready,
    input logic                  i_cpl_valid,
    input logic [     TAG_W-1:0] i_cpl_tag,
    input logic [     GEN_W-1:0] i_cpl_gen,
    input logic [     QID_W-1:0] i_cpl_sqid,
    input logic [  FV_CID_W-1:0] i_cpl_cid,
    input logic [FV_EPOCH_W-1:0] i_cpl_epoch,
    input logic                  i_cqe_ready,

    input qstate_e [NUM_Q-1:0]                 i_sq_state,
    input logic    [NUM_Q-1:0][FV_EPOCH_W-1:0] i_sq_epoch,
    input logic    [NUM_Q-1:0][     QID_W-1:0] i_sq_cqid,
    input logic    [NUM_Q-1:0]                 i_sq_fenced,
    input logic                                i_gfence_acked,

    input logic               i_abt_valid,
    input logic   [TAG_W-1:0] i_abt_tag,
    input logic   [GEN_W-1:0] i_abt_gen,
    input cause_e             i_abt_cause,

    input logic   [NUM_WALK-1:0]               i_walk_start,
    input logic   [NUM_WALK-1:0][   QID_W-1:0] i_walk_sqid,
    input logic   [NUM_WALK-1:0]               i_walk_find,
    input logic   [NUM_WALK-1:0][FV_CID_W-1:0] i_walk_cid,
    input cause_e [NUM_WALK-1:0]               i_walk_cause,

    input logic [NUM_DE-1:0] i_de_hold,
    input logic [NUM_DE-1:0] i_done_hold,
    input logic              i_silent,
    input logic              i_clear
);

  // CIDs and epochs are one bit wide here, statuses are 0
  logic [NUM_DE-1:0][EPOCH_W-1:0] desc_epoch;
  logic [NUM_Q-1:0][EPOCH_W-1:0] sq_epoch;
  logic [NUM_WALK-1:0][CID_W-1:0] walk_cid;

  always_comb begin
    for (int d = 0; d < NUM_DE; d++) begin
      desc_epoch[d] = EPOCH_W'(i_desc_epoch[d]);
    end
    for (int q = 0; q < NUM_Q; q++) begin
      sq_epoch[q] = EPOCH_W'(i_sq_epoch[q]);
    end
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      walk_cid[slot] = CID_W'(i_walk_cid[slot]);
    end
  end

  logic                           ins_ready;
  logic [  NUM_DE-1:0]            desc_ready;
  logic [  NUM_DE-1:0]            edesc_valid;
  logic [  NUM_DE-1:0][TAG_W-1:0] edesc_tag;
  logic [  NUM_DE-1:0][GEN_W-1:0] edesc_gen;
  logic [  NUM_DE-1:0]            edone_ready;
  logic                           cpl_ready;
  logic                           abt_ready;
  logic [NUM_WALK-1:0]            walk_done;
  logic [NUM_WALK-1:0]            walk_found;

  sqs_tag u_tag (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ins_valid          (i_ins_valid),
      .o_ins_ready          (ins_ready),
      .i_ins_sqid           (i_ins_sqid),
      .i_ins_cid            (CID_W'(i_ins_cid)),
      .i_ins_epoch          (EPOCH_W'(i_ins_epoch)),
      .i_ins_aer            (i_ins_aer),
      .o_ins_rsp_valid      (),
      .o_ins_rsp_ok         (),
      .o_ins_rsp_tag        (),
      .o_ins_rsp_gen        (),
      .o_ins_rsp_sqid       (),
      .o_ins_rsp_cid        (),
      .i_desc_valid         (i_desc_valid),
      .o_desc_ready         (desc_ready),
      .i_desc_tag           (i_desc_tag),
      .i_desc_gen           (i_desc_gen),
      .i_desc_sqid          (i_desc_sqid),
      .i_desc_epoch         (desc_epoch),
      .i_desc_payload       ('0),
      .o_edesc_valid        (edesc_valid),
      .i_edesc_ready        (i_edesc_ready),
      .o_edesc_tag          (edesc_tag),
      .o_edesc_gen          (edesc_gen),
      .o_edesc_payload      (),
      .i_edone_valid        (i_edone_valid),
      .o_edone_ready        (edone_ready),
      .i_edone_tag          (i_edone_tag),
      .i_edone_gen          (i_edone_gen),
      .i_edone_flushed      (i_edone_flushed),
      .i_edone_err          (i_edone_err),
      .o_done_valid         (),
      .i_done_ready         (i_done_ready),
      .o_done_tag           (),
      .o_done_gen           (),
      .o_done_flushed       (),
      .o_done_err           (),
      .o_cancel_valid       (),
      .i_cancel_ready       (i_cancel_ready),
      .o_cancel_tag         (),
      .o_cancel_gen         (),
      .o_rel_valid          (),
      .i_rel_ready          (i_rel_ready),
      .o_rel_tag            (),
      .o_rel_gen            (),
      .o_rel_cause          (),
      .i_cpl_valid          (i_cpl_valid),
      .o_cpl_ready          (cpl_ready),
      .i_cpl_tag            (i_cpl_tag),
      .i_cpl_gen            (i_cpl_gen),
      .i_cpl_sqid           (i_cpl_sqid),
      .i_cpl_cid            (CID_W'(i_cpl_cid)),
      .i_cpl_epoch          (EPOCH_W'(i_cpl_epoch)),
      .i_cpl_status         ('0),
      .o_cqe_valid          (),
      .i_cqe_ready          (i_cqe_ready),
      .o_cqe_cqid           (),
      .o_cqe_sqid           (),
      .o_cqe_cid            (),
      .o_cqe_status         (),
      .o_cqe_count          (),
      .i_sq_state           (i_sq_state),
      .i_sq_epoch           (sq_epoch),
      .i_sq_cqid            (i_sq_cqid),
      .i_sq_fenced          (i_sq_fenced),
      .i_gfence_acked       (i_gfence_acked),
      .i_cause_status       ('0),
      .i_abt_valid          (i_abt_valid),
      .o_abt_ready          (abt_ready),
      .i_abt_tag            (i_abt_tag),
      .i_abt_gen            (i_abt_gen),
      .i_abt_cause          (i_abt_cause),
      .i_walk_start         (i_walk_start),
      .i_walk_sqid          (i_walk_sqid),
      .i_walk_find          (i_walk_find),
      .i_walk_cid           (walk_cid),
      .i_walk_cause         (i_walk_cause),
      .o_walk_done          (walk_done),
      .o_walk_found         (walk_found),
      .i_de_hold            (i_de_hold),
      .i_done_hold          (i_done_hold),
      .i_silent             (i_silent),
      .i_clear              (i_clear),
      .o_clear_done         (),
      .o_q_live             (),
      .o_q_wdg_live         (),
      .o_q_cpl_valid        (),
      .o_q_cpl_sqid         (),
      .o_table_empty        (),
      .o_drop_ins           (),
      .o_drop_valid         (),
      .o_drop_kind          (),
      .o_abort_emit         (),
      .o_evt_ins_fence_valid(),
      .o_evt_ins_fence_sqid (),
      .o_evt_bind_valid     (),
      .o_evt_bind_tag       (),
      .o_evt_bind_gen       (),
      .o_evt_bind_de        ()
  );

  // start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // requests hold until taken
  logic                                                                               ins_wait_r;
  logic [              QID_W+FV_CID_W+FV_EPOCH_W:0]                                   ins_data_r;
  logic [                               NUM_DE-1:0]                                   desc_wait_r;
  logic [                               NUM_DE-1:0][TAG_W+GEN_W+QID_W+FV_EPOCH_W-1:0] desc_data_r;
  logic [                               NUM_DE-1:0]                                   edone_wait_r;
  logic [                               NUM_DE-1:0][                 TAG_W+GEN_W+1:0] edone_data_r;
  logic                                                                               cpl_wait_r;
  logic [TAG_W+GEN_W+QID_W+FV_CID_W+FV_EPOCH_W-1:0]                                   cpl_data_r;
  logic                                                                               abt_wait_r;
  logic [                          TAG_W+GEN_W+2:0]                                   abt_data_r;

  always_ff @(posedge i_clk) begin
    ins_wait_r   <= i_rst_n && i_ins_valid && !ins_ready;
    desc_wait_r  <= {NUM_DE{i_rst_n}} & i_desc_valid & ~desc_ready;
    edone_wait_r <= {NUM_DE{i_rst_n}} & i_edone_valid & ~edone_ready;
    cpl_wait_r   <= i_rst_n && i_cpl_valid && !cpl_ready;
    abt_wait_r   <= i_rst_n && i_abt_valid && !abt_ready;
    ins_data_r   <= {i_ins_sqid, i_ins_cid, i_ins_epoch, i_ins_aer};
    for (int d = 0; d < NUM_DE; d++) begin
      desc_data_r[d]  <= {i_desc_tag[d], i_desc_gen[d], i_desc_sqid[d], i_desc_epoch[d]};
      edone_data_r[d] <= {i_edone_tag[d], i_edone_gen[d], i_edone_flushed[d], i_edone_err[d]};
    end
    cpl_data_r <= {i_cpl_tag, i_cpl_gen, i_cpl_sqid, i_cpl_cid, i_cpl_epoch};
    abt_data_r <= {i_abt_tag, i_abt_gen, i_abt_cause};
  end

  logic [NUM_DE-1:0] desc_held;
  logic [NUM_DE-1:0] edone_held;

  always_comb begin
    for (int d = 0; d < NUM_DE; d++) begin
      desc_held[d] = !desc_wait_r[d] || (i_desc_valid[d]
          && desc_data_r[d] == {i_desc_tag[d], i_desc_gen[d], i_desc_sqid[d], i_desc_epoch[d]});
      edone_held[d] = !edone_wait_r[d] || (i_edone_valid[d]
          && edone_data_r[d] == {i_edone_tag[d], i_edone_gen[d], i_edone_flushed[d],
                                 i_edone_err[d]});
    end
  end

  a_ins_held :
  assume property (@(posedge i_clk) !i_rst_n || !ins_wait_r
      || (i_ins_valid && ins_data_r == {i_ins_sqid, i_ins_cid, i_ins_epoch, i_ins_aer}));
  a_desc_held :
  assume property (@(posedge i_clk) !i_rst_n || desc_held == '1);
  a_edone_held :
  assume property (@(posedge i_clk) !i_rst_n || edone_held == '1);
  a_cpl_held :
  assume property (@(posedge i_clk) !i_rst_n || !cpl_wait_r || (i_cpl_valid
      && cpl_data_r == {i_cpl_tag, i_cpl_gen, i_cpl_sqid, i_cpl_cid, i_cpl_epoch}));
  a_abt_held :
  assume property (@(posedge i_clk) !i_rst_n || !abt_wait_r
      || (i_abt_valid && abt_data_r == {i_abt_tag, i_abt_gen, i_abt_cause}));

  // Each engine reports only descriptors it holds, with their generation, and
  // holds none when the table is cleared.
  logic [NUM_DE-1:0][NUM_TAGS-1:0][BURST_CNT_W-1:0] engine_count_r;
  logic [NUM_DE-1:0][NUM_TAGS-1:0][BURST_CNT_W-1:0] engine_count_nxt;
  logic [NUM_DE-1:0][NUM_TAGS-1:0][      GEN_W-1:0] engine_gen_r;
  logic [NUM_DE-1:0]                                edone_legal;

  always_comb begin
    engine_count_nxt = engine_count_r;
    for (int d = 0; d < NUM_DE; d++) begin
      if (edesc_valid[d] && i_edesc_ready[d]) begin
        engine_count_nxt[d][edesc_tag[d]] = engine_count_nxt[d][edesc_tag[d]] + 1'b1;
      end
      if (i_edone_valid[d] && edone_ready[d]) begin
        engine_count_nxt[d][i_edone_tag[d]] = engine_count_nxt[d][i_edone_tag[d]] - 1'b1;
      end
      edone_legal[d] = !i_edone_valid[d] || (engine_count_r[d][i_edone_tag[d]] != '0
          && i_edone_gen[d] == engine_gen_r[d][i_edone_tag[d]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_count_r <= '0;
    end else begin
      engine_count_r <= engine_count_nxt;
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (edesc_valid[d] && i_edesc_ready[d]) begin
        engine_gen_r[d][edesc_tag[d]] <= edesc_gen[d];
      end
    end
  end

  a_edone_legal :
  assume property (@(posedge i_clk) !i_rst_n || edone_legal == '1);
  a_clear_drained :
  assume property (@(posedge i_clk) !i_rst_n || !i_clear || engine_count_r == '0);

  // one walk per slot at a time, and none across a clear
  logic [NUM_WALK-1:0] walk_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      walk_busy_r <= '0;
    end else begin
      walk_busy_r <= (walk_busy_r & ~walk_done) | i_walk_start;
    end
  end

  a_walk_one :
  assume property (@(posedge i_clk) !i_rst_n || (i_walk_start & walk_busy_r) == '0);
  a_walk_clear :
  assume property (@(posedge i_clk) !i_rst_n || !i_clear || i_walk_start == '0);

  // The table is cleared only in silent mode, which ends two cycles after the
  // clear.
  logic silent_r;
  logic clear_r;
  logic clear_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silent_r  <= 1'b0;
      clear_r   <= 1'b0;
      clear_q_r <= 1'b0;
    end else begin
      silent_r  <= i_silent;
      clear_r   <= i_clear;
      clear_q_r <= clear_r;
    end
  end

  a_clear_silent :
  assume property (@(posedge i_clk) !i_rst_n || !i_clear || (i_silent && silent_r && !clear_r));
  a_silent_end :
  assume property (@(posedge i_clk) !i_rst_n || !silent_r || i_silent || clear_q_r);

  // Lemmas for the induction. They tie the RAMs, the free-tag queue, the
  // engine buffers and the walk cursors to the reference state of the
  // property module, which is all the state that outlives the pipeline.
  localparam int DYN_W = 1 + 2 + 1 + DE_W + BURST_CNT_W + 1 + STATUS_W;
  localparam int COUNT_LSB = STATUS_W + 1;
  localparam int DE_LSB = COUNT_LSB + BURST_CNT_W;
  localparam int BOUND_BIT = DE_LSB + DE_W;
  localparam int PHASE_LSB = BOUND_BIT + 1;
  localparam int LIVE_BIT = PHASE_LSB + 2;
  localparam int STATIC_W = QID_W + CID_W + EPOCH_W + GEN_W + 1;
  localparam int ENTRY_W = TAG_W + GEN_W;
  localparam int EDESC_W = TAG_W + GEN_W + DESC_W;
  localparam int AHEAD_DEPTH = 3;
  localparam int EDESC_DEPTH = 2;
  localparam logic [TAG_CNT_W-1:0] ALL_TAGS = TAG_CNT_W'(NUM_TAGS);
  localparam int POS_W = TAG_CNT_W + 1;
  localparam int COUNT_SUM_W = BURST_CNT_W + 2;
  localparam int SUM_W = BURST_CNT_W + DE_W + 1;

  // reference state
  logic [ NUM_TAGS-1:0]                                 ref_live;
  logic [ NUM_TAGS-1:0]                                 ref_used;
  logic [ NUM_TAGS-1:0][    QID_W-1:0]                  ref_sqid;
  logic [ NUM_TAGS-1:0][    GEN_W-1:0]                  ref_gen;
  logic [ NUM_TAGS-1:0][TAG_CNT_W-1:0]                  ref_rank;
  logic [    NUM_Q-1:0][TAG_CNT_W-1:0]                  ref_count;
  logic [TAG_CNT_W-1:0]                                 ref_fill;
  logic [ NUM_TAGS-1:0][    TAG_W-1:0]                  ref_free;
  logic [    TAG_W-1:0]                                 ref_free_head;
  logic [TAG_CNT_W-1:0]                                 ref_free_count;
  logic [   NUM_DE-1:0][ NUM_TAGS-1:0][BURST_CNT_W-1:0] ref_burst;
  logic [ NUM_TAGS-1:0][    SUM_W-1:0]                  ref_bursts;
  logic                                                 ref_done_q;
  logic [     DE_W-1:0]                                 ref_done_de;
  logic [    TAG_W-1:0]                                 ref_done_tag;
  logic [ NUM_WALK-1:0]                                 ref_walk_active;
  logic [ NUM_WALK-1:0][    QID_W-1:0]                  ref_walk_sqid;
  logic [ NUM_WALK-1:0]                                 ref_walk_find;
  logic [ NUM_WALK-1:0][ NUM_TAGS-1:0]                  ref_member;
  logic [ NUM_WALK-1:0][ NUM_TAGS-1:0]                  ref_visited;

  assign ref_live        = u_tag.u_props.live_r;
  assign ref_used        = u_tag.u_props.used_r;
  assign ref_sqid        = u_tag.u_props.sqid_r;
  assign ref_gen         = u_tag.u_props.gen_r;
  assign ref_rank        = u_tag.u_props.rank_r;
  assign ref_count       = u_tag.u_props.count_r;
  assign ref_fill        = u_tag.u_props.fill_r;
  assign ref_free        = u_tag.u_props.free_r;
  assign ref_free_head   = u_tag.u_props.free_head_r;
  assign ref_free_count  = u_tag.u_props.free_count_r;
  assign ref_burst       = u_tag.u_props.burst_r;
  assign ref_bursts      = u_tag.u_props.bursts;
  assign ref_done_q      = u_tag.u_props.done_q_r;
  assign ref_done_de     = u_tag.u_props.done_q_de_r;
  assign ref_done_tag    = u_tag.u_props.done_q_tag_r;
  assign ref_walk_active = u_tag.u_props.walk_active_r;
  assign ref_walk_sqid   = u_tag.u_props.walk_sqid_r;
  assign ref_walk_find   = u_tag.u_props.walk_find_r;
  assign ref_member      = u_tag.u_props.member_r;
  assign ref_visited     = u_tag.u_props.visited_r;

  // insert in stage 2
  logic transit;
  logic transit_fill;
  logic transit_queue;
  logic transit_ok;
  logic cleared_ok;

  assign transit = u_tag.ins_s2_ok_r;
  assign transit_fill = transit && ref_fill != ALL_TAGS;
  assign transit_queue = transit && ref_fill == ALL_TAGS;
  assign transit_ok = ref_fill <= ALL_TAGS && (!transit || u_tag.ins_s2_valid_r)
      && u_tag.u_free.fill_r == ref_fill + TAG_CNT_W'(transit_fill) && (!transit_fill
      || (u_tag.ins_s2_tag_r == ref_fill[TAG_W-1:0] && u_tag.ins_s2_gen_r == '0));

  // nothing is handed out between a clear and the end of silent mode
  assign cleared_ok = !(clear_r || clear_q_r) || (!(clear_r && clear_q_r) && silent_r
      && u_tag.u_free.fill_r == '0 && ref_fill == '0 && !transit);

  `SQS_FV_CHECK(5, l_transit, transit_ok)
  `SQS_FV_CHECK(5, l_cleared, cleared_ok)
  `SQS_FV_CHECK(5, l_silent,
                u_tag.u_arb.silent_r == silent_r && u_tag.u_props.silent_q_r == silent_r)

  // free-tag queue, oldest first: the insert in stage 2, the read-ahead
  // buffer, the read in flight, then the RAM
  logic [ NUM_TAGS-1:0][TAG_W-1:0] seq_tag;
  logic [ NUM_TAGS-1:0][GEN_W-1:0] seq_gen;
  logic [ NUM_TAGS-1:0]            seq_ok;
  logic [TAG_CNT_W-1:0]            ahead_count;
  logic [TAG_CNT_W-1:0]            stored;
  logic                            pending;
  logic                            free_len_ok;
  logic                            free_count_ok;
  logic                            free_ptrs_ok;

  assign ahead_count = TAG_CNT_W'(u_tag.u_free.u_ahead.count_r);
  assign stored = u_tag.u_free.stored_r;
  assign pending = u_tag.u_free.pending_r;

  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      logic [ENTRY_W-1:0] entry;
      logic [  POS_W-1:0] pos;
      logic [  POS_W-1:0] ahead_pos;
      logic [  TAG_W-1:0] ram_pos;
      pos = POS_W'(i) - POS_W'(transit_queue);
      ahead_pos = POS_W'(u_tag.u_free.u_ahead.rd_ptr_r) + pos;
      if (ahead_pos >= POS_W'(AHEAD_DEPTH)) begin
        ahead_pos = ahead_pos - POS_W'(AHEAD_DEPTH);
      end
      ram_pos = u_tag.u_free.rd_ptr_r + TAG_W'(pos - POS_W'(ahead_count) - POS_W'(pending));
      if (transit_queue && i == 0) begin
        entry = {u_tag.ins_s2_tag_r, u_tag.ins_s2_gen_r};
      end else if (pos < POS_W'(ahead_count)) begin
        entry = u_tag.u_free.u_ahead.mem_r[ahead_pos[1:0]];
      end else if (pending && pos == POS_W'(ahead_count)) begin
        entry = u_tag.u_free.u_ram.g_flop.rd_data_r;
      end else begin
        entry = u_tag.u_free.u_ram.g_flop.mem_r[ram_pos];
      end
      seq_tag[i] = entry[ENTRY_W-1:GEN_W];
      seq_gen[i] = entry[GEN_W-1:0];
      seq_ok[i] = TAG_CNT_W'(i) >= ref_free_count
          || (seq_tag[i] == ref_free[TAG_W'(ref_free_head+TAG_W'(i))]
          && seq_gen[i] == ref_gen[seq_tag[i]] + 1'b1);
    end
  end

  assign free_len_ok = ref_free_count
      == TAG_CNT_W'(transit_queue) + ahead_count + TAG_CNT_W'(pending) + stored;
  assign free_count_ok = POS_W'(ref_free_count) + POS_W'($countones(ref_live)) == POS_W'(ref_fill);
  assign free_ptrs_ok = stored <= ALL_TAGS
      && u_tag.u_free.wr_ptr_r == TAG_W'(u_tag.u_free.rd_ptr_r + stored)
      && POS_W'(ahead_count) + POS_W'(pending) <= POS_W'(AHEAD_DEPTH)
      && (!pending || u_tag.u_free.u_ahead.push_ready_r);

  `SQS_FV_CHECK(5, l_free_len, free_len_ok)
  `SQS_FV_CHECK(5, l_free_count, free_count_ok)
  `SQS_FV_CHECK(5, l_free_seq, seq_ok == '1)
  `SQS_FV_CHECK(5, l_free_ptrs, free_ptrs_ok)

  // records and links
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
    logic [      DYN_W-1:0] dyn;
    logic [   STATIC_W-1:0] rec_static;
    logic [      TAG_W-1:0] next;
    logic [      TAG_W-1:0] prev;
    logic                   written;
    logic                   in_stage2;
    logic [      QID_W-1:0] sqid;
    logic [BURST_CNT_W-1:0] count;
    logic [            1:0] phase;
    logic                   bound;
    logic [       DE_W-1:0] de;
    logic [  TAG_CNT_W-1:0] free_hits;
    logic                   rec_live_ok;
    logic                   rec_ok;
    logic                   next_ok;
    logic                   prev_ok;
    logic                   once_ok;

    assign dyn = u_tag.u_mem.u_dyn.lvt_r[t] ? u_tag.u_mem.u_dyn.u_copy1.g_flop.mem_r[t]
        : u_tag.u_mem.u_dyn.u_copy0.g_flop.mem_r[t];
    assign next = u_tag.u_mem.u_next.lvt_r[t] ? u_tag.u_mem.u_next.u_copy1.g_flop.mem_r[t]
        : u_tag.u_mem.u_next.u_copy0.g_flop.mem_r[t];
    assign prev = u_tag.u_mem.u_prev.lvt_r[t] ? u_tag.u_mem.u_prev.u_copy1.g_flop.mem_r[t]
        : u_tag.u_mem.u_prev.u_copy0.g_flop.mem_r[t];
    assign rec_static = u_tag.u_mem.u_static.g_flop.mem_r[t];
    assign written = TAG_CNT_W'(t) < u_tag.u_free.fill_r;
    assign in_stage2 = transit && u_tag.ins_s2_tag_r == TAG_W'(t);
    assign sqid = ref_sqid[t];
    assign count = dyn[COUNT_LSB+:BURST_CNT_W];
    assign phase = dyn[PHASE_LSB+:2];
    assign bound = dyn[BOUND_BIT];
    assign de = dyn[DE_LSB+:DE_W];

    always_comb begin
      free_hits = '0;
      for (int i = 0; i < NUM_TAGS; i++) begin
        free_hits += TAG_CNT_W'(TAG_CNT_W'(i) < ref_free_count
            && ref_free[TAG_W'(ref_free_head+TAG_W'(i))] == TAG_W'(t));
      end
    end

    assign rec_live_ok = !written || in_stage2 || dyn[LIVE_BIT] == ref_live[t];
    assign rec_ok = !ref_live[t] || (written && !in_stage2
        && rec_static[STATIC_W-1-:QID_W] == sqid && rec_static[1+:GEN_W] == ref_gen[t]
        && SUM_W'(count) == ref_bursts[t] && (count == '0 || (bound && ref_burst[de][t] == count))
        && (phase == PH_QUEUED ? count == '0 && !bound : phase == PH_ACTIVE ? bound : count != '0));
    assign next_ok = !ref_live[t] || ref_rank[t] + 1'b1 == ref_count[sqid] || (ref_live[next]
        && ref_sqid[next] == sqid && ref_rank[next] == ref_rank[t] + 1'b1);
    assign prev_ok = !ref_live[t] || ref_rank[t] == '0 || (ref_live[prev]
        && ref_sqid[prev] == sqid && ref_rank[prev] + 1'b1 == ref_rank[t]);

    // every tag handed out since the clear is live or queued, exactly once
    assign once_ok = (TAG_CNT_W'(t) < ref_fill) ? TAG_CNT_W'(ref_live[t]) + free_hits == 1
        : !ref_live[t] && free_hits == '0;

    `SQS_FV_CHECK(2, l_rec_live, rec_live_ok)
    `SQS_FV_CHECK(2, l_rec, rec_ok)
    `SQS_FV_CHECK(2, l_next, next_ok)
    `SQS_FV_CHECK(2, l_prev, prev_ok)
    `SQS_FV_CHECK(2, l_tag_once, once_ok)
    `SQS_FV_CHECK(2, l_used, ref_used[t] == (TAG_CNT_W'(t) < ref_fill))
    `SQS_FV_CHECK(2, l_rank, !ref_live[t] || ref_rank[t] < ref_count[sqid])

    for (genvar u = t + 1; u < NUM_TAGS; u++) begin : g_other
      `SQS_FV_CHECK(
          2, l_rank_unique,
          !(ref_live[t] && ref_live[u] && ref_sqid[t] == ref_sqid[u] && ref_rank[t] == ref_rank[u]))
    end

    for (genvar d = 0; d < NUM_DE; d++) begin : g_engine
      `SQS_FV_CHECK(
          2, l_burst_live,
          ref_burst[d][t] == '0 || (ref_live[t] && ref_bursts[t] == SUM_W'(ref_burst[d][t])))
    end
  end

  // queue lengths
  for (genvar q = 0; q < NUM_Q; q++) begin : g_queue
    logic [TAG_CNT_W-1:0] members;

    always_comb begin
      members = '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        members += TAG_CNT_W'(ref_live[t] && ref_sqid[t] == QID_W'(q));
      end
    end

    `SQS_FV_CHECK(2, l_queue_count, members == ref_count[q])
  end

  // done report in stage 2
  logic done_q_ok;

  assign done_q_ok = ref_done_q == (u_tag.u_decide.s2_valid_r && u_tag.u_props.i_s2_done)
      && (!ref_done_q || (u_tag.u_decide.s2_tag_r == ref_done_tag && u_tag.u_decide.s2_de_r == ref_done_de
      && u_tag.u_decide.s2_gen_r == ref_gen[ref_done_tag] && ref_burst[ref_done_de][ref_done_tag] != '0));

  `SQS_FV_CHECK(4, l_done_q, done_q_ok)

  // Room is reserved a cycle ahead, so every room flag already counts the
  // operation in stage 2.
  logic s2_desc;
  logic s2_done;
  logic room_cpl_ok;

  assign s2_desc = u_tag.u_decide.s2_valid_r && u_tag.u_props.i_s2_desc;
  assign s2_done = u_tag.u_decide.s2_valid_r && u_tag.u_props.i_s2_done;
  assign room_cpl_ok = (!u_tag.u_cpl.norm_room_r
      || 3'(u_tag.u_cpl.norm_count) + 3'(u_tag.norm_reserved) < 3'd3)
      && (!u_tag.u_cpl.abort_room_r
      || (3'(u_tag.u_cpl.abort_count) + 3'(u_tag.abort_reserved) < 3'd3
      && 3'(u_tag.u_cpl.rel_count) + 3'(u_tag.abort_reserved) < 3'd3));

  `SQS_FV_CHECK(4, l_room_cpl, room_cpl_ok)

  // descriptors buffered for the engines and held by them
  for (genvar d = 0; d < NUM_DE; d++) begin : g_engine
    logic [            1:0]            count;
    logic [EDESC_DEPTH-1:0][TAG_W-1:0] entry_tag;
    logic [EDESC_DEPTH-1:0][GEN_W-1:0] entry_gen;
    logic                              room_ok;

    assign count = u_tag.g_de[d].u_edesc.count_r;

    always_comb begin
      for (int i = 0; i < EDESC_DEPTH; i++) begin
        logic [EDESC_W-1:0] entry;
        entry = u_tag.g_de[d].u_edesc.mem_r[u_tag.g_de[d].u_edesc.rd_ptr_r+1'(i)];
        entry_tag[i] = entry[EDESC_W-1-:TAG_W];
        entry_gen[i] = entry[EDESC_W-TAG_W-1-:GEN_W];
      end
    end

    assign room_ok = (!u_tag.u_arb.edesc_room_r[d]
        || 3'(count) + 3'(s2_desc && u_tag.u_decide.s2_de_r == DE_W'(d)) < 3'd2)
        && (!u_tag.u_arb.done_room_r[d]
        || 3'(u_tag.g_de[d].u_done.count_r) + 3'(s2_done && u_tag.u_decide.s2_de_r == DE_W'(d)) < 3'd2)
        && (!u_tag.u_arb.cancel_room_r
        || 3'(u_tag.g_de[d].u_cancel.count_r) + 3'(u_tag.u_arb.s2_abort_like) < 3'd3);

    `SQS_FV_CHECK(4, l_room_engine, room_ok)

    for (genvar i = 0; i < EDESC_DEPTH; i++) begin : g_entry
      `SQS_FV_CHECK(
          4, l_edesc_entry,
          count <= 2'(i) || (ref_live[entry_tag[i]] && entry_gen[i] == ref_gen[entry_tag[i]]))
    end

    for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
      logic [BURST_CNT_W-1:0] buffered;
      logic                   count_ok;

      always_comb begin
        buffered = '0;
        for (int i = 0; i < EDESC_DEPTH; i++) begin
          buffered += BURST_CNT_W'(count > 2'(i) && entry_tag[i] == TAG_W'(t));
        end
      end

      // the done report in stage 2 has left the engine but not the reference
      assign count_ok = COUNT_SUM_W'(ref_burst[d][t])
          - COUNT_SUM_W'(ref_done_q && ref_done_de == DE_W'(d) && ref_done_tag == TAG_W'(t))
          == COUNT_SUM_W'(engine_count_r[d][t]) + COUNT_SUM_W'(buffered);

      `SQS_FV_CHECK(4, l_engine_count, count_ok)
      `SQS_FV_CHECK(4, l_engine_gen, engine_count_r[d][t] == '0 || engine_gen_r[d][t] == ref_gen[t])
    end
  end

  // walks
  logic walk_step_ok;

  assign walk_step_ok = !(u_tag.u_decide.s2_valid_r && u_tag.u_props.i_s2_walk)
      || (u_tag.u_walk.active_r[u_tag.u_decide.s2_slot_r]
      && u_tag.u_walk.cursor_r[u_tag.u_decide.s2_slot_r] == u_tag.u_decide.s2_tag_r
      && u_tag.u_decide.s2_find_r == u_tag.u_walk.find_r[u_tag.u_decide.s2_slot_r]
      && u_tag.u_decide.s2_sqid_r == u_tag.u_walk.sqid_r[u_tag.u_decide.s2_slot_r]);

  `SQS_FV_CHECK(3, l_walk_step, walk_step_ok)

  for (genvar slot = 0; slot < NUM_WALK; slot++) begin : g_walk
    logic             active;
    logic             done;
    logic [TAG_W-1:0] cursor;
    logic [QID_W-1:0] sqid;
    logic             state_ok;
    logic             cfg_ok;
    logic             cursor_ok;

    assign active = u_tag.u_walk.active_r[slot];
    assign done = u_tag.u_walk.done_r[slot];
    assign cursor = u_tag.u_walk.cursor_r[slot];
    assign sqid = u_tag.u_walk.sqid_r[slot];
    assign state_ok = ref_walk_active[slot] == (active || done) && !(active && done)
        && walk_busy_r[slot] == ref_walk_active[slot];
    assign cfg_ok = (!ref_walk_active[slot] || (sqid == ref_walk_sqid[slot]
        && u_tag.u_walk.find_r[slot] == ref_walk_find[slot]))
        && (!u_tag.u_walk.found_r[slot] || (done && ref_walk_find[slot]));
    assign cursor_ok = !active || (ref_live[cursor] && ref_sqid[cursor] == sqid
        && u_tag.u_walk.at_tail_r[slot] == (cursor == u_tag.u_list.tail_r[sqid]));

    `SQS_FV_CHECK(3, l_walk_state, state_ok)
    `SQS_FV_CHECK(3, l_walk_cfg, cfg_ok)
    `SQS_FV_CHECK(3, l_walk_cursor, cursor_ok)

    for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
      `SQS_FV_CHECK(3, l_walk_visited,
                    !active || !(ref_live[t] && ref_sqid[t] == sqid)
                    || ref_visited[slot][t] == (ref_rank[t] < ref_rank[cursor]))
      `SQS_FV_CHECK(3, l_walk_clean, ref_live[t] || (!ref_visited[slot][t] && !ref_member[slot][t]))
    end
  end

  // cases the checks are about, to show they are reached
  c_normal_end :
  cover property (@(posedge i_clk) i_rst_n && u_tag.norm_push);
  c_abort_end :
  cover property (@(posedge i_clk) i_rst_n && u_tag.abort_push);
  c_cancel :
  cover property (@(posedge i_clk) i_rst_n && u_tag.cancel_push != '0);
  c_silent_aborting :
  cover property (@(posedge i_clk) i_rst_n && i_silent && u_tag.u_decide.s2_valid_r && u_tag.u_decide.dyn_wr
      && u_tag.u_decide.dyn_new.phase == PH_ABORTING && u_tag.u_decide.rec_d.phase != PH_ABORTING);
  c_silent_free :
  cover property (@(posedge i_clk) i_rst_n && i_silent && u_tag.unl_valid);
  c_abort_over_rest :
  cover property (@(posedge i_clk) i_rst_n && abt_ready && u_tag.u_arb.rest_any && u_tag.u_arb.walk_any);
  c_walk_found :
  cover property (@(posedge i_clk) i_rst_n && walk_found != '0);
  c_walk_moved :
  cover property (@(posedge i_clk) i_rst_n && u_tag.unl_valid && !u_tag.unl_tail
      && (u_tag.u_walk.active_r & ~walk_done) != '0
      && u_tag.u_decide.s2_tag_r == u_tag.u_walk.cursor_r[0] && u_tag.u_walk.active_r[0]);
  c_tail_swap :
  cover property (@(posedge i_clk) i_rst_n && u_tag.ins_commit && u_tag.unl_valid && u_tag.unl_tail
      && !u_tag.unl_head && u_tag.ins_s2_sqid_r == u_tag.u_decide.rec_s.sqid);
  c_table_full :
  cover property (@(posedge i_clk) i_rst_n && u_tag.alive_r && !i_silent && !ins_ready);
  c_reuse :
  cover property (@(posedge i_clk) i_rst_n && u_tag.ins_commit && u_tag.ins_s2_gen_r == 4'd1);
  c_clear_live :
  cover property (@(posedge i_clk) i_rst_n && i_clear && ref_live != '0);

endmodule

bind sqs_fifo fv_sqs_fifo #(
    .DEPTH(DEPTH)
) u_fv (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_ptr    (wr_ptr_r),
    .i_rd_ptr    (rd_ptr_r),
    .i_count     (count_r),
    .i_push_ready(push_ready_r),
    .i_pop_valid (pop_valid_r)
);
