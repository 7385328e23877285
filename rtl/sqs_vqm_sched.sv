module sqs_vqm_sched
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_q_clear,
    input logic i_gfence,

    // functions
    input logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input logic [NUM_FN-1:0][  SLOT_W-1:0] i_fn_min,
    input logic [NUM_FN-1:0][  SLOT_W-1:0] i_fn_cap,
    input logic [NUM_FN-1:0][WEIGHT_W-1:0] i_fn_weight,
    input logic [NUM_PQ-1:0][    FN_W-1:0] i_pq_owner,
    input logic [NUM_PQ-1:0]               i_pq_owned,
    input logic [NUM_FN-1:0]               i_fn_grant_ok,

    // queues
    input logic [NUM_PQ-1:0][  PTR_W-1:0] i_sq_tail,
    input logic [NUM_PQ-1:0]              i_sq_live,
    input logic [NUM_PQ-1:0]              i_sq_dying,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_sq_size,
    input logic [NUM_PQ-1:0][   PQ_W-1:0] i_sq_cq,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_cq_size,
    input logic                           i_sq_create_valid,
    input logic [  PQ_W-1:0]              i_sq_create_pq,
    input logic                           i_cq_create_valid,
    input logic [  PQ_W-1:0]              i_cq_create_pq,
    input logic                           i_cq_adv_valid,
    input logic [  PQ_W-1:0]              i_cq_adv_pq,
    input logic [ PTR_W-1:0]              i_cq_adv_delta,

    // fetch grants and returns
    output logic              o_fetch_valid,
    input  logic              i_fetch_ready,
    output logic [  FN_W-1:0] o_fetch_fn,
    output logic [  PQ_W-1:0] o_fetch_pq,
    output logic [ PTR_W-1:0] o_fetch_first,
    output logic [GCNT_W-1:0] o_fetch_count,
    input  logic              i_fret_valid,
    output logic              o_fret_ready,
    input  logic [  PQ_W-1:0] i_fret_pq,
    input  logic [GCNT_W-1:0] i_fret_count,
    input  logic [GCNT_W-1:0] i_fret_dropped,

    // slot releases
    input logic            i_ins_rsp_valid,
    input logic            i_ins_rsp_ok,
    input logic [PQ_W-1:0] i_ins_rsp_sqid,
    input logic            i_rel_valid,
    input logic [PQ_W-1:0] i_rel_sq_pq,
    input logic [PQ_W-1:0] i_rel_cq_pq,
    input logic            i_rel_dropped,

    // views
    output logic [NUM_PQ-1:0][ PTR_W-1:0] o_sq_head,
    output logic [NUM_FN-1:0][SLOT_W-1:0] o_fn_inflight,
    output logic                          o_fetch_drop,
    output logic                          o_ins_refuse
);

  // Limits reach the sizing stage two grants late and the pool three grants
  // late, so each is kept saturated high enough that subtracting the grants
  // in between still leaves an exact answer up to GRANT_MAX.
  localparam int LIM_W = 5;
  localparam logic [LIM_W-1:0] LIM_MAX = LIM_W'(3 * GRANT_MAX);
  localparam int POOL_W = 6;
  localparam logic [POOL_W-1:0] POOL_MAX = POOL_W'(4 * GRANT_MAX);
  localparam int SPAN_W = PTR_W + 1;
  localparam int WIDE_W = CREDIT_W + 1;
  localparam int TOTAL_W = SLOT_W + FN_W + 1;
  localparam int GROUP = 8;
  localparam int NUM_GROUP = (NUM_FN + GROUP - 1) / GROUP;
  localparam int NUM_HELD = NUM_GROUP * GROUP;
  localparam int NUM_PART = 2 * NUM_GROUP;
  localparam logic [TOTAL_W-1:0] TAGS = TOTAL_W'(NUM_TAGS);
  localparam logic [GCNT_W-1:0] COUNT_MAX = GCNT_W'(GRANT_MAX);
  localparam int ADD_W = (TOTAL_W > CREDIT_W + 2) ? TOTAL_W + 1 : CREDIT_W + 3;
  localparam logic [ADD_W-1:0] SLOT_ONES = ADD_W'({SLOT_W{1'b1}});
  localparam int CQ_GROUP = 16;
  localparam int CQ_GROUPS = (NUM_PQ + CQ_GROUP - 1) / CQ_GROUP;

  // events from the ports, one cycle late
  logic                               awake_r;
  logic                               fret_ready_r;
  logic [   NUM_PQ-1:0]               ret_sq_hit_r;
  logic [   GCNT_W-1:0]               ret_count_r;
  logic [   NUM_PQ-1:0]               ret_cq_hit_r;
  logic [   NUM_PQ-1:0]               refuse_cq_hit_r;
  logic [   NUM_PQ-1:0]               rel_cq_hit_r;
  logic [   NUM_PQ-1:0]               adv_hit_r;
  logic [CQ_GROUPS-1:0][   PTR_W-1:0] adv_delta_r;
  logic [CQ_GROUPS-1:0][  GCNT_W-1:0] cq_dropped_r;
  logic [NUM_GROUP-1:0][  GCNT_W-1:0] fn_dropped_r;
  logic [   NUM_PQ-1:0]               sq_zero_r;
  logic [   NUM_PQ-1:0]               cq_zero_r;
  logic                               sq_create_r;
  logic [     PQ_W-1:0]               sq_create_pq_r;
  logic                               cq_create_r;
  logic [     PQ_W-1:0]               cq_create_pq_r;
  logic                               clear_r;
  logic                               sq_create_late_r;
  logic [     PQ_W-1:0]               sq_create_late_pq_r;
  logic                               cq_create_late_r;
  logic [     PQ_W-1:0]               cq_create_late_pq_r;
  logic                               clear_late_r;
  logic                               settling;
  logic                               fetch_drop_r;
  logic                               ins_refuse_r;
  logic [   NUM_FN-1:0]               ret_fn_hit_r;
  logic [   NUM_FN-1:0]               refuse_fn_hit_r;
  logic [   NUM_FN-1:0]               rel_fn_hit_r;
  logic [    PTR_W-1:0]               ret_base;
  logic [  QSIZE_W-1:0]               ret_size;
  logic [    PTR_W-1:0]               ret_sum;
  logic [    ADD_W-1:0]               ret_wrap;
  logic [    PTR_W-1:0]               ret_head;

  // counts and pointers
  logic [   NUM_PQ-1:0][   PTR_W-1:0] fetch_head_r;
  logic [   NUM_PQ-1:0][   PTR_W-1:0] fetch_head_nxt;
  logic [   NUM_PQ-1:0][   PTR_W-1:0] sq_head_r;
  logic [   NUM_PQ-1:0][   PTR_W-1:0] sq_head_nxt;
  logic [   NUM_FN-1:0][  SLOT_W-1:0] inflight_r;
  logic [   NUM_FN-1:0][  SLOT_W-1:0] inflight_nxt;
  logic [   NUM_FN-1:0][  GCNT_W-1:0] inflight_add;
  logic [   NUM_FN-1:0][  GCNT_W-1:0] inflight_sub;
  logic [   NUM_FN-1:0][   ADD_W-1:0] inflight_diff;
  logic [   NUM_FN-1:0]               ga_fn_hit_r;
  logic [   NUM_PQ-1:0][CREDIT_W-1:0] cq_used_r;
  logic [   NUM_PQ-1:0][CREDIT_W-1:0] cq_used_nxt;
  logic [   NUM_PQ-1:0][  GCNT_W-1:0] cq_used_add;
  logic [   NUM_PQ-1:0][CREDIT_W-1:0] cq_used_sub;
  logic [   NUM_PQ-1:0][   ADD_W-1:0] cq_used_diff;
  logic [   NUM_PQ-1:0]               ga_cq_hit_r;

  // limits, one cycle behind the counts
  logic [   NUM_PQ-1:0][   LIM_W-1:0] sq_entries_r;
  logic [   NUM_PQ-1:0][   LIM_W-1:0] sq_waiting_r;
  logic [   NUM_PQ-1:0][   LIM_W-1:0] cq_credits_r;
  logic [   NUM_FN-1:0][   LIM_W-1:0] fn_gap_r;
  logic [   NUM_FN-1:0][   LIM_W-1:0] fn_resv_r;
  logic [   NUM_FN-1:0][  SLOT_W-1:0] fn_held;
  logic [   NUM_FN-1:0][   ADD_W-1:0] fn_min_gap;
  logic [   NUM_FN-1:0]               fn_above_min;
  logic [ NUM_HELD-1:0][   ADD_W-1:0] held_terms;
  logic [         15:0][   ADD_W-1:0] total_terms;
  logic [ NUM_PART-1:0][   ADD_W-1:0] held_parts;
  logic [ NUM_PART-1:0][ TOTAL_W-1:0] held_sum;
  logic [ NUM_PART-1:0][ TOTAL_W-1:0] held_sum_r;
  logic [  TOTAL_W-1:0]               held_total;
  logic [   POOL_W-1:0]               pool_r;
  logic [   POOL_W-1:0]               pool_less_r;
  logic [    LIM_W-1:0]               older_take;
  logic [  TOTAL_W-1:0]               held_less;

  // eligibility
  logic [   NUM_PQ-1:0]               cq_has_credit;
  logic [   NUM_FN-1:0][  NUM_PQ-1:0] fn_owns;
  logic [   NUM_PQ-1:0]               pq_elig;
  logic [   NUM_PQ-1:0]               pq_wait;
  logic [   NUM_FN-1:0]               fn_ok;
  logic [   NUM_FN-1:0]               fn_elig;
  logic [   NUM_FN-1:0]               fn_wait;
  logic [   NUM_PQ-1:0]               pq_elig_r;
  logic [   NUM_FN-1:0]               fn_elig_r;
  logic [   NUM_FN-1:0]               fn_wait_r;

  // sizing
  logic                               pick_valid;
  logic [     FN_W-1:0]               pick_fn;
  logic [     PQ_W-1:0]               pick_pq;
  logic [     PQ_W-1:0]               pick_cq;
  logic                               pick_is_admin;
  logic [     PQ_W-1:0]               admin_pq;
  logic [     PQ_W-1:0]               admin_cq;
  logic                               admin_owned;
  logic [   NUM_PQ-1:0]               pick_onehot;
  logic [   NUM_PQ-1:0]               admin_onehot;
  logic [   NUM_PQ-1:0]               admin_select;
  logic [     PQ_W-1:0]               admin_select_pq;
  logic [    LIM_W-1:0]               count_both;
  logic [          1:0]               pq_match;
  logic [          1:0]               cq_match;
  logic [          1:0]               fn_match;
  logic [          1:0]               admin_pq_match;
  logic [          1:0]               admin_cq_match;
  logic [    LIM_W-1:0]               fwd_pq;
  logic [    LIM_W-1:0]               fwd_cq;
  logic [    LIM_W-1:0]               fwd_fn;
  logic [    LIM_W-1:0]               fwd_admin_pq;
  logic [    LIM_W-1:0]               fwd_admin_cq;
  logic [    LIM_W-1:0]               pick_entries_lim;
  logic [    LIM_W-1:0]               pick_waiting_lim;
  logic                               pick_live;
  logic [  QSIZE_W-1:0]               pick_size;
  logic [    LIM_W-1:0]               admin_entries_lim;
  logic [    LIM_W-1:0]               admin_waiting_lim;
  logic                               admin_live;
  logic [    PTR_W-1:0]               admin_head;
  logic [  QSIZE_W-1:0]               admin_size;
  logic [      LIM_W:0]               entries_diff;
  logic [      LIM_W:0]               waiting_diff;
  logic [      LIM_W:0]               credits_diff;
  logic [      LIM_W:0]               admin_entries_diff;
  logic [      LIM_W:0]               admin_waiting_diff;
  logic [      LIM_W:0]               admin_credits_diff;
  logic [      LIM_W:0]               gap_diff;
  logic [      LIM_W:0]               resv_diff;
  logic [    LIM_W-1:0]               size_resv;
  logic [     POOL_W:0]               pool_after;
  logic [   GCNT_W-1:0]               resv_cap;
  logic [   GCNT_W-1:0]               pool_cap;
  logic [GRANT_MAX-1:0]               share_steps;
  logic [GRANT_MAX-1:0]               room_steps;
  logic [GRANT_MAX-1:0]               pick_steps;
  logic [GRANT_MAX-1:0]               admin_steps;
  logic [    PTR_W-1:0]               grant_first;
  logic [    PTR_W-1:0]               admin_first;
  logic                               grant_legal;
  logic                               admin_legal;
  logic                               admin_first_up;
  logic                               admin_open;
  logic                               pick_open;
  logic                               room_open;
  logic                               grant_fire;
  logic [     PQ_W-1:0]               offer_pq;
  logic [     PQ_W-1:0]               offer_cq;
  logic [   GCNT_W-1:0]               offer_count;
  logic [    PTR_W-1:0]               offer_first;
  logic                               fetch_free;
  logic                               pick_hold;
  logic                               fetch_valid_r;
  logic [     FN_W-1:0]               fetch_fn_r;
  logic [     PQ_W-1:0]               fetch_pq_r;
  logic [    PTR_W-1:0]               fetch_first_r;
  logic [   GCNT_W-1:0]               fetch_count_r;

  // grants of the last three cycles, newest first
  logic                               ga_valid_r;
  logic [     FN_W-1:0]               ga_fn_r;
  logic [     PQ_W-1:0]               ga_pq_r;
  logic [     PQ_W-1:0]               ga_cq_r;
  logic [   GCNT_W-1:0]               ga_count_r;
  logic [    PTR_W-1:0]               ga_first_r;
  logic                               ga_admin_r;
  logic [  QSIZE_W-1:0]               ga_pick_size_r;
  logic [  QSIZE_W-1:0]               ga_admin_size_r;
  logic [  QSIZE_W-1:0]               ga_size;
  logic [   GCNT_W-1:0]               ga_resv_r;
  logic [   GCNT_W-1:0]               ga_take;
  logic [   SPAN_W-1:0]               ga_end;
  logic [    PTR_W-1:0]               ga_next;
  logic                               gb_valid_r;
  logic [     FN_W-1:0]               gb_fn_r;
  logic [     PQ_W-1:0]               gb_pq_r;
  logic [     PQ_W-1:0]               gb_cq_r;
  logic [   GCNT_W-1:0]               gb_count_r;
  logic [   GCNT_W-1:0]               gb_take_r;

  // value less amount, with the borrow as the top bit
  function automatic logic [LIM_W:0] less(input logic [LIM_W-1:0] value,
                                          input logic [LIM_W-1:0] amount);
    return {1'b0, value} - {1'b0, amount};
  endfunction

  function automatic logic ahead(input logic [LIM_W:0] diff);
    return !diff[LIM_W] && diff[LIM_W-1:0] != '0;
  endfunction

  function automatic logic [GCNT_W-1:0] cap(input logic [LIM_W-1:0] value);
    return (value > LIM_W'(COUNT_MAX)) ? COUNT_MAX : GCNT_W'(value);
  endfunction

  // A count up to GRANT_MAX is kept as steps, bit k-1 set when it is k or
  // more, so the smallest of several counts is the AND of their steps.
  function automatic logic [GRANT_MAX-1:0] at_least(input logic [LIM_W-1:0] value);
    logic [GRANT_MAX-1:0] result;
    for (int k = 1; k <= GRANT_MAX; k++) begin
      result[k-1] = value >= LIM_W'(k);
    end
    return result;
  endfunction

  function automatic logic [GRANT_MAX-1:0] steps(input logic [LIM_W:0] diff);
    return diff[LIM_W] ? '0 : at_least(diff[LIM_W-1:0]);
  endfunction

  function automatic logic [GCNT_W-1:0] count_of(input logic [GRANT_MAX-1:0] value);
    logic [GRANT_MAX-1:0] last;
    logic [   GCNT_W-1:0] result;
    last   = value & ~(value >> 1);
    result = '0;
    for (int k = 1; k <= GRANT_MAX; k++) begin
      result |= last[k-1] ? GCNT_W'(k) : '0;
    end
    return result;
  endfunction

  function automatic logic [LIM_W-1:0] limit(input logic [SPAN_W-1:0] value);
    return (value > SPAN_W'(LIM_MAX)) ? LIM_MAX : LIM_W'(value);
  endfunction

  // port events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r          <= 1'b0;
      fret_ready_r     <= 1'b0;
      sq_create_r      <= 1'b0;
      cq_create_r      <= 1'b0;
      clear_r          <= 1'b0;
      sq_create_late_r <= 1'b0;
      cq_create_late_r <= 1'b0;
      clear_late_r     <= 1'b0;
      fetch_drop_r     <= 1'b0;
      ins_refuse_r     <= 1'b0;
    end else begin
      awake_r          <= 1'b1;
      fret_ready_r     <= awake_r;
      sq_create_r      <= i_sq_create_valid;
      cq_create_r      <= i_cq_create_valid;
      clear_r          <= i_q_clear;
      sq_create_late_r <= sq_create_r;
      cq_create_late_r <= cq_create_r;
      clear_late_r     <= clear_r;
      fetch_drop_r     <= i_fret_valid && fret_ready_r && i_fret_dropped != '0;
      ins_refuse_r     <= i_ins_rsp_valid && !i_ins_rsp_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    ret_count_r         <= i_fret_count;
    sq_create_pq_r      <= i_sq_create_pq;
    cq_create_pq_r      <= i_cq_create_pq;
    sq_create_late_pq_r <= sq_create_pq_r;
    cq_create_late_pq_r <= cq_create_pq_r;
  end

  // Each event also loads one bit per queue, with its valid folded in, so
  // that the counts and heads see no compare. Return drops and doorbell
  // deltas are kept once per group of functions or CQs, each copy zero
  // outside its group, to keep their fan-out short.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_sq_hit_r    <= '0;
      ret_fn_hit_r    <= '0;
      refuse_fn_hit_r <= '0;
      rel_fn_hit_r    <= '0;
      ret_cq_hit_r    <= '0;
      refuse_cq_hit_r <= '0;
      rel_cq_hit_r    <= '0;
      adv_hit_r       <= '0;
      sq_zero_r       <= '0;
      cq_zero_r       <= '0;
      adv_delta_r     <= '0;
      cq_dropped_r    <= '0;
      fn_dropped_r    <= '0;
    end else begin
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        ret_sq_hit_r[pq] <= i_fret_valid && fret_ready_r && i_fret_pq == PQ_W'(pq);
        ret_cq_hit_r[pq] <= i_fret_valid && fret_ready_r && i_sq_cq[i_fret_pq] == PQ_W'(pq);
        refuse_cq_hit_r[pq] <= i_ins_rsp_valid && !i_ins_rsp_ok
            && i_sq_cq[i_ins_rsp_sqid] == PQ_W'(pq);
        rel_cq_hit_r[pq] <= i_rel_valid && i_rel_dropped && i_rel_cq_pq == PQ_W'(pq);
        adv_hit_r[pq] <= i_cq_adv_valid && i_cq_adv_pq == PQ_W'(pq);
        sq_zero_r[pq] <= i_q_clear || (i_sq_create_valid && i_sq_create_pq == PQ_W'(pq));
        cq_zero_r[pq] <= i_q_clear || (i_cq_create_valid && i_cq_create_pq == PQ_W'(pq));
      end
      for (int f = 0; f < NUM_FN; f++) begin
        ret_fn_hit_r[f] <= i_fret_valid && fret_ready_r && i_pq_owner[i_fret_pq] == FN_W'(f);
        refuse_fn_hit_r[f] <= i_ins_rsp_valid && !i_ins_rsp_ok
            && i_pq_owner[i_ins_rsp_sqid] == FN_W'(f);
        rel_fn_hit_r[f] <= i_rel_valid && i_pq_owner[i_rel_sq_pq] == FN_W'(f);
      end
      for (int group = 0; group < NUM_GROUP; group++) begin
        fn_dropped_r[group] <= (i_fret_valid && fret_ready_r
            && int'(i_pq_owner[i_fret_pq]) / GROUP == group) ? i_fret_dropped : '0;
      end
      for (int group = 0; group < CQ_GROUPS; group++) begin
        adv_delta_r[group] <= (i_cq_adv_valid && int'(i_cq_adv_pq) / CQ_GROUP == group)
            ? i_cq_adv_delta : '0;
        cq_dropped_r[group] <= (i_fret_valid && fret_ready_r
            && int'(i_sq_cq[i_fret_pq]) / CQ_GROUP == group) ? i_fret_dropped : '0;
      end
    end
  end

  // carry-save sums with one prefix adder at the end
  function automatic logic [1:0][ADD_W-1:0] csa(
      input logic [ADD_W-1:0] a, input logic [ADD_W-1:0] b, input logic [ADD_W-1:0] c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  function automatic logic [ADD_W-1:0] fast_add(input logic [ADD_W-1:0] a,
                                                input logic [ADD_W-1:0] b);
    logic [ADD_W-1:0] gen, prop, gen_next, prop_next;
    gen  = a & b;
    prop = a ^ b;
    for (int span = 1; span < ADD_W; span = span * 2) begin
      gen_next  = gen;
      prop_next = prop;
      for (int bit_index = span; bit_index < ADD_W; bit_index++) begin
        gen_next[bit_index]  = gen[bit_index] | prop[bit_index] & gen[bit_index-span];
        prop_next[bit_index] = prop[bit_index] & prop[bit_index-span];
      end
      gen  = gen_next;
      prop = prop_next;
    end
    return (a ^ b) ^ (gen << 1);
  endfunction

  function automatic logic [ADD_W-1:0] add3(input logic [ADD_W-1:0] a, input logic [ADD_W-1:0] b,
                                            input logic [ADD_W-1:0] c);
    logic [1:0][ADD_W-1:0] level;
    level = csa(a, b, c);
    return fast_add(level[0], level[1]);
  endfunction

  function automatic logic [ADD_W-1:0] add3_inc(
      input logic [ADD_W-1:0] a, input logic [ADD_W-1:0] b, input logic [ADD_W-1:0] c);
    logic [1:0][ADD_W-1:0] level;
    level = csa(a, b, c);
    level[1][0] = 1'b1;
    return fast_add(level[0], level[1]);
  endfunction

  function automatic logic [ADD_W-1:0] add5(input logic [ADD_W-1:0] a, input logic [ADD_W-1:0] b,
                                            input logic [ADD_W-1:0] c, input logic [ADD_W-1:0] d,
                                            input logic [ADD_W-1:0] e);
    logic [1:0][ADD_W-1:0] level;
    level = csa(a, b, c);
    level = csa(level[0], level[1], d);
    level = csa(level[0], level[1], e);
    return fast_add(level[0], level[1]);
  endfunction

  function automatic logic [1:0][ADD_W-1:0] compress8(input logic [7:0][ADD_W-1:0] term);
    logic [1:0][ADD_W-1:0] first, second, third, fourth, fifth;
    first  = csa(term[0], term[1], term[2]);
    second = csa(term[3], term[4], term[5]);
    third  = csa(first[0], first[1], second[0]);
    fourth = csa(second[1], term[6], term[7]);
    fifth  = csa(third[0], third[1], fourth[0]);
    return csa(fifth[0], fifth[1], fourth[1]);
  endfunction

  function automatic logic [1:0][ADD_W-1:0] compress16(input logic [15:0][ADD_W-1:0] term);
    logic [1:0][ADD_W-1:0] low, high, mixed;
    low   = compress8(term[7:0]);
    high  = compress8(term[15:8]);
    mixed = csa(low[0], low[1], high[0]);
    return csa(mixed[0], mixed[1], high[1]);
  endfunction

  function automatic logic [ADD_W-1:0] add16(input logic [15:0][ADD_W-1:0] term);
    logic [1:0][ADD_W-1:0] level;
    level = compress16(term);
    return fast_add(level[0], level[1]);
  endfunction

  // The sum and the sum less size + 1 are formed side by side, and the sign
  // of the second picks one. A return never wraps inside a grant.
  always_comb begin
    ret_base = '0;
    ret_size = '0;
    for (int sq = 0; sq < NUM_PQ; sq++) begin
      ret_base |= {PTR_W{ret_sq_hit_r[sq]}} & sq_head_r[sq];
      ret_size |= {QSIZE_W{ret_sq_hit_r[sq]}} & i_sq_size[sq];
    end
    ret_sum  = PTR_W'(fast_add(ADD_W'(ret_base), ADD_W'(ret_count_r)));
    ret_wrap = add3(ADD_W'(ret_base), ADD_W'(ret_count_r), ~ADD_W'(ret_size));
    ret_head = ret_wrap[ADD_W-1] ? ret_sum : PTR_W'(ret_wrap);
  end

  // fetch head after the newest grant
  assign ga_end  = SPAN_W'(ga_first_r) + SPAN_W'(ga_count_r);
  // both sizes are kept, to take the admin choice off the size select
  assign ga_size = ga_admin_r ? ga_admin_size_r : ga_pick_size_r;
  assign ga_next = (ga_end > SPAN_W'(ga_size)) ? '0 : PTR_W'(ga_end);
  assign ga_take = ga_count_r - ((ga_count_r > ga_resv_r) ? ga_resv_r : ga_count_r);

  // in-flight counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ga_fn_hit_r <= '0;
    end else begin
      for (int f = 0; f < NUM_FN; f++) begin
        ga_fn_hit_r[f] <= pick_fn == FN_W'(f);
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      inflight_add[f] = {GCNT_W{ga_fn_hit_r[f]}} & ga_count_r;
      inflight_sub[f] = ({GCNT_W{ret_fn_hit_r[f]}} & fn_dropped_r[f/GROUP])
          + GCNT_W'(refuse_fn_hit_r[f]) + GCNT_W'(rel_fn_hit_r[f]);
      inflight_diff[f] =
          add3_inc(ADD_W'(inflight_r[f]), ADD_W'(inflight_add[f]), ~ADD_W'(inflight_sub[f]));
      inflight_nxt[f] = inflight_diff[f][ADD_W-1] ? '0 : SLOT_W'(inflight_diff[f]);
      if (clear_r) begin
        inflight_nxt[f] = '0;
      end
    end
  end

  // cq entries reserved or posted and not yet freed by the host
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ga_cq_hit_r <= '0;
    end else begin
      for (int cq = 0; cq < NUM_PQ; cq++) begin
        ga_cq_hit_r[cq] <= offer_cq == PQ_W'(cq);
      end
    end
  end

  // The grant's count is zero in a cycle without a grant, so its bit needs no
  // valid. Each term taken off enters inverted, which takes off one more,
  // and the refusal and release bits give the two back as 2 - refusal -
  // release.
  always_comb begin
    for (int cq = 0; cq < NUM_PQ; cq++) begin
      cq_used_add[cq] = {GCNT_W{ga_cq_hit_r[cq]}} & ga_count_r;
      cq_used_sub[cq] = CREDIT_W'({GCNT_W{ret_cq_hit_r[cq]}} & cq_dropped_r[cq/CQ_GROUP])
          + CREDIT_W'(refuse_cq_hit_r[cq]) + CREDIT_W'(rel_cq_hit_r[cq])
          + CREDIT_W'({PTR_W{adv_hit_r[cq]}} & adv_delta_r[cq/CQ_GROUP]);
      cq_used_diff[cq] = add5(
        ADD_W'(cq_used_r[cq]),
        ~ADD_W'({PTR_W{adv_hit_r[cq]}} & adv_delta_r[cq/CQ_GROUP]),
        ~ADD_W'({GCNT_W{ret_cq_hit_r[cq]}} & cq_dropped_r[cq/CQ_GROUP]),
        ADD_W'(cq_used_add[cq]),
        ADD_W'({
          !refuse_cq_hit_r[cq] && !rel_cq_hit_r[cq], refuse_cq_hit_r[cq] != rel_cq_hit_r[cq]
        })
      );
      cq_used_nxt[cq] = cq_used_diff[cq][ADD_W-1] ? '0 : CREDIT_W'(cq_used_diff[cq]);
      if (cq_zero_r[cq]) begin
        cq_used_nxt[cq] = '0;
      end
    end
  end

  // fetch and consumed heads
  always_comb begin
    for (int sq = 0; sq < NUM_PQ; sq++) begin
      fetch_head_nxt[sq] = fetch_head_r[sq];
      sq_head_nxt[sq] = sq_head_r[sq];
      if (ga_valid_r && ga_pq_r == PQ_W'(sq)) begin
        fetch_head_nxt[sq] = ga_next;
      end
      if (ret_sq_hit_r[sq]) begin
        sq_head_nxt[sq] = ret_head;
      end
      if (sq_zero_r[sq]) begin
        fetch_head_nxt[sq] = '0;
        sq_head_nxt[sq] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_head_r <= '0;
      sq_head_r    <= '0;
      inflight_r   <= '0;
      cq_used_r    <= '0;
    end else begin
      fetch_head_r <= fetch_head_nxt;
      sq_head_r    <= sq_head_nxt;
      inflight_r   <= inflight_nxt;
      cq_used_r    <= cq_used_nxt;
    end
  end

  // The pool for sizing already takes off the two grants that will be the
  // older ones then, so only the newest is taken off when sizing.
  assign older_take = LIM_W'(ga_take) + LIM_W'(gb_take_r);
  assign held_less  = held_total + TOTAL_W'(older_take);

  // limits from the counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_entries_r <= '0;
      sq_waiting_r <= '0;
      cq_credits_r <= '0;
      fn_gap_r     <= '0;
      fn_resv_r    <= '0;
      held_sum_r   <= '0;
      pool_r       <= '0;
      pool_less_r  <= '0;
    end else begin
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        if (i_sq_tail[pq] >= fetch_head_r[pq]) begin
          sq_entries_r[pq] <= limit(SPAN_W'(i_sq_tail[pq] - fetch_head_r[pq]));
          sq_waiting_r[pq] <= limit(SPAN_W'(i_sq_tail[pq] - fetch_head_r[pq]));
        end else begin
          sq_entries_r[pq] <= limit(SPAN_W'(i_sq_size[pq]) + 1'b1 - SPAN_W'(fetch_head_r[pq]));
          sq_waiting_r[pq] <= limit(
              SPAN_W'(i_sq_size[pq]) + 1'b1 - SPAN_W'(fetch_head_r[pq]) + SPAN_W'(i_sq_tail[pq])
          );
        end
        if (CREDIT_W'(i_cq_size[pq]) > cq_used_r[pq]) begin
          cq_credits_r[pq] <= limit(CREDIT_W'(i_cq_size[pq]) - cq_used_r[pq]);
        end else begin
          cq_credits_r[pq] <= '0;
        end
      end
      for (int f = 0; f < NUM_FN; f++) begin
        if (i_fn_cap[f] > inflight_r[f]) begin
          fn_gap_r[f] <= limit(SPAN_W'(i_fn_cap[f] - inflight_r[f]));
        end else begin
          fn_gap_r[f] <= '0;
        end
        if (i_fn_min[f] > inflight_r[f]) begin
          fn_resv_r[f] <= limit(SPAN_W'(i_fn_min[f] - inflight_r[f]));
        end else begin
          fn_resv_r[f] <= '0;
        end
      end
      held_sum_r <= held_sum;
      if (held_total >= TAGS) begin
        pool_r <= '0;
      end else if (TAGS - held_total > TOTAL_W'(POOL_MAX)) begin
        pool_r <= POOL_MAX;
      end else begin
        pool_r <= POOL_W'(TAGS - held_total);
      end
      if (held_less >= TAGS) begin
        pool_less_r <= '0;
      end else if (TAGS - held_less > TOTAL_W'(POOL_MAX)) begin
        pool_less_r <= POOL_MAX;
      end else begin
        pool_less_r <= POOL_W'(TAGS - held_less);
      end
    end
  end

  // Pool use is the part of each count above its minimum, so the free pool is
  // NUM_TAGS less the larger of count and minimum summed over the functions.
  // Each group of 8 functions is kept as a carry-save pair, and the pairs
  // are added up with the total in the next cycle. The compare is the carry
  // out of count less minimum less one.
  always_comb begin
    held_terms = '0;
    for (int f = 0; f < NUM_FN; f++) begin
      fn_min_gap[f] = fast_add(ADD_W'(inflight_r[f]), ADD_W'(i_fn_min[f]) ^ SLOT_ONES);
      fn_above_min[f] = fn_min_gap[f][SLOT_W];
      fn_held[f] = fn_above_min[f] ? inflight_r[f] : i_fn_min[f];
      held_terms[f] = ADD_W'(fn_held[f]);
    end
    for (int group = 0; group < NUM_GROUP; group++) begin
      held_parts[2*group+:2] = compress8(held_terms[group*GROUP+:GROUP]);
    end
    for (int part = 0; part < NUM_PART; part++) begin
      held_sum[part] = TOTAL_W'(held_parts[part]);
    end
    held_total = '0;
    for (int first = 0; first < NUM_PART; first += 16) begin
      total_terms = '0;
      for (int part = first; part < first + 16 && part < NUM_PART; part++) begin
        total_terms[part-first] = ADD_W'(held_sum_r[part]);
      end
      held_total += TOTAL_W'(add16(total_terms));
    end
  end

  // eligibility
  always_comb begin
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      pq_wait[pq] = i_sq_live[pq] && !i_sq_dying[pq] && i_pq_owned[pq] && sq_entries_r[pq] != '0;
      cq_has_credit[pq] = cq_credits_r[pq] != '0;
    end
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      pq_elig[pq] = pq_wait[pq] && cq_has_credit[i_sq_cq[pq]];
    end
    for (int f = 0; f < NUM_FN; f++) begin
      fn_ok[f] = i_fn_grant_ok[f] && !i_gfence && fn_gap_r[f] != '0
          && (fn_resv_r[f] != '0 || pool_r != '0);
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        fn_owns[f][pq] = i_pq_owned[pq] && i_pq_owner[pq] == FN_W'(f);
      end
      fn_elig[f] = fn_ok[f] && |(pq_elig & fn_owns[f]);
      fn_wait[f] = |(pq_wait & fn_owns[f]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pq_elig_r <= '0;
      fn_elig_r <= '0;
      fn_wait_r <= '0;
    end else begin
      pq_elig_r <= pq_elig;
      fn_elig_r <= fn_elig;
      fn_wait_r <= fn_wait;
    end
  end

  sqs_vqm_sched_pick u_pick (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fn_elig         (fn_elig_r),
      .i_fn_wait         (fn_wait_r),
      .i_pq_elig         (pq_elig_r),
      .i_fn_weight       (i_fn_weight),
      .i_fn_base         (i_fn_base),
      .i_pq_owner        (i_pq_owner),
      .i_pq_owned        (i_pq_owned),
      .i_sq_cq           (i_sq_cq),
      .i_charge_valid    (ga_valid_r),
      .i_charge_fn       (ga_fn_r),
      .i_charge_count    (ga_count_r),
      .i_pick_hold       (pick_hold),
      .i_pick_taken      (grant_fire && !admin_first_up),
      .i_grant_fire      (grant_fire),
      .i_grant_count     (offer_count),
      .o_pick_valid      (pick_valid),
      .o_pick_fn         (pick_fn),
      .o_pick_pq         (pick_pq),
      .o_pick_cq         (pick_cq),
      .o_pick_is_admin   (pick_is_admin),
      .o_pick_admin_pq   (admin_pq),
      .o_pick_admin_cq   (admin_cq),
      .o_pick_admin_owned(admin_owned),
      .o_pick_onehot     (pick_onehot),
      .o_admin_onehot    (admin_onehot),
      .o_admin_select    (admin_select),
      .o_admin_select_pq (admin_select_pq)
  );

  // The admin one-hot is empty after reset and for a base beyond the last
  // queue, and the select copies are cleared while the admin SQ is not owned.
  // The admin pick is not used then. The select copies serve the sizing alone,
  // to keep their load small.
  always_comb begin
    pick_entries_lim = '0;
    pick_waiting_lim = '0;
    pick_live = 1'b0;
    pick_size = '0;
    admin_entries_lim = '0;
    admin_waiting_lim = '0;
    admin_live = 1'b0;
    admin_head = '0;
    admin_size = '0;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      if (pick_onehot[pq]) begin
        pick_entries_lim |= sq_entries_r[pq];
        pick_waiting_lim |= sq_waiting_r[pq];
        pick_live |= i_sq_live[pq] && !i_sq_dying[pq];
        pick_size |= i_sq_size[pq];
      end
      if (admin_select[pq]) begin
        admin_entries_lim |= sq_entries_r[pq];
        admin_waiting_lim |= sq_waiting_r[pq];
        admin_live |= i_sq_live[pq] && !i_sq_dying[pq];
      end
      if (admin_onehot[pq]) begin
        admin_head |= fetch_head_r[pq];
        admin_size |= i_sq_size[pq];
      end
    end
  end

  // Size on the limits less the grants that they do not show yet. A match
  // holds the newer grant's bit over the older one's. The count to forward is
  // chosen among the two grants and their sum, so no add follows the compare
  // with the pick, and a test for room is made on each choice in parallel.
  function automatic logic [LIM_W-1:0] forward(input logic [1:0] match);
    case (match)
      2'b11:   return count_both;
      2'b10:   return LIM_W'(ga_count_r);
      2'b01:   return LIM_W'(gb_count_r);
      default: return '0;
    endcase
  endfunction

  function automatic logic exceeds(input logic [LIM_W-1:0] value, input logic [1:0] match);
    return (match == 2'b11 && value > count_both) || (match == 2'b10 && value > LIM_W'(ga_count_r))
        || (match == 2'b01 && value > LIM_W'(gb_count_r)) || (match == 2'b00 && value != '0);
  endfunction

  assign count_both = LIM_W'(ga_count_r) + LIM_W'(gb_count_r);

  always_comb begin
    pq_match = {ga_valid_r && ga_pq_r == pick_pq, gb_valid_r && gb_pq_r == pick_pq};
    cq_match = {ga_valid_r && ga_cq_r == pick_cq, gb_valid_r && gb_cq_r == pick_cq};
    fn_match = {ga_valid_r && ga_fn_r == pick_fn, gb_valid_r && gb_fn_r == pick_fn};
    admin_pq_match = {
      ga_valid_r && ga_pq_r == admin_select_pq, gb_valid_r && gb_pq_r == admin_select_pq
    };
    admin_cq_match = {ga_valid_r && ga_cq_r == admin_cq, gb_valid_r && gb_cq_r == admin_cq};
    fwd_pq = forward(pq_match);
    fwd_cq = forward(cq_match);
    fwd_fn = forward(fn_match);
    fwd_admin_pq = forward(admin_pq_match);
    fwd_admin_cq = forward(admin_cq_match);
  end

  // Grants in between that reach the end of the SQ leave the head at 0, and
  // the entries from there to the tail are counted on.
  always_comb begin
    entries_diff = less(pick_entries_lim, fwd_pq);
    waiting_diff = less(pick_waiting_lim, fwd_pq);
    credits_diff = less(cq_credits_r[pick_cq], fwd_cq);
    admin_entries_diff = less(admin_entries_lim, fwd_admin_pq);
    admin_waiting_diff = less(admin_waiting_lim, fwd_admin_pq);
    admin_credits_diff = less(cq_credits_r[admin_cq], fwd_admin_cq);
    gap_diff = less(fn_gap_r[pick_fn], fwd_fn);
    resv_diff = less(fn_resv_r[pick_fn], fwd_fn);

    size_resv = ahead(resv_diff) ? resv_diff[LIM_W-1:0] : '0;
    pool_after = (POOL_W + 1)'(pool_less_r) + (POOL_W + 1)'(ga_resv_r) - (POOL_W + 1)'(ga_count_r);
  end

  // the admin choice comes last, as it is the latest term
  always_comb begin
    resv_cap = cap(size_resv);
    if (ga_count_r <= ga_resv_r) begin
      pool_cap = (pool_less_r > POOL_W'(COUNT_MAX)) ? COUNT_MAX : GCNT_W'(pool_less_r);
    end else if (pool_after[POOL_W]) begin
      pool_cap = '0;
    end else begin
      pool_cap = (pool_after > (POOL_W + 1)'(COUNT_MAX)) ? COUNT_MAX : GCNT_W'(pool_after);
    end
    // the pool's steps shift the reserve's steps up by the pool's count
    share_steps = at_least(LIM_W'(pool_cap)) | (steps(resv_diff) << pool_cap);
    room_steps  = share_steps & steps(gap_diff);
    // The selects are written as gates, so synthesis does not share one
    // subtract between the choices and put the select in front of it. The
    // entries to the end are never more than the waiting ones.
    pick_steps  = steps(entries_diff) | ({GRANT_MAX{!ahead(entries_diff)}} & steps(waiting_diff));
    pick_steps &= steps(credits_diff) & room_steps;
    admin_steps = steps(admin_entries_diff) |
        ({GRANT_MAX{!ahead(admin_entries_diff)}} & steps(admin_waiting_diff));
    admin_steps &= steps(admin_credits_diff) & room_steps;
    offer_count = count_of(({GRANT_MAX{admin_first_up}} & admin_steps) |
                           ({GRANT_MAX{!admin_first_up}} & pick_steps));
  end

  assign grant_first = (ga_valid_r && ga_pq_r == pick_pq) ? ga_next : fetch_head_r[pick_pq];
  assign admin_first = (ga_valid_r && ga_pq_r == admin_pq) ? ga_next : admin_head;

  // The limits of a queue just created or cleared still show its old pointers
  // and counts for three cycles, so it is not granted in that time.
  function automatic logic queue_settling(input logic [PQ_W-1:0] sq, input logic [PQ_W-1:0] cq);
    return (i_sq_create_valid && i_sq_create_pq == sq)
        || (sq_create_r && sq_create_pq_r == sq)
        || (sq_create_late_r && sq_create_late_pq_r == sq)
        || (i_cq_create_valid && i_cq_create_pq == cq)
        || (cq_create_r && cq_create_pq_r == cq)
        || (cq_create_late_r && cq_create_late_pq_r == cq);
  endfunction

  assign settling = i_q_clear || clear_r || clear_late_r
      || (i_sq_create_valid && i_sq_create_pq == pick_pq)
      || (sq_create_r && sq_create_pq_r == pick_pq)
      || (sq_create_late_r && sq_create_late_pq_r == pick_pq)
      || (i_cq_create_valid && i_cq_create_pq == pick_cq)
      || (cq_create_r && cq_create_pq_r == pick_cq)
      || (cq_create_late_r && cq_create_late_pq_r == pick_cq);
  assign grant_legal = pick_live && i_fn_grant_ok[pick_fn] && !i_gfence && !settling;

  // A pick is sized again in every cycle that it waits, and the admin SQ of
  // its function goes in its place whenever it can take a grant then. The
  // pick is then dropped, so its I/O SQ keeps its turn.
  assign admin_legal = i_fn_grant_ok[pick_fn] && !i_gfence && !i_q_clear && !clear_r
      && !clear_late_r && admin_owned && !pick_is_admin && admin_live && !queue_settling(
      admin_pq, admin_cq
  );
  // a grant has entries when the waiting entries exceed the grants in between
  assign admin_open = exceeds(
      admin_waiting_lim, admin_pq_match
  ) && exceeds(
      cq_credits_r[admin_cq], admin_cq_match
  );
  assign pick_open = exceeds(
      pick_waiting_lim, pq_match
  ) && exceeds(
      cq_credits_r[pick_cq], cq_match
  );
  assign room_open = room_steps[0];
  assign admin_first_up = admin_legal && admin_open;
  assign fetch_free = !fetch_valid_r || i_fetch_ready;
  assign grant_fire = pick_valid && fetch_free && room_open
      && (admin_first_up || (grant_legal && pick_open));
  // the hold takes the ready on its own gate, apart from the payload enables
  assign pick_hold = grant_legal && fetch_valid_r && !i_fetch_ready;

  assign offer_pq = admin_first_up ? admin_pq : pick_pq;
  assign offer_cq = admin_first_up ? admin_cq : pick_cq;
  assign offer_first = admin_first_up ? admin_first : grant_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ga_valid_r <= 1'b0;
      gb_valid_r <= 1'b0;
      ga_count_r <= '0;
      gb_count_r <= '0;
      gb_take_r  <= '0;
    end else begin
      ga_valid_r <= grant_fire;
      gb_valid_r <= ga_valid_r;
      ga_count_r <= grant_fire ? offer_count : '0;
      gb_count_r <= ga_count_r;
      gb_take_r  <= ga_take;
    end
  end

  always_ff @(posedge i_clk) begin
    ga_fn_r         <= pick_fn;
    ga_pq_r         <= offer_pq;
    ga_cq_r         <= offer_cq;
    ga_first_r      <= offer_first;
    ga_admin_r      <= admin_first_up;
    ga_pick_size_r  <= pick_size;
    ga_admin_size_r <= admin_size;
    ga_resv_r       <= resv_cap;
    gb_fn_r         <= ga_fn_r;
    gb_pq_r         <= ga_pq_r;
    gb_cq_r         <= ga_cq_r;
  end

  // grant offered until taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else if (fetch_free) begin
      fetch_valid_r <= grant_fire;
    end
  end

  // the payload loads whenever the output is free, as the valid qualifies it
  always_ff @(posedge i_clk) begin
    if (fetch_free) begin
      fetch_fn_r    <= pick_fn;
      fetch_pq_r    <= offer_pq;
      fetch_first_r <= offer_first;
      fetch_count_r <= offer_count;
    end
  end

  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch_fn = fetch_fn_r;
  assign o_fetch_pq = fetch_pq_r;
  assign o_fetch_first = fetch_first_r;
  assign o_fetch_count = fetch_count_r;
  assign o_fret_ready = fret_ready_r;
  assign o_sq_head = sq_head_r;
  assign o_fn_inflight = inflight_r;
  assign o_fetch_drop = fetch_drop_r;
  assign o_ins_refuse = ins_refuse_r;

`ifndef SYNTHESIS

  logic               fetch_stall;
  logic [ SPAN_W-1:0] tail_entries;
  logic               inflight_wrap;
  logic               inflight_over_cap;
  logic               cq_used_wrap;
  logic [TOTAL_W-1:0] held_now;

  assign fetch_stall = o_fetch_valid && !i_fetch_ready;

  always_comb begin
    if (i_sq_tail[offer_pq] >= offer_first) begin
      tail_entries = SPAN_W'(i_sq_tail[offer_pq]) - SPAN_W'(offer_first);
    end else begin
      tail_entries = SPAN_W'(i_sq_size[offer_pq]) + 1'b1 - SPAN_W'(offer_first);
    end
    inflight_wrap = 1'b0;
    inflight_over_cap = 1'b0;
    held_now = '0;
    for (int f = 0; f < NUM_FN; f++) begin
      inflight_wrap |= !clear_r
          && SPAN_W'(inflight_r[f]) + SPAN_W'(inflight_add[f]) < SPAN_W'(inflight_sub[f]);
      inflight_over_cap |= inflight_r[f] > i_fn_cap[f];
      held_now += TOTAL_W'(fn_held[f]);
    end
    cq_used_wrap = 1'b0;
    for (int cq = 0; cq < NUM_PQ; cq++) begin
      cq_used_wrap |= !clear_r && !(cq_create_r && cq_create_pq_r == PQ_W'(cq))
          && WIDE_W'(cq_used_r[cq]) + WIDE_W'(cq_used_add[cq]) < WIDE_W'(cq_used_sub[cq]);
    end
  end

  // fetch stream
  a_fetch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_stall |=> o_fetch_valid);
  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_stall |=> $stable(
      {o_fetch_fn, o_fetch_pq, o_fetch_first, o_fetch_count}
  ));
  a_fetch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> o_fetch_count != '0 && o_fetch_count <= COUNT_MAX);
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_fetch_valid && !o_fret_ready);
  a_fret_late_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |=> !o_fret_ready);

  // grants
  a_grant_to_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_fire |-> SPAN_W'(offer_count) <= tail_entries);
  a_grant_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_fire |-> offer_count != '0);
  a_grant_in_sq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ga_valid_r |-> ga_end <= SPAN_W'(ga_size) + 1'b1);
  a_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_fire |-> i_pq_owned[offer_pq] && i_pq_owner[offer_pq] == pick_fn);
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_onehot == NUM_PQ'(1) << pick_pq);
  a_admin_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admin_owned |-> admin_onehot == NUM_PQ'(1) << admin_pq && admin_select == admin_onehot
      && admin_select_pq == admin_pq);
  a_grant_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ga_valid_r && !clear_r |-> cq_used_nxt[ga_cq_r] <= CREDIT_W'(i_cq_size[ga_cq_r]));

  // counts
  // Returns and releases of grants made before a queue clear may still arrive
  // after it. They are clamped at zero until the first grant after the clear.
  logic stale_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_window_r <= 1'b0;
    end else if (clear_r) begin
      stale_window_r <= 1'b1;
    end else if (ga_valid_r) begin
      stale_window_r <= 1'b0;
    end
  end

  // A grant offered up to the end of an FN_MIN write, two cycles after the
  // table holds the new minimum, may still be sized on the old one. Its count
  // reaches the held total one cycle after the offer.
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_min_before_r;
  logic [       2:0]             min_moved_r;
  logic                          min_moved;

  always_ff @(posedge i_clk) begin
    fn_min_before_r <= i_fn_min;
    if (!i_rst_n) begin
      min_moved_r <= '0;
    end else begin
      min_moved_r <= {min_moved_r[1:0], i_fn_min != fn_min_before_r};
    end
  end

  assign min_moved = i_fn_min != fn_min_before_r || min_moved_r != '0;

  a_inflight_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inflight_wrap || stale_window_r);
  a_inflight_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inflight_over_cap);
  // a raised minimum may leave more slots held than there are tags, and
  // grants from the pool then stop until the excess has drained
  a_pool_no_overdraw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_now > TAGS && !min_moved |-> held_now <= $past(
      held_now
  ));
  a_cq_used_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cq_used_wrap || stale_window_r);
`endif

endmodule
