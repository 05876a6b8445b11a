// MSHR waiting lists: a secondary miss joins only a live MSHR of its own line
module bth_slice_join_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    // The checker takes whole structs and reads only the fields it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input logic       init_done,
    input logic       alloc_valid,
    input mshr_id_t   alloc_index,
    input set_t       alloc_set,
    input way_t       alloc_way,
    input logic       alloc_framed,
    input logic       release_valid,
    input mshr_id_t   release_index,
    input logic       commit_valid,
    input logic       commit_phase,
    input s3_cmd_t    commit_cmd,
    input tag_write_t commit_intended_write,
    input tag_write_t commit_tag_write,
    input tag_write_t fill_tag_write,
    input logic       fill_tag_grant,
    input logic       commit_alloc,
    input logic       commit_append,
    input mshr_id_t   commit_index,
    input line_addr_t commit_line
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic checks_off;
  logic frame_checks_off;

  assign checks_off = !rst_n;
  assign frame_checks_off = !rst_n || !init_done;

  // Line of each MSHR, taken when its allocation commits
  line_addr_t [MSHRS-1:0] line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (commit_alloc) begin
      line_q[commit_index] <= commit_line;
    end
  end

  a_join_own_line :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_append |-> line_q[commit_index] == commit_line)
  else
    $error("line %0h joins MSHR %0d of line %0h", commit_line, commit_index, line_q[commit_index]);

  // Live framed MSHRs and their frames, from the allocations and releases.
  // An allocation may take the MSHR released in the same cycle.
  logic [MSHRS-1:0] live_q;
  logic [MSHRS-1:0] framed_q;
  set_t [MSHRS-1:0] set_q;
  way_t [MSHRS-1:0] way_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (release_valid) begin
        live_q[release_index] <= 1'b0;
      end
      if (alloc_valid) begin
        live_q[alloc_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      framed_q[alloc_index] <= alloc_framed;
      set_q[alloc_index] <= alloc_set;
      way_q[alloc_index] <= alloc_way;
    end
  end

  // Tag rows as written through the port once the init walk has cleared them
  tag_row_t row_q[SETS];
  tag_write_t port_write;

  assign port_write = (fill_tag_write.enable && fill_tag_grant) ? fill_tag_write : commit_tag_write;

  always_ff @(posedge clk) begin
    if (!init_done) begin
      for (int set = 0; set < SETS; set++) begin
        row_q[set] <= '0;
      end
    end else if (port_write.enable) begin
      row_q[port_write.set] <= tag_row_apply(row_q[port_write.set], port_write);
    end
  end

  // The commit stage's view: its own write applied, whether or not it has
  // reached the port
  set_t       commit_set;
  logic       alloc_open;
  logic       frame_lost;
  logic       phase_row_differs;
  logic       append_kept;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t append_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign commit_set   = line_set(commit_line);
  assign alloc_open   = commit_valid && !commit_phase && commit_cmd.mshr_alloc;
  assign append_entry = row_way(row_q[commit_set], commit_cmd.way);
  assign append_kept  = append_entry.valid && append_entry.tag == line_tag(commit_line);

  // The commit stage's row with its write applied, for the MSHRs of its set
  tag_row_t commit_row;

  assign commit_row = tag_row_apply(row_q[commit_intended_write.set], commit_intended_write);

  always_comb begin
    tag_row_t   row;
    /* verilator lint_off UNUSEDSIGNAL */
    tag_entry_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    line_addr_t line;
    line_addr_t frame_line;

    frame_lost = 1'b0;
    for (int index = 0; index < MSHRS; index++) begin
      row = (commit_intended_write.enable && commit_intended_write.set == set_q[index]) ? commit_row
          : row_q[set_q[index]];
      entry = row_way(row, way_q[index]);
      frame_line = line_from_tag(entry.tag, set_q[index]);
      line = (alloc_open && commit_cmd.mshr == mshr_id_t'(index)) ? commit_line : line_q[index];
      if (live_q[index] && framed_q[index] && (!entry.valid || frame_line != line)) begin
        frame_lost = 1'b1;
      end
    end
  end

  always_comb begin
    tag_row_t   row;
    /* verilator lint_off UNUSEDSIGNAL */
    tag_entry_t old_entry;
    tag_entry_t new_entry;
    /* verilator lint_on UNUSEDSIGNAL */

    row = tag_row_apply(row_q[commit_set], commit_intended_write);
    phase_row_differs = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      old_entry = row_way(row_q[commit_set], way_t'(way));
      new_entry = row_way(row, way_t'(way));
      if (commit_phase && commit_intended_write.enable
          && (old_entry.valid != new_entry.valid || old_entry.tag != new_entry.tag)) begin
        phase_row_differs = 1'b1;
      end
    end
  end

  // Every live framed MSHR's way holds its line, counting the commit
  // stage's write, and an allocation not yet committed still owns its frame
  a_frame_holds_line :
  assert property (@(posedge clk) disable iff (frame_checks_off) !frame_lost)
  else $error("a live MSHR's frame does not hold its line");

  a_open_alloc_frame :
  assert property (@(posedge clk) disable iff (frame_checks_off)
      alloc_open && live_q[commit_cmd.mshr] |-> set_q[commit_cmd.mshr] == commit_set
      && way_q[commit_cmd.mshr] == commit_cmd.way
      && framed_q[commit_cmd.mshr] == commit_cmd.mshr_framed)
  else $error("MSHR %0d lost its frame before its allocation committed", commit_cmd.mshr);

  // A waiting append keeps its line in its way, and writes no tag
  a_append_frame_kept :
  assert property (@(posedge clk) disable iff (frame_checks_off)
      commit_valid && commit_cmd.mshr_append |-> append_kept && !commit_cmd.tag_write.enable
      && !commit_cmd.mshr_alloc)
  else $error("append of line %0h waits on a way that holds another line", commit_line);

  // The commit stage's write differs from the compare stage's only outside
  // the tag and valid bit. It is dropped only on a partial retry, and a
  // two-step command has written its tag in its first step.
  a_partial_keeps_tag :
  assert property (@(posedge clk) disable iff (frame_checks_off)
      commit_valid && commit_cmd.partial_check |-> commit_cmd.tag_write.field_mask.tag == '0
      && !commit_cmd.tag_write.field_mask.valid && commit_cmd.tag_write.clear_valid == '0
      && !commit_cmd.mshr_alloc)
  else $error("a partial check may drop a tag or valid write");

  a_two_step_alloc :
  assert property (@(posedge clk) disable iff (frame_checks_off)
      commit_valid && commit_cmd.writeback && commit_cmd.read_request |-> commit_cmd.mshr_alloc)
  else $error("a two-step command allocates no MSHR");

  a_phase_alloc :
  assert property (@(posedge clk) disable iff (frame_checks_off)
      commit_phase |-> commit_valid && commit_cmd.mshr_alloc)
  else $error("second step of a command that allocates no MSHR");

  a_commit_write_set :
  assert property (@(posedge clk) disable iff (frame_checks_off)
      commit_valid |-> commit_cmd.tag_write.set == commit_set)
  else $error("commit stage writes set %0d for set %0d", commit_cmd.tag_write.set, commit_set);

  a_phase_tag_written :
  assert property (@(posedge clk) disable iff (frame_checks_off) !phase_row_differs)
  else $error("second step of set %0d with its tag write not in the row", commit_set);

endmodule

bind bth_slice bth_slice_join_chk u_bth_slice_join_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (tag_init_done),
    .alloc_valid          (mshr_alloc_valid),
    .alloc_index          (mshr_alloc_index),
    .alloc_set            (mshr_alloc_set),
    .alloc_way            (mshr_alloc_way),
    .alloc_framed         (mshr_alloc_framed),
    .release_valid        (release_valid),
    .release_index        (release_index),
    .commit_valid         (commit_valid_s3),
    .commit_phase         (commit_phase_s3),
    .commit_cmd           (commit_cmd_s3),
    .commit_intended_write(commit_intended_write_s3),
    .commit_tag_write     (commit_tag_write_s3),
    .fill_tag_write       (fill_tag_write),
    .fill_tag_grant       (fill_tag_grant),
    .commit_alloc         (commit_alloc_s3),
    .commit_append        (commit_append_s3),
    .commit_index         (commit_index_s3),
    .commit_line          (commit_cmd_s3.op.line_addr)
);
