module sqs_tag_free
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // freed tags, each with its next generation
    input logic             i_free_valid,
    input logic [TAG_W-1:0] i_free_tag,
    input logic [GEN_W-1:0] i_free_gen,

    // next tag to hand out
    output logic             o_avail,
    output logic [TAG_W-1:0] o_tag,
    output logic [GEN_W-1:0] o_gen,
    input  logic             i_take,

    // tags below this have been handed out since the last reset or clear
    output logic [TAG_CNT_W-1:0] o_fill
);

  localparam int ENTRY_W = TAG_W + GEN_W;
  localparam int AHEAD_DEPTH = 3;
  localparam int AHEAD_COUNT_W = $clog2(AHEAD_DEPTH + 1);
  localparam logic [TAG_CNT_W-1:0] ALL_TAGS = TAG_CNT_W'(NUM_TAGS);
  localparam logic [TAG_W-1:0] LAST_TAG = TAG_W'(NUM_TAGS - 1);

  logic                     filling;
  logic [    TAG_CNT_W-1:0] fill_r;
  logic [    TAG_CNT_W-1:0] fill_nxt;
  logic [    TAG_CNT_W-1:0] fill_inc;
  logic [        TAG_W-1:0] wr_ptr_r;
  logic [        TAG_W-1:0] wr_ptr_nxt;
  logic [        TAG_W-1:0] rd_ptr_r;
  logic [        TAG_W-1:0] rd_ptr_nxt;
  logic [    TAG_CNT_W-1:0] stored_r;
  logic [    TAG_CNT_W-1:0] stored_nxt;
  logic                     pending_r;
  logic                     rd_issue;
  logic                     push;
  logic [      ENTRY_W-1:0] rd_data;
  logic                     ahead_valid;
  logic [      ENTRY_W-1:0] ahead_data;
  logic [AHEAD_COUNT_W-1:0] ahead_count;
  logic                     ahead_pop;
  logic                     ahead_push_ready;

  assign filling = fill_r != ALL_TAGS;
  assign fill_inc = fill_r + 1'b1;
  assign push = i_free_valid && !i_clear;

  // reads run ahead into a small buffer so that one tag can go every cycle
  assign rd_issue = (stored_r != '0) && (32'(ahead_count) + 32'(pending_r) < AHEAD_DEPTH)
      && !i_clear;
  assign ahead_pop = i_take && !filling;

  always_comb begin
    fill_nxt   = fill_r;
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    stored_nxt = stored_r;
    if (i_take && filling) begin
      fill_nxt = fill_inc;
    end
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_TAG) ? '0 : wr_ptr_r + 1'b1;
    end
    if (rd_issue) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_TAG) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !rd_issue) begin
      stored_nxt = stored_r + 1'b1;
    end else if (rd_issue && !push) begin
      stored_nxt = stored_r - 1'b1;
    end
    if (i_clear) begin
      fill_nxt   = '0;
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      stored_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r    <= '0;
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      stored_r  <= '0;
      pending_r <= 1'b0;
    end else begin
      fill_r    <= fill_nxt;
      wr_ptr_r  <= wr_ptr_nxt;
      rd_ptr_r  <= rd_ptr_nxt;
      stored_r  <= stored_nxt;
      pending_r <= rd_issue;
    end
  end

  // freed tags, oldest first
  sqs_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data({i_free_tag, i_free_gen})
  );

  sqs_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(AHEAD_DEPTH)
  ) u_ahead (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(pending_r),
      .o_push_ready(ahead_push_ready),
      .i_push_data (rd_data),
      .o_pop_valid (ahead_valid),
      .i_pop_ready (ahead_pop),
      .o_pop_data  (ahead_data),
      .o_count     (ahead_count)
  );

  // the fill counter goes first, with generation 0
  assign o_avail = filling || ahead_valid;
  assign o_tag   = filling ? fill_r[TAG_W-1:0] : ahead_data[ENTRY_W-1:GEN_W];
  assign o_gen   = filling ? '0 : ahead_data[GEN_W-1:0];
  assign o_fill  = fill_r;

`ifndef SYNTHESIS
  a_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> stored_r != ALL_TAGS);
  a_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && !i_clear |-> ahead_push_ready);
  a_free_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> !$isunknown(
      {i_free_tag, i_free_gen}
  ));
`endif

endmodule
