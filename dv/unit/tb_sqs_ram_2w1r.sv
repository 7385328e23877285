`ifndef TB_DEPTH
`define TB_DEPTH 64
`endif
`ifndef TB_WIDTH
`define TB_WIDTH 8
`endif

module tb_sqs_ram_2w1r;

  localparam int DEPTH = `TB_DEPTH;
  localparam int WIDTH = `TB_WIDTH;
  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rd_en = 1'b0;
  logic [ADDR_WIDTH-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic wr_en[2] = '{1'b0, 1'b0};
  logic [ADDR_WIDTH-1:0] wr_addr[2] = '{'0, '0};
  logic [WIDTH-1:0] wr_data[2] = '{'0, '0};
  logic lvt_clear = 1'b0;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit expect_valid = 1'b0;
  logic [WIDTH-1:0] expect_data;
  int unsigned seed;
  int errors = 0;
  int checked = 0;
  int collisions = 0;
  int clears = 0;
  int directed_checked;
  int directed_errors;

  sqs_ram_2w1r #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .i_wr0_en   (wr_en[0]),
      .i_wr0_addr (wr_addr[0]),
      .i_wr0_data (wr_data[0]),
      .i_wr1_en   (wr_en[1]),
      .i_wr1_addr (wr_addr[1]),
      .i_wr1_data (wr_data[1]),
      .i_lvt_clear(lvt_clear)
  );

  always #5 clk = ~clk;

  function automatic logic [ADDR_WIDTH-1:0] pick_addr();
    // half the accesses go to a few words so that reads meet recent writes
    if ($urandom_range(0, 1) == 1) begin
      return ADDR_WIDTH'($urandom_range(0, 7) * (DEPTH / 8 + 1) % DEPTH);
    end
    return ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
  endfunction

  // one cycle of stimulus
  task automatic drive(input bit read, input int read_addr, input bit write0, input int write0_addr,
                       input bit write1, input int write1_addr);
    @(posedge clk);
    rd_en   <= read;
    rd_addr <= ADDR_WIDTH'(read_addr);
    wr_en   <= '{write0, write1};
    wr_addr <= '{ADDR_WIDTH'(write0_addr), ADDR_WIDTH'(write1_addr)};
    wr_data <= '{WIDTH'({$urandom, $urandom, $urandom}), WIDTH'({$urandom, $urandom, $urandom})};
  endtask

  // Four neighbours from an address that is a multiple of four share one macro
  // word whenever the copies pack entries, and a read meets a write on that
  // word in every cycle below.
  task automatic directed_word_collisions();
    int base = DEPTH / 2 / 4 * 4;
    int other = base + DEPTH / 4;
    drive(1'b0, 0, 1'b1, base, 1'b1, base + 1);
    drive(1'b0, 0, 1'b1, base + 2, 1'b1, base + 3);
    drive(1'b0, 0, 1'b1, other, 1'b0, 0);

    // different addresses of one word on both ports
    for (int step = 0; step < 12; step++) begin
      drive(1'b1, base + step % 4, 1'b1, base + (step + 1 + step / 4) % 4, 1'b1,
            base + (step + 1 + (step / 4 + 1) % 3) % 4);
    end

    // one address on either port, in the copy that holds its value
    for (int step = 0; step < 4; step++) begin
      drive(1'b0, 0, 1'b1, base + step, 1'b0, 0);
      drive(1'b1, base + step, 1'b1, base + step, 1'b1, base + (step + 1) % 4);
    end
    for (int step = 0; step < 4; step++) begin
      drive(1'b0, 0, 1'b0, 0, 1'b1, base + step);
      drive(1'b1, base + step, 1'b1, base + (step + 2) % 4, 1'b1, base + step);
    end

    // a write to another word while the word just written is read
    drive(1'b0, 0, 1'b1, base, 1'b0, 0);
    drive(1'b1, base + 1, 1'b0, 0, 1'b1, other);
    drive(1'b1, base, 1'b1, base + 2, 1'b1, base + 3);
    drive(1'b1, other, 1'b0, 0, 1'b0, 0);

    // read back
    for (int lane = 0; lane < 4; lane++) begin
      drive(1'b1, base + lane, 1'b0, 0, 1'b0, 0);
    end
    drive(1'b1, other, 1'b0, 0, 1'b0, 0);
    repeat (3) begin
      drive(1'b0, 0, 1'b0, 0, 1'b0, 0);
    end
  endtask

  // compare and update the model; a clear or reset ends every word's meaning
  always @(posedge clk) begin
    if (!rst_n) begin
      written = '{default: 1'b0};
      expect_valid <= 1'b0;
    end else begin
      if (expect_valid) begin
        checked++;
        if (rd_data !== expect_data) begin
          errors++;
          $error("read %h, expected %h at %0t", rd_data, expect_data, $time);
        end
      end
      expect_valid <= rd_en && written[rd_addr];
      expect_data  <= model[rd_addr];
      for (int port = 0; port < 2; port++) begin
        if (wr_en[port]) begin
          collisions += (rd_en && rd_addr == wr_addr[port]);
          model[wr_addr[port]]   = wr_data[port];
          written[wr_addr[port]] = 1'b1;
        end
      end
      if (lvt_clear) begin
        written = '{default: 1'b0};
        clears++;
      end
    end
  end

  // stimulus
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    directed_word_collisions();
    directed_checked = checked;
    directed_errors  = errors;
    $display("read during write of one macro word: reads checked %0d, errors %0d",
             directed_checked, directed_errors);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [ADDR_WIDTH-1:0] addr[2];
      @(posedge clk);
      addr[0] = pick_addr();
      addr[1] = pick_addr();
      rd_en   <= $urandom_range(0, 99) < 70;
      rd_addr <= ($urandom_range(0, 3) == 0) ? addr[$urandom_range(0, 1)] : pick_addr();
      for (int port = 0; port < 2; port++) begin
        wr_en[port]   <= $urandom_range(0, 99) < 60;
        wr_addr[port] <= addr[port];
        wr_data[port] <= WIDTH'({$urandom, $urandom, $urandom});
      end
      if (addr[0] == addr[1]) begin
        wr_en[1] <= 1'b0;
      end
      lvt_clear <= $urandom_range(0, 1999) == 0;
      rst_n <= $urandom_range(0, 2999) != 0;
    end
    $display("reads checked %0d, read-write collisions %0d, clears %0d", checked, collisions,
             clears);
    if (errors == 0 && directed_checked == 28 && checked > CYCLES / 4 && collisions > 100) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
