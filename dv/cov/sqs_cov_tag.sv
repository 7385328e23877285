// cover points of the in-flight table, bound into sqs_tag
module sqs_cov_tag
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // stage 1
    input logic             s1_valid,
    input logic [      2:0] s1_kind,
    input logic [TAG_W-1:0] s1_tag,

    // stage 2 and its record
    input logic               s2_valid,
    input logic [        2:0] s2_kind,
    input logic [  TAG_W-1:0] s2_tag,
    input logic               s2_flushed,
    input logic               s2_err,
    input logic               s2_live,
    input logic               s2_gen_ok,
    input logic               s2_epoch_ok,
    input logic               s2_sq_epoch_ok,
    input phase_e             s2_phase,
    input logic               drop,
    input logic               end_err,
    input logic               norm_push,

    // list updates
    input logic             ins_commit,
    input logic [QID_W-1:0] ins_sqid,
    input logic             unl_valid,
    input logic [QID_W-1:0] unl_sqid,
    input logic [TAG_W-1:0] unl_tag,
    input logic             unl_head,
    input logic             unl_tail,

    // walks
    input logic [NUM_WALK-1:0]            walk_start,
    input logic [NUM_WALK-1:0][TAG_W-1:0] walk_start_head,
    input logic [NUM_WALK-1:0]            walk_start_live,
    input logic [NUM_WALK-1:0]            walk_active,
    input logic [NUM_WALK-1:0][TAG_W-1:0] walk_cursor,
    input logic [NUM_WALK-1:0][QID_W-1:0] walk_sqid
);

  // lane kinds of sqs_tag
  localparam logic [2:0] KIND_DESC = 3'd0;
  localparam logic [2:0] KIND_DONE = 3'd1;
  localparam logic [2:0] KIND_CPL = 3'd2;
  localparam logic [2:0] KIND_ABORT = 3'd3;
  localparam logic [2:0] KIND_WALK = 3'd4;

  // operation as the phase table names it
  typedef enum logic [2:0] {
    OPER_DESC    = 3'd0,
    OPER_DONE    = 3'd1,
    OPER_FLUSHED = 3'd2,
    OPER_CPL     = 3'd3,
    OPER_ABORT   = 3'd4,
    OPER_WALK    = 3'd5
  } oper_e;

  // phase met, or none for a freed tag or an old generation
  typedef enum logic [2:0] {
    MET_QUEUED   = 3'd0,
    MET_ACTIVE   = 3'd1,
    MET_ABORTING = 3'd2,
    MET_RETIRING = 3'd3,
    MET_STALE    = 3'd4
  } met_e;

  typedef enum logic [3:0] {
    FIX_UNLINK_NEXT  = 4'd0,
    FIX_UNLINK_TAIL  = 4'd1,
    FIX_UNLINK_START = 4'd2,
    FIX_STEP_DROPPED = 4'd3,
    FIX_TAIL_INSERT  = 4'd4,
    FIX_TAIL_UNLINK  = 4'd5
  } fixup_e;

  typedef enum logic [3:0] {
    TCOL_INS_UNLINK_QUEUE = 4'd0,
    TCOL_INS_UNLINK_TAIL  = 4'd1,
    TCOL_CPL_THEN_ABORT   = 4'd2,
    TCOL_ABORT_THEN_CPL   = 4'd3,
    TCOL_DONE_ERR_CPL     = 4'd4,
    TCOL_DESC_ABORTING    = 4'd5,
    TCOL_DESC_FREED       = 4'd6,
    TCOL_DESC_OLD_GEN     = 4'd7,
    TCOL_DESC_OLD_EPOCH   = 4'd8,
    TCOL_CPL_OLD_EPOCH    = 4'd9,
    TCOL_FLUSHED_RETIRING = 4'd10,
    TCOL_DONE_ERR_RETIRED = 4'd11
  } tag_collision_e;

  covergroup cg_tag_phase with function sample (oper_e oper, met_e met);
    cp_oper: coverpoint oper {
      bins desc = {OPER_DESC};
      bins done = {OPER_DONE};
      bins flushed_done = {OPER_FLUSHED};
      bins completion = {OPER_CPL};
      bins abort = {OPER_ABORT};
      bins walk_step = {OPER_WALK};
    }
    cp_met: coverpoint met {
      bins queued = {MET_QUEUED};
      bins active = {MET_ACTIVE};
      bins aborting = {MET_ABORTING};
      bins retiring = {MET_RETIRING};
      bins stale = {MET_STALE};
    }
    x_oper_met: cross cp_oper, cp_met;
  endgroup

  covergroup cg_tag_same with function sample (logic [2:0] first, logic [2:0] second);
    cp_first: coverpoint first {
      bins desc = {KIND_DESC};
      bins done = {KIND_DONE};
      bins completion = {KIND_CPL};
      bins abort = {KIND_ABORT};
      bins walk_step = {KIND_WALK};
    }
    cp_second: coverpoint second {
      bins desc = {KIND_DESC};
      bins done = {KIND_DONE};
      bins completion = {KIND_CPL};
      bins abort = {KIND_ABORT};
      bins walk_step = {KIND_WALK};
    }
    x_first_second: cross cp_first, cp_second;
  endgroup

  covergroup cg_walk_fixup with function sample (fixup_e fixup);
    cp_fixup: coverpoint fixup {
      bins unlink_moves_to_next = {FIX_UNLINK_NEXT};
      bins unlink_of_tail_ends = {FIX_UNLINK_TAIL};
      bins unlink_at_start = {FIX_UNLINK_START};
      bins step_dropped = {FIX_STEP_DROPPED};
      bins tail_by_insert = {FIX_TAIL_INSERT};
      bins tail_by_unlink = {FIX_TAIL_UNLINK};
    }
  endgroup

  covergroup cg_tag_collision with function sample (tag_collision_e row);
    cp_row: coverpoint row {
      bins insert_unlink_one_queue = {TCOL_INS_UNLINK_QUEUE};
      bins insert_unlink_tail = {TCOL_INS_UNLINK_TAIL};
      bins completion_then_abort = {TCOL_CPL_THEN_ABORT};
      bins abort_then_completion = {TCOL_ABORT_THEN_CPL};
      bins done_err_then_completion = {TCOL_DONE_ERR_CPL};
      bins desc_aborting = {TCOL_DESC_ABORTING};
      bins desc_freed = {TCOL_DESC_FREED};
      bins desc_old_generation = {TCOL_DESC_OLD_GEN};
      bins desc_old_epoch = {TCOL_DESC_OLD_EPOCH};
      bins completion_old_epoch = {TCOL_CPL_OLD_EPOCH};
      bins flushed_on_retiring = {TCOL_FLUSHED_RETIRING};
      bins done_err_on_retiring = {TCOL_DONE_ERR_RETIRED};
    }
  endgroup

  cg_tag_phase     phase_cov = new();
  cg_tag_same      same_cov = new();
  cg_walk_fixup    fixup_cov = new();
  cg_tag_collision collision_cov = new();

  function automatic oper_e oper_of(logic [2:0] kind, logic flushed);
    case (kind)
      KIND_DESC: return OPER_DESC;
      KIND_DONE: return flushed ? OPER_FLUSHED : OPER_DONE;
      KIND_CPL: return OPER_CPL;
      KIND_ABORT: return OPER_ABORT;
      default: return OPER_WALK;
    endcase
  endfunction

  // a walk step carries no generation, so its tag only has to be live
  function automatic met_e met_of(logic [2:0] kind, logic live, logic gen_ok, phase_e phase);
    if (!live || (kind != KIND_WALK && !gen_ok)) begin
      return MET_STALE;
    end
    return met_e'({1'b0, phase});
  endfunction

  logic             s2_valid_last;
  logic [      2:0] s2_kind_last;
  logic [TAG_W-1:0] s2_tag_last;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_last <= 1'b0;
    end else begin
      s2_valid_last <= s2_valid;
      s2_kind_last  <= s2_kind;
      s2_tag_last   <= s2_tag;
    end
  end

  // phases met in stage 2
  always @(posedge i_clk) begin
    if (i_rst_n && s2_valid) begin
      phase_cov.sample(oper_of(s2_kind, s2_flushed), met_of(s2_kind, s2_live, s2_gen_ok, s2_phase));
    end
  end

  // one tag in both stages
  always @(posedge i_clk) begin
    if (i_rst_n && s1_valid && s2_valid && s1_tag == s2_tag) begin
      same_cov.sample(s2_kind, s1_kind);
    end
  end

  // collisions
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (ins_commit && unl_valid && ins_sqid == unl_sqid) begin
        collision_cov.sample(unl_tail ? TCOL_INS_UNLINK_TAIL : TCOL_INS_UNLINK_QUEUE);
      end
      if (s2_valid_last && s2_valid && s2_tag_last == s2_tag && s2_gen_ok) begin
        if (s2_kind_last == KIND_CPL && (s2_kind == KIND_ABORT || s2_kind == KIND_WALK)) begin
          collision_cov.sample(TCOL_CPL_THEN_ABORT);
        end
        if ((s2_kind_last == KIND_ABORT || s2_kind_last == KIND_WALK) && s2_kind == KIND_CPL) begin
          collision_cov.sample(TCOL_ABORT_THEN_CPL);
        end
      end
      if (norm_push && end_err) begin
        collision_cov.sample(TCOL_DONE_ERR_CPL);
      end
      if (s2_valid && s2_kind == KIND_DESC && drop) begin
        if (!s2_live) begin
          collision_cov.sample(TCOL_DESC_FREED);
        end else if (!s2_gen_ok) begin
          collision_cov.sample(TCOL_DESC_OLD_GEN);
        end else if (s2_phase == PH_ABORTING) begin
          collision_cov.sample(TCOL_DESC_ABORTING);
        end else if (!s2_sq_epoch_ok) begin
          collision_cov.sample(TCOL_DESC_OLD_EPOCH);
        end
      end
      if (s2_valid && s2_kind == KIND_CPL && drop && s2_live && s2_gen_ok && s2_epoch_ok
          && !s2_sq_epoch_ok) begin
        collision_cov.sample(TCOL_CPL_OLD_EPOCH);
      end
      if (s2_valid && s2_kind == KIND_DONE && !drop && s2_phase == PH_RETIRING) begin
        if (s2_flushed) begin
          collision_cov.sample(TCOL_FLUSHED_RETIRING);
        end
        if (s2_err && !s2_flushed) begin
          collision_cov.sample(TCOL_DONE_ERR_RETIRED);
        end
      end
    end
  end

  // walk cursor fix-ups; a step read in stage 1 of a tag that stage 2 unlinks is dropped
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (s1_valid && s1_kind == KIND_WALK && unl_valid && unl_tag == s1_tag) begin
        fixup_cov.sample(FIX_STEP_DROPPED);
      end
      for (int slot = 0; slot < NUM_WALK; slot++) begin
        if (walk_start[slot] && walk_start_live[slot] && unl_valid && walk_start_head[slot] == unl_tag) begin
          fixup_cov.sample(FIX_UNLINK_START);
        end
        if (walk_active[slot] && !walk_start[slot] && unl_valid && walk_cursor[slot] == unl_tag) begin
          fixup_cov.sample(unl_tail ? FIX_UNLINK_TAIL : FIX_UNLINK_NEXT);
        end
        if (walk_active[slot] && ins_commit && ins_sqid == walk_sqid[slot]) begin
          fixup_cov.sample(FIX_TAIL_INSERT);
        end
        if (walk_active[slot] && unl_valid && unl_tail && !unl_head && unl_sqid == walk_sqid[slot]
            && unl_tag != walk_cursor[slot]) begin
          fixup_cov.sample(FIX_TAIL_UNLINK);
        end
      end
    end
  end

endmodule
