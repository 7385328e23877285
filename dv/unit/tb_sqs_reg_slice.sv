module tb_sqs_reg_slice;

  localparam int WIDTH = 16;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] model[$];
  bit alive = 1'b0;
  int unsigned seed;
  int errors = 0;
  int moved = 0;
  int streak = 0;
  int best_streak = 0;

  sqs_reg_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_in_valid (in_valid),
      .o_in_ready (in_ready),
      .i_in_data  (in_data),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out_data (out_data)
  );

  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s at %0t", what, $time);
    end
  endtask

  // the slice behaves as a two-entry queue with registered flags
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      alive <= 1'b0;
    end else begin
      check(in_ready == (alive && model.size() < 2), "in_ready");
      check(out_valid == (model.size() > 0), "out_valid");
      if (out_valid && model.size() > 0) begin
        check(out_data == model[0], "out_data");
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        moved++;
        streak++;
      end else begin
        streak = 0;
      end
      if (streak > best_streak) begin
        best_streak = streak;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      alive <= 1'b1;
    end
  end

  // stimulus, with a stretch of full rate
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    in_valid <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle >= 100 && cycle < 300) begin
        in_valid  <= 1'b1;
        out_ready <= 1'b1;
        rst_n     <= 1'b1;
      end else begin
        if (!(in_valid && !in_ready)) begin
          in_valid <= $urandom_range(0, 99) < 60;
        end
        out_ready <= $urandom_range(0, 99) < 60;
        rst_n <= $urandom_range(0, 1999) != 0;
      end
      if (!(in_valid && !in_ready)) begin
        in_data <= WIDTH'($urandom);
      end
    end
    $display("moved %0d, longest full-rate run %0d", moved, best_streak);
    if (errors == 0 && best_streak >= 190) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
