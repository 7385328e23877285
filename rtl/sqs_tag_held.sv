module sqs_tag_held
  import sqs_pkg::*;
#(
    parameter int DEPTH = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // the buffer's own push and pop
    input logic             i_push,
    input logic [QID_W-1:0] i_push_sqid,
    input logic             i_pop,

    // SQs with an entry held
    output logic [NUM_Q-1:0] o_sq_held,
    output logic             o_any,
    output logic [QID_W-1:0] o_head_sqid
);

  logic [DEPTH-1:0]            held_r;
  logic [DEPTH-1:0]            held_nxt;
  logic [DEPTH-1:0][QID_W-1:0] sqid_r;
  logic [DEPTH-1:0][QID_W-1:0] sqid_nxt;
  logic [DEPTH-1:0]            kept;
  logic [DEPTH-1:0]            open_entry;

  // entries stay packed from entry 0, the oldest
  always_comb begin
    held_nxt = held_r;
    sqid_nxt = sqid_r;
    if (i_pop) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) begin
        held_nxt[entry] = held_r[entry+1];
        sqid_nxt[entry] = sqid_r[entry+1];
      end
      held_nxt[DEPTH-1] = 1'b0;
    end
    kept = held_nxt;
    open_entry = ~kept & DEPTH'({kept, 1'b1});
    if (i_push) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (open_entry[entry]) begin
          held_nxt[entry] = 1'b1;
          sqid_nxt[entry] = i_push_sqid;
        end
      end
    end
    if (i_flush) begin
      held_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sqid_r <= sqid_nxt;
  end

  // per-SQ decode
  always_comb begin
    o_sq_held = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int q = 0; q < NUM_Q; q++) begin
        o_sq_held[q] |= held_r[entry] && (sqid_r[entry] == QID_W'(q));
      end
    end
  end

  assign o_any = held_r[0];
  assign o_head_sqid = sqid_r[0];

`ifndef SYNTHESIS
  a_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r & (held_r + 1'b1)) == '0);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_pop |-> !held_r[DEPTH-1]);
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> held_r[0]);
  a_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any == (o_sq_held != '0));
`endif

endmodule
