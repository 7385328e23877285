module sqs_tag_list
  import sqs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // unlink from the main lane
    input  logic             i_unl_valid,
    input  logic [QID_W-1:0] i_unl_sqid,
    input  logic [TAG_W-1:0] i_unl_tag,
    input  logic [TAG_W-1:0] i_unl_prev,
    input  logic [TAG_W-1:0] i_unl_next,
    input  logic             i_unl_aer,
    output logic             o_unl_head,
    output logic             o_unl_tail,
    output logic             o_unl_link_en,

    // append from the insert lane
    input  logic             i_ins_valid,
    input  logic [QID_W-1:0] i_ins_sqid,
    input  logic [TAG_W-1:0] i_ins_tag,
    input  logic             i_ins_aer,
    output logic             o_ins_link_en,
    output logic [TAG_W-1:0] o_ins_link_prev,

    // queue views
    output logic [NUM_Q-1:0][TAG_W-1:0] o_head,
    output logic [NUM_Q-1:0][TAG_W-1:0] o_tail,
    output logic [NUM_Q-1:0]            o_q_live,
    output logic [NUM_Q-1:0]            o_q_wdg_live,
    output logic                        o_table_empty
);

  logic [NUM_Q-1:0][    TAG_W-1:0] head_r;
  logic [NUM_Q-1:0][    TAG_W-1:0] head_nxt;
  logic [NUM_Q-1:0][    TAG_W-1:0] tail_r;
  logic [NUM_Q-1:0][    TAG_W-1:0] tail_nxt;
  logic [NUM_Q-1:0][TAG_CNT_W-1:0] count_r;
  logic [NUM_Q-1:0][TAG_CNT_W-1:0] count_nxt;
  logic [NUM_Q-1:0][TAG_CNT_W-1:0] wdg_count_r;
  logic [NUM_Q-1:0][TAG_CNT_W-1:0] wdg_count_nxt;
  logic [TAG_W-1:0]                unl_head_tag;
  logic [TAG_W-1:0]                unl_tail_tag;
  logic [TAG_W-1:0]                ins_tail_tag;
  logic                            ins_q_live;
  logic                            unl_head;
  logic                            unl_tail;
  logic                            unl_only;
  logic                            same_queue;
  logic                            ins_empty;

  // ends of the unlinked tag's list and of the appended list
  always_comb begin
    unl_head_tag = '0;
    unl_tail_tag = '0;
    ins_tail_tag = '0;
    ins_q_live   = 1'b0;
    for (int q = 0; q < NUM_Q; q++) begin
      unl_head_tag |= {TAG_W{i_unl_sqid == QID_W'(q)}} & head_r[q];
      unl_tail_tag |= {TAG_W{i_unl_sqid == QID_W'(q)}} & tail_r[q];
      ins_tail_tag |= {TAG_W{i_ins_sqid == QID_W'(q)}} & tail_r[q];
      ins_q_live |= (i_ins_sqid == QID_W'(q)) && (count_r[q] != '0);
    end
  end

  assign unl_head = unl_head_tag == i_unl_tag;
  assign unl_tail = unl_tail_tag == i_unl_tag;
  assign unl_only = unl_head && unl_tail;
  assign o_unl_head = unl_head;
  assign o_unl_tail = unl_tail;
  assign o_unl_link_en = i_unl_valid && !unl_head && !unl_tail;

  // Unlinking the tail while a tag is appended to the same list hangs the new
  // tag on the old tail's predecessor, or makes it the head.
  assign same_queue = i_unl_valid && (i_unl_sqid == i_ins_sqid);
  assign ins_empty = !ins_q_live || (same_queue && unl_only);
  assign o_ins_link_en = i_ins_valid && !ins_empty;
  assign o_ins_link_prev = (same_queue && unl_tail) ? i_unl_prev : ins_tail_tag;

  always_comb begin
    head_nxt      = head_r;
    tail_nxt      = tail_r;
    count_nxt     = count_r;
    wdg_count_nxt = wdg_count_r;
    for (int q = 0; q < NUM_Q; q++) begin
      if (i_unl_valid && i_unl_sqid == QID_W'(q)) begin
        if (unl_head && !unl_only) begin
          head_nxt[q] = i_unl_next;
        end
        if (unl_tail && !unl_only) begin
          tail_nxt[q] = i_unl_prev;
        end
      end
      if (i_ins_valid && i_ins_sqid == QID_W'(q)) begin
        tail_nxt[q] = i_ins_tag;
        if (ins_empty) begin
          head_nxt[q] = i_ins_tag;
        end
      end
      count_nxt[q] = count_r[q] + TAG_CNT_W'(i_ins_valid && i_ins_sqid == QID_W'(q))
          - TAG_CNT_W'(i_unl_valid && i_unl_sqid == QID_W'(q));
      wdg_count_nxt[q] = wdg_count_r[q]
          + TAG_CNT_W'(i_ins_valid && !i_ins_aer && i_ins_sqid == QID_W'(q))
          - TAG_CNT_W'(i_unl_valid && !i_unl_aer && i_unl_sqid == QID_W'(q));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
      wdg_count_r <= '0;
    end else begin
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      count_r     <= count_nxt;
      wdg_count_r <= wdg_count_nxt;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      o_q_live[q]     = count_r[q] != '0;
      o_q_wdg_live[q] = wdg_count_r[q] != '0;
    end
  end

  assign o_head = head_r;
  assign o_tail = tail_r;
  assign o_table_empty = o_q_live == '0;

`ifndef SYNTHESIS
  logic [31:0] live_sum;
  always_comb begin
    live_sum = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      live_sum += 32'(count_r[q]);
    end
  end

  a_unl_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unl_valid |-> count_r[i_unl_sqid] != '0);
  a_unl_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unl_valid && unl_only |-> count_r[i_unl_sqid] == TAG_CNT_W'(1));
  a_ends_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unl_valid && count_r[i_unl_sqid] == TAG_CNT_W'(1) |-> unl_only);
  a_ins_sqid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ins_valid |-> int'(i_ins_sqid) < NUM_Q);
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_sum <= NUM_TAGS);
  a_wdg_le_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unl_valid |-> wdg_count_r[i_unl_sqid] <= count_r[i_unl_sqid]);
  a_ins_not_unlinked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ins_valid && i_unl_valid |-> i_ins_tag != i_unl_tag);
`endif

endmodule
