module tb_sqs_vqm_sched;

  import sqs_vqm_pkg::*;

  localparam int RANDOM_CYCLES = 30000;
  localparam int RATE_CYCLES = 3000;
  localparam int SHARE_WARMUP = 4 * NUM_TAGS + 4000;
  localparam int SHARE_CYCLES = (NUM_FN > 16) ? 5000 * NUM_FN : 40000;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam real RATE_MIN = 1.0;
  localparam int STARVE_MAX = 16;
  localparam int PACED_GRANTS = 400;
  localparam int PACED_SQS = (NUM_PQ > 4) ? 4 : NUM_PQ - 1;
  localparam int TABLE_WAIT = 400;
  localparam int RING_GRANTS = 120;
  localparam int RING_SPARE = NUM_FN - 1;
  localparam int RULE_SQS = 3;
  localparam int ADMIN_RAISES = 1500;
  localparam int ADMIN_DRAIN_MAX = 200;
  localparam int HELD_ROUNDS = 100;
  localparam int HELD_WAIT_MAX = 200;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_RATE,
    PHASE_SPARSE,
    PHASE_SHARE,
    PHASE_PACED,
    PHASE_RING,
    PHASE_ADMIN,
    PHASE_HELD
  } phase_e;

  typedef enum int {
    HELD_DYING,
    HELD_GRANT_OK,
    HELD_FENCE,
    HELD_CREDITS
  } held_e;

  // a grant taken by the fetch engine
  typedef struct {
    int pq;
    int count;
    int dropped;
    int inserts;
  } job_t;

  typedef struct {
    int pq;
    bit ok;
  } insert_t;

  typedef struct {
    int sq;
    int cq;
    bit dropped;
    longint due;
  } command_t;

  // events seen at the ports in one cycle
  typedef struct {
    bit ret;
    int ret_pq;
    int ret_count;
    int ret_dropped;
    bit refuse;
    int refuse_pq;
    bit rel;
    int rel_sq;
    int rel_cq;
    bit rel_dropped;
    bit adv;
    int adv_pq;
    int adv_delta;
    bit sq_create;
    int sq_create_pq;
    bit cq_create;
    int cq_create_pq;
    bit clear;
  } events_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic q_clear = 1'b0;
  logic gfence = 1'b0;
  logic [NUM_FN-1:0][PQ_W-1:0] fn_base = '0;
  logic [NUM_FN-1:0][PQ_CNT_W-1:0] fn_count = '0;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_min = '0;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_cap = '0;
  logic [NUM_FN-1:0][WEIGHT_W-1:0] fn_weight = '0;
  logic [NUM_PQ-1:0][FN_W-1:0] pq_owner = '0;
  logic [NUM_PQ-1:0] pq_owned = '0;
  logic [NUM_FN-1:0] fn_grant_ok = '0;
  logic [NUM_PQ-1:0][PTR_W-1:0] sq_tail = '0;
  logic [NUM_PQ-1:0] sq_live = '0;
  logic [NUM_PQ-1:0] sq_dying = '0;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] sq_size = '0;
  logic [NUM_PQ-1:0][PQ_W-1:0] sq_cq = '0;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] cq_size = '0;
  logic sq_create_valid = 1'b0;
  logic [PQ_W-1:0] sq_create_pq = '0;
  logic cq_create_valid = 1'b0;
  logic [PQ_W-1:0] cq_create_pq = '0;
  logic cq_adv_valid = 1'b0;
  logic [PQ_W-1:0] cq_adv_pq = '0;
  logic [PTR_W-1:0] cq_adv_delta = '0;
  logic fetch_valid;
  logic fetch_ready = 1'b0;
  logic [FN_W-1:0] fetch_fn;
  logic [PQ_W-1:0] fetch_pq;
  logic [PTR_W-1:0] fetch_first;
  logic [GCNT_W-1:0] fetch_count;
  logic fret_valid = 1'b0;
  logic fret_ready;
  logic [PQ_W-1:0] fret_pq = '0;
  logic [GCNT_W-1:0] fret_count = '0;
  logic [GCNT_W-1:0] fret_dropped = '0;
  logic ins_valid = 1'b0;
  logic ins_ok = 1'b0;
  logic [PQ_W-1:0] ins_sqid = '0;
  logic rel_valid = 1'b0;
  logic [PQ_W-1:0] rel_sq_pq = '0;
  logic [PQ_W-1:0] rel_cq_pq = '0;
  logic rel_dropped = 1'b0;
  logic [NUM_PQ-1:0][PTR_W-1:0] sq_head;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_inflight;
  logic fetch_drop;
  logic ins_refuse;

  sqs_vqm_sched dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_q_clear        (q_clear),
      .i_gfence         (gfence),
      .i_fn_base        (fn_base),
      .i_fn_count       (fn_count),
      .i_fn_min         (fn_min),
      .i_fn_cap         (fn_cap),
      .i_fn_weight      (fn_weight),
      .i_pq_owner       (pq_owner),
      .i_pq_owned       (pq_owned),
      .i_fn_grant_ok    (fn_grant_ok),
      .i_sq_tail        (sq_tail),
      .i_sq_live        (sq_live),
      .i_sq_dying       (sq_dying),
      .i_sq_size        (sq_size),
      .i_sq_cq          (sq_cq),
      .i_cq_size        (cq_size),
      .i_sq_create_valid(sq_create_valid),
      .i_sq_create_pq   (sq_create_pq),
      .i_cq_create_valid(cq_create_valid),
      .i_cq_create_pq   (cq_create_pq),
      .i_cq_adv_valid   (cq_adv_valid),
      .i_cq_adv_pq      (cq_adv_pq),
      .i_cq_adv_delta   (cq_adv_delta),
      .o_fetch_valid    (fetch_valid),
      .i_fetch_ready    (fetch_ready),
      .o_fetch_fn       (fetch_fn),
      .o_fetch_pq       (fetch_pq),
      .o_fetch_first    (fetch_first),
      .o_fetch_count    (fetch_count),
      .i_fret_valid     (fret_valid),
      .o_fret_ready     (fret_ready),
      .i_fret_pq        (fret_pq),
      .i_fret_count     (fret_count),
      .i_fret_dropped   (fret_dropped),
      .i_ins_rsp_valid  (ins_valid),
      .i_ins_rsp_ok     (ins_ok),
      .i_ins_rsp_sqid   (ins_sqid),
      .i_rel_valid      (rel_valid),
      .i_rel_sq_pq      (rel_sq_pq),
      .i_rel_cq_pq      (rel_cq_pq),
      .i_rel_dropped    (rel_dropped),
      .o_sq_head        (sq_head),
      .o_fn_inflight    (fn_inflight),
      .o_fetch_drop     (fetch_drop),
      .o_ins_refuse     (ins_refuse)
  );

  always #5 clk = ~clk;

  // a second scheduler fed by the queue table, for SQs bound to a CQ that is not live
  logic table_cmd_fire = 1'b0;
  sqs_pkg::fw_op_e table_cmd_op = sqs_pkg::OP_CREATE_SQ;
  logic [PQ_W-1:0] table_cmd_pq = '0;
  logic [PQ_W-1:0] table_cmd_cq = '0;
  logic [QSIZE_W-1:0] table_cmd_size = '0;
  logic table_cmd_applied;
  logic table_done_fire = 1'b0;
  sqs_pkg::fw_op_e table_done_op = sqs_pkg::OP_CREATE_SQ;
  logic [PQ_W-1:0] table_done_pq = '0;
  sqs_pkg::fw_result_e table_done_result = sqs_pkg::RES_OK;
  logic [NUM_PQ-1:0] table_sq_live;
  logic [NUM_PQ-1:0] table_sq_dying;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] table_sq_size;
  logic [NUM_PQ-1:0][PQ_W-1:0] table_sq_cq;
  logic [NUM_PQ-1:0] table_cq_live;
  logic [NUM_PQ-1:0] table_cq_dying;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] table_cq_size;
  logic table_sq_create_valid;
  logic [PQ_W-1:0] table_sq_create_pq;
  logic table_cq_create_valid;
  logic [PQ_W-1:0] table_cq_create_pq;
  logic [NUM_FN-1:0][PQ_W-1:0] table_fn_base = '0;
  logic [NUM_FN-1:0][PQ_CNT_W-1:0] table_fn_count = '0;
  logic [NUM_PQ-1:0][FN_W-1:0] table_pq_owner = '0;
  logic [NUM_PQ-1:0][PTR_W-1:0] table_sq_tail = '0;
  logic table_fetch_valid;
  logic [FN_W-1:0] table_fetch_fn;
  logic [PQ_W-1:0] table_fetch_pq;
  logic [PTR_W-1:0] table_fetch_first;
  logic [GCNT_W-1:0] table_fetch_count;
  logic table_fret_ready;
  logic [NUM_PQ-1:0][PTR_W-1:0] table_sq_head;
  logic [NUM_FN-1:0][SLOT_W-1:0] table_fn_inflight;
  logic table_fetch_drop;
  logic table_ins_refuse;
  bit table_done = 1'b0;

  sqs_vqm_qtbl u_table (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cmd_fire       (table_cmd_fire),
      .i_cmd_op         (table_cmd_op),
      .i_cmd_pq         (table_cmd_pq),
      .i_cmd_cq         (table_cmd_cq),
      .i_cmd_size       (table_cmd_size),
      .o_cmd_applied    (table_cmd_applied),
      .i_done_fire      (table_done_fire),
      .i_done_applied   (1'b1),
      .i_done_op        (table_done_op),
      .i_done_pq        (table_done_pq),
      .i_done_result    (table_done_result),
      .i_ctrl_state     (sqs_pkg::CST_READY),
      .i_q_clear        (1'b0),
      .i_adm_sq_size    ('0),
      .i_adm_cq_size    ('0),
      .i_evt_valid      (1'b0),
      .i_evt_sev        (sqs_pkg::SEV_QUEUE),
      .i_evt_contained  (1'b0),
      .i_evt_qid_valid  (1'b0),
      .i_evt_qid        ('0),
      .o_sq_live        (table_sq_live),
      .o_sq_dying       (table_sq_dying),
      .o_sq_size        (table_sq_size),
      .o_sq_cq          (table_sq_cq),
      .o_cq_live        (table_cq_live),
      .o_cq_dying       (table_cq_dying),
      .o_cq_size        (table_cq_size),
      .o_sq_create_valid(table_sq_create_valid),
      .o_sq_create_pq   (table_sq_create_pq),
      .o_cq_create_valid(table_cq_create_valid),
      .o_cq_create_pq   (table_cq_create_pq)
  );

  sqs_vqm_sched table_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_q_clear        (1'b0),
      .i_gfence         (1'b0),
      .i_fn_base        (table_fn_base),
      .i_fn_count       (table_fn_count),
      .i_fn_min         ('0),
      .i_fn_cap         ({NUM_FN{SLOT_W'(NUM_TAGS)}}),
      .i_fn_weight      ({NUM_FN{WEIGHT_W'(1)}}),
      .i_pq_owner       (table_pq_owner),
      .i_pq_owned       ('1),
      .i_fn_grant_ok    ('1),
      .i_sq_tail        (table_sq_tail),
      .i_sq_live        (table_sq_live),
      .i_sq_dying       (table_sq_dying),
      .i_sq_size        (table_sq_size),
      .i_sq_cq          (table_sq_cq),
      .i_cq_size        (table_cq_size),
      .i_sq_create_valid(table_sq_create_valid),
      .i_sq_create_pq   (table_sq_create_pq),
      .i_cq_create_valid(table_cq_create_valid),
      .i_cq_create_pq   (table_cq_create_pq),
      .i_cq_adv_valid   (1'b0),
      .i_cq_adv_pq      ('0),
      .i_cq_adv_delta   ('0),
      .o_fetch_valid    (table_fetch_valid),
      .i_fetch_ready    (1'b1),
      .o_fetch_fn       (table_fetch_fn),
      .o_fetch_pq       (table_fetch_pq),
      .o_fetch_first    (table_fetch_first),
      .o_fetch_count    (table_fetch_count),
      .i_fret_valid     (1'b0),
      .o_fret_ready     (table_fret_ready),
      .i_fret_pq        ('0),
      .i_fret_count     ('0),
      .i_fret_dropped   ('0),
      .i_ins_rsp_valid  (1'b0),
      .i_ins_rsp_ok     (1'b0),
      .i_ins_rsp_sqid   ('0),
      .i_rel_valid      (1'b0),
      .i_rel_sq_pq      ('0),
      .i_rel_cq_pq      ('0),
      .i_rel_dropped    (1'b0),
      .o_sq_head        (table_sq_head),
      .o_fn_inflight    (table_fn_inflight),
      .o_fetch_drop     (table_fetch_drop),
      .o_ins_refuse     (table_ins_refuse)
  );

  // reference model: index 0 is current, index 1 lags as the count outputs do
  int fetch_head[2][NUM_PQ];
  int consumed[2][NUM_PQ];
  int inflight[2][NUM_FN];
  int cq_used[2][NUM_PQ];

  // environment
  phase_e phase = PHASE_RANDOM;
  longint cycle = 0;
  int unsigned seed;
  int errors = 0;
  int grants = 0;
  int grant_commands = 0;
  int starved = 0;
  int fn_commands[NUM_FN];
  int paced_order[$];
  int ring_fn[$];
  int ring_count[$];
  string test_name = "";
  int sq_outstanding[NUM_PQ];
  int cq_posted[NUM_PQ];
  int delete_wait[NUM_PQ];
  bit sq_busy[NUM_PQ];
  bit hold_returns = 1'b0;
  job_t inserting[$];
  job_t returning[$];
  insert_t inserts[$];
  command_t commands[$];
  events_t events_now;
  events_t events_before;
  bit fetch_offer_before = 1'b0;
  bit fetch_taken_before = 1'b0;
  bit ret_drop_before = 1'b0;
  bit refuse_before = 1'b0;
  logic [NUM_PQ-1:0] live_before = '0;
  logic [NUM_PQ-1:0] dying_before = '0;
  logic [NUM_FN-1:0] grant_ok_before = '0;
  logic gfence_before = 1'b0;
  logic [NUM_PQ-1:0][PTR_W-1:0] tail_before = '0;

  // function, queues and counts of the admin and held pick checks
  longint sample_cycle = 0;
  int rule_fn = -1;
  int rule_admin = 0;
  int rule_io = 1;
  int shared_cq = -1;
  held_e held_kind = HELD_DYING;
  int admin_tail_1 = 0;
  int admin_tail_2 = 0;
  longint raise_cycle = 0;
  bit raise_failed = 1'b0;
  int raises = 0;
  int raises_busy = 0;
  int raises_failed = 0;
  string raise_fail_text = "";
  int late_io[8];
  int io_last = -1;
  int io_grants = 0;
  int io_out_of_turn = 0;
  int held_hits = 0;
  longint dying_since[NUM_PQ];
  longint grant_off_since = 0;
  longint fence_since = 0;

  // knobs of the phase
  int ready_pct = 70;
  int drop_pct = 10;
  int refuse_pct = 10;
  int rel_drop_pct = 5;
  int latency_min = 5;
  int latency_max = 200;
  int tail_pct = 40;
  int adv_pct = 50;
  int toggle_per_mille = 2;
  int fence_per_mille = 1;
  int delete_per_mille = 2;
  int ready_period = 0;
  bit keep_full = 1'b0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("%s at cycle %0d", what, cycle);
      end
    end
  endtask

  function automatic int owner_of(input int pq);
    return int'(pq_owner[pq]);
  endfunction

  function automatic int entries_to(input int head, input int tail, input int size);
    return (tail >= head) ? tail - head : size + 1 - head;
  endfunction

  function automatic int free_slots(input int fn);
    int pool;
    int pool_use;
    int free;
    int own;
    pool = NUM_TAGS;
    pool_use = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      pool -= int'(fn_min[f]);
      pool_use += (inflight[0][f] > int'(fn_min[f])) ? inflight[0][f] - int'(fn_min[f]) : 0;
    end
    own  = int'(fn_min[fn]) - inflight[0][fn];
    free = ((own > 0) ? own : 0) + pool - pool_use;
    if (int'(fn_cap[fn]) - inflight[0][fn] < free) begin
      free = int'(fn_cap[fn]) - inflight[0][fn];
    end
    return (free > 0) ? free : 0;
  endfunction

  function automatic void apply_grant(input int m, input int pq, input int count);
    int size;
    size = int'(sq_size[pq]);
    fetch_head[m][pq] += count;
    if (fetch_head[m][pq] > size) begin
      fetch_head[m][pq] = 0;
    end
    inflight[m][owner_of(pq)] += count;
    cq_used[m][int'(sq_cq[pq])] += count;
  endfunction

  function automatic void apply_events(input int m, input events_t ev);
    if (ev.clear) begin
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        fetch_head[m][pq] = 0;
        consumed[m][pq] = 0;
        cq_used[m][pq] = 0;
      end
      for (int f = 0; f < NUM_FN; f++) begin
        inflight[m][f] = 0;
      end
      return;
    end
    if (ev.ret) begin
      inflight[m][owner_of(ev.ret_pq)] -= ev.ret_dropped;
      cq_used[m][int'(sq_cq[ev.ret_pq])] -= ev.ret_dropped;
      consumed[m][ev.ret_pq] += ev.ret_count;
      if (consumed[m][ev.ret_pq] > int'(sq_size[ev.ret_pq])) begin
        consumed[m][ev.ret_pq] -= int'(sq_size[ev.ret_pq]) + 1;
      end
    end
    if (ev.refuse) begin
      inflight[m][owner_of(ev.refuse_pq)]--;
      cq_used[m][int'(sq_cq[ev.refuse_pq])]--;
    end
    if (ev.rel) begin
      inflight[m][owner_of(ev.rel_sq)]--;
      if (ev.rel_dropped) begin
        cq_used[m][ev.rel_cq]--;
      end
    end
    if (ev.adv) begin
      cq_used[m][ev.adv_pq] -= ev.adv_delta;
    end
    if (ev.sq_create) begin
      fetch_head[m][ev.sq_create_pq] = 0;
      consumed[m][ev.sq_create_pq]   = 0;
    end
    if (ev.cq_create) begin
      cq_used[m][ev.cq_create_pq] = 0;
    end
  endfunction

  // an sq the model would grant now
  function automatic bit grantable();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      int fn;
      int cq;
      fn = owner_of(pq);
      cq = int'(sq_cq[pq]);
      if (sq_live[pq] && !sq_dying[pq] && fn_grant_ok[fn] && !gfence
          && int'(sq_tail[pq]) != fetch_head[0][pq] && int'(cq_size[cq]) > cq_used[0][cq]
          && free_slots(fn) > 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Admin first and the I/O SQ turn in PHASE_ADMIN, and the rules of a held
  // pick in PHASE_HELD, for the function rule_fn. Called before check_grant,
  // so the model state is the one the grant was sized on.
  task automatic check_rules(input bit offer);
    int pq;
    int fn;
    int count;
    int cq;
    int credits;
    int size;
    int left;
    int late;
    bit busy;
    if (rule_fn < 0) begin
      return;
    end
    pq = int'(fetch_pq);
    fn = int'(fetch_fn);
    count = int'(fetch_count);
    cq = int'(sq_cq[pq]);
    credits = int'(cq_size[cq]) - cq_used[0][cq];
    busy = fetch_valid && !fetch_ready;

    // admin entries that a grant first offered now sees, up to the tail of two cycles before
    size = int'(sq_size[rule_admin]) + 1;
    left = (admin_tail_2 - fetch_head[0][rule_admin] + size) % size;

    if (phase == PHASE_ADMIN) begin
      if (int'(sq_tail[rule_admin]) != admin_tail_1) begin
        raise_cycle  = sample_cycle;
        raise_failed = 1'b0;
        raises++;
      end
      late = int'(sample_cycle - raise_cycle);
      if (late == 1 && busy) begin
        raises_busy++;
      end
      if (offer && pq != rule_admin && left > 0) begin
        check(1'b0, $sformatf(
              "grant for pq %0d first offered %0d cycles after the tail of admin pq %0d rose, with %0d admin entries not granted",
              pq, late, rule_admin, left));
        late_io[(late < 7) ? late : 7]++;
        if (!raise_failed) begin
          raise_failed = 1'b1;
          raises_failed++;
          if (raises_failed <= 8) begin
            raise_fail_text = {raise_fail_text, $sformatf(
                               "\n  admin tail first seen at the edge of %0t, pq %0d first offered %0d cycles later (edge of %0t)",
                               $time - 10 * late, pq, late, $time)};
          end
        end
      end
      if (offer && pq == rule_admin) begin
        check(count <= entries_to(fetch_head[0][pq], admin_tail_2, size - 1), $sformatf(
              "admin pq %0d granted %0d entries %0d cycles after its tail rose, %0d were visible",
              pq, count, late, left));
      end
      if (offer && pq >= rule_io && pq < rule_io + RULE_SQS) begin
        int turn;
        turn = rule_io + (io_last - rule_io + 1) % RULE_SQS;
        if (io_last >= 0 && pq != turn) begin
          io_out_of_turn++;
          check(1'b0, $sformatf("I/O SQ turn: pq %0d granted after pq %0d, the turn gives pq %0d", pq,
                                io_last, turn));
        end
        io_last = pq;
        io_grants++;
      end
    end

    if (phase == PHASE_HELD) begin
      // changes made while a grant waits on o_fetch, so the next pick is held
      for (int q = rule_admin; q <= rule_io + RULE_SQS - 1; q++) begin
        if (sq_dying[q] && !dying_before[q]) begin
          dying_since[q] = sample_cycle;
          held_hits += (held_kind == HELD_DYING && busy && q != pq) ? 1 : 0;
        end
      end
      if (!fn_grant_ok[rule_fn] && grant_ok_before[rule_fn]) begin
        grant_off_since = sample_cycle;
        held_hits += (held_kind == HELD_GRANT_OK && busy) ? 1 : 0;
      end
      if (gfence && !gfence_before) begin
        fence_since = sample_cycle;
        held_hits += (held_kind == HELD_FENCE && busy) ? 1 : 0;
      end

      // The grant is sized in the cycle before its first offer, and a change
      // that makes an SQ ineligible is not delayed, so a change of cycle E
      // binds every grant first offered from E + 1.
      if (offer) begin
        check(!dying_before[pq], $sformatf(
              "grant for pq %0d first offered %0d cycles after the SQ turned dying", pq,
              sample_cycle - dying_since[pq]));
        check(grant_ok_before[fn], $sformatf(
              "grant for pq %0d of fn %0d first offered %0d cycles after the function lost its grant",
              pq, fn, sample_cycle - grant_off_since));
        check(!gfence_before, $sformatf(
              "grant for pq %0d first offered %0d cycles after the global fence rose", pq,
              sample_cycle - fence_since));
        check(credits > 0, $sformatf(
              "grant for pq %0d first offered with no credit left in its cq %0d", pq, cq));
        held_hits += (held_kind == HELD_CREDITS && credits == count && !fetch_ready) ? 1 : 0;
      end
    end
  endtask

  // every grant against the limits of the state it was sized on
  task automatic check_grant();
    int pq;
    int fn;
    int count;
    int cq;
    int credits;
    pq = int'(fetch_pq);
    fn = int'(fetch_fn);
    count = int'(fetch_count);
    cq = int'(sq_cq[pq]);
    credits = int'(cq_size[cq]) - cq_used[0][cq];
    check(pq < NUM_PQ && pq_owned[pq] && owner_of(pq) == fn, $sformatf("grant fn %0d pq %0d", fn, pq
          ));
    check(live_before[pq] && !dying_before[pq], $sformatf("grant for pq %0d not live", pq));
    check(grant_ok_before[fn] && !gfence_before, $sformatf("grant for fn %0d not allowed", fn));
    check(count >= 1 && count <= GRANT_MAX, $sformatf("grant count %0d", count));
    check(int'(fetch_first) == fetch_head[0][pq], $sformatf(
          "pq %0d first %0d, model %0d", pq, fetch_first, fetch_head[0][pq]));
    check(count <= entries_to(fetch_head[0][pq], int'(tail_before[pq]), int'(sq_size[pq])),
          $sformatf("pq %0d count %0d past the tail or end", pq, count));
    check(count <= credits, $sformatf("pq %0d count %0d, cq %0d credits %0d", pq, count, cq, credits
          ));
    check(count <= free_slots(fn), $sformatf(
          "fn %0d count %0d, free slots %0d", fn, count, free_slots(fn)));
    apply_grant(0, pq, count);
    sq_outstanding[pq]++;
    grants++;
    grant_commands += count;
    fn_commands[fn] += count;
  endtask

  // one cycle of checks, sampled before the edge updates
  always @(posedge clk) begin
    bit offer;
    if (rst_n) begin
      events_now = '{default: 0};
      events_now.ret = fret_valid && fret_ready;
      events_now.ret_pq = int'(fret_pq);
      events_now.ret_count = int'(fret_count);
      events_now.ret_dropped = int'(fret_dropped);
      events_now.refuse = ins_valid && !ins_ok;
      events_now.refuse_pq = int'(ins_sqid);
      events_now.rel = rel_valid;
      events_now.rel_sq = int'(rel_sq_pq);
      events_now.rel_cq = int'(rel_cq_pq);
      events_now.rel_dropped = rel_dropped;
      events_now.adv = cq_adv_valid;
      events_now.adv_pq = int'(cq_adv_pq);
      events_now.adv_delta = int'(cq_adv_delta);
      events_now.sq_create = sq_create_valid;
      events_now.sq_create_pq = int'(sq_create_pq);
      events_now.cq_create = cq_create_valid;
      events_now.cq_create_pq = int'(cq_create_pq);
      events_now.clear = q_clear;

      // grants
      offer = fetch_valid && !(fetch_offer_before && !fetch_taken_before);
      check(!(offer && events_before.clear), $sformatf(
            "grant for pq %0d made in the cycle of a queue clear", fetch_pq));
      sample_cycle++;
      check_rules(offer);
      if (offer) begin
        check_grant();
        if (phase == PHASE_PACED) begin
          paced_order.push_back(int'(fetch_pq));
        end
        if (phase == PHASE_RING) begin
          ring_fn.push_back(int'(fetch_fn));
          ring_count.push_back(int'(fetch_count));
        end
      end
      apply_events(0, events_now);
      if (events_now.ret) begin
        sq_outstanding[events_now.ret_pq]--;
      end

      // no long idle stretch while an sq can be granted
      if (phase != PHASE_RANDOM || fetch_valid || !grantable()) begin
        starved = 0;
      end else begin
        starved++;
        check(starved != STARVE_MAX + 1, $sformatf(
              "no grant for %0d cycles with an SQ that can be granted", starved));
      end

      // counts two cycles behind the ports, grants one cycle behind the offer
      for (int f = 0; f < NUM_FN; f++) begin
        check(int'(fn_inflight[f]) == inflight[1][f], $sformatf(
              "fn %0d in flight %0d, model %0d", f, fn_inflight[f], inflight[1][f]));
      end
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        check(int'(sq_head[pq]) == consumed[1][pq], $sformatf(
              "pq %0d consumed head %0d, model %0d", pq, sq_head[pq], consumed[1][pq]));
      end
      if (offer) begin
        apply_grant(1, int'(fetch_pq), int'(fetch_count));
      end
      apply_events(1, events_before);

      // counter pulses
      check(fetch_drop == ret_drop_before, "fetch drop pulse");
      check(ins_refuse == refuse_before, "insert refusal pulse");
      ret_drop_before = events_now.ret && events_now.ret_dropped != 0;
      refuse_before   = events_now.refuse;

      // fetch engine takes the grant
      if (fetch_valid && fetch_ready) begin
        job_t job;
        job.pq = int'(fetch_pq);
        job.count = int'(fetch_count);
        if (drop_pct == 100) begin
          job.dropped = job.count;
        end else if ($urandom_range(0, 99) < drop_pct) begin
          job.dropped = $urandom_range(1, job.count);
        end else begin
          job.dropped = 0;
        end
        job.inserts = job.count - job.dropped;
        inserting.push_back(job);
      end

      events_before = events_now;
      fetch_offer_before = fetch_valid;
      fetch_taken_before = fetch_valid && fetch_ready;
      live_before = sq_live;
      dying_before = sq_dying;
      grant_ok_before = fn_grant_ok;
      gfence_before = gfence;
      tail_before = sq_tail;
      admin_tail_2 = admin_tail_1;
      admin_tail_1 = int'(sq_tail[rule_admin]);
    end else begin
      events_before = '{default: 0};
      fetch_offer_before = 1'b0;
      fetch_taken_before = 1'b0;
    end
  end

  // no grant for an SQ whose bound CQ is not live
  always @(posedge clk) begin
    if (rst_n && table_fetch_valid) begin
      check(1'b0, $sformatf("grant of %0d entries for pq %0d, bound to cq %0d that is not live",
                            table_fetch_count, table_fetch_pq, table_sq_cq[table_fetch_pq]));
    end
  end

  task automatic table_command(input sqs_pkg::fw_op_e op, input int pq, input int cq,
                               input int size);
    @(posedge clk);
    table_cmd_fire <= 1'b1;
    table_cmd_op   <= op;
    table_cmd_pq   <= PQ_W'(pq);
    table_cmd_cq   <= PQ_W'(cq);
    table_cmd_size <= QSIZE_W'(size);
    @(posedge clk);
    check(table_cmd_applied, $sformatf("%s of pq %0d not applied", op.name(), pq));
    table_cmd_fire <= 1'b0;
  endtask

  task automatic table_finish(input sqs_pkg::fw_op_e op, input int pq,
                              input sqs_pkg::fw_result_e result);
    @(posedge clk);
    table_done_fire   <= 1'b1;
    table_done_op     <= op;
    table_done_pq     <= PQ_W'(pq);
    table_done_result <= result;
    @(posedge clk);
    table_done_fire <= 1'b0;
  endtask

  // VF 1 with its SQ of VQID 1 bound to the CQ of VQID 2, or to its admin CQ
  // when it has only two queues. The SQ's tail is written while its create
  // waits for the answer INVALID.
  task automatic table_sq_unbound(input int sq, input int cq);
    table_command(sqs_pkg::OP_CREATE_SQ, sq, cq, 63);
    repeat (2) @(posedge clk);
    table_sq_tail[sq] <= PTR_W'(5);
    repeat (TABLE_WAIT) @(posedge clk);
    table_finish(sqs_pkg::OP_CREATE_SQ, sq, sqs_pkg::RES_INVALID);
    table_sq_tail[sq] <= '0;
    repeat (8) @(posedge clk);
  endtask

  initial begin
    int base;
    int count;
    int sq;
    int cq;
    count = (NUM_PQ >= 12) ? 4 : NUM_PQ;
    base  = (NUM_PQ >= 12) ? 8 : 0;
    sq    = base + 1;
    cq    = (count > 2) ? base + 2 : base;
    for (int pq = base; pq < base + count; pq++) begin
      table_pq_owner[pq] = FN_W'(1);
    end
    table_fn_base[1]  = PQ_W'(base);
    table_fn_count[1] = PQ_CNT_W'(count);
    wait (rst_n);
    repeat (4) @(posedge clk);

    // a CQ never created
    table_sq_unbound(sq, cq);

    // a CQ created and deleted before
    table_command(sqs_pkg::OP_CREATE_CQ, cq, 0, 255);
    repeat (4) @(posedge clk);
    table_finish(sqs_pkg::OP_CREATE_CQ, cq, sqs_pkg::RES_OK);
    repeat (4) @(posedge clk);
    table_command(sqs_pkg::OP_DELETE_CQ, cq, 0, 0);
    repeat (4) @(posedge clk);
    table_finish(sqs_pkg::OP_DELETE_CQ, cq, sqs_pkg::RES_OK);
    repeat (4) @(posedge clk);
    table_sq_unbound(sq, cq);
    table_done = 1'b1;
  end

  // function ranges: the pf takes the remainder
  task automatic set_ranges();
    int per;
    int base;
    logic [NUM_FN-1:0][PQ_W-1:0] base_next;
    logic [NUM_FN-1:0][PQ_CNT_W-1:0] count_next;
    logic [NUM_PQ-1:0][FN_W-1:0] owner_next;
    per  = NUM_PQ / NUM_FN;
    base = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      int count;
      count = (f == 0) ? per + NUM_PQ % NUM_FN : per;
      base_next[f] = PQ_W'(base);
      count_next[f] = PQ_CNT_W'(count);
      for (int pq = base; pq < base + count; pq++) begin
        owner_next[pq] = FN_W'(f);
      end
      base += count;
    end
    fn_base  <= base_next;
    fn_count <= count_next;
    pq_owner <= owner_next;
    pq_owned <= '1;
  endtask

  function automatic int random_cq(input int pq);
    int f;
    f = owner_of(pq);
    if (shared_cq >= 0 && f == rule_fn) begin
      return shared_cq;
    end
    return int'(fn_base[f]) + $urandom_range(0, int'(fn_count[f]) - 1);
  endfunction

  // creates every cq, then every sq, one of each a cycle
  task automatic create_queues(input int sq_min, input int sq_max, input int cq_min,
                               input int cq_max);
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      @(posedge clk);
      cq_size[pq] <= QSIZE_W'($urandom_range(cq_min, cq_max));
      cq_create_valid <= 1'b1;
      cq_create_pq <= PQ_W'(pq);
    end
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      @(posedge clk);
      cq_create_valid <= 1'b0;
      sq_size[pq] <= QSIZE_W'($urandom_range(sq_min, sq_max));
      sq_cq[pq] <= PQ_W'(random_cq(pq));
      sq_tail[pq] <= '0;
      sq_live[pq] <= 1'b1;
      sq_dying[pq] <= 1'b0;
      sq_create_valid <= 1'b1;
      sq_create_pq <= PQ_W'(pq);
    end
    @(posedge clk);
    sq_create_valid <= 1'b0;
  endtask

  // host, fetch engine and completion unit, one cycle of stimulus
  task automatic drive_cycle();
    logic [NUM_PQ-1:0][PTR_W-1:0] tail_next;
    logic [NUM_PQ-1:0] live_next;
    logic [NUM_PQ-1:0] dying_next;
    logic [NUM_PQ-1:0][QSIZE_W-1:0] size_next;
    logic [NUM_PQ-1:0][PQ_W-1:0] cq_next;
    logic [NUM_FN-1:0] grant_ok_next;
    tail_next = sq_tail;
    live_next = sq_live;
    dying_next = sq_dying;
    size_next = sq_size;
    cq_next = sq_cq;
    grant_ok_next = fn_grant_ok;

    // fetch returns after the inserts of their grant
    if (fret_valid && fret_ready) begin
      void'(returning.pop_front());
    end
    fret_valid <= 1'b0;
    if (returning.size() > 0 && (!hold_returns || (fret_valid && !fret_ready))) begin
      fret_valid <= 1'b1;
      fret_pq <= PQ_W'(returning[0].pq);
      fret_count <= GCNT_W'(returning[0].count);
      fret_dropped <= GCNT_W'(returning[0].dropped);
    end

    // inserts, one a cycle
    ins_valid <= 1'b0;
    if (inserting.size() > 0 && !hold_returns) begin
      if (inserting[0].inserts == 0) begin
        returning.push_back(inserting.pop_front());
      end else begin
        command_t command;
        bit ok;
        ok = $urandom_range(0, 99) >= refuse_pct;
        ins_valid <= 1'b1;
        ins_ok <= ok;
        ins_sqid <= PQ_W'(inserting[0].pq);
        inserting[0].inserts--;
        if (ok) begin
          command.sq = inserting[0].pq;
          command.cq = int'(sq_cq[inserting[0].pq]);
          command.dropped = $urandom_range(0, 99) < rel_drop_pct;
          command.due = cycle + longint'($urandom_range(latency_min, latency_max));
          commands.push_back(command);
        end
        if (inserting[0].inserts == 0) begin
          returning.push_back(inserting.pop_front());
        end
      end
    end

    // completions in order of issue, one a cycle
    rel_valid <= 1'b0;
    if (!hold_returns && commands.size() > 0 && commands[0].due <= cycle) begin
      command_t command;
      command = commands.pop_front();
      rel_valid   <= 1'b1;
      rel_sq_pq   <= PQ_W'(command.sq);
      rel_cq_pq   <= PQ_W'(command.cq);
      rel_dropped <= command.dropped;
      if (!command.dropped) begin
        cq_posted[command.cq]++;
      end
    end

    // cq head doorbells
    cq_adv_valid <= 1'b0;
    if (!hold_returns && $urandom_range(0, 99) < adv_pct) begin
      int cq;
      cq = $urandom_range(0, NUM_PQ - 1);
      for (int step = 0; step < NUM_PQ && cq_posted[cq] == 0; step++) begin
        cq = (cq + 1) % NUM_PQ;
      end
      if (cq_posted[cq] > 0) begin
        int delta;
        delta = $urandom_range(1, cq_posted[cq]);
        cq_posted[cq] -= delta;
        cq_adv_valid <= 1'b1;
        cq_adv_pq <= PQ_W'(cq);
        cq_adv_delta <= PTR_W'(delta);
      end
    end

    // sq tail doorbells up to one entry short of the consumed head
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      if (sq_busy[pq] && sq_live[pq] && !sq_dying[pq] && $urandom_range(0, 99) < tail_pct) begin
        int size;
        int used;
        int tail;
        size = int'(sq_size[pq]) + 1;
        tail = int'(sq_tail[pq]);
        used = (tail - consumed[0][pq] + size) % size;
        if (keep_full) begin
          tail_next[pq] = PTR_W'((consumed[0][pq] + size - 1) % size);
        end else if (used < size - 1) begin
          tail = (tail + $urandom_range(1, size - 1 - used)) % size;
          tail_next[pq] = PTR_W'(tail);
        end
      end
    end

    // fetch backpressure, function permissions and the global fence
    if (ready_period > 0) begin
      fetch_ready <= cycle % ready_period == 0;
    end else begin
      fetch_ready <= $urandom_range(0, 99) < ready_pct;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      if ($urandom_range(0, 999) < toggle_per_mille) begin
        grant_ok_next[f] = !fn_grant_ok[f];
      end
    end
    if ($urandom_range(0, 999) < fence_per_mille) begin
      gfence <= 1'b1;
    end else if ($urandom_range(0, 99) < 10) begin
      gfence <= 1'b0;
    end

    // delete an sq, then create it again once its grants are back
    sq_create_valid <= 1'b0;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      if (sq_dying[pq]) begin
        if (sq_outstanding[pq] == 0 && delete_wait[pq] > 4) begin
          dying_next[pq] = 1'b0;
          live_next[pq] = 1'b0;
          delete_wait[pq] = 0;
        end else begin
          delete_wait[pq]++;
        end
      end else if (!sq_live[pq] && $urandom_range(0, 99) < 5 && !sq_create_valid) begin
        size_next[pq] = QSIZE_W'($urandom_range(1, 63));
        cq_next[pq] = PQ_W'(random_cq(pq));
        tail_next[pq] = '0;
        live_next[pq] = 1'b1;
        sq_create_valid <= 1'b1;
        sq_create_pq <= PQ_W'(pq);
        break;
      end else if (sq_live[pq] && $urandom_range(0, 999) < delete_per_mille) begin
        dying_next[pq] = 1'b1;
        delete_wait[pq] = 0;
      end
    end

    sq_tail <= tail_next;
    sq_live <= live_next;
    sq_dying <= dying_next;
    sq_size <= size_next;
    sq_cq <= cq_next;
    fn_grant_ok <= grant_ok_next;
  endtask

  // stop granting, let everything return, then clear every count
  task automatic drain_and_clear();
    gfence <= 1'b1;
    ready_pct = 100;
    do begin
      @(posedge clk);
      cycle++;
      drive_cycle();
      gfence <= 1'b1;
    end while (inserting.size() > 0 || returning.size() > 0 || fret_valid || fetch_valid);
    repeat (4) begin
      @(posedge clk);
      cycle++;
      drive_cycle();
      gfence <= 1'b1;
    end
    commands.delete();
    @(posedge clk);
    cycle++;
    fret_valid <= 1'b0;
    ins_valid <= 1'b0;
    rel_valid <= 1'b0;
    cq_adv_valid <= 1'b0;
    sq_create_valid <= 1'b0;
    q_clear <= 1'b1;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      cq_posted[pq] = 0;
      sq_outstanding[pq] = 0;
    end
    sq_live  <= '0;
    sq_dying <= '0;
    @(posedge clk);
    cycle++;
    q_clear <= 1'b0;
    repeat (4) @(posedge clk);
    cycle += 4;
    for (int f = 0; f < NUM_FN; f++) begin
      check(inflight[0][f] == 0, $sformatf("fn %0d count %0d after the clear", f, inflight[0][f]));
      fn_commands[f] = 0;
    end
  endtask

  // Clear every queue while grants still flow, as a controller reset of
  // sqs_eru does. The queue table removes the queues one cycle after the clear.
  task automatic clear_under_load();
    hold_returns = 1'b1;
    run_cycles(8);
    while (fret_valid) begin
      run_cycles(1);
    end
    @(posedge clk);
    cycle++;
    drive_cycle();
    q_clear <= 1'b1;
    @(posedge clk);
    cycle++;
    q_clear <= 1'b0;
    sq_live <= '0;
    sq_dying <= '0;
    repeat (4) @(posedge clk);
    cycle += 4;

    // flushed only now, because the grant offered with the clear is taken at the next edge
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      cq_posted[pq] = 0;
      sq_outstanding[pq] = 0;
    end
    inserting.delete();
    returning.delete();
    commands.delete();
    hold_returns = 1'b0;
    for (int f = 0; f < NUM_FN; f++) begin
      check(inflight[0][f] == 0, $sformatf("fn %0d count %0d after the clear", f, inflight[0][f]));
      fn_commands[f] = 0;
    end
  endtask

  // The I/O SQs of function 1 kept full, with the fetch engine ready for one
  // cycle in every period. Every grant goes to the SQ after the one before.
  task automatic run_paced(input int period);
    int base;
    int counts[NUM_PQ];
    int turn_errors;
    logic [NUM_FN-1:0][PQ_W-1:0] base_next;
    logic [NUM_FN-1:0][PQ_CNT_W-1:0] count_next;
    logic [NUM_PQ-1:0][FN_W-1:0] owner_next;
    base = NUM_PQ - 1 - PACED_SQS;
    base_next = '0;
    count_next = '0;
    base_next[1] = PQ_W'(base);
    count_next[0] = PQ_CNT_W'(base);
    count_next[1] = PQ_CNT_W'(PACED_SQS + 1);
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      owner_next[pq] = FN_W'(pq >= base);
      sq_busy[pq] = pq > base;
      counts[pq] = 0;
    end
    fn_base <= base_next;
    fn_count <= count_next;
    pq_owner <= owner_next;
    pq_owned <= '1;
    fn_min <= '0;
    fn_cap <= {NUM_FN{SLOT_W'(NUM_TAGS)}};
    fn_grant_ok <= '1;
    gfence <= 1'b0;
    phase = PHASE_PACED;
    ready_period = period;
    keep_full = 1'b1;
    drop_pct = 100;
    refuse_pct = 0;
    tail_pct = 100;
    toggle_per_mille = 0;
    fence_per_mille = 0;
    delete_per_mille = 0;
    create_queues(4095, 4095, 4095, 4095);
    run_cycles(200);
    paced_order.delete();
    run_cycles(PACED_GRANTS * period);

    turn_errors = 0;
    foreach (paced_order[n]) begin
      counts[paced_order[n]]++;
      if (n > 0 && paced_order[n] != base + 1 + (paced_order[n-1] - base) % PACED_SQS) begin
        turn_errors++;
      end
    end
    $display("paced every %0d cycles: %0d grants, %0d out of turn", period, paced_order.size(),
             turn_errors);
    check(paced_order.size() >= PACED_GRANTS - 1, $sformatf(
          "%0d grants in %0d ready cycles", paced_order.size(), PACED_GRANTS));
    check(turn_errors == 0, $sformatf(
          "%0d grants out of turn with the fetch ready every %0d cycles", turn_errors, period));
    for (int pq = base + 1; pq <= base + PACED_SQS; pq++) begin
      $display("  pq %0d: %0d grants", pq, counts[pq]);
      check(counts[pq] * PACED_SQS >= paced_order.size() - PACED_SQS
            && counts[pq] * PACED_SQS <= paced_order.size() + PACED_SQS, $sformatf(
            "pq %0d got %0d of %0d grants with the fetch ready every %0d cycles", pq, counts[pq],
            paced_order.size(), period));
    end

    ready_period = 0;
    keep_full = 1'b0;
    drain_and_clear();
    set_ranges();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_busy[pq] = 1'b1;
    end
  endtask

  // Functions in ring order as the rule of fetch scheduling serves them: the
  // current function while its deficit is positive, else the next function of
  // the ring with a positive deficit, after a new round when none has one.
  // The first grant only sets the place in the ring.
  function automatic int ring_errors(input int members[$], input int weights[$]);
    int deficit[NUM_FN];
    int weight[NUM_FN];
    bit member[NUM_FN];
    int cur;
    int errors_seen;
    for (int f = 0; f < NUM_FN; f++) begin
      deficit[f] = 0;
      weight[f]  = 0;
      member[f]  = 1'b0;
    end
    foreach (members[i]) begin
      member[members[i]] = 1'b1;
      weight[members[i]] = weights[i];
    end
    cur = -1;
    errors_seen = 0;
    foreach (ring_fn[n]) begin
      int expected;
      bit positive;
      positive = 1'b0;
      for (int f = 0; f < NUM_FN; f++) begin
        positive |= member[f] && deficit[f] > 0;
      end

      // new round: weight times the smallest power of two that leaves every deficit positive
      if (!positive) begin
        int shift;
        bit fits;
        shift = 0;
        do begin
          fits = 1'b1;
          for (int f = 0; f < NUM_FN; f++) begin
            fits &= !member[f] || deficit[f] + (weight[f] << shift) > 0;
          end
          shift += fits ? 0 : 1;
        end while (!fits);
        for (int f = 0; f < NUM_FN; f++) begin
          deficit[f] += member[f] ? weight[f] << shift : 0;
        end
      end

      // stay, or the next function of the ring with a positive deficit
      expected = -1;
      if (cur < 0) begin
        expected = member[ring_fn[n]] ? ring_fn[n] : -1;
      end else if (positive && deficit[cur] > 0) begin
        expected = cur;
      end else begin
        for (int step = 1; step <= NUM_FN && expected < 0; step++) begin
          int f;
          f = (cur + step) % NUM_FN;
          expected = (member[f] && deficit[f] > 0) ? f : -1;
        end
      end

      if (ring_count[n] != GRANT_MAX || ring_fn[n] != expected) begin
        errors_seen++;
        if (errors_seen <= 3) begin
          string text;
          text = "";
          for (int back = (n > 12) ? n - 12 : 0; back <= n; back++) begin
            text = {text, $sformatf(" %0d", ring_fn[back])};
          end
          $display(
              "  grant %0d: fn %0d of %0d entries, the rule gives fn %0d; functions up to it:%s",
              n, ring_fn[n], ring_count[n], expected, text);
        end
      end
      cur = ring_fn[n];
      deficit[cur] -= ring_count[n];
    end
    return errors_seen;
  endfunction

  // One I/O SQ of each member function kept full, every entry dropped at the
  // fetch, and the fetch engine ready for one cycle in every period. The
  // fence holds the functions back until every SQ is full, so that all of
  // them start the first round together.
  task automatic run_ring(input int period, input int members[$], input int weights[$]);
    int spare_base;
    int out_of_turn;
    longint stop;
    phase_e phase_before;
    string text;
    logic [NUM_FN-1:0][PQ_W-1:0] base_next;
    logic [NUM_FN-1:0][PQ_CNT_W-1:0] count_next;
    logic [NUM_FN-1:0][WEIGHT_W-1:0] weight_next;
    logic [NUM_PQ-1:0][FN_W-1:0] owner_next;
    base_next   = '0;
    count_next  = '0;
    weight_next = {NUM_FN{WEIGHT_W'(1)}};
    owner_next  = '0;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_busy[pq] = 1'b0;
    end
    foreach (members[i]) begin
      base_next[members[i]] = PQ_W'(2 * i);
      count_next[members[i]] = PQ_CNT_W'(2);
      weight_next[members[i]] = WEIGHT_W'(weights[i]);
      owner_next[2*i] = FN_W'(members[i]);
      owner_next[2*i+1] = FN_W'(members[i]);
      sq_busy[2*i+1] = 1'b1;
    end
    spare_base = 2 * members.size();
    base_next[RING_SPARE] = PQ_W'(spare_base);
    count_next[RING_SPARE] = PQ_CNT_W'(NUM_PQ - spare_base);
    for (int pq = spare_base; pq < NUM_PQ; pq++) begin
      owner_next[pq] = FN_W'(RING_SPARE);
    end
    fn_base <= base_next;
    fn_count <= count_next;
    pq_owner <= owner_next;
    pq_owned <= '1;
    fn_weight <= weight_next;
    fn_min <= '0;
    fn_cap <= {NUM_FN{SLOT_W'(NUM_TAGS)}};
    fn_grant_ok <= '1;
    gfence <= 1'b1;
    keep_full = 1'b1;
    drop_pct = 100;
    refuse_pct = 0;
    rel_drop_pct = 0;
    tail_pct = 100;
    adv_pct = 100;
    toggle_per_mille = 0;
    fence_per_mille = 0;
    delete_per_mille = 0;
    ready_period = period;
    create_queues(4095, 4095, 4095, 4095);
    repeat (50) begin
      @(posedge clk);
      cycle++;
      drive_cycle();
      gfence <= 1'b1;
    end

    ring_fn.delete();
    ring_count.delete();
    phase_before = phase;
    phase = PHASE_RING;
    stop = cycle + longint'(4 * RING_GRANTS * period);
    while (ring_fn.size() < RING_GRANTS && cycle < stop) begin
      run_cycles(1);
      gfence <= 1'b0;
    end
    phase = phase_before;
    out_of_turn = ring_errors(members, weights);

    text = "";
    foreach (members[i]) begin
      text = {text, $sformatf(" %0d:%0d", members[i], weights[i])};
    end
    $display(
        "ring of functions (fn:weight)%s, fetch ready every %0d cycles: %0d grants, %0d out of turn",
        text, period, ring_fn.size(), out_of_turn);
    check(ring_fn.size() >= RING_GRANTS, $sformatf(
          "%0d grants of %0d in the ring check", ring_fn.size(), RING_GRANTS));
    check(out_of_turn == 0, $sformatf(
          "%0d grants out of ring order, fetch ready every %0d cycles", out_of_turn, period));

    ready_period = 0;
    keep_full = 1'b0;
    drain_and_clear();
  endtask

  // three to five functions under every period up to 5, the fetch ready in every cycle first
  task automatic run_ring_cases(input bit weighted);
    if (NUM_FN < 16 || NUM_PQ < 16) begin
      $fatal(1, "the ring check needs 16 functions and 16 queues");
    end
    for (int period = 1; period <= 5; period++) begin
      if (weighted) begin
        run_ring(period, '{2, 5, 11}, '{1, 3, 2});
        run_ring(period, '{0, 3, 6, 8, 13}, '{4, 1, 2, 1, 3});
      end else begin
        run_ring(period, '{0, 1, 2}, '{1, 1, 1});
        run_ring(period, '{1, 4, 7, 9}, '{1, 1, 1, 1});
        run_ring(period, '{3, 5, 6, 10, 14}, '{2, 2, 2, 2, 2});
      end
    end
  endtask

  // One function with its admin SQ and RULE_SQS I/O SQs. The other queues go
  // to one other function and stay empty. Every entry is dropped at the fetch
  // and the limits are wide, so only the entries and the rules bind.
  task automatic set_rule_function(input int fn);
    int base;
    int other;
    logic [NUM_FN-1:0][PQ_W-1:0] base_next;
    logic [NUM_FN-1:0][PQ_CNT_W-1:0] count_next;
    logic [NUM_PQ-1:0][FN_W-1:0] owner_next;
    if (NUM_PQ < 2 * (RULE_SQS + 1) || NUM_FN < 2) begin
      $fatal(1, "the admin and held pick checks need %0d queues and 2 functions",
             2 * (RULE_SQS + 1));
    end

    // Wait for an edge first, because Verilator can apply the ranges that
    // set_ranges wrote in the same time step after these.
    @(posedge clk);
    cycle++;
    base  = (fn == 0) ? 0 : NUM_PQ - 1 - RULE_SQS;
    other = (fn == 0) ? 1 : 0;
    base_next = '0;
    count_next = '0;
    base_next[fn] = PQ_W'(base);
    count_next[fn] = PQ_CNT_W'(RULE_SQS + 1);
    base_next[other] = PQ_W'((fn == 0) ? RULE_SQS + 1 : 0);
    count_next[other] = PQ_CNT_W'(NUM_PQ - RULE_SQS - 1);
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      owner_next[pq] = FN_W'((pq >= base && pq <= base + RULE_SQS) ? fn : other);
      sq_busy[pq] = pq > base && pq <= base + RULE_SQS;
      dying_since[pq] = 0;
    end
    fn_base <= base_next;
    fn_count <= count_next;
    pq_owner <= owner_next;
    pq_owned <= '1;
    fn_min <= '0;
    fn_cap <= {NUM_FN{SLOT_W'(NUM_TAGS)}};
    fn_weight <= {NUM_FN{WEIGHT_W'(1)}};
    fn_grant_ok <= '1;
    gfence <= 1'b0;
    rule_fn = fn;
    rule_admin = base;
    rule_io = base + 1;
    ready_pct = 50;
    ready_period = 0;
    keep_full = 1'b1;
    drop_pct = 100;
    refuse_pct = 0;
    rel_drop_pct = 0;
    tail_pct = 100;
    adv_pct = 50;
    toggle_per_mille = 0;
    fence_per_mille = 0;
    delete_per_mille = 0;
  endtask

  task automatic end_rule_function();
    phase = PHASE_RANDOM;
    hold_returns = 1'b0;
    keep_full = 1'b0;
    drain_and_clear();
    rule_fn = -1;
    shared_cq = -1;
    set_ranges();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_busy[pq] = 1'b1;
    end
  endtask

  // The admin SQ empty and the I/O SQs backlogged, the fetch engine ready in
  // about half of the cycles. The admin tail is raised by 1 to 40 entries,
  // and raised again once every entry is granted.
  task automatic run_admin_first(input int fn);
    int tail;
    int size;
    int waited;
    set_rule_function(fn);
    create_queues(4095, 4095, 4095, 4095);
    run_cycles(50);
    size = int'(sq_size[rule_admin]) + 1;
    tail = int'(sq_tail[rule_admin]);
    raises = 0;
    raises_busy = 0;
    raises_failed = 0;
    raise_fail_text = "";
    io_last = -1;
    io_grants = 0;
    io_out_of_turn = 0;
    late_io = '{default: 0};
    phase = PHASE_ADMIN;
    for (int n = 0; n < ADMIN_RAISES; n++) begin
      run_cycles($urandom_range(1, 12));
      tail = (tail + $urandom_range(1, 40)) % size;
      @(posedge clk);
      cycle++;
      drive_cycle();
      sq_tail[rule_admin] <= PTR_W'(tail);
      waited = 0;
      do begin
        run_cycles(1);
        waited++;
      end while (fetch_head[0][rule_admin] != tail && waited < ADMIN_DRAIN_MAX);
      check(fetch_head[0][rule_admin] == tail, $sformatf(
            "admin pq %0d of fn %0d not granted up to its tail %0d in %0d cycles", rule_admin, fn,
            tail, ADMIN_DRAIN_MAX));
    end
    run_cycles(4);
    $display(
        "admin first, fn %0d: %0d raises, %0d with a grant waiting on o_fetch in the cycle after, %0d with an I/O grant before the admin entries%s",
        fn, raises, raises_busy, raises_failed, raise_fail_text);
    $display(
        "I/O grants first offered before the admin entries, by cycles after the raise: 2: %0d, 3: %0d, 4: %0d, 5: %0d, 6: %0d, 7 or more: %0d",
        late_io[2], late_io[3], late_io[4], late_io[5], late_io[6], late_io[7]);
    $display("I/O SQ turn, fn %0d: %0d grants, %0d out of turn", fn, io_grants, io_out_of_turn);
    check(raises == ADMIN_RAISES, $sformatf("%0d admin tail raises seen of %0d", raises,
                                            ADMIN_RAISES));
    check(raises_busy >= ADMIN_RAISES / 4, $sformatf(
          "only %0d raises with a grant waiting on o_fetch", raises_busy));
    check(io_grants >= ADMIN_RAISES, $sformatf("only %0d I/O grants", io_grants));
    end_rule_function();
  endtask

  // Next I/O SQ in the turn after the grant that waits on o_fetch, which is
  // the pick held behind it.
  function automatic int held_pick();
    return rule_io + (int'(fetch_pq) - rule_io + 1) % RULE_SQS;
  endfunction

  function automatic bit io_waiting();
    bit ready_all;
    ready_all = 1'b1;
    for (int pq = rule_io; pq < rule_io + RULE_SQS; pq++) begin
      ready_all &= sq_live[pq] && !sq_dying[pq];
    end
    return ready_all && fetch_valid && !fetch_ready && int'(fetch_pq) >= rule_io
        && int'(fetch_pq) < rule_io + RULE_SQS;
  endfunction

  function automatic int cq_credits(input int cq);
    return int'(cq_size[cq]) - cq_used[0][cq];
  endfunction

  // While a grant waits on o_fetch, the SQ of the pick held behind it, its
  // function or every function loses its eligibility for a few cycles.
  // With HELD_CREDITS the I/O SQs share one small CQ, and the returns stop
  // until the grants have used up its credits.
  task automatic run_held(input held_e kind, input int fn);
    int waited;
    int target;
    held_kind = kind;
    set_rule_function(fn);
    if (kind == HELD_CREDITS) begin
      shared_cq = rule_io;
      create_queues(4095, 4095, 12, 60);
    end else begin
      create_queues(4095, 4095, 4095, 4095);
    end
    run_cycles(50);
    held_hits = 0;
    phase = PHASE_HELD;
    for (int n = 0; n < HELD_ROUNDS; n++) begin
      run_cycles($urandom_range(1, 12));
      if (kind == HELD_CREDITS) begin
        hold_returns = 1'b1;
        waited = 0;
        while (cq_credits(shared_cq) > 0 && waited < HELD_WAIT_MAX) begin
          run_cycles(1);
          waited++;
        end
        check(cq_credits(shared_cq) == 0, $sformatf(
              "cq %0d keeps %0d credits with its returns held", shared_cq, cq_credits(shared_cq)));
        run_cycles($urandom_range(4, 16));
        hold_returns = 1'b0;
        continue;
      end

      // a grant of an I/O SQ waits, and the fetch engine stays busy one more cycle
      waited = 0;
      do begin
        run_cycles(1);
        waited++;
      end while (!io_waiting() && waited < HELD_WAIT_MAX);
      check(io_waiting(), $sformatf("no I/O grant waiting on o_fetch in %0d cycles",
                                    HELD_WAIT_MAX));
      target = held_pick();
      fetch_ready <= 1'b0;
      case (kind)
        HELD_DYING: sq_dying[target] <= 1'b1;
        HELD_GRANT_OK: fn_grant_ok[rule_fn] <= 1'b0;
        HELD_FENCE: gfence <= 1'b1;
        default: ;
      endcase
      repeat ($urandom_range(4, 16)) begin
        @(posedge clk);
        cycle++;
        drive_cycle();
        gfence <= kind == HELD_FENCE;
      end
      fn_grant_ok[rule_fn] <= 1'b1;
      gfence <= 1'b0;

      // a dying SQ is deleted once its grants are back and then created again
      waited = 0;
      while (kind == HELD_DYING && !(sq_live[target] && !sq_dying[target])
             && waited < HELD_WAIT_MAX * 4) begin
        run_cycles(1);
        waited++;
      end
      check(sq_live[target] && !sq_dying[target], $sformatf(
            "pq %0d not created again after its delete", target));
    end
    run_cycles(8);
    $display("held pick, fn %0d, %s: %0d rounds, %0d with the change made while a grant waited",
             fn, kind.name(), HELD_ROUNDS, held_hits);
    check(held_hits >= HELD_ROUNDS / 4, $sformatf(
          "%s reached with a grant waiting on o_fetch in only %0d of %0d rounds", kind.name(),
          held_hits, HELD_ROUNDS));
    end_rule_function();
  endtask

  task automatic finish();
    wait (table_done);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  endtask

  task automatic run_cycles(input int count);
    for (int n = 0; n < count; n++) begin
      @(posedge clk);
      cycle++;
      drive_cycle();
    end
  endtask

  initial begin
    int  total_weight;
    real worst;
    int  rate_grants;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_outstanding[pq] = 0;
      cq_posted[pq] = 0;
      delete_wait[pq] = 0;
      sq_busy[pq] = 1'b1;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      fn_commands[f] = 0;
    end
    for (int m = 0; m < 2; m++) begin
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        fetch_head[m][pq] = 0;
        consumed[m][pq] = 0;
        cq_used[m][pq] = 0;
      end
      for (int f = 0; f < NUM_FN; f++) begin
        inflight[m][f] = 0;
      end
    end

    // random limits: small minimums and caps, so that every limit binds
    set_ranges();
    begin
      int reserve;
      logic [NUM_FN-1:0][SLOT_W-1:0] min_next;
      logic [NUM_FN-1:0][SLOT_W-1:0] cap_next;
      logic [NUM_FN-1:0][WEIGHT_W-1:0] weight_next;
      reserve = NUM_TAGS / 2;
      for (int f = 0; f < NUM_FN; f++) begin
        int min;
        min = $urandom_range(0, reserve / NUM_FN);
        min_next[f] = SLOT_W'(min);
        cap_next[f] = SLOT_W'(min + $urandom_range(1, NUM_TAGS / 4 + 8 - min));
        weight_next[f] = WEIGHT_W'($urandom_range(1, 255));
      end
      fn_min <= min_next;
      fn_cap <= cap_next;
      fn_weight <= weight_next;
      fn_grant_ok <= '1;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // ring order of the functions alone
    void'($value$plusargs("TEST=%s", test_name));
    if (test_name == "fn_ring" || test_name == "fn_ring_weighted") begin
      run_ring_cases(test_name == "fn_ring_weighted");
      finish();
    end else if (test_name == "admin_first") begin
      $timeformat(-9, 0, " ns", 0);
      run_admin_first($urandom_range(1, NUM_VF));
      run_admin_first(0);
      finish();
    end else if (test_name == "held_recheck") begin
      held_e kinds[4];
      int vf;
      $timeformat(-9, 0, " ns", 0);
      kinds = '{HELD_DYING, HELD_GRANT_OK, HELD_FENCE, HELD_CREDITS};
      vf = $urandom_range(1, NUM_VF);
      foreach (kinds[k]) begin
        run_held(kinds[k], vf);
        run_held(kinds[k], 0);
      end
      finish();
    end else if (test_name != "") begin
      $fatal(1, "unknown test %s", test_name);
    end

    create_queues(1, 63, 1, 40);
    run_cycles(RANDOM_CYCLES);
    $display("random: %0d grants, %0d commands", grants, grant_commands);
    check(grants > 0, "no grant in the random phase");
    drain_and_clear();

    // grant rate: every entry dropped at the fetch, so no limit but the entries binds
    phase = PHASE_RATE;
    ready_pct = 100;
    drop_pct = 100;
    refuse_pct = 0;
    tail_pct = 100;
    toggle_per_mille = 0;
    fence_per_mille = 0;
    delete_per_mille = 0;
    gfence <= 1'b0;
    fn_min <= '0;
    fn_cap <= {NUM_FN{SLOT_W'(NUM_TAGS)}};
    fn_weight <= {NUM_FN{WEIGHT_W'(1)}};
    fn_grant_ok <= '1;
    create_queues(512, 1023, 1000, 4000);
    run_cycles(200);
    rate_grants = grants;
    run_cycles(RATE_CYCLES);
    rate_grants = grants - rate_grants;
    $display("FIGURE sched_grant_rate %0.3f grants/cycle", real'(rate_grants) / RATE_CYCLES);
    check(real'(rate_grants) / RATE_CYCLES >= RATE_MIN, $sformatf(
          "grant rate %0.3f below %0.2f", real'(rate_grants) / RATE_CYCLES, RATE_MIN));
    drain_and_clear();

    // grant rate with one I/O SQ of each function written and the rest empty
    phase = PHASE_SPARSE;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_busy[pq] = 1'b0;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      sq_busy[int'(fn_base[f]) + ((fn_count[f] > 1) ? 1 : 0)] = 1'b1;
    end
    gfence <= 1'b0;
    create_queues(512, 1023, 1000, 4000);
    run_cycles(200);
    rate_grants = grants;
    run_cycles(RATE_CYCLES);
    rate_grants = grants - rate_grants;
    $display("FIGURE sched_sparse_grant_rate %0.3f grants/cycle", real'(rate_grants) / RATE_CYCLES);
    check(real'(rate_grants) / RATE_CYCLES >= RATE_MIN, $sformatf(
          "grant rate %0.3f below %0.2f with one SQ of each function written",
          real'(rate_grants) / RATE_CYCLES, RATE_MIN));
    clear_under_load();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      sq_busy[pq] = 1'b1;
    end

    // shares with weights 1, 2, 4, 8 and the slots as the bottleneck
    phase = PHASE_SHARE;
    drop_pct = 0;
    rel_drop_pct = 0;
    latency_min = 2 * NUM_TAGS;
    latency_max = 2 * NUM_TAGS;
    adv_pct = 100;
    gfence <= 1'b0;
    total_weight = 0;
    begin
      logic [NUM_FN-1:0][WEIGHT_W-1:0] weight_next;
      for (int f = 0; f < NUM_FN; f++) begin
        weight_next[f] = WEIGHT_W'(1 << (f % 4));
        total_weight += 1 << (f % 4);
      end
      fn_weight <= weight_next;
    end
    create_queues(512, 1023, 4000, 4000);
    run_cycles(SHARE_WARMUP);
    for (int f = 0; f < NUM_FN; f++) begin
      fn_commands[f] = 0;
    end
    grant_commands = 0;
    run_cycles(SHARE_CYCLES);
    worst = 0.0;
    for (int f = 0; f < NUM_FN; f++) begin
      real share;
      real target;
      real error;
      share  = real'(fn_commands[f]) / real'(grant_commands);
      target = real'(1 << (f % 4)) / real'(total_weight);
      error  = (share - target) / target;
      error  = (error < 0.0) ? -error : error;
      worst  = (error > worst) ? error : worst;
      $display("fn %0d weight %0d: %0d commands, share %0.4f, target %0.4f", f, 1 << (f % 4),
               fn_commands[f], share, target);
    end
    $display("FIGURE sched_share_error %0.2f %%", worst * 100.0);
    check(worst <= SHARE_TOLERANCE, $sformatf("share error %0.3f", worst));
    check(grant_commands > SHARE_CYCLES * 2 / 5, "slots not kept busy in the share phase");
    drain_and_clear();

    // round robin of the I/O SQs while the fetch engine paces the grants
    run_paced(4);
    run_paced(12);
    finish();
  end

endmodule
