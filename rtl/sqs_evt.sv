module sqs_evt
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi taps
    input logic [NUM_ENG-1:0]               i_tap_rvalid,
    input logic [NUM_ENG-1:0]               i_tap_rready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_rid,
    input logic [NUM_ENG-1:0]               i_tap_rlast,
    input logic [NUM_ENG-1:0][         1:0] i_tap_rresp,
    input logic [NUM_ENG-1:0]               i_tap_bvalid,
    input logic [NUM_ENG-1:0]               i_tap_bready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_bid,
    input logic [NUM_ENG-1:0][         1:0] i_tap_bresp,

    // parity flags
    input logic [NUM_PAR-1:0] i_par_err,

    // done reports taken by the table
    input logic [NUM_DE-1:0]            i_edone_valid,
    input logic [NUM_DE-1:0]            i_edone_ready,
    input logic [NUM_DE-1:0][TAG_W-1:0] i_edone_tag,
    input logic [NUM_DE-1:0][GEN_W-1:0] i_edone_gen,
    input logic [NUM_DE-1:0]            i_edone_err,

    // watchdog inputs
    input logic [NUM_ENG-1:0] i_eng_busy,
    input logic [NUM_ENG-1:0] i_eng_progress,
    input logic [  NUM_Q-1:0] i_q_wdg_live,
    input logic               i_q_cpl_valid,
    input logic [  QID_W-1:0] i_q_cpl_sqid,

    // protocol events
    input logic             i_evt_ins_fence_valid,
    input logic [QID_W-1:0] i_evt_ins_fence_sqid,
    input logic             i_evt_bind_valid,
    input logic [TAG_W-1:0] i_evt_bind_tag,
    input logic [GEN_W-1:0] i_evt_bind_gen,
    input logic [ DE_W-1:0] i_evt_bind_de,
    input logic             i_evt_done_busy_valid,
    input logic             i_evt_done_busy_pend,
    input logic [ DE_W-1:0] i_evt_done_busy_de,
    input logic [TAG_W-1:0] i_evt_done_busy_tag,
    input logic [GEN_W-1:0] i_evt_done_busy_gen,
    input logic             i_evt_qsc_timeout_valid,
    input logic [ENG_W-1:0] i_evt_qsc_timeout_eng,

    // firmware settings
    input severity_e [NUM_CLASS-1:0] i_severity,
    input logic      [TIMEOUT_W-1:0] i_eng_wdg_timeout,
    input logic      [TIMEOUT_W-1:0] i_q_wdg_timeout,
    input logic                      i_ctrl_clear,

    // controller-fatal
    output logic o_fatal,
    output logic o_fatal_raised,

    // command aborts to the table
    output logic               o_abt_valid,
    input  logic               i_abt_ready,
    output logic   [TAG_W-1:0] o_abt_tag,
    output logic   [GEN_W-1:0] o_abt_gen,
    output cause_e             o_abt_cause,

    // ports held while an abort they fed waits
    output logic [NUM_DE-1:0] o_edone_hold,
    output logic              o_desc_hold,

    // queue faults to teardown
    output logic [NUM_Q-1:0] o_qfault_pend,
    input  logic             i_qfault_take,
    input  logic [QID_W-1:0] i_qfault_qid,

    // containment and function events
    input  logic [NUM_Q-1:0] i_contain_mask,
    output logic             o_fevt_valid,
    input  logic             i_fevt_ready,
    output logic [QID_W-1:0] o_fevt_qid,

    // event stream
    output logic                 o_evs_valid,
    output ev_class_e            o_evs_class,
    output severity_e            o_evs_sev,
    output logic                 o_evs_func,
    output logic [          4:0] o_evs_src,
    output logic                 o_evs_qid_valid,
    output logic [    QID_W-1:0] o_evs_qid,
    output logic                 o_evs_tag_valid,
    output logic [    TAG_W-1:0] o_evs_tag,

    // log
    input  logic [LOG_PTR_W-1:0] i_log_raddr,
    output logic [         63:0] o_log_rdata,
    output logic [  LOG_PTR_W:0] o_log_wptr,
    output logic [    CNT_W-1:0] o_log_lost_count,
    output logic [    CNT_W-1:0] o_evt_count,
    output logic                 o_evt_logged
);

  // log entry fields above the time stamp
  localparam int SOURCE_W = 5;
  localparam int ID_W = 12;
  localparam int RECORD_W = ID_W + 1 + SOURCE_W + 2 + 4;
  localparam logic [SOURCE_W-1:0] SOURCE_NONE = '1;
  localparam logic ID_TAG = 1'b0;
  localparam logic ID_QID = 1'b1;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // event channels, each raises at most one event per cycle
  localparam int CHANNEL_TAP_R = 0;
  localparam int CHANNEL_TAP_B = CHANNEL_TAP_R + NUM_ENG;
  localparam int CHANNEL_PARITY = CHANNEL_TAP_B + NUM_ENG;
  localparam int CHANNEL_ENG_WDG = CHANNEL_PARITY + NUM_PAR;
  localparam int CHANNEL_DONE_ERR = CHANNEL_ENG_WDG + NUM_ENG;
  localparam int CHANNEL_Q_WDG = CHANNEL_DONE_ERR + NUM_DE;
  localparam int CHANNEL_INSERT = CHANNEL_Q_WDG + 1;
  localparam int CHANNEL_DONE_BUSY = CHANNEL_INSERT + 1;
  localparam int CHANNEL_BIND = CHANNEL_DONE_BUSY + 1;
  localparam int CHANNEL_QSC = CHANNEL_BIND + 1;
  localparam int CHANNEL_LOST = CHANNEL_QSC + 1;
  localparam int NUM_CHANNEL = CHANNEL_LOST + 1;
  localparam int CHANNEL_COUNT_W = $clog2(NUM_CHANNEL + 1);

  // queue fault inputs
  localparam int QFAULT_FETCH_R = 0;
  localparam int QFAULT_FETCH_B = 1;
  localparam int QFAULT_Q_WDG = 2;
  localparam int QFAULT_INSERT = 3;
  localparam int NUM_QFAULT = 4;

  // tap channels that can be contained: R and B of the CQ post and MSI-X engines
  localparam int FN_CQP_R = 0;
  localparam int FN_CQP_B = 1;
  localparam int FN_MSIX_R = 2;
  localparam int FN_MSIX_B = 3;
  localparam int NUM_FN = 4;

  // abort inputs: one per data engine, then the two protocol events
  localparam int ABORT_DONE_BUSY = NUM_DE;
  localparam int ABORT_BIND = NUM_DE + 1;
  localparam int NUM_ABORT = NUM_DE + 2;

  if (AXI_ID_W > ID_W || ENG_W > SOURCE_W) begin : g_size_check
    $error("sqs_evt: AXI IDs or engine numbers do not fit the log entry");
  end

  // parity flags are numbered as the log sources
  if (PAR_CP != NUM_ENG || PAR_PCIE != NUM_ENG + 1) begin : g_parity_check
    $error("sqs_evt: parity flags are not numbered as log sources");
  end

  typedef struct packed {
    logic                raised;
    logic [ID_W-1:0]     id;
    logic                id_kind;
    logic [SOURCE_W-1:0] source;
    severity_e           severity;
    ev_class_e           ev_class;
  } evt_t;

  // severity promotion
  function automatic severity_e promote(input severity_e base, input logic tag_known,
                                        input logic sq_known);
    severity_e level;
    level = base;
    if (level == SEV_COMMAND && !tag_known) begin
      level = SEV_QUEUE;
    end
    if (level == SEV_QUEUE && !sq_known) begin
      level = SEV_FATAL;
    end
    return level;
  endfunction

  // containment applies to classes whose severity is command or queue
  function automatic logic containable(input severity_e base);
    return base == SEV_COMMAND || base == SEV_QUEUE;
  endfunction

  function automatic logic io_queue(input int unsigned qid);
    return qid != 0 && qid <= NUM_IOQ;
  endfunction

  function automatic logic [SOURCE_W-1:0] data_engine_source(input logic [DE_W-1:0] de);
    return SOURCE_W'(ENG_RD0) + SOURCE_W'(de);
  endfunction

  // tap capture
  logic [        NUM_ENG-1:0]               r_beat;
  logic [        NUM_ENG-1:0]               r_end;
  logic [        NUM_ENG-1:0]               r_error;
  logic [        NUM_ENG-1:0]               r_decerr;
  logic [        NUM_ENG-1:0]               b_beat;
  logic [        NUM_ENG-1:0]               burst_error_r;
  logic [        NUM_ENG-1:0]               burst_decerr_r;
  logic [        NUM_ENG-1:0]               tap_r_raised_r;
  logic [        NUM_ENG-1:0]               tap_r_decerr_r;
  logic [        NUM_ENG-1:0][AXI_ID_W-1:0] tap_r_id_r;
  logic [        NUM_ENG-1:0]               tap_b_raised_r;
  logic [        NUM_ENG-1:0]               tap_b_decerr_r;
  logic [        NUM_ENG-1:0][AXI_ID_W-1:0] tap_b_id_r;

  // containment
  logic [         NUM_FN-1:0]               fn_tap_take;
  logic [         NUM_FN-1:0][AXI_ID_W-1:0] fn_tap_id;
  logic [         NUM_FN-1:0]               fn_contain;
  logic [         NUM_FN-1:0]               fn_func;
  logic [         NUM_FN-1:0]               fevt_valid;
  logic [         NUM_FN-1:0][   QID_W-1:0] fevt_qid;
  logic                                     log_write_valid;
  logic [       RECORD_W-1:0]               log_write_record;

  // other sources
  logic [        NUM_PAR-1:0]               parity_last_r;
  logic [        NUM_PAR-1:0]               parity_raised_r;
  logic [        NUM_ENG-1:0]               eng_wdg_raised;
  logic [         NUM_DE-1:0]               done_err;
  logic [         NUM_DE-1:0]               done_err_raised_r;
  logic [         NUM_DE-1:0][   TAG_W-1:0] done_err_tag_r;
  logic [         NUM_DE-1:0][   GEN_W-1:0] done_err_gen_r;
  logic                                     q_wdg_raised;
  logic [          QID_W-1:0]               q_wdg_sqid;
  logic                                     insert_raised_r;
  logic [          QID_W-1:0]               insert_sqid_r;
  logic                                     done_busy_raised_r;
  logic [           DE_W-1:0]               done_busy_de_r;
  logic [          TAG_W-1:0]               done_busy_tag_r;
  logic [          GEN_W-1:0]               done_busy_gen_r;
  logic                                     bind_raised_r;
  logic [           DE_W-1:0]               bind_de_r;
  logic [          TAG_W-1:0]               bind_tag_r;
  logic [          GEN_W-1:0]               bind_gen_r;
  logic                                     qsc_raised_r;
  logic [          ENG_W-1:0]               qsc_eng_r;
  logic                                     lost_action;
  logic                                     lost_raised_r;

  // engine watchdog settings
  logic                                     eng_wdg_on_r;
  logic [      TIMEOUT_W-1:0]               eng_wdg_last_r;

  // classified events
  evt_t [    NUM_CHANNEL-1:0]               evt;
  logic [    NUM_CHANNEL-1:0]               raised;
  logic [    NUM_CHANNEL-1:0][RECORD_W-1:0] record;

  // actions
  logic                                     fatal_hit;
  logic                                     fatal_r;
  logic                                     fatal_raised_r;
  logic [     NUM_QFAULT-1:0]               qfault_valid;
  logic [     NUM_QFAULT-1:0][   QID_W-1:0] qfault_sqid;
  logic [          NUM_Q-1:0]               qfault_pend_r;
  logic [          NUM_Q-1:0]               qfault_pend_nxt;
  logic [      NUM_ABORT-1:0]               abort_valid;
  logic [      NUM_ABORT-1:0][   TAG_W-1:0] abort_tag;
  logic [      NUM_ABORT-1:0][   GEN_W-1:0] abort_gen;
  logic [      NUM_ABORT-1:0]               abort_pend;
  logic                                     busy_hold;

  // event counter
  logic [CHANNEL_COUNT_W-1:0]               raised_count;
  logic [CHANNEL_COUNT_W-1:0]               raised_count_r;
  logic [          CNT_W-1:0]               evt_count_r;

  // axi taps
  // r beats of different bursts never interleave on one port, so one pair of
  // error flags per engine covers the burst in progress.
  always_comb begin
    for (int eng = 0; eng < NUM_ENG; eng++) begin
      r_beat[eng]   = i_tap_rvalid[eng] && i_tap_rready[eng];
      r_end[eng]    = r_beat[eng] && i_tap_rlast[eng];
      r_error[eng]  = burst_error_r[eng] || i_tap_rresp[eng][1];
      r_decerr[eng] = burst_decerr_r[eng] || i_tap_rresp[eng] == RESP_DECERR;
      b_beat[eng]   = i_tap_bvalid[eng] && i_tap_bready[eng];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_error_r  <= '0;
      burst_decerr_r <= '0;
      tap_r_raised_r <= '0;
      tap_b_raised_r <= '0;
    end else begin
      for (int eng = 0; eng < NUM_ENG; eng++) begin
        if (r_beat[eng]) begin
          burst_error_r[eng]  <= r_error[eng] && !i_tap_rlast[eng];
          burst_decerr_r[eng] <= r_decerr[eng] && !i_tap_rlast[eng];
        end
        tap_r_raised_r[eng] <= r_end[eng] && r_error[eng];
        tap_b_raised_r[eng] <= b_beat[eng] && i_tap_bresp[eng][1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int eng = 0; eng < NUM_ENG; eng++) begin
      if (r_end[eng]) begin
        tap_r_decerr_r[eng] <= r_decerr[eng];
        tap_r_id_r[eng]     <= i_tap_rid[eng];
      end
      if (b_beat[eng]) begin
        tap_b_decerr_r[eng] <= i_tap_bresp[eng] == RESP_DECERR;
        tap_b_id_r[eng]     <= i_tap_bid[eng];
      end
    end
  end

  // parity rising edges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_last_r   <= '0;
      parity_raised_r <= '0;
    end else begin
      parity_last_r   <= i_par_err;
      parity_raised_r <= i_par_err & ~parity_last_r;
    end
  end

  // engine watchdogs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_wdg_on_r   <= 1'b0;
      eng_wdg_last_r <= '0;
    end else begin
      eng_wdg_on_r   <= i_eng_wdg_timeout != '0;
      eng_wdg_last_r <= i_eng_wdg_timeout - 1'b1;
    end
  end

  for (genvar eng = 0; eng < NUM_ENG; eng++) begin : g_eng_wdg
    logic                 stalled;
    logic                 expired;
    logic                 fired_r;
    logic                 raised_r;
    logic [TIMEOUT_W-1:0] stall_count_r;

    assign stalled = eng_wdg_on_r && i_eng_busy[eng] && !i_eng_progress[eng];
    assign expired = stall_count_r >= eng_wdg_last_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stall_count_r <= '0;
        fired_r       <= 1'b0;
        raised_r      <= 1'b0;
      end else begin
        if (!stalled) begin
          stall_count_r <= '0;
          fired_r       <= 1'b0;
        end else if (!fired_r) begin
          stall_count_r <= stall_count_r + 1'b1;
          fired_r       <= expired;
        end
        raised_r <= stalled && !fired_r && expired;
      end
    end

    assign eng_wdg_raised[eng] = raised_r;
  end

  // queue watchdog
  sqs_evt_qwdg u_qwdg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (i_q_wdg_live),
      .i_cpl_valid(i_q_cpl_valid),
      .i_cpl_sqid (i_q_cpl_sqid),
      .i_timeout  (i_q_wdg_timeout),
      .o_evt_valid(q_wdg_raised),
      .o_evt_sqid (q_wdg_sqid)
  );

  // done reports with an error
  assign done_err = i_edone_valid & i_edone_ready & i_edone_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_err_raised_r  <= '0;
      insert_raised_r    <= 1'b0;
      done_busy_raised_r <= 1'b0;
      bind_raised_r      <= 1'b0;
      qsc_raised_r       <= 1'b0;
      lost_raised_r      <= 1'b0;
    end else begin
      done_err_raised_r  <= done_err;
      insert_raised_r    <= i_evt_ins_fence_valid;
      done_busy_raised_r <= i_evt_done_busy_valid;
      bind_raised_r      <= i_evt_bind_valid;
      qsc_raised_r       <= i_evt_qsc_timeout_valid;
      lost_raised_r      <= lost_action;
    end
  end

  // protocol and timeout events
  always_ff @(posedge i_clk) begin
    for (int de = 0; de < NUM_DE; de++) begin
      if (done_err[de]) begin
        done_err_tag_r[de] <= i_edone_tag[de];
        done_err_gen_r[de] <= i_edone_gen[de];
      end
    end
    if (i_evt_ins_fence_valid) begin
      insert_sqid_r <= i_evt_ins_fence_sqid;
    end
    if (i_evt_done_busy_valid) begin
      done_busy_de_r  <= i_evt_done_busy_de;
      done_busy_tag_r <= i_evt_done_busy_tag;
      done_busy_gen_r <= i_evt_done_busy_gen;
    end
    if (i_evt_bind_valid) begin
      bind_de_r  <= i_evt_bind_de;
      bind_tag_r <= i_evt_bind_tag;
      bind_gen_r <= i_evt_bind_gen;
    end
    if (i_evt_qsc_timeout_valid) begin
      qsc_eng_r <= i_evt_qsc_timeout_eng;
    end
  end

  // classification
  always_comb begin
    evt = '0;

    for (int eng = 0; eng < NUM_ENG; eng++) begin
      evt[CHANNEL_TAP_R+eng].raised = tap_r_raised_r[eng];
      evt[CHANNEL_TAP_R+eng].ev_class = tap_r_decerr_r[eng] ? EV_DECERR : EV_SLVERR;
      evt[CHANNEL_TAP_R+eng].id[AXI_ID_W-1:0] = tap_r_id_r[eng];
      evt[CHANNEL_TAP_B+eng].raised = tap_b_raised_r[eng];
      evt[CHANNEL_TAP_B+eng].ev_class = tap_b_decerr_r[eng] ? EV_DECERR : EV_SLVERR;
      evt[CHANNEL_TAP_B+eng].id[AXI_ID_W-1:0] = tap_b_id_r[eng];
    end

    for (int dir = 0; dir < 2; dir++) begin
      for (int eng = 0; eng < NUM_ENG; eng++) begin
        int channel;
        severity_e base;
        channel = (dir == 0 ? CHANNEL_TAP_R : CHANNEL_TAP_B) + eng;
        base = i_severity[evt[channel].ev_class];
        evt[channel].source = SOURCE_W'(eng);
        if (eng == ENG_FETCH) begin
          evt[channel].id_kind  = ID_QID;
          evt[channel].severity = promote(base, 1'b0, io_queue(32'(evt[channel].id)));
        end else if (eng == ENG_CQP || eng == ENG_MSIX) begin
          // An event on a contained queue's CQ that only its missing SQ would
          // make controller-fatal stops at severity queue, as a function event.
          logic [1:0] fn;
          if (eng == ENG_MSIX) begin
            fn = (dir == 0) ? 2'(FN_MSIX_R) : 2'(FN_MSIX_B);
          end else begin
            fn = (dir == 0) ? 2'(FN_CQP_R) : 2'(FN_CQP_B);
          end
          if (fn_func[fn]) begin
            evt[channel].id_kind  = ID_QID;
            evt[channel].severity = SEV_QUEUE;
          end else if (eng == ENG_CQP) begin
            evt[channel].id_kind  = ID_QID;
            evt[channel].severity = promote(base, 1'b0, 1'b0);
          end else begin
            evt[channel].id       = '0;
            evt[channel].severity = promote(base, 1'b0, 1'b0);
          end
        end else begin
          // the abort of a data command comes from its done report, which
          // carries the generation, so the tap event of a command only logs.
          evt[channel].id_kind  = ID_TAG;
          evt[channel].severity = promote(base == SEV_COMMAND ? SEV_LOG : base, 1'b0, 1'b0);
        end
      end
    end

    for (int index = 0; index < NUM_PAR; index++) begin
      evt[CHANNEL_PARITY+index].raised   = parity_raised_r[index];
      evt[CHANNEL_PARITY+index].ev_class = EV_PARITY;
      evt[CHANNEL_PARITY+index].severity = promote(i_severity[EV_PARITY], 1'b0, 1'b0);
      evt[CHANNEL_PARITY+index].source   = SOURCE_W'(index);
    end

    for (int eng = 0; eng < NUM_ENG; eng++) begin
      evt[CHANNEL_ENG_WDG+eng].raised   = eng_wdg_raised[eng];
      evt[CHANNEL_ENG_WDG+eng].ev_class = EV_ENG_WDG;
      evt[CHANNEL_ENG_WDG+eng].severity = promote(i_severity[EV_ENG_WDG], 1'b0, 1'b0);
      evt[CHANNEL_ENG_WDG+eng].source   = SOURCE_W'(eng);
    end

    for (int de = 0; de < NUM_DE; de++) begin
      evt[CHANNEL_DONE_ERR+de].raised = done_err_raised_r[de];
      evt[CHANNEL_DONE_ERR+de].ev_class = EV_DONE_ERR;
      evt[CHANNEL_DONE_ERR+de].severity = promote(i_severity[EV_DONE_ERR], 1'b1, 1'b0);
      evt[CHANNEL_DONE_ERR+de].source = data_engine_source(DE_W'(de));
      evt[CHANNEL_DONE_ERR+de].id_kind = ID_TAG;
      evt[CHANNEL_DONE_ERR+de].id[TAG_W-1:0] = done_err_tag_r[de];
    end

    evt[CHANNEL_Q_WDG].raised = q_wdg_raised;
    evt[CHANNEL_Q_WDG].ev_class = EV_Q_WDG;
    evt[CHANNEL_Q_WDG].severity = promote(i_severity[EV_Q_WDG], 1'b0, io_queue(32'(q_wdg_sqid)));
    evt[CHANNEL_Q_WDG].source = SOURCE_NONE;
    evt[CHANNEL_Q_WDG].id_kind = ID_QID;
    evt[CHANNEL_Q_WDG].id[QID_W-1:0] = q_wdg_sqid;

    evt[CHANNEL_INSERT].raised = insert_raised_r;
    evt[CHANNEL_INSERT].ev_class = EV_PROTO_INSERT;
    evt[CHANNEL_INSERT].severity =
        promote(i_severity[EV_PROTO_INSERT], 1'b0, io_queue(32'(insert_sqid_r)));
    evt[CHANNEL_INSERT].source = SOURCE_W'(ENG_FETCH);
    evt[CHANNEL_INSERT].id_kind = ID_QID;
    evt[CHANNEL_INSERT].id[QID_W-1:0] = insert_sqid_r;

    evt[CHANNEL_DONE_BUSY].raised = done_busy_raised_r;
    evt[CHANNEL_DONE_BUSY].ev_class = EV_PROTO_DONE;
    evt[CHANNEL_DONE_BUSY].severity = promote(i_severity[EV_PROTO_DONE], 1'b1, 1'b0);
    evt[CHANNEL_DONE_BUSY].source = data_engine_source(done_busy_de_r);
    evt[CHANNEL_DONE_BUSY].id_kind = ID_TAG;
    evt[CHANNEL_DONE_BUSY].id[TAG_W-1:0] = done_busy_tag_r;

    evt[CHANNEL_BIND].raised = bind_raised_r;
    evt[CHANNEL_BIND].ev_class = EV_PROTO_BIND;
    evt[CHANNEL_BIND].severity = promote(i_severity[EV_PROTO_BIND], 1'b1, 1'b0);
    evt[CHANNEL_BIND].source = data_engine_source(bind_de_r);
    evt[CHANNEL_BIND].id_kind = ID_TAG;
    evt[CHANNEL_BIND].id[TAG_W-1:0] = bind_tag_r;

    evt[CHANNEL_QSC].raised = qsc_raised_r;
    evt[CHANNEL_QSC].ev_class = EV_QSC_TIMEOUT;
    evt[CHANNEL_QSC].severity = SEV_FATAL;
    evt[CHANNEL_QSC].source[ENG_W-1:0] = qsc_eng_r;

    evt[CHANNEL_LOST].raised = lost_raised_r;
    evt[CHANNEL_LOST].ev_class = EV_LOST_ACTION;
    evt[CHANNEL_LOST].severity = SEV_FATAL;
    evt[CHANNEL_LOST].source = SOURCE_NONE;
  end

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNEL; channel++) begin
      raised[channel] = evt[channel].raised;
      record[channel] = {
        evt[channel].id,
        evt[channel].id_kind,
        evt[channel].source,
        evt[channel].severity,
        evt[channel].ev_class
      };
    end
  end

  // controller-fatal
  always_comb begin
    fatal_hit = 1'b0;
    for (int channel = 0; channel < NUM_CHANNEL; channel++) begin
      fatal_hit |= evt[channel].raised && evt[channel].severity == SEV_FATAL;
    end
  end

  // a fatal event in the cycle of a clear is kept, so that it is never lost.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r        <= 1'b0;
      fatal_raised_r <= 1'b0;
    end else begin
      fatal_r        <= (fatal_r && !i_ctrl_clear) || fatal_hit;
      fatal_raised_r <= fatal_hit;
    end
  end

  // queue faults
  always_comb begin
    qfault_valid[QFAULT_FETCH_R] = evt[CHANNEL_TAP_R+ENG_FETCH].raised
        && evt[CHANNEL_TAP_R+ENG_FETCH].severity == SEV_QUEUE;
    qfault_sqid[QFAULT_FETCH_R] = tap_r_id_r[ENG_FETCH][QID_W-1:0];
    qfault_valid[QFAULT_FETCH_B] = evt[CHANNEL_TAP_B+ENG_FETCH].raised
        && evt[CHANNEL_TAP_B+ENG_FETCH].severity == SEV_QUEUE;
    qfault_sqid[QFAULT_FETCH_B] = tap_b_id_r[ENG_FETCH][QID_W-1:0];
    qfault_valid[QFAULT_Q_WDG] = evt[CHANNEL_Q_WDG].raised
        && evt[CHANNEL_Q_WDG].severity == SEV_QUEUE;
    qfault_sqid[QFAULT_Q_WDG] = q_wdg_sqid;
    qfault_valid[QFAULT_INSERT] = evt[CHANNEL_INSERT].raised
        && evt[CHANNEL_INSERT].severity == SEV_QUEUE;
    qfault_sqid[QFAULT_INSERT] = insert_sqid_r;
  end

  // a take in the same cycle as a new event on its queue clears the bit,
  // because the teardown it starts covers that event too.
  always_comb begin
    for (int queue = 0; queue < NUM_Q; queue++) begin
      logic set;
      logic take;
      set = 1'b0;
      for (int input_index = 0; input_index < NUM_QFAULT; input_index++) begin
        set |= qfault_valid[input_index] && qfault_sqid[input_index] == QID_W'(queue);
      end
      take = i_qfault_take && i_qfault_qid == QID_W'(queue);
      qfault_pend_nxt[queue] = !i_ctrl_clear && !take && (qfault_pend_r[queue] || set);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qfault_pend_r <= '0;
    end else begin
      qfault_pend_r <= qfault_pend_nxt;
    end
  end

  // command aborts
  always_comb begin
    for (int de = 0; de < NUM_DE; de++) begin
      abort_valid[de] = evt[CHANNEL_DONE_ERR+de].raised
          && evt[CHANNEL_DONE_ERR+de].severity == SEV_COMMAND;
      abort_tag[de] = done_err_tag_r[de];
      abort_gen[de] = done_err_gen_r[de];
    end
    abort_valid[ABORT_DONE_BUSY] = evt[CHANNEL_DONE_BUSY].raised
        && evt[CHANNEL_DONE_BUSY].severity == SEV_COMMAND;
    abort_tag[ABORT_DONE_BUSY] = done_busy_tag_r;
    abort_gen[ABORT_DONE_BUSY] = done_busy_gen_r;
    abort_valid[ABORT_BIND] = evt[CHANNEL_BIND].raised && evt[CHANNEL_BIND].severity == SEV_COMMAND;
    abort_tag[ABORT_BIND] = bind_tag_r;
    abort_gen[ABORT_BIND] = bind_gen_r;
  end

  sqs_evt_abt #(
      .NUM_IN(NUM_ABORT)
  ) u_abt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_ctrl_clear),
      .i_valid    (abort_valid),
      .i_tag      (abort_tag),
      .i_gen      (abort_gen),
      .o_lost     (lost_action),
      .o_pend     (abort_pend),
      .o_abt_valid(o_abt_valid),
      .i_abt_ready(i_abt_ready),
      .o_abt_tag  (o_abt_tag),
      .o_abt_gen  (o_abt_gen)
  );

  // port holds
  // The done-busy and descriptor checks answer a cycle after their request is
  // taken, so their holds start a cycle later than an engine's own. The one
  // request that slips through may still be lost, which the ports then show.
  assign busy_hold = (i_severity[EV_PROTO_DONE] == SEV_COMMAND
      && (i_evt_done_busy_pend || i_evt_done_busy_valid))
      || abort_valid[ABORT_DONE_BUSY] || abort_pend[ABORT_DONE_BUSY];

  always_comb begin
    for (int de = 0; de < NUM_DE; de++) begin
      o_edone_hold[de] = abort_valid[de] || abort_pend[de] || busy_hold;
    end
  end

  assign o_desc_hold = (i_severity[EV_PROTO_BIND] == SEV_COMMAND && i_evt_bind_valid)
      || abort_valid[ABORT_BIND] || abort_pend[ABORT_BIND];

  // containment and function events: the R and B channels of the CQ post and
  // MSI-X taps, contained by the mask bit taken at their handshake
  always_comb begin
    for (int fn = 0; fn < NUM_FN; fn++) begin
      int eng;
      logic is_b;
      ev_class_e ev_class;
      eng = (fn == FN_MSIX_R || fn == FN_MSIX_B) ? ENG_MSIX : ENG_CQP;
      is_b = fn == FN_CQP_B || fn == FN_MSIX_B;
      fn_tap_take[fn] = is_b ? b_beat[eng] : r_end[eng];
      fn_tap_id[fn] = is_b ? i_tap_bid[eng] : i_tap_rid[eng];
      ev_class = (is_b ? tap_b_decerr_r[eng] : tap_r_decerr_r[eng]) ? EV_DECERR : EV_SLVERR;
      fn_func[fn] = fn_contain[fn] && containable(i_severity[ev_class]);
      fevt_valid[fn] = (is_b ? tap_b_raised_r[eng] : tap_r_raised_r[eng]) && fn_func[fn];
      fevt_qid[fn] = is_b ? tap_b_id_r[eng][QID_W-1:0] : tap_r_id_r[eng][QID_W-1:0];
    end
  end

  sqs_evt_fn #(
      .NUM_IN  (NUM_FN),
      .ID_W    (ID_W),
      .SOURCE_W(SOURCE_W)
  ) u_fn (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_ctrl_clear),
      .i_contain_mask (i_contain_mask),
      .i_tap_take     (fn_tap_take),
      .i_tap_id       (fn_tap_id),
      .o_tap_contain  (fn_contain),
      .i_fevt_valid   (fevt_valid),
      .i_fevt_qid     (fevt_qid),
      .o_fevt_valid   (o_fevt_valid),
      .i_fevt_ready   (i_fevt_ready),
      .o_fevt_qid     (o_fevt_qid),
      .i_log_valid    (log_write_valid),
      .i_log_record   (log_write_record),
      .o_evs_valid    (o_evs_valid),
      .o_evs_class    (o_evs_class),
      .o_evs_sev      (o_evs_sev),
      .o_evs_func     (o_evs_func),
      .o_evs_src      (o_evs_src),
      .o_evs_qid_valid(o_evs_qid_valid),
      .o_evs_qid      (o_evs_qid),
      .o_evs_tag_valid(o_evs_tag_valid),
      .o_evs_tag      (o_evs_tag)
  );

  // log
  sqs_evt_log #(
      .NUM_IN  (NUM_CHANNEL),
      .RECORD_W(RECORD_W)
  ) u_log (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (raised),
      .i_record    (record),
      .i_raddr     (i_log_raddr),
      .o_rdata     (o_log_rdata),
      .o_wptr      (o_log_wptr),
      .o_lost_count(o_log_lost_count),
      .o_logged    (o_evt_logged),
      .o_wr_record (log_write_record)
  );

  assign log_write_valid = o_evt_logged;

  // events raised
  always_comb begin
    raised_count = '0;
    for (int channel = 0; channel < NUM_CHANNEL; channel++) begin
      raised_count += CHANNEL_COUNT_W'(raised[channel]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raised_count_r <= '0;
      evt_count_r    <= '0;
    end else begin
      raised_count_r <= raised_count;
      evt_count_r    <= evt_count_r + CNT_W'(raised_count_r);
    end
  end

  assign o_fatal        = fatal_r;
  assign o_fatal_raised = fatal_raised_r;
  assign o_qfault_pend  = qfault_pend_r;
  assign o_abt_cause    = CAUSE_DATA_ERR;
  assign o_evt_count    = evt_count_r;

`ifndef SYNTHESIS
  logic [QID_W-1:0] qfault_take_qid_q;

  always_ff @(posedge i_clk) begin
    qfault_take_qid_q <= i_qfault_qid;
  end

  a_fatal_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fatal && !i_ctrl_clear |=> o_fatal);
  a_fatal_in_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fatal_hit |=> o_fatal);
  a_no_admin_qfault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_qfault_pend[0]);
  a_qfault_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qfault_take |-> int'(i_qfault_qid) < NUM_Q && o_qfault_pend[i_qfault_qid]);
  a_no_done_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_edone_valid & i_edone_ready & (abort_valid[NUM_DE-1:0] | abort_pend[NUM_DE-1:0])) == '0);
  a_lost_is_fatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_action |-> ##2 o_fatal);
  a_qsc_timeout_is_fatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_qsc_timeout_valid |-> ##2 o_fatal);
  a_qfault_take_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qfault_take && int'(i_qfault_qid) < NUM_Q |=> !qfault_pend_r[qfault_take_qid_q]);
  a_tap_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(r_end));
  a_tap_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(b_beat));
`endif

endmodule
