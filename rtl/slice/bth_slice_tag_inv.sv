// Range walk of one slice. A line check becomes one tag-pipeline operation
// (none when the line is outside the range), a set check eight, one per way.
// A check that finds its frame pinned by an MSHR waits in the revisit queue
// and is issued again once that MSHR has let the frame go. The range is held
// here for the compare stage, so a new range is taken only when the walk of
// the old one is over.
module bth_slice_tag_inv
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             init_done,
    // Range-walk operations
    input  logic             scope_slice_inv_valid,
    input  inv_op_t          scope_slice_inv,
    output logic             slice_scope_inv_ready,
    // Checks into the arbitration stage
    output logic             inv_issue_valid,
    output inv_check_t       inv_issue,
    input  logic             inv_issue_ready,
    output line_addr_t       inv_base,
    output line_addr_t       inv_limit,
    input  logic       [1:0] pipe_inv_inflight,
    // Revisits from the commit stage
    input  logic             revisit_push_valid,
    input  inv_check_t       revisit_push,
    input  mshr_id_t         revisit_push_mshr,
    output mshr_id_t         probe_index,
    input  logic             probe_valid,
    input  set_t             probe_set,
    input  way_t             probe_way,
    output logic             inv_idle
);

  typedef struct packed {
    inv_check_t check;
    mshr_id_t   mshr;
  } revisit_t;

  line_addr_t                       base_q;
  line_addr_t                       limit_q;
  logic                             walk_valid_q;
  inv_check_t                       walk_q;
  revisit_t   [  REVISIT_DEPTH-1:0] revisit_q;
  logic       [REVISIT_COUNT_W-1:0] revisit_count_q;

  logic                             same_range;
  logic                             drained;
  logic                             accept;
  logic                             line_in_range;
  logic                             room;
  logic                             revisit_ready;
  logic                             issue_revisit;
  logic                             issue_walk;
  logic                             revisit_pop;
  revisit_t                         revisit_head;
  line_addr_t                       accept_line;

  // Acceptance
  assign same_range = scope_slice_inv.base == base_q && scope_slice_inv.limit == limit_q;
  assign drained = revisit_count_q == '0 && pipe_inv_inflight == '0;
  assign slice_scope_inv_ready = init_done && !walk_valid_q && (same_range || drained);
  assign accept = scope_slice_inv_valid && slice_scope_inv_ready;
  assign line_in_range = scope_slice_inv.line_addr >= scope_slice_inv.base
      && scope_slice_inv.line_addr <= scope_slice_inv.limit;
  assign accept_line = scope_slice_inv.by_set ? line_from_tag(
      '0, scope_slice_inv.line_addr[SET_W-1:0]
  ) : scope_slice_inv.line_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q  <= '0;
      limit_q <= '0;
    end else if (accept) begin
      base_q  <= scope_slice_inv.base;
      limit_q <= scope_slice_inv.limit;
    end
  end

  assign inv_base = base_q;
  assign inv_limit = limit_q;

  // Issue: a ready revisit first, then the walk. Every check in flight may
  // come back, so it needs a revisit slot.
  assign revisit_head = revisit_q[0];
  assign probe_index = revisit_head.mshr;
  assign revisit_ready = revisit_count_q != '0 && !(probe_valid && probe_set == line_set(
      revisit_head.check.line_addr
  ) && probe_way == revisit_head.check.way);
  assign room = (REVISIT_COUNT_W + 1)'(revisit_count_q) + (REVISIT_COUNT_W + 1)'(pipe_inv_inflight)
      < (REVISIT_COUNT_W + 1)'(REVISIT_DEPTH);

  assign inv_issue_valid = revisit_ready || (walk_valid_q && room);
  assign inv_issue = revisit_ready ? revisit_head.check : walk_q;
  assign issue_revisit = inv_issue_ready && revisit_ready;
  assign issue_walk = inv_issue_ready && !revisit_ready;
  assign revisit_pop = issue_revisit;

  // Walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      walk_q       <= '0;
    end else if (accept) begin
      walk_valid_q     <= scope_slice_inv.by_set || line_in_range;
      walk_q.by_set    <= scope_slice_inv.by_set;
      walk_q.line_addr <= accept_line;
      walk_q.way       <= '0;
    end else if (issue_walk) begin
      walk_valid_q <= walk_q.by_set && walk_q.way != way_t'(WAYS - 1);
      walk_q.way   <= walk_q.way + WAY_W'(1);
    end
  end

  // Revisit queue, shifting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revisit_count_q <= '0;
      revisit_q       <= '0;
    end else begin
      logic [REVISIT_COUNT_W-1:0] count;
      count = revisit_count_q;
      if (revisit_pop) begin
        for (int index = 0; index < REVISIT_DEPTH - 1; index++) begin
          revisit_q[index] <= revisit_q[index+1];
        end
        count = count - REVISIT_COUNT_W'(1);
      end
      if (revisit_push_valid) begin
        revisit_q[count] <= '{check: revisit_push, mshr: revisit_push_mshr};
        count = count + REVISIT_COUNT_W'(1);
      end
      revisit_count_q <= count;
    end
  end

  assign inv_idle = !walk_valid_q && revisit_count_q == '0 && pipe_inv_inflight == '0;

endmodule
