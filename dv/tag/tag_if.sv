interface tag_if
  import sqs_pkg::*;
(
    input logic i_clk
);

  logic                                  i_rst_n;

  // insert lane
  logic                                  i_ins_valid;
  logic                                  o_ins_ready;
  logic    [    QID_W-1:0]               i_ins_sqid;
  logic    [    CID_W-1:0]               i_ins_cid;
  logic    [  EPOCH_W-1:0]               i_ins_epoch;
  logic                                  i_ins_aer;
  logic                                  o_ins_rsp_valid;
  logic                                  o_ins_rsp_ok;
  logic    [    TAG_W-1:0]               o_ins_rsp_tag;
  logic    [    GEN_W-1:0]               o_ins_rsp_gen;
  logic    [    QID_W-1:0]               o_ins_rsp_sqid;
  logic    [    CID_W-1:0]               o_ins_rsp_cid;

  // descriptors
  logic    [   NUM_DE-1:0]               i_desc_valid;
  logic    [   NUM_DE-1:0]               o_desc_ready;
  logic    [   NUM_DE-1:0][   TAG_W-1:0] i_desc_tag;
  logic    [   NUM_DE-1:0][   GEN_W-1:0] i_desc_gen;
  logic    [   NUM_DE-1:0][   QID_W-1:0] i_desc_sqid;
  logic    [   NUM_DE-1:0][ EPOCH_W-1:0] i_desc_epoch;
  logic    [   NUM_DE-1:0][  DESC_W-1:0] i_desc_payload;
  logic    [   NUM_DE-1:0]               o_edesc_valid;
  logic    [   NUM_DE-1:0]               i_edesc_ready;
  logic    [   NUM_DE-1:0][   TAG_W-1:0] o_edesc_tag;
  logic    [   NUM_DE-1:0][   GEN_W-1:0] o_edesc_gen;
  logic    [   NUM_DE-1:0][  DESC_W-1:0] o_edesc_payload;

  // done reports
  logic    [   NUM_DE-1:0]               i_edone_valid;
  logic    [   NUM_DE-1:0]               o_edone_ready;
  logic    [   NUM_DE-1:0][   TAG_W-1:0] i_edone_tag;
  logic    [   NUM_DE-1:0][   GEN_W-1:0] i_edone_gen;
  logic    [   NUM_DE-1:0]               i_edone_flushed;
  logic    [   NUM_DE-1:0]               i_edone_err;
  logic    [   NUM_DE-1:0]               o_done_valid;
  logic    [   NUM_DE-1:0]               i_done_ready;
  logic    [   NUM_DE-1:0][   TAG_W-1:0] o_done_tag;
  logic    [   NUM_DE-1:0][   GEN_W-1:0] o_done_gen;
  logic    [   NUM_DE-1:0]               o_done_flushed;
  logic    [   NUM_DE-1:0]               o_done_err;

  // cancels and releases
  logic    [   NUM_DE-1:0]               o_cancel_valid;
  logic    [   NUM_DE-1:0]               i_cancel_ready;
  logic    [   NUM_DE-1:0][   TAG_W-1:0] o_cancel_tag;
  logic    [   NUM_DE-1:0][   GEN_W-1:0] o_cancel_gen;
  logic                                  o_rel_valid;
  logic                                  i_rel_ready;
  logic    [    TAG_W-1:0]               o_rel_tag;
  logic    [    GEN_W-1:0]               o_rel_gen;
  cause_e                                o_rel_cause;

  // completions
  logic                                  i_cpl_valid;
  logic                                  o_cpl_ready;
  logic    [    TAG_W-1:0]               i_cpl_tag;
  logic    [    GEN_W-1:0]               i_cpl_gen;
  logic    [    QID_W-1:0]               i_cpl_sqid;
  logic    [    CID_W-1:0]               i_cpl_cid;
  logic    [  EPOCH_W-1:0]               i_cpl_epoch;
  logic    [ STATUS_W-1:0]               i_cpl_status;
  logic                                  o_cqe_valid;
  logic                                  i_cqe_ready;
  logic    [    QID_W-1:0]               o_cqe_cqid;
  logic    [    QID_W-1:0]               o_cqe_sqid;
  logic    [    CID_W-1:0]               o_cqe_cid;
  logic    [ STATUS_W-1:0]               o_cqe_status;
  logic    [          2:0]               o_cqe_count;

  // queue contexts and firmware table
  qstate_e [    NUM_Q-1:0]               i_sq_state;
  logic    [    NUM_Q-1:0][ EPOCH_W-1:0] i_sq_epoch;
  logic    [    NUM_Q-1:0][   QID_W-1:0] i_sq_cqid;
  logic    [    NUM_Q-1:0]               i_sq_fenced;
  logic                                  i_gfence_acked;
  logic    [NUM_CAUSE-1:0][STATUS_W-1:0] i_cause_status;

  // aborts from event handling
  logic                                  i_abt_valid;
  logic                                  o_abt_ready;
  logic    [    TAG_W-1:0]               i_abt_tag;
  logic    [    GEN_W-1:0]               i_abt_gen;
  cause_e                                i_abt_cause;

  // walks
  logic    [ NUM_WALK-1:0]               i_walk_start;
  logic    [ NUM_WALK-1:0][   QID_W-1:0] i_walk_sqid;
  logic    [ NUM_WALK-1:0]               i_walk_find;
  logic    [ NUM_WALK-1:0][   CID_W-1:0] i_walk_cid;
  cause_e  [ NUM_WALK-1:0]               i_walk_cause;
  logic    [ NUM_WALK-1:0]               o_walk_done;
  logic    [ NUM_WALK-1:0]               o_walk_found;

  // controller and quiesce
  logic    [   NUM_DE-1:0]               i_de_hold;
  logic    [   NUM_DE-1:0]               i_done_hold;
  logic                                  i_silent;
  logic                                  i_clear;
  logic                                  o_clear_done;

  // table view, drops and events
  logic    [    NUM_Q-1:0]               o_q_live;
  logic    [    NUM_Q-1:0]               o_q_wdg_live;
  logic                                  o_q_cpl_valid;
  logic    [    QID_W-1:0]               o_q_cpl_sqid;
  logic                                  o_table_empty;
  logic                                  o_drop_ins;
  logic                                  o_drop_valid;
  drop_e                                 o_drop_kind;
  logic                                  o_abort_emit;
  logic                                  o_evt_ins_fence_valid;
  logic    [    QID_W-1:0]               o_evt_ins_fence_sqid;
  logic                                  o_evt_bind_valid;
  logic    [    TAG_W-1:0]               o_evt_bind_tag;
  logic    [    GEN_W-1:0]               o_evt_bind_gen;
  logic    [     DE_W-1:0]               o_evt_bind_de;

endinterface
