bind sqs_fifo sqs_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_push_valid(i_push_valid),
    .i_push_ready(o_push_ready),
    .i_push_data (i_push_data),
    .i_pop_valid (o_pop_valid),
    .i_pop_ready (i_pop_ready),
    .i_pop_data  (o_pop_data),
    .i_count     (o_count)
);
