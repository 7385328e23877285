typedef class vqm_model;

class vqm_post;
  int pq;
  int slot;
  vqm_cqe_t entry;
endclass

// CQ post engine: writes each completion of o_cqp into its CQ, then sometimes an MSI-X write
class vqm_cqp extends sqs_engine_base;
  virtual sqs_vqm_if vqm;
  vqm_cfg vcfg;
  vqm_mem mem;
  sqs_axi_master msix_port;
  vqm_model model;

  vqm_post writing[int unsigned];
  bit cqp_ready;
  bit cqh_ready;
  bit actx_ready;
  bit half;
  int unsigned serial;
  longint now;

  int head[NUM_PQ];
  int posted[NUM_PQ];
  int size[NUM_PQ];
  bit phase[NUM_PQ];
  bit cleared[NUM_PQ];

  int taken;
  int written;
  int msix_writes;
  int heads_taken;
  int contexts;
  bit stalled;

  function new(virtual sqs_eru_if vif, virtual sqs_vqm_if vqm, vqm_cfg cfg, sqs_axi_master port,
               sqs_axi_master msix_port, vqm_mem mem, longint unsigned seed);
    super.new(vif, cfg, port, ENG_CQP, "CQP", seed);
    this.vqm = vqm;
    vcfg = cfg;
    this.msix_port = msix_port;
    this.mem = mem;
    serial = 1;
  endfunction

  virtual function void clear();
    writing.delete();
  endfunction

  virtual function void on_quiesce();
  endfunction

  virtual function bit drained();
    return port.idle();
  endfunction

  function void reset_all();
    cqp_ready = 0;
    cqh_ready = 0;
    actx_ready = 0;
    reset();
  endfunction

  // a CQ restarts at slot 0 with phase 1 at its creation
  function void created(int pq, int cq_size);
    head[pq] = 0;
    posted[pq] = 0;
    size[pq] = cq_size;
    phase[pq] = 1'b1;
    cleared[pq] = 1'b0;
  endfunction

  function void sample(longint cycle);
    now = cycle;
    sample_handshake();
    if (cqp_ready && vqm.o_cqp_valid) begin
      vqm_post post = new();
      int pq = vqm.o_cqp_cq_pq;
      int slot = vqm.o_cqp_slot;
      // the queue clear sets every posted tail to 0, and a completion passed after it
      // belongs to no CQ
      bit after_clear = cleared[pq] && slot == 0;
      taken++;
      if (!after_clear && size[pq] > 0 && (slot + 1) % (size[pq] + 1) == head[pq]) begin
        sqs_tb_log::error($sformatf("CQ %0d: completion for slot %0d while the host head is %0d, the CQ is full",
                                    pq, slot, head[pq]));
      end
      if (!after_clear && slot != posted[pq]) begin
        sqs_tb_log::error($sformatf("CQ %0d: completion for slot %0d, the next free slot is %0d", pq, slot,
                                    posted[pq]));
      end
      post.pq = pq;
      post.slot = slot;
      post.entry.valid = 1'b1;
      post.entry.phase = phase[pq];
      post.entry.cid = vqm.o_cqp_cid;
      post.entry.sq_vqid = vqm.o_cqp_sq_vqid;
      post.entry.sq_head = vqm.o_cqp_sq_head;
      post.entry.status = vqm.o_cqp_status;
      if (size[pq] > 0) begin
        posted[pq] = (slot + 1) % (size[pq] + 1);
        if (posted[pq] == 0) begin
          phase[pq] = !phase[pq];
        end
      end
      if (!erst_req) begin
        sqs_burst burst = new();
        burst.id = pq;
        burst.len = 0;
        burst.write = 1'b1;
        burst.cookie = serial;
        writing[serial++] = post;
        port.push(burst);
      end
    end
    if (vqm.i_q_clear) begin
      foreach (cleared[pq]) begin
        cleared[pq] = 1'b1;
      end
    end
    if (cqh_ready && vqm.o_cqh_valid) begin
      head[vqm.o_cqh_pq] = vqm.o_cqh_head;
      heads_taken++;
    end
    if (actx_ready && vqm.o_actx_valid) begin
      contexts++;
      created(vqm.o_actx_pq, vqm.o_actx_cq_size);
    end

    // the entry is in host memory once its B response is back
    while (port.finished.size() > 0) begin
      sqs_burst burst = port.finished.pop_front();
      if (writing.exists(burst.cookie)) begin
        vqm_post post = writing[burst.cookie];
        writing.delete(burst.cookie);
        written++;
        mem.cq[post.pq][post.slot] = post.entry;
        if (rng.percent(vcfg.msix_pct) && (model == null || model.pq_open[post.pq])) begin
          sqs_burst irq = new();
          irq.id = post.pq;
          irq.len = 0;
          irq.write = 1'b1;
          msix_port.push(irq);
          msix_writes++;
        end
      end
    end
  endfunction

  function void drive();
    half = !half;
    cqp_ready = !erst_req && !stalled && rng.percent(vcfg.cqp_ready_pct) && (!vcfg.cqp_half_rate || half);
    cqh_ready = rng.percent(vcfg.cqh_ready_pct);
    actx_ready = rng.percent(vcfg.actx_ready_pct);
    vqm.i_cqp_ready <= cqp_ready;
    vqm.i_cqh_ready <= cqh_ready;
    vqm.i_actx_ready <= actx_ready;
    port.drive();
    drive_handshake();
  endfunction
endclass
