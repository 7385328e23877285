module tb_sqs_vqm_cmd;
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::severity_e;
  import sqs_pkg::OP_NOP;
  import sqs_pkg::OP_CREATE_SQ;
  import sqs_pkg::OP_CREATE_CQ;
  import sqs_pkg::OP_DELETE_SQ;
  import sqs_pkg::OP_DELETE_CQ;
  import sqs_pkg::OP_ABORT;
  import sqs_pkg::RES_OK;
  import sqs_pkg::RES_REFUSED;
  import sqs_pkg::RES_FLUSHED;
  import sqs_pkg::RES_INVALID;
  import sqs_pkg::CST_DISABLED;
  import sqs_pkg::CST_ENABLING;
  import sqs_pkg::CST_READY;
  import sqs_pkg::CST_SHN_WAIT;
  import sqs_pkg::CST_RESETTING;
  import sqs_pkg::SEV_LOG;
  import sqs_pkg::SEV_QUEUE;
  import sqs_vqm_pkg::*;

  localparam int TIMEOUT = 200;

  typedef struct {
    int ticket;
    fw_op_e op;
    int qid;
    int cqid;
  } hcmd_rec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic push_valid = 1'b0;
  logic push_ready;
  fw_cmd_t push_cmd = '0;
  logic done_valid;
  logic done_pop = 1'b0;
  fw_done_t done;
  logic [3:0] cmd_count;
  logic [3:0] done_count;

  logic ecmd_valid = 1'b0;
  logic ecmd_ready;
  fw_op_e ecmd_op = OP_NOP;
  logic [FN_W-1:0] ecmd_fn = '0;
  logic [PQ_W-1:0] ecmd_pq = '0;
  logic [PQ_W-1:0] ecmd_cq = '0;
  logic [QSIZE_W-1:0] ecmd_size = '0;
  logic edone_valid;
  fw_op_e edone_op;
  logic [FN_W-1:0] edone_fn;
  logic [PQ_W-1:0] edone_pq;
  fw_result_e edone_result;

  logic [NUM_FN-1:0][PQ_W-1:0] fn_base = '0;
  logic [NUM_FN-1:0][PQ_CNT_W-1:0] fn_count = '0;
  logic [NUM_FN-1:0] fn_cmd_ok = '0;
  logic [NUM_FN-1:0] fw_idle;

  logic hcmd_valid;
  logic hcmd_ready = 1'b1;
  fw_op_e hcmd_op;
  logic [HTICKET_W-1:0] hcmd_ticket;
  logic [PQ_W-1:0] hcmd_qid;
  logic [PQ_W-1:0] hcmd_cqid;
  logic hdone_valid = 1'b0;
  logic hdone_ready;
  logic [HTICKET_W-1:0] hdone_ticket = '0;
  fw_op_e hdone_op = OP_NOP;
  logic [PQ_W-1:0] hdone_qid = '0;
  fw_result_e hdone_result = RES_OK;

  ctrl_state_e ctrl_state = CST_READY;
  logic q_clear = 1'b0;
  logic [ADM_SIZE_W-1:0] adm_sq_size = 12'd63;
  logic [ADM_SIZE_W-1:0] adm_cq_size = 12'd31;
  logic evt_valid = 1'b0;
  severity_e evt_sev = SEV_LOG;
  logic evt_contained = 1'b0;
  logic evt_qid_valid = 1'b0;
  logic [PQ_W-1:0] evt_qid = '0;

  logic [NUM_PQ-1:0] sq_live;
  logic [NUM_PQ-1:0] sq_dying;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] sq_size;
  logic [NUM_PQ-1:0][PQ_W-1:0] sq_cq;
  logic [NUM_PQ-1:0] cq_live;
  logic [NUM_PQ-1:0] cq_dying;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] cq_size;
  logic sq_create_valid;
  logic [PQ_W-1:0] sq_create_pq;
  logic cq_create_valid;
  logic [PQ_W-1:0] cq_create_pq;
  logic cmd_refuse;

  hcmd_rec_t issued[$];
  int refusals = 0;
  int errors = 0;
  int checks = 0;
  int unsigned seed;

  sqs_vqm_cmd dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_push_valid     (push_valid),
      .o_push_ready     (push_ready),
      .i_push_cmd       (push_cmd),
      .o_done_valid     (done_valid),
      .i_done_pop       (done_pop),
      .o_done           (done),
      .o_cmd_count      (cmd_count),
      .o_done_count     (done_count),
      .i_ecmd_valid     (ecmd_valid),
      .o_ecmd_ready     (ecmd_ready),
      .i_ecmd_op        (ecmd_op),
      .i_ecmd_fn        (ecmd_fn),
      .i_ecmd_pq        (ecmd_pq),
      .i_ecmd_cq        (ecmd_cq),
      .i_ecmd_size      (ecmd_size),
      .o_edone_valid    (edone_valid),
      .o_edone_op       (edone_op),
      .o_edone_fn       (edone_fn),
      .o_edone_pq       (edone_pq),
      .o_edone_result   (edone_result),
      .i_fn_base        (fn_base),
      .i_fn_count       (fn_count),
      .i_fn_cmd_ok      (fn_cmd_ok),
      .o_fw_idle        (fw_idle),
      .o_hcmd_valid     (hcmd_valid),
      .i_hcmd_ready     (hcmd_ready),
      .o_hcmd_op        (hcmd_op),
      .o_hcmd_ticket    (hcmd_ticket),
      .o_hcmd_sqid      (hcmd_qid),
      .o_hcmd_cqid      (hcmd_cqid),
      .i_hdone_valid    (hdone_valid),
      .o_hdone_ready    (hdone_ready),
      .i_hdone_ticket   (hdone_ticket),
      .i_hdone_op       (hdone_op),
      .i_hdone_qid      (hdone_qid),
      .i_hdone_result   (hdone_result),
      .i_ctrl_state     (ctrl_state),
      .i_q_clear        (q_clear),
      .i_adm_sq_size    (adm_sq_size),
      .i_adm_cq_size    (adm_cq_size),
      .i_evt_valid      (evt_valid),
      .i_evt_sev        (evt_sev),
      .i_evt_contained  (evt_contained),
      .i_evt_qid_valid  (evt_qid_valid),
      .i_evt_qid        (evt_qid),
      .o_sq_live        (sq_live),
      .o_sq_dying       (sq_dying),
      .o_sq_size        (sq_size),
      .o_sq_cq          (sq_cq),
      .o_cq_live        (cq_live),
      .o_cq_dying       (cq_dying),
      .o_cq_size        (cq_size),
      .o_sq_create_valid(sq_create_valid),
      .o_sq_create_pq   (sq_create_pq),
      .o_cq_create_valid(cq_create_valid),
      .o_cq_create_pq   (cq_create_pq),
      .o_cmd_refuse     (cmd_refuse)
  );

  always #5 clk = ~clk;

  // sqs_eru side: record every command handed over
  always @(posedge clk) begin
    if (rst_n && hcmd_valid && hcmd_ready) begin
      issued.push_back('{int'(hcmd_ticket), hcmd_op, int'(hcmd_qid), int'(hcmd_cqid)});
    end
    if (rst_n && cmd_refuse) begin
      refusals++;
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s at %0t", what, $time);
    end
  endfunction

  task automatic push(fw_op_e op, int fn, int vqid, int cq_vqid, int size, int ticket);
    @(negedge clk);
    push_valid <= 1'b1;
    push_cmd <= '{
        op: op,
        fn: FN_W'(fn),
        vqid: PQ_W'(vqid),
        cq_vqid: PQ_W'(cq_vqid),
        size: QSIZE_W'(size),
        ticket: FW_TICKET_W'(ticket)
    };
    do @(posedge clk); while (!push_ready);
    @(negedge clk);
    push_valid <= 1'b0;
  endtask

  task automatic engine(fw_op_e op, int fn, int pq, int cq, int size);
    @(negedge clk);
    ecmd_valid <= 1'b1;
    ecmd_op <= op;
    ecmd_fn <= FN_W'(fn);
    ecmd_pq <= PQ_W'(pq);
    ecmd_cq <= PQ_W'(cq);
    ecmd_size <= QSIZE_W'(size);
    do @(posedge clk); while (!ecmd_ready);
    @(negedge clk);
    ecmd_valid <= 1'b0;
  endtask

  // the next command handed to sqs_eru
  task automatic next_hcmd(output hcmd_rec_t rec);
    int waited = 0;
    while (issued.size() == 0 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(issued.size() != 0, "no command reached sqs_eru");
    rec = (issued.size() != 0) ? issued.pop_front() : '{-1, OP_NOP, -1, -1};
  endtask

  task automatic finish(hcmd_rec_t rec, fw_result_e result);
    @(negedge clk);
    check(hdone_ready, "done not taken");
    hdone_valid <= 1'b1;
    hdone_ticket <= HTICKET_W'(rec.ticket);
    hdone_op <= rec.op;
    hdone_qid <= PQ_W'(rec.qid);
    hdone_result <= result;
    @(negedge clk);
    hdone_valid <= 1'b0;
  endtask

  // the head of the done fifo, popped
  task automatic expect_done(int ticket, fw_op_e op, fw_result_e result, int fn, int vqid);
    int waited = 0;
    @(negedge clk);
    while (!done_valid && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(done_valid, $sformatf("no done entry for ticket %0d", ticket));
    check(
        int'(done.ticket) == ticket && done.op == op && done.result == result
          && int'(done.fn) == fn && int'(done.vqid) == vqid,
        $sformatf(
        "done %0d/%s/%s/%0d/%0d, expected %0d/%s/%s/%0d/%0d",
        done.ticket,
        done.op.name(),
        done.result.name(),
        done.fn,
        done.vqid,
        ticket,
        op.name(),
        result.name(),
        fn,
        vqid
        ));
    done_pop <= 1'b1;
    @(negedge clk);
    done_pop <= 1'b0;
  endtask

  task automatic expect_edone(fw_op_e op, int fn, int pq, fw_result_e result);
    int waited = 0;
    while (!edone_valid && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(
        edone_valid && edone_op == op && int'(edone_fn) == fn && int'(edone_pq) == pq
          && edone_result == result,
        $sformatf("engine done %s fn %0d pq %0d missing", op.name(), fn, pq));
    @(negedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // firmware checks in their order, each ending INVALID or REFUSED
  task automatic test_checks();
    int refusals_start = refusals;
    push(OP_ABORT, 2, 1, 0, 0, 1);
    expect_done(1, OP_ABORT, RES_INVALID, 2, 1);
    push(OP_NOP, 4, 1, 0, 0, 2);
    expect_done(2, OP_NOP, RES_INVALID, 4, 1);
    push(OP_CREATE_CQ, 4, 1, 0, 7, 3);
    expect_done(3, OP_CREATE_CQ, RES_REFUSED, 4, 1);
    push(OP_CREATE_CQ, 4, 0, 0, 0, 4);
    expect_done(4, OP_CREATE_CQ, RES_REFUSED, 4, 0);
    push(OP_DELETE_SQ, 2, 0, 0, 0, 5);
    expect_done(5, OP_DELETE_SQ, RES_INVALID, 2, 0);
    push(OP_DELETE_SQ, 2, 4, 0, 0, 6);
    expect_done(6, OP_DELETE_SQ, RES_INVALID, 2, 4);
    push(OP_CREATE_SQ, 2, 2, 0, 7, 7);
    expect_done(7, OP_CREATE_SQ, RES_INVALID, 2, 2);
    push(OP_CREATE_SQ, 2, 2, 4, 7, 8);
    expect_done(8, OP_CREATE_SQ, RES_INVALID, 2, 2);
    push(OP_CREATE_CQ, 2, 2, 0, 0, 9);
    expect_done(9, OP_CREATE_CQ, RES_INVALID, 2, 2);
    idle(2);
    check(refusals - refusals_start == 9, $sformatf(
          "%0d refusals counted, expected 9", refusals - refusals_start));
    check(issued.size() == 0, "a failed command reached sqs_eru");
  endtask

  // creates and deletes in function terms, and the queue table after each
  task automatic test_queues();
    hcmd_rec_t cq_cmd;
    hcmd_rec_t sq_cmd;
    hcmd_rec_t del_cmd;
    push(OP_CREATE_CQ, 2, 3, 0, 15, 20);
    next_hcmd(cq_cmd);
    check(cq_cmd.op == OP_CREATE_CQ && cq_cmd.qid == 13, "CREATE_CQ not translated to pq 13");
    check(!fw_idle[2], "fw_idle high with a command at sqs_eru");
    check(cq_live[13] && int'(cq_size[13]) == 15, "CQ 13 not live at its handshake");
    push(OP_CREATE_SQ, 2, 3, 3, 31, 21);
    next_hcmd(sq_cmd);
    check(sq_cmd.op == OP_CREATE_SQ && sq_cmd.qid == 13 && sq_cmd.cqid == 13,
          "CREATE_SQ not translated to pq 13 bound to 13");
    check(sq_live[13] && int'(sq_size[13]) == 31 && int'(sq_cq[13]) == 13, "SQ 13 not live");
    check(sq_cmd.ticket != cq_cmd.ticket, "two commands share a ticket");
    finish(sq_cmd, RES_OK);
    finish(cq_cmd, RES_OK);
    expect_done(21, OP_CREATE_SQ, RES_OK, 2, 3);
    expect_done(20, OP_CREATE_CQ, RES_OK, 2, 3);
    idle(1);
    check(fw_idle[2], "fw_idle low after every done");
    check(sq_live[13] && cq_live[13], "queues gone after an OK create");

    // a create that fails is removed again
    push(OP_CREATE_CQ, 2, 2, 0, 7, 22);
    next_hcmd(cq_cmd);
    idle(1);
    check(cq_live[12], "CQ 12 not live at its handshake");
    finish(cq_cmd, RES_INVALID);
    expect_done(22, OP_CREATE_CQ, RES_INVALID, 2, 2);
    check(!cq_live[12], "CQ 12 live after a failed create");

    // a second create of a live queue leaves it alone
    push(OP_CREATE_SQ, 2, 3, 1, 5, 23);
    next_hcmd(sq_cmd);
    idle(1);
    finish(sq_cmd, RES_REFUSED);
    expect_done(23, OP_CREATE_SQ, RES_REFUSED, 2, 3);
    check(sq_live[13] && int'(sq_size[13]) == 31, "a refused create changed SQ 13");

    // delete: dying at the handshake, gone at the done
    push(OP_DELETE_SQ, 2, 3, 0, 0, 24);
    next_hcmd(del_cmd);
    idle(1);
    check(sq_live[13] && sq_dying[13], "SQ 13 not dying after its delete was handed over");
    finish(del_cmd, RES_OK);
    expect_done(24, OP_DELETE_SQ, RES_OK, 2, 3);
    check(!sq_live[13] && !sq_dying[13], "SQ 13 left after its delete");

    // a refused DELETE_CQ leaves the CQ as it was
    push(OP_DELETE_CQ, 2, 3, 0, 0, 25);
    next_hcmd(del_cmd);
    idle(1);
    check(cq_dying[13], "CQ 13 not dying");
    finish(del_cmd, RES_REFUSED);
    expect_done(25, OP_DELETE_CQ, RES_REFUSED, 2, 3);
    check(cq_live[13] && !cq_dying[13], "a refused DELETE_CQ changed CQ 13");

    // a FLUSHED done changes nothing
    push(OP_DELETE_CQ, 2, 3, 0, 0, 26);
    next_hcmd(del_cmd);
    finish(del_cmd, RES_FLUSHED);
    expect_done(26, OP_DELETE_CQ, RES_FLUSHED, 2, 3);
    check(cq_live[13] && cq_dying[13], "a FLUSHED done changed CQ 13");

    // the queue clear removes every queue
    @(negedge clk);
    q_clear <= 1'b1;
    @(negedge clk);
    q_clear <= 1'b0;
    check(sq_live == '0 && cq_live == '0 && cq_dying == '0, "queues left after the queue clear");
  endtask

  // engine commands share the port, round robin with firmware commands, and
  // their dones go back to the engine
  task automatic test_engine();
    hcmd_rec_t first;
    hcmd_rec_t second;
    hcmd_rec_t third;
    @(negedge clk);
    hcmd_ready <= 1'b0;
    engine(OP_CREATE_CQ, 3, 20, 20, 9);
    idle(4);
    push(OP_CREATE_CQ, 2, 1, 0, 9, 30);
    engine(OP_CREATE_SQ, 3, 20, 20, 9);
    idle(6);
    hcmd_ready <= 1'b1;
    next_hcmd(first);
    next_hcmd(second);
    next_hcmd(third);
    check(
        first.qid == 20 && first.op == OP_CREATE_CQ && second.qid == 11
          && second.op == OP_CREATE_CQ && third.op == OP_CREATE_SQ && third.cqid == 20,
        "engine and firmware commands not taken in turn");
    finish(second, RES_OK);
    expect_done(30, OP_CREATE_CQ, RES_OK, 2, 1);
    finish(first, RES_OK);
    expect_edone(OP_CREATE_CQ, 3, 20, RES_OK);
    finish(third, RES_OK);
    expect_edone(OP_CREATE_SQ, 3, 20, RES_OK);
    check(done_count == '0, "an engine done reached the done fifo");
    check(sq_live[20] && cq_live[20] && int'(sq_cq[20]) == 20, "engine creates not in the table");

    // a queue event not contained marks the SQ dying, a contained one does not
    @(negedge clk);
    evt_valid <= 1'b1;
    evt_qid_valid <= 1'b1;
    evt_qid <= PQ_W'(20);
    evt_sev <= SEV_QUEUE;
    evt_contained <= 1'b1;
    @(negedge clk);
    check(!sq_dying[20], "a contained event marked SQ 20 dying");
    evt_contained <= 1'b0;
    @(negedge clk);
    evt_valid <= 1'b0;
    check(sq_dying[20], "a queue event did not mark SQ 20 dying");

    // and the teardown's delete still reaches it and removes it
    engine(OP_DELETE_SQ, 3, 20, 0, 0);
    next_hcmd(first);
    finish(first, RES_REFUSED);
    expect_edone(OP_DELETE_SQ, 3, 20, RES_REFUSED);
    check(!sq_live[20], "SQ 20 left after its delete was refused");
  endtask

  // at most 16 commands at sqs_eru, each with its own ticket
  task automatic test_tickets();
    hcmd_rec_t held[$];
    hcmd_rec_t rec;
    bit [15:0] seen;
    for (int count = 0; count < 18; count++) begin
      engine(OP_DELETE_CQ, 3, 30 + count, 0, 0);
    end
    idle(20);
    check(issued.size() == 16, $sformatf("%0d commands outstanding, expected 16", issued.size()));
    seen = '0;
    while (issued.size() != 0) begin
      rec = issued.pop_front();
      check(!seen[rec.ticket], "a ticket used twice");
      seen[rec.ticket] = 1'b1;
      held.push_back(rec);
    end
    // done order is the return order
    for (int count = held.size() - 1; count >= 0; count--) begin
      finish(held[count], RES_OK);
    end
    idle(4);
    check(issued.size() == 2, "the last two commands did not follow the freed tickets");
    while (issued.size() != 0) begin
      rec = issued.pop_front();
      finish(rec, RES_OK);
    end
    idle(4);
  endtask

  // a command waits in the fifo while the done fifo has no room for it
  task automatic test_done_room();
    for (int ticket = 40; ticket < 48; ticket++) begin
      push(OP_NOP, 1, 1, 0, 0, ticket);
    end
    idle(10);
    check(done_count == 4'd8, "done fifo not full");
    push(OP_NOP, 1, 1, 0, 0, 48);
    idle(10);
    check(cmd_count == 4'd1, "a command was taken without room for its done");
    for (int ticket = 40; ticket < 49; ticket++) begin
      expect_done(ticket, OP_NOP, RES_INVALID, 1, 1);
    end
    check(cmd_count == '0, "command left in the fifo");
  endtask

  // the pf admin queues follow the controller of sqs_eru
  task automatic test_admin();
    @(negedge clk);
    ctrl_state <= CST_ENABLING;
    @(negedge clk);
    check(!sq_live[0], "admin SQ live while enabling");
    ctrl_state <= CST_READY;
    @(negedge clk);
    check(sq_live[0] && cq_live[0] && int'(sq_size[0]) == 63 && int'(cq_size[0]) == 31,
          "admin queues not live with their sizes after the enable");
    ctrl_state <= CST_SHN_WAIT;
    idle(2);
    check(sq_live[0], "admin SQ gone in a normal shutdown");
    ctrl_state <= CST_RESETTING;
    @(negedge clk);
    check(!sq_live[0] && !cq_live[0], "admin queues left after the controller reset");
    ctrl_state <= CST_DISABLED;
    idle(2);
    ctrl_state <= CST_READY;
    idle(2);
  endtask

  // a command taken outside a running controller never reaches sqs_eru and
  // ends flushed, also one left in the path by an ended teardown
  task automatic test_reset_sequence();
    @(negedge clk);
    ctrl_state <= CST_RESETTING;
    idle(2);
    engine(OP_CREATE_CQ, 3, 40, 40, 3);
    expect_edone(OP_CREATE_CQ, 3, 40, RES_FLUSHED);
    idle(2);
    check(!cq_live[40], "a create taken during the reset sequence made a queue");
    check(issued.size() == 0, "a command reached sqs_eru during the reset sequence");
    ctrl_state <= CST_DISABLED;
    push(OP_CREATE_CQ, 2, 1, 0, 7, 60);
    expect_done(60, OP_CREATE_CQ, RES_FLUSHED, 2, 1);
    check(issued.size() == 0, "a command reached sqs_eru with the controller disabled");
    ctrl_state <= CST_READY;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // function 2 owns pqs 10 to 13, function 3 pqs 20 to 23
    for (int fn = 0; fn < NUM_FN; fn++) begin
      fn_base[fn]  = PQ_W'(2 + 4 * fn);
      fn_count[fn] = PQ_CNT_W'(4);
    end
    fn_base[2] = PQ_W'(10);
    fn_base[3] = PQ_W'(20);
    fn_cmd_ok = '1;
    fn_cmd_ok[4] = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!hdone_ready && !hcmd_valid, "ready or valid while i_rst_n is low");
    end
    rst_n <= 1'b1;
    @(negedge clk);
    check(!hdone_ready && !hcmd_valid, "ready or valid after the first edge with i_rst_n high");
    idle(1);
    check(fw_idle == '1, "fw_idle low after reset");
    test_checks();
    test_queues();
    test_engine();
    test_tickets();
    test_done_room();
    test_admin();
    test_reset_sequence();
    idle(5);
    $display("%0d checks, %0d commands refused by the checks", checks, refusals);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
