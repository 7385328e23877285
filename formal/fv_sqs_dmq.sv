module fv_sqs_dmq
  import sqs_pkg::*;
#(
    localparam int FV_TIMEOUT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_ENG-1:0] i_qsc_ack,
    input logic [NUM_ENG-1:0] i_erst_done,

    input logic [NUM_ENG-1:0]               i_tap_arvalid,
    input logic [NUM_ENG-1:0]               i_tap_arready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_arid,
    input logic [NUM_ENG-1:0]               i_tap_rvalid,
    input logic [NUM_ENG-1:0]               i_tap_rready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_rid,
    input logic [NUM_ENG-1:0]               i_tap_rlast,
    input logic [NUM_ENG-1:0]               i_tap_awvalid,
    input logic [NUM_ENG-1:0]               i_tap_awready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_awid,
    input logic [NUM_ENG-1:0]               i_tap_wvalid,
    input logic [NUM_ENG-1:0]               i_tap_wready,
    input logic [NUM_ENG-1:0]               i_tap_wlast,
    input logic [NUM_ENG-1:0]               i_tap_bvalid,
    input logic [NUM_ENG-1:0]               i_tap_bready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_bid,

    input logic [NUM_DE-1:0]            i_edone_valid,
    input logic [NUM_DE-1:0]            i_edone_ready,
    input logic [NUM_DE-1:0][TAG_W-1:0] i_edone_tag,
    input logic [NUM_DE-1:0][GEN_W-1:0] i_edone_gen,

    input logic i_quiesce_all,
    input logic i_resetting,
    input logic i_reset_seq,
    input logic i_fatal,

    input logic            i_eng_rst_valid,
    input logic [DE_W-1:0] i_eng_rst_de,

    input logic [FV_TIMEOUT_W-1:0] i_qsc_timeout
);

  // bursts in flight per direction and engine
  localparam int BURST_MAX = 3;

  logic [NUM_ENG-1:0] qsc_req;
  logic [NUM_ENG-1:0] erst_req;
  logic               reset_seq_done;
  logic               eng_rst_ready;
  logic               eng_rst_done;
  logic               timeout_valid;
  logic [  ENG_W-1:0] timeout_eng;

  sqs_dmq u_dmq (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .o_qsc_req              (qsc_req),
      .i_qsc_ack              (i_qsc_ack),
      .o_erst_req             (erst_req),
      .i_erst_done            (i_erst_done),
      .i_tap_arvalid          (i_tap_arvalid),
      .i_tap_arready          (i_tap_arready),
      .i_tap_arid             (i_tap_arid),
      .i_tap_rvalid           (i_tap_rvalid),
      .i_tap_rready           (i_tap_rready),
      .i_tap_rid              (i_tap_rid),
      .i_tap_rlast            (i_tap_rlast),
      .i_tap_awvalid          (i_tap_awvalid),
      .i_tap_awready          (i_tap_awready),
      .i_tap_awid             (i_tap_awid),
      .i_tap_wvalid           (i_tap_wvalid),
      .i_tap_wready           (i_tap_wready),
      .i_tap_wlast            (i_tap_wlast),
      .i_tap_bvalid           (i_tap_bvalid),
      .i_tap_bready           (i_tap_bready),
      .i_tap_bid              (i_tap_bid),
      .i_edone_valid          (i_edone_valid),
      .i_edone_ready          (i_edone_ready),
      .i_edone_tag            (i_edone_tag),
      .i_edone_gen            (i_edone_gen),
      .i_quiesce_all          (i_quiesce_all),
      .i_resetting            (i_resetting),
      .i_reset_seq            (i_reset_seq),
      .i_fatal                (i_fatal),
      .o_reset_seq_done       (reset_seq_done),
      .o_all_drained          (),
      .i_eng_rst_valid        (i_eng_rst_valid),
      .o_eng_rst_ready        (eng_rst_ready),
      .i_eng_rst_de           (i_eng_rst_de),
      .o_eng_rst_done         (eng_rst_done),
      .o_de_hold              (),
      .i_qsc_timeout          (TIMEOUT_W'(i_qsc_timeout)),
      .o_eng_busy             (),
      .o_eng_progress         (),
      .o_evt_qsc_timeout_valid(timeout_valid),
      .o_evt_qsc_timeout_eng  (timeout_eng),
      .o_evt_done_busy_valid  (),
      .o_evt_done_busy_pend   (),
      .o_evt_done_busy_de     (),
      .o_evt_done_busy_tag    (),
      .o_evt_done_busy_gen    ()
  );

  // start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // engines answer four-phase: an acknowledge rises only on a request seen
  // in the cycle before and holds while that request stays high
  logic [NUM_ENG-1:0] qsc_req_q_r;
  logic [NUM_ENG-1:0] erst_req_q_r;
  logic [NUM_ENG-1:0] ack_q_r;
  logic [NUM_ENG-1:0] done_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qsc_req_q_r  <= '0;
      erst_req_q_r <= '0;
      ack_q_r      <= '0;
      done_q_r     <= '0;
    end else begin
      qsc_req_q_r  <= qsc_req;
      erst_req_q_r <= erst_req;
      ack_q_r      <= i_qsc_ack;
      done_q_r     <= i_erst_done;
    end
  end

  a_ack_rise :
  assume property (@(posedge i_clk) !i_rst_n || (i_qsc_ack & ~ack_q_r & ~qsc_req_q_r) == '0);
  a_ack_hold :
  assume property (@(posedge i_clk) !i_rst_n || (ack_q_r & qsc_req_q_r & ~i_qsc_ack) == '0);
  a_done_rise :
  assume property (@(posedge i_clk) !i_rst_n || (i_erst_done & ~done_q_r & ~erst_req_q_r) == '0);
  a_done_hold :
  assume property (@(posedge i_clk) !i_rst_n || (done_q_r & erst_req_q_r & ~i_erst_done) == '0);

  // AXI on the taps: a read beat or a write response only for a burst in
  // flight, and at most BURST_MAX bursts per direction
  logic [NUM_ENG-1:0] tap_ok;

  always_comb begin
    for (int e = 0; e < NUM_ENG; e++) begin
      tap_ok[e] = (!(i_tap_rvalid[e] && i_tap_rready[e]) || u_dmq.u_props.rd_out_r[e] != '0)
          && (!(i_tap_bvalid[e] && i_tap_bready[e]) || u_dmq.u_props.wr_out_r[e] != '0)
          && (!(i_tap_arvalid[e] && i_tap_arready[e]) || u_dmq.u_props.rd_out_r[e] < BURST_MAX)
          && (!(i_tap_awvalid[e] && i_tap_awready[e]) || u_dmq.u_props.wr_out_r[e] < BURST_MAX);
    end
  end

  a_tap :
  assume property (@(posedge i_clk) !i_rst_n || tap_ok == '1);

  // A controller reset holds i_resetting from the cycle after it starts and
  // pulses the sequence start once, in the cycle after that, with every
  // quiesce high. The quiesce falls only after the sequence has reported done,
  // and i_resetting only after the quiesce.
  logic resetting_q_r;
  logic seq_started_r;
  logic seq_done_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resetting_q_r <= 1'b0;
    end else begin
      resetting_q_r <= i_resetting;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_resetting) begin
      seq_started_r <= 1'b0;
    end else if (i_reset_seq) begin
      seq_started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_quiesce_all) begin
      seq_done_seen_r <= 1'b0;
    end else if (reset_seq_done) begin
      seq_done_seen_r <= 1'b1;
    end
  end

  a_seq_start :
  assume property (@(posedge i_clk) !i_rst_n
      || i_reset_seq == (i_resetting && resetting_q_r && !seq_started_r));
  a_seq_quiesce :
  assume property (@(posedge i_clk) !i_rst_n || !i_reset_seq || i_quiesce_all);
  a_quiesce_end :
  assume property (@(posedge i_clk) !i_rst_n || !u_dmq.u_props.quiesce_q_r || i_quiesce_all
      || seq_done_seen_r);
  a_resetting_end :
  assume property (@(posedge i_clk) !i_rst_n || !resetting_q_r || i_resetting
      || (seq_started_r && !u_dmq.u_props.quiesce_q_r));

  // the proof reaches each phase
  c_seq_done :
  cover property (@(posedge i_clk) i_rst_n && reset_seq_done);
  c_seq_done_drain_timeout :
  cover property (@(posedge i_clk) i_rst_n && reset_seq_done
      && u_dmq.u_props.drain_timeout_r != '0);
  c_seq_done_reset_timeout :
  cover property (@(posedge i_clk) i_rst_n && reset_seq_done
      && u_dmq.u_props.reset_timeout_r != '0);
  c_seq_timeout_last :
  cover property (@(posedge i_clk) i_rst_n && i_resetting && timeout_valid
      && timeout_eng == ENG_W'(ENG_MSIX));
  c_one_done :
  cover property (@(posedge i_clk) i_rst_n && eng_rst_done);
  c_one_then_seq :
  cover property (@(posedge i_clk) i_rst_n && i_resetting && !resetting_q_r
      && u_dmq.u_props.one_live_r && erst_req_q_r != '0);
  c_reset_unacked :
  cover property (@(posedge i_clk) i_rst_n && (erst_req & ~erst_req_q_r & ~i_qsc_ack) != '0);
  c_one_timeout :
  cover property (@(posedge i_clk) i_rst_n && !i_resetting && timeout_valid
      && u_dmq.u_props.one_live_r && erst_req != '0);
  c_fatal_hold :
  cover property (@(posedge i_clk) i_rst_n && i_quiesce_all && !i_resetting
      && u_dmq.u_props.one_live_r && !eng_rst_ready);

endmodule
