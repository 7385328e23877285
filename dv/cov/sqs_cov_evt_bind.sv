bind sqs_evt sqs_cov_evt #(
    .NUM_CHANNEL(NUM_CHANNEL),
    .RECORD_W   (RECORD_W)
) u_cov_evt (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .raised (raised),
    .record (record)
);
