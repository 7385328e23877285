module sqs_vqm_qtbl
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::severity_e;
  import sqs_pkg::OP_CREATE_SQ;
  import sqs_pkg::OP_CREATE_CQ;
  import sqs_pkg::OP_DELETE_SQ;
  import sqs_pkg::OP_DELETE_CQ;
  import sqs_pkg::RES_OK;
  import sqs_pkg::RES_REFUSED;
  import sqs_pkg::RES_FLUSHED;
  import sqs_pkg::CST_ENABLING;
  import sqs_pkg::CST_READY;
  import sqs_pkg::CST_SHN_WAIT;
  import sqs_pkg::CST_SHN_DONE;
  import sqs_pkg::CST_RESETTING;
  import sqs_pkg::SEV_QUEUE;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // command handed to sqs_eru
    input  logic                 i_cmd_fire,
    input  fw_op_e               i_cmd_op,
    input  logic   [   PQ_W-1:0] i_cmd_pq,
    input  logic   [   PQ_W-1:0] i_cmd_cq,
    input  logic   [QSIZE_W-1:0] i_cmd_size,
    output logic                 o_cmd_applied,

    // its done
    input logic                  i_done_fire,
    input logic                  i_done_applied,
    input fw_op_e                i_done_op,
    input logic       [PQ_W-1:0] i_done_pq,
    input fw_result_e            i_done_result,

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
    output logic [  PQ_W-1:0]              o_cq_create_pq
);

  typedef struct packed {
    logic               live;
    logic               del;
    logic               dying;
    logic [QSIZE_W-1:0] size;
    logic [PQ_W-1:0]    cq;
  } sq_entry_t;

  typedef struct packed {
    logic               live;
    logic               dying;
    logic [QSIZE_W-1:0] size;
  } cq_entry_t;

  // one SQ entry after a done and a command on its queue, in the order of
  // the table update
  function automatic sq_entry_t sq_step(sq_entry_t entry, logic gone, logic cmd, fw_op_e op,
                                        logic [QSIZE_W-1:0] size, logic [PQ_W-1:0] cq);
    sq_entry_t next;
    logic      live;
    next = entry;
    live = entry.live && !gone;
    if (gone) begin
      next.live  = 1'b0;
      next.del   = 1'b0;
      next.dying = 1'b0;
    end
    if (cmd && op == OP_CREATE_SQ && !live) begin
      next.live  = 1'b1;
      next.del   = 1'b0;
      next.dying = 1'b0;
      next.size  = size;
      next.cq    = cq;
    end
    if (cmd && op == OP_DELETE_SQ && live && !entry.del) begin
      next.del   = 1'b1;
      next.dying = 1'b1;
    end
    return next;
  endfunction

  function automatic cq_entry_t cq_step(cq_entry_t entry, logic gone, logic back, logic cmd,
                                        fw_op_e op, logic [QSIZE_W-1:0] size);
    cq_entry_t next;
    logic      live;
    logic      dying;
    next  = entry;
    live  = entry.live && !gone;
    dying = entry.dying && !back;
    if (gone || back) begin
      next.dying = 1'b0;
    end
    if (gone) begin
      next.live = 1'b0;
    end
    if (cmd && op == OP_CREATE_CQ && !live) begin
      next.live  = 1'b1;
      next.dying = 1'b0;
      next.size  = size;
    end
    if (cmd && op == OP_DELETE_CQ && live && !dying) begin
      next.dying = 1'b1;
    end
    // a CQ that is not live reads as size 0, so it gives no credits
    if (!next.live) begin
      next.size = '0;
    end
    return next;
  endfunction

  logic        [NUM_PQ-1:0]              sq_live_r;
  logic        [NUM_PQ-1:0]              sq_live_nxt;
  logic        [NUM_PQ-1:0]              sq_del_r;
  logic        [NUM_PQ-1:0]              sq_del_nxt;
  logic        [NUM_PQ-1:0]              sq_dying_r;
  logic        [NUM_PQ-1:0]              sq_dying_nxt;
  logic        [NUM_PQ-1:0][QSIZE_W-1:0] sq_size_r;
  logic        [NUM_PQ-1:0][QSIZE_W-1:0] sq_size_nxt;
  logic        [NUM_PQ-1:0][   PQ_W-1:0] sq_cq_r;
  logic        [NUM_PQ-1:0][   PQ_W-1:0] sq_cq_nxt;
  logic        [NUM_PQ-1:0]              cq_live_r;
  logic        [NUM_PQ-1:0]              cq_live_nxt;
  logic        [NUM_PQ-1:0]              cq_dying_r;
  logic        [NUM_PQ-1:0]              cq_dying_nxt;
  logic        [NUM_PQ-1:0][QSIZE_W-1:0] cq_size_r;
  logic        [NUM_PQ-1:0][QSIZE_W-1:0] cq_size_nxt;

  logic                                  sq_create_r;
  logic                                  sq_create_nxt;
  logic        [  PQ_W-1:0]              sq_create_pq_r;
  logic        [  PQ_W-1:0]              sq_create_pq_nxt;
  logic                                  cq_create_r;
  logic                                  cq_create_nxt;
  logic        [  PQ_W-1:0]              cq_create_pq_r;
  logic        [  PQ_W-1:0]              cq_create_pq_nxt;
  logic                                  adm_sq_pend_r;
  logic                                  adm_sq_pend_nxt;
  logic                                  adm_cq_pend_r;
  logic                                  adm_cq_pend_nxt;

  ctrl_state_e                           ctrl_prev_r;
  logic                                  adm_up;
  logic                                  adm_on;
  logic                                  in_reset;
  logic                                  evt_fault;

  // state after this cycle's done, which a command handed over now must see
  logic                                  done_sq_gone;
  logic                                  done_cq_gone;
  logic                                  done_cq_back;
  logic                                  done_live_sq;
  logic                                  done_live_cq;
  logic                                  done_del_sq;
  logic                                  done_dying_cq;
  logic                                  cmd_applied;

  // per queue
  logic        [NUM_PQ-1:0]              done_pq_hot;
  logic        [NUM_PQ-1:0]              cmd_pq_hot;
  logic        [NUM_PQ-1:0]              evt_qid_hot;
  logic        [NUM_PQ-1:0]              sq_gone_at;
  logic        [NUM_PQ-1:0]              cq_gone_at;
  logic        [NUM_PQ-1:0]              cq_back_at;
  logic        [NUM_PQ-1:0]              cmd_at;
  logic        [NUM_PQ-1:0]              fault_at;
  sq_entry_t   [NUM_PQ-1:0]              sq_entry;
  sq_entry_t   [NUM_PQ-1:0]              sq_kept;
  sq_entry_t   [NUM_PQ-1:0]              sq_lost;
  sq_entry_t   [NUM_PQ-1:0]              sq_step_nxt;
  cq_entry_t   [NUM_PQ-1:0]              cq_entry;
  cq_entry_t   [NUM_PQ-1:0]              cq_kept;
  cq_entry_t   [NUM_PQ-1:0]              cq_lost;
  cq_entry_t   [NUM_PQ-1:0]              cq_back;
  cq_entry_t   [NUM_PQ-1:0]              cq_step_nxt;

  assign adm_up = ctrl_prev_r == CST_ENABLING && i_ctrl_state == CST_READY;
  assign adm_on = i_ctrl_state == CST_READY || i_ctrl_state == CST_SHN_WAIT
      || i_ctrl_state == CST_SHN_DONE;

  // A command taken while the reset sequence of sqs_eru runs ends FLUSHED
  // there, so it must not touch the table either.
  assign in_reset = i_ctrl_state == CST_RESETTING;

  assign evt_fault = i_evt_valid && i_evt_qid_valid && i_evt_sev == SEV_QUEUE && !i_evt_contained;

  // done of an applied command
  always_comb begin
    done_sq_gone = 1'b0;
    done_cq_gone = 1'b0;
    done_cq_back = 1'b0;
    if (i_done_fire && i_done_applied && i_done_result != RES_FLUSHED) begin
      case (i_done_op)
        OP_CREATE_SQ: done_sq_gone = i_done_result != RES_OK;
        OP_CREATE_CQ: done_cq_gone = i_done_result != RES_OK;
        OP_DELETE_SQ: done_sq_gone = 1'b1;
        OP_DELETE_CQ: begin
          done_cq_gone = i_done_result != RES_REFUSED;
          done_cq_back = i_done_result == RES_REFUSED;
        end
        default: begin
        end
      endcase
    end
  end

  // does the command at the handshake change the table
  always_comb begin
    done_live_sq  = sq_live_r[i_cmd_pq] && !(done_sq_gone && i_done_pq == i_cmd_pq);
    done_live_cq  = cq_live_r[i_cmd_pq] && !(done_cq_gone && i_done_pq == i_cmd_pq);
    done_del_sq   = sq_del_r[i_cmd_pq];
    done_dying_cq = cq_dying_r[i_cmd_pq] && !(done_cq_back && i_done_pq == i_cmd_pq);
    cmd_applied   = 1'b0;
    if (!in_reset) begin
      case (i_cmd_op)
        OP_CREATE_SQ: cmd_applied = !done_live_sq;
        OP_CREATE_CQ: cmd_applied = !done_live_cq;
        OP_DELETE_SQ: cmd_applied = done_live_sq && !done_del_sq;
        OP_DELETE_CQ: cmd_applied = done_live_cq && !done_dying_cq;
        default: begin
        end
      endcase
    end
  end

  // Each queue works out its entry for either outcome of the done, which
  // needs only registered state and the command, and the done then picks one.
  // The command reads its own queue's entry there, the same one that
  // cmd_applied reads.
  always_comb begin
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      done_pq_hot[pq] = i_done_pq == PQ_W'(pq);
      cmd_pq_hot[pq]  = i_cmd_pq == PQ_W'(pq);
      evt_qid_hot[pq] = i_evt_qid == PQ_W'(pq);
    end
    sq_gone_at = {NUM_PQ{done_sq_gone}} & done_pq_hot;
    cq_gone_at = {NUM_PQ{done_cq_gone}} & done_pq_hot;
    cq_back_at = {NUM_PQ{done_cq_back}} & done_pq_hot;
    cmd_at     = {NUM_PQ{i_cmd_fire && !in_reset}} & cmd_pq_hot;
    fault_at   = {NUM_PQ{evt_fault}} & evt_qid_hot;
  end

  always_comb begin
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_entry[pq] = '{
          live: sq_live_r[pq],
          del: sq_del_r[pq],
          dying: sq_dying_r[pq],
          size: sq_size_r[pq],
          cq: sq_cq_r[pq]
      };
      cq_entry[pq] = '{live: cq_live_r[pq], dying: cq_dying_r[pq], size: cq_size_r[pq]};
      sq_kept[pq] = sq_step(sq_entry[pq], 1'b0, cmd_at[pq], i_cmd_op, i_cmd_size, i_cmd_cq);
      sq_lost[pq] = sq_step(sq_entry[pq], 1'b1, cmd_at[pq], i_cmd_op, i_cmd_size, i_cmd_cq);
      cq_kept[pq] = cq_step(cq_entry[pq], 1'b0, 1'b0, cmd_at[pq], i_cmd_op, i_cmd_size);
      cq_lost[pq] = cq_step(cq_entry[pq], 1'b1, 1'b0, cmd_at[pq], i_cmd_op, i_cmd_size);
      cq_back[pq] = cq_step(cq_entry[pq], 1'b0, 1'b1, cmd_at[pq], i_cmd_op, i_cmd_size);
      sq_step_nxt[pq] = sq_gone_at[pq] ? sq_lost[pq] : sq_kept[pq];
      if (fault_at[pq] && sq_step_nxt[pq].live) begin
        sq_step_nxt[pq].dying = 1'b1;
      end
      cq_step_nxt[pq] = cq_gone_at[pq] ? cq_lost[pq] : cq_back_at[pq] ? cq_back[pq] : cq_kept[pq];
    end
  end

  // table update
  always_comb begin
    sq_create_nxt    = 1'b0;
    sq_create_pq_nxt = sq_create_pq_r;
    cq_create_nxt    = 1'b0;
    cq_create_pq_nxt = cq_create_pq_r;
    adm_sq_pend_nxt  = adm_sq_pend_r;
    adm_cq_pend_nxt  = adm_cq_pend_r;

    // done, command and queue fault
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_live_nxt[pq]  = sq_step_nxt[pq].live;
      sq_del_nxt[pq]   = sq_step_nxt[pq].del;
      sq_dying_nxt[pq] = sq_step_nxt[pq].dying;
      sq_size_nxt[pq]  = sq_step_nxt[pq].size;
      sq_cq_nxt[pq]    = sq_step_nxt[pq].cq;
      cq_live_nxt[pq]  = cq_step_nxt[pq].live;
      cq_dying_nxt[pq] = cq_step_nxt[pq].dying;
      cq_size_nxt[pq]  = cq_step_nxt[pq].size;
    end

    // create pulses
    if (i_cmd_fire && cmd_applied) begin
      if (i_cmd_op == OP_CREATE_SQ) begin
        sq_create_nxt    = 1'b1;
        sq_create_pq_nxt = i_cmd_pq;
      end
      if (i_cmd_op == OP_CREATE_CQ) begin
        cq_create_nxt    = 1'b1;
        cq_create_pq_nxt = i_cmd_pq;
      end
    end

    // pf admin queues
    // Their create pulses wait for a cycle without a command create, which
    // can only coincide with the enable of sqs_eru in a corner.
    if (adm_up) begin
      sq_live_nxt[0]  = 1'b1;
      sq_del_nxt[0]   = '0;
      sq_dying_nxt[0] = '0;
      sq_size_nxt[0]  = QSIZE_W'(i_adm_sq_size);
      sq_cq_nxt[0]    = '0;
      cq_live_nxt[0]  = 1'b1;
      cq_dying_nxt[0] = '0;
      cq_size_nxt[0]  = QSIZE_W'(i_adm_cq_size);
      adm_sq_pend_nxt = 1'b1;
      adm_cq_pend_nxt = 1'b1;
    end
    if (adm_sq_pend_nxt && !sq_create_nxt) begin
      sq_create_nxt    = 1'b1;
      sq_create_pq_nxt = '0;
      adm_sq_pend_nxt  = 1'b0;
    end
    if (adm_cq_pend_nxt && !cq_create_nxt) begin
      cq_create_nxt    = 1'b1;
      cq_create_pq_nxt = '0;
      adm_cq_pend_nxt  = 1'b0;
    end
    if (!adm_on) begin
      sq_live_nxt[0]  = 1'b0;
      sq_del_nxt[0]   = 1'b0;
      sq_dying_nxt[0] = 1'b0;
      cq_live_nxt[0]  = 1'b0;
      cq_dying_nxt[0] = 1'b0;
      cq_size_nxt[0]  = '0;
    end

    // queue clear of a controller reset
    if (i_q_clear) begin
      sq_live_nxt     = '0;
      sq_del_nxt      = '0;
      sq_dying_nxt    = '0;
      cq_live_nxt     = '0;
      cq_dying_nxt    = '0;
      cq_size_nxt     = '0;
      adm_sq_pend_nxt = 1'b0;
      adm_cq_pend_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_live_r      <= '0;
      sq_del_r       <= '0;
      sq_dying_r     <= '0;
      sq_size_r      <= '0;
      sq_cq_r        <= '0;
      cq_live_r      <= '0;
      cq_dying_r     <= '0;
      cq_size_r      <= '0;
      sq_create_r    <= 1'b0;
      sq_create_pq_r <= '0;
      cq_create_r    <= 1'b0;
      cq_create_pq_r <= '0;
      adm_sq_pend_r  <= 1'b0;
      adm_cq_pend_r  <= 1'b0;
      ctrl_prev_r    <= sqs_pkg::CST_DISABLED;
    end else begin
      sq_live_r      <= sq_live_nxt;
      sq_del_r       <= sq_del_nxt;
      sq_dying_r     <= sq_dying_nxt;
      sq_size_r      <= sq_size_nxt;
      sq_cq_r        <= sq_cq_nxt;
      cq_live_r      <= cq_live_nxt;
      cq_dying_r     <= cq_dying_nxt;
      cq_size_r      <= cq_size_nxt;
      sq_create_r    <= sq_create_nxt;
      sq_create_pq_r <= sq_create_pq_nxt;
      cq_create_r    <= cq_create_nxt;
      cq_create_pq_r <= cq_create_pq_nxt;
      adm_sq_pend_r  <= adm_sq_pend_nxt;
      adm_cq_pend_r  <= adm_cq_pend_nxt;
      ctrl_prev_r    <= i_ctrl_state;
    end
  end

  assign o_cmd_applied     = cmd_applied;
  assign o_sq_live         = sq_live_r;
  assign o_sq_dying        = sq_dying_r;
  assign o_sq_size         = sq_size_r;
  assign o_sq_cq           = sq_cq_r;
  assign o_cq_live         = cq_live_r;
  assign o_cq_dying        = cq_dying_r;
  assign o_cq_size         = cq_size_r;
  assign o_sq_create_valid = sq_create_r;
  assign o_sq_create_pq    = sq_create_pq_r;
  assign o_cq_create_valid = cq_create_r;
  assign o_cq_create_pq    = cq_create_pq_r;

`ifndef SYNTHESIS
  logic [NUM_PQ-1:0] cq_sized;

  always_comb begin
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      cq_sized[pq] = cq_size_r[pq] != '0;
    end
  end

  a_sq_dying_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sq_dying_r & ~sq_live_r) == '0);
  a_sq_del_dying :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sq_del_r & ~sq_dying_r) == '0);
  a_cq_size_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cq_sized & ~cq_live_r) == '0);
  a_cq_dying_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cq_dying_r & ~cq_live_r) == '0);
  a_admin_with_controller :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sq_live_r[0] || cq_live_r[0] |-> ctrl_prev_r == CST_READY || ctrl_prev_r == CST_SHN_WAIT
      || ctrl_prev_r == CST_SHN_DONE);
  a_create_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sq_create_valid && o_sq_create_pq != '0 |-> o_sq_live[o_sq_create_pq])
      and (o_cq_create_valid && o_cq_create_pq != '0 |-> o_cq_live[o_cq_create_pq]));
  a_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_clear |=> o_sq_live == '0 && o_cq_live == '0);
`endif

endmodule
