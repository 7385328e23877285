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

    output logic                      o_fwdone_valid,
    input  logic                      i_fwdone_ready,
    output logic       [TICKET_W-1:0] o_fwdone_ticket,
    output fw_op_e                    o_fwdone_op,
    output fw_result_e                o_fwdone_result,
    output logic       [   QID_W-1:0] o_fwdone_qid,
    input  logic       [         3:0] i_fwdone_free,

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

    output logic   [NUM_WALK-1:0]            o_walk_start,
    output logic   [NUM_WALK-1:0][QID_W-1:0] o_walk_sqid,
    output logic   [NUM_WALK-1:0]            o_walk_find,
    output logic   [NUM_WALK-1:0][CID_W-1:0] o_walk_cid,
    output cause_e [NUM_WALK-1:0]            o_walk_cause,
    input  logic   [NUM_WALK-1:0]            i_walk_done,
    input  logic   [NUM_WALK-1:0]            i_walk_found,

    input logic [NUM_Q-1:0] i_q_live,
    input logic [      2:0] i_cqe_count,
    input logic             i_cqe_pop,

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

  // Queue state is read from the queue context flops, which show a pulse
  // one cycle after it leaves here, and the queue-control space flag may lag
  // one more. Decisions that read either wait this many cycles after a pulse.
  localparam logic [1:0] QUIET_CYCLES = 2'd3;

  typedef enum logic [3:0] {
    H_EMPTY     = 4'd0,
    H_LOOKUP    = 4'd1,
    H_DECIDE    = 4'd2,
    H_CQ_MATCH  = 4'd3,
    H_CQ_REDUCE = 4'd4,
    H_CQ_CHECK  = 4'd5,
    H_CQ_DRAIN  = 4'd6,
    H_ENG_REQ   = 4'd7,
    H_ENG_WAIT  = 4'd8,
    H_REPORT    = 4'd9
  } head_state_e;

  typedef enum logic [2:0] {
    P_NONE      = 3'd0,
    P_CRE_SQ    = 3'd1,
    P_CRE_CQ    = 3'd2,
    P_DEL_START = 3'd3,
    P_DEL_END   = 3'd4,
    P_DEL_CQ    = 3'd5
  } pulse_e;

  typedef struct packed {
    logic [TICKET_W-1:0] ticket;
    fw_op_e              op;
    fw_result_e          result;
    logic [QID_W-1:0]    qid;
  } done_entry_t;

  function automatic logic qid_in_range(logic [QID_ARG_W-1:0] qid);
    return int'(qid) <= NUM_IOQ;
  endfunction

  // done credits
  logic        [             3:0]               promised_r;
  logic        [             3:0]               promised_nxt;
  logic                                         credit_ok_r;
  logic                                         cmd_take;
  logic                                         cmd_sq_in_range;
  logic                                         cmd_sq_active;
  logic                                         cmd_needs_slot;
  logic                                         peek_valid_r;
  logic                                         peek_needs_slot_r;
  logic                                         fwdone_take;

  // queue pulses
  pulse_e                                       pulse_r;
  pulse_e                                       pulse_nxt;
  logic        [       QID_W-1:0]               pulse_sqid_r;
  logic        [       QID_W-1:0]               pulse_sqid_nxt;
  logic        [       QID_W-1:0]               pulse_cqid_r;
  logic        [       QID_W-1:0]               pulse_cqid_nxt;
  logic        [             1:0]               quiet_r;
  logic                                         decide_ok;
  logic                                         pulse_free;

  // slots
  logic        [   NUM_SLOTS-1:0]               slot_busy;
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
  logic        [NUM_DONE_SRC-1:0]               done_arb_grant;
  logic        [NUM_DONE_SRC-1:0]               done_grant;
  logic        [  DONE_IDX_W-1:0]               unused_done_idx;
  logic                                         done_any;
  logic                                         done_load;
  done_entry_t                                  done_entry;
  done_entry_t                                  fwdone_entry;

  // padded queue views
  qstate_e     [    QID_SPAN-1:0]               sq_state_all;
  qstate_e     [    QID_SPAN-1:0]               cq_state_all;
  logic        [    QID_SPAN-1:0]               sq_fenced_all;
  logic        [    QID_SPAN-1:0]               q_live_all;
  logic        [    QID_SPAN-1:0]               cq_busy_all;

  // head command
  head_state_e                                  head_state_r;
  head_state_e                                  head_state_nxt;
  fw_op_e                                       head_op_r;
  logic        [    TICKET_W-1:0]               head_ticket_r;
  logic        [       QID_W-1:0]               head_sqid_r;
  logic        [       QID_W-1:0]               head_cqid_r;
  logic        [       CID_W-1:0]               head_cid_r;
  logic        [        DE_W-1:0]               head_de_r;
  logic        [       QID_W-1:0]               head_qid_r;
  fw_result_e                                   head_result_r;
  fw_result_e                                   head_result_nxt;
  pulse_e                                       head_pulse;
  logic                                         head_start;
  logic                                         head_turn;
  logic                                         head_claims_slot;
  logic                                         sq_in_range_r;
  logic                                         sq_ok_r;
  logic                                         cq_ok_r;
  logic                                         eng_ok_r;
  qstate_e                                      sq_now_r;
  qstate_e                                      cq_now_r;
  logic                                         cq_busy_now_r;
  logic        [       NUM_Q-1:0]               bound_match_r;
  logic                                         bound_live_r;

  // queue faults
  logic                                         qf_valid;
  logic        [       QID_W-1:0]               qf_qid;
  logic                                         qf_pend;
  qstate_e                                      qf_state_r;
  logic                                         qf_done;
  logic                                         qf_turn_r;
  logic                                         qf_turn;
  logic                                         qf_take;
  logic                                         qf_start;
  logic                                         qf_take_r;
  logic        [       QID_W-1:0]               qf_take_qid_r;

  // command intake
  // A delete or abort of an active SQ stays in the command FIFO while every
  // slot is busy, so the FIFO level seen by firmware counts it. Other commands
  // go on, once the queue state has settled from the last pulse.
  assign cmd_sq_in_range = qid_in_range(i_cmd_sqid);
  assign cmd_sq_active = cmd_sq_in_range && sq_state_all[i_cmd_sqid[QID_W-1:0]] == Q_ACTIVE;
  assign cmd_needs_slot = cmd_sq_active
      && ((i_cmd_op == OP_DELETE_SQ && i_cmd_sqid != '0) || i_cmd_op == OP_ABORT);

  // The head of the FIFO is classified a cycle ahead, which keeps the queue
  // state lookup off the ready path. A classification is used only for the
  // entry that was already at the head in the cycle before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peek_valid_r <= 1'b0;
    end else begin
      peek_valid_r <= i_cmd_valid && !cmd_take;
    end
  end

  always_ff @(posedge i_clk) begin
    peek_needs_slot_r <= cmd_needs_slot;
  end

  assign o_cmd_ready = (head_state_r == H_EMPTY) && credit_ok_r && !qf_turn
      && (i_flush || slot_any_free || (peek_valid_r && decide_ok && !peek_needs_slot_r));
  assign cmd_take = i_cmd_valid && o_cmd_ready;

  // done credits
  assign fwdone_take = o_fwdone_valid && i_fwdone_ready;
  assign promised_nxt = promised_r + 4'(cmd_take) + 4'(qf_start) - 4'(fwdone_take);

  // decision rights
  assign qf_turn = qf_valid && qf_turn_r;
  assign head_turn = !qf_turn;
  assign decide_ok = (quiet_r == '0) && !i_flush;
  assign pulse_free = i_qctl_space && (end_req == '0);

  // queue views over every QID value, so that a command field of any value
  // reads an idle queue instead of passing the end of a vector
  always_comb begin
    sq_state_all = '0;
    cq_state_all = '0;
    sq_fenced_all = '0;
    q_live_all = '0;
    cq_busy_all = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      sq_state_all[q] = i_sq_state[q];
      cq_state_all[q] = i_cq_state[q];
      sq_fenced_all[q] = i_sq_fenced[q];
      q_live_all[q] = i_q_live[q];
      cq_busy_all[q] = i_cq_busy[q];
    end
  end

  // head lookups
  always_ff @(posedge i_clk) begin
    sq_now_r <= sq_state_all[head_sqid_r];
    cq_now_r <= cq_state_all[head_cqid_r];
    cq_busy_now_r <= cq_busy_all[head_cqid_r];
  end

  // bound sq check for delete cq, one register stage per step
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_Q; q++) begin
      bound_match_r[q] <= (i_sq_cqid[q] == head_cqid_r)
          && (i_sq_state[q] == Q_ACTIVE || i_sq_state[q] == Q_DRAINING);
    end
    bound_live_r <= bound_match_r != '0;
  end

  // head command
  always_comb begin
    head_state_nxt = head_state_r;
    head_result_nxt = head_result_r;
    head_pulse = P_NONE;
    head_start = 1'b0;

    case (head_state_r)
      H_EMPTY: begin
        if (cmd_take) begin
          head_state_nxt = i_flush ? H_REPORT : H_LOOKUP;
          if (i_flush) begin
            head_result_nxt = RES_FLUSHED;
          end
        end
      end

      H_DECIDE: begin
        if (head_turn && decide_ok) begin
          case (head_op_r)
            OP_CREATE_CQ: begin
              if (!cq_ok_r || !(cq_now_r == Q_IDLE || cq_now_r == Q_DELETED)) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_INVALID;
              end else if (pulse_free) begin
                head_pulse = P_CRE_CQ;
                head_state_nxt = H_REPORT;
                head_result_nxt = RES_OK;
              end
            end

            OP_CREATE_SQ: begin
              if (!sq_ok_r || !cq_ok_r) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_INVALID;
              end else if (sq_now_r == Q_ACTIVE || sq_now_r == Q_DRAINING) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_REFUSED;
              end else if (cq_now_r != Q_ACTIVE) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_INVALID;
              end else if (pulse_free) begin
                head_pulse = P_CRE_SQ;
                head_state_nxt = H_REPORT;
                head_result_nxt = RES_OK;
              end
            end

            OP_DELETE_SQ: begin
              if (!sq_ok_r) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_INVALID;
              end else if (sq_now_r == Q_DRAINING) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_REFUSED;
              end else if (sq_now_r != Q_ACTIVE) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_OK;
              end else if (slot_any_free && pulse_free) begin
                head_pulse = P_DEL_START;
                head_start = 1'b1;
                head_state_nxt = H_EMPTY;
              end
            end

            OP_DELETE_CQ: begin
              if (!cq_ok_r || cq_now_r != Q_ACTIVE) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_INVALID;
              end else begin
                head_state_nxt = H_CQ_MATCH;
              end
            end

            OP_ABORT: begin
              if (!sq_in_range_r || sq_now_r != Q_ACTIVE) begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_NOT_FOUND;
              end else if (slot_any_free) begin
                head_start = 1'b1;
                head_state_nxt = H_EMPTY;
              end
            end

            OP_RESET_ENGINE: begin
              if (eng_ok_r) begin
                head_state_nxt = H_ENG_REQ;
              end else begin
                head_state_nxt  = H_REPORT;
                head_result_nxt = RES_INVALID;
              end
            end

            default: begin
              head_state_nxt  = H_REPORT;
              head_result_nxt = RES_INVALID;
            end
          endcase
        end
      end

      H_LOOKUP: head_state_nxt = H_DECIDE;

      H_CQ_MATCH: head_state_nxt = H_CQ_REDUCE;

      H_CQ_REDUCE: head_state_nxt = H_CQ_CHECK;

      H_CQ_CHECK: begin
        if (head_turn && decide_ok) begin
          if (bound_live_r) begin
            head_state_nxt  = H_REPORT;
            head_result_nxt = RES_REFUSED;
          end else begin
            head_state_nxt = H_CQ_DRAIN;
          end
        end
      end

      H_CQ_DRAIN: begin
        if (head_turn && decide_ok && !cq_busy_now_r && pulse_free) begin
          head_pulse = P_DEL_CQ;
          head_state_nxt = H_REPORT;
          head_result_nxt = RES_OK;
        end
      end

      H_ENG_REQ: begin
        if (i_eng_rst_ready) begin
          head_state_nxt = H_ENG_WAIT;
        end
      end

      H_ENG_WAIT: begin
        if (i_eng_rst_done) begin
          head_state_nxt  = H_REPORT;
          head_result_nxt = RES_OK;
        end
      end

      H_REPORT: begin
        if (done_grant[HEAD_SRC]) begin
          head_state_nxt = H_EMPTY;
        end
      end

      default: ;
    endcase

    // a controller reset ends the command where it stands
    if (i_flush && head_state_r != H_EMPTY) begin
      if (head_state_r == H_REPORT && done_grant[HEAD_SRC]) begin
        head_state_nxt = H_EMPTY;
      end else begin
        head_state_nxt  = H_REPORT;
        head_result_nxt = RES_FLUSHED;
      end
      head_pulse = P_NONE;
      head_start = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_state_r  <= H_EMPTY;
      head_result_r <= RES_OK;
    end else begin
      head_state_r  <= head_state_nxt;
      head_result_r <= head_result_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      head_op_r     <= i_cmd_op;
      head_ticket_r <= i_cmd_ticket;
      head_sqid_r   <= i_cmd_sqid[QID_W-1:0];
      head_cqid_r   <= i_cmd_cqid[QID_W-1:0];
      head_cid_r    <= i_cmd_cid;
      head_de_r     <= i_cmd_eng[DE_W-1:0];
      sq_in_range_r <= qid_in_range(i_cmd_sqid);
      sq_ok_r       <= qid_in_range(i_cmd_sqid) && (i_cmd_sqid != '0);
      cq_ok_r       <= qid_in_range(i_cmd_cqid) && (i_cmd_cqid != '0);
      eng_ok_r      <= int'(i_cmd_eng) < NUM_DE;
      case (i_cmd_op)
        OP_CREATE_CQ, OP_DELETE_CQ: head_qid_r <= i_cmd_cqid[QID_W-1:0];
        OP_CREATE_SQ, OP_DELETE_SQ, OP_ABORT: head_qid_r <= i_cmd_sqid[QID_W-1:0];
        default: head_qid_r <= '0;
      endcase
    end
  end

  assign o_eng_rst_valid = (head_state_r == H_ENG_REQ) && !i_flush;
  assign o_eng_rst_de = head_de_r;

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

  // A delete or abort taken with a slot free keeps that slot until it has
  // decided, so a queue fault cannot leave it waiting outside the FIFO.
  assign head_claims_slot = (head_state_r == H_LOOKUP || head_state_r == H_DECIDE)
      && (head_op_r == OP_DELETE_SQ || head_op_r == OP_ABORT);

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
      end else if (slot_any_free && credit_ok_r && pulse_free && !head_claims_slot) begin
        qf_done  = 1'b1;
        qf_take  = 1'b1;
        qf_start = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qf_turn_r <= 1'b0;
      qf_take_r <= 1'b0;
    end else begin
      qf_turn_r <= qf_valid ? !qf_turn_r : 1'b0;
      qf_take_r <= qf_take;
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
      start_op     = head_op_r;
      start_ticket = head_ticket_r;
      start_sqid   = head_sqid_r;
      start_cid    = head_cid_r;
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
        .i_cqe_count   (i_cqe_count),
        .i_cqe_pop     (i_cqe_pop),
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
    if ((quiet_r == '0) && i_qctl_space && !i_flush) begin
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
      pulse_sqid_nxt = head_sqid_r;
      pulse_cqid_nxt = head_cqid_r;
    end else if (qf_start) begin
      pulse_nxt = P_DEL_START;
      pulse_sqid_nxt = qf_qid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r <= P_NONE;
      quiet_r <= '0;
    end else begin
      pulse_r <= pulse_nxt;
      if (pulse_nxt != P_NONE) begin
        quiet_r <= QUIET_CYCLES;
      end else if (quiet_r != '0) begin
        quiet_r <= quiet_r - 1'b1;
      end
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

  // done entries, round robin into an output slice
  assign done_req = {head_state_r == H_REPORT, slot_done_req};
  assign done_grant = done_load ? done_arb_grant : '0;
  assign slot_done_grant = done_grant[NUM_SLOTS-1:0];

  sqs_rr_arb #(
      .N(NUM_DONE_SRC)
  ) u_done_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (done_req),
      .i_advance  (done_load),
      .o_grant    (done_arb_grant),
      .o_grant_idx(unused_done_idx),
      .o_any      (done_any)
  );

  always_comb begin
    done_entry.ticket = head_ticket_r;
    done_entry.op     = head_op_r;
    done_entry.result = head_result_r;
    done_entry.qid    = head_qid_r;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (done_arb_grant[s]) begin
        done_entry.ticket = slot_done_ticket[s];
        done_entry.op     = slot_done_op[s];
        done_entry.result = slot_done_result[s];
        done_entry.qid    = slot_done_qid[s];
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
  logic eng_rst_stall;
  logic qctl_space_q;

  assign eng_rst_stall = o_eng_rst_valid && !i_eng_rst_ready;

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
  a_slot_cmd_waits_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !i_flush && cmd_needs_slot |-> slot_any_free);
  a_cmd_held_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      {i_cmd_op, i_cmd_sqid}
  ));
  a_head_finds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_state_r == H_DECIDE && decide_ok && sq_now_r == Q_ACTIVE
      && ((head_op_r == OP_DELETE_SQ && sq_ok_r) || (head_op_r == OP_ABORT && sq_in_range_r))
      |-> slot_any_free);
  a_eng_rst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eng_rst_stall |=> o_eng_rst_valid || i_flush);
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
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_start));
  a_admin_sq_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_del_sq_start_valid |-> o_del_sq_start_sqid != '0);
  a_admin_cq_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_del_cq_valid |-> o_del_cq_cqid != '0);
`endif

endmodule
