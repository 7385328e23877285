typedef enum int {
  ACC_RO,
  ACC_RW,
  ACC_WO,
  ACC_W1C,
  ACC_POP
} access_e;

typedef struct {
  string name;
  bit [11:0] addr;
  access_e access;
  bit [31:0] reset;
  bit [31:0] writable;
  bit [31:0] fixed;
  bit [31:0] checked;
} reg_def_t;

// register steps that go through the APB port without the firmware model
class sqs_test_register_base extends sqs_test_directed;
  reg_def_t map[$];

  function new(string name);
    super.new(name);
  endfunction

  function void add(string name, bit [11:0] addr, access_e access, bit [31:0] reset,
                    bit [31:0] writable, bit [31:0] fixed = '0, bit [31:0] checked = '1);
    reg_def_t entry;
    entry.name = name;
    entry.addr = addr;
    entry.access = access;
    entry.reset = reset;
    entry.writable = writable;
    entry.fixed = fixed;
    entry.checked = checked;
    map.push_back(entry);
  endfunction

  function void build_map();
    map.delete();
    add("ID", 12'h000, ACC_RO, 32'h5351_4552, '0);
    add("CFG", 12'h004, ACC_RO, {8'(NUM_DMA), 8'(NUM_IOQ), 16'(NUM_TAGS)}, '0);
    add("STATUS", 12'h008, ACC_RO, 32'h0, '0);
    add("CMD_ARG0", 12'h010, ACC_RW, 32'h0, 32'h000f_ffff);
    add("CMD_ARG1", 12'h014, ACC_RW, 32'h0, 32'h0000_ffff);
    add("CMD", 12'h018, ACC_WO, 32'h0, '0);
    add("FIFO_STATUS", 12'h01c, ACC_RO, 32'h0, '0);
    add("DONE", 12'h020, ACC_POP, 32'h0, '0);
    add("IRQ_STATUS", 12'h030, ACC_W1C, 32'h0, 32'h0000_000f);
    add("IRQ_ENABLE", 12'h034, ACC_RW, 32'h0, 32'h0000_000f);
    for (int c = 0; c < NUM_CAUSE; c++) begin
      add($sformatf("CAUSE_STATUS%0d", c), 12'h040 + 12'(4 * c), ACC_RW, 32'h0, 32'h0000_ffff);
    end
    // the fields of classes 11 to 15 name no class, so their bits are not checked
    add("SEVERITY", 12'h060, ACC_RW, 32'h001f_02f5, 32'h0030_ffff, 32'h000f_0000, 32'h003f_ffff);
    add("SHN_TIMEOUT", 12'h080, ACC_RW, 32'h0001_0000, '1);
    add("QSC_TIMEOUT", 12'h084, ACC_RW, 32'h0000_4000, '1);
    add("ENG_WDG", 12'h088, ACC_RW, 32'h0, '1);
    add("Q_WDG", 12'h08c, ACC_RW, 32'h0, '1);
    for (int k = 0; k < NUM_DROP; k++) begin
      add($sformatf("DROP_CNT%0d", k), 12'h100 + 12'(4 * k), ACC_RO, 32'h0, '0);
    end
    add("ABORT_CNT", 12'h120, ACC_RO, 32'h0, '0);
    add("EVENT_CNT", 12'h124, ACC_RO, 32'h0, '0);
    add("LOST_CNT", 12'h128, ACC_RO, 32'h0, '0);
    add("LOG_WPTR", 12'h140, ACC_RO, 32'h0, '0);
  endfunction

  // one APB transfer driven straight on the ports, with the models paused. It may
  // start in any cycle, also the one right after i_rst_n rises.
  task raw_access(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strobe,
                  output bit [31:0] rdata, output bit slverr);
    vif.i_apb_psel <= 1'b1;
    vif.i_apb_penable <= 1'b0;
    vif.i_apb_pwrite <= write;
    vif.i_apb_paddr <= addr;
    vif.i_apb_pwdata <= data;
    vif.i_apb_pstrb <= write ? strobe : 4'h0;
    vif.i_apb_pprot <= 3'b000;
    @(posedge vif.i_clk);
    vif.i_apb_penable <= 1'b1;
    @(posedge vif.i_clk);
    check(vif.o_apb_pready === 1'b1, $sformatf("APB access to 0x%03h took a wait state", addr));
    rdata  = vif.o_apb_prdata;
    slverr = vif.o_apb_pslverr;
    vif.i_apb_psel <= 1'b0;
    vif.i_apb_penable <= 1'b0;
  endtask

  task manual_access(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strobe,
                     output bit [31:0] rdata, output bit slverr);
    while (env.fw.queue.size() > 0 || env.fw.state != 0) begin
      @(posedge vif.i_clk);
    end
    env.manual = 1'b1;
    raw_access(write, addr, data, strobe, rdata, slverr);
    @(posedge vif.i_clk);
    env.manual = 1'b0;
  endtask

  // firmware without interrupts: push, poll FIFO_STATUS, pop DONE
  task push_raw(fw_op_e op, int ticket, int sqid, int cqid, int engine, int cid, output bit err);
    env.fw.push(op, ticket, sqid, cqid, engine, cid, err);
  endtask

  task pop_done(int limit, output bit [31:0] value);
    bit [31:0] status;
    int cycles = 0;
    value = 0;
    do begin
      read_reg(sqs_fw::REG_FIFO_STATUS, status);
      cycles += 4;
    end while (status[11:8] == 0 && cycles < limit);
    check(status[11:8] != 0, $sformatf("no done entry within %0d cycles", limit));
    if (status[11:8] != 0) begin
      read_reg(sqs_fw::REG_DONE, value);
      check(value[31], "DONE read without its valid bit while FIFO_STATUS counts an entry");
      env.fw.take_entry(value);
    end
  endtask

  task expect_op(fw_op_e op, int qid, int cqid, int engine, int cid, fw_result_e expected,
                 int limit = 20000);
    bit err;
    bit [31:0] value;
    int ticket = env.fw.take_ticket();
    push_raw(op, ticket, qid, cqid, engine, cid, err);
    check(!err, $sformatf("%s push answered with PSLVERR", op.name()));
    pop_done(limit, value);
    check(value[7:0] == ticket && value[11:8] == op && value[14:12] == expected, $sformatf(
          "%s QID %0d: done entry 0x%08h, expected ticket %0d result %s",
          op.name(),
          qid,
          value,
          ticket,
          expected.name()
          ));
    if (op != OP_CREATE_CQ && op != OP_DELETE_CQ && op != OP_RESET_ENGINE) begin
      check(value[23:16] == qid[7:0], $sformatf(
            "%s: done entry names QID %0d, expected %0d", op.name(), value[23:16], qid));
    end else if (op != OP_RESET_ENGINE) begin
      check(value[23:16] == cqid[7:0], $sformatf(
            "%s: done entry names QID %0d, expected %0d", op.name(), value[23:16], cqid));
    end
  endtask
endclass

// reset value, access type and side effects of every register
class sqs_test_register_map extends sqs_test_register_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    bit [31:0] value;
    bit [31:0] rdata;
    bit err;
    bit [11:0] holes[$];
    longint enabled;
    int second = (NUM_IOQ >= 2) ? 2 : 1;

    start();
    env.apply_reset();
    build_map();

    // reset values
    foreach (map[i]) begin
      env.fw.read(map[i].addr, value, err);
      check(!err, $sformatf("%s read answered with PSLVERR", map[i].name));
      check(value == map[i].reset, $sformatf(
            "%s reads 0x%08h after reset, expected 0x%08h", map[i].name, value, map[i].reset));
    end
    for (int i = 0; i < 2 * LOG_DEPTH; i++) begin
      env.fw.read(sqs_fw::REG_LOG + 12'(4 * i), value, err);
      check(!err && value == 0, $sformatf("LOG word %0d reads 0x%08h after reset", i, value));
    end

    // access types
    foreach (map[i]) begin
      case (map[i].access)
        ACC_RW: begin
          bit [31:0] patterns[$];
          patterns = '{32'hffff_ffff, 32'h0000_0000, 32'ha5a5_5a5a};
          foreach (patterns[k]) begin
            bit [31:0] expected = (patterns[k] & map[i].writable) | map[i].fixed;
            write_reg(map[i].addr, patterns[k]);
            read_reg(map[i].addr, value);
            check((value & map[i].checked) == (expected & map[i].checked), $sformatf(
                  "%s reads 0x%08h after writing 0x%08h, expected 0x%08h",
                  map[i].name,
                  value,
                  patterns[k],
                  expected
                  ));
          end
          write_reg(map[i].addr, map[i].reset);
        end
        ACC_RO, ACC_POP: begin
          env.fw.write(map[i].addr, '1, err);
          check(!err, $sformatf("write to read-only %s answered with PSLVERR", map[i].name));
          read_reg(map[i].addr, value);
          check(value == map[i].reset, $sformatf("%s reads 0x%08h after a write", map[i].name, value
                ));
        end
        ACC_WO: begin
          read_reg(map[i].addr, value);
          check(value == 0, $sformatf("write-only %s reads 0x%08h", map[i].name, value));
        end
        ACC_W1C: begin
          write_reg(map[i].addr, '1);
          read_reg(map[i].addr, value);
          check(value == 0, $sformatf(
                "%s reads 0x%08h after writing ones to a clear register", map[i].name, value));
        end
        default: ;
      endcase
    end
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value == 0, $sformatf("FIFO_STATUS reads 0x%08h, so a write pushed a command", value));

    // unmapped addresses and partial strobes
    holes = '{
        12'h00c,
        12'h024,
        12'h02c,
        12'h038,
        12'h03c,
        12'h064,
        12'h07c,
        12'h090,
        12'h0fc,
        12'h12c,
        12'h13c,
        12'h144,
        12'h3fc,
        12'h600,
        12'hffc
    };
    foreach (holes[i]) begin
      env.fw.read(holes[i], value, err);
      check(err && value == 0, $sformatf(
            "read of unmapped 0x%03h returned 0x%08h, PSLVERR %0b", holes[i], value, err));
      env.fw.write(holes[i], '1, err);
      check(err, $sformatf("write of unmapped 0x%03h taken without PSLVERR", holes[i]));
    end
    manual_access(1'b1, sqs_fw::REG_Q_WDG, 32'h0000_1234, 4'h3, rdata, err);
    check(err, "write with strobes 0011 taken without PSLVERR");
    read_reg(sqs_fw::REG_Q_WDG, value);
    check(value == 0, $sformatf("write with strobes 0011 changed Q_WDG to 0x%08h", value));

    // side effects: a command push, the done entry, the interrupt
    init_with_irq_off();
    expect_op(OP_CREATE_CQ, 0, 1, 0, 0, RES_OK);
    env.fw.push(OP_CREATE_CQ, 200, 0, second, 0, 0, err);
    env.wait_cycles(40);
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value[3:0] == 0 && value[11:8] == 1, $sformatf(
          "FIFO_STATUS reads 0x%08h with one entry done", value));
    read_reg(sqs_fw::REG_IRQ_STATUS, value);
    check(value[0], "IRQ_STATUS.DONE not set by a done entry");
    check(vif.o_fw_irq === 1'b0, "o_fw_irq high with IRQ_ENABLE clear");
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'h0);
    read_reg(sqs_fw::REG_IRQ_STATUS, value);
    check(value[0], "writing 0 cleared IRQ_STATUS.DONE");
    read_reg(sqs_fw::REG_DONE, value);
    env.fw.take_entry(value);
    check(
        value[31] && value[7:0] == 200 && value[11:8] == OP_CREATE_CQ
          && value[14:12] == ((NUM_IOQ >= 2) ? RES_OK : RES_INVALID) && value[23:16] == second,
        $sformatf("DONE reads 0x%08h", value));
    read_reg(sqs_fw::REG_DONE, value);
    check(value == 0, $sformatf("DONE of an empty FIFO reads 0x%08h", value));
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'h1);
    read_reg(sqs_fw::REG_IRQ_STATUS, value);
    check(!value[0], "writing 1 left IRQ_STATUS.DONE set");

    // the interrupt follows status and enable
    env.fw.push(OP_CREATE_CQ, 201, 0, 3, 0, 0, err);
    env.wait_cycles(40);
    check(vif.o_fw_irq === 1'b0, "o_fw_irq high with IRQ_ENABLE clear");
    enabled = now();
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h1);
    env.wait_cycles(40);
    check(probe.fw_irq_rise.size() > 0 && probe.fw_irq_rise[$] > enabled,
          "o_fw_irq did not rise with IRQ_ENABLE.DONE");
    check(vif.o_fw_irq === 1'b0, "o_fw_irq still high after the interrupt was served");

    // STATUS follows the controller
    enable();
    read_reg(sqs_fw::REG_STATUS, value);
    check(value[0] && !value[1] && value[3:2] == 0 && value[11:8] == CST_READY && !value[12],
          $sformatf("STATUS reads 0x%08h with the controller ready", value));
  endtask

  task init_with_irq_off();
    env.fw.init(severity);
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h0);
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
  endtask
endclass

// a full command FIFO answers PSLVERR, and a full done FIFO holds the head of the command FIFO
class sqs_test_register_fifos extends sqs_test_register_base;
  function new(string name);
    super.new(name);
  endfunction

  // a quick command on any size of block
  function int qid_of(int i);
    return (i % NUM_IOQ) + 1;
  endfunction

  virtual task body();
    bit err;
    bit [31:0] value;
    int ticket = 1;

    start();
    env.apply_reset();
    env.fw.init(severity);
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h0);

    // eight commands fill the done FIFO
    for (int i = 0; i < 8; i++) begin
      push_raw(OP_CREATE_CQ, ticket++, 0, qid_of(i), 0, 0, err);
      check(!err, "push to a free command FIFO answered with PSLVERR");
    end
    env.wait_cycles(100);
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value[3:0] == 0 && value[11:8] == 8, $sformatf(
          "FIFO_STATUS reads 0x%08h after eight commands", value));

    // the ninth waits at the head, then eight fill the command FIFO
    for (int i = 0; i < 8; i++) begin
      push_raw(OP_CREATE_CQ, ticket++, 0, qid_of(i), 0, 0, err);
      check(!err, $sformatf("push %0d to the command FIFO answered with PSLVERR", i + 1));
      if (i == 0) begin
        env.wait_cycles(50);
        read_reg(sqs_fw::REG_FIFO_STATUS, value);
        check(value[3:0] == 1 && value[11:8] == 8, $sformatf(
              "FIFO_STATUS reads 0x%08h with the done FIFO full", value));
      end
    end
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value[3:0] == 8, $sformatf("command FIFO holds %0d after eight pushes", value[3:0]));
    push_raw(OP_CREATE_CQ, 99, 0, 1, 0, 0, err);
    check(err, "push to a full command FIFO taken without PSLVERR");
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value[3:0] == 8, $sformatf("command FIFO holds %0d after a refused push", value[3:0]));

    // one pop lets one command through
    read_reg(sqs_fw::REG_DONE, value);
    check(value[31] && value[7:0] == 1, $sformatf("first done entry reads 0x%08h", value));
    env.wait_cycles(50);
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value[3:0] == 7 && value[11:8] == 8, $sformatf(
          "FIFO_STATUS reads 0x%08h after one pop", value));
    for (int expected = 2; expected < ticket; expected++) begin
      pop_done(2000, value);
      check(value[7:0] == expected, $sformatf(
            "done entry for ticket %0d, expected %0d", value[7:0], expected));
    end
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value == 0, $sformatf("FIFO_STATUS reads 0x%08h with everything popped", value));
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h1);
  endtask
endclass

// APB accesses whose setup phase falls in the first cycle after i_rst_n rises
class sqs_test_register_first_cycle extends sqs_test_register_base;
  function new(string name);
    super.new(name);
  endfunction

  task reset_then_access(int low_cycles);
    bit [31:0] rdata;
    bit err;
    while (env.fw.queue.size() > 0 || env.fw.state != 0) begin
      @(posedge vif.i_clk);
    end
    // Inputs go idle in the same step as the models stop, because the environment
    // may or may not have stepped at this edge. Otherwise a response it had offered
    // stays on a port after its transfer and is taken a second time.
    env.manual = 1'b1;
    env.drive_idle();
    @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b0;
    env.drive_idle();
    vif.i_apb_psel <= 1'b0;
    vif.i_apb_penable <= 1'b0;
    repeat (low_cycles) @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b1;
    @(posedge vif.i_clk);
    check(vif.o_apb_pready === 1'b0, "pready high in the cycle after i_rst_n rose");

    // setup phase now, in the first cycle after the rise, and two more back to back
    raw_access(1'b1, sqs_fw::REG_Q_WDG, 32'h0000_1234, 4'hf, rdata, err);
    check(!err, "write in the first cycle after reset answered with PSLVERR");
    raw_access(1'b0, sqs_fw::REG_SHN_TIMEOUT, 32'h0, 4'h0, rdata, err);
    check(!err && rdata == 32'h0001_0000, $sformatf(
          "SHN_TIMEOUT reads 0x%08h right after reset", rdata));
    raw_access(1'b0, sqs_fw::REG_Q_WDG, 32'h0, 4'h0, rdata, err);
    check(!err && rdata == 32'h0000_1234, $sformatf(
          "Q_WDG reads 0x%08h, written in the first cycle", rdata));
    env.drive_idle();
    env.reset_models();
    env.manual = 1'b0;
    env.wait_cycles(2);
  endtask

  virtual task body();
    bit [31:0] value;
    start();
    env.apply_reset();
    reset_then_access(1);
    reset_then_access(5);

    // and once from under traffic
    bring_up(1'b0);
    create_queues();
    traffic(3000);
    env.fetch.generate_on = 1'b0;
    reset_then_access(3);
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    check(value == 0, $sformatf("FIFO_STATUS reads 0x%08h after reset", value));
    ctrl_resets = 0;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    bring_up(1'b0);
    create_queues();
    traffic(2000);
    env.drain();
  endtask
endclass

// queue commands through CMD, FIFO_STATUS and DONE, as firmware without interrupts uses them
class sqs_test_register_queues extends sqs_test_register_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 20;
    cfg.sq_depth = 8;
    num_queues = 0;
    num_cqs = 0;
  endfunction

  function int enabled_epoch(int q);
    for (int i = probe.qctl.size() - 1; i >= 0; i--) begin
      if (probe.qctl[i].qid == q) begin
        return (probe.qctl[i].op == QCTL_ENABLE) ? probe.qctl[i].epoch : -1;
      end
    end
    return -1;
  endfunction

  function bit fenced(int q);
    return probe.qctl.size() > 0 && probe.qctl[$].qid == q && probe.qctl[$].op == QCTL_FENCE;
  endfunction

  virtual task body();
    int q = (NUM_IOQ < 2) ? 1 : 2;
    int other = (NUM_IOQ < 2) ? 1 : 1;
    int first_epoch;

    start();
    bring_up();
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h0);
    env.fetch.generate_on = 1'b1;

    // create, refuse, run
    expect_op(OP_CREATE_SQ, q, q, 0, 0, RES_INVALID);
    expect_op(OP_CREATE_CQ, 0, q, 0, 0, RES_OK);
    expect_op(OP_CREATE_CQ, 0, q, 0, 0, RES_INVALID);
    env.ledger.sq_cq[q] = q;
    expect_op(OP_CREATE_SQ, q, q, 0, 0, RES_OK);
    env.wait_cycles(10);
    first_epoch = enabled_epoch(q);
    check(first_epoch == 0, $sformatf("SQ %0d enabled with epoch %0d, expected 0", q, first_epoch));
    expect_op(OP_CREATE_SQ, q, q, 0, 0, RES_REFUSED);
    expect_op(OP_DELETE_CQ, 0, q, 0, 0, RES_REFUSED);
    env.wait_cycles(2000);
    check(probe.cqe_per_sq[q] > 0, $sformatf("no command of SQ %0d completed", q));

    // delete, again, abort on the deleted queue, create with the next epoch
    expect_op(OP_DELETE_SQ, q, 0, 0, 0, RES_OK);
    check(probe.fence_at[q] >= 0, $sformatf("no FENCE for SQ %0d", q));
    expect_op(OP_DELETE_SQ, q, 0, 0, 0, RES_OK, 200);
    expect_op(OP_ABORT, q, 0, 0, 16'h0001, RES_NOT_FOUND);
    expect_op(OP_CREATE_SQ, q, q, 0, 0, RES_OK);
    env.wait_cycles(10);
    check(enabled_epoch(q) == (first_epoch + 1) % 16, $sformatf(
          "SQ %0d enabled again with epoch %0d", q, enabled_epoch(q)));
    env.wait_cycles(1000);

    // tear down both
    expect_op(OP_DELETE_SQ, q, 0, 0, 0, RES_OK);
    expect_op(OP_DELETE_CQ, 0, q, 0, 0, RES_OK);
    expect_op(OP_CREATE_SQ, q, q, 0, 0, RES_INVALID);
    expect_op(OP_DELETE_CQ, 0, q, 0, 0, RES_INVALID);

    // arguments out of range
    expect_op(OP_CREATE_CQ, 0, 0, 0, 0, RES_INVALID);
    expect_op(OP_DELETE_SQ, 0, 0, 0, 0, RES_INVALID);
    if (NUM_IOQ < 255) begin
      expect_op(OP_DELETE_SQ, NUM_IOQ + 1, 0, 0, 0, RES_INVALID);
      expect_op(OP_CREATE_CQ, 0, NUM_IOQ + 1, 0, 0, RES_INVALID);
    end
    if (NUM_DE < 16) begin
      expect_op(OP_RESET_ENGINE, 0, 0, NUM_DE, 0, RES_INVALID);
    end
    expect_op(OP_RESET_ENGINE, 0, 0, NUM_DE - 1, 0, RES_OK);
    write_reg(sqs_fw::REG_IRQ_ENABLE, 32'h1);
    env.drain();
  endtask
endclass

// APB accesses cut by i_rst_n, each followed by accesses from the first cycle after it
class sqs_test_register_reset_cut extends sqs_test_register_base;
  function new(string name);
    super.new(name);
  endfunction

  function void check_no_ready(string when);
    check(vif.o_apb_pready === 1'b0, $sformatf("pready high %s", when));
  endfunction

  // A write to SHN_TIMEOUT is cut at its setup or its access phase. A master that is not
  // reset holds the access phase through the reset, one that is drops it. Either starts a
  // read in the cycle after the first edge that samples i_rst_n high.
  task cut_write(bit at_access, bit hold, int low_cycles);
    bit [31:0] rdata;
    bit err;

    // the inputs go idle at the edge where the models stop, chosen between edges
    do begin
      @(negedge vif.i_clk);
    end while (env.fw.queue.size() > 0 || env.fw.state != 0);
    env.manual = 1'b1;
    @(posedge vif.i_clk);
    env.drive_idle();

    // setup phase, then the edge that first samples i_rst_n low
    vif.i_apb_psel <= 1'b1;
    vif.i_apb_penable <= 1'b0;
    vif.i_apb_pwrite <= 1'b1;
    vif.i_apb_paddr <= sqs_fw::REG_SHN_TIMEOUT;
    vif.i_apb_pwdata <= 32'h0000_0123;
    vif.i_apb_pstrb <= 4'hf;
    vif.i_apb_pprot <= 3'b000;
    if (at_access) begin
      @(posedge vif.i_clk);
      vif.i_apb_penable <= 1'b1;
    end
    vif.i_rst_n <= 1'b0;
    @(posedge vif.i_clk);
    if (hold) begin
      vif.i_apb_penable <= 1'b1;
    end else begin
      vif.i_apb_psel <= 1'b0;
      vif.i_apb_penable <= 1'b0;
    end
    for (int i = 1; i < low_cycles; i++) begin
      @(posedge vif.i_clk);
      check_no_ready("while i_rst_n is low");
    end
    vif.i_rst_n <= 1'b1;
    @(posedge vif.i_clk);
    check_no_ready("while i_rst_n is low");

    // a read with its setup phase in the cycle after the first edge that samples i_rst_n high
    vif.i_apb_psel <= 1'b1;
    vif.i_apb_penable <= 1'b0;
    vif.i_apb_pwrite <= 1'b0;
    vif.i_apb_paddr <= sqs_fw::REG_SHN_TIMEOUT;
    vif.i_apb_pstrb <= 4'h0;
    @(posedge vif.i_clk);
    check_no_ready("in the cycle after i_rst_n rose");
    vif.i_apb_penable <= 1'b1;
    @(posedge vif.i_clk);
    check(vif.o_apb_pready === 1'b1, "read right after reset took a wait state");
    check(vif.o_apb_prdata === 32'h0001_0000 && vif.o_apb_pslverr === 1'b0, $sformatf(
          "SHN_TIMEOUT reads 0x%08h after a write cut by reset (at_access %0b hold %0b)",
          vif.o_apb_prdata, at_access, hold));

    // and a write and a read back to back
    raw_access(1'b1, sqs_fw::REG_CMD_ARG1, 32'h0000_4321, 4'hf, rdata, err);
    check(!err, "write after the cut access answered with PSLVERR");
    raw_access(1'b0, sqs_fw::REG_CMD_ARG1, 32'h0, 4'h0, rdata, err);
    check(!err && rdata == 32'h0000_4321, $sformatf("CMD_ARG1 reads 0x%08h after reset", rdata));
    env.drive_idle();
    env.reset_models();
    @(negedge vif.i_clk);
    env.manual = 1'b0;
    env.wait_cycles(2);
  endtask

  // The firmware model's own read is cut at its access phase, and it starts the read
  // again once the block is out of reset.
  task cut_firmware_read(int low_cycles);
    sqs_req req = env.fw.post(1'b0, sqs_fw::REG_SEVERITY, 32'h0);
    do begin
      @(negedge vif.i_clk);
    end while (!(env.fw.state == sqs_fw::APB_SETUP && env.fw.queue[0] == req));
    @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b0;
    repeat (low_cycles) @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b1;
    repeat (3) @(posedge vif.i_clk);
    @(negedge vif.i_clk);
    check(req.done, "read cut by reset not done two cycles after the first edge with i_rst_n high");
    check(req.rdata == 32'h001f_02f5 && !req.err, $sformatf(
          "SEVERITY reads 0x%08h after its read was cut by reset", req.rdata));
  endtask

  task restart();
    ctrl_resets = 0;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    bring_up(1'b0);
    create_queues();
  endtask

  virtual task body();
    start();
    env.apply_reset();
    for (int at_access = 0; at_access < 2; at_access++) begin
      for (int hold = 0; hold < 2; hold++) begin
        cut_write(at_access, hold, rng.range(1, 5));
      end
    end

    // the same from under traffic, and a firmware read cut on its way
    restart();
    traffic(3000);
    env.fetch.generate_on = 1'b0;
    cut_write(1'b1, 1'b1, rng.range(1, 5));
    restart();
    traffic(2000);
    env.fetch.generate_on = 1'b0;
    cut_firmware_read(rng.range(1, 5));
    restart();
    traffic(2000);
    env.drain();
  endtask
endclass

function automatic sqs_test create_registers_test(string name);
  case (name)
    "register_map": begin
      sqs_test_register_map test = new(name);
      return test;
    end
    "register_fifos": begin
      sqs_test_register_fifos test = new(name);
      return test;
    end
    "register_first_cycle": begin
      sqs_test_register_first_cycle test = new(name);
      return test;
    end
    "register_queues": begin
      sqs_test_register_queues test = new(name);
      return test;
    end
    "register_reset_cut": begin
      sqs_test_register_reset_cut test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
