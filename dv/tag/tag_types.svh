typedef class tag_life;
typedef class tag_walk;

typedef enum int {
  KIND_DESC,
  KIND_DONE,
  KIND_CPL,
  KIND_ABORT
} op_kind_e;

typedef enum int {
  STREAM_EDESC,
  STREAM_DONE,
  STREAM_CANCEL,
  STREAM_REL,
  STREAM_CQE
} stream_e;

localparam int NUM_STREAMS = 5;
localparam int NUM_ORDER_KEYS = (NUM_DE > 2) ? NUM_DE : 2;
localparam int MAX_GEN = 1 << GEN_W;
localparam longint WALK_STEP = -1;

// an output the table owes, or one seen at a port
typedef struct {
  int engine;
  longint payload;
  int flushed;
  int err;
  int cause;
  int status;
  int cqid;
  int abort_class;
  longint seq;
} tag_item_t;

function automatic string item_text(stream_e stream, tag_item_t item);
  case (stream)
    STREAM_EDESC:
    return $sformatf("descriptor to engine %0d (payload id %0d)", item.engine, item.payload);
    STREAM_DONE:
    return $sformatf(
        "done report on engine %0d (flushed %0d, err %0d)", item.engine, item.flushed, item.err
    );
    STREAM_CANCEL: return $sformatf("cancel on engine %0d", item.engine);
    STREAM_REL: return $sformatf("release (cause %0d)", item.cause);
    default: return $sformatf("completion (status %h, cqid %0d)", item.status, item.cqid);
  endcase
endfunction

class tag_log;
  string test_name;
  longint cycle;
  int errors;
  string first_error;
  bit verbose;

  function void error(string text);
    errors++;
    if (errors == 1) begin
      first_error = text;
    end
    $error("cycle %0d: %s", cycle, text);
    if (errors >= 20) begin
      stop("too many errors");
    end
  endfunction

  // end the run at once, for a hang or an error flood
  function void stop(string reason);
    $display("FAIL %s: %s (%s)", test_name, first_error.len() != 0 ? first_error : reason, reason);
    $fatal(1, "%s at cycle %0d", reason, cycle);
  endfunction

  function void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  function void debug(string text);
    if (verbose) begin
      $display("[%0d] %s", cycle, text);
    end
  endfunction
endclass

// a main-lane operation as the table took it
class tag_op;
  op_kind_e kind;
  int engine;
  int tag;
  int gen;
  int sqid;
  int cid;
  int epoch;
  int sq_epoch;
  int status;
  longint payload;
  bit flushed;
  bit err;
  cause_e cause;
  bit silent;
  longint seq;

  function string text();
    case (kind)
      KIND_DESC:
      return $sformatf(
          "descriptor tag %0d gen %0d engine %0d sqid %0d epoch %0d", tag, gen, engine, sqid, epoch
      );
      KIND_DONE:
      return $sformatf(
          "done report tag %0d gen %0d engine %0d flushed %0d err %0d",
          tag,
          gen,
          engine,
          flushed,
          err
      );
      KIND_CPL:
      return $sformatf(
          "completion request tag %0d gen %0d sqid %0d cid %h epoch %0d status %h",
          tag,
          gen,
          sqid,
          cid,
          epoch,
          status
      );
      default: return $sformatf("abort tag %0d gen %0d cause %0d", tag, gen, cause);
    endcase
  endfunction
endclass

class tag_insert;
  int sqid;
  int cid;
  int epoch;
  bit aer;
  bit ok;
  longint cycle;
endclass

class tag_visit;
  tag_walk walk;
  bit mandatory;
endclass

class tag_walk;
  int id;
  int slot;
  int sqid;
  bit find;
  int cid;
  cause_e cause;
  longint start;
  longint finish;
  bit done;
  bit found;
  bit settled;
  tag_life lives[$];
  int visit_index[$];

  function string text();
    return $sformatf(
        "%s walk %0d on slot %0d (sqid %0d%s)",
        find ? "find" : "delete",
        id,
        slot,
        sqid,
        find ? $sformatf(
            ", cid %h", cid
        ) : ""
    );
  endfunction
endclass

// one possible history of a tag while walk steps on it are not yet placed
class tag_world;
  bit live = 1'b1;
  phase_e phase = PH_QUEUED;
  bit bound;
  int engine;
  int count;
  bit err_mark;
  int status;
  cause_e cause;
  int ended_at = -1;
  longint end_seq = -1;
  int pending[$];
  int effect[$];
  int skipped[$];
  tag_item_t due[NUM_STREAMS][$];
  int drops[NUM_DROP];
  int abort_emits;
  int completions;
  int bind_hint;

  function tag_world copy();
    tag_world twin = new this;
    return twin;
  endfunction

  function bit has_effect(int visit);
    foreach (effect[i]) begin
      if (effect[i] == visit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit was_skipped(int visit);
    foreach (skipped[i]) begin
      if (skipped[i] == visit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit waits_for(int visit);
    foreach (pending[i]) begin
      if (pending[i] == visit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit owes_nothing();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (due[stream].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function string key();
    int sorted_pending[$] = pending;
    int sorted_effect [$] = effect;
    int sorted_skipped[$] = skipped;
    sorted_pending.sort();
    sorted_effect.sort();
    sorted_skipped.sort();
    return $sformatf(
        "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %p %p %p %p %p %p %p %p %p %0d %0d",
        live,
        phase,
        bound,
        engine,
        count,
        err_mark,
        status,
        cause,
        ended_at,
        end_seq,
        sorted_pending,
        sorted_effect,
        sorted_skipped,
        due[0],
        due[1],
        due[2],
        due[3],
        due[4],
        drops,
        abort_emits,
        completions
    );
  endfunction

  function string text();
    string line;
    line = $sformatf(
        "%s phase %s count %0d%s",
        live ? "live" : "ended",
        phase.name(),
        count,
        err_mark ? " error-marked" : ""
    );
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int i = 0; i < due[stream].size(); i++) begin
        line = {line, "; owes ", item_text(stream_e'(stream), due[stream][i])};
      end
    end
    if (pending.size() != 0) begin
      line = {line, $sformatf("; %0d walk steps to come", pending.size())};
    end
    return line;
  endfunction
endclass

// one allocation of a tag, from its insert until every output it owes has been seen
class tag_life;
  int id;
  int tag;
  int gen;
  int sqid;
  int cid;
  int epoch;
  bit aer;
  longint insert_cycle;
  longint op_cycles[$];
  tag_visit visits[$];
  tag_world worlds[$];
  bit retired;
  bit freed;
  bit live_all;
  bit live_any;
  bit in_free_queue;

  function string text();
    return $sformatf(
        "tag %0d gen %0d (sqid %0d cid %h epoch %0d, inserted at cycle %0d)",
        tag,
        gen,
        sqid,
        cid,
        epoch,
        insert_cycle
    );
  endfunction

  function string worlds_text();
    string lines;
    foreach (worlds[i]) begin
      lines = {lines, $sformatf("\n    case %0d: %s", i, worlds[i].text())};
    end
    return lines;
  endfunction
endclass

class tag_mark;
  tag_life life;
  longint  seq;
endclass
