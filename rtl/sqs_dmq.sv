module sqs_dmq
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic [NUM_ENG-1:0] o_qsc_req,
    input  logic [NUM_ENG-1:0] i_qsc_ack,
    output logic [NUM_ENG-1:0] o_erst_req,
    input  logic [NUM_ENG-1:0] i_erst_done,

    input logic [NUM_ENG-1:0]               i_tap_arvalid,
    input logic [NUM_ENG-1:0]               i_tap_arready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_arid,
    input logic [NUM_ENG-1:0]               i_tap_rvalid,
    input logic [NUM_ENG-1:0]               i_tap_rready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_rid,
    input logic [NUM_ENG-1:0]               i_tap_rlast,
    input logic [NUM_ENG-1:0]               i_tap_awvalid,
    input logic [NUM_ENG-1:0]               i_tap_awready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_awid,
    input logic [NUM_ENG-1:0]               i_tap_wvalid,
    input logic [NUM_ENG-1:0]               i_tap_wready,
    input logic [NUM_ENG-1:0]               i_tap_wlast,
    input logic [NUM_ENG-1:0]               i_tap_bvalid,
    input logic [NUM_ENG-1:0]               i_tap_bready,
    input logic [NUM_ENG-1:0][AXI_ID_W-1:0] i_tap_bid,

    input logic [NUM_DE-1:0]            i_edone_valid,
    input logic [NUM_DE-1:0]            i_edone_ready,
    input logic [NUM_DE-1:0][TAG_W-1:0] i_edone_tag,
    input logic [NUM_DE-1:0][GEN_W-1:0] i_edone_gen,

    input  logic i_quiesce_all,
    input  logic i_resetting,
    input  logic i_reset_seq,
    input  logic i_fatal,
    output logic o_reset_seq_done,
    output logic o_all_drained,

    input  logic              i_eng_rst_valid,
    output logic              o_eng_rst_ready,
    input  logic [  DE_W-1:0] i_eng_rst_de,
    output logic              o_eng_rst_done,
    output logic [NUM_DE-1:0] o_de_hold,

    input  logic [TIMEOUT_W-1:0] i_qsc_timeout,
    output logic [  NUM_ENG-1:0] o_eng_busy,
    output logic [  NUM_ENG-1:0] o_eng_progress,

    output logic             o_evt_qsc_timeout_valid,
    output logic [ENG_W-1:0] o_evt_qsc_timeout_eng,
    output logic             o_evt_done_busy_valid,
    output logic             o_evt_done_busy_pend,
    output logic [ DE_W-1:0] o_evt_done_busy_de,
    output logic [TAG_W-1:0] o_evt_done_busy_tag,
    output logic [GEN_W-1:0] o_evt_done_busy_gen
);

  localparam int NUM_STAGES = 5;
  localparam int TIMER_HALF = TIMEOUT_W / 2;
  localparam int STAGE_W = 3;
  localparam logic [STAGE_W-1:0] STAGE_LAST = STAGE_W'(NUM_STAGES - 1);
  localparam logic [ENG_W-1:0] FIRST_DE_ENG = ENG_W'(ENG_RD0);

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_DRAIN = 2'd1,
    SEQ_RESET = 2'd2,
    SEQ_HOLD  = 2'd3
  } seq_state_e;

  typedef enum logic [1:0] {
    ONE_IDLE    = 2'd0,
    ONE_DRAIN   = 2'd1,
    ONE_RESET   = 2'd2,
    ONE_RELEASE = 2'd3
  } one_state_e;

  // engines of each reset stage: fetch, read, write, cq post, msi-x
  function automatic logic [NUM_ENG-1:0] stage_mask(logic [STAGE_W-1:0] stage);
    logic [NUM_ENG-1:0] mask;
    mask = '0;
    case (stage)
      3'd0: mask[ENG_FETCH] = 1'b1;
      3'd1: for (int e = ENG_RD0; e < ENG_RD0 + NUM_DMA; e++) mask[e] = 1'b1;
      3'd2: for (int e = ENG_WR0; e < ENG_WR0 + NUM_DMA; e++) mask[e] = 1'b1;
      3'd3: mask[ENG_CQP] = 1'b1;
      default: mask[ENG_MSIX] = 1'b1;
    endcase
    return mask;
  endfunction

  function automatic logic [ENG_W-1:0] lowest_index(logic [NUM_ENG-1:0] bits);
    logic [ENG_W-1:0] index;
    index = '0;
    for (int e = NUM_ENG - 1; e >= 0; e--) begin
      if (bits[e]) index = ENG_W'(unsigned'(e));
    end
    return index;
  endfunction

  logic       [  NUM_ENG-1:0]            tap_idle;
  logic       [  NUM_ENG-1:0]            tap_busy;
  logic       [   NUM_DE-1:0]            tap_query_busy;
  logic       [  NUM_ENG-1:0]            drained;

  logic       [   NUM_DE-1:0][TAG_W-1:0] edone_tag_r;
  logic       [   NUM_DE-1:0][GEN_W-1:0] edone_gen_r;

  logic                                  quiesce_all_r;
  logic                                  quiesce_rise;
  logic                                  quiesce_fall;

  logic       [TIMEOUT_W-1:0]            timer_r;
  logic       [TIMEOUT_W-1:0]            timer_nxt;
  logic                                  timer_load;
  logic                                  expired;
  logic                                  timer_low_zero;
  logic                                  timer_high_zero;
  logic                                  timed_out_r;
  logic                                  timed_out_nxt;

  seq_state_e                            seq_state_r;
  seq_state_e                            seq_state_nxt;
  logic       [  STAGE_W-1:0]            stage_r;
  logic       [  STAGE_W-1:0]            stage_nxt;
  logic       [  NUM_ENG-1:0]            seq_erst_r;
  logic       [  NUM_ENG-1:0]            seq_erst_nxt;
  logic       [  NUM_ENG-1:0]            stage_engines;
  logic       [  NUM_ENG-1:0]            stage_waiting;
  logic       [  NUM_ENG-1:0]            stage_resettable;
  logic       [  NUM_ENG-1:0]            stage_pending;
  logic                                  stage_idle;
  logic                                  stage_reset_go;
  logic                                  stage_reported;
  logic                                  seq_done_nxt;
  logic                                  fatal_wait_r;
  logic                                  fatal_wait_nxt;

  one_state_e                            one_state_r;
  one_state_e                            one_state_nxt;
  logic       [     DE_W-1:0]            one_de_r;
  logic       [     DE_W-1:0]            one_de_nxt;
  logic       [    ENG_W-1:0]            one_eng;
  logic       [   NUM_DE-1:0]            one_sel;
  logic       [   NUM_DE-1:0]            one_sel_nxt;
  logic                                  engines_held;
  logic                                  one_quiesced;
  logic                                  one_drained;
  logic                                  one_stuck;
  logic                                  one_acked;
  logic                                  one_reset_done;
  logic                                  one_reset_go;
  logic                                  one_take;
  logic                                  one_done_nxt;
  logic       [  NUM_ENG-1:0]            one_qsc;
  logic       [  NUM_ENG-1:0]            one_erst;
  logic       [   NUM_DE-1:0]            de_hold_nxt;

  logic                                  timeout_evt_nxt;
  logic       [    ENG_W-1:0]            timeout_eng_nxt;

  logic       [  NUM_ENG-1:0]            qsc_want;
  logic       [  NUM_ENG-1:0]            qsc_req_nxt;
  logic       [  NUM_ENG-1:0]            qsc_req_r;
  logic       [  NUM_ENG-1:0]            one_erst_r;
  logic       [   NUM_DE-1:0]            de_hold_r;
  logic                                  all_drained_r;
  logic                                  reset_seq_done_r;
  logic                                  eng_rst_done_r;
  logic                                  timeout_evt_r;
  logic       [    ENG_W-1:0]            timeout_eng_r;

  // taps
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_tap
    localparam bit IS_DATA = (e >= ENG_RD0) && (e < ENG_RD0 + NUM_DE);
    logic                query_valid;
    logic [AXI_ID_W-1:0] query_id;

    logic                query_busy;

    if (IS_DATA) begin : g_query
      always_comb begin
        query_id = '0;
        query_id[TAG_W-1:0] = i_edone_tag[e-ENG_RD0];
      end
      assign query_valid = i_edone_valid[e-ENG_RD0] && i_edone_ready[e-ENG_RD0];
      assign tap_query_busy[e-ENG_RD0] = query_busy;
    end else begin : g_no_query
      logic unused_query_busy;
      assign query_valid = 1'b0;
      assign query_id = '0;
      assign unused_query_busy = query_busy;
    end

    sqs_dmq_tap #(
        .TRACK_IDS(IS_DATA)
    ) u_tap (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_arvalid    (i_tap_arvalid[e]),
        .i_arready    (i_tap_arready[e]),
        .i_arid       (i_tap_arid[e]),
        .i_rvalid     (i_tap_rvalid[e]),
        .i_rready     (i_tap_rready[e]),
        .i_rid        (i_tap_rid[e]),
        .i_rlast      (i_tap_rlast[e]),
        .i_awvalid    (i_tap_awvalid[e]),
        .i_awready    (i_tap_awready[e]),
        .i_awid       (i_tap_awid[e]),
        .i_wvalid     (i_tap_wvalid[e]),
        .i_wready     (i_tap_wready[e]),
        .i_wlast      (i_tap_wlast[e]),
        .i_bvalid     (i_tap_bvalid[e]),
        .i_bready     (i_tap_bready[e]),
        .i_bid        (i_tap_bid[e]),
        .i_query_valid(query_valid),
        .i_query_id   (query_id),
        .o_query_busy (query_busy),
        .o_busy       (tap_busy[e]),
        .o_idle       (tap_idle[e]),
        .o_progress   (o_eng_progress[e])
    );
  end

  assign o_eng_busy = tap_busy;
  assign drained = qsc_req_r & i_qsc_ack & tap_idle;

  // done reports, aligned with the tap's answer
  always_ff @(posedge i_clk) begin
    edone_tag_r <= i_edone_tag;
    edone_gen_r <= i_edone_gen;
  end

  // quiesce timer
  assign quiesce_rise = i_quiesce_all && !quiesce_all_r;
  assign quiesce_fall = !i_quiesce_all && quiesce_all_r;
  // The timer counts down in two halves, so that no 32-bit borrow chain
  // has to settle in one cycle. The count is exact.
  assign expired = timer_low_zero && timer_high_zero;
  assign timer_low_zero = timer_r[TIMER_HALF-1:0] == '0;
  assign timer_high_zero = timer_r[TIMEOUT_W-1:TIMER_HALF] == '0;

  always_comb begin
    timer_nxt = timer_r;
    if (timer_load) begin
      timer_nxt = i_qsc_timeout;
    end else if (!timer_low_zero) begin
      timer_nxt[TIMER_HALF-1:0] = timer_r[TIMER_HALF-1:0] - 1'b1;
    end else if (!timer_high_zero) begin
      timer_nxt[TIMER_HALF-1:0] = '1;
      timer_nxt[TIMEOUT_W-1:TIMER_HALF] = timer_r[TIMEOUT_W-1:TIMER_HALF] - 1'b1;
    end
  end

  // controller reset sequence
  assign stage_engines = stage_mask(stage_r);
  assign stage_idle = (stage_engines & ~tap_idle) == '0;

  // An engine left in reset by an abandoned single reset still holds its done,
  // so the drain wait also waits for every done to fall. After a timeout the
  // engines that cannot take a reset request are passed over.
  assign stage_waiting = stage_engines & ~(drained & ~i_erst_done);
  assign stage_resettable = stage_engines & qsc_req_r & ~i_erst_done;
  assign stage_reset_go = (stage_waiting == '0) || (timed_out_r && stage_idle);

  // reset wait, only on the engines whose request rose
  assign stage_pending = stage_engines & seq_erst_r & ~i_erst_done;
  assign stage_reported = (stage_pending == '0) || timed_out_r;

  always_comb begin
    seq_state_nxt = seq_state_r;
    stage_nxt = stage_r;
    seq_erst_nxt = seq_erst_r;
    seq_done_nxt = 1'b0;
    timer_load = quiesce_rise;
    timed_out_nxt = quiesce_rise ? 1'b0 : timed_out_r;
    timeout_evt_nxt = 1'b0;
    timeout_eng_nxt = timeout_eng_r;

    case (seq_state_r)
      SEQ_IDLE: begin
        if (i_reset_seq) begin
          seq_state_nxt = SEQ_DRAIN;
          stage_nxt = '0;
          timer_load = 1'b1;
          timed_out_nxt = 1'b0;
        end
      end

      SEQ_DRAIN: begin
        if (stage_reset_go) begin
          seq_state_nxt = SEQ_RESET;
          seq_erst_nxt = seq_erst_r | stage_resettable;
          timer_load = 1'b1;
          timed_out_nxt = 1'b0;
        end else if (expired && !timed_out_r) begin
          timed_out_nxt   = 1'b1;
          timeout_evt_nxt = 1'b1;
          timeout_eng_nxt = lowest_index(stage_waiting);
        end
      end

      // The last stage ends the sequence only once a timeout event has made
      // the controller fatal, so that CSTS.CFS is set before the end clears it.
      SEQ_RESET: begin
        if (stage_reported) begin
          if (stage_r != STAGE_LAST) begin
            seq_state_nxt = SEQ_DRAIN;
            stage_nxt = stage_r + 1'b1;
            timer_load = 1'b1;
            timed_out_nxt = 1'b0;
          end else if (!fatal_wait_r) begin
            seq_state_nxt = SEQ_HOLD;
            seq_done_nxt  = 1'b1;
          end
        end else if (expired) begin
          timed_out_nxt   = 1'b1;
          timeout_evt_nxt = 1'b1;
          timeout_eng_nxt = lowest_index(stage_pending);
        end
      end

      SEQ_HOLD: ;

      default: ;
    endcase

    // every request falls together once the controller lets go
    if (!i_quiesce_all) begin
      seq_state_nxt = SEQ_IDLE;
      seq_erst_nxt  = '0;
    end

    // single engine reset, frozen while the controller owns the engines
    one_state_nxt = one_state_r;
    one_de_nxt = one_de_r;
    one_done_nxt = 1'b0;

    // Each wait has its own QSC_TIMEOUT count. A wait that runs out raises the
    // event and holds the reset in its phase, because the event is fatal and
    // the controller reset that follows takes over from it.
    if (quiesce_fall) begin
      one_state_nxt = ONE_IDLE;
    end else if (!engines_held && !one_stuck) begin
      case (one_state_r)
        ONE_IDLE: begin
          if (one_take) begin
            one_state_nxt = ONE_DRAIN;
            one_de_nxt = i_eng_rst_de;
          end
        end

        ONE_DRAIN: begin
          if (one_reset_go) begin
            one_state_nxt = ONE_RESET;
          end
        end

        ONE_RESET: begin
          if (one_reset_done) begin
            one_state_nxt = ONE_RELEASE;
          end
        end

        ONE_RELEASE: begin
          if (!one_acked && !one_reset_done) begin
            one_state_nxt = ONE_IDLE;
            one_done_nxt  = 1'b1;
          end
        end

        default: ;
      endcase

      if (one_state_nxt != one_state_r && one_state_nxt != ONE_IDLE) begin
        timer_load = 1'b1;
        timed_out_nxt = 1'b0;
      end else if (one_state_r != ONE_IDLE && one_state_nxt != ONE_IDLE && expired) begin
        timed_out_nxt   = 1'b1;
        timeout_evt_nxt = 1'b1;
        timeout_eng_nxt = one_eng;
      end
    end
  end

  // the engine under a single reset, as a one-hot over the data engines
  assign one_eng = ENG_W'(one_de_r) + FIRST_DE_ENG;
  assign one_sel = NUM_DE'(1) << one_de_r;
  assign one_sel_nxt = NUM_DE'(1) << one_de_nxt;
  assign one_quiesced = (qsc_req_r[ENG_RD0+:NUM_DE] & one_sel) != '0;
  assign one_drained = (drained[ENG_RD0+:NUM_DE] & one_sel) != '0;
  assign one_acked = (i_qsc_ack[ENG_RD0+:NUM_DE] & one_sel) != '0;
  assign one_reset_done = (i_erst_done[ENG_RD0+:NUM_DE] & one_sel) != '0;
  assign one_reset_go = one_quiesced && one_drained && !one_reset_done;
  assign one_stuck = timed_out_r && one_state_r != ONE_IDLE;
  assign engines_held = i_quiesce_all || i_resetting;
  assign o_eng_rst_ready = (one_state_r == ONE_IDLE) && !engines_held;
  assign one_take = i_eng_rst_valid && o_eng_rst_ready;

  always_comb begin
    one_qsc = '0;
    one_erst = '0;
    de_hold_nxt = '0;
    if (one_state_nxt == ONE_DRAIN || one_state_nxt == ONE_RESET) begin
      one_qsc[ENG_RD0+:NUM_DE] = one_sel_nxt;
    end
    if (one_state_nxt == ONE_RESET && !i_resetting) begin
      one_erst[ENG_RD0+:NUM_DE] = one_sel_nxt;
    end
    if (one_state_nxt != ONE_IDLE) begin
      de_hold_nxt = one_sel_nxt;
    end
  end

  // timeout event not yet seen as a fatal level
  assign fatal_wait_nxt = (fatal_wait_r || (timeout_evt_nxt && i_resetting)) && !i_fatal
      && i_quiesce_all;

  // a request rises again only once its acknowledge has fallen
  assign qsc_want = {NUM_ENG{i_quiesce_all}} | one_qsc;
  assign qsc_req_nxt = qsc_want & (qsc_req_r | ~i_qsc_ack);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiesce_all_r    <= 1'b0;
      timer_r          <= '0;
      timed_out_r      <= 1'b0;
      seq_state_r      <= SEQ_IDLE;
      stage_r          <= '0;
      seq_erst_r       <= '0;
      one_state_r      <= ONE_IDLE;
      one_de_r         <= '0;
      qsc_req_r        <= '0;
      one_erst_r       <= '0;
      de_hold_r        <= '0;
      all_drained_r    <= 1'b0;
      reset_seq_done_r <= 1'b0;
      eng_rst_done_r   <= 1'b0;
      timeout_evt_r    <= 1'b0;
      timeout_eng_r    <= '0;
      fatal_wait_r     <= 1'b0;
    end else begin
      quiesce_all_r    <= i_quiesce_all;
      timer_r          <= timer_nxt;
      timed_out_r      <= timed_out_nxt;
      seq_state_r      <= seq_state_nxt;
      stage_r          <= stage_nxt;
      seq_erst_r       <= seq_erst_nxt;
      one_state_r      <= one_state_nxt;
      one_de_r         <= one_de_nxt;
      qsc_req_r        <= qsc_req_nxt;
      one_erst_r       <= one_erst;
      de_hold_r        <= de_hold_nxt;
      all_drained_r    <= &drained;
      reset_seq_done_r <= seq_done_nxt;
      eng_rst_done_r   <= one_done_nxt;
      timeout_evt_r    <= timeout_evt_nxt;
      timeout_eng_r    <= timeout_eng_nxt;
      fatal_wait_r     <= fatal_wait_nxt;
    end
  end

  assign o_qsc_req = qsc_req_r;
  // The request of an abandoned single reset is masked as soon as the
  // controller reset is seen, a cycle before its register clears, so that it
  // falls in the cycle after the sequence starts.
  assign o_erst_req = seq_erst_r | (one_erst_r & ~{NUM_ENG{i_resetting}});
  assign o_de_hold = de_hold_r;
  assign o_all_drained = all_drained_r;
  assign o_reset_seq_done = reset_seq_done_r;
  assign o_eng_rst_done = eng_rst_done_r;
  assign o_evt_qsc_timeout_valid = timeout_evt_r;
  assign o_evt_qsc_timeout_eng = timeout_eng_r;

  // done reports that found bursts still on the tap
  logic [NUM_DE-1:0]            busy_pend_r;
  logic [NUM_DE-1:0]            busy_pend_nxt;
  logic [NUM_DE-1:0][TAG_W-1:0] busy_tag_r;
  logic [NUM_DE-1:0][GEN_W-1:0] busy_gen_r;
  logic [NUM_DE-1:0]            busy_hit;
  logic [NUM_DE-1:0]            busy_grant;
  logic [  DE_W-1:0]            busy_grant_de;
  logic                         busy_any;
  logic                         busy_evt_r;
  logic [  DE_W-1:0]            busy_de_r;
  logic [ TAG_W-1:0]            busy_evt_tag_r;
  logic [ GEN_W-1:0]            busy_evt_gen_r;
  logic [ TAG_W-1:0]            busy_grant_tag;
  logic [ GEN_W-1:0]            busy_grant_gen;

  assign busy_hit = tap_query_busy;

  // The grant is one-hot, so the report is picked by it. An index of DE_W
  // bits would reach past the last engine when NUM_DE is not a power of two.
  always_comb begin
    busy_grant_tag = '0;
    busy_grant_gen = '0;
    for (int d = 0; d < NUM_DE; d++) begin
      busy_grant_tag |= busy_tag_r[d] & {TAG_W{busy_grant[d]}};
      busy_grant_gen |= busy_gen_r[d] & {GEN_W{busy_grant[d]}};
    end
  end

  sqs_rr_arb #(
      .N(NUM_DE)
  ) u_busy_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (busy_pend_r),
      .i_advance  (1'b1),
      .o_grant    (busy_grant),
      .o_grant_idx(busy_grant_de),
      .o_any      (busy_any)
  );

  // A second hit on an engine whose last one is still queued is dropped:
  // the event is a protocol report and the first one already names the fault.
  assign busy_pend_nxt = busy_hit | (busy_pend_r & ~busy_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_pend_r <= '0;
      busy_evt_r  <= 1'b0;
    end else begin
      busy_pend_r <= busy_pend_nxt;
      busy_evt_r  <= busy_any;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DE; d++) begin
      if (busy_hit[d] && (!busy_pend_r[d] || busy_grant[d])) begin
        busy_tag_r[d] <= edone_tag_r[d];
        busy_gen_r[d] <= edone_gen_r[d];
      end
    end
    if (busy_any) begin
      busy_de_r      <= busy_grant_de;
      busy_evt_tag_r <= busy_grant_tag;
      busy_evt_gen_r <= busy_grant_gen;
    end
  end

  assign o_evt_done_busy_valid = busy_evt_r;
  assign o_evt_done_busy_pend = busy_pend_r != '0;
  assign o_evt_done_busy_de = busy_de_r;
  assign o_evt_done_busy_tag = busy_evt_tag_r;
  assign o_evt_done_busy_gen = busy_evt_gen_r;

`ifndef SYNTHESIS
  logic [NUM_ENG-1:0] erst_req_q;
  logic [NUM_ENG-1:0] qsc_req_q;
  logic [NUM_ENG-1:0] erst_done_q;
  logic [NUM_ENG-1:0] qsc_ack_q;
  logic [NUM_ENG-1:0] tap_idle_q;
  logic [NUM_ENG-1:0] prev_stage_engines;
  logic [NUM_ENG-1:0] erst_rise;
  logic [NUM_ENG-1:0] seq_done_seen_q;
  logic [NUM_ENG-1:0] seq_passed_q;
  logic [NUM_ENG-1:0] out_of_order;
  logic               one_engine;
  logic               seq_moving;
  logic               seq_waiting;
  logic [TIMEOUT_W:0] seq_wait_q;
  logic [TIMEOUT_W:0] seq_limit_q;

  function automatic logic [NUM_ENG-1:0] earlier_engines(logic [ENG_W-1:0] engine);
    logic [NUM_ENG-1:0] earlier;
    logic [NUM_ENG-1:0] mask;
    earlier = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      mask = stage_mask(STAGE_W'(s));
      if (mask[engine]) return earlier;
      earlier = earlier | mask;
    end
    return earlier;
  endfunction

  always_ff @(posedge i_clk) begin
    erst_req_q  <= o_erst_req;
    qsc_req_q   <= o_qsc_req;
    erst_done_q <= i_erst_done;
    qsc_ack_q   <= i_qsc_ack;
    tap_idle_q  <= tap_idle;
  end

  // engines that reported reset done to this controller reset, and engines
  // that a timeout passed over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_resetting) begin
      seq_done_seen_q <= '0;
      seq_passed_q    <= '0;
    end else begin
      seq_done_seen_q <= seq_done_seen_q | (o_erst_req & i_erst_done);
      if (seq_state_r == SEQ_DRAIN && stage_reset_go) begin
        seq_passed_q <= seq_passed_q | (stage_engines & ~stage_resettable);
      end
      if (seq_state_r == SEQ_RESET && timed_out_r) begin
        seq_passed_q <= seq_passed_q | stage_pending;
      end
    end
  end

  assign erst_rise = o_erst_req & ~erst_req_q;

  always_comb begin
    for (int e = 0; e < NUM_ENG; e++) begin
      out_of_order[e] = erst_rise[e] &&
          ((earlier_engines(ENG_W'(e)) & ~seq_done_seen_q & ~seq_passed_q) != '0);
    end
  end

  // Cycles that one wait of the sequence has lasted, not counting cycles with a
  // burst on a draining stage or a fatal level still on its way. No wait may
  // outlast the timeout loaded when it started.
  assign seq_moving = seq_state_nxt != seq_state_r || stage_nxt != stage_r;
  assign seq_waiting = (seq_state_r == SEQ_DRAIN && stage_idle)
      || (seq_state_r == SEQ_RESET && !fatal_wait_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || seq_moving || !seq_waiting) begin
      seq_wait_q <= '0;
    end else begin
      seq_wait_q <= seq_wait_q + 1;
    end
    if (!i_rst_n || seq_moving) begin
      seq_limit_q <= {1'b0, i_qsc_timeout};
    end
  end

  // Cycles that one wait of a single reset has lasted. A wait that outlasts
  // the timeout loaded when it started must have raised its event.
  logic               one_waiting;
  logic               one_moving;
  logic [TIMEOUT_W:0] one_wait_q;
  logic [TIMEOUT_W:0] one_limit_q;

  assign one_moving  = one_state_nxt != one_state_r;
  assign one_waiting = one_state_r != ONE_IDLE && !engines_held && !one_stuck;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || one_moving || !one_waiting) begin
      one_wait_q <= '0;
    end else begin
      one_wait_q <= one_wait_q + 1;
    end
    if (!i_rst_n || one_moving) begin
      one_limit_q <= {1'b0, i_qsc_timeout};
    end
  end

  assign prev_stage_engines = stage_mask(stage_r - 1'b1);
  assign one_engine = $onehot0(one_qsc) && $onehot0(o_de_hold);

  a_erst_under_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_erst_req & ~o_qsc_req) == '0);
  a_erst_on_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (erst_rise & ~tap_idle_q) == '0);
  a_erst_no_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (erst_rise & tap_busy) == '0);
  a_erst_falls_alone_on_takeover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (~o_erst_req & erst_req_q & o_qsc_req) != '0 |-> i_resetting);
  a_takeover_erst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resetting |-> (o_erst_req & ~seq_erst_r) == '0);
  a_seq_reset_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resetting |-> out_of_order == '0);
  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_state_r == SEQ_RESET && stage_r != '0
      |-> (prev_stage_engines & ~i_erst_done & ~seq_passed_q) == '0);
  a_seq_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_waiting |-> seq_wait_q <= seq_limit_q + 1'b1);
  a_one_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_waiting |-> one_wait_q <= one_limit_q);
  a_one_timeout_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_stuck && !engines_held && !quiesce_fall |=> one_state_r == $past(
      one_state_r
  ));
  a_seq_one_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timeout_evt_nxt && i_resetting |-> !timed_out_r);
  a_qsc_rise_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_qsc_req & ~qsc_req_q & qsc_ack_q) == '0);
  a_erst_rise_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (erst_rise & erst_done_q) == '0);
  a_one_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_engine);
  a_eng_rst_de :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eng_rst_valid |-> int'(i_eng_rst_de) < NUM_DE);
  a_hold_while_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_state_r == ONE_RESET |-> o_de_hold[one_de_r]);
  a_seq_from_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reset_seq |-> i_quiesce_all);
`endif

endmodule
