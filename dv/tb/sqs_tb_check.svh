typedef struct {
  int sqid;
  longint fence_ack;
  longint last_burst;
  longint done;
  int latency;
} delete_result_t;

// hooks for the cycle targets
class sqs_perf;
  longint reset_start;
  int reset_latency[$];
  longint delete_start[NUM_Q];
  longint fence_ack[NUM_Q];
  longint last_burst[NUM_Q];
  delete_result_t deletes[$];

  function new();
    reset_start = -1;
    foreach (delete_start[q]) begin
      delete_start[q] = -1;
      fence_ack[q] = -1;
      last_burst[q] = -1;
    end
  endfunction

  function void note_cc_write(bit old_en, bit new_en, longint cycle);
    if (old_en && !new_en && reset_start < 0) begin
      reset_start = cycle;
    end
  endfunction

  function void note_rdy(bit rdy, longint cycle);
    if (!rdy && reset_start >= 0) begin
      reset_latency.push_back(int'(cycle - reset_start));
    end
    reset_start = -1;
  endfunction

  function void note_delete_start(int q, longint cycle);
    delete_start[q] = cycle;
    fence_ack[q] = -1;
  endfunction

  function void note_fence_ack(int q, longint cycle);
    fence_ack[q] = cycle;
  endfunction

  function void note_burst_end(int q, longint cycle);
    last_burst[q] = cycle;
  endfunction

  // latency counts from the later of the fence acknowledge and the last burst end of
  // the SQ's tags, and includes the firmware poll delay
  function void note_delete_done(int q, longint cycle);
    delete_result_t result;
    if (q >= NUM_Q || delete_start[q] < 0 || fence_ack[q] < delete_start[q]) begin
      return;
    end
    result.sqid = q;
    result.fence_ack = fence_ack[q];
    result.last_burst = last_burst[q];
    result.done = cycle;
    result.latency = int'(cycle - ((last_burst[q] > fence_ack[q]) ? last_burst[q] : fence_ack[q]));
    deletes.push_back(result);
    delete_start[q] = -1;
  endfunction

  function int max_reset_latency();
    int worst = 0;
    foreach (reset_latency[i]) begin
      if (reset_latency[i] > worst) begin
        worst = reset_latency[i];
      end
    end
    return worst;
  endfunction

  function int max_delete_latency();
    int worst = 0;
    foreach (deletes[i]) begin
      if (deletes[i].latency > worst) begin
        worst = deletes[i].latency;
      end
    end
    return worst;
  endfunction
endclass

typedef struct {
  int unsigned id;
  int unsigned len;
  int unsigned beats;
} check_burst_t;

// every started burst ends legally, and no address handshake reaches host memory for a
// deleted queue, or for any queue while the controller is down. a delete counts as done
// when firmware reads its done entry.
class sqs_axi_check;
  virtual sqs_eru_if vif;
  sqs_perf perf;

  check_burst_t reads[NUM_ENG][$];
  check_burst_t writes[NUM_ENG][$];
  check_burst_t responses[NUM_ENG][$];
  int w_beats[NUM_ENG];
  int w_early[NUM_ENG][$];

  int tag_owner[NUM_TAGS];
  longint tag_alloc[NUM_TAGS];
  longint sq_deleted_at[NUM_Q];
  bit fetch_blocked[NUM_Q];
  bit cq_blocked[NUM_Q];
  bit down;
  longint now;

  int bursts_ended;
  int addr_handshakes;
  int peak_outstanding[NUM_ENG];
  int peak_ids[NUM_ENG];

  function new(virtual sqs_eru_if vif);
    this.vif = vif;
    foreach (tag_owner[t]) begin
      tag_owner[t] = -1;
    end
    reset();
  endfunction

  function void reset();
    for (int e = 0; e < NUM_ENG; e++) begin
      reads[e].delete();
      writes[e].delete();
      responses[e].delete();
      w_beats[e] = 0;
      w_early[e].delete();
    end
    foreach (sq_deleted_at[q]) begin
      sq_deleted_at[q] = -1;
      fetch_blocked[q] = 0;
      cq_blocked[q] = 0;
    end
    down = 1'b1;
  endfunction

  function void note_alloc(int tag, int sqid, longint cycle);
    tag_owner[tag] = sqid;
    tag_alloc[tag] = cycle;
  endfunction

  function void note_sq_deleted(int q, longint cycle);
    if (q < NUM_Q) begin
      sq_deleted_at[q] = cycle;
      fetch_blocked[q] = 1'b1;
    end
  endfunction

  function void note_enable(int q);
    fetch_blocked[q] = 1'b0;
    if (q == 0) begin
      down = 1'b0;
    end
  endfunction

  function void note_cq_deleted(int q);
    if (q < NUM_Q) begin
      cq_blocked[q] = 1'b1;
    end
  endfunction

  function void note_cq_created(int q);
    if (q < NUM_Q) begin
      cq_blocked[q] = 1'b0;
    end
  endfunction

  function void note_rdy(bit rdy);
    if (!rdy) begin
      down = 1'b1;
      for (int e = 0; e < NUM_ENG; e++) begin
        if (outstanding(e) > 0) begin
          sqs_tb_log::error($sformatf("engine %0d has %0d bursts open when CSTS.RDY falls", e, outstanding(e)));
        end
      end
    end else begin
      down = 1'b0;
    end
  endfunction

  function int outstanding(int e);
    return reads[e].size() + writes[e].size() + responses[e].size() + w_early[e].size()
        + ((w_beats[e] > 0 && writes[e].size() == 0) ? 1 : 0);
  endfunction

  function int total_outstanding();
    int total = 0;
    for (int e = 0; e < NUM_ENG; e++) begin
      total += outstanding(e);
    end
    return total;
  endfunction

  function void check_access(int e, int id, string channel);
    addr_handshakes++;
    if (down && e != ENG_MSIX) begin
      sqs_tb_log::error($sformatf("%s on engine %0d (ID %0d) while the controller is down", channel, e, id));
    end
    if (e == ENG_FETCH) begin
      if (id >= NUM_Q || fetch_blocked[id]) begin
        sqs_tb_log::error($sformatf("fetch %s for SQ %0d after its delete reported done", channel, id));
      end
    end else if (e == ENG_CQP) begin
      if (id >= NUM_Q || cq_blocked[id]) begin
        sqs_tb_log::error($sformatf("CQ post %s for CQ %0d after its delete reported done", channel, id));
      end
    end else if (e != ENG_MSIX) begin
      if (id >= NUM_TAGS) begin
        sqs_tb_log::error($sformatf("%s on engine %0d with ID %0d, not a tag", channel, e, id));
      end else if (tag_owner[id] >= 0 && sq_deleted_at[tag_owner[id]] > tag_alloc[id]) begin
        sqs_tb_log::error($sformatf("%s on engine %0d for tag %0d of SQ %0d after its delete reported done",
                                    channel, e, id, tag_owner[id]));
      end
    end
  endfunction

  function void burst_end(int e, int id);
    bursts_ended++;
    if (e >= ENG_RD0 && e < ENG_CQP && id < NUM_TAGS && tag_owner[id] >= 0) begin
      perf.note_burst_end(tag_owner[id], now);
    end
  endfunction

  function void sample(longint cycle);
    now = cycle;
    note_peaks();
    for (int e = 0; e < NUM_ENG; e++) begin
      // read address and data
      if (vif.i_tap_arvalid[e] && vif.i_tap_arready[e]) begin
        check_burst_t burst;
        burst.id = vif.i_tap_arid[e];
        burst.len = vif.tb_arlen[e];
        burst.beats = 0;
        reads[e].push_back(burst);
        check_access(e, burst.id, "AR");
      end
      if (vif.i_tap_rvalid[e] && vif.i_tap_rready[e]) begin
        if (reads[e].size() == 0) begin
          sqs_tb_log::error($sformatf("R beat on engine %0d with no read outstanding", e));
        end else begin
          if (vif.i_tap_rid[e] != reads[e][0].id) begin
            sqs_tb_log::error($sformatf("R beat on engine %0d with ID %0d, the open burst has ID %0d", e,
                                        vif.i_tap_rid[e], reads[e][0].id));
          end
          if (vif.i_tap_rlast[e] != (reads[e][0].beats == reads[e][0].len)) begin
            sqs_tb_log::error($sformatf("RLAST %0b on beat %0d of a %0d-beat read on engine %0d",
                                        vif.i_tap_rlast[e], reads[e][0].beats + 1, reads[e][0].len + 1, e));
          end
          reads[e][0].beats++;
          if (vif.i_tap_rlast[e] || reads[e][0].beats > reads[e][0].len) begin
            burst_end(e, reads[e][0].id);
            void'(reads[e].pop_front());
          end
        end
      end

      // write address, data and response
      if (vif.i_tap_awvalid[e] && vif.i_tap_awready[e]) begin
        check_burst_t burst;
        burst.id = vif.i_tap_awid[e];
        burst.len = vif.tb_awlen[e];
        burst.beats = 0;
        check_access(e, burst.id, "AW");
        if (w_early[e].size() > 0) begin
          int beats = w_early[e].pop_front();
          if (beats != burst.len + 1) begin
            sqs_tb_log::error($sformatf("%0d-beat write on engine %0d sent %0d beats before its AW",
                                        burst.len + 1, e, beats));
          end
          responses[e].push_back(burst);
        end else begin
          writes[e].push_back(burst);
        end
      end
      if (vif.i_tap_wvalid[e] && vif.i_tap_wready[e]) begin
        w_beats[e]++;
        if (writes[e].size() > 0) begin
          if (vif.i_tap_wlast[e] != (w_beats[e] == writes[e][0].len + 1)) begin
            sqs_tb_log::error($sformatf("WLAST %0b on beat %0d of a %0d-beat write on engine %0d",
                                        vif.i_tap_wlast[e], w_beats[e], writes[e][0].len + 1, e));
          end
          if (vif.i_tap_wlast[e] || w_beats[e] > writes[e][0].len) begin
            responses[e].push_back(writes[e].pop_front());
            w_beats[e] = 0;
          end
        end else if (vif.i_tap_wlast[e]) begin
          w_early[e].push_back(w_beats[e]);
          w_beats[e] = 0;
        end
      end
      if (vif.i_tap_bvalid[e] && vif.i_tap_bready[e]) begin
        int index = -1;
        for (int i = 0; i < responses[e].size(); i++) begin
          if (index < 0 && responses[e][i].id == vif.i_tap_bid[e]) begin
            index = i;
          end
        end
        if (index < 0) begin
          sqs_tb_log::error($sformatf("B on engine %0d with ID %0d for no finished write", e, vif.i_tap_bid[e]));
        end else begin
          burst_end(e, responses[e][index].id);
          responses[e].delete(index);
        end
      end
    end
  endfunction

  function int distinct_ids(int e);
    bit seen[int];
    for (int i = 0; i < reads[e].size(); i++) begin
      seen[reads[e][i].id] = 1'b1;
    end
    for (int i = 0; i < writes[e].size(); i++) begin
      seen[writes[e][i].id] = 1'b1;
    end
    for (int i = 0; i < responses[e].size(); i++) begin
      seen[responses[e][i].id] = 1'b1;
    end
    return seen.num();
  endfunction

  function void note_peaks();
    for (int e = 0; e < NUM_ENG; e++) begin
      int ids = distinct_ids(e);
      if (outstanding(e) > peak_outstanding[e]) begin
        peak_outstanding[e] = outstanding(e);
      end
      if (ids > peak_ids[e]) begin
        peak_ids[e] = ids;
        if (ids > TRACK_DEPTH) begin
          sqs_tb_log::note($sformatf("engine %0d has %0d IDs outstanding", e, ids));
        end
      end
    end
  endfunction

  function void check_idle(string where, bit with_msix = 1'b1);
    for (int e = 0; e < NUM_ENG; e++) begin
      if (outstanding(e) > 0 && (with_msix || e != ENG_MSIX)) begin
        sqs_tb_log::error($sformatf("%s: engine %0d has %0d bursts open", where, e, outstanding(e)));
      end
    end
  endfunction
endclass
