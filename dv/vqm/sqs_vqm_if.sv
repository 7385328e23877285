interface sqs_vqm_if
  import sqs_pkg::*;
  import sqs_vqm_pkg::NUM_VF;
  import sqs_vqm_pkg::NUM_PQ;
  import sqs_vqm_pkg::FN_W;
  import sqs_vqm_pkg::PQ_W;
  import sqs_vqm_pkg::PTR_W;
  import sqs_vqm_pkg::GCNT_W;
  import sqs_vqm_pkg::HADDR_W;
  import sqs_vqm_pkg::ADDR_W;
  import sqs_vqm_pkg::ADM_SIZE_W;
(
  input logic i_clk
);

  logic                          i_rst_n;
  logic                          i_apb_psel;
  logic                          i_apb_penable;
  logic                          i_apb_pwrite;
  logic [11:0]                   i_apb_paddr;
  logic [31:0]                   i_apb_pwdata;
  logic [3:0]                    i_apb_pstrb;
  logic [2:0]                    i_apb_pprot;
  logic                          o_apb_pready;
  logic [31:0]                   o_apb_prdata;
  logic                          o_apb_pslverr;
  logic                          o_irq;

  logic                          i_hw_valid;
  logic                          o_hw_ready;
  logic [FN_W-1:0]               i_hw_fn;
  logic [HADDR_W-1:0]            i_hw_addr;
  logic [31:0]                   i_hw_data;
  logic                          o_hreg_valid;
  logic                          i_hreg_ready;
  logic [7:0]                    o_hreg_addr;
  logic [31:0]                   o_hreg_data;
  logic [NUM_VF-1:0]             o_vf_csts_rdy;
  logic [NUM_VF-1:0]             o_vf_csts_cfs;
  logic [NUM_VF-1:0][1:0]        o_vf_csts_shst;
  logic [NUM_VF-1:0]             i_vf_flr_req;
  logic [NUM_VF-1:0]             o_vf_flr_ack;

  logic                          o_fetch_valid;
  logic                          i_fetch_ready;
  logic [FN_W-1:0]               o_fetch_fn;
  logic [PQ_W-1:0]               o_fetch_pq;
  logic [PTR_W-1:0]              o_fetch_first;
  logic [GCNT_W-1:0]             o_fetch_count;
  logic                          i_fret_valid;
  logic                          o_fret_ready;
  logic [PQ_W-1:0]               i_fret_pq;
  logic [GCNT_W-1:0]             i_fret_count;
  logic [GCNT_W-1:0]             i_fret_dropped;
  logic                          i_ins_rsp_valid;
  logic                          i_ins_rsp_ok;
  logic [PQ_W-1:0]               i_ins_rsp_sqid;
  logic                          o_actx_valid;
  logic                          i_actx_ready;
  logic [FN_W-1:0]               o_actx_fn;
  logic [PQ_W-1:0]               o_actx_pq;
  logic [ADDR_W-1:0]             o_actx_sq_base;
  logic [ADM_SIZE_W-1:0]         o_actx_sq_size;
  logic [ADDR_W-1:0]             o_actx_cq_base;
  logic [ADM_SIZE_W-1:0]         o_actx_cq_size;

  logic                          i_cqe_valid;
  logic                          o_cqe_ready;
  logic [PQ_W-1:0]               i_cqe_cqid;
  logic [PQ_W-1:0]               i_cqe_sqid;
  logic [CID_W-1:0]              i_cqe_cid;
  logic [STATUS_W-1:0]           i_cqe_status;
  logic                          o_cqp_valid;
  logic                          i_cqp_ready;
  logic [FN_W-1:0]               o_cqp_fn;
  logic [PQ_W-1:0]               o_cqp_cq_pq;
  logic [PQ_W-1:0]               o_cqp_cq_vqid;
  logic [PQ_W-1:0]               o_cqp_sq_vqid;
  logic [PTR_W-1:0]              o_cqp_sq_head;
  logic [PTR_W-1:0]              o_cqp_slot;
  logic [CID_W-1:0]              o_cqp_cid;
  logic [STATUS_W-1:0]           o_cqp_status;
  logic                          o_cqh_valid;
  logic                          i_cqh_ready;
  logic [PQ_W-1:0]               o_cqh_pq;
  logic [PTR_W-1:0]              o_cqh_head;

  logic                          o_hcmd_valid;
  logic                          i_hcmd_ready;
  fw_op_e                        o_hcmd_op;
  logic [HTICKET_W-1:0]          o_hcmd_ticket;
  logic [PQ_W-1:0]               o_hcmd_sqid;
  logic [PQ_W-1:0]               o_hcmd_cqid;
  logic                          i_hdone_valid;
  logic                          o_hdone_ready;
  logic [HTICKET_W-1:0]          i_hdone_ticket;
  fw_op_e                        i_hdone_op;
  logic [PQ_W-1:0]               i_hdone_qid;
  fw_result_e                    i_hdone_result;
  ctrl_state_e                   i_ctrl_state;
  logic                          i_q_clear;
  logic                          i_gfence;
  logic [ADM_SIZE_W-1:0]         i_adm_sq_size;
  logic [ADM_SIZE_W-1:0]         i_adm_cq_size;
  logic [NUM_PQ-1:0]             i_cq_busy;
  logic                          o_cqe_drop_valid;
  logic [PQ_W-1:0]               o_cqe_drop_cqid;
  logic [NUM_PQ-1:0]             o_contain_mask;
  logic                          i_fevt_valid;
  logic                          o_fevt_ready;
  logic [PQ_W-1:0]               i_fevt_qid;
  logic                          i_evs_valid;
  ev_class_e                     i_evs_class;
  severity_e                     i_evs_sev;
  logic                          i_evs_func;
  logic [4:0]                    i_evs_src;
  logic                          i_evs_qid_valid;
  logic [PQ_W-1:0]               i_evs_qid;
  logic                          i_evs_tag_valid;
  logic [sqs_pkg::TAG_W-1:0]     i_evs_tag;

  // testbench controls of the hardware command and done ports, see tb_vqm
  bit                            hcmd_paced = 1'b0;
  bit                            hcmd_gate = 1'b1;
  bit                            hdone_gate = 1'b1;
  logic                          hcmd_held;

  // commands of the function-reset engine as it hands them on, see tb_vqm
  logic                          ecmd_fire;
  fw_op_e                        ecmd_op;
  logic [FN_W-1:0]               ecmd_fn;
  logic [PQ_W-1:0]               ecmd_pq;

  int                            assert_errors = 0;
  bit                            reset_seen = 1'b0;
  logic                          rst_n_d1;
  logic                          rst_n_d2;

  always @(posedge i_clk) begin
    rst_n_d1 <= i_rst_n;
    rst_n_d2 <= rst_n_d1;
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire quiet_ports = !(o_apb_pready || o_hw_ready || o_hreg_valid || o_fetch_valid || o_fret_ready
      || o_actx_valid || o_cqe_ready || o_cqp_valid || o_cqh_valid || o_hcmd_valid || o_hdone_ready
      || o_cqe_drop_valid || o_fevt_ready);

  wire in_reset_window = reset_seen && (!rst_n_d1 || !rst_n_d2);

