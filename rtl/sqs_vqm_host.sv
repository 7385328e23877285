module sqs_vqm_host
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // host writes
    input  logic               i_hw_valid,
    output logic               o_hw_ready,
    input  logic [   FN_W-1:0] i_hw_fn,
    input  logic [HADDR_W-1:0] i_hw_addr,
    input  logic [       31:0] i_hw_data,

    // pf register writes
    output logic        o_hreg_valid,
    input  logic        i_hreg_ready,
    output logic [ 7:0] o_hreg_addr,
    output logic [31:0] o_hreg_data,

    // functions
    input logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input logic [NUM_FN-1:0]               i_fn_db_ok,
    input logic [NUM_VF-1:0]               i_vf_reg_clear,

    // vf registers
    output logic [NUM_VF-1:0]                 o_vf_cc_en,
    output logic [NUM_VF-1:0][           1:0] o_vf_cc_shn,
    output logic [NUM_VF-1:0][ADM_SIZE_W-1:0] o_vf_asqs,
    output logic [NUM_VF-1:0][ADM_SIZE_W-1:0] o_vf_acqs,
    output logic [NUM_VF-1:0][    ADDR_W-1:0] o_vf_asq,
    output logic [NUM_VF-1:0][    ADDR_W-1:0] o_vf_acq,

    // queue table
    input logic [NUM_PQ-1:0]              i_sq_live,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_sq_size,
    input logic [NUM_PQ-1:0]              i_cq_live,
    input logic [NUM_PQ-1:0][QSIZE_W-1:0] i_cq_size,
    input logic                           i_sq_create_valid,
    input logic [  PQ_W-1:0]              i_sq_create_pq,
    input logic                           i_cq_create_valid,
    input logic [  PQ_W-1:0]              i_cq_create_pq,
    input logic [NUM_PQ-1:0][  PTR_W-1:0] i_cq_tail,

    // pointers and credits
    output logic [NUM_PQ-1:0][PTR_W-1:0] o_sq_tail,
    output logic                         o_cq_adv_valid,
    output logic [  PQ_W-1:0]            o_cq_adv_pq,
    output logic [ PTR_W-1:0]            o_cq_adv_delta,

    // cq heads to the cq post engine
    output logic             o_cqh_valid,
    input  logic             i_cqh_ready,
    output logic [ PQ_W-1:0] o_cqh_pq,
    output logic [PTR_W-1:0] o_cqh_head,

    // errors and counts
    output logic   o_dberr_valid,
    output dberr_t o_dberr,
    output logic   o_db_drop,
    output logic   o_db_err
);

  localparam int VQ_W = DB_IDX_W;
  localparam int DIST_W = PTR_W + 1;

  typedef enum logic [2:0] {
    HW_IGNORE = 3'd0,
    HW_PF_REG = 3'd1,
    HW_VF_REG = 3'd2,
    HW_SQ_DB  = 3'd3,
    HW_CQ_DB  = 3'd4
  } hw_kind_e;

  // decode stage
  logic                                    dec_valid_r;
  hw_kind_e                                dec_kind_r;
  logic     [    FN_W-1:0]                 dec_fn_r;
  logic     [  NUM_FN-1:0]                 dec_fn_onehot_r;
  logic     [ HADDR_W-1:0]                 dec_addr_r;
  logic     [        31:0]                 dec_data_r;

  // translate stage
  logic                                    trn_valid_r;
  hw_kind_e                                trn_kind_r;
  logic     [    FN_W-1:0]                 trn_fn_r;
  logic     [ HADDR_W-1:0]                 trn_addr_r;
  logic     [        31:0]                 trn_data_r;
  logic                                    trn_in_range_r;
  logic     [    PQ_W-1:0]                 trn_pq_r;
  logic     [  NUM_PQ-1:0]                 trn_pq_onehot_r;
  logic     [    PQ_W-1:0]                 in_pq;
  logic     [    PQ_W-1:0]                 in_fn_base;
  logic     [PQ_CNT_W-1:0]                 in_fn_count;

  // vf registers
  logic     [  NUM_VF-1:0]                 cc_en_r;
  logic     [  NUM_VF-1:0][           1:0] cc_shn_r;
  logic     [  NUM_VF-1:0][ADM_SIZE_W-1:0] asqs_r;
  logic     [  NUM_VF-1:0][ADM_SIZE_W-1:0] acqs_r;
  logic     [  NUM_VF-1:0][    ADDR_W-1:0] asq_r;
  logic     [  NUM_VF-1:0][    ADDR_W-1:0] acq_r;

  // pointers
  logic     [  NUM_PQ-1:0][     PTR_W-1:0] sq_tail_r;
  logic     [  NUM_PQ-1:0][     PTR_W-1:0] cq_head_r;
  logic                                    head_write_r;
  logic     [   PTR_W-1:0]                 head_write_value_r;
  logic     [  NUM_PQ-1:0]                 head_write_onehot_r;
  logic                                    head_forward;
  logic                                    head_forward_r;

  // outputs
  logic                                    hreg_valid_r;
  logic     [         7:0]                 hreg_addr_r;
  logic     [        31:0]                 hreg_data_r;
  logic                                    cqh_valid_r;
  logic     [    PQ_W-1:0]                 cqh_pq_r;
  logic     [   PTR_W-1:0]                 cqh_head_r;
  logic                                    adv_valid_r;
  logic     [    PQ_W-1:0]                 adv_pq_r;
  logic     [   PTR_W-1:0]                 adv_delta_r;
  logic                                    dberr_valid_r;
  dberr_t                                  dberr_r;
  logic                                    db_drop_r;
  logic                                    awake_r;
  logic                                    ready_r;

  // stage control
  logic                                    hw_take;
  logic                                    trn_go;
  logic                                    trn_free;
  logic                                    dec_free;
  logic                                    hreg_free;
  logic                                    cqh_free;
  hw_kind_e                                in_kind;
  logic     [    VQ_W-1:0]                 in_vqid;

  // check stage
  logic     [    VQ_W-1:0]                 chk_vqid;
  logic     [   PTR_W-1:0]                 chk_value;
  logic     [    FN_W-1:0]                 chk_vf_fn;
  logic     [    VF_W-1:0]                 chk_vf;
  logic                                    chk_db;
  logic                                    chk_drop;
  logic                                    chk_bad_reg;
  logic                                    chk_bad_value;
  logic                                    chk_sq_write;
  logic                                    chk_cq_write;
  logic                                    cq_bad_reg;
  logic                                    cq_bad_value;
  logic                                    sel_sq_live;
  logic     [ QSIZE_W-1:0]                 sel_sq_size;
  logic                                    sel_cq_live;
  logic     [ QSIZE_W-1:0]                 sel_cq_size;
  logic     [   PTR_W-1:0]                 sel_cq_head;
  logic     [   PTR_W-1:0]                 sel_cq_tail;
  logic     [  DIST_W-1:0]                 cq_entries;
  logic     [  DIST_W-1:0]                 dist_head_value;
  logic     [  DIST_W-1:0]                 dist_head_tail;
  logic     [   PTR_W-1:0]                 head_delta;
  logic                                    cq_new;
  logic     [   PTR_W-1:0]                 cur_head;
  logic     [   PTR_W-1:0]                 cur_tail;
  logic                                    past_forward;
  logic                                    past_table;
  logic                                    past_tail;

  // decode
  always_comb begin
    in_kind = HW_IGNORE;
    if (32'(i_hw_fn) < NUM_FN) begin
      if (i_hw_addr >= DB_BASE) begin
        in_kind = i_hw_addr[2] ? HW_CQ_DB : HW_SQ_DB;
      end else if (i_hw_fn == '0) begin
        if (i_hw_addr < 13'h100) in_kind = HW_PF_REG;
      end else begin
        in_kind = HW_VF_REG;
      end
    end
  end

  assign hreg_free = !hreg_valid_r || i_hreg_ready;
  assign cqh_free = !cqh_valid_r || i_cqh_ready;
  assign trn_go = trn_valid_r && (trn_kind_r == HW_PF_REG ? hreg_free :
                                  trn_kind_r == HW_CQ_DB ? cqh_free : 1'b1);
  assign trn_free = !trn_valid_r || trn_go;
  assign dec_free = !dec_valid_r || trn_free;
  assign o_hw_ready = ready_r && dec_free;
  assign hw_take = i_hw_valid && o_hw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      awake_r <= 1'b1;
      ready_r <= awake_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      dec_kind_r  <= HW_IGNORE;
      dec_fn_r    <= '0;
      dec_fn_onehot_r <= NUM_FN'(1);
      dec_addr_r  <= '0;
      dec_data_r  <= '0;
    end else if (dec_free) begin
      dec_valid_r <= hw_take;
      dec_kind_r  <= in_kind;
      dec_fn_r    <= i_hw_fn;
      for (int f = 0; f < NUM_FN; f++) begin
        dec_fn_onehot_r[f] <= i_hw_fn == FN_W'(f);
      end
      dec_addr_r <= i_hw_addr;
      dec_data_r <= i_hw_data;
    end
  end

  // translate
  assign in_vqid = VQ_W'((dec_addr_r - DB_BASE) >> 3);

  // The function's range is taken through the registered one-hot number,
  // because a binary select of every base and count loads each bit of the
  // number with the whole table.
  always_comb begin
    in_fn_base  = '0;
    in_fn_count = '0;
    for (int f = 0; f < NUM_FN; f++) begin
      in_fn_base  = in_fn_base | (i_fn_base[f] & {PQ_W{dec_fn_onehot_r[f]}});
      in_fn_count = in_fn_count | (i_fn_count[f] & {PQ_CNT_W{dec_fn_onehot_r[f]}});
    end
  end

  assign in_pq = in_fn_base + PQ_W'(in_vqid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trn_valid_r     <= 1'b0;
      trn_kind_r      <= HW_IGNORE;
      trn_fn_r        <= '0;
      trn_addr_r      <= '0;
      trn_data_r      <= '0;
      trn_in_range_r  <= 1'b0;
      trn_pq_r        <= '0;
      trn_pq_onehot_r <= NUM_PQ'(1);
    end else if (trn_free) begin
      trn_valid_r    <= dec_valid_r;
      trn_kind_r     <= dec_kind_r;
      trn_fn_r       <= dec_fn_r;
      trn_addr_r     <= dec_addr_r;
      trn_data_r     <= dec_data_r;
      trn_in_range_r <= 32'(in_vqid) < 32'(in_fn_count);
      trn_pq_r       <= in_pq;
      for (int p = 0; p < NUM_PQ; p++) begin
        trn_pq_onehot_r[p] <= in_pq == PQ_W'(p);
      end
    end
  end

  // check and update
  assign chk_vqid = VQ_W'((trn_addr_r - DB_BASE) >> 3);
  assign chk_value = trn_data_r[PTR_W-1:0];
  assign chk_db = trn_go && (trn_kind_r == HW_SQ_DB || trn_kind_r == HW_CQ_DB);
  assign chk_drop = !i_fn_db_ok[trn_fn_r];

  // entries of the translated queue
  always_comb begin
    sel_sq_live = 1'b0;
    sel_sq_size = '0;
    sel_cq_live = 1'b0;
    sel_cq_size = '0;
    sel_cq_head = '0;
    sel_cq_tail = '0;
    for (int p = 0; p < NUM_PQ; p++) begin
      sel_sq_live = sel_sq_live | (i_sq_live[p] && trn_pq_onehot_r[p]);
      sel_sq_size = sel_sq_size | (i_sq_size[p] & {QSIZE_W{trn_pq_onehot_r[p]}});
      sel_cq_live = sel_cq_live | (i_cq_live[p] && trn_pq_onehot_r[p]);
      sel_cq_size = sel_cq_size | (i_cq_size[p] & {QSIZE_W{trn_pq_onehot_r[p]}});
      sel_cq_head = sel_cq_head | (cq_head_r[p] & {PTR_W{trn_pq_onehot_r[p]}});
      sel_cq_tail = sel_cq_tail | (i_cq_tail[p] & {PTR_W{trn_pq_onehot_r[p]}});
    end
  end

  // a CQ created in the check cycle is checked with its new pointers of 0
  assign cq_new = i_cq_create_valid && i_cq_create_pq == trn_pq_r;
  assign head_forward = head_forward_r;
  assign cur_head = cq_new ? '0 : head_forward ? head_write_value_r : sel_cq_head;
  assign cur_tail = cq_new ? '0 : sel_cq_tail;
  assign cq_entries = DIST_W'(sel_cq_size) + DIST_W'(1);
  assign dist_head_value = (chk_value >= cur_head) ? DIST_W'(chk_value - cur_head)
      : DIST_W'(chk_value) + cq_entries - DIST_W'(cur_head);
  assign dist_head_tail = (cur_tail >= cur_head) ? DIST_W'(cur_tail - cur_head)
      : DIST_W'(cur_tail) + cq_entries - DIST_W'(cur_head);

  // Whether a + b + carry >= c, from a carry-save sum, so that only one carry
  // chain is in the path and no sum is formed ahead of the compare.
  function automatic logic sum_reaches(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b,
                                       logic [PTR_W-1:0] c, logic carry);
    logic [PTR_W-1:0] half_sum;
    logic [PTR_W-1:0] half_carry;
    logic [PTR_W+1:0] total;
    half_sum = a ^ b ^ ~c;
    half_carry = (a & b) | (a & ~c) | (b & ~c);
    total = (PTR_W + 2)'(half_sum) + (PTR_W + 2)'({half_carry, 1'b0}) + (PTR_W + 2)'(carry)
        + (PTR_W + 2)'(1);
    return total[PTR_W+1] | total[PTR_W];
  endfunction

  // A distance from the head is the pointer, lifted by the queue entries
  // (size + 1) when it lies below the head, less the head. The lifted sums
  // never wrap, so each compare of two distances is a compare of three
  // operands.
  function automatic logic beyond_tail(logic [PTR_W-1:0] value, logic [PTR_W-1:0] head,
                                       logic [PTR_W-1:0] tail, logic [QSIZE_W-1:0] size);
    logic [1:0] low;
    logic       value_past;
    logic       tail_past;
    logic       above;
    low = {value < head, tail < head};
    value_past = !low[1] || sum_reaches(value, size, head, 1'b1);
    tail_past = !low[0] || sum_reaches(tail, size, head, 1'b1);
    case (low)
      2'b01:   above = !sum_reaches(tail, size, value, 1'b1);
      2'b10:   above = sum_reaches(value, size, tail, 1'b0);
      default: above = value > tail;
    endcase
    return (value_past == tail_past) ? above : !value_past;
  endfunction

  // The lifted distance is v + size + ~head + 2 modulo 2**PTR_W, summed
  // through a carry-save stage.
  function automatic logic [PTR_W-1:0] head_distance(
      logic [PTR_W-1:0] value, logic [PTR_W-1:0] head, logic [QSIZE_W-1:0] size);
    logic [PTR_W-1:0] half_sum;
    logic [PTR_W-2:0] half_carry;
    logic [PTR_W-1:0] lifted;
    half_sum = value ^ size ^ ~head;
    half_carry = (PTR_W - 1)'((value & size) | (value & ~head) | (size & ~head));
    lifted = half_sum + {half_carry, 1'b0} + PTR_W'(2);
    return (value >= head) ? value - head : lifted;
  endfunction

  // The distance check is made for each head it can take, and the pick of the
  // head comes last. A CQ created in this cycle has head and tail 0.
  assign past_forward = beyond_tail(chk_value, head_write_value_r, sel_cq_tail, sel_cq_size);
  assign past_table = beyond_tail(chk_value, sel_cq_head, sel_cq_tail, sel_cq_size);
  assign past_tail = cq_new ? chk_value != '0 : head_forward ? past_forward : past_table;
  assign head_delta = cq_new ? chk_value : head_forward ? head_distance(
      chk_value, head_write_value_r, sel_cq_size
  ) : head_distance(
      chk_value, sel_cq_head, sel_cq_size
  );

  // The SQ and CQ checks are kept apart, so that the SQ tail writes never
  // wait for the head distances of the CQ check.
  always_comb begin
    cq_bad_reg   = 1'b0;
    cq_bad_value = 1'b0;
    if (!trn_in_range_r) begin
      cq_bad_reg = 1'b1;
    end else begin
      if (!sel_cq_live) cq_bad_reg = 1'b1;
      else if (chk_value > sel_cq_size) cq_bad_value = 1'b1;
      else if (past_tail) cq_bad_value = 1'b1;
    end
  end

  always_comb begin
    chk_bad_reg   = cq_bad_reg;
    chk_bad_value = cq_bad_value;
    if (!trn_in_range_r) begin
      chk_bad_reg = 1'b1;
    end else if (trn_kind_r == HW_SQ_DB) begin
      chk_bad_reg   = 1'b0;
      chk_bad_value = 1'b0;
      if (!i_sq_live[trn_pq_r]) chk_bad_reg = 1'b1;
      else if (chk_value > i_sq_size[trn_pq_r]) chk_bad_value = 1'b1;
    end
  end

  // an SQ doorbell moves on whenever it is valid
  assign chk_sq_write = trn_valid_r && trn_kind_r == HW_SQ_DB && !chk_drop && trn_in_range_r
      && sel_sq_live && chk_value <= sel_sq_size;
  assign chk_cq_write = chk_db && !chk_drop && !cq_bad_reg && !cq_bad_value
      && trn_kind_r == HW_CQ_DB;

  // A CQ head is written to the table in the cycle after its check, which
  // keeps the check off the write enables of every head. The next check takes
  // the pending head by forwarding. A written check always moves the next
  // doorbell into the check stage, so the forward is known from in_pq.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_write_r   <= 1'b0;
      head_forward_r <= 1'b0;
    end else begin
      head_write_r   <= chk_cq_write;
      head_forward_r <= chk_cq_write && in_pq == trn_pq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    head_write_onehot_r <= trn_pq_onehot_r;
    head_write_value_r  <= chk_value;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_tail_r <= '0;
      cq_head_r <= '0;
    end else begin
      if (i_sq_create_valid) sq_tail_r[i_sq_create_pq] <= '0;
      if (i_cq_create_valid) cq_head_r[i_cq_create_pq] <= '0;
      for (int p = 0; p < NUM_PQ; p++) begin
        if (chk_sq_write && trn_pq_onehot_r[p]) sq_tail_r[p] <= chk_value;
        if (head_write_r && head_write_onehot_r[p]) cq_head_r[p] <= head_write_value_r;
      end
    end
  end

  // doorbell results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cqh_valid_r   <= 1'b0;
      cqh_pq_r      <= '0;
      cqh_head_r    <= '0;
      adv_valid_r   <= 1'b0;
      adv_pq_r      <= '0;
      adv_delta_r   <= '0;
      dberr_valid_r <= 1'b0;
      dberr_r       <= '0;
      db_drop_r     <= 1'b0;
    end else begin
      // a cq head doorbell goes on only when the output is free
      if (cqh_free) begin
        cqh_valid_r <= chk_cq_write;
        cqh_pq_r    <= trn_pq_r;
        cqh_head_r  <= chk_value;
      end
      adv_valid_r   <= chk_cq_write;
      adv_pq_r      <= trn_pq_r;
      adv_delta_r   <= head_delta;
      dberr_valid_r <= chk_db && !chk_drop && (chk_bad_reg || chk_bad_value);
      dberr_r.kind  <= chk_bad_reg ? DBERR_INVALID_REG : DBERR_INVALID_VALUE;
      dberr_r.fn    <= trn_fn_r;
      dberr_r.vqid  <= chk_vqid;
      dberr_r.value <= trn_data_r;
      db_drop_r     <= chk_db && chk_drop;
    end
  end

  // pf register forwarding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hreg_valid_r <= 1'b0;
      hreg_addr_r  <= '0;
      hreg_data_r  <= '0;
    end else begin
      if (trn_go && trn_kind_r == HW_PF_REG) begin
        hreg_valid_r <= 1'b1;
        hreg_addr_r  <= trn_addr_r[7:0];
        hreg_data_r  <= trn_data_r;
      end else if (i_hreg_ready) begin
        hreg_valid_r <= 1'b0;
      end
    end
  end

  // vf registers
  assign chk_vf_fn = trn_fn_r - FN_W'(1);
  assign chk_vf = chk_vf_fn[VF_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cc_en_r  <= '0;
      cc_shn_r <= '0;
      asqs_r   <= '0;
      acqs_r   <= '0;
      asq_r    <= '0;
      acq_r    <= '0;
    end else begin
      if (trn_go && trn_kind_r == HW_VF_REG) begin
        case ({
          trn_addr_r[HADDR_W-1:2], 2'b00
        })
          13'h14: begin
            cc_en_r[chk_vf]  <= trn_data_r[0];
            cc_shn_r[chk_vf] <= trn_data_r[15:14];
          end
          13'h24: begin
            asqs_r[chk_vf] <= trn_data_r[ADM_SIZE_W-1:0];
            acqs_r[chk_vf] <= trn_data_r[16+:ADM_SIZE_W];
          end
          13'h28: asq_r[chk_vf][31:0] <= trn_data_r;
          13'h2c: asq_r[chk_vf][63:32] <= trn_data_r;
          13'h30: acq_r[chk_vf][31:0] <= trn_data_r;
          13'h34: acq_r[chk_vf][63:32] <= trn_data_r;
          default: begin
          end
        endcase
      end
      for (int v = 0; v < NUM_VF; v++) begin
        if (i_vf_reg_clear[v]) begin
          cc_en_r[v]  <= 1'b0;
          cc_shn_r[v] <= '0;
          asqs_r[v]   <= '0;
          acqs_r[v]   <= '0;
          asq_r[v]    <= '0;
          acq_r[v]    <= '0;
        end
      end
    end
  end

  // outputs
  assign o_hreg_valid = hreg_valid_r;
  assign o_hreg_addr = hreg_addr_r;
  assign o_hreg_data = hreg_data_r;
  assign o_vf_cc_en = cc_en_r;
  assign o_vf_cc_shn = cc_shn_r;
  assign o_vf_asqs = asqs_r;
  assign o_vf_acqs = acqs_r;
  assign o_vf_asq = asq_r;
  assign o_vf_acq = acq_r;
  assign o_sq_tail = sq_tail_r;
  assign o_cq_adv_valid = adv_valid_r;
  assign o_cq_adv_pq = adv_pq_r;
  assign o_cq_adv_delta = adv_delta_r;
  assign o_cqh_valid = cqh_valid_r;
  assign o_cqh_pq = cqh_pq_r;
  assign o_cqh_head = cqh_head_r;
  assign o_dberr_valid = dberr_valid_r;
  assign o_dberr = dberr_r;
  assign o_db_drop = db_drop_r;
  assign o_db_err = dberr_valid_r;

  // assertions
`ifndef SYNTHESIS
  a_hreg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hreg_valid && !i_hreg_ready |=> o_hreg_valid && $stable(
      {o_hreg_addr, o_hreg_data}
  ));

  a_cqh_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqh_valid && !i_cqh_ready |=> o_cqh_valid && $stable(
      {o_cqh_pq, o_cqh_head}
  ));

  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_hw_ready && !o_hreg_valid && !o_cqh_valid);

  a_pq_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trn_valid_r && trn_in_range_r |-> 32'(trn_pq_r) < NUM_PQ);

  a_cq_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_cq_write |-> cqh_free);

  a_head_within_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_cq_write |-> dist_head_value <= dist_head_tail);
`endif

endmodule
