module sqs_eru
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4 firmware port
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,
    output logic        o_fw_irq,

    // host register writes
    input  logic        i_hreg_valid,
    output logic        o_hreg_ready,
    input  logic [ 7:0] i_hreg_addr,
    input  logic [31:0] i_hreg_data,

    // controller status
    output logic       o_csts_rdy,
    output logic       o_csts_cfs,
    output logic [1:0] o_csts_shst,
    output logic       o_csts_nssro,

    // function level reset
    input  logic i_flr_req,
    output logic o_flr_ack,

    // fetch: insert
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

    // fetch: queue control and fences
    output logic                   o_qctl_valid,
    input  logic                   i_qctl_ready,
    output qctl_op_e               o_qctl_op,
    output logic     [  QID_W-1:0] o_qctl_qid,
    output logic     [EPOCH_W-1:0] o_qctl_epoch,
    input  logic                   i_fack_valid,
    output logic                   o_fack_ready,
    input  logic     [  QID_W-1:0] i_fack_qid,
    output logic                   o_gfence,
    input  logic                   i_gfence_ack,

    // admin queue
    output logic [63:0] o_adm_sq_base,
    output logic [11:0] o_adm_sq_size,
    output logic [63:0] o_adm_cq_base,
    output logic [11:0] o_adm_cq_size,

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

    // quiesce and reset, per engine
    output logic [NUM_ENG-1:0] o_qsc_req,
    input  logic [NUM_ENG-1:0] i_qsc_ack,
    output logic [NUM_ENG-1:0] o_erst_req,
    input  logic [NUM_ENG-1:0] i_erst_done,

    // axi taps, per engine
    input logic [NUM_ENG-1:0]               i_tap_arvalid,
    input logic [NUM_ENG-1:0]               i_tap_arready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_arid,
    input logic [NUM_ENG-1:0]               i_tap_rvalid,
    input logic [NUM_ENG-1:0]               i_tap_rready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_rid,
    input logic [NUM_ENG-1:0]               i_tap_rlast,
    input logic [NUM_ENG-1:0][         1:0] i_tap_rresp,
    input logic [NUM_ENG-1:0]               i_tap_awvalid,
    input logic [NUM_ENG-1:0]               i_tap_awready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_awid,
    input logic [NUM_ENG-1:0]               i_tap_wvalid,
    input logic [NUM_ENG-1:0]               i_tap_wready,
    input logic [NUM_ENG-1:0]               i_tap_wlast,
    input logic [NUM_ENG-1:0][  STRB_W-1:0] i_tap_wstrb,
    input logic [NUM_ENG-1:0]               i_tap_bvalid,
    input logic [NUM_ENG-1:0]               i_tap_bready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_bid,
    input logic [NUM_ENG-1:0][         1:0] i_tap_bresp,

    // parity flags
    input logic [NUM_PAR-1:0] i_par_err,

    // queue manager: hardware queue commands and their done entries
    input  logic                       i_hcmd_valid,
    output logic                       o_hcmd_ready,
    input  fw_op_e                     i_hcmd_op,
    input  logic       [HTICKET_W-1:0] i_hcmd_ticket,
    input  logic       [    QID_W-1:0] i_hcmd_sqid,
    input  logic       [    QID_W-1:0] i_hcmd_cqid,
    output logic                       o_hdone_valid,
    input  logic                       i_hdone_ready,
    output logic       [HTICKET_W-1:0] o_hdone_ticket,
    output fw_op_e                     o_hdone_op,
    output fw_result_e                 o_hdone_result,
    output logic       [    QID_W-1:0] o_hdone_qid,

    // queue manager: controller view
    output ctrl_state_e             o_ctrl_state,
    output logic                    o_q_clear,
    output logic        [NUM_Q-1:0] o_cq_busy,

    // queue manager: completions dropped after o_cqe
    input logic             i_cqe_drop_valid,
    input logic [QID_W-1:0] i_cqe_drop_cqid,

    // queue manager: containment and function events
    input  logic [NUM_Q-1:0] i_contain_mask,
    output logic             o_fevt_valid,
    input  logic             i_fevt_ready,
    output logic [QID_W-1:0] o_fevt_qid,

    // queue manager: event stream, one entry per log entry
    output logic                  o_evs_valid,
    output ev_class_e             o_evs_class,
    output severity_e             o_evs_sev,
    output logic                  o_evs_func,
    output logic      [      4:0] o_evs_src,
    output logic                  o_evs_qid_valid,
    output logic      [QID_W-1:0] o_evs_qid,
    output logic                  o_evs_tag_valid,
    output logic      [TAG_W-1:0] o_evs_tag
);

  // queue context view
  qstate_e     [    NUM_Q-1:0]               sq_state;
  logic        [    NUM_Q-1:0][ EPOCH_W-1:0] sq_epoch;
  logic        [    NUM_Q-1:0][   QID_W-1:0] sq_cqid;
  logic        [    NUM_Q-1:0]               sq_fenced;
  qstate_e     [    NUM_Q-1:0]               cq_state;
  logic        [    NUM_Q-1:0]               cq_busy;
  logic                                      cq_any_busy;
  logic                                      qctl_space;
  logic                                      ctx_busy;

  // queue commands from teardown
  logic                                      cre_sq_valid;
  logic        [    QID_W-1:0]               cre_sq_sqid;
  logic        [    QID_W-1:0]               cre_sq_cqid;
  logic                                      cre_cq_valid;
  logic        [    QID_W-1:0]               cre_cq_cqid;
  logic                                      del_sq_start_valid;
  logic        [    QID_W-1:0]               del_sq_start_sqid;
  logic                                      del_sq_end_valid;
  logic        [    QID_W-1:0]               del_sq_end_sqid;
  logic                                      del_cq_valid;
  logic        [    QID_W-1:0]               del_cq_cqid;

  // walks
  logic        [ NUM_WALK-1:0]               walk_start;
  logic        [ NUM_WALK-1:0][   QID_W-1:0] walk_sqid;
  logic        [ NUM_WALK-1:0]               walk_find;
  logic        [ NUM_WALK-1:0][   CID_W-1:0] walk_cid;
  cause_e      [ NUM_WALK-1:0]               walk_cause;
  logic        [ NUM_WALK-1:0]               walk_done;
  logic        [ NUM_WALK-1:0]               walk_found;

  // table view
  logic        [    NUM_Q-1:0]               q_live;
  logic        [    NUM_Q-1:0]               q_wdg_live;
  logic                                      q_cpl_valid;
  logic        [    QID_W-1:0]               q_cpl_sqid;
  logic                                      table_empty;
  logic                                      clear_done;
  logic        [          2:0]               unused_cqe_count;
  logic        [    NUM_Q-1:0]               tag_sq_ins_busy;
  logic        [    NUM_Q-1:0]               tag_sq_cpl_busy;
  logic                                      tag_cpl_busy;

  // tag requests from event handling
  logic                                      abt_valid;
  logic                                      abt_ready;
  logic        [    TAG_W-1:0]               abt_tag;
  logic        [    GEN_W-1:0]               abt_gen;
  cause_e                                    abt_cause;

  // drops and protocol events from the table
  logic                                      drop_ins;
  logic                                      drop_valid;
  drop_e                                     drop_kind;
  logic                                      drop_fack;
  logic                                      abort_emit;
  logic                                      evt_ins_fence_valid;
  logic        [    QID_W-1:0]               evt_ins_fence_sqid;
  logic                                      evt_bind_valid;
  logic        [    TAG_W-1:0]               evt_bind_tag;
  logic        [    GEN_W-1:0]               evt_bind_gen;
  logic        [     DE_W-1:0]               evt_bind_de;

  // controller sequencing
  logic                                      silent;
  logic                                      tbl_clear;
  logic                                      q_clear;
  logic                                      adm_load;
  logic                                      resetting;
  logic                                      gfence_acked;
  logic                                      quiesce_all;
  logic                                      reset_seq;
  logic                                      reset_seq_done;
  logic                                      all_drained;
  ctrl_state_e                               ctrl_state;
  logic                                      fatal;
  logic                                      fatal_raised;

  // engine reset from teardown
  logic                                      eng_rst_valid;
  logic                                      eng_rst_ready;
  logic        [     DE_W-1:0]               eng_rst_de;
  logic                                      eng_rst_done;
  logic        [   NUM_DE-1:0]               de_hold;
  logic        [   NUM_DE-1:0]               desc_hold;
  logic        [   NUM_DE-1:0]               edone_hold;
  logic                                      bind_hold;
  logic        [  NUM_ENG-1:0]               eng_busy;
  logic        [  NUM_ENG-1:0]               eng_progress;
  logic                                      evt_qsc_timeout_valid;
  logic        [    ENG_W-1:0]               evt_qsc_timeout_eng;
  logic                                      evt_done_busy_valid;
  logic                                      evt_done_busy_pend;
  logic        [     DE_W-1:0]               evt_done_busy_de;
  logic        [    TAG_W-1:0]               evt_done_busy_tag;
  logic        [    GEN_W-1:0]               evt_done_busy_gen;

  // queue faults
  logic        [    NUM_Q-1:0]               qfault_pend;
  logic                                      qfault_take;
  logic        [    QID_W-1:0]               qfault_qid;

  // firmware command and done streams
  logic                                      cmd_valid;
  logic                                      cmd_ready;
  fw_op_e                                    cmd_op;
  logic        [ TICKET_W-1:0]               cmd_ticket;
  logic        [QID_ARG_W-1:0]               cmd_sqid;
  logic        [QID_ARG_W-1:0]               cmd_cqid;
  logic        [    CID_W-1:0]               cmd_cid;
  logic        [          3:0]               cmd_eng;
  logic                                      cmd_stale;
  logic                                      fwdone_valid;
  logic                                      fwdone_ready;
  logic        [ TICKET_W-1:0]               fwdone_ticket;
  fw_op_e                                    fwdone_op;
  fw_result_e                                fwdone_result;
  logic        [QID_ARG_W-1:0]               fwdone_qid;
  logic        [          3:0]               fwdone_free;

  // firmware tables and timeouts
  logic        [NUM_CAUSE-1:0][STATUS_W-1:0] cause_status;
  severity_e   [NUM_CLASS-1:0]               severity;
  logic        [TIMEOUT_W-1:0]               shn_timeout;
  logic        [TIMEOUT_W-1:0]               qsc_timeout;
  logic        [TIMEOUT_W-1:0]               eng_wdg_timeout;
  logic        [TIMEOUT_W-1:0]               q_wdg_timeout;

  // event log window
  logic        [LOG_PTR_W-1:0]               log_raddr;
  logic        [         63:0]               log_rdata;
  logic        [  LOG_PTR_W:0]               log_wptr;
  logic        [    CNT_W-1:0]               log_lost_count;
  logic        [    CNT_W-1:0]               evt_count;
  logic                                      evt_logged;

  // in-flight table
  sqs_tag u_tag (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ins_valid          (i_ins_valid),
      .o_ins_ready          (o_ins_ready),
      .i_ins_sqid           (i_ins_sqid),
      .i_ins_cid            (i_ins_cid),
      .i_ins_epoch          (i_ins_epoch),
      .i_ins_aer            (i_ins_aer),
      .o_ins_rsp_valid      (o_ins_rsp_valid),
      .o_ins_rsp_ok         (o_ins_rsp_ok),
      .o_ins_rsp_tag        (o_ins_rsp_tag),
      .o_ins_rsp_gen        (o_ins_rsp_gen),
      .o_ins_rsp_sqid       (o_ins_rsp_sqid),
      .o_ins_rsp_cid        (o_ins_rsp_cid),
      .i_desc_valid         (i_desc_valid),
      .o_desc_ready         (o_desc_ready),
      .i_desc_tag           (i_desc_tag),
      .i_desc_gen           (i_desc_gen),
      .i_desc_sqid          (i_desc_sqid),
      .i_desc_epoch         (i_desc_epoch),
      .i_desc_payload       (i_desc_payload),
      .o_edesc_valid        (o_edesc_valid),
      .i_edesc_ready        (i_edesc_ready),
      .o_edesc_tag          (o_edesc_tag),
      .o_edesc_gen          (o_edesc_gen),
      .o_edesc_payload      (o_edesc_payload),
      .i_edone_valid        (i_edone_valid),
      .o_edone_ready        (o_edone_ready),
      .i_edone_tag          (i_edone_tag),
      .i_edone_gen          (i_edone_gen),
      .i_edone_flushed      (i_edone_flushed),
      .i_edone_err          (i_edone_err),
      .o_done_valid         (o_done_valid),
      .i_done_ready         (i_done_ready),
      .o_done_tag           (o_done_tag),
      .o_done_gen           (o_done_gen),
      .o_done_flushed       (o_done_flushed),
      .o_done_err           (o_done_err),
      .o_cancel_valid       (o_cancel_valid),
      .i_cancel_ready       (i_cancel_ready),
      .o_cancel_tag         (o_cancel_tag),
      .o_cancel_gen         (o_cancel_gen),
      .o_rel_valid          (o_rel_valid),
      .i_rel_ready          (i_rel_ready),
      .o_rel_tag            (o_rel_tag),
      .o_rel_gen            (o_rel_gen),
      .o_rel_cause          (o_rel_cause),
      .i_cpl_valid          (i_cpl_valid),
      .o_cpl_ready          (o_cpl_ready),
      .i_cpl_tag            (i_cpl_tag),
      .i_cpl_gen            (i_cpl_gen),
      .i_cpl_sqid           (i_cpl_sqid),
      .i_cpl_cid            (i_cpl_cid),
      .i_cpl_epoch          (i_cpl_epoch),
      .i_cpl_status         (i_cpl_status),
      .o_cqe_valid          (o_cqe_valid),
      .i_cqe_ready          (i_cqe_ready),
      .o_cqe_cqid           (o_cqe_cqid),
      .o_cqe_sqid           (o_cqe_sqid),
      .o_cqe_cid            (o_cqe_cid),
      .o_cqe_status         (o_cqe_status),
      .o_cqe_count          (unused_cqe_count),
      .i_sq_state           (sq_state),
      .i_sq_epoch           (sq_epoch),
      .i_sq_cqid            (sq_cqid),
      .i_sq_fenced          (sq_fenced),
      .i_gfence_acked       (gfence_acked),
      .i_cause_status       (cause_status),
      .i_abt_valid          (abt_valid),
      .o_abt_ready          (abt_ready),
      .i_abt_tag            (abt_tag),
      .i_abt_gen            (abt_gen),
      .i_abt_cause          (abt_cause),
      .i_walk_start         (walk_start),
      .i_walk_sqid          (walk_sqid),
      .i_walk_find          (walk_find),
      .i_walk_cid           (walk_cid),
      .i_walk_cause         (walk_cause),
      .o_walk_done          (walk_done),
      .o_walk_found         (walk_found),
      .i_de_hold            (desc_hold),
      .i_done_hold          (edone_hold),
      .i_silent             (silent),
      .i_clear              (tbl_clear),
      .o_clear_done         (clear_done),
      .o_q_live             (q_live),
      .o_q_wdg_live         (q_wdg_live),
      .o_q_cpl_valid        (q_cpl_valid),
      .o_q_cpl_sqid         (q_cpl_sqid),
      .o_table_empty        (table_empty),
      .o_sq_ins_busy        (tag_sq_ins_busy),
      .o_sq_cpl_busy        (tag_sq_cpl_busy),
      .o_cpl_busy           (tag_cpl_busy),
      .o_drop_ins           (drop_ins),
      .o_drop_valid         (drop_valid),
      .o_drop_kind          (drop_kind),
      .o_abort_emit         (abort_emit),
      .o_evt_ins_fence_valid(evt_ins_fence_valid),
      .o_evt_ins_fence_sqid (evt_ins_fence_sqid),
      .o_evt_bind_valid     (evt_bind_valid),
      .o_evt_bind_tag       (evt_bind_tag),
      .o_evt_bind_gen       (evt_bind_gen),
      .o_evt_bind_de        (evt_bind_de)
  );

  // queue contexts
  sqs_qctx u_qctx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cre_sq_valid      (cre_sq_valid),
      .i_cre_sq_sqid       (cre_sq_sqid),
      .i_cre_sq_cqid       (cre_sq_cqid),
      .i_cre_cq_valid      (cre_cq_valid),
      .i_cre_cq_cqid       (cre_cq_cqid),
      .i_del_sq_start_valid(del_sq_start_valid),
      .i_del_sq_start_sqid (del_sq_start_sqid),
      .i_del_sq_end_valid  (del_sq_end_valid),
      .i_del_sq_end_sqid   (del_sq_end_sqid),
      .i_del_cq_valid      (del_cq_valid),
      .i_del_cq_cqid       (del_cq_cqid),
      .i_ctrl_clear        (q_clear),
      .i_adm_load          (adm_load),
      .o_qctl_valid        (o_qctl_valid),
      .i_qctl_ready        (i_qctl_ready),
      .o_qctl_op           (o_qctl_op),
      .o_qctl_qid          (o_qctl_qid),
      .o_qctl_epoch        (o_qctl_epoch),
      .o_qctl_space        (qctl_space),
      .i_fack_valid        (i_fack_valid),
      .o_fack_ready        (o_fack_ready),
      .i_fack_qid          (i_fack_qid),
      .o_drop_fack         (drop_fack),
      .o_sq_state          (sq_state),
      .o_sq_epoch          (sq_epoch),
      .o_sq_cqid           (sq_cqid),
      .o_sq_fenced         (sq_fenced),
      .o_cq_state          (cq_state),
      .o_ctx_busy          (ctx_busy),
      .i_cqe_valid         (o_cqe_valid),
      .i_cqe_ready         (i_cqe_ready),
      .i_cqe_cqid          (o_cqe_cqid),
      .i_cqp_bvalid        (i_tap_bvalid[ENG_CQP]),
      .i_cqp_bready        (i_tap_bready[ENG_CQP]),
      .i_cqp_bid           (i_tap_bid[ENG_CQP][QID_W-1:0]),
      .i_cqe_drop_valid    (i_cqe_drop_valid),
      .i_cqe_drop_cqid     (i_cqe_drop_cqid),
      .o_cq_busy           (cq_busy),
      .o_cq_any_busy       (cq_any_busy)
  );

  // controller state machine
  sqs_rst u_rst (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hreg_valid    (i_hreg_valid),
      .o_hreg_ready    (o_hreg_ready),
      .i_hreg_addr     (i_hreg_addr),
      .i_hreg_data     (i_hreg_data),
      .o_csts_rdy      (o_csts_rdy),
      .o_csts_cfs      (o_csts_cfs),
      .o_csts_shst     (o_csts_shst),
      .o_csts_nssro    (o_csts_nssro),
      .i_flr_req       (i_flr_req),
      .o_flr_ack       (o_flr_ack),
      .o_gfence        (o_gfence),
      .i_gfence_ack    (i_gfence_ack),
      .o_gfence_acked  (gfence_acked),
      .o_adm_sq_base   (o_adm_sq_base),
      .o_adm_sq_size   (o_adm_sq_size),
      .o_adm_cq_base   (o_adm_cq_base),
      .o_adm_cq_size   (o_adm_cq_size),
      .o_silent        (silent),
      .o_tbl_clear     (tbl_clear),
      .i_clear_done    (clear_done),
      .o_q_clear       (q_clear),
      .o_adm_load      (adm_load),
      .o_resetting     (resetting),
      .o_quiesce_all   (quiesce_all),
      .o_reset_seq     (reset_seq),
      .i_reset_seq_done(reset_seq_done),
      .i_all_drained   (all_drained),
      .i_table_empty   (table_empty),
      .i_sq_ins_busy   (tag_sq_ins_busy),
      .i_cpl_busy      (tag_cpl_busy),
      .i_cq_any_busy   (cq_any_busy),
      .i_shn_timeout   (shn_timeout),
      .i_fatal         (fatal),
      .o_ctrl_state    (ctrl_state)
  );

  // teardown sequencer
  sqs_tdn u_tdn (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cmd_valid         (cmd_valid),
      .o_cmd_ready         (cmd_ready),
      .i_cmd_op            (cmd_op),
      .i_cmd_ticket        (cmd_ticket),
      .i_cmd_sqid          (cmd_sqid),
      .i_cmd_cqid          (cmd_cqid),
      .i_cmd_cid           (cmd_cid),
      .i_cmd_eng           (cmd_eng),
      .i_cmd_stale         (cmd_stale),
      .i_hcmd_valid        (i_hcmd_valid),
      .o_hcmd_ready        (o_hcmd_ready),
      .i_hcmd_op           (i_hcmd_op),
      .i_hcmd_ticket       (i_hcmd_ticket),
      .i_hcmd_sqid         (i_hcmd_sqid),
      .i_hcmd_cqid         (i_hcmd_cqid),
      .o_hdone_valid       (o_hdone_valid),
      .i_hdone_ready       (i_hdone_ready),
      .o_hdone_ticket      (o_hdone_ticket),
      .o_hdone_op          (o_hdone_op),
      .o_hdone_result      (o_hdone_result),
      .o_hdone_qid         (o_hdone_qid),
      .o_fwdone_valid      (fwdone_valid),
      .i_fwdone_ready      (fwdone_ready),
      .o_fwdone_ticket     (fwdone_ticket),
      .o_fwdone_op         (fwdone_op),
      .o_fwdone_result     (fwdone_result),
      .o_fwdone_qid        (fwdone_qid),
      .i_fwdone_free       (fwdone_free),
      .o_cre_sq_valid      (cre_sq_valid),
      .o_cre_sq_sqid       (cre_sq_sqid),
      .o_cre_sq_cqid       (cre_sq_cqid),
      .o_cre_cq_valid      (cre_cq_valid),
      .o_cre_cq_cqid       (cre_cq_cqid),
      .o_del_sq_start_valid(del_sq_start_valid),
      .o_del_sq_start_sqid (del_sq_start_sqid),
      .o_del_sq_end_valid  (del_sq_end_valid),
      .o_del_sq_end_sqid   (del_sq_end_sqid),
      .o_del_cq_valid      (del_cq_valid),
      .o_del_cq_cqid       (del_cq_cqid),
      .i_sq_state          (sq_state),
      .i_sq_cqid           (sq_cqid),
      .i_sq_fenced         (sq_fenced),
      .i_cq_state          (cq_state),
      .i_cq_busy           (cq_busy),
      .i_qctl_space        (qctl_space),
      .i_ctx_busy          (ctx_busy),
      .o_walk_start        (walk_start),
      .o_walk_sqid         (walk_sqid),
      .o_walk_find         (walk_find),
      .o_walk_cid          (walk_cid),
      .o_walk_cause        (walk_cause),
      .i_walk_done         (walk_done),
      .i_walk_found        (walk_found),
      .i_q_live            (q_live),
      .i_sq_ins_busy       (tag_sq_ins_busy),
      .i_sq_cpl_busy       (tag_sq_cpl_busy),
      .o_eng_rst_valid     (eng_rst_valid),
      .i_eng_rst_ready     (eng_rst_ready),
      .o_eng_rst_de        (eng_rst_de),
      .i_eng_rst_done      (eng_rst_done),
      .i_qfault_pend       (qfault_pend),
      .o_qfault_take       (qfault_take),
      .o_qfault_qid        (qfault_qid),
      .i_flush             (resetting)
  );

  // quiesce and ordered reset
  sqs_dmq u_dmq (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .o_qsc_req              (o_qsc_req),
      .i_qsc_ack              (i_qsc_ack),
      .o_erst_req             (o_erst_req),
      .i_erst_done            (i_erst_done),
      .i_tap_arvalid          (i_tap_arvalid),
      .i_tap_arready          (i_tap_arready),
      .i_tap_arid             (i_tap_arid),
      .i_tap_rvalid           (i_tap_rvalid),
      .i_tap_rready           (i_tap_rready),
      .i_tap_rid              (i_tap_rid),
      .i_tap_rlast            (i_tap_rlast),
      .i_tap_awvalid          (i_tap_awvalid),
      .i_tap_awready          (i_tap_awready),
      .i_tap_awid             (i_tap_awid),
      .i_tap_wvalid           (i_tap_wvalid),
      .i_tap_wready           (i_tap_wready),
      .i_tap_wlast            (i_tap_wlast),
      .i_tap_bvalid           (i_tap_bvalid),
      .i_tap_bready           (i_tap_bready),
      .i_tap_bid              (i_tap_bid),
      .i_edone_valid          (i_edone_valid),
      .i_edone_ready          (o_edone_ready),
      .i_edone_tag            (i_edone_tag),
      .i_edone_gen            (i_edone_gen),
      .i_quiesce_all          (quiesce_all),
      .i_resetting            (resetting),
      .i_reset_seq            (reset_seq),
      .i_fatal                (fatal),
      .o_reset_seq_done       (reset_seq_done),
      .o_all_drained          (all_drained),
      .i_eng_rst_valid        (eng_rst_valid),
      .o_eng_rst_ready        (eng_rst_ready),
      .i_eng_rst_de           (eng_rst_de),
      .o_eng_rst_done         (eng_rst_done),
      .o_de_hold              (de_hold),
      .i_qsc_timeout          (qsc_timeout),
      .o_eng_busy             (eng_busy),
      .o_eng_progress         (eng_progress),
      .o_evt_qsc_timeout_valid(evt_qsc_timeout_valid),
      .o_evt_qsc_timeout_eng  (evt_qsc_timeout_eng),
      .o_evt_done_busy_valid  (evt_done_busy_valid),
      .o_evt_done_busy_pend   (evt_done_busy_pend),
      .o_evt_done_busy_de     (evt_done_busy_de),
      .o_evt_done_busy_tag    (evt_done_busy_tag),
      .o_evt_done_busy_gen    (evt_done_busy_gen)
  );

  // fatal detection and event log
  sqs_evt u_evt (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_tap_rvalid           (i_tap_rvalid),
      .i_tap_rready           (i_tap_rready),
      .i_tap_rid              (i_tap_rid),
      .i_tap_rlast            (i_tap_rlast),
      .i_tap_rresp            (i_tap_rresp),
      .i_tap_bvalid           (i_tap_bvalid),
      .i_tap_bready           (i_tap_bready),
      .i_tap_bid              (i_tap_bid),
      .i_tap_bresp            (i_tap_bresp),
      .i_par_err              (i_par_err),
      .i_edone_valid          (i_edone_valid),
      .i_edone_ready          (o_edone_ready),
      .i_edone_tag            (i_edone_tag),
      .i_edone_gen            (i_edone_gen),
      .i_edone_err            (i_edone_err),
      .i_eng_busy             (eng_busy),
      .i_eng_progress         (eng_progress),
      .i_q_wdg_live           (q_wdg_live),
      .i_q_cpl_valid          (q_cpl_valid),
      .i_q_cpl_sqid           (q_cpl_sqid),
      .i_evt_ins_fence_valid  (evt_ins_fence_valid),
      .i_evt_ins_fence_sqid   (evt_ins_fence_sqid),
      .i_evt_bind_valid       (evt_bind_valid),
      .i_evt_bind_tag         (evt_bind_tag),
      .i_evt_bind_gen         (evt_bind_gen),
      .i_evt_bind_de          (evt_bind_de),
      .i_evt_done_busy_valid  (evt_done_busy_valid),
      .i_evt_done_busy_pend   (evt_done_busy_pend),
      .i_evt_done_busy_de     (evt_done_busy_de),
      .i_evt_done_busy_tag    (evt_done_busy_tag),
      .i_evt_done_busy_gen    (evt_done_busy_gen),
      .i_evt_qsc_timeout_valid(evt_qsc_timeout_valid),
      .i_evt_qsc_timeout_eng  (evt_qsc_timeout_eng),
      .i_severity             (severity),
      .i_eng_wdg_timeout      (eng_wdg_timeout),
      .i_q_wdg_timeout        (q_wdg_timeout),
      .i_ctrl_clear           (q_clear | tbl_clear),
      .o_fatal                (fatal),
      .o_fatal_raised         (fatal_raised),
      .o_abt_valid            (abt_valid),
      .i_abt_ready            (abt_ready),
      .o_abt_tag              (abt_tag),
      .o_abt_gen              (abt_gen),
      .o_abt_cause            (abt_cause),
      .o_edone_hold           (edone_hold),
      .o_desc_hold            (bind_hold),
      .o_qfault_pend          (qfault_pend),
      .i_qfault_take          (qfault_take),
      .i_qfault_qid           (qfault_qid),
      .i_contain_mask         (i_contain_mask),
      .o_fevt_valid           (o_fevt_valid),
      .i_fevt_ready           (i_fevt_ready),
      .o_fevt_qid             (o_fevt_qid),
      .o_evs_valid            (o_evs_valid),
      .o_evs_class            (o_evs_class),
      .o_evs_sev              (o_evs_sev),
      .o_evs_func             (o_evs_func),
      .o_evs_src              (o_evs_src),
      .o_evs_qid_valid        (o_evs_qid_valid),
      .o_evs_qid              (o_evs_qid),
      .o_evs_tag_valid        (o_evs_tag_valid),
      .o_evs_tag              (o_evs_tag),
      .i_log_raddr            (log_raddr),
      .o_log_rdata            (log_rdata),
      .o_log_wptr             (log_wptr),
      .o_log_lost_count       (log_lost_count),
      .o_evt_count            (evt_count),
      .o_evt_logged           (evt_logged)
  );

  // firmware registers
  sqs_csr u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_fw_irq         (o_fw_irq),
      .o_cmd_valid      (cmd_valid),
      .i_cmd_ready      (cmd_ready),
      .o_cmd_op         (cmd_op),
      .o_cmd_ticket     (cmd_ticket),
      .o_cmd_sqid       (cmd_sqid),
      .o_cmd_cqid       (cmd_cqid),
      .o_cmd_cid        (cmd_cid),
      .o_cmd_eng        (cmd_eng),
      .o_cmd_stale      (cmd_stale),
      .i_fwdone_valid   (fwdone_valid),
      .o_fwdone_ready   (fwdone_ready),
      .i_fwdone_ticket  (fwdone_ticket),
      .i_fwdone_op      (fwdone_op),
      .i_fwdone_result  (fwdone_result),
      .i_fwdone_qid     (fwdone_qid),
      .o_fwdone_free    (fwdone_free),
      .o_cause_status   (cause_status),
      .o_severity       (severity),
      .o_shn_timeout    (shn_timeout),
      .o_qsc_timeout    (qsc_timeout),
      .o_eng_wdg_timeout(eng_wdg_timeout),
      .o_q_wdg_timeout  (q_wdg_timeout),
      .i_drop_ins       (drop_ins),
      .i_drop_valid     (drop_valid),
      .i_drop_kind      (drop_kind),
      .i_drop_fack      (drop_fack),
      .i_abort_emit     (abort_emit),
      .o_log_raddr      (log_raddr),
      .i_log_rdata      (log_rdata),
      .i_log_wptr       (log_wptr),
      .i_log_lost_count (log_lost_count),
      .i_evt_count      (evt_count),
      .i_evt_logged     (evt_logged),
      .i_fatal          (fatal),
      .i_fatal_raised   (fatal_raised),
      .i_csts_rdy       (o_csts_rdy),
      .i_csts_cfs       (o_csts_cfs),
      .i_csts_shst      (o_csts_shst),
      .i_csts_nssro     (o_csts_nssro),
      .i_ctrl_state     (ctrl_state)
  );

  // descriptor ports held for an engine reset or a pending bind abort
  assign desc_hold = de_hold | {NUM_DE{bind_hold}};

  // controller view for the queue manager
  assign o_ctrl_state = ctrl_state;
  assign o_q_clear    = q_clear;
  assign o_cq_busy    = cq_busy;

endmodule
