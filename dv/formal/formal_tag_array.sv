// bth_slice_tag_array: the compare stage's view of its set is the tag RAM's
// row with every write up to the previous cycle, for one tracked set
module formal_tag_array
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       read_enable,
    input set_t       read_set,
    input logic       s1_advance,
    input logic       s2_advance,
    input tag_write_t commit_write,
    input tag_write_t commit_port_write,
    input tag_write_t fill_write
);

  logic       started_q = 1'b0;
  logic       checks_on;
  set_t       tracked;
  logic       s2_valid_q;
  logic       s2_first_q;
  set_t       s2_set_q;
  tag_write_t port_write;
  tag_row_t   tag_view;
  tag_row_t   shadow_q;
  tag_row_t   read_expect_q;
  logic       read_tracked_q;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  // The tag read and compare stages, as the tag pipeline runs them: a read
  // every cycle the tag read stage holds an operation, and that operation
  // enters compare in the cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
    end else begin
      s2_first_q <= s1_advance;
      if (s1_advance) begin
        s2_valid_q <= 1'b1;
      end else if (s2_advance) begin
        s2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_set_q <= read_set;
    end
  end

  always_comb begin
    if (checks_on) begin
      if (s1_advance) begin
        assume (read_enable && (!s2_valid_q || s2_advance));
      end
      if (s2_advance) begin
        assume (s2_valid_q);
      end
    end
  end

  // The port takes the fill engine's write, else the commit stage's, and
  // the two never write in one cycle
  always_comb begin
    assume (!(fill_write.enable && commit_port_write.enable));
    port_write = fill_write.enable ? fill_write : commit_port_write;
  end

  bth_slice_tag_array u_array (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tag_read_enable_s1  (read_enable),
      .tag_read_set_s1     (read_set),
      .view_first_s2       (s2_first_q),
      .view_capture_s2     (s2_valid_q && !s2_advance),
      .view_set_s2         (s2_set_q),
      .commit_write_s3     (commit_write),
      .commit_port_write_s3(commit_port_write),
      .fill_write          (fill_write),
      .tag_view_s2         (tag_view),
      .tag_write           (port_write)
  );

  // One tracked set: its row as written through the port, and the row a
  // read of it returns in the next cycle (the contents before that cycle's
  // write). The RAM's read data is free except for reads of the tracked set.
  always_ff @(posedge clk) begin
    tracked <= tracked;
    if (port_write.enable && port_write.set == tracked) begin
      shadow_q <= tag_row_apply(shadow_q, port_write);
    end
    read_tracked_q <= read_enable && read_set == tracked;
    read_expect_q  <= shadow_q;
  end

  always_comb begin
    if (checks_on && read_tracked_q) begin
      assume (u_array.ram_read_data == read_expect_q);
    end
  end

  // The view's base is the row with every write up to the previous cycle,
  // and the view adds the writes of this cycle
  always_comb begin
    if (checks_on && s2_valid_q && s2_set_q == tracked) begin
      assert (u_array.view_base == shadow_q);
      assert (tag_view == tag_row_apply(
          fill_write.enable && fill_write.set == tracked
          ? tag_row_apply(shadow_q, fill_write) : shadow_q,
          commit_write.enable && commit_write.set == tracked ? commit_write : '0));
    end
  end

endmodule
