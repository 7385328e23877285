// admin SQ granted ahead of backlogged I/O SQs of its function, I/O SQs in turn
class vqm_test_sched_admin_first extends vqm_test;
  localparam int IO_QUEUES = 3;
  localparam int IO_SQ_SIZE = 255;
  localparam int IO_CQ_SIZE = 511;
  localparam int ADMIN_SQ_SIZE = 63;
  localparam int ADMIN_CQ_SIZE = 255;
  localparam int DOORBELLS = 120;
  localparam int SHOWN = 3;

  int fn;
  int admin_pq;
  int size[NUM_PQ];
  int head[NUM_PQ];
  int tail[NUM_PQ];
  longint tail_taken[NUM_PQ];
  int choice_tail[NUM_PQ];
  longint choice_rung[NUM_PQ];
  longint granted[NUM_PQ];
  bit held;
  int last_io;

  // tail doorbells of the function on their way to the grants
  int db_pq[$];
  int db_tail[$];
  longint db_taken[$];
  int choice_pq[$];
  int choice_db_tail[$];
  longint choice_taken[$];

  int admin_doorbells;
  int admin_grants;
  int io_grants;
  int met_waiting;
  int admin_late;
  int turn_skipped;
  int late_before;
  int skipped_before;

  function new(string name);
    super.new(name);
    pf_asqs = ADMIN_SQ_SIZE;
    pf_acqs = ADMIN_CQ_SIZE;
    vf_asqs = ADMIN_SQ_SIZE;
    vf_acqs = ADMIN_CQ_SIZE;
    fn = -1;
  endfunction

  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.fetch_axi = 1'b0;
    cfg.hw_gap_pct = 0;
    cfg.msix_pct = 0;
    cfg.fetch_ready_pct = 50;
    // a CQ head waiting on o_cqh holds back the check of every doorbell behind it
    cfg.cqh_ready_pct = 100;
  endfunction

  function int waiting(int pq);
    return (tail[pq] - head[pq] + size[pq]) % size[pq];
  endfunction

  // entries that the choice of the SQ sees, as totals so that no ring is mixed
  function longint choice_waiting(int pq);
    return choice_rung[pq] - granted[pq];
  endfunction

  function int next_io(int pq);
    return (pq == admin_pq + IO_QUEUES) ? admin_pq + 1 : pq + 1;
  endfunction

  // A doorbell taken in cycle D is checked in D + 2. It sizes the grants first
  // offered from D + 5 on, and the admin SQ goes first from then. It takes part
  // in the choice among the I/O SQs from D + 7 on. Signals are read between
  // edges, so cycle is the one that the next rising edge ends.
  function void observe();
    longint cycle = env.cycle + 1;
    if (fn < 0) begin
      held = env.vif.o_fetch_valid && !env.vif.i_fetch_ready;
      return;
    end

    if (env.vif.i_hw_valid && env.vif.o_hw_ready && env.vif.i_hw_fn == fn && env.vif.i_hw_addr >= 'h1000
        && env.vif.i_hw_addr[2:0] == 3'b000 && (env.vif.i_hw_addr - 'h1000) / 8 <= IO_QUEUES) begin
      db_pq.push_back(admin_pq + int'((env.vif.i_hw_addr - 'h1000) / 8));
      db_tail.push_back(int'(env.vif.i_hw_data[15:0]));
      db_taken.push_back(cycle);
      choice_pq.push_back(db_pq[$]);
      choice_db_tail.push_back(db_tail[$]);
      choice_taken.push_back(cycle);
    end
    while (choice_taken.size() > 0 && choice_taken[0] + 7 <= cycle) begin
      int pq = choice_pq.pop_front();
      int value = choice_db_tail.pop_front();
      void'(choice_taken.pop_front());
      choice_rung[pq] += (value - choice_tail[pq] + size[pq]) % size[pq];
      choice_tail[pq] = value;
    end
    while (db_taken.size() > 0 && db_taken[0] + 5 <= cycle) begin
      int pq = db_pq.pop_front();
      longint taken = db_taken.pop_front();
      tail[pq] = db_tail.pop_front();
      tail_taken[pq] = taken;
      if (pq == admin_pq) begin
        admin_doorbells++;
        if (env.vif.o_fetch_valid && env.vif.o_fetch_fn == fn && env.vif.o_fetch_pq != admin_pq) begin
          met_waiting++;
        end
      end
    end

    if (env.vif.o_fetch_valid && !held && env.vif.o_fetch_fn == fn) begin
      grant(cycle);
    end
    held = env.vif.o_fetch_valid && !env.vif.i_fetch_ready;
  endfunction

  function void grant(longint cycle);
    int pq = env.vif.o_fetch_pq;
    int count = env.vif.o_fetch_count;
    if (pq < admin_pq || pq > admin_pq + IO_QUEUES) begin
      return;
    end
    if (pq == admin_pq) begin
      admin_grants++;
    end else begin
      io_grants++;
      if (waiting(admin_pq) > 0) begin
        admin_late++;
        if (admin_late - late_before <= SHOWN) begin
          sqs_tb_log::error($sformatf({"function %0d: grant of %0d entries for I/O PQ %0d first offered in cycle %0d ",
                                       "while admin PQ %0d has %0d entries not granted, its tail doorbell taken in ",
                                       "cycle %0d"}, fn, count, pq, cycle, admin_pq, waiting(admin_pq),
                                      tail_taken[admin_pq]));
        end
      end
      if (last_io >= 0) begin
        for (int s = next_io(last_io); s != pq; s = next_io(s)) begin
          if (choice_waiting(s) > 0) begin
            turn_skipped++;
            if (turn_skipped - skipped_before <= SHOWN) begin
              sqs_tb_log::error($sformatf({"function %0d: grant for PQ %0d first offered in cycle %0d after a grant ",
                                           "for PQ %0d passes over PQ %0d with %0d entries not granted, its tail ",
                                           "doorbell taken in cycle %0d"}, fn, pq, cycle, last_io, s,
                                          choice_waiting(s), tail_taken[s]));
            end
          end
        end
      end
      last_io = pq;
    end
    head[pq] = (int'(env.vif.o_fetch_first) + count) % size[pq];
    granted[pq] += count;
  endfunction

  task monitor();
    forever begin
      @(negedge env.vif.i_clk);
      observe();
    end
  endtask

  // a burst on every I/O SQ with one or two admin tail doorbells inside it
  task round(vqm_fn_host host, output int rung);
    int fill[IO_QUEUES + 1];
    int longest = 0;
    int cycles = 0;
    bit fits = 1'b0;
    rung = 0;
    for (int v = 1; v <= IO_QUEUES; v++) begin
      fill[v] = rng.percent(75) ? rng.range(48, IO_SQ_SIZE) : rng.range(1, 47);
      longest = (fill[v] > longest) ? fill[v] : longest;
    end
    while (!fits && cycles < 20000) begin
      fits = 1'b1;
      for (int v = 1; v <= IO_QUEUES; v++) begin
        fits &= host.qp[v].inflight.num() + fill[v] <= IO_SQ_SIZE;
      end
      env.wait_cycles(1);
      cycles++;
    end
    if (!fits) begin
      sqs_tb_log::error($sformatf("function %0d: I/O SQs without room for a round after %0d cycles", fn, cycles));
    end
    for (int v = 1; v <= IO_QUEUES; v++) begin
      void'(host.submit(v, fill[v]));
    end
    env.wait_cycles(8 + rng.range(0, longest / 2));

    repeat (rng.range(1, 2)) begin
      int entries = rng.range(1, 40);
      int room = ADMIN_SQ_SIZE - host.qp[0].inflight.num();
      entries = (entries > room) ? room : entries;
      if (entries > 0) begin
        if (host.submit(0, entries) != entries) begin
          sqs_tb_log::error($sformatf("function %0d: admin SQ took fewer than %0d entries", fn, entries));
        end
        rung++;
      end
      env.wait_cycles(rng.range(1, 24));
    end
  endtask

  task run_phase(int function_number);
    vqm_fn_host host = env.fn_hosts[function_number];
    int start_met = met_waiting;
    int start_doorbells = admin_doorbells;
    int start_admin = admin_grants;
    int start_io = io_grants;
    int rung = 0;
    int rounds = 0;

    admin_pq = env.model.base[function_number];
    size[admin_pq] = ADMIN_SQ_SIZE + 1;
    for (int v = 1; v <= IO_QUEUES; v++) begin
      size[admin_pq + v] = IO_SQ_SIZE + 1;
    end
    for (int v = 0; v <= IO_QUEUES; v++) begin
      head[admin_pq + v] = host.qp[v].sq_tail;
      tail[admin_pq + v] = host.qp[v].sq_tail;
      tail_taken[admin_pq + v] = 0;
      choice_tail[admin_pq + v] = host.qp[v].sq_tail;
      choice_rung[admin_pq + v] = 0;
      granted[admin_pq + v] = 0;
    end
    last_io = -1;
    late_before = admin_late;
    skipped_before = turn_skipped;
    fn = function_number;

    while (rung < DOORBELLS && rounds < 4 * DOORBELLS) begin
      int count;
      round(host, count);
      rung += count;
      rounds++;
    end
    drain();
    fn = -1;
    db_pq.delete();
    db_tail.delete();
    db_taken.delete();
    choice_pq.delete();
    choice_db_tail.delete();
    choice_taken.delete();

    $display("%s", $sformatf({"sched_admin_first: function %0d, %0d rounds, %0d admin doorbells (%0d met a waiting ",
                              "I/O grant), %0d admin and %0d I/O grants, %0d I/O grants ahead of the admin SQ, %0d ",
                              "turns passed over"}, function_number, rounds, admin_doorbells - start_doorbells,
                             met_waiting - start_met, admin_grants - start_admin, io_grants - start_io,
                             admin_late - late_before, turn_skipped - skipped_before));
    if (admin_doorbells - start_doorbells != rung || rung < DOORBELLS) begin
      sqs_tb_log::error($sformatf("function %0d: %0d admin tail doorbells seen, %0d rung, %0d wanted",
                                  function_number, admin_doorbells - start_doorbells, rung, DOORBELLS));
    end
    if (admin_late - late_before > SHOWN) begin
      sqs_tb_log::error($sformatf("function %0d: %0d I/O grants first offered ahead of the admin SQ",
                                  function_number, admin_late - late_before));
    end
    if (turn_skipped - skipped_before > SHOWN) begin
      sqs_tb_log::error($sformatf("function %0d: %0d I/O SQ turns passed over", function_number,
                                  turn_skipped - skipped_before));
    end
    if (met_waiting - start_met < DOORBELLS / 4) begin
      sqs_tb_log::error($sformatf("function %0d: only %0d admin doorbells met a waiting I/O grant",
                                  function_number, met_waiting - start_met));
    end
  endtask

  virtual task body();
    if (NUM_PQ < 12 || NUM_TAGS < 1024 || NUM_VF < 1) begin
      sqs_tb_log::error("the test needs twelve PQs, 1,024 tags and one VF");
      return;
    end
    fork
      monitor();
    join_none
    bring_up(8);
    setup_vf(1, IO_QUEUES + 1);
    enable_vf(1);
    for (int f = 0; f <= 1; f++) begin
      for (int v = 1; v <= IO_QUEUES; v++) begin
        create_io(f, v, IO_SQ_SIZE, IO_CQ_SIZE);
      end
    end

    run_phase(1);
    run_phase(0);
  endtask
endclass
