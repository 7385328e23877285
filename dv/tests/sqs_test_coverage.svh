// every reset source against every controller state and against a delete, an
// abort and an engine reset in progress, under traffic
class sqs_test_reset_matrix extends sqs_test_directed;
  string source;
  bit flr_raised;
  bit block_reset;

  function new(string name, string source);
    super.new(name);
    this.source = source;
    max_cycles = 2000000;
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 30;
    cfg.sq_depth = 48;
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    cfg.none_weight = 1;
    cfg.desc_max = 2;
    cfg.burst_max = 3;
    cfg.rd_latency = 150;
    cfg.qctl_ready_pct = 100;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  function bit is_host_write();
    return source inside {"cc_en", "nssr", "shn_normal", "shn_abrupt"};
  endfunction

  // the host write of the source, queued behind any the step has queued
  function void post_source();
    case (source)
      "cc_en": void'(env.pcie.post(HREG_CC, 32'h0));
      "nssr": void'(env.pcie.post(HREG_NSSR, NSSR_KEY));
      "shn_normal": void'(env.pcie.post(HREG_CC, 32'h0000_4001));
      default: void'(env.pcie.post(HREG_CC, 32'h0000_8001));
    endcase
  endfunction

  task wait_posted();
    for (int cycles = 0; cycles < 5000 && env.pcie.queue.size() > 0; cycles++) begin
      env.wait_cycles(1);
    end
    check(env.pcie.queue.size() == 0, "host register writes not taken");
  endtask

  task fire();
    case (source)
      "flr": begin
        #(env.pcie.offset());
        vif.i_flr_req = 1'b1;
        flr_raised = 1'b1;
      end
      "fatal": begin
        env.pulse_parity(PAR_PCIE);
      end
      "rst_n": begin
        // an APB access must not span the pulse, so the firmware model is idle and
        // the models are held and reset as in the other i_rst_n tests
        while (env.fw.queue.size() > 0 || env.fw.state != 0) begin
          @(posedge vif.i_clk);
        end
        env.manual = 1'b1;
        vif.i_rst_n <= 1'b0;
        env.drive_idle();
        vif.i_apb_psel <= 1'b0;
        vif.i_apb_penable <= 1'b0;
        env.wait_cycles(4);
        vif.i_rst_n <= 1'b1;
        env.wait_cycles(1);
        env.reset_models();
        env.manual = 1'b0;
        env.wait_cycles(2);
        block_reset = 1'b1;
      end
      default: begin
        post_source();
        wait_posted();
      end
    endcase
  endtask

  task status_state(output int state);
    bit [31:0] value;
    read_reg(sqs_fw::REG_STATUS, value);
    state = value[11:8];
  endtask

  // back to DISABLED by NSSR from whatever the step left, then enabled with queues
  task recover_all();
    int state;
    int quiet = 0;
    if (flr_raised) begin
      for (int cycles = 0; cycles < 50000 && vif.o_flr_ack !== 1'b1; cycles++) begin
        env.wait_cycles(1);
      end
      check(vif.o_flr_ack === 1'b1, "FLR acknowledge did not rise");
      env.wait_cycles(5);
      #(env.pcie.offset());
      vif.i_flr_req = 1'b0;
      for (int cycles = 0; cycles < 1000 && vif.o_flr_ack !== 1'b0; cycles++) begin
        env.wait_cycles(1);
      end
      check(vif.o_flr_ack === 1'b0, "FLR acknowledge did not fall");
      env.pcie.cc = 0;
      flr_raised = 1'b0;
    end
    if (block_reset) begin
      block_reset = 1'b0;
      env.fw.init(severity);
    end
    for (int tries = 0; tries < 400 && quiet < 2; tries++) begin
      status_state(state);
      if (state == CST_DISABLED) begin
        quiet++;
      end else begin
        quiet = 0;
        if (state != CST_RESETTING) begin
          env.pcie.subsystem_reset();
        end
      end
      env.wait_cycles(40);
    end
    check(quiet == 2, "the controller did not settle in DISABLED");
    if (vif.o_csts_nssro === 1'b1) begin
      env.pcie.clear_nssro();
    end
    ctrl_resets = sqs_sb_pkg::sqs_scoreboard::current.model.sq_epoch[0];
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    env.wait_cycles(10);
    enable();
    create_queues();
    traffic(300);
  endtask

  // the source in one controller state; ENABLING lasts one cycle, so a source
  // that is not a host write is tried at several distances from the enable
  task in_state(ctrl_state_e state, int delay);
    case (state)
      CST_DISABLED: begin
        host_reset("cc_en");
        if (source == "cc_en") begin
          void'(env.pcie.post(HREG_CC, 32'h1));
        end
        fire();
      end
      CST_ENABLING: begin
        host_reset("cc_en");
        if (is_host_write()) begin
          void'(env.pcie.post(HREG_CC, 32'h1));
          void'(env.pcie.post(8'h00, 32'h0));
          fire();
        end else begin
          // the enabling write is only posted, so the sweep also starts the source
          // before the write is taken, as an FLR needs for its synchronizer
          if (source == "rst_n") begin
            while (env.fw.queue.size() > 0 || env.fw.state != 0) begin
              @(posedge vif.i_clk);
            end
          end
          void'(env.pcie.post(HREG_CC, 32'h1));
          env.wait_cycles(delay);
          fire();
          wait_posted();
        end
      end
      CST_READY: begin
        fire();
      end
      CST_SHN_WAIT: begin
        void'(env.pcie.post(HREG_CC, 32'h0000_4001));
        if (is_host_write()) begin
          fire();
        end else begin
          wait_posted();
          fire();
        end
      end
      CST_SHN_DONE: begin
        env.pcie.shutdown(1'b0);
        for (int cycles = 0; cycles < 100000 && vif.o_csts_shst !== SHST_COMPLETE; cycles++) begin
          env.wait_cycles(1);
        end
        check(vif.o_csts_shst === SHST_COMPLETE, "normal shutdown did not complete");
        fire();
      end
      CST_RESETTING: begin
        void'(env.pcie.post(HREG_CC, 32'h0));
        if (source == "cc_en") begin
          void'(env.pcie.post(HREG_CC, 32'h1));
          fire();
        end else if (is_host_write()) begin
          fire();
        end else begin
          wait_posted();
          env.wait_cycles(delay);
          fire();
        end
      end
      default: begin
        env.pulse_parity(PAR_CP);
        for (int cycles = 0; cycles < 100 && vif.o_csts_cfs !== 1'b1; cycles++) begin
          env.wait_cycles(1);
        end
        check(vif.o_csts_cfs === 1'b1, "CSTS.CFS not set by a parity event");
        fire();
      end
    endcase
    env.wait_cycles(200);
    recover_all();
  endtask

  // the source while a firmware command runs
  task during_work(fw_op_e op);
    int q = 1;
    int ticket;
    case (op)
      OP_DELETE_SQ: begin
        wait_open(q, 1, 20000);
        stall_data_engines(3000);
        issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
        for (int cycles = 0; cycles < 2000 && probe.fence_at[q] < 0; cycles++) begin
          env.wait_cycles(1);
        end
        check(probe.fence_at[q] >= 0, "DELETE_SQ sent no fence");
      end
      OP_ABORT: begin
        // Held commands keep a long list. The second ABORT seeks a CID that is
        // not in flight and walks all of it, so the source is fired when the
        // abort completion of the first one shows that the walks are under way.
        sqs_cmd target;
        longint pushed;
        env.cp.hold_sq[q] = 1'b1;
        for (int cycles = 0; cycles < 20000 && parked_of(q) < 40; cycles++) begin
          env.wait_cycles(1);
          if (cycles % 4 == 0) begin
            void'(fetch_one(q));
          end
        end
        check(parked_of(q) >= 40, $sformatf("SQ %0d holds %0d commands, 40 wanted", q, parked_of(q)));
        target = held_command(q, 19);
        if (target == null) begin
          return;
        end
        pushed = now();
        issue(OP_ABORT, q, 0, 0, target.cid, ticket);
        issue(OP_ABORT, q, 0, 0, 16'hfff0, ticket);
        for (int cycles = 0; cycles < 5000 && probe.find_cqe(q, target.cid, pushed).cycle < 0; cycles++) begin
          env.wait_cycles(1);
        end
        check(probe.find_cqe(q, target.cid, pushed).cycle >= 0, $sformatf(
              "no completion of SQ %0d CID 0x%0h after its ABORT", q, target.cid));
      end
      default: begin
        int d = data_engine(1'b0, 0);
        for (int cycles = 0; cycles < 5000 && probe.outstanding(d + 1) == 0; cycles++) begin
          env.wait_cycles(1);
        end
        env.hosts[d+1].stall(3000);
        issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
        for (int cycles = 0; cycles < 500 && !vif.o_qsc_req[d+1]; cycles++) begin
          env.wait_cycles(1);
        end
        check(vif.o_qsc_req[d+1] === 1'b1, "RESET_ENGINE raised no quiesce request");
        env.wait_cycles(20);
      end
    endcase
    fire();
    env.cp.release_sq(q);
    env.wait_cycles(200);
    recover_all();
  endtask

  virtual task body();
    ctrl_state_e states[$] = '{CST_DISABLED, CST_ENABLING, CST_READY, CST_SHN_WAIT, CST_SHN_DONE,
                               CST_RESETTING, CST_FATAL};
    start();
    bring_up();
    create_queues();
    traffic(1000);
    foreach (states[i]) begin
      int tries = (states[i] == CST_ENABLING && !is_host_write()) ? 6 : 1;
      for (int delay = 0; delay < tries; delay++) begin
        in_state(states[i], delay);
      end
    end
    during_work(OP_DELETE_SQ);
    during_work(OP_ABORT);
    during_work(OP_RESET_ENGINE);
    traffic(1000);
    env.drain();
  endtask
endclass

// a quiesce timeout in each stage of the ordered reset, and in a single-engine
// reset of a read and of a write engine
class sqs_test_quiesce_stages extends sqs_test_directed;
  // long enough for the stages that are not stalled to drain at the link rate
  localparam int TIMEOUT = 1500;
  localparam int STALL = 6000;

  function new(string name);
    super.new(name);
    max_cycles = 1000000;
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b1;
    cfg.fetch_pct = 40;
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    cfg.none_weight = 0;
    cfg.desc_max = 2;
    cfg.burst_max = 4;
    cfg.rd_latency = 100;
    cfg.msix_permille = 100;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  task stall_busy(int e);
    for (int cycles = 0; cycles < 20000 && probe.outstanding(e) == 0; cycles++) begin
      env.wait_cycles(1);
    end
    check(probe.outstanding(e) > 0, $sformatf("engine %0d has no burst outstanding", e));
    env.hosts[e].stall(STALL);
  endtask

  task expect_timeout(int e, int since);
    log_entry_t entries[$];
    bit found = 1'b0;
    read_new_log(since, entries);
    foreach (entries[i]) begin
      if (entries[i].event_class == EV_QSC_TIMEOUT) begin
        found = 1'b1;
        check(entries[i].level == SEV_FATAL && entries[i].source == e, $sformatf(
              "quiesce timeout logged as %s, engine %0d stalled", describe_log(entries[i]), e));
      end
    end
    check(found, $sformatf("no QSC_TIMEOUT entry in the log with engine %0d stalled", e));
  endtask

  task stage_timeout(int e);
    int since;
    log_pointer(since);
    traffic(500);
    stall_busy(e);
    host_reset("cc_en");
    check(probe.erst_open[e] == 0, $sformatf("engine %0d was reset with %0d bursts open", e,
                                             probe.erst_open[e]));
    expect_timeout(e, since);
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    env.wait_cycles(10);
    enable();
    create_queues();
  endtask

  task single_timeout(bit write);
    int d = data_engine(write, 0);
    int since;
    int ticket;
    fw_done_t entry;
    log_pointer(since);
    traffic(500);
    stall_busy(d + 1);
    issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
    for (int cycles = 0; cycles < 5000 && vif.o_csts_cfs !== 1'b1; cycles++) begin
      env.wait_cycles(1);
    end
    check(vif.o_csts_cfs === 1'b1, "CSTS.CFS not set by the quiesce timeout of RESET_ENGINE");
    expect_timeout(d + 1, since);
    host_reset("cc_en");
    await(ticket, 5000, entry);
    check(entry.result == RES_FLUSHED, $sformatf(
          "RESET_ENGINE after its quiesce timeout ended with result %0d", entry.result));
    write_reg(sqs_fw::REG_IRQ_STATUS, 32'hf);
    env.wait_cycles(10);
    enable();
    create_queues();
  endtask

  virtual task body();
    int stages[$] = '{ENG_FETCH, ENG_RD0, ENG_WR0, ENG_CQP, ENG_MSIX};
    start();
    bring_up();
    write_reg(sqs_fw::REG_QSC_TIMEOUT, TIMEOUT);
    create_queues();
    foreach (stages[i]) begin
      stage_timeout(stages[i]);
    end
    single_timeout(1'b0);
    single_timeout(1'b1);
    traffic(1000);
    env.drain();
  endtask
endclass

// every result of every firmware op, FLUSHED included
class sqs_test_fw_results extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 30;
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    cfg.none_weight = 1;
    cfg.desc_max = 2;
    cfg.burst_max = 3;
    cfg.rd_latency = 150;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int spare = (NUM_IOQ > num_queues) ? num_queues + 1 : 0;
    int q = 1;
    int d = data_engine(1'b0, 0);
    int ticket;
    int tickets[$];
    sqs_cmd live[$];

    start();
    bring_up();
    create_queues();
    traffic(500);

    // refused and invalid
    run_op(OP_NOP, 0, 0, 0, 0, RES_INVALID);
    run_op(fw_op_e'(8), q, q, 0, 0, RES_INVALID);
    run_op(fw_op_e'(15), q, q, 0, 0, RES_INVALID);
    run_op(OP_QUEUE_FAULT, q, 0, 0, 0, RES_INVALID);
    run_op(OP_CREATE_CQ, 0, 0, 0, 0, RES_INVALID);
    run_op(OP_CREATE_CQ, 0, q, 0, 0, RES_INVALID);
    run_op(OP_CREATE_SQ, q, q, 0, 0, RES_REFUSED);
    run_op(OP_CREATE_SQ, 0, q, 0, 0, RES_INVALID);
    run_op(OP_DELETE_SQ, 0, 0, 0, 0, RES_INVALID);
    run_op(OP_DELETE_CQ, 0, q, 0, 0, RES_REFUSED);
    run_op(OP_DELETE_CQ, 0, 0, 0, 0, RES_INVALID);
    if (spare != 0) begin
      run_op(OP_CREATE_SQ, spare, spare, 0, 0, RES_INVALID);
      run_op(OP_DELETE_CQ, 0, spare, 0, 0, RES_INVALID);
    end
    run_op(OP_ABORT, q, 0, 0, 16'hfff0, RES_NOT_FOUND);
    run_op(OP_RESET_ENGINE, 0, 0, 2 * NUM_DMA, 0, RES_INVALID);
    run_op(OP_RESET_ENGINE, 0, 0, d, 0, RES_OK);

    // a second delete while the first drains
    if (NUM_IOQ > 1) begin
      wait_open(2, 1, 20000);
      stall_data_engines(1500);
      issue(OP_DELETE_SQ, 2, 0, 0, 0, ticket);
      run_op(OP_DELETE_SQ, 2, 0, 0, 0, RES_REFUSED);
      expect_done(ticket, RES_OK, 60000, "DELETE_SQ 2");
      run_op(OP_DELETE_SQ, 2, 0, 0, 0, RES_OK);
      env.wait_cycles(200);
      run_op(OP_DELETE_CQ, 0, 2, 0, 0, RES_OK);
      run_op(OP_CREATE_CQ, 0, 2, 0, 0, RES_OK);
      env.fw.create_queue(2, 2, 1'b0);
    end

    // an abort that finds its command
    env.cp.hold_sq[q] = 1'b1;
    for (int cycles = 0; cycles < 20000 && live_of(q) == 0; cycles++) begin
      env.wait_cycles(1);
      if (cycles % 8 == 0) begin
        void'(fetch_one(q));
      end
    end
    commands_of(q, live);
    check(live.size() > 0, "no command in flight to abort");
    if (live.size() > 0) begin
      run_op(OP_ABORT, q, 0, 0, live[0].cid, RES_OK);
    end
    env.cp.release_sq(q);

    // every op pending behind an engine reset that waits for its engine
    for (int cycles = 0; cycles < 5000 && probe.outstanding(d + 1) == 0; cycles++) begin
      env.wait_cycles(1);
    end
    env.hosts[d+1].stall(2000);
    issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
    tickets.push_back(ticket);
    for (int cycles = 0; cycles < 500 && !vif.o_qsc_req[d+1]; cycles++) begin
      env.wait_cycles(1);
    end
    issue(OP_NOP, 0, 0, 0, 0, ticket);
    tickets.push_back(ticket);
    issue(OP_CREATE_CQ, 0, q, 0, 0, ticket);
    tickets.push_back(ticket);
    issue(OP_CREATE_SQ, q, q, 0, 0, ticket);
    tickets.push_back(ticket);
    issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
    tickets.push_back(ticket);
    issue(OP_DELETE_CQ, 0, q, 0, 0, ticket);
    tickets.push_back(ticket);
    issue(OP_ABORT, q, 0, 0, 16'hfff0, ticket);
    tickets.push_back(ticket);
    issue(fw_op_e'(9), 0, 0, 0, 0, ticket);
    tickets.push_back(ticket);
    issue(OP_QUEUE_FAULT, q, 0, 0, 0, ticket);
    tickets.push_back(ticket);
    while (env.fw.queue.size() > 0 || env.fw.state != 0) begin
      env.wait_cycles(1);
    end
    host_reset("cc_en");
    foreach (tickets[i]) begin
      expect_done(tickets[i], RES_FLUSHED, 20000, $sformatf("command %0d behind RESET_ENGINE", i));
    end

    env.wait_cycles(10);
    enable();
    create_queues();
    traffic(1000);
    env.drain();
  endtask
endclass

// a cancel that the engine takes only after its tag has ended and been given
// to a new command, which the engine must ignore by its generation
class sqs_test_cancel_reuse extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 80;
    cfg.fetch_max = 16;
    cfg.sq_depth = 64;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 0;
    cfg.desc_max = 1;
    cfg.burst_max = 4;
    cfg.rd_latency = 200;
    num_queues = (NUM_IOQ < 2) ? NUM_IOQ : 2;
    num_cqs = num_queues;
  endfunction

  function int open_tag_of(int q, output int cid);
    sqs_cmd list[$];
    commands_of(q, list);
    foreach (list[i]) begin
      if (list[i].tag >= 0 && probe.tag_open[list[i].tag] > 0) begin
        cid = list[i].cid;
        return list[i].tag;
      end
    end
    return -1;
  endfunction

  virtual task body();
    int q = 1;
    int tag = -1;
    int gen = -1;
    int cid;
    int reused = 0;
    longint released = -1;

    start();
    bring_up();
    create_queues();
    cfg.cancel_ready_pct = 0;
    traffic(1500);
    for (int cycles = 0; cycles < 20000 && tag < 0; cycles++) begin
      tag = open_tag_of(q, cid);
      if (tag < 0) begin
        env.wait_cycles(1);
      end
    end
    check(tag >= 0, $sformatf("no command of SQ %0d with a burst open", q));
    foreach (probe.inserts[i]) begin
      if (probe.inserts[i].ok && probe.inserts[i].tag == tag) begin
        gen = probe.inserts[i].gen;
      end
    end
    run_op(OP_ABORT, q, 0, 0, cid, RES_OK);

    // the engine holds its cancel port until the tag is released and reused
    for (int cycles = 0; cycles < 50000 && reused == 0; cycles++) begin
      env.wait_cycles(1);
      foreach (probe.rels[i]) begin
        if (released < 0 && probe.rels[i].tag == tag && probe.rels[i].gen == gen) begin
          released = probe.rels[i].cycle;
        end
      end
      if (released >= 0) begin
        foreach (probe.inserts[i]) begin
          if (probe.inserts[i].ok && probe.inserts[i].tag == tag && probe.inserts[i].cycle > released) begin
            reused++;
          end
        end
      end
    end
    check(released >= 0, $sformatf("tag %0d was not released after its abort", tag));
    check(reused > 0, $sformatf("tag %0d was not given to a new command", tag));
    cfg.cancel_ready_pct = 100;
    traffic(2000);
    check(probe.cancels.size() > 0 && probe.cancels[0].tag == tag && probe.cancels[0].gen == gen,
          $sformatf("the first cancel taken is not the one of tag %0d generation %0d", tag, gen));
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// SLVERR and DECERR on a read of the fetch engine, which name an SQ and become
// queue faults, then the SQ created again
class sqs_test_fetch_errors extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_axi = 1'b1;
    cfg.fetch_pct = 30;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 1;
    cfg.rd_latency = 100;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  task fault_by_fetch(int q, bit decerr);
    int faults = env.fw.unsolicited.size();
    env.fetch.generate_on = 1'b0;
    for (int cycles = 0; cycles < 5000 && env.fetch.fetching.num() > 0; cycles++) begin
      env.wait_cycles(1);
    end
    if (decerr) begin
      env.hosts[ENG_FETCH].decerr_permille = 1000;
    end else begin
      env.hosts[ENG_FETCH].slverr_permille = 1000;
    end
    check(fetch_one(q), $sformatf("no fetch started on SQ %0d", q));
    for (int cycles = 0; cycles < 5000 && env.fetch.fetching.num() > 0; cycles++) begin
      env.wait_cycles(1);
    end
    env.hosts[ENG_FETCH].decerr_permille = 0;
    env.hosts[ENG_FETCH].slverr_permille = 0;
    for (int cycles = 0; cycles < 60000 && env.fw.unsolicited.size() == faults; cycles++) begin
      env.wait_cycles(1);
    end
    check(env.fw.unsolicited.size() > faults && env.fw.unsolicited[$].qid == q
          && env.fw.unsolicited[$].result == RES_OK,
          $sformatf("no queue fault done entry for SQ %0d after a fetch %s", q,
                    decerr ? "DECERR" : "SLVERR"));
    env.fw.create_queue(q, cq_of(q), 1'b0);
    env.fetch.generate_on = 1'b1;
    traffic(1000);
  endtask

  virtual task body();
    start();
    bring_up();
    create_queues();
    traffic(1000);
    fault_by_fetch(1, 1'b0);
    fault_by_fetch((NUM_IOQ > 1) ? 2 : 1, 1'b1);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// an insert with an old epoch on an active SQ, as a faulty fetch engine would send
// it, and a CQ that a controller reset finds deleted
class sqs_test_stale_insert extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 40;
    cfg.read_weight = 1;
    cfg.write_weight = 1;
    cfg.none_weight = 1;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = 1;
    int refused;
    int drops[NUM_DROP];
    int drops_after[NUM_DROP];
    sqs_cmd cmd;

    start();
    bring_up();
    create_queues();
    traffic(1500);
    if (NUM_IOQ > 1) begin
      run_op(OP_DELETE_SQ, num_queues, 0, 0, 0, RES_OK, 60000);
      run_op(OP_DELETE_CQ, 0, num_cqs, 0, 0, RES_OK, 60000);
    end
    recover();
    traffic(1000);

    env.fw.read_drop_counts(drops);
    refused = env.fetch.refused;
    cmd = env.fetch.new_cmd(q, 1'b0);
    cmd.epoch = (env.fetch.epoch[q] + 15) % 16;
    env.fetch.ins_queue.push_back(cmd);
    for (int cycles = 0; cycles < 2000 && env.fetch.refused == refused; cycles++) begin
      env.wait_cycles(1);
    end
    check(env.fetch.refused == refused + 1, "the insert with the old epoch was not refused");
    env.fw.read_drop_counts(drops_after);
    check(drops_after[DROP_INS_REFUSED] >= drops[DROP_INS_REFUSED] + 1,
          "DROP_CNT0 did not count the insert with the old epoch");
    traffic(1000);
    env.drain();
  endtask
endclass

// firmware commands that wait for room in the queue-control output, which the
// fetch engine stops taking
class sqs_test_qctl_wait extends sqs_test_directed;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.fetch_pct = 30;
    cfg.read_weight = 2;
    cfg.write_weight = 2;
    cfg.none_weight = 1;
    cfg.desc_max = 2;
    cfg.burst_max = 3;
    cfg.rd_latency = 150;
    cfg.qctl_ready_pct = 100;
    num_queues = (NUM_IOQ < 4) ? NUM_IOQ : 4;
    num_cqs = num_queues;
  endfunction

  function bit done(int ticket);
    return env.fw.done_by_ticket.exists(ticket);
  endfunction

  // commands issued while the output is held, all expected to end OK once it runs
  task held(fw_op_e ops[$], int sqids[$], int cqids[$]);
    int tickets[$];
    int ticket;
    cfg.qctl_ready_pct = 0;
    foreach (ops[i]) begin
      issue(ops[i], sqids[i], cqids[i], 0, 0, ticket);
      tickets.push_back(ticket);
    end
    env.wait_cycles(300);
    check(!done(tickets[tickets.size()-1]), "the last command ended while the output was held");
    cfg.qctl_ready_pct = 100;
    foreach (tickets[i]) begin
      expect_done(tickets[i], RES_OK, 60000, $sformatf("%s of SQ %0d CQ %0d", ops[i].name(), sqids[i],
                                                       cqids[i]));
    end
  endtask

  virtual task body();
    int sq_first = num_queues + 1;
    int cq_first = num_queues + 21;
    int ticket;
    int cq;
    int made;
    bit waited = 1'b0;
    fw_op_e ops[$];
    int sqids[$];
    int cqids[$];

    start();
    bring_up();
    create_queues();
    traffic(500);
    if (NUM_IOQ < num_queues + 30) begin
      sqs_tb_log::error("too few queues for the test");
      return;
    end

    // With the output held, each new SQ adds an enable to it. A CQ is
    // created after each until one waits for room.
    cfg.qctl_ready_pct = 0;
    for (made = 0; made < 8 && !waited; made++) begin
      int i = made;
      env.fw.ledger.sq_cq[sq_first+i] = 1;
      run_op(OP_CREATE_SQ, sq_first + i, 1, 0, 0, RES_OK);
      queue_live[sq_first+i] = 1'b1;
      cq = cq_first + i;
      issue(OP_CREATE_CQ, 0, cq, 0, 0, ticket);
      for (int cycles = 0; cycles < 200 && !done(ticket); cycles++) begin
        env.wait_cycles(1);
      end
      waited = !done(ticket);
      if (waited) begin
        cfg.qctl_ready_pct = 100;
      end
      expect_done(ticket, RES_OK, 60000, $sformatf("CREATE_CQ of CQ %0d", cq));
    end
    check(waited, "no CREATE_CQ waited for the held output");
    cfg.qctl_ready_pct = 100;
    env.wait_cycles(200);

    // more SQs, which wait for room themselves; no more commands are issued
    // while the output is held than the firmware FIFO takes
    for (int q = sq_first + 8; q < sq_first + 16; q++) begin
      env.fw.ledger.sq_cq[q] = 1;
      ops.push_back(OP_CREATE_SQ);
      sqids.push_back(q);
      cqids.push_back(1);
    end
    held(ops, sqids, cqids);
    for (int q = sq_first + 8; q < sq_first + 16; q++) begin
      queue_live[q] = 1'b1;
    end
    traffic(2000);

    // eight deletes while the output is held, then the rest
    ops.delete();
    sqids.delete();
    cqids.delete();
    for (int q = sq_first + 8; q < sq_first + 16; q++) begin
      ops.push_back(OP_DELETE_SQ);
      sqids.push_back(q);
      cqids.push_back(0);
    end
    held(ops, sqids, cqids);
    for (int q = sq_first; q < sq_first + made; q++) begin
      run_op(OP_DELETE_SQ, q, 0, 0, 0, RES_OK, 60000);
    end
    for (int q = sq_first; q < sq_first + 16; q++) begin
      queue_live[q] = 1'b0;
    end
    for (int c = cq_first; c <= cq; c++) begin
      run_op(OP_DELETE_CQ, 0, c, 0, 0, RES_OK);
    end
    traffic(1000);
    env.drain();
  endtask
endclass

function automatic sqs_test create_coverage_test(string name);
  string sources[$] = '{"cc_en", "nssr", "flr", "shn_normal", "shn_abrupt", "fatal", "rst_n"};
  foreach (sources[i]) begin
    if (name == {"reset_matrix_", sources[i]}) begin
      sqs_test_reset_matrix test = new(name, sources[i]);
      return test;
    end
  end
  if (name == "fetch_errors") begin
    sqs_test_fetch_errors test = new(name);
    return test;
  end
  if (name == "stale_insert") begin
    sqs_test_stale_insert test = new(name);
    return test;
  end
  if (name == "cancel_reuse") begin
    sqs_test_cancel_reuse test = new(name);
    return test;
  end
  if (name == "fw_results") begin
    sqs_test_fw_results test = new(name);
    return test;
  end
  if (name == "quiesce_stages") begin
    sqs_test_quiesce_stages test = new(name);
    return test;
  end
  if (name == "qctl_wait") begin
    sqs_test_qctl_wait test = new(name);
    return test;
  end
  return null;
endfunction
