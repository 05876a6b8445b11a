// Rules of the dirty bitmap and release scan, checked against a shadow of the
// frame states built from the updates
module bth_slice_scan_chk
  import bth_pkg::*;
#(
    parameter int unsigned NUM_CTX = BUILD_CTX,
    // Cycles that a store mark may trail the update that dirties its frame
    parameter int unsigned MARK_LAG = 2,
    localparam int unsigned OWNER_W = 1 + CTX_W,
    localparam int unsigned OWNER_ROW_W = FRAMES_PER_GROUP * OWNER_W,
    localparam int unsigned COUNT_W = $clog2(FRAMES + 1)
) (
    input logic                                              clk,
    input logic                                              rst_n,
    // Ports
    input logic                                              tag_scan_upd_valid,
    input dirty_upd_t                                        tag_scan_upd,
    input logic                                              tag_scan_mark_valid,
    input summary_mark_t                                     tag_scan_mark,
    input logic                                              tag_scan_replace_valid,
    input set_t                                              tag_scan_replace_set,
    input way_t                                              tag_scan_replace_way,
    input logic                                              scan_tag_flush_valid,
    input flush_op_t                                         scan_tag_flush,
    input logic                                              scan_tag_flush_replaced,
    input logic                                              tag_scan_flush_ready,
    input logic                                              tag_scan_flush_done_valid,
    input scope_slice_t                                      scope_slice_ctl,
    input logic                                              slice_scope_pass_done,
    input ctx_vec_t                                          scan_stat_ctx_clean,
    input logic                                              scan_stat_shared_clean,
    input logic                                              scan_init_done,
    // Row reads, with the write still in flight forwarded
    input logic                                              issue_ram_read_valid_p0,
    input group_t                                            issue_ram_read_group_p0,
    input logic                                              issue_row_valid_p1,
    input group_t                                            issue_row_group_p1,
    input logic          [FRAMES_PER_GROUP-1:0]              read_leaf_row_p1,
    input logic          [     OWNER_ROW_W-1:0]              read_owner_row_p1,
    // Internal state
    input logic          [         NUM_CTX-1:0][ GROUPS-1:0] group_summary,
    input logic          [          GROUPS-1:0]              group_dirty_rows,
    input logic          [          GROUPS-1:0]              group_shared_rows,
    input logic          [         NUM_CTX-1:0][COUNT_W-1:0] count_ctx_frames,
    input logic          [         COUNT_W-1:0]              count_shared_frames,
    input logic          [         COUNT_W-1:0]              issue_outstanding
);

  localparam int unsigned INIT_W = $clog2(GROUPS + 2);
  localparam ctx_vec_t BUILD_CTX_MASK = ctx_vec_t'((64'(1) << NUM_CTX) - 64'(1));

  typedef struct packed {
    logic shared;
    ctx_t owner;
  } owner_entry_t;

  typedef owner_entry_t [FRAMES_PER_GROUP-1:0] owner_row_t;

  // Shadow frame state
  logic          [FRAMES_PER_GROUP-1:0]             shadow_leaf_q          [ GROUPS];
  owner_row_t                                       shadow_owner_q         [ GROUPS];
  logic          [FRAMES_PER_GROUP-1:0]             owned_q                [MAX_CTX] [GROUPS];
  logic          [FRAMES_PER_GROUP-1:0]             shared_q               [ GROUPS];
  logic          [         COUNT_W-1:0]             ctx_frames_q           [MAX_CTX];
  logic          [         COUNT_W-1:0]             shared_frames_q;

  // Update decode
  group_t                                           upd_group;
  logic          [FRAME_IN_GROUP_W-1:0]             upd_frame;
  logic                                             upd_old_dirty;
  owner_entry_t                                     upd_old_entry;
  logic                                             upd_old_owned;
  logic                                             upd_new_owned;
  logic                                             upd_same_owned;
  logic                                             upd_old_shared;
  logic                                             upd_new_shared;

  // Row read
  logic          [FRAMES_PER_GROUP-1:0]             expected_leaf_q;
  owner_row_t                                       expected_owner_q;
  owner_row_t                                       read_owner_p1;
  logic          [FRAMES_PER_GROUP-1:0]             read_qualified_p1;

  // Pass
  logic                                             pass_open_q;
  ctx_vec_t                                         pass_ctx_q;
  logic                                             pass_all_q;
  logic          [          GROUPS-1:0]             pass_expected_groups_q;
  logic          [          GROUPS-1:0]             pass_start_groups;
  logic          [          GROUPS-1:0]             groups_read_q;
  logic          [FRAMES_PER_GROUP-1:0]             qualified_q            [ GROUPS];
  logic          [FRAMES_PER_GROUP-1:0]             issued_q               [ GROUPS];
  logic          [FRAMES_PER_GROUP-1:0]             replaced_q             [ GROUPS];
  group_t                                           replace_group;
  logic          [FRAMES_PER_GROUP-1:0]             replace_bits;
  logic                                             flush_replace_now;
  logic          [FRAMES_PER_GROUP-1:0]             awaiting_q             [ GROUPS];
  logic                                             read_upd_hit_q;
  logic          [FRAME_IN_GROUP_W-1:0]             read_upd_frame_q;
  logic          [FRAMES_PER_GROUP-1:0]             read_fresh_p1;
  logic          [         COUNT_W-1:0]             flushes_open_q;
  logic                                             flush_fire;
  group_t                                           flush_group;
  logic          [FRAME_IN_GROUP_W-1:0]             flush_frame;

  // Summaries
  logic                                             mark_valid_q;
  summary_mark_t                                    mark_q;
  logic          [         NUM_CTX-1:0][GROUPS-1:0] summary_prev_q;
  logic          [         NUM_CTX-1:0]             summary_cleared_q;
  logic          [         NUM_CTX-1:0][GROUPS-1:0] uncovered;
  logic          [          GROUPS-1:0]             rows_uncovered;
  logic          [          GROUPS-1:0]             shared_uncovered;

  // Init
  logic          [          INIT_W-1:0]             init_cycles_q;

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic                                             checks_off;

  assign checks_off = !rst_n;

  // ---------------------------------------------------------------------------
  // Shadow frame state
  // ---------------------------------------------------------------------------
  assign upd_group = set_group(tag_scan_upd.set);
  assign upd_frame = frame_in_group(tag_scan_upd.set, tag_scan_upd.way);
  assign upd_old_dirty = shadow_leaf_q[upd_group][upd_frame];
  assign upd_old_entry = shadow_owner_q[upd_group][upd_frame];
  assign upd_old_owned = upd_old_dirty && !upd_old_entry.shared;
  assign upd_new_owned = tag_scan_upd.new_dirty && !tag_scan_upd.new_shared;
  assign upd_same_owned = upd_old_owned && upd_new_owned
      && (upd_old_entry.owner == tag_scan_upd.new_owner);
  assign upd_old_shared = upd_old_dirty && upd_old_entry.shared;
  assign upd_new_shared = tag_scan_upd.new_dirty && tag_scan_upd.new_shared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        shadow_leaf_q[group]  <= '0;
        shadow_owner_q[group] <= '0;
      end
    end else if (tag_scan_upd_valid) begin
      shadow_leaf_q[upd_group][upd_frame] <= tag_scan_upd.new_dirty;
      shadow_owner_q[upd_group][upd_frame] <= '{
          shared: tag_scan_upd.new_shared,
          owner: tag_scan_upd.new_owner
      };
    end
  end

  // Dirty unshared frames per context, as frame masks per group and as counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < MAX_CTX; ctx++) begin
        ctx_frames_q[ctx] <= '0;
        for (int group = 0; group < GROUPS; group++) begin
          owned_q[ctx][group] <= '0;
        end
      end
    end else if (tag_scan_upd_valid && !upd_same_owned) begin
      if (upd_old_owned && int'(upd_old_entry.owner) < NUM_CTX) begin
        owned_q[upd_old_entry.owner][upd_group][upd_frame] <= 1'b0;
        ctx_frames_q[upd_old_entry.owner] <= ctx_frames_q[upd_old_entry.owner] - 1'b1;
      end
      if (upd_new_owned && int'(tag_scan_upd.new_owner) < NUM_CTX) begin
        owned_q[tag_scan_upd.new_owner][upd_group][upd_frame] <= 1'b1;
        ctx_frames_q[tag_scan_upd.new_owner] <= ctx_frames_q[tag_scan_upd.new_owner] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        shared_q[group] <= '0;
      end
    end else if (tag_scan_upd_valid) begin
      shared_q[upd_group][upd_frame] <= upd_new_shared;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_frames_q <= '0;
    end else if (tag_scan_upd_valid && (upd_old_shared != upd_new_shared)) begin
      shared_frames_q <= upd_new_shared ? shared_frames_q + 1'b1 : shared_frames_q - 1'b1;
    end
  end

  // The old state an update reports is the state the last update left
  a_upd_old_dirty :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_upd_valid |-> tag_scan_upd.old_dirty == upd_old_dirty)
  else $error("update reports old dirty %0b, frame was %0b", tag_scan_upd.old_dirty, upd_old_dirty);

  a_upd_old_owner :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_upd_valid && upd_old_dirty |-> tag_scan_upd.old_owner == upd_old_entry.owner
          && tag_scan_upd.old_shared == upd_old_entry.shared)
  else $error("update reports an old owner that differs from the last update");

  a_upd_owner_range :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_upd_valid && tag_scan_upd.new_dirty |-> int'(tag_scan_upd.new_owner) < NUM_CTX)
  else $error("dirty frame owned by context %0d", tag_scan_upd.new_owner);

  // ---------------------------------------------------------------------------
  // Counters and clean flags
  // ---------------------------------------------------------------------------
  for (genvar ctx = 0; ctx < MAX_CTX; ctx++) begin : g_ctx
    if (ctx < NUM_CTX) begin : g_counted
      logic increment;
      logic decrement;

      assign increment = tag_scan_upd_valid && tag_scan_upd.new_dirty && !tag_scan_upd.new_shared
          && tag_scan_upd.new_owner == CTX_W'(ctx);
      assign decrement = tag_scan_upd_valid && tag_scan_upd.old_dirty && !tag_scan_upd.old_shared
          && tag_scan_upd.old_owner == CTX_W'(ctx);

      a_count_no_underflow :
      assert property (@(posedge clk) disable iff (checks_off)
          decrement && !increment |-> count_ctx_frames[ctx] != '0)
      else $error("context %0d dirty-frame count underflows", ctx);

      a_count_no_overflow :
      assert property (@(posedge clk) disable iff (checks_off)
          increment && !decrement |-> count_ctx_frames[ctx] != COUNT_W'(FRAMES))
      else $error("context %0d dirty-frame count overflows", ctx);

      a_count_matches :
      assert property (@(posedge clk) disable iff (checks_off)
          count_ctx_frames[ctx] == ctx_frames_q[ctx])
      else
        $error(
            "context %0d count %0d, shadow holds %0d", ctx, count_ctx_frames[ctx], ctx_frames_q[ctx]
        );

      a_clean_flag :
      assert property (@(posedge clk) disable iff (checks_off)
          scan_stat_ctx_clean[ctx] == (ctx_frames_q[ctx] == '0))
      else $error("context %0d clean flag wrong", ctx);
    end else begin : g_absent
      a_clean_absent :
      assert property (@(posedge clk) disable iff (checks_off) scan_stat_ctx_clean[ctx])
      else $error("context %0d of no build reported dirty", ctx);
    end
  end

  a_shared_count_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_upd_valid && tag_scan_upd.old_dirty && tag_scan_upd.old_shared
          && !(tag_scan_upd.new_dirty && tag_scan_upd.new_shared) |-> count_shared_frames != '0)
  else $error("shared dirty-frame count underflows");

  a_shared_count_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_upd_valid && tag_scan_upd.new_dirty && tag_scan_upd.new_shared
          && !(tag_scan_upd.old_dirty && tag_scan_upd.old_shared)
          |-> count_shared_frames != COUNT_W'(FRAMES))
  else $error("shared dirty-frame count overflows");

  a_shared_count_matches :
  assert property (@(posedge clk) disable iff (checks_off) count_shared_frames == shared_frames_q)
  else $error("shared count %0d, shadow holds %0d", count_shared_frames, shared_frames_q);

  a_shared_clean_flag :
  assert property (@(posedge clk) disable iff (checks_off)
      scan_stat_shared_clean == (shared_frames_q == '0))
  else $error("shared clean flag wrong");

  // ---------------------------------------------------------------------------
  // Row reads
  // ---------------------------------------------------------------------------
  // A read sees every update before its cycle and none of its own cycle
  always_ff @(posedge clk) begin
    if (issue_ram_read_valid_p0) begin
      expected_leaf_q  <= shadow_leaf_q[issue_ram_read_group_p0];
      expected_owner_q <= shadow_owner_q[issue_ram_read_group_p0];
    end
  end

  a_read_in_pass :
  assert property (@(posedge clk) disable iff (checks_off) issue_ram_read_valid_p0 |-> pass_open_q)
  else $error("row read outside a pass");

  a_row_follows_read :
  assert property (@(posedge clk) disable iff (checks_off) issue_row_valid_p1 == $past(
      issue_ram_read_valid_p0
  ) && (!issue_row_valid_p1 || issue_row_group_p1 == $past(
      issue_ram_read_group_p0
  )))
  else $error("row stage does not follow the read");

  a_leaf_row :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_row_valid_p1 |-> read_leaf_row_p1 == expected_leaf_q)
  else
    $error(
        "leaf row %0d reads %h, expected %h", issue_row_group_p1, read_leaf_row_p1, expected_leaf_q
    );

  a_owner_row :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_row_valid_p1 |-> read_owner_row_p1 == expected_owner_q)
  else $error("owner row %0d differs from the updates", issue_row_group_p1);

  a_group_read_once :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_row_valid_p1 |-> !groups_read_q[issue_row_group_p1])
  else $error("group %0d read twice in one pass", issue_row_group_p1);

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  assign read_owner_p1 = read_owner_row_p1;
  always_comb begin
    for (int frame = 0; frame < FRAMES_PER_GROUP; frame++) begin
      read_qualified_p1[frame] = read_leaf_row_p1[frame]
          && (pass_all_q || read_owner_p1[frame].shared || pass_ctx_q[read_owner_p1[frame].owner]);
    end
  end

  assign flush_fire  = scan_tag_flush_valid && tag_scan_flush_ready;
  assign flush_group = set_group(scan_tag_flush.set);
  assign flush_frame = frame_in_group(scan_tag_flush.set, scan_tag_flush.way);

  // Groups a pass must read, from the summaries and row vectors as they stand
  // with this cycle's mark and update in them
  always_comb begin
    pass_start_groups = '0;
    if (scope_slice_ctl.pass_all) begin
      pass_start_groups = group_dirty_rows;
      if (tag_scan_upd_valid && tag_scan_upd.new_dirty) begin
        pass_start_groups[upd_group] = 1'b1;
      end
    end else begin
      pass_start_groups = group_shared_rows;
      if (tag_scan_upd_valid && upd_new_shared) begin
        pass_start_groups[upd_group] = 1'b1;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (scope_slice_ctl.pass_ctx[ctx]) begin
          pass_start_groups = pass_start_groups | group_summary[ctx];
        end
      end
      if (tag_scan_mark_valid && int'(tag_scan_mark.ctx) < NUM_CTX
          && scope_slice_ctl.pass_ctx[tag_scan_mark.ctx]) begin
        pass_start_groups[tag_scan_mark.group] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open_q <= 1'b0;
      pass_ctx_q <= '0;
      pass_all_q <= 1'b0;
      pass_expected_groups_q <= '0;
    end else if (scope_slice_ctl.pass_start) begin
      pass_open_q <= 1'b1;
      pass_ctx_q <= scope_slice_ctl.pass_ctx;
      pass_all_q <= scope_slice_ctl.pass_all;
      pass_expected_groups_q <= pass_start_groups;
    end else if (slice_scope_pass_done) begin
      pass_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_read_q <= '0;
      for (int group = 0; group < GROUPS; group++) begin
        qualified_q[group] <= '0;
        issued_q[group] <= '0;
      end
    end else if (scope_slice_ctl.pass_start) begin
      groups_read_q <= '0;
      for (int group = 0; group < GROUPS; group++) begin
        qualified_q[group] <= '0;
        issued_q[group] <= '0;
      end
    end else begin
      if (issue_row_valid_p1) begin
        groups_read_q[issue_row_group_p1] <= 1'b1;
        qualified_q[issue_row_group_p1]   <= read_qualified_p1;
      end
      if (flush_fire) begin
        issued_q[flush_group][flush_frame] <= 1'b1;
      end
    end
  end

  // Frames replaced after their row was read. A replacement heard in the
  // cycle a row arrives counts for that row, because the row was read in the
  // cycle before.
  assign replace_group = set_group(tag_scan_replace_set);
  assign replace_bits = tag_scan_replace_valid ? (FRAMES_PER_GROUP'(1) << frame_in_group(
      tag_scan_replace_set, tag_scan_replace_way
  )) : '0;
  assign flush_replace_now = tag_scan_replace_valid && tag_scan_replace_set == scan_tag_flush.set
      && tag_scan_replace_way == scan_tag_flush.way;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        replaced_q[group] <= '0;
      end
    end else if (scope_slice_ctl.pass_start) begin
      for (int group = 0; group < GROUPS; group++) begin
        replaced_q[group] <= '0;
      end
    end else begin
      if (issue_row_valid_p1) begin
        replaced_q[issue_row_group_p1] <= (replace_group == issue_row_group_p1) ? replace_bits : '0;
      end
      if (tag_scan_replace_valid && !(issue_row_valid_p1 && replace_group == issue_row_group_p1))
          begin
        replaced_q[replace_group] <= replaced_q[replace_group] | replace_bits;
      end
    end
  end

  // Frames that a row read found in the pass and that no update has touched
  // since. Only these may be missing from the vectors once their group is
  // read, because their flush operations are still to come.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_upd_hit_q   <= 1'b0;
      read_upd_frame_q <= '0;
    end else begin
      read_upd_hit_q   <= issue_ram_read_valid_p0 && tag_scan_upd_valid
          && upd_group == issue_ram_read_group_p0;
      read_upd_frame_q <= upd_frame;
    end
  end

  assign read_fresh_p1 = read_qualified_p1
      & ~(read_upd_hit_q ? (FRAMES_PER_GROUP'(1) << read_upd_frame_q) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        awaiting_q[group] <= '0;
      end
    end else if (scope_slice_ctl.pass_start) begin
      for (int group = 0; group < GROUPS; group++) begin
        awaiting_q[group] <= '0;
      end
    end else begin
      if (issue_row_valid_p1) begin
        awaiting_q[issue_row_group_p1] <= read_fresh_p1;
      end
      if (tag_scan_upd_valid) begin
        awaiting_q[upd_group][upd_frame] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushes_open_q <= '0;
    end else if (flush_fire != tag_scan_flush_done_valid) begin
      flushes_open_q <= flush_fire ? flushes_open_q + 1'b1 : flushes_open_q - 1'b1;
    end
  end

  // The next pass may start in the cycle that reports the last one done
  a_pass_start_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      scope_slice_ctl.pass_start |-> !pass_open_q || slice_scope_pass_done)
  else $error("pass start while a pass runs");

  a_pass_ctx_range :
  assert property (@(posedge clk) disable iff (checks_off)
      scope_slice_ctl.pass_start |-> (scope_slice_ctl.pass_ctx & ~BUILD_CTX_MASK) == '0)
  else $error("pass names a context of no build");

  a_pass_done_once :
  assert property (@(posedge clk) disable iff (checks_off) slice_scope_pass_done |-> pass_open_q)
  else $error("pass done without a pass");

  a_pass_done_drained :
  assert property (@(posedge clk) disable iff (checks_off)
      slice_scope_pass_done |-> flushes_open_q == '0)
  else $error("pass done with %0d flush operations open", flushes_open_q);

  a_pass_done_groups :
  assert property (@(posedge clk) disable iff (checks_off)
      slice_scope_pass_done |-> groups_read_q == pass_expected_groups_q)
  else $error("pass read groups %h, expected %h", groups_read_q, pass_expected_groups_q);

  a_flush_in_pass :
  assert property (@(posedge clk) disable iff (checks_off) scan_tag_flush_valid |-> pass_open_q)
  else $error("flush operation outside a pass");

  a_flush_pass_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      scan_tag_flush_valid |-> scan_tag_flush.pass_ctx == pass_ctx_q
          && scan_tag_flush.pass_all == pass_all_q)
  else $error("flush operation carries the wrong pass");

  a_flush_read_dirty :
  assert property (@(posedge clk) disable iff (checks_off)
      flush_fire |-> qualified_q[flush_group][flush_frame])
  else $error("flush of frame %0d.%0d, not read dirty in this pass", flush_group, flush_frame);

  a_flush_once :
  assert property (@(posedge clk) disable iff (checks_off)
      flush_fire |-> !issued_q[flush_group][flush_frame])
  else $error("second flush of frame %0d.%0d in one pass", flush_group, flush_frame);

  // A flush operation leaving after its frame was replaced is marked, and
  // only such a one
  a_flush_replaced_marked :
  assert property (@(posedge clk) disable iff (checks_off)
      flush_fire && (replaced_q[flush_group][flush_frame] || flush_replace_now)
      |-> scan_tag_flush_replaced)
  else $error("flush of frame %0d.%0d after its replacement, not marked", flush_group, flush_frame);

  a_flush_marked_replaced :
  assert property (@(posedge clk) disable iff (checks_off)
      flush_fire && scan_tag_flush_replaced
      |-> replaced_q[flush_group][flush_frame] || flush_replace_now)
  else
    $error("flush of frame %0d.%0d marked replaced, with no replacement", flush_group, flush_frame);

  a_flush_done_issued :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_flush_done_valid |-> flushes_open_q != '0)
  else $error("flush done without an open flush operation");

  a_outstanding_matches :
  assert property (@(posedge clk) disable iff (checks_off) issue_outstanding == flushes_open_q)
  else $error("outstanding count %0d, expected %0d", issue_outstanding, flushes_open_q);

  // Every flush operation the pass read is issued before the pass ends
  a_pass_done_issued :
  assert property (@(posedge clk) disable iff (checks_off) slice_scope_pass_done |-> issued_all())
  else $error("pass done with a read frame never issued");

  function automatic logic issued_all();
    logic all_issued = 1'b1;
    for (int group = 0; group < GROUPS; group++) begin
      all_issued &= (qualified_q[group] & ~issued_q[group] & ~replaced_q[group]) == '0;
    end
    return all_issued;
  endfunction

  bth_handshake_chk #(
      .WIDTH($bits(flush_op_t))
  ) u_flush_handshake_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (scan_tag_flush_valid),
      .ready  (tag_scan_flush_ready),
      .payload(scan_tag_flush)
  );

  // ---------------------------------------------------------------------------
  // Summaries
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_q <= '0;
      summary_prev_q <= '0;
      summary_cleared_q <= '0;
    end else begin
      mark_valid_q <= tag_scan_mark_valid;
      mark_q <= tag_scan_mark;
      summary_prev_q <= group_summary;
      summary_cleared_q <= scope_slice_ctl.pass_start ? scope_slice_ctl.pass_ctx[NUM_CTX-1:0] : '0;
    end
  end

  a_mark_range :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_mark_valid |-> int'(tag_scan_mark.ctx) < NUM_CTX)
  else $error("mark for context %0d", tag_scan_mark.ctx);

  a_mark_sets_summary :
  assert property (@(posedge clk) disable iff (checks_off)
      mark_valid_q && int'(mark_q.ctx) < NUM_CTX |-> group_summary[mark_q.ctx][mark_q.group])
  else $error("mark of context %0d group %0d not in the summary", mark_q.ctx, mark_q.group);

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_summary
    logic [GROUPS-1:0] marked;

    assign marked = (mark_valid_q && mark_q.ctx == CTX_W'(ctx)) ? (GROUPS'(1) << mark_q.group) : '0;

    a_summary_set_by_mark :
    assert property (@(posedge clk) disable iff (checks_off)
        (group_summary[ctx] & ~summary_prev_q[ctx] & ~marked) == '0)
    else $error("summary %0d gained a group without a mark", ctx);

    a_summary_kept :
    assert property (@(posedge clk) disable iff (checks_off)
        !summary_cleared_q[ctx] |-> (summary_prev_q[ctx] & ~group_summary[ctx]) == '0)
    else $error("summary %0d lost a group outside a pass start", ctx);

    a_summary_cleared :
    assert property (@(posedge clk) disable iff (checks_off)
        summary_cleared_q[ctx] |-> (group_summary[ctx] & ~marked) == '0)
    else $error("summary %0d not cleared at its pass start", ctx);

  end

  // Every dirty frame is covered by the vectors of the next pass. A frame of a
  // context in the running pass may instead be in the pass snapshot, in a
  // group the scan has not read yet, or be awaiting its flush operation.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [FRAMES_PER_GROUP-1:0] exempt_read;
      logic [FRAMES_PER_GROUP-1:0] exempt_pass;

      exempt_read = (pass_open_q && groups_read_q[group]) ? awaiting_q[group] : '0;
      exempt_pass = '0;
      if (pass_open_q && pass_expected_groups_q[group]) begin
        exempt_pass = groups_read_q[group] ? awaiting_q[group] : '1;
      end

      rows_uncovered[group] = !group_dirty_rows[group]
          && (shadow_leaf_q[group] & ~exempt_read) != '0;
      shared_uncovered[group] = !group_shared_rows[group] && (shared_q[group] & ~exempt_read) != '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        uncovered[ctx][group] = !group_summary[ctx][group] && (owned_q[ctx][group]
            & ~((pass_all_q || pass_ctx_q[ctx]) ? exempt_pass : '0)) != '0;
      end
    end
  end

  a_dirty_rows_cover :
  assert property (@(posedge clk) disable iff (checks_off) scan_init_done |-> rows_uncovered == '0)
  else $error("a row with a dirty frame is missing from the dirty-row vector");

  a_shared_rows_cover :
  assert property (@(posedge clk) disable iff (checks_off)
      scan_init_done |-> shared_uncovered == '0)
  else $error("a row with a dirty shared frame is missing from the shared-row vector");

  if (MARK_LAG == 0) begin : g_no_lag
    a_summary_covers_dirty :
    assert property (@(posedge clk) disable iff (checks_off) uncovered == '0)
    else $error("dirty frame of a context in a group missing from its summary");
  end else begin : g_lag
    logic [NUM_CTX-1:0][GROUPS-1:0] uncovered_history_q[MARK_LAG];
    logic [NUM_CTX-1:0][GROUPS-1:0] uncovered_too_long;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int age = 0; age < MARK_LAG; age++) begin
          uncovered_history_q[age] <= '0;
        end
      end else begin
        uncovered_history_q[0] <= uncovered;
        for (int age = 1; age < MARK_LAG; age++) begin
          uncovered_history_q[age] <= uncovered_history_q[age-1];
        end
      end
    end

    always_comb begin
      uncovered_too_long = uncovered;
      for (int age = 0; age < MARK_LAG; age++) begin
        uncovered_too_long &= uncovered_history_q[age];
      end
    end

    a_summary_covers_dirty :
    assert property (@(posedge clk) disable iff (checks_off) uncovered_too_long == '0)
    else $error("dirty frame of a context in a group missing from its summary");
  end

  // ---------------------------------------------------------------------------
  // Init walk
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cycles_q <= '0;
    end else if (!scan_init_done && init_cycles_q != '1) begin
      init_cycles_q <= init_cycles_q + 1'b1;
    end
  end

  a_init_time :
  assert property (@(posedge clk) disable iff (checks_off)
      !scan_init_done |-> init_cycles_q <= INIT_W'(GROUPS))
  else $error("init walk longer than %0d cycles", GROUPS);

  a_init_done_held :
  assert property (@(posedge clk) disable iff (checks_off) scan_init_done |=> scan_init_done)
  else $error("init done dropped");

  a_quiet_during_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !scan_init_done |-> !tag_scan_upd_valid && !tag_scan_mark_valid
          && !scope_slice_ctl.pass_start && !scan_tag_flush_valid && !tag_scan_flush_done_valid)
  else $error("traffic before the init walk is done");

  logic unused_scope_fields;
  assign unused_scope_fields = ^{scope_slice_ctl.scrub_share, scope_slice_ctl.epoch, scope_slice_ctl.epoch_shared,
                                 scope_slice_ctl.gen_bump, scope_slice_ctl.scrub_due,
                                 scope_slice_ctl.scrub_urgent};


  // Cover points, passes and flushes
  c_pass_all :
  cover property (@(posedge clk) disable iff (checks_off)
      scope_slice_ctl.pass_start && scope_slice_ctl.pass_all);
  c_flush_stalled :
  cover property (@(posedge clk) disable iff (checks_off)
      scan_tag_flush_valid && !tag_scan_flush_ready);

endmodule

bind bth_slice_scan bth_slice_scan_chk #(
    .NUM_CTX(NUM_CTX)
) u_bth_slice_scan_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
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
    .scan_init_done           (scan_init_done),
    .issue_ram_read_valid_p0  (issue_ram_read_valid_p0),
    .issue_ram_read_group_p0  (issue_ram_read_group_p0),
    .issue_row_valid_p1       (issue_row_valid_p1),
    .issue_row_group_p1       (issue_row_group_p1),
    .read_leaf_row_p1         (read_leaf_row_p1),
    .read_owner_row_p1        (read_owner_row_p1),
    .group_summary            (group_summary),
    .group_dirty_rows         (group_dirty_rows),
    .group_shared_rows        (group_shared_rows),
    .count_ctx_frames         (count_ctx_frames),
    .count_shared_frames      (count_shared_frames),
    .issue_outstanding        (issue_outstanding)
);
