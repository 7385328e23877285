virtual class tag_test;
  tag_env env;
  tag_log log;
  string  name;

  function new(tag_env env, string name);
    this.env  = env;
    this.log  = env.log;
    this.name = name;
  endfunction

  // directed tests drive their own errors and flushes
  virtual function void configure(tag_knobs knobs);
    knobs.err_rate   = 0;
    knobs.flush_rate = 0;
  endfunction

  pure virtual task body();

  task ticks(int count);
    repeat (count) env.tick();
  endtask

  task wait_taken(tag_req req, int limit = 2000);
    repeat (limit) begin
      if (req.taken >= 0) begin
        return;
      end
      env.tick();
    end
    log.error($sformatf("request not taken within %0d cycles", limit));
  endtask

  task insert(int sqid, output tag_cmd cmd, input int cid = -1, input bit aer = 1'b0);
    tag_req req;
    if (cid < 0) begin
      cid = env.fetch.free_cid(sqid);
    end
    req = env.fetch.push(sqid, cid, env.qctx.epoch[sqid], aer);
    repeat (2000) begin
      if (req.answered) begin
        break;
      end
      env.tick();
    end
    // the command processor hears of the command one cycle after the response
    env.tick();
    cmd = req.cmd;
    if (cmd == null) begin
      log.error($sformatf("insert on sqid %0d was not accepted", sqid));
    end
  endtask

  task wait_received(int engine, int count, int limit = 500);
    repeat (limit) begin
      if (env.engines[engine].received >= count) begin
        return;
      end
      env.tick();
    end
    log.error($sformatf(
              "engine %0d received %0d descriptors, expected %0d",
              engine,
              env.engines[engine].received,
              count
              ));
  endtask

  task give_descs(tag_cmd cmd, int engine, int count);
    int earlier = env.engines[engine].received;
    for (int i = 0; i < count; i++) begin
      tag_req req = env.cp.desc(cmd, engine);
      wait_taken(req);
    end
    wait_received(engine, earlier + count);
  endtask

  // wait until no request is pending and no output is owed
  task settle(int limit = 5000);
    repeat (limit) begin
      env.tick();
      if (env.requests_idle() && env.teardown.idle() && model_quiet()) begin
        ticks(4);
        return;
      end
      if (log.errors > 10) begin
        return;
      end
    end
    log.error($sformatf("the table did not settle within %0d cycles", limit));
    env.model.check_quiet(1'b0);
  endtask

  function bit model_quiet();
    foreach (env.model.active[id]) begin
      tag_life life = env.model.active[id];
      bit quiet = 1'b0;
      foreach (life.worlds[i]) begin
        quiet |= life.worlds[i].owes_nothing();
      end
      if (!quiet) begin
        return 1'b0;
      end
    end
    return env.model.inserts.size() == 0;
  endfunction

  task walk(int slot, int sqid, bit find, int cid, cause_e cause, output bit found,
            output longint cycles, input int limit = 20000);
    longint start = env.shared.cycle;
    env.teardown.start(slot, sqid, find, cid, cause);
    env.tick();
    repeat (limit) begin
      if (!env.teardown.slot_walking[slot]) begin
        break;
      end
      env.tick();
    end
    if (env.teardown.slot_walking[slot]) begin
      log.error($sformatf("walk on slot %0d did not end within %0d cycles", slot, limit));
    end
    env.teardown.slot_busy[slot] = 1'b0;
    found = env.teardown.last_found[slot];
    cycles = env.shared.cycle - start;
  endtask

  task delete_walk(int sqid);
    bit found;
    longint cycles;
    walk(0, sqid, 1'b0, 0, CAUSE_SQ_DELETED, found, cycles);
  endtask

  // end every live command on the queues and check the table is empty
  task clean(int queues = NUM_Q);
    foreach (env.engines[d]) begin
      env.engines[d].paused = 1'b0;
    end
    settle();
    for (int q = 0; q < queues; q++) begin
      if (env.model.live_high[q] > 0) begin
        delete_walk(q);
      end
    end
    settle();
    if (env.model.live_count() != 0) begin
      log.error($sformatf("%0d tags still live after the clean-up", env.model.live_count()));
    end
  endtask

  // queue numbers fold onto the queues there are, so small builds run the same steps
  function int sq(int number);
    return number % NUM_Q;
  endfunction

  function void expect_true(bit condition, string text);
    if (!condition) begin
      log.error(text);
    end
  endfunction
endclass

// random operation mixes with back-pressure on every output
class tag_random_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  function void configure(tag_knobs knobs);
  endfunction

  task body();
    int cycles = 20000;
    void'($value$plusargs("CYCLES=%d", cycles));
    env.reset();
    env.shared.random_on = 1'b1;
    env.run(cycles);
    env.drain();
  endtask
endclass

// short command lives on few queues, so tags are reused quickly and stale requests meet new owners
class tag_reuse_test extends tag_random_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  function void configure(tag_knobs knobs);
    knobs.insert_rate = 90;
    knobs.cpl_rate = 90;
    knobs.desc_rate = 40;
    knobs.stale_rate = 15;
    knobs.latency = $urandom_range(1, 8);
    knobs.queues = $urandom_range(1, 3);
    knobs.max_descs = 2;
    knobs.abort_rate = 20;
  endfunction
endclass

// every ordered pair of operation kinds on one tag in consecutive cycles
class tag_pairs_test extends tag_test;
  int hits[5][5];
  string names[5] = '{"descriptor", "done", "completion", "abort", "flushed done"};

  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  function void configure(tag_knobs knobs);
    super.configure(knobs);
    knobs.latency = 2;
  endfunction

  function tag_req present(int kind, tag_cmd cmd);
    case (kind)
      0: return env.cp.desc(cmd, 0);
      1, 4: begin
        tag_req req = env.engines[0].report_next(kind == 4, 1'b0);
        return (req != null) ? req : env.engines[0].report(cmd.tag, cmd.gen, kind == 4, 1'b0);
      end
      2: return env.cp.cpl(cmd, env.cp.pick_status());
      default: return env.events.abort(cmd.tag, cmd.gen, CAUSE_DATA_ERR);
    endcase
  endfunction

  task body();
    env.reset();
    env.all_ready(1'b1);
    for (int round = 0; round < 2; round++) begin
      for (int count = 0; count < 3; count++) begin
        for (int first = 0; first < 5; first++) begin
          for (int second = 0; second < 5; second++) begin
            tag_cmd cmd;
            tag_req one;
            tag_req two;
            env.engines[0].paused = 1'b1;
            insert(sq(1 + round), cmd);
            give_descs(cmd, 0, count);
            one = present(first, cmd);
            wait_taken(one);
            two = present(second, cmd);
            wait_taken(two);
            if (two.taken == one.taken + 1) begin
              hits[first][second]++;
            end
            env.engines[0].paused = 1'b0;
            void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_ABORT_REQ));
            settle();
            if (log.errors != 0) begin
              return;
            end
          end
        end
      end
    end
    foreach (hits[first, second]) begin
      if (hits[first][second] == 0) begin
        log.error($sformatf(
                  "%s then %s never taken on consecutive cycles", names[first], names[second]));
      end
    end
    log.note($sformatf("back-to-back pairs: %p", hits));
    env.drain();
  endtask
endclass

// insert and unlink on one queue in the same or neighbouring cycles, then a walk checks the list
class tag_tail_test extends tag_test;
  int hits[4][3][4];

  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    env.reset();
    env.all_ready(1'b1);
    for (int round = 0; round < 3; round++) begin
      for (int length = 1; length <= 3; length++) begin
        for (int victim = 0; victim < 3; victim++) begin
          for (int offset = -1; offset <= 2; offset++) begin
            tag_cmd cmds[$];
            tag_cmd added;
            tag_cmd last;
            tag_cmd target;
            tag_req ins;
            tag_req cpl;
            int sqid = sq(1 + round % 2);
            if ((victim == 1 && length < 2) || (victim == 2 && length < 3)) begin
              continue;
            end
            for (int i = 0; i < length; i++) begin
              tag_cmd cmd;
              insert(sqid, cmd);
              cmds.push_back(cmd);
            end
            ticks(2);
            // victim 0 is the tail, 1 the head, 2 the tail's predecessor
            target = (victim == 0) ? cmds[length-1] : (victim == 1) ? cmds[0] : cmds[length-2];
            case (offset)
              -1: begin
                cpl = env.cp.cpl(target, env.cp.pick_status());
                wait_taken(cpl);
                ins = env.fetch.push_good(sqid);
                wait_taken(ins);
              end
              0: begin
                ins = env.fetch.push_good(sqid);
                cpl = env.cp.cpl(target, env.cp.pick_status());
                wait_taken(ins);
                wait_taken(cpl);
              end
              default: begin
                ins = env.fetch.push_good(sqid);
                wait_taken(ins);
                if (offset == 2) begin
                  ticks(1);
                end
                cpl = env.cp.cpl(target, env.cp.pick_status());
                wait_taken(cpl);
              end
            endcase
            if (cpl.taken - ins.taken == offset) begin
              hits[length][victim][offset+1]++;
            end
            insert(sqid, last);
            ticks(4);
            delete_walk(sqid);
            settle();
            expect_true(!env.now.q_live[sqid], $sformatf("o_q_live[%0d] set after the walk", sqid));
            if (log.errors != 0) begin
              return;
            end
          end
        end
      end
    end
    for (int length = 1; length <= 3; length++) begin
      if (hits[length][0][1] == 0 || hits[length][0][2] == 0) begin
        log.error($sformatf(
                  "list of %0d: unlink of the tail with an insert in the same or the next cycle not reached",
                  length
                  ));
      end
    end
    log.note($sformatf("insert/unlink offsets reached (length, victim, offset -1..2): %p", hits));
    env.drain();
  endtask
endclass

// delete walks racing completions of their own queue on a nearly full table
class tag_cursor_test extends tag_test;
  tag_cmd raced[$];

  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  function void configure(tag_knobs knobs);
    knobs.latency = 300;
    knobs.err_rate = 0;
    knobs.flush_rate = 0;
  endfunction

  function tag_cmd near_head(int sqid, int skip);
    foreach (env.cp.cmds[i]) begin
      tag_cmd cmd = env.cp.cmds[i];
      if (cmd.sqid == sqid && !cmd.cpl_sent && !cmd.released) begin
        if (skip == 0) begin
          return cmd;
        end
        skip--;
      end
    end
    return null;
  endfunction

  // fill to the given number of live tags, three quarters on sqid 1
  task fill(int target);
    int spread = 0;
    repeat (NUM_TAGS * 4) begin
      if (env.model.live_count() + env.fetch.waiting.size() + env.fetch.queue.size() >= target) begin
        break;
      end
      if (env.fetch.queue.size() == 0) begin
        int sqid = (spread % 4 == 3) ? 2 + spread % 3 : 1;
        void'(env.fetch.push_good(sq(sqid)));
        spread++;
      end
      if (env.cp.cmds.size() != 0 && $urandom_range(0, 3) == 0) begin
        tag_cmd cmd = env.cp.cmds[$urandom_range(0, env.cp.cmds.size()-1)];
        int engine = (cmd.engine < 0) ? $urandom_range(0, NUM_DE - 1) : cmd.engine;
        if (env.cp.desc_queue[engine].size() == 0 && cmd.descs == 0 && !cmd.cpl_sent) begin
          void'(env.cp.desc(cmd, engine));
        end
      end
      env.tick();
    end
  endtask

  task race(bit find, int skip_range);
    tag_cmd last_cmd;
    int slot = 0;
    int sq1 = sq(1);
    int other = sq(sq1 + 1);
    int target_cid = 0;
    int length = env.model.sq_list[sq1].size();
    longint start;
    if (find) begin
      last_cmd   = near_head(sq1, length - 3);
      target_cid = (last_cmd != null) ? last_cmd.cid : 0;
    end
    env.teardown.start(slot, sq1, find, target_cid, find ? CAUSE_ABORT_REQ : CAUSE_SQ_DELETED);
    start = env.shared.cycle;
    env.tick();
    while (env.teardown.slot_walking[slot] && env.shared.cycle - start < 20 * NUM_TAGS) begin
      if (env.cp.cpl_queue.size() == 0) begin
        tag_cmd cmd = near_head(sq1, $urandom_range(0, skip_range));
        if (cmd != null) begin
          void'(env.cp.cpl(cmd, env.cp.pick_status()));
          raced.push_back(cmd);
        end
      end
      if (env.fetch.queue.size() == 0) begin
        void'(env.fetch.push_good(other));
      end
      if (env.events.queue.size() == 0 && $urandom_range(0, 7) == 0) begin
        tag_cmd cmd = near_head(sq1, $urandom_range(0, 6));
        if (cmd != null) begin
          void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_DATA_ERR));
        end
      end
      env.tick();
      if (log.errors != 0) begin
        return;
      end
    end
    if (env.teardown.slot_walking[slot]) begin
      log.error($sformatf("walk over sqid %0d did not end within %0d cycles", sq1, 20 * NUM_TAGS));
    end
    env.teardown.slot_busy[slot] = 1'b0;
    log.note($sformatf(
             "%s walk over %0d tags of sqid %0d took %0d cycles with completions racing it",
             find ? "find" : "delete",
             length,
             sq1,
             env.shared.cycle - start
             ));
  endtask

  task body();
    tag_cmd cmd;
    bit found;
    longint cycles;
    int length;
    env.reset();
    env.all_ready(1'b1);
    for (int round = 0; round < 4; round++) begin
      int normal = 0;
      int aborted = 0;
      raced.delete();
      fill(NUM_TAGS - 2);
      race(round == 3, round);
      clean();
      foreach (raced[i]) begin
        normal += raced[i].completed && !raced[i].released;
        aborted += raced[i].released;
      end
      log.note($sformatf(
               "%0d completion requests raced the walk: %0d ended normally, %0d were aborted first",
               raced.size(),
               normal,
               aborted
               ));
      if (log.errors != 0) begin
        return;
      end
    end

    // a full table with an insert waiting: the walk frees QUEUED tags and the insert goes through
    fill(NUM_TAGS);
    settle();
    void'(env.fetch.push_good(sq(6)));
    ticks(8);
    expect_true(env.fetch.queue.size() == 1, "insert taken on a full table");
    length = env.model.sq_list[sq(2)].size();
    walk(1, sq(2), 1'b0, 0, CAUSE_SQ_DELETED, found, cycles);
    settle();
    expect_true(env.fetch.queue.size() == 0, "insert still waiting after the walk freed tags");
    log.note($sformatf("delete walk over %0d tags on a full table took %0d cycles", length, cycles
             ));
    expect_true(cycles <= 2 * length + 20, $sformatf(
                "walk of %0d tags took %0d cycles, more than two per tag", length, cycles));

    // an uncontended walk over a long list
    clean();
    for (int i = 0; i < NUM_TAGS / 2; i++) begin
      insert(sq(3), cmd);
    end
    length = env.model.sq_list[3%NUM_Q].size();
    walk(2, sq(3), 1'b0, 0, CAUSE_QUEUE_FAULT, found, cycles);
    log.note($sformatf("uncontended delete walk over %0d tags took %0d cycles", length, cycles));
    expect_true(cycles <= 2 * length + 20, $sformatf(
                "walk of %0d tags took %0d cycles, more than two per tag", length, cycles));
    env.drain();
  endtask
endclass

// find walks: first match, skipped ABORTING matches, misses and races
class tag_find_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  task find(int sqid, int cid, output bit found, output longint cycles);
    walk(1, sqid, 1'b1, cid, CAUSE_ABORT_REQ, found, cycles);
    settle();
  endtask

  task body();
    tag_cmd cmds[$];
    tag_cmd cmd;
    bit found;
    longint cycles;
    int cids[6] = '{16'h00a0, 16'h00b0, 16'h00a0, 16'h00c0, 16'h00a0, 16'h00b0};
    env.reset();
    env.all_ready(1'b1);
    env.knobs.latency = 4;

    // duplicates: the first live match is taken each time
    foreach (cids[i]) begin
      insert(sq(1), cmd, cids[i]);
      cmds.push_back(cmd);
    end
    find(sq(1), 16'h00a0, found, cycles);
    expect_true(found && cmds[0].released && !cmds[2].released && !cmds[4].released,
                "find walk did not abort the first of three matches");
    find(sq(1), 16'h00a0, found, cycles);
    expect_true(found && cmds[2].released && !cmds[4].released,
                "second find walk did not abort the next match");

    // a match that is already ABORTING is passed over
    env.engines[0].paused = 1'b1;
    give_descs(cmds[4], 0, 1);
    void'(env.events.abort(cmds[4].tag, cmds[4].gen, CAUSE_DATA_ERR));
    ticks(10);
    find(sq(1), 16'h00a0, found, cycles);
    expect_true(!found, "find walk reported an ABORTING command as found");

    // a match with a descriptor out becomes ABORTING and is cancelled
    give_descs(cmds[1], 0, 1);
    find(sq(1), 16'h00b0, found, cycles);
    expect_true(found && !cmds[5].released, "find walk did not take the first match with data out");
    env.engines[0].paused = 1'b0;
    settle();
    expect_true(cmds[1].released && cmds[1].cause_seen == CAUSE_ABORT_REQ,
                "cancelled match did not end with ABORT_REQ");

    // misses
    find(sq(1), 16'h0dd0, found, cycles);
    expect_true(!found, "find walk found a cid that is not live");
    find(sq(3), 16'h00a0, found, cycles);
    expect_true(!found, "find walk on an empty queue found something");
    clean();

    // a match at the end of a long list
    cmds.delete();
    for (int i = 0; i < NUM_TAGS / 4; i++) begin
      insert(sq(1), cmd);
      cmds.push_back(cmd);
    end
    find(sq(1), cmds[$].cid, found, cycles);
    log.note($sformatf("find walk to the end of %0d tags took %0d cycles", cmds.size(), cycles));
    expect_true(found && cmds[$].released, "find walk missed the last tag");
    expect_true(cycles <= 2 * cmds.size() + 40, "find walk slower than two cycles per tag");
    clean();

    // completion of the match around the walk's start: found or not, never both
    for (int trial = 0; trial < 24; trial++) begin
      tag_req cpl;
      int delay = trial % 6;
      cmds.delete();
      for (int i = 0; i < 3; i++) begin
        insert(sq(2), cmd);
        cmds.push_back(cmd);
      end
      env.teardown.start(1, sq(2), 1'b1, cmds[trial%3].cid, CAUSE_ABORT_REQ);
      ticks(delay);
      cpl = env.cp.cpl(cmds[trial%3], env.cp.pick_status());
      repeat (200) begin
        if (!env.teardown.slot_walking[1] && !env.teardown.start_now[1]) begin
          break;
        end
        env.tick();
      end
      env.teardown.slot_busy[1] = 1'b0;
      settle();
      expect_true(cmds[trial%3].completed && (env.teardown.last_found[1] == cmds[trial%3].released),
                  "find walk result and the command's end disagree");
      clean();
      if (log.errors != 0) begin
        return;
      end
    end

    // a find and a delete walk on one queue together
    for (int i = 0; i < 12; i++) begin
      insert(sq(1), cmd);
      cmds.push_back(cmd);
    end
    env.teardown.start(1, sq(1), 1'b1, cmds[$-2].cid, CAUSE_ABORT_REQ);
    env.teardown.start(0, sq(1), 1'b0, 0, CAUSE_SQ_DELETED);
    repeat (500) begin
      if (!env.teardown.slot_walking[0] && !env.teardown.slot_walking[1]) begin
        break;
      end
      env.tick();
    end
    env.teardown.slot_busy[0] = 1'b0;
    env.teardown.slot_busy[1] = 1'b0;
    settle();
    env.drain();
  endtask
endclass

// aborts at count zero and walks over ACTIVE tags whose data is done
class tag_zero_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  function void configure(tag_knobs knobs);
    knobs.latency = 2;
    knobs.err_rate = 0;
    knobs.flush_rate = 0;
  endfunction

  task done_all(tag_cmd cmds[$]);
    repeat (500) begin
      bit all = 1'b1;
      foreach (cmds[i]) begin
        all &= cmds[i].dones >= cmds[i].descs;
      end
      if (all) begin
        return;
      end
      env.tick();
    end
    log.error("done reports did not come back");
  endtask

  task body();
    tag_cmd cmds[$];
    tag_cmd cmd;
    tag_req req;
    env.reset();
    env.all_ready(1'b1);

    // ACTIVE at count 0, then aborted: ends at once, no cancel
    for (int i = 0; i < 8; i++) begin
      insert(sq(1), cmd);
      give_descs(cmd, i % NUM_DE, 1);
      cmds.push_back(cmd);
    end
    done_all(cmds);
    ticks(4);
    foreach (cmds[i]) begin
      req = env.events.abort(cmds[i].tag, cmds[i].gen, CAUSE_DATA_ERR);
      wait_taken(req);
    end
    settle();
    foreach (cmds[i]) begin
      expect_true(cmds[i].released && cmds[i].cause_seen == CAUSE_DATA_ERR,
                  "abort at count 0 did not end the command");
    end

    // QUEUED, then aborted twice
    cmds.delete();
    for (int i = 0; i < 4; i++) begin
      insert(sq(1), cmd);
      cmds.push_back(cmd);
      void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_QUEUE_FAULT));
      void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_DATA_ERR));
    end
    settle();
    foreach (cmds[i]) begin
      expect_true(cmds[i].cause_seen == CAUSE_QUEUE_FAULT, "second abort changed the first");
    end

    // delete walk over ACTIVE tags at count 0, QUEUED tags and tags with data out
    cmds.delete();
    for (int i = 0; i < 16; i++) begin
      insert(sq(2), cmd);
      give_descs(cmd, i % NUM_DE, 1 + i % 2);
      cmds.push_back(cmd);
    end
    done_all(cmds);
    for (int i = 0; i < 4; i++) begin
      insert(sq(2), cmd);
    end
    env.engines[0].paused = 1'b1;
    for (int i = 0; i < 4; i++) begin
      insert(sq(2), cmd);
      give_descs(cmd, 0, 1);
    end
    delete_walk(sq(2));
    env.engines[0].paused = 1'b0;
    settle();
    expect_true(!env.now.q_live[sq(2)], "delete walk left sqid 2 live");

    // engine reset flushes the last descriptor of ACTIVE tags, then a delete walk
    cmds.delete();
    env.engines[1%NUM_DE].paused = 1'b1;
    for (int i = 0; i < 6; i++) begin
      insert(sq(3), cmd);
      give_descs(cmd, 1 % NUM_DE, 1);
      cmds.push_back(cmd);
    end
    insert(sq(3), cmd);
    env.engines[1%NUM_DE].hold   = 1'b1;
    env.engines[1%NUM_DE].paused = 1'b0;
    settle();
    env.engines[1%NUM_DE].hold = 1'b0;
    foreach (cmds[i]) begin
      expect_true(cmds[i].released && cmds[i].cause_seen == CAUSE_ENG_RESET,
                  "flushed last descriptor did not end its command with ENG_RESET");
    end
    delete_walk(sq(3));
    settle();

    // RETIRING, then a flushed report: abort completion with ENG_RESET
    env.engines[0].paused = 1'b1;
    insert(sq(1), cmd);
    give_descs(cmd, 0, 2);
    req = env.cp.cpl(cmd, 16'h1234);
    wait_taken(req);
    void'(env.engines[0].report_next(1'b1, 1'b0));
    void'(env.engines[0].report_next(1'b0, 1'b0));
    settle();
    expect_true(
        cmd.released && cmd.cause_seen == CAUSE_ENG_RESET && cmd.status_seen ==
                env.qctx.cause_status[CAUSE_ENG_RESET],
        "flushed report on a RETIRING tag did not turn it into an ENG_RESET abort");

    // ABORTING keeps its first cause
    insert(sq(1), cmd);
    give_descs(cmd, 0, 1);
    void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_QUEUE_FAULT));
    void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_DATA_ERR));
    ticks(10);
    env.engines[0].paused = 1'b0;
    settle();
    expect_true(cmd.cause_seen == CAUSE_QUEUE_FAULT, "abort of an ABORTING tag changed its cause");
    env.drain();
  endtask
endclass

// an error mark on the last done report wins over an immediate completion request
class tag_error_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    tag_cmd cmd;
    tag_req one;
    tag_req two;
    int error_status;
    int back_to_back;
    env.reset();
    env.all_ready(1'b1);
    error_status = env.qctx.cause_status[CAUSE_DATA_ERR];
    for (int round = 0; round < 4; round++) begin
      int engine = round % NUM_DE;
      env.engines[engine].paused = 1'b1;

      // last done report with err, completion request in the next cycle
      insert(sq(1), cmd);
      give_descs(cmd, engine, 1);
      one = env.engines[engine].report_next(1'b0, 1'b1);
      wait_taken(one);
      two = env.cp.cpl(cmd, 16'h0042);
      wait_taken(two);
      back_to_back += (two.taken == one.taken + 1);
      settle();
      expect_true(cmd.status_seen == error_status, $sformatf(
                  "completion after an error-marked done report carried %h", cmd.status_seen));

      // completion request first, then the error
      insert(sq(1), cmd);
      give_descs(cmd, engine, 1);
      one = env.cp.cpl(cmd, 16'h0043);
      wait_taken(one);
      two = env.engines[engine].report_next(1'b0, 1'b1);
      wait_taken(two);
      settle();
      expect_true(cmd.status_seen == error_status, "RETIRING tag lost its error mark");

      // error on the first of two reports
      insert(sq(2), cmd);
      give_descs(cmd, engine, 2);
      void'(env.engines[engine].report_next(1'b0, 1'b1));
      void'(env.engines[engine].report_next(1'b0, 1'b0));
      ticks(6);
      two = env.cp.cpl(cmd, 16'h0044);
      settle();
      expect_true(cmd.status_seen == error_status, "error mark lost by a later clean report");

      // abort after an error keeps the abort status
      insert(sq(2), cmd);
      give_descs(cmd, engine, 1);
      void'(env.engines[engine].report_next(1'b0, 1'b1));
      ticks(6);
      void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_SQ_DELETED));
      settle();
      expect_true(cmd.status_seen == env.qctx.cause_status[CAUSE_SQ_DELETED],
                  "abort after an error did not carry its own status");

      // no error: the requested status
      insert(sq(1), cmd);
      give_descs(cmd, engine, 1);
      one = env.engines[engine].report_next(1'b0, 1'b0);
      wait_taken(one);
      two = env.cp.cpl(cmd, 16'h0045);
      settle();
      expect_true(cmd.status_seen == 16'h0045, "clean completion lost its status");

      // flushed report with err on a RETIRING tag
      insert(sq(1), cmd);
      give_descs(cmd, engine, 1);
      one = env.cp.cpl(cmd, 16'h0046);
      wait_taken(one);
      void'(env.engines[engine].report_next(1'b1, 1'b1));
      settle();
      expect_true(cmd.status_seen == env.qctx.cause_status[CAUSE_ENG_RESET],
                  "flushed report with err on a RETIRING tag");
      env.engines[engine].paused = 1'b0;
      if (log.errors != 0) begin
        return;
      end
    end
    expect_true(back_to_back != 0, "error report and completion request never back to back");
    env.drain();
  endtask
endclass

// silent mode entered with stalled outputs and tags in every phase, then a table clear
class tag_silent_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  function void configure(tag_knobs knobs);
    super.configure(knobs);
    knobs.latency = 4;
  endfunction

  task make(int sqid, int phase, int count, ref tag_cmd cmds[$]);
    for (int i = 0; i < count; i++) begin
      tag_cmd cmd;
      insert(sqid, cmd);
      cmds.push_back(cmd);
      if (phase >= 1) begin
        give_descs(cmd, i % NUM_DE, 1 + (phase == 1));
      end
      if (phase == 2) begin
        void'(env.cp.cpl(cmd, env.cp.pick_status()));
      end
      if (phase == 3) begin
        void'(env.events.abort(cmd.tag, cmd.gen, CAUSE_DATA_ERR));
      end
    end
  endtask

  task body();
    tag_cmd queued[$];
    tag_cmd active[$];
    tag_cmd retiring[$];
    tag_cmd aborting[$];
    tag_cmd extra[$];
    int quiet;
    int stuck;
    env.reset();
    env.all_ready(1'b1);
    foreach (env.engines[d]) begin
      env.engines[d].paused = 1'b1;
    end

    // tags in every phase: QUEUED, ACTIVE, RETIRING, ABORTING
    make(sq(1), 0, 12, queued);
    make(sq(2), 1, 8, active);
    make(sq(3), 2, 6, retiring);
    make(sq(4), 3, 6, aborting);
    settle();

    // stall every output and queue work until the buffers are full
    env.all_ready(1'b0);
    env.all_stalled(1'b1);
    foreach (queued[i]) begin
      if (i < 10) begin
        void'(env.cp.cpl(queued[i], env.cp.pick_status()));
      end
    end
    foreach (active[i]) begin
      void'(env.cp.desc(active[i], active[i].engine));
      if (i < 4) begin
        void'(env.events.abort(active[i].tag, active[i].gen, CAUSE_SQ_DELETED));
      end
    end
    void'(env.events.abort(queued[10].tag, queued[10].gen, CAUSE_QUEUE_FAULT));
    void'(env.events.abort(queued[11].tag, queued[11].gen, CAUSE_QUEUE_FAULT));
    for (int i = 0; i < 6; i++) begin
      void'(env.engines[i%NUM_DE].report_next(1'b0, 1'b0));
    end
    quiet = 0;
    repeat (400) begin
      env.tick();
      quiet = (env.shared.cycle == env.last_progress) ? 0 : quiet + 1;
      if (quiet > 16) begin
        break;
      end
    end

    // fill the table so that an insert waits for a tag
    if (NUM_TAGS <= 1024) begin
      env.all_ready(1'b1);
      env.all_stalled(1'b0);
      env.cp.cqe_ready.force_on = 1'b0;
      env.cp.rel_ready.force_on = 1'b0;
      env.cp.cqe_ready.force_off = 1'b1;
      env.cp.rel_ready.force_off = 1'b1;
      stuck = 0;
      repeat (NUM_TAGS * 3) begin
        if (env.fetch.queue.size() == 0) begin
          void'(env.fetch.push_good(sq(5)));
        end
        env.tick();
        stuck = (env.fetch.queue.size() != 0 && !env.now.ins_ready) ? stuck + 1 : 0;
        if (stuck > 8) begin
          break;
        end
      end
      env.all_ready(1'b0);
      env.all_stalled(1'b1);
      ticks(20);
      expect_true(env.fetch.queue.size() == 1 && !env.now.ins_ready,
                  "table full, but the insert was taken");
    end
    expect_true(env.now.cqe_valid && env.now.rel_valid,
                "completion or release buffer empty before silent mode");

    // silent mode: the completion and release buffers are flushed at once
    env.silent = 1'b1;
    ticks(4);
    expect_true(!env.now.cqe_valid && !env.now.rel_valid && env.now.cqe_count == 0,
                "completion or release buffer not flushed in silent mode");
    expect_true(env.fetch.queue.size() == 0, "insert not taken in silent mode");
    env.all_stalled(1'b0);
    env.all_ready(1'b1);
    foreach (env.engines[d]) begin
      env.engines[d].paused = 1'b0;
    end

    // in silent mode: more completions, aborts, descriptors and inserts, all without output
    foreach (queued[i]) begin
      void'(env.cp.cpl(queued[i], env.cp.pick_status()));
    end
    foreach (retiring[i]) begin
      void'(env.events.abort(retiring[i].tag, retiring[i].gen, CAUSE_DATA_ERR));
    end
    foreach (active[i]) begin
      void'(env.cp.desc(active[i], active[i].engine));
    end
    for (int i = 0; i < 8; i++) begin
      void'(env.fetch.push_good(sq(6)));
    end
    settle();
    env.model.check_quiet(1'b0);
    expect_true(env.now.cqe_count == 0 && !env.now.cqe_valid, "completion left in silent mode");

    // table clear, then silent mode ends
    env.clear_pulse = 1'b1;
    ticks(10);
    env.silent = 1'b0;
    env.forget_traffic();
    env.model.reset_counters();
    ticks(10);
    expect_true(env.now.table_empty && env.now.q_live == 0, "table not empty after the clear");

    // tags start again from 0 with generation 0
    for (int i = 0; i < 4; i++) begin
      tag_cmd cmd;
      insert(sq(1), cmd);
      expect_true(cmd != null && cmd.tag == i && cmd.gen == 0, $sformatf(
                  "insert %0d after the clear got tag %0d gen %0d",
                  i,
                  (cmd != null) ? cmd.tag : -1,
                  (cmd != null) ? cmd.gen : -1
                  ));
    end
    env.apply_knobs();
    env.all_ready(1'b0);
    env.shared.random_on = 1'b1;
    env.run(3000);
    env.drain();
  endtask
endclass

// one insert and one unlink every cycle on one queue
class tag_rate_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  function tag_cmd choose(int policy);
    tag_cmd ready_cmds[$];
    foreach (env.cp.cmds[i]) begin
      if (!env.cp.cmds[i].cpl_sent) begin
        ready_cmds.push_back(env.cp.cmds[i]);
      end
    end
    if (ready_cmds.size() == 0) begin
      return null;
    end
    case (policy)
      0: return ready_cmds[0];
      1: return ready_cmds[$];
      default: return ready_cmds[$urandom_range(0, ready_cmds.size()-1)];
    endcase
  endfunction

  task body();
    int  window = 3000;
    int  warmup = 64;
    int  inserts = 0;
    int  unlinks = 0;
    int  both = 0;
    real insert_rate;
    real unlink_rate;
    void'($value$plusargs("WINDOW=%d", window));
    env.reset();
    env.all_ready(1'b1);
    for (int cycle = 0; cycle < warmup + window; cycle++) begin
      int policy = (cycle / 1000) % 3;
      if (env.fetch.queue.size() == 0) begin
        void'(env.fetch.push_good(sq(1)));
      end
      if (env.cp.cpl_queue.size() == 0 && env.cp.cmds.size() > 6) begin
        tag_cmd cmd = choose(policy);
        if (cmd != null) begin
          void'(env.cp.cpl(cmd, env.cp.pick_status()));
        end
      end
      env.tick();
      if (cycle >= warmup) begin
        bit ins = env.now.ins_valid && env.now.ins_ready;
        bit unlink = env.now.cpl_valid && env.now.cpl_ready;
        inserts += ins;
        unlinks += unlink;
        both += ins && unlink;
      end
      if (log.errors != 0) begin
        return;
      end
    end
    insert_rate = real'(inserts) / window;
    unlink_rate = real'(unlinks) / window;
    $display(
        "throughput: %0d inserts and %0d unlinks in %0d cycles (%0.3f and %0.3f per cycle), both in %0d cycles",
        inserts, unlinks, window, insert_rate, unlink_rate, both);
    $display("FIGURE insert_rate %0.3f /cycle", insert_rate);
    $display("FIGURE unlink_rate %0.3f /cycle", unlink_rate);
    $display("FIGURE insert_and_unlink_rate %0.3f /cycle", real'(both) / window);
    expect_true(inserts == window && unlinks == window, $sformatf(
                "sustained rate below one insert and one unlink per cycle (%0.3f, %0.3f)",
                insert_rate,
                unlink_rate
                ));
    env.drain();
  endtask
endclass

// reset in mid-traffic, with an insert waiting in the first cycle after it
class tag_reset_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  // The completion port is served at least once in every 2 * (2 * NUM_DE + 1) cycles that no
  // abort takes, but a turn can go to a stale request or leave its tag RETIRING, so allow
  // CPL_TURNS turns and the two pipeline stages before o_cqe.
  localparam int CPL_TURNS = 16;

  task wait_cqe_held();
    int limit = CPL_TURNS * 2 * (2 * NUM_DE + 1) + 2;
    for (int cycle = 0; cycle < limit && !env.now.cqe_valid; cycle++) begin
      env.tick();
    end
  endtask

  task body();
    env.reset();
    for (int round = 0; round < 3; round++) begin
      tag_req req;
      longint released;
      env.shared.random_on = 1'b1;
      env.run(2000 + 500 * round);

      // the reset lands while every output holds a transfer
      env.all_stalled(1'b1);
      ticks(30);
      wait_cqe_held();
      expect_true(env.now.cqe_valid, "no completion held before the reset");
      env.shared.random_on = 1'b0;
      env.all_stalled(1'b0);
      env.reset(1 + round);
      released = env.shared.cycle;
      req = env.fetch.push_good(sq(1));
      wait_taken(req);
      expect_true(req.taken >= released + 2, "insert taken in the first cycle after reset");
      repeat (10) begin
        if (req.answered) begin
          break;
        end
        env.tick();
      end
      expect_true(req.accepted && req.cmd.tag == 0 && req.cmd.gen == 0,
                  "first insert after reset did not get tag 0 generation 0");
      if (log.errors != 0) begin
        return;
      end
    end
    env.shared.random_on = 1'b1;
    env.run(3000);
    env.drain();
  endtask
endclass

// the descriptor count of one tag stops at 255
class tag_limit_test extends tag_test;
  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    tag_cmd cmd;
    tag_req req;
    env.reset();
    env.all_ready(1'b1);
    env.engines[0].paused = 1'b1;
    insert(sq(1), cmd);
    for (int i = 0; i < 258; i++) begin
      req = env.cp.desc(cmd, 0);
    end
    wait_taken(req, 4000);
    ticks(20);
    expect_true(
        env.engines[0].held.size() == 255, $sformatf(
        "%0d descriptors forwarded for one tag, the count stops at 255", env.engines[0].held.size()
        ));
    env.engines[0].paused = 1'b0;
    settle(4000);
    req = env.cp.cpl(cmd, 16'h0077);
    settle();
    expect_true(cmd.status_seen == 16'h0077, "tag at the count limit did not complete");
    env.drain();
  endtask
endclass

// walk steps share the main lane with completion requests that race the walk at its list head
class tag_turn_test extends tag_test;
  localparam int SLACK = 4;

  function new(tag_env env, string name);
    super.new(env, name);
  endfunction

  task fill(int sqid, int count);
    repeat (count) begin
      void'(env.fetch.push(sqid, env.fetch.free_cid(sqid), env.qctx.epoch[sqid], 1'b0));
    end
    settle();
  endtask

  // Every raced command has its completion request waiting at the port in list order, so the
  // main lane has a request besides the walks in every cycle. Each step a delete walk keeps
  // aborts a QUEUED tag, so the walk's wins are its releases.
  task race(int raced_sqid, int other_sqid, output int rest_takes, output int raced_wins,
            output int other_wins);
    longint start = env.shared.cycle;
    rest_takes = 0;
    raced_wins = 0;
    other_wins = 0;
    foreach (env.cp.cmds[i]) begin
      if (env.cp.cmds[i].sqid == raced_sqid) begin
        void'(env.cp.cpl(env.cp.cmds[i], env.cp.pick_status()));
      end
    end
    env.teardown.start(0, raced_sqid, 1'b0, 0, CAUSE_SQ_DELETED);
    if (other_sqid >= 0) begin
      env.teardown.start(1, other_sqid, 1'b0, 0, CAUSE_QUEUE_FAULT);
    end
    while (env.teardown.slot_walking[0] && env.shared.cycle - start < 2000) begin
      env.tick();
      rest_takes += env.now.cpl_valid && env.now.cpl_ready;
      raced_wins += env.now.rel_valid && env.now.rel_ready
          && env.now.rel_cause == int'(CAUSE_SQ_DELETED);
      other_wins += env.now.rel_valid && env.now.rel_ready
          && env.now.rel_cause == int'(CAUSE_QUEUE_FAULT);
      expect_true(!env.now.abt_ready, "an abort was taken during the race");
    end
    expect_true(!env.teardown.slot_walking[0], "raced walk did not end");
    if (other_sqid >= 0) begin
      expect_true(env.teardown.slot_walking[1], "second walk ended before the raced one");
    end

    // releases of the raced walk's last steps are still on their way
    repeat (8) begin
      env.tick();
      raced_wins += env.now.rel_valid && env.now.rel_ready
          && env.now.rel_cause == int'(CAUSE_SQ_DELETED);
    end
    while (env.teardown.slot_walking[1] && env.shared.cycle - start < 4000) begin
      env.tick();
    end
    env.teardown.slot_busy[0] = 1'b0;
    env.teardown.slot_busy[1] = 1'b0;
    settle();
    log.note($sformatf(
             "%0d completion requests taken, %0d and %0d walk steps kept",
             rest_takes,
             raced_wins,
             other_wins
             ));
  endtask

  task body();
    int rest_takes;
    int raced_wins;
    int other_wins;
    env.reset();
    env.all_ready(1'b1);

    // one walk: between two completion requests the walk must win once
    fill(sq(1), 24);
    race(sq(1), -1, rest_takes, raced_wins, other_wins);
    expect_true(
        rest_takes <= raced_wins + SLACK, $sformatf(
        "%0d completion requests taken while one walk kept %0d steps", rest_takes, raced_wins));
    clean();

    // two walks: the raced walk keeps its turn among the walks after a dropped step
    fill(sq(1), 16);
    fill(sq(2), 32);
    race(sq(1), sq(2), rest_takes, raced_wins, other_wins);
    expect_true(rest_takes <= raced_wins + other_wins + SLACK, $sformatf(
                "%0d completion requests taken while two walks kept %0d steps",
                rest_takes,
                raced_wins + other_wins
                ));
    expect_true(other_wins <= raced_wins + SLACK, $sformatf(
                "raced walk kept %0d steps while the other walk kept %0d", raced_wins, other_wins));
    clean();
    env.drain();
  endtask
endclass

class tag_runner;
  virtual tag_if vif;
  string name;
  int unsigned seed;

  function new(virtual tag_if vif, string name, int unsigned seed);
    this.vif  = vif;
    this.name = name;
    this.seed = seed;
  endfunction

  function tag_test create(tag_env env);
    case (name)
      "random": begin
        tag_random_test test = new(env, name);
        return test;
      end
      "fast_reuse": begin
        tag_reuse_test test = new(env, name);
        return test;
      end
      "same_tag_pairs": begin
        tag_pairs_test test = new(env, name);
        return test;
      end
      "tail_unlink": begin
        tag_tail_test test = new(env, name);
        return test;
      end
      "walk_cursor": begin
        tag_cursor_test test = new(env, name);
        return test;
      end
      "walk_turn": begin
        tag_turn_test test = new(env, name);
        return test;
      end
      "find_walk": begin
        tag_find_test test = new(env, name);
        return test;
      end
      "abort_count_zero": begin
        tag_zero_test test = new(env, name);
        return test;
      end
      "error_mark": begin
        tag_error_test test = new(env, name);
        return test;
      end
      "silent_clear": begin
        tag_silent_test test = new(env, name);
        return test;
      end
      "throughput": begin
        tag_rate_test test = new(env, name);
        return test;
      end
      "reset_traffic": begin
        tag_reset_test test = new(env, name);
        return test;
      end
      "count_limit": begin
        tag_limit_test test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction

  task run();
    tag_log   log = new();
    tag_knobs knobs = new();
    tag_env   env;
    tag_test  test;
    log.test_name = name;
    log.verbose   = $test$plusargs("verbose");
    if (!knobs.randomize()) begin
      $fatal(1, "FAIL %s: knobs could not be randomized", name);
    end
    env  = new(vif, log, knobs);
    test = create(env);
    if (test == null) begin
      $display("FAIL %s: no such test", name);
      $fatal(1, "unknown test %s", name);
    end
    test.configure(knobs);
    env.apply_knobs();
    $display("test %s seed %0d NUM_TAGS %0d NUM_IOQ %0d NUM_DMA %0d", name, seed, NUM_TAGS,
             NUM_IOQ, NUM_DMA);
    $display("%s", knobs.text());
    test.body();
    $display("%0d cycles: %s", env.shared.cycle, env.stats());
    if (log.errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %s", name, log.first_error);
      $fatal(1, "%0d errors", log.errors);
    end
  endtask
endclass
