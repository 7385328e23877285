// One RAM wrapper with a register on every pin, laid out alone to tell the
// pin access of a macro from the crowding of a full table.
module sqs_ram_tile #(
    parameter  int DEPTH      = 128,
    parameter  int WIDTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data
);

  logic                  rd_en_r;
  logic [ADDR_WIDTH-1:0] rd_addr_r;
  logic                  wr_en_r;
  logic [ADDR_WIDTH-1:0] wr_addr_r;
  logic [     WIDTH-1:0] wr_data_r;
  logic [     WIDTH-1:0] rd_data;
  logic [     WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
      wr_en_r <= 1'b0;
    end else begin
      rd_en_r <= i_rd_en;
      wr_en_r <= i_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r <= i_rd_addr;
    wr_addr_r <= i_wr_addr;
    wr_data_r <= i_wr_data;
    rd_data_r <= rd_data;
  end

  sqs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en_r),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data_r)
  );

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rd_en, i_wr_en}));
`endif

endmodule
