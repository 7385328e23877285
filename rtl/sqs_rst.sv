module sqs_rst
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // host register writes
    input  logic        i_hreg_valid,
    output logic        o_hreg_ready,
    input  logic [ 7:0] i_hreg_addr,
    input  logic [31:0] i_hreg_data,

    // controller status
    output logic       o_csts_rdy,
    output logic       o_csts_cfs,
    output logic [1:0] o_csts_shst,
    output logic       o_csts_nssro,

    // function level reset
    input  logic i_flr_req,
    output logic o_flr_ack,

    // global fence
    output logic o_gfence,
    input  logic i_gfence_ack,
    output logic o_gfence_acked,

    // admin queue
    output logic [63:0] o_adm_sq_base,
    output logic [11:0] o_adm_sq_size,
    output logic [63:0] o_adm_cq_base,
    output logic [11:0] o_adm_cq_size,

    // sequencing of the other units
    output logic             o_silent,
    output logic             o_tbl_clear,
    input  logic             i_clear_done,
    output logic             o_q_clear,
    output logic             o_adm_load,
    output logic             o_resetting,
    output logic             o_quiesce_all,
    output logic             o_reset_seq,
    input  logic             i_reset_seq_done,
    input  logic             i_all_drained,
    input  logic             i_table_empty,
    input  logic [NUM_Q-1:0] i_sq_ins_busy,
    input  logic             i_cpl_busy,
    input  logic             i_cq_any_busy,

    // firmware settings and fatal events
    input logic [TIMEOUT_W-1:0] i_shn_timeout,
    input logic                 i_fatal,

    output ctrl_state_e o_ctrl_state
);

  localparam int FLR_STAGES = 2;
  localparam logic [1:0] SHN_NORMAL = 2'b01;
  localparam logic [1:0] SHN_ABRUPT = 2'b10;
  localparam int CC_EN_BIT = 0;
  localparam int CSTS_NSSRO_BIT = 4;

  localparam int TIMER_HALF_W = TIMEOUT_W / 2;

  typedef enum logic [2:0] {
    STEP_NONE      = 3'd0,
    STEP_QCLEAR    = 3'd1,
    STEP_ENGINES   = 3'd2,
    STEP_TABLE     = 3'd3,
    STEP_SHN_ACK   = 3'd4,
    STEP_SHN_EMPTY = 3'd5,
    STEP_SHN_DRAIN = 3'd6
  } step_e;

  // host writes
  logic                           awake_r;
  logic                           hreg_ready_r;
  logic                           hreg_take;
  logic                           write_cc;
  logic                           write_csts;
  logic                           write_nssr;
  logic        [             1:0] write_shn;
  logic                           cc_en_r;
  logic                           cc_en_nxt;
  logic        [            11:0] asq_size_r;
  logic        [            11:0] acq_size_r;
  logic        [            63:0] asq_base_r;
  logic        [            63:0] acq_base_r;
  logic        [            63:0] adm_sq_base_r;
  logic        [            11:0] adm_sq_size_r;
  logic        [            63:0] adm_cq_base_r;
  logic        [            11:0] adm_cq_size_r;

  // flr
  logic                           flr_sync;
  logic                           flr_active_r;
  logic                           flr_active_nxt;
  logic                           flr_ack_r;
  logic                           flr_ack_nxt;
  logic                           flr_release;

  // events
  logic                           flr_start;
  logic                           nssr_start;
  logic                           en_fall;
  logic                           reset_start;
  logic                           fatal_take;
  logic                           fatal_taken_r;
  logic                           shn_normal_req;
  logic                           shn_abrupt_req;
  logic                           seq_nssr_r;
  logic                           seq_flr_r;
  logic                           seq_nssr_seen;
  logic                           seq_flr_seen;
  logic                           seq_end;

  // controller state
  ctrl_state_e                    state_r;
  ctrl_state_e                    state_nxt;
  step_e                          step_r;
  step_e                          step_nxt;
  logic                           enable_start;
  logic                           rdy_r;
  logic                           rdy_nxt;
  logic                           cfs_r;
  logic                           cfs_nxt;
  logic        [             1:0] shst_r;
  logic        [             1:0] shst_nxt;
  logic                           nssro_r;
  logic                           nssro_nxt;
  logic                           gfence_r;
  logic                           gfence_nxt;
  logic                           silent_r;
  logic                           silent_nxt;
  logic                           quiesce_all_r;
  logic                           quiesce_all_nxt;
  logic                           resetting_r;
  logic                           resetting_nxt;
  logic                           q_clear_r;
  logic                           reset_seq_r;
  logic                           reset_seq_nxt;
  logic                           tbl_clear_r;
  logic                           tbl_clear_nxt;
  logic                           adm_load_r;

  // shutdown timing
  logic        [TIMER_HALF_W-1:0] shn_left_high_r;
  logic        [TIMER_HALF_W-1:0] shn_left_high_nxt;
  logic        [TIMER_HALF_W-1:0] shn_left_low_r;
  logic        [TIMER_HALF_W-1:0] shn_left_low_nxt;
  logic                           shn_borrow_r;
  logic                           shn_borrow_nxt;
  logic                           shn_expired;
  logic                           shn_idle;

  sqs_sync #(
      .STAGES     (FLR_STAGES),
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_flr_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_flr_req),
      .o_sync (flr_sync)
  );

  // host write decode
  assign hreg_take = i_hreg_valid && hreg_ready_r;
  assign write_cc = hreg_take && i_hreg_addr == HREG_CC;
  assign write_csts = hreg_take && i_hreg_addr == HREG_CSTS;
  assign write_nssr = hreg_take && i_hreg_addr == HREG_NSSR;
  assign write_shn = i_hreg_data[15:14];

  // reset events
  assign flr_start = flr_sync && !flr_active_r;
  assign nssr_start = write_nssr && i_hreg_data == NSSR_KEY;
  assign en_fall = write_cc && cc_en_r && !i_hreg_data[CC_EN_BIT];
  assign reset_start = (flr_start || nssr_start || en_fall) && state_r != CST_RESETTING;
  assign seq_end = state_r == CST_RESETTING && step_r == STEP_TABLE && i_clear_done;
  assign seq_nssr_seen = seq_nssr_r || nssr_start;
  assign seq_flr_seen = seq_flr_r || flr_start;

  // A fatal level is taken once, and again only after it has fallen. The
  // event unit clears it with the queue clear pulse, and it falls a cycle or
  // two later, so it is not taken in those cycles.
  assign fatal_take = i_fatal && !fatal_taken_r && !q_clear_r && !reset_seq_r;

  // shutdown requests
  assign shn_normal_req = write_cc && i_hreg_data[CC_EN_BIT] && write_shn == SHN_NORMAL;
  assign shn_abrupt_req = write_cc && i_hreg_data[CC_EN_BIT] && write_shn == SHN_ABRUPT;
  // Inserts still in the table's insert lane, completions between the table
  // and the completion port, and completions posted but not yet written.
  assign shn_idle = i_table_empty && (i_sq_ins_busy == '0) && !i_cpl_busy && !i_cq_any_busy;

  // The timer runs as two halves with a registered borrow to keep the
  // decrement short. The high half is one too large while a borrow waits,
  // and the low half is never zero then, so the zero test stays exact.
  assign shn_expired = shn_left_high_r == '0 && shn_left_low_r == '0 && !shn_borrow_r;

  assign enable_start = state_r == CST_DISABLED && cc_en_r && !flr_active_r && !fatal_take
      && !reset_start;

  // controller state machine
  always_comb begin
    state_nxt       = state_r;
    step_nxt        = step_r;
    rdy_nxt         = rdy_r;
    cfs_nxt         = cfs_r;
    shst_nxt        = shst_r;
    gfence_nxt      = gfence_r;
    silent_nxt      = silent_r;
    quiesce_all_nxt = quiesce_all_r;
    resetting_nxt   = resetting_r;
    reset_seq_nxt   = 1'b0;
    tbl_clear_nxt   = 1'b0;

    if (fatal_take) begin
      cfs_nxt    = 1'b1;
      gfence_nxt = 1'b1;
      silent_nxt = 1'b1;
      if (state_r != CST_RESETTING) begin
        quiesce_all_nxt = 1'b1;
      end
    end

    if (reset_start) begin
      state_nxt     = CST_RESETTING;
      step_nxt      = STEP_QCLEAR;
      gfence_nxt    = 1'b1;
      silent_nxt    = 1'b1;
      resetting_nxt = 1'b1;
    end else begin
      case (state_r)
        CST_RESETTING: begin
          case (step_r)
            STEP_QCLEAR: begin
              step_nxt        = STEP_ENGINES;
              quiesce_all_nxt = 1'b1;
              reset_seq_nxt   = 1'b1;
            end
            STEP_ENGINES: begin
              if (i_reset_seq_done) begin
                step_nxt        = STEP_TABLE;
                quiesce_all_nxt = 1'b0;
                tbl_clear_nxt   = 1'b1;
              end
            end
            default: begin
              if (i_clear_done) begin
                state_nxt     = CST_DISABLED;
                step_nxt      = STEP_NONE;
                rdy_nxt       = 1'b0;
                cfs_nxt       = 1'b0;
                shst_nxt      = SHST_NORMAL;
                silent_nxt    = 1'b0;
                resetting_nxt = 1'b0;
              end
            end
          endcase
        end

        CST_DISABLED: begin
          if (fatal_take) begin
            state_nxt = CST_FATAL;
          end else if (enable_start) begin
            state_nxt  = CST_ENABLING;
            gfence_nxt = 1'b0;
          end
        end

        // a fatal event before csts.rdy is set wins over the enable
        CST_ENABLING: begin
          if (fatal_take) begin
            state_nxt = CST_FATAL;
          end else begin
            state_nxt = CST_READY;
            rdy_nxt   = 1'b1;
          end
        end

        CST_READY: begin
          if (fatal_take) begin
            state_nxt = CST_FATAL;
          end else if (shn_abrupt_req) begin
            state_nxt       = CST_SHN_WAIT;
            step_nxt        = STEP_SHN_DRAIN;
            shst_nxt        = SHST_PROCESSING;
            gfence_nxt      = 1'b1;
            silent_nxt      = 1'b1;
            quiesce_all_nxt = 1'b1;
          end else if (shn_normal_req) begin
            state_nxt  = CST_SHN_WAIT;
            step_nxt   = STEP_SHN_ACK;
            shst_nxt   = SHST_PROCESSING;
            gfence_nxt = 1'b1;
          end
        end

        CST_SHN_WAIT: begin
          if (fatal_take) begin
            state_nxt = CST_FATAL;
            step_nxt  = STEP_NONE;
            shst_nxt  = SHST_COMPLETE;
          end else if (shn_abrupt_req && step_r != STEP_SHN_DRAIN) begin
            step_nxt        = STEP_SHN_DRAIN;
            silent_nxt      = 1'b1;
            quiesce_all_nxt = 1'b1;
          end else begin
            case (step_r)
              STEP_SHN_ACK: begin
                if (shn_expired) begin
                  step_nxt        = STEP_SHN_DRAIN;
                  silent_nxt      = 1'b1;
                  quiesce_all_nxt = 1'b1;
                end else if (o_gfence_acked) begin
                  step_nxt = STEP_SHN_EMPTY;
                end
              end

              STEP_SHN_EMPTY: begin
                if (shn_idle) begin
                  state_nxt = CST_SHN_DONE;
                  step_nxt  = STEP_NONE;
                  shst_nxt  = SHST_COMPLETE;
                end else if (shn_expired) begin
                  step_nxt        = STEP_SHN_DRAIN;
                  silent_nxt      = 1'b1;
                  quiesce_all_nxt = 1'b1;
                end
              end

              default: begin
                if (i_all_drained) begin
                  state_nxt = CST_SHN_DONE;
                  step_nxt  = STEP_NONE;
                  shst_nxt  = SHST_COMPLETE;
                end
              end
            endcase
          end
        end

        CST_SHN_DONE: begin
          if (fatal_take) begin
            state_nxt = CST_FATAL;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // shutdown timer
  // It loads in every cycle outside a normal shutdown, so it holds the
  // timeout of the cycle that takes the CC write, and counts down through
  // both waits of the shutdown. Only the step controls it, which keeps the
  // host write decode out of the decrement path.
  always_comb begin
    shn_borrow_nxt = 1'b0;
    if (step_r == STEP_SHN_ACK || step_r == STEP_SHN_EMPTY) begin
      shn_left_low_nxt  = shn_left_low_r - 1'b1;
      shn_borrow_nxt    = shn_left_low_r == '0;
      shn_left_high_nxt = shn_left_high_r - TIMER_HALF_W'(shn_borrow_r);
    end else begin
      shn_left_high_nxt = i_shn_timeout[TIMEOUT_W-1:TIMER_HALF_W];
      shn_left_low_nxt  = i_shn_timeout[TIMER_HALF_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= CST_DISABLED;
      step_r          <= STEP_NONE;
      rdy_r           <= 1'b0;
      cfs_r           <= 1'b0;
      shst_r          <= SHST_NORMAL;
      gfence_r        <= 1'b1;
      silent_r        <= 1'b0;
      quiesce_all_r   <= 1'b0;
      resetting_r     <= 1'b0;
      q_clear_r       <= 1'b0;
      reset_seq_r     <= 1'b0;
      tbl_clear_r     <= 1'b0;
      adm_load_r      <= 1'b0;
      shn_left_high_r <= '0;
      shn_left_low_r  <= '0;
      shn_borrow_r    <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      step_r          <= step_nxt;
      rdy_r           <= rdy_nxt;
      cfs_r           <= cfs_nxt;
      shst_r          <= shst_nxt;
      gfence_r        <= gfence_nxt;
      silent_r        <= silent_nxt;
      quiesce_all_r   <= quiesce_all_nxt;
      resetting_r     <= resetting_nxt;
      q_clear_r       <= reset_start;
      reset_seq_r     <= reset_seq_nxt;
      tbl_clear_r     <= tbl_clear_nxt;
      adm_load_r      <= enable_start;
      shn_left_high_r <= shn_left_high_nxt;
      shn_left_low_r  <= shn_left_low_nxt;
      shn_borrow_r    <= shn_borrow_nxt;
    end
  end

  // events merged into the running sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_nssr_r    <= 1'b0;
      seq_flr_r     <= 1'b0;
      fatal_taken_r <= 1'b0;
    end else begin
      seq_nssr_r    <= seq_nssr_seen && !seq_end;
      seq_flr_r     <= seq_flr_seen && !seq_end;
      fatal_taken_r <= (fatal_taken_r || fatal_take) && i_fatal && !reset_seq_r;
    end
  end

  // nssro
  always_comb begin
    nssro_nxt = nssro_r;
    if (write_csts && i_hreg_data[CSTS_NSSRO_BIT]) begin
      nssro_nxt = 1'b0;
    end
    if (seq_end && seq_nssr_seen) begin
      nssro_nxt = 1'b1;
    end
  end

  // flr handshake
  // Host writes stay blocked from the request until the acknowledge falls.
  assign flr_release = flr_ack_r && !flr_sync;

  always_comb begin
    flr_active_nxt = flr_active_r;
    flr_ack_nxt    = flr_ack_r;
    if (flr_start) begin
      flr_active_nxt = 1'b1;
    end
    if (seq_end && seq_flr_seen) begin
      flr_ack_nxt = 1'b1;
    end
    if (flr_release) begin
      flr_active_nxt = 1'b0;
      flr_ack_nxt    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nssro_r      <= 1'b0;
      flr_active_r <= 1'b0;
      flr_ack_r    <= 1'b0;
      awake_r      <= 1'b0;
      hreg_ready_r <= 1'b0;
    end else begin
      nssro_r      <= nssro_nxt;
      flr_active_r <= flr_active_nxt;
      flr_ack_r    <= flr_ack_nxt;
      awake_r      <= 1'b1;
      hreg_ready_r <= awake_r && !flr_active_nxt;
    end
  end

  // cc.en
  // An nssr or flr clears CC when it arrives, so that a CC write made later
  // in the same sequence still enables the controller once it ends.
  always_comb begin
    cc_en_nxt = cc_en_r;
    if (write_cc) begin
      cc_en_nxt = i_hreg_data[CC_EN_BIT];
    end
    if (flr_start || nssr_start) begin
      cc_en_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cc_en_r <= 1'b0;
    end else begin
      cc_en_r <= cc_en_nxt;
    end
  end

  // admin queue registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asq_size_r <= '0;
      acq_size_r <= '0;
      asq_base_r <= '0;
      acq_base_r <= '0;
    end else if (seq_end && seq_flr_seen) begin
      asq_size_r <= '0;
      acq_size_r <= '0;
      asq_base_r <= '0;
      acq_base_r <= '0;
    end else if (hreg_take) begin
      case (i_hreg_addr)
        HREG_AQA: begin
          asq_size_r <= i_hreg_data[11:0];
          acq_size_r <= i_hreg_data[27:16];
        end
        HREG_ASQ_LO: asq_base_r[31:0] <= i_hreg_data;
        HREG_ASQ_HI: asq_base_r[63:32] <= i_hreg_data;
        HREG_ACQ_LO: acq_base_r[31:0] <= i_hreg_data;
        HREG_ACQ_HI: acq_base_r[63:32] <= i_hreg_data;
        default: begin
        end
      endcase
    end
  end

  // captured at enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_sq_base_r <= '0;
      adm_sq_size_r <= '0;
      adm_cq_base_r <= '0;
      adm_cq_size_r <= '0;
    end else if (enable_start) begin
      adm_sq_base_r <= asq_base_r;
      adm_sq_size_r <= asq_size_r;
      adm_cq_base_r <= acq_base_r;
      adm_cq_size_r <= acq_size_r;
    end
  end

  // outputs
  assign o_hreg_ready = hreg_ready_r;
  assign o_csts_rdy = rdy_r;
  assign o_csts_cfs = cfs_r;
  assign o_csts_shst = shst_r;
  assign o_csts_nssro = nssro_r;
  assign o_flr_ack = flr_ack_r;
  assign o_gfence = gfence_r;
  assign o_gfence_acked = gfence_r && i_gfence_ack;
  assign o_adm_sq_base = adm_sq_base_r;
  assign o_adm_sq_size = adm_sq_size_r;
  assign o_adm_cq_base = adm_cq_base_r;
  assign o_adm_cq_size = adm_cq_size_r;
  assign o_silent = silent_r;
  assign o_tbl_clear = tbl_clear_r;
  assign o_q_clear = q_clear_r;
  assign o_adm_load = adm_load_r;
  assign o_resetting = resetting_r;
  assign o_quiesce_all = quiesce_all_r;
  assign o_reset_seq = reset_seq_r;
  assign o_ctrl_state = state_r;

`ifndef SYNTHESIS
  logic in_shutdown;
  logic [151:0] adm_view;
  assign in_shutdown = state_r == CST_SHN_WAIT || state_r == CST_SHN_DONE;
  assign adm_view = {o_adm_sq_base, o_adm_sq_size, o_adm_cq_base, o_adm_cq_size};

  // reset
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_hreg_ready && !o_flr_ack && !o_csts_rdy);
  a_hreg_late_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |=> !o_hreg_ready);

  // fatal reaches csts.cfs and the fence in one cycle
  a_fatal_fast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fatal_take && !seq_end |=> o_csts_cfs && o_gfence && o_silent);

  // handshakes with the other units
  a_reset_seq_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reset_seq_done |-> state_r == CST_RESETTING && step_r == STEP_ENGINES);
  a_clear_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_done |-> state_r == CST_RESETTING && step_r == STEP_TABLE);
  a_pulses_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_q_clear |=> !o_q_clear) and (o_tbl_clear |=> !o_tbl_clear)
      and (o_reset_seq |=> !o_reset_seq) and (o_adm_load |=> !o_adm_load));
  a_quiesce_for_engine_resets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CST_RESETTING && step_r == STEP_ENGINES |-> o_quiesce_all && o_silent);

  // controller invariants
  a_fenced_unless_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CST_DISABLED || state_r == CST_RESETTING || in_shutdown |-> o_gfence);
  a_ready_in_shutdown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_shutdown |-> o_csts_rdy);
  a_no_ready_after_fatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csts_cfs && !o_csts_rdy |=> !o_csts_rdy);
  a_adm_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csts_rdy |=> !o_csts_rdy || $stable(
      adm_view
  ));
  a_flr_ack_in_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flr_ack |-> flr_active_r && !o_hreg_ready && state_r != CST_RESETTING);
  a_shst_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csts_shst != 2'b11);
`endif

endmodule
