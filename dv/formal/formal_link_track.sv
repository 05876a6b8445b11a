// bth_link_track tracker ownership against a model of the busy trackers
module formal_link_track
  import bth_pkg::*;
  import bth_link_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic         [ TIMEOUT_W-1:0] cfg_timeout,
    input logic                          read_alloc,
    input logic                          write_alloc,
    input age_t                          read_age,
    input age_t                          write_age,
    input line_key_t                     write_key,
    input read_entry_t                   read_entry,
    input write_entry_t                  write_entry,
    input line_key_t                     head_key,
    input logic                          fetch_valid,
    input logic         [LINK_TAG_W-1:0] fetch_tag,
    input logic                          fetch_looked_up,
    input logic                          lookup_ack,
    input logic                          timeout_ready,
    input logic                          discard_valid,
    input stamp_t                        discard_elapsed,
    input logic                          write_discard_valid,
    input stamp_t                        write_discard_elapsed
);

  logic                        started_q = 1'b0;
  logic                        checks_on;
  logic                        read_free;
  logic       [ TRACKER_W-1:0] read_index;
  logic                        write_free;
  logic       [ TRACKER_W-1:0] write_index;
  line_key_t                   head_keys        [1];
  logic       [  TRACKERS-1:0] head_match       [1];
  logic       [  TRACKERS-1:0] write_release;
  logic       [  TRACKERS-1:0] write_failed;
  logic                        lookup_valid_q;
  logic       [LINK_TAG_W-1:0] lookup_tag_q;
  logic                        lookup_write;
  logic       [ TRACKER_W-1:0] lookup_index;
  logic                        fetch_write;
  logic       [ TRACKER_W-1:0] fetch_index;
  logic                        fetch_freed;
  logic                        fetch_owned_q;

  // Model: trackers handed out and not yet answered by a completion
  logic       [  TRACKERS-1:0] read_busy_q;
  logic       [  TRACKERS-1:0] write_busy_q;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  assign head_keys[0] = head_key;

  bth_link_track #(
      .NUM_SLICES(1)
  ) u_track (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cfg_timeout                  (cfg_timeout),
      .track_issue_tick             (),
      .issue_track_read_alloc       (read_alloc),
      .issue_track_read_age         (read_age),
      .issue_track_read_entry       (read_entry),
      .track_issue_read_free        (read_free),
      .track_issue_read_index       (read_index),
      .issue_track_write_alloc      (write_alloc),
      .issue_track_write_age        (write_age),
      .issue_track_write_key        (write_key),
      .issue_track_write_entry      (write_entry),
      .track_issue_write_free       (write_free),
      .track_issue_write_index      (write_index),
      .issue_track_head_key         (head_keys),
      .track_issue_head_match       (head_match),
      .track_issue_write_release    (write_release),
      .track_issue_write_failed     (write_failed),
      .cmp_track_fetch_valid        (fetch_valid && fetch_looked_up),
      .cmp_track_fetch_tag          (fetch_tag),
      .cmp_track_lookup_valid       (lookup_valid_q),
      .cmp_track_lookup_tag         (lookup_tag_q),
      .cmp_track_lookup_ack         (lookup_ack),
      .track_cmp_lookup_live        (),
      .track_cmp_lookup_answered    (),
      .track_cmp_lookup_info        (),
      .issue_track_discard_valid        (discard_valid),
      .issue_track_discard_elapsed      (discard_elapsed),
      .issue_track_write_discard_valid  (write_discard_valid),
      .issue_track_write_discard_elapsed(write_discard_elapsed),
      .cmp_track_read_timeout_ready (timeout_ready),
      .track_cmp_read_timeout_valid (),
      .track_cmp_read_timeout_info  (),
      .track_cmp_write_timeout_valid(),
      .track_cmp_write_timeout_info (),
      .track_cmp_timeout_starved    ()
  );

  // The issue side takes a tracker only when one is offered
  always_comb begin
    if (read_alloc) begin
      assume (read_free);
    end
    if (write_alloc) begin
      assume (write_free);
    end
  end

  // A completion is fetched in its arrival cycle and looked up in the next,
  // unless the answer side drops it first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_tag_q   <= '0;
    end else begin
      lookup_valid_q <= fetch_valid && fetch_looked_up;
      lookup_tag_q   <= fetch_tag;
    end
  end

  assign lookup_write = lookup_tag_q[LINK_TAG_W-1];
  assign lookup_index = lookup_tag_q[TRACKER_W-1:0];
  assign fetch_write  = fetch_tag[LINK_TAG_W-1];
  assign fetch_index  = fetch_tag[TRACKER_W-1:0];

  // Model update. A read completion frees the tracker it names on arrival. A
  // write completion frees it when that one was busy when the completion
  // arrived and was not freed in that cycle, and is dropped otherwise. A
  // completion that the answer side drops is not fetched either.
  assign fetch_freed  = lookup_valid_q && lookup_write && fetch_owned_q
      && lookup_tag_q == fetch_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_owned_q <= 1'b0;
    end else if (fetch_valid && fetch_looked_up) begin
      fetch_owned_q <= (fetch_write ? write_busy_q[fetch_index] : read_busy_q[fetch_index])
          && !fetch_freed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        if (read_alloc && read_index == TRACKER_W'(tracker)) begin
          read_busy_q[tracker] <= 1'b1;
        end else if (fetch_valid && fetch_looked_up && !fetch_write
            && fetch_index == TRACKER_W'(tracker)) begin
          read_busy_q[tracker] <= 1'b0;
        end
        if (write_alloc && write_index == TRACKER_W'(tracker)) begin
          write_busy_q[tracker] <= 1'b1;
        end else if (lookup_valid_q && fetch_owned_q && lookup_write
            && lookup_index == TRACKER_W'(tracker)) begin
          write_busy_q[tracker] <= 1'b0;
        end
      end
    end
  end

  // A tracker is handed out only while free, a freed tracker was busy, and
  // the free bitmaps follow the model
  always_comb begin
    if (checks_on) begin
      if (read_alloc) begin
        assert (!read_busy_q[read_index]);
      end
      if (write_alloc) begin
        assert (!write_busy_q[write_index]);
      end
      assert (((u_track.read_release & ~read_busy_q) | (write_release & ~write_busy_q)) == '0);
      assert (u_track.read_free_q == ~read_busy_q);
      assert (u_track.write_free_q == ~write_busy_q);
      assert (u_track.fetched_q.live == fetch_owned_q);
    end
  end

endmodule
