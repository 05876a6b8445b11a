// Checker binds for the inbound host-access unit
bind bth_inbound bth_inbound_chk #(
    .OUTSTANDING(OUTSTANDING),
    .WAIT_SLOTS (WAIT_SLOTS),
    .COUNT_W    (COUNT_W),
    .RING_W     (RING_W),
    .READ_IDS   (READ_IDS)
) u_bth_inbound_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .active_q         (active_q),
    .bth_gmem_awid    (bth_gmem_awid),
    .bth_gmem_awaddr  (bth_gmem_awaddr),
    .bth_gmem_awvalid (bth_gmem_awvalid),
    .gmem_bth_awready (gmem_bth_awready),
    .bth_gmem_wdata   (bth_gmem_wdata),
    .bth_gmem_wstrb   (bth_gmem_wstrb),
    .bth_gmem_wvalid  (bth_gmem_wvalid),
    .gmem_bth_wready  (gmem_bth_wready),
    .bth_gmem_arid    (bth_gmem_arid),
    .bth_gmem_araddr  (bth_gmem_araddr),
    .bth_gmem_arvalid (bth_gmem_arvalid),
    .gmem_bth_arready (gmem_bth_arready),
    .bth_gmem_bready  (bth_gmem_bready),
    .bth_gmem_rready  (bth_gmem_rready),
    .outstanding_q    (outstanding_q),
    .ring_live_q      (ring_live_q),
    .ring_hash_q      (ring_hash_q),
    .ring_head_q      (ring_head_q),
    .ring_tail_q      (ring_tail_q),
    .ring_retire      (ring_retire),
    .aw_pending_q     (aw_pending_q),
    .read_id_free_q   (read_id_free_q),
    .write_take       (write_take),
    .read_take        (read_take),
    .write_skid_load  (write_take && !write_stage_free),
    .write_stage_load (write_stage_load),
    .read_skid_valid_q(!read_skid_ready),
    .read_skid_load   (read_take && !intake_open),
    .intake_load      (intake_load),
    .intake_valid_q   (intake_valid_q),
    .intake_parks     (intake_parks),
    .wait_valid_q     (wait_valid_q),
    .wait_free_pick   (wait_free_pick),
    .wait_pick        (wait_pick),
    .wait_blocker_q   (wait_blocker_q),
    .ar_issue         (ar_issue),
    .ar_line          (ar_chosen.line_addr)
);

// The skid register sits in front of the inbound unit's write stage and read
// intake only
bind bth_skid bth_skid_chk #(
    .WIDTH(WIDTH)
) u_bth_skid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data)
);

bind bth_skid bth_handshake_chk #(
    .WIDTH(WIDTH)
) u_pop_handshake_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pop_valid),
    .ready  (pop_ready),
    .payload(pop_data)
);
