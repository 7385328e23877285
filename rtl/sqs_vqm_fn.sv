module sqs_vqm_fn
  import sqs_pkg::fw_op_e;
  import sqs_pkg::fw_result_e;
  import sqs_pkg::ctrl_state_e;
  import sqs_pkg::severity_e;
  import sqs_pkg::OP_CREATE_SQ;
  import sqs_pkg::OP_CREATE_CQ;
  import sqs_pkg::OP_DELETE_SQ;
  import sqs_pkg::OP_DELETE_CQ;
  import sqs_pkg::RES_OK;
  import sqs_pkg::CST_DISABLED;
  import sqs_pkg::CST_READY;
  import sqs_pkg::CST_SHN_WAIT;
  import sqs_pkg::CST_SHN_DONE;
  import sqs_pkg::CST_RESETTING;
  import sqs_pkg::CST_FATAL;
  import sqs_pkg::SEV_COMMAND;
  import sqs_pkg::SEV_QUEUE;
  import sqs_pkg::SHST_NORMAL;
  import sqs_pkg::SHST_PROCESSING;
  import sqs_pkg::SHST_COMPLETE;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // vf registers
    input  logic [NUM_VF-1:0]                 i_vf_cc_en,
    input  logic [NUM_VF-1:0][           1:0] i_vf_cc_shn,
    input  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] i_vf_asqs,
    input  logic [NUM_VF-1:0][ADM_SIZE_W-1:0] i_vf_acqs,
    input  logic [NUM_VF-1:0][    ADDR_W-1:0] i_vf_asq,
    input  logic [NUM_VF-1:0][    ADDR_W-1:0] i_vf_acq,
    output logic [NUM_VF-1:0]                 o_vf_reg_clear,

    // vf flr and status
    input  logic [NUM_VF-1:0]      i_vf_flr_req,
    output logic [NUM_VF-1:0]      o_vf_flr_ack,
    output logic [NUM_VF-1:0]      o_vf_csts_rdy,
    output logic [NUM_VF-1:0]      o_vf_csts_cfs,
    output logic [NUM_VF-1:0][1:0] o_vf_csts_shst,

    // function table
    input  logic [NUM_FN-1:0]               i_fn_online,
    input  logic [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input  logic [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input  logic [NUM_PQ-1:0][    FN_W-1:0] i_pq_owner,
    input  logic [NUM_PQ-1:0]               i_pq_owned,
    output logic                            o_all_offline,
    output logic [NUM_FN-1:0]               o_fn_quiet,

    // sqs_eru view
    input ctrl_state_e              i_ctrl_state,
    input logic                     i_q_clear,
    input logic        [NUM_PQ-1:0] i_cq_busy,
    input logic                     i_evt_valid,
    input severity_e                i_evt_sev,
    input logic                     i_evt_contained,
    input logic                     i_evt_qid_valid,
    input logic        [  PQ_W-1:0] i_evt_qid,

    // counts and queues
    input logic [NUM_FN-1:0][SLOT_W-1:0] i_fn_inflight,
    input logic [NUM_PQ-1:0]             i_sq_live,
    input logic [NUM_PQ-1:0]             i_sq_dying,
    input logic [NUM_PQ-1:0]             i_cq_live,
    input logic [NUM_PQ-1:0]             i_cq_dying,
    input logic [NUM_FN-1:0]             i_fw_idle,

    // engine commands
    output logic                     o_ecmd_valid,
    input  logic                     i_ecmd_ready,
    output fw_op_e                   o_ecmd_op,
    output logic       [   FN_W-1:0] o_ecmd_fn,
    output logic       [   PQ_W-1:0] o_ecmd_pq,
    output logic       [   PQ_W-1:0] o_ecmd_cq,
    output logic       [QSIZE_W-1:0] o_ecmd_size,
    input  logic                     i_edone_valid,
    input  fw_op_e                   i_edone_op,
    input  logic       [   FN_W-1:0] i_edone_fn,
    input  logic       [   PQ_W-1:0] i_edone_pq,
    input  fw_result_e               i_edone_result,

    // admin contexts
    output logic                  o_actx_valid,
    input  logic                  i_actx_ready,
    output logic [      FN_W-1:0] o_actx_fn,
    output logic [      PQ_W-1:0] o_actx_pq,
    output logic [    ADDR_W-1:0] o_actx_sq_base,
    output logic [ADM_SIZE_W-1:0] o_actx_sq_size,
    output logic [    ADDR_W-1:0] o_actx_cq_base,
    output logic [ADM_SIZE_W-1:0] o_actx_cq_size,

    input logic [TIMEOUT_W-1:0] i_shn_timeout,

    // per-function permissions and view
    output logic      [NUM_FN-1:0] o_fn_db_ok,
    output logic      [NUM_FN-1:0] o_fn_grant_ok,
    output logic      [NUM_FN-1:0] o_fn_cpl_drop,
    output logic      [NUM_FN-1:0] o_fn_cmd_ok,
    output fn_state_e [NUM_FN-1:0] o_fn_state,
    output logic                   o_fn_fatal,
    output logic      [NUM_VF-1:0] o_vf_fatal_end
);

  localparam int FLR_STAGES = 2;
  // engine commands of one vf not yet done: every ticket, both engine fifo
  // entries and the offered one
  localparam int ENG_OUT_W = HTICKET_W + 2;
  localparam logic [1:0] SHN_NORMAL = 2'b01;
  localparam logic [1:0] SHN_ABRUPT = 2'b10;
  localparam int PART_W = 8;
  localparam int NUM_PART = TIMEOUT_W / PART_W;

  // what a vf is doing inside its state
  typedef enum logic [3:0] {
    JOB_IDLE      = 4'd0,
    JOB_CREATE_CQ = 4'd1,
    JOB_WAIT_CQ   = 4'd2,
    JOB_CREATE_SQ = 4'd3,
    JOB_WAIT_SQ   = 4'd4,
    JOB_CONTEXT   = 4'd5,
    JOB_OFFER     = 4'd6,
    JOB_SHN       = 4'd7,
    JOB_SETTLE    = 4'd8,
    JOB_DELETE_SQ = 4'd9,
    JOB_DRAIN     = 4'd10,
    JOB_DELETE_CQ = 4'd11,
    JOB_GONE      = 4'd12,
    JOB_QUICK     = 4'd13
  } job_e;

  // vf view of the function table
  logic         [    NUM_VF-1:0][     PQ_W-1:0] vf_base;
  logic         [    NUM_VF-1:0][ PQ_CNT_W-1:0] vf_count;
  logic         [    NUM_VF-1:0]                vf_online;
  logic         [    NUM_VF-1:0]                vf_drained;
  logic         [    NUM_VF-1:0]                vf_fw_idle;

  // vf state
  fn_state_e    [    NUM_VF-1:0]                state_r;
  fn_state_e    [    NUM_VF-1:0]                state_nxt;
  job_e         [    NUM_VF-1:0]                job_r;
  job_e         [    NUM_VF-1:0]                job_nxt;
  reset_cause_e [    NUM_VF-1:0]                cause_r;
  reset_cause_e [    NUM_VF-1:0]                cause_nxt;
  logic         [    NUM_VF-1:0][ PQ_CNT_W-1:0] cursor_r;
  logic         [    NUM_VF-1:0][ PQ_CNT_W-1:0] cursor_nxt;
  logic         [    NUM_VF-1:0][ENG_OUT_W-1:0] eng_out_r;
  logic         [    NUM_VF-1:0][ENG_OUT_W-1:0] eng_out_nxt;
  logic         [    NUM_VF-1:0][ENG_OUT_W-1:0] eng_out_up;
  logic         [    NUM_VF-1:0][ENG_OUT_W-1:0] eng_out_down;
  logic         [    NUM_VF-1:0][TIMEOUT_W-1:0] timer_r;
  logic         [    NUM_VF-1:0][TIMEOUT_W-1:0] timer_nxt;
  logic         [    NUM_VF-1:0][ NUM_PART-1:0] timer_zero_r;
  logic         [    NUM_VF-1:0][ NUM_PART-1:0] timer_zero_nxt;
  logic         [  NUM_PART-1:0]                timeout_zero;
  logic         [    NUM_VF-1:0]                empty_r;
  logic         [    NUM_VF-1:0]                empty_nxt;
  logic         [    NUM_VF-1:0]                stale_r;
  logic         [    NUM_VF-1:0]                stale_nxt;
  logic         [    NUM_VF-1:0]                settled;
  logic         [    NUM_VF-1:0]                scan_req;
  logic         [    NUM_VF-1:0]                scan_walk;
  logic         [    NUM_VF-1:0]                scan_use_cq;
  logic         [    NUM_VF-1:0]                scan_sel;
  logic         [    NUM_VF-1:0]                load;
  logic         [    NUM_VF-1:0]                offer;
  logic         [    NUM_VF-1:0]                turn_r;
  logic         [    NUM_VF-1:0]                turn_nxt;
  logic         [    NUM_VF-1:0][     PQ_W-1:0] pick;
  logic         [    NUM_VF-1:0][ PQ_CNT_W-1:0] pick_after;
  logic         [    NUM_VF-1:0]                withdraw;
  logic         [    NUM_VF-1:0]                want_r;
  logic         [    NUM_VF-1:0]                want_nxt;
  logic         [    NUM_VF-1:0]                fatal_end;
  logic         [    NUM_VF-1:0]                fatal_seen_r;
  logic         [    NUM_VF-1:0]                fatal_seen_nxt;
  logic         [    NUM_VF-1:0]                fatal_now;
  logic         [    NUM_VF-1:0]                quiet_nxt;

  // vf levels
  logic         [    NUM_VF-1:0]                rdy_r;
  logic         [    NUM_VF-1:0]                cfs_r;
  logic         [    NUM_VF-1:0][          1:0] shst_r;
  logic         [    NUM_VF-1:0]                flr_ack_r;
  logic         [    NUM_VF-1:0]                reg_clear_r;

  // flr
  logic         [    NUM_VF-1:0]                flr_sync;
  logic         [    NUM_VF-1:0]                flr_prev_r;

  // controller of sqs_eru
  logic                                         ctrl_served_r;
  logic                                         ctrl_ready;
  logic                                         all_off_now;
  logic                                         all_offline_r;

  // fatal events
  logic                                         evt1_valid_r;
  logic                                         evt1_contained_r;
  logic         [      PQ_W-1:0]                evt1_qid_r;
  logic                                         evt2_valid_r;
  logic                                         evt2_contained_r;
  logic         [      PQ_W-1:0]                evt2_qid_r;
  logic         [      FN_W-1:0]                evt2_owner_r;
  logic                                         evt2_fatal;
  logic         [    NUM_VF-1:0]                fatal_hit_r;

  // scan results
  logic                                         res_valid;
  logic         [      VF_W-1:0]                res_vf;
  logic                                         res_pick_valid;
  logic         [      PQ_W-1:0]                res_pick;
  logic         [  PQ_CNT_W-1:0]                res_pick_after;
  logic                                         res_sq_any;
  logic                                         res_cq_any;
  logic                                         res_busy_any;
  logic                                         res_drained;
  logic         [    NUM_VF-1:0]                range_sq_any;
  logic         [    NUM_VF-1:0]                range_cq_any;
  logic         [    NUM_VF-1:0]                range_busy_any;
  logic         [    NUM_VF-1:0]                range_drained;
  logic         [    NUM_VF-1:0]                range_settled;

  // engine command port
  logic                                         ecmd_free;
  logic                                         ecmd_load;
  logic         [    NUM_VF-1:0]                ecmd_mask_r;
  logic         [    NUM_VF-1:0]                ecmd_mask_nxt;
  logic         [    NUM_VF-1:0]                ecmd_grant;
  logic         [      VF_W-1:0]                ecmd_idx;
  logic                                         ecmd_any;
  job_e                                         ecmd_job;
  logic         [      PQ_W-1:0]                ecmd_pick;
  logic         [      PQ_W-1:0]                ecmd_base;
  logic         [ADM_SIZE_W-1:0]                ecmd_asqs;
  logic         [ADM_SIZE_W-1:0]                ecmd_acqs;
  logic                                         ecmd_valid_r;
  fw_op_e                                       ecmd_op_r;
  logic         [      FN_W-1:0]                ecmd_fn_r;
  logic         [      PQ_W-1:0]                ecmd_pq_r;
  logic         [      PQ_W-1:0]                ecmd_cq_r;
  logic         [   QSIZE_W-1:0]                ecmd_size_r;

  // admin contexts
  logic         [    NUM_VF-1:0]                actx_req;
  logic         [    NUM_VF-1:0]                actx_mask_r;
  logic         [    NUM_VF-1:0]                actx_mask_nxt;
  logic         [    NUM_VF-1:0]                actx_grant;
  logic         [      VF_W-1:0]                actx_idx;
  logic         [      PQ_W-1:0]                actx_base;
  logic         [    ADDR_W-1:0]                actx_asq;
  logic         [ADM_SIZE_W-1:0]                actx_asqs;
  logic         [    ADDR_W-1:0]                actx_acq;
  logic         [ADM_SIZE_W-1:0]                actx_acqs;
  logic                                         actx_any;
  logic                                         actx_free;
  logic                                         actx_load;
  logic                                         actx_fire;
  logic                                         actx_valid_r;
  logic         [      FN_W-1:0]                actx_fn_r;
  logic         [      PQ_W-1:0]                actx_pq_r;
  logic         [    ADDR_W-1:0]                actx_sq_base_r;
  logic         [ADM_SIZE_W-1:0]                actx_sq_size_r;
  logic         [    ADDR_W-1:0]                actx_cq_base_r;
  logic         [ADM_SIZE_W-1:0]                actx_cq_size_r;

  // per-function outputs
  logic         [    NUM_FN-1:0]                db_ok_r;
  logic         [    NUM_FN-1:0]                grant_ok_r;
  logic         [    NUM_FN-1:0]                cpl_drop_r;
  logic         [    NUM_FN-1:0]                cmd_ok_r;
  fn_state_e    [    NUM_FN-1:0]                fn_state_r;
  logic         [    NUM_FN-1:0]                quiet_r;
  logic         [    NUM_VF-1:0]                fatal_end_r;

  logic                                         unused_inputs;

  function automatic logic [2:0] cause_rank(reset_cause_e cause);
    case (cause)
      RC_FLR:               return 3'd4;
      RC_DISABLE:           return 3'd3;
      RC_FATAL, RC_OFFLINE: return 3'd2;
      RC_SHN:               return 3'd1;
      default:              return 3'd0;
    endcase
  endfunction

  function automatic reset_cause_e first_cause(logic flr, logic cc_off, logic fatal, logic offline,
                                               logic shn);
    if (flr) return RC_FLR;
    if (cc_off) return RC_DISABLE;
    if (fatal) return RC_FATAL;
    if (offline) return RC_OFFLINE;
    if (shn) return RC_SHN;
    return RC_NONE;
  endfunction

  function automatic fn_state_e end_state(reset_cause_e cause);
    case (cause)
      RC_FLR:     return FN_FLR_DONE;
      RC_DISABLE: return FN_DISABLED;
      RC_SHN:     return FN_SHN_DONE;
      default:    return FN_FAILED;
    endcase
  endfunction

  function automatic logic [PQ_CNT_W-1:0] pq_wide(logic [PQ_W-1:0] pq);
    logic [PQ_CNT_W-1:0] wide;
    wide = '0;
    wide[PQ_W-1:0] = pq;
    return wide;
  endfunction

  // set where any lower bit is set, in log depth
  function automatic logic [NUM_VF-1:0] below_any(logic [NUM_VF-1:0] bits);
    logic [NUM_VF-1:0] below;
    below = '0;
    for (int vf = 1; vf < NUM_VF; vf++) begin
      below[vf] = bits[vf-1];
    end
    for (int shift = 1; shift < NUM_VF; shift *= 2) begin
      below |= below << shift;
    end
    return below;
  endfunction

  // Lowest request above the last winner, else the lowest request. The
  // masked and plain requests share one prefix, so no select fans out to
  // every vf.
  function automatic logic [NUM_VF-1:0] rr_grant(logic [NUM_VF-1:0] req, logic [NUM_VF-1:0] mask);
    logic [2*NUM_VF-1:0] both;
    logic [2*NUM_VF-1:0] below;
    both  = {req, req & mask};
    below = '0;
    for (int idx = 1; idx < 2 * NUM_VF; idx++) begin
      below[idx] = both[idx-1];
    end
    for (int shift = 1; shift < 2 * NUM_VF; shift *= 2) begin
      below |= below << shift;
    end
    both &= ~below;
    return both[NUM_VF-1:0] | both[2*NUM_VF-1:NUM_VF];
  endfunction

  // index of a one-hot vector
  function automatic logic [VF_W-1:0] onehot_idx(logic [NUM_VF-1:0] onehot);
    logic [VF_W-1:0] idx;
    idx = '0;
    for (int vf = 0; vf < NUM_VF; vf++) begin
      idx |= onehot[vf] ? VF_W'(unsigned'(vf)) : '0;
    end
    return idx;
  endfunction

  // function number of a vf index
  function automatic logic [FN_W-1:0] vf_fn(logic [VF_W-1:0] vf);
    logic [FN_W-1:0] fn;
    fn = '0;
    fn[VF_W-1:0] = vf;
    return fn + 1'b1;
  endfunction

  for (genvar vf = 0; vf < NUM_VF; vf++) begin : g_view
    assign vf_base[vf]    = i_fn_base[vf+1];
    assign vf_count[vf]   = i_fn_count[vf+1];
    assign vf_online[vf]  = i_fn_online[vf+1];
    assign vf_drained[vf] = i_fn_inflight[vf+1] == '0;
    assign vf_fw_idle[vf] = i_fw_idle[vf+1];
    assign settled[vf]    = eng_out_r[vf] == '0;
  end

  sqs_sync #(
      .STAGES     (FLR_STAGES),
      .WIDTH      (NUM_VF),
      .RESET_VALUE('0)
  ) u_flr_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_vf_flr_req),
      .o_sync (flr_sync)
  );

  // controller of sqs_eru leaving service takes every vf offline
  assign ctrl_ready = i_ctrl_state == CST_READY;
  assign all_off_now = ctrl_served_r && (i_ctrl_state == CST_RESETTING
      || i_ctrl_state == CST_FATAL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_served_r <= 1'b0;
      all_offline_r <= 1'b0;
      flr_prev_r    <= '0;
    end else begin
      ctrl_served_r <= i_ctrl_state == CST_READY || i_ctrl_state == CST_SHN_WAIT
          || i_ctrl_state == CST_SHN_DONE;
      all_offline_r <= all_off_now;
      flr_prev_r <= flr_sync;
    end
  end

  // fatal events: owner, then its admin queue
  assign evt2_fatal = evt2_contained_r || evt2_qid_r == i_fn_base[evt2_owner_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt1_valid_r <= 1'b0;
      evt2_valid_r <= 1'b0;
      fatal_hit_r  <= '0;
    end else begin
      evt1_valid_r <= i_evt_valid && i_evt_qid_valid && 32'(i_evt_qid) < NUM_PQ
          && (i_evt_contained || i_evt_sev == SEV_COMMAND || i_evt_sev == SEV_QUEUE);
      evt2_valid_r <= evt1_valid_r && i_pq_owned[evt1_qid_r] && i_pq_owner[evt1_qid_r] != '0;
      for (int vf = 0; vf < NUM_VF; vf++) begin
        fatal_hit_r[vf] <= evt2_valid_r && evt2_fatal && evt2_owner_r == FN_W'(vf + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    evt1_contained_r <= i_evt_contained;
    evt1_qid_r       <= i_evt_qid;
    evt2_contained_r <= evt1_contained_r;
    evt2_qid_r       <= evt1_qid_r;
    evt2_owner_r     <= i_pq_owner[evt1_qid_r];
  end

  // look at one vf range per cycle
  sqs_vqm_scan u_scan (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_q_clear),
      .i_req       (scan_req),
      .i_base      (vf_base),
      .i_count     (vf_count),
      .i_cursor    (cursor_r),
      .i_walk      (scan_walk),
      .i_use_cq    (scan_use_cq),
      .i_drained   (vf_drained),
      .i_settled   (settled),
      .i_sq_live   (i_sq_live),
      .i_cq_live   (i_cq_live),
      .i_cq_busy   (i_cq_busy),
      .i_pq_owner  (i_pq_owner),
      .i_pq_owned  (i_pq_owned),
      .o_sel       (scan_sel),
      .o_valid     (res_valid),
      .o_vf        (res_vf),
      .o_pick_valid(res_pick_valid),
      .o_pick      (res_pick),
      .o_sq_any    (res_sq_any),
      .o_cq_any    (res_cq_any),
      .o_busy_any  (res_busy_any),
      .o_drained   (res_drained),
      .o_vf_sq_any (range_sq_any),
      .o_vf_cq_any (range_cq_any),
      .o_vf_busy   (range_busy_any),
      .o_vf_drained(range_drained),
      .o_vf_settled(range_settled)
  );

  // vf state machines
  for (genvar vf = 0; vf < NUM_VF; vf++) begin : g_vf
    logic               offline;
    logic               cc_en;
    logic         [1:0] cc_shn;
    logic               flr_rise;
    logic               edone_hit;
    logic               apply;
    logic               actx_taken;
    logic               changed;
    logic               step;
    logic               wait_step;
    logic               late_step;
    logic               finish;
    logic               clear_hit;
    logic               borrow;
    logic               empty_set;
    logic               quiet_cand;
    logic               create_job;
    logic               delete_job;
    reset_cause_e       trig;
    reset_cause_e       cause_now;
`ifndef SYNTHESIS
    logic changed_ref;
    logic stale_ref;
`endif

    assign offline = !vf_online[vf] || all_off_now;
    assign cc_en = i_vf_cc_en[vf];
    assign cc_shn = i_vf_cc_shn[vf];
    assign flr_rise = flr_sync[vf] && !flr_prev_r[vf];
    assign edone_hit = i_edone_valid && i_edone_fn == FN_W'(vf + 1);
    assign apply = res_valid && res_vf == VF_W'(vf) && !stale_r[vf];
    assign actx_taken = actx_fire && actx_fn_r == FN_W'(vf + 1);

    // A command found by a look waits for its turn at the engine port, its
    // queue kept in the cursor, so that the turn passes only with a command.
    assign create_job = job_r[vf] == JOB_CREATE_CQ || job_r[vf] == JOB_CREATE_SQ;
    assign delete_job = job_r[vf] == JOB_DELETE_SQ || job_r[vf] == JOB_DELETE_CQ;
    assign pick[vf] = want_r[vf] ? cursor_r[vf][PQ_W-1:0] : res_pick;
    assign pick_after[vf] = want_r[vf] ? pq_wide(cursor_r[vf][PQ_W-1:0]) + 1'b1 : res_pick_after;
    assign offer[vf] = want_r[vf] || (apply && (create_job || (delete_job && res_pick_valid)));

    // A create is offered only while enabling and a delete only in a teardown,
    // so only a trigger during a create or the queue clear withdraws an offer.
    assign withdraw[vf] = i_q_clear
        || (create_job && (flr_rise || !cc_en || fatal_hit_r[vf] || offline));
    assign load[vf] = offer[vf] && ecmd_free && ecmd_grant[vf] && !withdraw[vf];
    assign eng_out_up[vf] = eng_out_r[vf] + 1'b1;
    assign eng_out_down[vf] = eng_out_r[vf] - 1'b1;

    // triggers this cycle, by rank
    always_comb begin
      case (state_r[vf])
        FN_ENABLING, FN_READY, FN_SHN_WAIT: begin
          trig = first_cause(
            flr_rise,
            !cc_en,
            fatal_hit_r[vf],
            offline,
            state_r[vf] != FN_ENABLING && cc_shn == SHN_ABRUPT
          );
        end
        FN_RESETTING: trig = first_cause(flr_rise, !cc_en, fatal_hit_r[vf], offline, 1'b0);
        FN_SHN_DONE: trig = first_cause(flr_rise, !cc_en, 1'b0, offline, 1'b0);
        FN_FAILED: trig = first_cause(flr_rise, !cc_en, 1'b0, 1'b0, 1'b0);
        FN_DISABLED: trig = first_cause(flr_rise, 1'b0, 1'b0, 1'b0, 1'b0);
        default: trig = RC_NONE;
      endcase
      cause_now = (cause_rank(trig) > cause_rank(cause_r[vf])) ? trig : cause_r[vf];

      // queue clear ends every reset under way
      clear_hit = i_q_clear && (trig != RC_NONE || state_r[vf] == FN_RESETTING
          || state_r[vf] == FN_ENABLING || state_r[vf] == FN_READY
          || state_r[vf] == FN_SHN_WAIT || state_r[vf] == FN_SHN_DONE);
      fatal_now[vf] = fatal_hit_r[vf] && (state_r[vf] == FN_ENABLING || state_r[vf] == FN_READY
          || state_r[vf] == FN_SHN_WAIT || state_r[vf] == FN_RESETTING);
    end

    // Every step of the state machine changes the state or the job, and so
    // does the queue clear. A change is therefore told by the steps that fire
    // instead of by comparing the next state and job with the present ones.
    always_comb begin
      step = 1'b0;
      case (state_r[vf])
        FN_RESETTING: begin
          step = (job_r[vf] == JOB_SETTLE || job_r[vf] == JOB_QUICK) && vf_fw_idle[vf]
              && settled[vf];
        end
        FN_DISABLED: step = cc_en && settled[vf];
        FN_ENABLING: begin
          case (job_r[vf])
            JOB_WAIT_CQ: step = edone_hit && i_edone_op == OP_CREATE_CQ;
            JOB_WAIT_SQ: step = edone_hit && i_edone_op == OP_CREATE_SQ;
            JOB_CONTEXT: step = actx_free && actx_grant[vf];
            JOB_OFFER:   step = actx_taken;
            default:     step = 1'b0;
          endcase
        end
        FN_READY:    step = cc_shn == SHN_NORMAL;
        FN_SHN_WAIT: step = &timer_zero_r[vf];
        FN_FLR_DONE: step = !flr_sync[vf];
        default:     step = 1'b0;
      endcase
      changed = step || (state_r[vf] != FN_RESETTING && trig != RC_NONE) || clear_hit;

      // steps behind the look and the waits on the range
      case (job_r[vf])
        JOB_DELETE_SQ: wait_step = !offer[vf] && !range_sq_any[vf];
        JOB_DELETE_CQ: wait_step = !offer[vf] && !range_cq_any[vf];
        JOB_DRAIN: begin
          wait_step = (!range_sq_any[vf] && range_drained[vf] && !range_busy_any[vf])
              || (range_sq_any[vf] && range_settled[vf]);
        end
        JOB_GONE: wait_step = !range_cq_any[vf] || range_settled[vf];
        default: wait_step = 1'b0;
      endcase
      late_step = (apply && delete_job && !res_pick_valid)
          || (job_r[vf] == JOB_SHN && range_drained[vf] && !range_busy_any[vf])
          || (load[vf] && create_job) || (wait_step && !i_q_clear);
    end

    always_comb begin
      state_nxt[vf]  = state_r[vf];
      job_nxt[vf]    = job_r[vf];
      cause_nxt[vf]  = cause_r[vf];
      cursor_nxt[vf] = cursor_r[vf];
      finish         = 1'b0;
      empty_set      = 1'b0;

      // triggers and waits that need no look at the range
      if (state_r[vf] == FN_RESETTING) begin
        cause_nxt[vf] = cause_now;
        if ((job_r[vf] == JOB_SETTLE || job_r[vf] == JOB_QUICK) && vf_fw_idle[vf] && settled[vf])
        begin
          if (job_r[vf] == JOB_QUICK) begin
            finish = 1'b1;
          end else begin
            job_nxt[vf]    = JOB_DELETE_SQ;
            cursor_nxt[vf] = pq_wide(vf_base[vf]);
          end
        end
      end else if (trig != RC_NONE) begin
        state_nxt[vf] = FN_RESETTING;
        cause_nxt[vf] = trig;
        job_nxt[vf]   = (state_r[vf] == FN_FAILED && trig == RC_DISABLE) ? JOB_QUICK : JOB_SETTLE;
      end else begin
        case (state_r[vf])
          FN_DISABLED: begin
            if (cc_en && settled[vf]) begin
              if (offline || vf_count[vf] == '0 || !ctrl_ready) begin
                state_nxt[vf] = FN_FAILED;
              end else begin
                state_nxt[vf] = FN_ENABLING;
                job_nxt[vf]   = JOB_CREATE_CQ;
              end
            end
          end

          FN_ENABLING: begin
            case (job_r[vf])
              JOB_WAIT_CQ, JOB_WAIT_SQ: begin
                if (edone_hit && i_edone_op == (job_r[vf] == JOB_WAIT_CQ ? OP_CREATE_CQ
                                                                          : OP_CREATE_SQ)) begin
                  if (i_edone_result != RES_OK) begin
                    // a failed enable ends like a vf taken offline
                    state_nxt[vf] = FN_RESETTING;
                    cause_nxt[vf] = RC_OFFLINE;
                    job_nxt[vf]   = JOB_SETTLE;
                  end else begin
                    job_nxt[vf] = (job_r[vf] == JOB_WAIT_CQ) ? JOB_CREATE_SQ : JOB_CONTEXT;
                  end
                end
              end
              // a grant implies a request, which keeps the wide load enable
              // off this path
              JOB_CONTEXT: begin
                if (actx_free && actx_grant[vf]) begin
                  job_nxt[vf] = JOB_OFFER;
                end
              end
              JOB_OFFER: begin
                if (actx_taken) begin
                  state_nxt[vf] = FN_READY;
                  job_nxt[vf]   = JOB_IDLE;
                end
              end
              default: begin
              end
            endcase
          end

          FN_READY: begin
            if (cc_shn == SHN_NORMAL) begin
              state_nxt[vf] = FN_SHN_WAIT;
              job_nxt[vf]   = JOB_SHN;
            end
          end

          FN_SHN_WAIT: begin
            if (&timer_zero_r[vf]) begin
              state_nxt[vf] = FN_RESETTING;
              cause_nxt[vf] = RC_SHN;
              job_nxt[vf]   = JOB_SETTLE;
            end
          end

          FN_FLR_DONE: begin
            if (!flr_sync[vf]) begin
              state_nxt[vf] = FN_DISABLED;
            end
          end

          default: begin
          end
        endcase
      end

      if (clear_hit) begin
        state_nxt[vf] = (cause_now == RC_FLR) ? FN_FLR_DONE : cc_en ? FN_FAILED : FN_DISABLED;
        job_nxt[vf]   = JOB_IDLE;
        cause_nxt[vf] = RC_NONE;
        finish        = 1'b0;
      end

`ifndef SYNTHESIS
      changed_ref = state_nxt[vf] != state_r[vf] || job_nxt[vf] != job_r[vf] || finish;
`endif

      // look at the range
      if (apply && !changed) begin
        case (job_r[vf])
          JOB_CREATE_CQ, JOB_CREATE_SQ: begin
          end

          JOB_DELETE_SQ, JOB_DELETE_CQ: begin
            if (!res_pick_valid) begin
              job_nxt[vf] = (job_r[vf] == JOB_DELETE_SQ) ? JOB_DRAIN : JOB_GONE;
            end
          end

          JOB_SHN: begin
          end

          default: empty_set = !res_sq_any && !res_cq_any;
        endcase
      end

      // the shutdown wait ends on the flags of the range, whatever the scan serves
      if (!changed && job_r[vf] == JOB_SHN && range_drained[vf] && !range_busy_any[vf]) begin
        state_nxt[vf] = FN_RESETTING;
        cause_nxt[vf] = RC_SHN;
        job_nxt[vf]   = JOB_SETTLE;
      end

      // Waits of the teardown, on the flags of the range. Inside a teardown only
      // the queue clear changes the job ahead of this, so the clear gates the
      // flags instead of the trigger logic, which keeps that logic's load off
      // the path into the engine command count.
      if (!i_q_clear) begin
        case (job_r[vf])
          JOB_DELETE_SQ: begin
            if (!offer[vf] && !range_sq_any[vf]) begin
              job_nxt[vf] = JOB_DRAIN;
            end
          end

          JOB_DELETE_CQ: begin
            if (!offer[vf] && !range_cq_any[vf]) begin
              job_nxt[vf] = JOB_GONE;
            end
          end

          // A delete that sqs_eru did not carry out leaves its queue, so the
          // walk starts again once every command of the vf is done.
          JOB_DRAIN: begin
            if (!range_sq_any[vf] && range_drained[vf] && !range_busy_any[vf]) begin
              job_nxt[vf]    = JOB_DELETE_CQ;
              cursor_nxt[vf] = pq_wide(vf_base[vf]);
            end else if (range_sq_any[vf] && range_settled[vf]) begin
              job_nxt[vf]    = JOB_DELETE_SQ;
              cursor_nxt[vf] = pq_wide(vf_base[vf]);
            end
          end

          JOB_GONE: begin
            if (!range_cq_any[vf]) begin
              finish = 1'b1;
            end else if (range_settled[vf]) begin
              job_nxt[vf]    = JOB_DELETE_CQ;
              cursor_nxt[vf] = pq_wide(vf_base[vf]);
            end
          end

          default: begin
          end
        endcase
      end

      // command in turn
      want_nxt[vf] = offer[vf] && !load[vf] && !withdraw[vf];
      if (load[vf]) begin
        case (job_r[vf])
          JOB_CREATE_CQ: job_nxt[vf] = JOB_WAIT_CQ;
          JOB_CREATE_SQ: job_nxt[vf] = JOB_WAIT_SQ;
          default:       cursor_nxt[vf] = pick_after[vf];
        endcase
      end else if (want_nxt[vf] && delete_job) begin
        cursor_nxt[vf] = pq_wide(pick[vf]);
      end

      // end of a teardown
      if (finish) begin
        state_nxt[vf] = end_state(cause_now);
        job_nxt[vf]   = JOB_IDLE;
        cause_nxt[vf] = RC_NONE;
      end

      // A fatal event counts when its teardown ends in FAILED, whatever cause
      // ranked first and also when the queue clear ends the teardown.
      fatal_end[vf] = state_nxt[vf] == FN_FAILED && state_r[vf] != FN_FAILED
          && (fatal_seen_r[vf] || fatal_now[vf]);
      fatal_seen_nxt[vf] = state_nxt[vf] == FN_RESETTING && (fatal_seen_r[vf] || fatal_now[vf]);

      eng_out_nxt[vf] = eng_out_r[vf];
      if (load[vf] && !edone_hit) begin
        eng_out_nxt[vf] = eng_out_up[vf];
      end else if (!load[vf] && edone_hit) begin
        eng_out_nxt[vf] = eng_out_down[vf];
      end
      stale_nxt[vf] = changed || late_step || (stale_r[vf] && !scan_sel[vf]);
`ifndef SYNTHESIS
      stale_ref = changed_ref || job_nxt[vf] != job_r[vf] || (stale_r[vf] && !scan_sel[vf]);
`endif

      // A vf takes part in the turn for the whole of a create or a walk, also
      // while a look still searches for its next queue, so that the turn waits
      // for it instead of passing it by. The flag is kept apart from the job to
      // give the arbiter a register at its input.
      turn_nxt[vf] = job_nxt[vf] == JOB_CREATE_CQ || job_nxt[vf] == JOB_CREATE_SQ
          || job_nxt[vf] == JOB_DELETE_SQ || job_nxt[vf] == JOB_DELETE_CQ;

      quiet_cand      = !vf_online[vf] && (state_nxt[vf] == FN_DISABLED
          || state_nxt[vf] == FN_FAILED || state_nxt[vf] == FN_FLR_DONE);
      empty_nxt[vf] = quiet_cand && (empty_r[vf] || empty_set);
      quiet_nxt[vf] = empty_nxt[vf] && vf_fw_idle[vf] && eng_out_nxt[vf] == '0;
    end

    // The timer is read in SHN_WAIT alone, which is entered from READY only.
    // It therefore loads in every READY cycle and counts whatever the triggers
    // do, which keeps the triggers off its path.
    always_comb begin
      timer_nxt[vf]      = timer_r[vf];
      timer_zero_nxt[vf] = timer_zero_r[vf];
      borrow             = 1'b0;
      if (state_r[vf] == FN_READY) begin
        timer_nxt[vf]      = i_shn_timeout;
        timer_zero_nxt[vf] = timeout_zero;
      end else if (state_r[vf] == FN_SHN_WAIT && !(&timer_zero_r[vf])) begin
        // A byte of the timer counts down once every lower byte is 0,
        // which the flags tell, so no borrow runs past one byte.
        borrow = 1'b1;
        for (int part = 0; part < NUM_PART; part++) begin
          if (borrow) begin
            timer_nxt[vf][part*PART_W+:PART_W] = timer_r[vf][part*PART_W+:PART_W] - 1'b1;
            timer_zero_nxt[vf][part] = timer_r[vf][part*PART_W+:PART_W] == PART_W'(1);
          end
          borrow = borrow && timer_zero_r[vf][part];
        end
      end
    end

    // a look is asked for while the job needs one
    always_comb begin
      case (job_r[vf])
        JOB_CREATE_CQ, JOB_CREATE_SQ, JOB_DELETE_SQ, JOB_DELETE_CQ: scan_req[vf] = !want_r[vf];
        JOB_IDLE:
        scan_req[vf] = !empty_r[vf] && !vf_online[vf] && (state_r[vf] == FN_DISABLED
            || state_r[vf] == FN_FAILED || state_r[vf] == FN_FLR_DONE);
        default: scan_req[vf] = 1'b0;
      endcase
      scan_walk[vf]   = job_r[vf] == JOB_DELETE_SQ || job_r[vf] == JOB_DELETE_CQ;
      scan_use_cq[vf] = job_r[vf] == JOB_DELETE_CQ;
      actx_req[vf]    = job_r[vf] == JOB_CONTEXT;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[vf]      <= FN_DISABLED;
        job_r[vf]        <= JOB_IDLE;
        cause_r[vf]      <= RC_NONE;
        cursor_r[vf]     <= '0;
        eng_out_r[vf]    <= '0;
        timer_r[vf]      <= '0;
        timer_zero_r[vf] <= '1;
        fatal_seen_r[vf] <= 1'b0;
        empty_r[vf]      <= 1'b1;
        stale_r[vf]      <= 1'b0;
        want_r[vf]       <= 1'b0;
        turn_r[vf]       <= 1'b0;
        rdy_r[vf]        <= 1'b0;
        cfs_r[vf]        <= 1'b0;
        shst_r[vf]       <= SHST_NORMAL;
        flr_ack_r[vf]    <= 1'b0;
        reg_clear_r[vf]  <= 1'b0;
        db_ok_r[vf+1]    <= 1'b0;
        grant_ok_r[vf+1] <= 1'b0;
        cpl_drop_r[vf+1] <= 1'b1;
        cmd_ok_r[vf+1]   <= 1'b0;
        fn_state_r[vf+1] <= FN_DISABLED;
        quiet_r[vf+1]    <= 1'b1;
      end else begin
        state_r[vf]      <= state_nxt[vf];
        job_r[vf]        <= job_nxt[vf];
        cause_r[vf]      <= cause_nxt[vf];
        cursor_r[vf]     <= cursor_nxt[vf];
        eng_out_r[vf]    <= eng_out_nxt[vf];
        timer_r[vf]      <= timer_nxt[vf];
        timer_zero_r[vf] <= timer_zero_nxt[vf];
        fatal_seen_r[vf] <= fatal_seen_nxt[vf];
        empty_r[vf]      <= empty_nxt[vf];
        stale_r[vf]      <= stale_nxt[vf];
        want_r[vf]       <= want_nxt[vf];
        turn_r[vf]       <= turn_nxt[vf];
        // A teardown holds the levels of the state before it, except that CFS
        // rises when the controller of sqs_eru leaves service with CC.EN set.
        if (state_nxt[vf] != FN_RESETTING) begin
          rdy_r[vf] <= state_nxt[vf] == FN_READY || state_nxt[vf] == FN_SHN_WAIT
              || state_nxt[vf] == FN_SHN_DONE;
          cfs_r[vf] <= state_nxt[vf] == FN_FAILED;
          shst_r[vf] <= (state_nxt[vf] == FN_SHN_WAIT) ? SHST_PROCESSING
              : (state_nxt[vf] == FN_SHN_DONE) ? SHST_COMPLETE : SHST_NORMAL;
        end else if (all_off_now && cc_en) begin
          cfs_r[vf] <= 1'b1;
        end
        flr_ack_r[vf] <= state_nxt[vf] == FN_FLR_DONE;
        reg_clear_r[vf] <= state_nxt[vf] == FN_FLR_DONE && state_r[vf] != FN_FLR_DONE;
        db_ok_r[vf+1] <= state_nxt[vf] == FN_READY || state_nxt[vf] == FN_SHN_WAIT;
        grant_ok_r[vf+1] <= state_nxt[vf] == FN_READY;
        cpl_drop_r[vf+1] <= !(state_nxt[vf] == FN_READY || state_nxt[vf] == FN_SHN_WAIT);
        cmd_ok_r[vf+1] <= state_nxt[vf] == FN_READY;
        fn_state_r[vf+1] <= state_nxt[vf];
        quiet_r[vf+1] <= quiet_nxt[vf];
      end
    end
  end

  // engine commands, round robin over the vfs with one to send
  assign ecmd_free = !ecmd_valid_r || i_ecmd_ready;
  assign ecmd_load = |load;

  // own round robin, the next mask a prefix OR of the grant
  assign ecmd_grant = rr_grant(turn_r, ecmd_mask_r);
  assign ecmd_mask_nxt = below_any(ecmd_grant);
  assign ecmd_idx = onehot_idx(ecmd_grant);
  assign ecmd_any = |turn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecmd_mask_r <= '1;
    end else if (ecmd_load) begin
      ecmd_mask_r <= ecmd_mask_nxt;
    end
  end

  // The fields of the granted vf are selected by the one-hot grant, so no
  // index fans out to every field of every vf.
  always_comb begin
    logic [3:0] job_bits;
    job_bits  = '0;
    ecmd_pick = '0;
    ecmd_base = '0;
    ecmd_asqs = '0;
    ecmd_acqs = '0;
    for (int vf = 0; vf < NUM_VF; vf++) begin
      job_bits |= ecmd_grant[vf] ? job_r[vf] : '0;
      ecmd_pick |= ecmd_grant[vf] ? pick[vf] : '0;
      ecmd_base |= ecmd_grant[vf] ? vf_base[vf] : '0;
      ecmd_asqs |= ecmd_grant[vf] ? i_vf_asqs[vf] : '0;
      ecmd_acqs |= ecmd_grant[vf] ? i_vf_acqs[vf] : '0;
    end
    ecmd_job = job_e'(job_bits);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecmd_valid_r <= 1'b0;
    end else if (ecmd_load) begin
      ecmd_valid_r <= 1'b1;
    end else if (i_ecmd_ready) begin
      ecmd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ecmd_load) begin
      ecmd_fn_r <= vf_fn(ecmd_idx);
      ecmd_cq_r <= ecmd_base;
      case (ecmd_job)
        JOB_CREATE_CQ: begin
          ecmd_op_r   <= OP_CREATE_CQ;
          ecmd_pq_r   <= ecmd_base;
          ecmd_size_r <= QSIZE_W'(ecmd_acqs);
        end
        JOB_CREATE_SQ: begin
          ecmd_op_r   <= OP_CREATE_SQ;
          ecmd_pq_r   <= ecmd_base;
          ecmd_size_r <= QSIZE_W'(ecmd_asqs);
        end
        JOB_DELETE_SQ: begin
          ecmd_op_r   <= OP_DELETE_SQ;
          ecmd_pq_r   <= ecmd_pick;
          ecmd_size_r <= '0;
        end
        default: begin
          ecmd_op_r   <= OP_DELETE_CQ;
          ecmd_pq_r   <= ecmd_pick;
          ecmd_size_r <= '0;
        end
      endcase
    end
  end

  // admin contexts, one vf at a time
  assign actx_free = !actx_valid_r || i_actx_ready;
  assign actx_fire = actx_valid_r && i_actx_ready;
  assign actx_load = actx_free && actx_any;

  assign actx_grant = rr_grant(actx_req, actx_mask_r);
  assign actx_mask_nxt = below_any(actx_grant);
  assign actx_idx = onehot_idx(actx_grant);

  always_comb begin
    actx_base = '0;
    actx_asq  = '0;
    actx_asqs = '0;
    actx_acq  = '0;
    actx_acqs = '0;
    for (int vf = 0; vf < NUM_VF; vf++) begin
      actx_base |= actx_grant[vf] ? vf_base[vf] : '0;
      actx_asq |= actx_grant[vf] ? i_vf_asq[vf] : '0;
      actx_asqs |= actx_grant[vf] ? i_vf_asqs[vf] : '0;
      actx_acq |= actx_grant[vf] ? i_vf_acq[vf] : '0;
      actx_acqs |= actx_grant[vf] ? i_vf_acqs[vf] : '0;
    end
  end
  assign actx_any = |actx_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      actx_mask_r <= '1;
    end else if (actx_load) begin
      actx_mask_r <= actx_mask_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      actx_valid_r <= 1'b0;
    end else if (actx_load) begin
      actx_valid_r <= 1'b1;
    end else if (i_actx_ready) begin
      actx_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (actx_load) begin
      actx_fn_r      <= vf_fn(actx_idx);
      actx_pq_r      <= actx_base;
      actx_sq_base_r <= actx_asq;
      actx_sq_size_r <= actx_asqs;
      actx_cq_base_r <= actx_acq;
      actx_cq_size_r <= actx_acqs;
    end
  end

  assign res_pick_after = pq_wide(res_pick) + 1'b1;

  always_comb begin
    for (int part = 0; part < NUM_PART; part++) begin
      timeout_zero[part] = i_shn_timeout[part*PART_W+:PART_W] == '0;
    end
  end

  // the pf follows the controller of sqs_eru
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_ok_r[0]    <= 1'b0;
      grant_ok_r[0] <= 1'b0;
      cpl_drop_r[0] <= 1'b0;
      cmd_ok_r[0]   <= 1'b0;
      fn_state_r[0] <= FN_DISABLED;
      quiet_r[0]    <= 1'b0;
      fatal_end_r   <= '0;
    end else begin
      db_ok_r[0]    <= ctrl_ready || i_ctrl_state == CST_SHN_WAIT;
      grant_ok_r[0] <= ctrl_ready;
      cpl_drop_r[0] <= 1'b0;
      cmd_ok_r[0]   <= ctrl_ready;
      fn_state_r[0] <= ctrl_ready ? FN_READY : FN_DISABLED;
      quiet_r[0]    <= i_ctrl_state == CST_DISABLED;
      fatal_end_r   <= fatal_end;
    end
  end

  assign o_vf_reg_clear = reg_clear_r;
  assign o_vf_flr_ack = flr_ack_r;
  assign o_vf_csts_rdy = rdy_r;
  assign o_vf_csts_cfs = cfs_r;
  assign o_vf_csts_shst = shst_r;
  assign o_all_offline = all_offline_r;
  assign o_fn_quiet = quiet_r;
  assign o_ecmd_valid = ecmd_valid_r;
  assign o_ecmd_op = ecmd_op_r;
  assign o_ecmd_fn = ecmd_fn_r;
  assign o_ecmd_pq = ecmd_pq_r;
  assign o_ecmd_cq = ecmd_cq_r;
  assign o_ecmd_size = ecmd_size_r;
  assign o_actx_valid = actx_valid_r;
  assign o_actx_fn = actx_fn_r;
  assign o_actx_pq = actx_pq_r;
  assign o_actx_sq_base = actx_sq_base_r;
  assign o_actx_sq_size = actx_sq_size_r;
  assign o_actx_cq_base = actx_cq_base_r;
  assign o_actx_cq_size = actx_cq_size_r;
  assign o_fn_db_ok = db_ok_r;
  assign o_fn_grant_ok = grant_ok_r;
  assign o_fn_cpl_drop = cpl_drop_r;
  assign o_fn_cmd_ok = cmd_ok_r;
  assign o_fn_state = fn_state_r;
  assign o_fn_fatal = |fatal_end_r;
  assign o_vf_fatal_end = fatal_end_r;

  // The teardown waits on the live bits alone, and the pf entries of the
  // table are not needed here.
  assign unused_inputs = ^{i_sq_dying, i_cq_dying, i_edone_pq, i_fn_online[0], i_fn_count[0],
                           i_fn_inflight[0], i_fw_idle[0], res_drained, res_busy_any};

`ifndef SYNTHESIS
  logic [NUM_VF-1:0] queues_gone;
  always_comb begin
    for (int vf = 0; vf < NUM_VF; vf++) begin
      queues_gone[vf] = 1'b1;
      for (int pq = 0; pq < NUM_PQ; pq++) begin
        if (32'(vf_base[vf]) <= unsigned'(pq)
            && unsigned'(pq) < 32'(vf_base[vf]) + 32'(vf_count[vf])
            && (i_sq_live[pq] || i_cq_live[pq])) begin
          queues_gone[vf] = 1'b0;
        end
      end
    end
  end

  // handshakes
  a_ecmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ecmd_valid && !i_ecmd_ready |=> o_ecmd_valid && $stable(
      {o_ecmd_op, o_ecmd_fn, o_ecmd_pq, o_ecmd_cq, o_ecmd_size}
  ));
  a_actx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_actx_valid && !i_actx_ready |=> o_actx_valid && $stable(
      {o_actx_fn, o_actx_pq, o_actx_sq_base, o_actx_sq_size, o_actx_cq_base, o_actx_cq_size}
  ));
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ecmd_valid && !o_actx_valid && !o_fn_fatal
      && o_vf_flr_ack == '0 && o_vf_csts_rdy == '0);
  a_ecmd_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ecmd_load |-> ecmd_any && load == ecmd_grant);
  a_ecmd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      ecmd_grant
  ) && (ecmd_grant & ~turn_r) == '0 && ecmd_any == (ecmd_grant != '0));
  a_actx_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      actx_grant
  ) && (actx_grant & ~actx_req) == '0 && actx_any == (actx_grant != '0));
  a_pulses_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_all_offline |=> !o_all_offline);

  for (genvar vf = 0; vf < NUM_VF; vf++) begin : g_check
    a_rdy_cfs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_vf_csts_rdy[vf] && o_vf_csts_cfs[vf] |-> state_r[vf] == FN_RESETTING);
    a_want_no_look :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) want_r[vf] |-> !scan_sel[vf]);
    a_walk_in_teardown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_r[vf] inside {JOB_DELETE_SQ, JOB_DRAIN, JOB_DELETE_CQ, JOB_GONE}
        |-> state_r[vf] == FN_RESETTING);
    a_turn_of_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        turn_r[vf] == (g_vf[vf].create_job || g_vf[vf].delete_job));
    a_ack_after_teardown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_vf_flr_ack[vf]
    ) && !$past(
        i_q_clear
    ) |-> queues_gone[vf]);
    a_ack_in_handshake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_vf_flr_ack[vf] |-> state_r[vf] == FN_FLR_DONE);
    a_end_after_teardown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[vf] == FN_RESETTING && state_nxt[vf] != FN_RESETTING && !i_q_clear
        && job_r[vf] != JOB_QUICK |-> queues_gone[vf] && vf_drained[vf]);
    a_cause_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[vf] == FN_RESETTING |-> cause_r[vf] != RC_NONE);
    a_engine_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_edone_valid && i_edone_fn == FN_W'(vf + 1) |-> eng_out_r[vf] != '0);
    a_change_of_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_vf[vf].changed == g_vf[vf].changed_ref && stale_nxt[vf] == g_vf[vf].stale_ref);
    a_withdraw_of_change :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer[vf] |-> withdraw[vf] == g_vf[vf].changed_ref);
    a_engine_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&eng_out_r[vf]));
  end
`endif

endmodule
