module tb_sqs_tag;
  import sqs_pkg::*;
  import tag_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  tag_if bus (.i_clk(clk));

  sqs_tag dut (
      .i_clk                (clk),
      .i_rst_n              (bus.i_rst_n),
      .i_ins_valid          (bus.i_ins_valid),
      .o_ins_ready          (bus.o_ins_ready),
      .i_ins_sqid           (bus.i_ins_sqid),
      .i_ins_cid            (bus.i_ins_cid),
      .i_ins_epoch          (bus.i_ins_epoch),
      .i_ins_aer            (bus.i_ins_aer),
      .o_ins_rsp_valid      (bus.o_ins_rsp_valid),
      .o_ins_rsp_ok         (bus.o_ins_rsp_ok),
      .o_ins_rsp_tag        (bus.o_ins_rsp_tag),
      .o_ins_rsp_gen        (bus.o_ins_rsp_gen),
      .o_ins_rsp_sqid       (bus.o_ins_rsp_sqid),
      .o_ins_rsp_cid        (bus.o_ins_rsp_cid),
      .i_desc_valid         (bus.i_desc_valid),
      .o_desc_ready         (bus.o_desc_ready),
      .i_desc_tag           (bus.i_desc_tag),
      .i_desc_gen           (bus.i_desc_gen),
      .i_desc_sqid          (bus.i_desc_sqid),
      .i_desc_epoch         (bus.i_desc_epoch),
      .i_desc_payload       (bus.i_desc_payload),
      .o_edesc_valid        (bus.o_edesc_valid),
      .i_edesc_ready        (bus.i_edesc_ready),
      .o_edesc_tag          (bus.o_edesc_tag),
      .o_edesc_gen          (bus.o_edesc_gen),
      .o_edesc_payload      (bus.o_edesc_payload),
      .i_edone_valid        (bus.i_edone_valid),
      .o_edone_ready        (bus.o_edone_ready),
      .i_edone_tag          (bus.i_edone_tag),
      .i_edone_gen          (bus.i_edone_gen),
      .i_edone_flushed      (bus.i_edone_flushed),
      .i_edone_err          (bus.i_edone_err),
      .o_done_valid         (bus.o_done_valid),
      .i_done_ready         (bus.i_done_ready),
      .o_done_tag           (bus.o_done_tag),
      .o_done_gen           (bus.o_done_gen),
      .o_done_flushed       (bus.o_done_flushed),
      .o_done_err           (bus.o_done_err),
      .o_cancel_valid       (bus.o_cancel_valid),
      .i_cancel_ready       (bus.i_cancel_ready),
      .o_cancel_tag         (bus.o_cancel_tag),
      .o_cancel_gen         (bus.o_cancel_gen),
      .o_rel_valid          (bus.o_rel_valid),
      .i_rel_ready          (bus.i_rel_ready),
      .o_rel_tag            (bus.o_rel_tag),
      .o_rel_gen            (bus.o_rel_gen),
      .o_rel_cause          (bus.o_rel_cause),
      .i_cpl_valid          (bus.i_cpl_valid),
      .o_cpl_ready          (bus.o_cpl_ready),
      .i_cpl_tag            (bus.i_cpl_tag),
      .i_cpl_gen            (bus.i_cpl_gen),
      .i_cpl_sqid           (bus.i_cpl_sqid),
      .i_cpl_cid            (bus.i_cpl_cid),
      .i_cpl_epoch          (bus.i_cpl_epoch),
      .i_cpl_status         (bus.i_cpl_status),
      .o_cqe_valid          (bus.o_cqe_valid),
      .i_cqe_ready          (bus.i_cqe_ready),
      .o_cqe_cqid           (bus.o_cqe_cqid),
      .o_cqe_sqid           (bus.o_cqe_sqid),
      .o_cqe_cid            (bus.o_cqe_cid),
      .o_cqe_status         (bus.o_cqe_status),
      .o_cqe_count          (bus.o_cqe_count),
      .i_sq_state           (bus.i_sq_state),
      .i_sq_epoch           (bus.i_sq_epoch),
      .i_sq_cqid            (bus.i_sq_cqid),
      .i_sq_fenced          (bus.i_sq_fenced),
      .i_gfence_acked       (bus.i_gfence_acked),
      .i_cause_status       (bus.i_cause_status),
      .i_abt_valid          (bus.i_abt_valid),
      .o_abt_ready          (bus.o_abt_ready),
      .i_abt_tag            (bus.i_abt_tag),
      .i_abt_gen            (bus.i_abt_gen),
      .i_abt_cause          (bus.i_abt_cause),
      .i_walk_start         (bus.i_walk_start),
      .i_walk_sqid          (bus.i_walk_sqid),
      .i_walk_find          (bus.i_walk_find),
      .i_walk_cid           (bus.i_walk_cid),
      .i_walk_cause         (bus.i_walk_cause),
      .o_walk_done          (bus.o_walk_done),
      .o_walk_found         (bus.o_walk_found),
      .i_de_hold            (bus.i_de_hold),
      .i_done_hold          (bus.i_done_hold),
      .i_silent             (bus.i_silent),
      .i_clear              (bus.i_clear),
      .o_clear_done         (bus.o_clear_done),
      .o_q_live             (bus.o_q_live),
      .o_q_wdg_live         (bus.o_q_wdg_live),
      .o_q_cpl_valid        (bus.o_q_cpl_valid),
      .o_q_cpl_sqid         (bus.o_q_cpl_sqid),
      .o_table_empty        (bus.o_table_empty),
      .o_drop_ins           (bus.o_drop_ins),
      .o_drop_valid         (bus.o_drop_valid),
      .o_drop_kind          (bus.o_drop_kind),
      .o_abort_emit         (bus.o_abort_emit),
      .o_evt_ins_fence_valid(bus.o_evt_ins_fence_valid),
      .o_evt_ins_fence_sqid (bus.o_evt_ins_fence_sqid),
      .o_evt_bind_valid     (bus.o_evt_bind_valid),
      .o_evt_bind_tag       (bus.o_evt_bind_tag),
      .o_evt_bind_gen       (bus.o_evt_bind_gen),
      .o_evt_bind_de        (bus.o_evt_bind_de)
  );

  initial begin
    tag_runner runner;
    int unsigned seed;
    int unsigned offset;
    string name;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    // one test list entry per offset runs the same test on several seeds
    if ($value$plusargs("SEED_OFFSET=%d", offset)) begin
      seed += offset;
    end
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "random";
    end
    void'($urandom(seed));
    runner = new(bus, name, seed);
    runner.run();
    $finish;
  end

endmodule
