// register offsets of sqs_vqm
localparam bit [11:0] VREG_INT_STATUS = 12'h000;
localparam bit [11:0] VREG_INT_ENABLE = 12'h004;
localparam bit [11:0] VREG_SHN_TIMEOUT = 12'h008;
localparam bit [11:0] VREG_CMD_A = 12'h010;
localparam bit [11:0] VREG_CMD_B = 12'h014;
localparam bit [11:0] VREG_CMD_C = 12'h018;
localparam bit [11:0] VREG_CMD_PUSH = 12'h01c;
localparam bit [11:0] VREG_CMD_STATUS = 12'h020;
localparam bit [11:0] VREG_DONE = 12'h030;
localparam bit [11:0] VREG_DONE_POP = 12'h034;
localparam bit [11:0] VREG_DBERR_INFO = 12'h040;
localparam bit [11:0] VREG_DBERR_VALUE = 12'h044;
localparam bit [11:0] VREG_DBERR_POP = 12'h048;
localparam bit [11:0] VREG_DB_DROP = 12'h080;
localparam bit [11:0] VREG_DB_ERR = 12'h084;
localparam bit [11:0] VREG_DB_LOST = 12'h088;
localparam bit [11:0] VREG_CPL_DROP = 12'h08c;
localparam bit [11:0] VREG_FETCH_DROP = 12'h090;
localparam bit [11:0] VREG_INS_REFUSE = 12'h094;
localparam bit [11:0] VREG_CMD_REFUSE = 12'h098;
localparam bit [11:0] VREG_FN_FATAL = 12'h09c;
localparam bit [11:0] VREG_FN_BASE = 12'h800;
localparam bit [11:0] FN_ONLINE = 12'h00;
localparam bit [11:0] FN_RANGE = 12'h04;
localparam bit [11:0] FN_MIN = 12'h08;
localparam bit [11:0] FN_CAP = 12'h0c;
localparam bit [11:0] FN_WEIGHT = 12'h10;
localparam bit [11:0] FN_STATUS = 12'h14;
localparam bit [11:0] FN_INFLIGHT = 12'h18;

function automatic bit [11:0] fn_reg(int fn, bit [11:0] offset);
  return VREG_FN_BASE + 12'(32 * fn) + offset;
endfunction

typedef struct {
  int ticket;
  int op;
  int result;
  int fn;
  int vqid;
} vqm_done_t;

