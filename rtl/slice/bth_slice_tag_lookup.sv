// Compare stage of the tag pipeline. From the set's tags (with every write in
// flight already applied) and the MSHR CAM view of the set, it decides what
// the operation does: hit, allocate, fetch, wait on an MSHR, write back,
// invalidate or retry. It is purely combinational; the pipeline registers the
// command into the commit stage.
module bth_slice_tag_lookup
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  slice_op_t             op_s2,
    input  tag_row_t              tag_view_s2,
    input  gen_t                  gen,
    input  logic       [WAYS-1:0] cam_pinned_s2,
    input  logic       [WAYS-1:0] cam_pending_s2,
    input  mshr_id_t   [WAYS-1:0] cam_index_s2,
    input  logic                  mshr_free_found,
    input  mshr_id_t              mshr_free_index,
    input  line_addr_t            inv_base,
    input  line_addr_t            inv_limit,
    input  logic                  flush_replaced_s2,
    output s3_cmd_t               cmd_s2
);

  localparam int unsigned PIN_COUNT_W = $clog2(WAYS + 1);

  set_t                         set;
  tag_t                         tag;
  tag_entry_t [       WAYS-1:0] entries;
  plru_t                        plru;
  logic       [       WAYS-1:0] match;
  logic                         hit;
  way_t                         hit_way;
  tag_entry_t                   hit_entry;
  logic                         hit_current;
  logic                         hit_pinned;
  logic                         hit_pending;
  logic                         hit_poisoned;
  mshr_id_t                     hit_mshr;
  logic       [       WAYS-1:0] valid_ways;
  logic       [       WAYS-1:0] free_ways;
  logic       [       WAYS-1:0] stale_ways;
  logic       [       WAYS-1:0] dirty_ways;
  way_t                         victim_way;
  tag_entry_t                   victim_entry;
  logic                         victim_dirty;
  logic                         pin_room;
  logic       [PIN_COUNT_W-1:0] pinned_count;
  tag_entry_t                   fetch_entry;
  tag_entry_t                   alloc_load_entry;
  tag_entry_t                   alloc_store_entry;
  tag_entry_t                   store_entry;
  tag_entry_t                   inv_entry;
  s3_cmd_t                      base_cmd;
  s3_cmd_t                      wait_cmd;
  s3_cmd_t                      victim_cmd;
  s3_cmd_t                      fetch_cmd;
  line_addr_t                   inv_way_line;
  logic                         inv_target;
  way_t                         inv_way;

  // Set view
  assign set  = line_set(op_s2.line_addr);
  assign tag  = line_tag(op_s2.line_addr);
  assign plru = row_plru(tag_view_s2);

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      entries[way] = row_way(tag_view_s2, way_t'(way));
      valid_ways[way] = entries[way].valid;
      dirty_ways[way] = entries[way].valid && entries[way].dirty;
      stale_ways[way] = entries[way].valid && (entries[way].gen != gen);
      match[way] = entries[way].valid && (entries[way].tag == tag);
    end
  end

  // Hit
  assign hit = |match;
  assign hit_way = lowest_way(match);
  assign hit_entry = entries[hit_way];
  assign hit_current = hit_entry.full_valid && (hit_entry.gen == gen);
  assign hit_pinned = cam_pinned_s2[hit_way];
  assign hit_pending = cam_pending_s2[hit_way];
  assign hit_mshr = cam_index_s2[hit_way];

  // A poisoned line refuses while it is current or dirty. Once an acquire has
  // made it stale and it is clean, a load fetches it again like any stale line.
  assign hit_poisoned = hit && hit_entry.poison && (hit_current || hit_entry.dirty);

  // Victim: a free way first, then the tree among unpinned ways
  assign free_ways = ~valid_ways & ~cam_pinned_s2;
  assign victim_way = (free_ways != '0) ? lowest_way(free_ways) : plru_victim(plru, ~cam_pinned_s2);
  assign victim_entry = entries[victim_way];
  assign victim_dirty = victim_entry.valid && victim_entry.dirty;

  // A new pin must leave one way of the set unpinned
  always_comb begin
    pinned_count = '0;
    for (int way = 0; way < WAYS; way++) begin
      pinned_count = pinned_count + PIN_COUNT_W'(cam_pinned_s2[way]);
    end
  end

  assign pin_room = pinned_count < PIN_COUNT_W'(PINNED_MAX);

  // New tag entries
  always_comb begin
    fetch_entry = hit_entry;
    fetch_entry.full_valid = 1'b1;
    fetch_entry.gen = gen;
    fetch_entry.poison = 1'b0;

    alloc_load_entry = '0;
    alloc_load_entry.tag = tag;
    alloc_load_entry.valid = 1'b1;
    alloc_load_entry.full_valid = 1'b1;
    alloc_load_entry.gen = gen;

    alloc_store_entry = '0;
    alloc_store_entry.tag = tag;
    alloc_store_entry.valid = 1'b1;
    alloc_store_entry.gen = gen;
    alloc_store_entry.owner = op_s2.ctx;
    alloc_store_entry.dirty = 1'b1;

    // A second context storing to a dirty line makes it shared
    store_entry = hit_entry;
    store_entry.dirty = 1'b1;
    if (!hit_entry.dirty) begin
      store_entry.owner  = op_s2.ctx;
      store_entry.shared = 1'b0;
    end else if (hit_entry.owner != op_s2.ctx) begin
      store_entry.shared = 1'b1;
    end
  end

  // Range-walk target
  assign inv_way = op_s2.inv_by_set ? op_s2.way : hit_way;
  assign inv_entry = entries[inv_way];
  assign inv_way_line = line_from_tag(entries[op_s2.way].tag, set);
  assign inv_target = op_s2.inv_by_set
      ? (entries[op_s2.way].valid && (inv_way_line >= inv_base) && (inv_way_line <= inv_limit))
      : hit;

  logic unused_entry_fields;
  assign unused_entry_fields = ^{victim_entry.gen, victim_entry.full_valid, inv_entry.gen,
                                 inv_entry.full_valid, inv_entry.valid};

  // Fields every command starts from
  always_comb begin
    base_cmd = '0;
    base_cmd.op = op_s2;
    base_cmd.status = RSP_OK;
    base_cmd.tag_write.set = set;
    base_cmd.tag_write.plru = plru;
  end

  // Wait in the retry queue for the release of the frame's MSHR
  always_comb begin
    wait_cmd = base_cmd;
    wait_cmd.way = hit_way;
    wait_cmd.mshr = hit_mshr;
    wait_cmd.retry = 1'b1;
    wait_cmd.retry_wait_release = 1'b1;
  end

  // Take the victim for a new line, writing it back first if dirty
  always_comb begin
    victim_cmd = base_cmd;
    victim_cmd.way = victim_way;
    victim_cmd.replace = 1'b1;
    victim_cmd.data_read = victim_dirty;
    victim_cmd.writeback = victim_dirty;
    victim_cmd.writeback_line = line_from_tag(victim_entry.tag, set);
    victim_cmd.poison = victim_entry.poison;
    victim_cmd.acct_shared = victim_entry.shared;
    victim_cmd.acct_ctx = victim_entry.owner;
    victim_cmd.old_dirty = victim_dirty;
    victim_cmd.old_owner = victim_entry.owner;
    victim_cmd.old_shared = victim_entry.shared;
    victim_cmd.tag_write.enable = 1'b1;
    victim_cmd.tag_write.way_enable = way_bit(victim_way);
    victim_cmd.tag_write.field_mask = FIELD_ALL;
    victim_cmd.tag_write.plru_enable = 1'b1;
    victim_cmd.tag_write.plru = plru_touch(plru, victim_way);
  end

  // Fetch of a load or device atomic that found no usable frame. A pinned
  // frame waits for its MSHR. Otherwise, with an MSHR and a pin to spare, it
  // fetches into the frame on a hit, and the dirty bytes become the keep
  // mask, or into a victim on a miss. A fetch into the frame clears its
  // poison bit, which a poisoned fill sets again.
  always_comb begin
    if (hit && hit_pinned) begin
      fetch_cmd = wait_cmd;
    end else if (!mshr_free_found || !pin_room) begin
      fetch_cmd = base_cmd;
      fetch_cmd.retry = 1'b1;
      fetch_cmd.retry_wait_mshr = !mshr_free_found;
    end else begin
      if (hit) begin
        fetch_cmd = base_cmd;
        fetch_cmd.way = hit_way;
        fetch_cmd.data_read = hit_entry.dirty;
        fetch_cmd.keep_from_mask = hit_entry.dirty;
        fetch_cmd.tag_write.enable = 1'b1;
        fetch_cmd.tag_write.way_enable = way_bit(hit_way);
        fetch_cmd.tag_write.entry = fetch_entry;
        fetch_cmd.tag_write.field_mask = FIELD_FETCH;
        fetch_cmd.tag_write.plru_enable = 1'b1;
        fetch_cmd.tag_write.plru = plru_touch(plru, hit_way);
      end else begin
        fetch_cmd = victim_cmd;
        fetch_cmd.tag_write.entry = alloc_load_entry;
      end
      fetch_cmd.mshr_alloc = 1'b1;
      fetch_cmd.mshr_framed = 1'b1;
      fetch_cmd.mshr = mshr_free_index;
      fetch_cmd.read_request = 1'b1;
      fetch_cmd.stamp_gen = 1'b1;
    end
  end

  // Decision
  always_comb begin
    cmd_s2 = base_cmd;

    case (op_s2.kind)
      OP_LOAD: begin
        if (hit && hit_pending && hit_entry.gen == gen) begin
          cmd_s2.way = hit_way;
          cmd_s2.mshr = hit_mshr;
          cmd_s2.mshr_append = 1'b1;
        end else if (hit && hit_pending) begin
          // The fetch predates the generation, so look up again after its fill
          cmd_s2 = wait_cmd;
        end else if (hit_poisoned) begin
          cmd_s2.way = hit_way;
          cmd_s2.respond = 1'b1;
          cmd_s2.status = RSP_SLVERR;
        end else if (hit && hit_current) begin
          cmd_s2.way = hit_way;
          cmd_s2.data_read = 1'b1;
          cmd_s2.respond = 1'b1;
          cmd_s2.respond_data = 1'b1;
          cmd_s2.tag_write.enable = 1'b1;
          cmd_s2.tag_write.plru_enable = 1'b1;
          cmd_s2.tag_write.plru = plru_touch(plru, hit_way);
        end else if (hit && hit_entry.dirty && !op_s2.force_fetch) begin
          cmd_s2.way = hit_way;
          cmd_s2.data_read = 1'b1;
          cmd_s2.partial_check = 1'b1;
          cmd_s2.respond_data = 1'b1;
        end else begin
          cmd_s2 = fetch_cmd;
          cmd_s2.alloc_waiter = fetch_cmd.mshr_alloc;
        end
      end

      OP_STORE: begin
        if (hit) begin
          cmd_s2.way = hit_way;
          cmd_s2.data_read = 1'b1;
          cmd_s2.old_dirty = hit_entry.dirty;
          cmd_s2.old_owner = hit_entry.owner;
          cmd_s2.old_shared = hit_entry.shared;
          cmd_s2.new_owner = store_entry.owner;
          cmd_s2.new_shared = store_entry.shared;
          cmd_s2.mshr_gather = hit_pinned;
          cmd_s2.mshr = hit_mshr;
          cmd_s2.tag_write.enable = 1'b1;
          cmd_s2.tag_write.way_enable = way_bit(hit_way);
          cmd_s2.tag_write.entry = store_entry;
          cmd_s2.tag_write.field_mask = FIELD_DIRTY_STATE;
          cmd_s2.tag_write.plru_enable = 1'b1;
          cmd_s2.tag_write.plru = plru_touch(plru, hit_way);
        end else begin
          cmd_s2 = victim_cmd;
          cmd_s2.new_owner = op_s2.ctx;
          cmd_s2.stamp_gen = 1'b1;
          cmd_s2.tag_write.entry = alloc_store_entry;
        end
        cmd_s2.respond = 1'b1;
        cmd_s2.data_write = 1'b1;
        cmd_s2.mark = 1'b1;
        cmd_s2.new_dirty = 1'b1;
      end

      OP_SYS_LOAD: begin
        if (hit && hit_pinned) begin
          cmd_s2 = wait_cmd;
        end else if (hit && hit_entry.dirty && hit_entry.poison) begin
          cmd_s2.way = hit_way;
          cmd_s2.respond = 1'b1;
          cmd_s2.status = RSP_SLVERR;
        end else if (!mshr_free_found || (hit && hit_entry.dirty && !pin_room)) begin
          cmd_s2.retry = 1'b1;
          cmd_s2.retry_wait_mshr = !mshr_free_found;
        end else begin
          // Pin a dirty frame so that its bytes can be merged over the home data
          cmd_s2.way = hit_way;
          cmd_s2.mshr_alloc = 1'b1;
          cmd_s2.mshr_sys = 1'b1;
          cmd_s2.alloc_waiter = 1'b1;
          cmd_s2.mshr_framed = hit && hit_entry.dirty;
          cmd_s2.mshr = mshr_free_index;
          cmd_s2.data_read = hit && hit_entry.dirty;
          cmd_s2.keep_from_mask = hit && hit_entry.dirty;
          cmd_s2.read_request = 1'b1;
        end
      end

      OP_SYS_STORE: begin
        cmd_s2.respond = 1'b1;
        cmd_s2.write_through = 1'b1;
        cmd_s2.acct_ctx = op_s2.ctx;
        if (hit) begin
          cmd_s2.way = hit_way;
          cmd_s2.data_read = 1'b1;
          cmd_s2.data_write = 1'b1;
          cmd_s2.sys_store_hit = 1'b1;
          cmd_s2.acct_shared = hit_entry.dirty
              && (hit_entry.shared || (hit_entry.owner != op_s2.ctx));
          cmd_s2.old_dirty = hit_entry.dirty;
          cmd_s2.old_owner = hit_entry.owner;
          cmd_s2.old_shared = hit_entry.shared;
          cmd_s2.new_owner = hit_entry.owner;
          cmd_s2.new_shared = hit_entry.shared;
          cmd_s2.mshr_gather = hit_pinned;
          cmd_s2.mshr = hit_mshr;
          cmd_s2.tag_write.enable = 1'b1;
          cmd_s2.tag_write.way_enable = way_bit(hit_way);
          cmd_s2.tag_write.entry = hit_entry;
          cmd_s2.tag_write.field_mask = FIELD_DIRTY_STATE;
        end
      end

      // A device-scope atomic runs on a current, full-valid frame, or on a
      // dirty frame whose operand bytes are dirty, with no fetch in flight.
      // Otherwise it fetches like a load, without joining a waiting list, and
      // replays from the retry queue once the MSHR is gone.
      OP_ATOMIC: begin
        if (op_s2.fill_failed) begin
          // The fetch it waited for was answered with an error or timed out
          cmd_s2.respond = 1'b1;
          cmd_s2.status  = RSP_SLVERR;
        end else if (hit && hit_pending) begin
          cmd_s2 = wait_cmd;
        end else if (hit_poisoned) begin
          cmd_s2.way = hit_way;
          cmd_s2.respond = 1'b1;
          cmd_s2.status = RSP_SLVERR;
        end else if (hit && (hit_current || (hit_entry.dirty && !op_s2.force_fetch && !hit_pinned)))
            begin
          // On a partly valid line the commit stage checks that the operand
          // bytes are dirty, and otherwise sends the atomic to fetch
          cmd_s2.way = hit_way;
          cmd_s2.data_read = 1'b1;
          cmd_s2.respond = hit_current;
          cmd_s2.partial_check = !hit_current;
          cmd_s2.respond_data = 1'b1;
          cmd_s2.atomic_perform = 1'b1;
          cmd_s2.mark = 1'b1;
          cmd_s2.new_dirty = 1'b1;
          cmd_s2.old_dirty = hit_entry.dirty;
          cmd_s2.old_owner = hit_entry.owner;
          cmd_s2.old_shared = hit_entry.shared;
          cmd_s2.new_owner = store_entry.owner;
          cmd_s2.new_shared = store_entry.shared;
          cmd_s2.tag_write.enable = 1'b1;
          cmd_s2.tag_write.way_enable = way_bit(hit_way);
          cmd_s2.tag_write.entry = store_entry;
          cmd_s2.tag_write.field_mask = FIELD_DIRTY_STATE;
          cmd_s2.tag_write.plru_enable = 1'b1;
          cmd_s2.tag_write.plru = plru_touch(plru, hit_way);
        end else begin
          // No waiting list: after its own fetch it waits in the retry queue
          // for that MSHR's release, as it does for a pinned frame
          cmd_s2 = fetch_cmd;
          cmd_s2.retry = 1'b1;
          cmd_s2.retry_wait_release = fetch_cmd.retry_wait_release || fetch_cmd.mshr_alloc;
        end
      end

      // Write back the dirty bytes of any context and drop the line in one
      // operation; the far atomic follows the write on the link
      OP_SYS_ATOMIC: begin
        if (hit && hit_pinned) begin
          cmd_s2 = wait_cmd;
        end else if (hit && hit_entry.dirty && hit_entry.poison) begin
          cmd_s2.way = hit_way;
          cmd_s2.respond = 1'b1;
          cmd_s2.status = RSP_SLVERR;
        end else if (!mshr_free_found) begin
          cmd_s2.retry = 1'b1;
          cmd_s2.retry_wait_mshr = 1'b1;
        end else begin
          cmd_s2.way = hit_way;
          cmd_s2.mshr_alloc = 1'b1;
          cmd_s2.mshr_sys = 1'b1;
          cmd_s2.alloc_waiter = 1'b1;
          cmd_s2.mshr = mshr_free_index;
          cmd_s2.read_request = 1'b1;
          if (hit) begin
            cmd_s2.data_read = hit_entry.dirty;
            cmd_s2.writeback = hit_entry.dirty;
            cmd_s2.writeback_line = op_s2.line_addr;
            cmd_s2.acct_shared = hit_entry.shared;
            cmd_s2.acct_ctx = hit_entry.owner;
            cmd_s2.old_dirty = hit_entry.dirty;
            cmd_s2.old_owner = hit_entry.owner;
            cmd_s2.old_shared = hit_entry.shared;
            cmd_s2.new_owner = hit_entry.owner;
            cmd_s2.tag_write.enable = 1'b1;
            cmd_s2.tag_write.way_enable = way_bit(hit_way);
            cmd_s2.tag_write.entry = '0;
            cmd_s2.tag_write.field_mask = FIELD_INVALIDATE;
          end
        end
      end

      OP_FLUSH: begin
        cmd_s2.way = op_s2.way;
        cmd_s2.flush_done = 1'b1;
        cmd_s2.from_pass = 1'b1;
        // A frame that took a new line after the scan read it is left alone,
        // because that line is not the one the scan found dirty
        if (!flush_replaced_s2 && dirty_ways[op_s2.way] && (op_s2.pass_all
            || entries[op_s2.way].shared || op_s2.pass_ctx[entries[op_s2.way].owner])) begin
          cmd_s2.data_read = 1'b1;
          cmd_s2.writeback = 1'b1;
          cmd_s2.writeback_line = line_from_tag(entries[op_s2.way].tag, set);
          cmd_s2.poison = entries[op_s2.way].poison;
          cmd_s2.acct_shared = entries[op_s2.way].shared;
          cmd_s2.acct_ctx = entries[op_s2.way].owner;
          cmd_s2.old_dirty = 1'b1;
          cmd_s2.old_owner = entries[op_s2.way].owner;
          cmd_s2.old_shared = entries[op_s2.way].shared;
          cmd_s2.new_owner = entries[op_s2.way].owner;
          cmd_s2.tag_write.enable = 1'b1;
          cmd_s2.tag_write.way_enable = way_bit(op_s2.way);
          cmd_s2.tag_write.entry = entries[op_s2.way];
          cmd_s2.tag_write.entry.dirty = 1'b0;
          cmd_s2.tag_write.entry.shared = 1'b0;
          cmd_s2.tag_write.field_mask = FIELD_DIRTY_STATE;
        end
      end

      OP_SCRUB: begin
        // Stale ways lose full-valid, and clean unpinned ones go away
        cmd_s2.tag_write.enable = 1'b1;
        cmd_s2.tag_write.clear_full = stale_ways;
        cmd_s2.tag_write.clear_valid = stale_ways & ~dirty_ways & ~cam_pinned_s2;
      end

      OP_INV: begin
        cmd_s2.way = inv_way;
        cmd_s2.from_inv = 1'b1;
        if (inv_target && cam_pinned_s2[inv_way]) begin
          cmd_s2.revisit = 1'b1;
          cmd_s2.mshr = cam_index_s2[inv_way];
        end else if (inv_target) begin
          cmd_s2.data_read = inv_entry.dirty;
          cmd_s2.writeback = inv_entry.dirty;
          cmd_s2.writeback_line = line_from_tag(inv_entry.tag, set);
          cmd_s2.poison = inv_entry.poison;
          cmd_s2.acct_shared = inv_entry.shared;
          cmd_s2.acct_ctx = inv_entry.owner;
          cmd_s2.old_dirty = inv_entry.dirty;
          cmd_s2.old_owner = inv_entry.owner;
          cmd_s2.old_shared = inv_entry.shared;
          cmd_s2.new_owner = inv_entry.owner;
          cmd_s2.tag_write.enable = 1'b1;
          cmd_s2.tag_write.way_enable = way_bit(inv_way);
          cmd_s2.tag_write.entry = '0;
          cmd_s2.tag_write.field_mask = FIELD_INVALIDATE;
        end
      end

      default: begin
      end
    endcase
  end

endmodule
