module sqs_evt_abt
  import sqs_pkg::*;
#(
    parameter int NUM_IN = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // abort requests, one per source and cycle
    input  logic [NUM_IN-1:0]            i_valid,
    input  logic [NUM_IN-1:0][TAG_W-1:0] i_tag,
    input  logic [NUM_IN-1:0][GEN_W-1:0] i_gen,
    output logic                         o_lost,
    output logic [NUM_IN-1:0]            o_pend,

    // abort stream
    output logic             o_abt_valid,
    input  logic             i_abt_ready,
    output logic [TAG_W-1:0] o_abt_tag,
    output logic [GEN_W-1:0] o_abt_gen
);

  localparam int INDEX_W = (NUM_IN > 1) ? $clog2(NUM_IN) : 1;

  logic [ NUM_IN-1:0]            pend_valid_r;
  logic [ NUM_IN-1:0]            pend_valid_nxt;
  logic [ NUM_IN-1:0][TAG_W-1:0] pend_tag_r;
  logic [ NUM_IN-1:0][GEN_W-1:0] pend_gen_r;
  logic [ NUM_IN-1:0][TAG_W-1:0] pend_tag_nxt;
  logic [ NUM_IN-1:0][GEN_W-1:0] pend_gen_nxt;
  logic [ NUM_IN-1:0]            pend_write;
  logic [ NUM_IN-1:0]            leave;
  logic [ NUM_IN-1:0]            lost;
  logic [ NUM_IN-1:0]            grant;
  logic [INDEX_W-1:0]            unused_grant_idx;
  logic [  TAG_W-1:0]            granted_tag;
  logic [  GEN_W-1:0]            granted_gen;
  logic                          grant_any;
  logic                          load;
  logic [ NUM_IN-1:0]            out_sel_r;
  logic                          out_valid_r;
  logic [  TAG_W-1:0]            out_tag_r;
  logic [  GEN_W-1:0]            out_gen_r;

  // pending registers
  // a request for the tag and generation already held merges with it. Any
  // other request that finds the register full is a lost action, also in the
  // cycle the held abort leaves, so that a loss never depends on output room.
  always_comb begin
    for (int index = 0; index < NUM_IN; index++) begin
      logic held;
      logic same;
      held = pend_valid_r[index];
      same = pend_valid_r[index] && pend_tag_r[index] == i_tag[index]
          && pend_gen_r[index] == i_gen[index];
      leave[index] = out_sel_r[index] && i_abt_ready;
      lost[index] = i_valid[index] && held && !same;
      pend_write[index] = i_valid[index] && !held;
      pend_valid_nxt[index] = !i_clear && ((held && !leave[index]) || pend_write[index]);
      pend_tag_nxt[index] = pend_write[index] ? i_tag[index] : pend_tag_r[index];
      pend_gen_nxt[index] = pend_write[index] ? i_gen[index] : pend_gen_r[index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      pend_valid_r <= pend_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < NUM_IN; index++) begin
      if (pend_write[index]) begin
        pend_tag_r[index] <= i_tag[index];
        pend_gen_r[index] <= i_gen[index];
      end
    end
  end

  // output register
  // The register holds a copy of one full pending register, chosen from the
  // next pending state so that an abort is offered from the first cycle its
  // register is full. The pending register empties only when the table takes
  // the copy, which ends the hold of its ports in the cycle the abort is taken.
  assign load = !out_valid_r || i_abt_ready || i_clear;

  sqs_rr_arb #(
      .N(NUM_IN)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pend_valid_nxt),
      .i_advance  (load),
      .o_grant    (grant),
      .o_grant_idx(unused_grant_idx),
      .o_any      (grant_any)
  );

  always_comb begin
    granted_tag = '0;
    granted_gen = '0;
    for (int index = 0; index < NUM_IN; index++) begin
      granted_tag |= {TAG_W{grant[index]}} & pend_tag_nxt[index];
      granted_gen |= {GEN_W{grant[index]}} & pend_gen_nxt[index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sel_r   <= '0;
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_sel_r   <= grant;
      out_valid_r <= grant_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && grant_any) begin
      out_tag_r <= granted_tag;
      out_gen_r <= granted_gen;
    end
  end

  assign o_lost      = |lost;
  assign o_pend      = pend_valid_r;
  assign o_abt_valid = out_valid_r;
  assign o_abt_tag   = out_tag_r;
  assign o_abt_gen   = out_gen_r;

`ifndef SYNTHESIS
  logic             out_stall;
  logic [TAG_W-1:0] selected_tag;
  logic [GEN_W-1:0] selected_gen;
  assign out_stall = o_abt_valid && !i_abt_ready;

  always_comb begin
    selected_tag = '0;
    selected_gen = '0;
    for (int index = 0; index < NUM_IN; index++) begin
      selected_tag |= {TAG_W{out_sel_r[index]}} & pend_tag_r[index];
      selected_gen |= {GEN_W{out_sel_r[index]}} & pend_gen_r[index];
    end
  end

  a_abt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall && !i_clear |=> o_abt_valid);
  a_abt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall && !i_clear |=> $stable(
      {o_abt_tag, o_abt_gen}
  ));
  a_abt_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_abt_valid);
  a_lost_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost |-> |i_valid);
  a_offered_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abt_valid == (pend_valid_r != '0));
  a_out_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      out_sel_r
  ) && (out_sel_r & ~pend_valid_r) == '0 && o_abt_valid == (out_sel_r != '0));
  a_out_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abt_valid |-> {o_abt_tag, o_abt_gen} == {selected_tag, selected_gen});
  a_leave_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (leave & ~pend_valid_r) == '0);
`endif

endmodule
