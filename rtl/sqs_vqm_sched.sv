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
  localparam int ROOM_W = POOL_W + 1;
  localparam int SPAN_W = PTR_W + 1;
  localparam int WIDE_W = CREDIT_W + 1;
  localparam int TOTAL_W = SLOT_W + FN_W + 1;
  localparam int GROUP = 8;
  localparam int NUM_GROUP = (NUM_FN + GROUP - 1) / GROUP;
  localparam logic [TOTAL_W-1:0] TAGS = TOTAL_W'(NUM_TAGS);
  localparam logic [GCNT_W-1:0] COUNT_MAX = GCNT_W'(GRANT_MAX);

  // events from the ports, one cycle late
  logic                               awake_r;
  logic                               fret_ready_r;
  logic                               ret_valid_r;
  logic [     PQ_W-1:0]               ret_pq_r;
  logic [   GCNT_W-1:0]               ret_count_r;
  logic [   GCNT_W-1:0]               ret_dropped_r;
  logic                               refuse_valid_r;
  logic                               rel_valid_r;
  logic [     PQ_W-1:0]               rel_cq_r;
  logic                               rel_dropped_r;
  logic                               adv_valid_r;
  logic [     PQ_W-1:0]               adv_pq_r;
  logic [    PTR_W-1:0]               adv_delta_r;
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
  logic [     FN_W-1:0]               ret_fn_r;
  logic [     PQ_W-1:0]               ret_cq_r;
  logic [     FN_W-1:0]               refuse_fn_r;
  logic [     PQ_W-1:0]               refuse_cq_r;
  logic [     FN_W-1:0]               rel_fn_r;
  logic [   SPAN_W-1:0]               ret_head;

  // counts and pointers
  logic [   NUM_PQ-1:0][   PTR_W-1:0] fetch_head_r;
  logic [   NUM_PQ-1:0][   PTR_W-1:0] fetch_head_nxt;
  logic [   NUM_PQ-1:0][   PTR_W-1:0] sq_head_r;
  logic [   NUM_PQ-1:0][   PTR_W-1:0] sq_head_nxt;
  logic [   NUM_FN-1:0][  SLOT_W-1:0] inflight_r;
  logic [   NUM_FN-1:0][  SLOT_W-1:0] inflight_nxt;
  logic [   NUM_FN-1:0][  GCNT_W-1:0] inflight_add;
  logic [   NUM_FN-1:0][  GCNT_W-1:0] inflight_sub;
  logic [   NUM_PQ-1:0][CREDIT_W-1:0] cq_used_r;
  logic [   NUM_PQ-1:0][CREDIT_W-1:0] cq_used_nxt;
  logic [   NUM_PQ-1:0][  GCNT_W-1:0] cq_used_add;
  logic [   NUM_PQ-1:0][CREDIT_W-1:0] cq_used_sub;

  // limits, one cycle behind the counts
  logic [   NUM_PQ-1:0][   LIM_W-1:0] sq_entries_r;
  logic [   NUM_PQ-1:0][   LIM_W-1:0] sq_waiting_r;
  logic [   NUM_PQ-1:0][   LIM_W-1:0] cq_credits_r;
  logic [   NUM_FN-1:0][   LIM_W-1:0] fn_gap_r;
  logic [   NUM_FN-1:0][   LIM_W-1:0] fn_resv_r;
  logic [   NUM_FN-1:0][  SLOT_W-1:0] fn_held;
  logic [NUM_GROUP-1:0][ TOTAL_W-1:0] held_sum;
  logic [NUM_GROUP-1:0][ TOTAL_W-1:0] held_sum_r;
  logic [  TOTAL_W-1:0]               held_total;
  logic [   POOL_W-1:0]               pool_r;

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
  logic [    LIM_W-1:0]               fwd_pq;
  logic [    LIM_W-1:0]               fwd_cq;
  logic [    LIM_W-1:0]               fwd_fn;
  logic [    LIM_W-1:0]               fwd_pool;
  logic [    LIM_W-1:0]               fwd_admin_pq;
  logic [    LIM_W-1:0]               fwd_admin_cq;
  logic [    LIM_W-1:0]               size_entries;
  logic [    LIM_W-1:0]               size_credits;
  logic [    LIM_W-1:0]               size_gap;
  logic [    LIM_W-1:0]               size_resv;
  logic [   POOL_W-1:0]               size_pool;
  logic [   ROOM_W-1:0]               size_room;
  logic [   GCNT_W-1:0]               queue_count;
  logic [   GCNT_W-1:0]               pick_count;
  logic [    PTR_W-1:0]               grant_first;
  logic [    LIM_W-1:0]               admin_entries;
  logic [    LIM_W-1:0]               admin_credits;
  logic [   GCNT_W-1:0]               admin_count;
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
  logic [  QSIZE_W-1:0]               ga_size_r;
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
  logic [   GCNT_W-1:0]               gc_take_r;

  function automatic logic [LIM_W-1:0] sat_sub(input logic [LIM_W-1:0] value,
                                               input logic [LIM_W-1:0] amount);
    return (value > amount) ? value - amount : '0;
  endfunction

  function automatic logic [LIM_W-1:0] limit(input logic [SPAN_W-1:0] value);
    return (value > SPAN_W'(LIM_MAX)) ? LIM_MAX : LIM_W'(value);
  endfunction

  // port events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r          <= 1'b0;
      fret_ready_r     <= 1'b0;
      ret_valid_r      <= 1'b0;
      refuse_valid_r   <= 1'b0;
      rel_valid_r      <= 1'b0;
      adv_valid_r      <= 1'b0;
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
      ret_valid_r      <= i_fret_valid && fret_ready_r;
      refuse_valid_r   <= i_ins_rsp_valid && !i_ins_rsp_ok;
      rel_valid_r      <= i_rel_valid;
      adv_valid_r      <= i_cq_adv_valid;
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
    ret_pq_r            <= i_fret_pq;
    ret_count_r         <= i_fret_count;
    ret_dropped_r       <= i_fret_dropped;
    ret_fn_r            <= i_pq_owner[i_fret_pq];
    ret_cq_r            <= i_sq_cq[i_fret_pq];
    refuse_fn_r         <= i_pq_owner[i_ins_rsp_sqid];
    refuse_cq_r         <= i_sq_cq[i_ins_rsp_sqid];
    rel_fn_r            <= i_pq_owner[i_rel_sq_pq];
    rel_cq_r            <= i_rel_cq_pq;
    rel_dropped_r       <= i_rel_dropped;
    adv_pq_r            <= i_cq_adv_pq;
    adv_delta_r         <= i_cq_adv_delta;
    sq_create_pq_r      <= i_sq_create_pq;
    cq_create_pq_r      <= i_cq_create_pq;
    sq_create_late_pq_r <= sq_create_pq_r;
    cq_create_late_pq_r <= cq_create_pq_r;
  end

  // consumed head after a return, which never wraps inside a grant
  always_comb begin
    ret_head = SPAN_W'(sq_head_r[ret_pq_r]) + SPAN_W'(ret_count_r);
    if (ret_head > SPAN_W'(i_sq_size[ret_pq_r])) begin
      ret_head -= SPAN_W'(i_sq_size[ret_pq_r]) + 1'b1;
    end
  end

  // fetch head after the newest grant
  assign ga_end  = SPAN_W'(ga_first_r) + SPAN_W'(ga_count_r);
  assign ga_next = (ga_end > SPAN_W'(ga_size_r)) ? '0 : PTR_W'(ga_end);
  assign ga_take = ga_count_r - ((ga_count_r > ga_resv_r) ? ga_resv_r : ga_count_r);

  // in-flight counts
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      inflight_add[f] = (ga_valid_r && ga_fn_r == FN_W'(f)) ? ga_count_r : '0;
      inflight_sub[f] = ((ret_valid_r && ret_fn_r == FN_W'(f)) ? ret_dropped_r : '0)
          + GCNT_W'(refuse_valid_r && refuse_fn_r == FN_W'(f))
          + GCNT_W'(rel_valid_r && rel_fn_r == FN_W'(f));
      inflight_nxt[f] = inflight_r[f] + SLOT_W'(inflight_add[f]) - SLOT_W'(inflight_sub[f]);
      if (SPAN_W'(inflight_r[f]) + SPAN_W'(inflight_add[f]) < SPAN_W'(inflight_sub[f])) begin
        inflight_nxt[f] = '0;
      end
      if (clear_r) begin
        inflight_nxt[f] = '0;
      end
    end
  end

  // cq entries reserved or posted and not yet freed by the host
  always_comb begin
    for (int cq = 0; cq < NUM_PQ; cq++) begin
      cq_used_add[cq] = (ga_valid_r && ga_cq_r == PQ_W'(cq)) ? ga_count_r : '0;
      cq_used_sub[cq] = ((ret_valid_r && ret_cq_r == PQ_W'(cq)) ? CREDIT_W'(ret_dropped_r) : '0)
          + CREDIT_W'(refuse_valid_r && refuse_cq_r == PQ_W'(cq))
          + CREDIT_W'(rel_valid_r && rel_dropped_r && rel_cq_r == PQ_W'(cq))
          + ((adv_valid_r && adv_pq_r == PQ_W'(cq)) ? CREDIT_W'(adv_delta_r) : '0);
      cq_used_nxt[cq] = cq_used_r[cq] + CREDIT_W'(cq_used_add[cq]) - cq_used_sub[cq];
      if (WIDE_W'(cq_used_r[cq]) + WIDE_W'(cq_used_add[cq]) < WIDE_W'(cq_used_sub[cq])) begin
        cq_used_nxt[cq] = '0;
      end
      if (clear_r || (cq_create_r && cq_create_pq_r == PQ_W'(cq))) begin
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
      if (ret_valid_r && ret_pq_r == PQ_W'(sq)) begin
        sq_head_nxt[sq] = PTR_W'(ret_head);
      end
      if (clear_r || (sq_create_r && sq_create_pq_r == PQ_W'(sq))) begin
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
    end
  end

  // Pool use is the part of each count above its minimum, so the free pool is
  // NUM_TAGS less the larger of count and minimum summed over the functions.
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      fn_held[f] = (inflight_r[f] > i_fn_min[f]) ? inflight_r[f] : i_fn_min[f];
    end
    held_sum = '0;
    for (int f = 0; f < NUM_FN; f++) begin
      held_sum[f/GROUP] += TOTAL_W'(fn_held[f]);
    end
    held_total = '0;
    for (int group = 0; group < NUM_GROUP; group++) begin
      held_total += held_sum_r[group];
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
      .o_pick_admin_owned(admin_owned)
  );

  // size on the limits less the grants that they do not show yet
  always_comb begin
    fwd_pq = '0;
    fwd_cq = '0;
    fwd_fn = '0;
    if (ga_valid_r && ga_pq_r == pick_pq) begin
      fwd_pq += LIM_W'(ga_count_r);
    end
    if (gb_valid_r && gb_pq_r == pick_pq) begin
      fwd_pq += LIM_W'(gb_count_r);
    end
    if (ga_valid_r && ga_cq_r == pick_cq) begin
      fwd_cq += LIM_W'(ga_count_r);
    end
    if (gb_valid_r && gb_cq_r == pick_cq) begin
      fwd_cq += LIM_W'(gb_count_r);
    end
    if (ga_valid_r && ga_fn_r == pick_fn) begin
      fwd_fn += LIM_W'(ga_count_r);
    end
    if (gb_valid_r && gb_fn_r == pick_fn) begin
      fwd_fn += LIM_W'(gb_count_r);
    end
    fwd_pool = LIM_W'(ga_take) + LIM_W'(gb_take_r) + LIM_W'(gc_take_r);
    fwd_admin_pq = '0;
    fwd_admin_cq = '0;
    if (ga_valid_r && ga_pq_r == admin_pq) begin
      fwd_admin_pq += LIM_W'(ga_count_r);
    end
    if (gb_valid_r && gb_pq_r == admin_pq) begin
      fwd_admin_pq += LIM_W'(gb_count_r);
    end
    if (ga_valid_r && ga_cq_r == admin_cq) begin
      fwd_admin_cq += LIM_W'(ga_count_r);
    end
    if (gb_valid_r && gb_cq_r == admin_cq) begin
      fwd_admin_cq += LIM_W'(gb_count_r);
    end
  end

  // Grants in between that reach the end of the SQ leave the head at 0, and
  // the entries from there to the tail are counted on.
  always_comb begin
    if (fwd_pq < sq_entries_r[pick_pq]) begin
      size_entries = sq_entries_r[pick_pq] - fwd_pq;
    end else begin
      size_entries = sat_sub(sq_waiting_r[pick_pq], fwd_pq);
    end
    if (fwd_admin_pq < sq_entries_r[admin_pq]) begin
      admin_entries = sq_entries_r[admin_pq] - fwd_admin_pq;
    end else begin
      admin_entries = sat_sub(sq_waiting_r[admin_pq], fwd_admin_pq);
    end
  end

  assign size_credits = sat_sub(cq_credits_r[pick_cq], fwd_cq);
  assign admin_credits = sat_sub(cq_credits_r[admin_cq], fwd_admin_cq);
  assign size_gap = sat_sub(fn_gap_r[pick_fn], fwd_fn);
  assign size_resv = sat_sub(fn_resv_r[pick_fn], fwd_fn);
  assign size_pool = (pool_r > POOL_W'(fwd_pool)) ? pool_r - POOL_W'(fwd_pool) : '0;

  always_comb begin
    size_room = ROOM_W'(size_resv) + ROOM_W'(size_pool);
    if (size_room > ROOM_W'(size_gap)) begin
      size_room = ROOM_W'(size_gap);
    end
    pick_count = COUNT_MAX;
    if (size_entries < LIM_W'(pick_count)) begin
      pick_count = GCNT_W'(size_entries);
    end
    if (size_credits < LIM_W'(pick_count)) begin
      pick_count = GCNT_W'(size_credits);
    end
    admin_count = COUNT_MAX;
    if (admin_entries < LIM_W'(admin_count)) begin
      admin_count = GCNT_W'(admin_entries);
    end
    if (admin_credits < LIM_W'(admin_count)) begin
      admin_count = GCNT_W'(admin_credits);
    end
    // the slots of the function come last, as their sum is the latest term
    queue_count = admin_first_up ? admin_count : pick_count;
    offer_count = queue_count;
    if (size_room < ROOM_W'(offer_count)) begin
      offer_count = GCNT_W'(size_room);
    end
  end

  assign grant_first = (ga_valid_r && ga_pq_r == pick_pq) ? ga_next : fetch_head_r[pick_pq];
  assign admin_first = (ga_valid_r && ga_pq_r == admin_pq) ? ga_next : fetch_head_r[admin_pq];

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
  assign grant_legal = i_sq_live[pick_pq] && !i_sq_dying[pick_pq] && i_fn_grant_ok[pick_fn]
      && !i_gfence && !settling;

  // A pick is sized again in every cycle that it waits, and the admin SQ of
  // its function goes in its place whenever it can take a grant then. The
  // pick is then dropped, so its I/O SQ keeps its turn.
  assign admin_legal = i_fn_grant_ok[pick_fn] && !i_gfence && !i_q_clear && !clear_r
      && !clear_late_r && admin_owned && !pick_is_admin && i_sq_live[admin_pq]
      && !i_sq_dying[admin_pq] && !queue_settling(
      admin_pq, admin_cq
  );
  // a grant has entries when the waiting entries exceed the grants in between
  assign admin_open = sq_waiting_r[admin_pq] > fwd_admin_pq
      && cq_credits_r[admin_cq] > fwd_admin_cq;
  assign pick_open = sq_waiting_r[pick_pq] > fwd_pq && cq_credits_r[pick_cq] > fwd_cq;
  assign room_open = size_room != '0;
  assign admin_first_up = admin_legal && admin_open;
  assign fetch_free = !fetch_valid_r || i_fetch_ready;
  assign grant_fire = pick_valid && fetch_free && room_open
      && (admin_first_up || (grant_legal && pick_open));
  assign pick_hold = grant_legal && !fetch_free;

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
      gc_take_r  <= '0;
    end else begin
      ga_valid_r <= grant_fire;
      gb_valid_r <= ga_valid_r;
      ga_count_r <= grant_fire ? offer_count : '0;
      gb_count_r <= ga_count_r;
      gb_take_r  <= ga_take;
      gc_take_r  <= gb_take_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ga_fn_r    <= pick_fn;
    ga_pq_r    <= offer_pq;
    ga_cq_r    <= offer_cq;
    ga_first_r <= offer_first;
    ga_size_r  <= admin_first_up ? i_sq_size[admin_pq] : i_sq_size[pick_pq];
    ga_resv_r  <= (size_resv > LIM_W'(COUNT_MAX)) ? COUNT_MAX : GCNT_W'(size_resv);
    gb_fn_r    <= ga_fn_r;
    gb_pq_r    <= ga_pq_r;
    gb_cq_r    <= ga_cq_r;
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
      ga_valid_r |-> ga_end <= SPAN_W'(ga_size_r) + 1'b1);
  a_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_fire |-> i_pq_owned[offer_pq] && i_pq_owner[offer_pq] == pick_fn);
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
