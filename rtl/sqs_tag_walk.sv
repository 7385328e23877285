module sqs_tag_walk
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // walk requests from teardown
    input  logic   [NUM_WALK-1:0]            i_start,
    input  logic   [NUM_WALK-1:0][QID_W-1:0] i_sqid,
    input  logic   [NUM_WALK-1:0]            i_find,
    input  logic   [NUM_WALK-1:0][CID_W-1:0] i_cid,
    input  cause_e [NUM_WALK-1:0]            i_cause,
    output logic   [NUM_WALK-1:0]            o_done,
    output logic   [NUM_WALK-1:0]            o_found,

    // slots as seen by the main lane
    output logic   [NUM_WALK-1:0]            o_active,
    output logic   [NUM_WALK-1:0][TAG_W-1:0] o_addr,
    output logic   [NUM_WALK-1:0]            o_keep,
    output logic   [NUM_WALK-1:0][QID_W-1:0] o_sqid,
    output logic   [NUM_WALK-1:0]            o_find,
    output logic   [NUM_WALK-1:0][CID_W-1:0] o_cid,
    output cause_e [NUM_WALK-1:0]            o_cause,

    // lists
    input logic [NUM_Q-1:0][TAG_W-1:0] i_head,
    input logic [NUM_Q-1:0][TAG_W-1:0] i_tail,

    // appends in stage 2
    input logic             i_ins_valid,
    input logic [QID_W-1:0] i_ins_sqid,
    input logic [TAG_W-1:0] i_ins_tag,
    input logic [NUM_Q-1:0] i_q_live,

    // walk step in stage 2
    input logic              i_step_valid,
    input logic [SLOT_W-1:0] i_step_slot,
    input logic [ TAG_W-1:0] i_step_tag,
    input logic              i_step_found,
    input logic [ TAG_W-1:0] i_step_next,

    // unlink in stage 2
    input logic             i_unl_valid,
    input logic [TAG_W-1:0] i_unl_tag,
    input logic [QID_W-1:0] i_unl_sqid,
    input logic [TAG_W-1:0] i_unl_prev,
    input logic [TAG_W-1:0] i_unl_next,
    input logic             i_unl_head,
    input logic             i_unl_tail
);

  logic   [NUM_WALK-1:0]            active_r;
  logic   [NUM_WALK-1:0]            active_nxt;
  logic   [NUM_WALK-1:0][TAG_W-1:0] cursor_r;
  logic   [NUM_WALK-1:0][TAG_W-1:0] cursor_nxt;
  logic   [NUM_WALK-1:0][QID_W-1:0] sqid_r;
  logic   [NUM_WALK-1:0]            find_r;
  logic   [NUM_WALK-1:0][CID_W-1:0] cid_r;
  cause_e [NUM_WALK-1:0]            cause_r;
  logic   [NUM_WALK-1:0]            done_nxt;
  logic   [NUM_WALK-1:0]            found_nxt;
  logic   [NUM_WALK-1:0]            done_r;
  logic   [NUM_WALK-1:0]            found_r;
  logic   [NUM_WALK-1:0][TAG_W-1:0] start_head;
  logic   [NUM_WALK-1:0]            start_live;
  logic   [NUM_WALK-1:0][QID_W-1:0] sqid_nxt;
  logic   [NUM_WALK-1:0][TAG_W-1:0] tail_now;
  logic   [NUM_WALK-1:0][TAG_W-1:0] tail_nxt;
  logic   [NUM_WALK-1:0]            at_tail_nxt;
  logic   [NUM_WALK-1:0]            at_tail_r;
  logic                             step_at_tail;

  // list ends for starting walks
  always_comb begin
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      start_head[slot] = '0;
      start_live[slot] = 1'b0;
      for (int q = 0; q < NUM_Q; q++) begin
        start_head[slot] |= {TAG_W{i_sqid[slot] == QID_W'(q)}} & i_head[q];
        start_live[slot] |= (i_sqid[slot] == QID_W'(q)) && i_q_live[q];
      end
    end
  end

  // Whether each cursor is the tail of its list is kept in a flop, so that the
  // tail test of a step does not lengthen the pointer chase. The list's next
  // tail is found per slot, which keeps the late unlink decision to one select.
  always_comb begin
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      sqid_nxt[slot] = i_start[slot] ? i_sqid[slot] : sqid_r[slot];
      tail_now[slot] = '0;
      for (int q = 0; q < NUM_Q; q++) begin
        tail_now[slot] |= {TAG_W{sqid_nxt[slot] == QID_W'(q)}} & i_tail[q];
      end
      if (i_ins_valid && i_ins_sqid == sqid_nxt[slot]) begin
        tail_nxt[slot] = i_ins_tag;
      end else if (i_unl_valid && i_unl_tail && !i_unl_head && i_unl_sqid == sqid_nxt[slot]) begin
        tail_nxt[slot] = i_unl_prev;
      end else begin
        tail_nxt[slot] = tail_now[slot];
      end
      at_tail_nxt[slot] = cursor_nxt[slot] == tail_nxt[slot];
    end
  end

  assign step_at_tail = at_tail_r[i_step_slot];

  // cursors
  always_comb begin
    active_nxt = active_r;
    cursor_nxt = cursor_r;
    done_nxt   = '0;
    found_nxt  = '0;
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      if (i_start[slot]) begin
        active_nxt[slot] = start_live[slot];
        cursor_nxt[slot] = start_head[slot];
        done_nxt[slot]   = !start_live[slot];
      end

      // a tag that leaves the list moves the cursor on
      if (active_nxt[slot] && i_unl_valid && cursor_nxt[slot] == i_unl_tag) begin
        if (i_unl_tail) begin
          active_nxt[slot] = 1'b0;
          done_nxt[slot]   = 1'b1;
        end else begin
          cursor_nxt[slot] = i_unl_next;
        end
      end

      if (i_step_valid && i_step_slot == SLOT_W'(slot)) begin
        if (i_step_found || step_at_tail) begin
          active_nxt[slot] = 1'b0;
          done_nxt[slot]   = 1'b1;
          found_nxt[slot]  = i_step_found;
        end else begin
          cursor_nxt[slot] = i_step_next;
        end
      end
    end
    if (i_clear) begin
      active_nxt = '0;
      done_nxt   = '0;
      found_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      cursor_r <= '0;
      at_tail_r <= '0;
      done_r <= '0;
      found_r <= '0;
    end else begin
      active_r <= active_nxt;
      cursor_r <= cursor_nxt;
      at_tail_r <= at_tail_nxt;
      done_r <= done_nxt;
      found_r <= found_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      if (i_start[slot]) begin
        sqid_r[slot]  <= i_sqid[slot];
        find_r[slot]  <= i_find[slot];
        cid_r[slot]   <= i_cid[slot];
        cause_r[slot] <= i_cause[slot];
      end
    end
  end

  // Read address of each slot's next step. A slot whose step is in stage 2
  // reads that step's successor in the same cycle, and the step issued with it
  // is dropped if the cursor moves away or the walk ends.
  always_comb begin
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      o_addr[slot] = cursor_r[slot];
      if (i_step_valid && i_step_slot == SLOT_W'(slot) && !step_at_tail) begin
        o_addr[slot] = i_step_next;
      end
      o_keep[slot] = active_nxt[slot] && !(i_unl_valid && i_unl_tag == o_addr[slot]);
    end
  end

  assign o_active = active_r;
  assign o_sqid   = sqid_r;
  assign o_find   = find_r;
  assign o_cid    = cid_r;
  assign o_cause  = cause_r;
  assign o_done   = done_r;
  assign o_found  = found_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start & active_r) == '0);
  a_step_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid |-> active_r[i_step_slot]);
  a_step_cursor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid |-> cursor_r[i_step_slot] == i_step_tag);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_done & active_r) == '0);
  a_found_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_found & ~o_done) == '0);
`endif

endmodule
