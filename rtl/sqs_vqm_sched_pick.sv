module sqs_vqm_sched_pick
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // registered eligibility
    input logic [NUM_FN-1:0] i_fn_elig,
    input logic [NUM_FN-1:0] i_fn_wait,
    input logic [NUM_PQ-1:0] i_pq_elig,

    // function table and bindings
    input logic [NUM_FN-1:0][WEIGHT_W-1:0] i_fn_weight,
    input logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input logic [NUM_PQ-1:0][    FN_W-1:0] i_pq_owner,
    input logic [NUM_PQ-1:0]               i_pq_owned,
    input logic [NUM_PQ-1:0][    PQ_W-1:0] i_sq_cq,

    // count of each grant, charged to its function's deficit
    input logic              i_charge_valid,
    input logic [  FN_W-1:0] i_charge_fn,
    input logic [GCNT_W-1:0] i_charge_count,

    // pick kept waiting or taken by the sizing stage, and any grant made
    input logic i_pick_hold,
    input logic i_pick_taken,
    input logic i_grant_fire,
    input logic [GCNT_W-1:0] i_grant_count,

    // pick for the sizing stage
    output logic            o_pick_valid,
    output logic [FN_W-1:0] o_pick_fn,
    output logic [PQ_W-1:0] o_pick_pq,
    output logic [PQ_W-1:0] o_pick_cq,
    output logic            o_pick_is_admin,
    output logic [PQ_W-1:0] o_pick_admin_pq,
    output logic [PQ_W-1:0] o_pick_admin_cq,
    output logic            o_pick_admin_owned
);

  // Up to three picks of a function are in the pipeline before the first is
  // charged. Each is counted as a whole grant when deciding to stay and when
  // sizing a round, so a deficit ends at -7 or above. A round of 64 times the
  // weight still lifts a deficit of -39 above three picks ahead.
  localparam int DEF_W = WEIGHT_W + 8;
  localparam int NUM_SHIFT = 7;
  localparam int SHIFT_W = 3;
  localparam int NUM_PEND = 4;
  localparam int FILL_W = WEIGHT_W + NUM_SHIFT - 1;
  localparam int DEFICIT_FLOOR = -39;

  // function pick
  logic signed [    DEF_W-1:0]                              deficit_r        [NUM_FN];
  logic signed [    DEF_W-1:0]                              deficit_nxt      [NUM_FN];
  logic        [   NUM_FN-1:0]                              cur_onehot_r;
  logic        [     FN_W-1:0]                              cur_r;
  logic        [   NUM_FN-1:0]                              ready;
  logic        [   NUM_FN-1:0][          1:0]               pending;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               above_r;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               above_nxt;
  logic                                                     stay;
  logic                                                     refill;
  logic        [   NUM_FN-1:0]                              arb_req;
  logic                                                     arb_move;
  logic        [   NUM_FN-1:0]                              arb_grant;
  logic        [     FN_W-1:0]                              arb_idx;
  logic                                                     arb_any;
  logic signed [    DEF_W-1:0]                              round_amount     [NUM_FN] [NUM_SHIFT];
  logic signed [    DEF_W-1:0]                              charge           [NUM_FN];
  logic signed [    DEF_W-1:0]                              kept             [NUM_FN];
  logic signed [    DEF_W-1:0]                              round_sum        [NUM_FN] [NUM_SHIFT];
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] fits_nxt;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] fits_r;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               kept_above;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] round_above;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] amount_above;
  logic                                                     refill_r;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0]               fits;
  logic        [NUM_SHIFT-1:0]                              all_fit;
  logic        [  SHIFT_W-1:0]                              shift;
  logic        [   NUM_FN-1:0]                              fill;
  logic                                                     fn_valid_r;
  logic        [     FN_W-1:0]                              fn_r;
  logic        [   NUM_FN-1:0]                              fn_onehot_r;
  logic        [   NUM_FN-1:0]                              pick_onehot_r;
  logic        [   NUM_FN-1:0]                              charge_onehot_r;
  logic                                                     charge_live_r;
  logic        [   GCNT_W-1:0]                              charge_count_r;

  // function picks of the cycle before, made again after a hold
  logic                                                     replay_r;
  logic                                                     resume_r;
  logic                                                     turn_frozen;
  logic                                                     fn_valid_back_r;
  logic        [     FN_W-1:0]                              fn_back_r;
  logic        [   NUM_FN-1:0]                              fn_onehot_back_r;

  // queue pick, and the same pick made again for a held function
  typedef struct packed {
    logic              admin;
    logic              any;
    logic [NUM_PQ-1:0] grant;
    logic [NUM_PQ-1:0] after;
  } queue_pick_t;

  logic        [NUM_PQ-1:0] own;
  logic        [  PQ_W-1:0] admin_pq;
  logic        [NUM_PQ-1:0] admin_onehot;
  queue_pick_t              pq_pick;
  logic        [  PQ_W-1:0] pq_idx;
  logic        [  PQ_W-1:0] cq_idx;
  logic        [NUM_PQ-1:0] held_own_r;
  logic        [NUM_PQ-1:0] held_admin_onehot_r;
  queue_pick_t              held_pick;
  logic        [  PQ_W-1:0] held_pq_idx;
  logic        [  PQ_W-1:0] held_cq_idx;
  logic        [NUM_PQ-1:0] rr_mask_r;
  logic        [NUM_PQ-1:0] rr_mask_nxt;
  logic        [NUM_PQ-1:0] rr_before_r;
  logic        [NUM_PQ-1:0] rr_restore_r;
  logic                     pq_valid;
  logic                     pick_valid;
  logic                     pick_hold;
  logic                     pick_dropped_r;
  logic                     pick_valid_r;
  logic        [  FN_W-1:0] pick_fn_r;
  logic        [  PQ_W-1:0] pick_pq_r;
  logic        [  PQ_W-1:0] pick_cq_r;
  logic                     pick_is_admin_r;
  logic        [  PQ_W-1:0] pick_admin_pq_r;
  logic        [  PQ_W-1:0] pick_admin_cq_r;
  logic                     pick_admin_owned_r;

  // a + b - c with one carry chain, the subtrahend taken as its complement
  function automatic logic signed [DEF_W-1:0] add_sub(input logic signed [DEF_W-1:0] a,
                                                      input logic signed [DEF_W-1:0] b,
                                                      input logic signed [DEF_W-1:0] c);
    logic [DEF_W-1:0] sum;
    logic [DEF_W-2:0] carry;
    sum   = a ^ b ^ ~c;
    carry = (DEF_W - 1)'((a & b) | (a & ~c) | (b & ~c));
    return signed'(sum + {carry, 1'b1});
  endfunction

  // bit n set when any bit below n is set, in log depth
  function automatic logic [NUM_PQ-1:0] below(input logic [NUM_PQ-1:0] bits);
    logic [NUM_PQ-1:0] seen;
    seen = bits << 1;
    for (int span = 1; span < NUM_PQ; span *= 2) begin
      seen |= seen << span;
    end
    return seen;
  endfunction

  // admin queue first, then round robin over the i/o queues after the mask
  function automatic queue_pick_t queue_pick(
      input logic [NUM_PQ-1:0] elig, input logic [NUM_PQ-1:0] owned, input logic [NUM_PQ-1:0] admin,
      input logic [NUM_PQ-1:0] mask);
    queue_pick_t              pick;
    logic        [NUM_PQ-1:0] io_req;
    logic        [NUM_PQ-1:0] io_masked;
    logic        [NUM_PQ-1:0] req_below;
    logic        [NUM_PQ-1:0] masked_below;
    io_req       = elig & owned & ~admin;
    io_masked    = io_req & mask;
    req_below    = below(io_req);
    masked_below = below(io_masked);
    pick.admin   = |(elig & owned & admin);
    pick.any     = pick.admin || (|io_req);
    // the queues after the lowest request are those after the grant
    pick.after   = (|io_masked) ? masked_below : req_below;
    if (pick.admin) begin
      pick.grant = admin;
    end else if (|io_masked) begin
      pick.grant = io_masked & ~masked_below;
    end else begin
      pick.grant = io_req & ~req_below;
    end
    return pick;
  endfunction

  // Functions in the pipeline are kept as one-hot copies, so the pending count
  // needs no index compare. A charge is always the grant of the pick before,
  // so its function is the pick register delayed by one cycle.

  // stay while the current function is eligible with a positive deficit
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      pending[f] = 2'(fn_onehot_r[f]) + 2'(pick_valid_r && pick_onehot_r[f])
          + 2'(charge_live_r && charge_onehot_r[f]);
      ready[f] = i_fn_elig[f] && above_r[f][pending[f]];
    end
  end

  // A pick that is not taken is no turn. A held pick register throws away the
  // function pick of its cycle, which is seen one cycle late. The function
  // stage then stands still for two cycles and repeats its last two picks, so
  // that the picks reach the queue stage as if the hold had not been. A dropped
  // pick puts the turn back on its function, which the arbiter is handed as its
  // only request, and the next pick is made from there.
  assign turn_frozen = replay_r || resume_r;
  assign stay = |(ready & cur_onehot_r) && !pick_dropped_r;
  assign refill = !(|ready) && (|i_fn_elig);
  assign arb_req = pick_dropped_r ? charge_onehot_r : (|ready) ? ready : i_fn_elig;
  assign arb_move = !stay && arb_any && (pick_dropped_r || !turn_frozen);

  sqs_rr_arb #(
      .N(NUM_FN)
  ) u_fn_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (arb_move),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_any      (arb_any)
  );

  // A new round is sized on the deficits left once the picks still in the
  // pipeline are charged, each as a whole grant as for a stay. The power of
  // two is the smallest that makes every eligible deficit positive then. The
  // test of each power of two on each pending count is made a cycle ahead on
  // the deficit the function will have, which holds unless a round was added
  // in that cycle, so a round never follows a round at once.
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      charge[f] = (charge_live_r && charge_onehot_r[f]) ?
          DEF_W'(signed'({1'b0, charge_count_r})) : '0;
      kept[f] = deficit_r[f] - charge[f];
      for (int level = 0; level < NUM_PEND; level++) begin
        kept_above[f][level] = kept[f] > DEF_W'(level * GRANT_MAX);
      end
      for (int step = 0; step < NUM_SHIFT; step++) begin
        round_amount[f][step] = DEF_W'(signed'({1'b0, FILL_W'(i_fn_weight[f]) << step}));
        round_sum[f][step] = add_sub(deficit_r[f], round_amount[f][step], charge[f]);
        for (int level = 0; level < NUM_PEND; level++) begin
          round_above[f][step][level]  = round_sum[f][step] > DEF_W'(level * GRANT_MAX);
          amount_above[f][step][level] = round_amount[f][step] > DEF_W'(level * GRANT_MAX);
        end
        // a function with nothing waiting starts again from 0
        fits_nxt[f][step] = i_fn_wait[f] ? round_above[f][step] : amount_above[f][step];
        fits[f][step] = fits_r[f][step][pending[f]];
      end
    end
    for (int step = 0; step < NUM_SHIFT; step++) begin
      all_fit[step] = 1'b1;
      for (int f = 0; f < NUM_FN; f++) begin
        all_fit[step] &= fits[f][step] || !i_fn_elig[f];
      end
    end
    shift = SHIFT_W'(NUM_SHIFT - 1);
    for (int step = NUM_SHIFT - 1; step >= 0; step--) begin
      if (all_fit[step]) begin
        shift = SHIFT_W'(step);
      end
    end
    for (int f = 0; f < NUM_FN; f++) begin
      fill[f] = refill && !refill_r && !turn_frozen && !pick_dropped_r && i_fn_elig[f];
    end
  end

  // deficits, each round's sum and tests made beside the choice of its size
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      deficit_nxt[f] = fill[f] ? round_sum[f][shift] : kept[f];
      above_nxt[f]   = fill[f] ? round_above[f][shift] : kept_above[f];
      if (!i_fn_wait[f]) begin
        deficit_nxt[f] = '0;
        above_nxt[f]   = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r    <= '{default: '0};
      above_r      <= '0;
      fits_r       <= '0;
      refill_r     <= 1'b0;
      cur_onehot_r <= NUM_FN'(1);
      cur_r        <= '0;
      fn_valid_r   <= 1'b0;
      fn_r         <= '0;
      fn_onehot_r  <= '0;
    end else begin
      deficit_r <= deficit_nxt;
      above_r   <= above_nxt;
      fits_r    <= fits_nxt;
      refill_r  <= |fill;
      if (pick_dropped_r) begin
        fn_valid_r  <= 1'b0;
        fn_r        <= arb_idx;
        fn_onehot_r <= '0;
      end else if (turn_frozen) begin
        fn_valid_r  <= fn_valid_back_r;
        fn_r        <= fn_back_r;
        fn_onehot_r <= fn_onehot_back_r;
      end else begin
        fn_valid_r  <= arb_any;
        fn_r        <= stay ? cur_r : arb_idx;
        fn_onehot_r <= stay ? cur_onehot_r : arb_grant;
      end
      if (arb_move) begin
        cur_onehot_r <= arb_grant;
        cur_r        <= arb_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fn_valid_back_r  <= 1'b0;
      fn_back_r        <= '0;
      fn_onehot_back_r <= '0;
    end else begin
      fn_valid_back_r  <= fn_valid_r;
      fn_back_r        <= fn_r;
      fn_onehot_back_r <= fn_onehot_r;
    end
  end

  // queues of the picked function
  assign admin_pq = i_fn_base[fn_r];

  always_comb begin
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      own[pq] = i_pq_owned[pq] && i_pq_owner[pq] == fn_r;
      admin_onehot[pq] = admin_pq == PQ_W'(pq);
    end
  end

  // A held pick is made again in every cycle that it waits, for its function
  // and from the mask before it, so it follows the eligibility as a new pick
  // of that function would.
  assign pq_pick   = queue_pick(i_pq_elig, own, admin_onehot, rr_mask_r);
  assign held_pick = queue_pick(i_pq_elig, held_own_r, held_admin_onehot_r, rr_before_r);
  assign pq_valid  = fn_valid_r && pq_pick.any;

  always_comb begin
    pq_idx = '0;
    cq_idx = '0;
    held_pq_idx = '0;
    held_cq_idx = '0;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      pq_idx |= pq_pick.grant[pq] ? PQ_W'(pq) : '0;
      cq_idx |= pq_pick.grant[pq] ? i_sq_cq[pq] : '0;
      held_pq_idx |= held_pick.grant[pq] ? PQ_W'(pq) : '0;
      held_cq_idx |= held_pick.grant[pq] ? i_sq_cq[pq] : '0;
    end
  end

  // A legal pick waits while the fetch output is busy, so the next grant is
  // the one whose turn it is. A dropped pick puts the mask back. The drop is
  // seen a cycle late to keep the sizing off the mask's path, so the pick made
  // from the moved mask in that cycle is dropped too. The pick made in the
  // cycle after a hold comes from a function turn that has run one pick ahead,
  // and it is dropped as well.
  assign pick_valid = pick_valid_r && !pick_dropped_r;
  assign pick_hold  = pick_valid && i_pick_hold;

  // each function's part of the mask marks the queues after its last winner
  always_comb begin
    rr_mask_nxt = rr_mask_r;
    if (pick_dropped_r) begin
      rr_mask_nxt = rr_restore_r;
    end else if (pick_hold && held_pick.any) begin
      rr_mask_nxt = held_pick.admin ? rr_before_r
          : (rr_before_r & ~held_own_r) | (held_pick.after & held_own_r);
    end else if (!pick_hold && !replay_r && fn_valid_r && pq_pick.any && !pq_pick.admin) begin
      rr_mask_nxt = (rr_mask_r & ~own) | (pq_pick.after & own);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r           <= '1;
      rr_before_r         <= '1;
      rr_restore_r        <= '1;
      pick_dropped_r      <= 1'b0;
      replay_r            <= 1'b0;
      resume_r            <= 1'b0;
      pick_valid_r        <= 1'b0;
      pick_fn_r           <= '0;
      pick_onehot_r       <= '0;
      charge_onehot_r     <= '0;
      pick_pq_r           <= '0;
      pick_cq_r           <= '0;
      charge_live_r       <= 1'b0;
      charge_count_r      <= '0;
      pick_is_admin_r     <= 1'b0;
      pick_admin_pq_r     <= '0;
      pick_admin_cq_r     <= '0;
      pick_admin_owned_r  <= 1'b0;
      held_own_r          <= '0;
      held_admin_onehot_r <= '0;
    end else begin
      rr_mask_r       <= rr_mask_nxt;
      pick_dropped_r  <= pick_valid && !i_pick_hold && !i_pick_taken;
      replay_r        <= pick_hold && !replay_r;
      resume_r        <= replay_r;
      charge_onehot_r <= pick_onehot_r;
      // a copy of the grant valid of the sizing stage, kept apart for its load
      charge_live_r   <= i_grant_fire && (|pick_onehot_r);
      charge_count_r  <= i_grant_count;
      if (!pick_hold) begin
        rr_before_r     <= rr_mask_r;
        rr_restore_r    <= rr_before_r;
        pick_valid_r    <= pq_valid && !pick_dropped_r && !replay_r;
        pick_fn_r       <= fn_r;
        pick_onehot_r   <= fn_onehot_r;
        pick_pq_r       <= pq_idx;
        pick_cq_r       <= cq_idx;
        pick_is_admin_r <= pq_pick.admin;
      end else if (held_pick.any) begin
        pick_pq_r       <= held_pq_idx;
        pick_cq_r       <= held_cq_idx;
        pick_is_admin_r <= held_pick.admin;
      end
      // the admin SQ of the pick's function, looked up again while it is held
      if (!pick_hold) begin
        held_own_r          <= own;
        held_admin_onehot_r <= admin_onehot;
        pick_admin_pq_r     <= admin_pq;
        pick_admin_cq_r     <= i_sq_cq[admin_pq];
        pick_admin_owned_r  <= |(own & admin_onehot);
      end else begin
        pick_admin_cq_r    <= i_sq_cq[pick_admin_pq_r];
        pick_admin_owned_r <= |(held_own_r & held_admin_onehot_r);
      end
    end
  end

  assign o_pick_valid = pick_valid;
  assign o_pick_fn = pick_fn_r;
  assign o_pick_pq = pick_pq_r;
  assign o_pick_cq = pick_cq_r;
  assign o_pick_is_admin = pick_is_admin_r;
  assign o_pick_admin_pq = pick_admin_pq_r;
  assign o_pick_admin_cq = pick_admin_cq_r;
  assign o_pick_admin_owned = pick_admin_owned_r;

