// an engine stuck in one level of its quiesce or reset handshake across a controller reset
class sqs_test_settle extends sqs_test_event_base;
  localparam int LIMIT = 20000;

  string fault;
  int engine;
  int timeout;

  // a timeout of 65,536 cycles or more also counts down the upper half of the timer
  function new(string name, string fault, int engine, int timeout = 400);
    super.new(name);
    this.fault = fault;
    this.engine = engine;
    this.timeout = timeout;
    max_cycles = 200000 + timeout;
  endfunction

  function sqs_engine_base model_of(int e);
    if (e == ENG_FETCH) begin
      return env.fetch;
    end
    if (e == ENG_CQP) begin
      return env.cqp;
    end
    if (e == ENG_MSIX) begin
      return env.msix;
    end
    return env.engines[e-ENG_RD0];
  endfunction

  function int stage_of(int e);
    if (e == ENG_FETCH) begin
      return 0;
    end
    if (e < ENG_WR0) begin
      return 1;
    end
    if (e < ENG_CQP) begin
      return 2;
    end
    return (e == ENG_CQP) ? 3 : 4;
  endfunction

  // done_low: reset done never rises; held: both acknowledges stay high once
  // their requests fall
  function void set_fault(bit on);
    sqs_engine_base model = model_of(engine);
    model.hold_done = on && fault == "done_low";
    model.hold_release = on && fault == "held";
  endfunction

  function bit stuck_level();
    if (fault == "done_low") begin
      return vif.i_erst_done[engine] === 1'b0;
    end
    return vif.i_qsc_ack[engine] === 1'b1 && vif.i_erst_done[engine] === 1'b1;
  endfunction

  virtual task body();
    int written;
    int cycles;
    int timeouts;
    longint started;
    longint wait_start;
    log_entry_t entries[$];
    bit [31:0] irq;

    start();
    bring_up();
    create_queues();
    write_reg(sqs_fw::REG_QSC_TIMEOUT, timeout);
    traffic(2000);

    // a level that must fall is left high by a first, ordinary controller reset
    set_fault(1'b1);
    if (fault != "done_low") begin
      host_reset("cc_en");
      check(stuck_level(), $sformatf("engine %0d did not keep its %s level", engine, fault));
      env.wait_cycles(10);
      enable();
      create_queues();
      traffic(2000);
    end

    // the controller reset that meets the faulty engine
    log_pointer(written);
    started = now();
    env.pcie.disable_ctrl();
    for (cycles = 0; cycles < LIMIT + timeout && vif.o_csts_rdy === 1'b1; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_csts_rdy === 1'b0, $sformatf(
          "CSTS.RDY still set %0d cycles after CC.EN fell with engine %0d stuck", cycles, engine));
    env.wait_cycles(1);
    ctrl_resets++;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    settle();
    $display("measure: %s on engine %0d, CSTS.RDY fell %0d cycles after CC.EN", fault, engine,
             probe.rdy_fall - started);

    // one fatal QSC_TIMEOUT naming the engine, after a full QSC_TIMEOUT of waiting
    read_new_log(written, entries);
    timeouts = 0;
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_QSC_TIMEOUT) begin
        timeouts++;
        check(entries[i].source == engine && entries[i].level == SEV_FATAL, $sformatf(
              "quiesce timeout logged as %s, engine %0d expected", describe_log(entries[i]), engine));
      end
    end
    check(timeouts == 1, $sformatf("%0d QSC_TIMEOUT entries, one expected", timeouts));
    wait_start = (fault == "done_low") ? probe.erst_rise[engine] : started;
    check(probe.cfs_rise > started && probe.cfs_rise - wait_start >= timeout, $sformatf(
          "CSTS.CFS rose %0d cycles after the wait on engine %0d started, QSC_TIMEOUT is %0d",
          probe.cfs_rise - wait_start,
          engine,
          timeout
          ));
    $display("measure: CSTS.CFS rose %0d cycles after the wait started", probe.cfs_rise - wait_start);
    // A fatal event reaches CSTS.CFS within 8 cycles of its cause. Only the
    // reset wait of done_low starts at a cycle that the probe sees.
    check(fault != "done_low" || probe.cfs_rise - wait_start <= timeout + 8, $sformatf(
          "CSTS.CFS rose %0d cycles after the wait started, more than 8 past QSC_TIMEOUT %0d",
          probe.cfs_rise - wait_start,
          timeout
          ));
    check(probe.cfs_rise < probe.rdy_fall, "CSTS.CFS not set before CSTS.RDY fell");
    check(vif.o_csts_cfs === 1'b0, "CSTS.CFS still set after the controller reset");
    read_reg(sqs_fw::REG_IRQ_STATUS, irq);
    check(irq[2], "IRQ_STATUS.FATAL not set by the quiesce timeout");

    // the faulty engine's own requests
    if (fault == "done_low") begin
      check(probe.erst_rise[engine] > started && probe.erst_fall[engine] >= probe.erst_rise[ENG_MSIX],
            $sformatf("engine %0d not held in reset until the end of the sequence", engine));
    end else begin
      check(probe.erst_rise[engine] < started, $sformatf(
            "engine %0d got a reset request with its %s level stuck", engine, fault));
    end
    if (fault == "held") begin
      check(probe.qsc_rise[engine] < started, $sformatf(
            "engine %0d got a quiesce request with its acknowledge still high", engine));
    end

    // every other engine reset once, the later stages only after the timeout
    for (int e = 0; e < NUM_ENG; e++) begin
      if (e == engine) begin
        continue;
      end
      check(probe.erst_rise[e] > started, $sformatf(
            "engine %0d not reset by the controller reset", e));
      if (stage_of(e) > stage_of(engine)) begin
        check(probe.erst_rise[e] >= wait_start + timeout, $sformatf(
              "engine %0d reset %0d cycles after the wait on engine %0d started, QSC_TIMEOUT is %0d",
              e,
              probe.erst_rise[e] - wait_start,
              engine,
              timeout
              ));
      end
    end

    // the engine is mended and the controller comes back
    set_fault(1'b0);
    env.wait_cycles(10);
    check(vif.i_qsc_ack[engine] === 1'b0 && vif.i_erst_done[engine] === 1'b0, $sformatf(
          "engine %0d kept an acknowledge high once mended", engine));
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    enable();
    create_queues();
    traffic(2000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_settle_test(string name);
  case (name)
    "settle_done_low": begin
      sqs_test_settle test = new(name, "done_low", ENG_RD0);
      return test;
    end
    "settle_held_msix": begin
      sqs_test_settle test = new(name, "held", ENG_MSIX);
      return test;
    end
    "settle_long_timeout": begin
      sqs_test_settle test = new(name, "done_low", ENG_RD0, 65836);
      return test;
    end
    "settle_held_write": begin
      sqs_test_settle test = new(name, "held", ENG_WR0);
      return test;
    end
    default: return null;
  endcase
endfunction
