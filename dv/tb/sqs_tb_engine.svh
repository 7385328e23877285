// quiesce and reset handshake shared by every engine model
virtual class sqs_engine_base;
  virtual sqs_eru_if vif;
  sqs_tb_cfg cfg;
  sqs_rng rng;
  sqs_axi_master port;
  int eng;
  string name;

  bit qsc_req;
  bit erst_req;
  bit qsc_ack;
  bit erst_done;
  bit was_quiescing;
  bit was_resetting;
  int ack_wait;
  int rst_wait;
  int quiesces;
  int resets;
  bit hold_ack;
  bit hold_done;
  bit hold_release;
  bit keep_ack;
  bit keep_done;

  // cycles an acknowledge stays high after its request falls
  int linger;
  int ack_left;
  int done_left;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_axi_master port, int eng, string name,
               longint unsigned seed);
    this.vif = vif;
    this.cfg = cfg;
    this.port = port;
    this.eng = eng;
    this.name = name;
    rng = new(seed, 3000 + eng);
  endfunction

  pure virtual function bit drained();
  pure virtual function void clear();
  pure virtual function void on_quiesce();

  function void reset();
    clear();
    port.reset();
    qsc_req = 0;
    erst_req = 0;
    qsc_ack = 0;
    erst_done = 0;
    was_quiescing = 0;
    was_resetting = 0;
    ack_wait = 0;
    rst_wait = 0;
    ack_left = 0;
    done_left = 0;
  endfunction

  function bit running();
    return !qsc_req && !erst_req && !qsc_ack && !erst_done;
  endfunction

  function void sample_handshake();
    port.sample();
    qsc_req = vif.o_qsc_req[eng];
    erst_req = vif.o_erst_req[eng];
    if (qsc_req && !was_quiescing) begin
      quiesces++;
      ack_wait = rng.range(0, cfg.qsc_ack_delay_max);
      on_quiesce();
    end
    if (erst_req && !was_resetting) begin
      resets++;
      rst_wait = rng.range(0, cfg.erst_delay_max);
      clear();
      port.reset();
    end
    was_quiescing = qsc_req;
    was_resetting = erst_req;
  endfunction

  // A request that falls alone leaves the other acknowledge as it is, so a reset request
  // taken back while the quiesce request stays high leaves the engine quiesced. The hold
  // flags let a test keep the engine in one phase of the handshake, and the keep flags
  // leave one acknowledge high after its request falls.
  function void drive_handshake();
    if (!qsc_req) begin
      if (!hold_release && !keep_ack) begin
        if (qsc_ack && ack_left > 0) begin
          ack_left--;
        end else begin
          qsc_ack = 0;
        end
      end
    end else if (!qsc_ack && !hold_ack && drained()) begin
      if (ack_wait > 0) begin
        ack_wait--;
      end else begin
        qsc_ack = 1;
        ack_left = linger;
      end
    end
    if (!erst_req) begin
      if (!hold_release && !keep_done) begin
        if (erst_done && done_left > 0) begin
          done_left--;
        end else begin
          erst_done = 0;
        end
      end
    end else if (!erst_done) begin
      if (rst_wait > 0) begin
        rst_wait--;
      end else if (!hold_done) begin
        erst_done = 1;
        done_left = linger;
      end
    end
    vif.i_qsc_ack[eng] <= qsc_ack;
    vif.i_erst_done[eng] <= erst_done;
  endfunction
endclass

typedef struct {
  int tag;
  int gen;
  bit flushed;
  bit err;
} edone_t;

typedef class sqs_cp;

