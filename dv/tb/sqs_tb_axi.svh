// token bucket for one link direction, shared by the ports of that direction
class sqs_link;
  int unsigned tokens;
  int unsigned rate;
  int unsigned cost;

  function new(int unsigned rate, int unsigned cost);
    this.rate = rate;
    this.cost = cost;
    tokens = 0;
  endfunction

  function void tick();
    tokens += rate;
    if (tokens > 2 * cost) begin
      tokens = 2 * cost;
    end
  endfunction

  function bit take(int unsigned amount);
    if (tokens < amount) begin
      return 1'b0;
    end
    tokens -= amount;
    return 1'b1;
  endfunction

endclass

// engine side of one engine's AXI port
class sqs_axi_master;
  virtual sqs_eru_if vif;
  sqs_tb_cfg cfg;
  sqs_rng rng;
  int eng;

  sqs_burst ar_queue[$];
  sqs_burst aw_queue[$];
  sqs_burst w_queue[$];
  sqs_burst r_pending[$];
  sqs_burst b_pending[$];
  sqs_burst finished[$];

  bit ar_valid;
  bit aw_valid;
  bit w_valid;
  bit w_last;
  bit r_ready;
  bit b_ready;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, int eng, longint unsigned seed);
    this.vif = vif;
    this.cfg = cfg;
    this.eng = eng;
    rng = new(seed, 1000 + eng);
  endfunction

  function void reset();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    r_pending.delete();
    b_pending.delete();
    finished.delete();
    ar_valid = 0;
    aw_valid = 0;
    w_valid = 0;
    w_last = 0;
    r_ready = 0;
    b_ready = 0;
  endfunction

  function void push(sqs_burst burst);
    if (burst.write) begin
      aw_queue.push_back(burst);
      w_queue.push_back(burst);
    end else begin
      ar_queue.push_back(burst);
    end
  endfunction

  // every write burst sits in aw_queue or b_pending, so w_queue adds nothing
  function int outstanding();
    return ar_queue.size() + aw_queue.size() + r_pending.size() + b_pending.size();
  endfunction

  function bit idle();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0
        && r_pending.size() == 0 && b_pending.size() == 0;
  endfunction

  // only bursts whose address was never presented can be taken back
  function int withdraw(int unsigned cookie, bit all);
    int count = 0;
    for (int i = ar_queue.size() - 1; i >= 0; i--) begin
      if (!ar_queue[i].presented && (all || ar_queue[i].cookie == cookie)) begin
        ar_queue.delete(i);
        count++;
      end
    end
    for (int i = aw_queue.size() - 1; i >= 0; i--) begin
      if (!aw_queue[i].presented && (all || aw_queue[i].cookie == cookie)) begin
        for (int j = w_queue.size() - 1; j >= 0; j--) begin
          if (w_queue[j] == aw_queue[i]) begin
            w_queue.delete(j);
          end
        end
        aw_queue.delete(i);
        count++;
      end
    end
    return count;
  endfunction

  function void zero_strobes(int unsigned cookie, bit all);
    foreach (w_queue[i]) begin
      if (all || w_queue[i].cookie == cookie) begin
        w_queue[i].zero_strobe = 1'b1;
      end
    end
  endfunction

  function void sample();
    if (ar_valid && vif.i_tap_arready[eng]) begin
      sqs_burst burst = ar_queue.pop_front();
      burst.addr_done = 1'b1;
      r_pending.push_back(burst);
      ar_valid = 0;
    end
    if (r_ready && vif.i_tap_rvalid[eng]) begin
      int index = -1;
      foreach (r_pending[i]) begin
        if (index < 0 && r_pending[i].id == vif.i_tap_rid[eng]) begin
          index = i;
        end
      end
      if (index < 0) begin
        sqs_tb_log::error($sformatf("engine %0d: R beat with ID %0d matches no burst", eng,
                                    vif.i_tap_rid[eng]));
      end else begin
        sqs_burst burst = r_pending[index];
        burst.beats++;
        if (vif.i_tap_rresp[eng] > burst.resp) begin
          burst.resp = vif.i_tap_rresp[eng];
        end
        if (vif.i_tap_rlast[eng]) begin
          burst.data_done = 1'b1;
          r_pending.delete(index);
          finished.push_back(burst);
        end
      end
    end
    if (aw_valid && vif.i_tap_awready[eng]) begin
      sqs_burst burst = aw_queue.pop_front();
      burst.addr_done = 1'b1;
      b_pending.push_back(burst);
      aw_valid = 0;
    end
    if (w_valid && vif.i_tap_wready[eng]) begin
      sqs_burst burst = w_queue[0];
      burst.beats++;
      if (w_last) begin
        burst.data_done = 1'b1;
        void'(w_queue.pop_front());
      end
      w_valid = 0;
    end
    if (b_ready && vif.i_tap_bvalid[eng]) begin
      int index = -1;
      foreach (b_pending[i]) begin
        if (index < 0 && b_pending[i].id == vif.i_tap_bid[eng] && b_pending[i].data_done) begin
          index = i;
        end
      end
      if (index < 0) begin
        sqs_tb_log::error($sformatf("engine %0d: B with ID %0d matches no burst", eng,
                                    vif.i_tap_bid[eng]));
      end else begin
        sqs_burst burst = b_pending[index];
        burst.resp = vif.i_tap_bresp[eng];
        b_pending.delete(index);
        finished.push_back(burst);
      end
    end
  endfunction

  // a burst with a partner on the other channel waits until both can be presented together
  function void drive();
    bit pair_ready = ar_queue.size() > 0 && aw_queue.size() > 0 && ar_queue[0].partner == aw_queue[0]
        && !ar_valid && !aw_valid;
    if (!ar_valid && ar_queue.size() > 0 && (ar_queue[0].partner == null || pair_ready)) begin
      ar_valid = 1;
      ar_queue[0].presented = 1'b1;
      vif.i_tap_arid[eng] <= AXI_ID_W'(ar_queue[0].id);
      vif.tb_arlen[eng] <= 8'(ar_queue[0].len);
    end
    if (!aw_valid && aw_queue.size() > 0 && (aw_queue[0].partner == null || pair_ready)) begin
      aw_valid = 1;
      aw_queue[0].presented = 1'b1;
      vif.i_tap_awid[eng] <= AXI_ID_W'(aw_queue[0].id);
      vif.tb_awlen[eng] <= 8'(aw_queue[0].len);
    end
    if (!w_valid && w_queue.size() > 0 && w_queue[0].presented && !rng.percent(cfg.wgap_pct)) begin
      sqs_burst burst = w_queue[0];
      w_valid = 1;
      w_last = burst.beats == burst.len;
      vif.i_tap_wlast[eng] <= w_last;
      vif.i_tap_wstrb[eng] <= burst.zero_strobe ? '0 : '1;
    end
    r_ready = rng.percent(cfg.rready_pct);
    b_ready = rng.percent(cfg.bready_pct);
    vif.i_tap_arvalid[eng] <= ar_valid;
    vif.i_tap_awvalid[eng] <= aw_valid;
    vif.i_tap_wvalid[eng] <= w_valid;
    vif.i_tap_rready[eng] <= r_ready;
    vif.i_tap_bready[eng] <= b_ready;
  endfunction
