module sqs_vqm_cmd
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::severity_e;
  import sqs_pkg::CST_READY;
  import sqs_pkg::RES_FLUSHED;
  import sqs_pkg::CST_SHN_WAIT;
  import sqs_pkg::CST_SHN_DONE;
  import sqs_pkg::OP_CREATE_SQ;
  import sqs_pkg::OP_CREATE_CQ;
  import sqs_pkg::OP_DELETE_SQ;
  import sqs_pkg::OP_DELETE_CQ;
  import sqs_pkg::RES_INVALID;
  import sqs_pkg::RES_REFUSED;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // firmware fifos
    input  logic           i_push_valid,
    output logic           o_push_ready,
    input  fw_cmd_t        i_push_cmd,
    output logic           o_done_valid,
    input  logic           i_done_pop,
    output fw_done_t       o_done,
    output logic     [3:0] o_cmd_count,
    output logic     [3:0] o_done_count,

    // engine commands
    input  logic                     i_ecmd_valid,
    output logic                     o_ecmd_ready,
    input  fw_op_e                   i_ecmd_op,
    input  logic       [   FN_W-1:0] i_ecmd_fn,
    input  logic       [   PQ_W-1:0] i_ecmd_pq,
    input  logic       [   PQ_W-1:0] i_ecmd_cq,
    input  logic       [QSIZE_W-1:0] i_ecmd_size,
    output logic                     o_edone_valid,
    output fw_op_e                   o_edone_op,
    output logic       [   FN_W-1:0] o_edone_fn,
    output logic       [   PQ_W-1:0] o_edone_pq,
    output fw_result_e               o_edone_result,

    // functions
    input  logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input  logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input  logic [NUM_FN-1:0]               i_fn_cmd_ok,
    output logic [NUM_FN-1:0]               o_fw_idle,

    // sqs_eru hardware commands
    output logic                       o_hcmd_valid,
    input  logic                       i_hcmd_ready,
    output fw_op_e                     o_hcmd_op,
    output logic       [HTICKET_W-1:0] o_hcmd_ticket,
    output logic       [     PQ_W-1:0] o_hcmd_sqid,
    output logic       [     PQ_W-1:0] o_hcmd_cqid,
    input  logic                       i_hdone_valid,
    output logic                       o_hdone_ready,
    input  logic       [HTICKET_W-1:0] i_hdone_ticket,
    input  fw_op_e                     i_hdone_op,
    input  logic       [     PQ_W-1:0] i_hdone_qid,
    input  fw_result_e                 i_hdone_result,

    // sqs_eru view
    input ctrl_state_e                  i_ctrl_state,
    input logic                         i_q_clear,
    input logic        [ADM_SIZE_W-1:0] i_adm_sq_size,
    input logic        [ADM_SIZE_W-1:0] i_adm_cq_size,
    input logic                         i_evt_valid,
    input severity_e                    i_evt_sev,
    input logic                         i_evt_contained,
    input logic                         i_evt_qid_valid,
    input logic        [      PQ_W-1:0] i_evt_qid,

    // queue table
    output logic [NUM_PQ-1:0]              o_sq_live,
    output logic [NUM_PQ-1:0]              o_sq_dying,
    output logic [NUM_PQ-1:0][QSIZE_W-1:0] o_sq_size,
    output logic [NUM_PQ-1:0][   PQ_W-1:0] o_sq_cq,
    output logic [NUM_PQ-1:0]              o_cq_live,
    output logic [NUM_PQ-1:0]              o_cq_dying,
    output logic [NUM_PQ-1:0][QSIZE_W-1:0] o_cq_size,
    output logic                           o_sq_create_valid,
    output logic [  PQ_W-1:0]              o_sq_create_pq,
    output logic                           o_cq_create_valid,
    output logic [  PQ_W-1:0]              o_cq_create_pq,
    output logic                           o_cmd_refuse
);

  localparam int ENG_DEPTH = 2;
  localparam int OPEN_W = $clog2(DONE_DEPTH + 1) + 1;
  // commands of one function past the checks: every ticket and the one waiting
  localparam int PEND_W = HTICKET_W + 1;
  localparam int FW_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);

  // a checked firmware command
  typedef struct packed {
    fw_op_e                 op;
    logic [FN_ARG_W-1:0]    fn;
    logic [PQ_W-1:0]        pq;
    logic [PQ_W-1:0]        cq;
    logic [QSIZE_W-1:0]     size;
    logic [VQID_ARG_W-1:0]  vqid;
    logic [FW_TICKET_W-1:0] ticket;
  } fw_hcmd_t;

  // a command offered to sqs_eru
  typedef struct packed {
    fw_op_e             op;
    logic [PQ_W-1:0]    pq;
    logic [PQ_W-1:0]    cq;
    logic [QSIZE_W-1:0] size;
  } hcmd_t;

  typedef struct packed {
    fw_op_e             op;
    logic [FN_W-1:0]    fn;
    logic [PQ_W-1:0]    pq;
    logic [PQ_W-1:0]    cq;
    logic [QSIZE_W-1:0] size;
  } eng_cmd_t;

  // what a done needs of its command
  typedef struct packed {
    logic                   engine;
    fw_op_e                 op;
    logic [FN_ARG_W-1:0]    fn;
    logic [PQ_W-1:0]        pq;
    logic [VQID_ARG_W-1:0]  vqid;
    logic [FW_TICKET_W-1:0] ticket;
  } tkt_t;

  function automatic logic [FN_ARG_W-1:0] fn_arg(logic [FN_W-1:0] fn);
    fn_arg = '0;
    fn_arg[FN_W-1:0] = fn;
  endfunction

  // firmware command fifo
  logic                                             cmd_head_valid;
  fw_cmd_t                                          cmd_head;
  logic       [         FW_COUNT_W-1:0]             cmd_count;
  logic                                             cmd_take;
  logic                                             done_room;
  logic       [             OPEN_W-1:0]             open_r;
  logic       [             OPEN_W-1:0]             open_nxt;

  // checks
  logic                                             chk_valid_r;
  fw_cmd_t                                          chk_r;
  logic                                             chk_move;
  logic                                             chk_fn_known;
  logic       [               FN_W-1:0]             chk_fn;
  logic       [               PQ_W-1:0]             chk_base;
  logic       [           PQ_CNT_W-1:0]             chk_count;
  logic                                             chk_cmd_ok;
  logic                                             chk_op_bad;
  logic                                             chk_arg_bad;
  logic                                             chk_pass;
  fw_result_e                                       chk_result;

  // checked commands: passed to the merge, or failed to the done fifo
  logic                                             fwq_valid_r;
  fw_hcmd_t                                         fwq_r;
  tkt_t                                             fwq_tkt;
  logic                                             fail_valid_r;
  fw_done_t                                         fail_r;
  logic                                             fail_push;
  logic                                             refuse_r;

  // engine commands
  logic                                             eng_valid;
  eng_cmd_t                                         eng_head;
  eng_cmd_t                                         eng_in;
  tkt_t                                             eng_tkt;
  logic       [$clog2(ENG_DEPTH+1)-1:0]             unused_eng_count;

  // merge
  logic                                             slot_free;
  logic                                             fwq_take;
  logic                                             eng_take;
  logic                                             pick_eng;
  logic                                             last_fw_r;
  logic                                             hcmd_valid_r;
  hcmd_t                                            hcmd_r;
  logic       [          HTICKET_W-1:0]             hcmd_ticket_r;
  logic                                             hcmd_fire;
  logic                                             cmd_applied;

  // tickets
  logic       [           NUM_HCMD-1:0]             tkt_busy_r;
  logic       [           NUM_HCMD-1:0]             tkt_busy_nxt;
  tkt_t       [           NUM_HCMD-1:0]             tkt_r;
  logic       [           NUM_HCMD-1:0]             tkt_applied_r;
  logic                                             tkt_any_free;
  logic       [          HTICKET_W-1:0]             tkt_free;
  tkt_t                                             done_entry;
  fw_op_e                                           table_op;
  logic       [               PQ_W-1:0]             table_pq;
  logic                                             table_applied;

  // dones
  logic                                             hdone_ready_r;
  logic                                             awake_r;
  logic                                             hdone_fire;
  logic                                             ctrl_ok;
  logic                                             local_r;
  logic       [          HTICKET_W-1:0]             local_ticket_r;
  logic       [          HTICKET_W-1:0]             done_ticket;
  fw_result_e                                       done_result;
  logic                                             fw_done_fire;
  logic                                             done_push;
  logic                                             done_push_ready;
  fw_done_t                                         done_in;
  logic       [       DONE_COUNT_W-1:0]             done_count;
  logic                                             edone_valid_r;
  fw_op_e                                           edone_op_r;
  logic       [               FN_W-1:0]             edone_fn_r;
  logic       [               PQ_W-1:0]             edone_pq_r;
  fw_result_e                                       edone_result_r;

  // firmware commands of each function past the checks
  logic       [             NUM_FN-1:0][PEND_W-1:0] pend_r;
  logic       [             NUM_FN-1:0][PEND_W-1:0] pend_nxt;
  logic       [             NUM_FN-1:0]             pend_up;
  logic       [             NUM_FN-1:0]             pend_down;
  logic       [             NUM_FN-1:0]             fw_idle_nxt;
  logic       [             NUM_FN-1:0]             fw_idle_r;

  sqs_fifo #(
      .WIDTH($bits(fw_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data (i_push_cmd),
      .o_pop_valid (cmd_head_valid),
      .i_pop_ready (cmd_take),
      .o_pop_data  (cmd_head),
      .o_count     (cmd_count)
  );

  // take a command once its done entry has room
  assign done_room    = OPEN_W'(done_count) + open_r < OPEN_W'(DONE_DEPTH);
  assign cmd_take     = cmd_head_valid && done_room && (!chk_valid_r || chk_move);

  assign open_nxt     = open_r + OPEN_W'(cmd_take) - OPEN_W'(done_push);

  // checks, in the specified order
  assign chk_fn_known = 32'(chk_r.fn) <= NUM_VF;
  assign chk_fn       = chk_fn_known ? chk_r.fn[FN_W-1:0] : '0;
  assign chk_base     = i_fn_base[chk_fn];
  assign chk_count    = i_fn_count[chk_fn];
  assign chk_cmd_ok   = i_fn_cmd_ok[chk_fn];

  always_comb begin
    chk_op_bad = !chk_fn_known;
    case (chk_r.op)
      OP_CREATE_SQ, OP_CREATE_CQ, OP_DELETE_SQ, OP_DELETE_CQ: begin
      end
      default: chk_op_bad = 1'b1;
    endcase
    chk_arg_bad = chk_r.vqid == '0 || 32'(chk_r.vqid) >= 32'(chk_count);
    if (chk_r.op == OP_CREATE_SQ) begin
      chk_arg_bad |= chk_r.cq_vqid == '0 || 32'(chk_r.cq_vqid) >= 32'(chk_count);
    end
    if (chk_r.op == OP_CREATE_SQ || chk_r.op == OP_CREATE_CQ) begin
      chk_arg_bad |= chk_r.size == '0;
    end
    chk_pass   = !chk_op_bad && chk_cmd_ok && !chk_arg_bad;
    chk_result = (chk_op_bad || chk_cmd_ok) ? RES_INVALID : RES_REFUSED;
  end

  assign chk_move = chk_valid_r && (chk_pass ? (!fwq_valid_r || fwq_take)
                                             : (!fail_valid_r || fail_push));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r  <= 1'b0;
      fwq_valid_r  <= 1'b0;
      fail_valid_r <= 1'b0;
      refuse_r     <= 1'b0;
      open_r       <= '0;
    end else begin
      if (cmd_take) begin
        chk_valid_r <= 1'b1;
      end else if (chk_move) begin
        chk_valid_r <= 1'b0;
      end
      if (chk_move && chk_pass) begin
        fwq_valid_r <= 1'b1;
      end else if (fwq_take) begin
        fwq_valid_r <= 1'b0;
      end
      if (chk_move && !chk_pass) begin
        fail_valid_r <= 1'b1;
      end else if (fail_push) begin
        fail_valid_r <= 1'b0;
      end
      refuse_r <= chk_move && !chk_pass;
      open_r   <= open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      chk_r <= cmd_head;
    end
    if (chk_move && chk_pass) begin
      fwq_r.op     <= chk_r.op;
      fwq_r.fn     <= chk_r.fn;
      fwq_r.pq     <= chk_base + chk_r.vqid[PQ_W-1:0];
      fwq_r.cq     <= chk_base + chk_r.cq_vqid[PQ_W-1:0];
      fwq_r.size   <= chk_r.size;
      fwq_r.vqid   <= chk_r.vqid;
      fwq_r.ticket <= chk_r.ticket;
    end
    if (chk_move && !chk_pass) begin
      fail_r.op     <= chk_r.op;
      fail_r.result <= chk_result;
      fail_r.fn     <= chk_r.fn;
      fail_r.vqid   <= chk_r.vqid;
      fail_r.ticket <= chk_r.ticket;
    end
  end

  // engine commands
  assign eng_in = '{
          op: i_ecmd_op,
          fn: i_ecmd_fn,
          pq: i_ecmd_pq,
          cq: i_ecmd_cq,
          size: i_ecmd_size
      };

  sqs_fifo #(
      .WIDTH($bits(eng_cmd_t)),
      .DEPTH(ENG_DEPTH)
  ) u_eng_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_ecmd_valid),
      .o_push_ready(o_ecmd_ready),
      .i_push_data (eng_in),
      .o_pop_valid (eng_valid),
      .i_pop_ready (eng_take),
      .o_pop_data  (eng_head),
      .o_count     (unused_eng_count)
  );

  assign eng_tkt = '{
          engine: 1'b1,
          op: eng_head.op,
          fn: fn_arg(eng_head.fn),
          pq: eng_head.pq,
          vqid: '0,
          ticket: '0
      };

  assign fwq_tkt = '{
          engine: 1'b0,
          op: fwq_r.op,
          fn: fwq_r.fn,
          pq: fwq_r.pq,
          vqid: fwq_r.vqid,
          ticket: fwq_r.ticket
      };

  // merge, round robin when both wait
  always_comb begin
    tkt_any_free = 1'b0;
    tkt_free     = '0;
    for (int ticket = NUM_HCMD - 1; ticket >= 0; ticket--) begin
      if (!tkt_busy_r[ticket]) begin
        tkt_any_free = 1'b1;
        tkt_free     = HTICKET_W'(ticket);
      end
    end
  end

  // Outside a running controller a command never reaches sqs_eru. It takes a
  // ticket as usual and ends FLUSHED in the next cycle, so that the engine and
  // firmware see one done for it. This covers commands left in the path when a
  // queue clear ends the teardown or enable that sent them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_r        <= 1'b0;
      local_ticket_r <= '0;
    end else begin
      local_r        <= (fwq_take || eng_take) && !ctrl_ok;
      local_ticket_r <= tkt_free;
    end
  end

  assign ctrl_ok   = i_ctrl_state inside {CST_READY, CST_SHN_WAIT, CST_SHN_DONE};
  assign slot_free = (!hcmd_valid_r || i_hcmd_ready) && tkt_any_free && !local_r;
  assign pick_eng  = eng_valid && (!fwq_valid_r || last_fw_r);
  assign fwq_take  = slot_free && fwq_valid_r && !pick_eng;
  assign eng_take  = slot_free && pick_eng;
  assign hcmd_fire = hcmd_valid_r && i_hcmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hcmd_valid_r <= 1'b0;
      last_fw_r    <= 1'b0;
    end else begin
      if (fwq_take || eng_take) begin
        last_fw_r <= fwq_take;
      end
      if ((fwq_take || eng_take) && ctrl_ok) begin
        hcmd_valid_r <= 1'b1;
      end else if (hcmd_fire) begin
        hcmd_valid_r <= 1'b0;
      end
    end
  end

  // only a command that is sent loads the offer, since a locally flushed one
  // may be taken in the cycle the offer before it is taken
  always_ff @(posedge i_clk) begin
    if (eng_take && ctrl_ok) begin
      hcmd_r <= '{op: eng_head.op, pq: eng_head.pq, cq: eng_head.cq, size: eng_head.size};
    end else if (fwq_take && ctrl_ok) begin
      hcmd_r <= '{op: fwq_r.op, pq: fwq_r.pq, cq: fwq_r.cq, size: fwq_r.size};
    end
    if ((fwq_take || eng_take) && ctrl_ok) begin
      hcmd_ticket_r <= tkt_free;
    end
  end

  // The CQ goes in both fields of a CQ command, so that sqs_eru finds it
  // whichever field it reads.
  assign o_hcmd_valid = hcmd_valid_r;
  assign o_hcmd_op = hcmd_r.op;
  assign o_hcmd_ticket = hcmd_ticket_r;
  assign o_hcmd_sqid = hcmd_r.pq;
  assign o_hcmd_cqid   = (hcmd_r.op == OP_DELETE_SQ) ? '0
                       : (hcmd_r.op == OP_CREATE_SQ) ? hcmd_r.cq : hcmd_r.pq;

  // ticket table
  assign hdone_fire = (i_hdone_valid && o_hdone_ready) || local_r;
  assign done_ticket = local_r ? local_ticket_r : i_hdone_ticket;
  assign done_result = local_r ? RES_FLUSHED : i_hdone_result;
  assign done_entry = tkt_r[done_ticket];

  // A local done is FLUSHED and leaves the table alone, so the table reads
  // its entry by the ticket of sqs_eru alone and skips the local select.
  assign table_op = tkt_r[i_hdone_ticket].op;
  assign table_pq = tkt_r[i_hdone_ticket].pq;
  assign table_applied = tkt_applied_r[i_hdone_ticket];
  assign fw_done_fire = hdone_fire && !done_entry.engine;

  always_comb begin
    tkt_busy_nxt = tkt_busy_r;
    if (hdone_fire) begin
      tkt_busy_nxt[done_ticket] = 1'b0;
    end
    if (fwq_take || eng_take) begin
      tkt_busy_nxt[tkt_free] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tkt_busy_r <= '0;
    end else begin
      tkt_busy_r <= tkt_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwq_take || eng_take) begin
      tkt_r[tkt_free] <= eng_take ? eng_tkt : fwq_tkt;
    end
    if (hcmd_fire) begin
      tkt_applied_r[hcmd_ticket_r] <= cmd_applied;
    end
  end

  // done routing
  // The done fifo always has room for a firmware done, as every taken command
  // holds a place in it. A failed check waits for a cycle without one.
  assign fail_push = fail_valid_r && !fw_done_fire;
  assign done_push = fw_done_fire || fail_push;
  assign done_in = fw_done_fire ?
      '{
          op: done_entry.op,
          result: done_result,
          fn: done_entry.fn,
          vqid: done_entry.vqid,
          ticket: done_entry.ticket
      }
      : fail_r;

  sqs_fifo #(
      .WIDTH($bits(fw_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(done_push),
      .o_push_ready(done_push_ready),
      .i_push_data (done_in),
      .o_pop_valid (o_done_valid),
      .i_pop_ready (i_done_pop),
      .o_pop_data  (o_done),
      .o_count     (done_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r       <= 1'b0;
      hdone_ready_r <= 1'b0;
      edone_valid_r <= 1'b0;
    end else begin
      awake_r       <= 1'b1;
      hdone_ready_r <= awake_r;
      edone_valid_r <= hdone_fire && done_entry.engine;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdone_fire && done_entry.engine) begin
      edone_op_r     <= done_entry.op;
      edone_fn_r     <= done_entry.fn[FN_W-1:0];
      edone_pq_r     <= done_entry.pq;
      edone_result_r <= done_result;
    end
  end

  // firmware commands of each function between the checks and their done
  always_comb begin
    for (int fn = 0; fn < NUM_FN; fn++) begin
      pend_up[fn]   = chk_move && chk_pass && chk_r.fn == FN_ARG_W'(fn);
      pend_down[fn] = fw_done_fire && done_entry.fn == FN_ARG_W'(fn);
      pend_nxt[fn]  = pend_r[fn];
      if (pend_up[fn]) begin
        pend_nxt[fn] = pend_nxt[fn] + 1'b1;
      end
      if (pend_down[fn]) begin
        pend_nxt[fn] = pend_nxt[fn] - 1'b1;
      end
    end
  end

  // Idle is read off the count as it stands, so that the step of this cycle
  // only picks among the compares and never waits for the sum.
  always_comb begin
    for (int fn = 0; fn < NUM_FN; fn++) begin
      case ({
        pend_up[fn], pend_down[fn]
      })
        2'b10:   fw_idle_nxt[fn] = pend_r[fn] == '1;
        2'b01:   fw_idle_nxt[fn] = pend_r[fn] == PEND_W'(1);
        default: fw_idle_nxt[fn] = pend_r[fn] == '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r    <= '0;
      fw_idle_r <= '1;
    end else begin
      pend_r    <= pend_nxt;
      fw_idle_r <= fw_idle_nxt;
    end
  end

  sqs_vqm_qtbl u_qtbl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cmd_fire       (hcmd_fire),
      .i_cmd_op         (hcmd_r.op),
      .i_cmd_pq         (hcmd_r.pq),
      .i_cmd_cq         (hcmd_r.cq),
      .i_cmd_size       (hcmd_r.size),
      .o_cmd_applied    (cmd_applied),
      .i_done_fire      (hdone_fire),
      .i_done_applied   (table_applied),
      .i_done_op        (table_op),
      .i_done_pq        (table_pq),
      .i_done_result    (done_result),
      .i_ctrl_state     (i_ctrl_state),
      .i_q_clear        (i_q_clear),
      .i_adm_sq_size    (i_adm_sq_size),
      .i_adm_cq_size    (i_adm_cq_size),
      .i_evt_valid      (i_evt_valid),
      .i_evt_sev        (i_evt_sev),
      .i_evt_contained  (i_evt_contained),
      .i_evt_qid_valid  (i_evt_qid_valid),
      .i_evt_qid        (i_evt_qid),
      .o_sq_live        (o_sq_live),
      .o_sq_dying       (o_sq_dying),
      .o_sq_size        (o_sq_size),
      .o_sq_cq          (o_sq_cq),
      .o_cq_live        (o_cq_live),
      .o_cq_dying       (o_cq_dying),
      .o_cq_size        (o_cq_size),
      .o_sq_create_valid(o_sq_create_valid),
      .o_sq_create_pq   (o_sq_create_pq),
      .o_cq_create_valid(o_cq_create_valid),
      .o_cq_create_pq   (o_cq_create_pq)
  );

  assign o_cmd_count    = cmd_count;
  assign o_done_count   = done_count;
  assign o_hdone_ready  = hdone_ready_r && !local_r;
  assign o_edone_valid  = edone_valid_r;
  assign o_edone_op     = edone_op_r;
  assign o_edone_fn     = edone_fn_r;
  assign o_edone_pq     = edone_pq_r;
  assign o_edone_result = edone_result_r;
  assign o_fw_idle      = fw_idle_r;
  assign o_cmd_refuse   = refuse_r;

`ifndef SYNTHESIS
  logic [$clog2(NUM_HCMD+1)-1:0] tkt_busy_count;
  always_comb begin
    tkt_busy_count = '0;
    for (int ticket = 0; ticket < NUM_HCMD; ticket++) begin
      tkt_busy_count += $bits(tkt_busy_count)'(tkt_busy_r[ticket]);
    end
  end

  // handshakes
  a_hcmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hcmd_valid && !i_hcmd_ready |=> o_hcmd_valid && $stable(
      {o_hcmd_op, o_hcmd_ticket, o_hcmd_sqid, o_hcmd_cqid}
  ));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_hcmd_valid && !o_hdone_ready && !o_edone_valid);
  a_edone_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_edone_valid |-> $past(hdone_fire));

  // fifos
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_push |-> done_push_ready);
  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      OPEN_W'(done_count) + open_r <= OPEN_W'(DONE_DEPTH));

  // tickets
  a_ticket_free_on_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwq_take || eng_take |-> !tkt_busy_r[tkt_free]);
  a_hcmd_ticket_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hcmd_valid |-> tkt_busy_r[o_hcmd_ticket]);
  a_hdone_ticket_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdone_valid |-> tkt_busy_r[i_hdone_ticket] && !(o_hcmd_valid
      && o_hcmd_ticket == i_hdone_ticket));
  a_hdone_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdone_fire && !local_r |-> i_hdone_op == done_entry.op && i_hdone_qid == done_entry.pq);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(tkt_busy_count) + 32'(fwq_valid_r) <= NUM_HCMD + 1);
  a_no_pending_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fw_done_fire |-> pend_r[done_entry.fn[FN_W-1:0]] != '0);
`endif

endmodule
