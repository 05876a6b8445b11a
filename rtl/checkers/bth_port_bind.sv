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

bind bth_port_order bth_port_order_chk u_bth_port_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(port_order_issue_valid),
    .issue_slot(port_order_issue_slot),
    .take_valid(take_valid),
    .take_slot(take_slot),
    .take_pick(port_order_take_pick),
    .take_successor(port_order_take_successor),
    .take_head(port_order_take_head),
    .done(port_order_done),
    .pick_valid(order_port_pick_valid),
    .pick_slot(order_port_pick_slot),
    .successor_valid(order_port_successor_valid),
    .successor_slot(order_port_successor_slot),
    .successor_waiting(successor_valid_q),
    .successor_waiting_slot(successor_slot_q),
    .successor_evict(successor_evict),
    .successor_passed(passed_q),
    .relink(relink_q),
    .offered(order_port_heads),
    .heads(heads_q),
    .live_tail(live_tail_q),
    .linked(stage_b_linked),
    .link_previous(stage_b_q.previous),
    .advance_valid(advance_valid_q),
    .advance_slot(link_read_data),
    .stage_b_valid(stage_b_q.valid),
    .forward_from_a(stage_a_q.valid && stage_a_q.id == port_order_issue_id),
    .forward_from_b(stage_b_q.valid && stage_b_q.id == port_order_issue_id),
    .previous_taken(take_previous && live_tail_q[stage_b_q.previous]),
    .stale_owner(!stage_b_q.owner_known && !stage_b_owner_match && live_tail_q[stage_b_q.previous]),
    .issue_id(port_order_issue_id),
    .issue_hold(port_order_issue_hold),
    .walk_done(walk_done_q),
    .tail_write_enable(tail_write_enable),
    .tail_write_address(tail_write_address),
    .tail_write_valid(tail_write_data.valid)
);

bind bth_port_queue bth_fifo_chk #(
    .DEPTH(2),
    .WIDTH(WIDTH)
) u_bth_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (2'(head_valid_q) + 2'(spare_valid_q)),
    .full      (spare_valid_q),
    .empty     (!head_valid_q),
    .push_data (push_data),
    .pop_data  (pop_data)
);

bind bth_port_queue bth_handshake_chk #(
    .WIDTH(WIDTH)
) u_pop_handshake_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pop_valid),
    .ready  (pop_ready),
    .payload(pop_data)
);

// The read splitter holds its line visit until the port takes it. The width
// is a sum of type widths, which the formatter would break up.
// verilog_format: off
bind bth_port_rd_req bth_handshake_chk #(
    .WIDTH(AXI_ID_W + $bits(line_addr_t) + SLICE_ID_W + MASK_W + $bits(ctx_t) + $bits(scope_e)
        + $bits(slot_state_e) + $bits(rd_visit_t))
) u_line_handshake_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (rd_port_line_valid),
    .ready  (port_rd_line_fire),
    .payload({rd_port_line_id, rd_port_line_addr, rd_port_line_slice, rd_port_line_mask,
              rd_port_line_ctx, rd_port_line_scope, rd_port_line_state, rd_port_line_visit})
);
// verilog_format: on
