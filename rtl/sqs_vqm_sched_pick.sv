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
    output logic            o_pick_admin_owned,

    // copies of the queue picks for the wide selects, the select ones of the
    // admin SQ cleared while it is not owned
    output logic [NUM_PQ-1:0] o_pick_onehot,
    output logic [NUM_PQ-1:0] o_admin_onehot,
    output logic [NUM_PQ-1:0] o_admin_select,
    output logic [  PQ_W-1:0] o_admin_select_pq
);

  // Up to three picks of a function are in the pipeline before the first is
  // charged. Each is counted as a whole grant when deciding to stay and when
  // sizing a round, so a deficit ends at -7 or above. A round of 64 times the
  // weight still lifts a deficit of -39 above three picks ahead.
  localparam int DEF_W = WEIGHT_W + 8;
  localparam int NUM_SHIFT = 7;
  localparam int NUM_PEND = 4;
  localparam int FILL_W = WEIGHT_W + NUM_SHIFT - 1;
  localparam int DEFICIT_FLOOR = -39;
  localparam int DEFICIT_CEILING = (2 ** WEIGHT_W - 1) * 2 ** (NUM_SHIFT - 1) + (NUM_PEND - 1) * GRANT_MAX;
  localparam int LEVEL_W = $clog2(GRANT_MAX);
  localparam int NUM_LEVEL = NUM_PEND + 2 ** (GCNT_W - LEVEL_W) - 1;
  localparam int NEAR_W = $clog2(NUM_LEVEL * GRANT_MAX) + 1;
  localparam int NEAR_BIAS = 2 ** (NEAR_W - 1);

  // function pick
  logic signed [    DEF_W-1:0]                              deficit_r        [NUM_FN];
  logic signed [    DEF_W-1:0]                              deficit_nxt      [NUM_FN];
  logic        [   NUM_FN-1:0]                              cur_onehot_r;
  logic        [     FN_W-1:0]                              cur_r;
  logic        [   NUM_FN-1:0]                              ready;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               pending;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               above_r;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               above_nxt;
  logic                                                     stay;
  logic                                                     refill;
  logic        [   NUM_FN-1:0]                              arb_req;
  logic                                                     arb_move;
  logic        [   NUM_FN-1:0]                              arb_grant;
  logic        [     FN_W-1:0]                              arb_idx;
  logic                                                     arb_any;
  logic        [   NUM_FN-1:0][   GCNT_W-1:0]               charge_taken;
  logic        [   NUM_FN-1:0]                              deficit_far;
  logic signed [    DEF_W-1:0]                              round_amount     [NUM_FN] [NUM_SHIFT];
  logic signed [    DEF_W-1:0]                              charge           [NUM_FN];
  logic signed [    DEF_W-1:0]                              kept             [NUM_FN];
  logic signed [    DEF_W-1:0]                              round_sum        [NUM_FN] [NUM_SHIFT];
  logic        [     NEAR_W:0]                              round_near       [NUM_FN] [NUM_SHIFT];
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0]               round_clear;
  logic        [     NEAR_W:0]                              deficit_near     [NUM_FN];
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] fits_nxt;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] fits_r;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               kept_above;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] round_above;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0][NUM_PEND-1:0] amount_above;
  logic                                                     refill_r;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0]               fits;
  logic        [NUM_SHIFT-1:0]                              all_fit;
  logic        [NUM_SHIFT-1:0]                              shift_onehot;
  logic        [NUM_SHIFT-1:0]                              fit_below;
  logic signed [    DEF_W-1:0]                              round_pick       [NUM_FN];
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0]               round_pick_above;
  logic        [   NUM_FN-1:0]                              fill;
  logic                                                     fn_valid_r;
  logic        [     FN_W-1:0]                              fn_r;
  logic        [   NUM_FN-1:0]                              fn_onehot_r;
  logic        [   NUM_FN-1:0]                              pick_onehot_r;
  logic        [   NUM_FN-1:0]                              charge_onehot_r;
  logic                                                     charge_live_r;
  logic        [   GCNT_W-1:0]                              charge_count_r;
  logic        [   NUM_FN-1:0]                              charge_on_r;
  logic        [   NUM_FN-1:0][   GCNT_W-1:0]               charge_taken_r;

  // function picks of the cycle before, made again after a hold
  logic                                                     replay_r;
  logic                                                     resume_r;
  logic                                                     turn_frozen;
  logic                                                     fn_valid_back_r;
  logic        [     FN_W-1:0]                              fn_back_r;
  logic        [   NUM_FN-1:0]                              fn_onehot_back_r;

  // queue pick, and the same pick made again for a held function
  typedef struct packed {
    logic                admin;
    logic                any;
    logic                masked;
    logic [NUM_PQ-1:0]   grant;
    logic [NUM_PQ-1:0]   masked_grant;
    logic [NUM_PQ-1:0]   first_grant;
    logic [NUM_PQ-1:0]   after;
    logic [3*NUM_PQ-1:0] requests;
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
  logic        [  PQ_W-1:0] admin_cq;
  logic        [  PQ_W-1:0] masked_pq;
  logic        [  PQ_W-1:0] masked_cq;
  logic        [  PQ_W-1:0] first_pq;
  logic        [  PQ_W-1:0] first_cq;
  logic        [  PQ_W-1:0] held_masked_pq;
  logic        [  PQ_W-1:0] held_masked_cq;
  logic        [  PQ_W-1:0] held_first_pq;
  logic        [  PQ_W-1:0] held_first_cq;
  logic        [NUM_PQ-1:0] rr_mask_new;
  logic        [NUM_PQ-1:0] rr_mask_held;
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
  logic        [NUM_PQ-1:0] pick_grant_r;
  logic        [NUM_PQ-1:0] pick_grant_new;
  logic        [NUM_PQ-1:0] pick_grant_held;
  logic        [NUM_PQ-1:0] pick_admin_onehot_r;
  logic        [NUM_PQ-1:0] pick_admin_select_r;
  logic        [  PQ_W-1:0] pick_select_pq_r;

  // Synthesis maps a plain add to a ripple chain, so the deficit sums are
  // written as a parallel prefix adder.
  function automatic logic [DEF_W-1:0] prefix_add(input logic [DEF_W-1:0] a,
                                                  input logic [DEF_W-1:0] b, input logic carry_in);
    logic [DEF_W-1:0] generate_bits;
    logic [DEF_W-1:0] propagate_bits;
    logic [DEF_W-1:0] half_sum;
    half_sum = a ^ b;
    generate_bits = (a & b) | {{(DEF_W - 1) {1'b0}}, half_sum[0] && carry_in};
    propagate_bits = half_sum;
    for (int span = 1; span < DEF_W; span *= 2) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
    end
    return half_sum ^ {generate_bits[DEF_W-2:0], carry_in};
  endfunction

  // a + b - c, the subtrahend taken as its complement and summed in carry-save form
  function automatic logic signed [DEF_W-1:0] add_sub(input logic signed [DEF_W-1:0] a,
                                                      input logic signed [DEF_W-1:0] b,
                                                      input logic signed [DEF_W-1:0] c);
    logic [DEF_W-1:0] sum;
    logic [DEF_W-1:0] carry;
    sum   = a ^ b ^ ~c;
    carry = ((a & b) | (a & ~c) | (b & ~c)) << 1;
    return signed'(prefix_add(sum, carry, 1'b1));
  endfunction

  // The tests near zero are made on sums offset by NEAR_BIAS, so that they
  // need no sign bits. Each test is value - count > level * GRANT_MAX, split
  // into multiples of GRANT_MAX and a remainder so that the count only comes
  // in at the end.
  function automatic logic [NUM_PEND-1:0] above_after_charge(input logic [NEAR_W:0] biased,
                                                             input logic [GCNT_W-1:0] count);
    logic [NEAR_W-LEVEL_W:0] value_high;
    logic [GCNT_W-LEVEL_W-1:0] count_high;
    logic low_above;
    logic [NUM_LEVEL-1:0] high_above;
    logic [NUM_LEVEL-1:0] high_equal;
    logic [NUM_PEND-1:0] above;
    value_high = biased[NEAR_W:LEVEL_W];
    count_high = count[GCNT_W-1:LEVEL_W];
    low_above  = biased[LEVEL_W-1:0] > count[LEVEL_W-1:0];
    for (int level = 0; level < NUM_LEVEL; level++) begin
      high_above[level] = value_high > (NEAR_W - LEVEL_W + 1)'(level + NEAR_BIAS / GRANT_MAX);
      high_equal[level] = value_high == (NEAR_W - LEVEL_W + 1)'(level + NEAR_BIAS / GRANT_MAX);
    end
    for (int level = 0; level < NUM_PEND; level++) begin
      above[level] = high_above[level+count_high] || (high_equal[level+count_high] && low_above);
    end
    return above;
  endfunction

  // one-hot count of the picks of a function still to be charged
  function automatic logic [NUM_PEND-1:0] pending_onehot(input logic a, input logic b,
                                                         input logic c);
    return {
      a && b && c,
      (a && b && !c) || (a && !b && c) || (!a && b && c),
      (a && !b && !c) || (!a && b && !c) || (!a && !b && c),
      !a && !b && !c
    };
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

  // Admin queue first, then round robin over the i/o queues after the mask.
  // The i/o requests keep the admin SQ, which matters only when the admin pick
  // wins, so the i/o grants need not wait for the admin lookup. Both i/o grants
  // are kept, so the indices can be encoded before the choice between them.
  function automatic queue_pick_t queue_pick(
      input logic [NUM_PQ-1:0] elig, input logic [NUM_PQ-1:0] owned, input logic [NUM_PQ-1:0] admin,
      input logic [NUM_PQ-1:0] mask);
    queue_pick_t              pick;
    logic        [NUM_PQ-1:0] io_req;
    logic        [NUM_PQ-1:0] io_masked;
    logic        [NUM_PQ-1:0] req_below;
    logic        [NUM_PQ-1:0] masked_below;
    io_req            = elig & owned;
    io_masked         = io_req & mask;
    req_below         = below(io_req);
    masked_below      = below(io_masked);
    pick.admin        = |(elig & owned & admin);
    pick.any          = |io_req;
    pick.masked       = |io_masked;
    pick.masked_grant = io_masked & ~masked_below;
    pick.first_grant  = io_req & ~req_below;
    // the queues after the lowest request are those after the grant
    pick.after        = pick.masked ? masked_below : req_below;
    pick.requests     = {io_req, io_masked, elig & owned & admin};
    if (pick.admin) begin
      pick.grant = admin;
    end else if (pick.masked) begin
      pick.grant = pick.masked_grant;
    end else begin
      pick.grant = pick.first_grant;
    end
    return pick;
  endfunction

  // The grant as one lowest set bit over the admin, masked and plain requests
  // and a fallback, in that order. The prefix runs over all four groups, so no
  // group's any signal is fanned out over the whole grant.
  function automatic logic [NUM_PQ-1:0] grant_of(input logic [3*NUM_PQ-1:0] requests,
                                                 input logic [NUM_PQ-1:0] fallback);
    logic [4*NUM_PQ-1:0] bits;
    logic [4*NUM_PQ-1:0] seen;
    logic [4*NUM_PQ-1:0] first;
    logic [  NUM_PQ-1:0] grant;
    bits = {fallback, requests};
    seen = bits << 1;
    for (int step = 1; step < 4 * NUM_PQ; step *= 2) begin
      seen |= seen << step;
    end
    first = bits & ~seen;
    grant = '0;
    for (int part = 0; part < 4; part++) begin
      grant |= first[part*NUM_PQ+:NUM_PQ];
    end
    return grant;
  endfunction

  // Functions in the pipeline are kept as one-hot copies, so the pending count
  // needs no index compare. A charge is always the grant of the pick before,
  // so its function is the pick register delayed by one cycle.

  // stay while the current function is eligible with a positive deficit
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      pending[f] = pending_onehot(fn_onehot_r[f], pick_valid_r && pick_onehot_r[f], charge_on_r[f]);
      ready[f] = i_fn_elig[f] && (|(above_r[f] & pending[f]));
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
  //
  // The tests, charge included, look no higher than NUM_LEVEL * GRANT_MAX, and
  // a deficit stays above DEFICIT_FLOOR. A deficit of NEAR_BIAS or more, or a
  // round amount of twice that or more, passes every test, so the sums for the
  // tests are taken on the low NEAR_W bits only.
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      charge_taken[f] = charge_taken_r[f];
      deficit_near[f] = {1'b0, !deficit_r[f][NEAR_W-1], deficit_r[f][NEAR_W-2:0]};
      deficit_far[f] = !deficit_r[f][DEF_W-1] && (|deficit_r[f][DEF_W-2:NEAR_W-1]);

      charge[f] = DEF_W'(signed'({1'b0, charge_taken[f]}));
      kept[f] = signed'(prefix_add(deficit_r[f], ~charge[f], 1'b1));
      kept_above[f] = above_after_charge(deficit_near[f], charge_taken[f]) |
          {NUM_PEND{deficit_far[f]}};

      for (int step = 0; step < NUM_SHIFT; step++) begin
        round_amount[f][step] = DEF_W'(signed'({1'b0, FILL_W'(i_fn_weight[f]) << step}));
        round_clear[f][step] = deficit_far[f] || (|round_amount[f][step][DEF_W-1:NEAR_W]);
        round_near[f][step] = deficit_near[f] + (NEAR_W + 1)'(round_amount[f][step][NEAR_W-1:0]);
        round_sum[f][step] = add_sub(deficit_r[f], round_amount[f][step], charge[f]);
        round_above[f][step] = above_after_charge(round_near[f][step], charge_taken[f]) |
            {NUM_PEND{round_clear[f][step]}};
        for (int level = 0; level < NUM_PEND; level++) begin
          amount_above[f][step][level] = round_amount[f][step] > DEF_W'(level * GRANT_MAX);
        end
        // a function with nothing waiting starts again from 0
        fits_nxt[f][step] = i_fn_wait[f] ? round_above[f][step] : amount_above[f][step];
        fits[f][step] = |(fits_r[f][step] & pending[f]);
      end
    end
    for (int step = 0; step < NUM_SHIFT; step++) begin
      all_fit[step] = 1'b1;
      for (int f = 0; f < NUM_FN; f++) begin
        all_fit[step] &= fits[f][step] || !i_fn_elig[f];
      end
    end
    // the lowest step that fits, else the last
    fit_below = all_fit << 1;
    for (int span = 1; span < NUM_SHIFT; span *= 2) begin
      fit_below |= fit_below << span;
    end
    for (int step = 0; step < NUM_SHIFT - 1; step++) begin
      shift_onehot[step] = all_fit[step] && !fit_below[step];
    end
    shift_onehot[NUM_SHIFT-1] = !fit_below[NUM_SHIFT-1];
    for (int f = 0; f < NUM_FN; f++) begin
      fill[f] = refill && !refill_r && !turn_frozen && !pick_dropped_r && i_fn_elig[f];
    end
  end

  // Every round sum has its own adder and the shift picks a finished sum. The
  // select is written as and-or of the one-hot shift to keep synthesis from
  // sharing one adder behind a mux.
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      round_pick[f] = '0;
      round_pick_above[f] = '0;
      for (int step = 0; step < NUM_SHIFT; step++) begin
        round_pick[f] |= round_sum[f][step] & {DEF_W{shift_onehot[step]}};
        round_pick_above[f] |= round_above[f][step] & {NUM_PEND{shift_onehot[step]}};
      end
      deficit_nxt[f] = fill[f] ? round_pick[f] : kept[f];
      above_nxt[f]   = fill[f] ? round_pick_above[f] : kept_above[f];
      if (!i_fn_wait[f]) begin
        deficit_nxt[f] = '0;
        above_nxt[f]   = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r      <= '{default: '0};
      above_r        <= '0;
      fits_r         <= '0;
      refill_r       <= 1'b0;
      charge_on_r    <= '0;
      charge_taken_r <= '0;
      cur_onehot_r   <= NUM_FN'(1);
      cur_r          <= '0;
      fn_valid_r     <= 1'b0;
      fn_r           <= '0;
      fn_onehot_r    <= '0;
    end else begin
      deficit_r <= deficit_nxt;
      above_r   <= above_nxt;
      fits_r    <= fits_nxt;
      refill_r  <= |fill;
      // each function's own copy of the charge, so that no wide net feeds the tests
      for (int f = 0; f < NUM_FN; f++) begin
        charge_on_r[f]    <= i_grant_fire && pick_onehot_r[f];
        charge_taken_r[f] <= (i_grant_fire && pick_onehot_r[f]) ? i_grant_count : '0;
      end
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
  assign admin_cq = i_sq_cq[admin_pq];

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

  // indices of both i/o grants, then the admin pick over them
  always_comb begin
    masked_pq = '0;
    masked_cq = '0;
    first_pq = '0;
    first_cq = '0;
    held_masked_pq = '0;
    held_masked_cq = '0;
    held_first_pq = '0;
    held_first_cq = '0;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      masked_pq |= pq_pick.masked_grant[pq] ? PQ_W'(pq) : '0;
      masked_cq |= pq_pick.masked_grant[pq] ? i_sq_cq[pq] : '0;
      first_pq |= pq_pick.first_grant[pq] ? PQ_W'(pq) : '0;
      first_cq |= pq_pick.first_grant[pq] ? i_sq_cq[pq] : '0;
      held_masked_pq |= held_pick.masked_grant[pq] ? PQ_W'(pq) : '0;
      held_masked_cq |= held_pick.masked_grant[pq] ? i_sq_cq[pq] : '0;
      held_first_pq |= held_pick.first_grant[pq] ? PQ_W'(pq) : '0;
      held_first_cq |= held_pick.first_grant[pq] ? i_sq_cq[pq] : '0;
    end

    pq_idx = pq_pick.masked ? masked_pq : first_pq;
    cq_idx = pq_pick.masked ? masked_cq : first_cq;
    if (pq_pick.admin) begin
      pq_idx = admin_pq;
      cq_idx = admin_cq;
    end

    // a held admin pick is the admin SQ registered with it
    held_pq_idx = held_pick.masked ? held_masked_pq : held_first_pq;
    held_cq_idx = held_pick.masked ? held_masked_cq : held_first_cq;
    if (held_pick.admin) begin
      held_pq_idx = pick_admin_pq_r;
      held_cq_idx = i_sq_cq[pick_admin_pq_r];
    end
  end

  // the grant register holds exactly one bit, so it is its own fallback
  assign pick_grant_new = grant_of(pq_pick.requests, NUM_PQ'(1));
  assign pick_grant_held = grant_of(held_pick.requests, pick_grant_r);

  // A legal pick waits while the fetch output is busy, so the next grant is
  // the one whose turn it is. A dropped pick puts the mask back. The drop is
  // seen a cycle late to keep the sizing off the mask's path, so the pick made
  // from the moved mask in that cycle is dropped too. The pick made in the
  // cycle after a hold comes from a function turn that has run one pick ahead,
  // and it is dropped as well.
  assign pick_valid = pick_valid_r && !pick_dropped_r;
  assign pick_hold = pick_valid && i_pick_hold;

  // each function's part of the mask marks the queues after its last winner
  always_comb begin
    rr_mask_new = rr_mask_r;
    if (pick_dropped_r) begin
      rr_mask_new = rr_restore_r;
    end else if (!replay_r && fn_valid_r && pq_pick.any && !pq_pick.admin) begin
      rr_mask_new = (rr_mask_r & ~own) | (pq_pick.after & own);
    end

    rr_mask_held = rr_mask_r;
    if (held_pick.any) begin
      rr_mask_held = held_pick.admin ? rr_before_r
          : (rr_before_r & ~held_own_r) | (held_pick.after & held_own_r);
    end
  end

  // the hold comes late from the fetch output, so it only picks the result
  assign rr_mask_nxt = pick_hold ? rr_mask_held : rr_mask_new;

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
      pick_grant_r        <= NUM_PQ'(1);
      pick_cq_r           <= '0;
      charge_live_r       <= 1'b0;
      charge_count_r      <= '0;
      pick_is_admin_r     <= 1'b0;
      pick_admin_pq_r     <= '0;
      pick_admin_onehot_r <= '0;
      pick_admin_select_r <= '0;
      pick_select_pq_r    <= '0;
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
        pick_grant_r    <= pick_grant_new;
        pick_cq_r       <= cq_idx;
        pick_is_admin_r <= pq_pick.admin;
      end else begin
        pick_grant_r <= pick_grant_held;
      end
      if (pick_hold && held_pick.any) begin
        pick_pq_r       <= held_pq_idx;
        pick_cq_r       <= held_cq_idx;
        pick_is_admin_r <= held_pick.admin;
      end
      // the admin SQ of the pick's function, looked up again while it is held
      if (!pick_hold) begin
        held_own_r          <= own;
        held_admin_onehot_r <= admin_onehot;
        pick_admin_pq_r     <= admin_pq;
        pick_admin_onehot_r <= admin_onehot;
        pick_admin_select_r <= (|(own & admin_onehot)) ? admin_onehot : '0;
        pick_select_pq_r    <= (|(own & admin_onehot)) ? admin_pq : '0;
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
  assign o_pick_onehot = pick_grant_r;
  assign o_admin_onehot = pick_admin_onehot_r;
  assign o_admin_select = pick_admin_select_r;
  assign o_admin_select_pq = pick_select_pq_r;

`ifndef SYNTHESIS
  logic deficit_low;
  logic deficit_high;

  always_comb begin
    deficit_low  = 1'b0;
    deficit_high = 1'b0;
    for (int f = 0; f < NUM_FN; f++) begin
      deficit_low |= deficit_r[f] < DEF_W'(DEFICIT_FLOOR);
      deficit_high |= deficit_r[f] >= DEF_W'(DEFICIT_CEILING);
    end
  end

  a_deficit_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !deficit_low);
  a_deficit_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !deficit_high);
  a_charge_per_function :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_on_r == (charge_onehot_r & {NUM_FN{charge_live_r}}));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pq_valid |-> $onehot(pq_pick.grant));
  a_held_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_hold && held_pick.any |-> $onehot(held_pick.grant));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(pick_grant_r));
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
