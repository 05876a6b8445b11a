// Group tracking of one slice: the per-context group summaries and two vectors
// of groups whose leaf row may hold a dirty frame, or a dirty shared frame. A
// summary bit is set by every store mark and cleared when a pass of its
// context starts. A row bit is set by every update that dirties a frame of the
// row and cleared when a pass reads the row and will flush every frame that
// the bit stands for, so both row vectors are supersets of the rows they name.
module bth_slice_scan_group
  import bth_pkg::*;
#(
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Updates from the tag pipeline
    input  logic                                    scan_group_upd_dirty,
    input  logic                                    scan_group_upd_shared,
    input  group_t                                  scan_group_upd_group,
    input  logic                                    tag_scan_mark_valid,
    input  summary_mark_t                           tag_scan_mark,
    // Pass start
    input  logic                                    scope_scan_pass_start,
    input  ctx_vec_t                                scope_scan_pass_ctx,
    // Row reads of the scan
    input  logic                                    issue_ram_read_valid_p0,
    input  group_t                                  issue_ram_read_group_p0,
    input  logic                                    issue_row_valid_p1,
    input  group_t                                  issue_row_group_p1,
    input  logic                                    issue_row_settled_p1,
    // Group vectors
    output logic          [NUM_CTX-1:0][GROUPS-1:0] group_summary,
    output logic          [ GROUPS-1:0]             group_pass_summary,
    output logic          [ GROUPS-1:0]             group_dirty_rows,
    output logic          [ GROUPS-1:0]             group_pass_dirty_rows,
    output logic          [ GROUPS-1:0]             group_shared_rows,
    output logic          [ GROUPS-1:0]             group_pass_shared_rows
);

  logic [NUM_CTX-1:0][GROUPS-1:0] summary_q;
  logic [NUM_CTX-1:0][GROUPS-1:0] pass_summary_by_ctx;
  logic [ GROUPS-1:0]             mark_group_bits;
  logic [ GROUPS-1:0]             read_group_bits_p1;
  logic                           read_hit_upd_p0;
  logic [ GROUPS-1:0]             upd_dirty_bits;
  logic [ GROUPS-1:0]             row_clear_bits;
  logic [ GROUPS-1:0]             dirty_rows_q;
  logic                           row_raced_q;
  logic [ GROUPS-1:0]             upd_shared_bits;
  logic [ GROUPS-1:0]             shared_clear_bits;
  logic [ GROUPS-1:0]             shared_rows_q;
  logic                           shared_raced_q;

  // Summaries
  assign mark_group_bits = GROUPS'(1) << tag_scan_mark.group;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_summary
    logic              mark_hit;
    logic              pass_clear;
    logic [GROUPS-1:0] mark_bits;

    assign mark_hit   = tag_scan_mark_valid && (tag_scan_mark.ctx == CTX_W'(ctx));
    assign mark_bits  = mark_hit ? mark_group_bits : '0;
    assign pass_clear = scope_scan_pass_start && scope_scan_pass_ctx[ctx];

    // A mark in the cycle of the clear keeps its bit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        summary_q[ctx] <= '0;
      end else if (mark_hit || pass_clear) begin
        summary_q[ctx] <= pass_clear ? mark_bits : (summary_q[ctx] | mark_bits);
      end
    end

    assign pass_summary_by_ctx[ctx] = scope_scan_pass_ctx[ctx] ? (summary_q[ctx] | mark_bits) : '0;
  end

  always_comb begin
    group_pass_summary = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      group_pass_summary = group_pass_summary | pass_summary_by_ctx[ctx];
    end
  end

  assign group_summary = summary_q;

  if (NUM_CTX < MAX_CTX) begin : g_unused_ctx
    logic unused_pass_ctx;
    assign unused_pass_ctx = ^scope_scan_pass_ctx[MAX_CTX-1:NUM_CTX];
  end

  // Row reads. An update in the cycle of a read is missing from the read data,
  // so that read may not clear the row bit the update sets.
  assign read_hit_upd_p0 = issue_ram_read_valid_p0
      && (scan_group_upd_group == issue_ram_read_group_p0);
  assign read_group_bits_p1 = issue_row_valid_p1 ? (GROUPS'(1) << issue_row_group_p1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_raced_q    <= 1'b0;
      shared_raced_q <= 1'b0;
    end else begin
      row_raced_q    <= read_hit_upd_p0 && scan_group_upd_dirty;
      shared_raced_q <= read_hit_upd_p0 && scan_group_upd_shared;
    end
  end

  // Dirty rows, cleared by a read whose dirty frames all belong to the pass
  assign upd_dirty_bits = scan_group_upd_dirty ? (GROUPS'(1) << scan_group_upd_group) : '0;
  assign row_clear_bits = (issue_row_settled_p1 && !row_raced_q) ? read_group_bits_p1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_rows_q <= '0;
    end else if ((upd_dirty_bits | row_clear_bits) != '0) begin
      dirty_rows_q <= (dirty_rows_q & ~row_clear_bits) | upd_dirty_bits;
    end
  end

  assign group_dirty_rows = dirty_rows_q;
  assign group_pass_dirty_rows = dirty_rows_q | upd_dirty_bits;

  // Shared rows, cleared by every read because every pass flushes shared frames
  assign upd_shared_bits = scan_group_upd_shared ? (GROUPS'(1) << scan_group_upd_group) : '0;
  assign shared_clear_bits = shared_raced_q ? '0 : read_group_bits_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_rows_q <= '0;
    end else if ((upd_shared_bits | shared_clear_bits) != '0) begin
      shared_rows_q <= (shared_rows_q & ~shared_clear_bits) | upd_shared_bits;
    end
  end

  assign group_shared_rows = shared_rows_q;
  assign group_pass_shared_rows = shared_rows_q | upd_shared_bits;

endmodule
