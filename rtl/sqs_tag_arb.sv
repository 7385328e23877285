module sqs_tag_arb
  import sqs_pkg::*;
  import sqs_tag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_alive,
    input logic i_silent,

    // requests and their handshakes
    input  logic [  NUM_DE-1:0] i_desc_valid,
    input  logic [  NUM_DE-1:0] i_de_hold,
    output logic [  NUM_DE-1:0] o_desc_ready,
    input  logic [  NUM_DE-1:0] i_edone_valid,
    input  logic [  NUM_DE-1:0] i_done_hold,
    output logic [  NUM_DE-1:0] o_edone_ready,
    input  logic                i_cpl_valid,
    output logic                o_cpl_ready,
    input  logic                i_abt_valid,
    output logic                o_abt_ready,
    input  logic [NUM_WALK-1:0] i_walk_active,

    // engine-side buffers
    input logic [NUM_DE-1:0][ EDESC_COUNT_W-1:0] i_edesc_count,
    input logic [NUM_DE-1:0]                     i_edesc_pop,
    input logic [NUM_DE-1:0][  DONE_COUNT_W-1:0] i_done_count,
    input logic [NUM_DE-1:0]                     i_done_pop,
    input logic [NUM_DE-1:0][CANCEL_COUNT_W-1:0] i_cancel_count,
    input logic [NUM_DE-1:0]                     i_cancel_pop,

    // completion and release buffers
    input  logic i_norm_room,
    input  logic i_abort_room,
    output logic o_norm_reserved,
    output logic o_norm_taken,
    output logic o_abort_reserved,
    output logic o_abort_taken,

    // operation in stage 2
    input logic                i_s2_valid,
    input lane_op_e            i_s2_kind,
    input logic     [DE_W-1:0] i_s2_de,

    // lane choice
    output logic                    o_pick_abort,
    output logic                    o_pick_walk,
    output logic     [NUM_REST-1:0] o_rest_grant,
    output logic     [NUM_WALK-1:0] o_walk_grant,
    output logic     [  SLOT_W-1:0] o_walk_grant_idx,
    output logic                    o_valid,
    output lane_op_e                o_kind,
    output logic     [    DE_W-1:0] o_de
);

  localparam int REST_IDX_W = $clog2(NUM_REST);

  logic                      silent_r;
  logic                      walk_turn_r;
  logic                      walk_turn_last_r;
  logic                      walk_turn;
  logic                      walk_pick_r;
  logic                      walk_retry;
  logic     [  NUM_WALK-1:0] walk_mask_r;
  logic     [  NUM_WALK-1:0] walk_mask_last_r;
  logic     [  NUM_WALK-1:0] walk_mask;
  logic     [  NUM_WALK-1:0] walk_masked;
  logic     [  NUM_WALK-1:0] walk_grant;
  logic     [    SLOT_W-1:0] walk_grant_idx;
  logic     [    NUM_DE-1:0] edesc_room_r;
  logic     [    NUM_DE-1:0] done_room_r;
  logic                      cancel_room_r;
  logic     [    NUM_DE-1:0] edesc_room_nxt;
  logic     [    NUM_DE-1:0] done_room_nxt;
  logic                      cancel_room_nxt;
  logic                      s2_abort_like;
  logic                      s1_abort_like;
  logic     [  NUM_REST-1:0] rest_req;
  logic     [  NUM_REST-1:0] rest_grant;
  logic     [REST_IDX_W-1:0] rest_grant_idx;
  logic                      rest_any;
  logic     [  NUM_WALK-1:0] walk_req;
  logic                      walk_any;
  logic                      abort_ok;
  logic                      pick_abort;
  logic                      pick_walk;
  logic                      pick_rest;
  logic                      s1_valid;
  lane_op_e                  s1_kind;
  logic     [      DE_W-1:0] s1_de;

  // Every main-lane operation is taken only with room for whatever it may push,
  // so stage 2 never stalls. Room is worked out a cycle ahead from the counts,
  // less the pops of this cycle, plus the operations in both stages.
  assign s2_abort_like = i_s2_valid && (i_s2_kind == LANE_ABORT || i_s2_kind == LANE_WALK);
  assign s1_abort_like = s1_valid && (s1_kind == LANE_ABORT || s1_kind == LANE_WALK);
  assign o_norm_reserved = i_s2_valid && (i_s2_kind == LANE_DONE || i_s2_kind == LANE_CPL);
  assign o_norm_taken = s1_valid && (s1_kind == LANE_DONE || s1_kind == LANE_CPL);
  assign o_abort_reserved = s2_abort_like || (i_s2_valid && i_s2_kind == LANE_DONE);
  assign o_abort_taken = s1_abort_like || (s1_valid && s1_kind == LANE_DONE);

  always_comb begin
    cancel_room_nxt = 1'b1;
    for (int d = 0; d < NUM_DE; d++) begin
      edesc_room_nxt[d] = 32'(i_edesc_count[d])
          + 32'(i_s2_valid && i_s2_kind == LANE_DESC && i_s2_de == DE_W'(d))
          + 32'(s1_valid && s1_kind == LANE_DESC && s1_de == DE_W'(d))
          - 32'(i_edesc_pop[d]) < EDESC_DEPTH;
      done_room_nxt[d] = 32'(i_done_count[d])
          + 32'(i_s2_valid && i_s2_kind == LANE_DONE && i_s2_de == DE_W'(d))
          + 32'(s1_valid && s1_kind == LANE_DONE && s1_de == DE_W'(d))
          - 32'(i_done_pop[d]) < DONE_DEPTH;
      cancel_room_nxt &= 32'(i_cancel_count[d]) + 32'(s2_abort_like) + 32'(s1_abort_like)
          - 32'(i_cancel_pop[d]) < CANCEL_DEPTH;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edesc_room_r  <= '1;
      done_room_r   <= '1;
      cancel_room_r <= 1'b1;
    end else begin
      edesc_room_r  <= edesc_room_nxt;
      done_room_r   <= done_room_nxt;
      cancel_room_r <= cancel_room_nxt;
    end
  end

  // requests
  // An operation taken in the cycle of a table clear is carried out on the
  // cleared table, which keeps the clear off the read address path. A silent
  // abort pushes neither a completion nor a cancel and needs no room.
  // Room is waived a cycle after silent mode starts and until a cycle after it
  // ends, which keeps i_silent off the read address path. Silent mode ends two
  // cycles after a clear, and every buffer is empty then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silent_r <= 1'b0;
    end else begin
      silent_r <= i_silent;
    end
  end

  assign abort_ok = silent_r || (cancel_room_r && i_abort_room);

  always_comb begin
    for (int d = 0; d < NUM_DE; d++) begin
      rest_req[d] = i_alive && i_desc_valid[d] && !i_de_hold[d] && (silent_r || edesc_room_r[d]);
      rest_req[NUM_DE+d] = i_alive && i_edone_valid[d] && !i_done_hold[d]
          && (silent_r || (done_room_r[d] && i_norm_room && i_abort_room));
    end
    rest_req[REST_CPL] = i_alive && i_cpl_valid && (silent_r || i_norm_room);
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      walk_req[slot] = i_alive && i_walk_active[slot] && abort_ok;
    end
  end

  sqs_rr_arb #(
      .N(NUM_REST)
  ) u_rest_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rest_req),
      .i_advance  (pick_rest),
      .o_grant    (rest_grant),
      .o_grant_idx(rest_grant_idx),
      .o_any      (rest_any)
  );

  // A walk step dropped in stage 1 is no win, so the walk's turn and the slot
  // pointer go back to where they stood before it. The drop is seen a cycle
  // late from an empty stage 2, which keeps the late keep decision off these
  // flops and off the read address path.
  assign walk_retry = walk_pick_r && !i_s2_valid;
  assign walk_turn = walk_retry ? walk_turn_last_r : walk_turn_r;
  assign walk_mask = walk_retry ? walk_mask_last_r : walk_mask_r;

  // walk slots, round robin from the slot after the last kept step
  assign walk_masked = walk_req & walk_mask;
  assign walk_grant = (|walk_masked) ? walk_masked & (~walk_masked + 1'b1)
      : walk_req & (~walk_req + 1'b1);
  assign walk_any = |walk_req;

  always_comb begin
    walk_grant_idx = '0;
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      walk_grant_idx |= walk_grant[slot] ? SLOT_W'(unsigned'(slot)) : '0;
    end
  end

  // lane choice
  // An abort wins whenever it can go, and walks take turns with the other
  // sources. Every abort follows a done report or a lane event, which bounds
  // how long aborts can hold a walk off.
  assign pick_abort = i_alive && i_abt_valid && abort_ok;
  assign pick_walk  = !pick_abort && walk_any && (!rest_any || walk_turn);
  assign pick_rest  = !pick_abort && rest_any && !pick_walk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_pick_r      <= 1'b0;
      walk_turn_r      <= 1'b0;
      walk_turn_last_r <= 1'b0;
      walk_mask_r      <= '1;
      walk_mask_last_r <= '1;
    end else begin
      walk_pick_r      <= pick_walk;
      walk_turn_last_r <= walk_turn;
      walk_mask_last_r <= walk_mask;
      if (!pick_abort && walk_any && rest_any) begin
        walk_turn_r <= !pick_walk;
      end else begin
        walk_turn_r <= walk_turn;
      end
      if (pick_walk) begin
        walk_mask_r <= ~(walk_grant | (walk_grant - 1'b1));
      end else begin
        walk_mask_r <= walk_mask;
      end
    end
  end

  assign o_desc_ready = pick_rest ? rest_grant[NUM_DE-1:0] : '0;
  assign o_edone_ready = pick_rest ? rest_grant[2*NUM_DE-1:NUM_DE] : '0;
  assign o_cpl_ready = pick_rest && rest_grant[REST_CPL];
  assign o_abt_ready = pick_abort;

  // operation taken, done ports after the descriptor ports
  assign s1_valid = pick_abort || pick_walk || pick_rest;
  assign s1_de = (32'(rest_grant_idx) < NUM_DE) ? DE_W'(rest_grant_idx)
      : DE_W'(32'(rest_grant_idx) - NUM_DE);

  always_comb begin
    if (pick_walk) begin
      s1_kind = LANE_WALK;
    end else if (pick_abort) begin
      s1_kind = LANE_ABORT;
    end else if (|rest_grant[NUM_DE-1:0]) begin
      s1_kind = LANE_DESC;
    end else if (|rest_grant[2*NUM_DE-1:NUM_DE]) begin
      s1_kind = LANE_DONE;
    end else begin
      s1_kind = LANE_CPL;
    end
  end

  assign o_pick_abort = pick_abort;
  assign o_pick_walk = pick_walk;
  assign o_rest_grant = rest_grant;
  assign o_walk_grant = walk_grant;
  assign o_walk_grant_idx = walk_grant_idx;
  assign o_valid = s1_valid;
  assign o_kind = s1_kind;
  assign o_de = s1_de;

`ifndef SYNTHESIS
  a_one_lane_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pick_abort, pick_walk, pick_rest}
  ));
  a_abort_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alive && i_abt_valid && abort_ok |-> o_abt_ready);
  a_walk_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_any && rest_any && pick_rest ##1 walk_any && rest_any && !pick_abort |-> pick_walk);
  a_dropped_step_retried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_walk && rest_any ##1 !i_s2_valid && walk_any && !pick_abort |-> pick_walk);
  a_dropped_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_walk ##1 !i_s2_valid && pick_walk && $stable(
      walk_req
  ) |-> $stable(
      walk_grant
  ));
  a_walk_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(walk_grant));
  a_walk_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (walk_grant & ~walk_req) == '0);
  a_held_not_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_edone_ready & i_done_hold) == '0 && (o_desc_ready & i_de_hold) == '0);
  a_room_waived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      silent_r |-> rest_req == {
        i_cpl_valid, i_edone_valid & ~i_done_hold, i_desc_valid & ~i_de_hold
      }
      || !i_alive);
`endif

endmodule
