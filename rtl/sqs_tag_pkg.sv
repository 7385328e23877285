package sqs_tag_pkg;

  import sqs_pkg::*;

  // record fields written once at insert
  typedef struct packed {
    logic [QID_W-1:0]   sqid;
    logic [CID_W-1:0]   cid;
    logic [EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0]   gen;
    logic               aer;
  } rec_static_t;

  // status holds the stored completion status, or the cause while ABORTING
  typedef struct packed {
    logic                   live;
    phase_e                 phase;
    logic                   bound;
    logic [DE_W-1:0]        de;
    logic [BURST_CNT_W-1:0] count;
    logic                   err;
    logic [STATUS_W-1:0]    status;
  } rec_dyn_t;

  // main-lane operations
  typedef enum logic [2:0] {
    LANE_DESC  = 3'd0,
    LANE_DONE  = 3'd1,
    LANE_CPL   = 3'd2,
    LANE_ABORT = 3'd3,
    LANE_WALK  = 3'd4
  } lane_op_e;

  parameter int STATIC_W = $bits(rec_static_t);
  parameter int DYN_W = $bits(rec_dyn_t);

  // descriptor and done ports, then the completion port
  parameter int NUM_REST = 2 * NUM_DE + 1;
  parameter int REST_CPL = 2 * NUM_DE;

  // engine-side buffers
  parameter int EDESC_DEPTH = 2;
  parameter int DONE_DEPTH = 2;
  parameter int CANCEL_DEPTH = 3;
  parameter int EDESC_COUNT_W = $clog2(EDESC_DEPTH + 1);
  parameter int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  parameter int CANCEL_COUNT_W = $clog2(CANCEL_DEPTH + 1);

endpackage
