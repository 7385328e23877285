module sqs_vqm_cpl_env
  import sqs_pkg::CID_W;
  import sqs_pkg::STATUS_W;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_cqe_valid,
    output logic                o_cqe_ready,
    input  logic [    PQ_W-1:0] i_cqe_cqid,
    input  logic [    PQ_W-1:0] i_cqe_sqid,
    input  logic [   CID_W-1:0] i_cqe_cid,
    input  logic [STATUS_W-1:0] i_cqe_status,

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

    input  logic [NUM_FN-1:0][   PQ_W-1:0] i_fn_base,
    input  logic [NUM_PQ-1:0][   FN_W-1:0] i_pq_owner,
    input  logic [NUM_FN-1:0]              i_fn_cpl_drop,
    input  logic [NUM_PQ-1:0][  PTR_W-1:0] i_sq_head,
    input  logic [NUM_PQ-1:0][QSIZE_W-1:0] i_cq_size,
    input  logic [ADM_SIZE_W-1:0]          i_adm_cq_size,
    input  logic                           i_cq_create_valid,
    input  logic [  PQ_W-1:0]              i_cq_create_pq,
    input  logic                           i_q_clear,
    output logic [NUM_PQ-1:0][  PTR_W-1:0] o_cq_tail,

    output logic            o_cqe_drop_valid,
    output logic [PQ_W-1:0] o_cqe_drop_cqid,
    output logic            o_rel_valid,
    output logic [PQ_W-1:0] o_rel_sq_pq,
    output logic [PQ_W-1:0] o_rel_cq_pq,
    output logic            o_rel_dropped,
    output logic            o_cpl_drop
);

  // The scheduler, the only reader of the release, registers rel_dropped and
  // uses it only together with rel_valid, so the flag is compared only there.
  logic rel_dropped;

  assign o_rel_dropped = rel_dropped && o_rel_valid;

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
      .i_fn_base        (i_fn_base),
      .i_pq_owner       (i_pq_owner),
      .i_fn_cpl_drop    (i_fn_cpl_drop),
      .i_sq_head        (i_sq_head),
      .i_cq_size        (i_cq_size),
      .i_adm_cq_size    (i_adm_cq_size),
      .i_cq_create_valid(i_cq_create_valid),
      .i_cq_create_pq   (i_cq_create_pq),
      .i_q_clear        (i_q_clear),
      .o_cq_tail        (o_cq_tail),
      .o_cqe_drop_valid (o_cqe_drop_valid),
      .o_cqe_drop_cqid  (o_cqe_drop_cqid),
      .o_rel_valid      (o_rel_valid),
      .o_rel_sq_pq      (o_rel_sq_pq),
      .o_rel_cq_pq      (o_rel_cq_pq),
      .o_rel_dropped    (rel_dropped),
      .o_cpl_drop       (o_cpl_drop)
  );

endmodule
