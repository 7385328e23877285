// The command unit and a small model of the hardware command port of
// sqs_eru stand around the function unit, so that its teardowns run against
// a queue table.
module tb_sqs_vqm_fn;
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::severity_e;
  import sqs_pkg::OP_NOP;
  import sqs_pkg::OP_CREATE_SQ;
  import sqs_pkg::OP_CREATE_CQ;
  import sqs_pkg::OP_DELETE_SQ;
  import sqs_pkg::OP_DELETE_CQ;
  import sqs_pkg::RES_OK;
  import sqs_pkg::RES_INVALID;
  import sqs_pkg::RES_FLUSHED;
  import sqs_pkg::CST_DISABLED;
  import sqs_pkg::CST_READY;
  import sqs_pkg::CST_RESETTING;
  import sqs_pkg::CST_FATAL;
  import sqs_pkg::SEV_LOG;
  import sqs_pkg::SEV_COMMAND;
  import sqs_pkg::SEV_QUEUE;
  import sqs_vqm_pkg::*;

  localparam int TIMEOUT = 2000;
  localparam int SQ_DELETE_CYCLES = 30;
  localparam int OTHER_CYCLES = 4;

  typedef struct {
    int due;
    int ticket;
    fw_op_e op;
    int qid;
    fw_result_e result;
  } pending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  // vf registers, as the host unit keeps them
  logic [NUM_VF-1:0] cc_en = '0;
  logic [NUM_VF-1:0][1:0] cc_shn = '0;
  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] asqs = '0;
  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] acqs = '0;
  logic [NUM_VF-1:0][ADDR_W-1:0] asq = '0;
  logic [NUM_VF-1:0][ADDR_W-1:0] acq = '0;
  logic [NUM_VF-1:0] reg_clear;
  logic [NUM_VF-1:0] flr_req = '0;
  logic [NUM_VF-1:0] flr_ack;
  logic [NUM_VF-1:0] csts_rdy;
  logic [NUM_VF-1:0] csts_cfs;
  logic [NUM_VF-1:0][1:0] csts_shst;

  // function table
  logic [NUM_FN-1:0] fn_online = '0;
  logic [NUM_FN-1:0][PQ_W-1:0] fn_base = '0;
  logic [NUM_FN-1:0][PQ_CNT_W-1:0] fn_count = '0;
  logic [NUM_PQ-1:0][FN_W-1:0] pq_owner;
  logic [NUM_PQ-1:0] pq_owned;
  logic all_offline;
  logic [NUM_FN-1:0] fn_quiet;

  // sqs_eru view
  ctrl_state_e ctrl_state = CST_READY;
  logic q_clear = 1'b0;
  logic [NUM_PQ-1:0] cq_busy = '0;
  logic evt_valid = 1'b0;
  severity_e evt_sev = SEV_LOG;
  logic evt_contained = 1'b0;
  logic evt_qid_valid = 1'b0;
  logic [PQ_W-1:0] evt_qid = '0;
  logic [NUM_FN-1:0][SLOT_W-1:0] inflight = '0;
  logic [TIMEOUT_W-1:0] shn_timeout = 32'h1_0000;

  // between the two units
  logic [NUM_PQ-1:0] sq_live;
  logic [NUM_PQ-1:0] sq_dying;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] sq_size;
  logic [NUM_PQ-1:0][PQ_W-1:0] sq_cq;
  logic [NUM_PQ-1:0] cq_live;
  logic [NUM_PQ-1:0] cq_dying;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] cq_size;
  logic [NUM_FN-1:0] fw_idle;
  logic ecmd_valid;
  logic ecmd_ready;
  fw_op_e ecmd_op;
  logic [FN_W-1:0] ecmd_fn;
  logic [PQ_W-1:0] ecmd_pq;
  logic [PQ_W-1:0] ecmd_cq;
  logic [QSIZE_W-1:0] ecmd_size;
  logic edone_valid;
  fw_op_e edone_op;
  logic [FN_W-1:0] edone_fn;
  logic [PQ_W-1:0] edone_pq;
  fw_result_e edone_result;
  logic [NUM_FN-1:0] cmd_ok;

  // admin contexts
  logic actx_valid;
  logic actx_ready = 1'b1;
  logic [FN_W-1:0] actx_fn;
  logic [PQ_W-1:0] actx_pq;
  logic [ADDR_W-1:0] actx_sq_base;
  logic [ADM_SIZE_W-1:0] actx_sq_size;
  logic [ADDR_W-1:0] actx_cq_base;
  logic [ADM_SIZE_W-1:0] actx_cq_size;

  logic [NUM_FN-1:0] db_ok;
  logic [NUM_FN-1:0] grant_ok;
  logic [NUM_FN-1:0] cpl_drop;
  fn_state_e [NUM_FN-1:0] fn_state;
  logic fn_fatal;

  // firmware side of the command unit
  logic push_valid = 1'b0;
  logic push_ready;
  fw_cmd_t push_cmd = '0;
  logic done_valid;
  logic done_pop = 1'b0;
  fw_done_t done;

  // hardware command port of sqs_eru
  logic hcmd_valid;
  logic hcmd_ready = 1'b1;
  logic hcmd_hold = 1'b0;
  int hcmd_pace = 1;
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

  pending_t pending[$];
  int fail_create_pq = -1;
  int create_cycles = OTHER_CYCLES;
  int errors = 0;
  int checks = 0;
  int fatal_pulses = 0;
  int sq_deletes[NUM_PQ];
  int cq_deletes[NUM_PQ];
  int actx_count = 0;
  int sq_delete_fns[$];
  int cq_delete_fns[$];
  int unsigned seed;

  sqs_vqm_fn dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_vf_cc_en     (cc_en),
      .i_vf_cc_shn    (cc_shn),
      .i_vf_asqs      (asqs),
      .i_vf_acqs      (acqs),
      .i_vf_asq       (asq),
      .i_vf_acq       (acq),
      .o_vf_reg_clear (reg_clear),
      .i_vf_flr_req   (flr_req),
      .o_vf_flr_ack   (flr_ack),
      .o_vf_csts_rdy  (csts_rdy),
      .o_vf_csts_cfs  (csts_cfs),
      .o_vf_csts_shst (csts_shst),
      .i_fn_online    (fn_online),
      .i_fn_base      (fn_base),
      .i_fn_count     (fn_count),
      .i_pq_owner     (pq_owner),
      .i_pq_owned     (pq_owned),
      .o_all_offline  (all_offline),
      .o_fn_quiet     (fn_quiet),
      .i_ctrl_state   (ctrl_state),
      .i_q_clear      (q_clear),
      .i_cq_busy      (cq_busy),
      .i_evt_valid    (evt_valid),
      .i_evt_sev      (evt_sev),
      .i_evt_contained(evt_contained),
      .i_evt_qid_valid(evt_qid_valid),
      .i_evt_qid      (evt_qid),
      .i_fn_inflight  (inflight),
      .i_sq_live      (sq_live),
      .i_sq_dying     (sq_dying),
      .i_cq_live      (cq_live),
      .i_cq_dying     (cq_dying),
      .i_fw_idle      (fw_idle),
      .o_ecmd_valid   (ecmd_valid),
      .i_ecmd_ready   (ecmd_ready),
      .o_ecmd_op      (ecmd_op),
      .o_ecmd_fn      (ecmd_fn),
      .o_ecmd_pq      (ecmd_pq),
      .o_ecmd_cq      (ecmd_cq),
      .o_ecmd_size    (ecmd_size),
      .i_edone_valid  (edone_valid),
      .i_edone_op     (edone_op),
      .i_edone_fn     (edone_fn),
      .i_edone_pq     (edone_pq),
      .i_edone_result (edone_result),
      .o_actx_valid   (actx_valid),
      .i_actx_ready   (actx_ready),
      .o_actx_fn      (actx_fn),
      .o_actx_pq      (actx_pq),
      .o_actx_sq_base (actx_sq_base),
      .o_actx_sq_size (actx_sq_size),
      .o_actx_cq_base (actx_cq_base),
      .o_actx_cq_size (actx_cq_size),
      .i_shn_timeout  (shn_timeout),
      .o_fn_db_ok     (db_ok),
      .o_fn_grant_ok  (grant_ok),
      .o_fn_cpl_drop  (cpl_drop),
      .o_fn_cmd_ok    (cmd_ok),
      .o_fn_state     (fn_state),
      .o_fn_fatal     (fn_fatal)
  );

  sqs_vqm_cmd u_cmd (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_push_valid     (push_valid),
      .o_push_ready     (push_ready),
      .i_push_cmd       (push_cmd),
      .o_done_valid     (done_valid),
      .i_done_pop       (done_pop),
      .o_done           (done),
      .o_cmd_count      (),
      .o_done_count     (),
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
      .i_fn_cmd_ok      (cmd_ok),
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
      .i_adm_sq_size    ('0),
      .i_adm_cq_size    ('0),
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
      .o_sq_create_valid(),
      .o_sq_create_pq   (),
      .o_cq_create_valid(),
      .o_cq_create_pq   (),
      .o_cmd_refuse     ()
  );

  always #5 clk = ~clk;

  // sqs_eru takes a hardware command in one cycle of every hcmd_pace
  always @(negedge clk) begin
    hcmd_ready <= !hcmd_hold && cycle % hcmd_pace == 0;
  end

  // owners from the ranges
  always_comb begin
    pq_owner = '0;
    pq_owned = '0;
    for (int fn = 0; fn < NUM_FN; fn++) begin
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        if (pq >= int'(fn_base[fn]) && pq < int'(fn_base[fn]) + int'(fn_count[fn])) begin
          pq_owner[pq] = FN_W'(fn);
          pq_owned[pq] = 1'b1;
        end
      end
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s at %0t", what, $time);
    end
  endfunction

  function automatic bit in_range(int fn, int pq);
    return pq >= int'(fn_base[fn]) && pq < int'(fn_base[fn]) + int'(fn_count[fn]);
  endfunction

  function automatic bit range_empty(int fn);
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      if (in_range(fn, pq) && (sq_live[pq] || cq_live[pq])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // sqs_eru: dones in order, SQ deletes slow, the rest quick
  always @(posedge clk) begin
    cycle <= cycle + 1;
    hdone_valid <= 1'b0;
    if (rst_n && hcmd_valid && hcmd_ready) begin
      pending.push_back('{
                        cycle
                        + (
                        (
                        hcmd_op == OP_DELETE_SQ
                        ) ?
                        SQ_DELETE_CYCLES
                        : (
                        hcmd_op == OP_CREATE_CQ
                        ) ?
                        create_cycles
                        :
                        OTHER_CYCLES
                        ),
                        int'(hcmd_ticket), hcmd_op, int'(hcmd_qid),
                        (
                        ctrl_state == CST_RESETTING
                        ) ?
                        RES_FLUSHED
                        : (
                        (
                        hcmd_op == OP_CREATE_SQ || hcmd_op == OP_CREATE_CQ
                        ) && int'(
                        hcmd_qid
                        ) ==
                        fail_create_pq
                        ) ?
                        RES_INVALID
                        :
                        RES_OK
                        });
    end
    if (rst_n && pending.size() != 0 && pending[0].due <= cycle) begin
      hdone_valid  <= 1'b1;
      hdone_ticket <= HTICKET_W'(pending[0].ticket);
      hdone_op     <= pending[0].op;
      hdone_qid    <= PQ_W'(pending[0].qid);
      hdone_result <= pending[0].result;
      void'(pending.pop_front());
    end
  end

  // the host unit clears the registers of a vf after its flr
  always @(posedge clk) begin
    for (int vf = 0; vf < NUM_VF; vf++) begin
      if (reg_clear[vf]) begin
        cc_en[vf]  <= 1'b0;
        cc_shn[vf] <= '0;
        asqs[vf]   <= '0;
        acqs[vf]   <= '0;
        asq[vf]    <= '0;
        acq[vf]    <= '0;
      end
    end
  end

  // teardown order, seen at the command port
  always @(posedge clk) begin
    if (rst_n && ecmd_valid && ecmd_ready) begin
      if (ecmd_op == OP_DELETE_SQ) begin
        sq_deletes[ecmd_pq]++;
        check(in_range(int'(ecmd_fn), int'(ecmd_pq)) && sq_live[ecmd_pq], $sformatf(
              "DELETE_SQ of pq %0d outside the live queues of fn %0d", ecmd_pq, ecmd_fn));
        check(!cmd_ok[ecmd_fn] && fw_idle[ecmd_fn], "DELETE_SQ before the firmware commands ended");
      end
      if (ecmd_op == OP_DELETE_CQ) begin
        cq_deletes[ecmd_pq]++;
        check(in_range(int'(ecmd_fn), int'(ecmd_pq)) && cq_live[ecmd_pq], $sformatf(
              "DELETE_CQ of pq %0d outside the live queues of fn %0d", ecmd_pq, ecmd_fn));
        check(inflight[ecmd_fn] == '0, "DELETE_CQ while commands are in flight");
        for (int pq = 0; pq < NUM_PQ; pq++) begin
          if (in_range(int'(ecmd_fn), pq)) begin
            check(!sq_live[pq] && !cq_busy[pq], "DELETE_CQ while an SQ lives or a CQ is busy");
          end
        end
      end
    end
    if (rst_n && hcmd_valid && hcmd_ready && hcmd_op == OP_DELETE_SQ) begin
      sq_delete_fns.push_back(int'(pq_owner[hcmd_qid]));
    end
    if (rst_n && hcmd_valid && hcmd_ready && hcmd_op == OP_DELETE_CQ) begin
      cq_delete_fns.push_back(int'(pq_owner[hcmd_cqid]));
    end
    if (rst_n && actx_valid && actx_ready) begin
      actx_count++;
    end
    if (rst_n && fn_fatal) begin
      fatal_pulses++;
    end
    for (int vf = 0; vf < NUM_VF; vf++) begin
      if (rst_n) begin
        check(!(csts_rdy[vf] && csts_cfs[vf]) || fn_state[vf+1] == FN_RESETTING,
              "RDY and CFS both set outside a teardown");
      end
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // every vf is DISABLED from the first edge that samples i_rst_n low
  task automatic check_reset_levels(string when);
    check(!actx_valid && !hcmd_valid && !hdone_ready, {"ready or valid ", when});
    for (int vf = 1; vf < NUM_FN; vf++) begin
      check(fn_state[vf] == FN_DISABLED && !db_ok[vf] && !grant_ok[vf] && !cmd_ok[vf]
            && cpl_drop[vf], $sformatf("fn %0d not DISABLED %s", vf, when));
    end
  endtask

  task automatic wait_state(int fn, fn_state_e state);
    int waited = 0;
    while (fn_state[fn] != state && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(fn_state[fn] == state, $sformatf(
          "fn %0d in %s, expected %s", fn, fn_state[fn].name(), state.name()));
  endtask

  task automatic fw_push(fw_op_e op, int fn, int vqid, int cq_vqid, int size);
    @(negedge clk);
    push_valid <= 1'b1;
    push_cmd <= '{
        op: op,
        fn: FN_W'(fn),
        vqid: PQ_W'(vqid),
        cq_vqid: PQ_W'(cq_vqid),
        size: QSIZE_W'(size),
        ticket: FW_TICKET_W'(vqid)
    };
    do @(posedge clk); while (!push_ready);
    @(negedge clk);
    push_valid <= 1'b0;
  endtask

  task automatic fw_command(fw_op_e op, int fn, int vqid, int cq_vqid, int size);
    int waited = 0;
    @(negedge clk);
    push_valid <= 1'b1;
    push_cmd <= '{
        op: op,
        fn: FN_W'(fn),
        vqid: PQ_W'(vqid),
        cq_vqid: PQ_W'(cq_vqid),
        size: QSIZE_W'(size),
        ticket: FW_TICKET_W'(vqid)
    };
    do @(posedge clk); while (!push_ready);
    @(negedge clk);
    push_valid <= 1'b0;
    while (!done_valid && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(done_valid && done.result == RES_OK, $sformatf(
          "firmware %s of fn %0d failed", op.name(), fn));
    done_pop <= 1'b1;
    @(negedge clk);
    done_pop <= 1'b0;
  endtask

  // enable through the admin creates and the context
  task automatic enable(int fn);
    int vf = fn - 1;
    @(negedge clk);
    asqs[vf] <= ADM_SIZE_W'(16 + fn);
    acqs[vf] <= ADM_SIZE_W'(32 + fn);
    asq[vf]  <= ADDR_W'(64'h1000 * fn);
    acq[vf]  <= ADDR_W'(64'h2000 * fn);
    @(negedge clk);
    cc_en[vf] <= 1'b1;
    wait_state(fn, FN_ENABLING);
    wait_state(fn, FN_READY);
    check(csts_rdy[vf] && !csts_cfs[vf] && csts_shst[vf] == 2'b00, "levels of READY");
    check(db_ok[fn] && grant_ok[fn] && cmd_ok[fn] && !cpl_drop[fn], "permissions of READY");
    check(
        sq_live[fn_base[fn]] && cq_live[fn_base[fn]] && int'(sq_size[fn_base[fn]]) == 16 + fn
          && int'(cq_size[fn_base[fn]]) == 32 + fn && sq_cq[fn_base[fn]] == fn_base[fn],
        "admin queues of the vf not created with its AQA sizes");
  endtask

  // two I/O queue pairs made by firmware
  task automatic add_io(int fn);
    fw_command(OP_CREATE_CQ, fn, 1, 0, 15);
    fw_command(OP_CREATE_SQ, fn, 1, 1, 15);
    fw_command(OP_CREATE_CQ, fn, 2, 0, 15);
    fw_command(OP_CREATE_SQ, fn, 2, 2, 15);
  endtask

  task automatic expect_teardown_start(int fn, bit rdy);
    wait_state(fn, FN_RESETTING);
    check(csts_rdy[fn-1] == rdy, "levels not held in the teardown");
    check(!db_ok[fn] && !grant_ok[fn] && !cmd_ok[fn] && cpl_drop[fn],
          "permissions not withdrawn in the first cycle of the teardown");
  endtask

  // admin context contents
  always @(posedge clk) begin
    if (rst_n && actx_valid && actx_ready) begin
      check(
          int'(actx_pq) == int'(fn_base[actx_fn])
            && actx_sq_base == ADDR_W'(64'h1000 * actx_fn)
            && actx_cq_base == ADDR_W'(64'h2000 * actx_fn)
            && int'(actx_sq_size) == 16 + int'(actx_fn)
            && int'(actx_cq_size) == 32 + int'(actx_fn),
          "admin context contents");
      check(sq_live[actx_pq] && cq_live[actx_pq], "admin context before the admin queues");
    end
  end

  task automatic test_enable_and_disable();
    enable(1);
    add_io(1);
    inflight[1] = SLOT_W'(5);
    cq_busy[11] = 1'b1;
    @(negedge clk);
    cc_en[0] <= 1'b0;
    expect_teardown_start(1, 1'b1);
    idle(60);
    check(sq_deletes[10] == 1 && sq_deletes[11] == 1 && sq_deletes[12] == 1,
          "every SQ not deleted once");
    check(cq_deletes[10] == 0 && range_empty(1) == 0, "CQ deleted while its SQs live");
    cq_busy[11] = 1'b0;
    idle(20);
    check(cq_deletes[10] == 0, "CQ deleted while commands in flight");
    cq_busy[11] = 1'b1;
    inflight[1] = '0;
    idle(20);
    check(cq_deletes[10] == 0, "CQ deleted while a CQ is busy");
    cq_busy[11] = 1'b0;
    wait_state(1, FN_DISABLED);
    check(range_empty(1), "queues left after CC.EN fell");
    check(!csts_rdy[0] && !csts_cfs[0] && csts_shst[0] == 2'b00, "levels of DISABLED");
  endtask

  task automatic test_enable_refused();
    fn_online[2] = 1'b0;
    @(negedge clk);
    cc_en[1] <= 1'b1;
    wait_state(2, FN_FAILED);
    idle(1);
    check(!csts_rdy[1] && csts_cfs[1], "an enable while offline did not set CFS alone");
    check(cq_deletes[20] == 0 && !cq_live[20], "queues made by a refused enable");
    // CC.EN falling in FAILED takes a single cycle of teardown
    cc_en[1] <= 1'b0;
    wait_state(2, FN_RESETTING);
    @(negedge clk);
    check(fn_state[2] == FN_DISABLED, "CC.EN falling in FAILED took more than a cycle");
    fn_online[2]   = 1'b1;
    // a create that fails ends in FAILED
    fail_create_pq = 20;
    enable_failing(2);
    fail_create_pq = -1;
  endtask

  task automatic enable_failing(int fn);
    @(negedge clk);
    cc_en[fn-1] <= 1'b1;
    wait_state(fn, FN_ENABLING);
    wait_state(fn, FN_FAILED);
    check(range_empty(fn), "queues left after a failed enable");
    cc_en[fn-1] <= 1'b0;
    wait_state(fn, FN_DISABLED);
  endtask

  task automatic test_shutdown();
    // normal, ended by the in-flight count
    enable(1);
    add_io(1);
    inflight[1] = SLOT_W'(3);
    @(negedge clk);
    cc_shn[0] <= 2'b01;
    wait_state(1, FN_SHN_WAIT);
    idle(1);
    check(csts_rdy[0] && csts_shst[0] == 2'b01, "levels of SHN_WAIT");
    check(db_ok[1] && !grant_ok[1] && !cmd_ok[1], "permissions of SHN_WAIT");
    idle(30);
    check(fn_state[1] == FN_SHN_WAIT, "normal shutdown ended with commands in flight");
    inflight[1] = '0;
    wait_state(1, FN_RESETTING);
    wait_state(1, FN_SHN_DONE);
    idle(1);
    check(csts_rdy[0] && csts_shst[0] == 2'b10 && range_empty(1), "end of a normal shutdown");
    cc_shn[0] <= 2'b00;
    cc_en[0]  <= 1'b0;
    wait_state(1, FN_DISABLED);

    // normal, ended by the timeout
    shn_timeout = 40;
    enable(1);
    inflight[1] = SLOT_W'(3);
    @(negedge clk);
    cc_shn[0] <= 2'b01;
    wait_state(1, FN_SHN_WAIT);
    idle(30);
    check(fn_state[1] == FN_SHN_WAIT, "shutdown timed out early");
    idle(20);
    check(fn_state[1] == FN_RESETTING, "shutdown did not time out");
    inflight[1] = '0;
    wait_state(1, FN_SHN_DONE);
    cc_shn[0] <= 2'b00;
    cc_en[0]  <= 1'b0;
    wait_state(1, FN_DISABLED);

    // abrupt
    enable(1);
    add_io(1);
    @(negedge clk);
    cc_shn[0] <= 2'b10;
    expect_teardown_start(1, 1'b1);
    wait_state(1, FN_SHN_DONE);
    idle(1);
    check(csts_shst[0] == 2'b10 && range_empty(1), "end of an abrupt shutdown");
    cc_shn[0] <= 2'b00;
    cc_en[0]  <= 1'b0;
    wait_state(1, FN_DISABLED);
  endtask

  task automatic test_flr();
    enable(1);
    add_io(1);
    @(negedge clk);
    flr_req[0] <= 1'b1;
    expect_teardown_start(1, 1'b1);
    check(!flr_ack[0], "acknowledge before the teardown");
    wait_state(1, FN_FLR_DONE);
    check(flr_ack[0] && range_empty(1), "acknowledge without its queues gone");
    idle(2);
    check(cc_en[0] == 1'b0 && asq[0] == '0, "vf registers not reset by the flr");
    idle(10);
    check(flr_ack[0] && fn_state[1] == FN_FLR_DONE, "acknowledge fell with the request high");
    flr_req[0] <= 1'b0;
    wait_state(1, FN_DISABLED);
    check(!flr_ack[0], "acknowledge high after the request fell");

    // flr during a CC.EN teardown ends in FLR_DONE
    enable(1);
    add_io(1);
    inflight[1] = SLOT_W'(2);
    @(negedge clk);
    cc_en[0] <= 1'b0;
    expect_teardown_start(1, 1'b1);
    idle(10);
    flr_req[0] <= 1'b1;
    idle(20);
    inflight[1] = '0;
    wait_state(1, FN_FLR_DONE);
    check(flr_ack[0] && range_empty(1), "flr during a teardown");
    flr_req[0] <= 1'b0;
    wait_state(1, FN_DISABLED);
  endtask

  task automatic test_offline_and_fatal();
    int pulses;
    enable(1);
    add_io(1);
    fn_online[1] = 1'b0;
    expect_teardown_start(1, 1'b1);
    wait_state(1, FN_FAILED);
    idle(1);
    check(csts_cfs[0] && !csts_rdy[0] && range_empty(1), "offline vf not FAILED");
    check(fatal_pulses == 0, "offline counted as fatal");
    // quiet once offline, failed and empty
    idle(10);
    check(fn_quiet[1], "offline failed vf not quiet");
    fn_online[1] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    check(!fn_quiet[1], "online vf quiet");
    cc_en[0] <= 1'b0;
    wait_state(1, FN_DISABLED);

    // contained event on an I/O queue
    enable(1);
    add_io(1);
    pulses = fatal_pulses;
    @(negedge clk);
    evt_valid <= 1'b1;
    evt_qid_valid <= 1'b1;
    evt_qid <= PQ_W'(12);
    evt_sev <= SEV_QUEUE;
    evt_contained <= 1'b1;
    @(negedge clk);
    evt_valid <= 1'b0;
    expect_teardown_start(1, 1'b1);
    wait_state(1, FN_FAILED);
    idle(2);
    check(fatal_pulses == pulses + 1, "fatal end not counted once");
    cc_en[0] <= 1'b0;
    wait_state(1, FN_DISABLED);

    // event on an I/O SQ stays with the queue, one on the admin SQ is fatal
    enable(1);
    add_io(1);
    @(negedge clk);
    evt_valid <= 1'b1;
    evt_qid <= PQ_W'(11);
    evt_sev <= SEV_COMMAND;
    evt_contained <= 1'b0;
    @(negedge clk);
    evt_valid <= 1'b0;
    idle(10);
    check(fn_state[1] == FN_READY, "an I/O SQ event reset the vf");
    evt_valid <= 1'b1;
    evt_qid   <= PQ_W'(10);
    @(negedge clk);
    evt_valid <= 1'b0;
    wait_state(1, FN_FAILED);
    cc_en[0] <= 1'b0;
    wait_state(1, FN_DISABLED);
  endtask

  // a firmware create at sqs_eru when the flr arrives is deleted by the teardown
  task automatic test_firmware_race();
    int waited = 0;
    enable(1);
    create_cycles = 60;
    fw_push(OP_CREATE_CQ, 1, 3, 0, 15);
    while (!cq_live[13] && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    flr_req[0] <= 1'b1;
    expect_teardown_start(1, 1'b1);
    idle(30);
    check(sq_deletes[10] == 0 || fn_state[1] == FN_RESETTING, "teardown did not wait");
    wait_state(1, FN_FLR_DONE);
    check(range_empty(1) && cq_deletes[13] != 0, "queue created before the flr left behind");
    create_cycles = OTHER_CYCLES;
    check(done_valid && done.op == OP_CREATE_CQ && done.result == RES_OK, "create done missing");
    done_pop <= 1'b1;
    @(negedge clk);
    done_pop <= 1'b0;
    // a create after the flr is refused
    fw_push(OP_CREATE_CQ, 1, 2, 0, 15);
    waited = 0;
    while (!done_valid && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(done_valid && done.result == sqs_pkg::RES_REFUSED, "create after the flr not REFUSED");
    done_pop <= 1'b1;
    @(negedge clk);
    done_pop   <= 1'b0;
    flr_req[0] <= 1'b0;
    wait_state(1, FN_DISABLED);
  endtask

  // two vfs torn down at once, then a pf reset during a third one's flr
  task automatic test_parallel_and_pf_reset();
    enable(1);
    add_io(1);
    enable(2);
    add_io(2);
    enable(3);
    add_io(3);
    @(negedge clk);
    cc_en[0] <= 1'b0;
    cc_en[1] <= 1'b0;
    wait_state(1, FN_DISABLED);
    wait_state(2, FN_DISABLED);
    check(range_empty(1) && range_empty(2), "queues left after two teardowns");

    // vf 3 resets for an flr with commands in flight, vf 4 is ready
    enable(4);
    inflight[3] = SLOT_W'(7);
    @(negedge clk);
    flr_req[2] <= 1'b1;
    expect_teardown_start(3, 1'b1);
    idle(40);
    check(fn_state[3] == FN_RESETTING, "flr ended with commands in flight");
    ctrl_state <= CST_RESETTING;
    q_clear <= 1'b1;
    @(negedge clk);
    q_clear <= 1'b0;
    check(all_offline, "no all-offline pulse");
    check(fn_state[3] == FN_FLR_DONE && flr_ack[2], "flr did not end at the queue clear");
    check(fn_state[4] == FN_FAILED && csts_cfs[3] && !csts_rdy[3],
          "ready vf not FAILED at the pf reset");
    check(fn_state[0] == FN_DISABLED && !cmd_ok[0], "pf entries do not follow the controller");
    inflight[3] = '0;
    flr_req[2] <= 1'b0;
    wait_state(3, FN_DISABLED);
    idle(10);
    ctrl_state <= CST_DISABLED;
    cc_en[3]   <= 1'b0;
    wait_state(4, FN_DISABLED);
    // an enable while the pf is not ready fails
    cc_en[4] <= 1'b1;
    wait_state(5, FN_FAILED);
    cc_en[4] <= 1'b0;
    wait_state(5, FN_DISABLED);
    ctrl_state <= CST_READY;
    idle(2);
    check(fn_state[0] == FN_READY && cmd_ok[0] && grant_ok[0] && db_ok[0],
          "pf entries do not follow the controller");
  endtask

  // After the first deletes, each one goes to the next VF in turn that has
  // one left, VFs 1 to vfs with per_vf each. With joining set, a VF joins
  // the turns with its first delete, which may come at any point.
  function automatic void check_turns(int fns[$], int vfs, int per_vf, int first, bit joining,
                                      string what);
    int left[NUM_FN];
    int prev = 0;
    check(fns.size() == vfs * per_vf, $sformatf(
          "%s: %0d deletes, expected %0d", what, fns.size(), vfs * per_vf));
    for (int fn = 1; fn <= vfs; fn++) begin
      left[fn] = per_vf;
    end
    foreach (fns[idx]) begin
      int expected = 0;
      if (idx >= first && !(joining && left[fns[idx]] == per_vf)) begin
        for (int step = vfs; step >= 1; step--) begin
          int fn = (prev - 1 + step) % vfs + 1;
          if (left[fn] > 0 && !(joining && left[fn] == per_vf)) begin
            expected = fn;
          end
        end
        check(fns[idx] == expected, $sformatf(
              "%s number %0d went to fn %0d, expected fn %0d", what, idx + 1, fns[idx], expected));
      end
      if (fns[idx] >= 1 && fns[idx] <= vfs) begin
        left[fns[idx]]--;
      end
      prev = fns[idx];
    end
  endfunction

  // four vfs taken offline at once while sqs_eru takes no command, then
  // one command in every few cycles
  task automatic test_paced_teardown();
    for (int pace = 4; pace <= 8; pace++) begin
      for (int fn = 1; fn <= 4; fn++) begin
        enable(fn);
        add_io(fn);
        fw_command(OP_CREATE_CQ, fn, 3, 0, 15);
        fw_command(OP_CREATE_SQ, fn, 3, 3, 15);
      end
      sq_delete_fns.delete();
      cq_delete_fns.delete();
      @(negedge clk);
      hcmd_hold = 1'b1;
      hcmd_pace = pace;
      @(negedge clk);
      fn_online[4:1] = '0;
      idle(50);
      hcmd_hold = 1'b0;
      for (int fn = 1; fn <= 4; fn++) begin
        wait_state(fn, FN_FAILED);
        check(range_empty(fn), "queues left after a paced teardown");
      end
      $display("pace %0d: DELETE_SQ to %p, DELETE_CQ to %p", pace, sq_delete_fns, cq_delete_fns);
      check_turns(sq_delete_fns, 4, 4, 4, 1'b0, $sformatf("DELETE_SQ at pace %0d", pace));
      check_turns(cq_delete_fns, 4, 4, 1, 1'b1, $sformatf("DELETE_CQ at pace %0d", pace));
      hcmd_pace = 1;
      fn_online[4:1] = '1;
      cc_en[3:0] <= '0;
      for (int fn = 1; fn <= 4; fn++) begin
        wait_state(fn, FN_DISABLED);
      end
    end
  endtask

  // the controller of sqs_eru stops in FATAL with vfs in READY, SHN_WAIT,
  // ENABLING, SHN_DONE and FAILED, every one with CC.EN set
  task automatic test_fatal_cfs();
    enable(1);
    add_io(1);
    inflight[1] = SLOT_W'(4);
    enable(2);
    add_io(2);
    inflight[2] = SLOT_W'(3);
    cc_shn[1] <= 2'b01;
    wait_state(2, FN_SHN_WAIT);
    enable(4);
    cc_shn[3] <= 2'b10;
    wait_state(4, FN_SHN_DONE);
    fn_online[5] = 1'b0;
    cc_en[4] <= 1'b1;
    wait_state(5, FN_FAILED);
    fn_online[5]  = 1'b1;
    create_cycles = 800;
    cc_en[2] <= 1'b1;
    wait_state(3, FN_ENABLING);
    while (!cq_live[30]) begin
      @(negedge clk);
    end
    idle(2);
    check(csts_cfs[4:0] == 5'b10000 && csts_rdy[4:0] == 5'b01011, "levels before the fatal state");

    ctrl_state <= CST_FATAL;
    idle(3);
    fn_online[5:1] = '0;
    repeat (300) begin
      check(csts_cfs[4:0] == 5'b11111, $sformatf("CFS %b in FATAL, expected 11111", csts_cfs[4:0]));
      check(csts_rdy[1:0] == 2'b11, $sformatf(
            "RDY %b of fn 2 and 1 in FATAL, expected the levels held", csts_rdy[1:0]));
      @(negedge clk);
    end
    // the shutdown vf has nothing left to delete
    check(
        fn_state[1] == FN_RESETTING && fn_state[2] == FN_RESETTING
          && fn_state[3] == FN_RESETTING && fn_state[4] == FN_FAILED
          && fn_state[5] == FN_FAILED,
        "states in FATAL");

    ctrl_state <= CST_RESETTING;
    idle(5);
    q_clear <= 1'b1;
    @(negedge clk);
    q_clear <= 1'b0;
    @(negedge clk);
    for (int fn = 1; fn <= 5; fn++) begin
      check(fn_state[fn] == FN_FAILED && csts_cfs[fn-1] && !csts_rdy[fn-1], $sformatf(
            "fn %0d not FAILED after the queue clear", fn));
    end

    inflight[1] = '0;
    inflight[2] = '0;
    cc_shn[1]  <= 2'b00;
    cc_shn[3]  <= 2'b00;
    ctrl_state <= CST_DISABLED;
    cc_en[4:0] <= '0;
    for (int fn = 1; fn <= 5; fn++) begin
      wait_state(fn, FN_DISABLED);
      check(!csts_cfs[fn-1], "CFS left after CC.EN fell");
    end
    create_cycles  = OTHER_CYCLES;
    fn_online[5:1] = '1;
    ctrl_state <= CST_READY;
    idle(2);
  endtask

  task automatic wait_quiet(int fn);
    int waited = 0;
    while (!fn_quiet[fn] && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(fn_quiet[fn], $sformatf(
          "offline fn %0d in %s with an empty range not quiet", fn, fn_state[fn].name()));
  endtask

  // offline vfs that reach DISABLED take range, minimum and cap writes once
  // no queue of their range is live
  task automatic test_disabled_quiet();
    int waited = 0;

    // CC.EN falls as the vf goes offline, so the teardown ends in DISABLED
    enable(1);
    add_io(1);
    @(negedge clk);
    cc_en[0] <= 1'b0;
    fn_online[1] = 1'b0;
    expect_teardown_start(1, 1'b1);
    while (fn_state[1] != FN_DISABLED && waited < TIMEOUT) begin
      check(!fn_quiet[1], "vf quiet during its teardown");
      @(negedge clk);
      waited++;
    end
    check(fn_state[1] == FN_DISABLED && range_empty(1), "offline teardown did not end in DISABLED");
    wait_quiet(1);

    // a disabled vf taken offline
    check(!fn_quiet[2], "online DISABLED vf quiet");
    fn_online[2] = 1'b0;
    wait_quiet(2);

    // an enable while offline fails, and CC.EN falling brings it back
    fn_online[3] = 1'b0;
    wait_quiet(3);
    cc_en[2] <= 1'b1;
    wait_state(3, FN_FAILED);
    wait_quiet(3);
    cc_en[2] <= 1'b0;
    wait_state(3, FN_RESETTING);
    wait_state(3, FN_DISABLED);
    wait_quiet(3);

    fn_online[3:1] = '1;
    @(negedge clk);
    @(negedge clk);
    check(fn_quiet[3:1] == '0, "online vf quiet");
  endtask

  // vfs with queues and teardowns under way, then every vf offline across a
  // reset: each takes range, minimum and cap writes from the second edge
  // that samples i_rst_n high
  task automatic test_reset_quiet();
    enable(1);
    add_io(1);
    enable(2);
    @(negedge clk);
    fn_online[NUM_FN-1:1] = '0;
    idle(4);
    rst_n <= 1'b0;
    pending.delete();
    cc_en  <= '0;
    cc_shn <= '0;
    inflight = '0;
    idle(3);
    rst_n <= 1'b1;
    @(negedge clk);
    check_reset_levels("after the first edge with i_rst_n high after a reset");
    repeat (40) begin
      @(negedge clk);
      for (int fn = 1; fn < NUM_FN; fn++) begin
        check(fn_quiet[fn], $sformatf("offline DISABLED fn %0d not quiet after a reset", fn));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    fn_base[0]  = '0;
    fn_count[0] = PQ_CNT_W'(10);
    for (int fn = 1; fn <= 5; fn++) begin
      fn_base[fn]  = PQ_W'(10 * fn);
      fn_count[fn] = PQ_CNT_W'(4);
    end
    fn_online = '1;
    repeat (3) begin
      @(negedge clk);
      check_reset_levels("while i_rst_n is low");
    end
    rst_n <= 1'b1;
    @(negedge clk);
    check_reset_levels("after the first edge with i_rst_n high");
    idle(1);
    check(fn_state[1] == FN_DISABLED && !flr_ack[0] && !csts_rdy[0], "state after reset");
    test_enable_and_disable();
    test_enable_refused();
    test_shutdown();
    test_flr();
    test_offline_and_fatal();
    test_firmware_race();
    test_parallel_and_pf_reset();
    test_paced_teardown();
    test_fatal_cfs();
    test_disabled_quiet();
    test_reset_quiet();
    idle(5);
    $display("%0d checks, %0d admin contexts", checks, actx_count);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
