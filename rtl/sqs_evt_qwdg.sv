module sqs_evt_qwdg
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [    NUM_Q-1:0] i_live,
    input logic                 i_cpl_valid,
    input logic [    QID_W-1:0] i_cpl_sqid,
    input logic [TIMEOUT_W-1:0] i_timeout,

    output logic             o_evt_valid,
    output logic [QID_W-1:0] o_evt_sqid
);

  localparam logic [QID_W-1:0] LAST_QUEUE = QID_W'(NUM_Q - 1);
  localparam logic [TIMEOUT_W:0] SWEEP_CYCLES = (TIMEOUT_W + 1)'(NUM_Q);

  // settings
  logic                 enabled_r;
  logic [TIMEOUT_W-1:0] limit_r;

  // per queue flags
  logic [    NUM_Q-1:0] restart_r;
  logic [    NUM_Q-1:0] restart_nxt;
  logic [    NUM_Q-1:0] fired_r;
  logic [    NUM_Q-1:0] fired_nxt;
  logic [    NUM_Q-1:0] cpl_hit;

  // sweep
  logic [    QID_W-1:0] sweep_r;
  logic                 sweep_restart;
  logic                 visit_valid_r;
  logic [    QID_W-1:0] visit_sqid_r;
  logic                 visit_restart_r;

  // stall counts
  logic [TIMEOUT_W-1:0] count;
  logic [  TIMEOUT_W:0] count_sum;
  logic [TIMEOUT_W-1:0] count_nxt;
  logic                 visit_fired;
  logic                 hit;

  // the count of a queue grows by NUM_Q at each visit, so an event is due
  // once the count before the visit reaches the timeout less NUM_Q.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= 1'b0;
      limit_r   <= '0;
    end else begin
      enabled_r <= i_timeout != '0;
      limit_r <= ({1'b0, i_timeout} > SWEEP_CYCLES) ? i_timeout - SWEEP_CYCLES[TIMEOUT_W-1:0] : '0;
    end
  end

  // restart flags
  // a flag records a completion, an idle cycle or a disabled watchdog since
  // the last visit. Flags start set, so no count is read before it is written.
  always_comb begin
    for (int queue = 0; queue < NUM_Q; queue++) begin
      cpl_hit[queue] = i_cpl_valid && i_cpl_sqid == QID_W'(queue);
      if (sweep_r == QID_W'(queue)) begin
        restart_nxt[queue] = 1'b0;
      end else begin
        restart_nxt[queue] = restart_r[queue] || !i_live[queue] || cpl_hit[queue];
      end
    end
  end

  always_comb begin
    sweep_restart = !enabled_r;
    for (int queue = 0; queue < NUM_Q; queue++) begin
      if (sweep_r == QID_W'(queue)) begin
        sweep_restart |= restart_r[queue] || !i_live[queue] || cpl_hit[queue];
      end
    end
  end

  // sweep, one queue per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r     <= '1;
      sweep_r       <= '0;
      visit_valid_r <= 1'b0;
    end else begin
      restart_r     <= restart_nxt;
      sweep_r       <= (sweep_r == LAST_QUEUE) ? '0 : sweep_r + 1'b1;
      visit_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    visit_sqid_r    <= sweep_r;
    visit_restart_r <= sweep_restart;
  end

  // with NUM_Q at least 2, a count is written back before its next read.
  sqs_ram_1r1w #(
      .DEPTH(NUM_Q),
      .WIDTH(TIMEOUT_W)
  ) u_count (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (1'b1),
      .i_rd_addr(sweep_r),
      .o_rd_data(count),
      .i_wr_en  (visit_valid_r),
      .i_wr_addr(visit_sqid_r),
      .i_wr_data(count_nxt)
  );

  // visit
  always_comb begin
    visit_fired = 1'b0;
    for (int queue = 0; queue < NUM_Q; queue++) begin
      visit_fired |= fired_r[queue] && visit_sqid_r == QID_W'(queue);
    end
  end

  // Check the enable again at the visit. Its restart flag was sampled a cycle
  // before the limit, and a timeout just written to 0 would otherwise fire
  // every live queue against a limit of 0.
  assign hit = visit_valid_r && enabled_r && !visit_restart_r && !visit_fired && count >= limit_r;
  assign count_sum = {1'b0, count} + SWEEP_CYCLES;

  always_comb begin
    if (visit_restart_r) begin
      count_nxt = '0;
    end else if (count_sum[TIMEOUT_W]) begin
      count_nxt = '1;
    end else begin
      count_nxt = count_sum[TIMEOUT_W-1:0];
    end
  end

  always_comb begin
    fired_nxt = fired_r;
    for (int queue = 0; queue < NUM_Q; queue++) begin
      if (visit_valid_r && visit_sqid_r == QID_W'(queue)) begin
        fired_nxt[queue] = !visit_restart_r && (visit_fired || hit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fired_r     <= '0;
      o_evt_valid <= 1'b0;
    end else begin
      fired_r     <= fired_nxt;
      o_evt_valid <= hit;
    end
  end

  always_ff @(posedge i_clk) begin
    o_evt_sqid <= visit_sqid_r;
  end

`ifndef SYNTHESIS
  // reference count of the cycles without a completion while the queue has
  // live tags, against the timeout as the design samples it
  localparam int LATE_CYCLES = 2 * NUM_Q + 4;
  logic        [TIMEOUT_W-1:0] timeout_ref;
  logic        [TIMEOUT_W-1:0] timeout_ref_q;
  int unsigned                 settled_cycles;
  int unsigned                 quiet_cycles   [NUM_Q];

  always_ff @(posedge i_clk) begin
    timeout_ref   <= i_rst_n ? i_timeout : '0;
    timeout_ref_q <= timeout_ref;
    if (!i_rst_n || i_timeout != timeout_ref) begin
      settled_cycles <= 0;
    end else if (settled_cycles < LATE_CYCLES + 1) begin
      settled_cycles <= settled_cycles + 1;
    end
    for (int queue = 0; queue < NUM_Q; queue++) begin
      if (!i_rst_n || timeout_ref == '0 || !i_live[queue] || cpl_hit[queue]) begin
        quiet_cycles[queue] <= 0;
      end else if (quiet_cycles[queue] < 32'hffff_ffff) begin
        quiet_cycles[queue] <= quiet_cycles[queue] + 1;
      end
    end
  end

  a_event_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid |-> timeout_ref_q != '0 && quiet_cycles[o_evt_sqid] >= timeout_ref_q);
  for (genvar queue = 0; queue < NUM_Q; queue++) begin : g_check
    a_event_not_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        timeout_ref != '0 && settled_cycles > LATE_CYCLES
        && longint'(quiet_cycles[queue]) > longint'(timeout_ref) + longint'(LATE_CYCLES) |-> fired_r[queue]);
  end
  a_sweep_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(sweep_r) < NUM_Q);
  a_no_event_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enabled_r |-> !hit);
`endif

endmodule
