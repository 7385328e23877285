module sqs_vqm_map
  import sqs_vqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // function table writes
    input  logic                   i_cfg_valid,
    input  logic       [ FN_W-1:0] i_cfg_fn,
    input  cfg_field_e             i_cfg_field,
    input  logic       [     31:0] i_cfg_data,
    output logic                   o_cfg_done,
    output logic                   o_cfg_err,

    input logic [NUM_FN-1:0] i_fn_quiet,
    input logic              i_all_offline,

    // function table and owners
    output logic [NUM_FN-1:0]               o_fn_online,
    output logic [NUM_FN-1:0][    PQ_W-1:0] o_fn_base,
    output logic [NUM_FN-1:0][PQ_CNT_W-1:0] o_fn_count,
    output logic [NUM_FN-1:0][  SLOT_W-1:0] o_fn_min,
    output logic [NUM_FN-1:0][  SLOT_W-1:0] o_fn_cap,
    output logic [NUM_FN-1:0][WEIGHT_W-1:0] o_fn_weight,
    output logic [NUM_PQ-1:0][    FN_W-1:0] o_pq_owner,
    output logic [NUM_PQ-1:0]               o_pq_owned,
    output logic [NUM_PQ-1:0]               o_contain_mask
);

endmodule
