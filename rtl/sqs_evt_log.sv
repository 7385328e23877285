module sqs_evt_log
  import sqs_pkg::*;
#(
    parameter int NUM_IN   = 4,
    parameter int RECORD_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // events, each with the entry bits above its time stamp
    input logic [NUM_IN-1:0]               i_valid,
    input logic [NUM_IN-1:0][RECORD_W-1:0] i_record,

    // read port and counts
    input  logic [LOG_PTR_W-1:0] i_raddr,
    output logic [         63:0] o_rdata,
    output logic [  LOG_PTR_W:0] o_wptr,
    output logic [    CNT_W-1:0] o_lost_count,
    output logic                 o_logged,

    // the fields of the entry written while o_logged is high
    output logic [ RECORD_W-1:0] o_wr_record
);

  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int INDEX_W = (NUM_IN > 1) ? $clog2(NUM_IN) : 1;
  localparam int COUNT_W = $clog2(NUM_IN + 1);
  localparam int ENTRY_W = RECORD_W + TS_W;

  // queues keep only the low bits of the time stamp. The round robin reaches
  // every queue within NUM_IN cycles, so an entry is written at most twice that
  // plus the pipeline after its event, and the high bits are rebuilt then.
  localparam int STAMP_W = $clog2(QUEUE_DEPTH * NUM_IN + 8) + 1;
  localparam int QUEUE_W = RECORD_W + STAMP_W;

  if (STAMP_W >= TS_W || ENTRY_W > 64) begin : g_size_check
    $error("sqs_evt_log: %0d inputs of %0d bits do not fit the entry", NUM_IN, RECORD_W);
  end

  // time stamp
  logic [         TS_W-1:0]              time_r;
  logic [      STAMP_W-1:0]              stamp_now;

  // queues
  logic [       NUM_IN-1:0]              push_ready;
  logic [       NUM_IN-1:0]              head_valid;
  logic [       NUM_IN-1:0][QUEUE_W-1:0] head;
  logic [       NUM_IN-1:0]              lost;
  logic [QUEUE_COUNT_W-1:0]              unused_count     [   NUM_IN];

  // writer
  logic [       NUM_IN-1:0]              grant;
  logic [      INDEX_W-1:0]              unused_grant_idx;
  logic [      QUEUE_W-1:0]              head_granted;
  logic                                  grant_any;
  logic                                  write_valid_r;
  logic [      QUEUE_W-1:0]              write_data_r;
  logic [      STAMP_W-1:0]              write_stamp_low;
  logic                                  write_borrow;
  logic [         TS_W-1:0]              write_stamp;
  logic [      LOG_PTR_W:0]              wptr_r;
  logic                                  wrapped_r;
  logic [      ENTRY_W-1:0]              entry_r          [LOG_DEPTH];

  // lost entries
  logic [      COUNT_W-1:0]              lost_now;
  logic [      COUNT_W-1:0]              lost_now_r;
  logic [        CNT_W-1:0]              lost_count_r;

  // an event is stamped with the counter of the cycle before it reaches its
  // queue, which is the cycle its source flagged it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  assign stamp_now = time_r[STAMP_W-1:0] - 1'b1;

  // per source queues
  for (genvar index = 0; index < NUM_IN; index++) begin : g_queue
    sqs_fifo #(
        .WIDTH(QUEUE_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(i_valid[index]),
        .o_push_ready(push_ready[index]),
        .i_push_data ({i_record[index], stamp_now}),
        .o_pop_valid (head_valid[index]),
        .i_pop_ready (grant[index]),
        .o_pop_data  (head[index]),
        .o_count     (unused_count[index])
    );
  end

  assign lost = i_valid & ~push_ready;

  // writer
  sqs_rr_arb #(
      .N(NUM_IN)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (head_valid),
      .i_advance  (1'b1),
      .o_grant    (grant),
      .o_grant_idx(unused_grant_idx),
      .o_any      (grant_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= grant_any;
    end
  end

  always_comb begin
    head_granted = '0;
    for (int index = 0; index < NUM_IN; index++) begin
      head_granted |= {QUEUE_W{grant[index]}} & head[index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_any) begin
      write_data_r <= head_granted;
    end
  end

  // rebuild the stamp
  assign write_stamp_low = write_data_r[STAMP_W-1:0];
  assign write_borrow = write_stamp_low > time_r[STAMP_W-1:0];
  assign write_stamp = {time_r[TS_W-1:STAMP_W] - (TS_W - STAMP_W)'(write_borrow), write_stamp_low};

  // entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r    <= '0;
      wrapped_r <= 1'b0;
    end else if (write_valid_r) begin
      wptr_r    <= wptr_r + 1'b1;
      wrapped_r <= wrapped_r || wptr_r[LOG_PTR_W-1:0] == '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_valid_r) begin
      entry_r[wptr_r[LOG_PTR_W-1:0]] <= {write_data_r[QUEUE_W-1:STAMP_W], write_stamp};
    end
  end

  // entries not yet written read as 0
  always_comb begin
    o_rdata = '0;
    if (wrapped_r || i_raddr < wptr_r[LOG_PTR_W-1:0]) begin
      o_rdata = 64'(entry_r[i_raddr]);
    end
  end

  // lost entries
  always_comb begin
    lost_now = '0;
    for (int index = 0; index < NUM_IN; index++) begin
      lost_now += COUNT_W'(lost[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_now_r   <= '0;
      lost_count_r <= '0;
    end else begin
      lost_now_r   <= lost_now;
      lost_count_r <= lost_count_r + CNT_W'(lost_now_r);
    end
  end

  assign o_wptr       = wptr_r;
  assign o_lost_count = lost_count_r;
  assign o_logged     = write_valid_r;
  assign o_wr_record  = write_data_r[QUEUE_W-1:STAMP_W];

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_grant_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~head_valid) == '0);
  a_logged_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_logged |=> o_wptr == $past(
      o_wptr
  ) + 1'b1);
`endif

endmodule
