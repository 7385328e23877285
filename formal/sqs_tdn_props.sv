module sqs_tdn_props
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // command and done streams
    input logic                       i_cmd_valid,
    input logic                       i_cmd_ready,
    input fw_op_e                     i_cmd_op,
    input logic       [ TICKET_W-1:0] i_cmd_ticket,
    input logic                       i_fwdone_valid,
    input logic                       i_fwdone_ready,
    input logic       [ TICKET_W-1:0] i_fwdone_ticket,
    input fw_op_e                     i_fwdone_op,
    input fw_result_e                 i_fwdone_result,
    input logic       [QID_ARG_W-1:0] i_fwdone_qid,

    // walks
    input logic [NUM_WALK-1:0] i_walk_start,
    input logic [NUM_WALK-1:0] i_walk_done,

    input logic i_flush,

    // ticket followed by the proof, unused in simulation
    input logic [TICKET_W-1:0] i_watch
);

  // A command ends at the latest this many cycles into a controller reset.
  localparam int FLUSH_LIMIT = 12;
  localparam int AGE_W = $clog2(FLUSH_LIMIT + 1);
  localparam int PEND_W = 4;

`ifdef FORMAL
  // The proof follows one ticket, left free, so it covers every value.
  localparam int NUM_KEPT = 1;
`else
  localparam int NUM_KEPT = 2 ** TICKET_W;
  logic unused_watch;

  assign unused_watch = ^i_watch;
`endif
  localparam int KEPT_W = (NUM_KEPT > 1) ? $clog2(NUM_KEPT) : 1;

  // commands taken and done entries written
  logic              cmd_take;
  logic              done_take;
  logic              unsolicited;
  logic              take_kept;
  logic              done_kept;
  logic [KEPT_W-1:0] take_index;
  logic [KEPT_W-1:0] done_index;

  assign cmd_take = i_cmd_valid && i_cmd_ready;
  assign done_take = i_fwdone_valid && i_fwdone_ready;
  // An unsolicited queue-fault entry names its queue. A QUEUE_FAULT pushed by
  // firmware ends with QID 0, as INVALID or, in a controller reset, FLUSHED.
  assign unsolicited = i_fwdone_op == OP_QUEUE_FAULT && i_fwdone_qid != '0;

`ifdef FORMAL
  assign take_kept  = i_cmd_ticket == i_watch;
  assign done_kept  = i_fwdone_ticket == i_watch;
  assign take_index = '0;
  assign done_index = '0;
`else
  assign take_kept  = 1'b1;
  assign done_kept  = 1'b1;
  assign take_index = i_cmd_ticket;
  assign done_index = i_fwdone_ticket;
`endif

  // commands pending per ticket, with the op of the latest and its age into
  // a controller reset
  logic   [NUM_KEPT-1:0][PEND_W-1:0] pend_r;
  fw_op_e [NUM_KEPT-1:0]             op_r;
  logic   [NUM_KEPT-1:0][ AGE_W-1:0] age_r;
  logic                              done_known;
  logic                              overdue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      age_r  <= '0;
    end else begin
      for (int k = 0; k < NUM_KEPT; k++) begin
        if (!i_flush) begin
          age_r[k] <= '0;
        end else if (pend_r[k] != '0 && age_r[k] != AGE_W'(FLUSH_LIMIT)) begin
          age_r[k] <= age_r[k] + 1'b1;
        end
      end
      if (done_take && !unsolicited && done_kept) begin
        pend_r[done_index] <= pend_r[done_index] - 1'b1;
      end
      if (cmd_take && take_kept) begin
        pend_r[take_index] <= pend_r[take_index] + 1'b1
            - PEND_W'(done_take && !unsolicited && done_kept && done_index == take_index);
        age_r[take_index] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take && take_kept) begin
      op_r[take_index] <= i_cmd_op;
    end
  end

  assign done_known = pend_r[done_index] != '0
      && (pend_r[done_index] != PEND_W'(1) || op_r[done_index] == i_fwdone_op);

  always_comb begin
    overdue = 1'b0;
    for (int k = 0; k < NUM_KEPT; k++) begin
      overdue |= pend_r[k] != '0 && age_r[k] == AGE_W'(FLUSH_LIMIT);
    end
  end

  // walks of each slot, ended by their done pulse or by the table clear,
  // which is over before a controller reset ends
  logic [NUM_WALK-1:0] walk_busy_r;
  logic                flush_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_q_r <= 1'b0;
    end else begin
      flush_q_r <= i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (flush_q_r && !i_flush)) begin
      walk_busy_r <= '0;
    end else begin
      walk_busy_r <= (walk_busy_r & ~i_walk_done) | i_walk_start;
    end
  end

`ifdef FORMAL
  `include "fv_check.svh"

  // each check as one expression
  logic done_once_ok;
  logic flush_end_ok;
  logic done_room_ok;
  logic walk_one_ok;

  assign done_once_ok = !(done_take && !unsolicited && done_kept) || done_known;
  assign flush_end_ok = !overdue;
  assign done_room_ok = !i_fwdone_valid || i_fwdone_ready;
  assign walk_one_ok  = (i_walk_start & walk_busy_r) == '0;

  `SQS_FV_CHECK(1, p_done_once, done_once_ok)
  `SQS_FV_CHECK(2, p_flush_end, flush_end_ok)
  `SQS_FV_CHECK(3, p_done_room, done_room_ok)
  `SQS_FV_CHECK(4, p_walk_one, walk_one_ok)

`else

  p_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_take && !unsolicited |-> done_known);
  p_flush_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overdue);
  p_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwdone_valid |-> i_fwdone_ready);
  p_walk_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_start != '0 |-> (i_walk_start & walk_busy_r) == '0);

`endif

endmodule
