module sqs_vqm_cmd
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::severity_e;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // firmware fifos
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  fw_cmd_t          i_push_cmd,
    output logic             o_done_valid,
    input  logic             i_done_pop,
    output fw_done_t         o_done,
    output logic     [3:0]   o_cmd_count,
    output logic     [3:0]   o_done_count,

    // engine commands
    input  logic                  i_ecmd_valid,
    output logic                  o_ecmd_ready,
    input  fw_op_e                i_ecmd_op,
    input  logic    [   FN_W-1:0] i_ecmd_fn,
    input  logic    [   PQ_W-1:0] i_ecmd_pq,
    input  logic    [   PQ_W-1:0] i_ecmd_cq,
    input  logic    [QSIZE_W-1:0] i_ecmd_size,
    output logic                  o_edone_valid,
    output fw_op_e                o_edone_op,
    output logic    [   FN_W-1:0] o_edone_fn,
    output logic    [   PQ_W-1:0] o_edone_pq,
    output fw_result_e            o_edone_result,

    // functions
    input  logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input  logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input  logic [NUM_FN-1:0]               i_fn_cmd_ok,
    output logic [NUM_FN-1:0]               o_fw_idle,

    // sqs_eru hardware commands
    output logic                      o_hcmd_valid,
    input  logic                      i_hcmd_ready,
    output fw_op_e                    o_hcmd_op,
    output logic      [HTICKET_W-1:0] o_hcmd_ticket,
    output logic      [     PQ_W-1:0] o_hcmd_qid,
    output logic      [     PQ_W-1:0] o_hcmd_cqid,
    input  logic                      i_hdone_valid,
    output logic                      o_hdone_ready,
    input  logic      [HTICKET_W-1:0] i_hdone_ticket,
    input  fw_op_e                    i_hdone_op,
    input  logic      [     PQ_W-1:0] i_hdone_qid,
    input  fw_result_e                i_hdone_result,

    // sqs_eru view
    input ctrl_state_e                  i_ctrl_state,
    input logic                         i_q_clear,
    input logic        [ADM_SIZE_W-1:0] i_adm_sq_size,
    input logic        [ADM_SIZE_W-1:0] i_adm_cq_size,
    input logic                         i_evt_valid,
    input severity_e                    i_evt_sev,
    input logic                         i_evt_contained,
    input logic                         i_evt_qid_valid,
    input logic        [      PQ_W-1:0] i_evt_qid,

    // queue table
    output logic [NUM_PQ-1:0]              o_sq_live,
    output logic [NUM_PQ-1:0]              o_sq_dying,
    output logic [NUM_PQ-1:0][QSIZE_W-1:0] o_sq_size,
    output logic [NUM_PQ-1:0][   PQ_W-1:0] o_sq_cq,
    output logic [NUM_PQ-1:0]              o_cq_live,
    output logic [NUM_PQ-1:0]              o_cq_dying,
    output logic [NUM_PQ-1:0][QSIZE_W-1:0] o_cq_size,
    output logic                           o_sq_create_valid,
    output logic [  PQ_W-1:0]              o_sq_create_pq,
    output logic                           o_cq_create_valid,
    output logic [  PQ_W-1:0]              o_cq_create_pq,
    output logic                           o_cmd_refuse
);

endmodule
