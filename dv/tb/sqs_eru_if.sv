interface sqs_eru_if
  import sqs_pkg::*;
(
  input logic i_clk
);

  logic                                    i_rst_n;
  logic                                    i_apb_psel;
  logic                                    i_apb_penable;
  logic                                    i_apb_pwrite;
  logic [11:0]                             i_apb_paddr;
  logic [31:0]                             i_apb_pwdata;
  logic [3:0]                              i_apb_pstrb;
  logic [2:0]                              i_apb_pprot;
  logic                                    o_apb_pready;
  logic [31:0]                             o_apb_prdata;
  logic                                    o_apb_pslverr;
  logic                                    o_fw_irq;
  logic                                    i_hreg_valid;
  logic                                    o_hreg_ready;
  logic [7:0]                              i_hreg_addr;
  logic [31:0]                             i_hreg_data;
  logic                                    o_csts_rdy;
  logic                                    o_csts_cfs;
  logic [1:0]                              o_csts_shst;
  logic                                    o_csts_nssro;
  logic                                    i_flr_req;
  logic                                    o_flr_ack;
  logic                                    i_ins_valid;
  logic                                    o_ins_ready;
  logic [QID_W-1:0]                        i_ins_sqid;
  logic [CID_W-1:0]                        i_ins_cid;
  logic [EPOCH_W-1:0]                      i_ins_epoch;
  logic                                    i_ins_aer;
  logic                                    o_ins_rsp_valid;
  logic                                    o_ins_rsp_ok;
  logic [TAG_W-1:0]                        o_ins_rsp_tag;
  logic [GEN_W-1:0]                        o_ins_rsp_gen;
  logic [QID_W-1:0]                        o_ins_rsp_sqid;
  logic [CID_W-1:0]                        o_ins_rsp_cid;
  logic                                    o_qctl_valid;
  logic                                    i_qctl_ready;
  qctl_op_e                                o_qctl_op;
  logic [QID_W-1:0]                        o_qctl_qid;
  logic [EPOCH_W-1:0]                      o_qctl_epoch;
  logic                                    i_fack_valid;
  logic                                    o_fack_ready;
  logic [QID_W-1:0]                        i_fack_qid;
  logic                                    o_gfence;
  logic                                    i_gfence_ack;
  logic [63:0]                             o_adm_sq_base;
  logic [11:0]                             o_adm_sq_size;
  logic [63:0]                             o_adm_cq_base;
  logic [11:0]                             o_adm_cq_size;
  logic [NUM_DE-1:0]                       i_desc_valid;
  logic [NUM_DE-1:0]                       o_desc_ready;
  logic [NUM_DE-1:0][TAG_W-1:0]            i_desc_tag;
  logic [NUM_DE-1:0][GEN_W-1:0]            i_desc_gen;
  logic [NUM_DE-1:0][QID_W-1:0]            i_desc_sqid;
  logic [NUM_DE-1:0][EPOCH_W-1:0]          i_desc_epoch;
  logic [NUM_DE-1:0][DESC_W-1:0]           i_desc_payload;
  logic [NUM_DE-1:0]                       o_edesc_valid;
  logic [NUM_DE-1:0]                       i_edesc_ready;
  logic [NUM_DE-1:0][TAG_W-1:0]            o_edesc_tag;
  logic [NUM_DE-1:0][GEN_W-1:0]            o_edesc_gen;
  logic [NUM_DE-1:0][DESC_W-1:0]           o_edesc_payload;
  logic [NUM_DE-1:0]                       i_edone_valid;
  logic [NUM_DE-1:0]                       o_edone_ready;
  logic [NUM_DE-1:0][TAG_W-1:0]            i_edone_tag;
  logic [NUM_DE-1:0][GEN_W-1:0]            i_edone_gen;
  logic [NUM_DE-1:0]                       i_edone_flushed;
  logic [NUM_DE-1:0]                       i_edone_err;
  logic [NUM_DE-1:0]                       o_done_valid;
  logic [NUM_DE-1:0]                       i_done_ready;
  logic [NUM_DE-1:0][TAG_W-1:0]            o_done_tag;
  logic [NUM_DE-1:0][GEN_W-1:0]            o_done_gen;
  logic [NUM_DE-1:0]                       o_done_flushed;
  logic [NUM_DE-1:0]                       o_done_err;
  logic [NUM_DE-1:0]                       o_cancel_valid;
  logic [NUM_DE-1:0]                       i_cancel_ready;
  logic [NUM_DE-1:0][TAG_W-1:0]            o_cancel_tag;
  logic [NUM_DE-1:0][GEN_W-1:0]            o_cancel_gen;
  logic                                    o_rel_valid;
  logic                                    i_rel_ready;
  logic [TAG_W-1:0]                        o_rel_tag;
  logic [GEN_W-1:0]                        o_rel_gen;
  cause_e                                  o_rel_cause;
  logic                                    i_cpl_valid;
  logic                                    o_cpl_ready;
  logic [TAG_W-1:0]                        i_cpl_tag;
  logic [GEN_W-1:0]                        i_cpl_gen;
  logic [QID_W-1:0]                        i_cpl_sqid;
  logic [CID_W-1:0]                        i_cpl_cid;
  logic [EPOCH_W-1:0]                      i_cpl_epoch;
  logic [STATUS_W-1:0]                     i_cpl_status;
  logic                                    o_cqe_valid;
  logic                                    i_cqe_ready;
  logic [QID_W-1:0]                        o_cqe_cqid;
  logic [QID_W-1:0]                        o_cqe_sqid;
  logic [CID_W-1:0]                        o_cqe_cid;
  logic [STATUS_W-1:0]                     o_cqe_status;
  logic [NUM_ENG-1:0]                      o_qsc_req;
  logic [NUM_ENG-1:0]                      i_qsc_ack;
  logic [NUM_ENG-1:0]                      o_erst_req;
  logic [NUM_ENG-1:0]                      i_erst_done;
  logic [NUM_ENG-1:0]                      i_tap_arvalid;
  logic [NUM_ENG-1:0]                      i_tap_arready;
  logic [NUM_ENG-1:0][AXI_ID_W-1:0]        i_tap_arid;
  logic [NUM_ENG-1:0]                      i_tap_rvalid;
  logic [NUM_ENG-1:0]                      i_tap_rready;
  logic [NUM_ENG-1:0][AXI_ID_W-1:0]        i_tap_rid;
  logic [NUM_ENG-1:0]                      i_tap_rlast;
  logic [NUM_ENG-1:0][1:0]                 i_tap_rresp;
  logic [NUM_ENG-1:0]                      i_tap_awvalid;
  logic [NUM_ENG-1:0]                      i_tap_awready;
  logic [NUM_ENG-1:0][AXI_ID_W-1:0]        i_tap_awid;
  logic [NUM_ENG-1:0]                      i_tap_wvalid;
  logic [NUM_ENG-1:0]                      i_tap_wready;
  logic [NUM_ENG-1:0]                      i_tap_wlast;
  logic [NUM_ENG-1:0][STRB_W-1:0]          i_tap_wstrb;
  logic [NUM_ENG-1:0]                      i_tap_bvalid;
  logic [NUM_ENG-1:0]                      i_tap_bready;
  logic [NUM_ENG-1:0][AXI_ID_W-1:0]        i_tap_bid;
  logic [NUM_ENG-1:0][1:0]                 i_tap_bresp;
  logic [NUM_PAR-1:0]                      i_par_err;

  // queue manager ports
  logic                                    i_hcmd_valid;
  logic                                    o_hcmd_ready;
  fw_op_e                                  i_hcmd_op;
  logic [HTICKET_W-1:0]                    i_hcmd_ticket;
  logic [QID_W-1:0]                        i_hcmd_sqid;
  logic [QID_W-1:0]                        i_hcmd_cqid;
  logic                                    o_hdone_valid;
  logic                                    i_hdone_ready;
  logic [HTICKET_W-1:0]                    o_hdone_ticket;
  fw_op_e                                  o_hdone_op;
  fw_result_e                              o_hdone_result;
  logic [QID_W-1:0]                        o_hdone_qid;
  ctrl_state_e                             o_ctrl_state;
  logic                                    o_q_clear;
  logic [NUM_Q-1:0]                        o_cq_busy;
  logic                                    i_cqe_drop_valid;
  logic [QID_W-1:0]                        i_cqe_drop_cqid;
  logic [NUM_Q-1:0]                        i_contain_mask;
  logic                                    o_fevt_valid;
  logic                                    i_fevt_ready;
  logic [QID_W-1:0]                        o_fevt_qid;
  logic                                    o_evs_valid;
  ev_class_e                               o_evs_class;
  severity_e                               o_evs_sev;
  logic                                    o_evs_func;
  logic [4:0]                              o_evs_src;
  logic                                    o_evs_qid_valid;
  logic [QID_W-1:0]                        o_evs_qid;
  logic                                    o_evs_tag_valid;
  logic [TAG_W-1:0]                        o_evs_tag;

  // burst lengths of the engines' own AXI ports, seen by the testbench only
  logic [NUM_ENG-1:0][7:0]                 tb_arlen;
  logic [NUM_ENG-1:0][7:0]                 tb_awlen;

  // reset behavior of the stream ports
  int                                      assert_errors = 0;
  bit                                      reset_seen = 1'b0;
  logic                                    rst_n_d1;
  logic                                    rst_n_d2;

  always @(posedge i_clk) begin
    rst_n_d1 <= i_rst_n;
    rst_n_d2 <= rst_n_d1;
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire quiet_ports = !(o_apb_pready || o_hreg_ready || o_ins_ready || o_ins_rsp_valid
      || o_qctl_valid || o_fack_ready || o_cpl_ready || o_cqe_valid || o_rel_valid
      || (|o_desc_ready) || (|o_edesc_valid) || (|o_edone_ready) || (|o_done_valid)
      || (|o_cancel_valid) || o_hcmd_ready || o_hdone_valid || o_fevt_valid || o_evs_valid);

  // outputs seen at an edge were set at the edge before, so they must be low when
  // that edge or the one before it sampled i_rst_n low. only edges after the first
  // reset are checked, because a random start state gives arbitrary outputs until then.
  wire in_reset_window = reset_seen && (!rst_n_d1 || !rst_n_d2);

