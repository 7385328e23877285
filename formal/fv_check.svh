`ifndef FV_CHECK_SVH
`define FV_CHECK_SVH

`ifndef SQS_FV_GROUP
`define SQS_FV_GROUP 0
`endif

// A check outside the group being proved is assumed for the cycle before
// only. Each group then rests on earlier cycles of the others, so the groups
// proved one by one prove every check. Group 0 proves all of them at once.
`define SQS_FV_CHECK(group, name, expr) \
  if (`SQS_FV_GROUP == 0 || `SQS_FV_GROUP == (group)) begin : name \
    check : assert property (@(posedge i_clk) !i_rst_n || (expr)); \
  end else begin : name \
    logic held_r; \
    always_ff @(posedge i_clk) held_r <= !i_rst_n || (expr); \
    held : assume property (@(posedge i_clk) held_r); \
  end

`endif
