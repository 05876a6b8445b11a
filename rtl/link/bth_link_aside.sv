// Requests of one slice and link pair that stand aside for the same-line rule.
// A head that must wait, and every later head of a line hash that has
// requests aside, is written in order into a 32-row queue in register-file
// macros, and the queue's own head is sent or discarded once its line is free.
// A four-slot line table keeps the hashes aside and their counts, and the
// aside head is checked against the write trackers like a slice queue head.
// The far-atomic fence travels with the position of the atomic that follows
// its marked writeback.
module bth_link_aside
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int ROWS = ASIDE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Tick count and its expiry map
    input stamp_t                  issue_aside_stamp,
    input logic   [2**STAMP_W-1:0] issue_aside_stamp_expired,
    input logic                    issue_aside_tick,

    // Slice queue head
    input  logic            issue_aside_head_valid,
    input  slice_link_req_t issue_aside_head,
    input  stamp_t          issue_aside_head_stamp,
    input  line_hash_t      issue_aside_head_hash,
    output logic            aside_issue_head_slot_hit,
    output logic            aside_issue_head_room,
    output logic            aside_issue_head_fenced,
    input  logic            issue_aside_head_moved,
    input  logic            issue_aside_head_left,

    // Aside head
    output logic            aside_issue_valid,
    output slice_link_req_t aside_issue_request,
    output stamp_t          aside_issue_stamp,
    output age_t            aside_issue_age_next,
    output logic            aside_issue_late,
    output logic            aside_issue_fenced,
    output logic            aside_issue_blocked,
    input  logic            issue_aside_sent,
    input  logic            issue_aside_discarded,

    // Write trackers
    input logic [ TRACKERS-1:0] issue_aside_match,
    input logic                 issue_aside_head_sent,
    input logic                 issue_aside_head_discarded,
    input logic [TRACKER_W-1:0] issue_aside_write_index,
    input logic [ TRACKERS-1:0] issue_aside_write_release,
    input logic [ TRACKERS-1:0] issue_aside_write_failed
);

  localparam int ENTRY_W = $clog2(ROWS + 1);

  typedef struct packed {
    logic [ASIDE_SLOT_W-1:0] slot;
    stamp_t                  stamp;
    slice_link_req_t         request;
  } aside_row_t;

  // Line table
  line_hash_t                    slot_hash_q          [ASIDE_SLOTS];
  logic       [     ENTRY_W-1:0] slot_entries_q       [ASIDE_SLOTS];
  logic       [ ASIDE_SLOTS-1:0] slot_live;
  logic       [ ASIDE_SLOTS-1:0] slot_head_match;
  logic       [ ASIDE_SLOTS-1:0] slot_free_pick;
  logic       [ ASIDE_SLOTS-1:0] slot_join;
  logic       [ASIDE_SLOT_W-1:0] join_index;
  logic       [ ASIDE_SLOTS-1:0] chain_live;
  logic                          slot_chain;
  logic                          slot_claim;

  // Queue
  logic                          queue_push_ready;
  logic                          aside_valid;
  aside_row_t                    aside_row;
  logic                          aside_left;
  logic       [ASIDE_SLOT_W-1:0] aside_slot;

  // Age of the aside head
  logic                          aside_seen_q;
  age_t                          aside_age_q;
  age_t                          aside_age;

  // Fences
  fence_t                        head_fence_q;
  fence_t                        aside_fence_q;
  fence_t                        slot_fence_q         [ASIDE_SLOTS];
  fence_t                        head_fence_watched;
  fence_t                        head_guard_fence;
  fence_t                        aside_guard_fence;
  logic                          head_guard;
  logic                          aside_guard;
  logic                          head_guard_left;
  logic                          aside_guard_left;
  logic                          atomic_follows_aside;

  // A fence follows its write until the write is acknowledged, and is marked
  // failed by any other answer or a timeout
  function automatic fence_t fence_watch(fence_t fence, logic [TRACKERS-1:0] release_vector,
                                         logic [TRACKERS-1:0] failed_vector);
    fence_t watched;
    watched = fence;
    if (fence.valid && !fence.failed) begin
      if (failed_vector[fence.tracker]) begin
        watched.failed = 1'b1;
      end else if (release_vector[fence.tracker]) begin
        watched.valid = 1'b0;
      end
    end
    return watched;
  endfunction

  // ---------------------------------------------------------------------------
  // Line table
  // ---------------------------------------------------------------------------
  always_comb begin
    slot_free_pick = '0;
    for (int slot = ASIDE_SLOTS - 1; slot >= 0; slot--) begin
      slot_live[slot] = slot_entries_q[slot] != '0;
      chain_live[slot] = slot_entries_q[slot] > ENTRY_W'(1);
      slot_head_match[slot] = slot_live[slot] && slot_hash_q[slot] == issue_aside_head_hash;
    end
    for (int slot = ASIDE_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_live[slot]) begin
        slot_free_pick       = '0;
        slot_free_pick[slot] = 1'b1;
      end
    end
  end

  assign aside_issue_head_slot_hit = slot_head_match != '0;
  // A head of a new hash claims a slot only while no hash has more than one
  // request aside. Behind a longer chain it would wait for that chain's
  // round trips as well as its own, so it waits at the head instead, for one
  // round trip at most when its own line frees.
  assign slot_chain = chain_live != '0;
  assign aside_issue_head_room = queue_push_ready
      && (aside_issue_head_slot_hit || (slot_free_pick != '0 && !slot_chain));
  assign slot_claim = issue_aside_head_moved && !aside_issue_head_slot_hit;
  assign slot_join = aside_issue_head_slot_hit ? slot_head_match : slot_free_pick;

  always_comb begin
    join_index = '0;
    for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
      if (slot_join[slot]) begin
        join_index = ASIDE_SLOT_W'(slot);
      end
    end
  end

  for (genvar slot = 0; slot < ASIDE_SLOTS; slot++) begin : g_slot
    logic claim_here;
    logic push_here;
    logic pop_here;

    assign claim_here = slot_claim && slot_free_pick[slot];
    assign push_here  = issue_aside_head_moved && slot_join[slot];
    assign pop_here   = aside_left && aside_slot == ASIDE_SLOT_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_entries_q[slot] <= '0;
      end else if (push_here != pop_here) begin
        slot_entries_q[slot] <= push_here ? slot_entries_q[slot] + ENTRY_W'(1)
            : slot_entries_q[slot] - ENTRY_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_hash_q[slot] <= '0;
      end else if (claim_here) begin
        slot_hash_q[slot] <= issue_aside_head_hash;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  assign aside_left = issue_aside_sent || issue_aside_discarded;

  bth_ram_queue #(
      .WIDTH($bits(aside_row_t)),
      .DEPTH(ROWS)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_aside_head_moved),
      .push_ready(queue_push_ready),
      .push_data ({join_index, issue_aside_head_stamp, issue_aside_head}),
      .pop_valid (aside_valid),
      .pop_ready (aside_left),
      .pop_data  (aside_row)
  );

  assign aside_slot = aside_row.slot;
  assign aside_issue_valid = aside_valid;
  assign aside_issue_request = aside_row.request;
  assign aside_issue_stamp = aside_row.stamp;
  assign aside_issue_blocked = issue_aside_match != '0;

  // The aside head is aged from its stamp in its first cycle, as a slice
  // queue head is, and from the held age afterwards
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_seen_q <= 1'b0;
    end else begin
      aside_seen_q <= aside_valid && !aside_left;
    end
  end

  assign aside_age = aside_seen_q ? aside_age_q : elapsed_age(issue_aside_stamp - aside_row.stamp);
  assign aside_issue_age_next = age_advance(aside_age, issue_aside_tick);
  assign aside_issue_late = aside_seen_q ? aside_age_q == AGE_EXPIRED
      : issue_aside_stamp_expired[aside_row.stamp];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_age_q <= AGE_NEW;
    end else if (aside_valid) begin
      aside_age_q <= aside_issue_age_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Far-atomic fences
  // ---------------------------------------------------------------------------
  // The slice pushes a marked writeback and its far atomic back to back, and
  // both are of one line, so the atomic is the next request to leave the
  // place its write left from. A write that leaves the slice head fences the
  // next head. One that leaves the aside head fences the next aside head when
  // its atomic is aside or stands aside in that cycle, and the slice head
  // otherwise. The head's fence moves into the slot its atomic claims.
  // Marked writes of two lines can leave the aside head and the slice head in
  // one cycle, one sent and the other discarded, so each fence takes the
  // status of its own write.
  assign head_guard = issue_aside_head.kind == LREQ_WRITE && issue_aside_head.atom_op != ATOM_NONE;
  assign aside_guard = aside_row.request.kind == LREQ_WRITE
      && aside_row.request.atom_op != ATOM_NONE;
  assign head_guard_left = (issue_aside_head_sent || issue_aside_head_discarded) && head_guard;
  assign aside_guard_left = aside_left && aside_guard;
  assign atomic_follows_aside = slot_entries_q[aside_slot] > ENTRY_W'(1)
      || (issue_aside_head_moved && slot_join[aside_slot]);
  assign head_guard_fence = '{
          valid: 1'b1,
          failed: head_guard_left ? issue_aside_head_discarded : issue_aside_discarded,
          tracker: issue_aside_write_index
      };
  assign aside_guard_fence = '{
          valid: 1'b1,
          failed: issue_aside_discarded,
          tracker: issue_aside_write_index
      };
  assign head_fence_watched = fence_watch(
      head_fence_q, issue_aside_write_release, issue_aside_write_failed
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_fence_q <= '0;
    end else if (head_guard_left || (aside_guard_left && !atomic_follows_aside)) begin
      head_fence_q <= head_guard_fence;
    end else if (issue_aside_head_left) begin
      head_fence_q <= '0;
    end else begin
      head_fence_q <= head_fence_watched;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_fence_q <= '0;
    end else if (aside_guard_left && atomic_follows_aside) begin
      aside_fence_q <= aside_guard_fence;
    end else if (aside_left) begin
      aside_fence_q <= '0;
    end else begin
      aside_fence_q <=
          fence_watch(aside_fence_q, issue_aside_write_release, issue_aside_write_failed);
    end
  end

  for (genvar slot = 0; slot < ASIDE_SLOTS; slot++) begin : g_slot_fence
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_fence_q[slot] <= '0;
      end else if (slot_claim && slot_free_pick[slot]) begin
        slot_fence_q[slot] <= head_fence_watched;
      end else if (aside_left && aside_slot == ASIDE_SLOT_W'(slot)) begin
        slot_fence_q[slot] <= '0;
      end else begin
        slot_fence_q[slot] <=
            fence_watch(slot_fence_q[slot], issue_aside_write_release, issue_aside_write_failed);
      end
    end
  end

  assign aside_issue_head_fenced = issue_aside_head_valid && issue_aside_head.kind == LREQ_ATOMIC
      && head_fence_q.valid && head_fence_q.failed;
  assign aside_issue_fenced = aside_valid && aside_row.request.kind == LREQ_ATOMIC
      && ((aside_fence_q.valid && aside_fence_q.failed)
      || (slot_fence_q[aside_slot].valid && slot_fence_q[aside_slot].failed));

endmodule
