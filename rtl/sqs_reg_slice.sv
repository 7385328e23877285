module sqs_reg_slice #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data
);

  logic             in_ready_r;
  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic             in_take;
  logic             out_load;

  assign in_take  = i_in_valid && in_ready_r;
  assign out_load = i_out_ready || !out_valid_r;

  // the skid entry fills only while the output stalls, and empties first
  always_comb begin
    out_valid_nxt  = out_valid_r;
    skid_valid_nxt = skid_valid_r;
    if (out_load) begin
      out_valid_nxt  = skid_valid_r || in_take;
      skid_valid_nxt = 1'b0;
    end else if (in_take) begin
      skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_ready_r   <= 1'b0;
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      in_ready_r   <= !skid_valid_nxt;
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_in_data;
    end
    if (!out_load && in_take) begin
      skid_data_r <= i_in_data;
    end
  end

  assign o_in_ready  = in_ready_r;
  assign o_out_valid = out_valid_r;
  assign o_out_data  = out_data_r;

`ifndef SYNTHESIS
  logic out_stall;
  assign out_stall = i_rst_n && o_out_valid && !i_out_ready;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> !o_in_ready);
  a_skid_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall |=> o_out_valid);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall |=> $stable(o_out_data));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_in_ready && !o_out_valid);
`endif

endmodule
