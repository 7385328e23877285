// CQ post engine, one AXI write burst per completion with AWID = CQID
class sqs_cqp extends sqs_engine_base;
  sqs_ledger ledger;
  int posts[$];
  bit cqe_ready;
  longint now;
  int taken;
  int dropped_posts;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_axi_master port, sqs_ledger ledger,
               longint unsigned seed);
    super.new(vif, cfg, port, ENG_CQP, "CQP", seed);
    this.ledger = ledger;
  endfunction

  virtual function void clear();
    posts.delete();
    cqe_ready = 0;
  endfunction

  // posts not yet started are dropped, as a quiesced engine starts no burst
  virtual function void on_quiesce();
    dropped_posts += posts.size();
    posts.delete();
  endfunction

  virtual function bit drained();
    return posts.size() == 0 && port.idle();
  endfunction

  function void sample(longint cycle);
    now = cycle;
    sample_handshake();
    if (cqe_ready && vif.o_cqe_valid) begin
      taken++;
      ledger.note_cqe(vif.o_cqe_cqid, vif.o_cqe_sqid, vif.o_cqe_cid, vif.o_cqe_status, now);
      if (qsc_req) begin
        dropped_posts++;
      end else begin
        posts.push_back(vif.o_cqe_cqid);
      end
    end
    port.finished.delete();
  endfunction

  function void drive();
    if (!qsc_req && !erst_req && posts.size() > 0 && port.outstanding() < cfg.cqp_bursts) begin
      sqs_burst burst = new();
      burst.id = posts.pop_front();
      burst.len = 0;
      burst.write = 1'b1;
      port.push(burst);
    end
    cqe_ready = !erst_req && posts.size() < 16 && rng.percent(cfg.cqe_ready_pct);
    vif.i_cqe_ready <= cqe_ready;
    port.drive();
    drive_handshake();
  endfunction
endclass

// MSI-X engine, an occasional single-beat write while the controller is ready
class sqs_msix extends sqs_engine_base;
  longint now;
  int writes;
  bit generate_on;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_axi_master port, longint unsigned seed);
    super.new(vif, cfg, port, ENG_MSIX, "MSIX", seed);
  endfunction

  virtual function void clear();
  endfunction

  virtual function void on_quiesce();
  endfunction

  virtual function bit drained();
    return port.idle();
  endfunction

  function void sample(longint cycle);
    now = cycle;
    sample_handshake();
    port.finished.delete();
  endfunction

  function void drive();
    if (generate_on && running() && vif.o_csts_rdy && port.idle() && rng.permille(cfg.msix_permille)) begin
      sqs_burst burst = new();
      burst.id = rng.below(NUM_Q);
      burst.len = 0;
      burst.write = 1'b1;
      port.push(burst);
      writes++;
    end
    port.drive();
    drive_handshake();
  endfunction
endclass
