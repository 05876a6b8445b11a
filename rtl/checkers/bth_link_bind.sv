// Checker binds for the link request layer and the slice-to-link crossbars
bind bth_link bth_link_chk #(
    .LINK_ID  (LINK_ID),
    .CMP_DEPTH(CMP_DEPTH)
) u_bth_link_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .link_state_q        (link_state_q),
    .init_done           (init_done),
    .read_credit_q       (read_credit_q),
    .write_credit_q      (write_credit_q),
    .hcmp_credit_q       (hcmp_credit_q),
    .issue_read_sent     (issue_read_sent),
    .issue_write_sent    (issue_write_sent),
    .hcmp_sent           (hcmp_sent),
    .link_bth_rd_credit  (link_bth_rd_credit),
    .link_bth_wr_credit  (link_bth_wr_credit),
    .link_bth_hcmp_credit(link_bth_hcmp_credit),
    .cmp_reset_ack_valid (cmp_reset_ack_valid),
    .bth_link_rd_valid   (bth_link_rd_valid),
    .bth_link_rd_msg     (bth_link_rd_msg),
    .bth_link_wr_valid   (bth_link_wr_valid),
    .bth_link_wr_msg     (bth_link_wr_msg),
    .link_bth_cmp_valid  (link_bth_cmp_valid),
    .link_bth_cmp_msg    (link_bth_cmp_msg),
    .bth_link_cmp_credit (bth_link_cmp_credit),
    .cfg_timeout          (cfg.timeout),
    .tick                 (track_issue_tick),
    .stamp                (link_xbar_lreq_stamp),
    .read_alloc           (issue_track_read_alloc),
    .read_alloc_index     (track_issue_read_index),
    .read_alloc_age       (issue_track_read_age),
    .write_alloc          (issue_track_write_alloc),
    .write_alloc_index    (track_issue_write_index),
    .write_alloc_age      (issue_track_write_age),
    .read_engine_go       (u_track.read_engine_go),
    .read_engine_index    (u_track.read_expired_index),
    .write_engine_go      (u_track.write_engine_go),
    .write_engine_index   (u_track.write_expired_index),
    .write_engine_atomic  (u_track.write_engine_atomic),
    .discard_fire         (u_cmp.discard_fire),
    .discard_elapsed      (issue_track_discard_elapsed),
    .write_discard_fire   (u_cmp.write_discard_fire),
    .write_discard_elapsed(issue_track_write_discard_elapsed),
    .side_push            (u_cmp.side_push),
    .link_xbar_fill_valid (link_xbar_fill_valid),
    .xbar_link_fill_ready (xbar_link_fill_ready),
    .link_xbar_fill_status(link_xbar_fill.status)
);

bind bth_link_issue bth_link_issue_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_bth_link_issue_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .xbar_link_lreq_valid     (xbar_link_lreq_valid),
    .xbar_link_lreq           (xbar_link_lreq),
    .link_xbar_lreq_ready     (link_xbar_lreq_ready),
    .issue_track_read_alloc   (issue_track_read_alloc),
    .issue_track_read_entry   (issue_track_read_entry),
    .issue_track_write_alloc  (issue_track_write_alloc),
    .issue_track_write_entry  (issue_track_write_entry),
    .issue_track_write_key    (issue_track_write_key),
    .track_issue_write_index  (track_issue_write_index),
    .track_issue_write_release(track_issue_write_release),
    .track_issue_head_match   (track_issue_head_match),
    .head_sent                (head_sent),
    .aside_sent               (aside_sent),
    .head_moved               (head_moved),
    .head_discarded           (head_discarded),
    .aside_discarded          (aside_discarded),
    .issue_cmp_discard_valid  (issue_cmp_discard_valid),
    .cmp_issue_discard_ready  (cmp_issue_discard_ready),
    .issue_cmp_write_discard_valid(issue_cmp_write_discard_valid),
    .cmp_issue_write_discard_ready(cmp_issue_write_discard_ready),
    .discard_fill_pick        (discard_fill_pick),
    .discard_write_pick       (discard_write_pick),
    .stamp_q                  (stamp_q),
    .stamp_expired_q          (stamp_expired_q),
    .link_running             (link_running),
    .read_credit_available    (read_credit_available),
    .write_credit_available   (write_credit_available),
    .track_issue_read_free    (track_issue_read_free),
    .track_issue_write_free   (track_issue_write_free),
    .read_from_aside          (read_from_aside),
    .write_from_aside         (write_from_aside),
    .fill_candidate_aside     (fill_candidate_aside),
    .write_candidate_aside    (write_candidate_aside),
    .xbar_link_lreq_stamp     (xbar_link_lreq_stamp),
    .aside_request            (aside_request),
    .aside_stamp              (aside_stamp),
    .aside_live               (aside_live),
    .aside_present            (aside_present),
    .head_live                (head_live),
    .write_grant              (write_grant),
    .write_go                 (write_go)
);

