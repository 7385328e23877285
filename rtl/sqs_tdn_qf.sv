module sqs_tdn_qf
  import sqs_pkg::*;
#(
    localparam int QID_SPAN = 2 ** QID_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic [NUM_Q-1:0] i_pend,

    output logic             o_valid,
    output logic [QID_W-1:0] o_qid,
    output logic             o_pend,
    input  logic             i_done,
    input  logic             i_take
);

  logic [   NUM_Q-1:0] pend_r;
  logic [QID_SPAN-1:0] pend_all;
  logic [   NUM_Q-1:0] mask_r;
  logic [   NUM_Q-1:0] masked;
  logic [   NUM_Q-1:0] candidates;
  logic [   NUM_Q-1:0] grant_r;
  logic                grant_valid_r;
  logic                grant_load;
  logic [   QID_W-1:0] grant_qid;
  logic                pick_valid_r;
  logic [   QID_W-1:0] pick_qid_r;
  logic                ready_r;
  logic                pend_now_r;
  logic [   NUM_Q-1:0] taken_r;
  logic                clearing;

  function automatic logic [NUM_Q-1:0] lowest(logic [NUM_Q-1:0] bits);
    logic [NUM_Q-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NUM_Q; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [NUM_Q-1:0] strictly_above(logic [NUM_Q-1:0] bits);
    logic [NUM_Q-1:0] above;
    above = bits << 1;
    for (int shift = 1; shift < NUM_Q; shift = shift * 2) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= i_pend;
    end
  end

  // A taken queue keeps its pending bit here until the fault unit's clear has
  // come through the input register, so no grant is made while it shows.
  assign clearing = (pend_r & taken_r) != '0;

  // grant, round robin from the queue after the last one picked
  assign masked = pend_r & mask_r;
  assign candidates = (masked != '0) ? masked : pend_r;
  assign grant_load = !grant_valid_r && !pick_valid_r && !clearing && !i_flush && (pend_r != '0);

  always_comb begin
    grant_qid = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      grant_qid |= grant_r[q] ? QID_W'(unsigned'(q)) : '0;
    end
  end

  always_comb begin
    pend_all = '0;
    pend_all[NUM_Q-1:0] = pend_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= 1'b0;
      pick_valid_r  <= 1'b0;
      ready_r       <= 1'b0;
      mask_r        <= '0;
      taken_r       <= '0;
    end else begin
      grant_valid_r <= grant_load;
      if (grant_valid_r) begin
        pick_valid_r <= 1'b1;
        mask_r       <= strictly_above(grant_r);
      end else if (i_done) begin
        pick_valid_r <= 1'b0;
      end
      ready_r <= pick_valid_r && !i_done;
      if (i_take) begin
        taken_r <= grant_r;
      end else if (!clearing) begin
        taken_r <= '0;
      end
      if (i_flush) begin
        grant_valid_r <= 1'b0;
        pick_valid_r  <= 1'b0;
        ready_r       <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_load) begin
      grant_r <= lowest(candidates);
    end
    if (grant_valid_r) begin
      pick_qid_r <= grant_qid;
    end
    pend_now_r <= pend_all[pick_qid_r];
  end

  assign o_valid = ready_r;
  assign o_qid   = pick_qid_r;
  assign o_pend  = pend_now_r;

`ifndef SYNTHESIS
  logic grant_onehot;
  assign grant_onehot = $onehot(grant_r);

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid_r |-> grant_onehot);
  a_done_on_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> o_valid);
  a_take_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> i_done);
  a_take_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> grant_r == (NUM_Q'(1) << o_qid));
`endif

endmodule