endclass

typedef struct {
  int unsigned id;
  int unsigned len;
  longint due;
  int unsigned beat;
  bit [1:0] resp;
  int unsigned error_beat;
  bit every_beat;
} host_read_t;

typedef struct {
  int unsigned id;
  bit [1:0] resp;
  longint due;
} host_write_t;

// host memory side of one engine's AXI port
class sqs_host_port;
  virtual sqs_eru_if vif;
  sqs_tb_cfg cfg;
  sqs_rng rng;
  sqs_link link_rd;
  sqs_link link_wr;
  sqs_axi_master peer;
  int eng;

  int unsigned slverr_permille;
  int unsigned decerr_permille;
  longint stall_until;
  int unsigned read_cap;

  // test controls: a beat's share of the link, an error on every beat of a read,
  // a forced response for the next bursts (-1 for all), B responses held by ID
  int unsigned beat_cost;
  bit unlimited;
  bit error_every_beat;
  bit [1:0] forced_resp;
  int forced_count;
  int forced_id = -1;
  bit b_held[int unsigned];

  host_read_t reads[$];
  int unsigned aw_ids[$];
  int unsigned w_bursts_done;
  int unsigned w_beats;
  host_write_t writes[$];

  bit ar_ready;
  bit aw_ready;
  bit w_ready;
  bit r_valid;
  bit b_valid;
  int b_index;

  longint now;

  function new(virtual sqs_eru_if vif, sqs_tb_cfg cfg, int eng, sqs_link link_rd,
               sqs_link link_wr, longint unsigned seed);
    this.vif = vif;
    this.cfg = cfg;
    this.eng = eng;
    this.link_rd = link_rd;
    this.link_wr = link_wr;
    rng = new(seed, 2000 + eng);
    slverr_permille = cfg.slverr_permille;
    decerr_permille = cfg.decerr_permille;
    read_cap = 64;
    stall_until = 0;
    beat_cost = cfg.link_den;
    forced_count = 0;
  endfunction

  function void reset();
    reads.delete();
    aw_ids.delete();
    writes.delete();
    w_bursts_done = 0;
    w_beats = 0;
    ar_ready = 0;
    aw_ready = 0;
    w_ready = 0;
    r_valid = 0;
    b_valid = 0;
  endfunction

  function bit [1:0] pick_resp(int unsigned id);
    if (forced_count != 0 && (forced_id < 0 || forced_id == id)) begin
      if (forced_count > 0) begin
        forced_count--;
      end
      return forced_resp;
    end
    if (rng.permille(decerr_permille)) begin
      return 2'b11;
    end
    if (rng.permille(slverr_permille)) begin
      return 2'b10;
    end
    return 2'b00;
  endfunction

  function void stall(int cycles);
    stall_until = now + cycles;
  endfunction

  function void end_stall();
    stall_until = now;
  endfunction

  function bit link_take(sqs_link link);
    return unlimited || link.take(beat_cost);
  endfunction

  function bit idle();
    return reads.size() == 0 && aw_ids.size() == 0 && writes.size() == 0 && w_beats == 0
        && w_bursts_done == 0;
  endfunction

  function void sample(longint cycle);
    now = cycle;
    if (ar_ready && vif.i_tap_arvalid[eng]) begin
      host_read_t read;
      read.id = vif.i_tap_arid[eng];
      read.len = vif.tb_arlen[eng];
      read.due = now + cfg.rd_latency;
      read.beat = 0;
      read.resp = pick_resp(read.id);
      read.error_beat = cfg.beat_errors ? rng.below(read.len + 1) : read.len;
      read.every_beat = error_every_beat;
      reads.push_back(read);
    end
    if (r_valid && vif.i_tap_rready[eng]) begin
      r_valid = 0;
      if (reads[0].beat == reads[0].len) begin
        void'(reads.pop_front());
      end else begin
        reads[0].beat++;
      end
    end
    if (aw_ready && vif.i_tap_awvalid[eng]) begin
      aw_ids.push_back(vif.i_tap_awid[eng]);
    end
    if (w_ready && vif.i_tap_wvalid[eng]) begin
      w_beats++;
      if (vif.i_tap_wlast[eng]) begin
        w_bursts_done++;
        w_beats = 0;
      end
    end
    if (b_valid && vif.i_tap_bready[eng]) begin
      b_valid = 0;
      writes.delete(b_index);
    end
    while (w_bursts_done > 0 && aw_ids.size() > 0) begin
      host_write_t write;
      write.id = aw_ids.pop_front();
      write.resp = pick_resp(write.id);
      write.due = now + cfg.wr_latency;
      writes.push_back(write);
      w_bursts_done--;
    end
  endfunction

  function void drive();
    bit stalled = now < stall_until;
    ar_ready = !stalled && reads.size() < read_cap && rng.percent(cfg.arready_pct);
    aw_ready = !stalled && aw_ids.size() < 64 && rng.percent(cfg.awready_pct);
    // wready waits for wvalid so that an idle port takes no share of the link
    w_ready = !stalled && peer.w_valid && link_take(link_wr);
    if (!r_valid && !stalled && reads.size() > 0 && reads[0].due <= now && link_take(link_rd)) begin
      host_read_t read = reads[0];
      r_valid = 1;
      vif.i_tap_rid[eng] <= AXI_ID_W'(read.id);
      vif.i_tap_rlast[eng] <= read.beat == read.len;
      vif.i_tap_rresp[eng] <= (read.every_beat || read.beat == read.error_beat) ? read.resp : 2'b00;
    end
    // responses of one ID stay in order; a held ID lets later IDs pass
    if (!b_valid && !stalled) begin
      bit blocked[int unsigned];
      for (int i = 0; i < writes.size() && !b_valid; i++) begin
        if (writes[i].due <= now && !b_held.exists(writes[i].id) && !blocked.exists(writes[i].id)) begin
          b_valid = 1;
          b_index = i;
          vif.i_tap_bid[eng] <= AXI_ID_W'(writes[i].id);
          vif.i_tap_bresp[eng] <= writes[i].resp;
        end
        blocked[writes[i].id] = 1'b1;
      end
    end
    vif.i_tap_arready[eng] <= ar_ready;
    vif.i_tap_awready[eng] <= aw_ready;
    vif.i_tap_wready[eng] <= w_ready;
    vif.i_tap_rvalid[eng] <= r_valid;
    vif.i_tap_bvalid[eng] <= b_valid;
  endfunction
endclass
