typedef struct {
  int cqid;
  longint due;
} cqe_drop_t;

// CQ post engine, one AXI write burst per completion with AWID = CQID
class sqs_cqp extends sqs_engine_base;
  sqs_ledger ledger;
  sqs_host_port host;
  int posts[$];
  bit cqe_ready;
  longint now;
  int taken;
  int dropped_posts;

  // completions dropped in front of the engine, as the queue manager may do: a
  // share of them, or every one of a held CQ until the test lets them go
  sqs_rng drop_rng;
  int unsigned drop_pct;
  int unsigned drop_delay_max;
  bit drop_with_b;
  bit hold[NUM_Q];
  int held[NUM_Q];
  cqe_drop_t drops[$];
  bit drop_valid;
  int drop_cqid;
  int drops_sent;
  int drops_with_b;
  int drops_with_cqe;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_axi_master port, sqs_ledger ledger,
               longint unsigned seed);
    super.new(vif, cfg, port, ENG_CQP, "CQP", seed);
    this.ledger = ledger;
    drop_rng = new(seed, 3100);
    drop_delay_max = 8;
  endfunction

  virtual function void clear();
    posts.delete();
    cqe_ready = 0;
    drops.delete();
    drop_valid = 0;
    foreach (held[q]) begin
      held[q] = 0;
    end
  endfunction

  // held completions of a CQ are written after all, or dropped
  function void release_held(int cqid, bit as_drops);
    repeat (held[cqid]) begin
      if (as_drops) begin
        drops.push_back('{cqid, now});
      end else begin
        posts.push_back(cqid);
      end
    end
    held[cqid] = 0;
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
      end else if (vif.o_cqe_cqid < NUM_Q && hold[vif.o_cqe_cqid]) begin
        held[vif.o_cqe_cqid]++;
      end else if (drop_pct != 0 && drop_rng.percent(drop_pct)) begin
        drops.push_back('{int'(vif.o_cqe_cqid), now + drop_rng.range(0, drop_delay_max)});
      end else begin
        posts.push_back(vif.o_cqe_cqid);
      end
      if (drop_valid && drop_cqid == vif.o_cqe_cqid) begin
        drops_with_cqe++;
      end
    end
    if (drop_valid && vif.i_tap_bvalid[ENG_CQP] && vif.i_tap_bready[ENG_CQP]
        && vif.i_tap_bid[ENG_CQP] == drop_cqid) begin
      drops_with_b++;
    end
    port.finished.delete();
  endfunction

  // Runs after the host port has driven its B for the next cycle. With drop_with_b a
  // drop waits for a cycle in which a B of its CQ will be taken, for at most 64 cycles.
  function void drive_drops();
    bit b_next = host.b_valid && port.b_ready;
    int b_id = b_next ? host.writes[host.b_index].id : -1;
    drop_valid = 0;
    foreach (drops[i]) begin
      if (drops[i].due < now && (!drop_with_b || b_id == drops[i].cqid || now > drops[i].due + 64)) begin
        drop_valid = 1;
        drop_cqid = drops[i].cqid;
        drops.delete(i);
        drops_sent++;
        break;
      end
    end
    vif.i_cqe_drop_valid <= drop_valid;
    vif.i_cqe_drop_cqid <= QID_W'(drop_cqid);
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

  // one interrupt write with a chosen ID, as the next burst of the engine
  function void write_to(int id);
    sqs_burst burst = new();
    burst.id = id;
    burst.len = 0;
    burst.write = 1'b1;
    port.push(burst);
    writes++;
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
