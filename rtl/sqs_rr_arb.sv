module sqs_rr_arb #(
    parameter  int N         = 4,
    localparam int IDX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic [        N-1:0] o_grant,
    output logic [IDX_WIDTH-1:0] o_grant_idx,
    output logic                 o_any
);

  // requesters above the last winner go first
  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] req_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_plain;
  logic [N-1:0] grant;
  logic [IDX_WIDTH-1:0] grant_idx;

  // lowest set bit of each request vector
  assign req_masked = i_req & mask_r;
  assign grant_masked = req_masked & (~req_masked + 1'b1);
  assign grant_plain = i_req & (~i_req + 1'b1);
  assign grant = (|req_masked) ? grant_masked : grant_plain;

  always_comb begin
    grant_idx = '0;
    for (int idx = 0; idx < N; idx++) begin
      grant_idx |= grant[idx] ? IDX_WIDTH'(unsigned'(idx)) : '0;
    end
  end

  // pointer
  assign mask_nxt = ~(grant | (grant - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_any) begin
      mask_r <= mask_nxt;
    end
  end

  assign o_grant = grant;
  assign o_grant_idx = grant_idx;
  assign o_any = |i_req;

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any == (o_grant != '0));
  a_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any |-> o_grant[o_grant_idx]);
`endif

endmodule
