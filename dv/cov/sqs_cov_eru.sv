// cover points of the block, bound into sqs_eru
module sqs_cov_eru
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // host side
    input logic        hreg_take,
    input logic [ 7:0] hreg_addr,
    input logic [31:0] hreg_data,

    // fetch engine
    input logic               ins_take,
    input logic [QID_W-1:0]   ins_sqid,
    input logic [EPOCH_W-1:0] ins_epoch,
    input logic               ins_waiting,
    input logic               ins_rsp_valid,
    input logic               ins_rsp_ok,
    input logic [TAG_W-1:0]   ins_rsp_tag,
    input logic [GEN_W-1:0]   ins_rsp_gen,
    input logic               qctl_take,
    input qctl_op_e           qctl_op,
    input logic [QID_W-1:0]   qctl_qid,

    // command processor
    input logic [ NUM_DE-1:0]               desc_take,
    input logic [ NUM_DE-1:0][   QID_W-1:0] desc_sqid,
    input logic [ NUM_DE-1:0][ EPOCH_W-1:0] desc_epoch,
    input logic                             cpl_take,
    input logic [  QID_W-1:0]               cpl_sqid,
    input logic [EPOCH_W-1:0]               cpl_epoch,

    // engines
    input logic [ NUM_DE-1:0]               cancel_take,
    input logic [ NUM_DE-1:0][   TAG_W-1:0] cancel_tag,
    input logic [ NUM_DE-1:0][   GEN_W-1:0] cancel_gen,
    input logic                             rel_take,
    input logic [  TAG_W-1:0]               rel_tag,
    input cause_e                           rel_cause,
    input logic [NUM_ENG-1:0]               tap_ar,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] tap_arid,
    input logic [NUM_ENG-1:0]               tap_r,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] tap_rid,
    input logic [NUM_ENG-1:0]               tap_rlast,
    input logic [NUM_ENG-1:0]               tap_aw,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] tap_awid,
    input logic [NUM_ENG-1:0]               tap_w,
    input logic [NUM_ENG-1:0]               tap_wlast,
    input logic [NUM_ENG-1:0]               tap_b,
    input logic [NUM_ENG-1:0][         1:0] tap_bresp,

    // queues
    input qstate_e [NUM_Q-1:0]              sq_state,
    input qstate_e [NUM_Q-1:0]              cq_state,
    input logic    [NUM_Q-1:0]              sq_fenced,
    input logic    [NUM_Q-1:0][EPOCH_W-1:0] sq_epoch,
    input logic                             del_sq_start,

    // controller
    input ctrl_state_e ctrl_state,
    input logic        silent,
    input logic        en_fall,
    input logic        nssr_start,
    input logic        flr_start,
    input logic        shn_normal_req,
    input logic        shn_abrupt_req,
    input logic        fatal_event,
    input logic        fatal_take,
    input logic        reset_start,
    input logic        resetting,

    // firmware commands and teardown
    input logic                          cmd_take,
    input fw_op_e                        cmd_op,
    input logic   [QID_ARG_W-1:0]        cmd_sqid,
    input logic                          fwdone_take,
    input fw_op_e                        fwdone_op,
    input fw_result_e                    fwdone_result,
    input logic   [NUM_SLOTS-1:0][2:0]   slot_state,
    input fw_op_e [NUM_SLOTS-1:0]        slot_op,
    input logic   [NUM_SLOTS-1:0][QID_W-1:0] slot_sqid,
    input logic                          engine_reset_busy,

    // quiesce timeouts
    input logic             qsc_timeout,
    input logic [ENG_W-1:0] qsc_timeout_eng
);

  localparam logic [2:0] SLOT_IDLE = 3'd0;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int NUM_STATE = 7;

  typedef enum logic [2:0] {
    SRC_CC_EN      = 3'd0,
    SRC_NSSR       = 3'd1,
    SRC_FLR        = 3'd2,
    SRC_SHN_NORMAL = 3'd3,
    SRC_SHN_ABRUPT = 3'd4,
    SRC_FATAL      = 3'd5,
    SRC_RST_N      = 3'd6
  } source_e;

  typedef enum logic [1:0] {
    WORK_DELETE       = 2'd0,
    WORK_ABORT        = 2'd1,
    WORK_ENGINE_RESET = 2'd2
  } work_e;

  typedef enum logic [2:0] {
    CORNER_DELETE_HALF_FETCH  = 3'd0,
    CORNER_ABORT_MID_BURST    = 3'd1,
    CORNER_CC_EN_DELETE       = 3'd2,
    CORNER_CQP_SLVERR_SHN     = 3'd3,
    CORNER_RECREATE_OLD_EPOCH = 3'd4
  } corner_e;

  typedef enum logic [3:0] {
    COL_INS_BEFORE_FACK  = 4'd0,
    COL_INS_AFTER_FACK   = 4'd1,
    COL_INS_OLD_EPOCH    = 4'd2,
    COL_FW_SAME_QUEUE    = 4'd3,
    COL_DELETE_TABLE_FULL = 4'd4,
    COL_RESET_DELETE     = 4'd5,
    COL_RESET_ABORT      = 4'd6,
    COL_RESET_ENG_RESET  = 4'd7,
    COL_RESET_SHUTDOWN   = 4'd8,
    COL_RESET_INS_WAIT   = 4'd9,
    COL_FATAL_SHN_NORMAL = 4'd10,
    COL_EN_DURING_RESET  = 4'd11,
    COL_SECOND_HOST_EVENT = 4'd12,
    COL_CANCEL_REUSED    = 4'd13
  } collision_e;

  typedef enum logic [2:0] {
    QSC_FETCH        = 3'd0,
    QSC_READ         = 3'd1,
    QSC_WRITE        = 3'd2,
    QSC_CQP          = 3'd3,
    QSC_MSIX         = 3'd4,
    QSC_SINGLE_READ  = 3'd5,
    QSC_SINGLE_WRITE = 3'd6
  } qsc_stage_e;

  covergroup cg_corner with function sample (corner_e corner);
    cp_corner: coverpoint corner {
      bins delete_during_half_fetch = {CORNER_DELETE_HALF_FETCH};
      bins abort_mid_burst = {CORNER_ABORT_MID_BURST};
      bins cc_en_clear_during_delete = {CORNER_CC_EN_DELETE};
      bins cqp_slverr_in_normal_shutdown = {CORNER_CQP_SLVERR_SHN};
      bins recreate_with_old_epoch_requests = {CORNER_RECREATE_OLD_EPOCH};
    }
  endgroup

  covergroup cg_collision with function sample (collision_e row);
    cp_row: coverpoint row {
      bins insert_before_fence_ack = {COL_INS_BEFORE_FACK};
      bins insert_after_fence_ack = {COL_INS_AFTER_FACK};
      bins insert_old_epoch = {COL_INS_OLD_EPOCH};
      bins commands_on_one_queue = {COL_FW_SAME_QUEUE};
      bins delete_with_table_full = {COL_DELETE_TABLE_FULL};
      bins reset_during_delete = {COL_RESET_DELETE};
      bins reset_during_abort = {COL_RESET_ABORT};
      bins reset_during_engine_reset = {COL_RESET_ENG_RESET};
      bins reset_during_shutdown = {COL_RESET_SHUTDOWN};
      bins reset_while_insert_waits = {COL_RESET_INS_WAIT};
      bins fatal_in_normal_shutdown = {COL_FATAL_SHN_NORMAL};
      bins enable_during_reset = {COL_EN_DURING_RESET};
      bins second_host_event = {COL_SECOND_HOST_EVENT};
      bins cancel_of_reused_tag = {COL_CANCEL_REUSED};
    }
  endgroup

  covergroup cg_fw_result with function sample (fw_op_e op, fw_result_e result);
    cp_op: coverpoint op {
      bins nop = {OP_NOP};
      bins create_sq = {OP_CREATE_SQ};
      bins create_cq = {OP_CREATE_CQ};
      bins delete_sq = {OP_DELETE_SQ};
      bins delete_cq = {OP_DELETE_CQ};
      bins abort = {OP_ABORT};
      bins reset_engine = {OP_RESET_ENGINE};
      bins queue_fault = {OP_QUEUE_FAULT};
      bins undefined = {[8 : 15]};
    }
    cp_result: coverpoint result {
      bins ok = {RES_OK};
      bins not_found = {RES_NOT_FOUND};
      bins refused = {RES_REFUSED};
      bins flushed = {RES_FLUSHED};
      bins invalid = {RES_INVALID};
    }
    x_op_result: cross cp_op, cp_result;
  endgroup

  covergroup cg_reset_state with function sample (source_e source, ctrl_state_e state);
    cp_source: coverpoint source {
      bins cc_en = {SRC_CC_EN};
      bins nssr = {SRC_NSSR};
      bins flr = {SRC_FLR};
      bins shutdown_normal = {SRC_SHN_NORMAL};
      bins shutdown_abrupt = {SRC_SHN_ABRUPT};
      bins fatal = {SRC_FATAL};
      bins rst_n = {SRC_RST_N};
    }
    cp_state: coverpoint state {
      bins disabled = {CST_DISABLED};
      bins enabling = {CST_ENABLING};
      bins ready = {CST_READY};
      bins shn_wait = {CST_SHN_WAIT};
      bins shn_done = {CST_SHN_DONE};
      bins resetting = {CST_RESETTING};
      bins fatal = {CST_FATAL};
    }
    x_source_state: cross cp_source, cp_state;
  endgroup

  covergroup cg_reset_work with function sample (source_e source, work_e work);
    cp_source: coverpoint source {
      bins cc_en = {SRC_CC_EN};
      bins nssr = {SRC_NSSR};
      bins flr = {SRC_FLR};
      bins shutdown_normal = {SRC_SHN_NORMAL};
      bins shutdown_abrupt = {SRC_SHN_ABRUPT};
      bins fatal = {SRC_FATAL};
      bins rst_n = {SRC_RST_N};
    }
    cp_work: coverpoint work {
      bins delete = {WORK_DELETE};
      bins abort = {WORK_ABORT};
      bins engine_reset = {WORK_ENGINE_RESET};
    }
    x_source_work: cross cp_source, cp_work;
  endgroup

  // queue state changes as {admin, old state, new state}
  covergroup cg_sq_state with function sample (logic [4:0] change);
    cp_change: coverpoint change {
      bins io_create = {{1'b0, Q_IDLE, Q_ACTIVE}};
      bins io_recreate = {{1'b0, Q_DELETED, Q_ACTIVE}};
      bins io_delete_start = {{1'b0, Q_ACTIVE, Q_DRAINING}};
      bins io_delete_end = {{1'b0, Q_DRAINING, Q_DELETED}};
      bins io_reset_active = {{1'b0, Q_ACTIVE, Q_IDLE}};
      bins io_reset_draining = {{1'b0, Q_DRAINING, Q_IDLE}};
      bins io_reset_deleted = {{1'b0, Q_DELETED, Q_IDLE}};
      bins admin_enable = {{1'b1, Q_IDLE, Q_ACTIVE}};
      bins admin_reset = {{1'b1, Q_ACTIVE, Q_IDLE}};
    }
  endgroup

  covergroup cg_cq_state with function sample (logic [4:0] change);
    cp_change: coverpoint change {
      bins io_create = {{1'b0, Q_IDLE, Q_ACTIVE}};
      bins io_recreate = {{1'b0, Q_DELETED, Q_ACTIVE}};
      bins io_delete = {{1'b0, Q_ACTIVE, Q_DELETED}};
      bins io_reset_active = {{1'b0, Q_ACTIVE, Q_IDLE}};
      bins io_reset_deleted = {{1'b0, Q_DELETED, Q_IDLE}};
      bins admin_enable = {{1'b1, Q_IDLE, Q_ACTIVE}};
      bins admin_reset = {{1'b1, Q_ACTIVE, Q_IDLE}};
    }
  endgroup

  covergroup cg_qsc_timeout with function sample (qsc_stage_e stage);
    cp_stage: coverpoint stage {
      bins fetch = {QSC_FETCH};
      bins read_engines = {QSC_READ};
      bins write_engines = {QSC_WRITE};
      bins cq_post = {QSC_CQP};
      bins msix = {QSC_MSIX};
      bins single_read_engine = {QSC_SINGLE_READ};
      bins single_write_engine = {QSC_SINGLE_WRITE};
    }
  endgroup

  covergroup cg_sizes with function sample (int tags, int queues, int engines);
    cp_tags: coverpoint tags {
      bins tags_64 = {64};
      bins tags_1024 = {1024};
      bins tags_4096 = {4096};
    }
    cp_queues: coverpoint queues {
      bins queues_1 = {1};
      bins queues_64 = {64};
      bins queues_128 = {128};
    }
    cp_engines: coverpoint engines {
      bins engines_1 = {1};
      bins engines_4 = {4};
      bins engines_8 = {8};
    }
  endgroup

  cg_corner      corner_cov = new();
  cg_collision   collision_cov = new();
  cg_fw_result   fw_cov = new();
  cg_reset_state reset_state_cov = new();
  cg_reset_work  reset_work_cov = new();
  cg_sq_state    sq_state_cov = new();
  cg_cq_state    cq_state_cov = new();
  cg_qsc_timeout qsc_cov = new();
  cg_sizes       sizes_cov = new();

  initial begin
    sizes_cov.sample(NUM_TAGS, NUM_IOQ, NUM_DMA);
  end

  // what runs when a reset source arrives
  function automatic logic slot_busy(work_e work);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_state[slot] != SLOT_IDLE) begin
        if (work == WORK_DELETE && slot_op[slot] == OP_DELETE_SQ) begin
          return 1'b1;
        end
        if (work == WORK_ABORT && slot_op[slot] == OP_ABORT) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic work_busy(work_e work);
    return (work == WORK_ENGINE_RESET) ? engine_reset_busy : slot_busy(work);
  endfunction

  function automatic void sample_source(source_e source);
    reset_state_cov.sample(source, ctrl_state);
    for (int work = 0; work < 3; work++) begin
      if (work_busy(work_e'(work))) begin
        reset_work_cov.sample(source, work_e'(work));
      end
    end
  endfunction

  // bookkeeping at the ports
  logic rst_n_last;
  int fetch_open[NUM_Q];
  int data_open[NUM_TAGS];
  int write_ids[NUM_ENG][$];
  bit cancel_mid_burst[NUM_TAGS];
  logic [GEN_W-1:0] tag_gen[NUM_TAGS];
  qstate_e sq_state_last[NUM_Q];
  qstate_e cq_state_last[NUM_Q];

  // Bursts are open from AR to RLAST and from AW to WLAST. The corner cases
  // are sampled before the counts take this cycle's handshakes.
  always @(posedge i_clk) begin
    rst_n_last <= i_rst_n;
    if (!i_rst_n) begin
      foreach (fetch_open[q]) begin
        fetch_open[q] = 0;
      end
      foreach (data_open[t]) begin
        data_open[t] = 0;
        cancel_mid_burst[t] = 1'b0;
      end
      foreach (write_ids[eng]) begin
        write_ids[eng].delete();
      end
    end else begin
      sample_corners();
      for (int eng = 0; eng < NUM_ENG; eng++) begin
        if (eng == ENG_FETCH) begin
          if (tap_ar[eng] && 32'(tap_arid[eng]) < NUM_Q) begin
            fetch_open[tap_arid[eng]]++;
          end
          if (tap_r[eng] && tap_rlast[eng] && 32'(tap_rid[eng]) < NUM_Q && fetch_open[tap_rid[eng]] > 0) begin
            fetch_open[tap_rid[eng]]--;
          end
        end else if (eng < ENG_CQP) begin
          if (tap_ar[eng]) begin
            data_open[TAG_W'(tap_arid[eng])]++;
          end
          if (tap_r[eng] && tap_rlast[eng] && data_open[TAG_W'(tap_rid[eng])] > 0) begin
            data_open[TAG_W'(tap_rid[eng])]--;
          end
          if (tap_aw[eng]) begin
            data_open[TAG_W'(tap_awid[eng])]++;
            write_ids[eng].push_back(int'(TAG_W'(tap_awid[eng])));
          end
          if (tap_w[eng] && tap_wlast[eng] && write_ids[eng].size() > 0) begin
            int tag;
            tag = write_ids[eng].pop_front();
            if (data_open[tag] > 0) begin
              data_open[tag]--;
            end
          end
        end
      end
      if (ins_rsp_valid && ins_rsp_ok) begin
        tag_gen[ins_rsp_tag] = ins_rsp_gen;
      end
    end
  end

  function automatic logic old_epoch(logic [QID_W-1:0] sqid, logic [EPOCH_W-1:0] epoch);
    return sqid != '0 && 32'(sqid) < NUM_Q && sq_state[sqid] == Q_ACTIVE && epoch != sq_epoch[sqid];
  endfunction

  function automatic void sample_corners();
    if (qctl_take && qctl_op == QCTL_FENCE && fetch_open[qctl_qid] > 0) begin
      corner_cov.sample(CORNER_DELETE_HALF_FETCH);
    end
    for (int d = 0; d < NUM_DE; d++) begin
      if (cancel_take[d]) begin
        cancel_mid_burst[cancel_tag[d]] = data_open[cancel_tag[d]] > 0;
        if (cancel_gen[d] != tag_gen[cancel_tag[d]]) begin
          collision_cov.sample(COL_CANCEL_REUSED);
        end
      end
    end
    if (rel_take) begin
      if (rel_cause == CAUSE_ABORT_REQ && cancel_mid_burst[rel_tag]) begin
        corner_cov.sample(CORNER_ABORT_MID_BURST);
      end
      cancel_mid_burst[rel_tag] = 1'b0;
    end
    if (en_fall && reset_start && slot_busy(WORK_DELETE)) begin
      corner_cov.sample(CORNER_CC_EN_DELETE);
    end
    if (tap_b[ENG_CQP] && tap_bresp[ENG_CQP] == RESP_SLVERR && ctrl_state == CST_SHN_WAIT && !silent)
    begin
      corner_cov.sample(CORNER_CQP_SLVERR_SHN);
    end
    // The delete waits for every burst of the SQ, so what still arrives for the old
    // epoch after the SQ is created again are the command processor's requests.
    for (int d = 0; d < NUM_DE; d++) begin
      if (desc_take[d] && old_epoch(desc_sqid[d], desc_epoch[d])) begin
        corner_cov.sample(CORNER_RECREATE_OLD_EPOCH);
      end
    end
    if (cpl_take && old_epoch(cpl_sqid, cpl_epoch)) begin
      corner_cov.sample(CORNER_RECREATE_OLD_EPOCH);
    end
  endfunction

  // collisions
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (ins_take && sq_state[ins_sqid] == Q_DRAINING && !sq_fenced[ins_sqid]
          && ins_epoch == sq_epoch[ins_sqid] && !silent) begin
        collision_cov.sample(COL_INS_BEFORE_FACK);
      end
      if (ins_take && sq_fenced[ins_sqid] && !silent) begin
        collision_cov.sample(COL_INS_AFTER_FACK);
      end
      if (ins_take && sq_state[ins_sqid] == Q_ACTIVE && ins_epoch != sq_epoch[ins_sqid] && !silent) begin
        collision_cov.sample(COL_INS_OLD_EPOCH);
      end
      if (cmd_take) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (slot_state[slot] != SLOT_IDLE && 32'(slot_sqid[slot]) == 32'(cmd_sqid)
              && cmd_op inside {OP_CREATE_SQ, OP_DELETE_SQ, OP_ABORT}) begin
            collision_cov.sample(COL_FW_SAME_QUEUE);
          end
        end
      end
      if (del_sq_start && ins_waiting && !silent) begin
        collision_cov.sample(COL_DELETE_TABLE_FULL);
      end
      if (reset_start) begin
        if (slot_busy(WORK_DELETE)) begin
          collision_cov.sample(COL_RESET_DELETE);
        end
        if (slot_busy(WORK_ABORT)) begin
          collision_cov.sample(COL_RESET_ABORT);
        end
        if (engine_reset_busy) begin
          collision_cov.sample(COL_RESET_ENG_RESET);
        end
        if (ctrl_state == CST_SHN_WAIT || ctrl_state == CST_SHN_DONE) begin
          collision_cov.sample(COL_RESET_SHUTDOWN);
        end
        if (ins_waiting) begin
          collision_cov.sample(COL_RESET_INS_WAIT);
        end
      end
      if (fatal_take && ctrl_state == CST_SHN_WAIT && !silent) begin
        collision_cov.sample(COL_FATAL_SHN_NORMAL);
      end
      if (hreg_take && hreg_addr == HREG_CC && hreg_data[0] && ctrl_state == CST_RESETTING) begin
        collision_cov.sample(COL_EN_DURING_RESET);
      end
      if ((nssr_start || flr_start || en_fall) && ctrl_state == CST_RESETTING) begin
        collision_cov.sample(COL_SECOND_HOST_EVENT);
      end
    end
  end

  // firmware results
  always @(posedge i_clk) begin
    if (i_rst_n && fwdone_take) begin
      fw_cov.sample(fwdone_op, fwdone_result);
    end
  end

  // reset sources against state and work in progress
  always @(posedge i_clk) begin
    if (!i_rst_n && rst_n_last) begin
      sample_source(SRC_RST_N);
    end
    if (i_rst_n && rst_n_last) begin
      if (en_fall) begin
        sample_source(SRC_CC_EN);
      end
      if (nssr_start) begin
        sample_source(SRC_NSSR);
      end
      if (flr_start) begin
        sample_source(SRC_FLR);
      end
      if (shn_normal_req) begin
        sample_source(SRC_SHN_NORMAL);
      end
      if (shn_abrupt_req) begin
        sample_source(SRC_SHN_ABRUPT);
      end
      if (fatal_event) begin
        sample_source(SRC_FATAL);
      end
    end
  end

  // queue state changes
  always @(posedge i_clk) begin
    for (int q = 0; q < NUM_Q; q++) begin
      if (i_rst_n && rst_n_last) begin
        if (sq_state[q] != sq_state_last[q]) begin
          sq_state_cov.sample({q == 0, sq_state_last[q], sq_state[q]});
        end
        if (cq_state[q] != cq_state_last[q]) begin
          cq_state_cov.sample({q == 0, cq_state_last[q], cq_state[q]});
        end
      end
      sq_state_last[q] <= sq_state[q];
      cq_state_last[q] <= cq_state[q];
    end
  end

  // quiesce timeouts by reset stage
  always @(posedge i_clk) begin
    if (i_rst_n && qsc_timeout) begin
      if (!resetting) begin
        qsc_cov.sample(32'(qsc_timeout_eng) < ENG_WR0 ? QSC_SINGLE_READ : QSC_SINGLE_WRITE);
      end else if (qsc_timeout_eng == ENG_W'(ENG_FETCH)) begin
        qsc_cov.sample(QSC_FETCH);
      end else if (32'(qsc_timeout_eng) < ENG_WR0) begin
        qsc_cov.sample(QSC_READ);
      end else if (32'(qsc_timeout_eng) < ENG_CQP) begin
        qsc_cov.sample(QSC_WRITE);
      end else if (qsc_timeout_eng == ENG_W'(ENG_CQP)) begin
        qsc_cov.sample(QSC_CQP);
      end else begin
        qsc_cov.sample(QSC_MSIX);
      end
    end
  end

endmodule
