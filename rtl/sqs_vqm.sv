module sqs_vqm
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::ev_class_e;
  import sqs_pkg::severity_e;
  import sqs_pkg::CID_W;
  import sqs_pkg::STATUS_W;
  import sqs_pkg::TAG_W;
  import sqs_vqm_pkg::*;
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
    output logic        o_irq,

    // host writes of every function
    input  logic               i_hw_valid,
    output logic               o_hw_ready,
    input  logic [   FN_W-1:0] i_hw_fn,
    input  logic [HADDR_W-1:0] i_hw_addr,
    input  logic [       31:0] i_hw_data,

    // pf controller register writes to sqs_eru
    output logic        o_hreg_valid,
    input  logic        i_hreg_ready,
    output logic [ 7:0] o_hreg_addr,
    output logic [31:0] o_hreg_data,

    // vf status
    output logic [NUM_VF-1:0]      o_vf_csts_rdy,
    output logic [NUM_VF-1:0]      o_vf_csts_cfs,
    output logic [NUM_VF-1:0][1:0] o_vf_csts_shst,

    // vf function level reset
    input  logic [NUM_VF-1:0] i_vf_flr_req,
    output logic [NUM_VF-1:0] o_vf_flr_ack,

    // fetch grants and returns
    output logic              o_fetch_valid,
    input  logic              i_fetch_ready,
    output logic [  FN_W-1:0] o_fetch_fn,
    output logic [  PQ_W-1:0] o_fetch_pq,
    output logic [ PTR_W-1:0] o_fetch_first,
    output logic [GCNT_W-1:0] o_fetch_count,
    input  logic              i_fret_valid,
    output logic              o_fret_ready,
    input  logic [  PQ_W-1:0] i_fret_pq,
    input  logic [GCNT_W-1:0] i_fret_count,
    input  logic [GCNT_W-1:0] i_fret_dropped,

    // admin contexts of a vf at enable
    output logic                  o_actx_valid,
    input  logic                  i_actx_ready,
    output logic [      FN_W-1:0] o_actx_fn,
    output logic [      PQ_W-1:0] o_actx_pq,
    output logic [    ADDR_W-1:0] o_actx_sq_base,
    output logic [ADM_SIZE_W-1:0] o_actx_sq_size,
    output logic [    ADDR_W-1:0] o_actx_cq_base,
    output logic [ADM_SIZE_W-1:0] o_actx_cq_size,

    // cq heads to the cq post engine
    output logic             o_cqh_valid,
    input  logic             i_cqh_ready,
    output logic [ PQ_W-1:0] o_cqh_pq,
    output logic [PTR_W-1:0] o_cqh_head,

    // completions from sqs_eru
    input  logic                i_cqe_valid,
    output logic                o_cqe_ready,
    input  logic [    PQ_W-1:0] i_cqe_cqid,
    input  logic [    PQ_W-1:0] i_cqe_sqid,
    input  logic [   CID_W-1:0] i_cqe_cid,
    input  logic [STATUS_W-1:0] i_cqe_status,

    // completions to the cq post engine
    output logic                o_cqp_valid,
    input  logic                i_cqp_ready,
    output logic [    FN_W-1:0] o_cqp_fn,
    output logic [    PQ_W-1:0] o_cqp_cq_pq,
    output logic [    PQ_W-1:0] o_cqp_cq_vqid,
    output logic [    PQ_W-1:0] o_cqp_sq_vqid,
    output logic [   PTR_W-1:0] o_cqp_sq_head,
    output logic [   PTR_W-1:0] o_cqp_slot,
    output logic [   CID_W-1:0] o_cqp_cid,
    output logic [STATUS_W-1:0] o_cqp_status,

    // insert responses of sqs_eru, snooped
    input logic            i_ins_rsp_valid,
    input logic            i_ins_rsp_ok,
    input logic [PQ_W-1:0] i_ins_rsp_sqid,

    // sqs_eru hardware queue commands
    output logic                       o_hcmd_valid,
    input  logic                       i_hcmd_ready,
    output fw_op_e                     o_hcmd_op,
    output logic       [HTICKET_W-1:0] o_hcmd_ticket,
    output logic       [     PQ_W-1:0] o_hcmd_sqid,
    output logic       [     PQ_W-1:0] o_hcmd_cqid,
    input  logic                       i_hdone_valid,
    output logic                       o_hdone_ready,
    input  logic       [HTICKET_W-1:0] i_hdone_ticket,
    input  fw_op_e                     i_hdone_op,
    input  logic       [     PQ_W-1:0] i_hdone_qid,
    input  fw_result_e                 i_hdone_result,

    // sqs_eru controller view
    input  ctrl_state_e                  i_ctrl_state,
    input  logic                         i_q_clear,
    input  logic                         i_gfence,
    input  logic        [ADM_SIZE_W-1:0] i_adm_sq_size,
    input  logic        [ADM_SIZE_W-1:0] i_adm_cq_size,
    input  logic        [    NUM_PQ-1:0] i_cq_busy,
    output logic                         o_cqe_drop_valid,
    output logic        [      PQ_W-1:0] o_cqe_drop_cqid,
    output logic        [    NUM_PQ-1:0] o_contain_mask,

    // sqs_eru function events and event stream
    input  logic                  i_fevt_valid,
    output logic                  o_fevt_ready,
    input  logic      [ PQ_W-1:0] i_fevt_qid,
    input  logic                  i_evs_valid,
    input  ev_class_e             i_evs_class,
    input  severity_e             i_evs_sev,
    input  logic                  i_evs_func,
    input  logic      [      4:0] i_evs_src,
    input  logic                  i_evs_qid_valid,
    input  logic      [ PQ_W-1:0] i_evs_qid,
    input  logic                  i_evs_tag_valid,
    input  logic      [TAG_W-1:0] i_evs_tag
);

  // events: the stream, less contained events, which come once on the
  // function-event port and wait there while the stream has an event
  logic                                       evs_use;
  logic                                       evt_valid;
  severity_e                                  evt_sev;
  logic                                       evt_contained;
  logic                                       evt_qid_valid;
  logic       [     PQ_W-1:0]                 evt_qid;
  logic                                       unused_evs;
  logic                                       awake_r;
  logic                                       ready_r;

  // function table
  logic                                       cfg_valid;
  logic       [     FN_W-1:0]                 cfg_fn;
  cfg_field_e                                 cfg_field;
  logic       [         31:0]                 cfg_data;
  logic                                       cfg_done;
  logic                                       cfg_err;
  logic       [   NUM_FN-1:0]                 fn_online;
  logic       [   NUM_FN-1:0][      PQ_W-1:0] fn_base;
  logic       [   NUM_FN-1:0][  PQ_CNT_W-1:0] fn_count;
  logic       [   NUM_FN-1:0][    SLOT_W-1:0] fn_min;
  logic       [   NUM_FN-1:0][    SLOT_W-1:0] fn_cap;
  logic       [   NUM_FN-1:0][  WEIGHT_W-1:0] fn_weight;
  logic       [   NUM_PQ-1:0][      FN_W-1:0] pq_owner;
  logic       [   NUM_PQ-1:0]                 pq_owned;

  // function control
  logic       [   NUM_FN-1:0]                 fn_quiet;
  logic                                       all_offline;
  logic       [   NUM_FN-1:0]                 fn_db_ok;
  logic       [   NUM_FN-1:0]                 fn_grant_ok;
  logic       [   NUM_FN-1:0]                 fn_cpl_drop;
  logic       [   NUM_FN-1:0]                 fn_cmd_ok;
  fn_state_e  [   NUM_FN-1:0]                 fn_state;
  logic                                       fn_fatal;
  logic       [   NUM_VF-1:0]                 vf_fatal_end;
  logic       [   NUM_VF-1:0]                 vf_reg_clear;
  logic       [TIMEOUT_W-1:0]                 shn_timeout;

  // vf controller registers
  logic       [   NUM_VF-1:0]                 vf_cc_en;
  logic       [   NUM_VF-1:0][           1:0] vf_cc_shn;
  logic       [   NUM_VF-1:0][ADM_SIZE_W-1:0] vf_asqs;
  logic       [   NUM_VF-1:0][ADM_SIZE_W-1:0] vf_acqs;
  logic       [   NUM_VF-1:0][    ADDR_W-1:0] vf_asq;
  logic       [   NUM_VF-1:0][    ADDR_W-1:0] vf_acq;

  // queue table
  logic       [   NUM_PQ-1:0]                 sq_live;
  logic       [   NUM_PQ-1:0]                 sq_dying;
  logic       [   NUM_PQ-1:0][   QSIZE_W-1:0] sq_size;
  logic       [   NUM_PQ-1:0][      PQ_W-1:0] sq_cq;
  logic       [   NUM_PQ-1:0]                 cq_live;
  logic       [   NUM_PQ-1:0]                 cq_dying;
  logic       [   NUM_PQ-1:0][   QSIZE_W-1:0] cq_size;
  logic                                       sq_create_valid;
  logic       [     PQ_W-1:0]                 sq_create_pq;
  logic                                       cq_create_valid;
  logic       [     PQ_W-1:0]                 cq_create_pq;
  logic       [   NUM_FN-1:0]                 fw_idle;

  // pointers
  logic       [   NUM_PQ-1:0][     PTR_W-1:0] sq_tail;
  logic       [   NUM_PQ-1:0][     PTR_W-1:0] sq_head;
  logic       [   NUM_PQ-1:0][     PTR_W-1:0] cq_tail;
  logic                                       cq_adv_valid;
  logic       [     PQ_W-1:0]                 cq_adv_pq;
  logic       [    PTR_W-1:0]                 cq_adv_delta;

  // slots
  logic       [   NUM_FN-1:0][    SLOT_W-1:0] fn_inflight;
  logic                                       rel_valid;
  logic       [     PQ_W-1:0]                 rel_sq_pq;
  logic       [     PQ_W-1:0]                 rel_cq_pq;
  logic                                       rel_dropped;

  // engine commands of the function-reset engine
  logic                                       ecmd_valid;
  logic                                       ecmd_ready;
  fw_op_e                                     ecmd_op;
  logic       [     FN_W-1:0]                 ecmd_fn;
  logic       [     PQ_W-1:0]                 ecmd_pq;
  logic       [     PQ_W-1:0]                 ecmd_cq;
  logic       [  QSIZE_W-1:0]                 ecmd_size;
  logic                                       edone_valid;
  fw_op_e                                     edone_op;
  logic       [     FN_W-1:0]                 edone_fn;
  logic       [     PQ_W-1:0]                 edone_pq;
  fw_result_e                                 edone_result;

  // firmware commands
  logic                                       fw_push_valid;
  logic                                       fw_push_ready;
  fw_cmd_t                                    fw_push_cmd;
  logic                                       fw_done_valid;
  logic                                       fw_done_pop;
  fw_done_t                                   fw_done;
  logic       [          3:0]                 fw_cmd_count;
  logic       [          3:0]                 fw_done_count;

  // doorbell errors and counters
  logic                                       dberr_valid;
  dberr_t                                     dberr;
  logic       [NUM_COUNT-1:0]                 count_pulse;

  // function events are taken from the second cycle after reset, as every ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      awake_r <= 1'b1;
      ready_r <= awake_r;
    end
  end

  assign evs_use = i_evs_valid && !i_evs_func;
  assign o_fevt_ready = ready_r && !evs_use;
  assign evt_valid = evs_use || (i_fevt_valid && o_fevt_ready);
  assign evt_sev = evs_use ? i_evs_sev : sqs_pkg::SEV_QUEUE;
  assign evt_contained = !evs_use;
  assign evt_qid_valid = evs_use ? i_evs_qid_valid : 1'b1;
  assign evt_qid = evs_use ? i_evs_qid : i_fevt_qid;
  assign unused_evs = ^{i_evs_class, i_evs_src, i_evs_tag_valid, i_evs_tag};

  sqs_vqm_map u_map (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg_valid   (cfg_valid),
      .i_cfg_fn      (cfg_fn),
      .i_cfg_field   (cfg_field),
      .i_cfg_data    (cfg_data),
      .o_cfg_done    (cfg_done),
      .o_cfg_err     (cfg_err),
      .i_fn_quiet    (fn_quiet),
      .i_all_offline (all_offline),
      .o_fn_online   (fn_online),
      .o_fn_base     (fn_base),
      .o_fn_count    (fn_count),
      .o_fn_min      (fn_min),
      .o_fn_cap      (fn_cap),
      .o_fn_weight   (fn_weight),
      .o_pq_owner    (pq_owner),
      .o_pq_owned    (pq_owned),
      .o_contain_mask(o_contain_mask)
  );

  sqs_vqm_host u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hw_valid       (i_hw_valid),
      .o_hw_ready       (o_hw_ready),
      .i_hw_fn          (i_hw_fn),
      .i_hw_addr        (i_hw_addr),
      .i_hw_data        (i_hw_data),
      .o_hreg_valid     (o_hreg_valid),
      .i_hreg_ready     (i_hreg_ready),
      .o_hreg_addr      (o_hreg_addr),
      .o_hreg_data      (o_hreg_data),
      .i_fn_base        (fn_base),
      .i_fn_count       (fn_count),
      .i_fn_db_ok       (fn_db_ok),
      .i_vf_reg_clear   (vf_reg_clear),
      .o_vf_cc_en       (vf_cc_en),
      .o_vf_cc_shn      (vf_cc_shn),
      .o_vf_asqs        (vf_asqs),
      .o_vf_acqs        (vf_acqs),
      .o_vf_asq         (vf_asq),
      .o_vf_acq         (vf_acq),
      .i_sq_live        (sq_live),
      .i_sq_size        (sq_size),
      .i_cq_live        (cq_live),
      .i_cq_size        (cq_size),
      .i_sq_create_valid(sq_create_valid),
      .i_sq_create_pq   (sq_create_pq),
      .i_cq_create_valid(cq_create_valid),
      .i_cq_create_pq   (cq_create_pq),
      .i_cq_tail        (cq_tail),
      .o_sq_tail        (sq_tail),
      .o_cq_adv_valid   (cq_adv_valid),
      .o_cq_adv_pq      (cq_adv_pq),
      .o_cq_adv_delta   (cq_adv_delta),
      .o_cqh_valid      (o_cqh_valid),
      .i_cqh_ready      (i_cqh_ready),
      .o_cqh_pq         (o_cqh_pq),
      .o_cqh_head       (o_cqh_head),
      .o_dberr_valid    (dberr_valid),
      .o_dberr          (dberr),
      .o_db_drop        (count_pulse[CNT_DB_DROP]),
      .o_db_err         (count_pulse[CNT_DB_ERR])
  );

  sqs_vqm_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_q_clear        (i_q_clear),
      .i_gfence         (i_gfence),
      .i_fn_base        (fn_base),
      .i_fn_count       (fn_count),
      .i_fn_min         (fn_min),
      .i_fn_cap         (fn_cap),
      .i_fn_weight      (fn_weight),
      .i_pq_owner       (pq_owner),
      .i_pq_owned       (pq_owned),
      .i_fn_grant_ok    (fn_grant_ok),
      .i_sq_tail        (sq_tail),
      .i_sq_live        (sq_live),
      .i_sq_dying       (sq_dying),
      .i_sq_size        (sq_size),
      .i_sq_cq          (sq_cq),
      .i_cq_size        (cq_size),
      .i_sq_create_valid(sq_create_valid),
      .i_sq_create_pq   (sq_create_pq),
      .i_cq_create_valid(cq_create_valid),
      .i_cq_create_pq   (cq_create_pq),
      .i_cq_adv_valid   (cq_adv_valid),
      .i_cq_adv_pq      (cq_adv_pq),
      .i_cq_adv_delta   (cq_adv_delta),
      .o_fetch_valid    (o_fetch_valid),
      .i_fetch_ready    (i_fetch_ready),
      .o_fetch_fn       (o_fetch_fn),
      .o_fetch_pq       (o_fetch_pq),
      .o_fetch_first    (o_fetch_first),
      .o_fetch_count    (o_fetch_count),
      .i_fret_valid     (i_fret_valid),
      .o_fret_ready     (o_fret_ready),
      .i_fret_pq        (i_fret_pq),
      .i_fret_count     (i_fret_count),
      .i_fret_dropped   (i_fret_dropped),
      .i_ins_rsp_valid  (i_ins_rsp_valid),
      .i_ins_rsp_ok     (i_ins_rsp_ok),
      .i_ins_rsp_sqid   (i_ins_rsp_sqid),
      .i_rel_valid      (rel_valid),
      .i_rel_sq_pq      (rel_sq_pq),
      .i_rel_cq_pq      (rel_cq_pq),
      .i_rel_dropped    (rel_dropped),
      .o_sq_head        (sq_head),
      .o_fn_inflight    (fn_inflight),
      .o_fetch_drop     (count_pulse[CNT_FETCH_DROP]),
      .o_ins_refuse     (count_pulse[CNT_INS_REFUSE])
  );

  sqs_vqm_fn u_fn (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_vf_cc_en     (vf_cc_en),
      .i_vf_cc_shn    (vf_cc_shn),
      .i_vf_asqs      (vf_asqs),
      .i_vf_acqs      (vf_acqs),
      .i_vf_asq       (vf_asq),
      .i_vf_acq       (vf_acq),
      .o_vf_reg_clear (vf_reg_clear),
      .i_vf_flr_req   (i_vf_flr_req),
      .o_vf_flr_ack   (o_vf_flr_ack),
      .o_vf_csts_rdy  (o_vf_csts_rdy),
      .o_vf_csts_cfs  (o_vf_csts_cfs),
      .o_vf_csts_shst (o_vf_csts_shst),
      .i_fn_online    (fn_online),
      .i_fn_base      (fn_base),
      .i_fn_count     (fn_count),
      .i_pq_owner     (pq_owner),
      .i_pq_owned     (pq_owned),
      .o_all_offline  (all_offline),
      .o_fn_quiet     (fn_quiet),
      .i_ctrl_state   (i_ctrl_state),
      .i_q_clear      (i_q_clear),
      .i_cq_busy      (i_cq_busy),
      .i_evt_valid    (evt_valid),
      .i_evt_sev      (evt_sev),
      .i_evt_contained(evt_contained),
      .i_evt_qid_valid(evt_qid_valid),
      .i_evt_qid      (evt_qid),
      .i_fn_inflight  (fn_inflight),
      .i_sq_live      (sq_live),
      .i_sq_dying     (sq_dying),
      .i_cq_live      (cq_live),
      .i_cq_dying     (cq_dying),
      .i_fw_idle      (fw_idle),
      .o_ecmd_valid   (ecmd_valid),
      .i_ecmd_ready   (ecmd_ready),
      .o_ecmd_op      (ecmd_op),
      .o_ecmd_fn      (ecmd_fn),
      .o_ecmd_pq      (ecmd_pq),
      .o_ecmd_cq      (ecmd_cq),
      .o_ecmd_size    (ecmd_size),
      .i_edone_valid  (edone_valid),
      .i_edone_op     (edone_op),
      .i_edone_fn     (edone_fn),
      .i_edone_pq     (edone_pq),
      .i_edone_result (edone_result),
      .o_actx_valid   (o_actx_valid),
      .i_actx_ready   (i_actx_ready),
      .o_actx_fn      (o_actx_fn),
      .o_actx_pq      (o_actx_pq),
      .o_actx_sq_base (o_actx_sq_base),
      .o_actx_sq_size (o_actx_sq_size),
      .o_actx_cq_base (o_actx_cq_base),
      .o_actx_cq_size (o_actx_cq_size),
      .i_shn_timeout  (shn_timeout),
      .o_fn_db_ok     (fn_db_ok),
      .o_fn_grant_ok  (fn_grant_ok),
      .o_fn_cpl_drop  (fn_cpl_drop),
      .o_fn_cmd_ok    (fn_cmd_ok),
      .o_fn_state     (fn_state),
      .o_fn_fatal     (fn_fatal),
      .o_vf_fatal_end (vf_fatal_end)
  );

  sqs_vqm_cmd u_cmd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push_valid     (fw_push_valid),
      .o_push_ready     (fw_push_ready),
      .i_push_cmd       (fw_push_cmd),
      .o_done_valid     (fw_done_valid),
      .i_done_pop       (fw_done_pop),
      .o_done           (fw_done),
      .o_cmd_count      (fw_cmd_count),
      .o_done_count     (fw_done_count),
      .i_ecmd_valid     (ecmd_valid),
      .o_ecmd_ready     (ecmd_ready),
      .i_ecmd_op        (ecmd_op),
      .i_ecmd_fn        (ecmd_fn),
      .i_ecmd_pq        (ecmd_pq),
      .i_ecmd_cq        (ecmd_cq),
      .i_ecmd_size      (ecmd_size),
      .o_edone_valid    (edone_valid),
      .o_edone_op       (edone_op),
      .o_edone_fn       (edone_fn),
      .o_edone_pq       (edone_pq),
      .o_edone_result   (edone_result),
      .i_fn_base        (fn_base),
      .i_fn_count       (fn_count),
      .i_fn_cmd_ok      (fn_cmd_ok),
      .o_fw_idle        (fw_idle),
      .o_hcmd_valid     (o_hcmd_valid),
      .i_hcmd_ready     (i_hcmd_ready),
      .o_hcmd_op        (o_hcmd_op),
      .o_hcmd_ticket    (o_hcmd_ticket),
      .o_hcmd_sqid      (o_hcmd_sqid),
      .o_hcmd_cqid      (o_hcmd_cqid),
      .i_hdone_valid    (i_hdone_valid),
      .o_hdone_ready    (o_hdone_ready),
      .i_hdone_ticket   (i_hdone_ticket),
      .i_hdone_op       (i_hdone_op),
      .i_hdone_qid      (i_hdone_qid),
      .i_hdone_result   (i_hdone_result),
      .i_ctrl_state     (i_ctrl_state),
      .i_q_clear        (i_q_clear),
      .i_adm_sq_size    (i_adm_sq_size),
      .i_adm_cq_size    (i_adm_cq_size),
      .i_evt_valid      (evt_valid),
      .i_evt_sev        (evt_sev),
      .i_evt_contained  (evt_contained),
      .i_evt_qid_valid  (evt_qid_valid),
      .i_evt_qid        (evt_qid),
      .o_sq_live        (sq_live),
      .o_sq_dying       (sq_dying),
      .o_sq_size        (sq_size),
      .o_sq_cq          (sq_cq),
      .o_cq_live        (cq_live),
      .o_cq_dying       (cq_dying),
      .o_cq_size        (cq_size),
      .o_sq_create_valid(sq_create_valid),
      .o_sq_create_pq   (sq_create_pq),
      .o_cq_create_valid(cq_create_valid),
      .o_cq_create_pq   (cq_create_pq),
      .o_cmd_refuse     (count_pulse[CNT_CMD_REFUSE])
  );

  sqs_vqm_cpl u_cpl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cqe_valid      (i_cqe_valid),
      .o_cqe_ready      (o_cqe_ready),
      .i_cqe_cqid       (i_cqe_cqid),
      .i_cqe_sqid       (i_cqe_sqid),
      .i_cqe_cid        (i_cqe_cid),
      .i_cqe_status     (i_cqe_status),
      .o_cqp_valid      (o_cqp_valid),
      .i_cqp_ready      (i_cqp_ready),
      .o_cqp_fn         (o_cqp_fn),
      .o_cqp_cq_pq      (o_cqp_cq_pq),
      .o_cqp_cq_vqid    (o_cqp_cq_vqid),
      .o_cqp_sq_vqid    (o_cqp_sq_vqid),
      .o_cqp_sq_head    (o_cqp_sq_head),
      .o_cqp_slot       (o_cqp_slot),
      .o_cqp_cid        (o_cqp_cid),
      .o_cqp_status     (o_cqp_status),
      .i_fn_base        (fn_base),
      .i_pq_owner       (pq_owner),
      .i_fn_cpl_drop    (fn_cpl_drop),
      .i_sq_head        (sq_head),
      .i_cq_size        (cq_size),
      .i_adm_cq_size    (i_adm_cq_size),
      .i_cq_create_valid(cq_create_valid),
      .i_cq_create_pq   (cq_create_pq),
      .i_q_clear        (i_q_clear),
      .o_cq_tail        (cq_tail),
      .o_cqe_drop_valid (o_cqe_drop_valid),
      .o_cqe_drop_cqid  (o_cqe_drop_cqid),
      .o_rel_valid      (rel_valid),
      .o_rel_sq_pq      (rel_sq_pq),
      .o_rel_cq_pq      (rel_cq_pq),
      .o_rel_dropped    (rel_dropped),
      .o_cpl_drop       (count_pulse[CNT_CPL_DROP])
  );

  sqs_vqm_csr u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_apb_psel    (i_apb_psel),
      .i_apb_penable (i_apb_penable),
      .i_apb_pwrite  (i_apb_pwrite),
      .i_apb_paddr   (i_apb_paddr),
      .i_apb_pwdata  (i_apb_pwdata),
      .i_apb_pstrb   (i_apb_pstrb),
      .i_apb_pprot   (i_apb_pprot),
      .o_apb_pready  (o_apb_pready),
      .o_apb_prdata  (o_apb_prdata),
      .o_apb_pslverr (o_apb_pslverr),
      .o_irq         (o_irq),
      .o_cfg_valid   (cfg_valid),
      .o_cfg_fn      (cfg_fn),
      .o_cfg_field   (cfg_field),
      .o_cfg_data    (cfg_data),
      .i_cfg_done    (cfg_done),
      .i_cfg_err     (cfg_err),
      .i_fn_online   (fn_online),
      .i_fn_base     (fn_base),
      .i_fn_count    (fn_count),
      .i_fn_min      (fn_min),
      .i_fn_cap      (fn_cap),
      .i_fn_weight   (fn_weight),
      .i_fn_state    (fn_state),
      .i_fn_inflight (fn_inflight),
      .i_fn_fatal    (fn_fatal),
      .i_vf_fatal_end(vf_fatal_end),
      .i_vf_csts_rdy (o_vf_csts_rdy),
      .i_vf_csts_cfs (o_vf_csts_cfs),
      .i_vf_csts_shst(o_vf_csts_shst),
      .o_push_valid  (fw_push_valid),
      .i_push_ready  (fw_push_ready),
      .o_push_cmd    (fw_push_cmd),
      .i_done_valid  (fw_done_valid),
      .o_done_pop    (fw_done_pop),
      .i_done        (fw_done),
      .i_cmd_count   (fw_cmd_count),
      .i_done_count  (fw_done_count),
      .i_dberr_valid (dberr_valid),
      .i_dberr       (dberr),
      .o_dberr_lost  (count_pulse[CNT_DB_LOST]),
      .i_count_pulse (count_pulse),
      .o_shn_timeout (shn_timeout)
  );

  assign count_pulse[CNT_FN_FATAL] = fn_fatal;

endmodule
