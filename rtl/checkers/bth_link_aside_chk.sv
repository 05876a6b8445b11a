// Aside queue of one slice and link pair: order, counts and fences. The
// checker keeps its own copy of every row standing aside.
module bth_link_aside_chk
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int ROWS = ASIDE_DEPTH,
    localparam int ENTRY_W = $clog2(ROWS + 1),
    localparam int ROW_W   = ASIDE_SLOT_W + STAMP_W + $bits(slice_link_req_t)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              issue_aside_head_valid,
    // Only the kind of a request and the valid and failed bits of a fence
    // are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_link_req_t                   issue_aside_head,
    input fence_t                            head_fence_q,
    input fence_t                            aside_fence_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input line_hash_t                        issue_aside_head_hash,
    input logic                              issue_aside_head_moved,
    input logic                              issue_aside_head_left,
    input logic                              issue_aside_head_sent,
    input logic                              issue_aside_head_discarded,
    input logic                              aside_issue_head_slot_hit,
    input logic                              issue_aside_sent,
    input logic                              issue_aside_discarded,
    input logic                              queue_push_ready,
    input logic                              aside_valid,
    input logic            [      ROW_W-1:0] aside_row,
    input logic            [      ROW_W-1:0] push_row,
    input logic            [ASIDE_SLOTS-1:0] slot_head_match,
    input logic            [ASIDE_SLOTS-1:0] slot_live,
    input line_hash_t                        slot_hash_q               [ASIDE_SLOTS],
    input logic            [    ENTRY_W-1:0] slot_entries_q            [ASIDE_SLOTS],
    input logic                              head_guard_left,
    input logic                              aside_guard_left,
    input logic                              atomic_follows_aside
);

  localparam int REQ_W = $bits(slice_link_req_t);

  logic checks_off;

  assign checks_off = !rst_n;

  // Shadow of the rows aside, in order
  logic            [       ROW_W-1:0] shadow_q         [ROWS];
  logic            [     ENTRY_W-1:0] shadow_count_q;
  logic            [     ENTRY_W-1:0] shadow_slot_count[ASIDE_SLOTS];
  logic                               aside_left;
  /* verilator lint_off UNUSEDSIGNAL */
  slice_link_req_t                    aside_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [ASIDE_SLOT_W-1:0] aside_slot;
  logic            [     ENTRY_W-1:0] slot_entries_sum;

  assign aside_left = issue_aside_sent || issue_aside_discarded;
  assign aside_request = slice_link_req_t'(aside_row[REQ_W-1:0]);
  assign aside_slot = aside_row[ROW_W-1-:ASIDE_SLOT_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + ENTRY_W'(issue_aside_head_moved) - ENTRY_W'(aside_left);
    end
  end

  always_ff @(posedge clk) begin
    if (aside_left) begin
      for (int index = 0; index < ROWS - 1; index++) begin
        shadow_q[index] <= shadow_q[index+1];
      end
    end
    if (issue_aside_head_moved) begin
      shadow_q[int'(shadow_count_q)-int'(aside_left)] <= push_row;
    end
  end

  always_comb begin
    slot_entries_sum = '0;
    for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
      shadow_slot_count[slot] = '0;
      slot_entries_sum = slot_entries_sum + slot_entries_q[slot];
    end
    for (int index = 0; index < ROWS; index++) begin
      if (index < int'(shadow_count_q)) begin
        shadow_slot_count[shadow_q[index][ROW_W-1-:ASIDE_SLOT_W]] += ENTRY_W'(1);
      end
    end
  end

  // A row of the slice head's line hash in the shadow
  function automatic logic hash_aside(line_hash_t hash);
    // Only the line address of a row is read
    /* verilator lint_off UNUSEDSIGNAL */
    slice_link_req_t row_request;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int index = 0; index < ROWS; index++) begin
      row_request = slice_link_req_t'(shadow_q[index][REQ_W-1:0]);
      if (index < int'(shadow_count_q) && line_hash(row_request.line_addr) == hash) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Nothing lost, duplicated or reordered
  a_aside_row_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      aside_valid |-> shadow_count_q != '0 && aside_row == shadow_q[0])
  else $error("aside head is not the oldest row that stood aside");

  a_aside_leaves_when_there :
  assert property (@(posedge clk) disable iff (checks_off)
      aside_left |-> aside_valid && !(issue_aside_sent && issue_aside_discarded))
  else $error("aside head leaves while not there, or two ways");

  a_aside_push_room :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_aside_head_moved |-> issue_aside_head_valid && queue_push_ready
      && shadow_count_q < ENTRY_W'(ROWS))
  else $error("request stands aside without room");

  a_aside_drains :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow_count_q != '0 && !aside_valid |=> aside_valid)
  else $error("aside rows stored but no aside head for two cycles");

  // Counts of the line table
  a_aside_count :
  assert property (@(posedge clk) disable iff (checks_off) slot_entries_sum == shadow_count_q)
  else $error("line slots count %0d aside, the queue holds %0d", slot_entries_sum, shadow_count_q);

  for (genvar slot = 0; slot < ASIDE_SLOTS; slot++) begin : g_slot
    a_slot_count :
    assert property (@(posedge clk) disable iff (checks_off)
        slot_entries_q[slot] == shadow_slot_count[slot])
    else
      $error(
          "line slot %0d counts %0d, the queue holds %0d of it",
          slot,
          slot_entries_q[slot],
          shadow_slot_count[slot]
      );
  end

  a_aside_row_hash :
  assert property (@(posedge clk) disable iff (checks_off)
      aside_valid |-> slot_live[aside_slot]
      && slot_hash_q[aside_slot] == line_hash(
      aside_request.line_addr
  ))
  else $error("aside head is not of its line slot's hash");

  // Same-line order at the slice head
  a_slot_match_one :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(slot_head_match))
  else $error("two line slots hold one hash");

  a_head_passes_no_row :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_aside_head_sent || issue_aside_head_discarded |-> !hash_aside(
      issue_aside_head_hash
  ))
  else $error("head of hash %h leaves while a request of its hash is aside", issue_aside_head_hash);

  a_head_follows_aside :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_aside_head_valid && aside_issue_head_slot_hit
      |-> !issue_aside_head_sent && !issue_aside_head_discarded)
  else $error("head of hash %h leaves past requests of its hash aside", issue_aside_head_hash);

  // Fences follow the atomic behind their write
  a_head_fence_atomic :
  assert property (@(posedge clk) disable iff (checks_off)
      head_fence_q.valid && issue_aside_head_left |-> issue_aside_head.kind == LREQ_ATOMIC)
  else $error("slice head fence taken by a request that is not a far atomic");

  a_aside_fence_atomic :
  assert property (@(posedge clk) disable iff (checks_off)
      aside_fence_q.valid && aside_left |-> aside_request.kind == LREQ_ATOMIC)
  else $error("aside fence taken by a request that is not a far atomic");

  a_head_fence_claims :
  assert property (@(posedge clk) disable iff (checks_off)
      head_fence_q.valid && issue_aside_head_moved |-> !aside_issue_head_slot_hit)
  else $error("fenced atomic joins a line slot instead of claiming one");

  // Each fence takes the status of its own write. Marked writes of two lines
  // may leave the slice head and the aside head in one cycle, and the aside
  // one's atomic is then aside behind it.
  a_head_fence_own_write :
  assert property (@(posedge clk) disable iff (checks_off)
      head_guard_left |=> head_fence_q.valid
      && head_fence_q.failed == $past(
      issue_aside_head_discarded
  ))
  else $error("slice head fence does not take its write's status");

  a_aside_fence_own_write :
  assert property (@(posedge clk) disable iff (checks_off)
      aside_guard_left && atomic_follows_aside |=> aside_fence_q.valid
      && aside_fence_q.failed == $past(
      issue_aside_discarded
  ))
  else $error("aside fence does not take its write's status");

  a_head_fence_from_aside :
  assert property (@(posedge clk) disable iff (checks_off)
      aside_guard_left && !atomic_follows_aside |=> head_fence_q.valid
      && head_fence_q.failed == $past(
      issue_aside_discarded
  ))
  else $error("slice head fence does not take the aside write's status");

  a_head_fenced_not_sent :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_aside_head_valid && issue_aside_head.kind == LREQ_ATOMIC && head_fence_q.valid
      && head_fence_q.failed |-> !issue_aside_head_sent)
  else $error("far atomic sent from the slice head after its writeback failed");

  a_aside_fenced_not_sent :
  assert property (@(posedge clk) disable iff (checks_off)
      aside_valid && aside_request.kind == LREQ_ATOMIC && aside_fence_q.valid
      && aside_fence_q.failed |-> !issue_aside_sent)
  else $error("far atomic sent from the aside head after its writeback failed");

  a_two_guards :
  assert property (@(posedge clk) disable iff (checks_off)
      head_guard_left && aside_guard_left |-> atomic_follows_aside)
  else $error("two marked writes leave with the aside one's atomic at the slice head");

  // A reset empties the queue, its line table and its fences. Rows from
  // before it stay in the register file, and the shadow, emptied by the same
  // reset, shows by the order checks above that none of them leaves.
  logic first_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle_q <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
    end
  end

  a_aside_empty_after_reset :
  assert property (@(posedge clk) disable iff (checks_off)
      first_cycle_q |-> !aside_valid && slot_live == '0 && !head_fence_q.valid
      && !aside_fence_q.valid)
  else $error("aside queue not empty in the first cycle after reset");

  // Cases the tests must reach
  c_aside_full :
  cover property (@(posedge clk) disable iff (checks_off)
      issue_aside_head_valid && !queue_push_ready);

  c_slots_full :
  cover property (@(posedge clk) disable iff (checks_off) slot_live == '1);

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (checks_off) issue_aside_head_moved && aside_left);

  c_aside_fence :
  cover property (@(posedge clk) disable iff (checks_off) aside_guard_left);

  c_two_guards :
  cover property (@(posedge clk) disable iff (checks_off) head_guard_left && aside_guard_left);

endmodule
