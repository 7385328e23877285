`ifndef SQS_NUM_VF
`define SQS_NUM_VF 15
`endif

package sqs_vqm_pkg;

  // block size, queues and tags shared with sqs_eru
  parameter int NUM_VF = `SQS_NUM_VF;
  parameter int NUM_FN = NUM_VF + 1;
  parameter int NUM_PQ = sqs_pkg::NUM_Q;
  parameter int NUM_TAGS = sqs_pkg::NUM_TAGS;

  // field widths
  parameter int FN_W = (NUM_FN > 2) ? $clog2(NUM_FN) : 1;
  parameter int VF_W = (NUM_VF > 2) ? $clog2(NUM_VF) : 1;
  parameter int VF_CNT_W = $clog2(NUM_VF + 1);
  parameter int PQ_W = sqs_pkg::QID_W;
  parameter int PQ_CNT_W = $clog2(NUM_PQ + 1);
  parameter int SLOT_W = sqs_pkg::TAG_CNT_W;
  parameter int PTR_W = 16;
  parameter int QSIZE_W = 16;
  parameter int ADM_SIZE_W = 12;
  parameter int ADDR_W = 64;
  parameter int HADDR_W = 13;
  parameter int DB_IDX_W = 9;
  parameter int WEIGHT_W = 8;
  parameter int GRANT_MAX = 8;
  parameter int GCNT_W = 4;
  parameter int CREDIT_W = PTR_W + 1;
  parameter int FW_TICKET_W = 8;
  parameter int FN_ARG_W = 6;
  parameter int VQID_ARG_W = 8;
  parameter int HTICKET_W = sqs_pkg::HTICKET_W;
  parameter int NUM_HCMD = 2 ** HTICKET_W;
  parameter int CNT_W = 32;
  parameter int TIMEOUT_W = 32;

  // firmware command and done FIFOs, doorbell error FIFO
  parameter int CMD_DEPTH = 8;
  parameter int DONE_DEPTH = 8;
  parameter int DBERR_DEPTH = 8;

  // host address space of every function
  parameter logic [HADDR_W-1:0] DB_BASE = 13'h1000;

  // doorbell error kinds, as in the NVMe Asynchronous Event Information
  typedef enum logic [0:0] {
    DBERR_INVALID_REG   = 1'b0,
    DBERR_INVALID_VALUE = 1'b1
  } dberr_e;

  // function state, as seen in the register view
  typedef enum logic [3:0] {
    FN_DISABLED  = 4'd0,
    FN_ENABLING  = 4'd1,
    FN_READY     = 4'd2,
    FN_SHN_WAIT  = 4'd3,
    FN_SHN_DONE  = 4'd4,
    FN_RESETTING = 4'd5,
    FN_FAILED    = 4'd6,
    FN_FLR_DONE  = 4'd7
  } fn_state_e;

  // why a function reset runs
  typedef enum logic [2:0] {
    RC_NONE    = 3'd0,
    RC_DISABLE = 3'd1,
    RC_SHN     = 3'd2,
    RC_FLR     = 3'd3,
    RC_OFFLINE = 3'd4,
    RC_FATAL   = 3'd5
  } reset_cause_e;

  // function table fields written by firmware
  typedef enum logic [2:0] {
    CFG_ONLINE = 3'd0,
    CFG_RANGE  = 3'd1,
    CFG_MIN    = 3'd2,
    CFG_CAP    = 3'd3,
    CFG_WEIGHT = 3'd4
  } cfg_field_e;

  // counters of the register view, one pulse input each
  parameter int NUM_COUNT = 8;
  typedef enum logic [2:0] {
    CNT_DB_DROP    = 3'd0,
    CNT_DB_ERR     = 3'd1,
    CNT_DB_LOST    = 3'd2,
    CNT_CPL_DROP   = 3'd3,
    CNT_FETCH_DROP = 3'd4,
    CNT_INS_REFUSE = 3'd5,
    CNT_CMD_REFUSE = 3'd6,
    CNT_FN_FATAL   = 3'd7
  } count_e;

  // firmware queue command as pushed and as queued
  // function and VQIDs at their register widths, checked by the command path
  typedef struct packed {
    sqs_pkg::fw_op_e op;
    logic [FN_ARG_W-1:0] fn;
    logic [VQID_ARG_W-1:0] vqid;
    logic [VQID_ARG_W-1:0] cq_vqid;
    logic [QSIZE_W-1:0] size;
    logic [FW_TICKET_W-1:0] ticket;
  } fw_cmd_t;

  // firmware done entry
  typedef struct packed {
    sqs_pkg::fw_op_e op;
    sqs_pkg::fw_result_e result;
    logic [FN_ARG_W-1:0] fn;
    logic [VQID_ARG_W-1:0] vqid;
    logic [FW_TICKET_W-1:0] ticket;
  } fw_done_t;

  // doorbell error record
  typedef struct packed {
    dberr_e kind;
    logic [FN_W-1:0] fn;
    logic [DB_IDX_W-1:0] vqid;
    logic [31:0] value;
  } dberr_t;

endpackage
