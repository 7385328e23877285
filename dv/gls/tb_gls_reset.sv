module tb_gls_reset;
  timeunit 1ns; timeprecision 1ps;

  import sqs_pkg::*;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.9375 clk = ~clk;

  // control outputs
  logic                                    apb_pready;
  logic                                    apb_pslverr;
  logic                                    fw_irq;
  logic                                    hreg_ready;
  logic                                    csts_rdy;
  logic                                    csts_cfs;
  logic [                 1:0]             csts_shst;
  logic                                    csts_nssro;
  logic                                    flr_ack;
  logic                                    ins_ready;
  logic                                    ins_rsp_valid;
  logic                                    qctl_valid;
  logic                                    fack_ready;
  logic                                    gfence;
  logic [          NUM_DE-1:0]             desc_ready;
  logic [          NUM_DE-1:0]             edesc_valid;
  logic [          NUM_DE-1:0]             edone_ready;
  logic [          NUM_DE-1:0]             done_valid;
  logic [          NUM_DE-1:0]             cancel_valid;
  logic                                    rel_valid;
  logic                                    cpl_ready;
  logic                                    cqe_valid;
  logic [         NUM_ENG-1:0]             qsc_req;
  logic [         NUM_ENG-1:0]             erst_req;

  // payloads, which may stay unknown while their valid is low
  logic [                31:0]             apb_prdata;
  logic                                    ins_rsp_ok;
  logic [           TAG_W-1:0]             ins_rsp_tag;
  logic [           GEN_W-1:0]             ins_rsp_gen;
  logic [           QID_W-1:0]             ins_rsp_sqid;
  logic [           CID_W-1:0]             ins_rsp_cid;
  logic [$bits(qctl_op_e)-1:0]             qctl_op;
  logic [           QID_W-1:0]             qctl_qid;
  logic [         EPOCH_W-1:0]             qctl_epoch;
  logic [                63:0]             adm_sq_base;
  logic [                11:0]             adm_sq_size;
  logic [                63:0]             adm_cq_base;
  logic [                11:0]             adm_cq_size;
  logic [          NUM_DE-1:0][ TAG_W-1:0] edesc_tag;
  logic [          NUM_DE-1:0][ GEN_W-1:0] edesc_gen;
  logic [          NUM_DE-1:0][DESC_W-1:0] edesc_payload;
  logic [          NUM_DE-1:0][ TAG_W-1:0] done_tag;
  logic [          NUM_DE-1:0][ GEN_W-1:0] done_gen;
  logic [          NUM_DE-1:0]             done_flushed;
  logic [          NUM_DE-1:0]             done_err;
  logic [          NUM_DE-1:0][ TAG_W-1:0] cancel_tag;
  logic [          NUM_DE-1:0][ GEN_W-1:0] cancel_gen;
  logic [           TAG_W-1:0]             rel_tag;
  logic [           GEN_W-1:0]             rel_gen;
  logic [  $bits(cause_e)-1:0]             rel_cause;
  logic [           QID_W-1:0]             cqe_cqid;
  logic [           QID_W-1:0]             cqe_sqid;
  logic [           CID_W-1:0]             cqe_cid;
  logic [        STATUS_W-1:0]             cqe_status;

  // every input idle, the reset alone moves
  sqs_eru dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_apb_psel     ('0),
      .i_apb_penable  ('0),
      .i_apb_pwrite   ('0),
      .i_apb_paddr    ('0),
      .i_apb_pwdata   ('0),
      .i_apb_pstrb    ('0),
      .i_apb_pprot    ('0),
      .o_apb_pready   (apb_pready),
      .o_apb_prdata   (apb_prdata),
      .o_apb_pslverr  (apb_pslverr),
      .o_fw_irq       (fw_irq),
      .i_hreg_valid   ('0),
      .o_hreg_ready   (hreg_ready),
      .i_hreg_addr    ('0),
      .i_hreg_data    ('0),
      .o_csts_rdy     (csts_rdy),
      .o_csts_cfs     (csts_cfs),
      .o_csts_shst    (csts_shst),
      .o_csts_nssro   (csts_nssro),
      .i_flr_req      ('0),
      .o_flr_ack      (flr_ack),
      .i_ins_valid    ('0),
      .o_ins_ready    (ins_ready),
      .i_ins_sqid     ('0),
      .i_ins_cid      ('0),
      .i_ins_epoch    ('0),
      .i_ins_aer      ('0),
      .o_ins_rsp_valid(ins_rsp_valid),
      .o_ins_rsp_ok   (ins_rsp_ok),
      .o_ins_rsp_tag  (ins_rsp_tag),
      .o_ins_rsp_gen  (ins_rsp_gen),
      .o_ins_rsp_sqid (ins_rsp_sqid),
      .o_ins_rsp_cid  (ins_rsp_cid),
      .o_qctl_valid   (qctl_valid),
      .i_qctl_ready   ('0),
      .o_qctl_op      (qctl_op),
      .o_qctl_qid     (qctl_qid),
      .o_qctl_epoch   (qctl_epoch),
      .i_fack_valid   ('0),
      .o_fack_ready   (fack_ready),
      .i_fack_qid     ('0),
      .o_gfence       (gfence),
      .i_gfence_ack   ('0),
      .o_adm_sq_base  (adm_sq_base),
      .o_adm_sq_size  (adm_sq_size),
      .o_adm_cq_base  (adm_cq_base),
      .o_adm_cq_size  (adm_cq_size),
      .i_desc_valid   ('0),
      .o_desc_ready   (desc_ready),
      .i_desc_tag     ('0),
      .i_desc_gen     ('0),
      .i_desc_sqid    ('0),
      .i_desc_epoch   ('0),
      .i_desc_payload ('0),
      .o_edesc_valid  (edesc_valid),
      .i_edesc_ready  ('0),
      .o_edesc_tag    (edesc_tag),
      .o_edesc_gen    (edesc_gen),
      .o_edesc_payload(edesc_payload),
      .i_edone_valid  ('0),
      .o_edone_ready  (edone_ready),
      .i_edone_tag    ('0),
      .i_edone_gen    ('0),
      .i_edone_flushed('0),
      .i_edone_err    ('0),
      .o_done_valid   (done_valid),
      .i_done_ready   ('0),
      .o_done_tag     (done_tag),
      .o_done_gen     (done_gen),
      .o_done_flushed (done_flushed),
      .o_done_err     (done_err),
      .o_cancel_valid (cancel_valid),
      .i_cancel_ready ('0),
      .o_cancel_tag   (cancel_tag),
      .o_cancel_gen   (cancel_gen),
      .o_rel_valid    (rel_valid),
      .i_rel_ready    ('0),
      .o_rel_tag      (rel_tag),
      .o_rel_gen      (rel_gen),
      .o_rel_cause    (rel_cause),
      .i_cpl_valid    ('0),
      .o_cpl_ready    (cpl_ready),
      .i_cpl_tag      ('0),
      .i_cpl_gen      ('0),
      .i_cpl_sqid     ('0),
      .i_cpl_cid      ('0),
      .i_cpl_epoch    ('0),
      .i_cpl_status   ('0),
      .o_cqe_valid    (cqe_valid),
      .i_cqe_ready    ('0),
      .o_cqe_cqid     (cqe_cqid),
      .o_cqe_sqid     (cqe_sqid),
      .o_cqe_cid      (cqe_cid),
      .o_cqe_status   (cqe_status),
      .o_qsc_req      (qsc_req),
      .i_qsc_ack      ('0),
      .o_erst_req     (erst_req),
      .i_erst_done    ('0),
      .i_tap_arvalid  ('0),
      .i_tap_arready  ('0),
      .i_tap_arid     ('0),
      .i_tap_rvalid   ('0),
      .i_tap_rready   ('0),
      .i_tap_rid      ('0),
      .i_tap_rlast    ('0),
      .i_tap_rresp    ('0),
      .i_tap_awvalid  ('0),
      .i_tap_awready  ('0),
      .i_tap_awid     ('0),
      .i_tap_wvalid   ('0),
      .i_tap_wready   ('0),
      .i_tap_wlast    ('0),
      .i_tap_wstrb    ('0),
      .i_tap_bvalid   ('0),
      .i_tap_bready   ('0),
      .i_tap_bid      ('0),
      .i_tap_bresp    ('0),
      .i_par_err      ('0),
      .i_hcmd_valid   ('0),
      .o_hcmd_ready   (),
      .i_hcmd_op      (OP_NOP),
      .i_hcmd_ticket  ('0),
      .i_hcmd_sqid    ('0),
      .i_hcmd_cqid    ('0),
      .o_hdone_valid  (),
      .i_hdone_ready  ('0),
      .o_hdone_ticket (),
      .o_hdone_op     (),
      .o_hdone_result (),
      .o_hdone_qid    (),
      .o_ctrl_state   (),
      .o_q_clear      (),
      .o_cq_busy      (),
      .i_cqe_drop_valid('0),
      .i_cqe_drop_cqid('0),
      .i_contain_mask ('0),
      .o_fevt_valid   (),
      .i_fevt_ready   ('0),
      .o_fevt_qid     (),
      .o_evs_valid    (),
      .o_evs_class    (),
      .o_evs_sev      (),
      .o_evs_func     (),
      .o_evs_src      (),
      .o_evs_qid_valid(),
      .o_evs_qid      (),
      .o_evs_tag_valid(),
      .o_evs_tag      ()
  );

  localparam int ControlW = 18 + 5 * NUM_DE + 2 * NUM_ENG;

  logic [ControlW-1:0] control;

  assign control = {
    apb_pready,
    apb_pslverr,
    fw_irq,
    hreg_ready,
    csts_rdy,
    csts_cfs,
    csts_shst,
    csts_nssro,
    flr_ack,
    ins_ready,
    ins_rsp_valid,
    qctl_valid,
    fack_ready,
    gfence,
    desc_ready,
    edesc_valid,
    edone_ready,
    done_valid,
    cancel_valid,
    rel_valid,
    cpl_ready,
    cqe_valid,
    qsc_req,
    erst_req
  };

  int unknown_cycles = 0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    // sample between edges, from the first cycle out of reset on
    repeat (CheckCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $error("control outputs unknown %t: %b", $time, control);
        end
      end
    end

    if (unknown_cycles == 0) begin
      $display("PASS every control output known for %0d cycles after reset", CheckCycles);
    end else begin
      $display("FAIL control outputs unknown in %0d of %0d cycles", unknown_cycles, CheckCycles);
    end
    $finish;
  end

endmodule