// read or write engine, 16-beat bursts with the tag as AXI ID
class sqs_data_engine extends sqs_engine_base;
  int de;
  bit write;
  sqs_cp cp;

  sqs_desc waiting[$];
  sqs_desc running_descs[$];
  sqs_desc by_serial[int unsigned];
  edone_t reports[$];

  bit edesc_ready;
  bit edone_valid;
  bit cancel_ready;
  int descs_taken;
  int cancels_taken;
  int flushed_reports;
  bit hold_reports;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_axi_master port, int de, sqs_cp cp,
               longint unsigned seed);
    super.new(vif, cfg, port, de + 1, $sformatf("%s%0d", (de < NUM_DMA) ? "RD" : "WR",
              (de < NUM_DMA) ? de : de - NUM_DMA), seed);
    this.de = de;
    this.cp = cp;
    write = de >= NUM_DMA;
  endfunction

  virtual function void clear();
    waiting.delete();
    running_descs.delete();
    by_serial.delete();
    reports.delete();
    edesc_ready = 0;
    edone_valid = 0;
    cancel_ready = 0;
  endfunction

  virtual function bit drained();
    return waiting.size() == 0 && running_descs.size() == 0 && reports.size() == 0 && port.idle();
  endfunction

  function void report(sqs_desc desc, bit flushed);
    edone_t entry;
    entry.tag = desc.tag;
    entry.gen = desc.gen;
    entry.flushed = flushed;
    entry.err = desc.err;
    reports.push_back(entry);
    if (flushed) begin
      flushed_reports++;
    end
    by_serial.delete(desc.serial);
  endfunction

  // stop issuing, take back bursts not yet presented and finish started writes without data
  function void cut(sqs_desc desc);
    desc.cut = 1'b1;
    desc.issued -= port.withdraw(desc.serial, 1'b0);
    port.zero_strobes(desc.serial, 1'b0);
  endfunction

  virtual function void on_quiesce();
    while (waiting.size() > 0) begin
      report(waiting.pop_front(), 1'b1);
    end
    foreach (running_descs[i]) begin
      cut(running_descs[i]);
    end
  endfunction

  function void cancel(int tag, int gen);
    for (int i = 0; i < waiting.size(); i++) begin
      if (waiting[i].tag == tag && waiting[i].gen == gen) begin
        report(waiting[i], 1'b1);
        waiting.delete(i);
        i--;
      end
    end
    foreach (running_descs[i]) begin
      if (running_descs[i].tag == tag && running_descs[i].gen == gen) begin
        cut(running_descs[i]);
      end
    end
  endfunction

  function void sample();
    sample_handshake();
    if (erst_req) begin
      return;
    end
    if (edesc_ready && vif.o_edesc_valid[de]) begin
      sqs_desc desc = new();
      desc.tag = vif.o_edesc_tag[de];
      desc.gen = vif.o_edesc_gen[de];
      desc.payload = vif.o_edesc_payload[de];
      desc.serial = desc.payload[127:96] * 256 + desc.payload[95:88];
      desc.num_bursts = desc.payload[87:80];
      descs_taken++;
      cp.check_forward(de, desc.tag, desc.gen, desc.payload);
      if (by_serial.exists(desc.serial)) begin
        sqs_tb_log::error($sformatf("%s: descriptor %0d taken twice", name, desc.serial));
      end
      by_serial[desc.serial] = desc;
      if (qsc_req) begin
        report(desc, 1'b1);
      end else begin
        waiting.push_back(desc);
      end
    end
    if (cancel_ready && vif.o_cancel_valid[de]) begin
      cancels_taken++;
      cancel(vif.o_cancel_tag[de], vif.o_cancel_gen[de]);
    end
    if (edone_valid && vif.o_edone_ready[de]) begin
      void'(reports.pop_front());
      edone_valid = 0;
    end

    // finished bursts
    while (port.finished.size() > 0) begin
      sqs_burst burst = port.finished.pop_front();
      if (by_serial.exists(burst.cookie)) begin
        sqs_desc desc = by_serial[burst.cookie];
        desc.finished++;
        if (burst.resp[1]) begin
          desc.err = 1'b1;
        end
      end
    end
    for (int i = 0; i < running_descs.size(); i++) begin
      sqs_desc desc = running_descs[i];
      if (desc.finished == desc.issued && (desc.cut || desc.issued == desc.num_bursts)) begin
        report(desc, desc.cut);
        running_descs.delete(i);
        i--;
      end
    end
  endfunction

  // a descriptor of the tag has bursts on the port or its done report is not yet taken
  function bit tag_running(int tag);
    foreach (running_descs[i]) begin
      if (running_descs[i].tag == tag) begin
        return 1'b1;
      end
    end
    foreach (reports[i]) begin
      if (reports[i].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void issue();
    sqs_desc desc;
    sqs_burst burst;
    if (qsc_req || erst_req || port.outstanding() >= cfg.eng_bursts) begin
      return;
    end
    foreach (running_descs[i]) begin
      if (desc == null && !running_descs[i].cut && running_descs[i].issued < running_descs[i].num_bursts) begin
        desc = running_descs[i];
      end
    end
    if (desc == null && waiting.size() > 0 && running_descs.size() < cfg.eng_running
        && !(cfg.eng_tag_serial && tag_running(waiting[0].tag))) begin
      desc = waiting.pop_front();
      running_descs.push_back(desc);
    end
    if (desc == null || desc.issued >= desc.num_bursts) begin
      return;
    end
    burst = new();
    burst.id = desc.tag;
    burst.len = 15;
    burst.write = write;
    burst.cookie = desc.serial;
    desc.issued++;
    port.push(burst);

    // a burst the other way with the same ID, presented in the same cycle
    if (cfg.eng_both_ways && desc.issued < desc.num_bursts) begin
      sqs_burst other = new();
      other.id = desc.tag;
      other.len = 15;
      other.write = !write;
      other.cookie = desc.serial;
      other.partner = burst;
      burst.partner = other;
      desc.issued++;
      port.push(other);
    end
  endfunction

  function void drive();
    if (!edone_valid && reports.size() > 0 && !erst_req && !hold_reports && !rng.percent(cfg.edone_gap_pct)) begin
      edone_valid = 1;
      vif.i_edone_tag[de] <= TAG_W'(reports[0].tag);
      vif.i_edone_gen[de] <= GEN_W'(reports[0].gen);
      vif.i_edone_flushed[de] <= reports[0].flushed;
      vif.i_edone_err[de] <= reports[0].err;
    end
    issue();
    edesc_ready = !erst_req && waiting.size() < cfg.eng_depth && rng.percent(cfg.edesc_ready_pct);
    cancel_ready = rng.percent(cfg.cancel_ready_pct);
    vif.i_edesc_ready[de] <= edesc_ready;
    vif.i_edone_valid[de] <= edone_valid;
    vif.i_cancel_ready[de] <= cancel_ready;
    port.drive();
    drive_handshake();
  endfunction
endclass
