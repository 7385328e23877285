module sqs_vqm_sched
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_q_clear,
    input logic i_gfence,

    // functions
    input logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input logic [NUM_FN-1:0][  SLOT_W-1:0] i_fn_min,
    input logic [NUM_FN-1:0][  SLOT_W-1:0] i_fn_cap,
    input logic [NUM_FN-1:0][WEIGHT_W-1:0] i_fn_weight,
    input logic [NUM_PQ-1:0][    FN_W-1:0] i_pq_owner,
    input logic [NUM_PQ-1:0]               i_pq_owned,
    input logic [NUM_FN-1:0]               i_fn_grant_ok,

    // queues
    input logic [NUM_PQ-1:0][  PTR_W-1:0] i_sq_tail,
    input logic [NUM_PQ-1:0]              i_sq_live,
    input logic [NUM_PQ-1:0]              i_sq_dying,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_sq_size,
    input logic [NUM_PQ-1:0][   PQ_W-1:0] i_sq_cq,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_cq_size,
    input logic                           i_sq_create_valid,
    input logic [  PQ_W-1:0]              i_sq_create_pq,
    input logic                           i_cq_create_valid,
    input logic [  PQ_W-1:0]              i_cq_create_pq,
    input logic                           i_cq_adv_valid,
    input logic [  PQ_W-1:0]              i_cq_adv_pq,
    input logic [ PTR_W-1:0]              i_cq_adv_delta,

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

    // slot releases
    input logic            i_ins_rsp_valid,
    input logic            i_ins_rsp_ok,
    input logic [PQ_W-1:0] i_ins_rsp_sqid,
    input logic            i_rel_valid,
    input logic [PQ_W-1:0] i_rel_sq_pq,
    input logic [PQ_W-1:0] i_rel_cq_pq,
    input logic            i_rel_dropped,

    // views
    output logic [NUM_PQ-1:0][ PTR_W-1:0] o_sq_head,
    output logic [NUM_FN-1:0][SLOT_W-1:0] o_fn_inflight,
    output logic                          o_fetch_drop,
    output logic                          o_ins_refuse
);

endmodule
