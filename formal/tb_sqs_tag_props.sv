module tb_sqs_tag_props;
  import sqs_pkg::*;

  localparam int CYCLES = 40000;
  localparam int HELD_MAX = 16;
  localparam int KNOWN_MAX = NUM_TAGS;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // table ports
  logic                                ins_valid;
  logic                                ins_ready;
  logic    [   QID_W-1:0]              ins_sqid;
  logic    [   CID_W-1:0]              ins_cid;
  logic    [ EPOCH_W-1:0]              ins_epoch;
  logic                                ins_aer;
  logic                                rsp_valid;
  logic                                rsp_ok;
  logic    [   TAG_W-1:0]              rsp_tag;
  logic    [   GEN_W-1:0]              rsp_gen;
  logic    [   QID_W-1:0]              rsp_sqid;
  logic    [   CID_W-1:0]              rsp_cid;
  logic    [  NUM_DE-1:0]              desc_valid;
  logic    [  NUM_DE-1:0]              desc_ready;
  logic    [  NUM_DE-1:0][  TAG_W-1:0] desc_tag;
  logic    [  NUM_DE-1:0][  GEN_W-1:0] desc_gen;
  logic    [  NUM_DE-1:0][  QID_W-1:0] desc_sqid;
  logic    [  NUM_DE-1:0][EPOCH_W-1:0] desc_epoch;
  logic    [  NUM_DE-1:0][ DESC_W-1:0] desc_payload;
  logic    [  NUM_DE-1:0]              edesc_valid;
  logic    [  NUM_DE-1:0]              edesc_ready;
  logic    [  NUM_DE-1:0][  TAG_W-1:0] edesc_tag;
  logic    [  NUM_DE-1:0][  GEN_W-1:0] edesc_gen;
  logic    [  NUM_DE-1:0]              edone_valid;
  logic    [  NUM_DE-1:0]              edone_ready;
  logic    [  NUM_DE-1:0][  TAG_W-1:0] edone_tag;
  logic    [  NUM_DE-1:0][  GEN_W-1:0] edone_gen;
  logic    [  NUM_DE-1:0]              edone_flushed;
  logic    [  NUM_DE-1:0]              edone_err;
  logic    [  NUM_DE-1:0]              done_ready;
  logic    [  NUM_DE-1:0]              cancel_valid;
  logic    [  NUM_DE-1:0]              cancel_ready;
  logic    [  NUM_DE-1:0][  TAG_W-1:0] cancel_tag;
  logic    [  NUM_DE-1:0][  GEN_W-1:0] cancel_gen;
  logic                                rel_valid;
  logic                                rel_ready;
  logic    [   TAG_W-1:0]              rel_tag;
  logic    [   GEN_W-1:0]              rel_gen;
  logic                                cpl_valid;
  logic                                cpl_ready;
  logic    [   TAG_W-1:0]              cpl_tag;
  logic    [   GEN_W-1:0]              cpl_gen;
  logic    [   QID_W-1:0]              cpl_sqid;
  logic    [   CID_W-1:0]              cpl_cid;
  logic    [ EPOCH_W-1:0]              cpl_epoch;
  logic                                cqe_valid;
  logic                                cqe_ready;
  qstate_e [   NUM_Q-1:0]              sq_state;
  logic    [   NUM_Q-1:0][EPOCH_W-1:0] sq_epoch;
  logic    [   NUM_Q-1:0]              sq_fenced;
  logic                                abt_valid;
  logic                                abt_ready;
  logic    [   TAG_W-1:0]              abt_tag;
  logic    [   GEN_W-1:0]              abt_gen;
  cause_e                              abt_cause;
  logic    [NUM_WALK-1:0]              walk_start;
  logic    [NUM_WALK-1:0][  QID_W-1:0] walk_sqid;
  logic    [NUM_WALK-1:0]              walk_find;
  logic    [NUM_WALK-1:0][  CID_W-1:0] walk_cid;
  cause_e  [NUM_WALK-1:0]              walk_cause;
  logic    [NUM_WALK-1:0]              walk_done;
  logic    [  NUM_DE-1:0]              de_hold;
  logic    [  NUM_DE-1:0]              done_hold;
  logic                                silent;
  logic                                clear;

  sqs_tag u_tag (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_ins_valid          (ins_valid),
      .o_ins_ready          (ins_ready),
      .i_ins_sqid           (ins_sqid),
      .i_ins_cid            (ins_cid),
      .i_ins_epoch          (ins_epoch),
      .i_ins_aer            (ins_aer),
      .o_ins_rsp_valid      (rsp_valid),
      .o_ins_rsp_ok         (rsp_ok),
      .o_ins_rsp_tag        (rsp_tag),
      .o_ins_rsp_gen        (rsp_gen),
      .o_ins_rsp_sqid       (rsp_sqid),
      .o_ins_rsp_cid        (rsp_cid),
      .i_desc_valid         (desc_valid),
      .o_desc_ready         (desc_ready),
      .i_desc_tag           (desc_tag),
      .i_desc_gen           (desc_gen),
      .i_desc_sqid          (desc_sqid),
      .i_desc_epoch         (desc_epoch),
      .i_desc_payload       (desc_payload),
      .o_edesc_valid        (edesc_valid),
      .i_edesc_ready        (edesc_ready),
      .o_edesc_tag          (edesc_tag),
      .o_edesc_gen          (edesc_gen),
      .o_edesc_payload      (),
      .i_edone_valid        (edone_valid),
      .o_edone_ready        (edone_ready),
      .i_edone_tag          (edone_tag),
      .i_edone_gen          (edone_gen),
      .i_edone_flushed      (edone_flushed),
      .i_edone_err          (edone_err),
      .o_done_valid         (),
      .i_done_ready         (done_ready),
      .o_done_tag           (),
      .o_done_gen           (),
      .o_done_flushed       (),
      .o_done_err           (),
      .o_cancel_valid       (cancel_valid),
      .i_cancel_ready       (cancel_ready),
      .o_cancel_tag         (cancel_tag),
      .o_cancel_gen         (cancel_gen),
      .o_rel_valid          (rel_valid),
      .i_rel_ready          (rel_ready),
      .o_rel_tag            (rel_tag),
      .o_rel_gen            (rel_gen),
      .o_rel_cause          (),
      .i_cpl_valid          (cpl_valid),
      .o_cpl_ready          (cpl_ready),
      .i_cpl_tag            (cpl_tag),
      .i_cpl_gen            (cpl_gen),
      .i_cpl_sqid           (cpl_sqid),
      .i_cpl_cid            (cpl_cid),
      .i_cpl_epoch          (cpl_epoch),
      .i_cpl_status         (16'h0001),
      .o_cqe_valid          (cqe_valid),
      .i_cqe_ready          (cqe_ready),
      .o_cqe_cqid           (),
      .o_cqe_sqid           (),
      .o_cqe_cid            (),
      .o_cqe_status         (),
      .o_cqe_count          (),
      .i_sq_state           (sq_state),
      .i_sq_epoch           (sq_epoch),
      .i_sq_cqid            ('0),
      .i_sq_fenced          (sq_fenced),
      .i_gfence_acked       (1'b0),
      .i_cause_status       ('0),
      .i_abt_valid          (abt_valid),
      .o_abt_ready          (abt_ready),
      .i_abt_tag            (abt_tag),
      .i_abt_gen            (abt_gen),
      .i_abt_cause          (abt_cause),
      .i_walk_start         (walk_start),
      .i_walk_sqid          (walk_sqid),
      .i_walk_find          (walk_find),
      .i_walk_cid           (walk_cid),
      .i_walk_cause         (walk_cause),
      .o_walk_done          (walk_done),
      .o_walk_found         (),
      .i_de_hold            (de_hold),
      .i_done_hold          (done_hold),
      .i_silent             (silent),
      .i_clear              (clear),
      .o_clear_done         (),
      .o_q_live             (),
      .o_q_wdg_live         (),
      .o_q_cpl_valid        (),
      .o_q_cpl_sqid         (),
      .o_table_empty        (),
      .o_drop_ins           (),
      .o_drop_valid         (),
      .o_drop_kind          (),
      .o_abort_emit         (),
      .o_evt_ins_fence_valid(),
      .o_evt_ins_fence_sqid (),
      .o_evt_bind_valid     (),
      .o_evt_bind_tag       (),
      .o_evt_bind_gen       (),
      .o_evt_bind_de        ()
  );

  // commands the command processor knows of
  logic [KNOWN_MAX-1:0]                                    known;
  logic [KNOWN_MAX-1:0][             GEN_W-1:0]            known_gen;
  logic [KNOWN_MAX-1:0][             QID_W-1:0]            known_sqid;
  logic [KNOWN_MAX-1:0][             CID_W-1:0]            known_cid;
  logic [KNOWN_MAX-1:0][           EPOCH_W-1:0]            known_epoch;
  logic [KNOWN_MAX-1:0][              DE_W-1:0]            known_de;

  // descriptors each engine holds
  logic [   NUM_DE-1:0][          HELD_MAX-1:0]            held;
  logic [   NUM_DE-1:0][          HELD_MAX-1:0][TAG_W-1:0] held_tag;
  logic [   NUM_DE-1:0][          HELD_MAX-1:0][GEN_W-1:0] held_gen;
  logic [   NUM_DE-1:0][          HELD_MAX-1:0]            held_flush;
  logic [   NUM_DE-1:0][$clog2(HELD_MAX+1)-1:0]            held_count;

  // controller reset sequence
  typedef enum logic [1:0] {
    RUN,
    DRAIN,
    CLEAR,
    RELEASE
  } seq_e;

  seq_e        seq;
  int unsigned seq_wait;

  // what the run saw
  logic        count_clear;
  int unsigned n_alloc;
  int unsigned n_cqe;
  int unsigned n_rel;
  int unsigned n_cancel;
  int unsigned n_walk;
  int unsigned n_clear;
  int unsigned n_silent_free;

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int pick_known();
    int start;
    start = int'($urandom_range(KNOWN_MAX - 1));
    for (int i = 0; i < KNOWN_MAX; i++) begin
      if (known[(start+i)%KNOWN_MAX]) begin
        return (start + i) % KNOWN_MAX;
      end
    end
    return -1;
  endfunction

  // insert requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ins_valid <= 1'b0;
    end else if (!ins_valid || ins_ready) begin
      ins_valid <= chance(40);
      ins_sqid  <= QID_W'($urandom_range(NUM_Q - 1));
      ins_cid   <= CID_W'($urandom_range(3));
      ins_aer   <= chance(10);
    end
  end

  assign ins_epoch = sq_epoch[ins_sqid];

  // descriptors, completion requests and aborts from the command processor
  always_ff @(posedge clk) begin
    int idx;
    if (!rst_n) begin
      known <= '0;
      desc_valid <= '0;
      cpl_valid <= 1'b0;
      abt_valid <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ok) begin
        known[rsp_tag] <= 1'b1;
        known_gen[rsp_tag] <= rsp_gen;
        known_sqid[rsp_tag] <= rsp_sqid;
        known_cid[rsp_tag] <= rsp_cid;
        known_epoch[rsp_tag] <= sq_epoch[rsp_sqid];
        known_de[rsp_tag] <= DE_W'($urandom_range(NUM_DE - 1));
      end
      if (rel_valid && rel_ready && known[rel_tag] && known_gen[rel_tag] == rel_gen) begin
        known[rel_tag] <= 1'b0;
      end

      for (int d = 0; d < NUM_DE; d++) begin
        if (!desc_valid[d] || desc_ready[d]) begin
          desc_valid[d] <= 1'b0;
          idx = pick_known();
          if (idx >= 0 && known_de[idx] == DE_W'(d) && chance(50)) begin
            desc_valid[d] <= 1'b1;
            desc_tag[d] <= TAG_W'(idx);
            desc_gen[d] <= known_gen[idx];
            desc_sqid[d] <= known_sqid[idx];
            desc_epoch[d] <= known_epoch[idx];
            desc_payload[d] <= {4{$urandom}};
          end else if (chance(3)) begin
            desc_valid[d] <= 1'b1;
            desc_tag[d]   <= TAG_W'($urandom);
            desc_gen[d]   <= GEN_W'($urandom);
            desc_sqid[d]  <= QID_W'($urandom_range(NUM_Q - 1));
            desc_epoch[d] <= '0;
          end
        end
      end

      if (!cpl_valid || cpl_ready) begin
        cpl_valid <= 1'b0;
        idx = pick_known();
        if (idx >= 0 && chance(15)) begin
          cpl_valid <= 1'b1;
          cpl_tag   <= TAG_W'(idx);
          cpl_gen   <= known_gen[idx];
          cpl_sqid  <= known_sqid[idx];
          cpl_cid   <= known_cid[idx];
          cpl_epoch <= known_epoch[idx];
          if (chance(90)) begin
            known[idx] <= 1'b0;
          end
        end
      end

      if (!abt_valid || abt_ready) begin
        abt_valid <= 1'b0;
        idx = pick_known();
        if (idx >= 0 && chance(4)) begin
          abt_valid <= 1'b1;
          abt_tag   <= TAG_W'(idx);
          abt_gen   <= chance(90) ? known_gen[idx] : GEN_W'($urandom);
          abt_cause <= cause_e'($urandom_range(4));
        end
      end

      // a clear ends every command the processor knew of
      if (clear) begin
        known <= '0;
      end
    end
  end

  // Data engines keep what they take, report each descriptor done once, and
  // flush everything they hold while the table is silent.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_count <= '0;
      edone_valid <= '0;
      edesc_ready <= '0;
    end else begin
      for (int d = 0; d < NUM_DE; d++) begin
        logic [HELD_MAX-1:0] held_next;
        int start;
        int slot;
        held_next = held[d];
        if (edone_valid[d] && edone_ready[d]) begin
          edone_valid[d] <= 1'b0;
        end
        if (cancel_valid[d] && cancel_ready[d]) begin
          for (int i = 0; i < HELD_MAX; i++) begin
            if (held[d][i] && held_tag[d][i] == cancel_tag[d]
                && held_gen[d][i] == cancel_gen[d]) begin
              held_flush[d][i] <= 1'b1;
            end
          end
        end
        if ((!edone_valid[d] || edone_ready[d]) && chance(seq == RUN ? 30 : 60)) begin
          start = int'($urandom_range(HELD_MAX - 1));
          slot  = -1;
          for (int i = HELD_MAX - 1; i >= 0; i--) begin
            if (held_next[(start+i)%HELD_MAX]) begin
              slot = (start + i) % HELD_MAX;
            end
          end
          if (slot >= 0) begin
            held_next[slot] = 1'b0;
            edone_valid[d] <= 1'b1;
            edone_tag[d] <= held_tag[d][slot];
            edone_gen[d] <= held_gen[d][slot];
            edone_flushed[d] <= held_flush[d][slot] || seq != RUN || chance(2);
            edone_err[d] <= chance(3);
          end
        end
        if (edesc_valid[d] && edesc_ready[d]) begin
          slot = -1;
          for (int i = HELD_MAX - 1; i >= 0; i--) begin
            if (!held_next[i]) begin
              slot = i;
            end
          end
          if (slot < 0) begin
            $fatal(1, "engine %0d took a descriptor with no room", d);
          end
          held_next[slot] = 1'b1;
          held_tag[d][slot]   <= edesc_tag[d];
          held_gen[d][slot]   <= edesc_gen[d];
          held_flush[d][slot] <= seq != RUN;
        end
        held[d] <= held_next;
        held_count[d] <= ($clog2(HELD_MAX + 1))'($countones(held_next));
        edesc_ready[d] <= $countones(held_next) < HELD_MAX - 1 && chance(70);
      end
    end
  end

  // outputs taken at random
  always_ff @(posedge clk) begin
    done_ready <= NUM_DE'($urandom);
    cancel_ready <= NUM_DE'($urandom);
    rel_ready <= chance(70);
    cqe_ready <= chance(70);
  end

  // walks from teardown, one per slot at a time
  logic [NUM_WALK-1:0] walk_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_busy  <= '0;
      walk_start <= '0;
    end else begin
      walk_start <= '0;
      for (int slot = 0; slot < NUM_WALK; slot++) begin
        if (walk_done[slot]) begin
          walk_busy[slot] <= 1'b0;
        end
        if (!walk_busy[slot] && !walk_start[slot] && seq == RUN && chance(1)) begin
          walk_start[slot] <= 1'b1;
          walk_busy[slot]  <= 1'b1;
          walk_sqid[slot]  <= QID_W'($urandom_range(NUM_Q - 1));
          walk_find[slot]  <= chance(50);
          walk_cid[slot]   <= CID_W'($urandom_range(3));
          walk_cause[slot] <= cause_e'($urandom_range(4));
        end
      end
    end
  end

  // Queue contexts and engine holds. A controller reset is played as silent
  // mode, a drain of every engine, the clear, and silent mode ending two
  // cycles after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      silent <= 1'b0;
      clear <= 1'b0;
      de_hold <= '0;
      done_hold <= '0;
      seq <= RUN;
      seq_wait <= 0;
      for (int q = 0; q < NUM_Q; q++) begin
        sq_state[q]  <= Q_ACTIVE;
        sq_epoch[q]  <= '0;
        sq_fenced[q] <= 1'b0;
      end
    end else begin
      clear <= 1'b0;
      for (int d = 0; d < NUM_DE; d++) begin
        de_hold[d] <= chance(2);
        done_hold[d] <= chance(2);
      end
      if (chance(1)) begin
        int q;
        q = int'($urandom_range(NUM_Q - 1));
        sq_epoch[q] <= sq_epoch[q] + 1'b1;
      end
      case (seq)
        RUN: begin
          if ($urandom_range(1999) == 0) begin
            silent <= 1'b1;
            seq <= DRAIN;
            seq_wait <= 0;
          end
        end
        DRAIN: begin
          seq_wait <= seq_wait + 1;
          if (seq_wait > 8 && held_count == '0 && edone_valid == '0) begin
            clear <= 1'b1;
            seq   <= CLEAR;
          end
        end
        CLEAR: begin
          seq <= RELEASE;
        end
        default: begin
          silent <= 1'b0;
          seq <= RUN;
        end
      endcase
    end
  end

  // event counts
  always_ff @(posedge clk) begin
    if (count_clear) begin
      n_alloc <= 0;
      n_cqe <= 0;
      n_rel <= 0;
      n_cancel <= 0;
      n_walk <= 0;
      n_clear <= 0;
      n_silent_free <= 0;
    end else begin
      n_alloc <= n_alloc + 32'(rsp_valid && rsp_ok);
      n_cqe <= n_cqe + 32'(cqe_valid && cqe_ready);
      n_rel <= n_rel + 32'(rel_valid && rel_ready);
      n_cancel <= n_cancel + $countones(cancel_valid & cancel_ready);
      n_walk <= n_walk + $countones(walk_start);
      n_clear <= n_clear + 32'(clear);
      n_silent_free <= n_silent_free + 32'(u_tag.unl_valid && silent);
    end
  end

  // run
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    count_clear = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    count_clear <= 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle == CYCLES / 2) begin
        rst_n <= 1'b0;
      end else if (cycle == CYCLES / 2 + 2) begin
        rst_n <= 1'b1;
      end
    end
    $display("allocations %0d, completions %0d, releases %0d, cancels %0d", n_alloc, n_cqe, n_rel,
             n_cancel);
    $display("walks %0d, clears %0d, silent frees %0d", n_walk, n_clear, n_silent_free);
    if (n_alloc == 0 || n_cqe == 0 || n_rel == 0 || n_cancel == 0 || n_walk == 0 || n_clear == 0
        || n_silent_free == 0) begin
      $error("an event kind never happened in this run");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
