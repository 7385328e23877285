module sqs_dmq_props
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // engine handshakes
    input logic [NUM_ENG-1:0] i_qsc_req,
    input logic [NUM_ENG-1:0] i_qsc_ack,
    input logic [NUM_ENG-1:0] i_erst_req,
    input logic [NUM_ENG-1:0] i_erst_done,

    // taps
    input logic [NUM_ENG-1:0] i_tap_arvalid,
    input logic [NUM_ENG-1:0] i_tap_arready,
    input logic [NUM_ENG-1:0] i_tap_rvalid,
    input logic [NUM_ENG-1:0] i_tap_rready,
    input logic [NUM_ENG-1:0] i_tap_rlast,
    input logic [NUM_ENG-1:0] i_tap_awvalid,
    input logic [NUM_ENG-1:0] i_tap_awready,
    input logic [NUM_ENG-1:0] i_tap_wvalid,
    input logic [NUM_ENG-1:0] i_tap_wready,
    input logic [NUM_ENG-1:0] i_tap_wlast,
    input logic [NUM_ENG-1:0] i_tap_bvalid,
    input logic [NUM_ENG-1:0] i_tap_bready,

    // controller sequence
    input logic i_quiesce_all,
    input logic i_resetting,
    input logic i_reset_seq_done,

    // timeout events
    input logic             i_evt_qsc_timeout_valid,
    input logic [ENG_W-1:0] i_evt_qsc_timeout_eng,

    // single-engine reset
    input logic i_eng_rst_valid,
    input logic i_eng_rst_ready,
    input logic i_eng_rst_done,

    input logic [TIMEOUT_W-1:0] i_qsc_timeout
);

  localparam int BURST_W = 16;
`ifdef FORMAL
  localparam int WAIT_W = 6;
`else
  localparam int WAIT_W = TIMEOUT_W + 1;
