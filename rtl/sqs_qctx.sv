module sqs_qctx
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // queue commands from teardown
    input logic             i_cre_sq_valid,
    input logic [QID_W-1:0] i_cre_sq_sqid,
    input logic [QID_W-1:0] i_cre_sq_cqid,
    input logic             i_cre_cq_valid,
    input logic [QID_W-1:0] i_cre_cq_cqid,
    input logic             i_del_sq_start_valid,
    input logic [QID_W-1:0] i_del_sq_start_sqid,
    input logic             i_del_sq_end_valid,
    input logic [QID_W-1:0] i_del_sq_end_sqid,
    input logic             i_del_cq_valid,
    input logic [QID_W-1:0] i_del_cq_cqid,

    // controller
    input logic i_ctrl_clear,
    input logic i_adm_load,

    // queue control to the fetch engine
    output logic                   o_qctl_valid,
    input  logic                   i_qctl_ready,
    output qctl_op_e               o_qctl_op,
    output logic     [  QID_W-1:0] o_qctl_qid,
    output logic     [EPOCH_W-1:0] o_qctl_epoch,
    output logic                   o_qctl_space,

    // fence acknowledge
    input  logic             i_fack_valid,
    output logic             o_fack_ready,
    input  logic [QID_W-1:0] i_fack_qid,
    output logic             o_drop_fack,

    // context view
    output qstate_e [NUM_Q-1:0]              o_sq_state,
    output logic    [NUM_Q-1:0][EPOCH_W-1:0] o_sq_epoch,
    output logic    [NUM_Q-1:0][  QID_W-1:0] o_sq_cqid,
    output logic    [NUM_Q-1:0]              o_sq_fenced,
    output qstate_e [NUM_Q-1:0]              o_cq_state,
    output logic                             o_ctx_busy,

    // completions posted and their write responses
    input  logic             i_cqe_valid,
    input  logic             i_cqe_ready,
    input  logic [QID_W-1:0] i_cqe_cqid,
    input  logic             i_cqp_bvalid,
    input  logic             i_cqp_bready,
    input  logic [QID_W-1:0] i_cqp_bid,
    input  logic             i_cqe_drop_valid,
    input  logic [QID_W-1:0] i_cqe_drop_cqid,
    output logic [NUM_Q-1:0] o_cq_busy,
    output logic             o_cq_any_busy
);

  localparam int QCTL_W = 1 + QID_W + EPOCH_W;
  localparam int QCTL_DEPTH = 8;
  localparam int QCTL_PTR_W = 3;
  localparam int QCTL_COUNT_W = 4;
  localparam int QCTL_PUSHES = 3;
  localparam int PUSH_ADMIN = 0;
  localparam int PUSH_CREATE = 1;
  localparam int PUSH_DELETE = 2;
  localparam int CPL_COUNT_W = TAG_CNT_W + 1;

  // The space flag falls while three entries are still free: one for the
  // admin enable, and two for teardown, which may issue a command one cycle
  // after it last saw the flag high.
  localparam logic [QCTL_COUNT_W-1:0] QCTL_SPACE_LIMIT = QCTL_COUNT_W'(QCTL_DEPTH - QCTL_PUSHES);

  localparam logic [CPL_COUNT_W-1:0] CPL_COUNT_MAX = '1;

  // contexts
  qstate_e [       NUM_Q-1:0]                  sq_state_r;
  qstate_e [       NUM_Q-1:0]                  sq_state_nxt;
  logic    [       NUM_Q-1:0][    EPOCH_W-1:0] sq_epoch_r;
  logic    [       NUM_Q-1:0][    EPOCH_W-1:0] sq_epoch_nxt;
  logic    [       NUM_Q-1:0][      QID_W-1:0] sq_cqid_r;
  logic    [       NUM_Q-1:0][      QID_W-1:0] sq_cqid_nxt;
  logic    [       NUM_Q-1:0]                  sq_fenced_r;
  logic    [       NUM_Q-1:0]                  sq_fenced_nxt;
  qstate_e [       NUM_Q-1:0]                  cq_state_r;
  qstate_e [       NUM_Q-1:0]                  cq_state_nxt;

  // fence acknowledge
  logic                                        awake_r;
  logic                                        fack_ready_r;
  logic                                        fack_take;
  logic    [       NUM_Q-1:0]                  fack_hit;
  logic                                        drop_fack_r;
  logic                                        drop_fack_nxt;

  // queue-control fifo
  logic    [     EPOCH_W-1:0]                  create_epoch;
  logic    [     EPOCH_W-1:0]                  delete_epoch;
  logic    [ QCTL_PUSHES-1:0]                  push_valid;
  logic    [ QCTL_PUSHES-1:0][     QCTL_W-1:0] push_data;
  logic    [ QCTL_PUSHES-1:0][ QCTL_PTR_W-1:0] push_addr;
  logic    [QCTL_COUNT_W-1:0]                  push_count;
  logic    [      QCTL_W-1:0]                  qctl_mem_r      [QCTL_DEPTH];
  logic    [  QCTL_PTR_W-1:0]                  qctl_wr_ptr_r;
  logic    [  QCTL_PTR_W-1:0]                  qctl_wr_ptr_nxt;
  logic    [  QCTL_PTR_W-1:0]                  qctl_rd_ptr_r;
  logic    [  QCTL_PTR_W-1:0]                  qctl_rd_ptr_nxt;
  logic    [QCTL_COUNT_W-1:0]                  qctl_count_r;
  logic    [QCTL_COUNT_W-1:0]                  qctl_count_nxt;
  logic                                        qctl_valid_r;
  logic                                        qctl_space_r;
  logic                                        qctl_pop;
  logic    [      QCTL_W-1:0]                  qctl_head;

  // completion counts
  logic                                        cqe_take;
  logic                                        cqp_take;
  logic                                        cqe_take_r;
  logic    [       QID_W-1:0]                  cqe_cqid_r;
  logic                                        cqp_take_r;
  logic    [       QID_W-1:0]                  cqp_bid_r;
  logic                                        drop_r;
  logic    [       QID_W-1:0]                  drop_cqid_r;
  logic    [       NUM_Q-1:0][CPL_COUNT_W-1:0] cpl_count_r;
  logic    [       NUM_Q-1:0][CPL_COUNT_W-1:0] cpl_count_nxt;
  logic    [       NUM_Q-1:0]                  cq_busy_r;
  logic    [       NUM_Q-1:0]                  cq_busy_nxt;
  logic    [       NUM_Q-1:0]                  cq_posting;
  logic                                        cq_any_busy_r;

  // context updates
  assign fack_take = i_fack_valid && fack_ready_r;

  // A command taken here reaches the states and the space flag at the next
  // edge, so the view is settled in every cycle that takes none.
  assign o_ctx_busy = i_cre_sq_valid || i_cre_cq_valid || i_del_sq_start_valid
      || i_del_sq_end_valid || i_del_cq_valid || i_ctrl_clear || i_adm_load;

  always_comb begin
    sq_state_nxt  = sq_state_r;
    sq_epoch_nxt  = sq_epoch_r;
    sq_cqid_nxt   = sq_cqid_r;
    sq_fenced_nxt = sq_fenced_r;
    cq_state_nxt  = cq_state_r;
    fack_hit      = '0;

    for (int q = 0; q < NUM_Q; q++) begin
      if (i_ctrl_clear) begin
        sq_state_nxt[q]  = Q_IDLE;
        sq_epoch_nxt[q]  = sq_epoch_r[q] + 1'b1;
        sq_fenced_nxt[q] = 1'b0;
        cq_state_nxt[q]  = Q_IDLE;
      end else begin
        // sq
        if (i_cre_sq_valid && i_cre_sq_sqid == QID_W'(q)) begin
          sq_state_nxt[q]  = Q_ACTIVE;
          sq_cqid_nxt[q]   = i_cre_sq_cqid;
          sq_fenced_nxt[q] = 1'b0;
        end
        if (i_del_sq_start_valid && i_del_sq_start_sqid == QID_W'(q)) begin
          sq_state_nxt[q] = Q_DRAINING;
        end
        if (i_del_sq_end_valid && i_del_sq_end_sqid == QID_W'(q)) begin
          sq_state_nxt[q] = Q_DELETED;
        end

        // fence acknowledge
        if (fack_take && i_fack_qid == QID_W'(q) && sq_state_r[q] == Q_DRAINING && !sq_fenced_r[q]) begin
          fack_hit[q]      = 1'b1;
          sq_epoch_nxt[q]  = sq_epoch_r[q] + 1'b1;
          sq_fenced_nxt[q] = 1'b1;
        end

        // cq
        if (i_cre_cq_valid && i_cre_cq_cqid == QID_W'(q)) begin
          cq_state_nxt[q] = Q_ACTIVE;
        end
        if (i_del_cq_valid && i_del_cq_cqid == QID_W'(q)) begin
          cq_state_nxt[q] = Q_DELETED;
        end
      end
    end

    // admin queue
    if (i_adm_load && !i_ctrl_clear) begin
      sq_state_nxt[0]  = Q_ACTIVE;
      sq_cqid_nxt[0]   = '0;
      sq_fenced_nxt[0] = 1'b0;
      cq_state_nxt[0]  = Q_ACTIVE;
    end
  end

  assign drop_fack_nxt = fack_take && !(|fack_hit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_state_r   <= {NUM_Q{Q_IDLE}};
      sq_epoch_r   <= '0;
      sq_cqid_r    <= '0;
      sq_fenced_r  <= '0;
      cq_state_r   <= {NUM_Q{Q_IDLE}};
      awake_r      <= 1'b0;
      fack_ready_r <= 1'b0;
      drop_fack_r  <= 1'b0;
    end else begin
      sq_state_r   <= sq_state_nxt;
      sq_epoch_r   <= sq_epoch_nxt;
      sq_cqid_r    <= sq_cqid_nxt;
      sq_fenced_r  <= sq_fenced_nxt;
      cq_state_r   <= cq_state_nxt;
      awake_r      <= 1'b1;
      fack_ready_r <= awake_r;
      drop_fack_r  <= drop_fack_nxt;
    end
  end

  // queue-control pushes, admin first
  always_comb begin
    create_epoch = '0;
    delete_epoch = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      if (i_cre_sq_sqid == QID_W'(q)) begin
        create_epoch = sq_epoch_r[q];
      end
      if (i_del_sq_start_sqid == QID_W'(q)) begin
        delete_epoch = sq_epoch_r[q];
      end
    end
  end

  assign push_valid[PUSH_ADMIN]  = i_adm_load;
  assign push_data[PUSH_ADMIN]   = {QCTL_ENABLE, QID_W'(0), sq_epoch_r[0]};
  assign push_valid[PUSH_CREATE] = i_cre_sq_valid;
  assign push_data[PUSH_CREATE]  = {QCTL_ENABLE, i_cre_sq_sqid, create_epoch};
  assign push_valid[PUSH_DELETE] = i_del_sq_start_valid;
  assign push_data[PUSH_DELETE]  = {QCTL_FENCE, i_del_sq_start_sqid, delete_epoch};

  always_comb begin
    push_count = '0;
    for (int push = 0; push < QCTL_PUSHES; push++) begin
      push_addr[push] = qctl_wr_ptr_r + QCTL_PTR_W'(push_count);
      if (push_valid[push]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  // queue-control fifo
  // A controller reset flushes it, so stale enables and fences never reach
  // the fetch engine after the epochs have moved on.
  assign qctl_pop = qctl_valid_r && i_qctl_ready;

  always_comb begin
    qctl_wr_ptr_nxt = qctl_wr_ptr_r + QCTL_PTR_W'(push_count);
    qctl_rd_ptr_nxt = qctl_rd_ptr_r + QCTL_PTR_W'(qctl_pop);
    qctl_count_nxt  = qctl_count_r + push_count - QCTL_COUNT_W'(qctl_pop);
    if (i_ctrl_clear) begin
      qctl_wr_ptr_nxt = '0;
      qctl_rd_ptr_nxt = '0;
      qctl_count_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qctl_wr_ptr_r <= '0;
      qctl_rd_ptr_r <= '0;
      qctl_count_r  <= '0;
      qctl_valid_r  <= 1'b0;
      qctl_space_r  <= 1'b0;
    end else begin
      qctl_wr_ptr_r <= qctl_wr_ptr_nxt;
      qctl_rd_ptr_r <= qctl_rd_ptr_nxt;
      qctl_count_r  <= qctl_count_nxt;
      qctl_valid_r  <= qctl_count_nxt != '0;
      qctl_space_r  <= qctl_count_nxt <= QCTL_SPACE_LIMIT;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int push = 0; push < QCTL_PUSHES; push++) begin
      if (push_valid[push] && !i_ctrl_clear) begin
        qctl_mem_r[push_addr[push]] <= push_data[push];
      end
    end
  end

  assign qctl_head = qctl_mem_r[qctl_rd_ptr_r];

  // completion counts per cq
  // Transfers are registered before they reach the counts. A write response
  // or a drop reported by the queue manager can still arrive for a completion
  // posted before a controller reset or a block reset cleared the count, so
  // the decrements stop at zero. Both may lower one count in one cycle.
  // Transfers in the cycle of a controller clear go with the clear, because
  // they would otherwise reach the count a cycle after it.
  assign cqe_take  = i_cqe_valid && i_cqe_ready;
  assign cqp_take  = i_cqp_bvalid && i_cqp_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cqe_take_r <= 1'b0;
      cqe_cqid_r <= '0;
      cqp_take_r <= 1'b0;
      cqp_bid_r  <= '0;
    end else begin
      cqe_take_r <= cqe_take && !i_ctrl_clear;
      cqe_cqid_r <= i_cqe_cqid;
      cqp_take_r <= cqp_take && !i_ctrl_clear;
      cqp_bid_r  <= i_cqp_bid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r      <= 1'b0;
      drop_cqid_r <= '0;
    end else begin
      drop_r      <= i_cqe_drop_valid && !i_ctrl_clear;
      drop_cqid_r <= i_cqe_drop_cqid;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      logic count_up;
      logic [1:0] down_req;
      logic [1:0] down;
      count_up = cqe_take_r && cqe_cqid_r == QID_W'(q);
      down_req = 2'(cqp_take_r && cqp_bid_r == QID_W'(q))
          + 2'(drop_r && drop_cqid_r == QID_W'(q));
      // decrements stop at zero, before the increment of this cycle counts
      down = down_req;
      if (cpl_count_r[q][CPL_COUNT_W-1:2] == '0 && cpl_count_r[q][1:0] < down_req) begin
        down = cpl_count_r[q][1:0];
      end
      cpl_count_nxt[q] = cpl_count_r[q];
      if (i_ctrl_clear) begin
        cpl_count_nxt[q] = '0;
      end else begin
        cpl_count_nxt[q] = cpl_count_r[q] + CPL_COUNT_W'(count_up) - CPL_COUNT_W'(down);
      end

      // busy without waiting for the adder
      cq_busy_nxt[q] = !i_ctrl_clear && (count_up || cpl_count_r[q][CPL_COUNT_W-1:2] != '0
          || cpl_count_r[q][1:0] > down_req);
    end
  end

  // A completion still waiting on the completion port counts as busy too,
  // because shutdown must not finish while one is in the buffer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_count_r   <= '0;
      cq_busy_r     <= '0;
      cq_any_busy_r <= 1'b0;
    end else begin
      cpl_count_r   <= cpl_count_nxt;
      cq_busy_r     <= cq_busy_nxt;
      cq_any_busy_r <= (|cq_busy_nxt) || i_cqe_valid || cqe_take_r;
    end
  end

  // The busy flag covers a completion from the cycle it is taken, while it is
  // still on its way to the count, so that a delete never lags the port.
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      cq_posting[q] = (cqe_take && i_cqe_cqid == QID_W'(q))
          || (cqe_take_r && cqe_cqid_r == QID_W'(q));
    end
  end

  // outputs
  assign o_qctl_valid = qctl_valid_r;
  assign {o_qctl_op, o_qctl_qid, o_qctl_epoch} = qctl_head;
  assign o_qctl_space = qctl_space_r;
  assign o_fack_ready = fack_ready_r;
  assign o_drop_fack = drop_fack_r;
  assign o_sq_state = sq_state_r;
  assign o_sq_epoch = sq_epoch_r;
  assign o_sq_cqid = sq_cqid_r;
  assign o_sq_fenced = sq_fenced_r;
  assign o_cq_state = cq_state_r;
  assign o_cq_busy = cq_busy_r | cq_posting;
  assign o_cq_any_busy = cq_any_busy_r;

`ifndef SYNTHESIS
  function automatic logic qid_ok(input logic [QID_W-1:0] qid);
    return 32'(qid) < NUM_Q;
  endfunction

  // Posts still open at the engine, kept across every clear and reset, so
  // that the count can be checked against what the engine can still answer.
  logic [NUM_Q-1:0][31:0] posts_open_r;
  initial posts_open_r = '0;
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int q = 0; q < NUM_Q; q++) begin
        posts_open_r[q] <= posts_open_r[q] + 32'(cqe_take && i_cqe_cqid == QID_W'(q))
            - 32'(cqp_take && i_cqp_bid == QID_W'(q))
            - 32'(i_cqe_drop_valid && i_cqe_drop_cqid == QID_W'(q));
      end
    end
  end

  // legality of each command in the current state
  logic [NUM_Q-1:0] cq_bound_live;
  logic cre_sq_ok;
  logic cre_cq_ok;
  logic del_sq_start_ok;
  logic del_sq_end_ok;
  logic del_cq_ok;
  logic cpl_count_room;
  logic cpl_count_in_bounds;
  logic cqp_bid_owed;
  logic cqe_drop_owed;
  logic drop_count_in_bounds;
  logic [NUM_Q-1:0] cq_busy_from_count;
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      cq_busy_from_count[q] = cpl_count_r[q] != '0;
    end
    cq_bound_live = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      if ((sq_state_r[q] == Q_ACTIVE || sq_state_r[q] == Q_DRAINING) && qid_ok(sq_cqid_r[q])) begin
        cq_bound_live[sq_cqid_r[q]] = 1'b1;
      end
    end
    cre_sq_ok = 1'b0;
    cre_cq_ok = 1'b0;
    del_sq_start_ok = 1'b0;
    del_sq_end_ok = 1'b0;
    del_cq_ok = 1'b0;
    if (qid_ok(i_cre_sq_sqid) && qid_ok(i_cre_sq_cqid) && i_cre_sq_sqid != '0) begin
      cre_sq_ok = (sq_state_r[i_cre_sq_sqid] == Q_IDLE || sq_state_r[i_cre_sq_sqid] == Q_DELETED)
          && cq_state_r[i_cre_sq_cqid] == Q_ACTIVE;
    end
    if (qid_ok(i_cre_cq_cqid) && i_cre_cq_cqid != '0) begin
      cre_cq_ok = cq_state_r[i_cre_cq_cqid] == Q_IDLE || cq_state_r[i_cre_cq_cqid] == Q_DELETED;
    end
    if (qid_ok(i_del_sq_start_sqid) && i_del_sq_start_sqid != '0) begin
      del_sq_start_ok = sq_state_r[i_del_sq_start_sqid] == Q_ACTIVE;
    end
    if (qid_ok(i_del_sq_end_sqid)) begin
      del_sq_end_ok = sq_state_r[i_del_sq_end_sqid] == Q_DRAINING && sq_fenced_r[i_del_sq_end_sqid];
    end
    if (qid_ok(i_del_cq_cqid) && i_del_cq_cqid != '0) begin
      del_cq_ok = cq_state_r[i_del_cq_cqid] == Q_ACTIVE && !cq_bound_live[i_del_cq_cqid];
    end
    cpl_count_room = qid_ok(cqe_cqid_r) && cpl_count_r[cqe_cqid_r] != CPL_COUNT_MAX;
    cqp_bid_owed = qid_ok(i_cqp_bid) && posts_open_r[i_cqp_bid] != '0;
    cpl_count_in_bounds = qid_ok(cqp_bid_r) &&
        32'(cpl_count_r[cqp_bid_r]) <= posts_open_r[cqp_bid_r] + 1
        + 32'(drop_r && drop_cqid_r == cqp_bid_r);
    // a drop stands for a completion taken in an earlier cycle and neither
    // written nor dropped yet, also counting a write response in this cycle
    cqe_drop_owed = qid_ok(i_cqe_drop_cqid) && posts_open_r[i_cqe_drop_cqid]
        > 32'(cqp_take && i_cqp_bid == i_cqe_drop_cqid);
    drop_count_in_bounds = qid_ok(drop_cqid_r) &&
        32'(cpl_count_r[drop_cqid_r]) <= posts_open_r[drop_cqid_r] + 1
        + 32'(cqp_take_r && cqp_bid_r == drop_cqid_r);
  end

  logic qctl_space_before_r;
  always @(posedge i_clk) qctl_space_before_r <= qctl_space_r;

  // commands of the last cycle, for the settled view checks
  logic awake_before_r;
  logic cre_sq_before_r;
  logic cre_cq_before_r;
  logic del_sq_start_before_r;
  logic del_sq_end_before_r;
  logic del_cq_before_r;
  logic clear_before_r;
  logic [QID_W-1:0] cre_sq_qid_before_r;
  logic [QID_W-1:0] cre_cq_qid_before_r;
  logic [QID_W-1:0] del_sq_start_qid_before_r;
  logic [QID_W-1:0] del_sq_end_qid_before_r;
  logic [QID_W-1:0] del_cq_qid_before_r;
  logic view_shows_commands;
  always @(posedge i_clk) begin
    awake_before_r <= i_rst_n;
    cre_sq_before_r <= i_cre_sq_valid;
    cre_cq_before_r <= i_cre_cq_valid;
    del_sq_start_before_r <= i_del_sq_start_valid;
    del_sq_end_before_r <= i_del_sq_end_valid;
    del_cq_before_r <= i_del_cq_valid;
    clear_before_r <= i_ctrl_clear;
    cre_sq_qid_before_r <= i_cre_sq_sqid;
    cre_cq_qid_before_r <= i_cre_cq_cqid;
    del_sq_start_qid_before_r <= i_del_sq_start_sqid;
    del_sq_end_qid_before_r <= i_del_sq_end_sqid;
    del_cq_qid_before_r <= i_del_cq_cqid;
  end
  always_comb begin
    view_shows_commands = 1'b1;
    if (!clear_before_r) begin
      if (cre_sq_before_r && qid_ok(cre_sq_qid_before_r)) begin
        view_shows_commands &= sq_state_r[cre_sq_qid_before_r] == Q_ACTIVE;
      end
      if (cre_cq_before_r && qid_ok(cre_cq_qid_before_r)) begin
        view_shows_commands &= cq_state_r[cre_cq_qid_before_r] == Q_ACTIVE;
      end
      if (del_sq_start_before_r && qid_ok(del_sq_start_qid_before_r)) begin
        view_shows_commands &= sq_state_r[del_sq_start_qid_before_r] == Q_DRAINING;
      end
      if (del_sq_end_before_r && qid_ok(del_sq_end_qid_before_r)) begin
        view_shows_commands &= sq_state_r[del_sq_end_qid_before_r] == Q_DELETED;
      end
      if (del_cq_before_r && qid_ok(del_cq_qid_before_r)) begin
        view_shows_commands &= cq_state_r[del_cq_qid_before_r] == Q_DELETED;
      end
    end
  end

  logic qctl_stall;
  assign qctl_stall = qctl_valid_r && !i_qctl_ready && !i_ctrl_clear;

  // legal queue commands
  a_cre_sq_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cre_sq_valid |-> cre_sq_ok);
  a_cre_cq_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cre_cq_valid |-> cre_cq_ok);
  a_del_sq_start_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_del_sq_start_valid |-> del_sq_start_ok);
  a_del_sq_end_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_del_sq_end_valid |-> del_sq_end_ok);
  a_del_cq_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_del_cq_valid |-> del_cq_ok);
  a_sq_commands_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cre_sq_valid && i_del_sq_start_valid |-> i_cre_sq_sqid != i_del_sq_start_sqid)
      and (i_cre_sq_valid && i_del_sq_end_valid |-> i_cre_sq_sqid != i_del_sq_end_sqid)
      and (i_del_sq_start_valid && i_del_sq_end_valid
           |-> i_del_sq_start_sqid != i_del_sq_end_sqid));
  a_cq_commands_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cre_cq_valid && i_del_cq_valid |-> i_cre_cq_cqid != i_del_cq_cqid);
  a_adm_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_adm_load |-> !i_ctrl_clear && sq_state_r[0] == Q_IDLE && cq_state_r[0] == Q_IDLE);

  // queue-control fifo
  a_qctl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_ctrl_clear |-> 32'(qctl_count_r) + 32'(push_count) - 32'(qctl_pop) <= QCTL_DEPTH);
  a_qctl_space_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cre_sq_valid || i_del_sq_start_valid) |-> qctl_space_r || qctl_space_before_r);
  a_qctl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qctl_stall |=> o_qctl_valid);
  a_qctl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qctl_stall |=> $stable(qctl_head));
  a_qctl_space_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      awake_before_r |-> qctl_space_r == (qctl_count_r <= QCTL_SPACE_LIMIT));
  a_qctl_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qctl_valid_r == (qctl_count_r != '0));

  // reset
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_qctl_valid && !o_fack_ready && !o_qctl_space);
  a_fack_late_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |=> !o_fack_ready);

  // completion counts
  a_cpl_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cqe_take_r |-> cpl_count_room);
  a_cqp_response_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cqp_take |-> cqp_bid_owed);
  a_cpl_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cqp_take_r |-> cpl_count_in_bounds);
  // the drop rule of the queue manager
  a_cqe_drop_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cqe_drop_valid |-> cqe_drop_owed);
  a_drop_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r |-> drop_count_in_bounds);
  // the busy flag covers every cycle in which the view lags a command
  a_view_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awake_before_r |-> view_shows_commands);

  a_busy_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_busy_r == cq_busy_from_count);
  a_del_cq_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_del_cq_valid && qid_ok(
      i_del_cq_cqid
  ) |-> !o_cq_busy[i_del_cq_cqid]);
`endif

endmodule
