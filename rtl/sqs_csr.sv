module sqs_csr
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4 firmware port
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,
    output logic        o_fw_irq,

    // firmware commands
    output logic                   o_cmd_valid,
    input  logic                   i_cmd_ready,
    output fw_op_e                 o_cmd_op,
    output logic   [ TICKET_W-1:0] o_cmd_ticket,
    output logic   [QID_ARG_W-1:0] o_cmd_sqid,
    output logic   [QID_ARG_W-1:0] o_cmd_cqid,
    output logic   [    CID_W-1:0] o_cmd_cid,
    output logic   [          3:0] o_cmd_eng,
    output logic                   o_cmd_stale,

    // done entries
    input  logic                       i_fwdone_valid,
    output logic                       o_fwdone_ready,
    input  logic       [ TICKET_W-1:0] i_fwdone_ticket,
    input  fw_op_e                     i_fwdone_op,
    input  fw_result_e                 i_fwdone_result,
    input  logic       [QID_ARG_W-1:0] i_fwdone_qid,
    output logic       [          3:0] o_fwdone_free,

    // tables and timeouts
    output logic      [NUM_CAUSE-1:0][STATUS_W-1:0] o_cause_status,
    output severity_e [NUM_CLASS-1:0]               o_severity,
    output logic      [TIMEOUT_W-1:0]               o_shn_timeout,
    output logic      [TIMEOUT_W-1:0]               o_qsc_timeout,
    output logic      [TIMEOUT_W-1:0]               o_eng_wdg_timeout,
    output logic      [TIMEOUT_W-1:0]               o_q_wdg_timeout,

    // counted pulses
    input logic  i_drop_ins,
    input logic  i_drop_valid,
    input drop_e i_drop_kind,
    input logic  i_drop_fack,
    input logic  i_abort_emit,

    // event log
    output logic [LOG_PTR_W-1:0] o_log_raddr,
    input  logic [         63:0] i_log_rdata,
    input  logic [  LOG_PTR_W:0] i_log_wptr,
    input  logic [    CNT_W-1:0] i_log_lost_count,
    input  logic [    CNT_W-1:0] i_evt_count,
    input  logic                 i_evt_logged,

    // controller status
    input logic              i_fatal,
    input logic              i_fatal_raised,
    input logic              i_csts_rdy,
    input logic              i_csts_cfs,
    input logic        [1:0] i_csts_shst,
    input logic              i_csts_nssro,
    input ctrl_state_e       i_ctrl_state
);

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CFG = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_CMD_ARG0 = 12'h010;
  localparam logic [11:0] REG_CMD_ARG1 = 12'h014;
  localparam logic [11:0] REG_CMD = 12'h018;
  localparam logic [11:0] REG_FIFO_STATUS = 12'h01c;
  localparam logic [11:0] REG_DONE = 12'h020;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_CAUSE_STATUS = 12'h040;
  localparam logic [11:0] REG_SEVERITY = 12'h060;
  localparam logic [11:0] REG_SHN_TIMEOUT = 12'h080;
  localparam logic [11:0] REG_QSC_TIMEOUT = 12'h084;
  localparam logic [11:0] REG_ENG_WDG = 12'h088;
  localparam logic [11:0] REG_Q_WDG = 12'h08c;
  localparam logic [11:0] REG_DROP_CNT = 12'h100;
  localparam logic [11:0] REG_ABORT_CNT = 12'h120;
  localparam logic [11:0] REG_EVENT_CNT = 12'h124;
  localparam logic [11:0] REG_LOST_CNT = 12'h128;
  localparam logic [11:0] REG_LOG_WPTR = 12'h140;
  localparam logic [11:0] REG_LOG = 12'h400;

  // values
  localparam logic [31:0] ID_VALUE = 32'h5351_4552;
  localparam logic [31:0] CFG_VALUE = {8'(NUM_DMA), 8'(NUM_IOQ), 16'(NUM_TAGS)};
  localparam logic [31:0] SEVERITY_RESET = 32'h001f_02f5;
  localparam logic [31:0] SEVERITY_FIXED = 32'h000f_0000;
  localparam logic [31:0] SHN_TIMEOUT_RESET = 32'h0001_0000;
  localparam logic [31:0] QSC_TIMEOUT_RESET = 32'h0000_4000;

  // interrupt bits
  localparam int IRQ_DONE = 0;
  localparam int IRQ_EVENT = 1;
  localparam int IRQ_FATAL = 2;
  localparam int IRQ_LOST = 3;
  localparam int NUM_IRQ = 4;

  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  if (QID_W > 8) begin : g_size_check
    $error("sqs_csr: queue numbers wider than their register fields");
  end

  typedef struct packed {
    fw_op_e               op;
    logic [TICKET_W-1:0]  ticket;
    logic [QID_ARG_W-1:0] sqid;
    logic [QID_ARG_W-1:0] cqid;
    logic [CID_W-1:0]     cid;
    logic [3:0]           eng;
  } cmd_t;

  typedef struct packed {
    logic [TICKET_W-1:0]  ticket;
    fw_op_e               op;
    fw_result_e           result;
    logic [QID_ARG_W-1:0] qid;
  } done_t;

  // apb
  logic                                   awake_r;
  logic                                   ready_r;
  logic  [             9:0]               word_r;
  logic  [            11:0]               offset;
  logic                                   access;
  logic                                   read;
  logic                                   strobe_full;
  logic                                   write;
  logic                                   mapped;
  logic                                   in_cause;
  logic                                   in_drop;
  logic                                   in_log;
  logic  [            31:0]               read_data;
  logic                                   cmd_refused;

  // registers
  logic  [             7:0]               arg_sqid_r;
  logic  [             7:0]               arg_cqid_r;
  logic  [             3:0]               arg_eng_r;
  logic  [       CID_W-1:0]               arg_cid_r;
  logic  [     NUM_IRQ-1:0]               irq_status_r;
  logic  [     NUM_IRQ-1:0]               irq_enable_r;
  logic  [     NUM_IRQ-1:0]               irq_set;
  logic  [     NUM_IRQ-1:0]               irq_clear;
  logic  [   NUM_CAUSE-1:0][STATUS_W-1:0] cause_status_r;
  logic  [            31:0]               severity_r;
  logic  [            31:0]               severity_value;
  logic  [   TIMEOUT_W-1:0]               shn_timeout_r;
  logic  [   TIMEOUT_W-1:0]               qsc_timeout_r;
  logic  [   TIMEOUT_W-1:0]               eng_wdg_r;
  logic  [   TIMEOUT_W-1:0]               q_wdg_r;

  // counters
  logic  [    NUM_DROP-1:0][   CNT_W-1:0] drop_count_r;
  logic  [    NUM_DROP-1:0][         1:0] drop_step;
  logic  [       CNT_W-1:0]               abort_count_r;
  logic  [       CNT_W-1:0]               lost_last_r;

  // fifos
  cmd_t                                   cmd_push_data;
  cmd_t                                   cmd_head;
  logic                                   cmd_push_ready;
  logic  [FIFO_COUNT_W-1:0]               cmd_count;
  logic                                   cmd_push;
  logic                                   cmd_pop;
  logic  [FIFO_COUNT_W-1:0]               cmd_stale_r;
  logic  [FIFO_COUNT_W-1:0]               cmd_stale_nxt;
  done_t                                  done_push_data;
  done_t                                  done_head;
  logic                                   done_head_valid;
  logic                                   done_push;
  logic  [FIFO_COUNT_W-1:0]               done_count;
  logic                                   unused_apb;

  // access phase
  // the address is taken in the setup phase, which every APB access has, so
  // the decode and the log read start from flops. pready stays low for one
  // more cycle after reset, as every ready of the block does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
      ready_r <= 1'b0;
      word_r  <= '0;
    end else begin
      awake_r <= 1'b1;
      ready_r <= awake_r;
      if (i_apb_psel && !i_apb_penable) begin
        word_r <= i_apb_paddr[11:2];
      end
    end
  end

  assign offset = {word_r, 2'b00};
  assign access = i_apb_psel && i_apb_penable && ready_r;
  assign read = access && !i_apb_pwrite;
  assign strobe_full = i_apb_pstrb == 4'hf;
  assign write = access && i_apb_pwrite && strobe_full && mapped;

  assign in_cause = offset[11:5] == REG_CAUSE_STATUS[11:5];
  assign in_drop = offset[11:5] == REG_DROP_CNT[11:5];
  assign in_log = offset[11:9] == REG_LOG[11:9];

  // read mux
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    if (in_log) begin
      read_data = offset[2] ? i_log_rdata[63:32] : i_log_rdata[31:0];
    end else if (in_cause) begin
      read_data = 32'(cause_status_r[offset[4:2]]);
    end else if (in_drop) begin
      read_data = drop_count_r[offset[4:2]];
    end else begin
      case (offset)
        REG_ID: read_data = ID_VALUE;
        REG_CFG: read_data = CFG_VALUE;
        REG_STATUS: begin
          read_data[0] = i_csts_rdy;
          read_data[1] = i_csts_cfs;
          read_data[3:2] = i_csts_shst;
          read_data[4] = i_csts_nssro;
          read_data[11:8] = i_ctrl_state;
          read_data[12] = i_fatal;
        end
        REG_CMD_ARG0: read_data = {12'h000, arg_eng_r, arg_cqid_r, arg_sqid_r};
        REG_CMD_ARG1: read_data = 32'(arg_cid_r);
        REG_CMD: read_data = '0;
        REG_FIFO_STATUS: begin
          read_data[3:0]  = cmd_count;
          read_data[11:8] = done_count;
        end
        REG_DONE: begin
          if (done_head_valid) begin
            read_data[31] = 1'b1;
            read_data[16+:QID_ARG_W] = done_head.qid;
            read_data[14:12] = done_head.result;
            read_data[11:8] = done_head.op;
            read_data[7:0] = done_head.ticket;
          end
        end
        REG_IRQ_STATUS: read_data = 32'(irq_status_r);
        REG_IRQ_ENABLE: read_data = 32'(irq_enable_r);
        REG_SEVERITY: read_data = severity_value;
        REG_SHN_TIMEOUT: read_data = shn_timeout_r;
        REG_QSC_TIMEOUT: read_data = qsc_timeout_r;
        REG_ENG_WDG: read_data = eng_wdg_r;
        REG_Q_WDG: read_data = q_wdg_r;
        REG_ABORT_CNT: read_data = abort_count_r;
        REG_EVENT_CNT: read_data = i_evt_count;
        REG_LOST_CNT: read_data = i_log_lost_count;
        REG_LOG_WPTR: read_data = 32'(i_log_wptr);
        default: mapped = 1'b0;
      endcase
    end
  end

  // response
  // a write to a read-only register is ignored without an error
  assign cmd_refused   = offset == REG_CMD && !cmd_push_ready;
  assign o_apb_pready  = ready_r;
  assign o_apb_prdata  = read ? read_data : '0;
  assign o_apb_pslverr = access && (!mapped || (i_apb_pwrite && (!strobe_full || cmd_refused)));

  // firmware registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arg_sqid_r     <= '0;
      arg_cqid_r     <= '0;
      arg_eng_r      <= '0;
      arg_cid_r      <= '0;
      irq_enable_r   <= '0;
      cause_status_r <= '0;
      severity_r     <= SEVERITY_RESET;
      shn_timeout_r  <= SHN_TIMEOUT_RESET;
      qsc_timeout_r  <= QSC_TIMEOUT_RESET;
      eng_wdg_r      <= '0;
      q_wdg_r        <= '0;
    end else if (write) begin
      if (offset == REG_CMD_ARG0) begin
        arg_sqid_r <= i_apb_pwdata[7:0];
        arg_cqid_r <= i_apb_pwdata[15:8];
        arg_eng_r  <= i_apb_pwdata[19:16];
      end
      if (offset == REG_CMD_ARG1) begin
        arg_cid_r <= i_apb_pwdata[15:0];
      end
      if (offset == REG_IRQ_ENABLE) begin
        irq_enable_r <= i_apb_pwdata[NUM_IRQ-1:0];
      end
      if (in_cause) begin
        cause_status_r[offset[4:2]] <= i_apb_pwdata[STATUS_W-1:0];
      end
      if (offset == REG_SEVERITY) begin
        severity_r <= i_apb_pwdata;
      end
      if (offset == REG_SHN_TIMEOUT) begin
        shn_timeout_r <= i_apb_pwdata;
      end
      if (offset == REG_QSC_TIMEOUT) begin
        qsc_timeout_r <= i_apb_pwdata;
      end
      if (offset == REG_ENG_WDG) begin
        eng_wdg_r <= i_apb_pwdata;
      end
      if (offset == REG_Q_WDG) begin
        q_wdg_r <= i_apb_pwdata;
      end
    end
  end

  // quiesce timeout and lost action always rank controller-fatal
  assign severity_value = severity_r | SEVERITY_FIXED;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASS; class_index++) begin
      o_severity[class_index] = severity_e'(severity_value[2*class_index+:2]);
    end
  end

  // command fifo
  always_comb begin
    cmd_push_data.op     = fw_op_e'(i_apb_pwdata[3:0]);
    cmd_push_data.ticket = i_apb_pwdata[15:8];
    cmd_push_data.sqid   = arg_sqid_r;
    cmd_push_data.cqid   = arg_cqid_r;
    cmd_push_data.cid    = arg_cid_r;
    cmd_push_data.eng    = arg_eng_r;
  end

  sqs_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(cmd_push),
      .o_push_ready(cmd_push_ready),
      .i_push_data (cmd_push_data),
      .o_pop_valid (o_cmd_valid),
      .i_pop_ready (i_cmd_ready),
      .o_pop_data  (cmd_head),
      .o_count     (cmd_count)
  );

  assign o_cmd_op     = cmd_head.op;
  assign o_cmd_ticket = cmd_head.ticket;
  assign o_cmd_sqid   = cmd_head.sqid;
  assign o_cmd_cqid   = cmd_head.cqid;
  assign o_cmd_cid    = cmd_head.cid;
  assign o_cmd_eng    = cmd_head.eng;

  // Every command pushed before a controller reset ends is flushed, also one
  // that waits for room in the done fifo until after the end. Such commands
  // are the oldest in the fifo, so counting them is enough.
  assign cmd_push     = write && offset == REG_CMD;
  assign cmd_pop      = o_cmd_valid && i_cmd_ready;

  always_comb begin
    cmd_stale_nxt = cmd_stale_r;
    if (i_ctrl_state == CST_RESETTING) begin
      cmd_stale_nxt = cmd_count + FIFO_COUNT_W'(cmd_push && cmd_push_ready) - FIFO_COUNT_W'(cmd_pop);
    end else if (cmd_pop && cmd_stale_r != '0) begin
      cmd_stale_nxt = cmd_stale_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_stale_r <= '0;
    end else begin
      cmd_stale_r <= cmd_stale_nxt;
    end
  end

  assign o_cmd_stale = cmd_stale_r != '0;

  // done fifo
  always_comb begin
    done_push_data.ticket = i_fwdone_ticket;
    done_push_data.op     = i_fwdone_op;
    done_push_data.result = i_fwdone_result;
    done_push_data.qid    = i_fwdone_qid;
  end

  sqs_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_done_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_fwdone_valid),
      .o_push_ready(o_fwdone_ready),
      .i_push_data (done_push_data),
      .o_pop_valid (done_head_valid),
      .i_pop_ready (read && offset == REG_DONE),
      .o_pop_data  (done_head),
      .o_count     (done_count)
  );

  assign done_push = i_fwdone_valid && o_fwdone_ready;
  assign o_fwdone_free = o_fwdone_ready ? 4'(FIFO_DEPTH - int'(done_count)) : '0;

  // counters
  always_comb begin
    for (int kind = 0; kind < NUM_DROP; kind++) begin
      drop_step[kind] = 2'(i_drop_valid && i_drop_kind == drop_e'(kind));
    end
    drop_step[DROP_INS_REFUSED] += 2'(i_drop_ins);
    drop_step[DROP_FENCE_ACK] += 2'(i_drop_fack);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r  <= '0;
      abort_count_r <= '0;
    end else begin
      for (int kind = 0; kind < NUM_DROP; kind++) begin
        drop_count_r[kind] <= drop_count_r[kind] + CNT_W'(drop_step[kind]);
      end
      abort_count_r <= abort_count_r + CNT_W'(i_abort_emit);
    end
  end

  // interrupts
  // a new cause in the cycle of a write that clears it stays set.
  always_comb begin
    irq_set[IRQ_DONE] = done_push;
    irq_set[IRQ_EVENT] = i_evt_logged;
    irq_set[IRQ_FATAL] = i_fatal_raised;
    irq_set[IRQ_LOST] = i_log_lost_count != lost_last_r;
    irq_clear = '0;
    if (write && offset == REG_IRQ_STATUS) begin
      irq_clear = i_apb_pwdata[NUM_IRQ-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      lost_last_r  <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      lost_last_r  <= i_log_lost_count;
    end
  end

  assign o_fw_irq          = |(irq_status_r & irq_enable_r);

  // outputs
  assign o_cause_status    = cause_status_r;
  assign o_shn_timeout     = shn_timeout_r;
  assign o_qsc_timeout     = qsc_timeout_r;
  assign o_eng_wdg_timeout = eng_wdg_r;
  assign o_q_wdg_timeout   = q_wdg_r;
  assign o_log_raddr       = offset[3+:LOG_PTR_W];
  assign unused_apb        = ^{i_apb_pprot, i_apb_paddr[1:0]};

`ifndef SYNTHESIS
  // an access cut by reset is abandoned, so the address check starts again at the
  // first setup phase after it
  logic setup_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_seen_r <= 1'b0;
    end else if (i_apb_psel && !i_apb_penable) begin
      setup_seen_r <= 1'b1;
    end
  end

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready ##1 !o_apb_pready);
  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && setup_seen_r |-> i_apb_paddr[11:2] == word_r);
  a_setup_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && o_apb_pready |-> setup_seen_r);
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready);
  a_done_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwdone_valid |-> o_fwdone_ready);
  a_free_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fwdone_ready |-> int'(o_fwdone_free) + int'(done_count) == FIFO_DEPTH);
  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_fw_irq));
  a_stale_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_stale_r <= cmd_count);
`endif

endmodule
