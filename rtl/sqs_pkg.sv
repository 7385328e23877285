`ifndef SQS_NUM_TAGS
`define SQS_NUM_TAGS 1024
`endif
`ifndef SQS_NUM_IOQ
`define SQS_NUM_IOQ 64
`endif
`ifndef SQS_NUM_DMA
`define SQS_NUM_DMA 4
`endif

package sqs_pkg;

  // block size
  parameter int NUM_TAGS = `SQS_NUM_TAGS;
  parameter int NUM_IOQ = `SQS_NUM_IOQ;
  parameter int NUM_DMA = `SQS_NUM_DMA;
  parameter int DESC_W = 128;

  // queues: QID 0 is the admin queue
  parameter int NUM_Q = NUM_IOQ + 1;

  // engines: fetch, read engines, write engines, CQ post, MSI-X
  parameter int NUM_DE = 2 * NUM_DMA;
  parameter int NUM_ENG = NUM_DE + 3;
  parameter int ENG_FETCH = 0;
  parameter int ENG_RD0 = 1;
  parameter int ENG_WR0 = 1 + NUM_DMA;
  parameter int ENG_CQP = 1 + NUM_DE;
  parameter int ENG_MSIX = 2 + NUM_DE;

  // parity sources: every engine, then the command processor and the PCIe core
  parameter int NUM_PAR = NUM_ENG + 2;
  parameter int PAR_CP = NUM_ENG;
  parameter int PAR_PCIE = NUM_ENG + 1;

  // field widths
  parameter int TAG_W = $clog2(NUM_TAGS);
  parameter int TAG_CNT_W = $clog2(NUM_TAGS + 1);
  parameter int QID_W = (NUM_Q > 2) ? $clog2(NUM_Q) : 1;
  parameter int DE_W = (NUM_DE > 2) ? $clog2(NUM_DE) : 1;
  parameter int ENG_W = $clog2(NUM_ENG);
  parameter int CID_W = 16;
  parameter int EPOCH_W = 4;
  parameter int GEN_W = 4;
  parameter int STATUS_W = 16;
  parameter int BURST_CNT_W = 8;
  parameter int AXI_ID_W = (TAG_W > QID_W) ? TAG_W : QID_W;
  parameter int STRB_W = 32;
  parameter int TICKET_W = 8;
  parameter int HTICKET_W = 4;
  parameter int QID_ARG_W = 8;
  parameter int TS_W = 32;
  parameter int TIMEOUT_W = 32;
  parameter int CNT_W = 32;

  // teardown and walk
  parameter int NUM_SLOTS = 4;
  parameter int SLOT_W = 2;
  parameter int NUM_WALK = NUM_SLOTS;

  // engine ID tracker
  parameter int TRACK_DEPTH = 32;
  parameter int OUTST_W = 8;

  // event log
  parameter int LOG_DEPTH = 64;
  parameter int LOG_PTR_W = 6;

  // command phases
  typedef enum logic [1:0] {
    PH_QUEUED   = 2'd0,
    PH_ACTIVE   = 2'd1,
    PH_ABORTING = 2'd2,
    PH_RETIRING = 2'd3
  } phase_e;

  // queue context states
  typedef enum logic [1:0] {
    Q_IDLE     = 2'd0,
    Q_ACTIVE   = 2'd1,
    Q_DRAINING = 2'd2,
    Q_DELETED  = 2'd3
  } qstate_e;

  // abort causes, index of the cause-to-status table
  parameter int NUM_CAUSE = 8;
  typedef enum logic [2:0] {
    CAUSE_SQ_DELETED  = 3'd0,
    CAUSE_ABORT_REQ   = 3'd1,
    CAUSE_DATA_ERR    = 3'd2,
    CAUSE_ENG_RESET   = 3'd3,
    CAUSE_QUEUE_FAULT = 3'd4,
    CAUSE_RSVD5       = 3'd5,
    CAUSE_RSVD6       = 3'd6,
    CAUSE_RSVD7       = 3'd7
  } cause_e;

  // queue-control stream to the fetch engine
  typedef enum logic [0:0] {
    QCTL_ENABLE = 1'b0,
    QCTL_FENCE  = 1'b1
  } qctl_op_e;

  // firmware commands
  typedef enum logic [3:0] {
    OP_NOP          = 4'd0,
    OP_CREATE_SQ    = 4'd1,
    OP_CREATE_CQ    = 4'd2,
    OP_DELETE_SQ    = 4'd3,
    OP_DELETE_CQ    = 4'd4,
    OP_ABORT        = 4'd5,
    OP_RESET_ENGINE = 4'd6,
    OP_QUEUE_FAULT  = 4'd7
  } fw_op_e;

  typedef enum logic [2:0] {
    RES_OK        = 3'd0,
    RES_NOT_FOUND = 3'd1,
    RES_REFUSED   = 3'd2,
    RES_FLUSHED   = 3'd3,
    RES_INVALID   = 3'd4
  } fw_result_e;

  // stale and refused request kinds, one counter each
  parameter int NUM_DROP = 8;
  typedef enum logic [2:0] {
    DROP_INS_REFUSED = 3'd0,
    DROP_DESC        = 3'd1,
    DROP_DONE        = 3'd2,
    DROP_CPL         = 3'd3,
    DROP_DESC_SILENT = 3'd4,
    DROP_FENCE_ACK   = 3'd5,
    DROP_RSVD6       = 3'd6,
    DROP_RSVD7       = 3'd7
  } drop_e;

  // event classes, index of the severity table
  parameter int NUM_CLASS = 16;
  typedef enum logic [3:0] {
    EV_SLVERR       = 4'd0,
    EV_DECERR       = 4'd1,
    EV_PARITY       = 4'd2,
    EV_ENG_WDG      = 4'd3,
    EV_Q_WDG        = 4'd4,
    EV_PROTO_INSERT = 4'd5,
    EV_PROTO_DONE   = 4'd6,
    EV_PROTO_BIND   = 4'd7,
    EV_QSC_TIMEOUT  = 4'd8,
    EV_LOST_ACTION  = 4'd9,
    EV_DONE_ERR     = 4'd10,
    EV_RSVD11       = 4'd11,
    EV_RSVD12       = 4'd12,
    EV_RSVD13       = 4'd13,
    EV_RSVD14       = 4'd14,
    EV_RSVD15       = 4'd15
  } ev_class_e;

  typedef enum logic [1:0] {
    SEV_LOG     = 2'd0,
    SEV_COMMAND = 2'd1,
    SEV_QUEUE   = 2'd2,
    SEV_FATAL   = 2'd3
  } severity_e;

  // controller state, as seen in the register view
  typedef enum logic [3:0] {
    CST_DISABLED  = 4'd0,
    CST_ENABLING  = 4'd1,
    CST_READY     = 4'd2,
    CST_SHN_WAIT  = 4'd3,
    CST_SHN_DONE  = 4'd4,
    CST_RESETTING = 4'd5,
    CST_FATAL     = 4'd6
  } ctrl_state_e;

  // CSTS.SHST
  parameter logic [1:0] SHST_NORMAL = 2'b00;
  parameter logic [1:0] SHST_PROCESSING = 2'b01;
  parameter logic [1:0] SHST_COMPLETE = 2'b10;

  // host register offsets (byte offsets in the NVMe register space)
  parameter logic [7:0] HREG_CC = 8'h14;
  parameter logic [7:0] HREG_CSTS = 8'h1c;
  parameter logic [7:0] HREG_NSSR = 8'h20;
  parameter logic [7:0] HREG_AQA = 8'h24;
  parameter logic [7:0] HREG_ASQ_LO = 8'h28;
  parameter logic [7:0] HREG_ASQ_HI = 8'h2c;
  parameter logic [7:0] HREG_ACQ_LO = 8'h30;
  parameter logic [7:0] HREG_ACQ_HI = 8'h34;
  parameter logic [31:0] NSSR_KEY = 32'h4e56_4d65;

endpackage
