`include "fv_check.svh"

module fv_sqs_tdn
  import sqs_pkg::*;
#(
    localparam int FV_CID_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tickets are 0 or 1, and either is followed. The unit only carries
    // tickets, so other values behave alike.
    input logic                   i_cmd_valid,
    input fw_op_e                 i_cmd_op,
    input logic                   i_cmd_ticket,
    input logic   [QID_ARG_W-1:0] i_cmd_sqid,
    input logic   [QID_ARG_W-1:0] i_cmd_cqid,
    input logic   [ FV_CID_W-1:0] i_cmd_cid,
    input logic   [          3:0] i_cmd_eng,
    input logic                   i_cmd_stale,

    input logic i_done_pop,

    input qstate_e [NUM_Q-1:0]            i_sq_state,
    input logic    [NUM_Q-1:0][QID_W-1:0] i_sq_cqid,
    input logic    [NUM_Q-1:0]            i_sq_fenced,
    input qstate_e [NUM_Q-1:0]            i_cq_state,
    input logic    [NUM_Q-1:0]            i_cq_busy,
    input logic                           i_qctl_space,
    input logic                           i_ctx_busy,

    input logic [NUM_WALK-1:0] i_walk_done,
    input logic [NUM_WALK-1:0] i_walk_found,

    input logic [NUM_Q-1:0] i_q_live,
    input logic [NUM_Q-1:0] i_sq_ins_busy,
    input logic [NUM_Q-1:0] i_sq_cpl_busy,

    input logic i_eng_rst_ready,
    input logic i_eng_rst_done,

    input logic [NUM_Q-1:0] i_qfault_pend,

    input logic i_flush,

    input logic i_watch
);

  // entries of the done FIFO
  localparam int DONE_DEPTH = 8;
  localparam int FILL_W = $clog2(DONE_DEPTH + 1);

  logic                       cmd_ready;
  logic                       fwdone_valid;
  logic                       fwdone_ready_r;
  logic       [   FILL_W-1:0] fill_r;
  logic       [   FILL_W-1:0] fill_nxt;
  logic       [          3:0] fwdone_free;
  logic       [ NUM_WALK-1:0] walk_start;
  logic       [ TICKET_W-1:0] fwdone_ticket;
  fw_op_e                     fwdone_op;
  fw_result_e                 fwdone_result;
  logic       [QID_ARG_W-1:0] fwdone_qid;

  sqs_tdn u_tdn (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cmd_valid         (i_cmd_valid),
      .o_cmd_ready         (cmd_ready),
      .i_cmd_op            (i_cmd_op),
      .i_cmd_ticket        (TICKET_W'(i_cmd_ticket)),
      .i_cmd_sqid          (i_cmd_sqid),
      .i_cmd_cqid          (i_cmd_cqid),
      .i_cmd_cid           (CID_W'(i_cmd_cid)),
      .i_cmd_eng           (i_cmd_eng),
      .i_cmd_stale         (i_cmd_stale),
      .i_hcmd_valid        (1'b0),
      .o_hcmd_ready        (),
      .i_hcmd_op           (OP_NOP),
      .i_hcmd_ticket       ('0),
      .i_hcmd_sqid         ('0),
      .i_hcmd_cqid         ('0),
      .o_hdone_valid       (),
      .i_hdone_ready       (1'b1),
      .o_hdone_ticket      (),
      .o_hdone_op          (),
      .o_hdone_result      (),
      .o_hdone_qid         (),
      .o_fwdone_valid      (fwdone_valid),
      .i_fwdone_ready      (fwdone_ready_r),
      .o_fwdone_ticket     (fwdone_ticket),
      .o_fwdone_op         (fwdone_op),
      .o_fwdone_result     (fwdone_result),
      .o_fwdone_qid        (fwdone_qid),
      .i_fwdone_free       (fwdone_free),
      .o_cre_sq_valid      (),
      .o_cre_sq_sqid       (),
      .o_cre_sq_cqid       (),
      .o_cre_cq_valid      (),
      .o_cre_cq_cqid       (),
      .o_del_sq_start_valid(),
      .o_del_sq_start_sqid (),
      .o_del_sq_end_valid  (),
      .o_del_sq_end_sqid   (),
      .o_del_cq_valid      (),
      .o_del_cq_cqid       (),
      .i_sq_state          (i_sq_state),
      .i_sq_cqid           (i_sq_cqid),
      .i_sq_fenced         (i_sq_fenced),
      .i_cq_state          (i_cq_state),
      .i_cq_busy           (i_cq_busy),
      .i_qctl_space        (i_qctl_space),
      .i_ctx_busy          (i_ctx_busy),
      .o_walk_start        (walk_start),
      .o_walk_sqid         (),
      .o_walk_find         (),
      .o_walk_cid          (),
      .o_walk_cause        (),
      .i_walk_done         (i_walk_done),
      .i_walk_found        (i_walk_found),
      .i_q_live            (i_q_live),
      .i_sq_ins_busy       (i_sq_ins_busy),
      .i_sq_cpl_busy       (i_sq_cpl_busy),
      .o_eng_rst_valid     (),
      .i_eng_rst_ready     (i_eng_rst_ready),
      .o_eng_rst_de        (),
      .i_eng_rst_done      (i_eng_rst_done),
      .i_qfault_pend       (i_qfault_pend),
      .o_qfault_take       (),
      .o_qfault_qid        (),
      .i_flush             (i_flush)
  );

  // start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // the command FIFO holds its head until it is taken
  logic                                  cmd_wait_r;
  logic [4+1+2*QID_ARG_W+FV_CID_W+4-1:0] cmd_data_r;

  always_ff @(posedge i_clk) begin
    cmd_wait_r <= i_rst_n && i_cmd_valid && !cmd_ready;
    cmd_data_r <= {i_cmd_op, i_cmd_ticket, i_cmd_sqid, i_cmd_cqid, i_cmd_cid, i_cmd_eng};
  end

  a_cmd_held :
  assume property (@(posedge i_clk) !i_rst_n || !cmd_wait_r || (i_cmd_valid
      && cmd_data_r == {i_cmd_op, i_cmd_ticket, i_cmd_sqid, i_cmd_cqid, i_cmd_cid, i_cmd_eng}));

  // the properties, on the unit's ports
  logic watch_r;

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      watch_r <= i_watch;
    end
  end

  sqs_tdn_props u_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd_ready    (cmd_ready),
      .i_cmd_op       (i_cmd_op),
      .i_cmd_ticket   (TICKET_W'(i_cmd_ticket)),
      .i_fwdone_valid (fwdone_valid),
      .i_fwdone_ready (fwdone_ready_r),
      .i_fwdone_ticket(fwdone_ticket),
      .i_fwdone_op    (fwdone_op),
      .i_fwdone_result(fwdone_result),
      .i_fwdone_qid   (fwdone_qid),
      .i_walk_start   (walk_start),
      .i_walk_done    (i_walk_done),
      .i_flush        (i_flush),
      .i_watch        (TICKET_W'(watch_r))
  );

  // firmware reuses a ticket only after its done entry
  a_ticket_fresh :
  assume property (@(posedge i_clk) !i_rst_n || !(i_cmd_valid && cmd_ready)
      || TICKET_W'(i_cmd_ticket) != TICKET_W'(watch_r) || u_props.pend_r[0] == '0);

  // The done FIFO is read by firmware at will. Its ready and free count lag
  // its fill by a cycle, as the FIFO's own flags do.
  always_comb begin
    fill_nxt = fill_r + FILL_W'(fwdone_valid && fwdone_ready_r) - FILL_W'(i_done_pop && fill_r != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r         <= '0;
      fwdone_ready_r <= 1'b0;
    end else begin
      fill_r         <= fill_nxt;
      fwdone_ready_r <= fill_nxt != FILL_W'(DONE_DEPTH);
    end
  end

  assign fwdone_free = fwdone_ready_r ? 4'(DONE_DEPTH - int'(fill_r)) : '0;

  // the table reports done only for a walk it runs, and found only with done
  a_walk_done :
  assume property (@(posedge i_clk) !i_rst_n || (i_walk_done & ~u_props.walk_busy_r) == '0);
  a_walk_found :
  assume property (@(posedge i_clk) !i_rst_n || (i_walk_found & ~i_walk_done) == '0);

  // Lemmas for the induction. A pending command of the followed ticket is
  // held by exactly one of the head, a slot or the output slice, with its op,
  // and every entry owed to the done FIFO is held and has room there.
  localparam int ENTRY_W = TICKET_W + 4 + 3 + QID_ARG_W;
  localparam int OP_LSB = QID_ARG_W + 3;
  localparam int TICKET_LSB = QID_ARG_W + 7;

  function automatic logic entry_holds(logic [ENTRY_W-1:0] entry, logic [TICKET_W-1:0] ticket);
    return entry[TICKET_LSB+:TICKET_W] == ticket
        && !(entry[OP_LSB+:4] == OP_QUEUE_FAULT && entry[QID_ARG_W-1:0] != '0);
  endfunction

  logic   [ TICKET_W-1:0] watch_ticket;
  fw_op_e                 watch_op;
  logic   [NUM_SLOTS+2:0] holds;
  logic   [NUM_SLOTS+2:0] op_ok;
  logic   [NUM_SLOTS-1:0] slot_busy;
  logic   [NUM_SLOTS-1:0] fault_slot_ok;
  logic   [          3:0] owed;
  logic                   head_busy;
  logic                   holders_ok;
  logic                   head_qid_ok;
  logic                   slice_ok;
  logic                   credit_ok;

  assign watch_ticket = TICKET_W'(watch_r);
  assign watch_op = u_props.op_r[0];
  assign head_busy = u_tdn.u_head.state_r != '0;

  always_comb begin
    holds[0] = head_busy && u_tdn.u_head.ticket_r == watch_ticket;
    op_ok[0] = u_tdn.u_head.op_r == watch_op;
    holds[1] = u_tdn.u_done_slice.out_valid_r &&
        entry_holds(u_tdn.u_done_slice.out_data_r, watch_ticket);
    op_ok[1] = u_tdn.u_done_slice.out_data_r[OP_LSB+:4] == watch_op;
    holds[2] = u_tdn.u_done_slice.skid_valid_r &&
        entry_holds(u_tdn.u_done_slice.skid_data_r, watch_ticket);
    op_ok[2] = u_tdn.u_done_slice.skid_data_r[OP_LSB+:4] == watch_op;
  end

  // a queue-fault slot carries ticket 0 and a queue other than the admin one
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign slot_busy[slot] = u_tdn.g_slot[slot].u_slot.state_r != '0;
    assign holds[slot+3] = slot_busy[slot] && u_tdn.g_slot[slot].u_slot.ticket_r == watch_ticket
        && u_tdn.g_slot[slot].u_slot.op_r != OP_QUEUE_FAULT;
    assign op_ok[slot+3] = u_tdn.g_slot[slot].u_slot.op_r == watch_op;
    assign fault_slot_ok[slot] = !slot_busy[slot]
        || u_tdn.g_slot[slot].u_slot.op_r != OP_QUEUE_FAULT
        || (u_tdn.g_slot[slot].u_slot.ticket_r == '0 && u_tdn.g_slot[slot].u_slot.sqid_r != '0);
  end

  always_comb begin
    owed = 4'(head_busy) + 4'(u_tdn.u_done_slice.out_valid_r) + 4'(u_tdn.u_done_slice.skid_valid_r);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      owed += 4'(slot_busy[slot]);
    end
  end

  assign holders_ok = (u_props.pend_r[0] == '0) ? holds == '0
      : u_props.pend_r[0] == 4'd1 && holds != '0 && (holds & (holds - 1'b1)) == '0
      && (holds & ~op_ok) == '0;
  assign head_qid_ok = !head_busy || u_tdn.u_head.op_r != OP_QUEUE_FAULT
      || u_tdn.u_head.qid_r == '0;
  assign slice_ok = !u_tdn.u_done_slice.skid_valid_r || u_tdn.u_done_slice.out_valid_r;
  assign credit_ok = u_tdn.promised_r == owed && 32'(fill_r) + 32'(u_tdn.promised_r) <= DONE_DEPTH;

  `SQS_FV_CHECK(1, l_holders, holders_ok)
  `SQS_FV_CHECK(1, l_fault_slots, fault_slot_ok == '1)
  `SQS_FV_CHECK(1, l_head_qid, head_qid_ok)
  `SQS_FV_CHECK(1, l_slice, slice_ok)
  `SQS_FV_CHECK(1, l_credit, credit_ok)

  // the hardware command port is tied off, so no command is routed to it
  logic no_hw;
  assign no_hw = !u_tdn.u_head.hw_r && u_tdn.slot_hw_r == '0 && u_tdn.u_merge.hout_r == '0;
  `SQS_FV_CHECK(1, l_no_hw, no_hw)

endmodule
