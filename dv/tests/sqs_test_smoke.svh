// controller enable and a few admin commands on queue 0
class sqs_test_smoke extends sqs_test;
  function new(string name);
    super.new(name);
    max_cycles = 40000;
  endfunction

  virtual function void configure();
    cfg.admin_pct = 100;
    cfg.fetch_pct = 5;
    cfg.fetch_max = 2;
    cfg.sq_depth = 4;
    cfg.none_weight = 2;
  endfunction

  virtual task body();
    bit [31:0] value;
    int zero[NUM_DROP];

    env.apply_reset();
    env.fw.read_ok(sqs_fw::REG_ID, value);
    if (value != 32'h5351_4552) begin
      sqs_tb_log::error($sformatf("ID reads 0x%08h", value));
    end
    env.fw.read_ok(sqs_fw::REG_CFG, value);
    if (value != {8'(NUM_DMA), 8'(NUM_IOQ), 16'(NUM_TAGS)}) begin
      sqs_tb_log::error($sformatf("CFG reads 0x%08h", value));
    end
    bring_up(1'b0);
    env.fw.read_ok(sqs_fw::REG_STATUS, value);
    if (value[0] != 1'b1 || value[11:8] != CST_READY) begin
      sqs_tb_log::error($sformatf("STATUS reads 0x%08h with the controller enabled", value));
    end

    env.fetch.generate_on = 1'b1;
    while (env.ledger.completions < 20) begin
      env.wait_cycles(10);
    end
    env.drain();
    if (env.ledger.normal_completions != env.ledger.completions) begin
      sqs_tb_log::error("admin commands ended by abort");
    end
    zero = '{default: 0};
    expect_drop_counts(zero, "smoke");
    expect_abort_count("smoke");
  endtask
endclass
