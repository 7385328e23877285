// Wiring check of the queue manager ports of sqs_eru: every input driven by
// hand, with the simplest neighbors (engines that acknowledge at once, a fetch
// engine that acknowledges fences, a CQ post engine that takes every
// completion). The tests of the ports' rules live in the top-level testbench.
module tb_sqs_eru_vqm_ports;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle = 0;

  always #0.9375 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ports
  logic                                 apb_psel = 0, apb_penable = 0, apb_pwrite = 0;
  logic [11:0]                          apb_paddr = '0;
  logic [31:0]                          apb_pwdata = '0;
  logic                                 apb_pready, apb_pslverr, fw_irq;
  logic [31:0]                          apb_prdata;
  logic                                 hreg_valid = 0, hreg_ready;
  logic [7:0]                           hreg_addr = '0;
  logic [31:0]                          hreg_data = '0;
  logic                                 csts_rdy, csts_cfs, csts_nssro, flr_ack;
  logic [1:0]                           csts_shst;
  logic                                 ins_valid = 0, ins_ready;
  logic [QID_W-1:0]                     ins_sqid = '0;
  logic [CID_W-1:0]                     ins_cid = '0;
  logic [EPOCH_W-1:0]                   ins_epoch = '0;
  logic                                 ins_rsp_valid, ins_rsp_ok;
  logic [TAG_W-1:0]                     ins_rsp_tag;
  logic [GEN_W-1:0]                     ins_rsp_gen;
  logic [QID_W-1:0]                     ins_rsp_sqid;
  logic [CID_W-1:0]                     ins_rsp_cid;
  logic                                 qctl_valid;
  qctl_op_e                             qctl_op;
  logic [QID_W-1:0]                     qctl_qid;
  logic [EPOCH_W-1:0]                   qctl_epoch;
  logic                                 fack_valid = 0, fack_ready;
  logic [QID_W-1:0]                     fack_qid = '0;
  logic                                 gfence, gfence_ack = 0;
  logic                                 cpl_valid = 0, cpl_ready;
  logic [TAG_W-1:0]                     cpl_tag = '0;
  logic [GEN_W-1:0]                     cpl_gen = '0;
  logic [QID_W-1:0]                     cpl_sqid = '0;
  logic [CID_W-1:0]                     cpl_cid = '0;
  logic [EPOCH_W-1:0]                   cpl_epoch = '0;
  logic                                 cqe_valid;
  logic [QID_W-1:0]                     cqe_cqid, cqe_sqid;
  logic [CID_W-1:0]                     cqe_cid;
  logic [STATUS_W-1:0]                  cqe_status;
  logic                                 rel_valid;
  logic [NUM_ENG-1:0]                   qsc_req, erst_req;
  logic [NUM_ENG-1:0]                   qsc_ack = '0, erst_done = '0;
  logic [NUM_ENG-1:0]                   tap_awvalid = '0, tap_wvalid = '0, tap_wlast = '0;
  logic [NUM_ENG-1:0]                   tap_bvalid = '0;
  logic [NUM_ENG-1:0][AXI_ID_W-1:0]     tap_awid = '0, tap_bid = '0;
  logic [NUM_ENG-1:0][1:0]              tap_bresp = '0;

  logic                                 hcmd_valid = 0, hcmd_ready;
  fw_op_e                               hcmd_op = OP_NOP;
  logic [HTICKET_W-1:0]                 hcmd_ticket = '0;
  logic [QID_W-1:0]                     hcmd_sqid = '0, hcmd_cqid = '0;
  logic                                 hdone_valid, hdone_ready = 1;
  logic [HTICKET_W-1:0]                 hdone_ticket;
  fw_op_e                               hdone_op;
  fw_result_e                           hdone_result;
  logic [QID_W-1:0]                     hdone_qid;
  ctrl_state_e                          ctrl_state;
  logic                                 q_clear;
  logic [NUM_Q-1:0]                     cq_busy;
  logic                                 drop_valid = 0;
  logic [QID_W-1:0]                     drop_cqid = '0;
  logic [NUM_Q-1:0]                     contain_mask = '0;
  logic                                 fevt_valid, fevt_ready = 0;
  logic [QID_W-1:0]                     fevt_qid;
  logic                                 evs_valid, evs_func, evs_qid_valid, evs_tag_valid;
  ev_class_e                            evs_class;
  severity_e                            evs_sev;
  logic [4:0]                           evs_src;
  logic [QID_W-1:0]                     evs_qid;
  logic [TAG_W-1:0]                     evs_tag;

  sqs_eru dut (
      .i_clk(clk), .i_rst_n(rst_n),
      .i_apb_psel(apb_psel), .i_apb_penable(apb_penable), .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr), .i_apb_pwdata(apb_pwdata), .i_apb_pstrb(4'hf), .i_apb_pprot(3'd0),
      .o_apb_pready(apb_pready), .o_apb_prdata(apb_prdata), .o_apb_pslverr(apb_pslverr),
      .o_fw_irq(fw_irq),
      .i_hreg_valid(hreg_valid), .o_hreg_ready(hreg_ready), .i_hreg_addr(hreg_addr),
      .i_hreg_data(hreg_data),
      .o_csts_rdy(csts_rdy), .o_csts_cfs(csts_cfs), .o_csts_shst(csts_shst),
      .o_csts_nssro(csts_nssro), .i_flr_req(1'b0), .o_flr_ack(flr_ack),
      .i_ins_valid(ins_valid), .o_ins_ready(ins_ready), .i_ins_sqid(ins_sqid),
      .i_ins_cid(ins_cid), .i_ins_epoch(ins_epoch), .i_ins_aer(1'b0),
      .o_ins_rsp_valid(ins_rsp_valid), .o_ins_rsp_ok(ins_rsp_ok), .o_ins_rsp_tag(ins_rsp_tag),
      .o_ins_rsp_gen(ins_rsp_gen), .o_ins_rsp_sqid(ins_rsp_sqid), .o_ins_rsp_cid(ins_rsp_cid),
      .o_qctl_valid(qctl_valid), .i_qctl_ready(1'b1), .o_qctl_op(qctl_op), .o_qctl_qid(qctl_qid),
      .o_qctl_epoch(qctl_epoch), .i_fack_valid(fack_valid), .o_fack_ready(fack_ready),
      .i_fack_qid(fack_qid), .o_gfence(gfence), .i_gfence_ack(gfence_ack),
      .o_adm_sq_base(), .o_adm_sq_size(), .o_adm_cq_base(), .o_adm_cq_size(),
      .i_desc_valid('0), .o_desc_ready(), .i_desc_tag('0), .i_desc_gen('0), .i_desc_sqid('0),
      .i_desc_epoch('0), .i_desc_payload('0),
      .o_edesc_valid(), .i_edesc_ready('1), .o_edesc_tag(), .o_edesc_gen(), .o_edesc_payload(),
      .i_edone_valid('0), .o_edone_ready(), .i_edone_tag('0), .i_edone_gen('0),
      .i_edone_flushed('0), .i_edone_err('0),
      .o_done_valid(), .i_done_ready('1), .o_done_tag(), .o_done_gen(), .o_done_flushed(),
      .o_done_err(),
      .o_cancel_valid(), .i_cancel_ready('1), .o_cancel_tag(), .o_cancel_gen(),
      .o_rel_valid(rel_valid), .i_rel_ready(1'b1), .o_rel_tag(), .o_rel_gen(), .o_rel_cause(),
      .i_cpl_valid(cpl_valid), .o_cpl_ready(cpl_ready), .i_cpl_tag(cpl_tag), .i_cpl_gen(cpl_gen),
      .i_cpl_sqid(cpl_sqid), .i_cpl_cid(cpl_cid), .i_cpl_epoch(cpl_epoch), .i_cpl_status('0),
      .o_cqe_valid(cqe_valid), .i_cqe_ready(1'b1), .o_cqe_cqid(cqe_cqid), .o_cqe_sqid(cqe_sqid),
      .o_cqe_cid(cqe_cid), .o_cqe_status(cqe_status),
      .o_qsc_req(qsc_req), .i_qsc_ack(qsc_ack), .o_erst_req(erst_req), .i_erst_done(erst_done),
      .i_tap_arvalid('0), .i_tap_arready('1), .i_tap_arid('0),
      .i_tap_rvalid('0), .i_tap_rready('1), .i_tap_rid('0), .i_tap_rlast('0), .i_tap_rresp('0),
      .i_tap_awvalid(tap_awvalid), .i_tap_awready('1), .i_tap_awid(tap_awid),
      .i_tap_wvalid(tap_wvalid), .i_tap_wready('1), .i_tap_wlast(tap_wlast), .i_tap_wstrb('0),
      .i_tap_bvalid(tap_bvalid), .i_tap_bready('1), .i_tap_bid(tap_bid), .i_tap_bresp(tap_bresp),
      .i_par_err('0),
      .i_hcmd_valid(hcmd_valid), .o_hcmd_ready(hcmd_ready), .i_hcmd_op(hcmd_op),
      .i_hcmd_ticket(hcmd_ticket), .i_hcmd_sqid(hcmd_sqid), .i_hcmd_cqid(hcmd_cqid),
      .o_hdone_valid(hdone_valid), .i_hdone_ready(hdone_ready), .o_hdone_ticket(hdone_ticket),
      .o_hdone_op(hdone_op), .o_hdone_result(hdone_result), .o_hdone_qid(hdone_qid),
      .o_ctrl_state(ctrl_state), .o_q_clear(q_clear), .o_cq_busy(cq_busy),
      .i_cqe_drop_valid(drop_valid), .i_cqe_drop_cqid(drop_cqid),
      .i_contain_mask(contain_mask), .o_fevt_valid(fevt_valid), .i_fevt_ready(fevt_ready),
      .o_fevt_qid(fevt_qid),
      .o_evs_valid(evs_valid), .o_evs_class(evs_class), .o_evs_sev(evs_sev), .o_evs_func(evs_func),
      .o_evs_src(evs_src), .o_evs_qid_valid(evs_qid_valid), .o_evs_qid(evs_qid),
      .o_evs_tag_valid(evs_tag_valid), .o_evs_tag(evs_tag)
  );

  // neighbors that answer at once
  always @(posedge clk) begin
    qsc_ack    <= qsc_req;
    erst_done  <= erst_req;
    gfence_ack <= gfence;
  end

  // the fetch engine acknowledges every fence in the next cycle
  always @(posedge clk) begin
    if (fack_valid && fack_ready) begin
      fack_valid <= 1'b0;
    end
    if (rst_n && qctl_valid && qctl_op == QCTL_FENCE) begin
      fack_valid <= 1'b1;
      fack_qid   <= qctl_qid;
    end
  end

  // records of the outputs
  int        q_clears = 0;
  int        evs_seen = 0;
  int        evs_func_seen = 0;
  logic [EPOCH_W-1:0] epoch_of[NUM_Q];
  typedef struct {
    logic [HTICKET_W-1:0] ticket;
    fw_op_e               op;
    fw_result_e           result;
    logic [QID_W-1:0]     qid;
  } hdone_t;
  hdone_t    hdones[$];

  always @(posedge clk) begin
    if (rst_n) begin
      q_clears += int'(q_clear);
      if (qctl_valid && qctl_op == QCTL_ENABLE) begin
        epoch_of[qctl_qid] = qctl_epoch;
      end
      if (hdone_valid && hdone_ready) begin
        hdones.push_back('{hdone_ticket, hdone_op, hdone_result, hdone_qid});
      end
      if (evs_valid) begin
        evs_seen++;
        if (evs_func) begin
          evs_func_seen++;
          if (evs_class != EV_SLVERR || evs_sev != SEV_QUEUE || int'(evs_src) != ENG_CQP
              || !evs_qid_valid || evs_qid != QID_W'(1) || evs_tag_valid) begin
            fail($sformatf("function event on the stream: class %0d sev %0d src %0d qid %0d/%0d",
                           evs_class, evs_sev, evs_src, evs_qid_valid, evs_qid));
          end
        end
      end
    end
  end

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // Inputs change after a rising edge and outputs are read at the falling
  // edge, so a handshake seen at the falling edge takes place at the next
  // rising edge.
  task automatic hreg_write(logic [7:0] addr, logic [31:0] data);
    @(posedge clk);
    hreg_valid <= 1'b1;
    hreg_addr  <= addr;
    hreg_data  <= data;
    do @(negedge clk); while (!hreg_ready);
    @(posedge clk);
    hreg_valid <= 1'b0;
  endtask

  task automatic apb_access(logic write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(posedge clk);
    apb_psel   <= 1'b1;
    apb_pwrite <= write;
    apb_paddr  <= addr;
    apb_pwdata <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(negedge clk); while (!apb_pready);
    rdata = apb_prdata;
    @(posedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // hardware command, taken without waiting for its done entry
  task automatic hcmd(fw_op_e op, int ticket, int sqid, int cqid);
    @(posedge clk);
    hcmd_valid  <= 1'b1;
    hcmd_op     <= op;
    hcmd_ticket <= HTICKET_W'(ticket);
    hcmd_sqid   <= QID_W'(sqid);
    hcmd_cqid   <= QID_W'(cqid);
    do @(negedge clk); while (!hcmd_ready);
    @(posedge clk);
    hcmd_valid <= 1'b0;
  endtask

  task automatic expect_hdone(int ticket, fw_op_e op, fw_result_e result, int qid);
    int waited;
    waited = 0;
    while (hdones.size() == 0 && waited < 3000) begin
      @(negedge clk);
      waited++;
    end
    if (hdones.size() == 0) begin
      fail($sformatf("no done entry for hardware ticket %0d", ticket));
      return;
    end
    if (hdones[0].ticket != HTICKET_W'(ticket) || hdones[0].op != op || hdones[0].result != result
        || hdones[0].qid != QID_W'(qid)) begin
      fail($sformatf("hardware done ticket %0d op %0d result %0d qid %0d, expected %0d %0d %0d %0d",
                     hdones[0].ticket, hdones[0].op, hdones[0].result, hdones[0].qid, ticket, op,
                     result, qid));
    end
    void'(hdones.pop_front());
  endtask

  // one command on SQ 1 through insert and completion request to o_cqe
  task automatic one_completion(int cid);
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
    @(posedge clk);
    ins_valid <= 1'b1;
    ins_sqid  <= QID_W'(1);
    ins_cid   <= CID_W'(cid);
    ins_epoch <= epoch_of[1];
    do @(negedge clk); while (!ins_ready);
    @(posedge clk);
    ins_valid <= 1'b0;
    do @(negedge clk); while (!ins_rsp_valid);
    if (!ins_rsp_ok) fail("insert refused");
    tag = ins_rsp_tag;
    gen = ins_rsp_gen;
    @(posedge clk);
    cpl_valid <= 1'b1;
    cpl_tag   <= tag;
    cpl_gen   <= gen;
    cpl_sqid  <= QID_W'(1);
    cpl_cid   <= CID_W'(cid);
    cpl_epoch <= epoch_of[1];
    do @(negedge clk); while (!cpl_ready);
    @(posedge clk);
    cpl_valid <= 1'b0;
    do @(negedge clk); while (!cqe_valid);
    if (cqe_cqid != QID_W'(1) || cqe_cid != CID_W'(cid)) fail("completion on the wrong CQ");
    @(negedge clk);
    if (!cq_busy[1]) fail("o_cq_busy[1] low with a completion not written");
  endtask

  initial begin
    logic [31:0] value;
    int taken;
    int waited;
    int fw_take_cycle;
    int hw_take_cycle;
    int both_cycle;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (ctrl_state != CST_DISABLED) fail("controller state not DISABLED after reset");

    // enable
    hreg_write(HREG_CC, 32'h1);
    repeat (3000) begin
      @(negedge clk);
      if (csts_rdy) break;
    end
    if (!csts_rdy) fail("CSTS.RDY did not rise");
    if (ctrl_state != CST_READY) fail("controller state not READY");

    // creates and refused ops through the hardware port
    hcmd(OP_CREATE_CQ, 5, 0, 1);
    expect_hdone(5, OP_CREATE_CQ, RES_OK, 1);
    hcmd(OP_CREATE_SQ, 6, 1, 1);
    expect_hdone(6, OP_CREATE_SQ, RES_OK, 1);
    hcmd(OP_ABORT, 7, 1, 0);
    expect_hdone(7, OP_ABORT, RES_INVALID, 1);
    hcmd(OP_RESET_ENGINE, 8, 0, 0);
    expect_hdone(8, OP_RESET_ENGINE, RES_INVALID, 0);

    // at most 8 unanswered hardware commands while o_hdone is held; the ninth
    // waits with its valid held until o_hdone moves
    hdone_ready <= 1'b0;
    taken = 0;
    for (int k = 0; k < 9; k++) begin
      @(posedge clk);
      hcmd_valid  <= 1'b1;
      hcmd_op     <= OP_NOP;
      hcmd_ticket <= HTICKET_W'(k);
      hcmd_sqid   <= '0;
      hcmd_cqid   <= '0;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!hcmd_ready && waited < 50);
      if (!hcmd_ready) begin
        if (taken != 8) fail($sformatf("%0d hardware commands taken with o_hdone held", taken));
        if (!hdone_valid) fail("no hardware done entry offered");
        @(posedge clk);
        hdone_ready <= 1'b1;
        do @(negedge clk); while (!hcmd_ready);
      end
      taken++;
    end
    @(posedge clk);
    hcmd_valid  <= 1'b0;
    hdone_ready <= 1'b1;
    if (taken != 9) fail($sformatf("%0d of 9 hardware commands taken", taken));
    for (int k = 0; k < 9; k++) begin
      expect_hdone(k, OP_NOP, RES_INVALID, 0);
    end
    repeat (20) @(posedge clk);

    // A firmware and a hardware command wait together behind a firmware
    // RESET_ENGINE in the head. The firmware source was taken last, so the
    // hardware command goes first.
    apb_access(1'b1, 12'h010, 32'h0000_0000, value);
    apb_access(1'b1, 12'h018, {16'h0, 8'h32, 4'h0, 4'(OP_RESET_ENGINE)}, value);
    fw_take_cycle = -1;
    hw_take_cycle = -1;
    both_cycle = -1;
    fork
      apb_access(1'b1, 12'h018, {16'h0, 8'h33, 4'h0, 4'(OP_DELETE_SQ)}, value);
      hcmd(OP_DELETE_SQ, 11, 0, 0);
      repeat (200) begin
        @(negedge clk);
        if (dut.u_tdn.i_cmd_valid && hcmd_valid && both_cycle < 0) both_cycle = cycle;
        if (dut.u_tdn.u_merge.fw_take && dut.u_tdn.i_cmd_op == OP_DELETE_SQ && fw_take_cycle < 0) begin
          fw_take_cycle = cycle;
        end
        if (dut.u_tdn.u_merge.hw_take && hw_take_cycle < 0) hw_take_cycle = cycle;
      end
    join
    expect_hdone(11, OP_DELETE_SQ, RES_INVALID, 0);
    apb_access(1'b0, 12'h020, 32'h0, value);
    if (value[31] != 1'b1 || value[7:0] != 8'h32 || value[14:12] != RES_OK) begin
      fail($sformatf("firmware done entry 0x%08h, expected RESET_ENGINE OK", value));
    end
    apb_access(1'b0, 12'h020, 32'h0, value);
    if (value[31] != 1'b1 || value[7:0] != 8'h33 || value[14:12] != RES_INVALID) begin
      fail($sformatf("firmware done entry 0x%08h, expected DELETE_SQ INVALID", value));
    end
    $display("merge: both waiting from cycle %0d, hardware taken at %0d, firmware at %0d",
             both_cycle, hw_take_cycle, fw_take_cycle);
    if (both_cycle < 0 || hw_take_cycle < 0 || fw_take_cycle <= hw_take_cycle) begin
      fail("the waiting commands were not taken hardware first, one at a time");
    end

    // a completion dropped after o_cqe
    one_completion('h42);
    @(posedge clk);
    drop_valid <= 1'b1;
    drop_cqid  <= QID_W'(1);
    @(posedge clk);
    drop_valid <= 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (cq_busy[1]) fail("o_cq_busy[1] high after the drop of its only completion");

    // a contained SLVERR on the CQ post write of a completion
    one_completion('h43);
    @(posedge clk);
    contain_mask    <= '0;
    contain_mask[1] <= 1'b1;
    tap_awvalid[ENG_CQP] <= 1'b1;
    tap_awid[ENG_CQP]    <= AXI_ID_W'(1);
    tap_wvalid[ENG_CQP]  <= 1'b1;
    tap_wlast[ENG_CQP]   <= 1'b1;
    @(posedge clk);
    tap_awvalid[ENG_CQP] <= 1'b0;
    tap_wvalid[ENG_CQP]  <= 1'b0;
    tap_wlast[ENG_CQP]   <= 1'b0;
    tap_bvalid[ENG_CQP]  <= 1'b1;
    tap_bid[ENG_CQP]     <= AXI_ID_W'(1);
    tap_bresp[ENG_CQP]   <= 2'b10;
    @(posedge clk);
    tap_bvalid[ENG_CQP] <= 1'b0;
    tap_bresp[ENG_CQP]  <= 2'b00;
    repeat (20) begin
      @(negedge clk);
      if (fevt_valid) break;
    end
    if (!fevt_valid) fail("no function event");
    if (fevt_qid != QID_W'(1)) fail($sformatf("function event for QID %0d", fevt_qid));
    repeat (5) @(negedge clk);
    if (!fevt_valid || fevt_qid != QID_W'(1)) fail("function event not held");
    @(posedge clk);
    fevt_ready <= 1'b1;
    @(posedge clk);
    fevt_ready <= 1'b0;
    repeat (20) @(negedge clk);
    if (fevt_valid) fail("function event offered twice");
    if (csts_cfs || ctrl_state != CST_READY) fail("a contained event made the controller fatal");
    if (evs_func_seen != 1) fail($sformatf("%0d function events on the event stream", evs_func_seen));
    if (cq_busy[1]) fail("o_cq_busy[1] high after the B response of its only completion");

    // teardown of SQ 1 and CQ 1 through the hardware port
    hcmd(OP_DELETE_SQ, 12, 1, 0);
    expect_hdone(12, OP_DELETE_SQ, RES_OK, 1);
    hcmd(OP_DELETE_CQ, 13, 0, 1);
    expect_hdone(13, OP_DELETE_CQ, RES_OK, 1);

    // controller reset: one queue clear
    hreg_write(HREG_CC, 32'h0);
    repeat (5000) begin
      @(negedge clk);
      if (!csts_rdy && ctrl_state == CST_DISABLED) break;
    end
    if (csts_rdy || ctrl_state != CST_DISABLED) fail("controller reset did not end");
    if (q_clears != 1) fail($sformatf("%0d queue clear pulses in one controller reset", q_clears));
    if (evs_seen == 0) fail("no event on the event stream");

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
