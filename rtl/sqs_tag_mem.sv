module sqs_tag_mem
  import sqs_pkg::*;
#(
    parameter int STATIC_W = 8,
    parameter int DYN_W    = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // stage 1 read, data in stage 2
    input  logic                i_rd_en,
    input  logic [   TAG_W-1:0] i_rd_tag,
    output logic [STATIC_W-1:0] o_static,
    output logic [   DYN_W-1:0] o_dyn,
    output logic [   TAG_W-1:0] o_next,
    output logic [   TAG_W-1:0] o_prev,

    // new records from the insert lane, linked behind link_prev
    input logic                i_ins_en,
    input logic [   TAG_W-1:0] i_ins_tag,
    input logic [STATIC_W-1:0] i_ins_static,
    input logic [   DYN_W-1:0] i_ins_dyn,
    input logic                i_ins_link_en,
    input logic [   TAG_W-1:0] i_ins_link_prev,

    // record updates and unlinks from the main lane
    input logic             i_main_dyn_en,
    input logic [TAG_W-1:0] i_main_tag,
    input logic [DYN_W-1:0] i_main_dyn,
    input logic             i_main_link_en,
    input logic [TAG_W-1:0] i_main_prev,
    input logic [TAG_W-1:0] i_main_next
);

  logic [STATIC_W-1:0] static_rd;
  logic [   DYN_W-1:0] dyn_rd;
  logic [   TAG_W-1:0] next_rd;
  logic [   TAG_W-1:0] prev_rd;
  logic                static_hit;
  logic                dyn_ins_hit;
  logic                dyn_main_hit;
  logic                next_ins_hit;
  logic                next_main_hit;
  logic                prev_ins_hit;
  logic                prev_main_hit;
  logic                static_hit_r;
  logic                dyn_hit_r;
  logic                next_hit_r;
  logic                prev_hit_r;
  logic [STATIC_W-1:0] static_fwd_r;
  logic [   DYN_W-1:0] dyn_fwd_r;
  logic [   TAG_W-1:0] next_fwd_r;
  logic [   TAG_W-1:0] prev_fwd_r;

  // arrays
  sqs_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(STATIC_W)
  ) u_static (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_tag),
      .o_rd_data(static_rd),
      .i_wr_en  (i_ins_en),
      .i_wr_addr(i_ins_tag),
      .i_wr_data(i_ins_static)
  );

  sqs_ram_2w1r #(
      .DEPTH(NUM_TAGS),
      .WIDTH(DYN_W)
  ) u_dyn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (i_rd_en),
      .i_rd_addr  (i_rd_tag),
      .o_rd_data  (dyn_rd),
      .i_wr0_en   (i_ins_en),
      .i_wr0_addr (i_ins_tag),
      .i_wr0_data (i_ins_dyn),
      .i_wr1_en   (i_main_dyn_en),
      .i_wr1_addr (i_main_tag),
      .i_wr1_data (i_main_dyn),
      .i_lvt_clear(i_clear)
  );

  sqs_ram_2w1r #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_W)
  ) u_next (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (i_rd_en),
      .i_rd_addr  (i_rd_tag),
      .o_rd_data  (next_rd),
      .i_wr0_en   (i_ins_link_en),
      .i_wr0_addr (i_ins_link_prev),
      .i_wr0_data (i_ins_tag),
      .i_wr1_en   (i_main_link_en),
      .i_wr1_addr (i_main_prev),
      .i_wr1_data (i_main_next),
      .i_lvt_clear(i_clear)
  );

  sqs_ram_2w1r #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_W)
  ) u_prev (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (i_rd_en),
      .i_rd_addr  (i_rd_tag),
      .o_rd_data  (prev_rd),
      .i_wr0_en   (i_ins_link_en),
      .i_wr0_addr (i_ins_tag),
      .i_wr0_data (i_ins_link_prev),
      .i_wr1_en   (i_main_link_en),
      .i_wr1_addr (i_main_next),
      .i_wr1_data (i_main_prev),
      .i_lvt_clear(i_clear)
  );

  // The RAMs return the old word when a read meets a write of the same entry,
  // so every write of this cycle is held for the read issued with it.
  assign static_hit = i_ins_en && (i_ins_tag == i_rd_tag);
  assign dyn_ins_hit = i_ins_en && (i_ins_tag == i_rd_tag);
  assign dyn_main_hit = i_main_dyn_en && (i_main_tag == i_rd_tag);
  assign next_ins_hit = i_ins_link_en && (i_ins_link_prev == i_rd_tag);
  assign next_main_hit = i_main_link_en && (i_main_prev == i_rd_tag);
  assign prev_ins_hit = i_ins_link_en && (i_ins_tag == i_rd_tag);
  assign prev_main_hit = i_main_link_en && (i_main_next == i_rd_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      static_hit_r <= 1'b0;
      dyn_hit_r    <= 1'b0;
      next_hit_r   <= 1'b0;
      prev_hit_r   <= 1'b0;
    end else begin
      static_hit_r <= i_rd_en && static_hit;
      dyn_hit_r    <= i_rd_en && (dyn_ins_hit || dyn_main_hit);
      next_hit_r   <= i_rd_en && (next_ins_hit || next_main_hit);
      prev_hit_r   <= i_rd_en && (prev_ins_hit || prev_main_hit);
    end
  end

  always_ff @(posedge i_clk) begin
    static_fwd_r <= i_ins_static;
    dyn_fwd_r    <= dyn_main_hit ? i_main_dyn : i_ins_dyn;
    next_fwd_r   <= next_main_hit ? i_main_next : i_ins_tag;
    prev_fwd_r   <= prev_main_hit ? i_main_prev : i_ins_link_prev;
  end

  assign o_static = static_hit_r ? static_fwd_r : static_rd;
  assign o_dyn    = dyn_hit_r ? dyn_fwd_r : dyn_rd;
  assign o_next   = next_hit_r ? next_fwd_r : next_rd;
  assign o_prev   = prev_hit_r ? prev_fwd_r : prev_rd;

endmodule
