// i_rst_n under traffic, with a transfer offered on every input in the first cycle after it
class sqs_test_rst extends sqs_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    if (!cfg.randomize()) begin
      sqs_tb_log::error("knobs did not randomize");
    end
    num_queues = (NUM_IOQ < 8) ? NUM_IOQ : 8;
    num_cqs = num_queues;
  endfunction

  // The offers start in the first cycle of i_rst_n high and hold until taken, and the
  // APB setup phase follows one cycle later. The test takes the inputs from the models
  // and gives them back between clock edges, and idles them at the edge where the models
  // stop, so the edges do not depend on the order in which a simulator resumes processes
  // at an edge, and nothing the models offered is taken twice.
  task offer_after_reset();
    bit taken_hreg;
    bit taken_ins;
    bit taken_fack;
    bit taken_cpl;
    bit [NUM_DE-1:0] taken_desc;
    bit [NUM_DE-1:0] taken_edone;
    bit apb_done;
    bit rsp_seen;
    int cycle;
    int zero[NUM_DROP];
    int expected[NUM_DROP];

    do begin
      @(negedge vif.i_clk);
    end while (env.fw.queue.size() > 0 || env.fw.state != 0);
    env.manual = 1'b1;
    @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b0;
    env.drive_idle();
    vif.i_apb_psel <= 1'b0;
    vif.i_apb_penable <= 1'b0;
    vif.i_hreg_valid <= 1'b0;
    env.wait_cycles(rng.range(1, 6));

    // offers start with the first cycle of i_rst_n high
    vif.i_rst_n <= 1'b1;
    vif.i_hreg_valid <= 1'b1;
    vif.i_hreg_addr <= HREG_AQA;
    vif.i_hreg_data <= aqa;
    vif.i_ins_valid <= 1'b1;
    vif.i_ins_sqid <= '0;
    vif.i_ins_cid <= 16'h0bad;
    vif.i_ins_epoch <= '0;
    vif.i_ins_aer <= 1'b0;
    vif.i_fack_valid <= 1'b1;
    vif.i_fack_qid <= '0;
    vif.i_cpl_valid <= 1'b1;
    vif.i_cpl_tag <= '0;
    vif.i_cpl_gen <= '0;
    vif.i_cpl_sqid <= '0;
    vif.i_cpl_cid <= 16'h0bad;
    vif.i_cpl_epoch <= '0;
    vif.i_cpl_status <= '0;
    vif.i_desc_valid <= '1;
    vif.i_desc_tag <= '0;
    vif.i_desc_gen <= '0;
    vif.i_desc_sqid <= '0;
    vif.i_desc_epoch <= '0;
    vif.i_desc_payload <= '0;
    vif.i_edone_valid <= '1;
    vif.i_edone_tag <= '0;
    vif.i_edone_gen <= '0;
    vif.i_edone_flushed <= '0;
    vif.i_edone_err <= '0;
    vif.i_qctl_ready <= 1'b1;
    vif.i_done_ready <= '1;
    vif.i_cancel_ready <= '1;
    vif.i_edesc_ready <= '1;
    vif.i_rel_ready <= 1'b1;
    vif.i_cqe_ready <= 1'b1;
    taken_hreg = 0;
    taken_ins = 0;
    taken_fack = 0;
    taken_cpl = 0;
    taken_desc = '0;
    taken_edone = '0;
    apb_done = 0;
    rsp_seen = 0;

    for (cycle = 1; cycle <= 40; cycle++) begin
      @(posedge vif.i_clk);
      if (cycle == 1) begin
        // setup phase in the cycle after the first edge that samples i_rst_n high
        vif.i_apb_psel <= 1'b1;
        vif.i_apb_penable <= 1'b0;
        vif.i_apb_pwrite <= 1'b0;
        vif.i_apb_paddr <= sqs_fw::REG_ID;
        vif.i_apb_pstrb <= 4'h0;
      end else if (cycle == 2) begin
        vif.i_apb_penable <= 1'b1;
      end else if (!apb_done) begin
        if (!vif.o_apb_pready) begin
          sqs_tb_log::error("APB access after reset took a wait state");
        end else begin
          apb_done = 1;
          if (vif.o_apb_prdata !== 32'h5351_4552 || vif.o_apb_pslverr !== 1'b0) begin
            sqs_tb_log::error($sformatf("ID read right after reset returned 0x%08h", vif.o_apb_prdata));
          end
          vif.i_apb_psel <= 1'b0;
          vif.i_apb_penable <= 1'b0;
        end
      end
      if (vif.i_hreg_valid && vif.o_hreg_ready) begin
        taken_hreg = 1;
        vif.i_hreg_valid <= 1'b0;
      end
      if (vif.i_ins_valid && vif.o_ins_ready) begin
        taken_ins = 1;
        vif.i_ins_valid <= 1'b0;
      end
      if (vif.o_ins_rsp_valid) begin
        rsp_seen = 1;
        if (vif.o_ins_rsp_ok !== 1'b0) begin
          sqs_tb_log::error("insert on idle SQ 0 accepted after reset");
        end
      end
      if (vif.i_fack_valid && vif.o_fack_ready) begin
        taken_fack = 1;
        vif.i_fack_valid <= 1'b0;
      end
      if (vif.i_cpl_valid && vif.o_cpl_ready) begin
        taken_cpl = 1;
        vif.i_cpl_valid <= 1'b0;
      end
      for (int d = 0; d < NUM_DE; d++) begin
        if (vif.i_desc_valid[d] && vif.o_desc_ready[d]) begin
          taken_desc[d] = 1;
          vif.i_desc_valid[d] <= 1'b0;
        end
        if (vif.i_edone_valid[d] && vif.o_edone_ready[d]) begin
          taken_edone[d] = 1;
          vif.i_edone_valid[d] <= 1'b0;
        end
      end
      if (vif.o_edesc_valid || vif.o_done_valid || vif.o_cancel_valid || vif.o_rel_valid || vif.o_cqe_valid
          || vif.o_qctl_valid) begin
        sqs_tb_log::error("an output stream is valid after reset with nothing live");
      end
    end
    if (!(taken_hreg && taken_ins && taken_fack && taken_cpl && (&taken_desc) && (&taken_edone) && apb_done
          && rsp_seen)) begin
      sqs_tb_log::error($sformatf("offers after reset not all taken: hreg %0b ins %0b rsp %0b fack %0b cpl %0b desc %b done %b apb %0b",
                                  taken_hreg, taken_ins, rsp_seen, taken_fack, taken_cpl, taken_desc,
                                  taken_edone, apb_done));
    end

    env.drive_idle();
    env.reset_models();
    @(negedge vif.i_clk);
    env.manual = 1'b0;
    env.wait_cycles(2);
    expected = '{default: 0};
    expected[DROP_INS_REFUSED] = 1;
    expected[DROP_DESC] = NUM_DE;
    expected[DROP_DONE] = NUM_DE;
    expected[DROP_CPL] = 1;
    expected[DROP_FENCE_ACK] = 1;
    expect_drop_counts(expected, "offers after reset");
  endtask

  virtual task body();
    bring_up();
    create_queues();
    traffic(rng.range(2000, 6000));
    if (env.ledger.count() == 0) begin
      sqs_tb_log::error("no command in flight when i_rst_n is asserted");
    end
    env.fetch.generate_on = 1'b0;
    offer_after_reset();
    ctrl_resets = 0;
    foreach (queue_live[q]) begin
      queue_live[q] = 1'b0;
    end
    bring_up(1'b0);
    create_queues();
    traffic(5000);
    env.drain();
    expect_abort_count("after reset");
  endtask
endclass
