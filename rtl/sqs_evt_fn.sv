module sqs_evt_fn
  import sqs_pkg::*;
#(
    parameter  int NUM_IN   = 4,
    parameter  int ID_W     = 12,
    parameter  int SOURCE_W = 5,
    localparam int RECORD_W = ID_W + 1 + SOURCE_W + 2 + 4,
    localparam int QID_SPAN = 2 ** QID_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // containment: the mask bit of each tap's AXI ID, taken at the handshake
    input  logic [   NUM_Q-1:0]                i_contain_mask,
    input  logic [  NUM_IN-1:0]                i_tap_take,
    input  logic [  NUM_IN-1:0][AXI_ID_W-1:0] i_tap_id,
    output logic [  NUM_IN-1:0]                o_tap_contain,

    // function events raised, one per contained tap channel
    input logic [NUM_IN-1:0]            i_fevt_valid,
    input logic [NUM_IN-1:0][QID_W-1:0] i_fevt_qid,

    // function-event port
    output logic             o_fevt_valid,
    input  logic             i_fevt_ready,
    output logic [QID_W-1:0] o_fevt_qid,

    // log entries written, and the event stream beside them
    input  logic                      i_log_valid,
    input  logic [    RECORD_W-1:0]   i_log_record,
    output logic                      o_evs_valid,
    output ev_class_e                 o_evs_class,
    output severity_e                 o_evs_sev,
    output logic                      o_evs_func,
    output logic      [SOURCE_W-1:0]  o_evs_src,
    output logic                      o_evs_qid_valid,
    output logic      [   QID_W-1:0]  o_evs_qid,
    output logic                      o_evs_tag_valid,
    output logic      [   TAG_W-1:0]  o_evs_tag
);

  localparam logic ID_QID = 1'b1;

  // padded mask: bit 0 (the admin queue pair of the PF) is never contained
  logic      [QID_SPAN-1:0]              mask_all;
  logic      [  NUM_IN-1:0]              contain_r;

  // pending function events per queue, and the one offered
  logic      [   NUM_Q-1:0]              pend_r;
  logic      [   NUM_Q-1:0]              pend_nxt;
  logic      [   NUM_Q-1:0]              cand;
  logic                                  out_valid_r;
  logic      [   QID_W-1:0]              out_qid_r;
  logic                                  out_take;
  logic                                  out_load;
  logic                                  cand_any;
  logic      [   QID_W-1:0]              cand_qid;

  // log record fields
  logic      [    ID_W-1:0]              rec_id;
  logic                                  rec_id_kind;
  logic      [SOURCE_W-1:0]              rec_source;
  severity_e                             rec_severity;
  ev_class_e                             rec_class;
  logic                                  rec_tap;
  logic                                  rec_data_engine;

  // containment flags at the tap handshake
  always_comb begin
    mask_all = '0;
    for (int q = 1; q < NUM_Q; q++) begin
      mask_all[q] = i_contain_mask[q];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < NUM_IN; index++) begin
      if (i_tap_take[index]) begin
        contain_r[index] <= (int'(i_tap_id[index]) <= NUM_IOQ)
            && mask_all[i_tap_id[index][QID_W-1:0]];
      end
    end
  end

  assign o_tap_contain = contain_r;

  // pending function events: a repeat merges with one pending, offered or
  // taken in the same cycle, and a clear drops them all
  assign out_take = o_fevt_valid && i_fevt_ready;

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      logic set;
      logic take;
      set = 1'b0;
      for (int index = 0; index < NUM_IN; index++) begin
        set |= i_fevt_valid[index] && i_fevt_qid[index] == QID_W'(q);
      end
      take = out_take && out_qid_r == QID_W'(q);
      pend_nxt[q] = !i_clear && !take && (pend_r[q] || set);
    end
  end

  // the lowest pending queue is offered next, and held until it is taken
  always_comb begin
    cand = pend_r;
    for (int q = 0; q < NUM_Q; q++) begin
      if (out_take && out_qid_r == QID_W'(q)) begin
        cand[q] = 1'b0;
      end
    end
    cand_any = cand != '0;
    cand_qid = '0;
    for (int q = NUM_Q - 1; q >= 0; q--) begin
      if (cand[q]) begin
        cand_qid = QID_W'(q);
      end
    end
  end

  assign out_load = !out_valid_r || out_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r      <= '0;
      out_valid_r <= 1'b0;
    end else begin
      pend_r <= pend_nxt;
      if (i_clear) begin
        out_valid_r <= 1'b0;
      end else if (out_load) begin
        out_valid_r <= cand_any;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_qid_r <= cand_qid;
    end
  end

  assign o_fevt_valid = out_valid_r;
  assign o_fevt_qid = out_qid_r;

  // event stream: the fields of each log entry written
  assign {rec_id, rec_id_kind, rec_source, rec_severity, rec_class} = i_log_record;
  assign rec_tap = rec_class == EV_SLVERR || rec_class == EV_DECERR;
  assign rec_data_engine = int'(rec_source) >= ENG_RD0 && int'(rec_source) < ENG_RD0 + NUM_DE;

  assign o_evs_valid = i_log_valid;
  assign o_evs_class = rec_class;
  assign o_evs_sev = rec_severity;
  assign o_evs_src = rec_source;
  // only a contained event on these engines can keep severity queue
  assign o_evs_func = rec_tap && rec_severity == SEV_QUEUE
      && (int'(rec_source) == ENG_CQP || int'(rec_source) == ENG_MSIX);
  assign o_evs_qid_valid = rec_id_kind == ID_QID && int'(rec_id) <= NUM_IOQ;
  assign o_evs_qid = o_evs_qid_valid ? rec_id[QID_W-1:0] : '0;
  assign o_evs_tag_valid = rec_id_kind != ID_QID && ((rec_tap && rec_data_engine)
      || rec_class == EV_DONE_ERR || rec_class == EV_PROTO_DONE || rec_class == EV_PROTO_BIND);
  assign o_evs_tag = o_evs_tag_valid ? rec_id[TAG_W-1:0] : '0;

`ifndef SYNTHESIS
  a_fevt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fevt_valid && !i_fevt_ready && !i_clear |=> o_fevt_valid && $stable(o_fevt_qid));
  a_fevt_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fevt_valid |-> int'(o_fevt_qid) < NUM_Q && pend_r[o_fevt_qid]);
  a_fevt_not_admin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pend_r[0]);
  a_fevt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fevt_valid & ~contain_r) == '0);
`endif

endmodule