`ifndef SYNTHESIS
  reset_ports_quiet :
  assert property (@(posedge i_clk) in_reset_window |-> quiet_ports)
  else begin
    assert_errors++;
    $error("sqs_vqm output high around i_rst_n: pready %b hw %b hreg %b fetch %b fret %b actx %b cqe %b cqp %b cqh %b hcmd %b hdone %b drop %b fevt %b",
           o_apb_pready, o_hw_ready, o_hreg_valid, o_fetch_valid, o_fret_ready, o_actx_valid, o_cqe_ready,
           o_cqp_valid, o_cqh_valid, o_hcmd_valid, o_hdone_ready, o_cqe_drop_valid, o_fevt_ready);
  end

  // payload of a raised valid holds until its transfer
  fetch_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid && !i_fetch_ready |=> o_fetch_valid
      && $stable({o_fetch_fn, o_fetch_pq, o_fetch_first, o_fetch_count}))
  else begin
    assert_errors++;
    $error("o_fetch fell or changed before its transfer");
  end

  cqp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqp_valid && !i_cqp_ready |=> o_cqp_valid
      && $stable({o_cqp_fn, o_cqp_cq_pq, o_cqp_cq_vqid, o_cqp_sq_vqid, o_cqp_sq_head, o_cqp_slot,
                  o_cqp_cid, o_cqp_status}))
  else begin
    assert_errors++;
    $error("o_cqp fell or changed before its transfer");
  end

  cqh_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqh_valid && !i_cqh_ready |=> o_cqh_valid && $stable({o_cqh_pq, o_cqh_head}))
  else begin
    assert_errors++;
    $error("o_cqh fell or changed before its transfer");
  end

  hcmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hcmd_valid && !i_hcmd_ready |=> o_hcmd_valid
      && $stable({o_hcmd_op, o_hcmd_ticket, o_hcmd_sqid, o_hcmd_cqid}))
  else begin
    assert_errors++;
    $error("o_hcmd fell or changed before its transfer");
  end

  actx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_actx_valid && !i_actx_ready |=> o_actx_valid
      && $stable({o_actx_fn, o_actx_pq, o_actx_sq_base, o_actx_sq_size, o_actx_cq_base, o_actx_cq_size}))
  else begin
    assert_errors++;
    $error("o_actx fell or changed before its transfer");
  end

  hreg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hreg_valid && !i_hreg_ready |=> o_hreg_valid && $stable({o_hreg_addr, o_hreg_data}))
  else begin
    assert_errors++;
    $error("o_hreg fell or changed before its transfer");
  end
`endif

endinterface
