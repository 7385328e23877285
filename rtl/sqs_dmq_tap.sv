module sqs_dmq_tap
  import sqs_pkg::*;
#(
    parameter bit TRACK_IDS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_arvalid,
    input logic                i_arready,
    input logic [AXI_ID_W-1:0] i_arid,
    input logic                i_rvalid,
    input logic                i_rready,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic                i_rlast,
    input logic                i_awvalid,
    input logic                i_awready,
    input logic [AXI_ID_W-1:0] i_awid,
    input logic                i_wvalid,
    input logic                i_wready,
    input logic                i_wlast,
    input logic                i_bvalid,
    input logic                i_bready,
    input logic [AXI_ID_W-1:0] i_bid,

    input  logic                i_query_valid,
    input  logic [AXI_ID_W-1:0] i_query_id,
    output logic                o_query_busy,

    output logic o_busy,
    output logic o_idle,
    output logic o_progress
);

  localparam int TRACK_IDX_W = $clog2(TRACK_DEPTH);
  localparam int TOTAL_W = OUTST_W + TRACK_IDX_W;

  // registered handshakes
  logic                ar_take_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic                r_take_r;
  logic                r_end_r;
  logic                aw_take_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic                w_take_r;
  logic                w_last_r;
  logic                b_take_r;

  logic                ar_take;
  logic                r_take;
  logic                aw_take;
  logic                w_take;
  logic                b_take;

  logic [ TOTAL_W-1:0] outstanding_r;
  logic [ TOTAL_W-1:0] outstanding_nxt;
  logic                w_open_r;
  logic                w_open_nxt;

  assign ar_take = i_arvalid && i_arready;
  assign r_take  = i_rvalid && i_rready;
  assign aw_take = i_awvalid && i_awready;
  assign w_take  = i_wvalid && i_wready;
  assign b_take  = i_bvalid && i_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_take_r <= 1'b0;
      r_take_r  <= 1'b0;
      r_end_r   <= 1'b0;
      aw_take_r <= 1'b0;
      w_take_r  <= 1'b0;
      w_last_r  <= 1'b0;
      b_take_r  <= 1'b0;
    end else begin
      ar_take_r <= ar_take;
      r_take_r  <= r_take;
      r_end_r   <= r_take && i_rlast;
      aw_take_r <= aw_take;
      w_take_r  <= w_take;
      w_last_r  <= w_take && i_wlast;
      b_take_r  <= b_take;
    end
  end

  always_ff @(posedge i_clk) begin
    ar_id_r <= i_arid;
    aw_id_r <= i_awid;
  end

  // burst counters
  always_comb begin
    outstanding_nxt = outstanding_r + TOTAL_W'(ar_take_r) + TOTAL_W'(aw_take_r)
        - TOTAL_W'(r_end_r) - TOTAL_W'(b_take_r);
    w_open_nxt = w_take_r ? !w_last_r : w_open_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      w_open_r      <= 1'b0;
    end else begin
      outstanding_r <= outstanding_nxt;
      w_open_r      <= w_open_nxt;
    end
  end

  // A handshake still in the input register, or one in this very cycle, keeps
  // the tap from looking idle, so that a reset is never raised on a burst
  // that has just started.
  assign o_busy = (outstanding_r != '0) || w_open_r;
  assign o_idle = !o_busy && !ar_take_r && !aw_take_r && !w_take_r
      && !ar_take && !aw_take && !w_take;
  assign o_progress = ar_take_r || r_take_r || aw_take_r || w_take_r || b_take_r;

  // id tracker
  // Each handshake is compared with the entries in the cycle it happens and
  // applied one cycle later. An entry made live in between (by the previous
  // cycle's AR or AW) is caught by comparing against that handshake's ID.
  if (TRACK_IDS) begin : g_track
    logic [TRACK_DEPTH-1:0]               valid_r;
    logic [TRACK_DEPTH-1:0]               valid_nxt;
    logic [TRACK_DEPTH-1:0][AXI_ID_W-1:0] id_r;
    logic [TRACK_DEPTH-1:0][AXI_ID_W-1:0] id_nxt;
    logic [TRACK_DEPTH-1:0][ OUTST_W-1:0] count_r;
    logic [TRACK_DEPTH-1:0][ OUTST_W-1:0] count_nxt;
    logic [TRACK_DEPTH-1:0][         1:0] count_up;
    logic [TRACK_DEPTH-1:0][         1:0] count_down;

    // compare stage
    logic [TRACK_DEPTH-1:0]               match_ar_r;
    logic [TRACK_DEPTH-1:0]               match_aw_r;
    logic [TRACK_DEPTH-1:0]               match_r_r;
    logic [TRACK_DEPTH-1:0]               match_b_r;
    logic [TRACK_DEPTH-1:0]               match_query_r;
    logic [            4:0]               after_ar_r;
    logic [            4:0]               after_aw_r;
    logic                                 same_id_r;
    logic                                 query_r;
    logic [TRACK_DEPTH-1:0]               born_ar_r;
    logic [TRACK_DEPTH-1:0]               born_aw_r;

    // update stage
    logic [TRACK_DEPTH-1:0]               hit_ar;
    logic [TRACK_DEPTH-1:0]               hit_aw;
    logic [TRACK_DEPTH-1:0]               hit_r;
    logic [TRACK_DEPTH-1:0]               hit_b;
    logic [TRACK_DEPTH-1:0]               hit_query;
    logic [TRACK_DEPTH-1:0]               free;
    logic [TRACK_DEPTH-1:0]               free_low;
    logic [TRACK_DEPTH-1:0]               free_high;
    logic [TRACK_DEPTH-1:0]               kept_empty;
    logic [TRACK_DEPTH-1:0]               alloc_ar;
    logic [TRACK_DEPTH-1:0]               alloc_aw;
    logic [TRACK_DEPTH-1:0]               born_ar;
    logic [TRACK_DEPTH-1:0]               born_aw;
    logic [TRACK_DEPTH-1:0]               query_busy;
    logic                                 ar_miss;
    logic                                 aw_miss;
    logic                                 shared_miss;

    function automatic logic [TRACK_DEPTH-1:0] lowest(logic [TRACK_DEPTH-1:0] bits);
      logic [TRACK_DEPTH-1:0] below;
      below = bits << 1;
      for (int shift = 1; shift < TRACK_DEPTH; shift = shift * 2) begin
        below = below | (below << shift);
      end
      return bits & ~below;
    endfunction

    function automatic logic [TRACK_DEPTH-1:0] highest(logic [TRACK_DEPTH-1:0] bits);
      logic [TRACK_DEPTH-1:0] above;
      above = bits >> 1;
      for (int shift = 1; shift < TRACK_DEPTH; shift = shift * 2) begin
        above = above | (above >> shift);
      end
      return bits & ~above;
    endfunction

    function automatic logic [TRACK_DEPTH-1:0] live_match(logic [AXI_ID_W-1:0] id);
      logic [TRACK_DEPTH-1:0] match;
      for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
        match[entry] = valid_r[entry] && (id_r[entry] == id);
      end
      return match;
    endfunction

    // after_ar_r and after_aw_r flag, for the AR, AW, R, B and query IDs in
    // that order, an ID equal to the AR or AW ID now in the update stage.
    always_ff @(posedge i_clk) begin
      match_ar_r <= live_match(i_arid);
      match_aw_r <= live_match(i_awid);
      match_r_r <= live_match(i_rid);
      match_b_r <= live_match(i_bid);
      match_query_r <= live_match(i_query_id);
      after_ar_r <= {
        i_query_id == ar_id_r,
        i_bid == ar_id_r,
        i_rid == ar_id_r,
        i_awid == ar_id_r,
        i_arid == ar_id_r
      };
      after_aw_r <= {
        i_query_id == aw_id_r,
        i_bid == aw_id_r,
        i_rid == aw_id_r,
        i_awid == aw_id_r,
        i_arid == aw_id_r
      };
      same_id_r <= i_arid == i_awid;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        query_r   <= 1'b0;
        born_ar_r <= '0;
        born_aw_r <= '0;
      end else begin
        query_r   <= i_query_valid;
        born_ar_r <= born_ar;
        born_aw_r <= born_aw;
      end
    end

    // hits, with the entries born in the previous update
    always_comb begin
      hit_ar = match_ar_r | (after_ar_r[0] ? born_ar_r : '0) | (after_aw_r[0] ? born_aw_r : '0);
      hit_aw = match_aw_r | (after_ar_r[1] ? born_ar_r : '0) | (after_aw_r[1] ? born_aw_r : '0);
      hit_r = match_r_r | (after_ar_r[2] ? born_ar_r : '0) | (after_aw_r[2] ? born_aw_r : '0);
      hit_b = match_b_r | (after_ar_r[3] ? born_ar_r : '0) | (after_aw_r[3] ? born_aw_r : '0);
      hit_query = match_query_r | (after_ar_r[4] ? born_ar_r : '0)
          | (after_aw_r[4] ? born_aw_r : '0);
    end

    // A just freed entry may be hit again by the ID it held, which brings it
    // back to life, so it is not handed to a new ID in that cycle.
    assign free = ~valid_r & ~(ar_take_r ? match_ar_r : '0) & ~(aw_take_r ? match_aw_r : '0);
    assign free_low = lowest(free);
    assign free_high = highest(free);

    assign ar_miss = ar_take_r && (hit_ar == '0);
    assign aw_miss = aw_take_r && (hit_aw == '0);
    assign shared_miss = ar_miss && aw_miss && same_id_r;

    // New IDs take the lowest free entry for AR and the highest for AW, so
    // that both picks are made in parallel.
    always_comb begin
      alloc_ar = ar_miss ? free_low : '0;
      alloc_aw = '0;
      if (aw_miss) begin
        alloc_aw = shared_miss ? free_low : free_high;
      end
    end

    // counts after this cycle's handshakes
    always_comb begin
      for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
        count_up[entry] = 2'(ar_take_r && hit_ar[entry]) + 2'(aw_take_r && hit_aw[entry]);
        count_down[entry] = 2'(r_end_r && hit_r[entry]) + 2'(b_take_r && hit_b[entry]);
        kept_empty[entry] = (count_r[entry][OUTST_W-1:2] == '0)
            && (3'(count_r[entry][1:0]) + 3'(count_up[entry]) == 3'(count_down[entry]));
        if (alloc_ar[entry] || alloc_aw[entry]) begin
          count_nxt[entry] = OUTST_W'(alloc_ar[entry]) + OUTST_W'(alloc_aw[entry]);
          valid_nxt[entry] = 1'b1;
        end else begin
          count_nxt[entry] = count_r[entry] + OUTST_W'(count_up[entry])
              - OUTST_W'(count_down[entry]);
          valid_nxt[entry] = !kept_empty[entry];
        end
        id_nxt[entry] = id_r[entry];
        if (alloc_ar[entry]) begin
          id_nxt[entry] = ar_id_r;
        end else if (alloc_aw[entry]) begin
          id_nxt[entry] = aw_id_r;
        end
        born_ar[entry] = !valid_r[entry] && (alloc_ar[entry] || (ar_take_r && hit_ar[entry]));
        born_aw[entry] = !valid_r[entry] && (alloc_aw[entry] || (aw_take_r && hit_aw[entry]));
        query_busy[entry] = hit_query[entry] && (count_r[entry] > OUTST_W'(count_down[entry]));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= '0;
        count_r <= '0;
      end else begin
        valid_r <= valid_nxt;
        count_r <= count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      id_r <= id_nxt;
    end

    assign o_query_busy = query_r && (query_busy != '0);

`ifndef SYNTHESIS
    logic [TOTAL_W-1:0] tracked_sum;
    logic               ids_unique;
    logic               counts_consistent;

    always_comb begin
      tracked_sum = '0;
      ids_unique = 1'b1;
      counts_consistent = 1'b1;
      for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
        tracked_sum += TOTAL_W'(count_r[entry]);
        if (valid_r[entry] != (count_r[entry] != '0)) begin
          counts_consistent = 1'b0;
        end
        for (int other = entry + 1; other < TRACK_DEPTH; other++) begin
          if (valid_r[entry] && valid_r[other] && id_r[entry] == id_r[other]) begin
            ids_unique = 1'b0;
          end
        end
      end
    end

    a_track_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ar_miss || aw_miss) |-> (free != '0)
        && (!(ar_miss && aw_miss && !shared_miss) || free_low != free_high));
    a_r_tracked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_end_r |-> (hit_r != '0));
    a_b_tracked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take_r |-> (hit_b != '0));
    a_ids_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ids_unique);
    a_counts_consistent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_consistent);
    a_sum_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_sum == outstanding_r);
`endif
  end else begin : g_no_track
    logic unused_ids;
    assign unused_ids   = ^{i_query_valid, i_query_id, i_rid, i_bid, ar_id_r, aw_id_r};
    assign o_query_busy = 1'b0;
  end

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      TOTAL_W'(r_end_r) + TOTAL_W'(b_take_r) <= outstanding_r + TOTAL_W'(ar_take_r)
      + TOTAL_W'(aw_take_r));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r != '1);
`endif

endmodule
