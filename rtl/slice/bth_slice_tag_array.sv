// Tag and pseudo-LRU array of one slice, one 375-bit row per set in a 1R1W
// macro written through the bit mask. It builds the compare stage's view of
// its set: the row read in the previous cycle, patched with the write that
// collided with that read, the write of the commit stage and the fill
// engine's write of this cycle. A held compare stage keeps the view in flops,
// with the write that reaches the RAM in the cycle it is held.
module bth_slice_tag_array
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // Read for the operation entering the compare stage
    input  logic       tag_read_enable_s1,
    input  set_t       tag_read_set_s1,
    // Compare stage
    input  logic       view_first_s2,
    input  logic       view_capture_s2,
    input  set_t       view_set_s2,
    input  tag_write_t commit_write_s3,
    input  tag_write_t commit_port_write_s3,
    input  tag_write_t fill_write,
    output tag_row_t   tag_view_s2,
    // The one write port
    input  tag_write_t tag_write
);

  tag_row_t   ram_read_data;
  tag_row_t   view_base;
  tag_row_t   view_captured;
  tag_row_t   capture_q;
  tag_write_t last_write_q;

  bth_ram_1r1w #(
      .DEPTH        (SETS),
      .WIDTH        (TAG_ROW_W),
      .FLOP_MAX_BITS(0)
  ) u_tag_ram (
      .clk          (clk),
      .read_enable  (tag_read_enable_s1),
      .read_address (tag_read_set_s1),
      .read_data    (ram_read_data),
      .write_enable (tag_write.enable),
      .write_address(tag_write.set),
      .write_data   (tag_write_data(tag_write)),
      .write_mask   (tag_write_mask(tag_write))
  );

  // Write that landed in the cycle of the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= '0;
    end else begin
      last_write_q <= tag_write;
    end
  end

  // View: base row, then the writes of this cycle in the order they reach the RAM
  always_comb begin
    if (view_first_s2) begin
      view_base = ram_read_data;
      if (last_write_q.enable && last_write_q.set == view_set_s2) begin
        view_base = tag_row_apply(view_base, last_write_q);
      end
    end else begin
      view_base = capture_q;
    end

    tag_view_s2 = view_base;
    if (fill_write.enable && fill_write.set == view_set_s2) begin
      tag_view_s2 = tag_row_apply(tag_view_s2, fill_write);
    end
    if (commit_write_s3.enable && commit_write_s3.set == view_set_s2) begin
      tag_view_s2 = tag_row_apply(tag_view_s2, commit_write_s3);
    end

    // The fill engine and the commit stage never write in one cycle, and each
    // is matched to the set on its own, so the port's select stays off this
    // path. Writes of the init walk are left out, because no lookup runs
    // before the walk ends.
    view_captured = view_base;
    if (fill_write.enable && fill_write.set == view_set_s2) begin
      view_captured = tag_row_apply(view_captured, fill_write);
    end
    if (commit_port_write_s3.enable && commit_port_write_s3.set == view_set_s2) begin
      view_captured = tag_row_apply(view_captured, commit_port_write_s3);
    end
  end

  // Held view
  always_ff @(posedge clk) begin
    if (view_capture_s2) begin
      capture_q <= view_captured;
    end
  end

endmodule
