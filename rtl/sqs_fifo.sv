module sqs_fifo #(
    parameter  int WIDTH       = 8,
    parameter  int DEPTH       = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_pop_valid,
    input  logic                   i_pop_ready,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] LAST = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(DEPTH);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_WIDTH-1:0] wr_ptr_r;
  logic [PTR_WIDTH-1:0] wr_ptr_nxt;
  logic [PTR_WIDTH-1:0] rd_ptr_r;
  logic [PTR_WIDTH-1:0] rd_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic push_ready_r;
  logic pop_valid_r;
  logic [WIDTH-1:0] pop_data;
  logic push;
  logic pop;

  assign push = i_push_valid && push_ready_r;
  assign pop  = i_pop_ready && pop_valid_r;

  // pointers and count
  // A flush also drops a push taken in the same cycle.
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
    if (i_flush) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      push_ready_r <= 1'b0;
      pop_valid_r  <= 1'b0;
    end else begin
      wr_ptr_r     <= wr_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      count_r      <= count_nxt;
      push_ready_r <= count_nxt != FULL;
      pop_valid_r  <= count_nxt != '0;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  always_comb begin
    pop_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      pop_data |= {WIDTH{rd_ptr_r == PTR_WIDTH'(unsigned'(entry))}} & mem_r[entry];
    end
  end

  assign o_push_ready = push_ready_r;
  assign o_pop_valid  = pop_valid_r;
  assign o_pop_data   = pop_data;
  assign o_count      = count_r;

`ifndef SYNTHESIS
  logic pop_stall;
  assign pop_stall = i_rst_n && o_pop_valid && !i_pop_ready && !i_flush;

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == FULL |-> !o_push_ready);
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == '0 |-> !o_pop_valid);
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_stall |=> o_pop_valid);
  a_pop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_stall |=> $stable(o_pop_data));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_push_ready && !o_pop_valid);
`endif

endmodule
