// RESET_ENGINE met by a controller reset, a shutdown or a controller-fatal event in each
// phase of its handshake, under traffic. Each phase is reached by waiting for it at the
// ports, with the engine model holding the handshake where a phase would otherwise last
// a cycle or two.
class sqs_test_erst_meet extends sqs_test_directed;
  typedef enum int {
    PHASE_TAKEN,
    PHASE_DRAINING,
    PHASE_RESET,
    PHASE_DONE,
    PHASE_RELEASING,
    PHASE_IDLE,
    PHASE_OTHER
  } phase_e;

  localparam int NUM_PHASES = 7;

  string source;
  bit controller;
  int post_delay;
  int take_latency;
  int measured_delay;
  longint fired_at;
  longint fired_cycle;
  int seen[NUM_PHASES];
  int rounds;
  bit flr_running;

  function new(string name, string source);
    super.new(name);
    this.source = source;
    controller = source inside {"cc_en", "nssr", "flr"};
    max_cycles = 800000;
  endfunction

  virtual function void configure();
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    cfg.none_weight = 0;
    cfg.early_cpl_pct = 20;
    cfg.desc_max = 3;
    cfg.burst_max = 3;
    cfg.eng_depth = 6;
    cfg.sq_depth = 16;
    cfg.wr_latency = 20;
    cfg.aer = 1'b0;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  function string phase_name(int phase);
    phase_e value = phase_e'(phase);
    return value.name();
  endfunction

  // phase of the engine's reset as the block saw it when the event took effect
  function phase_e phase_at_event(int e);
    bit [3:0] levels = env.order.event_levels[e];
    bit qsc = levels[3];
    bit qsc_ack = levels[2];
    bit erst = levels[1];
    bit done = levels[0];
    if (levels == 4'b0000) begin
      return PHASE_IDLE;
    end
    if (erst) begin
      return done ? PHASE_DONE : PHASE_RESET;
    end
    if (qsc && !done) begin
      return PHASE_DRAINING;
    end
    if (!qsc && (qsc_ack || done)) begin
      return PHASE_RELEASING;
    end
    return PHASE_OTHER;
  endfunction

  function sqs_engine_base engine_of(int d);
    return env.engines[d];
  endfunction

  function void release_holds(int d);
    sqs_engine_base engine = engine_of(d);
    engine.hold_ack = 1'b0;
    engine.hold_done = 1'b0;
    engine.hold_release = 1'b0;
  endfunction

  function bit level_of(string signal, int e);
    case (signal)
      "qsc": return vif.o_qsc_req[e] === 1'b1;
      "erst": return vif.o_erst_req[e] === 1'b1;
      default: return vif.o_csts_cfs === 1'b1;
    endcase
  endfunction

  task wait_level(string signal, int e, bit level, int limit, string what);
    int cycles = 0;
    while (level_of(signal, e) != level && cycles < limit) begin
      env.wait_cycles(1);
      cycles++;
    end
    check(level_of(signal, e) == level, $sformatf("%s not seen within %0d cycles", what, limit));
  endtask

  task wait_engine_idle(int e);
    int cycles = 0;
    while ((vif.o_qsc_req[e] || vif.i_qsc_ack[e] || vif.o_erst_req[e] || vif.i_erst_done[e]) &&
           cycles < 5000) begin
      env.wait_cycles(1);
      cycles++;
    end
    check(cycles < 5000, $sformatf("engine %0d handshake not idle", e));
  endtask

  // the three register writes of a command, queued at once and not waited for
  function int post_reset_engine(int d);
    int ticket = env.fw.take_ticket();
    env.fw.done_by_ticket.delete(ticket);
    void'(env.fw.post(1'b1, sqs_fw::REG_CMD_ARG0, {12'h000, 4'(d), 16'h0000}));
    void'(env.fw.post(1'b1, sqs_fw::REG_CMD_ARG1, 32'h0));
    void'(env.fw.post(1'b1, sqs_fw::REG_CMD, {16'h0000, 8'(ticket), 4'h0, 4'(OP_RESET_ENGINE)}));
    env.fw.pushed++;
    env.fw.pending++;
    return ticket;
  endfunction

  // starts the event without waiting for it
  function void fire();
    bit [31:0] cc = env.pcie.cc;
    fired_at = now();
    fired_cycle = env.cycle;
    case (source)
      "cc_en": void'(env.pcie.post(HREG_CC, cc & ~32'h1));
      "nssr": void'(env.pcie.post(HREG_NSSR, NSSR_KEY));
      "shutdown_abrupt": void'(env.pcie.post(HREG_CC, (cc & ~32'h0000_c000) | 32'h0000_8000));
      "shutdown_normal": void'(env.pcie.post(HREG_CC, (cc & ~32'h0000_c000) | 32'h0000_4000));
      "flr": begin
        flr_running = 1'b1;
        fork
          begin
            env.pcie.flr();
            flr_running = 1'b0;
          end
        join_none
      end
      default: begin
        fork
          env.pulse_parity(NUM_ENG);
        join_none
      end
    endcase
  endfunction

  // cycles from a firing to the edge at which the event takes effect, measured in the
  // first round and guessed before it
  function int event_delay();
    if (measured_delay > 0) begin
      return measured_delay;
    end
    case (source)
      "flr": return 4;
      "fatal": return 5;
      default: return 2;
    endcase
  endfunction

  // fires the event at the given cycle relative to now, which may be negative, and lowers
  // the hold of reset done at cycle zero when asked
  task fire_at(int when, sqs_engine_base engine, bit done_at_zero);
    if (when < 0) begin
      fire();
      env.wait_cycles(-when);
      if (done_at_zero) begin
        engine.hold_done = 1'b0;
      end
    end else begin
      if (done_at_zero) begin
        engine.hold_done = 1'b0;
      end
      env.wait_cycles(when);
      fire();
    end
  endtask

  task wait_event(int events);
    int cycles = 0;
    while (env.order.events == events && cycles < 200) begin
      env.wait_cycles(1);
      cycles++;
    end
    check(env.order.events != events, $sformatf("the %s did not take effect", source));
  endtask

  // a RESET_ENGINE alone, to learn how long a command takes from its register write to
  // its quiesce request
  task measure_take_latency(int d);
    int e = d + 1;
    int ticket;
    longint posted;
    longint cmd_at = -1;
    wait_engine_idle(e);
    posted = now();
    ticket = post_reset_engine(d);
    wait_level("qsc", e, 1'b1, 500, "quiesce request of RESET_ENGINE");
    settle();
    foreach (probe.apb[i]) begin
      if (probe.apb[i].write && probe.apb[i].addr == 12'h018 && probe.apb[i].cycle >= posted) begin
        cmd_at = probe.apb[i].cycle;
      end
    end
    post_delay = int'(cmd_at - posted);
    take_latency = int'(probe.qsc_rise[e] - cmd_at);
    expect_done(ticket, RES_OK, 20000, "RESET_ENGINE alone");
    $display("measure: CMD write %0d cycles after it is queued, quiesce request %0d cycles after the write",
             post_delay, take_latency);
    check(cmd_at >= 0 && take_latency > 0 && take_latency < 64, "CMD write or quiesce request not seen");
  endtask

  // brings the engine's reset to the phase and fires the event there
  task reach_and_fire(phase_e phase, int variant, int d, output int ticket);
    int e = d + 1;
    sqs_engine_base engine = engine_of(d);
    int events = env.order.events;
    case (phase)
      PHASE_TAKEN: begin
        // the event lands from the edge of the command write to just after the quiesce
        // request, so one round takes it in the cycle the command is taken
        int offset = post_delay - event_delay() + variant;
        if (offset < 0) begin
          fire();
          env.wait_cycles(-offset);
          ticket = post_reset_engine(d);
        end else begin
          ticket = post_reset_engine(d);
          env.wait_cycles(offset);
          fire();
        end
      end
      PHASE_DRAINING: begin
        engine.hold_ack = 1'b1;
        ticket = post_reset_engine(d);
        wait_level("qsc", e, 1'b1, 500, "quiesce request of RESET_ENGINE");
        env.wait_cycles(rng.range(1, 20));
        fire();
      end
      PHASE_RESET: begin
        engine.hold_done = 1'b1;
        ticket = post_reset_engine(d);
        wait_level("erst", e, 1'b1, 5000, "reset request of RESET_ENGINE");
        env.wait_cycles(rng.range(1, 20));
        fire();
      end
      PHASE_DONE: begin
        // reset done rises at the edge that takes the event, or one cycle either side
        engine.hold_done = 1'b1;
        ticket = post_reset_engine(d);
        wait_level("erst", e, 1'b1, 5000, "reset request of RESET_ENGINE");
        env.wait_cycles(30);
        fire_at(-(event_delay() - 2 + variant - 1), engine, 1'b1);
      end
      default: begin
        engine.hold_release = 1'b1;
        ticket = post_reset_engine(d);
        wait_level("erst", e, 1'b1, 5000, "reset request of RESET_ENGINE");
        wait_level("erst", e, 1'b0, 5000, "end of the reset of RESET_ENGINE");
        env.wait_cycles(rng.range(1, 10));
        check(vif.o_qsc_req[e] === 1'b0 && vif.i_qsc_ack[e] === 1'b1 && vif.i_erst_done[e] === 1'b1,
              "engine not held with both requests low and both acknowledges high");
        fire();
      end
    endcase
    wait_event(events);
  endtask

  // stage s resets only after every engine of stage s-1 has reported reset done
  function void check_order(longint started);
    longint done_last = started;
    int stage = 0;
    for (int s = 0; s < 5; s++) begin
      longint rise_first = -1;
      longint done_max = -1;
      for (int e = 0; e < NUM_ENG; e++) begin
        if (sqs_reset_order::stage_of(e) != s) begin
          continue;
        end
        if (probe.erst_rise[e] < started || probe.erst_done_rise[e] < probe.erst_rise[e]) begin
          sqs_tb_log::error($sformatf("%s: engine %0d not reset in its turn of the controller reset",
                                      source, e));
          return;
        end
        if (rise_first < 0 || probe.erst_rise[e] < rise_first) begin
          rise_first = probe.erst_rise[e];
        end
        if (probe.erst_done_rise[e] > done_max) begin
          done_max = probe.erst_done_rise[e];
        end
      end
      check(rise_first > done_last, $sformatf(
            "%s: stage %0d reset at cycle %0d, before stage %0d reported done at cycle %0d", source,
            s, rise_first, s - 1, done_last));
      done_last = done_max;
    end
  endfunction

  task controller_event_done(int d, int ticket, phase_e phase);
    fw_done_t entry;
    longint started = fired_at;
    env.wait_cycles(rng.range(20, 60));
    release_holds(d);
    env.pcie.wait_rdy(1'b0, 50000);
    env.wait_cycles(1);
    ctrl_resets++;
    settle();
    check_order(started);
    await(ticket, 5000, entry);
    check(entry.result == RES_FLUSHED, $sformatf(
          "%s in phase %s: RESET_ENGINE %0d ended with result %0d, expected FLUSHED", source,
          phase.name(), d, entry.result));
    if (source == "nssr") begin
      check(vif.o_csts_nssro === 1'b1, "CSTS.NSSRO not set after an NSSR");
      env.pcie.clear_nssro();
    end
    while (flr_running) begin
      env.wait_cycles(1);
    end
  endtask

  // abrupt shutdown or fatal state: the engine's reset stays in its phase until a
  // controller reset takes over from it
  task held_event_done(int d, int ticket, phase_e phase);
    fw_done_t entry;
    longint started;
    if (source == "fatal") begin
      wait_level("cfs", 0, 1'b1, 50, "CSTS.CFS");
    end
    env.wait_cycles(rng.range(20, 60));
    release_holds(d);
    if (source == "shutdown_abrupt") begin
      for (int cycles = 0; cycles < 20000 && vif.o_csts_shst !== SHST_COMPLETE; cycles++) begin
        env.wait_cycles(1);
      end
      check(vif.o_csts_shst === SHST_COMPLETE, "abrupt shutdown not complete");
    end
    env.wait_cycles(200);
    check(!env.fw.done_by_ticket.exists(ticket), $sformatf(
          "%s in phase %s: RESET_ENGINE %0d ended before a controller reset", source, phase.name(), d));
    started = now();
    env.pcie.disable_ctrl();
    env.pcie.wait_rdy(1'b0, 50000);
    env.wait_cycles(1);
    ctrl_resets++;
    settle();
    check_order(started);
    await(ticket, 5000, entry);
    check(entry.result == RES_FLUSHED, $sformatf(
          "%s in phase %s: RESET_ENGINE %0d ended with result %0d, expected FLUSHED", source,
          phase.name(), d, entry.result));
  endtask

  // a normal shutdown lets the engine's reset run to its end, also one taken in the cycle
  // the shutdown starts or after it
  task normal_event_done(int d, int ticket, phase_e phase);
    fw_done_t entry;
    longint started;
    env.wait_cycles(rng.range(20, 60));
    release_holds(d);
    await(ticket, 20000, entry);
    check(entry.result == RES_OK, $sformatf(
          "normal shutdown in phase %s: RESET_ENGINE %0d ended with result %0d, expected OK",
          phase.name(), d, entry.result));
    for (int cycles = 0; cycles < 70000 && vif.o_csts_shst !== SHST_COMPLETE; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_csts_shst === SHST_COMPLETE, "normal shutdown not complete");
    started = now();
    env.pcie.disable_ctrl();
    env.pcie.wait_rdy(1'b0, 50000);
    env.wait_cycles(1);
    ctrl_resets++;
    settle();
    check_order(started);
  endtask

  // the engine runs again: a new RESET_ENGINE ends OK and a descriptor on it is carried out
  task engine_runs_again(int d);
    longint since;
    bit done = 1'b0;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    env.wait_cycles(rng.range(1, 20));
    enable();
    create_queues();
    since = now();
    traffic(500);
    run_op(OP_RESET_ENGINE, 0, 0, d, 0, RES_OK);
    for (int cycles = 0; cycles < 20000 && !done; cycles += 10) begin
      env.wait_cycles(10);
      foreach (probe.edones[i]) begin
        if (probe.edones[i].cycle > since && probe.edones[i].de == d && !probe.edones[i].flushed) begin
          done = 1'b1;
        end
      end
    end
    check(done, $sformatf("engine %0d carried out no descriptor after the %s", d, source));
  endtask

  task round(phase_e phase, int variant);
    int d = rounds % NUM_DE;
    int e = d + 1;
    int ticket;
    phase_e hit;
    rounds++;

    wait_engine_idle(e);
    traffic(rng.range(300, 1200));
    reach_and_fire(phase, variant, d, ticket);
    hit = phase_at_event(e);
    seen[hit]++;
    $display("round %0d: %s in phase %s (variant %0d) of RESET_ENGINE %0d, seen at the ports as %s",
             rounds, source, phase.name(), variant, d, hit.name());
    if (measured_delay == 0) begin
      measured_delay = int'(env.order.event_at - fired_cycle);
      $display("measure: the %s takes effect %0d cycles after it is fired", source, measured_delay);
    end
    if (controller) begin
      controller_event_done(d, ticket, phase);
    end else if (source == "shutdown_normal") begin
      normal_event_done(d, ticket, phase);
    end else begin
      held_event_done(d, ticket, phase);
    end
    engine_runs_again(d);
  endtask

  virtual task body();
    start();
    bring_up();
    create_queues();
    traffic(1500);
    measure_take_latency(0);

    round(PHASE_DRAINING, 0);
    round(PHASE_RESET, 0);
    round(PHASE_RELEASING, 0);
    for (int variant = 0; variant < 3; variant++) begin
      round(PHASE_DONE, variant);
    end
    for (int variant = 0; variant <= take_latency + 1; variant++) begin
      round(PHASE_TAKEN, variant);
    end

    foreach (seen[p]) begin
      if (seen[p] > 0) begin
        $display("measure: %0d rounds met the engine reset in phase %s", seen[p], phase_name(p));
      end
    end
    check(seen[PHASE_DRAINING] > 0 && seen[PHASE_RESET] > 0 && seen[PHASE_RELEASING] > 0,
          "a phase of the engine reset was not met");
    check(seen[PHASE_DONE] > 0, "no round met the engine reset with its reset done high");
    check(seen[PHASE_IDLE] > 0, "no round met the engine reset before its quiesce request");
    env.drain();
    expect_abort_count(name);
  endtask
endclass


// RESET_ENGINE on an engine stuck in one level of its handshake: reset done never rises
// (done_low), reset done or the quiesce acknowledge never falls once both requests have
// fallen (done_high, ack_high)
class sqs_test_erst_stuck extends sqs_test_event_base;
  // long enough for a data engine under traffic to drain
  localparam int TIMEOUT = 3000;

  string fault;
  int de;

  function new(string name, string fault, int de);
    super.new(name);
    this.fault = fault;
    this.de = de;
    max_cycles = 200000;
  endfunction

  function void set_fault(bit on);
    sqs_engine_base model = env.engines[de];
    model.hold_done = on && fault == "done_low";
    model.keep_done = on && fault == "done_high";
    model.keep_ack = on && fault == "ack_high";
  endfunction

  // the cycle the stuck wait started, once the ports show it
  task wait_for_stuck_wait(int e, output longint started);
    int cycles = 0;
    while (cycles < TIMEOUT && vif.o_erst_req[e] !== 1'b1) begin
      env.wait_cycles(1);
      cycles++;
    end
    check(vif.o_erst_req[e] === 1'b1, $sformatf("engine %0d got no reset request", e));
    settle();
    started = probe.erst_rise[e];
    if (fault == "done_low") begin
      return;
    end
    while (cycles < 2 * TIMEOUT && vif.o_erst_req[e] !== 1'b0) begin
      env.wait_cycles(1);
      cycles++;
    end
    check(vif.o_erst_req[e] === 1'b0 && vif.o_qsc_req[e] === 1'b0, $sformatf(
          "engine %0d: requests of RESET_ENGINE still high", e));
    settle();
    started = probe.erst_fall[e];
  endtask

  virtual task body();
    int e = de + 1;
    int ticket;
    int written;
    int timeouts;
    longint started;
    log_entry_t entries[$];
    fw_done_t entry;
    bit [31:0] irq;

    start();
    bring_up();
    create_queues();
    write_reg(sqs_fw::REG_QSC_TIMEOUT, TIMEOUT);
    traffic(2000);

    log_pointer(written);
    set_fault(1'b1);
    issue(OP_RESET_ENGINE, 0, 0, de, 0, ticket);
    wait_for_stuck_wait(e, started);

    // one fatal QSC_TIMEOUT naming the engine, a full QSC_TIMEOUT after the wait started
    wait_cfs(TIMEOUT + 100);
    check(vif.o_csts_cfs === 1'b1, $sformatf(
          "%s: CSTS.CFS low %0d cycles into the stuck wait, QSC_TIMEOUT is %0d", fault,
          now() - started, TIMEOUT));
    check(probe.cfs_rise - started >= TIMEOUT && probe.cfs_rise - started <= TIMEOUT + 16,
          $sformatf("%s: CSTS.CFS rose %0d cycles into the stuck wait, QSC_TIMEOUT is %0d", fault,
                    probe.cfs_rise - started, TIMEOUT));
    read_reg(sqs_fw::REG_IRQ_STATUS, irq);
    check(irq[2], "IRQ_STATUS.FATAL not set by the quiesce timeout");

    // the reset stays where it stopped until a controller reset takes over from it
    env.wait_cycles(300);
    check(!env.fw.done_by_ticket.exists(ticket), $sformatf(
          "%s: RESET_ENGINE ended before a controller reset", fault));
    if (fault == "done_low") begin
      check(vif.o_erst_req[e] === 1'b1 && vif.o_qsc_req[e] === 1'b1, $sformatf(
            "%s: engine %0d not held in reset", fault, e));
    end else begin
      check(vif.o_erst_req[e] === 1'b0 && probe.erst_rise[e] < started, $sformatf(
            "%s: engine %0d reset again before the controller reset", fault, e));
    end
    read_new_log(written, entries);
    timeouts = 0;
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_QSC_TIMEOUT) begin
        timeouts++;
        check(entries[i].source == e && entries[i].level == SEV_FATAL, $sformatf(
              "quiesce timeout logged as %s, engine %0d expected", describe_log(entries[i]), e));
      end
    end
    check(timeouts == 1, $sformatf("%s: %0d QSC_TIMEOUT entries, one expected", fault, timeouts));

    // the engine is mended, and the controller reset flushes the command
    set_fault(1'b0);
    env.wait_cycles(10);
    log_pointer(written);
    recover();
    await(ticket, 2000, entry);
    check(entry.result == RES_FLUSHED, $sformatf(
          "%s: RESET_ENGINE %0d ended with result %0d, expected FLUSHED", fault, de, entry.result));
    read_new_log(written, entries);
    foreach (entries[i]) begin
      check(entries[i].event_class != EV_QSC_TIMEOUT, $sformatf(
            "%s: the controller reset logged %s", fault, describe_log(entries[i])));
    end
    check(vif.o_csts_cfs === 1'b0, "CSTS.CFS still set after the controller reset");

    // the engine runs again
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    traffic(1000);
    run_op(OP_RESET_ENGINE, 0, 0, de, 0, RES_OK);
    traffic(1000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// Firmware commands pushed before a controller reset ends while the done FIFO is full, so
// that they leave the command FIFO only after the sequence. Every one of them ends FLUSHED,
// and a RESET_ENGINE pushed after the sequence runs.
class sqs_test_erst_pushed extends sqs_test_directed;
  localparam int FILL = 8;
  localparam int STATE_RESETTING = 5;

  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  task fifo_counts(output int commands, output int entries);
    bit [31:0] value;
    read_reg(sqs_fw::REG_FIFO_STATUS, value);
    commands = int'(value[3:0]);
    entries = int'(value[11:8]);
  endtask

  virtual task body();
    int fillers[$];
    int stale[$];
    int late;
    int ticket;
    int commands;
    int entries;
    bit [31:0] status;
    fw_done_t entry;

    start();
    bring_up();
    create_queues();
    traffic(1000);

    // the done FIFO fills with entries that firmware does not read
    env.fw.paused = 1'b1;
    for (int i = 0; i < FILL; i++) begin
      issue(OP_CREATE_CQ, 0, 0, 0, 0, ticket);
      fillers.push_back(ticket);
    end
    env.wait_cycles(100);
    issue(OP_RESET_ENGINE, 0, 0, 0, 0, ticket);
    stale.push_back(ticket);
    env.wait_cycles(20);
    fifo_counts(commands, entries);
    check(entries == FILL && commands == 1, $sformatf(
          "done FIFO holds %0d entries and command FIFO %0d commands, %0d and 1 expected", entries,
          commands, FILL));

    // a controller reset held long enough at MSI-X to push commands inside it
    env.msix.hold_ack = 1'b1;
    env.pcie.disable_ctrl();
    env.wait_cycles(10);
    issue(OP_RESET_ENGINE, 0, 0, NUM_DE - 1, 0, ticket);
    stale.push_back(ticket);
    issue(OP_CREATE_CQ, 0, NUM_IOQ, 0, 0, ticket);
    stale.push_back(ticket);
    read_reg(sqs_fw::REG_STATUS, status);
    check(int'(status[11:8]) == STATE_RESETTING, $sformatf(
          "controller state %0d after the pushes, RESETTING expected", status[11:8]));
    env.wait_cycles(200);
    env.msix.hold_ack = 1'b0;
    env.pcie.wait_rdy(1'b0, 50000);
    env.wait_cycles(1);
    ctrl_resets++;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    settle();

    // one command after the end, then firmware reads DONE again
    env.wait_cycles(100);
    issue(OP_RESET_ENGINE, 0, 0, 0, 0, late);
    env.wait_cycles(100);
    fifo_counts(commands, entries);
    check(commands == stale.size() + 1, $sformatf(
          "command FIFO holds %0d commands after the controller reset, %0d expected", commands,
          stale.size() + 1));
    env.fw.paused = 1'b0;
    foreach (fillers[i]) begin
      expect_done(fillers[i], RES_INVALID, 5000, "CREATE_CQ of QID 0 offered before the reset");
    end
    foreach (stale[i]) begin
      await(stale[i], 5000, entry);
      check(entry.result == RES_FLUSHED, $sformatf(
            "command with ticket %0d pushed before the end of the controller reset ended with result %0d, expected FLUSHED",
            stale[i], entry.result));
    end
    expect_done(late, RES_OK, 20000, "RESET_ENGINE pushed after the controller reset");

    enable();
    create_queues();
    traffic(1000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_erst_test(string name);
  case (name)
    "erst_cc_en", "erst_nssr", "erst_flr", "erst_shutdown_abrupt", "erst_shutdown_normal",
        "erst_fatal": begin
      sqs_test_erst_meet test = new(name, name.substr(5, name.len() - 1));
      return test;
    end
    "erst_pushed": begin
      sqs_test_erst_pushed test = new(name);
      return test;
    end
    "erst_stuck_done_low": begin
      sqs_test_erst_stuck test = new(name, "done_low", 0);
      return test;
    end
    "erst_stuck_done_high": begin
      sqs_test_erst_stuck test = new(name, "done_high", NUM_DMA);
      return test;
    end
    "erst_stuck_ack_high": begin
      sqs_test_erst_stuck test = new(name, "ack_high", NUM_DE - 1);
      return test;
    end
    default: return null;
  endcase
endfunction
