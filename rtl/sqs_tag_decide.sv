module sqs_tag_decide
  import sqs_pkg::*;
  import sqs_tag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_silent,

    // operation taken in stage 1
    input logic                     i_s1_valid,
    input logic                     i_s1_keep,
    input lane_op_e                 i_s1_kind,
    input logic     [    TAG_W-1:0] i_s1_tag,
    input logic     [    GEN_W-1:0] i_s1_gen,
    input logic     [    QID_W-1:0] i_s1_sqid,
    input logic     [  EPOCH_W-1:0] i_s1_epoch,
    input logic     [    CID_W-1:0] i_s1_cid,
    input logic     [ STATUS_W-1:0] i_s1_status,
    input logic     [     DE_W-1:0] i_s1_de,
    input logic                     i_s1_flushed,
    input logic                     i_s1_err,
    input cause_e                   i_s1_cause,
    input logic     [   SLOT_W-1:0] i_s1_slot,
    input logic                     i_s1_find,
    input logic     [   DESC_W-1:0] i_s1_payload,
    input logic     [TAG_CNT_W-1:0] i_fill,

    // record read in stage 1, and the SQs' epochs
    input logic [STATIC_W-1:0]              i_static,
    input logic [   DYN_W-1:0]              i_dyn,
    input logic [   NUM_Q-1:0][EPOCH_W-1:0] i_sq_epoch,

    // operation in stage 2
    output logic                  o_valid,
    output lane_op_e              o_kind,
    output logic     [ TAG_W-1:0] o_tag,
    output logic     [ GEN_W-1:0] o_gen,
    output logic     [  DE_W-1:0] o_de,
    output logic                  o_flushed,
    output logic                  o_err,
    output logic     [SLOT_W-1:0] o_slot,
    output logic     [DESC_W-1:0] o_payload,

    // record fields that leave with the operation
    output logic [QID_W-1:0] o_rec_sqid,
    output logic [CID_W-1:0] o_rec_cid,
    output logic [GEN_W-1:0] o_rec_gen,
    output logic             o_rec_aer,

    // record write and end of the tag
    output logic                  o_dyn_en,
    output logic                  o_may_end,
    output logic   [   DYN_W-1:0] o_dyn,
    output logic                  o_end,
    output logic                  o_norm_push,
    output logic                  o_abort_push,
    output cause_e                o_end_cause,
    output logic   [STATUS_W-1:0] o_end_status,
    output logic                  o_end_err,

    // engine-side pushes, walk step, drops and events
    output logic  [NUM_DE-1:0] o_edesc_push,
    output logic  [NUM_DE-1:0] o_done_push,
    output logic  [NUM_DE-1:0] o_cancel_push,
    output logic               o_step_valid,
    output logic               o_step_found,
    output logic               o_drop,
    output drop_e              o_drop_kind,
    output logic               o_bind
);

  localparam int CAUSE_W = $bits(cause_e);
  localparam logic [BURST_CNT_W-1:0] COUNT_MAX = '1;

  // operation
  logic                       s2_valid_r;
  lane_op_e                   s2_kind_r;
  logic        [   TAG_W-1:0] s2_tag_r;
  logic        [   GEN_W-1:0] s2_gen_r;
  logic        [   QID_W-1:0] s2_sqid_r;
  logic        [ EPOCH_W-1:0] s2_epoch_r;
  logic        [   CID_W-1:0] s2_cid_r;
  logic        [STATUS_W-1:0] s2_status_r;
  logic        [    DE_W-1:0] s2_de_r;
  logic                       s2_flushed_r;
  logic                       s2_err_r;
  cause_e                     s2_cause_r;
  logic        [  SLOT_W-1:0] s2_slot_r;
  logic                       s2_find_r;
  logic        [  DESC_W-1:0] s2_payload_r;
  logic                       s2_written_r;

  // checks
  rec_static_t                rec_s;
  rec_dyn_t                   rec_d;
  logic                       s2_live;
  logic        [ EPOCH_W-1:0] s2_sq_epoch;
  logic                       id_ok;
  logic                       desc_ok;
  logic                       done_ok;
  logic                       cpl_ok;

  // outcome
  rec_dyn_t                   dyn_new;
  logic                       dyn_wr;
  logic                       end_tag;
  logic                       end_abort;
  cause_e                     end_cause;
  logic        [STATUS_W-1:0] end_status;
  logic                       end_err;
  logic                       abort_req;
  cause_e                     abort_cause;
  logic                       cancel;
  logic                       fwd_desc;
  logic                       fwd_done;
  logic                       drop;
  drop_e                      drop_kind;
  logic                       bind_evt;
  logic                       step_found;
  logic                       unl_valid;
  logic                       norm_push;
  logic                       abort_push;
  logic        [  NUM_DE-1:0] edesc_push;
  logic        [  NUM_DE-1:0] done_push;
  logic        [  NUM_DE-1:0] cancel_push;

  // stage 2 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_kind_r  <= LANE_DESC;
    end else begin
      s2_valid_r <= i_s1_valid && i_s1_keep;
      if (i_s1_valid) begin
        s2_kind_r <= i_s1_kind;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s1_valid) begin
      s2_tag_r     <= i_s1_tag;
      s2_gen_r     <= i_s1_gen;
      s2_sqid_r    <= i_s1_sqid;
      s2_epoch_r   <= i_s1_epoch;
      s2_cid_r     <= i_s1_cid;
      s2_status_r  <= i_s1_status;
      s2_de_r      <= i_s1_de;
      s2_flushed_r <= i_s1_flushed;
      s2_err_r     <= i_s1_err;
      s2_cause_r   <= i_s1_cause;
      s2_slot_r    <= i_s1_slot;
      s2_find_r    <= i_s1_find;
    end
    if (i_s1_valid && i_s1_kind == LANE_DESC) begin
      s2_payload_r <= i_s1_payload;
    end
  end

  // A tag at or above the fill counter has not been written since the last
  // reset or clear, so its record is ignored whatever the RAM holds.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_written_r <= 1'b0;
    end else begin
      s2_written_r <= (TAG_CNT_W'(i_s1_tag) < i_fill) && !i_clear;
    end
  end

  // stage 2 checks
  assign rec_s   = rec_static_t'(i_static);
  assign rec_d   = rec_dyn_t'(i_dyn);
  assign s2_live = s2_written_r && rec_d.live;

  always_comb begin
    s2_sq_epoch = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      s2_sq_epoch |= {EPOCH_W{s2_sqid_r == QID_W'(q)}} & i_sq_epoch[q];
    end
  end

  assign id_ok = s2_live && (s2_gen_r == rec_s.gen);
  assign desc_ok = id_ok && (s2_sqid_r == rec_s.sqid) && (s2_epoch_r == rec_s.epoch)
      && (s2_epoch_r == s2_sq_epoch) && (rec_d.phase != PH_ABORTING)
      && (!rec_d.bound || rec_d.de == s2_de_r) && (rec_d.count != COUNT_MAX);
  assign done_ok = id_ok && rec_d.bound && (rec_d.de == s2_de_r) && (rec_d.count != '0);
  assign cpl_ok = id_ok && (s2_sqid_r == rec_s.sqid) && (s2_cid_r == rec_s.cid)
      && (s2_epoch_r == rec_s.epoch) && (s2_epoch_r == s2_sq_epoch)
      && (rec_d.phase == PH_QUEUED || rec_d.phase == PH_ACTIVE);

  // stage 2 decision
  always_comb begin
    dyn_new     = rec_d;
    dyn_wr      = 1'b0;
    end_tag     = 1'b0;
    end_abort   = 1'b0;
    end_cause   = s2_cause_r;
    end_status  = rec_d.status;
    end_err     = rec_d.err;
    abort_req   = 1'b0;
    abort_cause = s2_cause_r;
    cancel      = 1'b0;
    fwd_desc    = 1'b0;
    fwd_done    = 1'b0;
    drop        = 1'b0;
    drop_kind   = DROP_DESC;
    bind_evt    = 1'b0;
    step_found  = 1'b0;

    case (s2_kind_r)
      LANE_DESC: begin
        bind_evt = id_ok && rec_d.bound && (rec_d.de != s2_de_r);
        if (desc_ok && !i_silent) begin
          fwd_desc      = 1'b1;
          dyn_wr        = 1'b1;
          dyn_new.count = rec_d.count + 1'b1;
          dyn_new.bound = 1'b1;
          dyn_new.de    = s2_de_r;
          if (rec_d.phase == PH_QUEUED) begin
            dyn_new.phase = PH_ACTIVE;
          end
        end else begin
          drop      = 1'b1;
          drop_kind = desc_ok ? DROP_DESC_SILENT : DROP_DESC;
        end
      end

      LANE_DONE: begin
        if (done_ok) begin
          fwd_done      = !i_silent;
          dyn_wr        = 1'b1;
          dyn_new.count = rec_d.count - 1'b1;
          dyn_new.err   = rec_d.err || s2_err_r;
          if (s2_flushed_r && rec_d.phase != PH_ABORTING) begin
            dyn_new.phase  = PH_ABORTING;
            dyn_new.status = STATUS_W'(CAUSE_ENG_RESET);
          end
          if (rec_d.count == BURST_CNT_W'(1)
              && (dyn_new.phase == PH_ABORTING || dyn_new.phase == PH_RETIRING)) begin
            end_tag    = 1'b1;
            end_abort  = dyn_new.phase == PH_ABORTING;
            end_cause  = cause_e'(dyn_new.status[CAUSE_W-1:0]);
            end_status = dyn_new.status;
            end_err    = dyn_new.err;
          end
        end else begin
          drop      = 1'b1;
          drop_kind = DROP_DONE;
        end
      end

      LANE_CPL: begin
        if (!cpl_ok) begin
          drop      = 1'b1;
          drop_kind = DROP_CPL;
        end else if (rec_d.count == '0) begin
          end_tag    = 1'b1;
          end_status = s2_status_r;
        end else begin
          dyn_wr         = 1'b1;
          dyn_new.phase  = PH_RETIRING;
          dyn_new.status = s2_status_r;
        end
      end

      LANE_ABORT: begin
        abort_req = id_ok;
      end

      LANE_WALK: begin
        if (s2_find_r) begin
          step_found  = (rec_s.cid == s2_cid_r) && (rec_d.phase != PH_ABORTING);
          abort_req   = step_found;
          abort_cause = CAUSE_ABORT_REQ;
        end else begin
          abort_req = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // an abort ends the tag at once unless bursts are in flight
    if (abort_req) begin
      if (rec_d.phase == PH_QUEUED || (rec_d.phase == PH_ACTIVE && rec_d.count == '0)) begin
        end_tag   = 1'b1;
        end_abort = 1'b1;
        end_cause = abort_cause;
      end else if (rec_d.phase != PH_ABORTING) begin
        dyn_wr         = 1'b1;
        dyn_new.phase  = PH_ABORTING;
        dyn_new.status = STATUS_W'(abort_cause);
        cancel         = !i_silent;
      end
    end

    if (end_tag) begin
      dyn_new.live = 1'b0;
    end
  end

  // stage 2 pushes
  assign unl_valid  = s2_valid_r && end_tag;
  assign norm_push  = unl_valid && !end_abort && !i_silent;
  assign abort_push = unl_valid && end_abort && !i_silent;

  always_comb begin
    for (int d = 0; d < NUM_DE; d++) begin
      edesc_push[d]  = s2_valid_r && fwd_desc && (s2_de_r == DE_W'(d));
      done_push[d]   = s2_valid_r && fwd_done && (s2_de_r == DE_W'(d));
      cancel_push[d] = s2_valid_r && cancel && (rec_d.de == DE_W'(d));
    end
  end

  // outputs
  assign o_valid = s2_valid_r;
  assign o_kind = s2_kind_r;
  assign o_tag = s2_tag_r;
  assign o_gen = s2_gen_r;
  assign o_de = s2_de_r;
  assign o_flushed = s2_flushed_r;
  assign o_err = s2_err_r;
  assign o_slot = s2_slot_r;
  assign o_payload = s2_payload_r;
  assign o_rec_sqid = rec_s.sqid;
  assign o_rec_cid = rec_s.cid;
  assign o_rec_gen = rec_s.gen;
  assign o_rec_aer = rec_s.aer;
  assign o_dyn_en = s2_valid_r && (dyn_wr || end_tag);
  assign o_may_end = s2_valid_r && s2_live && s2_kind_r != LANE_DESC;
  assign o_dyn = dyn_new;
  assign o_end = unl_valid;
  assign o_norm_push = norm_push;
  assign o_abort_push = abort_push;
  assign o_end_cause = end_cause;
  assign o_end_status = end_status;
  assign o_end_err = end_err;
  assign o_edesc_push = edesc_push;
  assign o_done_push = done_push;
  assign o_cancel_push = cancel_push;
  assign o_step_valid = s2_valid_r && s2_kind_r == LANE_WALK;
  assign o_step_found = step_found;
  assign o_drop = s2_valid_r && drop;
  assign o_drop_kind = drop_kind;
  assign o_bind = s2_valid_r && bind_evt;

`ifndef SYNTHESIS
  a_end_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(norm_push && abort_push));
  a_free_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unl_valid |-> (s2_kind_r == LANE_DONE) ? rec_d.count == 8'd1 : rec_d.count == '0);
  a_aborting_has_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_live && rec_d.phase == PH_ABORTING |-> rec_d.count != '0);
  a_walk_on_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_kind_r == LANE_WALK |-> s2_live && rec_s.sqid == s2_sqid_r);
  a_may_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unl_valid |-> o_may_end);
  a_silent_no_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_silent |-> cancel_push == '0);
`endif

endmodule
