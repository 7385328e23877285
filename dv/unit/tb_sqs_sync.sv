`ifndef TB_STAGES
`define TB_STAGES 2
`endif

module tb_sqs_sync;

  localparam int STAGES = `TB_STAGES;
  localparam int WIDTH = 3;
  localparam logic [WIDTH-1:0] RESET_VALUE = 3'b101;
  localparam int CYCLES = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [WIDTH-1:0] async_in = '0;
  logic [WIDTH-1:0] sync_out;

  logic [WIDTH-1:0] pipe[STAGES];
  int unsigned seed;
  int errors = 0;
  int changes = 0;

  sqs_sync #(
      .STAGES     (STAGES),
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(async_in),
      .o_sync (sync_out)
  );

  always #5 clk = ~clk;

  // the output is the input sampled STAGES edges earlier
  always @(posedge clk) begin
    if (rst_n && sync_out !== pipe[STAGES-1]) begin
      errors++;
      $error("output %b, expected %b at %0t", sync_out, pipe[STAGES-1], $time);
    end
    for (int stage = STAGES - 1; stage > 0; stage--) begin
      pipe[stage] <= rst_n ? pipe[stage-1] : RESET_VALUE;
    end
    pipe[0] <= rst_n ? async_in : RESET_VALUE;
  end

  // the input moves away from the clock edges
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      rst_n <= $urandom_range(0, 499) != 0;
      #($urandom_range(1, 9));
      if ($urandom_range(0, 3) == 0) begin
        async_in = WIDTH'($urandom);
        changes++;
      end
    end
    if (errors == 0 && changes > CYCLES / 8) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
