// Tracker rules of one link: allocation, release, ages and timeout answers
module bth_link_track_chk
  import bth_pkg::*;
  import bth_link_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [  TRACKERS-1:0] read_free_q,
    input logic [  TRACKERS-1:0] write_free_q,
    input logic                  issue_track_read_alloc,
    input logic [ TRACKER_W-1:0] track_issue_read_index,
    input logic                  issue_track_write_alloc,
    input logic [ TRACKER_W-1:0] track_issue_write_index,
    input logic [  TRACKERS-1:0] read_release,
    input logic [  TRACKERS-1:0] write_release,
    input logic                  cmp_track_fetch_valid,
    input logic [LINK_TAG_W-1:0] cmp_track_fetch_tag,
    input logic                  fetch_read_table,
    input logic                  fetch_write_table,
    input logic                  fetch_freed,
    input logic                  cmp_track_lookup_valid,
    input logic [LINK_TAG_W-1:0] cmp_track_lookup_tag,
    input logic                  read_engine_go,
    input logic                  write_engine_go,
    input logic [ TRACKER_W-1:0] read_expired_index,
    input logic [ TRACKER_W-1:0] write_expired_index,
    input logic [  TRACKERS-1:0] read_expired,
    input logic [  TRACKERS-1:0] write_expired,
    input logic                  tick
);

  logic checks_off;

  assign checks_off = !rst_n;

  // No tracker is allocated twice
  a_read_alloc_free :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_track_read_alloc |-> read_free_q[track_issue_read_index])
  else $error("read tracker %0d allocated while live", track_issue_read_index);

  a_write_alloc_free :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_track_write_alloc |-> write_free_q[track_issue_write_index])
  else $error("write tracker %0d allocated while live", track_issue_write_index);

  // Only a completion frees a tracker, one at a time, and only a live one
  a_release_live :
  assert property (@(posedge clk) disable iff (checks_off)
      ((read_release & read_free_q) | (write_release & write_free_q)) == '0)
  else $error("free tracker released");

  // A read tracker is released by its completion's fetch, a write tracker
  // by its completion's lookup
  a_release_by_completion :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      read_release
  ) && $onehot0(
      write_release
  ) && (read_release == '0 || (cmp_track_fetch_valid && !cmp_track_fetch_tag[LINK_TAG_W-1]))
      && (write_release == '0 || (cmp_track_lookup_valid && cmp_track_lookup_tag[LINK_TAG_W-1])))
  else $error("tracker released without a completion");

  a_release_matches_tag :
  assert property (@(posedge clk) disable iff (checks_off)
      (read_release == '0 || read_release[cmp_track_fetch_tag[TRACKER_W-1:0]])
      && (write_release == '0 || write_release[cmp_track_lookup_tag[TRACKER_W-1:0]]))
  else $error("released tracker is not the one named by the completion");

  // A lookup follows the table read of its own arrival
  a_lookup_fetched :
  assert property (@(posedge clk) disable iff (checks_off) cmp_track_lookup_valid |-> $past(
      cmp_track_fetch_valid
  ) && $past(
      cmp_track_fetch_tag
  ) == cmp_track_lookup_tag)
  else $error("completion lookup without the table read of its tag");

  // Each engine answers an expired tracker, never beside a completion of its
  // class that reads the table. The write engine never answers the tracker
  // under lookup, and a read tracker is already free by its lookup.
  a_read_engine_expired :
  assert property (@(posedge clk) disable iff (checks_off)
      read_engine_go |-> read_expired[read_expired_index])
  else $error("timeout answer for a read tracker that has not expired");

  a_write_engine_expired :
  assert property (@(posedge clk) disable iff (checks_off)
      write_engine_go |-> write_expired[write_expired_index])
  else $error("timeout answer for a write tracker that has not expired");

  a_read_engine_alone :
  assert property (@(posedge clk) disable iff (checks_off) read_engine_go |-> !fetch_read_table)
  else $error("read timeout answer beside a read completion's table read");

  a_write_engine_alone :
  assert property (@(posedge clk) disable iff (checks_off) write_engine_go |-> !fetch_write_table)
  else $error("write timeout answer beside a write completion's table read");

  a_read_engine_not_looked_up :
  assert property (@(posedge clk) disable iff (checks_off)
      read_engine_go && cmp_track_lookup_valid && !cmp_track_lookup_tag[LINK_TAG_W-1]
      |-> read_expired_index != cmp_track_lookup_tag[TRACKER_W-1:0])
  else $error("read tracker %0d answered by its engine and its completion", read_expired_index);

  a_write_engine_not_looked_up :
  assert property (@(posedge clk) disable iff (checks_off)
      write_engine_go && cmp_track_lookup_valid && cmp_track_lookup_tag[LINK_TAG_W-1]
      |-> write_expired_index != cmp_track_lookup_tag[TRACKER_W-1:0])
  else $error("write tracker %0d answered by its engine and its completion", write_expired_index);

  a_engine_progress :
  assert property (@(posedge clk) disable iff (checks_off)
      (read_expired != '0 || write_expired != '0) |-> ##[0:4096]
      (read_engine_go || write_engine_go || (read_expired == '0 && write_expired == '0)))
  else $error("expired trackers left unanswered");

  // At most one tick per cycle, and at least three cycles apart, since the
  // timeout is at least 64 cycles and a tick comes every sixteenth of it
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (checks_off) tick |=> !tick [* 2])
  else $error("age ticks closer than the shortest period");

  // Exclusive ownership, as proved: the free bitmaps follow a model of the
  // trackers handed out and not yet freed by a completion. A read completion
  // frees its tracker on arrival, and a write completion frees the tracker it
  // names if that one was owned when the completion arrived.
  logic [ TRACKERS-1:0] read_busy_q;
  logic [ TRACKERS-1:0] write_busy_q;
  logic                 fetch_owned_q;
  logic                 lookup_write;
  logic [TRACKER_W-1:0] lookup_index;

  assign lookup_write = cmp_track_lookup_tag[LINK_TAG_W-1];
  assign lookup_index = cmp_track_lookup_tag[TRACKER_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_owned_q <= 1'b0;
    end else if (cmp_track_fetch_valid) begin
      fetch_owned_q <= cmp_track_fetch_tag[LINK_TAG_W-1]
          ? write_busy_q[cmp_track_fetch_tag[TRACKER_W-1:0]]
          : read_busy_q[cmp_track_fetch_tag[TRACKER_W-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      if (cmp_track_fetch_valid && !cmp_track_fetch_tag[LINK_TAG_W-1]) begin
        read_busy_q[cmp_track_fetch_tag[TRACKER_W-1:0]] <= 1'b0;
      end
      if (cmp_track_lookup_valid && fetch_owned_q && lookup_write) begin
        write_busy_q[lookup_index] <= 1'b0;
      end
      if (issue_track_read_alloc) begin
        read_busy_q[track_issue_read_index] <= 1'b1;
      end
      if (issue_track_write_alloc) begin
        write_busy_q[track_issue_write_index] <= 1'b1;
      end
    end
  end

  a_read_alloc_unowned :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_track_read_alloc |-> !read_busy_q[track_issue_read_index])
  else $error("read tracker %0d allocated while owned", track_issue_read_index);

  a_write_alloc_unowned :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_track_write_alloc |-> !write_busy_q[track_issue_write_index])
  else $error("write tracker %0d allocated while owned", track_issue_write_index);

  a_release_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      ((read_release & ~read_busy_q) | (write_release & ~write_busy_q)) == '0)
  else $error("tracker freed that was not owned");

  a_free_follows_model :
  assert property (@(posedge clk) disable iff (checks_off)
      read_free_q == ~read_busy_q && write_free_q == ~write_busy_q)
  else $error("tracker free bitmap disagrees with the trackers handed out");

  // Cover points, trackers
  c_read_trackers_all_busy :
  cover property (@(posedge clk) disable iff (checks_off) read_free_q == '0);
  c_write_trackers_all_busy :
  cover property (@(posedge clk) disable iff (checks_off) write_free_q == '0);
  c_read_expired :
  cover property (@(posedge clk) disable iff (checks_off) |read_expired);
  c_write_expired :
  cover property (@(posedge clk) disable iff (checks_off) |write_expired);
  c_read_reused_after_fetch :
  cover property (@(posedge clk) disable iff (checks_off)
      issue_track_read_alloc && $past(cmp_track_fetch_valid && !cmp_track_fetch_tag[LINK_TAG_W-1])
      && track_issue_read_index == $past(cmp_track_fetch_tag[TRACKER_W-1:0]));
  c_fetch_freed :
  cover property (@(posedge clk) disable iff (checks_off) cmp_track_fetch_valid && fetch_freed);

endmodule