bind bth_link_aside bth_link_aside_chk #(
    .ROWS(ROWS)
) u_bth_link_aside_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .issue_aside_head_valid    (issue_aside_head_valid),
    .issue_aside_head          (issue_aside_head),
    .issue_aside_head_hash     (issue_aside_head_hash),
    .issue_aside_head_moved    (issue_aside_head_moved),
    .issue_aside_head_left     (issue_aside_head_left),
    .issue_aside_head_sent     (issue_aside_head_sent),
    .issue_aside_head_discarded(issue_aside_head_discarded),
    .aside_issue_head_slot_hit (aside_issue_head_slot_hit),
    .issue_aside_sent          (issue_aside_sent),
    .issue_aside_discarded     (issue_aside_discarded),
    .queue_push_ready          (queue_push_ready),
    .aside_valid               (aside_valid),
    .aside_row                 (aside_row),
    .push_row                  ({join_index, issue_aside_head_stamp, issue_aside_head}),
    .slot_head_match           (slot_head_match),
    .slot_live                 (slot_live),
    .slot_hash_q               (slot_hash_q),
    .slot_entries_q            (slot_entries_q),
    .head_fence_q              (head_fence_q),
    .aside_fence_q             (aside_fence_q),
    .head_guard_left           (head_guard_left),
    .aside_guard_left          (aside_guard_left),
    .atomic_follows_aside      (atomic_follows_aside)
);

bind bth_link_track bth_link_track_chk u_bth_link_track_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .read_free_q            (read_free_q),
    .write_free_q           (write_free_q),
    .issue_track_read_alloc (issue_track_read_alloc),
    .track_issue_read_index (track_issue_read_index),
    .issue_track_write_alloc(issue_track_write_alloc),
    .track_issue_write_index(track_issue_write_index),
    .read_release           (read_release),
    .write_release          (write_release),
    .cmp_track_fetch_valid  (cmp_track_fetch_valid),
    .cmp_track_fetch_tag    (cmp_track_fetch_tag),
    .fetch_read_table       (fetch_read_table),
    .fetch_write_table      (fetch_write_table),
    .fetch_freed            (fetch_freed),
    .cmp_track_lookup_valid (cmp_track_lookup_valid),
    .cmp_track_lookup_tag   (cmp_track_lookup_tag),
    .read_engine_go         (read_engine_go),
    .write_engine_go        (write_engine_go),
    .read_expired_index     (read_expired_index),
    .write_expired_index    (write_expired_index),
    .read_expired           (read_expired),
    .write_expired          (write_expired),
    .tick                   (tick)
);

bind bth_link_cmp bth_link_cmp_chk #(
    .CMP_DEPTH(CMP_DEPTH)
) u_bth_link_cmp_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .arrival_needs_entry      (arrival_needs_entry),
    .entry_free_found         (entry_free_found),
    .entry_free_q             (entry_free_q),
    .answer_frees_entry       (answer_frees_entry),
    .lookup_entry_q           (lookup_entry_q),
    .lookup_valid_q           (lookup_valid_q),
    .lookup_action            (lookup_action),
    .answer_is_fill           (answer_is_fill),
    .answer_is_ack            (answer_is_ack),
    .err_next_valid           (err_next_valid),
    .fill_push                (fill_push),
    .fill_push_ready          (fill_push_ready),
    .side_push                (side_push),
    .side_push_ready          (side_push_ready),
    .track_cmp_read_timeout_valid (track_cmp_read_timeout_valid),
    .track_cmp_write_timeout_valid(track_cmp_write_timeout_valid),
    .timeout_is_ack               (timeout_is_ack),
    .timeout_is_fill              (timeout_is_fill),
    .err_candidate_valid          (err_candidate_valid),
    .err_second_valid             (err_second_valid),
    .discard_fire             (discard_fire),
    .write_discard_fire       (write_discard_fire),
    .link_ctrl_drop_count     (link_ctrl_drop_count),
    .link_xbar_fill_valid     (link_xbar_fill_valid),
    .xbar_link_fill_ready     (xbar_link_fill_ready),
    .link_xbar_fill           (link_xbar_fill),
    .skid_valid_q             (skid_valid_q),
    .stage_valid_q            (stage_valid_q),
    .track_cmp_timeout_starved(track_cmp_timeout_starved)
);

bind bth_ram_queue bth_xbar_lreq_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bth_xbar_lreq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count_q   (count_q)
);

bind bth_xbar_lreq bth_xbar_lreq_slice_chk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_LINKS (NUM_LINKS),
    .INTAKE_W  (INTAKE_W)
) u_bth_xbar_lreq_slice_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .slice_xbar_lreq_valid(slice_xbar_lreq_valid),
    .slice_xbar_lreq      (slice_xbar_lreq),
    .xbar_slice_lreq_room (xbar_slice_lreq_room),
    .lreq_accept          (lreq_accept),
    .intake_count_q       (intake_count_q),
    .intake_open_q        (intake_open_q)
);

bind bth_xbar_fill bth_xbar_fill_chk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_LINKS (NUM_LINKS)
) u_bth_xbar_fill_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_xbar_fill_valid (link_xbar_fill_valid),
    .link_xbar_fill       (link_xbar_fill),
    .xbar_link_fill_ready (xbar_link_fill_ready),
    .xbar_slice_fill_valid(xbar_slice_fill_valid),
    .xbar_slice_fill      (xbar_slice_fill),
    .slice_xbar_fill_ready(slice_xbar_fill_ready)
);
