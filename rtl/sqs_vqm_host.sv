module sqs_vqm_host
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // host writes
    input  logic               i_hw_valid,
    output logic               o_hw_ready,
    input  logic [   FN_W-1:0] i_hw_fn,
    input  logic [HADDR_W-1:0] i_hw_addr,
    input  logic [       31:0] i_hw_data,

    // pf register writes
    output logic        o_hreg_valid,
    input  logic        i_hreg_ready,
    output logic [ 7:0] o_hreg_addr,
    output logic [31:0] o_hreg_data,

    // functions
    input logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input logic [NUM_FN-1:0]               i_fn_db_ok,
    input logic [NUM_VF-1:0]               i_vf_reg_clear,

    // vf registers
    output logic [NUM_VF-1:0]                 o_vf_cc_en,
    output logic [NUM_VF-1:0][           1:0] o_vf_cc_shn,
    output logic [NUM_VF-1:0][ADM_SIZE_W-1:0] o_vf_asqs,
    output logic [NUM_VF-1:0][ADM_SIZE_W-1:0] o_vf_acqs,
    output logic [NUM_VF-1:0][    ADDR_W-1:0] o_vf_asq,
    output logic [NUM_VF-1:0][    ADDR_W-1:0] o_vf_acq,

    // queue table
    input logic [NUM_PQ-1:0]              i_sq_live,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_sq_size,
    input logic [NUM_PQ-1:0]              i_cq_live,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_cq_size,
    input logic                           i_sq_create_valid,
    input logic [  PQ_W-1:0]              i_sq_create_pq,
    input logic                           i_cq_create_valid,
    input logic [  PQ_W-1:0]              i_cq_create_pq,
    input logic [NUM_PQ-1:0][  PTR_W-1:0] i_cq_tail,

    // pointers and credits
    output logic [NUM_PQ-1:0][PTR_W-1:0] o_sq_tail,
    output logic                         o_cq_adv_valid,
    output logic [  PQ_W-1:0]            o_cq_adv_pq,
    output logic [ PTR_W-1:0]            o_cq_adv_delta,

    // cq heads to the cq post engine
    output logic             o_cqh_valid,
    input  logic             i_cqh_ready,
    output logic [ PQ_W-1:0] o_cqh_pq,
    output logic [PTR_W-1:0] o_cqh_head,

    // errors and counts
    output logic   o_dberr_valid,
    output dberr_t o_dberr,
    output logic   o_db_drop,
    output logic   o_db_err
);

endmodule
