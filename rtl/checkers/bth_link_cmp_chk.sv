// Completion-side rules of one link: every completion ends in exactly one
// answer or one counted drop, buffers never overflow, and fills hold
module bth_link_cmp_chk
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter  int CMP_DEPTH = 16,
    localparam int ENTRY_W   = $clog2(CMP_DEPTH)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               arrival_needs_entry,
    input logic                               entry_free_found,
    input logic            [   CMP_DEPTH-1:0] entry_free_q,
    input logic                               answer_frees_entry,
    input logic            [     ENTRY_W-1:0] lookup_entry_q,
    input logic                               lookup_valid_q,
    input logic            [             2:0] lookup_action,
    input logic                               answer_is_fill,
    input logic                               answer_is_ack,
    input logic                               err_next_valid,
    input logic                               fill_push,
    input logic                               fill_push_ready,
    input logic                               side_push,
    input logic                               side_push_ready,
    input logic                               track_cmp_read_timeout_valid,
    input logic                               track_cmp_write_timeout_valid,
    input logic                               timeout_is_ack,
    input logic                               timeout_is_fill,
    input logic            [             5:0] err_candidate_valid,
    input logic                               err_second_valid,
    input logic                               discard_fire,
    input logic                               write_discard_fire,
    input logic            [DROP_COUNT_W-1:0] link_ctrl_drop_count,
    input logic                               link_xbar_fill_valid,
    input logic                               xbar_link_fill_ready,
    input link_slice_rsp_t                    link_xbar_fill,
    input logic                               skid_valid_q,
    input logic                               stage_valid_q,
    input logic                               track_cmp_timeout_starved
);

  // Encoding of the answer action, as in the completion side
  localparam logic [2:0] ACTION_ANSWER = 3'd0;
  localparam logic [2:0] ACTION_LATE = 3'd1;
  localparam logic [2:0] ACTION_BEFORE_ACK = 3'd3;

  logic checks_off;

  assign checks_off = !rst_n;

  // Buffers
  a_entry_available :
  assert property (@(posedge clk) disable iff (checks_off) arrival_needs_entry |-> entry_free_found)
  else $error("data completion with no free buffer row");

  a_entry_freed_once :
  assert property (@(posedge clk) disable iff (checks_off)
      answer_frees_entry |-> !entry_free_q[lookup_entry_q])
  else $error("buffer row %0d freed twice", lookup_entry_q);

  a_fill_queue_room :
  assert property (@(posedge clk) disable iff (checks_off) fill_push |-> fill_push_ready)
  else $error("fill queue overflow");

  a_side_queue_room :
  assert property (@(posedge clk) disable iff (checks_off) side_push |-> side_push_ready)
  else $error("timeout answer queue overflow");

  // Each completion is answered or dropped, and every drop but a late answer
  // is reported
  a_answer_or_report :
  assert property (@(posedge clk) disable iff (checks_off)
      lookup_valid_q |-> (lookup_action == ACTION_ANSWER ? answer_is_fill || answer_is_ack
      : lookup_action == ACTION_LATE || err_next_valid))
  else $error("completion neither answered nor reported");

  a_drop_counted :
  assert property (@(posedge clk) disable iff (checks_off)
      lookup_valid_q && lookup_action == ACTION_BEFORE_ACK && link_ctrl_drop_count != '1
      |=> link_ctrl_drop_count == $past(
      link_ctrl_drop_count
  ) + DROP_COUNT_W'(1))
  else $error("completion dropped before the reset acknowledgement not counted");

  // One answer per cycle on each output
  a_one_write_answer :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {answer_is_ack, timeout_is_ack, write_discard_fire}
  ))
  else $error("two write answers in one cycle");

  a_one_side_answer :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {track_cmp_read_timeout_valid, timeout_is_fill, discard_fire}
  ))
  else $error("two timeout fills in one cycle");

  // The skid holds a fill only behind a held stage
  a_skid_behind_stage :
  assert property (@(posedge clk) disable iff (checks_off) skid_valid_q |-> stage_valid_q)
  else $error("fill in the skid with no fill on offer");

  // Two errors in one cycle give two reports, the second held for a cycle
  a_second_report_held :
  assert property (@(posedge clk) disable iff (checks_off) $countones(
      err_candidate_valid
  ) >= 2 |-> err_second_valid)
  else $error("second error of a cycle not held");

  // Cases the tests must reach
  c_late_answer_dropped :
  cover property (@(posedge clk) disable iff (checks_off)
      lookup_valid_q && lookup_action == ACTION_LATE);

  c_credits_held_for_timeouts :
  cover property (@(posedge clk) disable iff (checks_off) track_cmp_timeout_starved);

  c_fill_and_ack_timeouts_close :
  cover property (@(posedge clk) disable iff (checks_off)
      track_cmp_read_timeout_valid && track_cmp_write_timeout_valid);

  c_fill_stalled :
  cover property (@(posedge clk) disable iff (checks_off)
      link_xbar_fill_valid && !xbar_link_fill_ready);

  c_fill_in_skid :
  cover property (@(posedge clk) disable iff (checks_off) skid_valid_q);

  bth_handshake_chk #(
      .WIDTH($bits(link_slice_rsp_t))
  ) u_fill_handshake_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (link_xbar_fill_valid),
      .ready  (xbar_link_fill_ready),
      .payload(link_xbar_fill)
  );


  // Cover points, timeouts, discards and stalls
  c_read_timeout :
  cover property (@(posedge clk) disable iff (checks_off) track_cmp_read_timeout_valid);
  c_write_timeout :
  cover property (@(posedge clk) disable iff (checks_off) track_cmp_write_timeout_valid);
  c_timeout_starved :
  cover property (@(posedge clk) disable iff (checks_off) track_cmp_timeout_starved);
  c_second_error :
  cover property (@(posedge clk) disable iff (checks_off) err_second_valid);
  c_answer_discarded :
  cover property (@(posedge clk) disable iff (checks_off) discard_fire);

endmodule
