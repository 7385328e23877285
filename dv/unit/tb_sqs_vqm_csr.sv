module tb_sqs_vqm_csr;
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_vqm_pkg::*;

  localparam int TIMEOUT = 100;
  localparam int RANDOM_ACCESSES = 6000;
  localparam int QUIET = 3;
  localparam int FIFO_DEPTH = 8;
  localparam logic [31:0] SHN_TIMEOUT_RESET = 32'h0001_0000;

  // register map
  localparam int INT_STATUS = 'h000;
  localparam int INT_ENABLE = 'h004;
  localparam int SHN_TIMEOUT = 'h008;
  localparam int CMD_A = 'h010;
  localparam int CMD_B = 'h014;
  localparam int CMD_C = 'h018;
  localparam int CMD_PUSH = 'h01c;
  localparam int CMD_STATUS = 'h020;
  localparam int DONE = 'h030;
  localparam int DONE_POP = 'h034;
  localparam int DBERR_INFO = 'h040;
  localparam int DBERR_VALUE = 'h044;
  localparam int DBERR_POP = 'h048;
  localparam int COUNT = 'h080;
  localparam int FN_TABLE = 'h800;
  localparam int FN_ONLINE = 'h00;
  localparam int FN_RANGE = 'h04;
  localparam int FN_MIN = 'h08;
  localparam int FN_CAP = 'h0c;
  localparam int FN_WEIGHT = 'h10;
  localparam int FN_STATUS = 'h14;
  localparam int FN_INFLIGHT = 'h18;

  localparam logic [31:0] CMD_A_MASK = 32'hff00_3f0f;
  localparam logic [31:0] CMD_B_MASK = 32'h00ff_00ff;
  localparam logic [31:0] CMD_C_MASK = 32'h0000_ffff;
  localparam int INT_DONE = 0;
  localparam int INT_DBERR = 1;
  localparam int INT_DB_LOST = 2;
  localparam int INT_FN_FATAL = 3;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_W1C,
    KIND_RC,
    KIND_FN_RW,
    KIND_FN_RO
  } kind_e;

  // what a read must return: bits under mask, and PSLVERR
  typedef struct {
    logic [31:0] value;
    logic [31:0] mask;
    bit err;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  logic cfg_valid;
  logic [FN_W-1:0] cfg_fn;
  cfg_field_e cfg_field;
  logic [31:0] cfg_data;
  logic cfg_done = 1'b0;
  logic cfg_err = 1'b0;
  logic [NUM_FN-1:0] fn_online = '0;
  logic [NUM_FN-1:0][PQ_W-1:0] fn_base = '0;
  logic [NUM_FN-1:0][PQ_CNT_W-1:0] fn_count = '0;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_min = '0;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_cap = '0;
  logic [NUM_FN-1:0][WEIGHT_W-1:0] fn_weight = '0;
  fn_state_e [NUM_FN-1:0] fn_state;
  logic [NUM_FN-1:0][SLOT_W-1:0] fn_inflight = '0;
  logic [NUM_VF-1:0] vf_fatal_end = '0;
  logic fn_fatal;
  logic [NUM_VF-1:0] vf_csts_rdy = '0;
  logic [NUM_VF-1:0] vf_csts_cfs = '0;
  logic [NUM_VF-1:0][1:0] vf_csts_shst = '0;

  logic push_valid;
  logic push_ready = 1'b0;
  fw_cmd_t push_cmd;
  logic done_valid = 1'b0;
  logic done_pop;
  fw_done_t done_head = '0;
  logic [3:0] cmd_count = '0;
  logic [3:0] done_count = '0;

  logic dberr_valid = 1'b0;
  dberr_t dberr = '0;
  logic dberr_lost;
  logic [NUM_COUNT-1:0] count_drive = '0;
  logic [NUM_COUNT-1:0] count_pulse;
  logic [TIMEOUT_W-1:0] shn_timeout;

  // the fatal pulse goes with every teardown that ends in FAILED
  assign fn_fatal = |vf_fatal_end;

  // the lost record and the fatal pulse are counted as in the block
  always_comb begin
    count_pulse = count_drive;
    count_pulse[CNT_DB_LOST] = dberr_lost;
    count_pulse[CNT_FN_FATAL] = fn_fatal;
  end

  sqs_vqm_csr dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .i_apb_pstrb   (pstrb),
      .i_apb_pprot   (pprot),
      .o_apb_pready  (pready),
      .o_apb_prdata  (prdata),
      .o_apb_pslverr (pslverr),
      .o_irq         (irq),
      .o_cfg_valid   (cfg_valid),
      .o_cfg_fn      (cfg_fn),
      .o_cfg_field   (cfg_field),
      .o_cfg_data    (cfg_data),
      .i_cfg_done    (cfg_done),
      .i_cfg_err     (cfg_err),
      .i_fn_online   (fn_online),
      .i_fn_base     (fn_base),
      .i_fn_count    (fn_count),
      .i_fn_min      (fn_min),
      .i_fn_cap      (fn_cap),
      .i_fn_weight   (fn_weight),
      .i_fn_state    (fn_state),
      .i_fn_inflight (fn_inflight),
      .i_fn_fatal    (fn_fatal),
      .i_vf_fatal_end(vf_fatal_end),
      .i_vf_csts_rdy (vf_csts_rdy),
      .i_vf_csts_cfs (vf_csts_cfs),
      .i_vf_csts_shst(vf_csts_shst),
      .o_push_valid  (push_valid),
      .i_push_ready  (push_ready),
      .o_push_cmd    (push_cmd),
      .i_done_valid  (done_valid),
      .o_done_pop    (done_pop),
      .i_done        (done_head),
      .i_cmd_count   (cmd_count),
      .i_done_count  (done_count),
      .i_dberr_valid (dberr_valid),
      .i_dberr       (dberr),
      .o_dberr_lost  (dberr_lost),
      .i_count_pulse (count_pulse),
      .o_shn_timeout (shn_timeout)
  );

  always #5 clk = ~clk;

  // command and done fifos of the command unit
  fw_cmd_t  cmd_fifo [$];
  fw_done_t done_fifo[$];
  // the queues change at either edge, the ports follow shortly after
  always @(posedge clk or negedge clk) begin
    #1;
    push_ready = rst_n && cmd_fifo.size() < FIFO_DEPTH;
    done_valid = done_fifo.size() != 0;
    done_head  = (done_fifo.size() != 0) ? done_fifo[0] : '0;
    cmd_count  = 4'(cmd_fifo.size());
    done_count = 4'(done_fifo.size());
  end

  // reference model
  logic [3:0] int_status;
  logic [3:0] int_enable;
  logic [31:0] shn_value;
  logic [31:0] cmd_a;
  logic [31:0] cmd_b;
  logic [31:0] cmd_c;
  logic [31:0] counter[NUM_COUNT];
  dberr_t dberr_fifo[$];
  fw_cmd_t push_expected[$];
  int pops_expected = 0;
  int pops_seen = 0;
  int lost_expected = 0;
  int lost_seen = 0;

  // map side
  bit map_busy = 1'b0;
  bit map_after = 1'b0;
  int map_delay = 0;
  bit map_err = 1'b0;
  int map_err_pct = 30;
  int map_delay_min = 0;
  int map_delay_max = 6;
  int map_requests = 0;
  int map_dones = 0;
  logic [FN_W-1:0] map_fn;
  cfg_field_e map_field;
  logic [31:0] map_data;

  // the access in progress, as seen by the monitor
  bit access_open = 1'b0;
  int access_waits = 0;
  int access_dones = 0;
  int access_requests = 0;

  // environment
  longint cycle = 0;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  int accesses = 0;
  int refused = 0;
  int calm = 0;
  bit reset_edge = 1'b1;
  bit reset_low = 1'b1;
  bit random_on = 1'b0;
  bit quiet_req = 1'b0;
  bit pop_in_flight = 1'b0;
  int drain_pct = 30;
  int event_pct = 10;
  int dberr_pct = 5;
  int done_pct = 5;
  int fatal_per_mille = 5;
  int status_pct = 5;
  int kind_seen[8];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("%s at cycle %0d", what, cycle);
      end
    end
  endfunction

  function automatic bit table_word(int addr, output int fn, output int word);
    fn   = (addr - FN_TABLE) / 32;
    word = (addr - FN_TABLE) % 32;
    return addr >= FN_TABLE && fn <= NUM_VF;
  endfunction

  function automatic kind_e kind_of(int addr);
    int fn;
    int word;
    addr = addr & 'hffc;
    case (addr)
      INT_STATUS: return KIND_W1C;
      INT_ENABLE, SHN_TIMEOUT, CMD_A, CMD_B, CMD_C: return KIND_RW;
      CMD_STATUS, DONE, DBERR_INFO, DBERR_VALUE: return KIND_RO;
      CMD_PUSH, DONE_POP, DBERR_POP: return KIND_WO;
      default: ;
    endcase
    if (addr >= COUNT && addr < COUNT + 4 * NUM_COUNT) begin
      return KIND_RC;
    end
    if (table_word(addr, fn, word)) begin
      case (word)
        FN_ONLINE, FN_RANGE, FN_MIN, FN_CAP, FN_WEIGHT: return KIND_FN_RW;
        FN_STATUS, FN_INFLIGHT: return KIND_FN_RO;
        default: ;
      endcase
    end
    return KIND_UNMAPPED;
  endfunction

  function automatic logic [31:0] table_read(int fn, int word);
    logic [31:0] value = '0;
    case (word)
      FN_ONLINE: value = (fn == 0) ? 32'd1 : 32'(fn_online[fn]);
      FN_RANGE: value = (32'(fn_count[fn]) << 16) | 32'(fn_base[fn]);
      FN_MIN: value = 32'(fn_min[fn]);
      FN_CAP: value = 32'(fn_cap[fn]);
      FN_WEIGHT: value = 32'(fn_weight[fn]);
      FN_STATUS: begin
        if (fn == 0) begin
          value = (fn_state[0] == FN_READY) ? 32'd2 : 32'd0;
        end else begin
          value = 32'(fn_state[fn]) | (32'(vf_csts_rdy[fn-1]) << 4) | (32'(vf_csts_cfs[fn-1]) << 5)
              | (32'(vf_csts_shst[fn-1]) << 6);
        end
      end
      FN_INFLIGHT: value = 32'(fn_inflight[fn]);
      default: ;
    endcase
    return value;
  endfunction

  function automatic expect_t expect_read(int addr);
    expect_t result = '{value: '0, mask: '1, err: 1'b0};
    int fn;
    int word;
    addr = addr & 'hffc;
    case (kind_of(
        addr
    ))
      KIND_UNMAPPED: result.err = 1'b1;
      KIND_WO: ;
      KIND_RC: result.value = counter[(addr-COUNT)/4];
      KIND_FN_RW, KIND_FN_RO: begin
        void'(table_word(addr, fn, word));
        result.value = table_read(fn, word);
      end
      default: begin
        case (addr)
          INT_STATUS: result.value = 32'(int_status);
          INT_ENABLE: result.value = 32'(int_enable);
          SHN_TIMEOUT: result.value = shn_value;
          CMD_A: begin
            result.value = cmd_a;
            result.mask  = CMD_A_MASK;
          end
          CMD_B: begin
            result.value = cmd_b;
            result.mask  = CMD_B_MASK;
          end
          CMD_C: begin
            result.value = cmd_c;
            result.mask  = CMD_C_MASK;
          end
          CMD_STATUS: result.value = (32'(done_fifo.size()) << 8) | 32'(cmd_fifo.size());
          DONE: begin
            if (done_fifo.size() == 0) begin
              result.mask = 32'h8000_0000;
            end else begin
              result.value = {
                1'b1,
                done_fifo[0].result,
                done_fifo[0].op,
                2'b00,
                done_fifo[0].fn,
                done_fifo[0].vqid,
                done_fifo[0].ticket
              };
            end
          end
          DBERR_INFO: begin
            if (dberr_fifo.size() == 0) begin
              result.mask = 32'h8000_0000;
            end else begin
              result.value = 32'h8000_0000 | (32'(dberr_fifo[0].kind) << 30)
                  | (32'(dberr_fifo[0].fn) << 24) | 32'(dberr_fifo[0].vqid);
            end
          end
          DBERR_VALUE: begin
            if (dberr_fifo.size() == 0) begin
              result.mask = '0;
            end else begin
              result.value = dberr_fifo[0].value;
            end
          end
          default: ;
        endcase
      end
    endcase
    return result;
  endfunction

  // a completed access: its answer against the model, then its effect
  function automatic void access_end();
    int addr = int'(paddr) & 'hffc;
    kind_e kind = kind_of(addr);
    bit full = pstrb == 4'hf;
    expect_t want;
    int fn;
    int word;
    accesses++;
    kind_seen[int'(kind)]++;
    if (!pwrite) begin
      want = expect_read(addr);
      check(
          pslverr == want.err && (prdata & want.mask) == (want.value & want.mask), $sformatf(
          "read %03h: %08h err %0b, model %08h err %0b", addr, prdata, pslverr, want.value, want.err
          ));
      return;
    end
    if (!full || kind inside {KIND_UNMAPPED, KIND_RO, KIND_FN_RO}) begin
      check(pslverr, $sformatf("write %03h strobes %h kept without PSLVERR", addr, pstrb));
      check(access_requests == 0, $sformatf(
            "write %03h strobes %h reached the function table", addr, pstrb));
      refused++;
      return;
    end
    case (kind)
      KIND_FN_RW: begin
        void'(table_word(addr, fn, word));
        if (fn == 0 && word == FN_ONLINE) begin
          check(!pslverr, "PF online write refused");
        end else begin
          check(access_dones == 1 && access_requests == 1, $sformatf(
                "write %03h ended after %0d table requests and %0d dones",
                addr,
                access_requests,
                access_dones
                ));
          check(pslverr == map_err, $sformatf(
                "write %03h PSLVERR %0b, table answered %0b", addr, pslverr, map_err));
        end
      end
      KIND_RW: begin
        check(!pslverr, $sformatf("write %03h refused", addr));
        case (addr)
          INT_ENABLE: int_enable = pwdata[3:0];
          SHN_TIMEOUT: shn_value = pwdata;
          CMD_A: cmd_a = pwdata;
          CMD_B: cmd_b = pwdata;
          CMD_C: cmd_c = pwdata;
          default: ;
        endcase
      end
      KIND_W1C: begin
        check(!pslverr, "INT_STATUS write refused");
        int_status = int_status & ~pwdata[3:0];
      end
      KIND_RC: begin
        check(!pslverr, $sformatf("counter %03h clear refused", addr));
        counter[(addr-COUNT)/4] = '0;
      end
      KIND_WO: begin
        case (addr)
          CMD_PUSH: begin
            check(pslverr == !push_ready, $sformatf(
                  "push PSLVERR %0b with the fifo %0s", pslverr, push_ready ? "open" : "full"));
            if (push_ready) begin
              push_expected.push_back('{op: fw_op_e'(cmd_a[3:0]), fn: cmd_a[13:8],
                                      vqid: cmd_b[7:0], cq_vqid: cmd_b[23:16], size: cmd_c[15:0],
                                      ticket: cmd_a[31:24]});
            end
          end
          DONE_POP: begin
            check(!pslverr, "DONE_POP refused");
            if (done_fifo.size() != 0) begin
              pops_expected++;
            end
          end
          DBERR_POP: begin
            check(!pslverr, "DBERR_POP refused");
            if (dberr_fifo.size() != 0) begin
              void'(dberr_fifo.pop_front());
            end
          end
          default: ;
        endcase
      end
      default: ;
    endcase
  endfunction

  function automatic void model_reset();
    int_status = '0;
    int_enable = '0;
    shn_value = SHN_TIMEOUT_RESET;
    cmd_a = '0;
    cmd_b = '0;
    cmd_c = '0;
    for (int k = 0; k < NUM_COUNT; k++) begin
      counter[k] = '0;
    end
    dberr_fifo.delete();
    push_expected.delete();
    cmd_fifo.delete();
    done_fifo.delete();
    pops_expected = 0;
    pops_seen = 0;
    lost_expected = 0;
    lost_seen = 0;
    access_open = 1'b0;
  endfunction

  // compare, then step the model over the edge
  always @(posedge clk) begin
    bit cleared[NUM_COUNT];
    bit event_seen;
    int addr;
    cycle++;
    reset_edge = !rst_n || reset_low;
    reset_low  = !rst_n;
    if (!rst_n) begin
      model_reset();
      calm = 0;
    end else begin
      event_seen = 1'b0;

      // outputs that follow the model once nothing moves
      if (calm >= QUIET) begin
        check(irq == |(int_status & int_enable), $sformatf(
              "o_irq %0b, status %04b enable %04b", irq, int_status, int_enable));
        check(shn_timeout == shn_value, $sformatf(
              "o_shn_timeout %08h, model %08h", shn_timeout, shn_value));
        check(pops_seen == pops_expected, $sformatf(
              "%0d done pops, model %0d", pops_seen, pops_expected));
        check(lost_seen == lost_expected, $sformatf(
              "%0d records lost, model %0d", lost_seen, lost_expected));
        check(push_expected.size() == 0, "a command push is missing");
      end

      // access phases
      for (int k = 0; k < NUM_COUNT; k++) begin
        cleared[k] = 1'b0;
      end
      if (psel && !penable) begin
        access_open = 1'b1;
        access_waits = 0;
        access_dones = 0;
        access_requests = 0;
      end
      if (psel && penable && !pready) begin
        addr = int'(paddr) & 'hffc;
        check(pwrite && kind_of(addr) == KIND_FN_RW && pstrb == 4'hf, $sformatf(
              "access %03h waits", addr));
        access_waits++;
      end
      if (cfg_done) begin
        access_dones++;
      end
      if (psel && penable && pready) begin
        access_end();
        addr = int'(paddr) & 'hffc;
        if (pwrite && pstrb == 4'hf && kind_of(addr) == KIND_RC) begin
          cleared[(addr-COUNT)/4] = 1'b1;
        end
        event_seen  = event_seen || pwrite;
        access_open = 1'b0;
      end

      // command unit handshakes
      if (push_valid && push_ready) begin
        if (push_expected.size() == 0) begin
          check(1'b0, "command pushed without a CMD_PUSH write");
        end else begin
          check(push_cmd == push_expected[0], $sformatf(
                "pushed %p, model %p", push_cmd, push_expected[0]));
          void'(push_expected.pop_front());
        end
        cmd_fifo.push_back(push_cmd);
        event_seen = 1'b1;
      end
      if (done_pop && done_fifo.size() != 0) begin
        void'(done_fifo.pop_front());
        pops_seen++;
        event_seen = 1'b1;
      end

      // counters, the doorbell error fifo and the interrupt sources
      for (int k = 0; k < NUM_COUNT; k++) begin
        if (count_pulse[k]) begin
          event_seen = 1'b1;
          if (!cleared[k]) begin
            for (int n = 0; n < (k == CNT_FN_FATAL ? $countones(vf_fatal_end) : 1); n++) begin
              if (counter[k] != '1) counter[k]++;
            end
          end
        end
      end
      if (dberr_lost) begin
        lost_seen++;
      end
      if (dberr_valid) begin
        event_seen = 1'b1;
        if (dberr_fifo.size() < FIFO_DEPTH) begin
          dberr_fifo.push_back(dberr);
        end else begin
          lost_expected++;
          int_status[INT_DB_LOST] = 1'b1;
        end
      end
      if (fn_fatal) begin
        int_status[INT_FN_FATAL] = 1'b1;
        event_seen = 1'b1;
      end
      if (done_fifo.size() != 0) begin
        int_status[INT_DONE] = 1'b1;
      end
      if (dberr_fifo.size() != 0) begin
        int_status[INT_DBERR] = 1'b1;
      end
      calm = event_seen ? 0 : calm + 1;
    end
  end

  // every valid and ready low after an edge with i_rst_n low and the first one high
  always @(negedge clk) begin
    if (reset_edge) begin
      check(!pready && !cfg_valid && !push_valid && !done_pop && !dberr_lost,
            "a valid or ready output is high after a reset edge");
    end
  end

  // the function table: each write held until its done, one done per write
  always @(negedge clk) begin
    if (!rst_n) begin
      map_busy  = 1'b0;
      map_after = 1'b0;
      cfg_done  = 1'b0;
      cfg_err   = 1'b0;
    end else begin
      if (map_after) begin
        check(!cfg_valid, "o_cfg_valid high in the cycle after its done");
        map_after = 1'b0;
      end
      cfg_done = 1'b0;
      cfg_err  = 1'b0;
      if (map_busy) begin
        check(cfg_valid && cfg_fn == map_fn && cfg_field == map_field && cfg_data == map_data,
              "function table write dropped or changed before its done");
      end else if (cfg_valid) begin
        map_busy = 1'b1;
        map_fn = cfg_fn;
        map_field = cfg_field;
        map_data = cfg_data;
        map_delay = $urandom_range(map_delay_min, map_delay_max);
        map_requests++;
        access_requests++;
        check_request();
      end
      if (map_busy) begin
        if (map_delay == 0) begin
          map_err = (map_fn != 0 || map_field != CFG_ONLINE) && $urandom_range(0, 99) < map_err_pct;
          cfg_done = 1'b1;
          cfg_err = map_err;
          map_dones++;
          if (!map_err) begin
            map_apply();
          end
          map_busy  = 1'b0;
          map_after = 1'b1;
        end else begin
          map_delay--;
        end
      end
    end
  end

  // the request names the word being written
  function automatic void check_request();
    int fn;
    int word;
    int addr = int'(paddr) & 'hffc;
    logic [31:0] mask;
    check(psel && pwrite && table_word(addr, fn, word), "function table write without an access");
    case (word)
      FN_ONLINE: mask = 32'h1;
      FN_RANGE:  mask = 32'h00ff_00ff;
      FN_WEIGHT: mask = 32'hff;
      default:   mask = '1;
    endcase
    check(int'(cfg_fn) == fn && int'(cfg_field) == word / 4 && (cfg_data & mask) == (pwdata & mask),
          $sformatf(
          "function table write fn %0d field %0d data %08h, access %03h data %08h",
          cfg_fn,
          cfg_field,
          cfg_data,
          addr,
          pwdata
          ));
  endfunction

  function automatic void map_apply();
    int fn = int'(map_fn);
    case (map_field)
      CFG_ONLINE: if (fn != 0) fn_online[fn] = map_data[0];
      CFG_RANGE: begin
        fn_base[fn]  = PQ_W'(map_data[7:0]);
        fn_count[fn] = PQ_CNT_W'(map_data[23:16]);
      end
      CFG_MIN: fn_min[fn] = SLOT_W'(map_data);
      CFG_CAP: fn_cap[fn] = SLOT_W'(map_data);
      CFG_WEIGHT: fn_weight[fn] = WEIGHT_W'(map_data[7:0]);
      default: ;
    endcase
  endfunction

  // the function table at its reset state
  task automatic table_reset();
    for (int fn = 0; fn < NUM_FN; fn++) begin
      fn_online[fn] = fn == 0;
      fn_base[fn] = '0;
      fn_count[fn] = '0;
      fn_min[fn] = '0;
      fn_cap[fn] = SLOT_W'(NUM_TAGS);
      fn_weight[fn] = WEIGHT_W'(1);
      fn_state[fn] = FN_DISABLED;
      fn_inflight[fn] = '0;
    end
    fn_count[0]  = PQ_CNT_W'(NUM_PQ);
    vf_csts_rdy  = '0;
    vf_csts_cfs  = '0;
    vf_csts_shst = '0;
  endtask

  // one apb access and its answer
  task automatic apb(bit write, int addr, logic [31:0] data, logic [3:0] strobes,
                     output logic [31:0] rdata, output bit err, input bit pulse = 1'b0);
    int waited = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    pstrb = write ? strobes : 4'h0;
    pprot = 3'($urandom());
    if (write && addr == DBERR_POP) begin
      pop_in_flight = 1'b1;
    end
    @(negedge clk);
    penable = 1'b1;
    if (pulse) begin
      count_drive = '1;
      count_drive[CNT_DB_LOST] = 1'b0;
      count_drive[CNT_FN_FATAL] = 1'b0;
    end
    @(posedge clk);
    while (!pready && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(pready, $sformatf("access %03h never ended", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pop_in_flight = 1'b0;
    if (pulse) begin
      count_drive = '0;
    end
  endtask

  task automatic write(int addr, logic [31:0] data, logic [3:0] strobes = 4'hf);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, strobes, rdata, err);
  endtask

  task automatic read(int addr, output logic [31:0] rdata);
    bit err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
  endtask

  // a read checked by the model, with every input held still before it
  task automatic read_quiet(int addr);
    logic [31:0] rdata;
    quiet_req = 1'b1;
    repeat (QUIET) @(negedge clk);
    read(addr, rdata);
    quiet_req = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic read_all();
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      read_quiet(addr);
    end
  endtask

  // one VF, or now and then several ended by one queue clear
  function automatic logic [NUM_VF-1:0] fatal_ends();
    logic [NUM_VF-1:0] ends = '0;
    ends[$urandom_range(0, NUM_VF-1)] = 1'b1;
    if ($urandom_range(0, 3) == 0) begin
      for (int vf = 0; vf < NUM_VF; vf++) ends[vf] |= 1'($urandom_range(0, 1));
    end
    return ends;
  endfunction

  task automatic pulse_counts(int kind, int times);
    repeat (times) begin
      @(negedge clk);
      if (kind == CNT_FN_FATAL) begin
        vf_fatal_end = fatal_ends();
      end else begin
        count_drive[kind] = 1'b1;
      end
      @(negedge clk);
      vf_fatal_end = '0;
      count_drive  = '0;
    end
  endtask

  task automatic push_dberr(int kind, int fn, int index, logic [31:0] value);
    @(negedge clk);
    dberr_valid = 1'b1;
    dberr = '{kind: dberr_e'(kind), fn: FN_W'(fn), vqid: DB_IDX_W'(index), value: value};
    @(negedge clk);
    dberr_valid = 1'b0;
  endtask

  function automatic fw_done_t random_done();
    fw_done_t entry;
    entry.op = fw_op_e'($urandom_range(0, 7));
    entry.result = fw_result_e'($urandom_range(0, 4));
    entry.fn = FN_ARG_W'($urandom());
    entry.vqid = VQID_ARG_W'($urandom());
    entry.ticket = FW_TICKET_W'($urandom());
    return entry;
  endfunction

  // reset values and access types of every address
  task automatic test_map();
    logic [31:0] rdata;
    int rw_regs[5] = '{INT_ENABLE, SHN_TIMEOUT, CMD_A, CMD_B, CMD_C};
    logic [31:0] patterns[4] = '{32'hffff_ffff, 32'h0, 32'ha5a5_5a5a, 32'h5a5a_a5a5};
    read_all();
    check(shn_timeout == SHN_TIMEOUT_RESET && !irq, "o_shn_timeout or o_irq after reset");

    // every writable word
    foreach (rw_regs[index]) begin
      foreach (patterns[pattern]) begin
        write(rw_regs[index], patterns[pattern]);
        read_quiet(rw_regs[index]);
      end
    end
    write(SHN_TIMEOUT, 32'h0000_1234);
    idle(QUIET + 1);

    // writes that must be refused and change nothing
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      kind_e kind = kind_of(addr);
      if (kind inside {KIND_UNMAPPED, KIND_RO, KIND_FN_RO}) begin
        write(addr, $urandom());
      end
    end
    read_all();

    // byte lanes 1:0 of the address are ignored
    write(CMD_B | 3, 32'h0012_0034);
    read(CMD_C | 2, rdata);
    read_quiet(CMD_B | 1);
    write(FN_TABLE + 32 * NUM_VF + FN_WEIGHT + 2, 32'h7);
    read_quiet(FN_TABLE + 32 * NUM_VF + FN_WEIGHT + 3);
  endtask

  // a write with any strobe low is refused and changes nothing
  task automatic test_strobes();
    logic [3:0] partial[6] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'he};
    int targets[10] = '{
        INT_STATUS,
        INT_ENABLE,
        SHN_TIMEOUT,
        CMD_A,
        CMD_PUSH,
        DONE_POP,
        DBERR_POP,
        COUNT + 4 * CNT_DB_DROP,
        FN_TABLE + 32 * NUM_VF + FN_CAP,
        FN_TABLE + FN_RANGE
    };
    done_fifo.push_back(random_done());
    push_dberr(1, 1, 3, 32'hffff_0001);
    pulse_counts(CNT_DB_DROP, 3);
    write(INT_ENABLE, 32'hf);
    foreach (targets[target]) begin
      foreach (partial[strobe]) begin
        write(targets[target], 32'hffff_ffff, partial[strobe]);
      end
    end
    idle(QUIET + 1);
    read_all();
    write(DONE_POP, 0);
    write(DBERR_POP, 0);
    write(INT_STATUS, 32'hf);
    write(INT_ENABLE, 0);
    idle(QUIET + 1);
  endtask

  // CMD_A to CMD_C pushed whole, refused while the fifo is full
  task automatic test_push();
    logic [31:0] rdata;
    bit err;
    drain_pct = 0;
    for (int count = 0; count < FIFO_DEPTH + 2; count++) begin
      write(CMD_A, $urandom());
      write(CMD_B, $urandom());
      write(CMD_C, $urandom());
      apb(1'b1, CMD_PUSH, $urandom(), 4'hf, rdata, err);
      check(err == (count >= FIFO_DEPTH), $sformatf("push %0d PSLVERR %0b", count, err));
      read_quiet(CMD_STATUS);
    end
    void'(cmd_fifo.pop_front());
    read_quiet(CMD_STATUS);
    apb(1'b1, CMD_PUSH, 0, 4'hf, rdata, err);
    check(!err, "push refused after the fifo drained one");
    read(CMD_PUSH, rdata);
    idle(QUIET + 1);
    check(cmd_fifo.size() == FIFO_DEPTH, "pushes lost or doubled");
    cmd_fifo.delete();
    idle(QUIET + 1);
  endtask

  // the head of the done fifo, its pop, and a pop of an empty fifo
  task automatic test_done();
    for (int count = 0; count < FIFO_DEPTH; count++) begin
      done_fifo.push_back(random_done());
    end
    read_quiet(CMD_STATUS);
    for (int count = 0; count < FIFO_DEPTH + 2; count++) begin
      read_quiet(DONE);
      write(DONE_POP, $urandom());
    end
    read_quiet(DONE);
    read_quiet(CMD_STATUS);
    check(done_fifo.size() == 0, "done fifo not emptied by its pops");
  endtask

  // the doorbell error fifo fills, loses records and is popped in order
  task automatic test_dberr();
    for (int count = 0; count < FIFO_DEPTH + 3; count++) begin
      push_dberr(count % 2, count % NUM_FN, 511 - count, $urandom());
    end
    idle(QUIET + 1);
    check(lost_seen == 3, $sformatf("%0d records lost, expected 3", lost_seen));
    read_quiet(COUNT + 4 * CNT_DB_LOST);
    read_quiet(INT_STATUS);
    for (int count = 0; count < FIFO_DEPTH + 1; count++) begin
      read_quiet(DBERR_INFO);
      read_quiet(DBERR_VALUE);
      write(DBERR_POP, 0);
    end
    read_quiet(DBERR_INFO);

    // push and pop in one cycle
    push_dberr(0, 0, 7, 32'h1);
    fork
      write(DBERR_POP, 0);
      begin
        @(negedge clk);
        @(negedge clk);
        dberr_valid = 1'b1;
        dberr = '{kind: DBERR_INVALID_VALUE, fn: FN_W'(NUM_VF), vqid: 9'd8, value: 32'h2};
        @(negedge clk);
        dberr_valid = 1'b0;
      end
    join
    read_quiet(DBERR_INFO);
    read_quiet(DBERR_VALUE);
    write(DBERR_POP, 0);
    read_quiet(DBERR_INFO);
  endtask

  // each counter counts its pulses, keeps its value on a read and clears on any write
  task automatic test_counters();
    logic [31:0] rdata;
    bit err;
    for (int kind = 0; kind < NUM_COUNT; kind++) begin
      if (kind != CNT_DB_LOST) begin
        pulse_counts(kind, kind + 2);
      end
    end
    for (int kind = 0; kind < NUM_COUNT; kind++) begin
      read_quiet(COUNT + 4 * kind);
      read_quiet(COUNT + 4 * kind);
    end

    // a write clears, with a pulse of every counter in its cycle
    for (int kind = 0; kind < NUM_COUNT; kind++) begin
      apb(1'b1, COUNT + 4 * kind, (kind % 2 == 0) ? 32'h0 : $urandom(), 4'hf, rdata, err, 1'b1);
      idle(QUIET);
      for (int other = 0; other < NUM_COUNT; other++) begin
        read_quiet(COUNT + 4 * other);
      end
    end

    // back-to-back pulses
    @(negedge clk);
    count_drive[CNT_CPL_DROP] = 1'b1;
    idle(40);
    count_drive[CNT_CPL_DROP] = 1'b0;
    read_quiet(COUNT + 4 * CNT_CPL_DROP);
    write(COUNT + 4 * CNT_CPL_DROP, 0);
    read_quiet(COUNT + 4 * CNT_CPL_DROP);
  endtask

  // status bits set by their sources, cleared by a one, the output by enable
  task automatic test_interrupts();
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      write(INT_ENABLE, 32'(1) << bit_index);
      read_quiet(INT_STATUS);
      case (bit_index)
        0: done_fifo.push_back(random_done());
        1: push_dberr(0, 1, 2, 32'h33);
        2: begin
          for (int count = dberr_fifo.size(); count < FIFO_DEPTH + 1; count++) begin
            push_dberr(1, 0, count, 32'(count));
          end
        end
        default: pulse_counts(CNT_FN_FATAL, 1);
      endcase
      idle(QUIET + 1);
      check(irq, $sformatf("o_irq low with status bit %0d set and enabled", bit_index));
      read_quiet(INT_STATUS);

      // a zero clears nothing, a one clears, a source still there sets it again
      write(INT_STATUS, 32'hffff_fff0);
      read_quiet(INT_STATUS);
      write(INT_STATUS, 32'hf);
      idle(QUIET + 1);
      read_quiet(INT_STATUS);
      write(INT_ENABLE, 32'hf & ~(32'(1) << bit_index));
      idle(QUIET + 1);
      write(INT_ENABLE, 32'hf);
      idle(QUIET + 1);
    end

    // empty both fifos, then the status clears for good
    while (done_fifo.size() != 0) begin
      write(DONE_POP, 0);
      idle(1);
    end
    while (dberr_fifo.size() != 0) begin
      write(DBERR_POP, 0);
    end
    read_quiet(INT_STATUS);
    write(INT_STATUS, 32'hf);
    idle(QUIET + 1);
    read_quiet(INT_STATUS);
    check(!irq, "o_irq high with every status bit clear");
    write(INT_ENABLE, 0);
  endtask

  // function table writes held until done, refused by the table, and the status view
  task automatic test_table();
    logic [31:0] rdata;
    bit err;
    int words[5] = '{FN_ONLINE, FN_RANGE, FN_MIN, FN_CAP, FN_WEIGHT};
    for (int pass = 0; pass < 2; pass++) begin
      map_err_pct = pass == 0 ? 0 : 100;
      for (int fn = 0; fn <= NUM_VF; fn += (NUM_VF > 4 ? NUM_VF / 4 : 1)) begin
        foreach (words[word]) begin
          map_delay_max = word * 2;
          write(FN_TABLE + 32 * fn + words[word], $urandom());
          read_quiet(FN_TABLE + 32 * fn + words[word]);
        end
      end
    end
    map_err_pct   = 30;
    map_delay_max = 8;
    for (int count = 0; count < 40; count++) begin
      int fn = $urandom_range(0, NUM_VF);
      int word = words[$urandom_range(0, 4)];
      apb(1'b1, FN_TABLE + 32 * fn + word, $urandom(), 4'hf, rdata, err);
      read_quiet(FN_TABLE + 32 * fn + word);
    end

    // the status view of every function
    for (int round = 0; round < 4; round++) begin
      for (int fn = 0; fn < NUM_FN; fn++) begin
        fn_state[fn] = (fn == 0) ? ((round % 2 == 1) ? FN_READY : FN_DISABLED) :
            fn_state_e'($urandom_range(0, 7));
        fn_inflight[fn] = SLOT_W'($urandom_range(0, NUM_TAGS));
      end
      vf_csts_rdy  = NUM_VF'({2{$urandom()}});
      vf_csts_cfs  = NUM_VF'({2{$urandom()}});
      vf_csts_shst = (2 * NUM_VF)'({4{$urandom()}});
      for (int fn = 0; fn < NUM_FN; fn++) begin
        read_quiet(FN_TABLE + 32 * fn + FN_STATUS);
        read_quiet(FN_TABLE + 32 * fn + FN_INFLIGHT);
      end
    end
  endtask

  // i_rst_n during a function table write abandons it
  task automatic test_reset_in_access();
    map_delay_min = 20;
    map_delay_max = 20;
    map_err_pct   = 0;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'(FN_TABLE + 32 * NUM_VF + FN_CAP);
    pwdata = 32'd5;
    pstrb  = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    idle(4);
    check(cfg_valid && !pready, "function table write not waiting for its done");
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle(3);
    rst_n = 1'b1;
    table_reset();
    @(negedge clk);
    map_delay_min = 0;
    map_delay_max = 4;
    map_err_pct   = 30;
    read_all();
    write(FN_TABLE + 32 * NUM_VF + FN_WEIGHT, 32'd9);
    read_quiet(FN_TABLE + 32 * NUM_VF + FN_WEIGHT);
  endtask

  // inputs of the other units while random accesses run
  always @(negedge clk) begin
    int fn;
    if (random_on && rst_n) begin
      count_drive  = '0;
      vf_fatal_end = '0;
      dberr_valid  = 1'b0;
      if (!quiet_req) begin
        for (int kind = 0; kind < NUM_COUNT; kind++) begin
          if (kind != CNT_DB_LOST && kind != CNT_FN_FATAL && $urandom_range(
                  0, 99
              ) < event_pct) begin
            count_drive[kind] = 1'b1;
          end
        end
        if ($urandom_range(0, 999) < fatal_per_mille) vf_fatal_end = fatal_ends();
        if ($urandom_range(
                0, 99
            ) < dberr_pct && !(pop_in_flight && dberr_fifo.size() >= FIFO_DEPTH - 1)) begin
          dberr_valid = 1'b1;
          dberr = '{
              kind: dberr_e'($urandom_range(0, 1)),
              fn: FN_W'($urandom_range(0, NUM_VF)),
              vqid: DB_IDX_W'($urandom()),
              value: $urandom()
          };
        end
        if ($urandom_range(0, 99) < done_pct && done_fifo.size() < FIFO_DEPTH) begin
          done_fifo.push_back(random_done());
        end
        if ($urandom_range(0, 99) < drain_pct && cmd_fifo.size() != 0) begin
          void'(cmd_fifo.pop_front());
        end
        if ($urandom_range(0, 99) < status_pct) begin
          fn = $urandom_range(0, NUM_VF);
          fn_state[fn] = (fn == 0) ? (fn_state[0] == FN_READY ? FN_DISABLED : FN_READY) :
              fn_state_e'($urandom_range(0, 7));
          fn_inflight[fn] = SLOT_W'($urandom_range(0, NUM_TAGS));
          if (fn != 0) begin
            vf_csts_rdy[fn-1]  = $urandom_range(0, 1);
            vf_csts_cfs[fn-1]  = $urandom_range(0, 1);
            vf_csts_shst[fn-1] = 2'($urandom_range(0, 3));
          end
        end
      end
    end
  end

  function automatic int random_address();
    int choice = $urandom_range(0, 99);
    if (choice < 50) begin
      return 4 * $urandom_range(0, 'h28);
    end else if (choice < 85) begin
      return FN_TABLE + 32 * $urandom_range(0, NUM_VF) + 4 * $urandom_range(0, 7);
    end
    return 4 * $urandom_range(0, 'h3ff);
  endfunction

  // random accesses against the running model
  task automatic run_random(int count);
    logic [31:0] rdata;
    bit err;
    random_on = 1'b1;
    repeat (count) begin
      int addr = random_address();
      kind_e kind = kind_of(addr);
      bit do_write = $urandom_range(0, 99) < 50;
      logic [3:0] strobes = ($urandom_range(0, 99) < 10) ? 4'($urandom()) : 4'hf;
      logic [31:0] data = $urandom();
      if (do_write && addr == INT_STATUS || !do_write && kind != KIND_RW) begin
        quiet_req = 1'b1;
        repeat (QUIET) @(negedge clk);
      end
      apb(do_write, addr, data, strobes, rdata, err);
      quiet_req = 1'b0;
      if ($urandom_range(0, 99) < 20) begin
        idle($urandom_range(1, 8));
      end
      if ($urandom_range(0, 999) < 5) begin
        drain_pct = $urandom_range(0, 100);
      end
    end
    quiet_req = 1'b1;
    idle(QUIET + 2);
    random_on = 1'b0;
    quiet_req = 1'b0;
    count_drive = '0;
    vf_fatal_end = '0;
    dberr_valid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    table_reset();
    model_reset();
    idle(3);
    rst_n = 1'b1;
    idle(2);

    test_map();
    test_strobes();
    test_push();
    test_done();
    test_dberr();
    test_counters();
    test_interrupts();
    test_table();
    test_reset_in_access();
    drain_pct = 30;
    run_random(RANDOM_ACCESSES);
    map_err_pct = 60;
    map_delay_max = 1;
    event_pct = 40;
    dberr_pct = 30;
    run_random(RANDOM_ACCESSES / 2);
    read_all();

    idle(5);
    $display("%0d checks, %0d accesses, %0d refused, %0d table writes, %0d records lost", checks,
             accesses, refused, map_dones, lost_seen);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
