module sqs_tag_props
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ports of the table
    input logic                           i_ins_rsp_valid,
    input logic                           i_ins_rsp_ok,
    input logic [   TAG_W-1:0]            i_ins_rsp_tag,
    input logic [   GEN_W-1:0]            i_ins_rsp_gen,
    input logic [   QID_W-1:0]            i_ins_rsp_sqid,
    input logic [  NUM_DE-1:0]            i_desc_ready,
    input logic [  NUM_DE-1:0]            i_edone_valid,
    input logic [  NUM_DE-1:0]            i_edone_ready,
    input logic [  NUM_DE-1:0][TAG_W-1:0] i_edone_tag,
    input logic [  NUM_DE-1:0][GEN_W-1:0] i_edone_gen,
    input logic                           i_cpl_ready,
    input logic                           i_abt_valid,
    input logic                           i_abt_ready,
    input logic [NUM_WALK-1:0]            i_walk_start,
    input logic [NUM_WALK-1:0][QID_W-1:0] i_walk_sqid,
    input logic [NUM_WALK-1:0]            i_walk_find,
    input logic [NUM_WALK-1:0]            i_walk_done,
    input logic [NUM_WALK-1:0]            i_walk_found,
    input logic                           i_silent,
    input logic                           i_clear,
    input logic [   NUM_Q-1:0]            i_q_live,
    input logic                           i_table_empty,

    // lane choice
    input logic i_alive,
    input logic i_abort_ok,
    input logic i_walk_wait,
    input logic i_abort_pick,
    input logic i_walk_pick,
    input logic i_rest_pick,

    // stage 2 of the main lane
    input logic                     i_s2_valid,
    input logic                     i_s2_live,
    input logic   [      TAG_W-1:0] i_s2_tag,
    input logic   [      GEN_W-1:0] i_s2_gen,
    input logic                     i_s2_desc,
    input logic                     i_s2_done,
    input logic                     i_s2_walk,
    input logic   [     SLOT_W-1:0] i_s2_slot,
    input logic   [      QID_W-1:0] i_rec_sqid,
    input logic   [      GEN_W-1:0] i_rec_gen,
    input phase_e                   i_rec_phase,
    input logic                     i_rec_bound,
    input logic   [       DE_W-1:0] i_rec_de,
    input logic   [BURST_CNT_W-1:0] i_rec_count,
    input logic   [      TAG_W-1:0] i_rec_next,
    input logic   [      TAG_W-1:0] i_rec_prev,

    // what stage 2 does
    input logic              i_end,
    input logic              i_end_norm,
    input logic              i_end_abort,
    input logic              i_norm_room,
    input logic              i_abort_room,
    input logic [NUM_DE-1:0] i_edesc_push,
    input logic [NUM_DE-1:0] i_edesc_room,
    input logic [NUM_DE-1:0] i_done_push,
    input logic [NUM_DE-1:0] i_done_room,
    input logic [NUM_DE-1:0] i_cancel_push,
    input logic [NUM_DE-1:0] i_cancel_room,

    // lists
    input logic [NUM_Q-1:0][    TAG_W-1:0] i_head,
    input logic [NUM_Q-1:0][    TAG_W-1:0] i_tail,
    input logic [NUM_Q-1:0][TAG_CNT_W-1:0] i_count
);

  localparam int SUM_W = BURST_CNT_W + DE_W + 1;
  localparam logic [TAG_CNT_W-1:0] ALL_TAGS = TAG_CNT_W'(NUM_TAGS);

  // reference state, rebuilt from the ports and the stage 2 events
  logic [ NUM_TAGS-1:0]                                 live_r;
  logic [ NUM_TAGS-1:0]                                 used_r;
  logic [ NUM_TAGS-1:0][    QID_W-1:0]                  sqid_r;
  logic [ NUM_TAGS-1:0][    GEN_W-1:0]                  gen_r;
  logic [ NUM_TAGS-1:0][TAG_CNT_W-1:0]                  rank_r;
  logic [    NUM_Q-1:0][TAG_CNT_W-1:0]                  count_r;
  logic [TAG_CNT_W-1:0]                                 fill_r;
  logic [ NUM_TAGS-1:0][    TAG_W-1:0]                  free_r;
  logic [    TAG_W-1:0]                                 free_head_r;
  logic [TAG_CNT_W-1:0]                                 free_count_r;
  logic [   NUM_DE-1:0][ NUM_TAGS-1:0][BURST_CNT_W-1:0] burst_r;
  logic                                                 done_q_r;
  logic [     DE_W-1:0]                                 done_q_de_r;
  logic [    TAG_W-1:0]                                 done_q_tag_r;
  logic [ NUM_WALK-1:0]                                 walk_active_r;
  logic [ NUM_WALK-1:0][    QID_W-1:0]                  walk_sqid_r;
  logic [ NUM_WALK-1:0]                                 walk_find_r;
  logic [ NUM_WALK-1:0][ NUM_TAGS-1:0]                  member_r;
  logic [ NUM_WALK-1:0][ NUM_TAGS-1:0]                  visited_r;

  // events of this cycle
  logic                                                 alloc;
  logic [    TAG_W-1:0]                                 alloc_tag_exp;
  logic [    GEN_W-1:0]                                 alloc_gen_exp;
  logic [    QID_W-1:0]                                 end_sqid;
  logic [TAG_CNT_W-1:0]                                 end_rank;
  logic [   NUM_DE-1:0]                                 done_take;
  logic                                                 done_legit;
  logic [     DE_W-1:0]                                 done_de;
  logic [    TAG_W-1:0]                                 done_tag;
  logic [ NUM_TAGS-1:0][    SUM_W-1:0]                  bursts;
  logic [ NUM_TAGS-1:0][    SUM_W-1:0]                  bursts_after;
  logic [ NUM_WALK-1:0]                                 walk_step;
  logic [ NUM_WALK-1:0]                                 walk_missed;

  // next state
  logic [ NUM_TAGS-1:0]                                 live_nxt;
  logic [ NUM_TAGS-1:0]                                 used_nxt;
  logic [ NUM_TAGS-1:0][    QID_W-1:0]                  sqid_nxt;
  logic [ NUM_TAGS-1:0][    GEN_W-1:0]                  gen_nxt;
  logic [ NUM_TAGS-1:0][TAG_CNT_W-1:0]                  rank_nxt;
  logic [    NUM_Q-1:0][TAG_CNT_W-1:0]                  count_nxt;
  logic [TAG_CNT_W-1:0]                                 fill_nxt;
  logic [ NUM_TAGS-1:0][    TAG_W-1:0]                  free_nxt;
  logic [    TAG_W-1:0]                                 free_head_nxt;
  logic [TAG_CNT_W-1:0]                                 free_count_nxt;
  logic [   NUM_DE-1:0][ NUM_TAGS-1:0][BURST_CNT_W-1:0] burst_nxt;
  logic [ NUM_WALK-1:0]                                 walk_active_nxt;
  logic [ NUM_WALK-1:0][ NUM_TAGS-1:0]                  member_nxt;
  logic [ NUM_WALK-1:0][ NUM_TAGS-1:0]                  visited_nxt;

  // allocation
  assign alloc = i_ins_rsp_valid && i_ins_rsp_ok && !i_clear;
  assign alloc_tag_exp = (fill_r != ALL_TAGS) ? fill_r[TAG_W-1:0] : free_r[free_head_r];
  assign alloc_gen_exp = used_r[i_ins_rsp_tag] ? gen_r[i_ins_rsp_tag] + 1'b1 : '0;

  // end of a command
  assign end_sqid = sqid_r[i_s2_tag];
  assign end_rank = rank_r[i_s2_tag];

  // A done report counts against the descriptors of its engine only when that
  // engine has been given one of the same tag and generation, counting the one
  // forwarded in this cycle. It takes effect in stage 2, one cycle after it is
  // taken, like the count in the record.
  always_comb begin
    done_take  = i_edone_valid & i_edone_ready;
    done_legit = 1'b0;
    done_de    = '0;
    done_tag   = '0;
    for (int d = 0; d < NUM_DE; d++) begin
      if (done_take[d]) begin
        done_de = DE_W'(d);
        done_tag = i_edone_tag[d];
        done_legit = live_r[i_edone_tag[d]] && i_edone_gen[d] == gen_r[i_edone_tag[d]]
            && SUM_W'(burst_r[d][i_edone_tag[d]])
            + SUM_W'(i_edesc_push[d] && i_s2_tag == i_edone_tag[d])
            > SUM_W'(done_q_r && done_q_de_r == DE_W'(d) && done_q_tag_r == i_edone_tag[d]);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      bursts[t] = '0;
      for (int d = 0; d < NUM_DE; d++) begin
        bursts[t] += SUM_W'(burst_r[d][t]);
      end
      bursts_after[t] = bursts[t] - SUM_W'(done_q_r && done_q_tag_r == TAG_W'(t));
    end
  end

  // walks
  always_comb begin
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      walk_step[slot]   = i_s2_valid && i_s2_walk && i_s2_slot == SLOT_W'(slot);
      walk_missed[slot] = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        walk_missed[slot] |= member_r[slot][t] && live_r[t] && sqid_r[t] == walk_sqid_r[slot]
            && !visited_r[slot][t];
      end
    end
  end

  // reference update
  always_comb begin
    live_nxt        = live_r;
    used_nxt        = used_r;
    sqid_nxt        = sqid_r;
    gen_nxt         = gen_r;
    rank_nxt        = rank_r;
    count_nxt       = count_r;
    fill_nxt        = fill_r;
    free_nxt        = free_r;
    free_head_nxt   = free_head_r;
    free_count_nxt  = free_count_r;
    burst_nxt       = burst_r;
    walk_active_nxt = walk_active_r;
    member_nxt      = member_r;
    visited_nxt     = visited_r;

    // walks start, step and finish
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      if (i_walk_done[slot]) begin
        walk_active_nxt[slot] = 1'b0;
      end
      if (i_walk_start[slot]) begin
        walk_active_nxt[slot] = 1'b1;
        visited_nxt[slot] = '0;
        for (int t = 0; t < NUM_TAGS; t++) begin
          member_nxt[slot][t] = live_r[t] && sqid_r[t] == i_walk_sqid[slot];
        end
      end
      if (walk_step[slot]) begin
        visited_nxt[slot][i_s2_tag] = 1'b1;
      end
    end

    // descriptors and done reports
    for (int d = 0; d < NUM_DE; d++) begin
      if (i_edesc_push[d]) begin
        burst_nxt[d][i_s2_tag] = burst_r[d][i_s2_tag] + 1'b1;
      end
    end
    if (done_q_r) begin
      burst_nxt[done_q_de_r][done_q_tag_r] = burst_nxt[done_q_de_r][done_q_tag_r] - 1'b1;
    end

    // an ended tag leaves its list and joins the free queue
    if (i_end) begin
      live_nxt[i_s2_tag]  = 1'b0;
      count_nxt[end_sqid] = count_r[end_sqid] - 1'b1;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (live_r[t] && sqid_r[t] == end_sqid && rank_r[t] > end_rank) begin
          rank_nxt[t] = rank_r[t] - 1'b1;
        end
      end
      for (int slot = 0; slot < NUM_WALK; slot++) begin
        member_nxt[slot][i_s2_tag]  = 1'b0;
        visited_nxt[slot][i_s2_tag] = 1'b0;
      end
    end

    // an allocated tag goes to the tail of its list
    if (alloc) begin
      live_nxt[i_ins_rsp_tag] = 1'b1;
      used_nxt[i_ins_rsp_tag] = 1'b1;
      sqid_nxt[i_ins_rsp_tag] = i_ins_rsp_sqid;
      gen_nxt[i_ins_rsp_tag] = i_ins_rsp_gen;
      rank_nxt[i_ins_rsp_tag] = count_nxt[i_ins_rsp_sqid];
      count_nxt[i_ins_rsp_sqid] = count_nxt[i_ins_rsp_sqid] + 1'b1;
      if (fill_r != ALL_TAGS) begin
        fill_nxt = fill_r + 1'b1;
      end else begin
        free_head_nxt = free_head_r + 1'b1;
      end
    end
    free_count_nxt = free_count_r + TAG_CNT_W'(i_end) - TAG_CNT_W'(alloc && fill_r == ALL_TAGS);
    if (i_end) begin
      free_nxt[TAG_W'(free_head_r+free_count_r)] = i_s2_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      live_r        <= '0;
      used_r        <= '0;
      count_r       <= '0;
      fill_r        <= '0;
      free_head_r   <= '0;
      free_count_r  <= '0;
      burst_r       <= '0;
      done_q_r      <= 1'b0;
      walk_active_r <= '0;
      member_r      <= '0;
      visited_r     <= '0;
    end else begin
      live_r        <= live_nxt;
      used_r        <= used_nxt;
      count_r       <= count_nxt;
      fill_r        <= fill_nxt;
      free_head_r   <= free_head_nxt;
      free_count_r  <= free_count_nxt;
      burst_r       <= burst_nxt;
      done_q_r      <= done_legit;
      walk_active_r <= walk_active_nxt;
      member_r      <= member_nxt;
      visited_r     <= visited_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sqid_r       <= sqid_nxt;
    gen_r        <= gen_nxt;
    rank_r       <= rank_nxt;
    free_r       <= free_nxt;
    done_q_de_r  <= done_de;
    done_q_tag_r <= done_tag;
    for (int slot = 0; slot < NUM_WALK; slot++) begin
      if (i_walk_start[slot]) begin
        walk_sqid_r[slot] <= i_walk_sqid[slot];
        walk_find_r[slot] <= i_walk_find[slot];
      end
    end
  end

  // checks on the record that stage 2 reads
  logic s2_prev_ok;
  logic s2_next_ok;
  logic s2_fields_ok;
  logic s2_phase_ok;

  assign s2_prev_ok = rank_r[i_s2_tag] == '0 || (live_r[i_rec_prev]
      && sqid_r[i_rec_prev] == sqid_r[i_s2_tag] && rank_r[i_rec_prev] + 1'b1 == rank_r[i_s2_tag]);
  assign s2_next_ok = rank_r[i_s2_tag] + 1'b1 == count_r[sqid_r[i_s2_tag]] || (live_r[i_rec_next]
      && sqid_r[i_rec_next] == sqid_r[i_s2_tag] && rank_r[i_rec_next] == rank_r[i_s2_tag] + 1'b1);
  assign s2_fields_ok = i_rec_sqid == sqid_r[i_s2_tag] && i_rec_gen == gen_r[i_s2_tag]
      && SUM_W'(i_rec_count) == bursts[i_s2_tag]
      && (i_rec_count == '0
      || (i_rec_bound && SUM_W'(burst_r[i_rec_de][i_s2_tag]) == bursts[i_s2_tag]));
  assign s2_phase_ok = (i_rec_phase == PH_QUEUED) ? i_rec_count == '0 && !i_rec_bound
      : (i_rec_phase == PH_ACTIVE) ? i_rec_bound : i_rec_count != '0;

  // list ends
  logic [NUM_Q-1:0] ends_ok;
  logic [NUM_Q-1:0] q_live_exp;

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      q_live_exp[q] = count_r[q] != '0;
      ends_ok[q] = count_r[q] == '0 || (live_r[i_head[q]] && sqid_r[i_head[q]] == QID_W'(q)
          && rank_r[i_head[q]] == '0 && live_r[i_tail[q]] && sqid_r[i_tail[q]] == QID_W'(q)
          && rank_r[i_tail[q]] + 1'b1 == count_r[q]);
    end
  end

  // cancels and forwarded descriptors
  logic [NUM_DE-1:0] push_ok;
  logic [NUM_DE-1:0] cancel_ok;

  always_comb begin
    for (int d = 0; d < NUM_DE; d++) begin
      push_ok[d] = i_s2_desc && !i_silent && live_r[i_s2_tag] && i_s2_gen == gen_r[i_s2_tag]
          && SUM_W'(burst_r[d][i_s2_tag]) == bursts[i_s2_tag];
      cancel_ok[d] = !i_silent && live_r[i_s2_tag] && burst_r[d][i_s2_tag] != '0;
    end
  end

`ifdef FORMAL
  `include "fv_check.svh"

  // a walk that lost the lane to the rest, and silent mode a cycle before
  logic walk_lost_r;
  logic silent_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_lost_r <= 1'b0;
      silent_q_r  <= 1'b0;
    end else begin
      walk_lost_r <= i_walk_wait && i_rest_pick;
      silent_q_r  <= i_silent;
    end
  end

  // each check as one expression
  logic alloc_free_ok;
  logic alloc_order_ok;
  logic alloc_gen_ok;
  logic clear_ok;
  logic end_live_ok;
  logic end_kind_ok;
  logic end_idle_ok;
  logic done_kept_ok;
  logic end_room_ok;
  logic list_live_ok;
  logic links_ok;
  logic rec_live_ok;
  logic rec_ok;
  logic push_room_ok;
  logic abort_first_ok;
  logic abort_silent_ok;
  logic walk_turn_ok;
  logic walk_step_ok;
  logic walk_found_ok;

  assign alloc_free_ok = !alloc || !live_r[i_ins_rsp_tag];
  assign alloc_order_ok = !alloc
      || ((fill_r != ALL_TAGS || free_count_r != '0) && i_ins_rsp_tag == alloc_tag_exp);
  assign alloc_gen_ok = !alloc || i_ins_rsp_gen == alloc_gen_exp;
  assign clear_ok = !i_clear || !(i_ins_rsp_valid && i_ins_rsp_ok);
  assign end_live_ok = !i_end || live_r[i_s2_tag];
  assign end_kind_ok = (i_silent || !i_end) ? !i_end_norm && !i_end_abort
      : i_end_norm != i_end_abort;
  assign end_idle_ok = !i_end || bursts_after[i_s2_tag] == '0;
  assign done_kept_ok = !done_q_r
      || (i_s2_valid && i_s2_done && i_s2_tag == done_q_tag_r && i_s2_live);
  assign end_room_ok = (!i_end_norm || i_norm_room) && (!i_end_abort || i_abort_room);
  assign list_live_ok = i_table_empty == (live_r == '0) && i_q_live == q_live_exp;
  assign links_ok = !i_s2_valid || !i_s2_live || (s2_prev_ok && s2_next_ok);
  assign rec_live_ok = !i_s2_valid || i_s2_live == live_r[i_s2_tag];
  assign rec_ok = !i_s2_valid || !i_s2_live || (s2_fields_ok && s2_phase_ok);
  assign push_room_ok = (i_edesc_push & ~i_edesc_room) == '0
      && (i_done_push & ~i_done_room) == '0 && (i_cancel_push & ~i_cancel_room) == '0;
  assign abort_first_ok = !(i_alive && i_abt_valid && i_abort_ok) || (i_abt_ready
      && i_desc_ready == '0 && i_edone_ready == '0 && !i_cpl_ready && !i_walk_pick);
  assign abort_silent_ok = !(i_alive && i_silent && silent_q_r && i_abt_valid) || i_abt_ready;
  assign walk_turn_ok = !(walk_lost_r && i_walk_wait && !i_abort_pick) || i_walk_pick;
  assign walk_step_ok = !i_s2_valid || !i_s2_walk || (walk_active_r[i_s2_slot]
      && live_r[i_s2_tag] && sqid_r[i_s2_tag] == walk_sqid_r[i_s2_slot]
      && !visited_r[i_s2_slot][i_s2_tag]);
  assign walk_found_ok = (i_walk_found & ~(i_walk_done & walk_find_r)) == '0;

  // allocation
  `SQS_FV_CHECK(1, p_alloc_free, alloc_free_ok)
  `SQS_FV_CHECK(1, p_alloc_order, alloc_order_ok)
  `SQS_FV_CHECK(1, p_alloc_gen, alloc_gen_ok)
  `SQS_FV_CHECK(1, p_clear_no_alloc, clear_ok)

  // exactly one end per command, never with bursts in flight
  `SQS_FV_CHECK(1, p_end_live, end_live_ok)
  `SQS_FV_CHECK(1, p_end_kind, end_kind_ok)
  `SQS_FV_CHECK(1, p_end_idle, end_idle_ok)
  `SQS_FV_CHECK(1, p_done_kept, done_kept_ok)
  `SQS_FV_CHECK(1, p_end_room, end_room_ok)

  // lists
  `SQS_FV_CHECK(1, p_list_count, i_count == count_r)
  `SQS_FV_CHECK(1, p_list_live, list_live_ok)
  `SQS_FV_CHECK(1, p_list_ends, ends_ok == '1)
  `SQS_FV_CHECK(1, p_list_links, links_ok)

  // records
  `SQS_FV_CHECK(1, p_rec_live, rec_live_ok)
  `SQS_FV_CHECK(1, p_rec_fields, rec_ok)

  // descriptors, done reports and cancels
  `SQS_FV_CHECK(1, p_push_room, push_room_ok)
  `SQS_FV_CHECK(1, p_push_live, (i_edesc_push & ~push_ok) == '0)
  `SQS_FV_CHECK(1, p_cancel_live, (i_cancel_push & ~cancel_ok) == '0)

  // lane choice
  `SQS_FV_CHECK(1, p_abort_first, abort_first_ok)
  `SQS_FV_CHECK(1, p_abort_silent, abort_silent_ok)
  `SQS_FV_CHECK(1, p_walk_turn, walk_turn_ok)

  // walks
  `SQS_FV_CHECK(1, p_walk_step, walk_step_ok)
  `SQS_FV_CHECK(1, p_walk_done, (i_walk_done & ~walk_active_r) == '0)
  `SQS_FV_CHECK(1, p_walk_found, walk_found_ok)
  `SQS_FV_CHECK(1, p_walk_complete, (i_walk_done & ~i_walk_found & walk_missed) == '0)

`else

  // allocation
  p_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !live_r[i_ins_rsp_tag]);
  p_alloc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> (fill_r != ALL_TAGS || free_count_r != '0) && i_ins_rsp_tag == alloc_tag_exp);
  p_alloc_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> i_ins_rsp_gen == alloc_gen_exp);
  p_clear_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> !(i_ins_rsp_valid && i_ins_rsp_ok));

  // exactly one end per command, never with bursts in flight
  p_end_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end |-> live_r[i_s2_tag]);
  p_end_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_norm || i_end_abort || (i_end && !i_silent)
      |-> i_end && !i_silent && i_end_norm != i_end_abort);
  p_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end |-> bursts_after[i_s2_tag] == '0);
  p_done_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_q_r |-> i_s2_valid && i_s2_done && i_s2_tag == done_q_tag_r && i_s2_live);
  p_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_norm || i_end_abort |-> (!i_end_norm || i_norm_room) && (!i_end_abort || i_abort_room));

  // lists
  p_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == count_r);
  p_list_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_empty == (live_r == '0) && i_q_live == q_live_exp);
  p_list_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ends_ok == '1);
  p_list_links :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_live |-> s2_prev_ok && s2_next_ok);

  // records
  p_rec_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid |-> i_s2_live == live_r[i_s2_tag]);
  p_rec_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_live |-> s2_fields_ok && s2_phase_ok);

  // descriptors, done reports and cancels
  p_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_edesc_push | i_done_push | i_cancel_push) != '0 |-> (i_edesc_push & ~i_edesc_room) == '0
      && (i_done_push & ~i_done_room) == '0 && (i_cancel_push & ~i_cancel_room) == '0);
  p_push_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_edesc_push != '0 |-> (i_edesc_push & ~push_ok) == '0);
  p_cancel_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cancel_push != '0 |-> (i_cancel_push & ~cancel_ok) == '0);

  // lane choice
  p_abort_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alive && i_abt_valid && i_abort_ok |-> i_abt_ready && i_desc_ready == '0
      && i_edone_ready == '0 && !i_cpl_ready && !i_walk_pick);
  p_abort_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_silent ##1 i_alive && i_silent && i_abt_valid |-> i_abt_ready);
  p_walk_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_wait && i_rest_pick ##1 i_walk_wait && !i_abort_pick |-> i_walk_pick);

  // walks
  p_walk_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_walk |-> walk_active_r[i_s2_slot] && live_r[i_s2_tag]
      && sqid_r[i_s2_tag] == walk_sqid_r[i_s2_slot] && !visited_r[i_s2_slot][i_s2_tag]);
  p_walk_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_done != '0 |-> (i_walk_done & ~walk_active_r) == '0);
  p_walk_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_found != '0 |-> (i_walk_found & ~(i_walk_done & walk_find_r)) == '0);
  p_walk_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_done != '0 |-> (i_walk_done & ~i_walk_found & walk_missed) == '0);

`endif

endmodule
