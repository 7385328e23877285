// sqs_eru's neighbor models with the host, fetch and CQ post sides of sqs_vqm
class vqm_env;
  virtual sqs_eru_if eif;
  virtual sqs_vqm_if vif;
  vqm_cfg cfg;
  longint unsigned seed;

  sqs_ledger ledger;
  sqs_perf perf;
  sqs_axi_check axi_check;
  sqs_link link_rd;
  sqs_link link_wr;
  sqs_axi_master masters[NUM_ENG];
  sqs_host_port hosts[NUM_ENG];
  sqs_cp cp;
  sqs_data_engine engines[NUM_DE];
  sqs_msix msix;
  sqs_fw fw;

  vqm_mem mem;
  vqm_model model;
  vqm_fetch fetch;
  vqm_cqp cqp;
  vqm_fw vfw;
  vqm_hw_port hw;
  vqm_fn_host fn_hosts[NUM_FN];

  longint cycle;
  bit in_reset;
  bit rdy;
  int host_start;
  int pf_flr_level;

  function new(virtual sqs_eru_if eif, virtual sqs_vqm_if vif, vqm_cfg cfg, longint unsigned seed);
    this.eif = eif;
    this.vif = vif;
    this.cfg = cfg;
    this.seed = seed;
    build();
  endfunction

  function void build();
    ledger = new();
    perf = new();
    axi_check = new(eif);
    axi_check.perf = perf;
    link_rd = new(cfg.link_num, cfg.link_den);
    link_wr = new(cfg.link_num, cfg.link_den);
    for (int e = 0; e < NUM_ENG; e++) begin
      masters[e] = new(eif, cfg, e, seed);
      hosts[e] = new(eif, cfg, e, link_rd, link_wr, seed);
      hosts[e].peer = masters[e];
    end
    hosts[ENG_CQP].beat_cost = cfg.link_den / 2;
    hosts[ENG_MSIX].beat_cost = cfg.link_den / 2;
    apply_error_knobs();
    cp = new(eif, cfg, ledger, seed);
    for (int d = 0; d < NUM_DE; d++) begin
      engines[d] = new(eif, cfg, masters[d+1], d, cp, seed);
    end
    msix = new(eif, cfg, masters[ENG_MSIX], seed);
    msix.generate_on = 1'b0;
    fw = new(eif, cfg, ledger);
    fw.axi_check = axi_check;
    fw.perf = perf;

    mem = new();
    model = new(vif, eif);
    model.axi_check = axi_check;
    model.ledger = ledger;
    fetch = new(eif, vif, cfg, masters[ENG_FETCH], cp, ledger, mem, seed);
    fetch.axi_check = axi_check;
    cqp = new(eif, vif, cfg, masters[ENG_CQP], masters[ENG_MSIX], mem, seed);
    cqp.model = model;
    model.cqp = cqp;
    vfw = new(vif, cfg);
    hw = new(vif, cfg, seed);
    for (int f = 0; f < NUM_FN; f++) begin
      fn_hosts[f] = new(vif, cfg, hw, mem, f, seed);
      fetch.hosts[f] = fn_hosts[f];
    end
  endfunction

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
    cqp.reset_all();
    msix.reset();
    ledger.clear();
    axi_check.reset();
    hw.reset();
    mem.clear();
    foreach (fn_hosts[f]) begin
      fn_hosts[f].forget();
    end
    rdy = 0;
  endfunction

  function void drive_idle();
    eif.i_ins_valid <= 1'b0;
    eif.i_qctl_ready <= 1'b0;
    eif.i_fack_valid <= 1'b0;
    eif.i_gfence_ack <= 1'b0;
    eif.i_desc_valid <= '0;
    eif.i_edesc_ready <= '0;
    eif.i_edone_valid <= '0;
    eif.i_done_ready <= '0;
    eif.i_cancel_ready <= '0;
    eif.i_rel_ready <= 1'b0;
    eif.i_cpl_valid <= 1'b0;
    eif.i_qsc_ack <= '0;
    eif.i_erst_done <= '0;
    eif.i_tap_arvalid <= '0;
    eif.i_tap_arready <= '0;
    eif.i_tap_rvalid <= '0;
    eif.i_tap_rready <= '0;
    eif.i_tap_awvalid <= '0;
    eif.i_tap_awready <= '0;
    eif.i_tap_wvalid <= '0;
    eif.i_tap_wready <= '0;
    eif.i_tap_bvalid <= '0;
    eif.i_tap_bready <= '0;
    vif.i_hw_valid <= 1'b0;
    vif.i_fetch_ready <= 1'b0;
    vif.i_fret_valid <= 1'b0;
    vif.i_cqp_ready <= 1'b0;
    vif.i_cqh_ready <= 1'b0;
    vif.i_actx_ready <= 1'b0;
  endfunction

  // every input at a known value before the first edge
  function void init_inputs();
    eif.i_rst_n = 1'b0;
    eif.i_flr_req = 1'b0;
    eif.i_apb_psel = 1'b0;
    eif.i_apb_penable = 1'b0;
    eif.i_apb_pwrite = 1'b0;
    eif.i_apb_paddr = '0;
    eif.i_apb_pwdata = '0;
    eif.i_apb_pstrb = '0;
    eif.i_apb_pprot = '0;
    eif.i_ins_valid = 1'b0;
    eif.i_ins_sqid = '0;
    eif.i_ins_cid = '0;
    eif.i_ins_epoch = '0;
    eif.i_ins_aer = 1'b0;
    eif.i_qctl_ready = 1'b0;
    eif.i_fack_valid = 1'b0;
    eif.i_fack_qid = '0;
    eif.i_gfence_ack = 1'b0;
    eif.i_desc_valid = '0;
    eif.i_desc_tag = '0;
    eif.i_desc_gen = '0;
    eif.i_desc_sqid = '0;
    eif.i_desc_epoch = '0;
    eif.i_desc_payload = '0;
    eif.i_edesc_ready = '0;
    eif.i_edone_valid = '0;
    eif.i_edone_tag = '0;
    eif.i_edone_gen = '0;
    eif.i_edone_flushed = '0;
    eif.i_edone_err = '0;
    eif.i_done_ready = '0;
    eif.i_cancel_ready = '0;
    eif.i_rel_ready = 1'b0;
    eif.i_cpl_valid = 1'b0;
    eif.i_cpl_tag = '0;
    eif.i_cpl_gen = '0;
    eif.i_cpl_sqid = '0;
    eif.i_cpl_cid = '0;
    eif.i_cpl_epoch = '0;
    eif.i_cpl_status = '0;
    eif.i_qsc_ack = '0;
    eif.i_erst_done = '0;
    eif.i_tap_arvalid = '0;
    eif.i_tap_arready = '0;
    eif.i_tap_arid = '0;
    eif.i_tap_rvalid = '0;
    eif.i_tap_rready = '0;
    eif.i_tap_rid = '0;
    eif.i_tap_rlast = '0;
    eif.i_tap_rresp = '0;
    eif.i_tap_awvalid = '0;
    eif.i_tap_awready = '0;
    eif.i_tap_awid = '0;
    eif.i_tap_wvalid = '0;
    eif.i_tap_wready = '0;
    eif.i_tap_wlast = '0;
    eif.i_tap_wstrb = '0;
    eif.i_tap_bvalid = '0;
    eif.i_tap_bready = '0;
    eif.i_tap_bid = '0;
    eif.i_tap_bresp = '0;
    eif.i_par_err = '0;
    eif.tb_arlen = '0;
    eif.tb_awlen = '0;
    vif.i_apb_psel = 1'b0;
    vif.i_apb_penable = 1'b0;
    vif.i_apb_pwrite = 1'b0;
    vif.i_apb_paddr = '0;
    vif.i_apb_pwdata = '0;
    vif.i_apb_pstrb = '0;
    vif.i_apb_pprot = '0;
    vif.i_hw_valid = 1'b0;
    vif.i_hw_fn = '0;
    vif.i_hw_addr = '0;
    vif.i_hw_data = '0;
    vif.i_vf_flr_req = '0;
    vif.i_fetch_ready = 1'b0;
    vif.i_fret_valid = 1'b0;
    vif.i_fret_pq = '0;
    vif.i_fret_count = '0;
    vif.i_fret_dropped = '0;
    vif.i_actx_ready = 1'b0;
    vif.i_cqp_ready = 1'b0;
    vif.i_cqh_ready = 1'b0;
  endfunction

  function void step();
    cycle++;
    sqs_tb_log::cycle = cycle;
    if (eif.i_rst_n !== 1'b1) begin
      if (!in_reset) begin
        reset_models();
        vfw.abandon();
      end
      in_reset = 1'b1;
      drive_idle();
      fw.sample(cycle);
      fw.drive();
      return;
    end
    in_reset = 1'b0;

    // sample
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
    fw.sample(cycle);
    vfw.sample(cycle);
    hw.sample(cycle);
    if (eif.o_cqe_valid && eif.i_cqe_ready) begin
      ledger.note_cqe(eif.o_cqe_cqid, eif.o_cqe_sqid, eif.o_cqe_cid, eif.o_cqe_status, cycle);
    end
    if (eif.o_csts_rdy !== rdy) begin
      rdy = eif.o_csts_rdy;
      axi_check.note_rdy(rdy);
      if (!rdy) begin
        ledger.clear();
        cp.clear();
        fn_hosts[0].forget();
      end
    end
    foreach (fn_hosts[f]) begin
      fn_hosts[f].step(cycle);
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
    fw.drive();
    vfw.drive();
    hw.drive();
  endfunction

  task run();
    fork
      fw.poll();
      vfw.poll();
      forever begin
        @(negedge vif.i_clk);
        model.sample();
      end
    join_none
    forever begin
      @(posedge vif.i_clk);
      step();
    end
  endtask

  task apply_reset(int cycles = 8);
    @(posedge vif.i_clk);
    eif.i_rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.i_clk);
    eif.i_rst_n <= 1'b1;
    @(posedge vif.i_clk);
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

  function int host_outstanding();
    int total = 0;
    foreach (fn_hosts[f]) begin
      total += fn_hosts[f].outstanding();
    end
    return total;
  endfunction

  // stop submitting and wait until every command has its completion in host memory
  task drain(int limit = 200000);
    int cycles = 0;
    foreach (fn_hosts[f]) begin
      fn_hosts[f].traffic_on = 1'b0;
    end
    cp.complete_held();
    while ((host_outstanding() > 0 || ledger.count() > 0 || !engines_idle() || !hw.idle()) && cycles < limit) begin
      @(posedge vif.i_clk);
      cycles++;
    end
    repeat (40) @(posedge vif.i_clk);
    ledger.check_drained("drain");
    foreach (fn_hosts[f]) begin
      foreach (fn_hosts[f].qp[v]) begin
        if (fn_hosts[f].qp[v].inflight.num() > 0) begin
          sqs_tb_log::error($sformatf("drain: function %0d SQ %0d has %0d commands without a completion", f, v,
                                      fn_hosts[f].qp[v].inflight.num()));
        end
      end
    end
  endtask

  function void summary();
    $display("summary: %0d cycles, %0d grants, %0d entries read, %0d inserts, %0d refused, %0d dropped, %0d returns",
             cycle, fetch.grants_taken, fetch.entries_read, fetch.inserts, fetch.refused, fetch.dropped,
             fetch.returns);
    $display("summary: %0d completions posted, %0d MSI-X writes, %0d CQ heads, %0d host writes, %0d firmware commands",
             cqp.taken, cqp.msix_writes, cqp.heads_taken, hw.writes, vfw.pushed);
    foreach (fn_hosts[f]) begin
      if (fn_hosts[f].submitted > 0) begin
        $display("summary: function %0d submitted %0d, completed %0d, lost %0d, ended by reset %0d", f,
                 fn_hosts[f].submitted, fn_hosts[f].completed, fn_hosts[f].lost, fn_hosts[f].forgotten);
      end
    end
  endfunction
endclass
