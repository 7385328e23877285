`include "fv_check.svh"

module fv_sqs_fifo #(
    parameter  int DEPTH       = 4,
    localparam int PTR_WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [  PTR_WIDTH-1:0] i_wr_ptr,
    input logic [  PTR_WIDTH-1:0] i_rd_ptr,
    input logic [COUNT_WIDTH-1:0] i_count,
    input logic                   i_push_ready,
    input logic                   i_pop_valid
);

  localparam int SUM_W = COUNT_WIDTH + 1;
  localparam logic [SUM_W-1:0] FULL = SUM_W'(DEPTH);

  logic [SUM_W-1:0] count;
  logic [SUM_W-1:0] end_sum;
  logic [SUM_W-1:0] end_ptr;

  assign count   = SUM_W'(i_count);
  assign end_sum = SUM_W'(i_rd_ptr) + count;
  assign end_ptr = (end_sum >= FULL) ? end_sum - FULL : end_sum;

  // ready is low in the cycle after reset with the buffer empty
  logic state_ok;

  assign state_ok = count <= FULL && SUM_W'(i_rd_ptr) < FULL && SUM_W'(i_wr_ptr) == end_ptr
      && i_pop_valid == (count != '0)
      && (i_push_ready ? count != FULL : count == FULL || (count == '0 && i_rd_ptr == '0));

  `SQS_FV_CHECK(5, l_fifo_state, state_ok)

endmodule
