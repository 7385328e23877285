module sqs_vqm_cpl
  import sqs_pkg::CID_W;
  import sqs_pkg::STATUS_W;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

    // functions and queues
    input logic [NUM_FN-1:0][   PQ_W-1:0] i_fn_base,
    input logic [NUM_PQ-1:0][   FN_W-1:0] i_pq_owner,
    input logic [NUM_FN-1:0]              i_fn_cpl_drop,
    input logic [NUM_PQ-1:0][  PTR_W-1:0] i_sq_head,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_cq_size,
    input logic                           i_cq_create_valid,
    input logic [  PQ_W-1:0]              i_cq_create_pq,
    output logic [NUM_PQ-1:0][PTR_W-1:0]  o_cq_tail,

    // drops and releases
    output logic            o_cqe_drop_valid,
    output logic [PQ_W-1:0] o_cqe_drop_cqid,
    output logic            o_rel_valid,
    output logic [PQ_W-1:0] o_rel_sq_pq,
    output logic [PQ_W-1:0] o_rel_cq_pq,
    output logic            o_rel_dropped,
    output logic            o_cpl_drop
);

endmodule
