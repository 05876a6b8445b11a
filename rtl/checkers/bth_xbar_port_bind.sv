// Checker binds for the port-side crossbars
bind bth_xbar_req bth_xbar_req_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_SLICES(NUM_SLICES),
    .LOAD_DEPTH(LOAD_DEPTH),
    .LINK_PATIENCE(LINK_PATIENCE)
) u_bth_xbar_req_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg                 (cfg),
    .port_xbar_req_valid (port_xbar_req_valid),
    .port_xbar_req       (port_xbar_req),
    .port_xbar_req_slice (port_xbar_req_slice),
    .xbar_port_req_ready (xbar_port_req_ready),
    .xbar_slice_req_valid(xbar_slice_req_valid),
    .xbar_slice_req      (xbar_slice_req),
    .slice_xbar_req_ready(slice_xbar_req_ready),
    .head_valid          (head_valid_q),
    .pool_has_slice      (pool_has_slice_q)
);

bind bth_xbar_rsp bth_xbar_rsp_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_SLICES(NUM_SLICES)
) u_bth_xbar_rsp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .slice_xbar_rsp_valid(slice_xbar_rsp_valid),
    .slice_xbar_rsp      (slice_xbar_rsp),
    .xbar_slice_rsp_ready(xbar_slice_rsp_ready),
    .xbar_port_rsp_valid (xbar_port_rsp_valid),
    .xbar_port_rsp       (xbar_port_rsp),
    .port_xbar_rsp_ready (port_xbar_rsp_ready)
);
