module sqs_tdn_merge
  import sqs_pkg::*;
#(
    localparam int QID_SPAN = 2 ** QID_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // firmware command FIFO head
    input  logic                   i_cmd_valid,
    output logic                   o_cmd_ready,
    input  fw_op_e                 i_cmd_op,
    input  logic   [ TICKET_W-1:0] i_cmd_ticket,
    input  logic   [QID_ARG_W-1:0] i_cmd_sqid,
    input  logic   [QID_ARG_W-1:0] i_cmd_cqid,
    input  logic   [    CID_W-1:0] i_cmd_cid,
    input  logic   [          3:0] i_cmd_eng,
    input  logic                   i_cmd_stale,

    // hardware command port
    input  logic                   i_hcmd_valid,
    output logic                   o_hcmd_ready,
    input  fw_op_e                 i_hcmd_op,
    input  logic   [HTICKET_W-1:0] i_hcmd_ticket,
    input  logic   [    QID_W-1:0] i_hcmd_sqid,
    input  logic   [    QID_W-1:0] i_hcmd_cqid,

    // conditions of the teardown sequencer
    input  logic                   i_head_empty,
    input  logic                   i_qf_turn,
    input  logic                   i_fw_credit_ok,
    input  logic                   i_slot_any_free,
    input  logic                   i_decide_ok,
    input  qstate_e [QID_SPAN-1:0] i_sq_state_all,
    output logic                   o_blocked,
    output logic                   o_slot_claim,

    // the command taken, to the head
    output logic                   o_take,
    output logic                   o_take_fw,
    output logic                   o_take_hw,
    output fw_op_e                 o_op,
    output logic   [ TICKET_W-1:0] o_ticket,
    output logic   [QID_ARG_W-1:0] o_sqid,
    output logic   [QID_ARG_W-1:0] o_cqid,
    output logic   [    CID_W-1:0] o_cid,
    output logic   [          3:0] o_eng,
    output logic                   o_needs_slot,

    // done entries of hardware commands
    input  logic                       i_hdone_push,
    input  logic       [HTICKET_W-1:0] i_hdone_ticket,
    input  fw_op_e                     i_hdone_op,
    input  fw_result_e                 i_hdone_result,
    input  logic       [    QID_W-1:0] i_hdone_qid,
    output logic                       o_hdone_valid,
    input  logic                       i_hdone_ready,
    output logic       [HTICKET_W-1:0] o_hdone_ticket,
    output fw_op_e                     o_hdone_op,
    output fw_result_e                 o_hdone_result,
    output logic       [    QID_W-1:0] o_hdone_qid
);

  // hardware commands not yet answered on o_hdone, at most one done entry each
  localparam int HDONE_DEPTH = 8;
  localparam int HOUT_W = $clog2(HDONE_DEPTH + 1);
  localparam int HDONE_W = HTICKET_W + 4 + 3 + QID_W;

  function automatic logic qid_in_range(logic [QID_ARG_W-1:0] qid);
    return int'(qid) <= NUM_IOQ;
  endfunction

  function automatic logic needs_slot(fw_op_e op, logic [QID_ARG_W-1:0] sqid, qstate_e state);
    return qid_in_range(sqid) && state == Q_ACTIVE &&
        ((op == OP_DELETE_SQ && sqid != '0) || op == OP_ABORT);
  endfunction

  logic                 fw_needs_slot;
  logic                 hw_needs_slot;
  logic                 fw_peek_valid_r;
  logic                 fw_peek_slot_r;
  logic                 hw_peek_valid_r;
  logic                 hw_peek_slot_r;
  logic                 fw_can;
  logic                 hw_can;
  logic                 fw_could;
  logic                 hw_could;
  logic                 blocked_r;
  logic                 hw_next_r;
  logic                 fw_take;
  logic                 hw_take;
  logic [QID_ARG_W-1:0] hw_sqid;
  logic [QID_ARG_W-1:0] hw_cqid;

  // hardware done credit
  logic [   HOUT_W-1:0] hout_r;
  logic [   HOUT_W-1:0] hout_nxt;
  logic                 hcredit_ok_r;
  logic                 awake_r;
  logic                 hdone_take;
  logic                 hdone_push_ready;
  logic [  HDONE_W-1:0] hdone_data;
  logic [   HOUT_W-1:0] unused_hdone_count;

  // the port's QIDs widened to the command argument width
  always_comb begin
    hw_sqid = '0;
    hw_cqid = '0;
    hw_sqid[QID_W-1:0] = i_hcmd_sqid;
    hw_cqid[QID_W-1:0] = i_hcmd_cqid;
  end

  // Each source's head is classified a cycle ahead, which keeps the queue
  // state lookup off the ready path. A classification is used only for a
  // command that was already waiting in the cycle before.
  assign fw_needs_slot = needs_slot(i_cmd_op, i_cmd_sqid, i_sq_state_all[i_cmd_sqid[QID_W-1:0]]);
  assign hw_needs_slot = needs_slot(i_hcmd_op, hw_sqid, i_sq_state_all[i_hcmd_sqid]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_peek_valid_r <= 1'b0;
      hw_peek_valid_r <= 1'b0;
    end else begin
      fw_peek_valid_r <= i_cmd_valid && !fw_take;
      hw_peek_valid_r <= i_hcmd_valid && !hw_take;
    end
  end

  always_ff @(posedge i_clk) begin
    fw_peek_slot_r <= fw_needs_slot;
    hw_peek_slot_r <= hw_needs_slot;
  end

  // A source can be taken when the head is free, its done entry has room, and
  // either a slot is free or the command is known not to need one.
  assign fw_can = i_head_empty && !i_qf_turn && i_fw_credit_ok
      && (i_flush || i_cmd_stale || i_slot_any_free
          || (fw_peek_valid_r && i_decide_ok && !fw_peek_slot_r));
  assign hw_can = i_head_empty && !i_qf_turn && hcredit_ok_r
      && (i_flush || i_slot_any_free || (hw_peek_valid_r && i_decide_ok && !hw_peek_slot_r));

  // Whether a source could be taken, for the queue-fault turn, is registered so
  // that the turn stays a function of registers. It leaves out the turn itself
  // and the view settling, which holds up both sides alike.
  assign fw_could = i_cmd_valid && i_head_empty && i_fw_credit_ok
      && (i_flush || i_cmd_stale || i_slot_any_free || (fw_peek_valid_r && !fw_peek_slot_r));
  assign hw_could = i_hcmd_valid && i_head_empty && hcredit_ok_r
      && (i_flush || i_slot_any_free || (hw_peek_valid_r && !hw_peek_slot_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= 1'b0;
    end else begin
      blocked_r <= !(fw_could || hw_could);
    end
  end

  assign o_blocked = blocked_r;

  // a source holds a command that waits for a slot and could be taken with one
  assign o_slot_claim = i_head_empty
      && ((fw_peek_valid_r && fw_peek_slot_r && i_fw_credit_ok && !i_cmd_stale)
          || (hw_peek_valid_r && hw_peek_slot_r && hcredit_ok_r));

  // round robin between the two sources, the firmware FIFO first after reset
  assign o_cmd_ready = fw_can && !(i_hcmd_valid && hw_can && hw_next_r);
  assign o_hcmd_ready = hw_can && !(i_cmd_valid && fw_can && !hw_next_r);
  assign fw_take = i_cmd_valid && o_cmd_ready;
  assign hw_take = i_hcmd_valid && o_hcmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hw_next_r <= 1'b0;
    end else if (fw_take) begin
      hw_next_r <= 1'b1;
    end else if (hw_take) begin
      hw_next_r <= 1'b0;
    end
  end

  // the command taken
  assign o_take = fw_take || hw_take;
  assign o_take_fw = fw_take;
  assign o_take_hw = hw_take;
  assign o_op = hw_take ? i_hcmd_op : i_cmd_op;
  assign o_ticket = hw_take ? TICKET_W'(i_hcmd_ticket) : i_cmd_ticket;
  assign o_sqid = hw_take ? hw_sqid : i_cmd_sqid;
  assign o_cqid = hw_take ? hw_cqid : i_cmd_cqid;
  assign o_cid = hw_take ? '0 : i_cmd_cid;
  assign o_eng = hw_take ? '0 : i_cmd_eng;
  assign o_needs_slot = hw_take ? hw_needs_slot : fw_needs_slot;

  // hardware done credit: a command is taken only while fewer than
  // HDONE_DEPTH are unanswered, so its done entry always finds room
  assign hdone_take = o_hdone_valid && i_hdone_ready;
  assign hout_nxt = hout_r + HOUT_W'(hw_take) - HOUT_W'(hdone_take);

  // the port stays closed in the first cycle after reset, as every port does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r      <= 1'b0;
      hout_r       <= '0;
      hcredit_ok_r <= 1'b0;
    end else begin
      awake_r      <= 1'b1;
      hout_r       <= hout_nxt;
      hcredit_ok_r <= awake_r && hout_nxt < HOUT_W'(HDONE_DEPTH);
    end
  end

  sqs_fifo #(
      .WIDTH(HDONE_W),
      .DEPTH(HDONE_DEPTH)
  ) u_hdone (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_hdone_push),
      .o_push_ready(hdone_push_ready),
      .i_push_data ({i_hdone_ticket, i_hdone_op, i_hdone_result, i_hdone_qid}),
      .o_pop_valid (o_hdone_valid),
      .i_pop_ready (i_hdone_ready),
      .o_pop_data  (hdone_data),
      .o_count     (unused_hdone_count)
  );

  assign o_hdone_ticket = hdone_data[HDONE_W-1-:HTICKET_W];
  assign o_hdone_op = fw_op_e'(hdone_data[3+QID_W+:4]);
  assign o_hdone_result = fw_result_e'(hdone_data[QID_W+:3]);
  assign o_hdone_qid = hdone_data[QID_W-1:0];

`ifndef SYNTHESIS
  // the port's own rules: valid and payload held until taken
  a_hcmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hcmd_valid && !o_hcmd_ready |=> i_hcmd_valid
      && $stable(
      {i_hcmd_op, i_hcmd_ticket, i_hcmd_sqid, i_hcmd_cqid}
  ));
  a_hdone_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdone_valid && !i_hdone_ready |=> o_hdone_valid
      && $stable(
      {o_hdone_ticket, o_hdone_op, o_hdone_result, o_hdone_qid}
  ));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fw_take && hw_take));
  a_hdone_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdone_push |-> hdone_push_ready);
  a_hdone_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdone_push |-> hout_r != '0);
  a_hout_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hout_r <= HOUT_W'(HDONE_DEPTH));
  a_hw_slot_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hw_take && !i_flush && hw_needs_slot |-> i_slot_any_free);
`endif

endmodule
