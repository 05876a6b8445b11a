// Tag read, compare and commit stages with the tag array, the MSHR table and
// the fill engine: every append goes to a live MSHR of the appended line
module formal_join
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter int ENTRIES    = 4,
    parameter bit INVARIANTS = 1'b1
) (
    input logic            clk,
    input logic            rst_n,
    input scope_slice_t    scope_slice_ctl,
    // Arbitration stage
    input logic            arb_pipe_valid,
    input slice_op_t       arb_pipe_op,
    input logic            arb_pipe_flush_replaced,
    input line_addr_t      inv_base,
    input line_addr_t      inv_limit,
    // Commit stage neighbours
    input line_data_t      bank_read_data,
    input byte_mask_t      bank_read_mask,
    input line_data_t      stage_read_data,
    input logic            commit_rsp_room,
    input lreq_room_t      xbar_slice_lreq_room,
    input cfg_t            cfg,
    input logic            atomic_issue_ready,
    // Atomic ALU
    input logic            atomic_read,
    input bank_t           atomic_read_bank,
    input logic            atomic_write,
    input bank_t           atomic_write_bank,
    input logic            atomic_busy_s4,
    input set_t            atomic_set_s4,
    input logic            atomic_busy_s5,
    input set_t            atomic_set_s5,
    // MSHR table and fill engine
    input logic            take_release_enable,
    input mshr_id_t        probe_index,
    input logic            fill_valid,
    input link_slice_rsp_t fill,
    input line_data_t      result_bank_read_data,
    input logic            fill_rsp_room
);

  logic started_q = 1'b0;
  logic settled_q = 1'b0;
  logic checks_on;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_ff @(posedge clk) settled_q <= started_q;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  // Pipeline
  gen_t                            gen;
  logic                            init_done;
  logic                            pipe_arb_ready;
  set_t                            lookup_set_s2;
  logic       [          WAYS-1:0] lookup_pinned_s2;
  logic       [          WAYS-1:0] lookup_pending_s2;
  mshr_id_t   [          WAYS-1:0] lookup_index_s2;
  logic                            take_found;
  mshr_id_t                        take_index;
  logic                            free_found;
  logic                            mshr_alloc_valid;
  mshr_id_t                        mshr_alloc_index;
  set_t                            mshr_alloc_set;
  way_t                            mshr_alloc_way;
  logic                            mshr_alloc_sys;
  logic                            mshr_alloc_framed;
  logic                            commit_valid_s3;
  logic                            commit_phase_s3;
  s3_cmd_t                         commit_cmd_s3;
  logic                            commit_data_valid_s3;
  logic                            commit_tag_yield_s3;
  logic                            commit_bank_busy_s3;
  logic                            commit_step_s3;
  logic                            commit_final_s3;
  tag_write_t                      commit_intended_write_s3;
  tag_write_t                      commit_tag_write_s3;
  logic                            fill_bank_want;
  bank_t                           fill_bank;
  logic                            fill_bank_grant;
  logic                            result_bank_reserve;
  bank_t                           result_bank;
  logic                            fill_tag_request;
  tag_write_t                      fill_tag_write;
  logic                            fill_tag_grant;

  // Commit stage to the table
  mshr_id_t                        count_index_s3;
  logic       [WAITER_COUNT_W-1:0] count_s3;
  logic                            commit_live_s3;
  logic                            mshr_busy_s3;
  logic                            mshr_failed_s3;
  logic                            commit_alloc_s3;
  logic                            commit_alloc_waiter_s3;
  logic                            commit_alloc_device_s3;
  logic                            commit_append_s3;
  mshr_id_t                        commit_index_s3;
  logic                            payload_write_enable;
  mshr_id_t                        payload_write_index;
  mshr_row_t                       payload_write_data;
  mshr_row_t                       payload_write_mask;
  logic                            snoop_append_valid;
  logic       [WAITER_COUNT_W-1:0] snoop_append_slot;
  waiter_t                         snoop_append_waiter;
  logic                            snoop_gather_valid;
  byte_mask_t                      snoop_gather_mask;

  // Table to the fill engine
  mshr_id_t                        fill_index;
  set_t                            fill_set;
  way_t                            fill_way;
  logic                            fill_sys;
  logic                            fill_framed;
  logic       [WAITER_COUNT_W-1:0] fill_count;
  logic                            payload_read_enable;
  mshr_id_t                        payload_read_index;
  mshr_row_t                       payload_read_data;
  logic                            filled_valid;
  mshr_id_t                        filled_index;
  logic                            release_valid;
  mshr_id_t                        release_index;
  gen_t                            release_gen;
  logic                            release_failed;

  bth_slice_tag_pipe u_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .scope_slice_ctl         (scope_slice_ctl),
      .gen                     (gen),
      .init_done               (init_done),
      .arb_pipe_valid          (arb_pipe_valid),
      .arb_pipe_op             (arb_pipe_op),
      .arb_pipe_flush_replaced (arb_pipe_flush_replaced),
      .pipe_arb_ready          (pipe_arb_ready),
      .pipe_loads_inflight     (),
      .pipe_inv_inflight       (),
      .inv_base                (inv_base),
      .inv_limit               (inv_limit),
      .lookup_set_s2           (lookup_set_s2),
      .lookup_pinned_s2        (lookup_pinned_s2),
      .lookup_pending_s2       (lookup_pending_s2),
      .lookup_index_s2         (lookup_index_s2),
      .mshr_free_found         (take_found),
      .mshr_free_index         (take_index),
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
      .tag_scan_replace_valid  (),
      .tag_scan_replace_set    (),
      .tag_scan_replace_way    (),
      .stage_read_slot         (),
      .bank_lookup_read        (),
      .bank_lookup_bank        (),
      .bank_lookup_row         (),
      .bank_commit_read        (),
      .bank_commit_write       (),
      .bank_commit_bank        (),
      .bank_commit_row         (),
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

  bth_slice_data_commit u_commit (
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
      .bank_write_data          (),
      .bank_write_mask          (),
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
      .retry_push_valid         (),
      .retry_push               (),
      .retry_push_wait          (),
      .revisit_push_valid       (),
      .revisit_push             (),
      .revisit_push_mshr        (),
      .stage_release            (),
      .scrub_wrap               (),
      .tag_scan_upd_valid       (),
      .tag_scan_upd             (),
      .tag_scan_mark_valid      (),
      .tag_scan_mark            (),
      .tag_scan_flush_done_valid(),
      .commit_rsp_valid         (),
      .commit_rsp               (),
      .commit_rsp_room          (commit_rsp_room),
      .slice_xbar_lreq_valid    (),
      .slice_xbar_lreq          (),
      .xbar_slice_lreq_room     (xbar_slice_lreq_room),
      .cfg                      (cfg),
      .slice_scope_inc_valid    (),
      .slice_scope_inc          (),
      .atomic_issue_valid       (),
      .atomic_issue             (),
      .atomic_issue_ready       (atomic_issue_ready)
  );

  bth_slice_mshr #(
      .ENTRIES(ENTRIES)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .gen                   (gen),
      .lookup_set_s2         (lookup_set_s2),
      .lookup_pinned_s2      (lookup_pinned_s2),
      .lookup_pending_s2     (lookup_pending_s2),
      .lookup_index_s2       (lookup_index_s2),
      .free_found            (free_found),
      .take_release_enable   (take_release_enable),
      .take_found            (take_found),
      .take_index            (take_index),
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
      .probe_valid           (),
      .probe_set             (),
      .probe_way             (),
      .busy_s3               (mshr_busy_s3),
      .failed_s3             (mshr_failed_s3),
      .stat_live             (),
      .stat_oldest_gen       ()
  );

  bth_slice_mshr_fill u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .xbar_slice_fill_valid (fill_valid),
      .xbar_slice_fill       (fill),
      .slice_xbar_fill_ready (),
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
      .fill_bank_row         (),
      .fill_bank_access      (),
      .fill_bank_write       (),
      .fill_bank_write_data  (),
      .fill_bank_grant       (fill_bank_grant),
      .result_bank_reserve   (result_bank_reserve),
      .result_bank           (result_bank),
      .result_bank_row       (),
      .result_bank_read      (),
      .result_bank_write     (),
      .result_bank_write_data(),
      .result_bank_read_data (result_bank_read_data),
      .fill_tag_request      (fill_tag_request),
      .fill_tag_write        (fill_tag_write),
      .fill_tag_grant        (fill_tag_grant),
      .fill_rsp_valid        (),
      .fill_rsp              (),
      .fill_rsp_room         (fill_rsp_room)
  );

  // Neighbours. The script cuts the init walk's done flag free, and we take
  // the walk as done from reset, so the tag RAM starts with any contents.
  // Fills may name any MSHR of the table at any time, which covers the link
  // answering each fetch once.
  always_comb begin
    assume (u_pipe.init_done_q);
    assume (fill.mshr < mshr_id_t'(ENTRIES) && probe_index < mshr_id_t'(ENTRIES));
  end

  // ---------------------------------------------------------------------------
  // One tracked set
  // ---------------------------------------------------------------------------
  // Its row as written through the port, and the row a read of it returns in
  // the next cycle. The RAM's read data is free except for reads of this set.
  set_t       tracked;
  tag_row_t   shadow_q;
  tag_row_t   read_expect_q;
  logic       read_tracked_q;
  tag_write_t port_write;

  assign port_write = u_pipe.tag_port_write;

  always_ff @(posedge clk) begin
    tracked <= tracked;
    if (port_write.enable && port_write.set == tracked) begin
      shadow_q <= tag_row_apply(shadow_q, port_write);
    end
    read_tracked_q <= u_pipe.s1_valid_q && line_set(u_pipe.s1_op_q.line_addr) == tracked;
    read_expect_q  <= shadow_q;
  end

  always_comb begin
    if (checks_on && read_tracked_q) begin
      assume (u_pipe.u_tag_array.ram_read_data == read_expect_q);
    end
  end

  // Line of each MSHR, taken when its allocation commits
  line_addr_t [ENTRIES-1:0] line_q;

  always_ff @(posedge clk) begin
    if (commit_alloc_s3 && commit_index_s3 < mshr_id_t'(ENTRIES)) begin
      line_q[commit_index_s3] <= commit_cmd_s3.op.line_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Join rule
  // ---------------------------------------------------------------------------
  set_t       s2_set;
  set_t       s3_set;
  line_addr_t s3_line;
  logic       s3_here;
  logic       s3_alloc_open;
  tag_row_t   s3_row;

  assign s2_set = line_set(u_pipe.s2_op_q.line_addr);
  assign s3_line = commit_cmd_s3.op.line_addr;
  assign s3_set = line_set(s3_line);
  assign s3_here = commit_valid_s3 && s3_set == tracked;
  assign s3_alloc_open = commit_valid_s3 && !commit_phase_s3 && commit_cmd_s3.mshr_alloc;

  // The tracked row as the compare stage sees it, with the commit stage's
  // write applied whether or not it has reached the port
  assign s3_row = (commit_intended_write_s3.enable && commit_intended_write_s3.set == tracked)
      ? tag_row_apply(
      shadow_q, commit_intended_write_s3
  ) : shadow_q;

  always_comb begin
    if (checks_on) begin
      // An append goes to a live MSHR whose allocation line is the appended line
      if (commit_append_s3) begin
        assert (u_mshr.valid_q[commit_index_s3]);
      end
      if (commit_append_s3 && s3_set == tracked) begin
        assert (line_q[commit_index_s3] == s3_line);
      end
    end

    // Invariants that carry the induction
    if (checks_on && INVARIANTS) begin
      // The compare stage sees the tracked row with every earlier write. A
      // new view is the row read in the previous cycle with that cycle's write.
      if (u_pipe.s2_valid_q && s2_set == tracked) begin
        assert (u_pipe.u_tag_array.view_base == shadow_q);
      end
      if (u_pipe.s2_first_q) begin
        assert (u_pipe.s2_valid_q && read_tracked_q == (s2_set == tracked));
      end
      if (settled_q) begin
        assert (shadow_q == ((u_pipe.u_tag_array.last_write_q.enable
            && u_pipe.u_tag_array.last_write_q.set == tracked)
            ? tag_row_apply(read_expect_q, u_pipe.u_tag_array.last_write_q) : read_expect_q));
      end

      // Commands in the commit stage
      assert (u_fill.issue_mshr_q < mshr_id_t'(ENTRIES));
      if (commit_valid_s3) begin
        assert (commit_cmd_s3.mshr < mshr_id_t'(ENTRIES));
        assert (!(commit_cmd_s3.mshr_append && commit_cmd_s3.mshr_alloc));
        assert (!(commit_cmd_s3.mshr_append && commit_cmd_s3.tag_write.enable));
        assert (!(commit_cmd_s3.mshr_alloc && commit_cmd_s3.partial_check));
        assert (commit_cmd_s3.tag_write.set == s3_set);
        if (commit_cmd_s3.partial_check) begin
          assert (commit_cmd_s3.tag_write.field_mask.tag == '0);
          assert (!commit_cmd_s3.tag_write.field_mask.valid);
          assert (commit_cmd_s3.tag_write.clear_valid == '0);
        end
        if (commit_cmd_s3.writeback && commit_cmd_s3.read_request) begin
          assert (commit_cmd_s3.mshr_alloc);
        end
      end
      if (commit_phase_s3) begin
        assert (commit_valid_s3 && commit_cmd_s3.mshr_alloc);
      end

      // An allocation in the commit stage before its first step still owns
      // its MSHR's frame, if the MSHR is live
      if (s3_alloc_open && u_mshr.valid_q[commit_cmd_s3.mshr]) begin
        assert (u_mshr.set_q[commit_cmd_s3.mshr] == s3_set);
        assert (u_mshr.way_q[commit_cmd_s3.mshr] == commit_cmd_s3.way);
        assert (u_mshr.framed_q[commit_cmd_s3.mshr] == commit_cmd_s3.mshr_framed);
      end

      // After its first step a command's tag and valid bits are in the row
      if (commit_phase_s3 && s3_set == tracked) begin
        for (int way = 0; way < WAYS; way++) begin
          assert (row_way(s3_row, way_t'(way)).tag == row_way(shadow_q, way_t'(way)).tag);
          assert (row_way(s3_row, way_t'(way)).valid == row_way(shadow_q, way_t'(way)).valid);
        end
      end

      // A waiting append holds the tag of its own line in its way
      if (s3_here && commit_cmd_s3.mshr_append) begin
        assert (row_way(shadow_q, commit_cmd_s3.way).valid);
        assert (row_way(shadow_q, commit_cmd_s3.way).tag == line_tag(s3_line));
      end

      // Every live framed MSHR of the set pins a way that holds its line
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_mshr.valid_q[entry] && u_mshr.framed_q[entry] && u_mshr.set_q[entry] == tracked) begin
          if (s3_alloc_open && commit_cmd_s3.mshr == mshr_id_t'(entry)) begin
            assert (s3_set == tracked);
            assert (row_way(s3_row, u_mshr.way_q[entry]).valid);
            assert (row_way(s3_row, u_mshr.way_q[entry]).tag == line_tag(s3_line));
          end else begin
            assert (line_set(line_q[entry]) == tracked);
            assert (row_way(s3_row, u_mshr.way_q[entry]).valid);
            assert (row_way(s3_row, u_mshr.way_q[entry]).tag == line_tag(line_q[entry]));
          end
        end
      end
    end
  end

  // The harness reaches an append to a live MSHR of the tracked set
  always_comb begin
    if (checks_on) begin
      cover (commit_append_s3 && s3_set == tracked);
    end
  end

  logic unused;
  assign unused = ^{pipe_arb_ready, lookup_pending_s2, free_found, mshr_busy_s3, mshr_failed_s3,
                    filled_valid, filled_index, release_gen, release_failed, fill_tag_request};

endmodule
