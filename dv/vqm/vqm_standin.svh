// Stands in for the queue manager ports of sqs_eru where its build lacks them.
// Hardware commands run through the firmware command FIFO of sqs_eru, and the
// controller view is derived from CSTS, so queue clears and events are not seen.
class vqm_eru_standin;
  virtual sqs_eru_if vif;
  virtual sqs_vqm_if vqm;
  sqs_fw fw;
  sqs_ledger ledger;
  sqs_rng rng;

  bit hcmd_ready;
  bit hdone_valid;
  int done_ticket[$];
  int done_op[$];
  int done_qid[$];
  int done_result[$];
  int cq_count[NUM_PQ];
  int busy_commands;
  bit rdy_last;
  ctrl_state_e state;

  function new(virtual sqs_eru_if vif, virtual sqs_vqm_if vqm, sqs_fw fw, sqs_ledger ledger,
               longint unsigned seed);
    this.vif = vif;
    this.vqm = vqm;
    this.fw = fw;
    this.ledger = ledger;
    rng = new(seed, 70);
  endfunction

  function void reset();
    hcmd_ready = 0;
    hdone_valid = 0;
    done_ticket.delete();
    done_op.delete();
    done_qid.delete();
    done_result.delete();
    foreach (cq_count[q]) begin
      cq_count[q] = 0;
    end
    busy_commands = 0;
    state = CST_DISABLED;
  endfunction

  task run_command(fw_op_e op, int ticket, int qid, int cqid);
    int result;
    int sqid = (op == OP_CREATE_SQ || op == OP_DELETE_SQ) ? qid : 0;
    int bound = (op == OP_CREATE_SQ) ? cqid : ((op == OP_CREATE_CQ || op == OP_DELETE_CQ) ? qid : 0);
    if (op == OP_CREATE_SQ) begin
      ledger.sq_cq[qid] = cqid;
    end
    fw.run(op, sqid, bound, 0, 0, result);
    done_ticket.push_back(ticket);
    done_op.push_back(op);
    done_qid.push_back(qid);
    done_result.push_back(result);
    busy_commands--;
  endtask

  function void sample();
    if (hcmd_ready && vqm.o_hcmd_valid) begin
      fw_op_e op = vqm.o_hcmd_op;
      int ticket = vqm.o_hcmd_ticket;
      int qid = vqm.o_hcmd_qid;
      int cqid = vqm.o_hcmd_cqid;
      busy_commands++;
      fork
        run_command(op, ticket, qid, cqid);
      join_none
    end
    if (hdone_valid && vqm.o_hdone_ready) begin
      void'(done_ticket.pop_front());
      void'(done_op.pop_front());
      void'(done_qid.pop_front());
      void'(done_result.pop_front());
      hdone_valid = 0;
    end
    if (vif.o_cqe_valid && vif.i_cqe_ready) begin
      cq_count[vif.o_cqe_cqid]++;
    end
    if (vif.i_tap_bvalid[ENG_CQP] && vif.i_tap_bready[ENG_CQP] && vif.i_tap_bid[ENG_CQP] < NUM_PQ
        && cq_count[vif.i_tap_bid[ENG_CQP]] > 0) begin
      cq_count[vif.i_tap_bid[ENG_CQP]]--;
    end
    if (vqm.o_cqe_drop_valid && cq_count[vqm.o_cqe_drop_cqid] > 0) begin
      cq_count[vqm.o_cqe_drop_cqid]--;
    end
  endfunction

  function void drive();
    logic [NUM_PQ-1:0] busy;
    bit clear = 1'b0;
    hcmd_ready = busy_commands < 8 && rng.percent(80);
    if (!hdone_valid && done_ticket.size() > 0) begin
      hdone_valid = 1;
      vqm.i_hdone_ticket <= HTICKET_W'(done_ticket[0]);
      vqm.i_hdone_op <= fw_op_e'(done_op[0]);
      vqm.i_hdone_qid <= PQ_W'(done_qid[0]);
      vqm.i_hdone_result <= fw_result_e'(done_result[0]);
    end
    if (vif.o_csts_cfs) begin
      state = CST_FATAL;
    end else if (vif.o_csts_rdy) begin
      state = (vif.o_csts_shst == 2'b01) ? CST_SHN_WAIT : ((vif.o_csts_shst == 2'b10) ? CST_SHN_DONE : CST_READY);
    end else if (rdy_last) begin
      state = CST_RESETTING;
      clear = 1'b1;
    end else begin
      state = CST_DISABLED;
    end
    rdy_last = vif.o_csts_rdy;
    foreach (busy[q]) begin
      busy[q] = cq_count[q] > 0;
    end
    vqm.i_hcmd_ready <= hcmd_ready;
    vqm.i_hdone_valid <= hdone_valid;
    vqm.i_ctrl_state <= state;
    vqm.i_q_clear <= clear;
    vqm.i_cq_busy <= busy;
    vqm.i_evt_valid <= 1'b0;
  endfunction

  function void init_inputs();
    vqm.i_hcmd_ready = 1'b0;
    vqm.i_hdone_valid = 1'b0;
    vqm.i_hdone_ticket = '0;
    vqm.i_hdone_op = OP_NOP;
    vqm.i_hdone_qid = '0;
    vqm.i_hdone_result = RES_OK;
    vqm.i_ctrl_state = CST_DISABLED;
    vqm.i_q_clear = 1'b0;
    vqm.i_cq_busy = '0;
    vqm.i_evt_valid = 1'b0;
    vqm.i_evt_class = EV_SLVERR;
    vqm.i_evt_sev = SEV_LOG;
    vqm.i_evt_contained = 1'b0;
    vqm.i_evt_qid_valid = 1'b0;
    vqm.i_evt_qid = '0;
    vqm.i_evt_tag_valid = 1'b0;
    vqm.i_evt_tag = '0;
  endfunction
endclass
