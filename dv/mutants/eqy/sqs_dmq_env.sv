module sqs_dmq_env
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic [NUM_ENG-1:0] o_qsc_req,
    input  logic [NUM_ENG-1:0] i_qsc_ack,
    output logic [NUM_ENG-1:0] o_erst_req,
    input  logic [NUM_ENG-1:0] i_erst_done,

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

    input  logic i_quiesce_all_nxt,
    input  logic i_resetting_nxt,
    input  logic i_reset_seq,
    input  logic i_fatal,
    output logic o_reset_seq_done,
    output logic o_all_drained,

    input  logic              i_eng_rst_valid_nxt,
    output logic              o_eng_rst_ready,
    input  logic [  DE_W-1:0] i_eng_rst_de,
    output logic              o_eng_rst_done,
    output logic [NUM_DE-1:0] o_de_hold,

    input  logic [TIMEOUT_W-1:0] i_qsc_timeout,
    output logic [  NUM_ENG-1:0] o_eng_busy,
    output logic [  NUM_ENG-1:0] o_eng_progress,

    output logic             o_evt_qsc_timeout_valid,
    output logic [ENG_W-1:0] o_evt_qsc_timeout_eng,
    output logic             o_evt_done_busy_valid,
    output logic             o_evt_done_busy_pend,
    output logic [ DE_W-1:0] o_evt_done_busy_de,
    output logic [TAG_W-1:0] o_evt_done_busy_tag,
    output logic [GEN_W-1:0] o_evt_done_busy_gen
);

  // In the block i_quiesce_all and i_resetting are flops of sqs_rst cleared by
  // i_rst_n, and sqs_tdn raises i_eng_rst_valid only from a head state that a
  // reset leaves idle, so all three are low in the first cycle after a reset.
  logic env_quiesce_all_r;
  logic env_resetting_r;
  logic env_eng_rst_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      env_quiesce_all_r   <= 1'b0;
      env_resetting_r     <= 1'b0;
      env_eng_rst_valid_r <= 1'b0;
    end else begin
      env_quiesce_all_r   <= i_quiesce_all_nxt;
      env_resetting_r     <= i_resetting_nxt;
      env_eng_rst_valid_r <= i_eng_rst_valid_nxt;
    end
  end

  sqs_dmq u_dmq (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .o_qsc_req              (o_qsc_req),
      .i_qsc_ack              (i_qsc_ack),
      .o_erst_req             (o_erst_req),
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
      .i_quiesce_all          (env_quiesce_all_r),
      .i_resetting            (env_resetting_r),
      .i_reset_seq            (i_reset_seq),
      .i_fatal                (i_fatal),
      .o_reset_seq_done       (o_reset_seq_done),
      .o_all_drained          (o_all_drained),
      .i_eng_rst_valid        (env_eng_rst_valid_r),
      .o_eng_rst_ready        (o_eng_rst_ready),
      .i_eng_rst_de           (i_eng_rst_de),
      .o_eng_rst_done         (o_eng_rst_done),
      .o_de_hold              (o_de_hold),
      .i_qsc_timeout          (i_qsc_timeout),
      .o_eng_busy             (o_eng_busy),
      .o_eng_progress         (o_eng_progress),
      .o_evt_qsc_timeout_valid(o_evt_qsc_timeout_valid),
      .o_evt_qsc_timeout_eng  (o_evt_qsc_timeout_eng),
      .o_evt_done_busy_valid  (o_evt_done_busy_valid),
      .o_evt_done_busy_pend   (o_evt_done_busy_pend),
      .o_evt_done_busy_de     (o_evt_done_busy_de),
      .o_evt_done_busy_tag    (o_evt_done_busy_tag),
      .o_evt_done_busy_gen    (o_evt_done_busy_gen)
  );

endmodule
