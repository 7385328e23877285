// Cell-swap point: replace the stage flops with the hardened synchronizer cell
// of the library when one is qualified. Every bit is synchronized on its own,
// so a value of several bits must be Gray coded or held stable while it moves.
module sqs_sync #(
    parameter int               STAGES      = 2,
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  logic [WIDTH-1:0] stage_r[STAGES];

  if (STAGES < 2) begin : g_stages_check
    $error("sqs_sync needs at least two stages");
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_r[stage] <= RESET_VALUE;
      end
    end else begin
      stage_r[0] <= i_async;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_r[stage] <= stage_r[stage-1];
      end
    end
  end

  assign o_sync = stage_r[STAGES-1];

`ifndef SYNTHESIS
  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_sync == RESET_VALUE);
`endif

endmodule
