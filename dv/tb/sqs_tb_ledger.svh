// commands in flight as the neighbors see them, one completion each unless a
// controller reset covers it
class sqs_ledger;
  sqs_cmd inflight[NUM_Q][int];
  sqs_cmd live_by_key[int];
  sqs_cmd release_due[int];
  sqs_cmd release_maybe[int];
  bit [STATUS_W-1:0] cause_status[NUM_CAUSE];
  int sq_cq[NUM_Q];

  int accepted;
  int completions;
  int normal_completions;
  int abort_completions;
  int releases;
  int covered_by_reset;
  int sq_completions[NUM_Q];

  function new();
    foreach (cause_status[c]) begin
      cause_status[c] = 16'h8000 | (16'(c) << 8) | 16'h00a5;
    end
    foreach (sq_cq[q]) begin
      sq_cq[q] = 0;
    end
  endfunction

  static function int key(int tag, int gen);
    return (gen << 16) | tag;
  endfunction

  function bit busy(int sqid, int cid);
    return inflight[sqid].exists(cid);
  endfunction

  function int count();
    int total = 0;
    foreach (inflight[q]) begin
      total += inflight[q].num();
    end
    return total;
  endfunction

  function int count_sq(int sqid);
    return inflight[sqid].num();
  endfunction

  // a random accepted command still in flight, or null
  function sqs_cmd pick(sqs_rng rng);
    int start = rng.below(NUM_Q);
    for (int i = 0; i < NUM_Q; i++) begin
      int q = (start + i) % NUM_Q;
      int cid;
      int steps = rng.below(inflight[q].num() + 1);
      if (inflight[q].first(cid)) begin
        do begin
          if (inflight[q][cid].accepted && steps == 0) begin
            return inflight[q][cid];
          end
          if (steps > 0) begin
            steps--;
          end
        end while (inflight[q].next(cid));
      end
    end
    return null;
  endfunction

  function void note_fetch(sqs_cmd cmd);
    inflight[cmd.sqid][cmd.cid] = cmd;
  endfunction

  function void note_refused(sqs_cmd cmd);
    inflight[cmd.sqid].delete(cmd.cid);
  endfunction

  function void note_accepted(sqs_cmd cmd);
    int k = key(cmd.tag, cmd.gen);
    accepted++;
    if (live_by_key.exists(k)) begin
      sqs_tb_log::error($sformatf("tag %0d gen %0d given to SQ %0d CID 0x%0h while SQ %0d CID 0x%0h still holds it",
                                  cmd.tag, cmd.gen, cmd.sqid, cmd.cid, live_by_key[k].sqid,
                                  live_by_key[k].cid));
    end
    live_by_key[k] = cmd;
    // the tag came round again, so an earlier DATA_ERR completion of it had no abort
    release_maybe.delete(k);
  endfunction

  function int cause_of(bit [STATUS_W-1:0] status);
    foreach (cause_status[c]) begin
      if (cause_status[c] == status) begin
        return c;
      end
    end
    return -1;
  endfunction

  function void note_cqe(int cqid, int sqid, int cid, bit [STATUS_W-1:0] status, longint cycle);
    sqs_cmd cmd;
    int cause;
    int k;
    if (sqid >= NUM_Q || !inflight[sqid].exists(cid)) begin
      sqs_tb_log::error($sformatf("completion for SQ %0d CID 0x%0h, which is not in flight", sqid, cid));
      return;
    end
    cmd = inflight[sqid][cid];
    inflight[sqid].delete(cid);
    k = key(cmd.tag, cmd.gen);
    if (live_by_key.exists(k) && live_by_key[k] == cmd) begin
      live_by_key.delete(k);
    end
    cmd.cqe_cycle = cycle;
    cmd.cqe_status = status;
    completions++;
    sq_completions[sqid]++;
    if (!cmd.accepted) begin
      sqs_tb_log::error($sformatf("completion for SQ %0d CID 0x%0h before its insert was answered", sqid, cid));
    end
    if (cqid != sq_cq[sqid]) begin
      sqs_tb_log::error($sformatf("completion for SQ %0d posted to CQ %0d, bound to CQ %0d", sqid, cqid,
                                  sq_cq[sqid]));
    end
    cause = cause_of(status);
    if (cause < 0) begin
      normal_completions++;
      if (!cmd.cpl_sent || status != cmd.status) begin
        sqs_tb_log::error($sformatf("SQ %0d CID 0x%0h completed with status 0x%0h, requested %s0x%0h",
                                    sqid, cid, status, cmd.cpl_sent ? "" : "nothing, ", cmd.status));
      end
      return;
    end
    if (cmd.released) begin
      abort_completions++;
      if (cause != cmd.cause) begin
        sqs_tb_log::error($sformatf("SQ %0d CID 0x%0h released with cause %0d, completed with status 0x%0h",
                                    sqid, cid, cmd.cause, status));
      end
    end else if (cause == CAUSE_DATA_ERR && cmd.cpl_sent) begin
      // a normal completion of a command whose data had an AXI error, or its abort
      normal_completions++;
      cmd.cause = cause;
      release_maybe[k] = cmd;
    end else begin
      abort_completions++;
      cmd.cause = cause;
      release_due[k] = cmd;
    end
  endfunction

  function void note_release(int tag, int gen, int cause);
    int k = key(tag, gen);
    releases++;
    if (release_due.exists(k)) begin
      if (release_due[k].cause != cause) begin
        sqs_tb_log::error($sformatf("tag %0d gen %0d released with cause %0d after a completion for cause %0d",
                                    tag, gen, cause, release_due[k].cause));
      end
      release_due.delete(k);
      return;
    end
    if (release_maybe.exists(k)) begin
      if (cause != CAUSE_DATA_ERR) begin
        sqs_tb_log::error($sformatf("tag %0d gen %0d released with cause %0d after a DATA_ERR completion",
                                    tag, gen, cause));
      end
      normal_completions--;
      abort_completions++;
      release_maybe.delete(k);
      return;
    end
    if (live_by_key.exists(k)) begin
      live_by_key[k].released = 1'b1;
      live_by_key[k].cause = cause;
      return;
    end
    sqs_tb_log::error($sformatf("release of tag %0d gen %0d, which no command holds", tag, gen));
  endfunction

  // a controller reset covers every command in flight
  function void clear();
    covered_by_reset += count();
    foreach (inflight[q]) begin
      inflight[q].delete();
    end
    live_by_key.delete();
    release_due.delete();
    release_maybe.delete();
  endfunction

  function void check_drained(string where);
    if (release_due.num() > 0) begin
      foreach (release_due[k]) begin
        sqs_tb_log::error($sformatf("%s: abort completion of SQ %0d CID 0x%0h got no release", where,
                                    release_due[k].sqid, release_due[k].cid));
        break;
      end
    end
    for (int q = 0; q < NUM_Q; q++) begin
      int cid;
      if (inflight[q].first(cid)) begin
        sqs_tb_log::error($sformatf("%s: %0d commands of SQ %0d have no completion, first CID 0x%0h (tag %0d)",
                                    where, inflight[q].num(), q, cid, inflight[q][cid].tag));
      end
    end
  endfunction
endclass
