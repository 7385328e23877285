module sqs_tag_cpl
  import sqs_pkg::*;
#(
    localparam int CQE_COUNT_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_silent,

    // pushes that the main lane may still make, in stage 2 and being taken
    input  logic i_norm_reserved,
    input  logic i_norm_taken,
    input  logic i_abort_reserved,
    input  logic i_abort_taken,
    output logic o_norm_room,
    output logic o_abort_room,

    // normal completions
    input logic                i_norm_valid,
    input logic [   QID_W-1:0] i_norm_sqid,
    input logic [   CID_W-1:0] i_norm_cid,
    input logic [STATUS_W-1:0] i_norm_status,
    input logic                i_norm_err,

    // abort completions and their releases
    input logic               i_abort_valid,
    input logic   [TAG_W-1:0] i_abort_tag,
    input logic   [GEN_W-1:0] i_abort_gen,
    input logic   [QID_W-1:0] i_abort_sqid,
    input logic   [CID_W-1:0] i_abort_cid,
    input cause_e             i_abort_cause,

    // cq post engine
    output logic                   o_cqe_valid,
    input  logic                   i_cqe_ready,
    output logic [      QID_W-1:0] o_cqe_cqid,
    output logic [      QID_W-1:0] o_cqe_sqid,
    output logic [      CID_W-1:0] o_cqe_cid,
    output logic [   STATUS_W-1:0] o_cqe_status,
    output logic [CQE_COUNT_W-1:0] o_cqe_count,

    // command processor
    output logic               o_rel_valid,
    input  logic               i_rel_ready,
    output logic   [TAG_W-1:0] o_rel_tag,
    output logic   [GEN_W-1:0] o_rel_gen,
    output cause_e             o_rel_cause,

    // tables
    input logic [    NUM_Q-1:0][   QID_W-1:0] i_sq_cqid,
    input logic [NUM_CAUSE-1:0][STATUS_W-1:0] i_cause_status,

    // completions taken
    output logic             o_q_cpl_valid,
    output logic [QID_W-1:0] o_q_cpl_sqid,
    output logic             o_abort_emit,

    // completions not yet taken, per SQ, from the stage 2 that may end a tag
    input  logic             i_stage_valid,
    input  logic [QID_W-1:0] i_stage_sqid,
    output logic [NUM_Q-1:0] o_sq_busy,
    output logic             o_busy
);

  localparam int NORM_DEPTH = 3;
  localparam int ABORT_DEPTH = 3;
  localparam int REL_DEPTH = 3;
  localparam int NORM_W = QID_W + CID_W + STATUS_W + 1;
  localparam int CAUSE_W = $bits(cause_e);
  localparam int ABORT_W = QID_W + CID_W + CAUSE_W;
  localparam int REL_W = TAG_W + GEN_W + CAUSE_W;

  logic                                 norm_valid;
  logic   [                 NORM_W-1:0] norm_data;
  logic   [ $clog2(NORM_DEPTH + 1)-1:0] norm_count;
  logic                                 norm_pop;
  logic                                 norm_push_ready;
  logic                                 abort_valid;
  logic   [                ABORT_W-1:0] abort_data;
  logic   [$clog2(ABORT_DEPTH + 1)-1:0] abort_count;
  logic                                 abort_pop;
  logic                                 abort_push_ready;
  logic   [  $clog2(REL_DEPTH + 1)-1:0] rel_count;
  logic                                 rel_push_ready;
  logic   [                  REL_W-1:0] rel_data;
  logic   [                  QID_W-1:0] norm_sqid;
  logic   [                  CID_W-1:0] norm_cid;
  logic   [               STATUS_W-1:0] norm_status;
  logic                                 norm_err;
  logic   [                  QID_W-1:0] abort_sqid;
  logic   [                  CID_W-1:0] abort_cid;
  cause_e                               abort_cause;
  logic                                 load;
  logic                                 take_abort;
  logic   [                  QID_W-1:0] load_sqid;
  logic   [                  QID_W-1:0] load_cqid;
  logic   [               STATUS_W-1:0] load_status;
  logic                                 norm_room_r;
  logic                                 abort_room_r;
  logic                                 prefer_abort_r;
  logic                                 out_valid_r;
  logic                                 out_abort_r;
  logic   [                  QID_W-1:0] out_cqid_r;
  logic   [                  QID_W-1:0] out_sqid_r;
  logic   [                  CID_W-1:0] out_cid_r;
  logic   [               STATUS_W-1:0] out_status_r;
  logic                                 q_cpl_valid_r;
  logic   [                  QID_W-1:0] q_cpl_sqid_r;
  logic                                 abort_emit_r;
  logic   [                  NUM_Q-1:0] norm_held;
  logic                                 norm_held_any;
  logic   [                  QID_W-1:0] norm_held_sqid;
  logic   [                  NUM_Q-1:0] abort_held;
  logic                                 abort_held_any;
  logic   [                  QID_W-1:0] abort_held_sqid;
  logic   [                  NUM_Q-1:0] stage_busy;
  logic   [                  NUM_Q-1:0] out_busy;

  // buffers, emptied for as long as the block is silent
  sqs_fifo #(
      .WIDTH(NORM_W),
      .DEPTH(NORM_DEPTH)
  ) u_norm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_silent),
      .i_push_valid(i_norm_valid),
      .o_push_ready(norm_push_ready),
      .i_push_data ({i_norm_sqid, i_norm_cid, i_norm_status, i_norm_err}),
      .o_pop_valid (norm_valid),
      .i_pop_ready (norm_pop),
      .o_pop_data  (norm_data),
      .o_count     (norm_count)
  );

  sqs_fifo #(
      .WIDTH(ABORT_W),
      .DEPTH(ABORT_DEPTH)
  ) u_abort (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_silent),
      .i_push_valid(i_abort_valid),
      .o_push_ready(abort_push_ready),
      .i_push_data ({i_abort_sqid, i_abort_cid, i_abort_cause}),
      .o_pop_valid (abort_valid),
      .i_pop_ready (abort_pop),
      .o_pop_data  (abort_data),
      .o_count     (abort_count)
  );

  sqs_fifo #(
      .WIDTH(REL_W),
      .DEPTH(REL_DEPTH)
  ) u_rel (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_silent),
      .i_push_valid(i_abort_valid),
      .o_push_ready(rel_push_ready),
      .i_push_data ({i_abort_tag, i_abort_gen, i_abort_cause}),
      .o_pop_valid (o_rel_valid),
      .i_pop_ready (i_rel_ready),
      .o_pop_data  (rel_data),
      .o_count     (rel_count)
  );

  // SQs of the buffered completions
  sqs_tag_held #(
      .DEPTH(NORM_DEPTH)
  ) u_norm_held (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_silent),
      .i_push     (i_norm_valid),
      .i_push_sqid(i_norm_sqid),
      .i_pop      (norm_pop),
      .o_sq_held  (norm_held),
      .o_any      (norm_held_any),
      .o_head_sqid(norm_held_sqid)
  );

  sqs_tag_held #(
      .DEPTH(ABORT_DEPTH)
  ) u_abort_held (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_silent),
      .i_push     (i_abort_valid),
      .i_push_sqid(i_abort_sqid),
      .i_pop      (abort_pop),
      .o_sq_held  (abort_held),
      .o_any      (abort_held_any),
      .o_head_sqid(abort_held_sqid)
  );

  // room for the next cycle, in both buffers for an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_room_r  <= 1'b1;
      abort_room_r <= 1'b1;
    end else begin
      norm_room_r <= 32'(norm_count) + 32'(i_norm_reserved) + 32'(i_norm_taken)
          - 32'(norm_pop) < NORM_DEPTH;
      abort_room_r <= (32'(abort_count) + 32'(i_abort_reserved) + 32'(i_abort_taken)
          - 32'(abort_pop) < ABORT_DEPTH) && (32'(rel_count) + 32'(i_abort_reserved)
          + 32'(i_abort_taken) - 32'(o_rel_valid && i_rel_ready) < REL_DEPTH);
    end
  end

  assign o_norm_room = norm_room_r;
  assign o_abort_room = abort_room_r;

  assign {norm_sqid, norm_cid, norm_status, norm_err} = norm_data;
  assign {abort_sqid, abort_cid, abort_cause} = abort_data;
  assign {o_rel_tag, o_rel_gen, o_rel_cause} = rel_data;

  // merge, alternating while both wait
  assign load = (!out_valid_r || i_cqe_ready) && !i_silent && (norm_valid || abort_valid);
  assign take_abort = abort_valid && (!norm_valid || prefer_abort_r);
  assign norm_pop = load && !take_abort;
  assign abort_pop = load && take_abort;
  assign load_sqid = take_abort ? abort_sqid : norm_sqid;

  // CQID and status are looked up as the completion enters the output register
  always_comb begin
    load_cqid = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      load_cqid |= {QID_W{load_sqid == QID_W'(q)}} & i_sq_cqid[q];
    end
    if (take_abort) begin
      load_status = i_cause_status[abort_cause];
    end else if (norm_err) begin
      load_status = i_cause_status[CAUSE_DATA_ERR];
    end else begin
      load_status = norm_status;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_abort_r <= 1'b0;
      out_valid_r    <= 1'b0;
      out_abort_r    <= 1'b0;
      q_cpl_valid_r  <= 1'b0;
      abort_emit_r   <= 1'b0;
    end else begin
      if (load && norm_valid && abort_valid) begin
        prefer_abort_r <= !take_abort;
      end
      if (i_silent) begin
        out_valid_r <= 1'b0;
      end else if (load) begin
        out_valid_r <= 1'b1;
        out_abort_r <= take_abort;
      end else if (i_cqe_ready) begin
        out_valid_r <= 1'b0;
      end
      q_cpl_valid_r <= o_cqe_valid && i_cqe_ready;
      abort_emit_r  <= o_cqe_valid && i_cqe_ready && out_abort_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_cqid_r   <= load_cqid;
      out_sqid_r   <= load_sqid;
      out_cid_r    <= take_abort ? abort_cid : norm_cid;
      out_status_r <= load_status;
    end
    q_cpl_sqid_r <= out_sqid_r;
  end

  assign o_cqe_valid = out_valid_r;
  assign o_cqe_cqid = out_cqid_r;
  assign o_cqe_sqid = out_sqid_r;
  assign o_cqe_cid = out_cid_r;
  assign o_cqe_status = out_status_r;
  assign o_cqe_count = CQE_COUNT_W'(norm_count) + CQE_COUNT_W'(abort_count)
      + CQE_COUNT_W'(out_valid_r);
  assign o_q_cpl_valid = q_cpl_valid_r;
  assign o_q_cpl_sqid = q_cpl_sqid_r;
  assign o_abort_emit = abort_emit_r;

  // Stage 2 marks its SQ busy whenever the operation may end a tag, not only
  // when it does, which keeps the decision off the path to the outputs.
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      stage_busy[q] = i_stage_valid && (i_stage_sqid == QID_W'(q));
      out_busy[q]   = out_valid_r && (out_sqid_r == QID_W'(q));
    end
  end

  assign o_sq_busy = stage_busy | norm_held | abort_held | out_busy;
  assign o_busy = i_stage_valid || norm_valid || abort_valid || out_valid_r;

`ifndef SYNTHESIS
  logic cqe_stall;
  assign cqe_stall = i_rst_n && o_cqe_valid && !i_cqe_ready && !i_silent;

  a_norm_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_norm_valid |-> norm_push_ready);
  a_abort_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort_valid |-> abort_push_ready && rel_push_ready);
  a_no_push_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_silent |-> !i_norm_valid && !i_abort_valid);
  a_cqe_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cqe_stall ##1 (i_rst_n && !i_silent) |-> o_cqe_valid);
  a_cqe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cqe_stall ##1 (i_rst_n && !i_silent) |-> $stable(
      {o_cqe_cqid, o_cqe_sqid, o_cqe_cid, o_cqe_status}
  ));
  a_silent_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_silent |=> !o_cqe_valid && !o_rel_valid);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_cqe_valid && !o_rel_valid);
  a_norm_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      norm_held_any == norm_valid && (!norm_valid || norm_held_sqid == norm_sqid));
  a_abort_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort_held_any == abort_valid && (!abort_valid || abort_held_sqid == abort_sqid));
  a_push_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_valid || i_abort_valid |-> i_stage_valid);
  a_push_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_norm_valid |-> o_sq_busy[i_norm_sqid]);
  a_abort_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort_valid |-> o_sq_busy[i_abort_sqid]);
  a_cqe_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cqe_valid |-> o_sq_busy[o_cqe_sqid]);
  a_busy_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == (o_sq_busy != '0));
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> o_cqe_count == '0);
`endif

endmodule
