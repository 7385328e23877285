module tb_sqs_vqm_map;
  import sqs_vqm_pkg::*;

  localparam int RANDOM_WRITES = 4000;
  localparam int TIMEOUT = 50;
  localparam int SETTLE = 4;
  localparam int FIELD_MAX = 255;

  typedef struct {
    bit online;
    int base;
    int count;
    int min;
    int cap;
    int weight;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic cfg_valid = 1'b0;
  logic [FN_W-1:0] cfg_fn = '0;
  cfg_field_e cfg_field = CFG_ONLINE;
  logic [31:0] cfg_data = '0;
  logic cfg_done;
  logic cfg_err;
  logic [NUM_FN-1:0] fn_quiet = '1;
  logic all_offline = 1'b0;

  logic [NUM_FN-1:0] fn_online;
  logic [NUM_FN-1:0][PQ_W-1:0] fn_base;
  logic [NUM_FN-1:0][PQ_CNT_W-1:0] fn_count;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_min;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_cap;
  logic [NUM_FN-1:0][WEIGHT_W-1:0] fn_weight;
  logic [NUM_PQ-1:0][FN_W-1:0] pq_owner;
  logic [NUM_PQ-1:0] pq_owned;
  logic [NUM_PQ-1:0] contain_mask;

  sqs_vqm_map dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg_valid   (cfg_valid),
      .i_cfg_fn      (cfg_fn),
      .i_cfg_field   (cfg_field),
      .i_cfg_data    (cfg_data),
      .o_cfg_done    (cfg_done),
      .o_cfg_err     (cfg_err),
      .i_fn_quiet    (fn_quiet),
      .i_all_offline (all_offline),
      .o_fn_online   (fn_online),
      .o_fn_base     (fn_base),
      .o_fn_count    (fn_count),
      .o_fn_min      (fn_min),
      .o_fn_cap      (fn_cap),
      .o_fn_weight   (fn_weight),
      .o_pq_owner    (pq_owner),
      .o_pq_owned    (pq_owned),
      .o_contain_mask(contain_mask)
  );

  always #5 clk = ~clk;

  // reference model
  entry_t model[NUM_FN];
  entry_t written;
  bit pending = 1'b0;
  bit refuse = 1'b0;
  int pending_fn = 0;

  // environment
  int cycle = 0;
  int changed = 0;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  int accepted[5];
  int refused[5];
  bit reset_before = 1'b0;
  bit reset_two_before = 1'b0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) begin
        $error("%s at cycle %0d", what, cycle);
      end
    end
  endfunction

  function automatic void model_reset();
    for (int fn = 0; fn < NUM_FN; fn++) begin
      model[fn] = '{fn == 0, 0, (fn == 0) ? NUM_PQ : 0, 0, NUM_TAGS, 1};
    end
    pending = 1'b0;
  endfunction

  function automatic bit overlaps(int fn, int base, int count);
    for (int other = 0; other < NUM_FN; other++) begin
      if (other != fn && model[other].count > 0 && count > 0
          && base < model[other].base + model[other].count
          && model[other].base < base + count) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int min_sum(int except);
    int sum = 0;
    for (int fn = 0; fn < NUM_FN; fn++) begin
      if (fn != except) begin
        sum += model[fn].min;
      end
    end
    return sum;
  endfunction

  // the entry after a write, and whether the checks refuse it
  // a vf that is online is never quiet, whatever the quiet input says
  function automatic bit refused_by_model(int fn, cfg_field_e field, logic [31:0] data,
                                          output entry_t after);
    longint value;
    bit quiet;
    after = model[fn];
    quiet = fn_quiet[fn] && (fn == 0 || !model[fn].online);
    value = longint'(data);
    case (field)
      CFG_ONLINE: begin
        if (fn != 0) begin
          after.online = data[0];
        end
        return 1'b0;
      end
      CFG_RANGE: begin
        int base;
        int count;
        base  = int'(data[7:0]);
        count = int'(data[23:16]);
        if (!quiet) begin
          return 1'b1;
        end
        if (fn == 0 ? base != 0 : count != 0 && base == 0) begin
          return 1'b1;
        end
        if (count != 0 && (base + count > NUM_PQ || overlaps(fn, base, count))) begin
          return 1'b1;
        end
        after.base  = (count == 0) ? 0 : base;
        after.count = count;
        return 1'b0;
      end
      CFG_MIN: begin
        if (!quiet || value > longint'(model[fn].cap) || longint'(min_sum(
                fn
            )) + value > longint'(NUM_TAGS)) begin
          return 1'b1;
        end
        after.min = int'(value);
        return 1'b0;
      end
      CFG_CAP: begin
        if (!quiet || value < longint'(model[fn].min) || value > longint'(NUM_TAGS)) begin
          return 1'b1;
        end
        after.cap = int'(value);
        return 1'b0;
      end
      default: begin
        if (data[7:0] == '0) begin
          return 1'b1;
        end
        after.weight = int'(data[7:0]);
        return 1'b0;
      end
    endcase
  endfunction

  function automatic bit entry_equal(int fn, entry_t entry);
    return fn_online[fn] == entry.online && int'(fn_base[fn]) == entry.base
        && int'(fn_count[fn]) == entry.count && int'(fn_min[fn]) == entry.min
        && int'(fn_cap[fn]) == entry.cap && int'(fn_weight[fn]) == entry.weight;
  endfunction

  function automatic string entry_text(entry_t entry);
    return $sformatf(
        "online %0d range %0d+%0d min %0d cap %0d weight %0d",
        entry.online,
        entry.base,
        entry.count,
        entry.min,
        entry.cap,
        entry.weight
    );
  endfunction

  function automatic string port_text(int fn);
    return $sformatf(
        "online %0d range %0d+%0d min %0d cap %0d weight %0d",
        fn_online[fn],
        fn_base[fn],
        fn_count[fn],
        fn_min[fn],
        fn_cap[fn],
        fn_weight[fn]
    );
  endfunction

  // the table every cycle, the written entry either way until its done
  function automatic void check_table();
    for (int fn = 0; fn < NUM_FN; fn++) begin
      bit ok;
      ok = entry_equal(fn, model[fn]);
      if (pending && fn == pending_fn && !refuse) begin
        ok |= entry_equal(fn, written);
      end
      check(ok, $sformatf("fn %0d %s, model %s", fn, port_text(fn), entry_text(model[fn])));
    end
  endfunction

  // owners from the ranges, some cycles after a change
  function automatic void check_owners();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      int owner = -1;
      for (int fn = 0; fn < NUM_FN; fn++) begin
        if (pq >= model[fn].base && pq < model[fn].base + model[fn].count) begin
          check(owner < 0, $sformatf("model: pq %0d in two ranges", pq));
          owner = fn;
        end
      end
      check(pq_owned[pq] == (owner >= 0), $sformatf(
            "pq %0d owned %0d, model owner %0d", pq, pq_owned[pq], owner));
      if (owner >= 0) begin
        check(int'(pq_owner[pq]) == owner, $sformatf(
              "pq %0d owner %0d, model %0d", pq, pq_owner[pq], owner));
      end
      check(contain_mask[pq] == (owner > 0), $sformatf(
            "pq %0d containment %0d, model owner %0d", pq, contain_mask[pq], owner));
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (reset_before || reset_two_before) begin
      check(!cfg_done, "cfg_done high after an edge with i_rst_n low or the first high");
    end
    reset_two_before = reset_before;
    reset_before = !rst_n;
    if (!rst_n) begin
      model_reset();
      changed = cycle;
    end else begin
      check(!cfg_done || cfg_valid, "cfg_done without a write");
      check_table();
      if (cycle - changed > SETTLE && !(pending && !refuse)) begin
        check_owners();
      end
      if (cfg_done && pending) begin
        check(cfg_err == refuse, $sformatf(
              "fn %0d write %s, model %s",
              pending_fn,
              cfg_err ? "refused" : "taken",
              refuse ? "refuses it" : "takes it"
              ));
        if (!refuse) begin
          if (written.base != model[pending_fn].base || written.count != model[pending_fn].count)
              begin
            changed = cycle;
          end
          model[pending_fn] = written;
        end
        pending = 1'b0;
      end
      if (all_offline) begin
        for (int fn = 1; fn < NUM_FN; fn++) begin
          model[fn].online = 1'b0;
        end
      end
    end
  end

  // one function table write, held until its done, and two idle cycles as
  // between two APB accesses
  task automatic cfg_write(int fn, cfg_field_e field, logic [31:0] data);
    int waited = 0;
    @(posedge clk);
    refuse = refused_by_model(fn, field, data, written);
    pending_fn = fn;
    pending = 1'b1;
    if (refuse) begin
      refused[int'(field)]++;
    end else begin
      accepted[int'(field)]++;
    end
    cfg_valid <= 1'b1;
    cfg_fn <= FN_W'(fn);
    cfg_field <= field;
    cfg_data <= data;
    do begin
      @(posedge clk);
      waited++;
    end while (!cfg_done && waited < TIMEOUT);
    check(waited < TIMEOUT, $sformatf("fn %0d %s write never done", fn, field.name()));
    cfg_valid <= 1'b0;
    cfg_data  <= $urandom();
    @(posedge clk);
  endtask

  task automatic expect_write(int fn, cfg_field_e field, logic [31:0] data, bit refusal,
                              string what);
    cfg_write(fn, field, data);
    check(refuse == refusal, {"model disagrees: ", what});
  endtask

  function automatic logic [31:0] range(int base, int count);
    return {8'h00, 8'(count), 8'h00, 8'(base)};
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic test_reset();
    idle(3);
    rst_n <= 1'b1;
    idle(SETTLE + 2);
    check(fn_online[0] && fn_online[NUM_FN-1:1] == '0, "online after reset");
    check(int'(fn_count[0]) == NUM_PQ && fn_base[0] == '0, "PF range after reset");
    check(contain_mask == '0 && pq_owned == '1, "owners after reset");
  endtask

  // ranges: one pq for each vf from the top, the pf keeps the rest
  task automatic test_ranges();
    int top;
    int vf_base;
    top = NUM_PQ - NUM_VF;
    vf_base = top;

    // pf first, as the pool is its own after reset
    expect_write(0, CFG_RANGE, range(1, NUM_PQ - 1), 1'b1, "PF base 1");
    expect_write(0, CFG_RANGE, range(0, NUM_PQ + 1), 1'b1, "PF range past the end");
    expect_write(1, CFG_RANGE, range(1, 1), 1'b1, "VF range over the PF's");
    fn_quiet[0] <= 1'b0;
    expect_write(0, CFG_RANGE, range(0, top), 1'b1, "PF not quiet");
    fn_quiet[0] <= 1'b1;
    expect_write(0, CFG_RANGE, range(0, top), 1'b0, "PF shrunk");

    // vf ranges against the end, base 0 and the field widths
    expect_write(1, CFG_RANGE, range(0, 1), 1'b1, "VF base 0");
    expect_write(1, CFG_RANGE, range(FIELD_MAX, 2), 1'b1, "VF range past the end of the field");
    expect_write(1, CFG_RANGE, range(top, FIELD_MAX), 1'b1, "VF count past the end");
    expect_write(1, CFG_RANGE, range(NUM_PQ, 1), 1'b1, "VF base at the end");
    expect_write(1, CFG_RANGE, {8'hff, 8'h01, 8'hff, 8'h00}, 1'b1, "VF base 0 with other bits");
    expect_write(1, CFG_RANGE, range(FIELD_MAX, 0), 1'b0, "VF count 0 with any base");
    idle(1);
    check(fn_base[1] == '0 && fn_count[1] == '0, "VF range of count 0 reads back base 0");
    fn_quiet[1] <= 1'b0;
    expect_write(1, CFG_RANGE, range(top, NUM_VF), 1'b1, "VF not quiet");
    fn_quiet[1] <= 1'b1;
    expect_write(1, CFG_RANGE, {8'hff, 8'(NUM_VF), 8'hff, 8'(top)}, 1'b0,
                 "VF range ending at the last PQ");
    expect_write(1, CFG_RANGE, range(top, 1), 1'b0, "VF range shrunk over its own");

    // one pq each, against every neighbour
    for (int fn = 2; fn <= NUM_VF; fn++) begin
      vf_base++;
      expect_write(fn, CFG_RANGE, range(vf_base - 1, 1), 1'b1, "VF range over the one before");
      expect_write(fn, CFG_RANGE, range(vf_base - 1, 2), 1'b1, "VF range reaching back");
      expect_write(fn, CFG_RANGE, range(vf_base, 1), 1'b0, "VF range next to the one before");
    end
    if (NUM_VF > 1) begin
      expect_write(1, CFG_RANGE, range(top, 2), 1'b1, "VF range into the one after");
      expect_write(1, CFG_RANGE, range(top - 1, 2), 1'b1, "VF range into the PF's");
      expect_write(NUM_VF, CFG_RANGE, range(top, NUM_VF), 1'b1, "VF range over every other");
      expect_write(2, CFG_RANGE, range(top + 1, 1), 1'b0, "VF range rewritten in place");
    end
    idle(SETTLE + 1);
    for (int fn = 1; fn <= NUM_VF; fn++) begin
      check(int'(fn_base[fn]) == top + fn - 1 && fn_count[fn] == 1, $sformatf(
            "fn %0d range %0d+%0d", fn, fn_base[fn], fn_count[fn]));
    end
    check(contain_mask == {NUM_VF'('1), (NUM_PQ - NUM_VF)'(0)}, "containment of every VF PQ");

    // a vf emptied, the pf refused over the next vf, and the first back
    if (NUM_VF > 1) begin
      expect_write(NUM_VF, CFG_RANGE, range(1, 0), 1'b0, "last VF emptied");
      idle(SETTLE + 1);
      check(!pq_owned[NUM_PQ-1] && !contain_mask[NUM_PQ-1], "emptied VF still owns its PQ");
      expect_write(0, CFG_RANGE, range(0, top + 1), 1'b1, "PF range over a VF");
      expect_write(NUM_VF, CFG_RANGE, range(NUM_PQ - 1, 1), 1'b0, "last VF back");
    end
  endtask

  task automatic test_slots();
    int share;
    share = NUM_TAGS / NUM_FN;

    // caps first, then minimums up to the whole pool
    expect_write(0, CFG_CAP, NUM_TAGS + 1, 1'b1, "cap above NUM_TAGS");
    expect_write(0, CFG_CAP, 32'hffff_ffff, 1'b1, "cap of every bit");
    expect_write(0, CFG_CAP, 1 << SLOT_W, 1'b1, "cap wider than its field");
    expect_write(0, CFG_CAP, NUM_TAGS, 1'b0, "cap at NUM_TAGS");
    expect_write(1, CFG_CAP, share, 1'b0, "VF cap");
    expect_write(1, CFG_MIN, share + 1, 1'b1, "minimum above the cap");
    expect_write(1, CFG_MIN, (1 << SLOT_W) + 1, 1'b1, "minimum wider than its field");
    expect_write(1, CFG_MIN, share, 1'b0, "minimum at the cap");
    expect_write(1, CFG_CAP, share - 1, 1'b1, "cap below the minimum");
    expect_write(1, CFG_CAP, share, 1'b0, "cap at the minimum");
    fn_quiet[1] <= 1'b0;
    expect_write(1, CFG_MIN, 0, 1'b1, "minimum while not quiet");
    expect_write(1, CFG_CAP, NUM_TAGS, 1'b1, "cap while not quiet");
    fn_quiet[1] <= 1'b1;
    expect_write(0, CFG_MIN, NUM_TAGS - share + 1, 1'b1, "minimums over NUM_TAGS");
    expect_write(0, CFG_MIN, NUM_TAGS - share, 1'b0, "minimums at NUM_TAGS");
    expect_write(0, CFG_CAP, NUM_TAGS - share - 1, 1'b1, "PF cap below its minimum");
    if (NUM_VF > 1) begin
      expect_write(2, CFG_MIN, 1, 1'b1, "one slot over NUM_TAGS");
    end
    expect_write(0, CFG_MIN, 0, 1'b0, "PF minimum back to 0");
    if (NUM_VF > 1) begin
      expect_write(2, CFG_MIN, 1, 1'b0, "one slot of the pool");
    end

    // weights at any time
    fn_quiet[1] <= 1'b0;
    expect_write(1, CFG_WEIGHT, 0, 1'b1, "weight 0");
    expect_write(1, CFG_WEIGHT, 32'h100, 1'b1, "weight field 0");
    expect_write(1, CFG_WEIGHT, 255, 1'b0, "weight 255 while not quiet");
    expect_write(1, CFG_WEIGHT, 32'h0000_0107, 1'b0, "weight with bits above its field");
    fn_quiet[1] <= 1'b1;
    expect_write(0, CFG_WEIGHT, 1, 1'b0, "PF weight");
  endtask

  task automatic test_online();
    fn_quiet <= '0;
    for (int fn = 1; fn <= NUM_VF; fn++) begin
      expect_write(fn, CFG_ONLINE, 32'h1 + 2 * fn, 1'b0, "VF online while not quiet");
    end
    expect_write(0, CFG_ONLINE, 32'h0, 1'b0, "PF offline ignored");
    idle(1);
    check(fn_online == '1, "every function online");
    all_offline <= 1'b1;
    @(posedge clk);
    all_offline <= 1'b0;
    idle(1);
    check(fn_online == NUM_FN'(1), "VFs online after the pulse");
    expect_write(NUM_VF, CFG_ONLINE, 32'hffff_fffe, 1'b0, "VF online bit 0 clear");
    expect_write(NUM_VF, CFG_ONLINE, 32'h1, 1'b0, "VF online again");
    fn_quiet <= '1;
    expect_write(NUM_VF, CFG_CAP, NUM_TAGS - 1, 1'b1, "cap of an online VF");
    expect_write(NUM_VF, CFG_RANGE, range(1, 0), 1'b1, "range of an online VF");
    expect_write(NUM_VF, CFG_ONLINE, 32'h0, 1'b0, "VF offline");
    expect_write(NUM_VF, CFG_CAP, NUM_TAGS - 1, 1'b0, "cap of an offline VF");
  endtask

  // random writes, quiet levels and offline pulses between them
  task automatic test_random();
    for (int n = 0; n < RANDOM_WRITES; n++) begin
      int fn;
      cfg_field_e field;
      logic [31:0] data;
      fn = $urandom_range(0, NUM_FN - 1);
      field = cfg_field_e'($urandom_range(0, 4));
      data = $urandom();
      case (field)
        CFG_RANGE: begin
          int base;
          int count;
          base  = (fn == 0 && $urandom_range(0, 3) != 0) ? 0 : $urandom_range(0, NUM_PQ);
          count = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, (NUM_PQ + 3) / 4);
          if ($urandom_range(0, 19) == 0) begin
            count = $urandom_range(0, FIELD_MAX);
          end
          data = {data[31:24], 8'(count), data[15:8], 8'(base)};
        end
        CFG_MIN, CFG_CAP: begin
          case ($urandom_range(
              0, 9
          ))
            0: data = $urandom();
            1: data = NUM_TAGS + $urandom_range(0, 1);
            2: data = (1 << SLOT_W) + $urandom_range(0, 7);
            default: data = $urandom_range(0, 2 * NUM_TAGS / NUM_FN + 2);
          endcase
        end
        CFG_WEIGHT: begin
          if ($urandom_range(0, 9) == 0) begin
            data[7:0] = '0;
          end
        end
        default: ;
      endcase
      if ($urandom_range(0, 3) == 0) begin
        fn_quiet[$urandom_range(0, NUM_FN-1)] <= $urandom_range(0, 3) != 0;
        @(posedge clk);
      end
      if ($urandom_range(0, 199) == 0) begin
        all_offline <= 1'b1;
        @(posedge clk);
        all_offline <= 1'b0;
      end
      idle($urandom_range(0, 2));
      cfg_write(fn, field, data);
      if (n == RANDOM_WRITES / 2) begin
        rst_n <= 1'b0;
        idle(2);
        rst_n <= 1'b1;
        idle(2);
      end
    end
    idle(SETTLE + 2);
  endtask

  // an access abandoned by a reset leaves the reset state
  task automatic test_reset_in_access();
    fn_quiet <= '1;
    @(posedge clk);
    refuse = refused_by_model(0, CFG_RANGE, range(0, 1), written);
    pending_fn = 0;
    pending = 1'b1;
    cfg_valid <= 1'b1;
    cfg_fn <= FN_W'(0);
    cfg_field <= CFG_RANGE;
    cfg_data <= range(0, 1);
    rst_n <= 1'b0;
    @(posedge clk);
    cfg_valid <= 1'b0;
    idle(2);
    rst_n <= 1'b1;
    idle(SETTLE + 2);
    check(int'(fn_count[0]) == NUM_PQ && pq_owned == '1, "reset state after an abandoned write");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    model_reset();
    for (int field = 0; field < 5; field++) begin
      accepted[field] = 0;
      refused[field]  = 0;
    end
    test_reset();
    test_ranges();
    test_slots();
    test_online();
    test_random();
    test_reset_in_access();
    for (int field = 0; field < 5; field++) begin
      cfg_field_e name;
      name = cfg_field_e'(field);
      $display("%s: %0d taken, %0d refused", name.name(), accepted[field], refused[field]);
      check(accepted[field] > 20 && (field == int'(CFG_ONLINE) || refused[field] > 20),
            "too few writes of a field");
    end
    $display("%0d checks", checks);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
