module sqs_vqm_map
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // function table writes
    input  logic                  i_cfg_valid,
    input  logic       [FN_W-1:0] i_cfg_fn,
    input  cfg_field_e            i_cfg_field,
    input  logic       [    31:0] i_cfg_data,
    output logic                  o_cfg_done,
    output logic                  o_cfg_err,

    input logic [NUM_FN-1:0] i_fn_quiet,
    input logic              i_all_offline,

    // function table and owners
    output logic [NUM_FN-1:0]               o_fn_online,
    output logic [NUM_FN-1:0][    PQ_W-1:0] o_fn_base,
    output logic [NUM_FN-1:0][PQ_CNT_W-1:0] o_fn_count,
    output logic [NUM_FN-1:0][  SLOT_W-1:0] o_fn_min,
    output logic [NUM_FN-1:0][  SLOT_W-1:0] o_fn_cap,
    output logic [NUM_FN-1:0][WEIGHT_W-1:0] o_fn_weight,
    output logic [NUM_PQ-1:0][    FN_W-1:0] o_pq_owner,
    output logic [NUM_PQ-1:0]               o_pq_owned,
    output logic [NUM_PQ-1:0]               o_contain_mask
);

  localparam int FIELD_W = 8;
  localparam int SUM_W = SLOT_W + FN_W + 1;
  localparam logic [31:0] TAGS = NUM_TAGS;
  localparam logic [FIELD_W:0] PQS = (FIELD_W + 1)'(NUM_PQ);

  typedef enum logic [2:0] {
    CFG_IDLE   = 3'd0,
    CFG_CHECK  = 3'd1,
    CFG_POOL_1 = 3'd2,
    CFG_POOL_2 = 3'd3,
    CFG_DONE   = 3'd4
  } cfg_state_e;

  // table
  logic       [ NUM_FN-1:0]               online_r;
  logic       [ NUM_FN-1:0][    PQ_W-1:0] base_r;
  logic       [ NUM_FN-1:0][PQ_CNT_W-1:0] count_r;
  logic       [ NUM_FN-1:0][  SLOT_W-1:0] min_r;
  logic       [ NUM_FN-1:0][  SLOT_W-1:0] cap_r;
  logic       [ NUM_FN-1:0][WEIGHT_W-1:0] weight_r;
  logic       [  SUM_W-1:0]               min_sum_r;
  logic       [ NUM_PQ-1:0][    FN_W-1:0] owner_r;
  logic       [ NUM_PQ-1:0]               owned_r;
  logic       [ NUM_PQ-1:0]               contain_r;

  // write request
  cfg_state_e                             state_r;
  logic       [   FN_W-1:0]               req_fn_r;
  logic       [ NUM_FN-1:0]               fn_onehot_r;
  cfg_field_e                             req_field_r;
  logic       [       31:0]               req_data_r;
  logic                                   done_r;
  logic                                   err_r;

  // checks
  logic       [FIELD_W-1:0]               new_base;
  logic       [FIELD_W-1:0]               new_count;
  logic       [  FIELD_W:0]               new_end;
  logic       [ NUM_FN-1:0]               overlap;
  logic       [FIELD_W-1:0]               cfg_base;
  logic       [FIELD_W-1:0]               cfg_count;
  logic       [  FIELD_W:0]               cfg_end;
  logic       [ NUM_FN-1:0]               range_hit_r;
  logic       [ NUM_PQ-1:0]               pq_in_range_r;
  logic                                   range_ok;
  logic                                   min_ok;
  logic                                   cap_ok;
  logic                                   weight_ok;
  logic                                   quiet_ok;
  logic                                   fn_ok;
  logic                                   write_ok;
  logic       [  SUM_W-1:0]               min_sum_nxt;
  logic       [       31:0]               req_value;
  logic       [       31:0]               cur_min;
  logic       [       31:0]               cur_cap;
  logic                                   is_vf;
  logic       [ SLOT_W-1:0]               req_min_r;
  logic       [ SLOT_W-1:0]               req_cap_r;
  logic                                   sel_quiet;
  logic                                   sel_online;
  logic                                   write_online;
  logic                                   write_range;
  logic                                   write_min;
  logic                                   write_cap;
  logic                                   write_weight;

  // request capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CFG_IDLE;
      req_fn_r    <= '0;
      fn_onehot_r <= NUM_FN'(1);
      req_min_r   <= '0;
      req_cap_r   <= '0;
      req_field_r <= CFG_ONLINE;
      req_data_r  <= '0;
      done_r      <= 1'b0;
      err_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;
      err_r  <= 1'b0;
      case (state_r)
        CFG_IDLE: begin
          if (i_cfg_valid) begin
            req_fn_r <= i_cfg_fn;
            for (int f = 0; f < NUM_FN; f++) begin
              fn_onehot_r[f] <= i_cfg_fn == FN_W'(f);
            end
            // the table is written only at the end of a check, so the
            // entries taken here and the range checks hold through it
            req_min_r   <= min_r[i_cfg_fn];
            req_cap_r   <= cap_r[i_cfg_fn];
            req_field_r <= i_cfg_field;
            req_data_r  <= i_cfg_data;
            state_r     <= CFG_CHECK;
          end
        end
        // The scheduler's free pool shows a new minimum two cycles after the
        // table, so an accepted minimum ends its write only then.
        CFG_CHECK: begin
          if (write_ok && req_field_r == CFG_MIN) begin
            state_r <= CFG_POOL_1;
          end else begin
            done_r  <= 1'b1;
            err_r   <= !write_ok;
            state_r <= CFG_DONE;
          end
        end
        CFG_POOL_1: begin
          state_r <= CFG_POOL_2;
        end
        CFG_POOL_2: begin
          done_r  <= 1'b1;
          state_r <= CFG_DONE;
        end
        default: begin
          state_r <= CFG_IDLE;
        end
      endcase
    end
  end

  // range of a new request against the table
  assign cfg_base  = i_cfg_data[7:0];
  assign cfg_count = i_cfg_data[23:16];
  assign cfg_end   = {1'b0, cfg_base} + {1'b0, cfg_count};

  always_ff @(posedge i_clk) begin
    if (state_r == CFG_IDLE && i_cfg_valid) begin
      for (int f = 0; f < NUM_FN; f++) begin
        range_hit_r[f] <= count_r[f] != '0 && cfg_count != '0
            && (FIELD_W + 1)'(cfg_base) < (FIELD_W + 1)'(base_r[f]) + (FIELD_W + 1)'(count_r[f])
            && (FIELD_W + 1)'(base_r[f]) < cfg_end;
      end
      for (int p = 0; p < NUM_PQ; p++) begin
        pq_in_range_r[p] <= (FIELD_W + 1)'(p) >= {1'b0, cfg_base} && (FIELD_W + 1)'(p) < cfg_end;
      end
    end
  end

  always_comb begin
    sel_quiet  = 1'b0;
    sel_online = 1'b0;
    for (int f = 0; f < NUM_FN; f++) begin
      sel_quiet  = sel_quiet | (i_fn_quiet[f] && fn_onehot_r[f]);
      sel_online = sel_online | (online_r[f] && fn_onehot_r[f]);
    end
  end

  // field checks
  assign is_vf = req_fn_r != '0;
  assign fn_ok = 32'(req_fn_r) < NUM_FN;
  assign quiet_ok = fn_ok && sel_quiet && !(is_vf && sel_online);
  assign req_value = req_data_r;
  assign cur_min = 32'(req_min_r);
  assign cur_cap = 32'(req_cap_r);

  assign new_base = req_data_r[7:0];
  assign new_count = req_data_r[23:16];
  assign new_end = {1'b0, new_base} + {1'b0, new_count};

  always_comb begin
    for (int f = 0; f < NUM_FN; f++) begin
      overlap[f] = !fn_onehot_r[f] && range_hit_r[f];
    end
  end

  assign range_ok = (is_vf && new_count == '0)
      || (new_end <= PQS && overlap == '0 && (is_vf ? new_base != '0 : new_base == '0));

  assign min_sum_nxt = min_sum_r - SUM_W'(req_min_r) + SUM_W'(req_value[SLOT_W-1:0]);
  assign min_ok = req_value <= TAGS && req_value <= cur_cap && 32'(min_sum_nxt) <= TAGS;
  assign cap_ok = req_value <= TAGS && req_value >= cur_min;
  assign weight_ok = req_data_r[WEIGHT_W-1:0] != '0;

  always_comb begin
    write_ok = 1'b0;
    if (fn_ok) begin
      case (req_field_r)
        CFG_ONLINE: write_ok = 1'b1;
        CFG_RANGE: write_ok = quiet_ok && range_ok;
        CFG_MIN: write_ok = quiet_ok && min_ok;
        CFG_CAP: write_ok = quiet_ok && cap_ok;
        CFG_WEIGHT: write_ok = weight_ok;
        default: write_ok = 1'b0;
      endcase
    end
  end

  // write enables
  always_comb begin
    write_online = 1'b0;
    write_range  = 1'b0;
    write_min    = 1'b0;
    write_cap    = 1'b0;
    write_weight = 1'b0;
    if (state_r == CFG_CHECK && write_ok) begin
      case (req_field_r)
        CFG_ONLINE: write_online = 1'b1;
        CFG_RANGE: write_range = 1'b1;
        CFG_MIN: write_min = 1'b1;
        CFG_CAP: write_cap = 1'b1;
        CFG_WEIGHT: write_weight = 1'b1;
        default: begin
        end
      endcase
    end
  end

  // table update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < NUM_FN; f++) begin
        online_r[f] <= f == 0;
        base_r[f]   <= '0;
        count_r[f]  <= (f == 0) ? PQ_CNT_W'(NUM_PQ) : '0;
        min_r[f]    <= '0;
        cap_r[f]    <= SLOT_W'(NUM_TAGS);
        weight_r[f] <= WEIGHT_W'(1);
      end
      min_sum_r <= '0;
    end else begin
      if (write_min) begin
        min_sum_r <= min_sum_nxt;
      end
      for (int f = 0; f < NUM_FN; f++) begin
        if (fn_onehot_r[f]) begin
          if (write_online && f != 0) begin
            online_r[f] <= req_data_r[0];
          end
          if (write_range) begin
            base_r[f]  <= (new_count == '0) ? '0 : new_base[PQ_W-1:0];
            count_r[f] <= new_count[PQ_CNT_W-1:0];
          end
          if (write_min) begin
            min_r[f] <= req_value[SLOT_W-1:0];
          end
          if (write_cap) begin
            cap_r[f] <= req_value[SLOT_W-1:0];
          end
          if (write_weight) begin
            weight_r[f] <= req_data_r[WEIGHT_W-1:0];
          end
        end
      end
      if (i_all_offline) begin
        for (int f = 1; f < NUM_FN; f++) begin
          online_r[f] <= 1'b0;
        end
      end
    end
  end

  // owner table, rewritten with the range of one function
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r   <= '0;
      owned_r   <= '1;
      contain_r <= '0;
    end else if (write_range) begin
      for (int p = 0; p < NUM_PQ; p++) begin
        if (pq_in_range_r[p]) begin
          owner_r[p]   <= req_fn_r;
          owned_r[p]   <= 1'b1;
          contain_r[p] <= is_vf;
        end else if (owner_r[p] == req_fn_r) begin
          owned_r[p]   <= 1'b0;
          contain_r[p] <= 1'b0;
        end
      end
    end
  end

  // outputs
  assign o_cfg_done = done_r;
  assign o_cfg_err = err_r;
  assign o_fn_online = online_r;
  assign o_fn_base = base_r;
  assign o_fn_count = count_r;
  assign o_fn_min = min_r;
  assign o_fn_cap = cap_r;
  assign o_fn_weight = weight_r;
  assign o_pq_owner = owner_r;
  assign o_pq_owned = owned_r;
  assign o_contain_mask = contain_r;

  // assertions
`ifndef SYNTHESIS
  logic [NUM_PQ-1:0][NUM_FN-1:0] in_range;
  logic owner_exact;
  logic min_le_cap;

  always_comb begin
    owner_exact = 1'b1;
    for (int p = 0; p < NUM_PQ; p++) begin
      for (int f = 0; f < NUM_FN; f++) begin
        in_range[p][f] = count_r[f] != '0 && (FIELD_W + 1)'(p) >= (FIELD_W + 1)'(base_r[f])
            && (FIELD_W + 1)'(p) < (FIELD_W + 1)'(base_r[f]) + (FIELD_W + 1)'(count_r[f]);
      end
      if ($countones(in_range[p]) > 1) owner_exact = 1'b0;
      if (owned_r[p] != (in_range[p] != '0)) owner_exact = 1'b0;
      if (owned_r[p] && !in_range[p][owner_r[p]]) owner_exact = 1'b0;
      if (contain_r[p] != (owned_r[p] && owner_r[p] != '0)) owner_exact = 1'b0;
    end
    min_le_cap = 1'b1;
    for (int f = 0; f < NUM_FN; f++) begin
      if (min_r[f] > cap_r[f]) min_le_cap = 1'b0;
    end
  end

  a_owner_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CFG_IDLE |-> owner_exact);

  a_pf_base_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_r[0] == '0);

  a_min_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(min_sum_r) <= TAGS);

  a_min_below_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) min_le_cap);

  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != CFG_IDLE && !done_r |-> i_cfg_valid);

  a_pf_online :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) online_r[0]);
`endif

endmodule
