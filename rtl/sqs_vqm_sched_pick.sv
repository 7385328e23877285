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

    // pick kept waiting or taken by the sizing stage
    input logic i_pick_hold,
    input logic i_pick_taken,

    // pick for the sizing stage
    output logic            o_pick_valid,
    output logic [FN_W-1:0] o_pick_fn,
    output logic [PQ_W-1:0] o_pick_pq,
    output logic [PQ_W-1:0] o_pick_cq
);

  // Up to three picks of a function are in the pipeline before the first is
  // charged. Each is counted as a whole grant when deciding to stay, so a
  // deficit ends at -7 or above after a stay. A function picked right after a
  // refill may still overshoot to -39, which refills of up to 64 rounds cover.
  localparam int DEF_W = WEIGHT_W + 8;
  localparam int NUM_SHIFT = 7;
  localparam int SHIFT_W = 3;
  localparam int NEED_W = 7;
  localparam int NUM_PEND = 4;
  localparam int FILL_W = WEIGHT_W + NUM_SHIFT - 1;
  localparam logic [NEED_W-1:0] NEED_MAX = NEED_W'(63);

  // function pick
  logic signed [    DEF_W-1:0]                deficit_r        [NUM_FN];
  logic signed [    DEF_W-1:0]                deficit_nxt      [NUM_FN];
  logic        [   NUM_FN-1:0]                cur_onehot_r;
  logic        [     FN_W-1:0]                cur_r;
  logic        [   NUM_FN-1:0]                ready;
  logic        [   NUM_FN-1:0][          1:0] pending;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0] above_r;
  logic        [   NUM_FN-1:0][ NUM_PEND-1:0] above_nxt;
  logic        [  SHIFT_W-1:0]                shift_r;
  logic                                       stay;
  logic                                       refill;
  logic        [   NUM_FN-1:0]                arb_req;
  logic                                       arb_move;
  logic        [   NUM_FN-1:0]                arb_grant;
  logic        [     FN_W-1:0]                arb_idx;
  logic                                       arb_any;
  logic        [   NUM_FN-1:0][   NEED_W-1:0] need;
  logic        [   NUM_FN-1:0][NUM_SHIFT-1:0] fits;
  logic        [NUM_SHIFT-1:0]                all_fit;
  logic        [  SHIFT_W-1:0]                shift;
  logic        [   NUM_FN-1:0][   FILL_W-1:0] fill;
  logic                                       fn_valid_r;
  logic        [     FN_W-1:0]                fn_r;
  logic        [   NUM_FN-1:0]                fn_onehot_r;
  logic        [   NUM_FN-1:0]                pick_onehot_r;
  logic        [   NUM_FN-1:0]                charge_onehot_r;

  // function picks of the cycle before, made again after a hold
  logic                                       replay_r;
  logic                                       resume_r;
  logic                                       turn_frozen;
  logic                                       fn_valid_back_r;
  logic        [     FN_W-1:0]                fn_back_r;
  logic        [   NUM_FN-1:0]                fn_onehot_back_r;

  // queue pick
  logic        [   NUM_PQ-1:0]                own;
  logic        [     PQ_W-1:0]                admin_pq;
  logic        [   NUM_PQ-1:0]                admin_onehot;
  logic                                       admin_ok;
  logic        [   NUM_PQ-1:0]                io_req;
  logic        [   NUM_PQ-1:0]                io_masked;
  logic        [   NUM_PQ-1:0]                io_grant;
  logic        [   NUM_PQ-1:0]                io_req_below;
  logic        [   NUM_PQ-1:0]                io_masked_below;
  logic        [   NUM_PQ-1:0]                io_after;
  logic        [   NUM_PQ-1:0]                pq_grant;
  logic        [     PQ_W-1:0]                pq_idx;
  logic        [     PQ_W-1:0]                cq_idx;
  logic        [   NUM_PQ-1:0]                rr_mask_r;
  logic        [   NUM_PQ-1:0]                rr_mask_nxt;
  logic        [   NUM_PQ-1:0]                rr_before_r;
  logic        [   NUM_PQ-1:0]                rr_restore_r;
  logic                                       pq_valid;
  logic                                       pick_valid;
  logic                                       pick_hold;
  logic                                       pick_dropped_r;
  logic                                       pick_valid_r;
  logic        [     FN_W-1:0]                pick_fn_r;
  logic        [     PQ_W-1:0]                pick_pq_r;
  logic        [     PQ_W-1:0]                pick_cq_r;

  // bit n set when any bit below n is set, in log depth
  function automatic logic [NUM_PQ-1:0] below(input logic [NUM_PQ-1:0] bits);
    logic [NUM_PQ-1:0] seen;
    seen = bits << 1;
    for (int span = 1; span < NUM_PQ; span *= 2) begin
      seen |= seen << span;
    end
    return seen;
  endfunction

  // Functions in the pipeline are kept as one-hot copies, so the pending count
  // needs no index compare. A charge is always the grant of the pick before,
  // so its function is the pick register delayed by one cycle.

  // stay while the current function is eligible with a positive deficit
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      pending[f] = 2'(fn_onehot_r[f]) + 2'(pick_valid_r && pick_onehot_r[f])
          + 2'(i_charge_valid && charge_onehot_r[f]);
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

  // Rounds are added in batches: when no eligible function has a positive
  // deficit, each eligible one gets its weight times a power of two, the
  // smallest that made every eligible deficit positive in the cycle before.
  // Shares stay those of the weights, and a function that overshot by a whole
  // grant costs no idle cycles.
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      if (deficit_r[f] > 0) begin
        need[f] = '0;
      end else if (deficit_r[f] < -DEF_W'(signed'(32'(NEED_MAX)))) begin
        need[f] = NEED_MAX;
      end else begin
        need[f] = NEED_W'(-deficit_r[f]);
      end
      for (int step = 0; step < NUM_SHIFT; step++) begin
        fits[f][step] = (FILL_W'(i_fn_weight[f]) << step) > FILL_W'(need[f]);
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
      fill[f] = (refill && !turn_frozen && !pick_dropped_r && i_fn_elig[f]) ?
          FILL_W'(i_fn_weight[f]) << shift_r : '0;
    end
  end

  // deficits
  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      deficit_nxt[f] = deficit_r[f] + DEF_W'(signed'({1'b0, fill[f]}));
      if (i_charge_valid && charge_onehot_r[f]) begin
        deficit_nxt[f] -= DEF_W'(signed'({1'b0, i_charge_count}));
      end
      if (!i_fn_wait[f]) begin
        deficit_nxt[f] = '0;
      end
      for (int level = 0; level < NUM_PEND; level++) begin
        above_nxt[f][level] = deficit_nxt[f] > DEF_W'(level * GRANT_MAX);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r    <= '{default: '0};
      above_r      <= '0;
      shift_r      <= '0;
      cur_onehot_r <= NUM_FN'(1);
      cur_r        <= '0;
      fn_valid_r   <= 1'b0;
      fn_r         <= '0;
      fn_onehot_r  <= '0;
    end else begin
      deficit_r <= deficit_nxt;
      above_r   <= above_nxt;
      shift_r   <= shift;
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

  // admin queue first, then round robin over the i/o queues
  assign admin_ok = |(i_pq_elig & own & admin_onehot);
  assign io_req = i_pq_elig & own & ~admin_onehot;
  assign io_masked = io_req & rr_mask_r;
  assign io_req_below = below(io_req);
  assign io_masked_below = below(io_masked);
  assign io_grant = (|io_masked) ? io_masked & ~io_masked_below : io_req & ~io_req_below;
  // the queues after the lowest request are those after the grant
  assign io_after = (|io_masked) ? io_masked_below : io_req_below;
  assign pq_grant = admin_ok ? admin_onehot : io_grant;
  assign pq_valid = fn_valid_r && (admin_ok || (|io_req));

  always_comb begin
    pq_idx = '0;
    cq_idx = '0;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      pq_idx |= pq_grant[pq] ? PQ_W'(pq) : '0;
      cq_idx |= pq_grant[pq] ? i_sq_cq[pq] : '0;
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
    end else if (!pick_hold && !replay_r && fn_valid_r && !admin_ok && (|io_req)) begin
      rr_mask_nxt = (rr_mask_r & ~own) | (io_after & own);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r       <= '1;
      rr_before_r     <= '1;
      rr_restore_r    <= '1;
      pick_dropped_r  <= 1'b0;
      replay_r        <= 1'b0;
      resume_r        <= 1'b0;
      pick_valid_r    <= 1'b0;
      pick_fn_r       <= '0;
      pick_onehot_r   <= '0;
      charge_onehot_r <= '0;
      pick_pq_r       <= '0;
      pick_cq_r       <= '0;
    end else begin
      rr_mask_r       <= rr_mask_nxt;
      pick_dropped_r  <= pick_valid && !i_pick_hold && !i_pick_taken;
      replay_r        <= pick_hold && !replay_r;
      resume_r        <= replay_r;
      charge_onehot_r <= pick_onehot_r;
      if (!pick_hold) begin
        rr_before_r   <= rr_mask_r;
        rr_restore_r  <= rr_before_r;
        pick_valid_r  <= pq_valid && !pick_dropped_r && !replay_r;
        pick_fn_r     <= fn_r;
        pick_onehot_r <= fn_onehot_r;
        pick_pq_r     <= pq_idx;
        pick_cq_r     <= cq_idx;
      end
    end
  end

  assign o_pick_valid = pick_valid;
  assign o_pick_fn = pick_fn_r;
  assign o_pick_pq = pick_pq_r;
  assign o_pick_cq = pick_cq_r;

`ifndef SYNTHESIS
  logic deficit_low;

  always_comb begin
    deficit_low = 1'b0;
    for (int f = 0; f < NUM_FN; f++) begin
      deficit_low |= deficit_r[f] < -DEF_W'(signed'(32'(NEED_MAX)));
    end
  end

  a_deficit_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !deficit_low);
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pq_valid |-> $onehot(pq_grant));
  a_pick_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pq_valid |-> i_pq_owned[pq_idx] && i_pq_owner[pq_idx] == fn_r);
  a_charge_follows_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid |-> charge_onehot_r == NUM_FN'(1) << i_charge_fn);
  a_pick_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_hold |=> pick_valid_r && $stable({pick_fn_r, pick_pq_r, pick_cq_r}));
  a_stay_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stay |-> i_fn_elig[cur_r]);

  // function turn under holds and drops
  a_frozen_turn_stands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      turn_frozen && !pick_dropped_r |=> $stable(cur_onehot_r));
  a_held_picks_repeated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_hold && !replay_r |=> ##1 {fn_valid_r, fn_onehot_r} == $past({fn_valid_r, fn_onehot_r}, 2)
      ##1 ($past(pick_dropped_r) || {fn_valid_r, fn_onehot_r} == $past({fn_valid_r, fn_onehot_r}, 2)));
  a_drop_turn_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_dropped_r |=> cur_onehot_r == $past(charge_onehot_r) && !fn_valid_r);
  a_drop_offered_again :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_dropped_r ##1 (ready & cur_onehot_r) != '0 |=> fn_valid_r
      && fn_onehot_r == $past(cur_onehot_r));
`endif

endmodule
