// RESET_ENGINE on WR0 met by a controller reset, or by an abrupt shutdown and then a
// controller reset, once for every offset from the command's push
class sqs_test_review2_takeover extends sqs_test_directed;
  localparam int SLACK = 4;

  string kind;
  bit busy;
  int pause;
  int offsets;
  int linger;

  // step of one offset, in cycles of the probe
  longint taken;
  longint started;
  longint released;
  longint rearmed;
  bit reset_seen;
  bit erst_at_start;
  bit erst_after_start;

  function new(string name, string kind, bit busy, int pause, int linger = 0);
    super.new(name);
    this.kind = kind;
    this.busy = busy;
    this.pause = pause;
    this.linger = linger;
    offsets = busy ? 48 : 28;
  endfunction

  virtual function void configure();
    cfg.none_weight = 0;
    cfg.desc_max = 2;
    cfg.burst_max = 3;
    num_queues = (NUM_IOQ < 2) ? NUM_IOQ : 2;
    num_cqs = num_queues;
  endfunction

  function bit reset_write();
    return vif.i_hreg_valid && vif.o_hreg_ready && vif.i_hreg_addr == HREG_CC
        && (kind == "abrupt" ? vif.i_hreg_data[15:14] == 2'b10 : !vif.i_hreg_data[0]);
  endfunction

  // one cycle of the handshakes of engine e, from the command's push to CSTS.RDY falling
  function void watch(int e, bit flr_sent);
    longint cycle = now();
    if (taken < 0 && vif.o_qsc_req[e] === 1'b1) begin
      taken = cycle - 1;
    end
    if (started < 0 && (kind == "flr" ? flr_sent && vif.o_hreg_ready === 1'b0 : reset_write())) begin
      started = (kind == "flr") ? cycle - 1 : cycle;
      erst_at_start = vif.o_erst_req[e];
    end
    if (started >= 0 && cycle == started + 1) begin
      erst_after_start = vif.o_erst_req[e];
    end
    if (vif.i_erst_done[e] === 1'b1 && started < 0) begin
      reset_seen = 1'b1;
    end
    if (released < 0 && reset_seen && vif.o_qsc_req[e] === 1'b0 && vif.o_erst_req[e] === 1'b0
        && vif.i_qsc_ack[e] === 1'b0 && vif.i_erst_done[e] === 1'b0) begin
      released = cycle;
    end
    if (started >= 0 && cycle > started + 1 && vif.o_erst_req[e] === 1'b1) begin
      rearmed = cycle;
    end
  endfunction

  virtual task body();
    int d = data_engine(1'b1, 0);
    int e = d + 1;

    start();
    bring_up();
    create_queues();
    env.fetch.generate_on = busy;
    env.fetch.linger = linger;
    env.cqp.linger = linger;
    foreach (env.engines[i]) begin
      env.engines[i].linger = linger;
    end

    for (int delay = 0; delay < offsets; delay++) begin
      int ticket;
      bit flr_sent = 1'b0;
      fw_done_t entry;

      if (busy) begin
        traffic(300);
      end
      taken = -1;
      started = -1;
      released = -1;
      rearmed = -1;
      reset_seen = 1'b0;
      erst_at_start = 1'b0;
      erst_after_start = 1'b0;

      issue(OP_RESET_ENGINE, 0, 0, d, 0, ticket);
      for (int cycles = 0; cycles < delay; cycles++) begin
        env.wait_cycles(1);
        watch(e, flr_sent);
      end
      case (kind)
        "flr": begin
          fork
            env.pcie.flr();
          join_none
          flr_sent = 1'b1;
        end
        "abrupt": void'(env.pcie.post(HREG_CC, (env.pcie.cc & ~32'h0000_c000) | 32'h0000_8001));
        default:  void'(env.pcie.post(HREG_CC, env.pcie.cc & ~32'h1));
      endcase

      // an abrupt shutdown holds the engine reset until CC.EN falls
      if (kind == "abrupt") begin
        for (int cycles = 0; cycles < 5000 && vif.o_csts_shst !== 2'b10; cycles++) begin
          env.wait_cycles(1);
          watch(e, flr_sent);
        end
        check(vif.o_csts_shst === 2'b10, "abrupt shutdown not complete");
        env.wait_cycles(50);
        void'(env.pcie.post(HREG_CC, env.pcie.cc & ~32'h1));
      end
      for (int cycles = 0; cycles < 20000 && vif.o_csts_rdy !== 1'b0; cycles++) begin
        env.wait_cycles(1);
        watch(e, flr_sent);
      end
      check(vif.o_csts_rdy === 1'b0, $sformatf("offset %0d: CSTS.RDY did not fall", delay));
      await(ticket, 4000, entry);
      $display("offset %0d: taken %0d, %s at %0d, engine released %0d, reset again %0d, result %0d",
               delay, taken, kind, started, released, rearmed, entry.result);

      // the outcome follows the phase the reset found the engine in
      if (started < 0) begin
        check(1'b0, $sformatf("offset %0d: the %s was not seen", delay, kind));
      end else if (kind == "abrupt") begin
        // an engine that lowers its last acknowledge at the edge of the write may end either way
        if (released >= 0 && released < started) begin
          check(entry.result == RES_OK, $sformatf(
                "offset %0d: RESET_ENGINE released its engine %0d cycles before the abrupt shutdown, result %0d",
                delay, started - released, entry.result));
        end else if (released < 0 || released > started) begin
          check(entry.result == RES_FLUSHED, $sformatf(
                "offset %0d: RESET_ENGINE still running at the abrupt shutdown ended with result %0d",
                delay, entry.result));
        end else begin
          check(entry.result == RES_OK || entry.result == RES_FLUSHED, $sformatf(
                "offset %0d: RESET_ENGINE released its engine at the abrupt shutdown, result %0d",
                delay, entry.result));
        end
      end else if (released >= 0 && released + SLACK < started) begin
        check(entry.result == RES_OK, $sformatf(
              "offset %0d: RESET_ENGINE released its engine %0d cycles before the %s, result %0d",
              delay,
              started - released,
              kind,
              entry.result
              ));
      end else if (released < 0 || released >= started) begin
        check(entry.result == RES_FLUSHED, $sformatf(
              "offset %0d: RESET_ENGINE still running at the %s ended with result %0d",
              delay,
              kind,
              entry.result
              ));
      end
      if (kind != "abrupt") begin
        check(!erst_at_start || !erst_after_start, $sformatf(
              "offset %0d: engine reset request still high the cycle after the %s", delay, kind));
      end
      check(rearmed > started, $sformatf(
            "offset %0d: engine %0d not reset in the controller reset", delay, e));

      if (kind == "flr") begin
        wait (vif.o_flr_ack === 1'b0);
      end
      env.wait_cycles(1);
      ctrl_resets++;
      env.wait_cycles(pause);
      enable();
      create_queues();
    end
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// deletes while the CQ post engine takes completions slowly, so that the SQ's last
// completions wait in the completion buffers when its list empties
class sqs_test_review2_delete_cqe extends sqs_test_directed;
  localparam int ROUNDS = 24;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.none_weight = 2;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.rd_latency = 40;
    cfg.fetch_pct = 40;
    cfg.sq_depth = 8;
    num_queues = (NUM_IOQ < 2) ? NUM_IOQ : 2;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    int q = 1;
    start();
    bring_up();
    create_queues();
    for (int round = 0; round < ROUNDS; round++) begin
      int ticket;
      longint issued;
      longint written = -1;
      fw_done_t entry;

      cfg.cqe_ready_pct = 100;
      traffic(400 + 7 * round);
      cfg.cqe_ready_pct = 2 + round % 6;
      issue(OP_DELETE_SQ, q, 0, 0, 0, ticket);
      issued = now();
      await(ticket, 60000, entry);
      foreach (probe.fw_irq_rise[i]) begin
        if (written < 0 && probe.fw_irq_rise[i] > issued) written = probe.fw_irq_rise[i];
      end
      $display(
          "round %0d: delete issued %0d, done entry seen %0d, last completion of SQ %0d at %0d",
          round, issued, written, q, probe.last_cqe_sq[q]);
      check(entry.result == RES_OK, $sformatf(
            "round %0d: DELETE_SQ ended with %0d", round, entry.result));
      check(written > probe.last_cqe_sq[q], $sformatf(
            "round %0d: delete done entry at %0d, SQ %0d completion taken at %0d",
            round,
            written,
            q,
            probe.last_cqe_sq[q]
            ));
      cfg.cqe_ready_pct = 100;
      env.fw.create_queue(q, cq_of(q), 1'b0);
    end
    traffic(1000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

// normal shutdowns while the CQ post engine takes completions slowly, so that the last
// completions wait in the completion buffers when the table empties
class sqs_test_review2_shutdown_cqe extends sqs_test_directed;
  localparam int ROUNDS = 8;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    cfg.none_weight = 2;
    cfg.desc_max = 1;
    cfg.burst_max = 1;
    cfg.rd_latency = 40;
    cfg.fetch_pct = 40;
    cfg.sq_depth = 8;
    cfg.aer = 1'b0;
    num_queues = (NUM_IOQ < 2) ? NUM_IOQ : 2;
    num_cqs = num_queues;
  endfunction

  virtual task body();
    start();
    bring_up();
    create_queues();
    for (int round = 0; round < ROUNDS; round++) begin
      longint last_cqe = -1;
      longint last_b = -1;

      cfg.cqe_ready_pct = 100;
      traffic(400 + 13 * round);
      cfg.cqe_ready_pct = 2 + round % 6;
      env.pcie.shutdown(1'b0);
      for (int cycles = 0; cycles < 60000 && vif.o_csts_shst !== 2'b10; cycles++) begin
        env.wait_cycles(1);
      end
      settle();
      foreach (probe.last_cqe_sq[s]) begin
        if (probe.last_cqe_sq[s] > last_cqe) last_cqe = probe.last_cqe_sq[s];
      end
      foreach (probe.last_b_cq[c]) begin
        if (probe.last_b_cq[c] > last_b) last_b = probe.last_b_cq[c];
      end
      $display("round %0d: shutdown complete %0d, last completion %0d, last CQ write response %0d",
               round, probe.shst_done_at, last_cqe, last_b);
      check(vif.o_csts_shst === 2'b10, $sformatf("round %0d: shutdown not complete", round));
      check(probe.shst_done_at > last_cqe && probe.shst_done_at > last_b, $sformatf(
            "round %0d: SHST complete at %0d, completion taken at %0d, CQ write response at %0d",
            round,
            probe.shst_done_at,
            last_cqe,
            last_b
            ));
      cfg.cqe_ready_pct = 100;
      recover();
    end
    traffic(1000);
    env.drain();
    expect_abort_count(name);
  endtask
endclass

function automatic sqs_test create_review2_test(string name);
  case (name)
    "review2_takeover_cc_en": begin
      sqs_test_review2_takeover test = new(name, "cc_en", 1'b0, 10);
      return test;
    end
    "review2_takeover_flr": begin
      sqs_test_review2_takeover test = new(name, "flr", 1'b0, 10);
      return test;
    end
    // every engine holds its acknowledges a while after the requests fall
    "review2_takeover_linger": begin
      sqs_test_review2_takeover test = new(name, "cc_en", 1'b0, 10, 6);
      return test;
    end
    "review2_takeover_abrupt_linger": begin
      sqs_test_review2_takeover test = new(name, "abrupt", 1'b0, 10, 6);
      return test;
    end
    "review2_takeover_abrupt": begin
      sqs_test_review2_takeover test = new(name, "abrupt", 1'b0, 10);
      return test;
    end
    // the pause keeps each run past the reference model's window for late requests
    "review2_takeover_busy": begin
      sqs_test_review2_takeover test = new(name, "cc_en", 1'b1, 1200);
      return test;
    end
    "review2_takeover_reuse": begin
      sqs_test_review2_takeover test = new(name, "cc_en", 1'b1, 10);
      return test;
    end
    "review2_delete_cqe": begin
      sqs_test_review2_delete_cqe test = new(name);
      return test;
    end
    "review2_shutdown_cqe": begin
      sqs_test_review2_shutdown_cqe test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
