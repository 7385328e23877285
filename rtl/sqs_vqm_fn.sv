module sqs_vqm_fn
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::severity_e;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // vf registers
    input  logic [NUM_VF-1:0]                 i_vf_cc_en,
    input  logic [NUM_VF-1:0][           1:0] i_vf_cc_shn,
    input  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] i_vf_asqs,
    input  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] i_vf_acqs,
    input  logic [NUM_VF-1:0][    ADDR_W-1:0] i_vf_asq,
    input  logic [NUM_VF-1:0][    ADDR_W-1:0] i_vf_acq,
    output logic [NUM_VF-1:0]                 o_vf_reg_clear,

    // vf flr and status
    input  logic [NUM_VF-1:0]      i_vf_flr_req,
    output logic [NUM_VF-1:0]      o_vf_flr_ack,
    output logic [NUM_VF-1:0]      o_vf_csts_rdy,
    output logic [NUM_VF-1:0]      o_vf_csts_cfs,
    output logic [NUM_VF-1:0][1:0] o_vf_csts_shst,

    // function table
    input  logic [NUM_FN-1:0]               i_fn_online,
    input  logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input  logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input  logic [NUM_PQ-1:0][    FN_W-1:0] i_pq_owner,
    input  logic [NUM_PQ-1:0]               i_pq_owned,
    output logic                            o_all_offline,
    output logic [NUM_FN-1:0]               o_fn_quiet,

    // sqs_eru view
    input ctrl_state_e              i_ctrl_state,
    input logic                     i_q_clear,
    input logic        [NUM_PQ-1:0] i_cq_busy,
    input logic                     i_evt_valid,
    input severity_e                i_evt_sev,
    input logic                     i_evt_contained,
    input logic                     i_evt_qid_valid,
    input logic        [  PQ_W-1:0] i_evt_qid,

    // counts and queues
    input logic [NUM_FN-1:0][SLOT_W-1:0] i_fn_inflight,
    input logic [NUM_PQ-1:0]             i_sq_live,
    input logic [NUM_PQ-1:0]             i_sq_dying,
    input logic [NUM_PQ-1:0]             i_cq_live,
    input logic [NUM_PQ-1:0]             i_cq_dying,
    input logic [NUM_FN-1:0]             i_fw_idle,

    // engine commands
    output logic                  o_ecmd_valid,
    input  logic                  i_ecmd_ready,
    output fw_op_e                o_ecmd_op,
    output logic    [   FN_W-1:0] o_ecmd_fn,
    output logic    [   PQ_W-1:0] o_ecmd_pq,
    output logic    [   PQ_W-1:0] o_ecmd_cq,
    output logic    [QSIZE_W-1:0] o_ecmd_size,
    input  logic                  i_edone_valid,
    input  fw_op_e                i_edone_op,
    input  logic    [   FN_W-1:0] i_edone_fn,
    input  logic    [   PQ_W-1:0] i_edone_pq,
    input  fw_result_e            i_edone_result,

    // admin contexts
    output logic                  o_actx_valid,
    input  logic                  i_actx_ready,
    output logic [      FN_W-1:0] o_actx_fn,
    output logic [      PQ_W-1:0] o_actx_pq,
    output logic [    ADDR_W-1:0] o_actx_sq_base,
    output logic [ADM_SIZE_W-1:0] o_actx_sq_size,
    output logic [    ADDR_W-1:0] o_actx_cq_base,
    output logic [ADM_SIZE_W-1:0] o_actx_cq_size,

    input logic [TIMEOUT_W-1:0] i_shn_timeout,

    // per-function permissions and view
    output logic      [NUM_FN-1:0] o_fn_db_ok,
    output logic      [NUM_FN-1:0] o_fn_grant_ok,
    output logic      [NUM_FN-1:0] o_fn_cpl_drop,
    output logic      [NUM_FN-1:0] o_fn_cmd_ok,
    output fn_state_e [NUM_FN-1:0] o_fn_state,
    output logic                   o_fn_fatal
);

endmodule
