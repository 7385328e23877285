module sqs_vqm_csr
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,
    output logic        o_irq,

    // function table
    output logic                                o_cfg_valid,
    output logic       [  FN_W-1:0]             o_cfg_fn,
    output cfg_field_e                          o_cfg_field,
    output logic       [      31:0]             o_cfg_data,
    input  logic                                i_cfg_done,
    input  logic                                i_cfg_err,
    input  logic       [NUM_FN-1:0]             i_fn_online,
    input  logic       [NUM_FN-1:0][    PQ_W-1:0] i_fn_base,
    input  logic       [NUM_FN-1:0][PQ_CNT_W-1:0] i_fn_count,
    input  logic       [NUM_FN-1:0][  SLOT_W-1:0] i_fn_min,
    input  logic       [NUM_FN-1:0][  SLOT_W-1:0] i_fn_cap,
    input  logic       [NUM_FN-1:0][WEIGHT_W-1:0] i_fn_weight,
    input  fn_state_e  [NUM_FN-1:0]             i_fn_state,
    input  logic       [NUM_FN-1:0][  SLOT_W-1:0] i_fn_inflight,
    input  logic                                i_fn_fatal,
    input  logic       [NUM_VF-1:0]             i_vf_csts_rdy,
    input  logic       [NUM_VF-1:0]             i_vf_csts_cfs,
    input  logic       [NUM_VF-1:0][       1:0] i_vf_csts_shst,

    // firmware fifos
    output logic           o_push_valid,
    input  logic           i_push_ready,
    output fw_cmd_t        o_push_cmd,
    input  logic           i_done_valid,
    output logic           o_done_pop,
    input  fw_done_t       i_done,
    input  logic     [3:0] i_cmd_count,
    input  logic     [3:0] i_done_count,

    // doorbell errors and counters
    input  logic                 i_dberr_valid,
    input  dberr_t               i_dberr,
    output logic                 o_dberr_lost,
    input  logic [NUM_COUNT-1:0] i_count_pulse,

    output logic [TIMEOUT_W-1:0] o_shn_timeout
);

endmodule
