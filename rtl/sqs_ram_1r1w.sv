// Read and write of one address in the same cycle return the old data; callers
// forward around it. Read data is valid in the cycle after i_rd_en only.
// The macro needs only one read and one bit-masked write port per cycle, with
// the read data registered on the read clock. No word of it is read in the
// cycle that word is written.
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
    logic [LANES-1:0] rd_lanes;
    logic [LANES-1:0] wr_lanes;
    logic hold_valid_r;
    logic hold_valid_nxt;
    logic [WORD_WIDTH-1:0] hold_word_r;
    logic [LANES-1:0] hold_lanes_r;
    logic [LANES-1:0] hold_lanes_nxt;
    logic [WIDTH-1:0] hold_data_r[LANES];
    logic hold_rd_hit;
    logic hold_wr_hit;
    logic hold_blocked;
    logic hold_take;
    logic macro_wr_en;
    logic macro_wr_hold;
    logic [WORD_WIDTH-1:0] macro_wr_word;
    logic [PACK_BITS-1:0] wr_pack;
    logic [PACK_BITS-1:0] wr_mask;
    logic [PACK_BITS-1:0] hold_pack;
    logic [PACK_BITS-1:0] hold_mask;
    logic [PACK_BITS-1:0] macro_wr_pack;
    logic [PACK_BITS-1:0] macro_wr_mask;
    logic [PACK_BITS-1:0] rd_pack[ROWS];
    logic [PACK_BITS-1:0] rd_row_data;
    logic [WIDTH-1:0] rd_data;
    logic [ROW_WIDTH-1:0] rd_row_r;
    logic [LANE_WIDTH-1:0] rd_lane_r;
    logic [WIDTH-1:0] rd_hold_data;
    logic rd_hold_hit_r;
    logic [WIDTH-1:0] rd_hold_data_r;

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

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        rd_lanes[lane] = rd_lane == LANE_WIDTH'(unsigned'(lane));
        wr_lanes[lane] = wr_lane == LANE_WIDTH'(unsigned'(lane));
      end
    end

    // Writes pass through a one-word hold register, so that the macro never
    // writes the word it reads in the same cycle. The held word is written
    // to the macro in the first cycle that does not read it. While it waits,
    // a write to the same word merges into it and a write to any other word
    // goes straight to the macro.
    assign hold_rd_hit = hold_valid_r && (hold_word_r == rd_word);
    assign hold_wr_hit = hold_valid_r && (hold_word_r == wr_word);
    assign hold_blocked = i_rd_en && hold_rd_hit;
    assign hold_take = i_wr_en && (!hold_blocked || hold_wr_hit);
    assign macro_wr_hold = hold_valid_r && !hold_blocked;
    assign macro_wr_en = macro_wr_hold || (i_wr_en && !hold_take);
    assign macro_wr_word = macro_wr_hold ? hold_word_r : wr_word;

    always_comb begin
      hold_valid_nxt = hold_blocked || i_wr_en;
      hold_lanes_nxt = hold_blocked ? hold_lanes_r : '0;
      if (hold_take) begin
        hold_lanes_nxt |= wr_lanes;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_valid_r <= 1'b0;
        hold_lanes_r <= '0;
      end else begin
        hold_valid_r <= hold_valid_nxt;
        hold_lanes_r <= hold_lanes_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_en && !hold_blocked) begin
        hold_word_r <= wr_word;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (hold_take && wr_lanes[lane]) begin
          hold_data_r[lane] <= i_wr_data;
        end
      end
    end

    // write lanes
    always_comb begin
      wr_pack   = '0;
      wr_mask   = '0;
      hold_pack = '0;
      hold_mask = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        wr_pack[lane*WIDTH+:WIDTH]   = i_wr_data;
        wr_mask[lane*WIDTH+:WIDTH]   = {WIDTH{wr_lanes[lane]}};
        hold_pack[lane*WIDTH+:WIDTH] = hold_data_r[lane];
        hold_mask[lane*WIDTH+:WIDTH] = {WIDTH{hold_lanes_r[lane]}};
      end
    end

    assign macro_wr_pack = macro_wr_hold ? hold_pack : wr_pack;
    assign macro_wr_mask = macro_wr_hold ? hold_mask : wr_mask;

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ADDR_WIDTH-1:0] ROW_ID = ADDR_WIDTH'(row);
      logic rd_sel;
      logic wr_sel;

      assign rd_sel = i_rd_en && (rd_word[WORD_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_ID);
      assign wr_sel = macro_wr_en && (macro_wr_word[WORD_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_ID);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (rd_sel),
            .raddr_in (rd_word[MACRO_ADDR_WIDTH-1:0]),
            .rdata_out(rd_pack[row][col*MACRO_BITS+:MACRO_BITS]),
            .wclk     (i_clk),
            .wen_in   (wr_sel),
            .waddr_in (macro_wr_word[MACRO_ADDR_WIDTH-1:0]),
            .wdata_in (macro_wr_pack[col*MACRO_BITS+:MACRO_BITS]),
            .wmask_in (macro_wr_mask[col*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // output select; a lane still in the hold register is newer than the macro
    always_comb begin
      rd_hold_data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        rd_hold_data |= {WIDTH{rd_lanes[lane]}} & hold_data_r[lane];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r       <= ROW_WIDTH'(rd_word[WORD_WIDTH-1:MACRO_ADDR_WIDTH]);
        rd_lane_r      <= rd_lane;
        rd_hold_data_r <= rd_hold_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_hold_hit_r <= 1'b0;
      end else if (i_rd_en) begin
        rd_hold_hit_r <= hold_rd_hit && ((hold_lanes_r & rd_lanes) != '0);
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

    assign o_rd_data = rd_hold_hit_r ? rd_hold_data_r : rd_data;

`ifndef SYNTHESIS
    a_macro_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_rd_en && macro_wr_en && macro_wr_word == rd_word));
`endif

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
