module tb_sqs_vqm_cpl;
  import sqs_pkg::CID_W;
  import sqs_pkg::STATUS_W;
  import sqs_vqm_pkg::*;

  localparam int TIMEOUT = 200;
  localparam int RANDOM_CYCLES = 20000;
  localparam int BURST = 64;

  typedef struct {
    int cq;
    int sq;
    int cid;
    int status;
  } cqe_t;

  typedef struct {
    int fn;
    int cq;
    int cq_vqid;
    int sq_vqid;
    int sq_head;
    int slot;
    int cid;
    int status;
  } cqp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic cqe_valid = 1'b0;
  logic cqe_ready;
  logic [PQ_W-1:0] cqe_cqid = '0;
  logic [PQ_W-1:0] cqe_sqid = '0;
  logic [CID_W-1:0] cqe_cid = '0;
  logic [STATUS_W-1:0] cqe_status = '0;

  logic cqp_valid;
  logic cqp_ready = 1'b0;
  logic [FN_W-1:0] cqp_fn;
  logic [PQ_W-1:0] cqp_cq_pq;
  logic [PQ_W-1:0] cqp_cq_vqid;
  logic [PQ_W-1:0] cqp_sq_vqid;
  logic [PTR_W-1:0] cqp_sq_head;
  logic [PTR_W-1:0] cqp_slot;
  logic [CID_W-1:0] cqp_cid;
  logic [STATUS_W-1:0] cqp_status;

  logic [NUM_FN-1:0][PQ_W-1:0] fn_base = '0;
  logic [NUM_PQ-1:0][FN_W-1:0] pq_owner = '0;
  logic [NUM_FN-1:0] fn_cpl_drop = '0;
  logic [NUM_PQ-1:0][PTR_W-1:0] sq_head = '0;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] cq_size = '0;
  logic cq_create_valid = 1'b0;
  logic [PQ_W-1:0] cq_create_pq = '0;
  logic q_clear = 1'b0;
  logic [NUM_PQ-1:0][PTR_W-1:0] cq_tail;

  logic cqe_drop_valid;
  logic [PQ_W-1:0] cqe_drop_cqid;
  logic rel_valid;
  logic [PQ_W-1:0] rel_sq_pq;
  logic [PQ_W-1:0] rel_cq_pq;
  logic rel_dropped;
  logic cpl_drop;

  sqs_vqm_cpl dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cqe_valid      (cqe_valid),
      .o_cqe_ready      (cqe_ready),
      .i_cqe_cqid       (cqe_cqid),
      .i_cqe_sqid       (cqe_sqid),
      .i_cqe_cid        (cqe_cid),
      .i_cqe_status     (cqe_status),
      .o_cqp_valid      (cqp_valid),
      .i_cqp_ready      (cqp_ready),
      .o_cqp_fn         (cqp_fn),
      .o_cqp_cq_pq      (cqp_cq_pq),
      .o_cqp_cq_vqid    (cqp_cq_vqid),
      .o_cqp_sq_vqid    (cqp_sq_vqid),
      .o_cqp_sq_head    (cqp_sq_head),
      .o_cqp_slot       (cqp_slot),
      .o_cqp_cid        (cqp_cid),
      .o_cqp_status     (cqp_status),
      .i_fn_base        (fn_base),
      .i_pq_owner       (pq_owner),
      .i_fn_cpl_drop    (fn_cpl_drop),
      .i_sq_head        (sq_head),
      .i_cq_size        (cq_size),
      .i_adm_cq_size    (ADM_SIZE_W'(cq_size[0])),
      .i_cq_create_valid(cq_create_valid),
      .i_cq_create_pq   (cq_create_pq),
      .i_q_clear        (q_clear),
      .o_cq_tail        (cq_tail),
      .o_cqe_drop_valid (cqe_drop_valid),
      .o_cqe_drop_cqid  (cqe_drop_cqid),
      .o_rel_valid      (rel_valid),
      .o_rel_sq_pq      (rel_sq_pq),
      .o_rel_cq_pq      (rel_cq_pq),
      .o_rel_dropped    (rel_dropped),
      .o_cpl_drop       (cpl_drop)
  );

  always #5 clk = ~clk;

  // reference model, holding what the ports show in the current cycle
  cqe_t stage1[$];
  bit stage2_valid = 1'b0;
  cqp_t stage2;
  bit drop_valid = 1'b0;
  int drop_cq = 0;
  bit release_valid = 1'b0;
  int release_sq = 0;
  int release_cq = 0;
  bit release_dropped = 1'b0;
  int tail[NUM_PQ];
  bit tail_known[NUM_PQ];

  // environment
  longint cycle = 0;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  int taken = 0;
  int passed = 0;
  int posted = 0;
  int dropped = 0;
  int wraps = 0;
  int stalls = 0;
  int drop_pulses = 0;
  int quiet = 0;
  bit reset_edge = 1'b1;
  bit reset_low = 1'b1;
  bit took = 1'b0;
  int flushed = 0;
  int pass_log[$];

  // stimulus knobs
  bit random_on = 1'b0;
  int valid_pct = 80;
  int ready_pct = 70;
  int toggle_per_mille = 5;
  int create_per_mille = 2;
  int head_pct = 20;
  int live_cq[$];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("%s at cycle %0d", what, cycle);
      end
    end
  endfunction

  function automatic int owner_of(int pq);
    return int'(pq_owner[pq]);
  endfunction

  function automatic int next_tail(int pq);
    return (tail[pq] >= int'(cq_size[pq])) ? 0 : tail[pq] + 1;
  endfunction

  function automatic string show(cqp_t entry);
    return $sformatf(
        "fn %0d cq %0d/%0d sq %0d head %0d slot %0d cid %h status %h",
        entry.fn,
        entry.cq,
        entry.cq_vqid,
        entry.sq_vqid,
        entry.sq_head,
        entry.slot,
        entry.cid,
        entry.status
    );
  endfunction

  // compare, then step the model over the edge
  always @(posedge clk) begin
    cqp_t seen;
    bit   moved;
    bit   taken_out;
    cqe_t head;
    int   fn;
    cycle++;
    reset_edge = !rst_n || reset_low;
    reset_low = !rst_n;
    took = rst_n && cqe_valid && cqe_ready;
    if (!rst_n) begin
      flushed += stage1.size();
      stage1.delete();
      stage2_valid = 1'b0;
      drop_valid = 1'b0;
      release_valid = 1'b0;
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        tail_known[pq] = 1'b0;
      end
    end else begin
      seen = '{
          int'(cqp_fn),
          int'(cqp_cq_pq),
          int'(cqp_cq_vqid),
          int'(cqp_sq_vqid),
          int'(cqp_sq_head),
          int'(cqp_slot),
          int'(cqp_cid),
          int'(cqp_status)
      };
      check(cqp_valid == stage2_valid, $sformatf(
            "o_cqp_valid %0b, model %0b", cqp_valid, stage2_valid));
      if (cqp_valid && stage2_valid) begin
        check(seen == stage2, $sformatf("o_cqp %s, model %s", show(seen), show(stage2)));
      end
      check(cqe_drop_valid == drop_valid, $sformatf(
            "o_cqe_drop_valid %0b, model %0b", cqe_drop_valid, drop_valid));
      if (cqe_drop_valid && drop_valid) begin
        check(int'(cqe_drop_cqid) == drop_cq, $sformatf(
              "drop of cq %0d, model %0d", cqe_drop_cqid, drop_cq));
      end
      check(rel_valid == release_valid, $sformatf(
            "o_rel_valid %0b, model %0b", rel_valid, release_valid));
      if (rel_valid && release_valid) begin
        check(
            int'(rel_sq_pq) == release_sq && int'(rel_cq_pq) == release_cq
              && rel_dropped == release_dropped,
            $sformatf(
            "release sq %0d cq %0d dropped %0b, model sq %0d cq %0d dropped %0b",
            rel_sq_pq,
            rel_cq_pq,
            rel_dropped,
            release_sq,
            release_cq,
            release_dropped
            ));
      end
      if (cpl_drop) begin
        drop_pulses++;
      end

      // posted tails, once nothing moves
      if (quiet >= 2) begin
        for (int pq = 0; pq < NUM_PQ; pq++) begin
          if (tail_known[pq]) begin
            check(int'(cq_tail[pq]) == tail[pq], $sformatf(
                  "cq %0d posted tail %0d, model %0d", pq, cq_tail[pq], tail[pq]));
          end
        end
      end

      // second stage handshake
      taken_out = stage2_valid && cqp_ready;
      if (taken_out) begin
        posted++;
      end else if (stage2_valid) begin
        stalls++;
      end

      // first stage: dropped or moved on
      moved = 1'b0;
      drop_valid = 1'b0;
      release_valid = 1'b0;
      if (stage1.size() != 0) begin
        head = stage1[0];
        fn   = owner_of(head.cq);
        if (fn_cpl_drop[fn]) begin
          void'(stage1.pop_front());
          drop_valid = 1'b1;
          drop_cq = head.cq;
          release_valid = 1'b1;
          release_sq = head.sq;
          release_cq = head.cq;
          release_dropped = 1'b1;
          dropped++;
        end else if (!stage2_valid || taken_out) begin
          void'(stage1.pop_front());
          check(tail_known[head.cq], $sformatf("completion on cq %0d before its create", head.cq));
          stage2 = '{
              fn,
              head.cq,
              head.cq - int'(fn_base[fn]),
              head.sq - int'(fn_base[owner_of(head.sq)]),
              int'(sq_head[head.sq]),
              tail[head.cq],
              head.cid,
              head.status
          };
          moved = 1'b1;
          if (next_tail(head.cq) == 0) begin
            wraps++;
          end
          tail[head.cq] = next_tail(head.cq);
          release_valid = 1'b1;
          release_sq = head.sq;
          release_cq = head.cq;
          release_dropped = 1'b0;
          passed++;
          pass_log.push_back(head.cq);
        end
      end
      stage2_valid = moved || (stage2_valid && !taken_out);

      if (cq_create_valid) begin
        tail[int'(cq_create_pq)] = 0;
        tail_known[int'(cq_create_pq)] = 1'b1;
      end
      if (q_clear) begin
        for (int pq = 0; pq < NUM_PQ; pq++) begin
          tail[pq] = 0;
        end
      end
      if (cqe_valid && cqe_ready) begin
        stage1.push_back('{int'(cqe_cqid), int'(cqe_sqid), int'(cqe_cid), int'(cqe_status)});
        taken++;
      end
      quiet = (stage1.size() == 0 && !stage2_valid && !cqe_valid && !cq_create_valid) ? quiet + 1 : 0;
    end
  end

  // every valid and ready low after an edge with i_rst_n low and the first one high
  always @(negedge clk) begin
    if (reset_edge) begin
      check(!cqe_ready && !cqp_valid && !cqe_drop_valid && !rel_valid && !cpl_drop,
            "a valid or ready output is high after a reset edge");
    end
  end

  // payload held while o_cqp waits
  logic cqp_waiting = 1'b0;
  logic [$bits(cqp_fn)+3*PQ_W+2*PTR_W+CID_W+STATUS_W-1:0] cqp_held;
  always @(posedge clk) begin
    logic [$bits(cqp_held)-1:0] now;
    now = {cqp_fn, cqp_cq_pq, cqp_cq_vqid, cqp_sq_vqid, cqp_sq_head, cqp_slot, cqp_cid, cqp_status};
    if (rst_n && cqp_waiting) begin
      check(cqp_valid && now == cqp_held, "o_cqp dropped or changed while waiting");
    end
    cqp_waiting <= rst_n && cqp_valid && !cqp_ready;
    cqp_held <= now;
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic create(int pq, int size);
    @(negedge clk);
    cq_size[pq] = QSIZE_W'(size);
    cq_create_valid = 1'b1;
    cq_create_pq = PQ_W'(pq);
    @(negedge clk);
    cq_create_valid = 1'b0;
  endtask

  // one completion offered until taken
  task automatic send(int cq, int sq, int cid);
    int waited = 0;
    cqe_valid = 1'b1;
    cqe_cqid = PQ_W'(cq);
    cqe_sqid = PQ_W'(sq);
    cqe_cid = CID_W'(cid);
    cqe_status = STATUS_W'($urandom());
    do begin
      @(negedge clk);
      waited++;
    end while (!took && waited < TIMEOUT);
    check(took, $sformatf("completion on cq %0d never taken", cq));
    cqe_valid = 1'b0;
  endtask

  task automatic drain();
    int waited = 0;
    cqp_ready = 1'b1;
    while (quiet < 3 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(quiet >= 3, "pipeline not drained");
  endtask

  // functions in equal contiguous ranges, the pf at base 0
  task automatic set_ranges(int rotate);
    int per;
    int pq;
    per = (NUM_PQ / NUM_FN > 0) ? NUM_PQ / NUM_FN : 1;
    pq_owner = '0;
    for (int fn = 0; fn < NUM_FN; fn++) begin
      fn_base[fn] = PQ_W'(fn * per);
    end
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      pq_owner[pq] = FN_W'((pq / per < NUM_FN) ? pq / per : 0);
    end
    // swap two vfs so that owners are not in base order
    if (rotate != 0 && NUM_VF >= 2) begin
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        if (int'(pq_owner[pq]) == 1) begin
          pq_owner[pq] = FN_W'(2);
        end else if (int'(pq_owner[pq]) == 2) begin
          pq_owner[pq] = FN_W'(1);
        end
      end
      fn_base[1] = PQ_W'(2 * per);
      fn_base[2] = PQ_W'(per);
    end
  endtask

  function automatic int random_sq_of(int cq);
    int fn = owner_of(cq);
    int first = int'(fn_base[fn]);
    int last = first;
    while (last + 1 < NUM_PQ && owner_of(
        last + 1
    ) == fn) begin
      last++;
    end
    return $urandom_range(first, last);
  endfunction

  // a function's pass, then its drop, then the pass after the drop ends
  task automatic test_pass_and_drop();
    int fn = NUM_VF;
    int cq = int'(fn_base[fn]);
    int drops_before = dropped;
    int pulses_before = drop_pulses;
    sq_head[cq] = PTR_W'(5);
    send(cq, cq, 16'h1234);
    drain();
    check(passed > 0 && int'(cq_tail[cq]) == 1, "posted tail not 1 after one completion");
    fn_cpl_drop[fn] = 1'b1;
    send(cq, cq, 16'h1235);
    send(cq, cq, 16'h1236);
    drain();
    check(dropped - drops_before == 2, "completions of a function under reset not dropped");
    check(drop_pulses - pulses_before == 2, $sformatf(
          "%0d CPL_DROP pulses, expected 2", drop_pulses - pulses_before));
    check(int'(cq_tail[cq]) == 1, "posted tail moved on a drop");
    fn_cpl_drop[fn] = 1'b0;
    send(cq, cq, 16'h1237);
    drain();
    check(int'(cq_tail[cq]) == 2, "posted tail not 2 after the drop ended");
  endtask

  // posted tail wraps past the last entry, and each cq keeps its own
  task automatic test_wrap();
    int cq_a = int'(fn_base[0]);
    int cq_b = (NUM_PQ > 2) ? cq_a + 1 : NUM_PQ - 1;
    int wraps_before = wraps;
    create(cq_a, 3);
    create(cq_b, 1);
    for (int count = 0; count < 6; count++) begin
      send(cq_a, random_sq_of(cq_a), count);
      send(cq_b, random_sq_of(cq_b), count + 100);
    end
    drain();
    check(int'(cq_tail[cq_a]) == 2 && int'(cq_tail[cq_b]) == 0, $sformatf(
          "posted tails %0d and %0d after six completions each, expected 2 and 0",
          cq_tail[cq_a],
          cq_tail[cq_b]
          ));
    check(wraps - wraps_before >= 4, "no wrap of the posted tail");

    // a new create restarts the tail
    create(cq_a, 7);
    send(cq_a, random_sq_of(cq_a), 200);
    drain();
    check(int'(cq_tail[cq_a]) == 1, "posted tail not restarted by the create");
  endtask

  // a completion in the second stage when its function's reset starts is posted,
  // the one behind it is dropped while the second stage still waits
  task automatic test_drop_under_stall();
    int fn = (NUM_VF >= 2) ? 2 : 1;
    int cq = int'(fn_base[fn]);
    int passed_before;
    int dropped_before;
    cqp_ready = 1'b0;
    send(cq, cq, 16'h0a00);
    send(cq, cq, 16'h0a01);
    idle(3);
    passed_before  = passed;
    dropped_before = dropped;
    check(cqp_valid, "no completion held in the second stage");
    fn_cpl_drop[fn] = 1'b1;
    idle(3);
    check(dropped - dropped_before == 1, "the waiting completion was not dropped at once");
    check(cqp_valid && int'(cqp_cid) == 16'h0a00, "the completion in the second stage was lost");
    cqp_ready = 1'b1;
    idle(1);
    cqp_ready = 1'b0;
    idle(2);
    check(!cqp_valid, "the second stage did not empty");
    fn_cpl_drop[fn] = 1'b0;
    drain();
    check(passed == passed_before, "a completion passed after the reset started");
  endtask

  // one completion per cycle with the post engine always ready
  task automatic test_rate();
    int start;
    int cq = int'(fn_base[0]);
    int cycles = 0;
    create(cq, 15);
    cqp_ready = 1'b1;
    start = taken;
    cqe_valid = 1'b1;
    cqe_cqid = PQ_W'(cq);
    while (taken - start < BURST && cycles < TIMEOUT) begin
      if (cycles == 0 || took) begin
        cqe_sqid = PQ_W'(random_sq_of(cq));
        cqe_cid  = CID_W'(taken - start);
      end
      @(negedge clk);
      cycles++;
    end
    cqe_valid = 1'b0;
    check(cycles <= BURST + 2, $sformatf("%0d completions took %0d cycles", BURST, cycles));
    drain();
  endtask

  // the consumed head is read as the completion enters the second stage
  task automatic test_head_held();
    int cq = int'(fn_base[0]);
    cqp_ready   = 1'b0;
    sq_head[cq] = PTR_W'(9);
    send(cq, cq, 16'h0b00);
    @(negedge clk);
    sq_head[cq] = PTR_W'(10);
    idle(4);
    check(cqp_valid && int'(cqp_sq_head) == 9, "SQ head of a waiting completion changed");
    drain();
  endtask

  // the SQ VQID is taken from the base of the SQ's own function
  task automatic test_sq_owner();
    int cq = int'(fn_base[NUM_VF]);
    int sq;
    for (int fn = 0; fn < NUM_FN; fn++) begin
      sq = int'(fn_base[fn]);
      if (sq + 1 < NUM_PQ && owner_of(sq + 1) == fn) begin
        sq++;
      end
      sq_head[sq] = PTR_W'(fn + 3);
      send(cq, sq, fn);
    end
    drain();
  endtask

  // A queue clear wins over the tail advance of its cycle. The completion taken in
  // that cycle leaves the first stage after the queue table has set every size to 0.
  task automatic test_clear();
    int cq = int'(fn_base[0]);
    int vf_cq = int'(fn_base[NUM_VF]);
    bit clear_took;
    create(cq, 7);
    create(vf_cq, 7);
    for (int count = 0; count < 3; count++) begin
      send(cq, cq, 16'h0c00 + count);
      send(vf_cq, vf_cq, 16'h0d00 + count);
    end
    drain();
    check(int'(cq_tail[cq]) == 3 && int'(cq_tail[vf_cq]) == 3,
          "posted tails not 3 before the clear");

    // one completion moves on in the cycle of the clear and the next is taken in it
    send(cq, cq, 16'h0c10);
    cqe_valid = 1'b1;
    cqe_cqid  = PQ_W'(vf_cq);
    cqe_sqid  = PQ_W'(vf_cq);
    cqe_cid   = CID_W'(16'h0d10);
    q_clear   = 1'b1;
    @(negedge clk);
    clear_took = took;
    cqe_valid = 1'b0;
    q_clear = 1'b0;
    cq_size = '0;
    check(clear_took, "no completion taken in the cycle of the clear");
    drain();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      check(cq_tail[pq] == '0, $sformatf("cq %0d tail %0d after the clear", pq, cq_tail[pq]));
    end

    // the first completion after a new create lands at slot 0
    create(cq, 7);
    send(cq, cq, 16'h0c20);
    drain();
    check(int'(cq_tail[cq]) == 1, "posted tail not 1 after the create that follows the clear");
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      create(pq, 31);
    end
  endtask

  // random traffic with backpressure, drops and creates
  always @(negedge clk) begin
    int cq;
    int pq;
    if (random_on && rst_n) begin
      if (!cqe_valid || took) begin
        cqe_valid = live_cq.size() != 0 && $urandom_range(0, 99) < valid_pct;
        cq = live_cq[$urandom_range(0, live_cq.size()-1)];
        cqe_cqid = PQ_W'(cq);
        cqe_sqid = PQ_W'(random_sq_of(cq));
        cqe_cid = CID_W'($urandom());
        cqe_status = STATUS_W'($urandom());
      end
      cqp_ready = $urandom_range(0, 99) < ready_pct;
      for (int fn = 0; fn < NUM_FN; fn++) begin
        if ($urandom_range(
                0, 999
            ) < (fn_cpl_drop[fn] ? 8 * toggle_per_mille : toggle_per_mille)) begin
          fn_cpl_drop[fn] = !fn_cpl_drop[fn];
        end
      end
      for (int count = 0; count < 4; count++) begin
        if ($urandom_range(0, 99) < head_pct) begin
          pq = $urandom_range(0, NUM_PQ - 1);
          sq_head[pq] = PTR_W'($urandom());
        end
      end

      // recreate a cq that nothing in the pipeline or on the port names
      cq_create_valid = 1'b0;
      if ($urandom_range(0, 999) < create_per_mille) begin
        pq = $urandom_range(0, NUM_PQ - 1);
        if (!(cqe_valid && int'(cqe_cqid) == pq) && !(stage2_valid && stage2.cq == pq)) begin
          foreach (stage1[entry]) begin
            if (stage1[entry].cq == pq) begin
              pq = -1;
            end
          end
          if (pq >= 0) begin
            cq_size[pq] = QSIZE_W'($urandom_range(1, 40));
            cq_create_valid = 1'b1;
            cq_create_pq = PQ_W'(pq);
          end
        end
      end
    end
  end

  task automatic run_random(int cycles);
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      if (!tail_known[pq]) begin
        create(pq, $urandom_range(1, 40));
      end
    end
    live_cq.delete();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      live_cq.push_back(pq);
    end
    random_on = 1'b1;
    idle(cycles);
    random_on = 1'b0;
    cqe_valid = 1'b0;
    cq_create_valid = 1'b0;
    fn_cpl_drop = '0;
    drain();
  endtask

  // i_rst_n in the middle of traffic empties both stages
  task automatic test_reset_under_load();
    random_on = 1'b1;
    idle(200);
    random_on = 1'b0;
    cq_create_valid = 1'b0;
    cqe_valid = 1'b0;
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    @(negedge clk);
    fn_cpl_drop = '0;
    idle(2);
    check(!cqp_valid && !rel_valid && !cqe_drop_valid, "pipeline not empty after a reset");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    set_ranges(0);
    idle(3);
    rst_n = 1'b1;
    idle(2);
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      create(pq, 31);
    end

    test_pass_and_drop();
    test_wrap();
    test_drop_under_stall();
    test_rate();
    test_head_held();
    test_sq_owner();
    test_clear();

    // random traffic, then with owners out of base order
    run_random(RANDOM_CYCLES);
    set_ranges(1);
    ready_pct = 30;
    toggle_per_mille = 20;
    run_random(RANDOM_CYCLES / 2);
    set_ranges(0);
    ready_pct = 95;
    valid_pct = 100;
    toggle_per_mille = 1;
    run_random(RANDOM_CYCLES / 2);
    test_reset_under_load();
    run_random(RANDOM_CYCLES / 4);

    idle(5);
    check(drop_pulses == dropped, $sformatf(
          "%0d CPL_DROP pulses, model %0d drops", drop_pulses, dropped));
    check(taken == passed + dropped + flushed, $sformatf(
          "%0d completions taken, %0d passed, %0d dropped, %0d lost to the reset",
          taken,
          passed,
          dropped,
          flushed
          ));
    $display("%0d checks, %0d completions taken, %0d posted, %0d dropped, %0d wraps, %0d stalls",
             checks, taken, posted, dropped, wraps, stalls);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
