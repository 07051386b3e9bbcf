// Checkers of the common wrappers
bind ptl_fifo ptl_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_chk (.*);

bind ptl_async_fifo ptl_async_fifo_chk #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) async_fifo_chk (.*);
