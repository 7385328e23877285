module tb_vqm;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_vqm_pkg::NUM_VF;
  import sqs_vqm_pkg::NUM_PQ;
  import sqs_vqm_pkg::PQ_W;
  import sqs_tb_pkg::sqs_tb_log;
  import sqs_sb_pkg::sqs_scoreboard;
  import vqm_tb_pkg::*;
  import vqm_tests_pkg::*;

  logic clk = 1'b0;

  always #0.9375 clk = ~clk;

  sqs_eru_if eif (.i_clk(clk));
  sqs_vqm_if vif (.i_clk(clk));

  // A paced hardware command port takes each command of sqs_vqm into a one-entry slot
  // in the cycles that the test opens, and offers it to sqs_eru from there, so that
  // sqs_eru still sees a command held until it is taken. The test switches pacing only
  // while the slot is empty.
  fw_op_e hcmd_op;
  logic [HTICKET_W-1:0] hcmd_ticket;
  logic [PQ_W-1:0] hcmd_sqid;
  logic [PQ_W-1:0] hcmd_cqid;

  always @(posedge clk) begin
    if (!eif.i_rst_n) begin
      vif.hcmd_held <= 1'b0;
    end else if (vif.hcmd_paced && vif.o_hcmd_valid && vif.i_hcmd_ready) begin
      vif.hcmd_held <= 1'b1;
      hcmd_op <= vif.o_hcmd_op;
      hcmd_ticket <= vif.o_hcmd_ticket;
      hcmd_sqid <= vif.o_hcmd_sqid;
      hcmd_cqid <= vif.o_hcmd_cqid;
    end else if (vif.hcmd_held && eif.o_hcmd_ready) begin
      vif.hcmd_held <= 1'b0;
    end
  end

  // The function-reset engine hands the commands it chooses to the merge with the
  // firmware commands inside the block, several commands ahead of the port, so the
  // tests of its turn watch that handoff.
  assign vif.ecmd_fire = dut.u_fn.o_ecmd_valid && dut.u_fn.i_ecmd_ready;
  assign vif.ecmd_op = dut.u_fn.o_ecmd_op;
  assign vif.ecmd_fn = dut.u_fn.o_ecmd_fn;
  assign vif.ecmd_pq = dut.u_fn.o_ecmd_pq;

  // the block sits between the host and the PF registers, between o_cqe and the CQ
  // post engine, and on the queue manager ports of sqs_eru
  assign vif.i_rst_n = eif.i_rst_n;
  assign eif.i_hreg_valid = vif.o_hreg_valid;
  assign eif.i_hreg_addr = vif.o_hreg_addr;
  assign eif.i_hreg_data = vif.o_hreg_data;
  assign vif.i_hreg_ready = eif.o_hreg_ready;
  assign vif.i_cqe_valid = eif.o_cqe_valid;
  assign vif.i_cqe_cqid = eif.o_cqe_cqid;
  assign vif.i_cqe_sqid = eif.o_cqe_sqid;
  assign vif.i_cqe_cid = eif.o_cqe_cid;
  assign vif.i_cqe_status = eif.o_cqe_status;
  assign eif.i_cqe_ready = vif.o_cqe_ready;
  assign vif.i_ins_rsp_valid = eif.o_ins_rsp_valid;
  assign vif.i_ins_rsp_ok = eif.o_ins_rsp_ok;
  assign vif.i_ins_rsp_sqid = eif.o_ins_rsp_sqid;
  assign vif.i_gfence = eif.o_gfence;
  assign vif.i_adm_sq_size = eif.o_adm_sq_size;
  assign vif.i_adm_cq_size = eif.o_adm_cq_size;
  assign eif.i_hcmd_valid = vif.hcmd_paced ? vif.hcmd_held : vif.o_hcmd_valid;
  assign eif.i_hcmd_op = vif.hcmd_paced ? hcmd_op : vif.o_hcmd_op;
  assign eif.i_hcmd_ticket = vif.hcmd_paced ? hcmd_ticket : vif.o_hcmd_ticket;
  assign eif.i_hcmd_sqid = vif.hcmd_paced ? hcmd_sqid : vif.o_hcmd_sqid;
  assign eif.i_hcmd_cqid = vif.hcmd_paced ? hcmd_cqid : vif.o_hcmd_cqid;
  assign vif.i_hcmd_ready = vif.hcmd_paced ? (vif.hcmd_gate && !vif.hcmd_held) : eif.o_hcmd_ready;
  assign vif.i_hdone_valid = eif.o_hdone_valid && vif.hdone_gate;
  assign vif.i_hdone_ticket = eif.o_hdone_ticket;
  assign vif.i_hdone_op = eif.o_hdone_op;
  assign vif.i_hdone_qid = eif.o_hdone_qid;
  assign vif.i_hdone_result = eif.o_hdone_result;
  assign eif.i_hdone_ready = vif.o_hdone_ready && vif.hdone_gate;
  assign vif.i_ctrl_state = eif.o_ctrl_state;
  assign vif.i_q_clear = eif.o_q_clear;
  assign vif.i_cq_busy = eif.o_cq_busy;
  assign eif.i_cqe_drop_valid = vif.o_cqe_drop_valid;
  assign eif.i_cqe_drop_cqid = vif.o_cqe_drop_cqid;
  assign eif.i_contain_mask = vif.o_contain_mask;
  assign vif.i_fevt_valid = eif.o_fevt_valid;
  assign vif.i_fevt_qid = eif.o_fevt_qid;
  assign eif.i_fevt_ready = vif.o_fevt_ready;
  assign vif.i_evs_valid = eif.o_evs_valid;
  assign vif.i_evs_class = eif.o_evs_class;
  assign vif.i_evs_sev = eif.o_evs_sev;
  assign vif.i_evs_func = eif.o_evs_func;
  assign vif.i_evs_src = eif.o_evs_src;
  assign vif.i_evs_qid_valid = eif.o_evs_qid_valid;
  assign vif.i_evs_qid = eif.o_evs_qid;
  assign vif.i_evs_tag_valid = eif.o_evs_tag_valid;
  assign vif.i_evs_tag = eif.o_evs_tag;

  sqs_eru eru (
      .i_clk           (clk),
      .i_rst_n         (eif.i_rst_n),
      .i_apb_psel      (eif.i_apb_psel),
      .i_apb_penable   (eif.i_apb_penable),
      .i_apb_pwrite    (eif.i_apb_pwrite),
      .i_apb_paddr     (eif.i_apb_paddr),
      .i_apb_pwdata    (eif.i_apb_pwdata),
      .i_apb_pstrb     (eif.i_apb_pstrb),
      .i_apb_pprot     (eif.i_apb_pprot),
      .o_apb_pready    (eif.o_apb_pready),
      .o_apb_prdata    (eif.o_apb_prdata),
      .o_apb_pslverr   (eif.o_apb_pslverr),
      .o_fw_irq        (eif.o_fw_irq),
      .i_hreg_valid    (eif.i_hreg_valid),
      .o_hreg_ready    (eif.o_hreg_ready),
      .i_hreg_addr     (eif.i_hreg_addr),
      .i_hreg_data     (eif.i_hreg_data),
      .o_csts_rdy      (eif.o_csts_rdy),
      .o_csts_cfs      (eif.o_csts_cfs),
      .o_csts_shst     (eif.o_csts_shst),
      .o_csts_nssro    (eif.o_csts_nssro),
      .i_flr_req       (eif.i_flr_req),
      .o_flr_ack       (eif.o_flr_ack),
      .i_ins_valid     (eif.i_ins_valid),
      .o_ins_ready     (eif.o_ins_ready),
      .i_ins_sqid      (eif.i_ins_sqid),
      .i_ins_cid       (eif.i_ins_cid),
      .i_ins_epoch     (eif.i_ins_epoch),
      .i_ins_aer       (eif.i_ins_aer),
      .o_ins_rsp_valid (eif.o_ins_rsp_valid),
      .o_ins_rsp_ok    (eif.o_ins_rsp_ok),
      .o_ins_rsp_tag   (eif.o_ins_rsp_tag),
      .o_ins_rsp_gen   (eif.o_ins_rsp_gen),
      .o_ins_rsp_sqid  (eif.o_ins_rsp_sqid),
      .o_ins_rsp_cid   (eif.o_ins_rsp_cid),
      .o_qctl_valid    (eif.o_qctl_valid),
      .i_qctl_ready    (eif.i_qctl_ready),
      .o_qctl_op       (eif.o_qctl_op),
      .o_qctl_qid      (eif.o_qctl_qid),
      .o_qctl_epoch    (eif.o_qctl_epoch),
      .i_fack_valid    (eif.i_fack_valid),
      .o_fack_ready    (eif.o_fack_ready),
      .i_fack_qid      (eif.i_fack_qid),
      .o_gfence        (eif.o_gfence),
      .i_gfence_ack    (eif.i_gfence_ack),
      .o_adm_sq_base   (eif.o_adm_sq_base),
      .o_adm_sq_size   (eif.o_adm_sq_size),
      .o_adm_cq_base   (eif.o_adm_cq_base),
      .o_adm_cq_size   (eif.o_adm_cq_size),
      .i_desc_valid    (eif.i_desc_valid),
      .o_desc_ready    (eif.o_desc_ready),
      .i_desc_tag      (eif.i_desc_tag),
      .i_desc_gen      (eif.i_desc_gen),
      .i_desc_sqid     (eif.i_desc_sqid),
      .i_desc_epoch    (eif.i_desc_epoch),
      .i_desc_payload  (eif.i_desc_payload),
      .o_edesc_valid   (eif.o_edesc_valid),
      .i_edesc_ready   (eif.i_edesc_ready),
      .o_edesc_tag     (eif.o_edesc_tag),
      .o_edesc_gen     (eif.o_edesc_gen),
      .o_edesc_payload (eif.o_edesc_payload),
      .i_edone_valid   (eif.i_edone_valid),
      .o_edone_ready   (eif.o_edone_ready),
      .i_edone_tag     (eif.i_edone_tag),
      .i_edone_gen     (eif.i_edone_gen),
      .i_edone_flushed (eif.i_edone_flushed),
      .i_edone_err     (eif.i_edone_err),
      .o_done_valid    (eif.o_done_valid),
      .i_done_ready    (eif.i_done_ready),
      .o_done_tag      (eif.o_done_tag),
      .o_done_gen      (eif.o_done_gen),
      .o_done_flushed  (eif.o_done_flushed),
      .o_done_err      (eif.o_done_err),
      .o_cancel_valid  (eif.o_cancel_valid),
      .i_cancel_ready  (eif.i_cancel_ready),
      .o_cancel_tag    (eif.o_cancel_tag),
      .o_cancel_gen    (eif.o_cancel_gen),
      .o_rel_valid     (eif.o_rel_valid),
      .i_rel_ready     (eif.i_rel_ready),
      .o_rel_tag       (eif.o_rel_tag),
      .o_rel_gen       (eif.o_rel_gen),
      .o_rel_cause     (eif.o_rel_cause),
      .i_cpl_valid     (eif.i_cpl_valid),
      .o_cpl_ready     (eif.o_cpl_ready),
      .i_cpl_tag       (eif.i_cpl_tag),
      .i_cpl_gen       (eif.i_cpl_gen),
      .i_cpl_sqid      (eif.i_cpl_sqid),
      .i_cpl_cid       (eif.i_cpl_cid),
      .i_cpl_epoch     (eif.i_cpl_epoch),
      .i_cpl_status    (eif.i_cpl_status),
      .o_cqe_valid     (eif.o_cqe_valid),
      .i_cqe_ready     (eif.i_cqe_ready),
      .o_cqe_cqid      (eif.o_cqe_cqid),
      .o_cqe_sqid      (eif.o_cqe_sqid),
      .o_cqe_cid       (eif.o_cqe_cid),
      .o_cqe_status    (eif.o_cqe_status),
      .o_qsc_req       (eif.o_qsc_req),
      .i_qsc_ack       (eif.i_qsc_ack),
      .o_erst_req      (eif.o_erst_req),
      .i_erst_done     (eif.i_erst_done),
      .i_tap_arvalid   (eif.i_tap_arvalid),
      .i_tap_arready   (eif.i_tap_arready),
      .i_tap_arid      (eif.i_tap_arid),
      .i_tap_rvalid    (eif.i_tap_rvalid),
      .i_tap_rready    (eif.i_tap_rready),
      .i_tap_rid       (eif.i_tap_rid),
      .i_tap_rlast     (eif.i_tap_rlast),
      .i_tap_rresp     (eif.i_tap_rresp),
      .i_tap_awvalid   (eif.i_tap_awvalid),
      .i_tap_awready   (eif.i_tap_awready),
      .i_tap_awid      (eif.i_tap_awid),
      .i_tap_wvalid    (eif.i_tap_wvalid),
      .i_tap_wready    (eif.i_tap_wready),
      .i_tap_wlast     (eif.i_tap_wlast),
      .i_tap_wstrb     (eif.i_tap_wstrb),
      .i_tap_bvalid    (eif.i_tap_bvalid),
      .i_tap_bready    (eif.i_tap_bready),
      .i_tap_bid       (eif.i_tap_bid),
      .i_tap_bresp     (eif.i_tap_bresp),
      .i_par_err       (eif.i_par_err),
      .i_hcmd_valid    (eif.i_hcmd_valid),
      .o_hcmd_ready    (eif.o_hcmd_ready),
      .i_hcmd_op       (eif.i_hcmd_op),
      .i_hcmd_ticket   (eif.i_hcmd_ticket),
      .i_hcmd_sqid     (eif.i_hcmd_sqid),
      .i_hcmd_cqid     (eif.i_hcmd_cqid),
      .o_hdone_valid   (eif.o_hdone_valid),
      .i_hdone_ready   (eif.i_hdone_ready),
      .o_hdone_ticket  (eif.o_hdone_ticket),
      .o_hdone_op      (eif.o_hdone_op),
      .o_hdone_result  (eif.o_hdone_result),
      .o_hdone_qid     (eif.o_hdone_qid),
      .o_ctrl_state    (eif.o_ctrl_state),
      .o_q_clear       (eif.o_q_clear),
      .o_cq_busy       (eif.o_cq_busy),
      .i_cqe_drop_valid(eif.i_cqe_drop_valid),
      .i_cqe_drop_cqid (eif.i_cqe_drop_cqid),
      .i_contain_mask  (eif.i_contain_mask),
      .o_fevt_valid    (eif.o_fevt_valid),
      .i_fevt_ready    (eif.i_fevt_ready),
      .o_fevt_qid      (eif.o_fevt_qid),
      .o_evs_valid     (eif.o_evs_valid),
      .o_evs_class     (eif.o_evs_class),
      .o_evs_sev       (eif.o_evs_sev),
      .o_evs_func      (eif.o_evs_func),
      .o_evs_src       (eif.o_evs_src),
      .o_evs_qid_valid (eif.o_evs_qid_valid),
      .o_evs_qid       (eif.o_evs_qid),
      .o_evs_tag_valid (eif.o_evs_tag_valid),
      .o_evs_tag       (eif.o_evs_tag)
  );

  sqs_vqm dut (
      .i_clk           (clk),
      .i_rst_n         (vif.i_rst_n),
      .i_apb_psel      (vif.i_apb_psel),
      .i_apb_penable   (vif.i_apb_penable),
      .i_apb_pwrite    (vif.i_apb_pwrite),
      .i_apb_paddr     (vif.i_apb_paddr),
      .i_apb_pwdata    (vif.i_apb_pwdata),
      .i_apb_pstrb     (vif.i_apb_pstrb),
      .i_apb_pprot     (vif.i_apb_pprot),
      .o_apb_pready    (vif.o_apb_pready),
      .o_apb_prdata    (vif.o_apb_prdata),
      .o_apb_pslverr   (vif.o_apb_pslverr),
      .o_irq           (vif.o_irq),
      .i_hw_valid      (vif.i_hw_valid),
      .o_hw_ready      (vif.o_hw_ready),
      .i_hw_fn         (vif.i_hw_fn),
      .i_hw_addr       (vif.i_hw_addr),
      .i_hw_data       (vif.i_hw_data),
      .o_hreg_valid    (vif.o_hreg_valid),
      .i_hreg_ready    (vif.i_hreg_ready),
      .o_hreg_addr     (vif.o_hreg_addr),
      .o_hreg_data     (vif.o_hreg_data),
      .o_vf_csts_rdy   (vif.o_vf_csts_rdy),
      .o_vf_csts_cfs   (vif.o_vf_csts_cfs),
      .o_vf_csts_shst  (vif.o_vf_csts_shst),
      .i_vf_flr_req    (vif.i_vf_flr_req),
      .o_vf_flr_ack    (vif.o_vf_flr_ack),
      .o_fetch_valid   (vif.o_fetch_valid),
      .i_fetch_ready   (vif.i_fetch_ready),
      .o_fetch_fn      (vif.o_fetch_fn),
      .o_fetch_pq      (vif.o_fetch_pq),
      .o_fetch_first   (vif.o_fetch_first),
      .o_fetch_count   (vif.o_fetch_count),
      .i_fret_valid    (vif.i_fret_valid),
      .o_fret_ready    (vif.o_fret_ready),
      .i_fret_pq       (vif.i_fret_pq),
      .i_fret_count    (vif.i_fret_count),
      .i_fret_dropped  (vif.i_fret_dropped),
      .o_actx_valid    (vif.o_actx_valid),
      .i_actx_ready    (vif.i_actx_ready),
      .o_actx_fn       (vif.o_actx_fn),
      .o_actx_pq       (vif.o_actx_pq),
      .o_actx_sq_base  (vif.o_actx_sq_base),
      .o_actx_sq_size  (vif.o_actx_sq_size),
      .o_actx_cq_base  (vif.o_actx_cq_base),
      .o_actx_cq_size  (vif.o_actx_cq_size),
      .o_cqh_valid     (vif.o_cqh_valid),
      .i_cqh_ready     (vif.i_cqh_ready),
      .o_cqh_pq        (vif.o_cqh_pq),
      .o_cqh_head      (vif.o_cqh_head),
      .i_cqe_valid     (vif.i_cqe_valid),
      .o_cqe_ready     (vif.o_cqe_ready),
      .i_cqe_cqid      (vif.i_cqe_cqid),
      .i_cqe_sqid      (vif.i_cqe_sqid),
      .i_cqe_cid       (vif.i_cqe_cid),
      .i_cqe_status    (vif.i_cqe_status),
      .o_cqp_valid     (vif.o_cqp_valid),
      .i_cqp_ready     (vif.i_cqp_ready),
      .o_cqp_fn        (vif.o_cqp_fn),
      .o_cqp_cq_pq     (vif.o_cqp_cq_pq),
      .o_cqp_cq_vqid   (vif.o_cqp_cq_vqid),
      .o_cqp_sq_vqid   (vif.o_cqp_sq_vqid),
      .o_cqp_sq_head   (vif.o_cqp_sq_head),
      .o_cqp_slot      (vif.o_cqp_slot),
      .o_cqp_cid       (vif.o_cqp_cid),
      .o_cqp_status    (vif.o_cqp_status),
      .i_ins_rsp_valid (vif.i_ins_rsp_valid),
      .i_ins_rsp_ok    (vif.i_ins_rsp_ok),
      .i_ins_rsp_sqid  (vif.i_ins_rsp_sqid),
      .o_hcmd_valid    (vif.o_hcmd_valid),
      .i_hcmd_ready    (vif.i_hcmd_ready),
      .o_hcmd_op       (vif.o_hcmd_op),
      .o_hcmd_ticket   (vif.o_hcmd_ticket),
      .o_hcmd_sqid     (vif.o_hcmd_sqid),
      .o_hcmd_cqid     (vif.o_hcmd_cqid),
      .i_hdone_valid   (vif.i_hdone_valid),
      .o_hdone_ready   (vif.o_hdone_ready),
      .i_hdone_ticket  (vif.i_hdone_ticket),
      .i_hdone_op      (vif.i_hdone_op),
      .i_hdone_qid     (vif.i_hdone_qid),
      .i_hdone_result  (vif.i_hdone_result),
      .i_ctrl_state    (vif.i_ctrl_state),
      .i_q_clear       (vif.i_q_clear),
      .i_gfence        (vif.i_gfence),
      .i_adm_sq_size   (vif.i_adm_sq_size),
      .i_adm_cq_size   (vif.i_adm_cq_size),
      .i_cq_busy       (vif.i_cq_busy),
      .o_cqe_drop_valid(vif.o_cqe_drop_valid),
      .o_cqe_drop_cqid (vif.o_cqe_drop_cqid),
      .o_contain_mask  (vif.o_contain_mask),
      .i_fevt_valid    (vif.i_fevt_valid),
      .o_fevt_ready    (vif.o_fevt_ready),
      .i_fevt_qid      (vif.i_fevt_qid),
      .i_evs_valid     (vif.i_evs_valid),
      .i_evs_class     (vif.i_evs_class),
      .i_evs_sev       (vif.i_evs_sev),
      .i_evs_func      (vif.i_evs_func),
      .i_evs_src       (vif.i_evs_src),
      .i_evs_qid_valid (vif.i_evs_qid_valid),
      .i_evs_qid       (vif.i_evs_qid),
      .i_evs_tag_valid (vif.i_evs_tag_valid),
      .i_evs_tag       (vif.i_evs_tag)
  );

  string test_name;
  longint unsigned seed;
  vqm_test test;
  vqm_env env;
  sqs_scoreboard scoreboard;
  bit finished = 1'b0;

  function automatic void finish(string reason);
    int errors;
    if (finished) begin
      return;
    end
    finished = 1'b1;
    test.report();
    // the targets stop with commands in flight, so the model of sqs_eru skips its end checks there
    scoreboard.expect_drained = test.ends_drained;
    errors = sqs_tb_log::errors + eif.assert_errors + vif.assert_errors + env.model.report() +
        scoreboard.report();
    if (reason == "" && errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
      return;
    end
    if (reason == "") begin
      reason = $sformatf("%0d errors", errors);
    end
    $display("FAIL %s: %s", test_name, reason);
    $error("test %s failed", test_name);
    $finish;
  endfunction

  function automatic int name_hash(string name);
    int hash = 17;
    for (int i = 0; i < name.len(); i++) begin
      hash = hash * 31 + name[i];
    end
    return hash;
  endfunction

  initial begin
    int unsigned plus_seed;
    int unsigned seed_offset;
    int max_cycles;
    vqm_cfg cfg;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "smoke";
    end
    if ($value$plusargs("seed=%d", plus_seed)) begin
      seed = plus_seed;
    end else begin
      seed = $urandom;
    end
    if ($value$plusargs("seed_offset=%d", seed_offset)) begin
      seed += seed_offset;
    end
    process::self().srandom(int'(seed));
    $display("test %s, seed %0d, %0d VFs, %0d tags, %0d I/O queues, %0d engines per direction", test_name, seed,
             NUM_VF, NUM_TAGS, NUM_IOQ, NUM_DMA);

    test = create_vqm_test(test_name);
    if (test == null) begin
      $display("FAIL %s: no such test", test_name);
      $fatal(1, "unknown test %s", test_name);
    end
    cfg = new();
    cfg.srandom(int'(seed) ^ name_hash(test_name));
    test.cfg = cfg;
    test.rng = new(seed, 7);
    test.configure();
    if ($value$plusargs("max_cycles=%d", max_cycles)) begin
      test.max_cycles = max_cycles;
    end

    env = new(eif, vif, cfg, seed);
    env.init_inputs();
    test.env = env;
    scoreboard = new(eif);

    fork
      env.run();
      scoreboard.run();
    join_none

    fork
      begin
        test.body();
        finish("");
      end
      begin
        repeat (test.max_cycles) @(posedge clk);
        finish($sformatf("watchdog after %0d cycles", test.max_cycles));
      end
      begin
        while (sqs_tb_log::errors < sqs_tb_log::limit) begin
          @(posedge clk);
        end
        finish("too many errors");
      end
    join_any
  end

endmodule
