// Release pass walk of one slice. The pass vector is loaded at pass start in
// visiting order, and each cycle a find-first picks its first pending group, so
// clean groups cost no cycle. Groups are visited with the group bit that
// selects the home socket varying fastest, so that the writebacks alternate
// between the links group by group. The group is read from the leaf bitmap and
// owner plane, its dirty frames that belong to the pass are kept as a frame
// mask, and the masks are drained one flush operation per cycle. Three row
// slots (the row being drained and a two-entry queue) cover the one-cycle read,
// so groups follow each other without a bubble when the tag pipeline takes
// every flush. The operations leave through a two-entry buffer, so the tag
// pipeline's ready, which arrives late in the cycle, never steers the row
// slots. A frame that takes a new line after its row was read is dropped from
// the row slots, or marked as replaced once its flush operation has left them.
module bth_slice_scan_issue
  import bth_pkg::*;
#(
    localparam int unsigned OWNER_W = 1 + CTX_W,
    localparam int unsigned OWNER_ROW_W = FRAMES_PER_GROUP * OWNER_W,
    localparam int unsigned OUTSTANDING_W = $clog2(FRAMES + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Pass start
    input  logic                              scope_scan_pass_start,
    input  ctx_vec_t                          scope_scan_pass_ctx,
    input  logic                              scope_scan_pass_all,
    input  logic       [          GROUPS-1:0] scan_issue_start_groups,
    input  group_bit_t                        scan_issue_socket_bit,
    // Row reads
    output logic                              issue_ram_read_valid_p0,
    output group_t                            issue_ram_read_group_p0,
    output logic                              issue_row_valid_p1,
    output group_t                            issue_row_group_p1,
    output logic                              issue_row_settled_p1,
    input  logic       [FRAMES_PER_GROUP-1:0] ram_issue_leaf_row_p1,
    input  logic       [     OWNER_ROW_W-1:0] ram_issue_owner_row_p1,
    // Flush operations
    output logic                              scan_tag_flush_valid,
    output flush_op_t                         scan_tag_flush,
    output logic                              scan_tag_flush_replaced,
    input  logic                              tag_scan_flush_ready,
    input  logic                              tag_scan_flush_done_valid,
    output logic       [   OUTSTANDING_W-1:0] issue_outstanding,
    // Frame replacements
    input  logic                              tag_scan_replace_valid,
    input  set_t                              tag_scan_replace_set,
    input  way_t                              tag_scan_replace_way,
    // Pass end
    output logic                              slice_scope_pass_done
);

  localparam int unsigned ROW_SLOTS = 3;
  localparam int unsigned QUEUE_DEPTH = ROW_SLOTS - 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SLOT_COUNT_W = $clog2(ROW_SLOTS + 2);
  localparam int unsigned FLUSH_DEPTH = 2;

  typedef struct packed {
    logic shared;
    ctx_t owner;
  } owner_entry_t;

  typedef struct packed {
    group_t                      group;
    logic [FRAMES_PER_GROUP-1:0] frames;
  } row_t;

  typedef struct packed {
    set_t set;
    way_t way;
  } flush_frame_t;

  typedef struct packed {
    flush_frame_t frame;
    logic         replaced;
  } flush_entry_t;

  // Pass registers
  logic                                pass_active_q;
  ctx_vec_t                            pass_ctx_q;
  logic                                pass_all_q;
  group_bit_t                          pass_socket_bit_q;
  logic         [          GROUPS-1:0] pass_order_start;
  logic         [          GROUPS-1:0] pass_groups_q;

  // Pick and read
  group_t                              pick_index_p0;
  group_t                              pick_group_p0;
  logic                                pick_found_p0;
  logic         [    SLOT_COUNT_W-1:0] slots_used_p0;
  logic                                read_launch_p0;

  // Row stage
  logic                                row_valid_q;
  group_t                              row_group_q;
  owner_entry_t [FRAMES_PER_GROUP-1:0] row_owner_p1;
  logic         [FRAMES_PER_GROUP-1:0] row_frames_p1;
  logic                                row_live_p1;
  row_t                                row_entry_p1;

  // Replacement
  group_t                              replace_group;
  logic         [FRAMES_PER_GROUP-1:0] replace_frame_bits;
  logic         [FRAMES_PER_GROUP-1:0] row_kept_p1;

  // Row queue, head in slot 0
  logic                                queue_push_valid;
  logic                                queue_push_ready;
  logic                                queue_pop_valid;
  logic                                queue_pop_ready;
  row_t                                queue_pop_entry;
  logic         [   QUEUE_COUNT_W-1:0] queue_count;
  logic                                queue_empty;
  logic         [     QUEUE_DEPTH-1:0] queue_valid_q;
  row_t         [     QUEUE_DEPTH-1:0] queue_entry_q;
  logic         [     QUEUE_DEPTH-1:0] queue_valid_next;
  row_t         [     QUEUE_DEPTH-1:0] queue_entry_next;
  logic                                queue_load;

  // Issue stage
  logic                                current_valid_q;
  group_t                              current_group_q;
  logic         [FRAMES_PER_GROUP-1:0] current_frames_q;
  logic         [FRAME_IN_GROUP_W-1:0] current_frame_p2;
  logic                                current_found_p2;
  logic         [FRAMES_PER_GROUP-1:0] current_rest_p2;
  logic                                current_last_p2;
  logic                                issue_fire_p2;
  flush_frame_t                        issue_frame_p2;
  logic         [FRAMES_PER_GROUP-1:0] current_next_p2;
  logic                                current_free_p2;
  logic                                current_load_queue_p2;
  logic                                current_load_row_p2;

  // Flush buffer, head in slot 0
  logic                                buffer_push_valid;
  logic                                buffer_push_ready;
  flush_entry_t                        buffer_push_entry;
  logic                                buffer_valid;
  flush_entry_t                        buffer_head;
  logic                                buffer_empty;
  logic                                flush_fire;
  logic         [     FLUSH_DEPTH-1:0] buffer_valid_q;
  flush_entry_t [     FLUSH_DEPTH-1:0] buffer_entry_q;
  flush_entry_t [     FLUSH_DEPTH-1:0] buffer_marked;
  logic         [     FLUSH_DEPTH-1:0] buffer_valid_next;
  flush_entry_t [     FLUSH_DEPTH-1:0] buffer_entry_next;
  logic                                buffer_load;

  // Completion
  logic         [   OUTSTANDING_W-1:0] outstanding_q;
  logic                                scan_drained;
  logic                                pass_finish;
  logic                                pass_done_q;

  // Visiting order. Position i of the order holds the group whose socket bit
  // is i[0] and whose other bits are i[5:1], so rotating the group bits at and
  // below the socket bit right by one gives the position.
  function automatic group_t order_group(group_t index, group_bit_t socket_bit);
    group_t group;
    for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
      if (bit_index > int'(socket_bit)) group[bit_index] = index[bit_index];
      else if (bit_index == int'(socket_bit)) group[bit_index] = index[0];
      else if (bit_index + 1 < GROUP_W) group[bit_index] = index[bit_index+1];
      else group[bit_index] = index[0];
    end
    return group;
  endfunction

  always_comb begin
    for (int index = 0; index < GROUPS; index++) begin
      pass_order_start[index] =
          scan_issue_start_groups[order_group(GROUP_W'(index), scan_issue_socket_bit)];
    end
  end

  // Pass registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_ctx_q        <= '0;
      pass_all_q        <= 1'b0;
      pass_socket_bit_q <= '0;
    end else if (scope_scan_pass_start) begin
      pass_ctx_q        <= scope_scan_pass_ctx;
      pass_all_q        <= scope_scan_pass_all;
      pass_socket_bit_q <= scan_issue_socket_bit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q <= 1'b0;
    end else if (scope_scan_pass_start || pass_finish) begin
      pass_active_q <= scope_scan_pass_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_groups_q <= '0;
    end else if (scope_scan_pass_start) begin
      pass_groups_q <= pass_order_start;
    end else if (read_launch_p0) begin
      pass_groups_q <= pass_groups_q & ~(GROUPS'(1) << pick_index_p0);
    end
  end

  // Pick the first pending group in visiting order
  bth_ffs #(
      .N(GROUPS)
  ) u_group_ffs (
      .vector(pass_groups_q),
      .index (pick_index_p0),
      .found (pick_found_p0)
  );

  assign pick_group_p0 = order_group(pick_index_p0, pass_socket_bit_q);

  // A read is launched only when a row slot is sure to be free for its data,
  // counting the read still in flight, so the queue never refuses a row
  assign slots_used_p0 = SLOT_COUNT_W'(current_valid_q) + SLOT_COUNT_W'(queue_count)
      + SLOT_COUNT_W'(row_valid_q);
  assign read_launch_p0 = pick_found_p0 && (slots_used_p0 < SLOT_COUNT_W'(ROW_SLOTS));
  assign issue_ram_read_valid_p0 = read_launch_p0;
  assign issue_ram_read_group_p0 = pick_group_p0;

  // Row stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= read_launch_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_group_q <= '0;
    end else if (read_launch_p0) begin
      row_group_q <= pick_group_p0;
    end
  end

  assign issue_row_valid_p1 = row_valid_q;
  assign issue_row_group_p1 = row_group_q;
  assign row_owner_p1 = ram_issue_owner_row_p1;

  // Frames of the pass in the row
  always_comb begin
    for (int frame = 0; frame < FRAMES_PER_GROUP; frame++) begin
      row_frames_p1[frame] = ram_issue_leaf_row_p1[frame]
          && (pass_all_q || row_owner_p1[frame].shared || pass_ctx_q[row_owner_p1[frame].owner]);
    end
  end

  // A replacement reported now was missed by every row read up to the last
  // cycle, so its frame leaves the rows read by then. Rows read from now on
  // see the new line's dirty state.
  assign replace_group = set_group(tag_scan_replace_set);
  assign replace_frame_bits = FRAMES_PER_GROUP'(1) << frame_in_group(
      tag_scan_replace_set, tag_scan_replace_way
  );

  function automatic logic [FRAMES_PER_GROUP-1:0] kept_frames(
      group_t group, logic [FRAMES_PER_GROUP-1:0] frames, logic replace_valid,
      group_t replace_group_in, logic [FRAMES_PER_GROUP-1:0] replace_bits);
    return (replace_valid && group == replace_group_in) ? (frames & ~replace_bits) : frames;
  endfunction

  function automatic logic replaced_frame(flush_frame_t frame, logic replace_valid,
                                          set_t replace_set, way_t replace_way);
    return replace_valid && frame.set == replace_set && frame.way == replace_way;
  endfunction

  assign row_kept_p1 = kept_frames(
      row_group_q, row_frames_p1, tag_scan_replace_valid, replace_group, replace_frame_bits
  );
  assign row_live_p1 = row_valid_q && (row_kept_p1 != '0);
  assign issue_row_settled_p1 = (ram_issue_leaf_row_p1 & ~row_frames_p1) == '0;
  assign row_entry_p1 = '{group: row_group_q, frames: row_kept_p1};

  // Row queue. A push is taken only while the queue has room before the pop,
  // as in the common FIFO, and an entry reaches the head the cycle after its
  // push.
  assign queue_push_ready = !queue_valid_q[QUEUE_DEPTH-1];
  assign queue_pop_valid = queue_valid_q[0];
  assign queue_empty = !queue_valid_q[0];
  assign queue_count = QUEUE_COUNT_W'(queue_valid_q[0]) + QUEUE_COUNT_W'(queue_valid_q[1]);
  assign queue_pop_entry = '{
          group: queue_entry_q[0].group,
          frames:
          kept_frames
          (
              queue_entry_q[0].group,
              queue_entry_q[0].frames,
              tag_scan_replace_valid,
              replace_group,
              replace_frame_bits
          )
      };

  always_comb begin
    queue_valid_next = queue_valid_q;
    queue_entry_next = queue_entry_q;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      queue_entry_next[slot].frames = kept_frames(
        queue_entry_q[slot].group,
        queue_entry_q[slot].frames,
        tag_scan_replace_valid,
        replace_group,
        replace_frame_bits
      );
    end
    if (queue_pop_valid && queue_pop_ready) begin
      queue_valid_next[0] = queue_valid_q[1];
      queue_entry_next[0] = queue_entry_next[1];
      queue_valid_next[1] = 1'b0;
    end
    if (queue_push_valid && queue_push_ready) begin
      if (!queue_valid_next[0]) begin
        queue_valid_next[0] = 1'b1;
        queue_entry_next[0] = row_entry_p1;
      end else begin
        queue_valid_next[1] = 1'b1;
        queue_entry_next[1] = row_entry_p1;
      end
    end
  end

  assign queue_load = (queue_pop_valid && queue_pop_ready) || (queue_push_valid && queue_push_ready)
      || tag_scan_replace_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_entry_q <= '0;
    end else if (queue_load) begin
      queue_entry_q <= queue_entry_next;
    end
  end

  // Issue stage. A row whose frames were all replaced leaves without an
  // operation.
  bth_ffs #(
      .N(FRAMES_PER_GROUP)
  ) u_frame_ffs (
      .vector(current_frames_q),
      .index (current_frame_p2),
      .found (current_found_p2)
  );

  // The picked frame is cleared through its decoded index, which is shallower
  // than the borrow chain of a 64-bit decrement
  assign current_rest_p2 = current_frames_q & ~(FRAMES_PER_GROUP'(1) << current_frame_p2);
  assign current_last_p2 = current_rest_p2 == '0;
  assign issue_fire_p2 = current_valid_q && current_found_p2 && buffer_push_ready;
  assign current_free_p2 = !current_valid_q || !current_found_p2
      || (issue_fire_p2 && current_last_p2);

  // The queue head goes first; a new row skips the queue only when it is empty
  assign current_load_queue_p2 = current_free_p2 && queue_pop_valid;
  assign current_load_row_p2 = current_free_p2 && !queue_pop_valid && row_live_p1;
  assign queue_pop_ready = current_free_p2;
  assign queue_push_valid = row_live_p1 && !current_load_row_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
    end else if (current_free_p2) begin
      current_valid_q <= queue_pop_valid || row_live_p1;
    end
  end

  assign current_next_p2 = kept_frames(
      current_group_q,
      issue_fire_p2 ? current_rest_p2 : current_frames_q,
      tag_scan_replace_valid,
      replace_group,
      replace_frame_bits
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_group_q  <= '0;
      current_frames_q <= '0;
    end else if (current_load_queue_p2) begin
      current_group_q  <= queue_pop_entry.group;
      current_frames_q <= queue_pop_entry.frames;
    end else if (current_load_row_p2) begin
      current_group_q  <= row_entry_p1.group;
      current_frames_q <= row_entry_p1.frames;
    end else if (issue_fire_p2 || tag_scan_replace_valid) begin
      current_frames_q <= current_next_p2;
    end
  end

  // Flush buffer. The issue stage sees only the room the buffer had at the
  // start of the cycle, and one entry in flow still passes one operation per
  // cycle. An entry is marked when its frame is replaced while it waits.
  assign issue_frame_p2 = '{
          set: {current_group_q, current_frame_p2[FRAME_IN_GROUP_W-1:WAY_W]},
          way: current_frame_p2[WAY_W-1:0]
      };

  assign buffer_push_valid = current_valid_q && current_found_p2;
  assign buffer_push_ready = !buffer_valid_q[FLUSH_DEPTH-1];
  assign buffer_push_entry = '{
          frame: issue_frame_p2,
          replaced:
          replaced_frame
          (
              issue_frame_p2, tag_scan_replace_valid, tag_scan_replace_set, tag_scan_replace_way
          )
      };
  assign buffer_valid = buffer_valid_q[0];
  assign buffer_empty = !buffer_valid_q[0];

  always_comb begin
    for (int slot = 0; slot < FLUSH_DEPTH; slot++) begin
      buffer_marked[slot] = buffer_entry_q[slot];
      buffer_marked[slot].replaced = buffer_entry_q[slot].replaced || replaced_frame(
        buffer_entry_q[slot].frame,
        tag_scan_replace_valid,
        tag_scan_replace_set,
        tag_scan_replace_way
      );
    end

    buffer_valid_next = buffer_valid_q;
    buffer_entry_next = buffer_marked;
    if (flush_fire) begin
      buffer_valid_next[0] = buffer_valid_q[1];
      buffer_entry_next[0] = buffer_marked[1];
      buffer_valid_next[1] = 1'b0;
    end
    if (buffer_push_valid && buffer_push_ready) begin
      if (!buffer_valid_next[0]) begin
        buffer_valid_next[0] = 1'b1;
        buffer_entry_next[0] = buffer_push_entry;
      end else begin
        buffer_valid_next[1] = 1'b1;
        buffer_entry_next[1] = buffer_push_entry;
      end
    end
  end

  assign buffer_head = buffer_marked[0];
  assign buffer_load = flush_fire || (buffer_push_valid && buffer_push_ready)
      || tag_scan_replace_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= '0;
    end else begin
      buffer_valid_q <= buffer_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_entry_q <= '0;
    end else if (buffer_load) begin
      buffer_entry_q <= buffer_entry_next;
    end
  end

  // Flush operation
  assign scan_tag_flush_valid = buffer_valid;
  assign scan_tag_flush = '{
          set: buffer_head.frame.set,
          way: buffer_head.frame.way,
          pass_ctx: pass_ctx_q,
          pass_all: pass_all_q
      };
  assign scan_tag_flush_replaced = buffer_head.replaced;
  assign flush_fire = buffer_valid && tag_scan_flush_ready;

  // Flush operations still in the tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (flush_fire != tag_scan_flush_done_valid) begin
      outstanding_q <= flush_fire ? outstanding_q + OUTSTANDING_W'(1)
          : outstanding_q - OUTSTANDING_W'(1);
    end
  end

  assign issue_outstanding = outstanding_q;

  // Pass end
  assign scan_drained = (pass_groups_q == '0) && !row_valid_q && !current_valid_q && queue_empty
      && buffer_empty && (outstanding_q == '0);
  assign pass_finish = pass_active_q && scan_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done_q <= 1'b0;
    end else begin
      pass_done_q <= pass_finish;
    end
  end

  assign slice_scope_pass_done = pass_done_q;


endmodule
