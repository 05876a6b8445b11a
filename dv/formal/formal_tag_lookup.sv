// bth_slice_tag_lookup: a secondary miss joins only the MSHR that pins its
// own line's frame, a new pin takes an unpinned way and writes the line's
// tag there, and no command changes the tag or valid bit of a pinned way
module formal_tag_lookup
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input slice_op_t             op_s2,
    input tag_row_t              tag_view_s2,
    input gen_t                  gen,
    input logic       [WAYS-1:0] cam_pinned_s2,
    input logic       [WAYS-1:0] cam_pending_s2,
    input mshr_id_t   [WAYS-1:0] cam_index_s2,
    input logic                  mshr_free_found,
    input mshr_id_t              mshr_free_index,
    input line_addr_t            inv_base,
    input line_addr_t            inv_limit,
    input logic                  flush_replaced_s2
);

  s3_cmd_t    cmd_s2;
  tag_row_t   write_data;
  tag_row_t   write_mask;
  tag_row_t   next_row;
  tag_entry_t old_entry;
  tag_entry_t new_entry;
  tag_entry_t way_entry;
  tag_t       op_tag;

  bth_slice_tag_lookup u_lookup (
      .op_s2            (op_s2),
      .tag_view_s2      (tag_view_s2),
      .gen              (gen),
      .cam_pinned_s2    (cam_pinned_s2),
      .cam_pending_s2   (cam_pending_s2),
      .cam_index_s2     (cam_index_s2),
      .mshr_free_found  (mshr_free_found),
      .mshr_free_index  (mshr_free_index),
      .inv_base         (inv_base),
      .inv_limit        (inv_limit),
      .flush_replaced_s2(flush_replaced_s2),
      .cmd_s2           (cmd_s2)
  );

  // The MSHR table marks a way pending only while an MSHR pins it, and
  // leaves one way of a set unpinned
  always_comb begin
    assume ((cam_pending_s2 & ~cam_pinned_s2) == '0);
    assume (cam_pinned_s2 != '1);
  end

  // Row after the command's tag write
  assign write_data = tag_write_data(cmd_s2.tag_write);
  assign write_mask = tag_write_mask(cmd_s2.tag_write);
  assign next_row = cmd_s2.tag_write.enable
      ? ((tag_view_s2 & ~write_mask) | (write_data & write_mask)) : tag_view_s2;
  assign op_tag = line_tag(op_s2.line_addr);
  assign way_entry = row_way(tag_view_s2, cmd_s2.way);
  assign new_entry = row_way(next_row, cmd_s2.way);

  always_comb begin
    // Pinned ways keep their tag and valid bit
    for (int way = 0; way < WAYS; way++) begin
      old_entry = row_way(tag_view_s2, way_t'(way));
      if (cam_pinned_s2[way]) begin
        assert (row_way(next_row, way_t'(way)).tag == old_entry.tag);
        assert (row_way(next_row, way_t'(way)).valid == old_entry.valid);
      end
    end

    // A join goes to the pending MSHR of the way that holds the line
    if (cmd_s2.mshr_append) begin
      assert (op_s2.kind == OP_LOAD || op_s2.kind == OP_ATOMIC);
      assert (way_entry.valid && way_entry.tag == op_tag);
      assert (cam_pending_s2[cmd_s2.way] && cmd_s2.mshr == cam_index_s2[cmd_s2.way]);
      assert (!cmd_s2.mshr_alloc && !cmd_s2.tag_write.enable);
    end

    // A new pin takes an unpinned way, leaves one way unpinned, and holds the
    // line's tag there once the write is done
    if (cmd_s2.mshr_alloc && cmd_s2.mshr_framed) begin
      assert (!cam_pinned_s2[cmd_s2.way]);
      assert ((cam_pinned_s2 | way_bit(cmd_s2.way)) != '1);
      assert (cmd_s2.mshr == mshr_free_index && mshr_free_found);
      assert (new_entry.valid && new_entry.tag == op_tag);
    end
  end

endmodule
