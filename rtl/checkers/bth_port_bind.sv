// Checker binds for the port adapters
bind bth_port bth_port_chk #(
    .PORT_ID(PORT_ID)
) u_bth_port_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(init_done),
    .awid     (gpu_bth_awid),
    .awaddr   (gpu_bth_awaddr),
    .awlen    (gpu_bth_awlen),
    .awsize   (gpu_bth_awsize),
    .awburst  (gpu_bth_awburst),
    .awuser   (gpu_bth_awuser),
    .awvalid  (gpu_bth_awvalid),
    .awready  (bth_gpu_awready),
    .wdata    (gpu_bth_wdata),
    .wstrb    (gpu_bth_wstrb),
    .wlast    (gpu_bth_wlast),
    .wvalid   (gpu_bth_wvalid),
    .wready   (bth_gpu_wready),
    .bid      (bth_gpu_bid),
    .bresp    (bth_gpu_bresp),
    .bvalid   (bth_gpu_bvalid),
    .bready   (gpu_bth_bready),
    .arid     (gpu_bth_arid),
    .araddr   (gpu_bth_araddr),
    .arlen    (gpu_bth_arlen),
    .arsize   (gpu_bth_arsize),
    .arburst  (gpu_bth_arburst),
    .aruser   (gpu_bth_aruser),
    .arvalid  (gpu_bth_arvalid),
    .arready  (bth_gpu_arready),
    .rid      (bth_gpu_rid),
    .rdata    (bth_gpu_rdata),
    .rresp    (bth_gpu_rresp),
    .rlast    (bth_gpu_rlast),
    .rvalid   (bth_gpu_rvalid),
    .rready   (gpu_bth_rready),
    .req_valid(port_xbar_req_valid),
    .req      (port_xbar_req),
    .req_slice(port_xbar_req_slice),
    .req_ready(xbar_port_req_ready),
    .rsp_valid(xbar_port_rsp_valid),
    .rsp      (xbar_port_rsp),
    .rsp_ready(port_xbar_rsp_ready)
);

bind bth_port_slots bth_port_slots_chk u_bth_port_slots_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .free_q       (free_q),
    .reserve_valid(slots_port_reserve_valid),
    .reserve_slot (slots_port_reserve_slot),
    .issue_valid  (port_slots_issue_valid),
    .issue_state  (port_slots_issue_state),
    .rsp_valid    (port_slots_rsp_valid),
    .rsp_slot     (port_slots_rsp_slot),
    .rd_free_valid(rd_slots_free_valid),
    .rd_free_slot (rd_slots_free_slot),
    .wr_free_valid(wr_slots_free_valid),
    .wr_free_slot (wr_slots_free_slot),
    .state        (slots_state)
);

bind bth_port_rd_order bth_port_order_chk #(
    .IDS (IDS),
    .READ(1'b1)
) u_bth_port_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_match(lookup_match),
    .occupied(table_occupied_q),
    .head_ready(head_ready),
    .lookup_ok(rd_port_lookup_ok),
    .issue_valid(port_rd_issue_valid),
    .take_valid(take_valid),
    .take_is_tail(take_is_tail),
    .take_link_read(take_link_read),
    .append_same_id(issue_id_index == take_id_index),
    .advance_valid(advance_valid_q && issue_id_index == advance_id_q),
    .write_back_with_response(|(head_advancing & ~(take_valid ? (IDS'(1) << take_id_index) : '0))
                              && port_rd_rsp_valid && port_rd_rsp_slot == link_read_data.next),
    .read_stall_first(read_stall && read_kind_q == READ_FIRST),
    .bypass_multi_beat(select == SELECT_BYPASS && !table_head_single_q[bypass_index])
);

bind bth_port_wr_order bth_port_order_chk #(
    .IDS (IDS),
    .READ(1'b0)
) u_bth_port_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_match(lookup_match),
    .occupied(table_occupied_q),
    .head_ready(head_ready),
    .lookup_ok(wr_port_lookup_ok),
    .issue_valid(port_wr_issue_valid),
    .take_valid(take_valid),
    .take_is_tail(take_is_tail),
    .take_link_read(take_link_read),
    .append_same_id(issue_id_index == take_id_index),
    .advance_valid(advance_valid_q && issue_id_index == advance_id_q),
    .write_back_with_response(|(head_advancing & ~(take_valid ? (IDS'(1) << take_id_index) : '0))
                              && port_wr_rsp_valid && port_wr_rsp_slot == link_read_data.next),
    .read_stall_first(1'b0),
    .bypass_multi_beat(1'b0)
);
