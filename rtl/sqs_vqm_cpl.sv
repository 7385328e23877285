module sqs_vqm_cpl
  import sqs_pkg::CID_W;
  import sqs_pkg::STATUS_W;
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // completions from sqs_eru
    input  logic                i_cqe_valid,
    output logic                o_cqe_ready,
    input  logic [    PQ_W-1:0] i_cqe_cqid,
    input  logic [    PQ_W-1:0] i_cqe_sqid,
    input  logic [   CID_W-1:0] i_cqe_cid,
    input  logic [STATUS_W-1:0] i_cqe_status,

    // completions to the cq post engine
    output logic                o_cqp_valid,
    input  logic                i_cqp_ready,
    output logic [    FN_W-1:0] o_cqp_fn,
    output logic [    PQ_W-1:0] o_cqp_cq_pq,
    output logic [    PQ_W-1:0] o_cqp_cq_vqid,
    output logic [    PQ_W-1:0] o_cqp_sq_vqid,
    output logic [   PTR_W-1:0] o_cqp_sq_head,
    output logic [   PTR_W-1:0] o_cqp_slot,
    output logic [   CID_W-1:0] o_cqp_cid,
    output logic [STATUS_W-1:0] o_cqp_status,

    // functions and queues
    input  logic [NUM_FN-1:0][   PQ_W-1:0] i_fn_base,
    input  logic [NUM_PQ-1:0][   FN_W-1:0] i_pq_owner,
    input  logic [NUM_FN-1:0]              i_fn_cpl_drop,
    input  logic [NUM_PQ-1:0][  PTR_W-1:0] i_sq_head,
    input  logic [NUM_PQ-1:0][QSIZE_W-1:0] i_cq_size,
    input  logic [ADM_SIZE_W-1:0]          i_adm_cq_size,
    input  logic                           i_cq_create_valid,
    input  logic [  PQ_W-1:0]              i_cq_create_pq,
    input  logic                           i_q_clear,
    output logic [NUM_PQ-1:0][  PTR_W-1:0] o_cq_tail,

    // drops and releases
    output logic            o_cqe_drop_valid,
    output logic [PQ_W-1:0] o_cqe_drop_cqid,
    output logic            o_rel_valid,
    output logic [PQ_W-1:0] o_rel_sq_pq,
    output logic [PQ_W-1:0] o_rel_cq_pq,
    output logic            o_rel_dropped,
    output logic            o_cpl_drop
);

  // input stage
  logic                           in_valid_r;
  logic [    PQ_W-1:0]            in_cqid_r;
  logic [    PQ_W-1:0]            in_sqid_r;
  logic [  NUM_PQ-1:0]            in_cq_onehot_r;
  logic [  NUM_PQ-1:0]            in_sq_onehot_r;
  logic [   CID_W-1:0]            in_cid_r;
  logic [STATUS_W-1:0]            in_status_r;
  logic                           ready_r;
  logic                           awake_r;

  // output stage
  logic                           out_valid_r;
  logic [    FN_W-1:0]            out_fn_r;
  logic [    PQ_W-1:0]            out_cq_r;
  logic [    PQ_W-1:0]            out_cq_vqid_r;
  logic [    PQ_W-1:0]            out_sq_vqid_r;
  logic [   PTR_W-1:0]            out_sq_head_r;
  logic [   PTR_W-1:0]            out_slot_r;
  logic [   CID_W-1:0]            out_cid_r;
  logic [STATUS_W-1:0]            out_status_r;

  // posted tails
  logic [  NUM_PQ-1:0][PTR_W-1:0] tail_r;

  // release and drop reports
  logic                           rel_valid_r;
  logic [    PQ_W-1:0]            rel_sq_r;
  logic [    PQ_W-1:0]            rel_cq_r;
  logic                           rel_dropped_r;
  logic                           drop_valid_r;

  // decision
  logic                           in_take;
  logic                           out_take;
  logic                           out_free;
  logic [    FN_W-1:0]            cq_fn;
  logic [    FN_W-1:0]            sq_fn;
  logic                           drop;
  logic                           move;
  logic                           pass;
  logic [   PTR_W-1:0]            slot;
  logic [   PTR_W-1:0]            slot_next;
  logic [ QSIZE_W-1:0]            wrap_size;
  logic                           adm_open_r;
  logic [ QSIZE_W-1:0]            cq_size;
  logic [   PTR_W-1:0]            sq_head;

  assign in_take = i_cqe_valid && o_cqe_ready;
  assign out_take = out_valid_r && i_cqp_ready;
  assign out_free = !out_valid_r || out_take;

  // queue entries of the completion
  always_comb begin
    cq_fn = '0;
    sq_fn = '0;
    slot = '0;
    cq_size = '0;
    sq_head = '0;
    for (int p = 0; p < NUM_PQ; p++) begin
      cq_fn = cq_fn | (i_pq_owner[p] & {FN_W{in_cq_onehot_r[p]}});
      sq_fn = sq_fn | (i_pq_owner[p] & {FN_W{in_sq_onehot_r[p]}});
      slot = slot | (tail_r[p] & {PTR_W{in_cq_onehot_r[p]}});
      cq_size = cq_size | (i_cq_size[p] & {QSIZE_W{in_cq_onehot_r[p]}});
      sq_head = sq_head | (i_sq_head[p] & {PTR_W{in_sq_onehot_r[p]}});
    end
  end

  assign drop = i_fn_cpl_drop[cq_fn];
  assign move = in_valid_r && (drop || out_free);
  assign pass = move && !drop;

  // The PF's admin CQ reads as size 0 once the controller leaves READY,
  // SHN_WAIT and SHN_DONE, while its completions still come until the queue
  // clear, so up to the clear its tail wraps at the admin size itself.
  assign wrap_size = (in_cq_onehot_r[0] && adm_open_r) ? QSIZE_W'(i_adm_cq_size) : cq_size;
  assign slot_next = (slot == wrap_size) ? '0 : slot + PTR_W'(1);

  // ready is registered, so the input stage takes a completion only when it
  // will be empty or moving in the next cycle
  always_comb begin
    o_cqe_ready = ready_r && (!in_valid_r || move);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      awake_r <= 1'b1;
      ready_r <= awake_r;
    end
  end

  // input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r     <= 1'b0;
      in_cqid_r      <= '0;
      in_sqid_r      <= '0;
      in_cq_onehot_r <= NUM_PQ'(1);
      in_sq_onehot_r <= NUM_PQ'(1);
      in_cid_r       <= '0;
      in_status_r    <= '0;
    end else begin
      if (in_take) begin
        in_valid_r <= 1'b1;
        in_cqid_r  <= i_cqe_cqid;
        in_sqid_r  <= i_cqe_sqid;
        for (int p = 0; p < NUM_PQ; p++) begin
          in_cq_onehot_r[p] <= i_cqe_cqid == PQ_W'(p);
          in_sq_onehot_r[p] <= i_cqe_sqid == PQ_W'(p);
        end
        in_cid_r    <= i_cqe_cid;
        in_status_r <= i_cqe_status;
      end else if (move) begin
        in_valid_r <= 1'b0;
      end
    end
  end

  // output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      out_fn_r      <= '0;
      out_cq_r      <= '0;
      out_cq_vqid_r <= '0;
      out_sq_vqid_r <= '0;
      out_sq_head_r <= '0;
      out_slot_r    <= '0;
      out_cid_r     <= '0;
      out_status_r  <= '0;
    end else begin
      if (pass) begin
        out_valid_r   <= 1'b1;
        out_fn_r      <= cq_fn;
        out_cq_r      <= in_cqid_r;
        out_cq_vqid_r <= in_cqid_r - i_fn_base[cq_fn];
        out_sq_vqid_r <= in_sqid_r - i_fn_base[sq_fn];
        out_sq_head_r <= sq_head;
        out_slot_r    <= slot;
        out_cid_r     <= in_cid_r;
        out_status_r  <= in_status_r;
      end else if (out_take) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  // posted tails
  // The queue clear wins over the advance of its own cycle. A completion taken in
  // that cycle leaves the first stage when every CQ reads size 0, so it is passed
  // with slot 0 and leaves its tail at 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else if (i_q_clear) begin
      tail_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PQ; p++) begin
        if (pass && in_cq_onehot_r[p]) begin
          tail_r[p] <= slot_next;
        end
      end
      if (i_cq_create_valid) begin
        tail_r[i_cq_create_pq] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_open_r <= 1'b0;
    end else if (i_q_clear) begin
      adm_open_r <= 1'b0;
    end else if (i_cq_create_valid && i_cq_create_pq == '0) begin
      adm_open_r <= 1'b1;
    end
  end

  // releases, one per completion that leaves the input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r   <= 1'b0;
      rel_sq_r      <= '0;
      rel_cq_r      <= '0;
      rel_dropped_r <= 1'b0;
      drop_valid_r  <= 1'b0;
    end else begin
      rel_valid_r   <= move;
      rel_sq_r      <= in_sqid_r;
      rel_cq_r      <= in_cqid_r;
      rel_dropped_r <= drop;
      drop_valid_r  <= move && drop;
    end
  end

  // outputs
  assign o_cqp_valid = out_valid_r;
  assign o_cqp_fn = out_fn_r;
  assign o_cqp_cq_pq = out_cq_r;
  assign o_cqp_cq_vqid = out_cq_vqid_r;
  assign o_cqp_sq_vqid = out_sq_vqid_r;
  assign o_cqp_sq_head = out_sq_head_r;
  assign o_cqp_slot = out_slot_r;
  assign o_cqp_cid = out_cid_r;
  assign o_cqp_status = out_status_r;
  assign o_cq_tail = tail_r;
  assign o_cqe_drop_valid = drop_valid_r;
  assign o_cqe_drop_cqid = rel_cq_r;
  assign o_rel_valid = rel_valid_r;
  assign o_rel_sq_pq = rel_sq_r;
  assign o_rel_cq_pq = rel_cq_r;
  assign o_rel_dropped = rel_dropped_r;
  assign o_cpl_drop = drop_valid_r;

  // assertions
`ifndef SYNTHESIS
  a_cqp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqp_valid && !i_cqp_ready |=> o_cqp_valid && $stable(
      {o_cqp_cq_pq, o_cqp_slot, o_cqp_cid, o_cqp_status, o_cqp_sq_head}
  ));

  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_cqe_ready && !o_cqp_valid);

  a_tail_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass |-> 32'(slot) <= 32'(wrap_size));

  a_tail_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_clear |=> o_cq_tail == '0);

  a_drop_is_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqe_drop_valid |-> o_rel_valid && o_rel_dropped);
`endif

endmodule
