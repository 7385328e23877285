`include "fv_check.svh"

module fv_sqs_fw_fifo
  import sqs_pkg::*;
#(
    // the command and done entries of the firmware registers
    localparam int CMD_W  = 4 + TICKET_W + 2 * QID_ARG_W + CID_W + 4,
    localparam int DONE_W = TICKET_W + 4 + 3 + QID_W,
    localparam int DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_cmd_flush,
    input logic             i_cmd_push_valid,
    input logic [CMD_W-1:0] i_cmd_push_data,
    input logic             i_cmd_pop_ready,

    input logic              i_done_flush,
    input logic              i_done_push_valid,
    input logic [DONE_W-1:0] i_done_push_data,
    input logic              i_done_pop_ready
);

  sqs_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_cmd_flush),
      .i_push_valid(i_cmd_push_valid),
      .o_push_ready(),
      .i_push_data (i_cmd_push_data),
      .o_pop_valid (),
      .i_pop_ready (i_cmd_pop_ready),
      .o_pop_data  (),
      .o_count     ()
  );

  sqs_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DEPTH)
  ) u_done_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_done_flush),
      .i_push_valid(i_done_push_valid),
      .o_push_ready(),
      .i_push_data (i_done_push_data),
      .o_pop_valid (),
      .i_pop_ready (i_done_pop_ready),
      .o_pop_data  (),
      .o_count     ()
  );

  // start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Lemmas for the induction: each live entry of the storage equals the
  // reference entry of the same age.
  localparam int PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0] cmd_entry_ok;
  logic [DEPTH-1:0] done_entry_ok;

  always_comb begin
    for (int age = 0; age < DEPTH; age++) begin
      cmd_entry_ok[age] = 32'(age) >= 32'(u_cmd_fifo.count_r)
          || u_cmd_fifo.mem_r[PTR_W'(u_cmd_fifo.rd_ptr_r + PTR_W'(age))]
          == u_cmd_fifo.u_props.queue_r[age];
      done_entry_ok[age] = 32'(age) >= 32'(u_done_fifo.count_r)
          || u_done_fifo.mem_r[PTR_W'(u_done_fifo.rd_ptr_r + PTR_W'(age))]
          == u_done_fifo.u_props.queue_r[age];
    end
  end

  `SQS_FV_CHECK(2, l_cmd_entries, cmd_entry_ok == '1)
  `SQS_FV_CHECK(2, l_done_entries, done_entry_ok == '1)

endmodule

bind sqs_fifo fv_sqs_fifo #(
    .DEPTH(DEPTH)
) u_fv (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_ptr    (wr_ptr_r),
    .i_rd_ptr    (rd_ptr_r),
    .i_count     (count_r),
    .i_push_ready(push_ready_r),
    .i_pop_valid (pop_valid_r)
);
