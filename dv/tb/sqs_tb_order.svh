// Reset order of every controller reset sequence and the four-phase rules of each engine's
// quiesce and reset pair, as seen at the ports. A sample holds the values that the edge of
// that cycle takes, so a request seen rising in a sample was raised at the edge before it.
class sqs_reset_order;
  localparam int NUM_STAGES = 5;

  virtual sqs_eru_if vif;
  sqs_axi_check axi_check;
  longint now;

  // host view of the controller
  bit cc_en;
  bit seq_on;
  bit seq_flr;
  longint seq_start;
  int seq_slack;
  bit hold_on;
  longint hold_from;
  string hold_why;

  bit prev_qsc[NUM_ENG];
  bit prev_qsc_ack[NUM_ENG];
  bit prev_erst[NUM_ENG];
  bit prev_done[NUM_ENG];
  bit prev_flr;
  bit prev_cfs;

  // a request that fell waits for its acknowledge to fall before it may rise again
  bit wait_qsc_ack[NUM_ENG];
  bit wait_done[NUM_ENG];

  // reset requests of the running sequence
  bit abandoned[NUM_ENG];
  bit own_reset[NUM_ENG];
  bit own_done[NUM_ENG];
  bit stage_done[NUM_STAGES];

  // QSC_TIMEOUT as firmware last wrote it, and the start of each stage's drain wait
  // and reset wait, after which a stage counts as reported
  longint qsc_timeout;
  longint stage_open[NUM_STAGES];
  longint stage_reset_at[NUM_STAGES];

  int sequences;
  int abandoned_resets;
  int held_resets;

  // handshake levels {qsc_req, qsc_ack, erst_req, erst_done} of every engine in the cycle
  // that the last reset, shutdown or fatal state took effect, for the tests
  bit [3:0] event_levels[NUM_ENG];
  longint event_at;
  int events;
  longint parity_at;
  bit [NUM_PAR-1:0] prev_par;

  function new(virtual sqs_eru_if vif);
    this.vif = vif;
    reset();
  endfunction

  function void reset();
    cc_en = 1'b0;
    seq_on = 1'b0;
    seq_flr = 1'b0;
    hold_on = 1'b0;
    prev_flr = 1'b0;
    prev_cfs = 1'b0;
    prev_par = '0;
    qsc_timeout = 32'h0000_4000;
    parity_at = -1;
    event_at = -1;
    for (int e = 0; e < NUM_ENG; e++) begin
      prev_qsc[e] = 1'b0;
      prev_qsc_ack[e] = 1'b0;
      prev_erst[e] = 1'b0;
      prev_done[e] = 1'b0;
      wait_qsc_ack[e] = 1'b0;
      wait_done[e] = 1'b0;
      abandoned[e] = 1'b0;
      own_reset[e] = 1'b0;
      own_done[e] = 1'b0;
    end
    foreach (stage_done[s]) begin
      stage_done[s] = 1'b0;
    end
  endfunction

  static function int stage_of(int e);
    if (e == ENG_FETCH) begin
      return 0;
    end
    if (e < ENG_WR0) begin
      return 1;
    end
    if (e < ENG_CQP) begin
      return 2;
    end
    return (e == ENG_CQP) ? 3 : 4;
  endfunction

  // A sequence starts at the edge that takes the host write, or a few edges after an FLR
  // request rises, because of the synchronizer. Reset requests already high then, or
  // raised within that slack, belong to a single-engine reset decided before it.
  function void start_seq(int slack, bit flr, string why);
    if (seq_on) begin
      seq_flr |= flr;
      return;
    end
    seq_on = 1'b1;
    seq_flr = flr;
    seq_start = now;
    seq_slack = slack;
    hold_on = 1'b0;
    for (int e = 0; e < NUM_ENG; e++) begin
      abandoned[e] = vif.o_erst_req[e];
      own_reset[e] = 1'b0;
      own_done[e] = 1'b0;
      if (abandoned[e]) begin
        abandoned_resets++;
      end
    end
    foreach (stage_done[s]) begin
      stage_done[s] = 1'b0;
      stage_open[s] = -1;
      stage_reset_at[s] = -1;
    end
    stage_open[0] = now;
    sqs_tb_log::note($sformatf("reset order: sequence started by %s", why));
  endfunction

  function void start_hold(int slack, string why);
    if (seq_on || hold_on) begin
      return;
    end
    hold_on = 1'b1;
    hold_from = now + slack;
    hold_why = why;
    for (int e = 0; e < NUM_ENG; e++) begin
      if (vif.o_qsc_req[e] && (vif.o_erst_req[e] || !vif.i_qsc_ack[e] || vif.i_erst_done[e])) begin
        held_resets++;
      end
    end
  endfunction

  function void capture(bit earlier);
    for (int e = 0; e < NUM_ENG; e++) begin
      event_levels[e] = earlier ? {prev_qsc[e], prev_qsc_ack[e], prev_erst[e], prev_done[e]} :
          {vif.o_qsc_req[e], vif.i_qsc_ack[e], vif.o_erst_req[e], vif.i_erst_done[e]};
    end
    event_at = earlier ? now - 1 : now;
    events++;
  endfunction

  function void host_events();
    if (vif.i_hreg_valid && vif.o_hreg_ready) begin
      if (vif.i_hreg_addr == HREG_CC) begin
        bit new_en = vif.i_hreg_data[0];
        if (cc_en && !new_en) begin
          start_seq(0, 1'b0, "CC.EN cleared");
        end else if (cc_en && new_en && vif.i_hreg_data[15:14] != 2'b00 && vif.o_csts_rdy && !seq_on) begin
          capture(1'b0);
          if (vif.i_hreg_data[15:14] == 2'b10) begin
            start_hold(2, "abrupt shutdown");
          end
        end
        cc_en = new_en;
      end else if (vif.i_hreg_addr == HREG_NSSR && vif.i_hreg_data == NSSR_KEY) begin
        start_seq(0, 1'b0, "NSSR");
        cc_en = 1'b0;
      end
    end
    if (vif.i_flr_req && !prev_flr && !vif.o_flr_ack) begin
      start_seq(2, 1'b1, "FLR");
    end
    if (vif.o_csts_cfs && !prev_cfs && !seq_on) begin
      capture(1'b1);
      start_hold(1, "controller-fatal state");
    end
    if (vif.i_apb_psel && vif.i_apb_penable && vif.o_apb_pready && vif.i_apb_pwrite
        && vif.i_apb_paddr == 12'h084 && vif.i_apb_pstrb == 4'hf) begin
      qsc_timeout = vif.i_apb_pwdata;
    end
    if ((vif.i_par_err & ~prev_par) != '0) begin
      parity_at = now;
    end
    prev_flr = vif.i_flr_req;
    prev_cfs = vif.o_csts_cfs;
    prev_par = vif.i_par_err;
  endfunction

  function void handshake(int e);
    bit qsc = vif.o_qsc_req[e];
    bit erst = vif.o_erst_req[e];
    bit qsc_ack = vif.i_qsc_ack[e];
    bit done = vif.i_erst_done[e];

    if (qsc && !prev_qsc[e] && wait_qsc_ack[e]) begin
      sqs_tb_log::error($sformatf("engine %0d quiesce request rose again before its acknowledge fell", e));
    end
    if (erst && !prev_erst[e]) begin
      if (wait_done[e]) begin
        sqs_tb_log::error($sformatf("engine %0d reset request rose again before its reset done fell", e));
      end
      if (!qsc) begin
        sqs_tb_log::error($sformatf("engine %0d reset request rose without its quiesce request", e));
      end
      if (axi_check.outstanding(e) > 0) begin
        sqs_tb_log::error($sformatf("engine %0d reset with %0d bursts outstanding or open on its port", e,
                                    axi_check.outstanding(e)));
      end
    end
    if (!qsc && prev_qsc[e] && erst) begin
      sqs_tb_log::error($sformatf("engine %0d quiesce request fell while its reset request is high", e));
    end

    // the acknowledge seen here is the one that the next edge takes
    if (!qsc && prev_qsc[e]) begin
      wait_qsc_ack[e] = qsc_ack;
    end
    if (!qsc_ack) begin
      wait_qsc_ack[e] = 1'b0;
    end
    if (!erst && prev_erst[e]) begin
      wait_done[e] = done;
    end
    if (!done) begin
      wait_done[e] = 1'b0;
    end

    if (hold_on && now >= hold_from && erst != prev_erst[e]) begin
      sqs_tb_log::error($sformatf("engine %0d reset request %s during the %s", e, erst ? "rose" : "fell",
                                  hold_why));
    end
    if (hold_on && now >= hold_from && !qsc && prev_qsc[e]) begin
      sqs_tb_log::error($sformatf("engine %0d quiesce request fell during the %s", e, hold_why));
    end
    if (seq_on) begin
      sequence_step(e, erst, done);
    end
  endfunction

  function void sequence_step(int e, bit erst, bit done);
    int stage = stage_of(e);
    if (erst && !prev_erst[e]) begin
      if (now <= seq_start + seq_slack + 1) begin
        if (!abandoned[e]) begin
          abandoned_resets++;
        end
        abandoned[e] = 1'b1;
      end else begin
        for (int s = 0; s < stage; s++) begin
          if (!stage_done[s]) begin
            sqs_tb_log::error($sformatf(
                "engine %0d reset request rose %0d cycles into the controller reset, before stage %0d reported reset done",
                e, now - seq_start, s));
            break;
          end
        end
        if (own_reset[e]) begin
          sqs_tb_log::error($sformatf("engine %0d reset twice in one controller reset", e));
        end
        own_reset[e] = 1'b1;
        if (stage_reset_at[stage] < 0) begin
          stage_reset_at[stage] = now;
        end
      end
    end
    if (!erst) begin
      abandoned[e] = 1'b0;
    end else if (abandoned[e] && now >= seq_start + seq_slack + 2) begin
      sqs_tb_log::error($sformatf(
          "engine %0d reset request of a single-engine reset still high %0d cycles after the controller reset started",
          e, now - seq_start));
      abandoned[e] = 1'b0;
    end
    if (done && !prev_done[e] && erst && own_reset[e]) begin
      own_done[e] = 1'b1;
    end
  endfunction

  function bit overdue(longint start);
    return start >= 0 && now - start + 4 >= qsc_timeout;
  endfunction

  // A wait of a stage that outlasts QSC_TIMEOUT lets the sequence go on: after a
  // drain timeout an engine that could take no reset request (quiesce request low
  // or reset done high) is passed over, and after a reset timeout the stage counts.
  function void sequence_end();
    for (int s = 0; s < NUM_STAGES; s++) begin
      bit all = stage_open[s] >= 0;
      for (int e = 0; e < NUM_ENG; e++) begin
        if (stage_of(e) != s) begin
          continue;
        end
        if (own_reset[e] ? !own_done[e] :
            !overdue(stage_open[s]) || vif.o_qsc_req[e] && !vif.i_erst_done[e]) begin
          all = 1'b0;
        end
      end
      stage_done[s] = all || overdue(stage_reset_at[s]);
      if (stage_done[s] && s + 1 < NUM_STAGES && stage_open[s+1] < 0) begin
        stage_open[s+1] = now;
      end
    end
    if (stage_done[NUM_STAGES-1] && vif.o_qsc_req == '0 && vif.o_erst_req == '0) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        if (!stage_done[s]) begin
          sqs_tb_log::error($sformatf("controller reset ended without a reset of stage %0d", s));
        end
      end
      seq_on = 1'b0;
      sequences++;
      if (seq_flr) begin
        cc_en = 1'b0;
      end
    end
  endfunction

  function void sample(longint cycle);
    now = cycle;
    host_events();
    if (seq_on && now == seq_start + seq_slack) begin
      capture(1'b0);
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      handshake(e);
    end
    if (seq_on) begin
      sequence_end();
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      prev_qsc[e] = vif.o_qsc_req[e];
      prev_qsc_ack[e] = vif.i_qsc_ack[e];
      prev_erst[e] = vif.o_erst_req[e];
      prev_done[e] = vif.i_erst_done[e];
    end
  endfunction
endclass
