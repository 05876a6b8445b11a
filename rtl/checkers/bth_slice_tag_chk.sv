// Tag pipeline rules: one address per set, MSHR frames valid and matching,
// pin limit, one write on the tag port
module bth_slice_tag_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    // The checker takes whole structs and reads only the fields it checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s2_valid,
    input slice_op_t             s2_op,
    input tag_row_t              tag_view,
    input logic       [WAYS-1:0] pinned,
    input logic       [WAYS-1:0] pending,
    input mshr_id_t   [WAYS-1:0] pinned_index,
    input logic                  s2_advance,
    input s3_cmd_t               cmd_s2,
    input tag_write_t            commit_tag_write,
    input tag_write_t            commit_intended_write,
    input tag_write_t            port_write,
    input tag_write_t            fill_write_granted,
    input tag_write_t            fill_tag_write,
    input logic                  fill_tag_grant,
    input logic                  init_done,
    input logic                  atomic_busy_s4,
    input set_t                  atomic_set_s4,
    input logic                  atomic_busy_s5,
    input set_t                  atomic_set_s5
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n || !init_done;

  set_t                            set;
  tag_entry_t [          WAYS-1:0] entries;
  logic                            duplicate;
  logic                            pinned_invalid;
  logic                            pinned_mismatch;
  logic       [$clog2(WAYS+1)-1:0] pinned_count;
  line_addr_t                      mshr_line_q        [MSHRS];
  tag_row_t                        next_row;
  logic                            pinned_tag_changed;
  logic                            join_line;

  assign set = line_set(s2_op.line_addr);

  // Line of every framed MSHR, from its allocation
  always_ff @(posedge clk) begin
    if (s2_advance && cmd_s2.mshr_alloc && cmd_s2.mshr_framed) begin
      mshr_line_q[cmd_s2.mshr] <= s2_op.line_addr;
    end
  end

  always_comb begin
    duplicate = 1'b0;
    pinned_invalid = 1'b0;
    pinned_mismatch = 1'b0;
    pinned_count = '0;
    for (int way = 0; way < WAYS; way++) begin
      entries[way] = row_way(tag_view, way_t'(way));
    end
    for (int way = 0; way < WAYS; way++) begin
      for (int other = way + 1; other < WAYS; other++) begin
        if (entries[way].valid && entries[other].valid && entries[way].tag == entries[other].tag) begin
          duplicate = 1'b1;
        end
      end
      if (pinned[way]) begin
        pinned_count = pinned_count + 1'b1;
        if (!entries[way].valid) begin
          pinned_invalid = 1'b1;
        end else if (line_from_tag(entries[way].tag, set) != mshr_line_q[pinned_index[way]]) begin
          pinned_mismatch = 1'b1;
        end
      end
    end
  end

  // Compare-stage decision: the row after its tag write, and the way a
  // secondary miss joins
  localparam tag_entry_t FIELD_KEPT = '{tag: '1, valid: 1'b1, default: '0};

  always_comb begin
    tag_row_t write_mask;
    write_mask = tag_write_mask(cmd_s2.tag_write);
    next_row = cmd_s2.tag_write.enable ?
        ((tag_view & ~write_mask) | (tag_write_data(cmd_s2.tag_write) & write_mask)) : tag_view;
    pinned_tag_changed = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (pinned[way] && ((row_way(next_row, way_t'(way)) ^ entries[way]) & FIELD_KEPT) != '0) begin
        pinned_tag_changed = 1'b1;
      end
    end
    join_line = entries[cmd_s2.way].valid
        && entries[cmd_s2.way].tag == line_tag(s2_op.line_addr);
  end

  // The compare stage's view: the row as written through the port up to the
  // previous cycle, with this cycle's fill and commit writes
  tag_row_t row_q [SETS];
  tag_row_t view_expected;

  always_ff @(posedge clk) begin
    if (port_write.enable) begin
      row_q[port_write.set] <= tag_row_apply(row_q[port_write.set], port_write);
    end
  end

  always_comb begin
    view_expected = row_q[set];
    if (fill_write_granted.enable && fill_write_granted.set == set) begin
      view_expected = tag_row_apply(view_expected, fill_write_granted);
    end
    if (commit_intended_write.enable && commit_intended_write.set == set) begin
      view_expected = tag_row_apply(view_expected, commit_intended_write);
    end
  end

  a_view_current :
  assert property (@(posedge clk) disable iff (checks_off) s2_valid |-> tag_view == view_expected)
  else $error("set %0d: compare stage sees a row other than the written one", set);

  a_pinned_tag_kept :
  assert property (@(posedge clk) disable iff (checks_off) s2_valid |-> !pinned_tag_changed)
  else $error("set %0d: compare stage rewrites the tag of a pinned way", set);

  a_join_pending_way :
  assert property (@(posedge clk) disable iff (checks_off)
      s2_valid && cmd_s2.mshr_append |->
      join_line && pending[cmd_s2.way] && cmd_s2.mshr == pinned_index[cmd_s2.way])
  else $error("set %0d: a secondary miss joins MSHR %0d of another way or line", set,
              cmd_s2.mshr);

  a_fill_keeps_tag :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_tag_write.enable |-> fill_tag_write.field_mask.tag == '0
      && !fill_tag_write.field_mask.valid && fill_tag_write.clear_valid == '0)
  else $error("fill engine writes the tag or valid bit of set %0d", fill_tag_write.set);

  a_no_duplicate_tag :
  assert property (@(posedge clk) disable iff (checks_off) s2_valid |-> !duplicate)
  else $error("set %0d holds one address in two valid ways", set);

  a_pinned_frame_valid :
  assert property (@(posedge clk) disable iff (checks_off) s2_valid |-> !pinned_invalid)
  else $error("set %0d: a live MSHR pins an invalid frame", set);

  a_pinned_frame_matches :
  assert property (@(posedge clk) disable iff (checks_off) s2_valid |-> !pinned_mismatch)
  else $error("set %0d: a live MSHR's frame holds another line", set);

  a_pin_limit :
  assert property (@(posedge clk) disable iff (checks_off) s2_valid |-> pinned_count <= ($clog2(
      WAYS + 1
  ))'(PINNED_MAX))
  else $error("set %0d has every way pinned, so a store finds no victim", set);

  a_one_tag_write :
  assert property (@(posedge clk) disable iff (checks_off)
      !(commit_tag_write.enable && fill_tag_write.enable && fill_tag_grant))
  else $error("commit stage and fill engine wrote the tags in one cycle");

  a_alloc_has_free_entry :
  assert property (@(posedge clk) disable iff (checks_off)
      s2_advance && cmd_s2.mshr_alloc |-> !pinned[cmd_s2.way] || !cmd_s2.mshr_framed)
  else $error("set %0d: allocation on a pinned frame", set);

  a_no_lookup_past_atomic :
  assert property (@(posedge clk) disable iff (checks_off)
      s2_advance |-> !(atomic_busy_s4 && atomic_set_s4 == line_set(
      s2_op.line_addr
  )) && !(atomic_busy_s5 && atomic_set_s5 == line_set(
      s2_op.line_addr
  )))
  else $error("set %0d: lookup left compare before an atomic result was written", set);


  // Cover points, pinned sets
  c_set_at_pin_limit :
  cover property (@(posedge clk) disable iff (checks_off)
      s2_valid && $countones(pinned) == PINNED_MAX);

endmodule

bind bth_slice_tag_pipe bth_slice_tag_chk u_bth_slice_tag_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s2_valid             (s2_valid_q),
    .s2_op                (s2_op_q),
    .tag_view             (tag_view_s2),
    .pinned               (lookup_pinned_s2),
    .pending              (lookup_pending_s2),
    .pinned_index         (lookup_index_s2),
    .s2_advance           (s2_advance),
    .cmd_s2               (cmd_s2),
    .commit_tag_write     (commit_tag_write_s3),
    .commit_intended_write(commit_intended_write_s3),
    .port_write           (tag_port_write),
    .fill_write_granted   (fill_write_granted),
    .fill_tag_write       (fill_tag_write),
    .fill_tag_grant       (fill_tag_grant),
    .init_done            (init_done_q),
    .atomic_busy_s4       (atomic_busy_s4),
    .atomic_set_s4        (atomic_set_s4),
    .atomic_busy_s5       (atomic_busy_s5),
    .atomic_set_s5        (atomic_set_s5)
);
