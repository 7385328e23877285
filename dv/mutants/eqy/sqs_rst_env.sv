module sqs_rst_env
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_hreg_valid,
    output logic        o_hreg_ready,
    input  logic [ 7:0] i_hreg_addr,
    input  logic [31:0] i_hreg_data,

    output logic       o_csts_rdy,
    output logic       o_csts_cfs,
    output logic [1:0] o_csts_shst,
    output logic       o_csts_nssro,

    input  logic i_flr_req,
    output logic o_flr_ack,

    output logic o_gfence,
    input  logic i_gfence_ack,
    output logic o_gfence_acked,

    output logic [63:0] o_adm_sq_base,
    output logic [11:0] o_adm_sq_size,
    output logic [63:0] o_adm_cq_base,
    output logic [11:0] o_adm_cq_size,

    output logic             o_silent,
    output logic             o_tbl_clear,
    input  logic             i_clear_done,
    output logic             o_q_clear,
    output logic             o_adm_load,
    output logic             o_resetting,
    output logic             o_quiesce_all,
    output logic             o_reset_seq,
    input  logic             i_reset_seq_done,
    input  logic             i_all_drained,
    input  logic             i_table_empty,
    input  logic [NUM_Q-1:0] i_sq_ins_busy,
    input  logic             i_cpl_busy,
    input  logic             i_cq_any_busy,

    input logic [TIMEOUT_W-1:0] i_shn_timeout,
    input logic                 i_fatal_nxt,

    output ctrl_state_e o_ctrl_state
);

  // In the block i_fatal is the event unit's fatal_r, a flop cleared by the
  // same i_rst_n, so it is low in the first cycle after a reset.
  logic env_fatal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      env_fatal_r <= 1'b0;
    end else begin
      env_fatal_r <= i_fatal_nxt;
    end
  end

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
      .o_gfence_acked  (o_gfence_acked),
      .o_adm_sq_base   (o_adm_sq_base),
      .o_adm_sq_size   (o_adm_sq_size),
      .o_adm_cq_base   (o_adm_cq_base),
      .o_adm_cq_size   (o_adm_cq_size),
      .o_silent        (o_silent),
      .o_tbl_clear     (o_tbl_clear),
      .i_clear_done    (i_clear_done),
      .o_q_clear       (o_q_clear),
      .o_adm_load      (o_adm_load),
      .o_resetting     (o_resetting),
      .o_quiesce_all   (o_quiesce_all),
      .o_reset_seq     (o_reset_seq),
      .i_reset_seq_done(i_reset_seq_done),
      .i_all_drained   (i_all_drained),
      .i_table_empty   (i_table_empty),
      .i_sq_ins_busy   (i_sq_ins_busy),
      .i_cpl_busy      (i_cpl_busy),
      .i_cq_any_busy   (i_cq_any_busy),
      .i_shn_timeout   (i_shn_timeout),
      .i_fatal         (env_fatal_r),
      .o_ctrl_state    (o_ctrl_state)
  );

endmodule