// firmware of sqs_vqm: APB4 master and helpers for the command FIFO and the function table
class vqm_fw;
  virtual sqs_vqm_if vif;
  vqm_cfg cfg;
  sqs_req queue[$];
  int state;
  longint now;
  int next_ticket;
  vqm_done_t done_by_ticket[int];
  int pushed;
  int full_refusals;
  bit polling;

  function new(virtual sqs_vqm_if vif, vqm_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    next_ticket = 1;
    polling = 1'b1;
  endfunction

  function void sample(longint cycle);
    now = cycle;
    if (state == 2 && vif.o_apb_pready) begin
      sqs_req req = queue.pop_front();
      req.rdata = vif.o_apb_prdata;
      req.err = vif.o_apb_pslverr;
      req.done = 1'b1;
      state = 0;
    end
  endfunction

  // an access under i_rst_n is abandoned by the block, so it is ended here
  function void abandon();
    if (state != 0 && queue.size() > 0) begin
      sqs_req req = queue.pop_front();
      req.err = 1'b1;
      req.done = 1'b1;
    end
    state = 0;
    vif.i_apb_psel <= 1'b0;
    vif.i_apb_penable <= 1'b0;
  endfunction

  function void drive();
    if (state == 1) begin
      state = 2;
      vif.i_apb_penable <= 1'b1;
    end else if (state == 0 && queue.size() > 0) begin
      state = 1;
      vif.i_apb_psel <= 1'b1;
      vif.i_apb_penable <= 1'b0;
      vif.i_apb_pwrite <= queue[0].write;
      vif.i_apb_paddr <= queue[0].addr;
      vif.i_apb_pwdata <= queue[0].data;
      vif.i_apb_pstrb <= 4'hf;
      vif.i_apb_pprot <= 3'b000;
    end else if (state == 0) begin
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
    sqs_req req = post(1'b0, addr, 32'h0);
    wait_req(req);
    data = req.rdata;
    err = req.err;
  endtask

  task write_ok(bit [11:0] addr, bit [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) begin
      sqs_tb_log::error($sformatf("sqs_vqm: APB write of 0x%03h answered with PSLVERR", addr));
    end
  endtask

  task read_value(bit [11:0] addr, output int value);
    bit [31:0] data;
    bit err;
    read(addr, data, err);
    value = data;
  endtask

  // function table writes; the model checks every PSLVERR
  task set_range(int fn, int base, int count, output bit err);
    write(fn_reg(fn, FN_RANGE), {8'h00, 8'(count), 8'h00, 8'(base)}, err);
  endtask

  task setup_fn(int fn, int base, int count, int weight = 1);
    bit err;
    set_range(fn, base, count, err);
    if (err) begin
      sqs_tb_log::error($sformatf("range %0d+%0d of function %0d refused", base, count, fn));
    end
    write_ok(fn_reg(fn, FN_WEIGHT), 32'(weight));
    if (fn > 0) begin
      write_ok(fn_reg(fn, FN_ONLINE), 32'h1);
    end
  endtask

  function int take_ticket();
    int ticket = next_ticket;
    next_ticket = (next_ticket == 255) ? 1 : next_ticket + 1;
    return ticket;
  endfunction

  // the three argument writes and the push go into the APB queue together
  task push(fw_op_e op, int fn, int vqid, int cq_vqid, int size, int ticket, output bit err);
    sqs_req last;
    void'(post(1'b1, VREG_CMD_A, {8'(ticket), 10'h000, 6'(fn), 4'h0, 4'(op)}));
    void'(post(1'b1, VREG_CMD_B, {8'h00, 8'(cq_vqid), 8'h00, 8'(vqid)}));
    void'(post(1'b1, VREG_CMD_C, {16'h0000, 16'(size)}));
    last = post(1'b1, VREG_CMD_PUSH, 32'h1);
    wait_req(last);
    err = last.err;
  endtask

  task start(fw_op_e op, int fn, int vqid, int cq_vqid, int size, output int ticket);
    bit err;
    ticket = take_ticket();
    done_by_ticket.delete(ticket);
    forever begin
      push(op, fn, vqid, cq_vqid, size, ticket, err);
      if (!err) begin
        break;
      end
      full_refusals++;
      repeat (8) @(posedge vif.i_clk);
    end
    pushed++;
  endtask

  task wait_done(int ticket, output vqm_done_t entry, input int limit = 200000);
    int cycles = 0;
    while (!done_by_ticket.exists(ticket) && cycles < limit) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    if (!done_by_ticket.exists(ticket)) begin
      sqs_tb_log::error($sformatf("no done entry for ticket %0d within %0d cycles", ticket, limit));
      entry.result = -1;
      return;
    end
    entry = done_by_ticket[ticket];
  endtask

  task run(fw_op_e op, int fn, int vqid, int cq_vqid, int size, output int result);
    int ticket;
    vqm_done_t entry;
    start(op, fn, vqid, cq_vqid, size, ticket);
    wait_done(ticket, entry);
    result = entry.result;
  endtask

  task expect_result(fw_op_e op, int fn, int vqid, int cq_vqid, int size, int expected);
    int result;
    run(op, fn, vqid, cq_vqid, size, result);
    if (result != expected) begin
      sqs_tb_log::error($sformatf("%s of function %0d VQID %0d ended %0d, expected %0d", op.name(), fn, vqid,
                                  result, expected));
    end
  endtask

  function void take_entry(bit [31:0] value);
    vqm_done_t entry;
    entry.ticket = value[7:0];
    entry.vqid = value[15:8];
    entry.fn = value[21:16];
    entry.op = value[27:24];
    entry.result = value[30:28];
    if (done_by_ticket.exists(entry.ticket)) begin
      sqs_tb_log::error($sformatf("second done entry for ticket %0d", entry.ticket));
    end
    done_by_ticket[entry.ticket] = entry;
  endfunction

  task drain_done();
    bit [31:0] value;
    bit err;
    forever begin
      read(VREG_DONE, value, err);
      if (!value[31]) begin
        break;
      end
      take_entry(value);
      write(VREG_DONE_POP, 32'h1, err);
    end
  endtask

  // done entries are read on the interrupt or every fw_poll cycles
  task poll();
    while (!vif.reset_seen || vif.i_rst_n !== 1'b1) begin
      @(posedge vif.i_clk);
    end
    forever begin
      int waited = 0;
      while (!polling || (!(vif.o_irq === 1'b1) && waited < cfg.fw_poll)) begin
        @(posedge vif.i_clk);
        waited++;
      end
      if (vif.i_rst_n === 1'b1) begin
        bit err;
        write(VREG_INT_STATUS, 32'h1, err);
        drain_done();
      end
    end
  endtask
endclass
