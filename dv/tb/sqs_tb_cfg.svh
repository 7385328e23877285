// readiness knobs are the chance in percent that a ready is high in a cycle, so 100
// means no backpressure
class sqs_tb_cfg;

  // fetch engine
  rand int unsigned fetch_pct;
  rand int unsigned admin_pct;
  rand bit fetch_axi;
  rand int unsigned fetch_latency;
  rand int unsigned fetch_max;
  rand int unsigned sq_depth;
  rand bit aer;
  rand int unsigned ins_gap_pct;
  rand int unsigned qctl_ready_pct;
  rand int unsigned fack_delay_max;
  rand bit fack_after_rsp;
  rand int unsigned gack_delay_max;
  int unsigned fenced_insert_delay;

  // command processor
  rand int unsigned read_weight;
  rand int unsigned write_weight;
  rand int unsigned none_weight;
  rand int unsigned desc_max;
  rand int unsigned burst_max;
  rand int unsigned desc_gap_pct;
  rand int unsigned early_cpl_pct;
  rand int unsigned cpl_delay_max;
  rand int unsigned status_pct;
  rand int unsigned late_pct;
  rand int unsigned done_ready_pct;
  rand int unsigned rel_ready_pct;
  rand int unsigned cpl_gap_pct;

  // data engines
  rand int unsigned edesc_ready_pct;
  rand int unsigned eng_depth;
  rand int unsigned eng_bursts;
  int unsigned eng_running;
  bit eng_tag_serial;
  bit eng_both_ways;
  rand int unsigned edone_gap_pct;
  rand int unsigned cancel_ready_pct;
  rand int unsigned qsc_ack_delay_max;
  rand int unsigned erst_delay_max;

  // AXI masters
  rand int unsigned wgap_pct;
  rand int unsigned rready_pct;
  rand int unsigned bready_pct;

  // host memory
  rand int unsigned rd_latency;
  rand int unsigned wr_latency;
  int unsigned link_num;
  int unsigned link_den;
  rand int unsigned arready_pct;
  rand int unsigned awready_pct;
  rand int unsigned slverr_permille;
  rand int unsigned decerr_permille;
  rand bit beat_errors;

  // CQ post and MSI-X
  rand int unsigned cqe_ready_pct;
  rand int unsigned cqp_slverr_permille;
  rand int unsigned cqp_bursts;
  rand int unsigned msix_permille;

  // firmware
  rand int unsigned fw_poll;

  constraint c_ranges {
    fetch_pct inside {[5 : 60]};
    admin_pct inside {[0 : 10]};
    fetch_latency inside {[1 : 40]};
    fetch_max inside {[1 : 16]};
    sq_depth inside {[2 : 64]};
    ins_gap_pct inside {[0 : 30]};
    qctl_ready_pct inside {[20 : 100]};
    fack_delay_max inside {[0 : 30]};
    gack_delay_max inside {[0 : 30]};
    read_weight inside {[0 : 10]};
    write_weight inside {[0 : 10]};
    none_weight inside {[0 : 4]};
    read_weight + write_weight + none_weight > 0;
    desc_max inside {[1 : 4]};
    burst_max inside {[1 : 4]};
    desc_gap_pct inside {[0 : 40]};
    early_cpl_pct inside {[0 : 50]};
    cpl_delay_max inside {[0 : 20]};
    status_pct inside {[0 : 20]};
    late_pct == 0;
    done_ready_pct inside {[30 : 100]};
    rel_ready_pct inside {[30 : 100]};
    cpl_gap_pct inside {[0 : 40]};
    edesc_ready_pct inside {[30 : 100]};
    eng_depth inside {[1 : 8]};
    eng_bursts inside {[1 : 32]};
    edone_gap_pct inside {[0 : 40]};
    cancel_ready_pct inside {[30 : 100]};
    qsc_ack_delay_max inside {[0 : 20]};
    erst_delay_max inside {[0 : 20]};
    wgap_pct inside {[0 : 30]};
    rready_pct inside {[40 : 100]};
    bready_pct inside {[40 : 100]};
    rd_latency inside {[8 : 120]};
    wr_latency inside {[2 : 40]};
    arready_pct inside {[30 : 100]};
    awready_pct inside {[30 : 100]};
    slverr_permille == 0;
    decerr_permille == 0;
    cqe_ready_pct inside {[30 : 100]};
    cqp_slverr_permille == 0;
    cqp_bursts inside {[1 : 32]};
    msix_permille inside {[0 : 20]};
    fw_poll inside {[1 : 40]};
  }

  function new();
    fetch_pct = 30;
    admin_pct = 5;
    fetch_axi = 1'b1;
    fetch_latency = 4;
    fetch_max = 8;
    sq_depth = 16;
    aer = 1'b0;
    ins_gap_pct = 0;
    qctl_ready_pct = 100;
    fack_delay_max = 4;
    fack_after_rsp = 1'b0;
    gack_delay_max = 4;
    fenced_insert_delay = 0;
    read_weight = 4;
    write_weight = 4;
    none_weight = 1;
    desc_max = 2;
    burst_max = 2;
    desc_gap_pct = 0;
    early_cpl_pct = 10;
    cpl_delay_max = 4;
    status_pct = 0;
    late_pct = 0;
    done_ready_pct = 100;
    rel_ready_pct = 100;
    cpl_gap_pct = 0;
    edesc_ready_pct = 100;
    eng_depth = 4;
    eng_bursts = 8;
    eng_running = 4;
    eng_tag_serial = 1'b1;
    eng_both_ways = 1'b0;
    edone_gap_pct = 0;
    cancel_ready_pct = 100;
    qsc_ack_delay_max = 4;
    erst_delay_max = 4;
    wgap_pct = 0;
    rready_pct = 100;
    bready_pct = 100;
    rd_latency = 40;
    wr_latency = 10;
    link_num = 23;
    link_den = 25;
    arready_pct = 100;
    awready_pct = 100;
    slverr_permille = 0;
    decerr_permille = 0;
    beat_errors = 1'b0;
    cqe_ready_pct = 100;
    cqp_slverr_permille = 0;
    cqp_bursts = 8;
    msix_permille = 2;
    fw_poll = 8;
  endfunction

  // host memory as stated for the cycle targets
  function void target_conditions();
    rd_latency = 400;
    link_num = 23;
    link_den = 25;
    arready_pct = 100;
    awready_pct = 100;
    rready_pct = 100;
    bready_pct = 100;
    wgap_pct = 0;
    cqe_ready_pct = 100;
    burst_max = 1;
    eng_running = 32;
  endfunction

  function string describe();
    return $sformatf({"fetch %0d%% axi %0b depth %0d, cp r/w/n %0d/%0d/%0d desc %0d burst %0d early %0d%%, ",
                      "ready edesc %0d done %0d rel %0d cqe %0d r %0d b %0d, latency %0d/%0d"},
                     fetch_pct, fetch_axi, sq_depth, read_weight, write_weight, none_weight,
                     desc_max, burst_max, early_cpl_pct, edesc_ready_pct, done_ready_pct,
                     rel_ready_pct, cqe_ready_pct, rready_pct, bready_pct, rd_latency, wr_latency);
  endfunction
endclass
