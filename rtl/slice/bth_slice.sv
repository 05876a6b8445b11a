// One cache slice: 512 sets of 8 ways, the tag pipeline with its MSHRs and
// fill engine, the banked data and mask arrays, and the dirty bitmap scan.
// Port requests, flushes, the scrub, range-walk checks and retries share one
// lookup slot per cycle; fills and waiting lists use a second lane into the
// data banks, so the two lanes answer through separate response queues.
module bth_slice
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0,
    parameter int unsigned NUM_CTX  = BUILD_CTX
) (
    input  logic            clk,
    input  logic            rst_n,
    // Port requests and responses
    input  logic            xbar_slice_req_valid,
    input  port_slice_req_t xbar_slice_req,
    output logic            slice_xbar_req_ready,
    output logic            slice_xbar_rsp_valid,
    output slice_port_rsp_t slice_xbar_rsp,
    input  logic            xbar_slice_rsp_ready,
    // Link requests and fills
    output logic            slice_xbar_lreq_valid,
    output slice_link_req_t slice_xbar_lreq,
    input  lreq_room_t      xbar_slice_lreq_room,
    input  logic            xbar_slice_fill_valid,
    input  link_slice_rsp_t xbar_slice_fill,
    output logic            slice_xbar_fill_ready,
    // Configuration
    input  cfg_t            cfg,
    // Scope engine
    input  scope_slice_t    scope_slice_ctl,
    input  logic            scope_slice_inv_valid,
    input  inv_op_t         scope_slice_inv,
    output logic            slice_scope_inv_ready,
    output logic            slice_scope_inc_valid,
    output acct_inc_t       slice_scope_inc,
    output logic            slice_scope_pass_done,
    output slice_scope_t    slice_scope_stat
);

  localparam int unsigned RSP_QUEUE_DEPTH = 2;

  // Pipeline control
  gen_t                                 gen;
  logic                                 tag_init_done;
  logic                                 scan_init_done;
  logic                                 init_done;
  logic                                 arb_pipe_valid;
  slice_op_t                            arb_pipe_op;
  logic                                 arb_pipe_flush_replaced;
  logic                                 arb_pipe_mshr_reserved;
  logic                                 pipe_arb_ready;
  logic            [               1:0] pipe_loads_inflight;
  logic            [               1:0] pipe_inv_inflight;

  // Staging
  logic                                 stage_write_enable;
  stage_slot_t                          stage_write_slot;
  line_data_t                           stage_write_data;
  stage_slot_t                          stage_read_slot;
  line_data_t                           stage_read_data;
  logic                                 stage_release;

  // Flush, range walk, retry
  logic                                 scan_tag_flush_valid;
  flush_op_t                            scan_tag_flush;
  logic                                 scan_tag_flush_replaced;
  logic                                 tag_scan_replace_valid;
  set_t                                 tag_scan_replace_set;
  way_t                                 tag_scan_replace_way;
  logic                                 tag_scan_flush_ready;
  logic                                 tag_scan_flush_done_valid;
  logic                                 tag_scan_upd_valid;
  dirty_upd_t                           tag_scan_upd;
  logic                                 tag_scan_mark_valid;
  summary_mark_t                        tag_scan_mark;
  logic                                 inv_issue_valid;
  inv_check_t                           inv_issue;
  logic                                 inv_issue_ready;
  line_addr_t                           inv_base;
  line_addr_t                           inv_limit;
  logic                                 inv_idle;
  logic                                 revisit_push_valid;
  inv_check_t                           revisit_push;
  mshr_id_t                             revisit_push_mshr;
  mshr_id_t                             probe_index;
  logic                                 probe_valid;
  set_t                                 probe_set;
  way_t                                 probe_way;
  logic                                 retry_push_valid;
  retry_entry_t                         retry_push;
  retry_wait_t                          retry_push_wait;
  logic                                 retry_push_room;
  logic                                 retry_pop_valid;
  retry_entry_t                         retry_pop_data;
  retry_wait_t                          retry_pop_wait;
  logic                                 retry_pop_ready;
  logic                                 retry_rotate;
  logic                                 retry_push_maybe;
  logic            [ RETRY_COUNT_W-1:0] retry_count;

  // MSHRs
  set_t                                 lookup_set_s2;
  logic            [          WAYS-1:0] lookup_pinned_s2;
  logic            [          WAYS-1:0] lookup_pending_s2;
  mshr_id_t        [          WAYS-1:0] lookup_index_s2;
  logic                                 unused_mshr_free_found;
  logic                                 unused_mshr_take_found;
  mshr_id_t                             mshr_take_index;
  logic                                 mshr_usable;
  logic                                 mshr_head_free;
  logic            [ RETRY_COUNT_W-1:0] retry_starved_count;
  logic                                 retry_head_starved;
  logic                                 pipe_reserved_s1;
  logic                                 pipe_reserved_s2;
  logic                                 mshr_alloc_valid;
  mshr_id_t                             mshr_alloc_index;
  set_t                                 mshr_alloc_set;
  way_t                                 mshr_alloc_way;
  logic                                 mshr_alloc_sys;
  logic                                 mshr_alloc_framed;
  mshr_id_t                             count_index_s3;
  logic            [WAITER_COUNT_W-1:0] count_s3;
  logic                                 commit_alloc_s3;
  logic                                 commit_alloc_device_s3;
  logic                                 commit_append_s3;
  mshr_id_t                             commit_index_s3;
  logic                                 payload_write_enable;
  mshr_id_t                             payload_write_index;
  mshr_row_t                            payload_write_data;
  mshr_row_t                            payload_write_mask;
  logic                                 snoop_append_valid;
  logic            [WAITER_COUNT_W-1:0] snoop_append_slot;
  waiter_t                              snoop_append_waiter;
  logic                                 snoop_gather_valid;
  byte_mask_t                           snoop_gather_mask;
  mshr_id_t                             fill_index;
  set_t                                 fill_set;
  way_t                                 fill_way;
  logic                                 fill_sys;
  logic                                 fill_framed;
  logic            [WAITER_COUNT_W-1:0] fill_count;
  logic                                 payload_read_enable;
  mshr_id_t                             payload_read_index;
  mshr_row_t                            payload_read_data;
  logic                                 filled_valid;
  mshr_id_t                             filled_index;
  logic                                 release_valid;
  mshr_id_t                             release_index;
  gen_t                                 release_gen;
  logic                                 release_failed;
  logic                                 mshr_busy_s3;
  logic                                 mshr_failed_s3;
  logic                                 mshr_live;
  gen_t                                 mshr_oldest_gen;

  // Commit stage
  logic                                 commit_valid_s3;
  logic                                 commit_phase_s3;
  s3_cmd_t                              commit_cmd_s3;
  logic                                 commit_step_s3;
  logic                                 commit_data_valid_s3;
  logic                                 commit_tag_yield_s3;
  logic                                 commit_bank_busy_s3;
  logic                                 commit_live_s3;
  logic                                 commit_final_s3;
  tag_write_t                           commit_intended_write_s3;
  tag_write_t                           commit_tag_write_s3;
  logic                                 scrub_wrap;
  logic                                 stat_scrub_wrap;
  gen_t                                 stat_scrub_gen;

  // Data banks
  logic                                 bank_lookup_read;
  bank_t                                bank_lookup_bank;
  bank_row_t                            bank_lookup_row;
  logic                                 bank_commit_read;
  logic                                 bank_commit_write;
  bank_t                                bank_commit_bank;
  bank_row_t                            bank_commit_row;
  line_data_t                           bank_write_data;
  byte_mask_t                           bank_write_mask;
  line_data_t                           bank_read_data;
  byte_mask_t                           bank_read_mask;

  // Fill engine
  logic                                 fill_bank_want;
  logic                                 fill_bank_access;
  bank_t                                fill_bank;
  bank_row_t                            fill_bank_row;
  logic                                 fill_bank_write;
  line_data_t                           fill_bank_write_data;
  logic                                 fill_bank_grant;
  logic                                 result_bank_reserve;
  bank_t                                result_bank;
  bank_row_t                            result_bank_row;
  logic                                 result_bank_read;
  logic                                 result_bank_write;
  line_data_t                           result_bank_write_data;
  line_data_t                           result_bank_read_data;
  logic                                 fill_tag_request;
  tag_write_t                           fill_tag_write;
  logic                                 fill_tag_grant;

  // Responses
  logic                                 commit_rsp_valid;
  slice_port_rsp_t                      commit_rsp;
  logic                                 commit_rsp_room;
  logic                                 commit_head_valid;
  slice_port_rsp_t                      commit_head;
  logic                                 commit_rsp_taken;
  logic                                 fill_rsp_valid;
  slice_port_rsp_t                      fill_rsp;
  logic                                 fill_rsp_room;
  logic                                 fill_head_valid;
  slice_port_rsp_t                      fill_head;
  logic                                 fill_rsp_taken;
  logic            [               1:0] commit_rsp_count;
  logic                                 commit_rsp_full;
  logic                                 commit_rsp_empty;
  logic            [               1:0] fill_rsp_count;
  logic                                 fill_rsp_full;
  logic                                 fill_rsp_empty;
  logic                                 rsp_select;
  logic                                 rsp_select_q;
  logic                                 rsp_locked_q;
  logic                                 rsp_turn_q;

  // Atomic ALU
  logic                                 atomic_issue_valid;
  atom_issue_t                          atomic_issue;
  logic                                 atomic_issue_ready;
  logic                                 atomic_read;
  bank_t                                atomic_read_bank;
  bank_row_t                            atomic_read_row;
  logic                                 atomic_write;
  bank_t                                atomic_write_bank;
  bank_row_t                            atomic_write_row;
  line_data_t                           atomic_write_data;
  byte_mask_t                           atomic_write_mask;
  line_data_t                           atomic_read_data;
  byte_mask_t                           atomic_read_mask;
  logic                                 atomic_busy_s4;
  set_t                                 atomic_set_s4;
  logic                                 atomic_busy_s5;
  set_t                                 atomic_set_s5;
  logic                                 commit_alloc_waiter_s3;

  // Scan
  ctx_vec_t                             scan_stat_ctx_clean;
  logic                                 scan_stat_shared_clean;

  assign init_done = tag_init_done && scan_init_done;

  // Arbitration
  bth_slice_tag_arb u_arb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .scope_slice_ctl        (scope_slice_ctl),
      .gen                    (gen),
      .xbar_slice_req_valid   (xbar_slice_req_valid),
      .xbar_slice_req         (xbar_slice_req),
      .slice_xbar_req_ready   (slice_xbar_req_ready),
      .stage_write_enable     (stage_write_enable),
      .stage_write_slot       (stage_write_slot),
      .stage_write_data       (stage_write_data),
      .stage_release          (stage_release),
      .scan_tag_flush_valid   (scan_tag_flush_valid),
      .scan_tag_flush         (scan_tag_flush),
      .scan_tag_flush_replaced(scan_tag_flush_replaced),
      .tag_scan_flush_ready   (tag_scan_flush_ready),
      .inv_issue_valid        (inv_issue_valid),
      .inv_issue              (inv_issue),
      .inv_issue_ready        (inv_issue_ready),
      .retry_pop_valid        (retry_pop_valid),
      .retry_pop_data         (retry_pop_data),
      .retry_pop_wait         (retry_pop_wait),
      .retry_pop_ready        (retry_pop_ready),
      .retry_rotate           (retry_rotate),
      .retry_push_busy        (retry_push_maybe),
      .retry_push_room        (retry_push_room),
      .retry_count            (retry_count),
      .mshr_free_found        (mshr_head_free),
      .arb_pipe_valid         (arb_pipe_valid),
      .arb_pipe_op            (arb_pipe_op),
      .arb_pipe_flush_replaced(arb_pipe_flush_replaced),
      .arb_pipe_mshr_reserved (arb_pipe_mshr_reserved),
      .pipe_arb_ready         (pipe_arb_ready),
      .pipe_loads_inflight    (pipe_loads_inflight),
      .scrub_wrap             (scrub_wrap),
      .stat_scrub_wrap        (stat_scrub_wrap),
      .stat_scrub_gen         (stat_scrub_gen)
  );

  // Store data waits here from acceptance to the commit stage
  bth_ram_1r1w #(
      .DEPTH        (STAGE_SLOTS),
      .WIDTH        (LINE_W),
      .FLOP_MAX_BITS(0)
  ) u_stage_ram (
      .clk          (clk),
      .read_enable  (1'b1),
      .read_address (stage_read_slot),
      .read_data    (stage_read_data),
      .write_enable (stage_write_enable),
      .write_address(stage_write_slot),
      .write_data   (stage_write_data),
      .write_mask   ({LINE_W{1'b1}})
  );

  // Range walk
  bth_slice_tag_inv u_inv (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .scope_slice_inv_valid(scope_slice_inv_valid),
      .scope_slice_inv      (scope_slice_inv),
      .slice_scope_inv_ready(slice_scope_inv_ready),
      .inv_issue_valid      (inv_issue_valid),
      .inv_issue            (inv_issue),
      .inv_issue_ready      (inv_issue_ready),
      .inv_base             (inv_base),
      .inv_limit            (inv_limit),
      .pipe_inv_inflight    (pipe_inv_inflight),
      .revisit_push_valid   (revisit_push_valid),
      .revisit_push         (revisit_push),
      .revisit_push_mshr    (revisit_push_mshr),
      .probe_index          (probe_index),
      .probe_valid          (probe_valid),
      .probe_set            (probe_set),
      .probe_way            (probe_way),
      .inv_idle             (inv_idle)
  );

  // Retry queue, with room for every load and atomic in flight. A head that
  // rotates to the back waits while the commit stage may push, which is known
  // from its command register, to keep the commit step off the queue's
  // read-enable path.
  assign retry_push_maybe = commit_valid_s3 && !commit_phase_s3
      && (commit_cmd_s3.retry || commit_cmd_s3.partial_check || commit_cmd_s3.mshr_append);

  bth_slice_retry u_retry (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (retry_push_valid),
      .push_entry    (retry_push),
      .push_wait     (retry_push_wait),
      .pop_valid     (retry_pop_valid),
      .pop_entry     (retry_pop_data),
      .pop_wait      (retry_pop_wait),
      .pop_ready     (retry_pop_ready),
      .rotate        (retry_rotate),
      .push_room     (retry_push_room),
      .count         (retry_count),
      .starved_count (retry_starved_count),
      .release_valid (release_valid),
      .release_index (release_index),
      .release_failed(release_failed)
  );

  // Tag pipeline
  bth_slice_tag_pipe u_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .scope_slice_ctl         (scope_slice_ctl),
      .gen                     (gen),
      .init_done               (tag_init_done),
      .arb_pipe_valid          (arb_pipe_valid),
      .arb_pipe_op             (arb_pipe_op),
      .arb_pipe_flush_replaced (arb_pipe_flush_replaced),
      .arb_pipe_mshr_reserved  (arb_pipe_mshr_reserved),
      .pipe_arb_ready          (pipe_arb_ready),
      .pipe_loads_inflight     (pipe_loads_inflight),
      .pipe_inv_inflight       (pipe_inv_inflight),
      .inv_base                (inv_base),
      .inv_limit               (inv_limit),
      .lookup_set_s2           (lookup_set_s2),
      .lookup_pinned_s2        (lookup_pinned_s2),
      .lookup_pending_s2       (lookup_pending_s2),
      .lookup_index_s2         (lookup_index_s2),
      .mshr_free_found         (mshr_usable),
      .mshr_free_index         (mshr_take_index),
      .pipe_reserved_s1        (pipe_reserved_s1),
      .pipe_reserved_s2        (pipe_reserved_s2),
      .mshr_alloc_valid        (mshr_alloc_valid),
      .mshr_alloc_index        (mshr_alloc_index),
      .mshr_alloc_set          (mshr_alloc_set),
      .mshr_alloc_way          (mshr_alloc_way),
      .mshr_alloc_sys          (mshr_alloc_sys),
      .mshr_alloc_framed       (mshr_alloc_framed),
      .commit_valid_s3         (commit_valid_s3),
      .commit_phase_s3         (commit_phase_s3),
      .commit_cmd_s3           (commit_cmd_s3),
      .commit_data_valid_s3    (commit_data_valid_s3),
      .commit_tag_yield_s3     (commit_tag_yield_s3),
      .commit_bank_busy_s3     (commit_bank_busy_s3),
      .commit_step_s3          (commit_step_s3),
      .commit_final_s3         (commit_final_s3),
      .commit_intended_write_s3(commit_intended_write_s3),
      .commit_tag_write_s3     (commit_tag_write_s3),
      .tag_scan_replace_valid  (tag_scan_replace_valid),
      .tag_scan_replace_set    (tag_scan_replace_set),
      .tag_scan_replace_way    (tag_scan_replace_way),
      .stage_read_slot         (stage_read_slot),
      .bank_lookup_read        (bank_lookup_read),
      .bank_lookup_bank        (bank_lookup_bank),
      .bank_lookup_row         (bank_lookup_row),
      .bank_commit_read        (bank_commit_read),
      .bank_commit_write       (bank_commit_write),
      .bank_commit_bank        (bank_commit_bank),
      .bank_commit_row         (bank_commit_row),
      .fill_bank_want          (fill_bank_want),
      .fill_bank               (fill_bank),
      .fill_bank_grant         (fill_bank_grant),
      .result_bank_reserve     (result_bank_reserve),
      .result_bank             (result_bank),
      .fill_tag_request        (fill_tag_request),
      .fill_tag_write          (fill_tag_write),
      .fill_tag_grant          (fill_tag_grant),
      .atomic_read             (atomic_read),
      .atomic_read_bank        (atomic_read_bank),
      .atomic_write            (atomic_write),
      .atomic_write_bank       (atomic_write_bank),
      .atomic_busy_s4          (atomic_busy_s4),
      .atomic_set_s4           (atomic_set_s4),
      .atomic_busy_s5          (atomic_busy_s5),
      .atomic_set_s5           (atomic_set_s5)
  );

  // Commit stage
  bth_slice_data_commit #(
      .SLICE_ID(SLICE_ID)
  ) u_commit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .scope_slice_ctl          (scope_slice_ctl),
      .gen                      (gen),
      .commit_valid_s3          (commit_valid_s3),
      .commit_phase_s3          (commit_phase_s3),
      .commit_cmd_s3            (commit_cmd_s3),
      .commit_data_valid_s3     (commit_data_valid_s3),
      .commit_tag_yield_s3      (commit_tag_yield_s3),
      .commit_bank_busy_s3      (commit_bank_busy_s3),
      .commit_step_s3           (commit_step_s3),
      .commit_final_s3          (commit_final_s3),
      .commit_intended_write_s3 (commit_intended_write_s3),
      .commit_tag_write_s3      (commit_tag_write_s3),
      .bank_read_data           (bank_read_data),
      .bank_read_mask           (bank_read_mask),
      .stage_read_data          (stage_read_data),
      .bank_write_data          (bank_write_data),
      .bank_write_mask          (bank_write_mask),
      .count_index_s3           (count_index_s3),
      .count_s3                 (count_s3),
      .commit_live_s3           (commit_live_s3),
      .mshr_busy_s3             (mshr_busy_s3),
      .mshr_failed_s3           (mshr_failed_s3),
      .commit_alloc_s3          (commit_alloc_s3),
      .commit_alloc_waiter_s3   (commit_alloc_waiter_s3),
      .commit_alloc_device_s3   (commit_alloc_device_s3),
      .commit_append_s3         (commit_append_s3),
      .commit_index_s3          (commit_index_s3),
      .payload_write_enable     (payload_write_enable),
      .payload_write_index      (payload_write_index),
      .payload_write_data       (payload_write_data),
      .payload_write_mask       (payload_write_mask),
      .snoop_append_valid       (snoop_append_valid),
      .snoop_append_slot        (snoop_append_slot),
      .snoop_append_waiter      (snoop_append_waiter),
      .snoop_gather_valid       (snoop_gather_valid),
      .snoop_gather_mask        (snoop_gather_mask),
      .retry_push_valid         (retry_push_valid),
      .retry_push               (retry_push),
      .retry_push_wait          (retry_push_wait),
      .revisit_push_valid       (revisit_push_valid),
      .revisit_push             (revisit_push),
      .revisit_push_mshr        (revisit_push_mshr),
      .stage_release            (stage_release),
      .scrub_wrap               (scrub_wrap),
      .tag_scan_upd_valid       (tag_scan_upd_valid),
      .tag_scan_upd             (tag_scan_upd),
      .tag_scan_mark_valid      (tag_scan_mark_valid),
      .tag_scan_mark            (tag_scan_mark),
      .tag_scan_flush_done_valid(tag_scan_flush_done_valid),
      .commit_rsp_valid         (commit_rsp_valid),
      .commit_rsp               (commit_rsp),
      .commit_rsp_room          (commit_rsp_room),
      .slice_xbar_lreq_valid    (slice_xbar_lreq_valid),
      .slice_xbar_lreq          (slice_xbar_lreq),
      .xbar_slice_lreq_room     (xbar_slice_lreq_room),
      .cfg                      (cfg),
      .slice_scope_inc_valid    (slice_scope_inc_valid),
      .slice_scope_inc          (slice_scope_inc),
      .atomic_issue_valid       (atomic_issue_valid),
      .atomic_issue             (atomic_issue),
      .atomic_issue_ready       (atomic_issue_ready)
  );

  // Device-scope atomic ALU
  bth_slice_atomic u_atomic (
      .clk                (clk),
      .rst_n              (rst_n),
      .atomic_issue_valid (atomic_issue_valid),
      .atomic_issue       (atomic_issue),
      .atomic_issue_ready (atomic_issue_ready),
      .result_bank_reserve(result_bank_reserve),
      .result_bank        (result_bank),
      .atomic_read        (atomic_read),
      .atomic_read_bank   (atomic_read_bank),
      .atomic_read_row    (atomic_read_row),
      .atomic_write       (atomic_write),
      .atomic_write_bank  (atomic_write_bank),
      .atomic_write_row   (atomic_write_row),
      .atomic_write_data  (atomic_write_data),
      .atomic_write_mask  (atomic_write_mask),
      .atomic_read_data   (atomic_read_data),
      .atomic_read_mask   (atomic_read_mask),
      .atomic_busy_s4     (atomic_busy_s4),
      .atomic_set_s4      (atomic_set_s4),
      .atomic_busy_s5     (atomic_busy_s5),
      .atomic_set_s5      (atomic_set_s5)
  );

  // Data and mask banks
  bth_slice_data_banks u_banks (
      .clk              (clk),
      .lookup_read      (bank_lookup_read),
      .lookup_bank      (bank_lookup_bank),
      .lookup_row       (bank_lookup_row),
      .commit_read      (bank_commit_read),
      .commit_write     (bank_commit_write),
      .commit_bank      (bank_commit_bank),
      .commit_row       (bank_commit_row),
      .commit_write_data(bank_write_data),
      .commit_write_mask(bank_write_mask),
      .commit_read_data (bank_read_data),
      .commit_read_mask (bank_read_mask),
      .fill_access      (fill_bank_grant && fill_bank_access),
      .fill_write       (fill_bank_write),
      .fill_bank        (fill_bank),
      .fill_row         (fill_bank_row),
      .fill_write_data  (fill_bank_write_data),
      .result_read      (result_bank_read),
      .result_write     (result_bank_write),
      .result_bank      (result_bank),
      .result_row       (result_bank_row),
      .result_write_data(result_bank_write_data),
      .result_read_data (result_bank_read_data),
      .atomic_read      (atomic_read),
      .atomic_read_bank (atomic_read_bank),
      .atomic_read_row  (atomic_read_row),
      .atomic_write     (atomic_write),
      .atomic_write_bank(atomic_write_bank),
      .atomic_write_row (atomic_write_row),
      .atomic_write_data(atomic_write_data),
      .atomic_write_mask(atomic_write_mask),
      .atomic_read_data (atomic_read_data),
      .atomic_read_mask (atomic_read_mask)
  );

  assign retry_head_starved = retry_pop_valid && retry_pop_data.wait_mshr && retry_pop_wait.starved;

  bth_slice_mshr u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .gen                   (gen),
      .lookup_set_s2         (lookup_set_s2),
      .lookup_pinned_s2      (lookup_pinned_s2),
      .lookup_pending_s2     (lookup_pending_s2),
      .lookup_index_s2       (lookup_index_s2),
      .free_found            (unused_mshr_free_found),
      .take_release_enable   (1'b1),
      .take_found            (unused_mshr_take_found),
      .take_index            (mshr_take_index),
      .reserve_starved       (retry_starved_count),
      .reserve_head_starved  (retry_head_starved),
      .reserve_claim         (arb_pipe_mshr_reserved),
      .reserve_s1            (pipe_reserved_s1),
      .reserve_s2            (pipe_reserved_s2),
      .reserve_take_found    (mshr_usable),
      .reserve_head_free     (mshr_head_free),
      .alloc_valid           (mshr_alloc_valid),
      .alloc_index           (mshr_alloc_index),
      .alloc_set             (mshr_alloc_set),
      .alloc_way             (mshr_alloc_way),
      .alloc_sys             (mshr_alloc_sys),
      .alloc_framed          (mshr_alloc_framed),
      .count_index_s3        (count_index_s3),
      .count_s3              (count_s3),
      .commit_set_s3         (line_set(commit_cmd_s3.op.line_addr)),
      .commit_way_s3         (commit_cmd_s3.way),
      .commit_live_s3        (commit_live_s3),
      .commit_alloc_s3       (commit_alloc_s3),
      .commit_alloc_waiter_s3(commit_alloc_waiter_s3),
      .commit_alloc_device_s3(commit_alloc_device_s3),
      .commit_append_s3      (commit_append_s3),
      .commit_index_s3       (commit_index_s3),
      .payload_write_enable  (payload_write_enable),
      .payload_write_index   (payload_write_index),
      .payload_write_data    (payload_write_data),
      .payload_write_mask    (payload_write_mask),
      .fill_index            (fill_index),
      .fill_set              (fill_set),
      .fill_way              (fill_way),
      .fill_sys              (fill_sys),
      .fill_framed           (fill_framed),
      .fill_count            (fill_count),
      .payload_read_enable   (payload_read_enable),
      .payload_read_index    (payload_read_index),
      .payload_read_data     (payload_read_data),
      .filled_valid          (filled_valid),
      .filled_index          (filled_index),
      .release_valid         (release_valid),
      .release_index         (release_index),
      .release_gen           (release_gen),
      .release_failed        (release_failed),
      .probe_index           (probe_index),
      .probe_valid           (probe_valid),
      .probe_set             (probe_set),
      .probe_way             (probe_way),
      .busy_s3               (mshr_busy_s3),
      .failed_s3             (mshr_failed_s3),
      .stat_live             (mshr_live),
      .stat_oldest_gen       (mshr_oldest_gen)
  );

  // Fill engine
  bth_slice_mshr_fill u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .xbar_slice_fill_valid (xbar_slice_fill_valid),
      .xbar_slice_fill       (xbar_slice_fill),
      .slice_xbar_fill_ready (slice_xbar_fill_ready),
      .fill_index            (fill_index),
      .fill_set              (fill_set),
      .fill_way              (fill_way),
      .fill_sys              (fill_sys),
      .fill_framed           (fill_framed),
      .fill_count            (fill_count),
      .payload_read_enable   (payload_read_enable),
      .payload_read_index    (payload_read_index),
      .payload_read_data     (payload_read_data),
      .snoop_append_valid    (snoop_append_valid),
      .snoop_append_index    (commit_index_s3),
      .snoop_append_slot     (snoop_append_slot),
      .snoop_append_waiter   (snoop_append_waiter),
      .snoop_gather_valid    (snoop_gather_valid),
      .snoop_gather_index    (commit_index_s3),
      .snoop_gather_mask     (snoop_gather_mask),
      .filled_valid          (filled_valid),
      .filled_index          (filled_index),
      .release_valid         (release_valid),
      .release_index         (release_index),
      .release_gen           (release_gen),
      .release_failed        (release_failed),
      .fill_bank_want        (fill_bank_want),
      .fill_bank             (fill_bank),
      .fill_bank_row         (fill_bank_row),
      .fill_bank_access      (fill_bank_access),
      .fill_bank_write       (fill_bank_write),
      .fill_bank_write_data  (fill_bank_write_data),
      .fill_bank_grant       (fill_bank_grant),
      .result_bank_reserve   (result_bank_reserve),
      .result_bank           (result_bank),
      .result_bank_row       (result_bank_row),
      .result_bank_read      (result_bank_read),
      .result_bank_write     (result_bank_write),
      .result_bank_write_data(result_bank_write_data),
      .result_bank_read_data (result_bank_read_data),
      .fill_tag_request      (fill_tag_request),
      .fill_tag_write        (fill_tag_write),
      .fill_tag_grant        (fill_tag_grant),
      .fill_rsp_valid        (fill_rsp_valid),
      .fill_rsp              (fill_rsp),
      .fill_rsp_room         (fill_rsp_room)
  );

  // Dirty bitmap and scan
  bth_slice_scan #(
      .NUM_CTX(NUM_CTX)
  ) u_scan (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .tag_scan_upd_valid       (tag_scan_upd_valid),
      .tag_scan_upd             (tag_scan_upd),
      .tag_scan_mark_valid      (tag_scan_mark_valid),
      .tag_scan_mark            (tag_scan_mark),
      .tag_scan_replace_valid   (tag_scan_replace_valid),
      .tag_scan_replace_set     (tag_scan_replace_set),
      .tag_scan_replace_way     (tag_scan_replace_way),
      .scan_tag_flush_valid     (scan_tag_flush_valid),
      .scan_tag_flush           (scan_tag_flush),
      .scan_tag_flush_replaced  (scan_tag_flush_replaced),
      .tag_scan_flush_ready     (tag_scan_flush_ready),
      .tag_scan_flush_done_valid(tag_scan_flush_done_valid),
      .scope_slice_ctl          (scope_slice_ctl),
      .slice_scope_pass_done    (slice_scope_pass_done),
      .scan_stat_ctx_clean      (scan_stat_ctx_clean),
      .scan_stat_shared_clean   (scan_stat_shared_clean),
      .scan_init_done           (scan_init_done)
  );

  // Response queues. Each lane pushes only while its queue has room, which
  // is a flop, so the crossbar's ready reaches no more than the pops. A push
  // into an empty queue is shown in the next cycle, as from a register.
  bth_fifo #(
      .WIDTH($bits(slice_port_rsp_t)),
      .DEPTH(RSP_QUEUE_DEPTH)
  ) u_commit_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit_rsp_valid),
      .push_ready(commit_rsp_room),
      .push_data (commit_rsp),
      .pop_valid (commit_head_valid),
      .pop_ready (commit_rsp_taken),
      .pop_data  (commit_head),
      .count     (commit_rsp_count),
      .full      (commit_rsp_full),
      .empty     (commit_rsp_empty)
  );

  bth_fifo #(
      .WIDTH($bits(slice_port_rsp_t)),
      .DEPTH(RSP_QUEUE_DEPTH)
  ) u_fill_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fill_rsp_valid),
      .push_ready(fill_rsp_room),
      .push_data (fill_rsp),
      .pop_valid (fill_head_valid),
      .pop_ready (fill_rsp_taken),
      .pop_data  (fill_head),
      .count     (fill_rsp_count),
      .full      (fill_rsp_full),
      .empty     (fill_rsp_empty)
  );

  logic unused_rsp_flags;
  assign unused_rsp_flags = ^{commit_rsp_count, commit_rsp_full, commit_rsp_empty, fill_rsp_count, fill_rsp_full,
                              fill_rsp_empty};

  // Response output: the two lanes take turns, and a choice holds until taken
  always_comb begin
    if (rsp_locked_q) begin
      rsp_select = rsp_select_q;
    end else if (commit_head_valid && fill_head_valid) begin
      rsp_select = rsp_turn_q;
    end else begin
      rsp_select = fill_head_valid;
    end
  end

  assign slice_xbar_rsp_valid = rsp_select ? fill_head_valid : commit_head_valid;
  assign slice_xbar_rsp = rsp_select ? fill_head : commit_head;
  assign commit_rsp_taken = !rsp_select && commit_head_valid && xbar_slice_rsp_ready;
  assign fill_rsp_taken = rsp_select && fill_head_valid && xbar_slice_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_select_q <= 1'b0;
      rsp_locked_q <= 1'b0;
      rsp_turn_q   <= 1'b0;
    end else begin
      rsp_select_q <= rsp_select;
      rsp_locked_q <= slice_xbar_rsp_valid && !xbar_slice_rsp_ready;
      if (commit_rsp_taken || fill_rsp_taken) begin
        rsp_turn_q <= !rsp_select;
      end
    end
  end

  // Status
  always_comb begin
    slice_scope_stat = '0;
    slice_scope_stat.init_done = init_done;
    slice_scope_stat.ctx_clean = scan_stat_ctx_clean;
    slice_scope_stat.shared_clean = scan_stat_shared_clean;
    slice_scope_stat.gen = gen;
    slice_scope_stat.scrub_wrap = stat_scrub_wrap;
    slice_scope_stat.scrub_gen = stat_scrub_gen;
    slice_scope_stat.mshr_live = mshr_live;
    slice_scope_stat.mshr_oldest_gen = mshr_oldest_gen;
    slice_scope_stat.inv_idle = inv_idle;
  end

endmodule
