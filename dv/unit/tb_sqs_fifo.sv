`ifndef TB_DEPTH
`define TB_DEPTH 4
`endif

module tb_sqs_fifo;

  localparam int WIDTH = 16;
  localparam int DEPTH = `TB_DEPTH;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic push_valid = 1'b0;
  logic push_ready;
  logic [WIDTH-1:0] push_data = '0;
  logic pop_valid;
  logic pop_ready = 1'b0;
  logic [WIDTH-1:0] pop_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  logic [WIDTH-1:0] model[$];
  bit alive = 1'b0;
  int unsigned seed;
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int full_cycles = 0;

  sqs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s at %0t", what, $time);
    end
  endtask

  // compare and update the model
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      alive <= 1'b0;
    end else begin
      check(push_ready == (alive && model.size() < DEPTH), "push_ready");
      check(pop_valid == (model.size() > 0), "pop_valid");
      check(count == model.size(), "count");
      if (pop_valid && model.size() > 0) begin
        check(pop_data == model[0], "pop_data");
      end
      if (model.size() == DEPTH) begin
        full_cycles++;
      end
      if (pop_valid && pop_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        pushes++;
      end
      if (flush) begin
        model.delete();
      end
      alive <= 1'b1;
    end
  end

  // stimulus
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    push_valid <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (!(push_valid && !push_ready) || $urandom_range(0, 9) == 0) begin
        push_valid <= $urandom_range(0, 99) < 60;
        push_data  <= WIDTH'($urandom);
      end
      pop_ready <= $urandom_range(0, 99) < ((cycle / 2000) % 2 == 1 ? 30 : 70);
      flush <= $urandom_range(0, 499) == 0;
      rst_n <= $urandom_range(0, 1999) != 0;
    end
    $display("pushes %0d, pops %0d, cycles full %0d", pushes, pops, full_cycles);
    if (errors == 0 && pops > CYCLES / 4 && full_cycles > 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
