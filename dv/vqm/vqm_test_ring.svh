// functions with unequal weights served in ring order whatever the fetch engine's readiness
class vqm_test_sched_ring_weighted extends vqm_test;
  localparam int GRANTS = 300;
  localparam int BACKLOG = 1200;
  localparam int REFILL = 600;
  localparam int SHOWN = 3;

  int gate_fn;
  int queue_of[int];
  int waiting[int];
  bit feeding;
  bit checking;

  int deficit[NUM_FN];
  int weight[NUM_FN];
  bit member[NUM_FN];
  int last_fn;
  int run_fn;
  int recent[$];

  string phase_name;
  int phase_start;
  int phase_fns[$];
  int out_of_turn_at;
  int ring_breaks;
  int short_grants;
  int peak_inflight;
  string first_out_of_turn;

  function new(string name);
    super.new(name);
    last_fn = -1;
  endfunction

  // The fetch engine drops most entries, whose slots then come back with the fetch return.
  // With every entry inserted, one insert per cycle into sqs_eru would fill the 1,024 slots
  // within some 130 grants and leave the later grants smaller than 8.
  virtual function void configure();
    cfg.read_weight = 0;
    cfg.write_weight = 0;
    cfg.none_weight = 1;
    cfg.fetch_axi = 1'b0;
    cfg.hw_gap_pct = 0;
    cfg.msix_pct = 0;
    cfg.db_batch = 4;
    cfg.drop_permille = 980;
  endfunction

  function bit positive_left();
    for (int f = 0; f < NUM_FN; f++) begin
      if (member[f] && deficit[f] > 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // weight times the smallest power of two that leaves every deficit positive
  function void new_round();
    int shift = 0;
    bit fits;
    do begin
      fits = 1'b1;
      for (int f = 0; f < NUM_FN; f++) begin
        if (member[f] && deficit[f] + (weight[f] << shift) <= 0) begin
          fits = 1'b0;
        end
      end
      shift += fits ? 0 : 1;
    end while (!fits);
    for (int f = 0; f < NUM_FN; f++) begin
      if (member[f]) begin
        deficit[f] += weight[f] << shift;
      end
    end
  endfunction

  function int next_member(int fn);
    for (int step = 1; step <= NUM_FN; step++) begin
      int f = (fn + step) % NUM_FN;
      if (member[f]) begin
        return f;
      end
    end
    return -1;
  endfunction

  // next function by the rule, -1 before the first grant
  function int next_turn(bit round);
    if (last_fn < 0) begin
      return -1;
    end
    if (!round && member[last_fn] && deficit[last_fn] > 0) begin
      return last_fn;
    end
    for (int step = 1; step <= NUM_FN; step++) begin
      int f = (last_fn + step) % NUM_FN;
      if (member[f] && deficit[f] > 0) begin
        return f;
      end
    end
    return -1;
  endfunction

  function string deficits();
    string text = "";
    for (int f = 0; f < NUM_FN; f++) begin
      if (member[f]) begin
        text = {text, $sformatf(" %0d:%0d", f, deficit[f])};
      end
    end
    return text;
  endfunction

  function string recent_fns();
    string text = "";
    foreach (recent[i]) begin
      text = {text, $sformatf(" %0d", recent[i])};
    end
    return text;
  endfunction

  // The reference holds exactly until the first grant out of turn, because its deficits
  // are those of the rule and not of the design from there on. The runs of grants must
  // follow the ring over the whole phase, since every round serves every member once.
  function void check_grant(int fn, int count);
    phase_fns.push_back(fn);
    if (count != sqs_vqm_pkg::GRANT_MAX) begin
      short_grants++;
    end

    if (fn != run_fn && run_fn >= 0 && fn != next_member(run_fn)) begin
      ring_breaks++;
      if (ring_breaks <= SHOWN) begin
        $display("sched_ring_weighted: %s, grant %0d starts a run of function %0d after %0d; functions before:%s",
                 phase_name, phase_fns.size(), fn, run_fn, recent_fns());
      end
    end
    run_fn = fn;

    if (out_of_turn_at == 0) begin
      bit round = !positive_left();
      int expected;
      if (round) begin
        new_round();
      end
      expected = next_turn(round);
      if (!member[fn] || (expected >= 0 && fn != expected)) begin
        out_of_turn_at = phase_fns.size();
        first_out_of_turn = $sformatf("grant %0d to function %0d, the rule gives %0d with deficits%s",
                                      out_of_turn_at, fn, expected, deficits());
        $display("sched_ring_weighted: %s, %s; functions before:%s", phase_name, first_out_of_turn, recent_fns());
      end else begin
        deficit[fn] -= count;
      end
    end
  endfunction

  // every grant on o_fetch, with the backlog of each member kept in place
  task watch();
    forever begin
      @(posedge env.vif.i_clk);
      if (env.vif.o_fetch_valid && env.vif.i_fetch_ready) begin
        int fn = env.vif.o_fetch_fn;
        int count = env.vif.o_fetch_count;
        if (waiting.exists(fn) && queue_of[fn] == env.vif.o_fetch_pq) begin
          waiting[fn] -= count;
        end
        if (checking) begin
          check_grant(fn, count);
        end
        last_fn = fn;
        recent.push_back(fn);
        if (recent.size() > 12) begin
          void'(recent.pop_front());
        end
      end
      if (checking) begin
        int held = 0;
        for (int f = 0; f < NUM_FN; f++) begin
          held += member[f] ? env.model.inflight[f] : 0;
        end
        peak_inflight = (held > peak_inflight) ? held : peak_inflight;
        foreach (waiting[f]) begin
          if (waiting[f] <= 0) begin
            sqs_tb_log::error($sformatf("%s: SQ of function %0d ran out of entries", phase_name, f));
            checking = 1'b0;
          end
        end
      end
      if (feeding) begin
        foreach (waiting[f]) begin
          if (waiting[f] < REFILL) begin
            waiting[f] += env.fn_hosts[f].submit(1, BACKLOG - waiting[f]);
          end
        end
      end
    end
  endtask

  function string runs();
    string text = "";
    int shown = 0;
    int i = 0;
    while (i < phase_fns.size() && shown < 24) begin
      int length = 1;
      while (i + length < phase_fns.size() && phase_fns[i+length] == phase_fns[i]) begin
        length++;
      end
      text = {text, $sformatf(" %0dx%0d", phase_fns[i], length)};
      shown++;
      i += length;
    end
    return text;
  endfunction

  // Every phase starts from empty SQs, so every deficit is 0. The members are held back by
  // a minimum of the spare VF that takes the whole pool until every SQ holds its backlog,
  // so that the shared term frees them in the same cycle.
  task phase(string label, int period, int ready_pct);
    int cycles = 0;
    bit empty;
    foreach (deficit[f]) begin
      deficit[f] = 0;
    end
    env.vfw.write_ok(fn_reg(gate_fn, FN_MIN), 32'(sqs_pkg::NUM_TAGS));
    feeding = 1'b1;
    forever begin
      bit filled = env.hw.idle();
      foreach (waiting[f]) begin
        filled &= waiting[f] >= REFILL;
      end
      if (filled) begin
        break;
      end
      env.wait_cycles(1);
    end
    env.wait_cycles(20);

    phase_name = label;
    phase_start = last_fn;
    run_fn = last_fn;
    phase_fns.delete();
    out_of_turn_at = 0;
    ring_breaks = 0;
    short_grants = 0;
    peak_inflight = 0;
    cfg.fetch_period = period;
    cfg.fetch_ready_pct = ready_pct;
    checking = 1'b1;
    env.vfw.write_ok(fn_reg(gate_fn, FN_MIN), 32'h0);
    while (phase_fns.size() < GRANTS && checking && cycles < 40 * GRANTS) begin
      env.wait_cycles(1);
      cycles++;
    end
    checking = 1'b0;
    feeding = 1'b0;
    $display("sched_ring_weighted: %s, after function %0d: %0d grants, first out of turn %0d, %0d runs off the ring",
             label, phase_start, phase_fns.size(), out_of_turn_at, ring_breaks);
    $display("sched_ring_weighted: %s: %0d grants under %0d entries, at most %0d slots held; runs (fn x grants):%s",
             label, short_grants, sqs_vqm_pkg::GRANT_MAX, peak_inflight, runs());
    if (phase_fns.size() < GRANTS) begin
      sqs_tb_log::error($sformatf("%s: %0d grants of %0d in %0d cycles", label, phase_fns.size(), GRANTS, cycles));
    end
    if (out_of_turn_at > 0) begin
      sqs_tb_log::error($sformatf("%s: %s", label, first_out_of_turn));
    end
    if (ring_breaks > 0) begin
      sqs_tb_log::error($sformatf("%s: %0d runs of grants out of ring order", label, ring_breaks));
    end

    // empty every SQ
    cfg.fetch_period = 0;
    cfg.fetch_ready_pct = 100;
    cycles = 0;
    do begin
      env.wait_cycles(1);
      cycles++;
      empty = 1'b1;
      foreach (waiting[f]) begin
        empty &= waiting[f] == 0;
      end
    end while (!empty && cycles < 20000);
    if (!empty) begin
      sqs_tb_log::error($sformatf("%s: the SQs did not empty", label));
    end
    env.wait_cycles(20);
  endtask

  task run_set(int fns[], int weights[]);
    string text = "";
    foreach (member[f]) begin
      member[f] = 1'b0;
      weight[f] = 0;
    end
    waiting.delete();
    foreach (fns[i]) begin
      member[fns[i]] = 1'b1;
      weight[fns[i]] = weights[i];
      waiting[fns[i]] = 0;
      text = {text, $sformatf(" %0d:%0d", fns[i], weights[i])};
      env.vfw.write_ok(fn_reg(fns[i], FN_WEIGHT), 32'(weights[i]));
    end
    $display("sched_ring_weighted: functions (fn:weight)%s", text);
    phase("fetch ready in every cycle", 1, 100);
    phase("fetch ready one cycle in 2", 2, 100);
    phase("fetch ready one cycle in 4", 4, 100);
    phase("fetch ready in 50% of the cycles at random", 0, 50);
    phase("fetch ready in 25% of the cycles at random", 0, 25);
    env.drain();
  endtask

  virtual task body();
    int set_a[] = '{2, 5, 7};
    int set_b[] = '{1, 3, 4, 6, 8};
    gate_fn = NUM_VF;
    if (NUM_VF < 9 || NUM_PQ < 17) begin
      sqs_tb_log::error("the test needs nine VFs and seventeen PQs");
      return;
    end
    bring_up(1);
    for (int f = 1; f <= 8; f++) begin
      setup_vf(f, 2);
    end
    for (int f = 1; f <= 8; f++) begin
      enable_vf(f);
      create_io(f, 1, 4095, 4095);
      queue_of[f] = env.model.base[f] + 1;
    end
    env.wait_cycles(20);

    fork
      watch();
    join_none
    run_set(set_a, '{1, 3, 2});
    run_set(set_b, '{4, 1, 2, 1, 3});
    drain();
  endtask
endclass