`ifndef SYNTHESIS
  reset_ports_quiet :
  assert property (@(posedge i_clk) in_reset_window |-> quiet_ports)
  else begin
    assert_errors++;
    $error("a valid or ready output is high in reset or in the first cycle after it");
  end

  // outputs may drop a valid without a transfer at a controller reset, a table clear
  // or in silent mode, so only the payload of a valid that stays is checked
  qctl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qctl_valid && !i_qctl_ready ##1 o_qctl_valid
      |-> $stable({o_qctl_op, o_qctl_qid, o_qctl_epoch}))
  else begin
    assert_errors++;
    $error("o_qctl payload changed before its transfer");
  end

  for (genvar d = 0; d < NUM_DE; d++) begin : g_de
    edesc_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_edesc_valid[d] && !i_edesc_ready[d] ##1 o_edesc_valid[d]
        |-> $stable({o_edesc_tag[d], o_edesc_gen[d], o_edesc_payload[d]}))
    else begin
      assert_errors++;
      $error("o_edesc[%0d] payload changed before its transfer", d);
    end

    done_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_done_valid[d] && !i_done_ready[d] ##1 o_done_valid[d]
        |-> $stable({o_done_tag[d], o_done_gen[d], o_done_flushed[d], o_done_err[d]}))
    else begin
      assert_errors++;
      $error("o_done[%0d] payload changed before its transfer", d);
    end

    cancel_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cancel_valid[d] && !i_cancel_ready[d] ##1 o_cancel_valid[d]
        |-> $stable({o_cancel_tag[d], o_cancel_gen[d]}))
    else begin
      assert_errors++;
      $error("o_cancel[%0d] payload changed before its transfer", d);
    end
  end

  cqe_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqe_valid && !i_cqe_ready ##1 o_cqe_valid
      |-> $stable({o_cqe_cqid, o_cqe_sqid, o_cqe_cid, o_cqe_status}))
  else begin
    assert_errors++;
    $error("o_cqe payload changed before its transfer");
  end

  rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && !i_rel_ready ##1 o_rel_valid |-> $stable({o_rel_tag, o_rel_gen, o_rel_cause}))
  else begin
    assert_errors++;
    $error("o_rel payload changed before its transfer");
  end

  hdone_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdone_valid && !i_hdone_ready
      |=> o_hdone_valid && $stable({o_hdone_ticket, o_hdone_op, o_hdone_result, o_hdone_qid}))
  else begin
    assert_errors++;
    $error("o_hdone valid or payload changed before its transfer");
  end

  // the function-event output may drop its valid at a controller reset's clears
  fevt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fevt_valid && !i_fevt_ready ##1 o_fevt_valid |-> $stable(o_fevt_qid))
  else begin
    assert_errors++;
    $error("o_fevt payload changed before its transfer");
  end

  apb_no_wait :
  assert property (@(posedge i_clk)
      reset_seen && i_rst_n && !in_reset_window && i_apb_psel && i_apb_penable |-> o_apb_pready)
  else begin
    assert_errors++;
    $error("APB access phase without pready");
  end
`endif

endinterface
