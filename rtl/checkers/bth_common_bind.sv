// Checker binds for the common library
bind bth_fifo bth_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_bth_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count),
    .full      (full),
    .empty     (empty),
    .push_data (push_data),
    .pop_data  (pop_data)
);

bind bth_fifo bth_handshake_chk #(
    .WIDTH(WIDTH)
) u_pop_handshake_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pop_valid),
    .ready  (pop_ready),
    .payload(pop_data)
);

bind bth_rr_arb bth_rr_arb_chk #(
    .N(N)
) u_bth_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