`endif
  localparam int NUM_STAGES = 5;

  function automatic int stage_of(int e);
    if (e == ENG_FETCH) return 0;
    if (e < ENG_WR0) return 1;
    if (e < ENG_CQP) return 2;
    if (e == ENG_CQP) return 3;
    return 4;
  endfunction

  // bursts seen on each tap, up to the cycle before
  logic [NUM_ENG-1:0][BURST_W-1:0] rd_out_r;
  logic [NUM_ENG-1:0][BURST_W-1:0] wr_out_r;
  logic [NUM_ENG-1:0]              w_open_r;
  logic [NUM_ENG-1:0]              ar_take;
  logic [NUM_ENG-1:0]              r_take;
  logic [NUM_ENG-1:0]              r_end;
  logic [NUM_ENG-1:0]              aw_take;
  logic [NUM_ENG-1:0]              w_take;
  logic [NUM_ENG-1:0]              b_take;

  assign ar_take = i_tap_arvalid & i_tap_arready;
  assign r_take  = i_tap_rvalid & i_tap_rready;
  assign r_end   = r_take & i_tap_rlast;
  assign aw_take = i_tap_awvalid & i_tap_awready;
  assign w_take  = i_tap_wvalid & i_tap_wready;
  assign b_take  = i_tap_bvalid & i_tap_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
      wr_out_r <= '0;
      w_open_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENG; e++) begin
        rd_out_r[e] <= rd_out_r[e] + BURST_W'(ar_take[e]) - BURST_W'(r_end[e]);
        wr_out_r[e] <= wr_out_r[e] + BURST_W'(aw_take[e]) - BURST_W'(b_take[e]);
        if (w_take[e]) begin
          w_open_r[e] <= !i_tap_wlast[e];
        end
      end
    end
  end

  // history of the requests and acknowledges
  logic [NUM_ENG-1:0] qsc_q_r;
  logic [NUM_ENG-1:0] ack_q_r;
  logic [NUM_ENG-1:0] erst_q_r;
  logic [NUM_ENG-1:0] done_q_r;
  logic               quiesce_q_r;
  logic               quiesce_qq_r;
  logic               resetting_q_r;
  logic [NUM_ENG-1:0] qsc_rise;
  logic [NUM_ENG-1:0] erst_rise;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qsc_q_r       <= '0;
      ack_q_r       <= '0;
      erst_q_r      <= '0;
      done_q_r      <= '0;
      quiesce_q_r   <= 1'b0;
      quiesce_qq_r  <= 1'b0;
      resetting_q_r <= 1'b0;
    end else begin
      qsc_q_r       <= i_qsc_req;
      ack_q_r       <= i_qsc_ack;
      erst_q_r      <= i_erst_req;
      done_q_r      <= i_erst_done;
      quiesce_q_r   <= i_quiesce_all;
      quiesce_qq_r  <= quiesce_q_r;
      resetting_q_r <= i_resetting;
    end
  end

  assign qsc_rise  = i_qsc_req & ~qsc_q_r;
  assign erst_rise = i_erst_req & ~erst_q_r;

  // taps with no burst in flight and no open write burst
  logic [NUM_ENG-1:0] tap_clear;

  always_comb begin
    for (int e = 0; e < NUM_ENG; e++) begin
      tap_clear[e] = rd_out_r[e] == '0 && wr_out_r[e] == '0 && !w_open_r[e];
    end
  end

  // The controller reset is seen from the cycle after it starts, for as long
  // as i_resetting is high. A reset done counts for it only when it answers a
  // request that rose inside it.
  logic [NUM_ENG-1:0] seq_rose_r;
  logic [NUM_ENG-1:0] seq_done_r;
  logic [NUM_ENG-1:0] rose_now;
  logic [NUM_ENG-1:0] earlier_done;

  assign rose_now = seq_rose_r | (i_resetting ? erst_rise : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_resetting) begin
      seq_rose_r <= '0;
      seq_done_r <= '0;
    end else begin
      seq_rose_r <= rose_now;
      seq_done_r <= seq_done_r | (rose_now & i_erst_req & i_erst_done);
    end
  end

  // A timeout event of the sequence passes its stage from the next cycle. It
  // names an engine whose request is high after a reset timeout, which passes
  // the whole stage, and one with no request after a drain timeout, which
  // passes only the engines whose request has not risen. An event out of
  // stage order passes nothing.
  logic [NUM_STAGES-1:0] drain_timeout_r;
  logic [NUM_STAGES-1:0] reset_timeout_r;
  logic [   NUM_ENG-1:0] passed;
  logic [   NUM_ENG-1:0] seq_cleared;
  logic                  timeout_in_order;
  logic                  timeout_reset;
  int                    timeout_stage;

  always_comb begin
    timeout_in_order = 1'b0;
    timeout_reset = 1'b0;
    timeout_stage = 0;
    for (int e = 0; e < NUM_ENG; e++) begin
      if (int'(i_evt_qsc_timeout_eng) == e) begin
        timeout_in_order = i_evt_qsc_timeout_valid && resetting_q_r && earlier_done[e];
        timeout_reset = i_erst_req[e];
        timeout_stage = stage_of(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_resetting) begin
      drain_timeout_r <= '0;
      reset_timeout_r <= '0;
    end else if (timeout_in_order) begin
      if (timeout_reset) begin
        reset_timeout_r[timeout_stage] <= 1'b1;
      end else begin
        drain_timeout_r[timeout_stage] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENG; e++) begin
      passed[e] = reset_timeout_r[stage_of(e)] || (drain_timeout_r[stage_of(e)] && !rose_now[e]);
    end
  end

  assign seq_cleared = seq_done_r | passed;

  always_comb begin
    for (int e = 0; e < NUM_ENG; e++) begin
      earlier_done[e] = 1'b1;
      for (int other = 0; other < NUM_ENG; other++) begin
        if (stage_of(other) < stage_of(e) && !seq_cleared[other]) begin
          earlier_done[e] = 1'b0;
        end
      end
    end
  end

  // single-engine resets taken and not yet answered or abandoned
  logic one_take;
  logic one_live_r;

  assign one_take = i_eng_rst_valid && i_eng_rst_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_resetting) begin
      one_live_r <= 1'b0;
    end else if (one_take) begin
      one_live_r <= 1'b1;
    end else if (i_eng_rst_done) begin
      one_live_r <= 1'b0;
    end
  end

  // Cycles that one wait of a single-engine reset has lasted. A wait starts
  // at the take and at every change of a reset request, where the unit loads
  // its timer with the timeout of the cycle before. The count saturates, so
  // the formal build keeps it narrow.
  logic                 held;
  logic                 one_move;
  logic                 one_timeout_r;
  logic [   WAIT_W-1:0] one_wait;
  logic [   WAIT_W-1:0] one_wait_r;
  logic [TIMEOUT_W-1:0] one_limit;
  logic [TIMEOUT_W-1:0] one_limit_r;
  logic [TIMEOUT_W-1:0] timeout_q_r;

  assign held = i_quiesce_all || i_resetting;
  assign one_move = i_erst_req != erst_q_r;
  assign one_wait = one_move ? '0 : one_wait_r;
  assign one_limit = one_move ? timeout_q_r : one_limit_r;

  always_ff @(posedge i_clk) begin
    timeout_q_r <= i_qsc_timeout;
    one_limit_r <= one_take ? i_qsc_timeout : one_limit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || one_take || !one_live_r || held) begin
      one_wait_r <= '0;
    end else if (one_wait != '1) begin
      one_wait_r <= one_wait + 1'b1;
    end else begin
      one_wait_r <= one_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || one_take) begin
      one_timeout_r <= 1'b0;
    end else if (one_live_r && i_evt_qsc_timeout_valid) begin
      one_timeout_r <= 1'b1;
    end
  end

`ifdef FORMAL
  `include "fv_check.svh"

  // each check as one expression
  logic qsc_rerise_ok;
  logic erst_quiesced_ok;
  logic erst_idle_ok;
  logic erst_rerise_ok;
  logic seq_quiesce_ok;
  logic seq_order_ok;
  logic seq_done_ok;
  logic seq_release_ok;
  logic hold_no_reset_ok;
  logic one_quiesce_ok;
  logic one_take_ok;
  logic one_done_ok;
  logic one_bounded_ok;

  assign qsc_rerise_ok = (qsc_rise & ack_q_r) == '0;
  assign erst_quiesced_ok = (i_erst_req & ~i_qsc_req) == '0;
  assign erst_idle_ok = (erst_rise & ~tap_clear) == '0;
  assign erst_rerise_ok = (erst_rise & done_q_r) == '0;
  assign seq_quiesce_ok = !quiesce_q_r || (~i_qsc_req & ~(ack_q_r & ~qsc_q_r)) == '0;
  assign seq_order_ok = !i_resetting || (i_erst_req & ~(rose_now & earlier_done)) == '0;
  assign seq_done_ok = !i_reset_seq_done || (i_resetting && seq_cleared == '1);
  assign seq_release_ok = !(quiesce_qq_r && !quiesce_q_r) || (i_qsc_req == '0 && i_erst_req == '0);
  assign hold_no_reset_ok = !quiesce_q_r || resetting_q_r || erst_rise == '0;
  assign one_quiesce_ok = !one_take || !(i_quiesce_all || i_resetting);
  assign one_take_ok = !one_take || !one_live_r || i_eng_rst_done;
  assign one_done_ok = !i_eng_rst_done || one_live_r;
  assign one_bounded_ok = !one_live_r || held || one_timeout_r || i_evt_qsc_timeout_valid
      || i_eng_rst_done || TIMEOUT_W'(one_wait) <= one_limit;

  // engine handshakes
  `SQS_FV_CHECK(1, p_qsc_rerise, qsc_rerise_ok)
  `SQS_FV_CHECK(1, p_erst_quiesced, erst_quiesced_ok)
  `SQS_FV_CHECK(1, p_erst_idle, erst_idle_ok)
  `SQS_FV_CHECK(1, p_erst_rerise, erst_rerise_ok)

  // controller sequence
  `SQS_FV_CHECK(1, p_seq_quiesce, seq_quiesce_ok)
  `SQS_FV_CHECK(1, p_seq_order, seq_order_ok)
  `SQS_FV_CHECK(1, p_seq_done, seq_done_ok)
  `SQS_FV_CHECK(1, p_seq_release, seq_release_ok)
  `SQS_FV_CHECK(1, p_hold_no_reset, hold_no_reset_ok)

  // single-engine reset
  `SQS_FV_CHECK(1, p_one_quiesce, one_quiesce_ok)
  `SQS_FV_CHECK(1, p_one_take, one_take_ok)
  `SQS_FV_CHECK(1, p_one_done, one_done_ok)
  `SQS_FV_CHECK(1, p_one_bounded, one_bounded_ok)

