typedef struct {
  sqs_cmd cmd;
  int index;
  int unsigned serial;
} desc_item_t;

typedef struct {
  int de;
  int tag;
  int gen;
  bit [DESC_W-1:0] payload;
  sqs_cmd cmd;
} sent_desc_t;

// command processor
class sqs_cp;
  virtual sqs_eru_if vif;
  sqs_tb_cfg cfg;
  sqs_rng rng;
  sqs_ledger ledger;

  sqs_cmd by_key[int];
  desc_item_t desc_queue[NUM_DE][$];
  sqs_cmd cpl_queue[$];
  longint cpl_due[$];
  sqs_cmd held[$];
  sent_desc_t sent[int unsigned];

  bit desc_valid[NUM_DE];
  bit done_ready[NUM_DE];
  bit cpl_valid;
  bit rel_ready;
  longint now;
  bit [STATUS_W-1:0] forced_status;
  bit use_forced_status;

  // commands of a held SQ get neither descriptors nor a completion request and stay
  // QUEUED. with the completion held, descriptors run and the tag waits at count 0.
  bit hold_sq[NUM_Q];
  bit hold_cpl_sq[NUM_Q];
  sqs_cmd parked[$];
  sqs_cmd parked_cpl[$];
  int parked_delay[$];

  int descs_sent;
  int dones_seen;
  int dones_unknown;
  int cpls_sent;
  int late_descs;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, sqs_ledger ledger, longint unsigned seed);
    this.vif = vif;
    this.cfg = cfg;
    this.ledger = ledger;
    rng = new(seed, 40);
  endfunction

  // keep what is presented on a port, because a raised valid must hold until its transfer
  function void clear();
    by_key.delete();
    held.delete();
    parked.delete();
    parked_cpl.delete();
    parked_delay.delete();
    sent.delete();
    for (int d = 0; d < NUM_DE; d++) begin
      while (desc_queue[d].size() > (desc_valid[d] ? 1 : 0)) begin
        void'(desc_queue[d].pop_back());
      end
    end
    while (cpl_queue.size() > (cpl_valid ? 1 : 0)) begin
      void'(cpl_queue.pop_back());
      void'(cpl_due.pop_back());
    end
  endfunction

  function void reset();
    for (int d = 0; d < NUM_DE; d++) begin
      desc_valid[d] = 0;
      done_ready[d] = 0;
      desc_queue[d].delete();
    end
    cpl_valid = 0;
    rel_ready = 0;
    cpl_queue.delete();
    cpl_due.delete();
    clear();
  endfunction

  function bit [STATUS_W-1:0] pick_status();
    if (use_forced_status) begin
      return forced_status;
    end
    return rng.percent(cfg.status_pct) ? 16'(rng.range(1, 16'h7fff)) : 16'h0000;
  endfunction

  function void request_cpl(sqs_cmd cmd, int delay);
    if (hold_cpl_sq[cmd.sqid]) begin
      cmd.cpl_queued = 1'b1;
      parked_cpl.push_back(cmd);
      parked_delay.push_back(delay);
    end else begin
      queue_cpl(cmd, delay);
    end
  endfunction

  function void release_sq(int sqid);
    sqs_cmd commands[$];
    hold_sq[sqid] = 1'b0;
    hold_cpl_sq[sqid] = 1'b0;
    for (int i = 0; i < parked.size(); i++) begin
      if (parked[i].sqid == sqid) begin
        commands.push_back(parked[i]);
        parked.delete(i);
        i--;
      end
    end
    foreach (commands[i]) begin
      dispatch(commands[i]);
    end
    for (int i = 0; i < parked_cpl.size(); i++) begin
      if (parked_cpl[i].sqid == sqid) begin
        queue_cpl(parked_cpl[i], parked_delay[i]);
        parked_cpl.delete(i);
        parked_delay.delete(i);
        i--;
      end
    end
  endfunction

  function void queue_cpl(sqs_cmd cmd, int delay);
    cmd.cpl_queued = 1'b1;
    cmd.status = pick_status();
    cpl_queue.push_back(cmd);
    cpl_due.push_back(now + delay);
  endfunction

  function void accept(sqs_cmd cmd);
    by_key[sqs_ledger::key(cmd.tag, cmd.gen)] = cmd;
    if (cmd.aer) begin
      held.push_back(cmd);
    end else if (hold_sq[cmd.sqid]) begin
      parked.push_back(cmd);
    end else begin
      dispatch(cmd);
    end
  endfunction

  function void dispatch(sqs_cmd cmd);
    int pick;
    int total;
    total = cfg.read_weight + cfg.write_weight + cfg.none_weight;
    pick = rng.below(total);
    if (pick < cfg.read_weight) begin
      cmd.kind = KIND_READ;
      cmd.de = rng.below(NUM_DMA);
    end else if (pick < cfg.read_weight + cfg.write_weight) begin
      cmd.kind = KIND_WRITE;
      cmd.de = NUM_DMA + rng.below(NUM_DMA);
    end else begin
      cmd.kind = KIND_NONE;
    end
    if (cmd.kind == KIND_NONE) begin
      cmd.num_desc = 0;
      request_cpl(cmd, rng.range(0, cfg.cpl_delay_max));
      return;
    end
    cmd.num_desc = rng.range(1, cfg.desc_max);
    cmd.bursts = new[cmd.num_desc];
    for (int i = 0; i < cmd.num_desc; i++) begin
      desc_item_t item;
      cmd.bursts[i] = rng.range(1, cfg.burst_max);
      item.cmd = cmd;
      item.index = i;
      item.serial = cmd.serial * 256 + i;
      desc_queue[cmd.de].push_back(item);
    end
  endfunction

  // AER commands stay open until the test lets them complete
  function void complete_held();
    foreach (held[i]) begin
      queue_cpl(held[i], 1);
    end
    held.delete();
  endfunction

  function void drop(sqs_cmd cmd);
    int k = sqs_ledger::key(cmd.tag, cmd.gen);
    if (by_key.exists(k) && by_key[k] == cmd) begin
      by_key.delete(k);
    end
  endfunction

  function void on_release(sqs_cmd cmd, int cause);
    bit late = 1'b0;
    cmd.released = 1'b1;
    cmd.cause = cause;
    drop(cmd);
    for (int d = 0; d < NUM_DE; d++) begin
      for (int i = desc_queue[d].size() - 1; i >= (desc_valid[d] ? 1 : 0); i--) begin
        if (desc_queue[d][i].cmd == cmd) begin
          if (!late && rng.percent(cfg.late_pct)) begin
            late = 1'b1;
            late_descs++;
          end else begin
            desc_queue[d].delete(i);
          end
        end
      end
    end
    for (int i = cpl_queue.size() - 1; i >= (cpl_valid ? 1 : 0); i--) begin
      if (cpl_queue[i] == cmd) begin
        cpl_queue.delete(i);
        cpl_due.delete(i);
      end
    end
    for (int i = parked.size() - 1; i >= 0; i--) begin
      if (parked[i] == cmd) begin
        parked.delete(i);
      end
    end
    for (int i = parked_cpl.size() - 1; i >= 0; i--) begin
      if (parked_cpl[i] == cmd) begin
        parked_cpl.delete(i);
        parked_delay.delete(i);
      end
    end
  endfunction

  function void check_forward(int de, int tag, int gen, bit [DESC_W-1:0] payload);
    int unsigned serial = payload[127:96] * 256 + payload[95:88];
    sent_desc_t entry;
    if (!sent.exists(serial)) begin
      sqs_tb_log::error($sformatf("engine %0d was given a descriptor (tag %0d gen %0d serial %0d) that was not sent",
                                  de, tag, gen, serial));
      return;
    end
    entry = sent[serial];
    sent.delete(serial);
    if (entry.de != de || entry.tag != tag || entry.gen != gen || entry.payload != payload) begin
      sqs_tb_log::error($sformatf("descriptor %0d sent to engine %0d tag %0d gen %0d arrived at engine %0d tag %0d gen %0d",
                                  serial, entry.de, entry.tag, entry.gen, de, tag, gen));
    end
    if (entry.cmd.released) begin
      sqs_tb_log::error($sformatf("descriptor %0d of tag %0d gen %0d forwarded after its command was released",
                                  serial, tag, gen));
    end
  endfunction

  function void sample(longint cycle);
    now = cycle;
    for (int d = 0; d < NUM_DE; d++) begin
      if (desc_valid[d] && vif.o_desc_ready[d]) begin
        desc_item_t item = desc_queue[d].pop_front();
        sent_desc_t entry;
        entry.de = d;
        entry.tag = item.cmd.tag;
        entry.gen = item.cmd.gen;
        entry.payload = make_payload(item.cmd.serial, item.index, item.cmd.bursts[item.index],
                                     64'(item.serial) << 9);
        entry.cmd = item.cmd;
        sent[item.serial] = entry;
        desc_valid[d] = 0;
        descs_sent++;
        item.cmd.sent++;
        if (item.cmd.sent == item.cmd.num_desc && !item.cmd.released && !item.cmd.cpl_queued
            && rng.percent(cfg.early_cpl_pct)) begin
          queue_cpl(item.cmd, 0);
        end
      end
      if (done_ready[d] && vif.o_done_valid[d]) begin
        int k = sqs_ledger::key(vif.o_done_tag[d], vif.o_done_gen[d]);
        dones_seen++;
        if (!by_key.exists(k)) begin
          dones_unknown++;
        end else begin
          sqs_cmd cmd = by_key[k];
          if (cmd.de != d) begin
            sqs_tb_log::error($sformatf("done report for tag %0d on engine %0d, its descriptors went to %0d",
                                        cmd.tag, d, cmd.de));
          end
          cmd.done++;
          if (vif.o_done_flushed[d]) begin
            cmd.flushed_seen = 1'b1;
          end
          if (vif.o_done_err[d]) begin
            cmd.err_seen = 1'b1;
          end
          if (cmd.done > cmd.sent) begin
            sqs_tb_log::error($sformatf("tag %0d: %0d done reports for %0d descriptors", cmd.tag, cmd.done,
                                        cmd.sent));
          end
          if (cmd.done == cmd.num_desc && !cmd.cpl_queued && !cmd.flushed_seen) begin
            request_cpl(cmd, rng.range(0, cfg.cpl_delay_max));
          end
          if (cmd.done == cmd.num_desc && cmd.cpl_sent && !cmd.flushed_seen) begin
            drop(cmd);
          end
        end
      end
    end
    if (cpl_valid && vif.o_cpl_ready) begin
      sqs_cmd cmd = cpl_queue.pop_front();
      void'(cpl_due.pop_front());
      cpl_valid = 0;
      cmd.cpl_sent = 1'b1;
      cpls_sent++;
      if (cmd.done == cmd.num_desc && !cmd.flushed_seen) begin
        drop(cmd);
      end
    end
    if (rel_ready && vif.o_rel_valid) begin
      int k = sqs_ledger::key(vif.o_rel_tag, vif.o_rel_gen);
      ledger.note_release(vif.o_rel_tag, vif.o_rel_gen, vif.o_rel_cause);
      if (by_key.exists(k)) begin
        on_release(by_key[k], vif.o_rel_cause);
      end
    end
  endfunction

  function void drive();
    for (int d = 0; d < NUM_DE; d++) begin
      if (!desc_valid[d] && desc_queue[d].size() > 0 && !rng.percent(cfg.desc_gap_pct)) begin
        desc_item_t item = desc_queue[d][0];
        desc_valid[d] = 1;
        vif.i_desc_tag[d] <= TAG_W'(item.cmd.tag);
        vif.i_desc_gen[d] <= GEN_W'(item.cmd.gen);
        vif.i_desc_sqid[d] <= QID_W'(item.cmd.sqid);
        vif.i_desc_epoch[d] <= EPOCH_W'(item.cmd.epoch);
        vif.i_desc_payload[d] <= make_payload(item.cmd.serial, item.index, item.cmd.bursts[item.index],
                                              64'(item.serial) << 9);
      end
      done_ready[d] = rng.percent(cfg.done_ready_pct);
      vif.i_desc_valid[d] <= desc_valid[d];
      vif.i_done_ready[d] <= done_ready[d];
    end
    if (!cpl_valid && cpl_queue.size() > 0 && cpl_due[0] <= now && !rng.percent(cfg.cpl_gap_pct)) begin
      sqs_cmd cmd = cpl_queue[0];
      cpl_valid = 1;
      vif.i_cpl_tag <= TAG_W'(cmd.tag);
      vif.i_cpl_gen <= GEN_W'(cmd.gen);
      vif.i_cpl_sqid <= QID_W'(cmd.sqid);
      vif.i_cpl_cid <= CID_W'(cmd.cid);
      vif.i_cpl_epoch <= EPOCH_W'(cmd.epoch);
      vif.i_cpl_status <= cmd.status;
    end
    rel_ready = rng.percent(cfg.rel_ready_pct);
    vif.i_cpl_valid <= cpl_valid;
    vif.i_rel_ready <= rel_ready;
  endfunction
endclass
