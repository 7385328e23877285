module sqs_vqm_scan
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // vfs asking for a look at their range
    input logic [NUM_VF-1:0]               i_req,
    input logic [NUM_VF-1:0][    PQ_W-1:0] i_base,
    input logic [NUM_VF-1:0][PQ_CNT_W-1:0] i_count,
    input logic [NUM_VF-1:0][PQ_CNT_W-1:0] i_cursor,
    input logic [NUM_VF-1:0]               i_walk,
    input logic [NUM_VF-1:0]               i_use_cq,
    input logic [NUM_VF-1:0]               i_drained,
    input logic [NUM_VF-1:0]               i_settled,

    // queues and their owners
    input logic [NUM_PQ-1:0]           i_sq_live,
    input logic [NUM_PQ-1:0]           i_cq_live,
    input logic [NUM_PQ-1:0]           i_cq_busy,
    input logic [NUM_PQ-1:0][FN_W-1:0] i_pq_owner,
    input logic [NUM_PQ-1:0]           i_pq_owned,

    // vf taken for a look, and the result three cycles later
    output logic [NUM_VF-1:0] o_sel,
    output logic              o_valid,
    output logic [  VF_W-1:0] o_vf,
    output logic              o_pick_valid,
    output logic [  PQ_W-1:0] o_pick,
    output logic              o_sq_any,
    output logic              o_cq_any,
    output logic              o_busy_any,
    output logic              o_drained,

    // every vf at once, two cycles late
    output logic [NUM_VF-1:0] o_vf_sq_any,
    output logic [NUM_VF-1:0] o_vf_cq_any,
    output logic [NUM_VF-1:0] o_vf_busy,
    output logic [NUM_VF-1:0] o_vf_drained,
    output logic [NUM_VF-1:0] o_vf_settled
);

  localparam int END_W = PQ_CNT_W + 1;
  localparam int GROUP = 16;
  localparam int NUM_GROUP = (NUM_PQ + GROUP - 1) / GROUP;

  // select
  logic [  NUM_VF-1:0] busy_r;
  logic [  NUM_VF-1:0] busy_nxt;
  logic [  NUM_VF-1:0] req;
  logic [  NUM_VF-1:0] mask_turn_r;
  logic [  NUM_VF-1:0] open_grant;
  logic [  NUM_VF-1:0] grant;
  logic [    VF_W-1:0] grant_idx;
  logic                grant_any;
  logic                sel_valid_r;
  logic [  NUM_VF-1:0] sel_r;
  logic [    VF_W-1:0] sel_idx_r;

  // range mask
  logic [    PQ_W-1:0] sel_base;
  logic [PQ_CNT_W-1:0] sel_count;
  logic [PQ_CNT_W-1:0] sel_cursor;
  logic                sel_walk;
  logic                sel_use_cq;
  logic [PQ_CNT_W-1:0] range_lo;
  logic [   END_W-1:0] range_hi;
  logic [  NUM_PQ-1:0] range;
  logic                mask_valid_r;
  logic [  NUM_PQ-1:0] mask_r;
  logic [  NUM_VF-1:0] mask_sel_r;
  logic [    VF_W-1:0] mask_idx_r;
  logic [  NUM_PQ-1:0] mask_sq_r;
  logic [  NUM_PQ-1:0] mask_cq_r;

  // reduce
  logic [  NUM_PQ-1:0] sq_in;
  logic [  NUM_PQ-1:0] cq_in;
  logic [  NUM_PQ-1:0] walk_in;
  logic [  NUM_PQ-1:0] below;
  logic [  NUM_PQ-1:0] first;
  logic [    PQ_W-1:0] first_idx;
  logic                res_valid_r;
  logic [    VF_W-1:0] res_vf_r;
  logic                res_pick_valid_r;
  logic [    PQ_W-1:0] res_pick_r;
  logic                res_sq_any_r;
  logic                res_cq_any_r;
  logic                res_busy_any_r;
  logic                res_drained_r;

  // set where any lower bit is set, in log depth
  function automatic logic [NUM_VF-1:0] below_any(logic [NUM_VF-1:0] bits);
    logic [NUM_VF-1:0] lower;
    lower = '0;
    for (int vf = 1; vf < NUM_VF; vf++) begin
      lower[vf] = bits[vf-1];
    end
    for (int shift = 1; shift < NUM_VF; shift *= 2) begin
      lower |= lower << shift;
    end
    return lower;
  endfunction

  // lowest request above the last winner, else the lowest request
  function automatic logic [NUM_VF-1:0] rr_grant(logic [NUM_VF-1:0] bits, logic [NUM_VF-1:0] mask);
    logic [2*NUM_VF-1:0] both;
    logic [2*NUM_VF-1:0] lower;
    both  = {bits, bits & mask};
    lower = '0;
    for (int idx = 1; idx < 2 * NUM_VF; idx++) begin
      lower[idx] = both[idx-1];
    end
    for (int shift = 1; shift < 2 * NUM_VF; shift *= 2) begin
      lower |= lower << shift;
    end
    both &= ~lower;
    return both[NUM_VF-1:0] | both[2*NUM_VF-1:NUM_VF];
  endfunction

  // One look per vf at a time, round robin. The kill is applied to the grant
  // alone because it comes late, and the turn moves on only with a grant.
  assign req = i_req & ~busy_r;
  assign open_grant = rr_grant(req, mask_turn_r);
  assign grant = open_grant & {NUM_VF{!i_kill}};
  assign grant_any = |req && !i_kill;

  always_comb begin
    grant_idx = '0;
    for (int vf = 0; vf < NUM_VF; vf++) begin
      grant_idx |= grant[vf] ? VF_W'(unsigned'(vf)) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_turn_r <= '1;
    end else if (grant_any) begin
      mask_turn_r <= below_any(open_grant);
    end
  end

  always_comb begin
    busy_nxt = busy_r | grant;
    if (res_valid_r) begin
      busy_nxt[res_vf_r] = 1'b0;
    end
    if (i_kill) begin
      busy_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      sel_valid_r  <= 1'b0;
      mask_valid_r <= 1'b0;
      res_valid_r  <= 1'b0;
    end else begin
      busy_r       <= busy_nxt;
      sel_valid_r  <= grant_any;
      mask_valid_r <= sel_valid_r && !i_kill;
      res_valid_r  <= mask_valid_r && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_r     <= grant;
    sel_idx_r <= grant_idx;
  end

  // range of the selected vf, from its cursor while it walks
  always_comb begin
    sel_base   = '0;
    sel_count  = '0;
    sel_cursor = '0;
    sel_walk   = 1'b0;
    sel_use_cq = 1'b0;
    for (int vf = 0; vf < NUM_VF; vf++) begin
      sel_base |= sel_r[vf] ? i_base[vf] : '0;
      sel_count |= sel_r[vf] ? i_count[vf] : '0;
      sel_cursor |= sel_r[vf] ? i_cursor[vf] : '0;
      sel_walk |= sel_r[vf] && i_walk[vf];
      sel_use_cq |= sel_r[vf] && i_use_cq[vf];
    end
    range_lo = '0;
    range_lo[PQ_W-1:0] = sel_base;
    if (sel_walk) begin
      range_lo = sel_cursor;
    end
    range_hi = END_W'(sel_base) + END_W'(sel_count);
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      range[pq] = 32'(range_lo) <= unsigned'(pq) && unsigned'(pq) < 32'(range_hi);
    end
  end

  // The walked kind is applied to the range ahead of the register, because
  // behind it the kind would fan out to every queue in front of the encoder.
  always_ff @(posedge i_clk) begin
    mask_r     <= range;
    mask_sq_r  <= range & {NUM_PQ{!sel_use_cq}};
    mask_cq_r  <= range & {NUM_PQ{sel_use_cq}};
    mask_sel_r <= sel_r;
    mask_idx_r <= sel_idx_r;
  end

  // lowest live queue of the range, and what is left in it
  assign sq_in   = i_sq_live & mask_r;
  assign cq_in   = i_cq_live & mask_r;
  assign walk_in = (i_sq_live & mask_sq_r) | (i_cq_live & mask_cq_r);

  always_comb begin
    below = walk_in;
    for (int shift = 1; shift < NUM_PQ; shift *= 2) begin
      below |= below << shift;
    end
    first     = walk_in & ~(below << 1);
    first_idx = '0;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      first_idx |= first[pq] ? PQ_W'(unsigned'(pq)) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    res_vf_r         <= mask_idx_r;
    res_pick_valid_r <= |walk_in;
    res_pick_r       <= first_idx;
    res_sq_any_r     <= |sq_in;
    res_cq_any_r     <= |cq_in;
    res_busy_any_r   <= |(i_cq_busy & mask_r);
    res_drained_r    <= |(i_drained & mask_sel_r);
  end

  // Every vf also gets its flags from the owner of each queue, reduced in
  // groups of queues and then across groups, so that its waits end a fixed
  // number of cycles after the queues do whatever the number of vfs.
  for (genvar vf = 0; vf < NUM_VF; vf++) begin : g_vf_flags
    logic [NUM_GROUP-1:0] part_sq;
    logic [NUM_GROUP-1:0] part_cq;
    logic [NUM_GROUP-1:0] part_cq_busy;
    logic [NUM_GROUP-1:0] part_sq_r;
    logic [NUM_GROUP-1:0] part_cq_r;
    logic [NUM_GROUP-1:0] part_cq_busy_r;
    logic                 part_drained_r;
    logic                 part_settled_r;
    logic                 sq_any_r;
    logic                 cq_any_r;
    logic                 cq_busy_r;
    logic                 drained_r;
    logic                 settled_r;

    always_comb begin
      part_sq = '0;
      part_cq = '0;
      part_cq_busy = '0;
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        if (i_pq_owned[pq] && i_pq_owner[pq] == FN_W'(vf + 1)) begin
          part_sq[pq/GROUP] |= i_sq_live[pq];
          part_cq[pq/GROUP] |= i_cq_live[pq];
          part_cq_busy[pq/GROUP] |= i_cq_busy[pq];
        end
      end
    end

    // a snapshot taken together, reset to waiting
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        part_sq_r      <= '1;
        part_cq_r      <= '1;
        part_cq_busy_r <= '1;
        part_drained_r <= 1'b0;
        part_settled_r <= 1'b0;
        sq_any_r       <= 1'b1;
        cq_any_r       <= 1'b1;
        cq_busy_r      <= 1'b1;
        drained_r      <= 1'b0;
        settled_r      <= 1'b0;
      end else begin
        part_sq_r      <= part_sq;
        part_cq_r      <= part_cq;
        part_cq_busy_r <= part_cq_busy;
        part_drained_r <= i_drained[vf];
        part_settled_r <= i_settled[vf];
        sq_any_r       <= |part_sq_r;
        cq_any_r       <= |part_cq_r;
        cq_busy_r      <= |part_cq_busy_r;
        drained_r      <= part_drained_r;
        settled_r      <= part_settled_r;
      end
    end

    assign o_vf_sq_any[vf]  = sq_any_r;
    assign o_vf_cq_any[vf]  = cq_any_r;
    assign o_vf_busy[vf]    = cq_busy_r;
    assign o_vf_drained[vf] = drained_r;
    assign o_vf_settled[vf] = settled_r;
  end

  assign o_sel        = grant;
  assign o_valid      = res_valid_r;
  assign o_vf         = res_vf_r;
  assign o_pick_valid = res_pick_valid_r;
  assign o_pick       = res_pick_r;
  assign o_sq_any     = res_sq_any_r;
  assign o_cq_any     = res_cq_any_r;
  assign o_busy_any   = res_busy_any_r;
  assign o_drained    = res_drained_r;

`ifndef SYNTHESIS
  logic [  NUM_VF-1:0] range_sq_any;
  logic [  NUM_VF-1:0] range_cq_any;
  logic [  NUM_VF-1:0] range_busy_any;
  logic [3*NUM_VF-1:0] range_flags;
  logic [3*NUM_VF-1:0] vf_flags;
  logic [         1:0] run_r;

  assign range_flags = {range_sq_any, range_cq_any, range_busy_any};
  assign vf_flags    = {o_vf_sq_any, o_vf_cq_any, o_vf_busy};

  // edges since reset, two at most
  always_ff @(posedge i_clk) begin
    run_r <= i_rst_n ? {run_r[0], 1'b1} : 2'b00;
  end

  always_comb begin
    range_sq_any   = '0;
    range_cq_any   = '0;
    range_busy_any = '0;
    for (int vf = 0; vf < NUM_VF; vf++) begin
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        if (32'(i_base[vf]) <= unsigned'(pq) && unsigned'(pq) < 32'(i_base[vf]) + 32'(i_count[vf]))
        begin
          range_sq_any[vf] |= i_sq_live[pq];
          range_cq_any[vf] |= i_cq_live[pq];
          range_busy_any[vf] |= i_cq_busy[pq];
        end
      end
    end
  end

  a_vf_flags_of_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r[1] |-> vf_flags == $past(
      range_flags, 2
  ));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      grant
  ) && (grant & ~i_req) == '0 && grant_any == (grant != '0));
  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r |-> $onehot(sel_r));
  a_one_look_per_vf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & busy_r) == '0);
  a_result_was_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> busy_r[o_vf]);
  a_pick_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mask_valid_r && |walk_in |-> mask_r[first_idx] && walk_in[first_idx]);
`endif

endmodule
