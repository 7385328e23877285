// doorbell errors of each kind, the error FIFO full and its lost records
class vqm_test_db_errors extends vqm_test;
  function new(string name);
    super.new(name);
  endfunction

  // counters clear on a write
  task expect_counter(bit [11:0] addr, int want, string what);
    int value;
    env.vfw.read_value(addr, value);
    if (value != want) begin
      sqs_tb_log::error($sformatf("%s is %0d, expected %0d", what, value, want));
    end
    env.vfw.write_ok(addr, 32'h0);
  endtask

  task doorbell(int fn, int index, bit cq, bit [31:0] data);
    env.fn_hosts[fn].write(32'h1000 + 8 * index + (cq ? 4 : 0), data);
  endtask

  task pop_records(int records);
    bit [31:0] info;
    bit [31:0] value;
    bit err;
    for (int i = 0; i < records; i++) begin
      env.vfw.read(VREG_DBERR_INFO, info, err);
      env.vfw.read(VREG_DBERR_VALUE, value, err);
      if (!info[31]) begin
        sqs_tb_log::error($sformatf("error record %0d of %0d missing", i + 1, records));
      end
      env.vfw.write_ok(VREG_DBERR_POP, 32'h1);
    end
  endtask

  virtual task body();
    int io = io_queues_for(2, 1);
    int vf = (NUM_VF >= 2) ? 2 : 1;
    bring_up(io + 2);
    setup_vf(1, io + 2);
    if (NUM_VF >= 2) begin
      setup_vf(2, 2);
    end
    enable_vf(1);
    if (io > 0) begin
      create_io(1, 1, 15, 15);
    end
    env.wait_cycles(20);

    // invalid register: an index past the count, and a queue that does not exist
    doorbell(1, io + 2, 1'b0, 32'h1);
    doorbell(1, io + 1, 1'b1, 32'h0);
    // invalid value: a tail above the size and a head past the posted tail
    doorbell(1, 0, 1'b0, 32'hdead_0010 + 32'(vf_asqs));
    doorbell(1, 0, 1'b1, 32'h3);
    env.wait_cycles(20);
    pop_records(4);
    expect_counter(VREG_DB_ERR, 4, "DB_ERR");

    // a function that takes no doorbells
    if (NUM_VF >= 2) begin
      doorbell(2, 0, 1'b0, 32'h1);
      env.wait_cycles(20);
      expect_counter(VREG_DB_DROP, 1, "DB_DROP");
    end

    // ten records into an eight-entry FIFO, two lost and the interrupt raised
    for (int i = 0; i < DBERR_DEPTH + 2; i++) begin
      doorbell(1, io + 2, 1'b0, 32'(i));
    end
    env.wait_cycles(20);
    begin
      bit [31:0] status;
      bit err;
      env.vfw.read(VREG_INT_STATUS, status, err);
      if (!status[2] || !status[1]) begin
        sqs_tb_log::error($sformatf("INT_STATUS 0x%0h after lost records", status));
      end
    end
    expect_counter(VREG_DB_LOST, 2, "DB_LOST");
    expect_counter(VREG_DB_ERR, DBERR_DEPTH + 2, "DB_ERR");
    pop_records(DBERR_DEPTH);
    env.vfw.write_ok(VREG_INT_STATUS, 32'hf);
    start_traffic(1, 1);
    env.wait_cycles(2000);
    drain();
  endtask
endclass

// checks of firmware queue commands, the command FIFO full and the done FIFO
class vqm_test_fw_cmds extends vqm_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual task body();
    int io = io_queues_for(2, 2);
    bring_up(1);
    setup_vf(1, io + 1);
    if (NUM_VF >= 2) begin
      setup_vf(2, io + 1);
    end
    enable_vf(1);

    env.vfw.expect_result(fw_op_e'(5), 1, 1, 0, 7, RES_INVALID);
    env.vfw.expect_result(fw_op_e'(0), 1, 1, 0, 7, RES_INVALID);
    if (NUM_VF < 63) begin
      env.vfw.expect_result(OP_CREATE_CQ, NUM_VF + 1, 1, 0, 7, RES_INVALID);
    end
    if (NUM_VF >= 2) begin
      env.vfw.expect_result(OP_CREATE_CQ, 2, 1, 0, 7, RES_REFUSED);
    end
    env.vfw.expect_result(OP_CREATE_CQ, 1, 0, 0, 7, RES_INVALID);
    env.vfw.expect_result(OP_CREATE_CQ, 1, io + 1, 0, 7, RES_INVALID);
    env.vfw.expect_result(OP_CREATE_CQ, 1, 1, 0, 0, RES_INVALID);
    env.vfw.expect_result(OP_DELETE_SQ, 1, 0, 0, 0, RES_INVALID);
    if (io > 0) begin
      env.vfw.expect_result(OP_CREATE_SQ, 1, 1, 0, 7, RES_INVALID);
      env.vfw.expect_result(OP_CREATE_SQ, 1, 1, io + 1, 7, RES_INVALID);
      env.vfw.expect_result(OP_CREATE_CQ, 1, 1, 0, 7, RES_OK);
      env.vfw.expect_result(OP_CREATE_SQ, 1, 1, 1, 7, RES_OK);
      env.vfw.expect_result(OP_CREATE_SQ, 1, 1, 1, 7, RES_REFUSED);
      env.vfw.expect_result(OP_DELETE_SQ, 1, 1, 0, 0, RES_OK);
      env.vfw.expect_result(OP_DELETE_SQ, 1, 1, 0, 0, RES_OK);
      env.vfw.expect_result(OP_DELETE_CQ, 1, 1, 0, 0, RES_OK);
    end
    env.vfw.expect_result(OP_CREATE_CQ, 0, 1, 0, 7, RES_INVALID);

    // eight done entries held, eight commands queued behind them, the next push refused
    env.vfw.polling = 1'b0;
    env.wait_cycles(50);
    for (int i = 0; i < DONE_DEPTH + CMD_DEPTH + 1; i++) begin
      bit err;
      env.vfw.push(OP_CREATE_CQ, 1, 0, 0, 1, 100 + i, err);
      if (err != (i == DONE_DEPTH + CMD_DEPTH)) begin
        sqs_tb_log::error($sformatf("push %0d answered PSLVERR %b", i, err));
      end
      env.wait_cycles(4);
    end
    begin
      bit [31:0] status;
      bit err;
      env.vfw.read(VREG_CMD_STATUS, status, err);
      if (status[3:0] != CMD_DEPTH || status[11:8] != DONE_DEPTH) begin
        sqs_tb_log::error($sformatf("CMD_STATUS 0x%0h with both FIFOs full", status));
      end
    end
    env.vfw.polling = 1'b1;
    for (int i = 0; i < DONE_DEPTH + CMD_DEPTH; i++) begin
      vqm_done_t entry;
      env.vfw.wait_done(100 + i, entry, 5000);
      if (entry.result != RES_INVALID) begin
        sqs_tb_log::error($sformatf("ticket %0d ended %0d", 100 + i, entry.result));
      end
    end
    read_counters();
  endtask
endclass

// i_rst_n alone, in mid-traffic, and with an access in the first cycle after it
class vqm_test_rst_n extends vqm_test;
  function new(string name);
    super.new(name);
  endfunction

  task read_reset_values();
    int value;
    bit [31:0] data;
    bit err;
    for (int f = 0; f <= NUM_VF && f < 4; f++) begin
      for (int r = 0; r < 7; r++) begin
        env.vfw.read(fn_reg(f, 12'(4 * r)), data, err);
      end
    end
    env.vfw.read(fn_reg(NUM_VF, FN_RANGE), data, err);
    env.vfw.read(VREG_SHN_TIMEOUT, data, err);
    env.vfw.read(VREG_CMD_STATUS, data, err);
    env.vfw.read(VREG_DONE, data, err);
    env.vfw.read(VREG_DBERR_INFO, data, err);
    env.vfw.read(12'h00c, data, err);
    if (NUM_VF < 63) begin
      env.vfw.read(fn_reg(NUM_VF + 1, FN_ONLINE), data, err);
    end
    read_counters();
  endtask

  virtual task body();
    int vfs = (NUM_VF < 2) ? NUM_VF : 2;
    int io = io_queues_for(vfs, 2);
    env.apply_reset();
    read_reset_values();
    standard_setup(vfs, io);
    start_traffic();
    env.wait_cycles(1500 + rng.below(500));

    // i_rst_n in mid-traffic, then an APB setup phase in the first cycle after it
    @(posedge env.vif.i_clk);
    env.eif.i_rst_n <= 1'b0;
    repeat (6) @(posedge env.vif.i_clk);
    env.eif.i_rst_n <= 1'b1;
    begin
      sqs_req req = env.vfw.post(1'b0, fn_reg(1, FN_RANGE), 32'h0);
      env.vfw.wait_req(req);
      if (req.rdata != 0 || req.err) begin
        sqs_tb_log::error($sformatf("FN_RANGE of VF 1 reads 0x%0h right after i_rst_n", req.rdata));
      end
    end
    env.wait_cycles(10);
    read_reset_values();
    standard_setup(vfs, io);
    start_traffic();
    env.wait_cycles(2000);
    drain();
  endtask
endclass

// range, minimum and cap writes to quiet VFs at every cycle from the first after i_rst_n
class vqm_test_reset_first_writes extends vqm_test;
  localparam int LAST = 35;

  function new(string name);
    super.new(name);
  endfunction

  // The write is queued before the edge at which the APB driver starts it, so its setup
  // phase is sampled by edge delay + 2 after the one that drives i_rst_n high, the second
  // edge that samples it high at delay 0.
  task write_after_reset(int fn, bit [11:0] offset, bit [31:0] data, bit [31:0] readback, int delay,
                         ref int refused, ref int last_refused);
    sqs_req req;
    bit [31:0] value;
    bit err;
    @(posedge env.vif.i_clk);
    env.eif.i_rst_n <= 1'b0;
    repeat (3) @(posedge env.vif.i_clk);
    env.eif.i_rst_n <= 1'b1;
    repeat (delay) @(posedge env.vif.i_clk);
    @(negedge env.vif.i_clk);
    req = env.vfw.post(1'b1, fn_reg(fn, offset), data);
    env.vfw.wait_req(req);
    env.vfw.read(fn_reg(fn, offset), value, err);
    if (req.err || value != readback) begin
      refused++;
      last_refused = delay + 2;
      if (refused == 1) begin
        sqs_tb_log::error($sformatf("VF %0d 0x%02h write of 0x%0h with its setup phase %0d cycles after i_rst_n: PSLVERR %b, reads 0x%0h",
                                    fn, offset, data, delay + 2, req.err, value));
      end
    end
  endtask

  // the model reports each refused write too, so the error limit is raised to see them all
  virtual task body();
    int fns[$];
    int refused = 0;
    fns.push_back((NUM_VF < 7) ? NUM_VF : 7);
    if (NUM_VF > fns[0]) begin
      fns.push_back(NUM_VF);
    end
    sqs_tb_log::limit = 2 * LAST * 3 * fns.size() + 20;
    env.apply_reset();
    env.vfw.polling = 1'b0;
    foreach (fns[i]) begin
      int count = 0;
      int last = -1;
      for (int delay = 0; delay < LAST; delay++) begin
        write_after_reset(fns[i], FN_CAP, 32'd100, 32'd100, delay, count, last);
        write_after_reset(fns[i], FN_MIN, 32'd10, 32'd10, delay, count, last);
        write_after_reset(fns[i], FN_RANGE, 32'h0000_0003, 32'h0, delay, count, last);
      end
      if (count > 0) begin
        $display("reset_first_writes: VF %0d: %0d of %0d writes refused, the last with its setup phase %0d cycles after i_rst_n",
                 fns[i], count, 3 * LAST, last);
      end else begin
        $display("reset_first_writes: VF %0d: every write taken", fns[i]);
      end
      refused += count;
    end
    sqs_tb_log::limit = 20;
    env.vfw.polling = 1'b1;
    env.apply_reset();
    standard_setup(1, 1);
    start_traffic();
    env.wait_cycles(1000);
    drain();
  endtask
endclass