`else

  // engine handshakes
  p_qsc_rerise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qsc_rise != '0 |-> (qsc_rise & ack_q_r) == '0);
  p_erst_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_erst_req & ~i_qsc_req) == '0);
  p_erst_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      erst_rise != '0 |-> (erst_rise & ~tap_clear) == '0);
  p_erst_rerise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      erst_rise != '0 |-> (erst_rise & done_q_r) == '0);

  // controller sequence
  p_seq_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiesce_q_r |-> (~i_qsc_req & ~(ack_q_r & ~qsc_q_r)) == '0);
  p_seq_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resetting |-> (i_erst_req & ~(rose_now & earlier_done)) == '0);
  p_seq_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reset_seq_done |-> i_resetting && seq_cleared == '1);
  p_seq_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiesce_qq_r && !quiesce_q_r |-> i_qsc_req == '0 && i_erst_req == '0);
  p_hold_no_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiesce_q_r && !resetting_q_r |-> erst_rise == '0);

  // single-engine reset
  p_one_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_take |-> !(i_quiesce_all || i_resetting));
  p_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_take |-> !one_live_r || i_eng_rst_done);
  p_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eng_rst_done |-> one_live_r);
  p_one_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_live_r && !held && !one_timeout_r && !i_evt_qsc_timeout_valid && !i_eng_rst_done
      |-> TIMEOUT_W'(one_wait) <= one_limit);

`endif

endmodule
