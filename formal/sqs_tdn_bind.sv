bind sqs_tdn sqs_tdn_props u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cmd_valid    (i_cmd_valid),
    .i_cmd_ready    (o_cmd_ready),
    .i_cmd_op       (i_cmd_op),
    .i_cmd_ticket   (i_cmd_ticket),
    .i_fwdone_valid (o_fwdone_valid),
    .i_fwdone_ready (i_fwdone_ready),
    .i_fwdone_ticket(o_fwdone_ticket),
    .i_fwdone_op    (o_fwdone_op),
    .i_fwdone_result(o_fwdone_result),
    .i_fwdone_qid   (o_fwdone_qid),
    .i_walk_start   (o_walk_start),
    .i_walk_done    (i_walk_done),
    .i_flush        (i_flush),
    .i_watch        ('0)
);
