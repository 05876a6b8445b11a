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
    input logic                  cmp_track_lookup_valid,
    input logic [LINK_TAG_W-1:0] cmp_track_lookup_tag,
    input logic                  engine_go,
    input logic                  engine_write,
    input logic [ TRACKER_W-1:0] engine_index,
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

  a_release_by_lookup :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {read_release, write_release}
  ) && ({read_release, write_release} == '0 || cmp_track_lookup_valid))
  else $error("tracker released without a completion");

  a_release_matches_tag :
  assert property (@(posedge clk) disable iff (checks_off)
      {read_release, write_release} != '0 |->
      (cmp_track_lookup_tag[LINK_TAG_W-1] ? write_release[cmp_track_lookup_tag[TRACKER_W-1:0]]
      : read_release[cmp_track_lookup_tag[TRACKER_W-1:0]]))
  else $error("released tracker is not the one named by the completion");

  // The engine answers an expired tracker, never beside a completion
  a_engine_expired :
  assert property (@(posedge clk) disable iff (checks_off)
      engine_go |-> (engine_write ? write_expired[engine_index] : read_expired[engine_index]))
  else $error("timeout answer for a tracker that has not expired");

  a_engine_alone :
  assert property (@(posedge clk) disable iff (checks_off) engine_go |-> !cmp_track_lookup_valid)
  else $error("timeout answer beside a completion lookup");

  a_engine_progress :
  assert property (@(posedge clk) disable iff (checks_off)
      (read_expired != '0 || write_expired != '0) |-> ##[0:4096] engine_go)
  else $error("expired trackers left unanswered");

  // Ticks come at least 13 cycles apart once running
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (checks_off) tick |=> !tick [* 12])
  else $error("age ticks closer than the shortest period");

endmodule
