// event classes against their action, bound into sqs_evt
module sqs_cov_evt
  import sqs_pkg::*;
#(
    parameter int NUM_CHANNEL = 1,
    parameter int RECORD_W = 24
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [NUM_CHANNEL-1:0]               raised,
    input logic [NUM_CHANNEL-1:0][RECORD_W-1:0] record
);

  // the action follows from the severity after promotion
  typedef enum logic [1:0] {
    ACTION_LOG         = 2'd0,
    ACTION_ABORT       = 2'd1,
    ACTION_QUEUE_FAULT = 2'd2,
    ACTION_FATAL       = 2'd3
  } action_e;

  covergroup cg_event_action with function sample (ev_class_e ev_class, action_e action);
    cp_class: coverpoint ev_class {
      bins slverr = {EV_SLVERR};
      bins decerr = {EV_DECERR};
      bins parity = {EV_PARITY};
      bins eng_wdg = {EV_ENG_WDG};
      bins q_wdg = {EV_Q_WDG};
      bins proto_insert = {EV_PROTO_INSERT};
      bins proto_done = {EV_PROTO_DONE};
      bins proto_bind = {EV_PROTO_BIND};
      bins qsc_timeout = {EV_QSC_TIMEOUT};
      bins lost_action = {EV_LOST_ACTION};
      bins done_err = {EV_DONE_ERR};
    }
    cp_action: coverpoint action {
      bins log_only = {ACTION_LOG};
      bins abort = {ACTION_ABORT};
      bins queue_fault = {ACTION_QUEUE_FAULT};
      bins fatal = {ACTION_FATAL};
    }
    x_class_action: cross cp_class, cp_action;
  endgroup

  cg_event_action event_cov = new();

  // record fields from the bottom: class, severity
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNEL; channel++) begin
        if (raised[channel]) begin
          event_cov.sample(ev_class_e'(record[channel][3:0]), action_e'(record[channel][5:4]));
        end
      end
    end
  end

endmodule
