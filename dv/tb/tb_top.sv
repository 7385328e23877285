module tb;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_tb_pkg::*;
  import sqs_tests_pkg::*;
  import sqs_review_tests_pkg::create_review_test;
  import sqs_directed_tests_pkg::create_directed_test;
  import sqs_sb_pkg::*;

  logic clk = 1'b0;

  always #0.9375 clk = ~clk;

  sqs_eru_if vif (.i_clk(clk));

  sqs_eru dut (
      .i_clk          (clk),
      .i_rst_n        (vif.i_rst_n),
      .i_apb_psel     (vif.i_apb_psel),
      .i_apb_penable  (vif.i_apb_penable),
      .i_apb_pwrite   (vif.i_apb_pwrite),
      .i_apb_paddr    (vif.i_apb_paddr),
      .i_apb_pwdata   (vif.i_apb_pwdata),
      .i_apb_pstrb    (vif.i_apb_pstrb),
      .i_apb_pprot    (vif.i_apb_pprot),
      .o_apb_pready   (vif.o_apb_pready),
      .o_apb_prdata   (vif.o_apb_prdata),
      .o_apb_pslverr  (vif.o_apb_pslverr),
      .o_fw_irq       (vif.o_fw_irq),
      .i_hreg_valid   (vif.i_hreg_valid),
      .o_hreg_ready   (vif.o_hreg_ready),
      .i_hreg_addr    (vif.i_hreg_addr),
      .i_hreg_data    (vif.i_hreg_data),
      .o_csts_rdy     (vif.o_csts_rdy),
      .o_csts_cfs     (vif.o_csts_cfs),
      .o_csts_shst    (vif.o_csts_shst),
      .o_csts_nssro   (vif.o_csts_nssro),
      .i_flr_req      (vif.i_flr_req),
      .o_flr_ack      (vif.o_flr_ack),
      .i_ins_valid    (vif.i_ins_valid),
      .o_ins_ready    (vif.o_ins_ready),
      .i_ins_sqid     (vif.i_ins_sqid),
      .i_ins_cid      (vif.i_ins_cid),
      .i_ins_epoch    (vif.i_ins_epoch),
      .i_ins_aer      (vif.i_ins_aer),
      .o_ins_rsp_valid(vif.o_ins_rsp_valid),
      .o_ins_rsp_ok   (vif.o_ins_rsp_ok),
      .o_ins_rsp_tag  (vif.o_ins_rsp_tag),
      .o_ins_rsp_gen  (vif.o_ins_rsp_gen),
      .o_ins_rsp_sqid (vif.o_ins_rsp_sqid),
      .o_ins_rsp_cid  (vif.o_ins_rsp_cid),
      .o_qctl_valid   (vif.o_qctl_valid),
      .i_qctl_ready   (vif.i_qctl_ready),
      .o_qctl_op      (vif.o_qctl_op),
      .o_qctl_qid     (vif.o_qctl_qid),
      .o_qctl_epoch   (vif.o_qctl_epoch),
      .i_fack_valid   (vif.i_fack_valid),
      .o_fack_ready   (vif.o_fack_ready),
      .i_fack_qid     (vif.i_fack_qid),
      .o_gfence       (vif.o_gfence),
      .i_gfence_ack   (vif.i_gfence_ack),
      .o_adm_sq_base  (vif.o_adm_sq_base),
      .o_adm_sq_size  (vif.o_adm_sq_size),
      .o_adm_cq_base  (vif.o_adm_cq_base),
      .o_adm_cq_size  (vif.o_adm_cq_size),
      .i_desc_valid   (vif.i_desc_valid),
      .o_desc_ready   (vif.o_desc_ready),
      .i_desc_tag     (vif.i_desc_tag),
      .i_desc_gen     (vif.i_desc_gen),
      .i_desc_sqid    (vif.i_desc_sqid),
      .i_desc_epoch   (vif.i_desc_epoch),
      .i_desc_payload (vif.i_desc_payload),
      .o_edesc_valid  (vif.o_edesc_valid),
      .i_edesc_ready  (vif.i_edesc_ready),
      .o_edesc_tag    (vif.o_edesc_tag),
      .o_edesc_gen    (vif.o_edesc_gen),
      .o_edesc_payload(vif.o_edesc_payload),
      .i_edone_valid  (vif.i_edone_valid),
      .o_edone_ready  (vif.o_edone_ready),
      .i_edone_tag    (vif.i_edone_tag),
      .i_edone_gen    (vif.i_edone_gen),
      .i_edone_flushed(vif.i_edone_flushed),
      .i_edone_err    (vif.i_edone_err),
      .o_done_valid   (vif.o_done_valid),
      .i_done_ready   (vif.i_done_ready),
      .o_done_tag     (vif.o_done_tag),
      .o_done_gen     (vif.o_done_gen),
      .o_done_flushed (vif.o_done_flushed),
      .o_done_err     (vif.o_done_err),
      .o_cancel_valid (vif.o_cancel_valid),
      .i_cancel_ready (vif.i_cancel_ready),
      .o_cancel_tag   (vif.o_cancel_tag),
      .o_cancel_gen   (vif.o_cancel_gen),
      .o_rel_valid    (vif.o_rel_valid),
      .i_rel_ready    (vif.i_rel_ready),
      .o_rel_tag      (vif.o_rel_tag),
      .o_rel_gen      (vif.o_rel_gen),
      .o_rel_cause    (vif.o_rel_cause),
      .i_cpl_valid    (vif.i_cpl_valid),
      .o_cpl_ready    (vif.o_cpl_ready),
      .i_cpl_tag      (vif.i_cpl_tag),
      .i_cpl_gen      (vif.i_cpl_gen),
      .i_cpl_sqid     (vif.i_cpl_sqid),
      .i_cpl_cid      (vif.i_cpl_cid),
      .i_cpl_epoch    (vif.i_cpl_epoch),
      .i_cpl_status   (vif.i_cpl_status),
      .o_cqe_valid    (vif.o_cqe_valid),
      .i_cqe_ready    (vif.i_cqe_ready),
      .o_cqe_cqid     (vif.o_cqe_cqid),
      .o_cqe_sqid     (vif.o_cqe_sqid),
      .o_cqe_cid      (vif.o_cqe_cid),
      .o_cqe_status   (vif.o_cqe_status),
      .o_qsc_req      (vif.o_qsc_req),
      .i_qsc_ack      (vif.i_qsc_ack),
      .o_erst_req     (vif.o_erst_req),
      .i_erst_done    (vif.i_erst_done),
      .i_tap_arvalid  (vif.i_tap_arvalid),
      .i_tap_arready  (vif.i_tap_arready),
      .i_tap_arid     (vif.i_tap_arid),
      .i_tap_rvalid   (vif.i_tap_rvalid),
      .i_tap_rready   (vif.i_tap_rready),
      .i_tap_rid      (vif.i_tap_rid),
      .i_tap_rlast    (vif.i_tap_rlast),
      .i_tap_rresp    (vif.i_tap_rresp),
      .i_tap_awvalid  (vif.i_tap_awvalid),
      .i_tap_awready  (vif.i_tap_awready),
      .i_tap_awid     (vif.i_tap_awid),
      .i_tap_wvalid   (vif.i_tap_wvalid),
      .i_tap_wready   (vif.i_tap_wready),
      .i_tap_wlast    (vif.i_tap_wlast),
      .i_tap_wstrb    (vif.i_tap_wstrb),
      .i_tap_bvalid   (vif.i_tap_bvalid),
      .i_tap_bready   (vif.i_tap_bready),
      .i_tap_bid      (vif.i_tap_bid),
      .i_tap_bresp    (vif.i_tap_bresp),
      .i_par_err      (vif.i_par_err),
      .i_hcmd_valid   (vif.i_hcmd_valid),
      .o_hcmd_ready   (vif.o_hcmd_ready),
      .i_hcmd_op      (vif.i_hcmd_op),
      .i_hcmd_ticket  (vif.i_hcmd_ticket),
      .i_hcmd_sqid    (vif.i_hcmd_sqid),
      .i_hcmd_cqid    (vif.i_hcmd_cqid),
      .o_hdone_valid  (vif.o_hdone_valid),
      .i_hdone_ready  (vif.i_hdone_ready),
      .o_hdone_ticket (vif.o_hdone_ticket),
      .o_hdone_op     (vif.o_hdone_op),
      .o_hdone_result (vif.o_hdone_result),
      .o_hdone_qid    (vif.o_hdone_qid),
      .o_ctrl_state   (vif.o_ctrl_state),
      .o_q_clear      (vif.o_q_clear),
      .o_cq_busy      (vif.o_cq_busy),
      .i_cqe_drop_valid(vif.i_cqe_drop_valid),
      .i_cqe_drop_cqid(vif.i_cqe_drop_cqid),
      .i_contain_mask (vif.i_contain_mask),
      .o_fevt_valid   (vif.o_fevt_valid),
      .i_fevt_ready   (vif.i_fevt_ready),
      .o_fevt_qid     (vif.o_fevt_qid),
      .o_evs_valid    (vif.o_evs_valid),
      .o_evs_class    (vif.o_evs_class),
      .o_evs_sev      (vif.o_evs_sev),
      .o_evs_func     (vif.o_evs_func),
      .o_evs_src      (vif.o_evs_src),
      .o_evs_qid_valid(vif.o_evs_qid_valid),
      .o_evs_qid      (vif.o_evs_qid),
      .o_evs_tag_valid(vif.o_evs_tag_valid),
      .o_evs_tag      (vif.o_evs_tag)
  );

  string test_name;
  longint unsigned seed;
  sqs_test test;
  sqs_tb_cfg cfg;
  sqs_env env;
  sqs_scoreboard scoreboard;

  bit finished = 1'b0;

  // $finish lets the current time step run on in some simulators, so the first caller wins
  function automatic void finish(string reason);
    int errors;
    if (finished) begin
      return;
    end
    finished = 1'b1;
    test.report();
    errors = sqs_tb_log::errors + vif.assert_errors + scoreboard.report();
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

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "smoke";
    end
    if ($value$plusargs("seed=%d", plus_seed)) begin
      seed = plus_seed;
    end else begin
      seed = $urandom;
    end
    // a test list entry can run a test on a second fixed seed and still follow SEED
    if ($value$plusargs("seed_offset=%d", seed_offset)) begin
      seed += seed_offset;
    end
    process::self().srandom(int'(seed));
    $display("test %s, seed %0d, %0d tags, %0d I/O queues, %0d engines per direction", test_name, seed,
             NUM_TAGS, NUM_IOQ, NUM_DMA);

    test = create_test(test_name);
    if (test == null) begin
      test = create_review_test(test_name);
    end
    if (test == null) begin
      test = create_directed_test(test_name);
    end
    if (test == null) begin
      $display("FAIL %s: no such test", test_name);
      $fatal(1, "unknown test %s", test_name);
    end
    // the test name joins the seed so that tests on one seed get different knobs
    cfg = new();
    cfg.srandom(int'(seed) ^ name_hash(test_name));
    test.cfg = cfg;
    test.vif = vif;
    test.rng = new(seed, 7);
    test.configure();
    if ($value$plusargs("max_cycles=%d", max_cycles)) begin
      test.max_cycles = max_cycles;
    end

    env = new(vif, cfg, seed);
    env.init_inputs();
    test.env = env;
    scoreboard = new(vif);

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
