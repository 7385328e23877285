module sqs_vqm_csr
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,
    output logic        o_irq,

    // function table
    output logic                                  o_cfg_valid,
    output logic       [  FN_W-1:0]               o_cfg_fn,
    output cfg_field_e                            o_cfg_field,
    output logic       [      31:0]               o_cfg_data,
    input  logic                                  i_cfg_done,
    input  logic                                  i_cfg_err,
    input  logic       [NUM_FN-1:0]               i_fn_online,
    input  logic       [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input  logic       [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input  logic       [NUM_FN-1:0][  SLOT_W-1:0] i_fn_min,
    input  logic       [NUM_FN-1:0][  SLOT_W-1:0] i_fn_cap,
    input  logic       [NUM_FN-1:0][WEIGHT_W-1:0] i_fn_weight,
    input  fn_state_e  [NUM_FN-1:0]               i_fn_state,
    input  logic       [NUM_FN-1:0][  SLOT_W-1:0] i_fn_inflight,
    input  logic                                  i_fn_fatal,
    input  logic       [NUM_VF-1:0]               i_vf_fatal_end,
    input  logic       [NUM_VF-1:0]               i_vf_csts_rdy,
    input  logic       [NUM_VF-1:0]               i_vf_csts_cfs,
    input  logic       [NUM_VF-1:0][         1:0] i_vf_csts_shst,

    // firmware fifos
    output logic           o_push_valid,
    input  logic           i_push_ready,
    output fw_cmd_t        o_push_cmd,
    input  logic           i_done_valid,
    output logic           o_done_pop,
    input  fw_done_t       i_done,
    input  logic     [3:0] i_cmd_count,
    input  logic     [3:0] i_done_count,

    // doorbell errors and counters
    input  logic                   i_dberr_valid,
    input  dberr_t                 i_dberr,
    output logic                   o_dberr_lost,
    input  logic   [NUM_COUNT-1:0] i_count_pulse,

    output logic [TIMEOUT_W-1:0] o_shn_timeout
);

  localparam logic [11:0] REG_INT_STATUS = 12'h000;
  localparam logic [11:0] REG_INT_ENABLE = 12'h004;
  localparam logic [11:0] REG_SHN_TIMEOUT = 12'h008;
  localparam logic [11:0] REG_CMD_A = 12'h010;
  localparam logic [11:0] REG_CMD_B = 12'h014;
  localparam logic [11:0] REG_CMD_C = 12'h018;
  localparam logic [11:0] REG_CMD_PUSH = 12'h01c;
  localparam logic [11:0] REG_CMD_STATUS = 12'h020;
  localparam logic [11:0] REG_DONE = 12'h030;
  localparam logic [11:0] REG_DONE_POP = 12'h034;
  localparam logic [11:0] REG_DBERR_INFO = 12'h040;
  localparam logic [11:0] REG_DBERR_VALUE = 12'h044;
  localparam logic [11:0] REG_DBERR_POP = 12'h048;
  localparam logic [11:0] REG_COUNT = 12'h080;

  localparam logic [TIMEOUT_W-1:0] SHN_TIMEOUT_RESET = 32'h0001_0000;
  localparam int NUM_INT = 4;
  localparam int INT_DONE = 0;
  localparam int INT_DBERR = 1;
  localparam int INT_DB_LOST = 2;
  localparam int INT_FN_FATAL = 3;
  localparam int DBERR_W = $bits(dberr_t);
  localparam int DBERR_COUNT_W = $clog2(DBERR_DEPTH + 1);
  localparam int PART_W = 8;
  localparam int NUM_PART = CNT_W / PART_W;
  localparam int NUM_LEAF = 2 ** $clog2(NUM_VF);

  // function table words
  typedef enum logic [2:0] {
    FNW_ONLINE   = 3'd0,
    FNW_RANGE    = 3'd1,
    FNW_MIN      = 3'd2,
    FNW_CAP      = 3'd3,
    FNW_WEIGHT   = 3'd4,
    FNW_STATUS   = 3'd5,
    FNW_INFLIGHT = 3'd6,
    FNW_NONE     = 3'd7
  } fn_word_e;

  // access
  logic                                       awake_r;
  logic                                       ready_r;
  logic     [              9:0]               word_r;
  logic     [    NUM_COUNT-1:0]               count_word_r;
  logic     [    NUM_COUNT-1:0]               count_clear;
  logic     [              4:0]               fw_word_r;
  logic                                       word_write;
  logic     [             11:0]               offset;
  logic                                       access;
  logic                                       strobe_full;
  logic                                       mapped;
  logic                                       writable;
  logic     [             31:0]               read_data;
  logic                                       in_fn;
  logic     [              5:0]               fn_index;
  logic     [         FN_W-1:0]               fn_sel;
  logic                                       fn_mapped;
  fn_word_e                                   fn_word;
  logic                                       cfg_write;
  logic                                       cfg_busy_r;
  logic                                       write;
  logic                                       wait_cfg;
  logic                                       push_refused;

  // registers
  logic     [      NUM_INT-1:0]               int_status_r;
  logic     [      NUM_INT-1:0]               int_enable_r;
  logic     [    TIMEOUT_W-1:0]               shn_timeout_r;
  logic     [             31:0]               cmd_a_r;
  logic     [             31:0]               cmd_b_r;
  logic     [             31:0]               cmd_c_r;
  logic     [    NUM_COUNT-1:0][   CNT_W-1:0] count_r;
  logic     [    NUM_COUNT-1:0][   CNT_W-1:0] count_nxt;
  logic     [    NUM_COUNT-1:0][NUM_PART-1:0] full_r;
  logic     [    NUM_COUNT-1:0][NUM_PART-1:0] full_nxt;
  logic     [    NUM_COUNT-1:0][VF_CNT_W-1:0] count_add;
  logic     [   2*NUM_LEAF-1:1][VF_CNT_W-1:0] fatal_sum;

  // doorbell error fifo
  logic                                       dberr_push_ready;
  logic                                       dberr_head_valid;
  dberr_t                                     dberr_head;
  logic                                       dberr_pop;
  logic     [DBERR_COUNT_W-1:0]               dberr_count;
  logic                                       dberr_lost_r;
  logic                                       unused_inputs;

  // access phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
      ready_r <= 1'b0;
      word_r  <= '0;
    end else begin
      awake_r <= 1'b1;
      ready_r <= awake_r;
      if (i_apb_psel && !i_apb_penable) begin
        word_r <= i_apb_paddr[11:2];
      end
    end
  end

  // The counter and firmware words are decoded in the setup phase as well,
  // so that their writes do not wait for the decode of the whole map.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_word_r <= '0;
      fw_word_r    <= '0;
    end else if (i_apb_psel && !i_apb_penable) begin
      for (int c = 0; c < NUM_COUNT; c++) begin
        count_word_r[c] <= i_apb_paddr[11:5] == REG_COUNT[11:5] && i_apb_paddr[4:2] == 3'(c);
      end
      fw_word_r <= {
        {i_apb_paddr[11:2], 2'b00} == REG_CMD_C,
        {i_apb_paddr[11:2], 2'b00} == REG_CMD_B,
        {i_apb_paddr[11:2], 2'b00} == REG_CMD_A,
        {i_apb_paddr[11:2], 2'b00} == REG_SHN_TIMEOUT,
        {i_apb_paddr[11:2], 2'b00} == REG_INT_ENABLE
      };
    end
  end

  assign offset = {word_r, 2'b00};
  assign access = i_apb_psel && i_apb_penable && ready_r;
  assign strobe_full = i_apb_pstrb == 4'hf;

  // function table decode
  assign in_fn = offset[11];
  assign fn_index = offset[10:5];
  assign fn_sel = fn_index[FN_W-1:0];
  assign fn_mapped = in_fn && 32'(fn_index) < NUM_FN;

  always_comb begin
    fn_word = FNW_NONE;
    if (fn_mapped) begin
      case (offset[4:2])
        3'd0: fn_word = FNW_ONLINE;
        3'd1: fn_word = FNW_RANGE;
        3'd2: fn_word = FNW_MIN;
        3'd3: fn_word = FNW_CAP;
        3'd4: fn_word = FNW_WEIGHT;
        3'd5: fn_word = FNW_STATUS;
        3'd6: fn_word = FNW_INFLIGHT;
        default: fn_word = FNW_NONE;
      endcase
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    writable  = 1'b1;
    if (in_fn) begin
      writable = fn_word inside {FNW_ONLINE, FNW_RANGE, FNW_MIN, FNW_CAP, FNW_WEIGHT};
      case (fn_word)
        FNW_ONLINE: read_data[0] = i_fn_online[fn_sel];
        FNW_RANGE: begin
          read_data[PQ_W-1:0] = i_fn_base[fn_sel];
          read_data[16+:PQ_CNT_W] = i_fn_count[fn_sel];
        end
        FNW_MIN: read_data = 32'(i_fn_min[fn_sel]);
        FNW_CAP: read_data = 32'(i_fn_cap[fn_sel]);
        FNW_WEIGHT: read_data[WEIGHT_W-1:0] = i_fn_weight[fn_sel];
        FNW_STATUS: begin
          read_data[3:0] = i_fn_state[fn_sel];
          if (fn_sel != '0) begin
            read_data[4]   = i_vf_csts_rdy[fn_sel-FN_W'(1)];
            read_data[5]   = i_vf_csts_cfs[fn_sel-FN_W'(1)];
            read_data[7:6] = i_vf_csts_shst[fn_sel-FN_W'(1)];
          end
        end
        FNW_INFLIGHT: read_data = 32'(i_fn_inflight[fn_sel]);
        default: mapped = 1'b0;
      endcase
    end else if (offset[11:5] == REG_COUNT[11:5]) begin
      read_data = count_r[offset[4:2]];
    end else begin
      case (offset)
        REG_INT_STATUS:  read_data = 32'(int_status_r);
        REG_INT_ENABLE:  read_data = 32'(int_enable_r);
        REG_SHN_TIMEOUT: read_data = shn_timeout_r;
        REG_CMD_A:       read_data = cmd_a_r;
        REG_CMD_B:       read_data = cmd_b_r;
        REG_CMD_C:       read_data = cmd_c_r;
        REG_CMD_PUSH:    read_data = '0;
        REG_CMD_STATUS: begin
          writable        = 1'b0;
          read_data[3:0]  = i_cmd_count;
          read_data[11:8] = i_done_count;
        end
        REG_DONE: begin
          writable = 1'b0;
          if (i_done_valid) begin
            read_data[31]    = 1'b1;
            read_data[30:28] = i_done.result;
            read_data[27:24] = i_done.op;
            read_data[21:16] = i_done.fn;
            read_data[15:8]  = i_done.vqid;
            read_data[7:0]   = i_done.ticket;
          end
        end
        REG_DONE_POP:    read_data = '0;
        REG_DBERR_INFO: begin
          writable = 1'b0;
          if (dberr_head_valid) begin
            read_data[31]           = 1'b1;
            read_data[30]           = dberr_head.kind;
            read_data[24+:FN_W]     = dberr_head.fn;
            read_data[DB_IDX_W-1:0] = dberr_head.vqid;
          end
        end
        REG_DBERR_VALUE: begin
          writable  = 1'b0;
          read_data = dberr_head_valid ? dberr_head.value : '0;
        end
        REG_DBERR_POP:   read_data = '0;
        default:         mapped = 1'b0;
      endcase
    end
  end

  // response
  assign cfg_write = access && i_apb_pwrite && strobe_full && fn_mapped && writable;
  assign wait_cfg = cfg_write && !i_cfg_done;
  assign write = access && i_apb_pwrite && strobe_full && mapped && writable && !in_fn;
  assign word_write = access && i_apb_pwrite && strobe_full;
  assign count_clear = word_write ? count_word_r : '0;
  assign push_refused = offset == REG_CMD_PUSH && !i_push_ready;

  assign o_apb_pready = ready_r && !wait_cfg;
  assign o_apb_prdata = (access && !i_apb_pwrite) ? read_data : '0;
  assign o_apb_pslverr = access && !wait_cfg && (!mapped
      || (i_apb_pwrite && (!strobe_full || !writable || (cfg_write && i_cfg_err)
      || (write && push_refused))));

  // function table writes wait for the checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_busy_r <= 1'b0;
    end else begin
      cfg_busy_r <= cfg_write && !i_cfg_done;
    end
  end

  assign o_cfg_valid = cfg_busy_r;
  assign o_cfg_fn = fn_sel;
  assign o_cfg_data = i_apb_pwdata;

  always_comb begin
    case (fn_word)
      FNW_RANGE: o_cfg_field = CFG_RANGE;
      FNW_MIN: o_cfg_field = CFG_MIN;
      FNW_CAP: o_cfg_field = CFG_CAP;
      FNW_WEIGHT: o_cfg_field = CFG_WEIGHT;
      default: o_cfg_field = CFG_ONLINE;
    endcase
  end

  // firmware registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_enable_r  <= '0;
      shn_timeout_r <= SHN_TIMEOUT_RESET;
      cmd_a_r       <= '0;
      cmd_b_r       <= '0;
      cmd_c_r       <= '0;
    end else if (word_write) begin
      if (fw_word_r[0]) int_enable_r <= i_apb_pwdata[NUM_INT-1:0];
      if (fw_word_r[1]) shn_timeout_r <= i_apb_pwdata;
      if (fw_word_r[2]) cmd_a_r <= i_apb_pwdata;
      if (fw_word_r[3]) cmd_b_r <= i_apb_pwdata;
      if (fw_word_r[4]) cmd_c_r <= i_apb_pwdata;
    end
  end

  // command push and done pop
  assign o_push_valid = write && offset == REG_CMD_PUSH && i_push_ready;
  assign o_push_cmd.op = sqs_pkg::fw_op_e'(cmd_a_r[3:0]);
  assign o_push_cmd.fn = cmd_a_r[8+:FN_ARG_W];
  assign o_push_cmd.ticket = cmd_a_r[31:24];
  assign o_push_cmd.vqid = cmd_b_r[7:0];
  assign o_push_cmd.cq_vqid = cmd_b_r[23:16];
  assign o_push_cmd.size = cmd_c_r[QSIZE_W-1:0];
  assign o_done_pop = write && offset == REG_DONE_POP && i_done_valid;

  // doorbell error fifo
  assign dberr_pop = write && offset == REG_DBERR_POP && dberr_head_valid;

  sqs_fifo #(
      .WIDTH(DBERR_W),
      .DEPTH(DBERR_DEPTH)
  ) u_dberr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_dberr_valid && dberr_push_ready),
      .o_push_ready(dberr_push_ready),
      .i_push_data (i_dberr),
      .o_pop_valid (dberr_head_valid),
      .i_pop_ready (dberr_pop),
      .o_pop_data  (dberr_head),
      .o_count     (dberr_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dberr_lost_r <= 1'b0;
    end else begin
      dberr_lost_r <= i_dberr_valid && !dberr_push_ready;
    end
  end

  assign o_dberr_lost = dberr_lost_r;

  // interrupt status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
    end else begin
      if (write && offset == REG_INT_STATUS) begin
        int_status_r <= int_status_r & ~i_apb_pwdata[NUM_INT-1:0];
      end
      if (i_done_valid) int_status_r[INT_DONE] <= 1'b1;
      if (dberr_head_valid) int_status_r[INT_DBERR] <= 1'b1;
      if (dberr_lost_r) int_status_r[INT_DB_LOST] <= 1'b1;
      if (i_fn_fatal) int_status_r[INT_FN_FATAL] <= 1'b1;
    end
  end

  assign o_irq = (int_status_r & int_enable_r) != '0;

  // counters, saturating, cleared by a write
  always_comb begin
    for (int c = 0; c < NUM_COUNT; c++) begin
      count_add[c]    = '0;
      count_add[c][0] = i_count_pulse[c];
    end
    // a queue clear can end several fatal teardowns at once
    count_add[CNT_FN_FATAL] = fatal_sum[1];
  end

  // the ends are summed in pairs, so that the sum is a tree and not a chain
  always_comb begin
    for (int leaf = 0; leaf < NUM_LEAF; leaf++) begin
      fatal_sum[NUM_LEAF+leaf]    = '0;
      fatal_sum[NUM_LEAF+leaf][0] = leaf < NUM_VF && i_vf_fatal_end[leaf];
    end
    for (int node = NUM_LEAF - 1; node >= 1; node--) begin
      fatal_sum[node] = fatal_sum[2*node] + fatal_sum[2*node+1];
    end
  end

  // Each counter is kept in bytes with a flag per byte that is set while the
  // byte is all ones. A carry out of the low byte then moves the higher bytes
  // in the same cycle, and no carry runs through more than one byte.
  always_comb begin
    for (int c = 0; c < NUM_COUNT; c++) begin
      logic [PART_W:0] low;
      logic            carry;

      count_nxt[c] = count_r[c];
      full_nxt[c]  = full_r[c];
      low          = (PART_W + 1)'(count_r[c][PART_W-1:0]) + (PART_W + 1)'(count_add[c]);
      carry        = low[PART_W];

      if (!(&full_r[c])) begin
        count_nxt[c][PART_W-1:0] = low[PART_W-1:0];
        // the low byte ends all ones exactly when it was the complement of
        // the addend, which needs no carry
        full_nxt[c][0] = &(count_r[c][PART_W-1:0] ^ PART_W'(count_add[c]));
        for (int part = 1; part < NUM_PART; part++) begin
          if (carry) begin
            count_nxt[c][part*PART_W+:PART_W] = count_r[c][part*PART_W+:PART_W] + 1'b1;
            full_nxt[c][part] = count_r[c][part*PART_W+:PART_W] == {{PART_W - 1{1'b1}}, 1'b0};
          end
          carry = carry && full_r[c][part];
        end
        if (carry) begin
          count_nxt[c] = '1;
          full_nxt[c]  = '1;
        end
      end

      if (count_clear[c]) begin
        count_nxt[c] = '0;
        full_nxt[c]  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      full_r  <= '0;
    end else begin
      count_r <= count_nxt;
      full_r  <= full_nxt;
    end
  end

  assign o_shn_timeout = shn_timeout_r;
  assign unused_inputs = ^{i_apb_pprot, i_apb_paddr[1:0], dberr_count, i_count_pulse[CNT_FN_FATAL]};

  // assertions
`ifndef SYNTHESIS

  a_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready ##1 !o_apb_pready);

  a_slverr_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready);

  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cfg_valid && !i_cfg_done |=> o_cfg_valid && $stable(
      {o_cfg_fn, o_cfg_field, o_cfg_data}
  ));

  for (genvar c = 0; c < NUM_COUNT; c++) begin : g_count_check
    for (genvar part = 0; part < NUM_PART; part++) begin : g_part
      a_full_flag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          full_r[c][part] == (&count_r[c][part*PART_W+:PART_W]));
    end
  end

  a_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_valid |-> i_push_ready);
`endif

endmodule
