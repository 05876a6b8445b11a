// Request side of one link with two slice queues and their aside queues,
// against a model of the write trackers
module formal_link_aside_two
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int ROWS = 2,
    localparam int SLICES = 2,
    localparam int TRACKED_TRACKERS = 4,
    localparam int PICK_W = $clog2(TRACKED_TRACKERS)
) (
    input logic clk,
    input logic rst_n,

    // Link and channel state
    input logic              link_running,
    input logic              read_credit_available,
    input logic              write_credit_available,
    input logic              read_tracker_free,
    input logic              write_tracker_offered,
    input logic [PICK_W-1:0] write_pick,
    input logic              tick,
    input logic              discard_ready,
    input logic              write_discard_ready,

    // Next request of each slice queue
    input logic       [SLICES-1:0]      next_valid,
    input lreq_kind_e [SLICES-1:0]      next_kind,
    input logic       [SLICES-1:0]      next_marked,
    input logic       [SLICES-1:0][2:0] next_line,
    input stamp_t     [SLICES-1:0]      next_stamp,

    // Answers and timeouts of the write trackers
    input logic              answer_valid,
    input logic [PICK_W-1:0] answer_tracker,
    input logic              timeout_valid,
    input logic [PICK_W-1:0] timeout_tracker
);

  logic started_q = 1'b0;
  logic checks_on;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  // Each line belongs to one slice. Slice 1 sets address bits 2 and 22, which
  // cancel in the hash, so every line of slice 1 shares its hash with a line
  // of slice 0, and lines 0 and 5 of one slice share a hash too.
  function automatic line_addr_t line_of(int slice, logic [2:0] line);
    line_addr_t address;
    address     = '0;
    address[0]  = line[0];
    address[1]  = line[1];
    address[20] = line[2];
    if (slice == 1) begin
      address[2]  = 1'b1;
      address[22] = 1'b1;
    end
    return address;
  endfunction

  // ---------------------------------------------------------------------------
  // Slice queue heads
  // ---------------------------------------------------------------------------
  // Each head is a register that holds its request until the link takes it.
  // Data fields are cut to zero.
  logic            lreq_valid[SLICES];
  slice_link_req_t lreq      [SLICES];
  stamp_t          lreq_stamp[SLICES];
  logic            lreq_ready[SLICES];
  stamp_t          link_stamp;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_head
    logic            head_valid_q;
    slice_link_req_t head_q;
    stamp_t          head_stamp_q;
    slice_link_req_t next_request;

    always_comb begin
      next_request           = '0;
      next_request.kind      = next_kind[slice];
      next_request.line_addr = line_of(slice, next_line[slice]);
      next_request.slice     = SLICE_ID_W'(slice);
      if (next_kind[slice] == LREQ_ATOMIC || (next_kind[slice] == LREQ_WRITE && next_marked[slice])) begin
        next_request.atom_op = ATOM_ADD;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
        head_q       <= '0;
        head_stamp_q <= '0;
      end else if (!head_valid_q || lreq_ready[slice]) begin
        head_valid_q <= next_valid[slice];
        head_q       <= next_request;
        head_stamp_q <= next_stamp[slice];
      end
    end

    always_comb begin
      if (checks_on) begin
        assume (next_kind[slice] != 2'd3);
      end
    end

    assign lreq_valid[slice] = head_valid_q;
    assign lreq[slice]       = head_q;
    assign lreq_stamp[slice] = head_stamp_q;
  end

  // ---------------------------------------------------------------------------
  // Write trackers
  // ---------------------------------------------------------------------------
  // Four write trackers stand for the 128, by the rules of the one-slice
  // harness: allocation only when offered free, an answer only for a live
  // tracker, and one timeout while live.
  logic       [TRACKED_TRACKERS-1:0] tracker_live_q;
  logic       [TRACKED_TRACKERS-1:0] tracker_timed_out_q;
  line_hash_t                        tracker_hash_q       [TRACKED_TRACKERS];
  logic       [TRACKED_TRACKERS-1:0] release_small;
  logic       [TRACKED_TRACKERS-1:0] failed_small;
  logic                              write_free;
  line_hash_t                        head_hash            [2*SLICES];
  logic       [        TRACKERS-1:0] head_match           [2*SLICES];
  logic                              write_alloc;
  line_hash_t                        write_hash;

  assign write_free = write_tracker_offered && tracker_live_q != '1;

  always_comb begin
    if (checks_on) begin
      if (tracker_live_q != '1) begin
        assume (!tracker_live_q[write_pick]);
      end
      if (answer_valid) begin
        assume (tracker_live_q[answer_tracker]);
      end
      if (timeout_valid) begin
        assume (tracker_live_q[timeout_tracker] && !tracker_timed_out_q[timeout_tracker]);
        assume (!(answer_valid && answer_tracker == timeout_tracker));
      end
    end
  end

  always_comb begin
    release_small = '0;
    failed_small  = '0;
    if (answer_valid) begin
      release_small[answer_tracker] = 1'b1;
    end
    if (timeout_valid) begin
      failed_small[timeout_tracker] = 1'b1;
    end
  end

  for (genvar row = 0; row < 2 * SLICES; row++) begin : g_match
    for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_tracker
      if (tracker < TRACKED_TRACKERS) begin : g_live
        assign head_match[row][tracker] = tracker_live_q[tracker]
            && tracker_hash_q[tracker] == head_hash[row];
      end else begin : g_none
        assign head_match[row][tracker] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_live_q      <= '0;
      tracker_timed_out_q <= '0;
    end else begin
      for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
        if (write_alloc && write_pick == PICK_W'(tracker)) begin
          tracker_live_q[tracker]      <= 1'b1;
          tracker_timed_out_q[tracker] <= 1'b0;
        end else if (release_small[tracker]) begin
          tracker_live_q[tracker]      <= 1'b0;
          tracker_timed_out_q[tracker] <= 1'b0;
        end else if (timeout_valid && timeout_tracker == PICK_W'(tracker)) begin
          tracker_timed_out_q[tracker] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
      if (write_alloc && write_pick == PICK_W'(tracker)) begin
        tracker_hash_q[tracker] <= write_hash;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic            discard_valid;
  requester_info_t discard;
  logic            write_discard_valid;
  requester_info_t write_discard;
  logic            rd_valid;
  link_msg_t       rd_msg;
  logic            wr_valid;
  link_msg_t       wr_msg;

  bth_link_issue #(
      .NUM_SLICES(SLICES),
      .ASIDE_ROWS(ROWS)
  ) u_issue (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .link_running                 (link_running),
      .link_reset_due               (1'b0),
      .link_reset_grants            (16'h0),
      .issue_reset_sent             (),
      .read_credit_available        (read_credit_available),
      .write_credit_available       (write_credit_available),
      .issue_read_sent              (),
      .issue_write_sent             (),
      .xbar_link_lreq_valid         (lreq_valid),
      .xbar_link_lreq               (lreq),
      .xbar_link_lreq_stamp         (lreq_stamp),
      .link_xbar_lreq_ready         (lreq_ready),
      .link_xbar_lreq_stamp         (link_stamp),
      .track_issue_tick             (tick),
      .issue_track_read_alloc       (),
      .issue_track_read_age         (),
      .issue_track_read_entry       (),
      .track_issue_read_free        (read_tracker_free),
      .track_issue_read_index       ('0),
      .issue_track_write_alloc      (write_alloc),
      .issue_track_write_age        (),
      .issue_track_write_hash       (write_hash),
      .issue_track_write_entry      (),
      .track_issue_write_free       (write_free),
      .track_issue_write_index      (TRACKER_W'(write_pick)),
      .issue_track_head_hash        (head_hash),
      .track_issue_head_match       (head_match),
      .track_issue_write_release    (TRACKERS'(release_small)),
      .track_issue_write_failed     (TRACKERS'(failed_small)),
      .issue_cmp_discard_valid      (discard_valid),
      .issue_cmp_discard            (discard),
      .cmp_issue_discard_ready      (discard_ready),
      .issue_cmp_write_discard_valid(write_discard_valid),
      .issue_cmp_write_discard      (write_discard),
      .cmp_issue_write_discard_ready(write_discard_ready),
      .bth_link_rd_valid            (rd_valid),
      .bth_link_rd_msg              (rd_msg),
      .bth_link_wr_valid            (wr_valid),
      .bth_link_wr_msg              (wr_msg)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Nothing is sent while a write of its line hash is outstanding, whichever
  // slice sent that write
  always_comb begin
    if (checks_on) begin
      for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
        if (rd_valid) begin
          assert (!(tracker_live_q[tracker] && tracker_hash_q[tracker] == line_hash(rd_msg.line_addr)));
        end
        if (wr_valid) begin
          assert (!(tracker_live_q[tracker] && tracker_hash_q[tracker] == line_hash(wr_msg.line_addr)));
        end
      end
    end
  end

  // Expired requests of one class are discarded oldest first across the
  // slices: no other slice offers an older one of that class in the cycle a
  // discard slot takes a request. The write slot leaves out the slice that
  // the fill slot took.
  always_comb begin
    if (checks_on) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int other = 0; other < SLICES; other++) begin
          if (other != slice && discard_valid && discard_ready && u_issue.discard_fill_pick[slice]
              && u_issue.fill_candidate[other]) begin
            assert (u_issue.fill_elapsed[other] <= u_issue.fill_elapsed[slice]);
          end
          if (other != slice && write_discard_valid && write_discard_ready
              && u_issue.discard_write_pick[slice] && u_issue.write_candidate[other]
              && !u_issue.discard_fill_pick[other]) begin
            assert (u_issue.write_elapsed[other] <= u_issue.write_elapsed[slice]);
          end
        end
        if (discard_valid && discard_ready && u_issue.discard_fill_pick[slice]) begin
          assert (discard.slice == SLICE_ID_W'(slice));
        end
        if (write_discard_valid && write_discard_ready && u_issue.discard_write_pick[slice]) begin
          assert (write_discard.slice == SLICE_ID_W'(slice));
        end
      end
    end
  end

  // An aside head that is free to leave is passed over at most once by the
  // round robin between the two slices, and a free expired one leaves at once
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_free
    logic aside_free_send;
    logic aside_free_discard;
    logic aside_left;
    logic aside_passed_q;
    logic other_free_q;

    assign aside_free_send = (u_issue.read_from_aside[slice] && link_running
        && read_credit_available && read_tracker_free)
        || (u_issue.write_from_aside[slice] && link_running && write_credit_available
        && write_free);
    assign aside_free_discard = (u_issue.fill_candidate_aside[slice] && discard_ready
        && !u_issue.discard_fill_pick[1-slice])
        || (u_issue.write_candidate_aside[slice] && write_discard_ready
        && !u_issue.discard_fill_pick[slice] && !u_issue.discard_write_pick[1-slice]);
    assign aside_left = u_issue.aside_sent[slice] || u_issue.aside_discarded[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_passed_q <= 1'b0;
      end else if (aside_left || u_issue.g_slice[slice].aside_blocked) begin
        aside_passed_q <= 1'b0;
      end else if (aside_free_send || aside_free_discard) begin
        aside_passed_q <= 1'b1;
      end
    end

    always_comb begin
      if (checks_on) begin
        if (aside_free_discard) begin
          assert (aside_left);
        end
        if (aside_free_send && aside_passed_q) begin
          assert (aside_left);
        end
        cover (aside_free_send && !aside_left);
        cover (aside_free_send && aside_passed_q && aside_left);
      end
    end
  end

  // Cases the proof must reach: a slice's aside head held by a write of the
  // other slice's line of the same hash, and both discard slots taking one
  // request each from different slices
  always_comb begin
    if (checks_on) begin
      cover (u_issue.g_slice[0].u_aside.aside_valid && u_issue.g_slice[0].aside_blocked
          && wr_valid && wr_msg.line_addr[2]);
      cover (discard_valid && discard_ready && write_discard_valid && write_discard_ready
          && discard.slice != write_discard.slice);
    end
  end

endmodule
