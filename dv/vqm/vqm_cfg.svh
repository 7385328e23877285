// knobs of the neighbors of sqs_vqm; ready knobs are percent chances per cycle
class vqm_cfg extends sqs_tb_cfg;
  rand int unsigned hw_gap_pct;
  rand int unsigned fetch_ready_pct;
  rand int unsigned fret_gap_pct;
  rand int unsigned cqp_ready_pct;
  rand int unsigned cqh_ready_pct;
  rand int unsigned actx_ready_pct;
  rand int unsigned hdone_ready_pct;
  rand int unsigned submit_pct;
  rand int unsigned db_batch;
  rand int unsigned sq_size;
  rand int unsigned cq_size;
  rand int unsigned io_queues;
  rand int unsigned msix_pct;
  bit cqp_half_rate;
  int unsigned drop_permille;
  int unsigned bad_epoch_permille;
  int unsigned grant_read_latency;
  int unsigned fetch_period;

  constraint c_vqm {
    hw_gap_pct inside {[0 : 50]};
    fetch_ready_pct inside {[30 : 100]};
    fret_gap_pct inside {[0 : 40]};
    cqp_ready_pct inside {[30 : 100]};
    cqh_ready_pct inside {[30 : 100]};
    actx_ready_pct inside {[20 : 100]};
    hdone_ready_pct inside {[30 : 100]};
    submit_pct inside {[5 : 60]};
    db_batch inside {[1 : 4]};
    sq_size inside {[3 : 63]};
    cq_size inside {[3 : 63]};
    io_queues inside {[1 : 4]};
    msix_pct inside {[0 : 30]};
  }

  function new();
    super.new();
    hw_gap_pct = 10;
    fetch_ready_pct = 100;
    fret_gap_pct = 0;
    cqp_ready_pct = 100;
    cqh_ready_pct = 100;
    actx_ready_pct = 100;
    hdone_ready_pct = 100;
    submit_pct = 20;
    db_batch = 1;
    sq_size = 31;
    cq_size = 31;
    io_queues = 2;
    msix_pct = 10;
    cqp_half_rate = 1'b0;
    drop_permille = 0;
    bad_epoch_permille = 0;
    grant_read_latency = 0;
    fetch_period = 0;
  endfunction

  function string describe_vqm();
    return $sformatf({"host gap %0d%% submit %0d%% batch %0d, sizes sq %0d cq %0d, %0d I/O queues, ",
                      "ready fetch %0d cqp %0d cqh %0d actx %0d, fret gap %0d%%"},
                     hw_gap_pct, submit_pct, db_batch, sq_size, cq_size, io_queues, fetch_ready_pct,
                     cqp_ready_pct, cqh_ready_pct, actx_ready_pct, fret_gap_pct);
  endfunction
endclass

// SQ entries written by the host and CQ entries written by the CQ post engine
typedef struct {
  bit valid;
  bit phase;
  int cid;
  int sq_vqid;
  int sq_head;
  bit [15:0] status;
} vqm_cqe_t;

class vqm_mem;
  int sq[NUM_PQ][int];
  vqm_cqe_t cq[NUM_PQ][int];

  function void clear_pq(int pq);
    sq[pq].delete();
    cq[pq].delete();
  endfunction

  function void clear();
    foreach (sq[pq]) begin
      clear_pq(pq);
    end
  endfunction
endclass
