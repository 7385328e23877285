// Read and write of one address in the same cycle return the old data; callers
// forward around it. Read data is valid in the cycle after i_rd_en only.
module sqs_ram_1r1w #(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 8,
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

  localparam int MACRO_WORDS = 128;
  localparam int MACRO_BITS = 64;
  localparam int MACRO_ADDR_WIDTH = 7;
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;

  if (USE_MACRO) begin : g_macro

    // narrow entries share a macro word, one lane each, selected by the low
    // address bits and written through the bit mask
    localparam int LANES_MAX = (WIDTH < MACRO_BITS) ? MACRO_BITS / WIDTH : 1;
    localparam int LANES = 2 ** ($clog2(LANES_MAX + 1) - 1);
    localparam int LANE_BITS = $clog2(LANES);
    localparam int LANE_WIDTH = (LANES > 1) ? LANE_BITS : 1;
    localparam int COLS = (LANES * WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int PACK_BITS = COLS * MACRO_BITS;
    localparam int WORDS = (DEPTH + LANES - 1) / LANES;
    localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int WORD_WIDTH = ADDR_WIDTH + MACRO_ADDR_WIDTH;

    logic [WORD_WIDTH-1:0] rd_word;
    logic [WORD_WIDTH-1:0] wr_word;
    logic [LANE_WIDTH-1:0] rd_lane;
    logic [LANE_WIDTH-1:0] wr_lane;
    logic [PACK_BITS-1:0] wr_pack;
    logic [PACK_BITS-1:0] wr_mask;
    logic [PACK_BITS-1:0] rd_pack[ROWS];
    logic [PACK_BITS-1:0] rd_row_data;
    logic [WIDTH-1:0] rd_data;
    logic [ROW_WIDTH-1:0] rd_row_r;
    logic [LANE_WIDTH-1:0] rd_lane_r;

    // address split
    assign rd_word = WORD_WIDTH'(i_rd_addr) >> LANE_BITS;
    assign wr_word = WORD_WIDTH'(i_wr_addr) >> LANE_BITS;
    if (LANES > 1) begin : g_lane
      assign rd_lane = i_rd_addr[LANE_WIDTH-1:0];
      assign wr_lane = i_wr_addr[LANE_WIDTH-1:0];
    end else begin : g_no_lane
      assign rd_lane = '0;
      assign wr_lane = '0;
    end

    // write lanes
    always_comb begin
      wr_pack = '0;
      wr_mask = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        wr_pack[lane*WIDTH+:WIDTH] = i_wr_data;
        wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_WIDTH'(unsigned'(lane))}};
      end
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ADDR_WIDTH-1:0] ROW_ID = ADDR_WIDTH'(row);
      logic rd_sel;
      logic wr_sel;

      assign rd_sel = i_rd_en && (rd_word[WORD_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_ID);
      assign wr_sel = i_wr_en && (wr_word[WORD_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_ID);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (rd_sel),
            .raddr_in (rd_word[MACRO_ADDR_WIDTH-1:0]),
            .rdata_out(rd_pack[row][col*MACRO_BITS+:MACRO_BITS]),
            .wclk     (i_clk),
            .wen_in   (wr_sel),
            .waddr_in (wr_word[MACRO_ADDR_WIDTH-1:0]),
            .wdata_in (wr_pack[col*MACRO_BITS+:MACRO_BITS]),
            .wmask_in (wr_mask[col*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // output select
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r  <= ROW_WIDTH'(rd_word[WORD_WIDTH-1:MACRO_ADDR_WIDTH]);
        rd_lane_r <= rd_lane;
      end
    end

    always_comb begin
      rd_row_data = '0;
      for (int row = 0; row < ROWS; row++) begin
        rd_row_data |= {PACK_BITS{rd_row_r == ROW_WIDTH'(unsigned'(row))}} & rd_pack[row];
      end
      rd_data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        rd_data |= {WIDTH{rd_lane_r == LANE_WIDTH'(unsigned'(lane))}} & rd_row_data[lane*WIDTH+:WIDTH];
      end
    end

    assign o_rd_data = rd_data;

  end else begin : g_flop

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data;
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // a depth short of a power of two gets an explicit mux with no read past the end
    if (DEPTH == 2 ** ADDR_WIDTH) begin : g_full
      assign rd_data = mem_r[i_rd_addr];
    end else begin : g_short
      always_comb begin
        rd_data = '0;
        for (int word = 0; word < DEPTH; word++) begin
          rd_data |= {WIDTH{i_rd_addr == ADDR_WIDTH'(unsigned'(word))}} & mem_r[word];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= rd_data;
      end
    end

    assign o_rd_data = rd_data_r;

  end

`ifndef SYNTHESIS
  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> int'(i_rd_addr) < DEPTH);
  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> int'(i_wr_addr) < DEPTH);
  a_en_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rd_en, i_wr_en}));
  a_rd_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(i_rd_addr));
  a_wr_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(i_wr_addr));
`endif

endmodule
