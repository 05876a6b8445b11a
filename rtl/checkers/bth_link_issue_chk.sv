// Same-line rule and request-side rules of one link. The checker keeps its
// own copy of the line address of every live write tracker.
module bth_link_issue_chk
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             xbar_link_lreq_valid         [NUM_SLICES],
    input slice_link_req_t                  xbar_link_lreq               [NUM_SLICES],
    input logic                             link_xbar_lreq_ready         [NUM_SLICES],
    input logic                             issue_track_read_alloc,
    // Only the line address of a table row is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input read_entry_t                      issue_track_read_entry,
    input logic                             issue_track_write_alloc,
    input write_entry_t                     issue_track_write_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input line_key_t                        issue_track_write_key,
    input logic            [ TRACKER_W-1:0] track_issue_write_index,
    input logic            [  TRACKERS-1:0] track_issue_write_release,
    input logic            [  TRACKERS-1:0] track_issue_head_match       [2*NUM_SLICES],
    input logic            [NUM_SLICES-1:0] head_sent,
    input logic            [NUM_SLICES-1:0] aside_sent,
    input logic            [NUM_SLICES-1:0] head_moved,
    input logic            [NUM_SLICES-1:0] head_discarded,
    input logic            [NUM_SLICES-1:0] aside_discarded,
    input logic                             issue_cmp_discard_valid,
    input logic                             cmp_issue_discard_ready,
    input logic                             issue_cmp_write_discard_valid,
    input logic                             cmp_issue_write_discard_ready,
    input logic            [NUM_SLICES-1:0] discard_fill_pick,
    input logic            [NUM_SLICES-1:0] discard_write_pick,
    input stamp_t                           stamp_q,
    input logic            [2**STAMP_W-1:0] stamp_expired_q,
    input logic                             link_running,
    input logic                             read_credit_available,
    input logic                             write_credit_available,
    input logic                             track_issue_read_free,
    input logic                             track_issue_write_free,
    input logic            [NUM_SLICES-1:0] read_from_aside,
    input logic            [NUM_SLICES-1:0] write_from_aside,
    input logic            [NUM_SLICES-1:0] fill_candidate_aside,
    input logic            [NUM_SLICES-1:0] write_candidate_aside,
    input stamp_t                           xbar_link_lreq_stamp         [NUM_SLICES],
    input slice_link_req_t                  aside_request                [NUM_SLICES],
    input stamp_t                           aside_stamp                  [NUM_SLICES],
    input logic            [NUM_SLICES-1:0] aside_live,
    input logic            [NUM_SLICES-1:0] aside_present,
    input logic            [NUM_SLICES-1:0] head_live,
    input logic            [NUM_SLICES-1:0] write_grant,
    input logic                             write_go
);

  localparam int PASS_W = $clog2(NUM_SLICES + 1);

  logic checks_off;

  assign checks_off = !rst_n;

  // Shadow of the live write trackers
  logic       [TRACKERS-1:0] shadow_live_q;
  line_addr_t                shadow_line_q [TRACKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live_q <= '0;
    end else begin
      shadow_live_q <= (shadow_live_q & ~track_issue_write_release)
          | (issue_track_write_alloc ? TRACKERS'(1) << track_issue_write_index : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_track_write_alloc) begin
      shadow_line_q[track_issue_write_index] <= issue_track_write_entry.line_addr;
    end
  end

  function automatic logic line_outstanding(line_addr_t line_addr);
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (shadow_live_q[tracker] && shadow_line_q[tracker] == line_addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Nothing leaves for a line with a write or far atomic outstanding
  a_read_after_write :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_track_read_alloc |-> !line_outstanding(
      issue_track_read_entry.line_addr
  ))
  else $error("read sent to line %h with a write outstanding", issue_track_read_entry.line_addr);

  a_write_after_write :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_track_write_alloc |-> !line_outstanding(
      issue_track_write_entry.line_addr
  ))
  else $error("write sent to line %h with a write outstanding", issue_track_write_entry.line_addr);

  a_write_key :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_track_write_alloc |-> issue_track_write_key == line_key(
      issue_track_write_entry.line_addr
  ))
  else $error("write tracker takes a wrong line key");

  // Line key order between slices. A write or far atomic on the wire leaves
  // no older request of its line key waiting at the head or aside head of
  // another slice. Older is an older stamp, or the same stamp and an earlier
  // arrival at that head, or the same cycle and a lower slice. Arrivals are
  // kept here by cycle count.
  logic [31:0] cycle_q;
  logic [31:0] head_arrival_q [NUM_SLICES];
  logic [31:0] aside_arrival_q[NUM_SLICES];
  logic [31:0] head_arrival   [NUM_SLICES];
  logic [31:0] aside_arrival  [NUM_SLICES];
  logic [NUM_SLICES-1:0] head_stays_q;
  logic [NUM_SLICES-1:0] aside_stays_q;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      head_arrival[slice]  = head_stays_q[slice] ? head_arrival_q[slice] : cycle_q;
      aside_arrival[slice] = aside_stays_q[slice] ? aside_arrival_q[slice] : cycle_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q       <= '0;
      head_stays_q  <= '0;
      aside_stays_q <= '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        head_arrival_q[slice]  <= '0;
        aside_arrival_q[slice] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 32'd1;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        head_stays_q[slice]    <= xbar_link_lreq_valid[slice] && !link_xbar_lreq_ready[slice];
        aside_stays_q[slice]   <= aside_present[slice] && !aside_sent[slice] && !aside_discarded[slice];
        head_arrival_q[slice]  <= head_arrival[slice];
        aside_arrival_q[slice] <= aside_arrival[slice];
      end
    end
  end

  function automatic logic waits_longer(stamp_t elapsed, logic [31:0] arrival, int slice,
                                        stamp_t sent, logic [31:0] sent_arrival, int sent_at);
    if (elapsed != sent) return elapsed > sent;
    if (arrival != sent_arrival) return arrival < sent_arrival;
    return slice < sent_at;
  endfunction

  logic        write_passes_older;
  stamp_t      sent_elapsed;
  logic [31:0] sent_arrival;
  int          sent_slice;

  always_comb begin
    write_passes_older = 1'b0;
    sent_elapsed       = '0;
    sent_arrival       = '0;
    sent_slice         = 0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (write_grant[slice]) begin
        sent_slice   = slice;
        sent_elapsed = stamp_q - (write_from_aside[slice] ? aside_stamp[slice]
            : xbar_link_lreq_stamp[slice]);
        sent_arrival = write_from_aside[slice] ? aside_arrival[slice] : head_arrival[slice];
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (slice != sent_slice) begin
        if (aside_live[slice] && line_key(aside_request[slice].line_addr) == line_key(issue_track_write_entry.line_addr)
            && waits_longer(stamp_q - aside_stamp[slice], aside_arrival[slice], slice,
            sent_elapsed, sent_arrival, sent_slice)) begin
          write_passes_older = 1'b1;
        end
        if (head_live[slice] && line_key(xbar_link_lreq[slice].line_addr) == line_key(issue_track_write_entry.line_addr)
            && waits_longer(stamp_q - xbar_link_lreq_stamp[slice], head_arrival[slice], slice,
            sent_elapsed, sent_arrival, sent_slice)) begin
          write_passes_older = 1'b1;
        end
      end
    end
  end

  a_write_key_order :
  assert property (@(posedge clk) disable iff (checks_off) write_go |-> !write_passes_older)
  else $error("write to line %h passes an older request of its line key in another slice",
              issue_track_write_entry.line_addr);

  // One discard per class, from different slices
  a_discard_picks :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      discard_fill_pick
  ) && $onehot0(
      discard_write_pick
  ) && (discard_fill_pick & discard_write_pick) == '0)
  else $error("discard slots picked badly");

  a_discard_handshake :
  assert property (@(posedge clk) disable iff (checks_off) $countones(
      {head_discarded, aside_discarded}
  ) == $countones(
      {issue_cmp_discard_valid && cmp_issue_discard_ready,
                     issue_cmp_write_discard_valid && cmp_issue_write_discard_ready}
  ))
  else $error("discard without its answer slot");

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    // A head leaves by one way only, and only when it is there
    a_head_one_exit :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(
        {head_sent[slice], head_moved[slice], head_discarded[slice]}
    ))
    else $error("slice %0d head leaves two ways", slice);

    a_ready_with_valid :
    assert property (@(posedge clk) disable iff (checks_off)
        link_xbar_lreq_ready[slice] |-> xbar_link_lreq_valid[slice])
    else $error("slice %0d head taken while not valid", slice);

    a_aside_one_exit :
    assert property (@(posedge clk) disable iff (checks_off)
        !(aside_sent[slice] && aside_discarded[slice]))
    else $error("slice %0d aside request both sent and discarded", slice);

    // A head sent straight from the queue matches no live write tracker
    a_head_key_clear :
    assert property (@(posedge clk) disable iff (checks_off)
        head_sent[slice] |-> track_issue_head_match[slice] == '0)
    else $error("slice %0d head sent past a live write of its line key", slice);

    a_head_slice_field :
    assert property (@(posedge clk) disable iff (checks_off)
        xbar_link_lreq_valid[slice] && xbar_link_lreq[slice].kind != LREQ_WRITE
        |-> xbar_link_lreq[slice].slice == SLICE_ID_W'(slice))
    else $error("slice %0d queue head names another slice", slice);

    // Cases the tests must reach
    c_head_moved :
    cover property (@(posedge clk) disable iff (checks_off) head_moved[slice]);

    c_head_moved_as_aside_leaves :
    cover property (@(posedge clk) disable iff (checks_off)
        head_moved[slice] && (aside_sent[slice] || aside_discarded[slice]));

    c_aside_and_head_sent :
    cover property (@(posedge clk) disable iff (checks_off) aside_sent[slice] && head_sent[slice]);

    c_head_discarded :
    cover property (@(posedge clk) disable iff (checks_off) head_discarded[slice]);

    c_aside_discarded :
    cover property (@(posedge clk) disable iff (checks_off) aside_discarded[slice]);

    // An aside head that is free to leave goes within NUM_SLICES such
    // cycles: sent once its line is free and its channel open, where the
    // round robin passes it over at most NUM_SLICES - 1 times, or discarded
    // once expired, when its discard slot is ready and takes no older request
    // of another slice and, for a write, no expired read of its own slice head
    logic                          aside_free_send;
    logic                          aside_free_discard;
    logic                          aside_free;
    logic                          aside_left;
    logic                          aside_blocked;
    logic [PASS_W-1:0]             aside_passed_q;

    assign aside_free_send = (read_from_aside[slice] && link_running && read_credit_available
        && track_issue_read_free) || (write_from_aside[slice] && link_running
        && write_credit_available && track_issue_write_free);
    assign aside_free_discard = (fill_candidate_aside[slice] && cmp_issue_discard_ready
        && (discard_fill_pick & ~(NUM_SLICES'(1) << slice)) == '0)
        || (write_candidate_aside[slice] && cmp_issue_write_discard_ready
        && !discard_fill_pick[slice] && (discard_write_pick & ~(NUM_SLICES'(1) << slice)) == '0);
    assign aside_free = aside_free_send || aside_free_discard;
    assign aside_left = aside_sent[slice] || aside_discarded[slice];
    assign aside_blocked = track_issue_head_match[NUM_SLICES+slice] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_passed_q <= '0;
      end else if (aside_left || aside_blocked) begin
        aside_passed_q <= '0;
      end else if (aside_free) begin
        aside_passed_q <= aside_passed_q + PASS_W'(1);
      end
    end

    a_aside_free_leaves :
    assert property (@(posedge clk) disable iff (checks_off)
        aside_free && !aside_left |-> aside_passed_q != PASS_W'(NUM_SLICES - 1))
    else $error("slice %0d aside head passed over while free to leave", slice);

    bth_handshake_chk #(
        .WIDTH($bits(slice_link_req_t))
    ) u_head_handshake_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (xbar_link_lreq_valid[slice]),
        .ready  (link_xbar_lreq_ready[slice]),
        .payload(xbar_link_lreq[slice])
    );
  end


  // Expiry map of the tick count
  function automatic logic [2**STAMP_W-1:0] expired_stamps(stamp_t now);
    logic [2**STAMP_W-1:0] expired;
    for (int stamp = 0; stamp < 2 ** STAMP_W; stamp++) begin
      expired[stamp] = stamp_age(now, stamp_t'(stamp)) == AGE_EXPIRED;
    end
    return expired;
  endfunction

  assert property (@(posedge clk) disable iff (checks_off) stamp_expired_q == expired_stamps(
      stamp_q
  ))
  else $error("expiry map %h disagrees with tick count %0d", stamp_expired_q, stamp_q);

  // Cover points, the same-line rule
  c_aside_sent :
  cover property (@(posedge clk) disable iff (checks_off) |aside_sent);

endmodule
