// neighbor models stepped once per clock in a fixed order
class sqs_env;
  virtual sqs_eru_if vif;
  sqs_tb_cfg cfg;
  longint unsigned seed;

  sqs_ledger ledger;
  sqs_perf perf;
  sqs_axi_check axi_check;
  sqs_reset_order order;
  sqs_link link_rd;
  sqs_link link_wr;
  sqs_axi_master masters[NUM_ENG];
  sqs_host_port hosts[NUM_ENG];
  sqs_cp cp;
  sqs_fetch fetch;
  sqs_data_engine engines[NUM_DE];
  sqs_cqp cqp;
  sqs_msix msix;
  sqs_vqm vqm;
  sqs_pcie pcie;
  sqs_fw fw;

  longint cycle;
  bit manual;
  bit rdy;
  bit in_reset;
  int host_start;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, longint unsigned seed);
    this.vif = vif;
    this.cfg = cfg;
    this.seed = seed;
    build();
  endfunction

  function void build();
    ledger = new();
    perf = new();
    axi_check = new(vif);
    axi_check.perf = perf;
    order = new(vif);
    order.axi_check = axi_check;
    link_rd = new(cfg.link_num, cfg.link_den);
    link_wr = new(cfg.link_num, cfg.link_den);
    for (int e = 0; e < NUM_ENG; e++) begin
      masters[e] = new(vif, cfg, e, seed);
      hosts[e] = new(vif, cfg, e, link_rd, link_wr, seed);
      hosts[e].peer = masters[e];
    end
    // a completion or an interrupt write carries 16 bytes, half a beat of the link
    hosts[ENG_CQP].beat_cost = cfg.link_den / 2;
    hosts[ENG_MSIX].beat_cost = cfg.link_den / 2;
    apply_error_knobs();
    cp = new(vif, cfg, ledger, seed);
    fetch = new(vif, cfg, masters[ENG_FETCH], cp, ledger, seed);
    fetch.axi_check = axi_check;
    fetch.perf = perf;
    for (int d = 0; d < NUM_DE; d++) begin
      engines[d] = new(vif, cfg, masters[d+1], d, cp, seed);
    end
    cqp = new(vif, cfg, masters[ENG_CQP], ledger, seed);
    cqp.host = hosts[ENG_CQP];
    vqm = new(vif, seed);
    vqm.axi_check = axi_check;
    vqm.ledger = ledger;
    msix = new(vif, cfg, masters[ENG_MSIX], seed);
    pcie = new(vif, seed);
    pcie.perf = perf;
    fw = new(vif, cfg, ledger);
    fw.axi_check = axi_check;
    fw.perf = perf;
  endfunction

  // host port knobs are copied at build time, so a test that changes the error
  // rates afterwards calls this
  function void apply_error_knobs();
    hosts[ENG_FETCH].slverr_permille = 0;
    hosts[ENG_FETCH].decerr_permille = 0;
    hosts[ENG_MSIX].slverr_permille = 0;
    hosts[ENG_MSIX].decerr_permille = 0;
    hosts[ENG_CQP].decerr_permille = 0;
    for (int d = 0; d < NUM_DE; d++) begin
      hosts[d+1].slverr_permille = cfg.slverr_permille;
      hosts[d+1].decerr_permille = cfg.decerr_permille;
    end
    hosts[ENG_CQP].slverr_permille = cfg.cqp_slverr_permille;
  endfunction

  function void reset_models();
    for (int e = 0; e < NUM_ENG; e++) begin
      hosts[e].reset();
    end
    cp.reset();
    fetch.reset_all();
    foreach (engines[d]) begin
      engines[d].reset();
    end
    cqp.reset();
    msix.reset();
    vqm.reset();
    pcie.reset();
    ledger.clear();
    axi_check.reset();
    order.reset();
    rdy = 0;
  endfunction

  function void drive_idle();
    vif.i_hreg_valid <= 1'b0;
    vif.i_ins_valid <= 1'b0;
    vif.i_qctl_ready <= 1'b0;
    vif.i_fack_valid <= 1'b0;
    vif.i_gfence_ack <= 1'b0;
    vif.i_desc_valid <= '0;
    vif.i_edesc_ready <= '0;
    vif.i_edone_valid <= '0;
    vif.i_done_ready <= '0;
    vif.i_cancel_ready <= '0;
    vif.i_rel_ready <= 1'b0;
    vif.i_cpl_valid <= 1'b0;
    vif.i_cqe_ready <= 1'b0;
    vif.i_qsc_ack <= '0;
    vif.i_erst_done <= '0;
    vif.i_tap_arvalid <= '0;
    vif.i_tap_arready <= '0;
    vif.i_tap_rvalid <= '0;
    vif.i_tap_rready <= '0;
    vif.i_tap_awvalid <= '0;
    vif.i_tap_awready <= '0;
    vif.i_tap_wvalid <= '0;
    vif.i_tap_wready <= '0;
    vif.i_tap_bvalid <= '0;
    vif.i_tap_bready <= '0;
    vif.i_cqe_drop_valid <= 1'b0;
  endfunction

  // every input at a known value before the first edge
  function void init_inputs();
    vif.i_rst_n = 1'b0;
    vif.i_flr_req = 1'b0;
    // queue manager ports: no hardware commands, drops or containment, and
    // every done entry and function event taken at once
    vif.i_hcmd_valid = 1'b0;
    vif.i_hcmd_op = OP_NOP;
    vif.i_hcmd_ticket = '0;
    vif.i_hcmd_sqid = '0;
    vif.i_hcmd_cqid = '0;
    vif.i_hdone_ready = 1'b1;
    vif.i_cqe_drop_valid = 1'b0;
    vif.i_cqe_drop_cqid = '0;
    vif.i_contain_mask = '0;
    vif.i_fevt_ready = 1'b1;
    vif.i_apb_psel = 1'b0;
    vif.i_apb_penable = 1'b0;
    vif.i_apb_pwrite = 1'b0;
    vif.i_apb_paddr = '0;
    vif.i_apb_pwdata = '0;
    vif.i_apb_pstrb = '0;
    vif.i_apb_pprot = '0;
    vif.i_hreg_valid = 1'b0;
    vif.i_hreg_addr = '0;
    vif.i_hreg_data = '0;
    vif.i_ins_valid = 1'b0;
    vif.i_ins_sqid = '0;
    vif.i_ins_cid = '0;
    vif.i_ins_epoch = '0;
    vif.i_ins_aer = 1'b0;
    vif.i_qctl_ready = 1'b0;
    vif.i_fack_valid = 1'b0;
    vif.i_fack_qid = '0;
    vif.i_gfence_ack = 1'b0;
    vif.i_desc_valid = '0;
    vif.i_desc_tag = '0;
    vif.i_desc_gen = '0;
    vif.i_desc_sqid = '0;
    vif.i_desc_epoch = '0;
    vif.i_desc_payload = '0;
    vif.i_edesc_ready = '0;
    vif.i_edone_valid = '0;
    vif.i_edone_tag = '0;
    vif.i_edone_gen = '0;
    vif.i_edone_flushed = '0;
    vif.i_edone_err = '0;
    vif.i_done_ready = '0;
    vif.i_cancel_ready = '0;
    vif.i_rel_ready = 1'b0;
    vif.i_cpl_valid = 1'b0;
    vif.i_cpl_tag = '0;
    vif.i_cpl_gen = '0;
    vif.i_cpl_sqid = '0;
    vif.i_cpl_cid = '0;
    vif.i_cpl_epoch = '0;
    vif.i_cpl_status = '0;
    vif.i_cqe_ready = 1'b0;
    vif.i_qsc_ack = '0;
    vif.i_erst_done = '0;
    vif.i_tap_arvalid = '0;
    vif.i_tap_arready = '0;
    vif.i_tap_arid = '0;
    vif.i_tap_rvalid = '0;
    vif.i_tap_rready = '0;
    vif.i_tap_rid = '0;
    vif.i_tap_rlast = '0;
    vif.i_tap_rresp = '0;
    vif.i_tap_awvalid = '0;
    vif.i_tap_awready = '0;
    vif.i_tap_awid = '0;
    vif.i_tap_wvalid = '0;
    vif.i_tap_wready = '0;
    vif.i_tap_wlast = '0;
    vif.i_tap_wstrb = '0;
    vif.i_tap_bvalid = '0;
    vif.i_tap_bready = '0;
    vif.i_tap_bid = '0;
    vif.i_tap_bresp = '0;
    vif.i_par_err = '0;
    vif.tb_arlen = '0;
    vif.tb_awlen = '0;
  endfunction

  function void step();
    cycle++;
    sqs_tb_log::cycle = cycle;
    if (manual) begin
      return;
    end
    if (vif.i_rst_n !== 1'b1) begin
      if (!in_reset) begin
        reset_models();
      end
      in_reset = 1'b1;
      drive_idle();
      fw.sample(cycle);
      fw.drive();
      vqm.sample(cycle);
      vqm.drive();
      return;
    end
    in_reset = 1'b0;

    // sample; the reset order checker sees the taps before this edge's handshakes
    order.sample(cycle);
    axi_check.sample(cycle);
    for (int e = 0; e < NUM_ENG; e++) begin
      hosts[e].sample(cycle);
    end
    fetch.sample(cycle);
    foreach (engines[d]) begin
      engines[d].sample();
    end
    cqp.sample(cycle);
    msix.sample(cycle);
    cp.sample(cycle);
    pcie.sample(cycle);
    fw.sample(cycle);
    vqm.sample(cycle);
    if (vif.o_csts_rdy !== rdy) begin
      rdy = vif.o_csts_rdy;
      perf.note_rdy(rdy, cycle);
      axi_check.note_rdy(rdy);
      if (!rdy) begin
        ledger.clear();
        cp.clear();
      end
    end

    // drive
    link_rd.tick();
    link_wr.tick();
    fetch.drive();
    foreach (engines[d]) begin
      engines[d].drive();
    end
    cqp.drive();
    msix.drive();
    cp.drive();
    for (int i = 0; i < NUM_ENG; i++) begin
      hosts[(host_start + i) % NUM_ENG].drive();
    end
    host_start = (host_start + 1) % NUM_ENG;
    cqp.drive_drops();
    pcie.drive();
    fw.drive();
    vqm.drive();
  endfunction

  task run();
    fork
      fw.poll();
    join_none
    forever begin
      @(posedge vif.i_clk);
      step();
    end
  endtask

  task apply_reset(int cycles = 8);
    @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.i_clk);
    vif.i_rst_n <= 1'b1;
    @(posedge vif.i_clk);
  endtask

  task pulse_parity(int source);
    @(posedge vif.i_clk);
    vif.i_par_err[source] <= 1'b1;
    @(posedge vif.i_clk);
    vif.i_par_err[source] <= 1'b0;
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge vif.i_clk);
  endtask

  function bit engines_idle();
    for (int e = 0; e < NUM_ENG; e++) begin
      if (!masters[e].idle() || !hosts[e].idle()) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // stop fetching and wait until every command has its completion
  task drain(int limit = 200000);
    int cycles = 0;
    fetch.generate_on = 1'b0;
    msix.generate_on = 1'b0;
    cp.complete_held();
    while ((ledger.count() > 0 || !engines_idle()) && cycles < limit) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    repeat (20) @(posedge vif.i_clk);
    ledger.check_drained("drain");
    axi_check.check_idle("drain");
  endtask

  function void summary();
    int descs = 0;
    int flushed = 0;
    foreach (engines[d]) begin
      descs += engines[d].descs_taken;
      flushed += engines[d].flushed_reports;
    end
    $display("summary: %0d cycles, %0d fetched, %0d accepted, %0d refused, %0d completions (%0d normal, %0d abort), %0d releases, %0d covered by reset",
             cycle, fetch.fetched, ledger.accepted, fetch.refused, ledger.completions,
             ledger.normal_completions, ledger.abort_completions, ledger.releases,
             ledger.covered_by_reset);
    $display("summary: %0d descriptors sent, %0d forwarded, %0d flushed, %0d late, %0d bursts, %0d firmware commands (%0d retried on a full FIFO)",
             cp.descs_sent, descs, flushed, cp.late_descs, axi_check.bursts_ended, fw.pushed, fw.full_retries);
  endfunction
endclass
