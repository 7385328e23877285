module sqs_tdn
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_cmd_valid,
    output logic                   o_cmd_ready,
    input  fw_op_e                 i_cmd_op,
    input  logic   [ TICKET_W-1:0] i_cmd_ticket,
    input  logic   [QID_ARG_W-1:0] i_cmd_sqid,
    input  logic   [QID_ARG_W-1:0] i_cmd_cqid,
    input  logic   [    CID_W-1:0] i_cmd_cid,
    input  logic   [          3:0] i_cmd_eng,
    input  logic                   i_cmd_stale,

    input  logic                   i_hcmd_valid,
    output logic                   o_hcmd_ready,
    input  fw_op_e                 i_hcmd_op,
    input  logic   [HTICKET_W-1:0] i_hcmd_ticket,
    input  logic   [    QID_W-1:0] i_hcmd_sqid,
    input  logic   [    QID_W-1:0] i_hcmd_cqid,

    output logic                       o_hdone_valid,
    input  logic                       i_hdone_ready,
    output logic       [HTICKET_W-1:0] o_hdone_ticket,
    output fw_op_e                     o_hdone_op,
    output fw_result_e                 o_hdone_result,
    output logic       [    QID_W-1:0] o_hdone_qid,

    output logic                       o_fwdone_valid,
    input  logic                       i_fwdone_ready,
    output logic       [ TICKET_W-1:0] o_fwdone_ticket,
    output fw_op_e                     o_fwdone_op,
    output fw_result_e                 o_fwdone_result,
    output logic       [QID_ARG_W-1:0] o_fwdone_qid,
    input  logic       [          3:0] i_fwdone_free,

    output logic             o_cre_sq_valid,
    output logic [QID_W-1:0] o_cre_sq_sqid,
    output logic [QID_W-1:0] o_cre_sq_cqid,
    output logic             o_cre_cq_valid,
    output logic [QID_W-1:0] o_cre_cq_cqid,
    output logic             o_del_sq_start_valid,
    output logic [QID_W-1:0] o_del_sq_start_sqid,
    output logic             o_del_sq_end_valid,
    output logic [QID_W-1:0] o_del_sq_end_sqid,
    output logic             o_del_cq_valid,
    output logic [QID_W-1:0] o_del_cq_cqid,

    input qstate_e [NUM_Q-1:0]            i_sq_state,
    input logic    [NUM_Q-1:0][QID_W-1:0] i_sq_cqid,
    input logic    [NUM_Q-1:0]            i_sq_fenced,
    input qstate_e [NUM_Q-1:0]            i_cq_state,
    input logic    [NUM_Q-1:0]            i_cq_busy,
    input logic                           i_qctl_space,
    input logic                           i_ctx_busy,

    output logic   [NUM_WALK-1:0]            o_walk_start,
    output logic   [NUM_WALK-1:0][QID_W-1:0] o_walk_sqid,
    output logic   [NUM_WALK-1:0]            o_walk_find,
    output logic   [NUM_WALK-1:0][CID_W-1:0] o_walk_cid,
    output cause_e [NUM_WALK-1:0]            o_walk_cause,
    input  logic   [NUM_WALK-1:0]            i_walk_done,
    input  logic   [NUM_WALK-1:0]            i_walk_found,

    input logic [NUM_Q-1:0] i_q_live,
    input logic [NUM_Q-1:0] i_sq_ins_busy,
    input logic [NUM_Q-1:0] i_sq_cpl_busy,

    output logic            o_eng_rst_valid,
    input  logic            i_eng_rst_ready,
    output logic [DE_W-1:0] o_eng_rst_de,
    input  logic            i_eng_rst_done,

    input  logic [NUM_Q-1:0] i_qfault_pend,
    output logic             o_qfault_take,
    output logic [QID_W-1:0] o_qfault_qid,

    input logic i_flush
);

  localparam int NUM_DONE_SRC = NUM_SLOTS + 1;
  localparam int HEAD_SRC = NUM_SLOTS;
  localparam int CREDIT_W = 5;
  localparam int QID_SPAN = 2 ** QID_W;
  localparam int DONE_IDX_W = $clog2(NUM_DONE_SRC);

  // lookup stages of the bound SQ check, the deepest read of the queue view
  localparam int LOOKUP_DEPTH = 2;

  typedef enum logic [2:0] {
    P_NONE      = 3'd0,
    P_CRE_SQ    = 3'd1,
    P_CRE_CQ    = 3'd2,
    P_DEL_START = 3'd3,
    P_DEL_END   = 3'd4,
    P_DEL_CQ    = 3'd5
  } pulse_e;

  typedef struct packed {
    logic [TICKET_W-1:0]  ticket;
    fw_op_e               op;
    fw_result_e           result;
    logic [QID_ARG_W-1:0] qid;
  } done_entry_t;

  function automatic logic qid_in_range(logic [QID_ARG_W-1:0] qid);
    return int'(qid) <= NUM_IOQ;
  endfunction

  // done credits
  logic        [             3:0]               promised_r;
  logic        [             3:0]               promised_nxt;
  logic                                         credit_ok_r;
  logic                                         cmd_take;
  logic                                         cmd_take_fw;
  logic                                         cmd_take_hw;
  logic                                         cmd_needs_slot;
  fw_op_e                                       take_op;
  logic        [    TICKET_W-1:0]               take_ticket;
  logic        [   QID_ARG_W-1:0]               take_sqid;
  logic        [   QID_ARG_W-1:0]               take_cqid;
  logic        [       CID_W-1:0]               take_cid;
  logic        [             3:0]               take_eng;
  logic                                         fwdone_take;

  // queue pulses
  pulse_e                                       pulse_r;
  pulse_e                                       pulse_nxt;
  logic        [       QID_W-1:0]               pulse_sqid_r;
  logic        [       QID_W-1:0]               pulse_sqid_nxt;
  logic        [       QID_W-1:0]               pulse_cqid_r;
  logic        [       QID_W-1:0]               pulse_cqid_nxt;
  logic        [LOOKUP_DEPTH-1:0]               view_busy_r;
  logic                                         view_settled;
  logic                                         decide_ok;
  logic                                         pulse_free;

  // slots
  logic        [   NUM_SLOTS-1:0]               slot_busy;
  logic        [   NUM_SLOTS-1:0]               slot_hw_r;
  logic        [   NUM_SLOTS-1:0]               slot_pick;
  logic                                         slot_any_free;
  logic        [   NUM_SLOTS-1:0]               slot_start;
  logic        [   NUM_SLOTS-1:0]               end_req;
  logic        [   NUM_SLOTS-1:0][   QID_W-1:0] end_sqid;
  logic        [   NUM_SLOTS-1:0]               end_grant;
  logic        [       QID_W-1:0]               end_grant_sqid;
  logic                                         start_any;
  fw_op_e                                       start_op;
  logic        [    TICKET_W-1:0]               start_ticket;
  logic        [       QID_W-1:0]               start_sqid;
  logic        [       CID_W-1:0]               start_cid;

  // done entries
  logic        [   NUM_SLOTS-1:0]               slot_done_req;
  logic        [   NUM_SLOTS-1:0]               slot_done_grant;
  logic        [   NUM_SLOTS-1:0][TICKET_W-1:0] slot_done_ticket;
  fw_op_e      [   NUM_SLOTS-1:0]               slot_done_op;
  fw_result_e  [   NUM_SLOTS-1:0]               slot_done_result;
  logic        [   NUM_SLOTS-1:0][   QID_W-1:0] slot_done_qid;
  logic        [NUM_DONE_SRC-1:0]               done_req;
  logic        [NUM_DONE_SRC-1:0]               done_hw;
  logic        [NUM_DONE_SRC-1:0]               done_arb_grant;
  logic        [NUM_DONE_SRC-1:0]               done_grant;
  logic        [  DONE_IDX_W-1:0]               unused_done_idx;
  logic                                         done_any;
  logic                                         done_load;
  done_entry_t                                  done_entry;
  done_entry_t                                  fwdone_entry;
  logic        [NUM_DONE_SRC-1:0]               hdone_arb_grant;
  logic        [  DONE_IDX_W-1:0]               unused_hdone_idx;
  logic                                         hdone_any;
  done_entry_t                                  hdone_entry;

  // padded queue views
  qstate_e     [    QID_SPAN-1:0]               sq_state_all;
  qstate_e     [    QID_SPAN-1:0]               cq_state_all;
  logic        [    QID_SPAN-1:0]               sq_fenced_all;
  logic        [    QID_SPAN-1:0]               q_live_all;
  logic        [    QID_SPAN-1:0]               ins_busy_all;
  logic        [    QID_SPAN-1:0]               cpl_busy_all;
  logic        [    QID_SPAN-1:0]               cq_busy_all;

  // head command
  logic                                         head_empty;
  logic                                         head_cre_sq;
  logic                                         head_cre_cq;
  logic                                         head_del_sq;
  logic                                         head_del_cq;
  pulse_e                                       head_pulse;
  logic                                         head_start;
  logic                                         head_turn;
  logic                                         head_claims_slot;
  logic                                         head_hw;
  fw_op_e                                       head_op;
  logic        [    TICKET_W-1:0]               head_ticket;
  logic        [       QID_W-1:0]               head_sqid;
  logic        [       QID_W-1:0]               head_cqid;
  logic        [       CID_W-1:0]               head_cid;
  logic                                         head_report_req;
  fw_result_e                                   head_report_result;
  logic        [   QID_ARG_W-1:0]               head_report_qid;

  // queue faults
  logic                                         qf_valid;
  logic        [       QID_W-1:0]               qf_qid;
  logic                                         qf_pend;
  qstate_e                                      qf_state_r;
  logic                                         qf_done;
  logic                                         qf_turn_r;
  logic                                         qf_turn;
  logic                                         qf_wait_r;
  logic                                         qf_claim_r;
  logic                                         qf_needs_slot;
  logic                                         qf_blocked;
  logic                                         qf_slot_free;
  logic                                         cmd_slot_free;
  logic                                         cmd_blocked;
  logic                                         cmd_claim;
  logic                                         qf_take;
  logic                                         qf_start;
  logic                                         qf_take_r;
  logic        [       QID_W-1:0]               qf_take_qid_r;

  // command intake
  // The firmware FIFO head and the hardware command port merge here, one
  // command per cycle. A delete or abort of an active SQ stays at its source
  // while every slot is busy, so the FIFO level seen by firmware counts it.
  // Other commands go on, once the queue state has settled from the last pulse.
  sqs_tdn_merge u_merge (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_cmd_valid    (i_cmd_valid),
      .o_cmd_ready    (o_cmd_ready),
      .i_cmd_op       (i_cmd_op),
      .i_cmd_ticket   (i_cmd_ticket),
      .i_cmd_sqid     (i_cmd_sqid),
      .i_cmd_cqid     (i_cmd_cqid),
      .i_cmd_cid      (i_cmd_cid),
      .i_cmd_eng      (i_cmd_eng),
      .i_cmd_stale    (i_cmd_stale),
      .i_hcmd_valid   (i_hcmd_valid),
      .o_hcmd_ready   (o_hcmd_ready),
      .i_hcmd_op      (i_hcmd_op),
      .i_hcmd_ticket  (i_hcmd_ticket),
      .i_hcmd_sqid    (i_hcmd_sqid),
      .i_hcmd_cqid    (i_hcmd_cqid),
      .i_head_empty   (head_empty),
      .i_qf_turn      (qf_turn),
      .i_fw_credit_ok (credit_ok_r),
      .i_slot_any_free(cmd_slot_free),
      .i_decide_ok    (decide_ok),
      .i_sq_state_all (sq_state_all),
      .o_blocked      (cmd_blocked),
      .o_slot_claim   (cmd_claim),
      .o_take         (cmd_take),
      .o_take_fw      (cmd_take_fw),
      .o_take_hw      (cmd_take_hw),
      .o_op           (take_op),
      .o_ticket       (take_ticket),
      .o_sqid         (take_sqid),
      .o_cqid         (take_cqid),
      .o_cid          (take_cid),
      .o_eng          (take_eng),
      .o_needs_slot   (cmd_needs_slot),
      .i_hdone_push   (hdone_any),
      .i_hdone_ticket (hdone_entry.ticket[HTICKET_W-1:0]),
      .i_hdone_op     (hdone_entry.op),
      .i_hdone_result (hdone_entry.result),
      .i_hdone_qid    (hdone_entry.qid[QID_W-1:0]),
      .o_hdone_valid  (o_hdone_valid),
      .i_hdone_ready  (i_hdone_ready),
      .o_hdone_ticket (o_hdone_ticket),
      .o_hdone_op     (o_hdone_op),
      .o_hdone_result (o_hdone_result),
      .o_hdone_qid    (o_hdone_qid)
  );

  // done credits
  assign fwdone_take = o_fwdone_valid && i_fwdone_ready;
  assign promised_nxt = promised_r + 4'(cmd_take_fw) + 4'(qf_start) - 4'(fwdone_take);

  // decision rights
  // The turn between queue faults and commands moves only when the side that
  // holds it is taken. A side that cannot go lends its cycles to the other, but
  // keeps the next free slot if it waits for one.
  assign qf_turn = qf_valid && !qf_wait_r && (qf_turn_r || cmd_blocked);
  assign head_turn = !qf_turn;
  assign qf_slot_free = slot_any_free && !(!qf_turn_r && cmd_claim);
  assign cmd_slot_free = slot_any_free && !(qf_turn_r && qf_claim_r);
  assign decide_ok = view_settled && !i_flush;
  assign pulse_free = i_qctl_space && (end_req == '0);

  // queue views over every QID value, so that a command field of any value
  // reads an idle queue instead of passing the end of a vector
  always_comb begin
    sq_state_all = '0;
    cq_state_all = '0;
    sq_fenced_all = '0;
    q_live_all = '0;
    ins_busy_all = '0;
    cpl_busy_all = '0;
    cq_busy_all = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      sq_state_all[q] = i_sq_state[q];
      cq_state_all[q] = i_cq_state[q];
      sq_fenced_all[q] = i_sq_fenced[q];
      q_live_all[q] = i_q_live[q];
      ins_busy_all[q] = i_sq_ins_busy[q];
      cpl_busy_all[q] = i_sq_cpl_busy[q];
      cq_busy_all[q] = i_cq_busy[q];
    end
  end

  // view settling
  // Decisions wait until no queue command has been in flight to the context
  // flops for as long as the deepest lookup, so that every lookup they read
  // is current. The head and the fault pick assert this.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_busy_r <= '0;
    end else begin
      view_busy_r <= {view_busy_r[LOOKUP_DEPTH-2:0], i_ctx_busy};
    end
  end

  assign view_settled = !i_ctx_busy && (view_busy_r == '0);

  // head command
  sqs_tdn_head u_head (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_cmd_take     (cmd_take),
      .i_cmd_hw       (cmd_take_hw),
      .i_cmd_op       (take_op),
      .i_cmd_ticket   (take_ticket),
      .i_cmd_sqid     (take_sqid),
      .i_cmd_cqid     (take_cqid),
      .i_cmd_cid      (take_cid),
      .i_cmd_eng      (take_eng),
      .i_cmd_stale    (i_cmd_stale && cmd_take_fw),
      .o_empty        (head_empty),
      .o_claims_slot  (head_claims_slot),
      .o_hw           (head_hw),
      .i_turn         (head_turn),
      .i_decide_ok    (decide_ok),
      .i_pulse_free   (pulse_free),
      .i_slot_free    (slot_any_free),
      .i_sq_state_all (sq_state_all),
      .i_cq_state_all (cq_state_all),
      .i_cq_busy_all  (cq_busy_all),
      .i_sq_state     (i_sq_state),
      .i_sq_cqid      (i_sq_cqid),
      .o_cre_sq       (head_cre_sq),
      .o_cre_cq       (head_cre_cq),
      .o_del_sq       (head_del_sq),
      .o_del_cq       (head_del_cq),
      .o_start        (head_start),
      .o_op           (head_op),
      .o_ticket       (head_ticket),
      .o_sqid         (head_sqid),
      .o_cqid         (head_cqid),
      .o_cid          (head_cid),
      .o_report_req   (head_report_req),
      .i_report_grant (done_grant[HEAD_SRC]),
      .o_report_result(head_report_result),
      .o_report_qid   (head_report_qid),
      .o_eng_rst_valid(o_eng_rst_valid),
      .i_eng_rst_ready(i_eng_rst_ready),
      .o_eng_rst_de   (o_eng_rst_de),
      .i_eng_rst_done (i_eng_rst_done)
  );

  always_comb begin
    head_pulse = P_NONE;
    if (head_cre_sq) head_pulse = P_CRE_SQ;
    if (head_cre_cq) head_pulse = P_CRE_CQ;
    if (head_del_sq) head_pulse = P_DEL_START;
    if (head_del_cq) head_pulse = P_DEL_CQ;
  end

  // queue fault pick
  sqs_tdn_qf u_qf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_pend (i_qfault_pend),
      .o_valid(qf_valid),
      .o_qid  (qf_qid),
      .o_pend (qf_pend),
      .i_done (qf_done),
      .i_take (qf_take)
  );

  always_ff @(posedge i_clk) begin
    qf_state_r <= sq_state_all[qf_qid];
  end

  // take the picked queue: tear it down if active, otherwise drop the fault
  always_comb begin
    qf_done  = 1'b0;
    qf_take  = 1'b0;
    qf_start = 1'b0;
    if (qf_turn && decide_ok) begin
      if (!qf_pend) begin
        qf_done = 1'b1;
      end else if (qf_qid == '0 || qf_state_r != Q_ACTIVE) begin
        qf_done = 1'b1;
        qf_take = 1'b1;
      end else if (qf_slot_free && credit_ok_r && pulse_free && !head_claims_slot) begin
        qf_done  = 1'b1;
        qf_take  = 1'b1;
        qf_start = 1'b1;
      end
    end
  end

  assign qf_needs_slot = qf_pend && qf_qid != '0 && qf_state_r == Q_ACTIVE;
  assign qf_blocked = qf_valid && qf_needs_slot
      && (!qf_slot_free || !credit_ok_r || head_claims_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qf_turn_r  <= 1'b0;
      qf_wait_r  <= 1'b0;
      qf_claim_r <= 1'b0;
      qf_take_r  <= 1'b0;
    end else begin
      if (qf_done && qf_turn_r) begin
        qf_turn_r <= 1'b0;
      end else if (cmd_take && !qf_turn_r) begin
        qf_turn_r <= 1'b1;
      end
      qf_wait_r  <= qf_blocked && !i_flush;
      qf_claim_r <= qf_valid && !qf_done && qf_needs_slot && credit_ok_r && !i_flush;
      qf_take_r  <= qf_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (qf_take) begin
      qf_take_qid_r <= qf_qid;
    end
  end

  assign o_qfault_take = qf_take_r;
  assign o_qfault_qid = qf_take_qid_r;

  // slot start
  assign slot_any_free = slot_busy != '1;
  assign slot_pick = ~slot_busy & (slot_busy + 1'b1);
  assign start_any = head_start || qf_start;
  assign slot_start = start_any ? slot_pick : '0;

  always_comb begin
    if (qf_start) begin
      start_op     = OP_QUEUE_FAULT;
      start_ticket = '0;
      start_sqid   = qf_qid;
      start_cid    = '0;
    end else begin
      start_op     = head_op;
      start_ticket = head_ticket;
      start_sqid   = head_sqid;
      start_cid    = head_cid;
    end
  end

  // a slot answers on the port of the command that started it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_hw_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_start[s]) begin
          slot_hw_r[s] <= head_start && head_hw;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    sqs_tdn_slot u_slot (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_flush       (i_flush),
        .i_start       (slot_start[s]),
        .i_start_op    (start_op),
        .i_start_ticket(start_ticket),
        .i_start_sqid  (start_sqid),
        .i_start_cid   (start_cid),
        .o_busy        (slot_busy[s]),
        .o_walk_start  (o_walk_start[s]),
        .o_walk_sqid   (o_walk_sqid[s]),
        .o_walk_find   (o_walk_find[s]),
        .o_walk_cid    (o_walk_cid[s]),
        .o_walk_cause  (o_walk_cause[s]),
        .i_walk_done   (i_walk_done[s]),
        .i_walk_found  (i_walk_found[s]),
        .i_sq_fenced   (sq_fenced_all),
        .i_q_live      (q_live_all),
        .i_sq_ins_busy (ins_busy_all),
        .i_sq_cpl_busy (cpl_busy_all),
        .o_end_req     (end_req[s]),
        .o_end_sqid    (end_sqid[s]),
        .i_end_grant   (end_grant[s]),
        .o_done_req    (slot_done_req[s]),
        .i_done_grant  (slot_done_grant[s]),
        .o_done_ticket (slot_done_ticket[s]),
        .o_done_op     (slot_done_op[s]),
        .o_done_result (slot_done_result[s]),
        .o_done_qid    (slot_done_qid[s])
    );
  end

  // end of teardown, lowest slot first
  always_comb begin
    end_grant = '0;
    end_grant_sqid = '0;
    if (view_settled && i_qctl_space && !i_flush) begin
      end_grant = end_req & (~end_req + 1'b1);
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (end_grant[s]) end_grant_sqid = end_sqid[s];
    end
  end

  // queue pulses, one per cycle
  always_comb begin
    pulse_nxt = P_NONE;
    pulse_sqid_nxt = pulse_sqid_r;
    pulse_cqid_nxt = pulse_cqid_r;
    if (end_grant != '0) begin
      pulse_nxt = P_DEL_END;
      pulse_sqid_nxt = end_grant_sqid;
    end else if (head_pulse != P_NONE) begin
      pulse_nxt = head_pulse;
      pulse_sqid_nxt = head_sqid;
      pulse_cqid_nxt = head_cqid;
    end else if (qf_start) begin
      pulse_nxt = P_DEL_START;
      pulse_sqid_nxt = qf_qid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r <= P_NONE;
    end else begin
      pulse_r <= pulse_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pulse_sqid_r <= pulse_sqid_nxt;
    pulse_cqid_r <= pulse_cqid_nxt;
  end

  assign o_cre_sq_valid = (pulse_r == P_CRE_SQ) && !i_flush;
  assign o_cre_sq_sqid = pulse_sqid_r;
  assign o_cre_sq_cqid = pulse_cqid_r;
  assign o_cre_cq_valid = (pulse_r == P_CRE_CQ) && !i_flush;
  assign o_cre_cq_cqid = pulse_cqid_r;
  assign o_del_sq_start_valid = (pulse_r == P_DEL_START) && !i_flush;
  assign o_del_sq_start_sqid = pulse_sqid_r;
  assign o_del_sq_end_valid = (pulse_r == P_DEL_END) && !i_flush;
  assign o_del_sq_end_sqid = pulse_sqid_r;
  assign o_del_cq_valid = (pulse_r == P_DEL_CQ) && !i_flush;
  assign o_del_cq_cqid = pulse_cqid_r;

  // done entries, round robin into an output slice for firmware commands and
  // queue faults, and into the hardware done FIFO for hardware commands
  assign done_req = {head_report_req, slot_done_req};
  assign done_hw = {head_hw, slot_hw_r};
  assign done_grant = (done_load ? done_arb_grant : '0) | hdone_arb_grant;
  assign slot_done_grant = done_grant[NUM_SLOTS-1:0];

  sqs_rr_arb #(
      .N(NUM_DONE_SRC)
  ) u_done_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (done_req & ~done_hw),
      .i_advance  (done_load),
      .o_grant    (done_arb_grant),
      .o_grant_idx(unused_done_idx),
      .o_any      (done_any)
  );

  // The hardware done FIFO always has room, because the merge takes a
  // hardware command only while fewer commands are unanswered than it holds.
  sqs_rr_arb #(
      .N(NUM_DONE_SRC)
  ) u_hdone_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (done_req & done_hw),
      .i_advance  (1'b1),
      .o_grant    (hdone_arb_grant),
      .o_grant_idx(unused_hdone_idx),
      .o_any      (hdone_any)
  );

  always_comb begin
    hdone_entry.ticket = head_ticket;
    hdone_entry.op     = head_op;
    hdone_entry.result = head_report_result;
    hdone_entry.qid    = head_report_qid;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (hdone_arb_grant[s]) begin
        hdone_entry.ticket = slot_done_ticket[s];
        hdone_entry.op     = slot_done_op[s];
        hdone_entry.result = slot_done_result[s];
        hdone_entry.qid    = '0;
        hdone_entry.qid[QID_W-1:0] = slot_done_qid[s];
      end
    end
  end

  always_comb begin
    done_entry.ticket = head_ticket;
    done_entry.op     = head_op;
    done_entry.result = head_report_result;
    done_entry.qid    = head_report_qid;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (done_arb_grant[s]) begin
        done_entry.ticket = slot_done_ticket[s];
        done_entry.op     = slot_done_op[s];
        done_entry.result = slot_done_result[s];
        done_entry.qid    = '0;
        done_entry.qid[QID_W-1:0] = slot_done_qid[s];
      end
    end
  end

  sqs_reg_slice #(
      .WIDTH($bits(done_entry_t))
  ) u_done_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (done_any),
      .o_in_ready (done_load),
      .i_in_data  (done_entry),
      .o_out_valid(o_fwdone_valid),
      .i_out_ready(i_fwdone_ready),
      .o_out_data (fwdone_entry)
  );

  assign o_fwdone_ticket = fwdone_entry.ticket;
  assign o_fwdone_op     = fwdone_entry.op;
  assign o_fwdone_result = fwdone_entry.result;
  assign o_fwdone_qid    = fwdone_entry.qid;

  // The free count seen here does not yet show an entry written in this
  // cycle, so that entry is counted again to keep the credit on the safe side.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      promised_r  <= '0;
      credit_ok_r <= 1'b0;
    end else begin
      promised_r  <= promised_nxt;
      credit_ok_r <= (CREDIT_W'(promised_nxt) + CREDIT_W'(fwdone_take)) < CREDIT_W'(i_fwdone_free);
    end
  end

`ifndef SYNTHESIS
  logic qctl_space_q;

  always_ff @(posedge i_clk) begin
    qctl_space_q <= i_qctl_space;
  end

  a_fwdone_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwdone_take |-> i_fwdone_free != '0);
  a_promised_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwdone_take |-> promised_r != '0);
  a_promised_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) promised_r <= 4'd8);
  a_one_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cmd_take && qf_start));
  a_done_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((done_load ? done_arb_grant : '0) & hdone_arb_grant) == '0);
  a_slot_cmd_waits_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !i_flush && !(i_cmd_stale && cmd_take_fw) && cmd_needs_slot |-> slot_any_free);
  a_cmd_held_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      {i_cmd_op, i_cmd_sqid}
  ));
  a_pulse_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pulse_r != P_NONE |-> qctl_space_q);
  a_del_start_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_del_sq_start_valid |-> sq_state_all[o_del_sq_start_sqid] == Q_ACTIVE);
  a_del_end_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_del_sq_end_valid |-> sq_state_all[o_del_sq_end_sqid] == Q_DRAINING);
  a_cre_sq_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cre_sq_valid |-> (sq_state_all[o_cre_sq_sqid] inside {Q_IDLE, Q_DELETED})
      && cq_state_all[o_cre_sq_cqid] == Q_ACTIVE);
  a_cre_cq_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cre_cq_valid |-> cq_state_all[o_cre_cq_cqid] inside {Q_IDLE, Q_DELETED});
  a_del_cq_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_del_cq_valid |-> cq_state_all[o_del_cq_cqid] == Q_ACTIVE && !cq_busy_all[o_del_cq_cqid]);
  a_qf_state_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qf_turn && decide_ok && qf_pend |-> qf_state_r == sq_state_all[qf_qid]);
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_start));
  a_admin_sq_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_del_sq_start_valid |-> o_del_sq_start_sqid != '0);
  a_admin_cq_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_del_cq_valid |-> o_del_cq_cqid != '0);

  // queue-fault turn
  a_turn_to_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qf_turn_r && qf_done |=> !qf_turn_r);
  a_turn_kept_by_qf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qf_turn_r && !qf_done |=> qf_turn_r);
  a_turn_to_qf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !qf_turn_r && cmd_take |=> qf_turn_r);
  a_turn_kept_by_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !qf_turn_r && !cmd_take |=> !qf_turn_r);
  a_turn_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take |-> !qf_turn);
  a_turn_lent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qf_valid && (qf_turn_r != qf_turn) |-> (qf_turn_r ? qf_wait_r : cmd_blocked));
  a_slot_kept_for_qf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !i_flush && !(i_cmd_stale && cmd_take_fw) && cmd_needs_slot
      |-> !(qf_turn_r && qf_claim_r));
  a_slot_kept_for_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qf_start |-> !(!qf_turn_r && cmd_claim));
`endif

endmodule
