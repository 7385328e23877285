module sqs_tdn_head
  import sqs_pkg::*;
#(
    localparam int QID_SPAN = 2 ** QID_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                   i_cmd_take,
    input  logic                   i_cmd_hw,
    input  fw_op_e                 i_cmd_op,
    input  logic   [ TICKET_W-1:0] i_cmd_ticket,
    input  logic   [QID_ARG_W-1:0] i_cmd_sqid,
    input  logic   [QID_ARG_W-1:0] i_cmd_cqid,
    input  logic   [    CID_W-1:0] i_cmd_cid,
    input  logic   [          3:0] i_cmd_eng,
    input  logic                   i_cmd_stale,
    output logic                   o_empty,
    output logic                   o_claims_slot,
    output logic                   o_hw,

    input logic i_turn,
    input logic i_decide_ok,
    input logic i_pulse_free,
    input logic i_slot_free,

    input qstate_e [QID_SPAN-1:0]            i_sq_state_all,
    input qstate_e [QID_SPAN-1:0]            i_cq_state_all,
    input logic    [QID_SPAN-1:0]            i_cq_busy_all,
    input qstate_e [   NUM_Q-1:0]            i_sq_state,
    input logic    [   NUM_Q-1:0][QID_W-1:0] i_sq_cqid,

    output logic                  o_cre_sq,
    output logic                  o_cre_cq,
    output logic                  o_del_sq,
    output logic                  o_del_cq,
    output logic                  o_start,
    output fw_op_e                o_op,
    output logic   [TICKET_W-1:0] o_ticket,
    output logic   [   QID_W-1:0] o_sqid,
    output logic   [   QID_W-1:0] o_cqid,
    output logic   [   CID_W-1:0] o_cid,

    output logic                       o_report_req,
    input  logic                       i_report_grant,
    output fw_result_e                 o_report_result,
    output logic       [QID_ARG_W-1:0] o_report_qid,

    output logic            o_eng_rst_valid,
    input  logic            i_eng_rst_ready,
    output logic [DE_W-1:0] o_eng_rst_de,
    input  logic            i_eng_rst_done
);

  typedef enum logic [3:0] {
    H_EMPTY     = 4'd0,
    H_LOOKUP    = 4'd1,
    H_DECIDE    = 4'd2,
    H_CQ_MATCH  = 4'd3,
    H_CQ_REDUCE = 4'd4,
    H_CQ_CHECK  = 4'd5,
    H_CQ_DRAIN  = 4'd6,
    H_ENG_REQ   = 4'd7,
    H_ENG_WAIT  = 4'd8,
    H_REPORT    = 4'd9
  } head_state_e;

  function automatic logic qid_in_range(logic [QID_ARG_W-1:0] qid);
    return int'(qid) <= NUM_IOQ;
  endfunction

  // the hardware command port carries queue creates and deletes only
  function automatic logic hw_op_ok(fw_op_e op);
    return op == OP_CREATE_SQ || op == OP_CREATE_CQ || op == OP_DELETE_SQ || op == OP_DELETE_CQ;
  endfunction

  head_state_e                 state_r;
  head_state_e                 state_nxt;
  fw_op_e                      op_r;
  logic        [ TICKET_W-1:0] ticket_r;
  logic        [    QID_W-1:0] sqid_r;
  logic        [    QID_W-1:0] cqid_r;
  logic        [    CID_W-1:0] cid_r;
  logic        [     DE_W-1:0] de_r;
  logic        [QID_ARG_W-1:0] qid_r;
  logic                        hw_r;
  logic                        op_bad_r;
  fw_result_e                  result_r;
  fw_result_e                  result_nxt;
  logic                        cre_sq;
  logic                        cre_cq;
  logic                        del_sq;
  logic                        del_cq;
  logic                        start;
  logic                        decide;
  logic                        sq_in_range_r;
  logic                        sq_ok_r;
  logic                        cq_ok_r;
  logic                        eng_ok_r;
  qstate_e                     sq_now_r;
  qstate_e                     cq_now_r;
  logic                        cq_busy_now_r;
  logic        [    NUM_Q-1:0] bound_match_r;
  logic                        bound_live_r;

  assign decide = i_turn && i_decide_ok;

  // lookups
  always_ff @(posedge i_clk) begin
    sq_now_r <= i_sq_state_all[sqid_r];
    cq_now_r <= i_cq_state_all[cqid_r];
    cq_busy_now_r <= i_cq_busy_all[cqid_r];
  end

  // bound sq check for delete cq, one register stage per step
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_Q; q++) begin
      bound_match_r[q] <= (i_sq_cqid[q] == cqid_r)
          && (i_sq_state[q] == Q_ACTIVE || i_sq_state[q] == Q_DRAINING);
    end
    bound_live_r <= bound_match_r != '0;
  end

  // decision
  always_comb begin
    state_nxt = state_r;
    result_nxt = result_r;
    cre_sq = 1'b0;
    cre_cq = 1'b0;
    del_sq = 1'b0;
    del_cq = 1'b0;
    start = 1'b0;

    case (state_r)
      H_EMPTY: begin
        if (i_cmd_take) begin
          state_nxt = (i_flush || i_cmd_stale) ? H_REPORT : H_LOOKUP;
          if (i_flush || i_cmd_stale) begin
            result_nxt = RES_FLUSHED;
          end
        end
      end

      H_DECIDE: begin
        if (decide && op_bad_r) begin
          state_nxt  = H_REPORT;
          result_nxt = RES_INVALID;
        end else if (decide) begin
          case (op_r)
            OP_CREATE_CQ: begin
              if (!cq_ok_r || !(cq_now_r == Q_IDLE || cq_now_r == Q_DELETED)) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_INVALID;
              end else if (i_pulse_free) begin
                cre_cq = 1'b1;
                state_nxt = H_REPORT;
                result_nxt = RES_OK;
              end
            end

            OP_CREATE_SQ: begin
              if (!sq_ok_r || !cq_ok_r) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_INVALID;
              end else if (sq_now_r == Q_ACTIVE || sq_now_r == Q_DRAINING) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_REFUSED;
              end else if (cq_now_r != Q_ACTIVE) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_INVALID;
              end else if (i_pulse_free) begin
                cre_sq = 1'b1;
                state_nxt = H_REPORT;
                result_nxt = RES_OK;
              end
            end

            OP_DELETE_SQ: begin
              if (!sq_ok_r) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_INVALID;
              end else if (sq_now_r == Q_DRAINING) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_REFUSED;
              end else if (sq_now_r != Q_ACTIVE) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_OK;
              end else if (i_slot_free && i_pulse_free) begin
                del_sq = 1'b1;
                start = 1'b1;
                state_nxt = H_EMPTY;
              end
            end

            OP_DELETE_CQ: begin
              if (!cq_ok_r || cq_now_r != Q_ACTIVE) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_INVALID;
              end else begin
                state_nxt = H_CQ_MATCH;
              end
            end

            OP_ABORT: begin
              if (!sq_in_range_r || sq_now_r != Q_ACTIVE) begin
                state_nxt  = H_REPORT;
                result_nxt = RES_NOT_FOUND;
              end else if (i_slot_free) begin
                start = 1'b1;
                state_nxt = H_EMPTY;
              end
            end

            OP_RESET_ENGINE: begin
              if (eng_ok_r) begin
                state_nxt = H_ENG_REQ;
              end else begin
                state_nxt  = H_REPORT;
                result_nxt = RES_INVALID;
              end
            end

            default: begin
              state_nxt  = H_REPORT;
              result_nxt = RES_INVALID;
            end
          endcase
        end
      end

      H_LOOKUP: state_nxt = H_DECIDE;

      H_CQ_MATCH: state_nxt = H_CQ_REDUCE;

      H_CQ_REDUCE: state_nxt = H_CQ_CHECK;

      H_CQ_CHECK: begin
        if (decide) begin
          if (bound_live_r) begin
            state_nxt  = H_REPORT;
            result_nxt = RES_REFUSED;
          end else begin
            state_nxt = H_CQ_DRAIN;
          end
        end
      end

      H_CQ_DRAIN: begin
        if (decide && !cq_busy_now_r && i_pulse_free) begin
          del_cq = 1'b1;
          state_nxt = H_REPORT;
          result_nxt = RES_OK;
        end
      end

      H_ENG_REQ: begin
        if (i_eng_rst_ready) begin
          state_nxt = H_ENG_WAIT;
        end
      end

      H_ENG_WAIT: begin
        if (i_eng_rst_done) begin
          state_nxt  = H_REPORT;
          result_nxt = RES_OK;
        end
      end

      H_REPORT: begin
        if (i_report_grant) begin
          state_nxt = H_EMPTY;
        end
      end

      default: ;
    endcase

    // a controller reset ends the command where it stands
    if (i_flush && state_r != H_EMPTY) begin
      if (state_r == H_REPORT && i_report_grant) begin
        state_nxt = H_EMPTY;
      end else begin
        state_nxt  = H_REPORT;
        result_nxt = RES_FLUSHED;
      end
      cre_sq = 1'b0;
      cre_cq = 1'b0;
      del_sq = 1'b0;
      del_cq = 1'b0;
      start  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= H_EMPTY;
      result_r <= RES_OK;
      hw_r     <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      result_r <= result_nxt;
      if (i_cmd_take) begin
        hw_r <= i_cmd_hw;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_take) begin
      op_r          <= i_cmd_op;
      ticket_r      <= i_cmd_ticket;
      sqid_r        <= i_cmd_sqid[QID_W-1:0];
      cqid_r        <= i_cmd_cqid[QID_W-1:0];
      cid_r         <= i_cmd_cid;
      de_r          <= i_cmd_eng[DE_W-1:0];
      sq_in_range_r <= qid_in_range(i_cmd_sqid);
      sq_ok_r       <= qid_in_range(i_cmd_sqid) && (i_cmd_sqid != '0);
      cq_ok_r       <= qid_in_range(i_cmd_cqid) && (i_cmd_cqid != '0);
      eng_ok_r      <= int'(i_cmd_eng) < NUM_DE;
      op_bad_r      <= i_cmd_hw && !hw_op_ok(i_cmd_op);
      case (i_cmd_op)
        OP_CREATE_CQ, OP_DELETE_CQ: qid_r <= i_cmd_cqid;
        OP_CREATE_SQ, OP_DELETE_SQ, OP_ABORT: qid_r <= i_cmd_sqid;
        default: qid_r <= '0;
      endcase
    end
  end

  // A delete or abort taken with a slot free keeps that slot until it has
  // decided, so a queue fault cannot leave it waiting outside the FIFO.
  assign o_claims_slot = (state_r == H_LOOKUP || state_r == H_DECIDE)
      && (op_r == OP_DELETE_SQ || op_r == OP_ABORT);

  // outputs
  assign o_empty = state_r == H_EMPTY;
  assign o_hw = hw_r;
  assign o_cre_sq = cre_sq;
  assign o_cre_cq = cre_cq;
  assign o_del_sq = del_sq;
  assign o_del_cq = del_cq;
  assign o_start = start;
  assign o_op = op_r;
  assign o_ticket = ticket_r;
  assign o_sqid = sqid_r;
  assign o_cqid = cqid_r;
  assign o_cid = cid_r;
  assign o_report_req = state_r == H_REPORT;
  assign o_report_result = result_r;
  assign o_report_qid = qid_r;
  assign o_eng_rst_valid = (state_r == H_ENG_REQ) && !i_flush;
  assign o_eng_rst_de = de_r;

`ifndef SYNTHESIS
  logic eng_rst_stall;
  logic bound_live_now;

  assign eng_rst_stall = o_eng_rst_valid && !i_eng_rst_ready;

  always_comb begin
    bound_live_now = 1'b0;
    for (int q = 0; q < NUM_Q; q++) begin
      bound_live_now |= (i_sq_cqid[q] == cqid_r)
          && (i_sq_state[q] == Q_ACTIVE || i_sq_state[q] == Q_DRAINING);
    end
  end

  // The decision right is given once the queue view has been still for as
  // many cycles as the deepest lookup here, so every lookup must be current.
  a_lookup_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == H_DECIDE && decide
      |-> sq_now_r == i_sq_state_all[sqid_r] && cq_now_r == i_cq_state_all[cqid_r]);
  a_bound_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == H_CQ_CHECK && decide |-> bound_live_r == bound_live_now);

  a_take_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_take |-> state_r == H_EMPTY);
  a_finds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == H_DECIDE && i_decide_ok && sq_now_r == Q_ACTIVE
      && ((op_r == OP_DELETE_SQ && sq_ok_r) || (op_r == OP_ABORT && sq_in_range_r))
      |-> i_slot_free);
  a_eng_rst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eng_rst_stall |=> o_eng_rst_valid || i_flush);
  a_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cre_sq, cre_cq, del_sq, del_cq}
  ));
  a_report_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_report_grant |-> o_report_req);
`endif

endmodule
