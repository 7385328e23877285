module tb_sqs_vqm_host;
  import sqs_vqm_pkg::*;

  localparam int RANDOM_CYCLES = 20000;
  localparam int RATE_CYCLES = 2000;
  localparam int CHUNK_CYCLES = 500;
  localparam int CHECK_DELAY = 2;
  localparam int LAG = 3;
  localparam int TIMEOUT = 200;
  localparam int DB_INDEX_MAX = 511;

  localparam logic [HADDR_W-1:0] REG_NSSR = 13'h020;
  localparam logic [HADDR_W-1:0] REG_CC = 13'h014;
  localparam logic [HADDR_W-1:0] REG_CSTS = 13'h01c;
  localparam logic [HADDR_W-1:0] REG_AQA = 13'h024;
  localparam logic [HADDR_W-1:0] REG_ASQ_LOW = 13'h028;
  localparam logic [HADDR_W-1:0] REG_ASQ_HIGH = 13'h02c;
  localparam logic [HADDR_W-1:0] REG_ACQ_LOW = 13'h030;
  localparam logic [HADDR_W-1:0] REG_ACQ_HIGH = 13'h034;

  typedef struct {
    int fn;
    int addr;
    logic [31:0] data;
    int check;
  } write_t;

  typedef struct {
    int due;
    int pq;
    int value;
  } event_t;

  typedef struct {
    int due;
    dberr_t record;
  } record_t;

  typedef struct {
    int addr;
    logic [31:0] data;
  } hreg_t;

  typedef struct packed {
    logic cc_en;
    logic [1:0] cc_shn;
    logic [ADM_SIZE_W-1:0] asqs;
    logic [ADM_SIZE_W-1:0] acqs;
    logic [ADDR_W-1:0] asq;
    logic [ADDR_W-1:0] acq;
  } vf_regs_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic hw_valid = 1'b0;
  logic hw_ready;
  logic [FN_W-1:0] hw_fn = '0;
  logic [HADDR_W-1:0] hw_addr = '0;
  logic [31:0] hw_data = '0;
  logic hreg_valid;
  logic hreg_ready = 1'b1;
  logic [7:0] hreg_addr;
  logic [31:0] hreg_data;

  logic [NUM_FN-1:0][PQ_W-1:0] fn_base = '0;
  logic [NUM_FN-1:0][PQ_CNT_W-1:0] fn_count = '0;
  logic [NUM_FN-1:0] fn_db_ok = '0;
  logic [NUM_VF-1:0] vf_reg_clear = '0;

  logic [NUM_VF-1:0] vf_cc_en;
  logic [NUM_VF-1:0][1:0] vf_cc_shn;
  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] vf_asqs;
  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] vf_acqs;
  logic [NUM_VF-1:0][ADDR_W-1:0] vf_asq;
  logic [NUM_VF-1:0][ADDR_W-1:0] vf_acq;

  logic [NUM_PQ-1:0] sq_live = '0;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] sq_size = '0;
  logic [NUM_PQ-1:0] cq_live = '0;
  logic [NUM_PQ-1:0][QSIZE_W-1:0] cq_size = '0;
  logic sq_create_valid = 1'b0;
  logic [PQ_W-1:0] sq_create_pq = '0;
  logic cq_create_valid = 1'b0;
  logic [PQ_W-1:0] cq_create_pq = '0;
  logic [NUM_PQ-1:0][PTR_W-1:0] cq_tail = '0;

  logic [NUM_PQ-1:0][PTR_W-1:0] sq_tail;
  logic cq_adv_valid;
  logic [PQ_W-1:0] cq_adv_pq;
  logic [PTR_W-1:0] cq_adv_delta;
  logic cqh_valid;
  logic cqh_ready = 1'b1;
  logic [PQ_W-1:0] cqh_pq;
  logic [PTR_W-1:0] cqh_head;
  logic dberr_valid;
  dberr_t dberr;
  logic db_drop;
  logic db_err;

  sqs_vqm_host dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hw_valid       (hw_valid),
      .o_hw_ready       (hw_ready),
      .i_hw_fn          (hw_fn),
      .i_hw_addr        (hw_addr),
      .i_hw_data        (hw_data),
      .o_hreg_valid     (hreg_valid),
      .i_hreg_ready     (hreg_ready),
      .o_hreg_addr      (hreg_addr),
      .o_hreg_data      (hreg_data),
      .i_fn_base        (fn_base),
      .i_fn_count       (fn_count),
      .i_fn_db_ok       (fn_db_ok),
      .i_vf_reg_clear   (vf_reg_clear),
      .o_vf_cc_en       (vf_cc_en),
      .o_vf_cc_shn      (vf_cc_shn),
      .o_vf_asqs        (vf_asqs),
      .o_vf_acqs        (vf_acqs),
      .o_vf_asq         (vf_asq),
      .o_vf_acq         (vf_acq),
      .i_sq_live        (sq_live),
      .i_sq_size        (sq_size),
      .i_cq_live        (cq_live),
      .i_cq_size        (cq_size),
      .i_sq_create_valid(sq_create_valid),
      .i_sq_create_pq   (sq_create_pq),
      .i_cq_create_valid(cq_create_valid),
      .i_cq_create_pq   (cq_create_pq),
      .i_cq_tail        (cq_tail),
      .o_sq_tail        (sq_tail),
      .o_cq_adv_valid   (cq_adv_valid),
      .o_cq_adv_pq      (cq_adv_pq),
      .o_cq_adv_delta   (cq_adv_delta),
      .o_cqh_valid      (cqh_valid),
      .i_cqh_ready      (cqh_ready),
      .o_cqh_pq         (cqh_pq),
      .o_cqh_head       (cqh_head),
      .o_dberr_valid    (dberr_valid),
      .o_dberr          (dberr),
      .o_db_drop        (db_drop),
      .o_db_err         (db_err)
  );

  always #5 clk = ~clk;

  // reference model
  int model_sq_tail[NUM_PQ];
  int model_cq_head[NUM_PQ];
  vf_regs_t model_vf[NUM_VF];
  int tail_seen[LAG+1][NUM_PQ];
  vf_regs_t vf_seen[LAG+1][NUM_VF];
  write_t pipe[$];
  event_t adv_expected[$];
  event_t cqh_expected[$];
  record_t dberr_expected[$];
  hreg_t hreg_expected[$];
  int drop_expected[$];
  int err_expected[$];

  // environment
  int cycle = 0;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  int taken = 0;
  int waits = 0;
  int drops = 0;
  int invalid = 0;
  int accepted = 0;
  bit bounded = 1'b1;
  bit held_hreg = 1'b0;
  bit held_cqh = 1'b0;
  bit reset_before = 1'b0;
  bit reset_two_before = 1'b0;
  hreg_t hreg_before;
  event_t cqh_before;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) begin
        $error("%s at cycle %0d", what, cycle);
      end
    end
  endfunction

  function automatic int distance(int from, int to, int size);
    return (to - from + size + 1) % (size + 1);
  endfunction

  function automatic vf_regs_t vf_zero();
    vf_regs_t regs;
    regs = '0;
    return regs;
  endfunction

  function automatic void model_reset();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      model_sq_tail[pq] = 0;
      model_cq_head[pq] = 0;
      for (int lag = 0; lag <= LAG; lag++) begin
        tail_seen[lag][pq] = 0;
      end
    end
    for (int vf = 0; vf < NUM_VF; vf++) begin
      model_vf[vf] = vf_zero();
      for (int lag = 0; lag <= LAG; lag++) begin
        vf_seen[lag][vf] = vf_zero();
      end
    end
    pipe.delete();
    adv_expected.delete();
    cqh_expected.delete();
    dberr_expected.delete();
    hreg_expected.delete();
    drop_expected.delete();
    err_expected.delete();
  endfunction

  function automatic void push_error(int fn, int index, dberr_e kind, logic [31:0] data);
    record_t entry;
    entry.due = cycle;
    entry.record.kind = kind;
    entry.record.fn = FN_W'(fn);
    entry.record.vqid = DB_IDX_W'(index);
    entry.record.value = data;
    dberr_expected.push_back(entry);
    err_expected.push_back(cycle);
    invalid++;
  endfunction

  function automatic void vf_register(int vf, int offset, logic [31:0] data);
    case (offset)
      int'(REG_CC): begin
        model_vf[vf].cc_en  = data[0];
        model_vf[vf].cc_shn = data[15:14];
      end
      int'(REG_AQA): begin
        model_vf[vf].asqs = data[11:0];
        model_vf[vf].acqs = data[27:16];
      end
      int'(REG_ASQ_LOW): model_vf[vf].asq[31:0] = data;
      int'(REG_ASQ_HIGH): model_vf[vf].asq[63:32] = data;
      int'(REG_ACQ_LOW): model_vf[vf].acq[31:0] = data;
      int'(REG_ACQ_HIGH): model_vf[vf].acq[63:32] = data;
      default: ;
    endcase
  endfunction

  // one write in its check cycle, against the inputs of that cycle
  function automatic void check_write(write_t write);
    int index;
    int pq;
    int value;
    int size;
    bit is_cq;
    if (write.addr < int'(DB_BASE)) begin
      if (write.fn == 0 && write.addr < 'h100) begin
        hreg_expected.push_back('{write.addr & 'hff, write.data});
      end else if (write.fn != 0) begin
        vf_register(write.fn - 1, write.addr & 'hffc, write.data);
      end
      return;
    end
    index = (write.addr - int'(DB_BASE)) >> 3;
    is_cq = write.addr[2];
    value = int'(write.data[15:0]);
    if (!fn_db_ok[write.fn]) begin
      drop_expected.push_back(cycle);
      drops++;
      return;
    end
    pq = int'(fn_base[write.fn]) + index;
    if (index >= int'(fn_count[write.fn]) || pq >= NUM_PQ || !(is_cq ? cq_live[pq] : sq_live[pq]))
        begin
      push_error(write.fn, index, DBERR_INVALID_REG, write.data);
      return;
    end
    size = int'(is_cq ? cq_size[pq] : sq_size[pq]);
    if (value > size) begin
      push_error(write.fn, index, DBERR_INVALID_VALUE, write.data);
      return;
    end
    if (is_cq) begin
      int head;
      int delta;
      head = model_cq_head[pq];
      if (distance(head, value, size) > distance(head, int'(cq_tail[pq]), size)) begin
        push_error(write.fn, index, DBERR_INVALID_VALUE, write.data);
        return;
      end
      delta = distance(head, value, size);
      model_cq_head[pq] = value;
      if (delta != 0) begin
        adv_expected.push_back('{cycle, pq, delta});
      end
      cqh_expected.push_back('{cycle, pq, value});
    end else begin
      model_sq_tail[pq] = value;
    end
    accepted++;
  endfunction

  // an event at the ports against the oldest one expected, and none overdue
  function automatic void match_due(int due, string what);
    if (bounded) begin
      check(cycle - due <= LAG, $sformatf("%s %0d cycles after its check", what, cycle - due));
    end
  endfunction

  function automatic void check_overdue();
    if (!bounded) begin
      return;
    end
    check(!(drop_expected.size() > 0 && cycle - drop_expected[0] > LAG), "DB_DROP pulse missing");
    check(!(err_expected.size() > 0 && cycle - err_expected[0] > LAG), "DB_ERR pulse missing");
    check(!(dberr_expected.size() > 0 && cycle - dberr_expected[0].due > LAG),
          "error record missing");
    check(!(adv_expected.size() > 0 && cycle - adv_expected[0].due > LAG),
          "CQ credit return missing");
    check(!(cqh_expected.size() > 0 && cycle - cqh_expected[0].due > LAG), "CQ head missing");
    while (drop_expected.size() > 0 && cycle - drop_expected[0] > LAG)
    void'(drop_expected.pop_front());
    while (err_expected.size() > 0 && cycle - err_expected[0] > LAG)
    void'(err_expected.pop_front());
    while (dberr_expected.size() > 0 && cycle - dberr_expected[0].due > LAG) begin
      void'(dberr_expected.pop_front());
    end
    while (adv_expected.size() > 0 && cycle - adv_expected[0].due > LAG) begin
      void'(adv_expected.pop_front());
    end
    while (cqh_expected.size() > 0 && cycle - cqh_expected[0].due > LAG) begin
      void'(cqh_expected.pop_front());
    end
  endfunction

  function automatic void check_outputs();
    if (db_drop) begin
      check(drop_expected.size() > 0, "DB_DROP pulse for no dropped doorbell");
      if (drop_expected.size() > 0) begin
        match_due(drop_expected.pop_front(), "DB_DROP pulse");
      end
    end
    if (db_err) begin
      check(err_expected.size() > 0, "DB_ERR pulse for no invalid doorbell");
      if (err_expected.size() > 0) begin
        match_due(err_expected.pop_front(), "DB_ERR pulse");
      end
    end
    if (dberr_valid) begin
      check(dberr_expected.size() > 0, $sformatf(
            "error record fn %0d index %0d for no invalid doorbell", dberr.fn, dberr.vqid));
      if (dberr_expected.size() > 0) begin
        record_t entry;
        entry = dberr_expected.pop_front();
        check(dberr == entry.record, $sformatf(
              "error record kind %0d fn %0d index %0d value %h, model %0d %0d %0d %h",
              dberr.kind,
              dberr.fn,
              dberr.vqid,
              dberr.value,
              entry.record.kind,
              entry.record.fn,
              entry.record.vqid,
              entry.record.value
              ));
        match_due(entry.due, "error record");
      end
    end
    if (cq_adv_valid && cq_adv_delta != '0) begin
      check(adv_expected.size() > 0, $sformatf(
            "credit return on cq %0d for no head doorbell", cq_adv_pq));
      if (adv_expected.size() > 0) begin
        event_t entry;
        entry = adv_expected.pop_front();
        check(int'(cq_adv_pq) == entry.pq && int'(cq_adv_delta) == entry.value, $sformatf(
              "credit return cq %0d delta %0d, model cq %0d delta %0d",
              cq_adv_pq,
              cq_adv_delta,
              entry.pq,
              entry.value
              ));
        match_due(entry.due, "credit return");
      end
    end
    if (cqh_valid) begin
      event_t seen;
      seen = '{0, int'(cqh_pq), int'(cqh_head)};
      check(!held_cqh || (seen.pq == cqh_before.pq && seen.value == cqh_before.value),
            "CQ head changed while waiting");
      if (cqh_ready) begin
        check(cqh_expected.size() > 0, $sformatf("CQ head on cq %0d for no head doorbell", cqh_pq));
        if (cqh_expected.size() > 0) begin
          event_t entry;
          entry = cqh_expected.pop_front();
          check(seen.pq == entry.pq && seen.value == entry.value, $sformatf(
                "CQ head cq %0d head %0d, model cq %0d head %0d",
                cqh_pq,
                cqh_head,
                entry.pq,
                entry.value
                ));
        end
      end
      cqh_before = seen;
    end
    held_cqh = cqh_valid && !cqh_ready;
    if (hreg_valid) begin
      hreg_t seen;
      seen = '{int'(hreg_addr), hreg_data};
      check(!held_hreg || (seen.addr == hreg_before.addr && seen.data == hreg_before.data),
            "PF register write changed while waiting");
      if (hreg_ready) begin
        check(hreg_expected.size() > 0, $sformatf(
              "PF register write %h for no host write", hreg_addr));
        if (hreg_expected.size() > 0) begin
          hreg_t entry;
          entry = hreg_expected.pop_front();
          check(seen.addr == entry.addr && seen.data == entry.data, $sformatf(
                "PF register write %h data %h, model %h data %h",
                hreg_addr,
                hreg_data,
                entry.addr,
                entry.data
                ));
        end
      end
      hreg_before = seen;
    end
    held_hreg = hreg_valid && !hreg_ready;
  endfunction

  // register outputs hold a model value of the last LAG cycles
  function automatic void check_levels();
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      bit found;
      found = 1'b0;
      for (int lag = 0; lag <= LAG; lag++) begin
        found |= int'(sq_tail[pq]) == tail_seen[lag][pq];
      end
      check(found, $sformatf("sq %0d tail %0d, model %0d", pq, sq_tail[pq], model_sq_tail[pq]));
    end
    for (int vf = 0; vf < NUM_VF; vf++) begin
      vf_regs_t seen;
      bit found;
      seen  = '{vf_cc_en[vf], vf_cc_shn[vf], vf_asqs[vf], vf_acqs[vf], vf_asq[vf], vf_acq[vf]};
      found = 1'b0;
      for (int lag = 0; lag <= LAG; lag++) begin
        found |= seen == vf_seen[lag][vf];
      end
      check(found, $sformatf("registers of fn %0d %h, model %h", vf + 1, seen, model_vf[vf]));
    end
  endfunction

  function automatic void shift_seen();
    for (int lag = LAG; lag > 0; lag--) begin
      tail_seen[lag] = tail_seen[lag-1];
      vf_seen[lag]   = vf_seen[lag-1];
    end
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      tail_seen[0][pq] = model_sq_tail[pq];
    end
    for (int vf = 0; vf < NUM_VF; vf++) begin
      vf_seen[0][vf] = model_vf[vf];
    end
  endfunction

  // every cycle: creates and clears, then the write due for its check
  always @(posedge clk) begin
    cycle++;
    if (reset_before || reset_two_before) begin
      check(
          !hw_ready && !hreg_valid && !cqh_valid && !dberr_valid && !cq_adv_valid && !db_drop
            && !db_err,
          "valid or ready high after an edge with i_rst_n low or the first high");
    end
    reset_two_before = reset_before;
    reset_before = !rst_n;
    if (!rst_n) begin
      model_reset();
      held_hreg = 1'b0;
      held_cqh  = 1'b0;
    end else begin
      if (sq_create_valid) begin
        model_sq_tail[sq_create_pq] = 0;
      end
      if (cq_create_valid) begin
        model_cq_head[cq_create_pq] = 0;
      end
      for (int vf = 0; vf < NUM_VF; vf++) begin
        if (vf_reg_clear[vf]) begin
          model_vf[vf] = vf_zero();
        end
      end
      while (pipe.size() > 0 && pipe[0].check <= cycle) begin
        check_write(pipe.pop_front());
      end
      if (hw_valid && hw_ready) begin
        pipe.push_back('{int'(hw_fn), int'(hw_addr), hw_data, cycle + CHECK_DELAY});
        taken++;
      end
      if (hw_valid && !hw_ready) begin
        waits++;
      end
      shift_seen();
      check_outputs();
      check_overdue();
      if (bounded) begin
        check_levels();
      end
    end
  end

  function automatic int db_addr(int index, bit is_cq);
    return int'(DB_BASE) + 8 * index + (is_cq ? 4 : 0) + $urandom_range(0, 3);
  endfunction

  // one host write, back to back with the next
  task automatic host_write(int fn, int addr, logic [31:0] data);
    int waited = 0;
    hw_valid <= 1'b1;
    hw_fn <= FN_W'(fn);
    hw_addr <= HADDR_W'(addr);
    hw_data <= data;
    do begin
      @(posedge clk);
      waited++;
    end while (!hw_ready && waited < TIMEOUT);
    check(waited < TIMEOUT, "host write not taken");
    hw_valid <= 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // nothing left in the pipe and every expected event seen
  task automatic settle();
    int waited = 0;
    hw_valid <= 1'b0;
    while ((pipe.size() > 0 || cqh_expected.size() > 0 || hreg_expected.size() > 0)
           && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    idle(LAG + 2);
    check(
        pipe.size() == 0 && cqh_expected.size() == 0 && hreg_expected.size() == 0
          && adv_expected.size() == 0 && dberr_expected.size() == 0 && drop_expected.size() == 0
          && err_expected.size() == 0,
        "expected events not seen");
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      check(int'(sq_tail[pq]) == model_sq_tail[pq], $sformatf(
            "sq %0d tail %0d after settling, model %0d", pq, sq_tail[pq], model_sq_tail[pq]));
    end
    for (int vf = 0; vf < NUM_VF; vf++) begin
      vf_regs_t seen;
      seen = '{vf_cc_en[vf], vf_cc_shn[vf], vf_asqs[vf], vf_acqs[vf], vf_asq[vf], vf_acq[vf]};
      check(seen == model_vf[vf], $sformatf(
            "registers of fn %0d %h after settling, model %h", vf + 1, seen, model_vf[vf]));
    end
  endtask

  // the offer in flight is taken before the stream goes idle
  task automatic end_writes();
    do @(posedge clk); while (hw_valid && !hw_ready);
    hw_valid <= 1'b0;
  endtask

  // a queue that lives is deleted first, as a create never finds its queue alive
  task automatic create_sq(int pq, int size);
    if (sq_live[pq]) begin
      sq_live[pq] <= 1'b0;
      @(posedge clk);
    end
    sq_live[pq] <= 1'b1;
    sq_size[pq] <= QSIZE_W'(size);
    sq_create_valid <= 1'b1;
    sq_create_pq <= PQ_W'(pq);
    @(posedge clk);
    sq_create_valid <= 1'b0;
  endtask

  task automatic create_cq(int pq, int size);
    if (cq_live[pq]) begin
      cq_live[pq] <= 1'b0;
      @(posedge clk);
    end
    cq_live[pq] <= 1'b1;
    cq_size[pq] <= QSIZE_W'(size);
    cq_tail[pq] <= '0;
    cq_create_valid <= 1'b1;
    cq_create_pq <= PQ_W'(pq);
    @(posedge clk);
    cq_create_valid <= 1'b0;
  endtask

  // the pf takes the remainder, and with three or more vfs the last has no queue
  task automatic set_ranges();
    int per;
    int base;
    per  = NUM_PQ / NUM_FN;
    base = 0;
    for (int fn = 0; fn < NUM_FN; fn++) begin
      int count;
      count = (fn == 0) ? per + NUM_PQ % NUM_FN : per;
      if (NUM_VF > 2 && fn == NUM_VF) begin
        count = 0;
      end
      fn_base[fn]  <= PQ_W'((count == 0) ? 0 : base);
      fn_count[fn] <= PQ_CNT_W'(count);
      base += count;
    end
  endtask

  function automatic int vf_offset();
    int offsets[6] = '{REG_CC, REG_AQA, REG_ASQ_LOW, REG_ASQ_HIGH, REG_ACQ_LOW, REG_ACQ_HIGH};
    return offsets[$urandom_range(0, 5)];
  endfunction

  task automatic test_reset();
    repeat (3) begin
      @(posedge clk);
    end
    rst_n <= 1'b1;
    idle(3);
    for (int vf = 0; vf < NUM_VF; vf++) begin
      check(
          !vf_cc_en[vf] && vf_cc_shn[vf] == '0 && vf_asqs[vf] == '0 && vf_acqs[vf] == '0
            && vf_asq[vf] == '0 && vf_acq[vf] == '0,
          $sformatf("fn %0d registers not 0", vf + 1));
    end
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      check(sq_tail[pq] == '0, $sformatf("sq %0d tail not 0", pq));
    end
  endtask

  task automatic test_pf_registers();
    int offsets[9] = '{'h000, 'h014, 'h020, 'h024, 'h028, 'h02c, 'h030, 'h034, 'h0fc};
    foreach (offsets[n]) begin
      host_write(0, offsets[n] + n % 4, $urandom());
    end
    host_write(0, 'h100, $urandom());
    host_write(0, 'hffc, $urandom());
    settle();

    // the host stream waits behind a pf write that is not taken
    hreg_ready <= 1'b0;
    fork
      begin
        for (int n = 0; n < 6; n++) begin
          host_write(0, 'h14, 32'h4600_0001 + n);
        end
        host_write(1, REG_CC, 32'h1);
      end
      begin
        idle(20);
        hreg_ready <= 1'b1;
      end
    join
    settle();
    check(vf_cc_en[0], "VF write behind waiting PF writes lost");
  endtask

  task automatic test_vf_registers();
    vf_regs_t expected;
    int vf = NUM_VF - 1;
    host_write(vf + 1, REG_CC, 32'hffff_ffff);
    host_write(vf + 1, REG_AQA, 32'hffff_ffff);
    host_write(vf + 1, REG_ASQ_LOW, 32'h1234_5678);
    host_write(vf + 1, REG_ASQ_HIGH, 32'h9abc_def0);
    host_write(vf + 1, REG_ACQ_LOW + 3, 32'h0fed_cba9);
    host_write(vf + 1, REG_ACQ_HIGH + 1, 32'h8765_4321);
    settle();
    expected = '{1'b1, 2'b11, 12'hfff, 12'hfff, 64'h9abc_def0_1234_5678, 64'h8765_4321_0fed_cba9};
    check(model_vf[vf] == expected, "model of the kept fields");
    check(
        vf_cc_en[vf] && vf_cc_shn[vf] == 2'b11 && vf_asqs[vf] == 12'hfff
          && vf_acqs[vf] == 12'hfff && vf_asq[vf] == expected.asq && vf_acq[vf] == expected.acq,
        "VF registers not kept");

    // fields outside the kept bits, nssr and other offsets change nothing
    host_write(vf + 1, REG_CC, 32'h0000_3ffe);
    host_write(vf + 1, REG_AQA, 32'hf000_f000);
    host_write(vf + 1, REG_NSSR, 32'h4e56_4d65);
    host_write(vf + 1, REG_CSTS, 32'hffff_ffff);
    host_write(vf + 1, 'h000, 32'hffff_ffff);
    host_write(vf + 1, 'h038, 32'hffff_ffff);
    host_write(vf + 1, 'hffc, 32'hffff_ffff);
    settle();
    check(!vf_cc_en[vf] && vf_cc_shn[vf] == 2'b00 && vf_asqs[vf] == '0 && vf_acqs[vf] == '0,
          "CC or AQA bits outside the kept fields taken");
    check(vf_asq[vf] == expected.asq && vf_acq[vf] == expected.acq,
          "ignored VF offsets changed a register");
    check(hreg_expected.size() == 0, "VF write passed to sqs_eru");

    // registers of one vf only, and its clear
    for (int other = 0; other < NUM_VF; other++) begin
      host_write(other + 1, REG_ASQ_LOW, 32'h100 * (other + 1));
      host_write(other + 1, REG_CC, 32'h1);
    end
    settle();
    for (int other = 0; other < NUM_VF; other++) begin
      check(vf_asq[other][31:0] == 32'h100 * (other + 1) && vf_cc_en[other], $sformatf(
            "fn %0d registers mixed with another", other + 1));
    end
    vf_reg_clear[0] <= 1'b1;
    @(posedge clk);
    vf_reg_clear[0] <= 1'b0;
    idle(LAG + 1);
    check(!vf_cc_en[0] && vf_asq[0] == '0, "VF registers kept after their clear");
    if (NUM_VF > 1) begin
      check(vf_cc_en[1] && vf_asq[1][31:0] == 32'h200, "clear reached another VF");
    end
  endtask

  // the checks in their order, on fn 1 and the pf
  task automatic test_doorbells();
    int fn = 1;
    int base;
    int count;
    base  = int'(fn_base[fn]);
    count = int'(fn_count[fn]);
    fn_db_ok[0]  <= 1'b1;
    fn_db_ok[fn] <= 1'b1;
    create_cq(base, 15);
    create_sq(base, 31);
    idle(2);

    // accepted, every value of the size
    host_write(fn, db_addr(0, 0), 32'hdead_0005);
    host_write(fn, db_addr(0, 0), 32'h0000_001f);
    settle();
    check(int'(sq_tail[base]) == 31, "SQ tail equal to the size not taken");
    host_write(fn, db_addr(0, 0), 32'h0000_0020);
    host_write(fn, db_addr(0, 0), 32'h0000_ffff);
    host_write(fn, db_addr(0, 0), 32'h0000_0000);
    settle();
    check(sq_tail[base] == '0, "SQ tail 0 not taken");

    // dropped while not accepting, nothing recorded
    fn_db_ok[fn] <= 1'b0;
    host_write(fn, db_addr(0, 0), 32'h3);
    host_write(fn, db_addr(0, 1), 32'h0);
    host_write(fn, db_addr(count, 0), 32'h3);
    settle();
    fn_db_ok[fn] <= 1'b1;

    // not accepting exactly in the check cycle, and one cycle later
    host_write(fn, db_addr(0, 0), 32'h4);
    idle(CHECK_DELAY - 1);
    fn_db_ok[fn] <= 1'b0;
    @(posedge clk);
    fn_db_ok[fn] <= 1'b1;
    settle();
    check(sq_tail[base] == '0, "doorbell taken although dropped in its check cycle");
    host_write(fn, db_addr(0, 0), 32'h6);
    idle(CHECK_DELAY);
    fn_db_ok[fn] <= 1'b0;
    @(posedge clk);
    fn_db_ok[fn] <= 1'b1;
    settle();
    check(int'(sq_tail[base]) == 6, "doorbell dropped after its check cycle");
    fn_db_ok[fn] <= 1'b0;
    host_write(fn, db_addr(0, 0), 32'h7);
    idle(CHECK_DELAY - 1);
    fn_db_ok[fn] <= 1'b1;
    settle();
    check(int'(sq_tail[base]) == 7, "doorbell dropped although accepted in its check cycle");

    // invalid register: index at or past the count, queue absent
    host_write(fn, db_addr(count, 0), 32'h1234_0001);
    host_write(fn, db_addr(count, 1), 32'h0);
    host_write(fn, db_addr(DB_INDEX_MAX, 1), 32'hffff_ffff);
    if (count > 1) begin
      host_write(fn, db_addr(count - 1, 0), 32'h1);
      host_write(fn, db_addr(count - 1, 1), 32'h1);
    end
    sq_live[base] <= 1'b0;
    host_write(fn, db_addr(0, 0), 32'h2);
    host_write(fn, db_addr(0, 1), 32'h0);
    settle();
    sq_live[base] <= 1'b1;
    cq_live[base] <= 1'b0;
    host_write(fn, db_addr(0, 1), 32'h0);
    host_write(fn, db_addr(0, 0), 32'h2);
    settle();
    check(int'(sq_tail[base]) == 2, "SQ doorbell refused while only its CQ is absent");
    cq_live[base] <= 1'b1;

    // cq heads against the posted tail, with wrap
    cq_tail[base] <= 16'd10;
    idle(1);
    host_write(fn, db_addr(0, 1), 32'h0000_000b);
    host_write(fn, db_addr(0, 1), 32'h0000_0010);
    host_write(fn, db_addr(0, 1), 32'h0000_0004);
    host_write(fn, db_addr(0, 1), 32'h0000_0004);
    host_write(fn, db_addr(0, 1), 32'hbeef_000a);
    host_write(fn, db_addr(0, 1), 32'h0000_0003);
    settle();
    cq_tail[base] <= 16'd2;
    idle(1);
    host_write(fn, db_addr(0, 1), 32'h0000_000f);
    host_write(fn, db_addr(0, 1), 32'h0000_0003);
    host_write(fn, db_addr(0, 1), 32'h0000_0002);
    host_write(fn, db_addr(0, 1), 32'h0000_0009);
    settle();
    check(model_cq_head[base] == 2, "model head after the wrap");

    // the posted tail moves in the check cycle
    host_write(fn, db_addr(0, 1), 32'h5);
    idle(CHECK_DELAY - 1);
    cq_tail[base] <= 16'd6;
    settle();
    check(model_cq_head[base] == 5, "model head after a tail in the check cycle");
    host_write(fn, db_addr(0, 1), 32'h7);
    idle(CHECK_DELAY);
    cq_tail[base] <= 16'd8;
    settle();

    // creates in the check cycle: pointers 0 and the new size
    host_write(fn, db_addr(0, 0), 32'h1e);
    sq_live[base] <= 1'b0;
    cq_live[base] <= 1'b0;
    host_write(fn, db_addr(0, 1), 32'h0);
    idle(CHECK_DELAY - 2);
    sq_live[base] <= 1'b1;
    sq_size[base] <= 16'd63;
    sq_create_valid <= 1'b1;
    sq_create_pq <= PQ_W'(base);
    cq_live[base] <= 1'b1;
    cq_size[base] <= 16'd3;
    cq_tail[base] <= '0;
    cq_create_valid <= 1'b1;
    cq_create_pq <= PQ_W'(base);
    @(posedge clk);
    sq_create_valid <= 1'b0;
    cq_create_valid <= 1'b0;
    settle();
    check(int'(sq_tail[base]) == 30 && model_cq_head[base] == 0, "writes in the create cycle");
    host_write(fn, db_addr(0, 0), 32'h3f);
    create_sq(base, 7);
    settle();
    check(sq_tail[base] == '0, "SQ tail not restarted by its create");
    host_write(fn, db_addr(0, 1), 32'h1);
    settle();

    // consecutive doorbells of one queue
    cq_tail[base] <= 16'd3;
    idle(1);
    host_write(fn, db_addr(0, 1), 32'h2);
    host_write(fn, db_addr(0, 1), 32'h3);
    host_write(fn, db_addr(0, 1), 32'h2);
    host_write(fn, db_addr(0, 0), 32'h7);
    host_write(fn, db_addr(0, 0), 32'h8);
    host_write(fn, db_addr(0, 0), 32'h1);
    settle();
    check(int'(sq_tail[base]) == 1 && model_cq_head[base] == 3, "consecutive doorbells");

    // pf admin queues at pq 0, and a burst of errors with no gap
    create_cq(0, 7);
    create_sq(0, 7);
    host_write(0, db_addr(0, 0), 32'h5);
    for (int n = 0; n < 3 * DBERR_DEPTH; n++) begin
      host_write(n % 2 == 0 ? 0 : fn, db_addr(DB_INDEX_MAX - n, n % 2), 32'hc0de_0000 + n);
    end
    host_write(0, db_addr(0, 0), 32'h8);
    settle();
    check(int'(sq_tail[0]) == 5, "PF doorbell lost behind errors");
  endtask

  // back to back writes of every kind, every cycle taken
  task automatic test_rate();
    int start_taken;
    int start_waits;
    int writes;
    int stalled;
    int fn;
    fn = NUM_VF;
    fn_db_ok <= '1;
    create_cq(int'(fn_base[0]), 1023);
    create_sq(int'(fn_base[0]), 1023);
    cq_tail[0] <= 16'd1000;
    idle(2);
    start_taken = taken;
    start_waits = waits;
    for (int n = 0; n < RATE_CYCLES; n++) begin
      case (n % 5)
        0: host_write(0, db_addr(0, 0), n % 1024);
        1: host_write(0, db_addr(0, 1), (n / 5) % 1000);
        2: host_write(fn, db_addr(DB_INDEX_MAX, 0), n);
        3: host_write(fn, REG_ASQ_LOW, n);
        default: host_write(0, db_addr(n % 3, n % 2), 32'hffff);
      endcase
    end
    settle();
    writes  = taken - start_taken;
    stalled = waits - start_waits;
    $display("FIGURE host_write_rate %0.3f writes/cycle", real'(writes) / real'(writes + stalled));
    check(writes == RATE_CYCLES && stalled == 0, $sformatf(
          "%0d writes taken in %0d cycles", writes, writes + stalled));
  endtask

  // random traffic: state moves while the outputs are taken at once, then
  // backpressure with the state held still
  task automatic drive_random(bit stall);
    int fn;
    int index;
    int pq;
    if (stall) begin
      hreg_ready <= $urandom_range(0, 99) < 60;
      cqh_ready  <= $urandom_range(0, 99) < 60;
    end else begin
      for (fn = 0; fn < NUM_FN; fn++) begin
        if ($urandom_range(0, 999) < (fn_db_ok[fn] ? 10 : 100)) begin
          fn_db_ok[fn] <= !fn_db_ok[fn];
        end
      end
      sq_create_valid <= 1'b0;
      cq_create_valid <= 1'b0;
      pq = $urandom_range(0, NUM_PQ - 1);
      case ($urandom_range(
          0, 199
      ))
        0: begin
          sq_live[pq] <= 1'b0;
        end
        1: begin
          cq_live[pq] <= 1'b0;
        end
        6, 7, 8, 9:
        if (!sq_live[pq]) begin
          sq_live[pq] <= 1'b1;
          sq_size[pq] <= QSIZE_W'($urandom_range(0, 9) == 0 ? 16'hffff : $urandom_range(1, 63));
          sq_create_valid <= 1'b1;
          sq_create_pq <= PQ_W'(pq);
        end
        10, 11, 12, 13:
        if (!cq_live[pq]) begin
          cq_live[pq] <= 1'b1;
          cq_size[pq] <= QSIZE_W'($urandom_range(0, 9) == 0 ? 16'hffff : $urandom_range(1, 63));
          cq_tail[pq] <= '0;
          cq_create_valid <= 1'b1;
          cq_create_pq <= PQ_W'(pq);
        end
        default: begin
          if (cq_live[pq] && $urandom_range(0, 3) == 0) begin
            int size;
            size = int'(cq_size[pq]);
            if (distance(model_cq_head[pq], int'(cq_tail[pq]), size) < size) begin
              cq_tail[pq] <= PTR_W'((int'(cq_tail[pq]) + 1) % (size + 1));
            end
          end
        end
      endcase
    end
    if (hw_valid && !hw_ready) begin
      return;
    end
    hw_valid <= 1'b0;
    if ($urandom_range(0, 99) < 15) begin
      return;
    end
    fn = $urandom_range(0, NUM_FN - 1);
    hw_valid <= 1'b1;
    hw_fn <= FN_W'(fn);
    hw_data <= $urandom();
    case ($urandom_range(
        0, 19
    ))
      0: hw_addr <= HADDR_W'(fn == 0 ? $urandom_range(0, 'hff) : vf_offset());
      1: hw_addr <= HADDR_W'($urandom_range(0, 'hfff));
      2: hw_addr <= HADDR_W'(db_addr($urandom_range(0, DB_INDEX_MAX), $urandom_range(0, 1)));
      default: begin
        bit is_cq;
        int size;
        int value;
        index = (fn_count[fn] == 0) ? 0 : $urandom_range(0, int'(fn_count[fn]) - 1);
        pq = int'(fn_base[fn]) + index;
        is_cq = $urandom_range(0, 1);
        hw_addr <= HADDR_W'(db_addr(index, is_cq));
        size = int'(is_cq ? cq_size[pq] : sq_size[pq]);
        if (is_cq) begin
          value = (model_cq_head[pq] + $urandom_range(
                   0, distance(model_cq_head[pq], int'(cq_tail[pq]), size) + 1)) % (size + 1);
        end else begin
          value = $urandom_range(0, size);
        end
        if ($urandom_range(0, 19) == 0) begin
          value = $urandom_range(size, 'hffff);
        end
        hw_data <= {16'($urandom()), value[15:0]};
      end
    endcase
  endtask

  task automatic test_random();
    set_ranges();
    fn_db_ok <= '1;
    for (int pq = 0; pq < NUM_PQ; pq++) begin
      create_cq(pq, $urandom_range(1, 63));
      create_sq(pq, $urandom_range(1, 63));
    end
    for (int chunk = 0; chunk < RANDOM_CYCLES / CHUNK_CYCLES; chunk++) begin
      bit stall;
      stall   = chunk % 3 == 2;
      bounded = !stall;
      for (int n = 0; n < CHUNK_CYCLES; n++) begin
        @(posedge clk);
        drive_random(stall);
      end
      sq_create_valid <= 1'b0;
      cq_create_valid <= 1'b0;
      hreg_ready <= 1'b1;
      cqh_ready <= 1'b1;
      end_writes();
      settle();
      bounded = 1'b1;
    end

    // a reset under traffic abandons the writes in flight
    for (int n = 0; n < 50; n++) begin
      @(posedge clk);
      drive_random(1'b0);
    end
    rst_n <= 1'b0;
    @(posedge clk);
    hw_valid <= 1'b0;
    sq_create_valid <= 1'b0;
    cq_create_valid <= 1'b0;
    idle(2);
    rst_n <= 1'b1;
    idle(2);
    for (int n = 0; n < 1000; n++) begin
      @(posedge clk);
      drive_random(1'b0);
    end
    sq_create_valid <= 1'b0;
    cq_create_valid <= 1'b0;
    end_writes();
    settle();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    model_reset();
    set_ranges();
    test_reset();
    test_pf_registers();
    test_vf_registers();
    test_doorbells();
    test_rate();
    test_random();
    $display("%0d checks, %0d writes, %0d accepted, %0d invalid, %0d dropped", checks, taken,
             accepted, invalid, drops);
    check(accepted > RANDOM_CYCLES / 4 && invalid > 100 && drops > 100, "too little traffic");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
