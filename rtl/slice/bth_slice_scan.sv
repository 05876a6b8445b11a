// Dirty bitmap and release scan of one slice. Every dirty-state update from
// the tag pipeline is counted at once and registered before it is written into
// the leaf bitmap and the owner plane through the bit write mask. Store marks
// set the group summaries of their contexts. At pass start the summaries of the
// pass's contexts and the groups with a shared dirty frame are taken as the
// pass vector (every group with a dirty row for pass_all), the summaries start
// again from the marks that follow, and the pass sends one flush operation per
// cycle for each dirty frame of the pass that it finds in those groups.
module bth_slice_scan
  import bth_pkg::*;
#(
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic          clk,
    input  logic          rst_n,
    input  cfg_t          cfg,
    // Updates from the tag pipeline
    input  logic          tag_scan_upd_valid,
    input  dirty_upd_t    tag_scan_upd,
    input  logic          tag_scan_mark_valid,
    input  summary_mark_t tag_scan_mark,
    input  logic          tag_scan_replace_valid,
    input  set_t          tag_scan_replace_set,
    input  way_t          tag_scan_replace_way,
    // Flush operations
    output logic          scan_tag_flush_valid,
    output flush_op_t     scan_tag_flush,
    output logic          scan_tag_flush_replaced,
    input  logic          tag_scan_flush_ready,
    input  logic          tag_scan_flush_done_valid,
    // Engine
    input  scope_slice_t  scope_slice_ctl,
    output logic          slice_scope_pass_done,
    output ctx_vec_t      scan_stat_ctx_clean,
    output logic          scan_stat_shared_clean,
    output logic          scan_init_done
);

  localparam int unsigned OWNER_W = 1 + CTX_W;
  localparam int unsigned OWNER_ROW_W = FRAMES_PER_GROUP * OWNER_W;
  localparam int unsigned COUNT_W = $clog2(FRAMES + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(FRAMES + 1);
  localparam int unsigned DATA_COPIES = 8;
  localparam int unsigned COPY_W = $clog2(DATA_COPIES);
  localparam int unsigned COPY_FRAMES = FRAMES_PER_GROUP / DATA_COPIES;

  // Init walk
  group_t                                     init_row_q;
  logic                                       init_walk_done_q;
  logic                                       init_done_q;

  // Update decode
  group_t                                     upd_group;
  logic   [FRAME_IN_GROUP_W-1:0]              upd_frame;
  logic   [FRAMES_PER_GROUP-1:0]              upd_frame_bits;
  logic   [     DATA_COPIES-1:0]              upd_copy_bits;
  logic   [         OWNER_W-1:0]              upd_owner_entry;
  logic                                       scan_group_upd_dirty;
  logic                                       scan_group_upd_shared;

  // Write register and the macro write pins
  logic                                       write_load;
  logic                                       write_valid_q;
  group_t                                     write_group_q;
  logic   [FRAMES_PER_GROUP-1:0]              write_frame_bits_q;
  logic   [     DATA_COPIES-1:0]              write_dirty_q;
  logic   [     DATA_COPIES-1:0][OWNER_W-1:0] write_owner_q;
  logic   [FRAMES_PER_GROUP-1:0]              leaf_write_data;
  logic   [     OWNER_ROW_W-1:0]              owner_write_data;
  logic   [     OWNER_ROW_W-1:0]              owner_write_mask;

  // Update in the write register
  logic                                       pending_valid_q;
  logic   [FRAME_IN_GROUP_W-1:0]              pending_frame_q;
  logic                                       pending_dirty_q;
  logic   [         OWNER_W-1:0]              pending_owner_q;

  // Row reads
  logic                                       issue_ram_read_valid_p0;
  group_t                                     issue_ram_read_group_p0;
  logic                                       issue_row_valid_p1;
  group_t                                     issue_row_group_p1;
  logic   [FRAMES_PER_GROUP-1:0]              ram_leaf_row_p1;
  logic   [     OWNER_ROW_W-1:0]              ram_owner_row_p1;
  logic                                       forward_hit_p0;
  logic                                       forward_hit_q;
  logic   [FRAME_IN_GROUP_W-1:0]              forward_frame_q;
  logic                                       forward_dirty_q;
  logic   [         OWNER_W-1:0]              forward_owner_q;
  logic   [FRAMES_PER_GROUP-1:0]              forward_frame_bits_p1;
  logic   [FRAMES_PER_GROUP-1:0]              read_leaf_row_p1;
  logic   [     OWNER_ROW_W-1:0]              read_owner_row_p1;
  logic                                       issue_row_settled_p1;

  // Group vectors and counts
  logic   [         NUM_CTX-1:0][ GROUPS-1:0] group_summary;
  logic   [          GROUPS-1:0]              group_pass_summary;
  logic   [          GROUPS-1:0]              group_dirty_rows;
  logic   [          GROUPS-1:0]              group_pass_dirty_rows;
  logic   [          GROUPS-1:0]              group_shared_rows;
  logic   [          GROUPS-1:0]              group_pass_shared_rows;
  logic   [          GROUPS-1:0]              scan_issue_start_groups;
  logic   [         NUM_CTX-1:0][COUNT_W-1:0] count_ctx_frames;
  logic   [         COUNT_W-1:0]              count_shared_frames;
  logic   [   OUTSTANDING_W-1:0]              issue_outstanding;

  // Init walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q       <= '0;
      init_walk_done_q <= 1'b0;
    end else if (!init_walk_done_q) begin
      init_row_q       <= init_row_q + GROUP_W'(1);
      init_walk_done_q <= init_row_q == GROUP_W'(GROUPS - 1);
    end
  end

  // The last cleared row reaches the macros one cycle after the walk ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (init_walk_done_q) begin
      init_done_q <= 1'b1;
    end
  end

  assign scan_init_done = init_done_q;

  // Update decode
  assign upd_group = set_group(tag_scan_upd.set);
  assign upd_frame = frame_in_group(tag_scan_upd.set, tag_scan_upd.way);
  assign upd_frame_bits = FRAMES_PER_GROUP'(1) << upd_frame;
  assign upd_copy_bits = DATA_COPIES'(1) << upd_frame[FRAME_IN_GROUP_W-1-:COPY_W];
  assign upd_owner_entry = {tag_scan_upd.new_shared, tag_scan_upd.new_owner};
  assign scan_group_upd_dirty = tag_scan_upd_valid && tag_scan_upd.new_dirty;
  assign scan_group_upd_shared = scan_group_upd_dirty && tag_scan_upd.new_shared;

  // Write register, owned by the init walk until it is done. The commit stage
  // computes the new dirty state late in its cycle, so every macro write pin
  // is driven straight from a flop here. The data is kept in eight copies,
  // each driving the pins of eight frames and zero outside them, so that the
  // fan-out stays low and synthesis cannot merge the copies.
  assign write_load = !init_walk_done_q || tag_scan_upd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_group_q      <= '0;
      write_frame_bits_q <= '0;
      write_dirty_q      <= '0;
      write_owner_q      <= '0;
    end else if (write_load) begin
      write_group_q      <= init_walk_done_q ? upd_group : init_row_q;
      write_frame_bits_q <= init_walk_done_q ? upd_frame_bits : '1;
      for (int copy = 0; copy < DATA_COPIES; copy++) begin
        write_dirty_q[copy] <= init_walk_done_q && upd_copy_bits[copy] && tag_scan_upd.new_dirty;
        write_owner_q[copy] <= (init_walk_done_q && upd_copy_bits[copy]) ? upd_owner_entry : '0;
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < DATA_COPIES; copy++) begin
      for (int offset = 0; offset < COPY_FRAMES; offset++) begin
        leaf_write_data[copy*COPY_FRAMES+offset] = write_dirty_q[copy];
        owner_write_data[(copy*COPY_FRAMES+offset)*OWNER_W+:OWNER_W] = write_owner_q[copy];
      end
    end
    for (int frame = 0; frame < FRAMES_PER_GROUP; frame++) begin
      owner_write_mask[frame*OWNER_W+:OWNER_W] = {OWNER_W{write_frame_bits_q[frame]}};
    end
  end

  // Update in the write register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= init_walk_done_q && tag_scan_upd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_frame_q <= '0;
      pending_dirty_q <= 1'b0;
      pending_owner_q <= '0;
    end else if (tag_scan_upd_valid) begin
      pending_frame_q <= upd_frame;
      pending_dirty_q <= tag_scan_upd.new_dirty;
      pending_owner_q <= upd_owner_entry;
    end
  end

  // Leaf bitmap and owner plane. Both go to register-file macros: the leaf is
  // small enough to default to flops, which would cost 4,096 of them.
  bth_ram_1r1w #(
      .DEPTH        (GROUPS),
      .WIDTH        (FRAMES_PER_GROUP),
      .FLOP_MAX_BITS(0)
  ) u_leaf (
      .clk          (clk),
      .read_enable  (issue_ram_read_valid_p0),
      .read_address (issue_ram_read_group_p0),
      .read_data    (ram_leaf_row_p1),
      .write_enable (write_valid_q),
      .write_address(write_group_q),
      .write_data   (leaf_write_data),
      .write_mask   (write_frame_bits_q)
  );

  bth_ram_1r1w #(
      .DEPTH        (GROUPS),
      .WIDTH        (OWNER_ROW_W),
      .FLOP_MAX_BITS(0)
  ) u_owner (
      .clk          (clk),
      .read_enable  (issue_ram_read_valid_p0),
      .read_address (issue_ram_read_group_p0),
      .read_data    (ram_owner_row_p1),
      .write_enable (write_valid_q),
      .write_address(write_group_q),
      .write_data   (owner_write_data),
      .write_mask   (owner_write_mask)
  );

  // Forwarding of the pending update. A read of the row being written returns
  // the old contents, so the update still in the write register is merged
  // into the row, and a read sees every update presented before its own
  // cycle. No read meets an init write, because passes start only after
  // scan_init_done.
  assign forward_hit_p0 = issue_ram_read_valid_p0 && pending_valid_q
      && (write_group_q == issue_ram_read_group_p0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_q <= 1'b0;
    end else begin
      forward_hit_q <= forward_hit_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_frame_q <= '0;
      forward_dirty_q <= 1'b0;
      forward_owner_q <= '0;
    end else if (forward_hit_p0) begin
      forward_frame_q <= pending_frame_q;
      forward_dirty_q <= pending_dirty_q;
      forward_owner_q <= pending_owner_q;
    end
  end

  assign forward_frame_bits_p1 = forward_hit_q ? (FRAMES_PER_GROUP'(1) << forward_frame_q) : '0;

  always_comb begin
    for (int frame = 0; frame < FRAMES_PER_GROUP; frame++) begin
      read_leaf_row_p1[frame] = forward_frame_bits_p1[frame] ? forward_dirty_q
          : ram_leaf_row_p1[frame];
      read_owner_row_p1[frame*OWNER_W+:OWNER_W] = forward_frame_bits_p1[frame] ? forward_owner_q
          : ram_owner_row_p1[frame*OWNER_W+:OWNER_W];
    end
  end

  // Summaries and dirty rows
  bth_slice_scan_group #(
      .NUM_CTX(NUM_CTX)
  ) u_group (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .scan_group_upd_dirty   (scan_group_upd_dirty),
      .scan_group_upd_shared  (scan_group_upd_shared),
      .scan_group_upd_group   (upd_group),
      .tag_scan_mark_valid    (tag_scan_mark_valid),
      .tag_scan_mark          (tag_scan_mark),
      .scope_scan_pass_start  (scope_slice_ctl.pass_start),
      .scope_scan_pass_ctx    (scope_slice_ctl.pass_ctx),
      .issue_ram_read_valid_p0(issue_ram_read_valid_p0),
      .issue_ram_read_group_p0(issue_ram_read_group_p0),
      .issue_row_valid_p1     (issue_row_valid_p1),
      .issue_row_group_p1     (issue_row_group_p1),
      .issue_row_settled_p1   (issue_row_settled_p1),
      .group_summary          (group_summary),
      .group_pass_summary     (group_pass_summary),
      .group_dirty_rows       (group_dirty_rows),
      .group_pass_dirty_rows  (group_pass_dirty_rows),
      .group_shared_rows      (group_shared_rows),
      .group_pass_shared_rows (group_pass_shared_rows)
  );

  // Pass vector. Any pass flushes shared frames, so a context pass also walks
  // every group that may hold one.
  assign scan_issue_start_groups = scope_slice_ctl.pass_all ? group_pass_dirty_rows
      : (group_pass_summary | group_pass_shared_rows);

  // Dirty-frame counters
  bth_slice_scan_count #(
      .NUM_CTX(NUM_CTX)
  ) u_count (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tag_scan_upd_valid    (tag_scan_upd_valid),
      .tag_scan_upd          (tag_scan_upd),
      .count_ctx_frames      (count_ctx_frames),
      .count_shared_frames   (count_shared_frames),
      .scan_stat_ctx_clean   (scan_stat_ctx_clean),
      .scan_stat_shared_clean(scan_stat_shared_clean)
  );

  // Pass walk and flush issue
  bth_slice_scan_issue u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .scope_scan_pass_start    (scope_slice_ctl.pass_start),
      .scope_scan_pass_ctx      (scope_slice_ctl.pass_ctx),
      .scope_scan_pass_all      (scope_slice_ctl.pass_all),
      .scan_issue_start_groups  (scan_issue_start_groups),
      .scan_issue_socket_bit    (cfg_socket_group_bit(cfg)),
      .issue_ram_read_valid_p0  (issue_ram_read_valid_p0),
      .issue_ram_read_group_p0  (issue_ram_read_group_p0),
      .issue_row_valid_p1       (issue_row_valid_p1),
      .issue_row_group_p1       (issue_row_group_p1),
      .issue_row_settled_p1     (issue_row_settled_p1),
      .ram_issue_leaf_row_p1    (read_leaf_row_p1),
      .ram_issue_owner_row_p1   (read_owner_row_p1),
      .scan_tag_flush_valid     (scan_tag_flush_valid),
      .scan_tag_flush           (scan_tag_flush),
      .scan_tag_flush_replaced  (scan_tag_flush_replaced),
      .tag_scan_replace_valid   (tag_scan_replace_valid),
      .tag_scan_replace_set     (tag_scan_replace_set),
      .tag_scan_replace_way     (tag_scan_replace_way),
      .tag_scan_flush_ready     (tag_scan_flush_ready),
      .tag_scan_flush_done_valid(tag_scan_flush_done_valid),
      .issue_outstanding        (issue_outstanding),
      .slice_scope_pass_done    (slice_scope_pass_done)
  );

  // Engine fields of the broadcast that the scan does not use, and the
  // vectors and counts that only the checkers read
  logic unused_scope_fields;
  logic unused_cfg_fields;
  logic unused_check_signals;
  assign unused_scope_fields = ^{scope_slice_ctl.scrub_share, scope_slice_ctl.epoch, scope_slice_ctl.epoch_shared,
                                 scope_slice_ctl.gen_bump, scope_slice_ctl.scrub_due,
                                 scope_slice_ctl.scrub_urgent};
  assign unused_cfg_fields = ^{cfg.scrub_share, cfg.host_base, cfg.host_limit, cfg.split_page, cfg.timeout};
  assign unused_check_signals = ^{group_summary, group_dirty_rows, group_shared_rows,
                                  count_ctx_frames, count_shared_frames, issue_outstanding};

endmodule
