`ifndef TB_N
`define TB_N 5
`endif

module tb_sqs_rr_arb;

  localparam int N = `TB_N;
  localparam int IDX_WIDTH = (N > 1) ? $clog2(N) : 1;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N-1:0] req = '0;
  logic advance = 1'b0;
  logic [N-1:0] grant;
  logic [IDX_WIDTH-1:0] grant_idx;
  logic any;

  int last = N - 1;
  int unsigned seed;
  int errors = 0;
  int grants[N];

  sqs_rr_arb #(
      .N(N)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_advance  (advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_any      (any)
  );

  always #5 clk = ~clk;

  // the winner is the first requester after the last one that advanced
  function automatic int expected_winner();
    for (int step = 1; step <= N; step++) begin
      if (req[(last+step)%N]) begin
        return (last + step) % N;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int winner;
    if (!rst_n) begin
      last = N - 1;
    end else begin
      winner = expected_winner();
      if (any != (winner >= 0) || (winner >= 0 && (grant != N'(1) << winner || grant_idx != IDX_WIDTH'(winner)))
          || (winner < 0 && grant != '0)) begin
        errors++;
        $error("req %b: grant %b idx %0d, expected %0d at %0t", req, grant, grant_idx, winner,
               $time);
      end
      if (advance && winner >= 0) begin
        last = winner;
        grants[winner]++;
      end
    end
  end

  // stimulus: sparse, dense and all-on requests
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      for (int idx = 0; idx < N; idx++) begin
        case ((cycle / 1000) % 3)
          0: req[idx] <= $urandom_range(0, 9) == 0;
          1: req[idx] <= $urandom_range(0, 9) != 0;
          default: req[idx] <= 1'b1;
        endcase
      end
      advance <= $urandom_range(0, 99) < 80;
      rst_n   <= $urandom_range(0, 1999) != 0;
    end
    for (int idx = 0; idx < N; idx++) begin
      if (grants[idx] < CYCLES / (4 * N)) begin
        errors++;
        $error("requester %0d granted only %0d times", idx, grants[idx]);
      end
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
