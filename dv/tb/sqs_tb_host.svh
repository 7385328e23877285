class sqs_req;
  bit write;
  bit [11:0] addr;
  bit [31:0] data;
  bit [31:0] rdata;
  bit err;
  bit done;
endclass

// PCIe core with the host register writes and the FLR handshake
class sqs_pcie;
  virtual sqs_eru_if vif;
  sqs_perf perf;
  sqs_rng rng;
  sqs_req queue[$];
  bit valid;
  bit [31:0] cc;
  longint now;
  int writes;

  function new(virtual sqs_eru_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed, 50);
  endfunction

  function void reset();
    foreach (queue[i]) begin
      queue[i].done = 1'b1;
      queue[i].err = 1'b1;
    end
    queue.delete();
    valid = 0;
    cc = 0;
  endfunction

  function void sample(longint cycle);
    now = cycle;
    if (valid && vif.o_hreg_ready) begin
      sqs_req req = queue.pop_front();
      valid = 0;
      writes++;
      if (req.addr[7:0] == HREG_CC) begin
        perf.note_cc_write(cc[0], req.data[0], now);
        cc = req.data;
      end else if (req.addr[7:0] == HREG_NSSR && req.data == NSSR_KEY) begin
        perf.note_cc_write(cc[0], 1'b0, now);
        cc = 0;
      end
      req.done = 1'b1;
    end
  endfunction

  function void drive();
    if (!valid && queue.size() > 0) begin
      valid = 1;
      vif.i_hreg_addr <= queue[0].addr[7:0];
      vif.i_hreg_data <= queue[0].data;
    end
    vif.i_hreg_valid <= valid;
  endfunction

  function sqs_req post(bit [7:0] addr, bit [31:0] data);
    sqs_req req = new();
    req.write = 1'b1;
    req.addr = 12'(addr);
    req.data = data;
    queue.push_back(req);
    return req;
  endfunction

  task write(bit [7:0] addr, bit [31:0] data);
    sqs_req req = post(addr, data);
    while (!req.done) begin
      @(posedge vif.i_clk);
    end
  endtask

  task wait_rdy(bit level, int limit = 100000);
    int cycles = 0;
    while (vif.o_csts_rdy !== level && cycles < limit) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    if (vif.o_csts_rdy !== level) begin
      sqs_tb_log::error($sformatf("CSTS.RDY did not become %0b within %0d cycles", level, limit));
    end
  endtask

  task enable(bit [31:0] aqa, bit [63:0] asq, bit [63:0] acq);
    write(HREG_AQA, aqa);
    write(HREG_ASQ_LO, asq[31:0]);
    write(HREG_ASQ_HI, asq[63:32]);
    write(HREG_ACQ_LO, acq[31:0]);
    write(HREG_ACQ_HI, acq[63:32]);
    write(HREG_CC, (cc & ~32'h0000_c000) | 32'h1);
  endtask

  task disable_ctrl();
    write(HREG_CC, cc & ~32'h1);
  endtask

  task shutdown(bit abrupt);
    write(HREG_CC, (cc & ~32'h0000_c000) | (abrupt ? 32'h0000_8000 : 32'h0000_4000));
  endtask

  task subsystem_reset();
    write(HREG_NSSR, NSSR_KEY);
  endtask

  task clear_nssro();
    write(HREG_CSTS, 32'h10);
  endtask

  // a moment between clock edges, away from the falling edge at which the
  // scoreboard samples
  function real offset();
    real delay;
    do begin
      delay = 0.05 + 0.0001 * rng.range(1, 17000);
    end while (delay > 0.9 && delay < 0.98);
    return delay;
  endfunction

  // the request changes between clock edges so that the synchronizer sees an
  // asynchronous input
  task flr(int limit = 100000);
    int cycles = 0;
    @(posedge vif.i_clk);
    #(offset());
    vif.i_flr_req = 1'b1;
    while (vif.o_flr_ack !== 1'b1 && cycles < limit) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    if (vif.o_flr_ack !== 1'b1) begin
      sqs_tb_log::error("FLR acknowledge did not rise");
    end
    perf.note_cc_write(1'b0, 1'b0, now);
    cc = 0;
    repeat (rng.range(1, 20)) @(posedge vif.i_clk);
    #(offset());
    vif.i_flr_req = 1'b0;
    cycles = 0;
    while (vif.o_flr_ack !== 1'b0 && cycles < 1000) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    if (vif.o_flr_ack !== 1'b0) begin
      sqs_tb_log::error("FLR acknowledge did not fall");
    end
  endtask
endclass

typedef struct {
  int ticket;
  int op;
  int result;
  int qid;
  longint cycle;
} fw_done_t;

// firmware with its APB4 master and register helpers
class sqs_fw;
  virtual sqs_eru_if vif;
  sqs_ledger ledger;
  sqs_axi_check axi_check;
  sqs_perf perf;
  sqs_tb_cfg cfg;

  sqs_req queue[$];
  int state;
  longint now;

  fw_done_t done_by_ticket[int];
  fw_done_t unsolicited[$];
  int next_ticket;
  int pending;
  int pushed;
  int full_retries;
  int results[int];
  // a test may stop the reads of DONE to fill the done FIFO
  bit paused;

  localparam int APB_IDLE = 0;
  localparam int APB_SETUP = 1;
  localparam int APB_ACCESS = 2;

  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CFG = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_CMD_ARG0 = 12'h010;
  localparam bit [11:0] REG_CMD_ARG1 = 12'h014;
  localparam bit [11:0] REG_CMD = 12'h018;
  localparam bit [11:0] REG_FIFO_STATUS = 12'h01c;
  localparam bit [11:0] REG_DONE = 12'h020;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h030;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam bit [11:0] REG_CAUSE_STATUS = 12'h040;
  localparam bit [11:0] REG_SEVERITY = 12'h060;
  localparam bit [11:0] REG_SHN_TIMEOUT = 12'h080;
  localparam bit [11:0] REG_QSC_TIMEOUT = 12'h084;
  localparam bit [11:0] REG_ENG_WDG = 12'h088;
  localparam bit [11:0] REG_Q_WDG = 12'h08c;
  localparam bit [11:0] REG_DROP_CNT = 12'h100;
  localparam bit [11:0] REG_ABORT_CNT = 12'h120;
  localparam bit [11:0] REG_EVENT_CNT = 12'h124;
  localparam bit [11:0] REG_LOST_CNT = 12'h128;
  localparam bit [11:0] REG_LOG_WPTR = 12'h140;
  localparam bit [11:0] REG_LOG = 12'h400;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_ledger ledger);
    this.vif = vif;
    this.cfg = cfg;
    this.ledger = ledger;
    next_ticket = 1;
    state = APB_IDLE;
  endfunction

  // an access that i_rst_n cuts is abandoned, and its request starts again with a new
  // setup phase once the block is out of reset
  function void sample(longint cycle);
    now = cycle;
    if (vif.i_rst_n !== 1'b1) begin
      state = APB_IDLE;
      return;
    end
    if (state == APB_ACCESS && vif.o_apb_pready) begin
      sqs_req req = queue.pop_front();
      req.rdata = vif.o_apb_prdata;
      req.err = vif.o_apb_pslverr;
      req.done = 1'b1;
      state = APB_IDLE;
    end
  endfunction

  function void drive();
    if (vif.i_rst_n !== 1'b1) begin
      vif.i_apb_psel <= 1'b0;
      vif.i_apb_penable <= 1'b0;
    end else if (state == APB_SETUP) begin
      state = APB_ACCESS;
      vif.i_apb_penable <= 1'b1;
    end else if (state == APB_IDLE && queue.size() > 0) begin
      state = APB_SETUP;
      vif.i_apb_psel <= 1'b1;
      vif.i_apb_penable <= 1'b0;
      vif.i_apb_pwrite <= queue[0].write;
      vif.i_apb_paddr <= queue[0].addr;
      vif.i_apb_pwdata <= queue[0].data;
      vif.i_apb_pstrb <= 4'hf;
      vif.i_apb_pprot <= 3'b000;
    end else if (state == APB_IDLE) begin
      vif.i_apb_psel <= 1'b0;
      vif.i_apb_penable <= 1'b0;
    end
  endfunction

  function sqs_req post(bit write, bit [11:0] addr, bit [31:0] data);
    sqs_req req = new();
    req.write = write;
    req.addr = addr;
    req.data = data;
    queue.push_back(req);
    return req;
  endfunction

  task wait_req(sqs_req req);
    while (!req.done) begin
      @(posedge vif.i_clk);
    end
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit err);
    sqs_req req = post(1'b1, addr, data);
    wait_req(req);
    err = req.err;
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit err);
    sqs_req req = post(1'b0, addr, data);
    wait_req(req);
    data = req.rdata;
    err = req.err;
  endtask

  task write_ok(bit [11:0] addr, bit [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) begin
      sqs_tb_log::error($sformatf("APB write of 0x%03h answered with PSLVERR", addr));
    end
  endtask

  task read_ok(bit [11:0] addr, output bit [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) begin
      sqs_tb_log::error($sformatf("APB read of 0x%03h answered with PSLVERR", addr));
    end
  endtask

  task init(bit [31:0] severity);
    write_ok(REG_IRQ_ENABLE, 32'h1);
    foreach (ledger.cause_status[c]) begin
      write_ok(REG_CAUSE_STATUS + 12'(4 * c), 32'(ledger.cause_status[c]));
    end
    write_ok(REG_SEVERITY, severity);
  endtask

  task set_timeouts(int shn, int qsc, int eng_wdg, int q_wdg);
    write_ok(REG_SHN_TIMEOUT, shn);
    write_ok(REG_QSC_TIMEOUT, qsc);
    write_ok(REG_ENG_WDG, eng_wdg);
    write_ok(REG_Q_WDG, q_wdg);
  endtask

  task read_drop_counts(output int counts[NUM_DROP]);
    for (int k = 0; k < NUM_DROP; k++) begin
      bit [31:0] value;
      read_ok(REG_DROP_CNT + 12'(4 * k), value);
      counts[k] = value;
    end
  endtask

  task read_counter(bit [11:0] addr, output int value);
    bit [31:0] data;
    read_ok(addr, data);
    value = data;
  endtask

  task read_log(output bit [63:0] entries[$], output int written);
    bit [31:0] pointer;
    read_ok(REG_LOG_WPTR, pointer);
    written = pointer[6:0];
    entries.delete();
    for (int i = 0; i < LOG_DEPTH; i++) begin
      bit [31:0] low;
      bit [31:0] high;
      read_ok(REG_LOG + 12'(8 * i), low);
      read_ok(REG_LOG + 12'(8 * i + 4), high);
      entries.push_back({high, low});
    end
  endtask

  // the three writes go into the APB queue together so that no other access lands
  // between the arguments and the push
  task push(fw_op_e op, int ticket, int sqid, int cqid, int engine, int cid, output bit err);
    sqs_req last;
    void'(post(1'b1, REG_CMD_ARG0, {12'h000, 4'(engine), 8'(cqid), 8'(sqid)}));
    void'(post(1'b1, REG_CMD_ARG1, {16'h0000, 16'(cid)}));
    last = post(1'b1, REG_CMD, {16'h0000, 8'(ticket), 4'h0, 4'(op)});
    wait_req(last);
    err = last.err;
  endtask

  function int take_ticket();
    int ticket = next_ticket;
    next_ticket = (next_ticket == 255) ? 1 : next_ticket + 1;
    return ticket;
  endfunction

  // push one command, retrying while the command FIFO is full, and return its ticket
  task start(fw_op_e op, int sqid, int cqid, int engine, int cid, output int ticket);
    bit err;
    ticket = take_ticket();
    done_by_ticket.delete(ticket);
    if (op == OP_DELETE_SQ) begin
      perf.note_delete_start(sqid, now);
    end
    forever begin
      push(op, ticket, sqid, cqid, engine, cid, err);
      if (!err) begin
        break;
      end
      full_retries++;
      repeat (8) @(posedge vif.i_clk);
    end
    pushed++;
    pending++;
  endtask

  task wait_done(int ticket, output fw_done_t entry);
    while (!done_by_ticket.exists(ticket)) begin
      @(posedge vif.i_clk);
    end
    entry = done_by_ticket[ticket];
    pending--;
  endtask

  task run(fw_op_e op, int sqid, int cqid, int engine, int cid, output int result);
    int ticket;
    fw_done_t entry;
    start(op, sqid, cqid, engine, cid, ticket);
    wait_done(ticket, entry);
    result = entry.result;
  endtask

  task expect_result(fw_op_e op, int sqid, int cqid, int engine, int cid, fw_result_e expected);
    int result;
    run(op, sqid, cqid, engine, cid, result);
    if (result != expected) begin
      sqs_tb_log::error($sformatf("%s SQ %0d CQ %0d engine %0d CID 0x%0h ended %0d, expected %s", op.name(),
                                  sqid, cqid, engine, cid, result, expected.name()));
    end
  endtask

  task create_queue(int sqid, int cqid, bit make_cq);
    if (make_cq) begin
      expect_result(OP_CREATE_CQ, 0, cqid, 0, 0, RES_OK);
    end
    ledger.sq_cq[sqid] = cqid;
    expect_result(OP_CREATE_SQ, sqid, cqid, 0, 0, RES_OK);
  endtask

  function void take_entry(bit [31:0] value);
    fw_done_t entry;
    entry.ticket = value[7:0];
    entry.op = value[11:8];
    entry.result = value[14:12];
    entry.qid = value[23:16];
    entry.cycle = now;
    results[entry.result]++;
    if (entry.result == RES_OK) begin
      case (entry.op)
        OP_DELETE_SQ, OP_QUEUE_FAULT: begin
          axi_check.note_sq_deleted(entry.qid, now);
          perf.note_delete_done(entry.qid, now);
        end
        OP_DELETE_CQ: axi_check.note_cq_deleted(entry.qid);
        OP_CREATE_CQ: axi_check.note_cq_created(entry.qid);
        default: ;
      endcase
    end
    // unsolicited entries carry ticket 0, which firmware never uses
    if (entry.op == OP_QUEUE_FAULT && entry.ticket == 0) begin
      unsolicited.push_back(entry);
    end else if (done_by_ticket.exists(entry.ticket)) begin
      sqs_tb_log::error($sformatf("second done entry for ticket %0d", entry.ticket));
    end else begin
      done_by_ticket[entry.ticket] = entry;
    end
  endfunction

  // done entries are collected when the interrupt is raised, or every fw_poll cycles
  // while commands are outstanding. polling starts after the first reset, because a
  // random start state can show the interrupt high before it.
  task poll();
    while (!vif.reset_seen || vif.i_rst_n !== 1'b1) begin
      @(posedge vif.i_clk);
    end
    forever begin
      int waited = 0;
      bit [31:0] value;
      bit err;
      while (paused || !(vif.o_fw_irq === 1'b1) && !(pending > 0 && waited >= cfg.fw_poll)) begin
        @(posedge vif.i_clk);
        waited++;
      end
      write(REG_IRQ_STATUS, 32'h1, err);
      do begin
        read(REG_DONE, value, err);
        if (value[31]) begin
          take_entry(value);
        end
      end while (value[31]);
    end
  endtask
endclass
