module sqs_fifo_props #(
    parameter  int WIDTH       = 8,
    parameter  int DEPTH       = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic                   i_push_valid,
    input logic                   i_push_ready,
    input logic [      WIDTH-1:0] i_push_data,
    input logic                   i_pop_valid,
    input logic                   i_pop_ready,
    input logic [      WIDTH-1:0] i_pop_data,
    input logic [COUNT_WIDTH-1:0] i_count
);

  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(DEPTH);

  // reference queue, oldest entry first
  logic [      DEPTH-1:0][WIDTH-1:0] queue_r;
  logic [      DEPTH-1:0][WIDTH-1:0] queue_nxt;
  logic [COUNT_WIDTH-1:0]            queue_count_r;
  logic [COUNT_WIDTH-1:0]            queue_count_nxt;
  logic                              push;
  logic                              pop;
  logic                              awake_r;

  assign push = i_push_valid && i_push_ready;
  assign pop  = i_pop_valid && i_pop_ready;

  always_comb begin
    queue_nxt = queue_r;
    queue_count_nxt = queue_count_r;
    if (pop && queue_count_r != '0) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) begin
        queue_nxt[entry] = queue_r[entry+1];
      end
      queue_count_nxt = queue_count_r - 1'b1;
    end
    if (push && queue_count_nxt != FULL) begin
      queue_nxt[queue_count_nxt] = i_push_data;
      queue_count_nxt = queue_count_nxt + 1'b1;
    end
    if (i_flush) begin
      queue_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      awake_r       <= 1'b0;
    end else begin
      queue_count_r <= queue_count_nxt;
      awake_r       <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

`ifdef FORMAL
  `include "fv_check.svh"

  // each check as one expression
  logic push_room_ok;
  logic push_ready_ok;
  logic pop_valid_ok;
  logic pop_data_ok;
  logic count_ok;

  assign push_room_ok = !push || queue_count_r != FULL || pop;
  assign push_ready_ok = !awake_r || i_push_ready == (queue_count_r != FULL);
  assign pop_valid_ok = i_pop_valid == (queue_count_r != '0);
  assign pop_data_ok = !pop || i_pop_data == queue_r[0];
  assign count_ok = i_count == queue_count_r;

  `SQS_FV_CHECK(1, p_fifo_push_room, push_room_ok)
  `SQS_FV_CHECK(1, p_fifo_push_ready, push_ready_ok)
  `SQS_FV_CHECK(1, p_fifo_pop_valid, pop_valid_ok)
  `SQS_FV_CHECK(1, p_fifo_pop_data, pop_data_ok)
  `SQS_FV_CHECK(1, p_fifo_count, count_ok)

`else

  p_fifo_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> queue_count_r != FULL || pop);
  p_fifo_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      awake_r |-> i_push_ready == (queue_count_r != FULL));
  p_fifo_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid == (queue_count_r != '0));
  p_fifo_pop_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> i_pop_data == queue_r[0]);
  p_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == queue_count_r);

`endif

endmodule