`ifndef SYNTHESIS
  logic deficit_low;

  always_comb begin
    deficit_low = 1'b0;
    for (int f = 0; f < NUM_FN; f++) begin
      deficit_low |= deficit_r[f] < DEF_W'(DEFICIT_FLOOR);
    end
  end

  a_deficit_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !deficit_low);
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pq_valid |-> $onehot(pq_pick.grant));
  a_held_pick_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_hold && held_pick.any |-> i_pq_owned[held_pq_idx] && i_pq_owner[held_pq_idx] == pick_fn_r);
  a_pick_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pq_valid |-> i_pq_owned[pq_idx] && i_pq_owner[pq_idx] == fn_r);
  a_charge_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_live_r == i_charge_valid && (!i_charge_valid || charge_count_r == i_charge_count));
  a_charge_follows_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid |-> charge_onehot_r == NUM_FN'(1) << i_charge_fn);
  a_pick_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_hold |=> pick_valid_r && $stable(
      pick_fn_r
  ));
  a_stay_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stay |-> i_fn_elig[cur_r]);

  // function turn under holds and drops
  a_frozen_turn_stands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      turn_frozen && !pick_dropped_r |=> $stable(
      cur_onehot_r
  ));
  a_held_picks_repeated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_hold && !replay_r |=> ##1 {fn_valid_r, fn_onehot_r} == $past(
      {fn_valid_r, fn_onehot_r}, 2
  ) ##1 ($past(
      pick_dropped_r
  ) || {fn_valid_r, fn_onehot_r} == $past(
      {fn_valid_r, fn_onehot_r}, 2
  )));
  a_drop_turn_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_dropped_r |=> cur_onehot_r == $past(
      charge_onehot_r
  ) && !fn_valid_r);
  a_drop_offered_again :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_dropped_r ##1 (ready & cur_onehot_r) != '0 |=> fn_valid_r
      && fn_onehot_r == $past(
      cur_onehot_r
  ));
`endif

endmodule
