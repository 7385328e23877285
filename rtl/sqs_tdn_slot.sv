module sqs_tdn_slot
  import sqs_pkg::*;
#(
    localparam int QID_SPAN = 2 ** QID_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                  i_start,
    input  fw_op_e                i_start_op,
    input  logic   [TICKET_W-1:0] i_start_ticket,
    input  logic   [   QID_W-1:0] i_start_sqid,
    input  logic   [   CID_W-1:0] i_start_cid,
    output logic                  o_busy,

    output logic               o_walk_start,
    output logic   [QID_W-1:0] o_walk_sqid,
    output logic               o_walk_find,
    output logic   [CID_W-1:0] o_walk_cid,
    output cause_e             o_walk_cause,
    input  logic               i_walk_done,
    input  logic               i_walk_found,

    input logic [QID_SPAN-1:0] i_sq_fenced,
    input logic [QID_SPAN-1:0] i_q_live,
    input logic [QID_SPAN-1:0] i_sq_ins_busy,
    input logic [QID_SPAN-1:0] i_sq_cpl_busy,

    output logic             o_end_req,
    output logic [QID_W-1:0] o_end_sqid,
    input  logic             i_end_grant,

    output logic                      o_done_req,
    input  logic                      i_done_grant,
    output logic       [TICKET_W-1:0] o_done_ticket,
    output fw_op_e                    o_done_op,
    output fw_result_e                o_done_result,
    output logic       [   QID_W-1:0] o_done_qid
);

  typedef enum logic [2:0] {
    S_IDLE   = 3'd0,
    S_WALK1  = 3'd1,
    S_FENCE  = 3'd2,
    S_WALK2  = 3'd3,
    S_EMPTY  = 3'd4,
    S_END    = 3'd5,
    S_FIND   = 3'd6,
    S_REPORT = 3'd7
  } slot_state_e;

  slot_state_e                state_r;
  slot_state_e                state_nxt;
  fw_op_e                     op_r;
  logic        [TICKET_W-1:0] ticket_r;
  logic        [   QID_W-1:0] sqid_r;
  logic        [   CID_W-1:0] cid_r;
  fw_result_e                 result_r;
  fw_result_e                 result_nxt;
  logic                       walk_start_r;
  logic                       walk_start_nxt;
  logic                       fenced;
  logic                       live;
  logic                       inserting;
  logic                       completing;

  assign fenced     = i_sq_fenced[sqid_r];
  assign live       = i_q_live[sqid_r];
  assign inserting  = i_sq_ins_busy[sqid_r];
  assign completing = i_sq_cpl_busy[sqid_r];

  always_comb begin
    state_nxt = state_r;
    result_nxt = result_r;
    walk_start_nxt = 1'b0;

    case (state_r)
      S_IDLE: begin
        if (i_start) begin
          state_nxt = (i_start_op == OP_ABORT) ? S_FIND : S_WALK1;
          walk_start_nxt = 1'b1;
        end
      end

      // first walk, started together with the fence
      S_WALK1: begin
        if (i_walk_done) begin
          state_nxt = S_FENCE;
        end
      end

      // Inserts taken up to the fence acknowledge may still be in the
      // table's insert lane, so the second walk starts once they are listed.
      S_FENCE: begin
        if (fenced && !inserting) begin
          state_nxt = S_WALK2;
          walk_start_nxt = 1'b1;
        end
      end

      S_WALK2: begin
        if (i_walk_done) begin
          state_nxt = S_EMPTY;
        end
      end

      // aborting tags leave the list as their bursts drain, and their
      // completions must reach the cq post engine before the end
      S_EMPTY: begin
        if (!live && !completing) begin
          state_nxt = S_END;
        end
      end

      S_END: begin
        if (i_end_grant) begin
          state_nxt  = S_REPORT;
          result_nxt = RES_OK;
        end
      end

      S_FIND: begin
        if (i_walk_done) begin
          state_nxt  = S_REPORT;
          result_nxt = i_walk_found ? RES_OK : RES_NOT_FOUND;
        end
      end

      S_REPORT: begin
        if (i_done_grant) begin
          state_nxt = S_IDLE;
        end
      end

      default: ;
    endcase

    // a controller reset ends the slot where it stands
    if (i_flush && state_r != S_IDLE) begin
      state_nxt = S_REPORT;
      walk_start_nxt = 1'b0;
      if (!(state_r == S_REPORT && i_done_grant)) begin
        result_nxt = RES_FLUSHED;
      end else begin
        state_nxt = S_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      result_r     <= RES_OK;
      walk_start_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      result_r     <= result_nxt;
      walk_start_r <= walk_start_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_start) begin
      op_r     <= i_start_op;
      ticket_r <= i_start_ticket;
      sqid_r   <= i_start_sqid;
      cid_r    <= i_start_cid;
    end
  end

  assign o_busy = state_r != S_IDLE;

  assign o_walk_start = walk_start_r && !i_flush;
  assign o_walk_sqid = sqid_r;
  assign o_walk_find = op_r == OP_ABORT;
  assign o_walk_cid = cid_r;
  assign o_walk_cause = (op_r == OP_ABORT) ? CAUSE_ABORT_REQ
      : (op_r == OP_QUEUE_FAULT) ? CAUSE_QUEUE_FAULT : CAUSE_SQ_DELETED;

  assign o_end_req = state_r == S_END && !i_flush;
  assign o_end_sqid = sqid_r;

  assign o_done_req = state_r == S_REPORT;
  assign o_done_ticket = ticket_r;
  assign o_done_op = op_r;
  assign o_done_result = result_r;
  assign o_done_qid = sqid_r;

`ifndef SYNTHESIS
  logic walking;
  logic walking_q;
  logic walk_done_q;

  assign walking = state_r == S_WALK1 || state_r == S_WALK2 || state_r == S_FIND;

  always_ff @(posedge i_clk) begin
    walking_q   <= walking;
    walk_done_q <= i_walk_done;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);
  a_start_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_start_op inside {OP_DELETE_SQ, OP_ABORT, OP_QUEUE_FAULT});
  a_done_while_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_walk_done |-> walking);
  a_end_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end_grant |-> o_end_req);
  a_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_grant |-> o_done_req);
  // nothing enters the list of a fenced SQ once its second walk has started
  a_no_insert_after_walk2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r inside {S_WALK2, S_EMPTY, S_END} |-> !inserting);
  a_end_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == S_END |-> !live && !completing);
  a_one_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_start |-> !walking_q || walk_done_q);
`endif

endmodule
