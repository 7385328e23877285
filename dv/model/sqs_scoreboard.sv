package sqs_sb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sqs_pkg::*;
  import sqs_ref_pkg::*;

  class sqs_scoreboard;
    static sqs_scoreboard current;
    virtual sqs_eru_if vif;
    sqs_ref_model model;
    bit expect_drained = 1;
    int cycles_out_of_reset = -1;
    bit reported;

    // what the ports showed
    int cqe_seen[NUM_Q];
    int cqe_status_seen[int];
    int rel_seen[NUM_CAUSE];
    int edesc_seen;
    int cancel_seen;
    int ins_ok_seen;
    int ins_refused_seen;

    logic [NUM_PAR-1:0] par_last;
    bit hcmd_taken_last;

    function new(virtual sqs_eru_if vif);
      this.vif = vif;
      model = new();
      model.verbose = $test$plusargs("model_verbose");
      current = this;
      par_last = '0;
    endfunction

    task run();
      forever begin
        @(negedge vif.i_clk);
        sample();
      end
    endtask

    function void sample();
      sqs_ref_levels_t lv;
      // the block leaves reset at a clock edge, so the checks lag i_rst_n by one edge
      if (vif.i_rst_n !== 1'b1) begin
        if (cycles_out_of_reset == 0) check_quiet("while i_rst_n is low");
        cycles_out_of_reset = 0;
        model.reset_block();
        return;
      end
      if (cycles_out_of_reset < 2) begin
        cycles_out_of_reset++;
        check_quiet("in the first cycles after i_rst_n rises");
        par_last = vif.i_par_err;
        return;
      end
      cycles_out_of_reset++;
      lv = levels();
      firmware(lv);
      model.contain_mask = vif.i_contain_mask;
      taps();
      if (vif.i_cqe_drop_valid === 1'b1) model.cqe_drop(int'(vif.i_cqe_drop_cqid));
      requests(lv);
      answers();

      // The outputs seen here were set at the last edge, so they are checked before a host
      // write or parity flag of this edge can start a controller reset or a fatal event.
      model.fevt(lv);
      model.levels(lv);
      host(lv);
      model.tick(lv);
    endfunction

    function void check_quiet(string when);
      logic [15:0] busy;
      busy = {
        vif.o_apb_pready,
        vif.o_hreg_ready,
        vif.o_ins_ready,
        vif.o_ins_rsp_valid,
        vif.o_qctl_valid,
        vif.o_fack_ready,
        |vif.o_desc_ready,
        |vif.o_edesc_valid,
        |vif.o_edone_ready,
        |vif.o_done_valid,
        |vif.o_cancel_valid,
        vif.o_rel_valid,
        vif.o_cpl_ready,
        vif.o_cqe_valid,
        2'b00
      };
      if (busy !== '0) model.error($sformatf("valid or ready output high %s (mask 0x%04h)", when, busy));
    endfunction

    function sqs_ref_levels_t levels();
      sqs_ref_levels_t lv;
      lv.rdy = vif.o_csts_rdy;
      lv.cfs = vif.o_csts_cfs;
      lv.shst = vif.o_csts_shst;
      lv.nssro = vif.o_csts_nssro;
      lv.flr_req = vif.i_flr_req;
      lv.flr_ack = vif.o_flr_ack;
      lv.gfence = vif.o_gfence;
      lv.gack = vif.i_gfence_ack;
      lv.hreg_ready = vif.o_hreg_ready;
      lv.qctl_ready = vif.i_qctl_ready;
      lv.qsc_req = vif.o_qsc_req;
      lv.qsc_ack = vif.i_qsc_ack;
      lv.erst_req = vif.o_erst_req;
      lv.erst_done = vif.i_erst_done;
      lv.adm_sq_base = vif.o_adm_sq_base;
      lv.adm_sq_size = vif.o_adm_sq_size;
      lv.adm_cq_base = vif.o_adm_cq_base;
      lv.adm_cq_size = vif.o_adm_cq_size;
      lv.edesc_valid = vif.o_edesc_valid;
      lv.done_valid = vif.o_done_valid;
      lv.desc_taken = vif.i_desc_valid & vif.o_desc_ready;
      lv.desc_valid = vif.i_desc_valid;
      lv.desc_ready = vif.o_desc_ready;
      lv.edone_valid = vif.i_edone_valid;
      lv.edone_ready = vif.o_edone_ready;
      lv.cpl_valid = vif.i_cpl_valid;
      lv.cancel_valid = vif.o_cancel_valid;
      lv.rel_valid = vif.o_rel_valid;
      lv.cqe_valid = vif.o_cqe_valid;
      lv.ctrl_state = vif.o_ctrl_state;
      lv.q_clear = vif.o_q_clear;
      lv.cq_busy = vif.o_cq_busy;
      lv.hcmd_ready = vif.o_hcmd_ready;
      lv.fevt_valid = vif.o_fevt_valid;
      lv.fevt_ready = vif.i_fevt_ready;
      lv.fevt_qid = int'(vif.o_fevt_qid);
      return lv;
    endfunction

    function void firmware(sqs_ref_levels_t lv);
      if (vif.i_apb_psel && vif.i_apb_penable && vif.o_apb_pready)
        model.apb(vif.i_apb_pwrite, vif.i_apb_paddr, vif.i_apb_pwdata, vif.i_apb_pstrb,
                  vif.o_apb_prdata, vif.o_apb_pslverr, lv);
    endfunction

    function void host(sqs_ref_levels_t lv);
      if (vif.i_hreg_valid && vif.o_hreg_ready) model.hreg(int'(vif.i_hreg_addr), vif.i_hreg_data);
      for (int i = 0; i < NUM_PAR; i++) if (vif.i_par_err[i] && !par_last[i]) model.parity(i);
      par_last = vif.i_par_err;
    endfunction

    function void taps();
      for (int e = 0; e < NUM_ENG; e++) begin
        if (vif.i_tap_arvalid[e] && vif.i_tap_arready[e]) model.tap_ar(e, int'(vif.i_tap_arid[e]));
        if (vif.i_tap_awvalid[e] && vif.i_tap_awready[e]) model.tap_aw(e, int'(vif.i_tap_awid[e]));
        if (vif.i_tap_wvalid[e] && vif.i_tap_wready[e]) model.tap_w(e, vif.i_tap_wlast[e]);
        if (vif.i_tap_rvalid[e] && vif.i_tap_rready[e])
          model.tap_r(e, int'(vif.i_tap_rid[e]), vif.i_tap_rlast[e], vif.i_tap_rresp[e]);
        if (vif.i_tap_bvalid[e] && vif.i_tap_bready[e])
          model.tap_b(e, int'(vif.i_tap_bid[e]), vif.i_tap_bresp[e]);
      end
    endfunction

    function void requests(sqs_ref_levels_t lv);
      if (vif.i_ins_valid && vif.o_ins_ready)
        model.insert(int'(vif.i_ins_sqid), int'(vif.i_ins_cid), int'(vif.i_ins_epoch), vif.i_ins_aer);
      if (vif.i_fack_valid && vif.o_fack_ready) model.fence_ack(int'(vif.i_fack_qid));
      for (int d = 0; d < NUM_DE; d++) begin
        if (vif.i_desc_valid[d] && vif.o_desc_ready[d])
          model.desc(d, int'(vif.i_desc_tag[d]), int'(vif.i_desc_gen[d]), int'(vif.i_desc_sqid[d]),
                     int'(vif.i_desc_epoch[d]), vif.i_desc_payload[d]);
      end
      for (int d = 0; d < NUM_DE; d++) begin
        if (vif.i_edone_valid[d] && vif.o_edone_ready[d])
          model.edone(d, int'(vif.i_edone_tag[d]), int'(vif.i_edone_gen[d]), vif.i_edone_flushed[d],
                      vif.i_edone_err[d]);
      end
      if (vif.i_cpl_valid && vif.o_cpl_ready)
        model.cpl(int'(vif.i_cpl_tag), int'(vif.i_cpl_gen), int'(vif.i_cpl_sqid),
                  int'(vif.i_cpl_cid), int'(vif.i_cpl_epoch), vif.i_cpl_status);
    endfunction

    function void answers();
      if (vif.o_ins_rsp_valid) begin
        if (vif.o_ins_rsp_ok) ins_ok_seen++;
        else ins_refused_seen++;
        model.ins_rsp(vif.o_ins_rsp_ok, int'(vif.o_ins_rsp_tag), int'(vif.o_ins_rsp_gen),
                      int'(vif.o_ins_rsp_sqid), int'(vif.o_ins_rsp_cid));
      end
      if (vif.o_qctl_valid && vif.i_qctl_ready)
        model.qctl(int'(vif.o_qctl_op), int'(vif.o_qctl_qid), int'(vif.o_qctl_epoch));
      for (int d = 0; d < NUM_DE; d++) begin
        if (vif.o_edesc_valid[d] && vif.i_edesc_ready[d]) begin
          edesc_seen++;
          model.edesc(d, int'(vif.o_edesc_tag[d]), int'(vif.o_edesc_gen[d]), vif.o_edesc_payload[d]);
        end
        if (vif.o_done_valid[d] && vif.i_done_ready[d])
          model.done_out(d, int'(vif.o_done_tag[d]), int'(vif.o_done_gen[d]), vif.o_done_flushed[d],
                         vif.o_done_err[d]);
        if (vif.o_cancel_valid[d] && vif.i_cancel_ready[d]) begin
          cancel_seen++;
          model.cancel(d, int'(vif.o_cancel_tag[d]), int'(vif.o_cancel_gen[d]));
        end
      end
      if (vif.o_rel_valid && vif.i_rel_ready) begin
        rel_seen[int'(vif.o_rel_cause)]++;
        model.rel(int'(vif.o_rel_tag), int'(vif.o_rel_gen), int'(vif.o_rel_cause));
      end
      if (vif.o_cqe_valid && vif.i_cqe_ready) begin
        int sqid = int'(vif.o_cqe_sqid);
        if (sqid < NUM_Q) cqe_seen[sqid]++;
        if (cqe_status_seen.exists(int'(vif.o_cqe_status))) cqe_status_seen[int'(vif.o_cqe_status)]++;
        else cqe_status_seen[int'(vif.o_cqe_status)] = 1;
        model.cqe(int'(vif.o_cqe_cqid), sqid, int'(vif.o_cqe_cid), vif.o_cqe_status);
      end
      if (vif.i_hcmd_valid && (model.hw_offer_at < 0 || hcmd_taken_last)) model.hw_offer_at = model.now;
      if (!vif.i_hcmd_valid) model.hw_offer_at = -1;
      hcmd_taken_last = vif.i_hcmd_valid && vif.o_hcmd_ready;
      if (vif.i_hcmd_valid && vif.o_hcmd_ready)
        model.push_hw(int'(vif.i_hcmd_op), int'(vif.i_hcmd_ticket), int'(vif.i_hcmd_sqid),
                      int'(vif.i_hcmd_cqid));
      if (vif.o_hdone_valid && vif.i_hdone_ready)
        model.hdone(int'(vif.o_hdone_ticket), int'(vif.o_hdone_op), int'(vif.o_hdone_result),
                    int'(vif.o_hdone_qid));
      if (vif.o_evs_valid) begin
        sqs_ref_evs_t e;
        e.cls = int'(vif.o_evs_class);
        e.sev = int'(vif.o_evs_sev);
        e.func = vif.o_evs_func;
        e.src = int'(vif.o_evs_src);
        e.qid_valid = vif.o_evs_qid_valid;
        e.qid = int'(vif.o_evs_qid);
        e.tag_valid = vif.o_evs_tag_valid;
        e.tag = int'(vif.o_evs_tag);
        e.cycle = model.now;
        model.evs(e);
      end
    endfunction

    // queries for tests

    function int errors();
      return model.errors;
    endfunction

    function int live(int sqid = -1);
      return model.live_commands(sqid);
    endfunction

    function int completions(int sqid);
      return cqe_seen[sqid];
    endfunction

    function int completions_with(logic [STATUS_W-1:0] status);
      return cqe_status_seen.exists(int'(status)) ? cqe_status_seen[int'(status)] : 0;
    endfunction

    function void drop_range(drop_e kind, output longint low, output longint high);
      model.drop_bounds(int'(kind), low, high);
    endfunction

    function bit idle();
      if (model.ins_q.size() != 0) return 0;
      for (int p = 0; p < NUM_PORTS; p++) if (model.port_q[p].size() != 0) return 0;
      return model.live_commands(-1) == 0;
    endfunction

    function int report();
      if (!reported) begin
        reported = 1;
        model.final_check(expect_drained);
      end
      $display("scoreboard: %0d inserts accepted, %0d refused, %0d descriptors forwarded, %0d cancels",
               ins_ok_seen, ins_refused_seen, edesc_seen, cancel_seen);
      $display("scoreboard: %0d completions, %0d releases, %0d stale or refused requests counted by the model",
               sum_cqe(), sum_rel(), model.drop_known[DROP_DESC] + model.drop_known[DROP_DONE] +
               model.drop_known[DROP_CPL] + model.drop_known[DROP_INS_REFUSED]);
      $display("scoreboard: %0d holds of a port for a pending abort, %0d error aborts that left at once, %0d judged after idle outputs",
               model.holds_seen, model.early_leaves_seen, model.late_leaves_seen);
      $display("scoreboard: %0d errors (%0d against invariant 1, %0d against invariant 3)",
               model.errors, model.inv1_errors, model.inv3_errors);
      return model.errors;
    endfunction

    function int sum_cqe();
      int n = 0;
      foreach (cqe_seen[q]) n += cqe_seen[q];
      return n;
    endfunction

    function int sum_rel();
      int n = 0;
      foreach (rel_seen[c]) n += rel_seen[c];
      return n;
    endfunction
  endclass

endpackage
