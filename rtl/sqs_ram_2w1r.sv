module sqs_ram_2w1r #(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 8,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr0_en,
    input  logic [ADDR_WIDTH-1:0] i_wr0_addr,
    input  logic [     WIDTH-1:0] i_wr0_data,
    input  logic                  i_wr1_en,
    input  logic [ADDR_WIDTH-1:0] i_wr1_addr,
    input  logic [     WIDTH-1:0] i_wr1_data,
    input  logic                  i_lvt_clear
);

  localparam int LOW_WIDTH = (ADDR_WIDTH + 1) / 2;
  localparam int GROUP_SIZE = 2 ** LOW_WIDTH;
  localparam int GROUPS = 2 ** (ADDR_WIDTH - LOW_WIDTH);
  localparam int GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [        DEPTH-1:0]                 lvt_r;
  logic [        DEPTH-1:0]                 lvt_nxt;
  logic [2**ADDR_WIDTH-1:0]                 lvt_padded;
  logic [       GROUPS-1:0][GROUP_SIZE-1:0] lvt_groups;
  logic [       GROUPS-1:0]                 rd_part;
  logic [       GROUPS-1:0]                 rd_part_r;
  logic [  GROUP_WIDTH-1:0]                 rd_group;
  logic                                     rd_copy;
  logic [        WIDTH-1:0]                 rd_data0;
  logic [        WIDTH-1:0]                 rd_data1;

  // one copy per write port
  sqs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_copy0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rd_data0),
      .i_wr_en  (i_wr0_en),
      .i_wr_addr(i_wr0_addr),
      .i_wr_data(i_wr0_data)
  );

  sqs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_copy1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rd_data1),
      .i_wr_en  (i_wr1_en),
      .i_wr_addr(i_wr1_addr),
      .i_wr_data(i_wr1_data)
  );

  // live-value table
  // A clear in the same cycle as a write wins, because callers clear only when
  // the whole content stops mattering.
  always_comb begin
    lvt_nxt = lvt_r;
    if (i_wr0_en) begin
      lvt_nxt[i_wr0_addr] = 1'b0;
    end
    if (i_wr1_en) begin
      lvt_nxt[i_wr1_addr] = 1'b1;
    end
    if (i_lvt_clear) begin
      lvt_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lvt_r <= '0;
    end else begin
      lvt_r <= lvt_nxt;
    end
  end

  // the table is read before this cycle's writes, like the copies
  always_comb begin
    lvt_padded = '0;
    lvt_padded[DEPTH-1:0] = lvt_r;
  end

  // The table is read in two steps. In the read cycle the low address bits
  // pick one entry of every group, and the high bits clear it in every group
  // but their own. The next cycle ORs the groups. This takes half the select
  // off the read address path and adds only the OR to the data path.
  assign lvt_groups = lvt_padded;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      rd_part[group] = lvt_groups[group][i_rd_addr[LOW_WIDTH-1:0]]
          && (rd_group == GROUP_WIDTH'(group));
    end
  end

  if (GROUPS > 1) begin : g_groups
    assign rd_group = i_rd_addr[ADDR_WIDTH-1:LOW_WIDTH];
  end else begin : g_one_group
    assign rd_group = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_part_r <= rd_part;
    end
  end

  assign rd_copy   = rd_part_r != '0;
  assign o_rd_data = rd_copy ? rd_data1 : rd_data0;

`ifndef SYNTHESIS
  a_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr0_en && i_wr1_en |-> i_wr0_addr != i_wr1_addr);
`endif

endmodule
