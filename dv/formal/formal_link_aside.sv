// Request side of one link with one slice queue and its aside queue, against
// a model of the write trackers, with two tracked requests
module formal_link_aside
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int ROWS = 4,
    parameter bit ORDER = 1'b1,
    parameter bit FENCES = 1'b1,
    parameter bit DEPARTURES = 1'b1,
    parameter bit PROGRESS = 1'b0,
    parameter bit PROGRESS_INVARIANTS = 1'b1,
    parameter bit RESET_ANY = 1'b0,
    parameter int ANSWER_BOUND = 4,
    parameter int CHANNEL_GAP = 1,
    parameter int EXPIRED_AHEAD = 1,
    parameter int HEAD_WAIT = ANSWER_BOUND + 2 + (EXPIRED_AHEAD + 1) * CHANNEL_GAP + EXPIRED_AHEAD,
    localparam int TRACKED_TRACKERS = 4,
    localparam int PICK_W = $clog2(TRACKED_TRACKERS),
    localparam int ENTRY_W = $clog2(ROWS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Link and channel state
    input logic link_running,
    input logic read_credit_available,
    input logic write_credit_available,
    input logic read_tracker_free,
    input logic write_tracker_offered,
    input logic [PICK_W-1:0] write_pick,
    input logic tick,
    input logic discard_ready,
    input logic write_discard_ready,

    // Next request of the slice queue
    input logic             next_valid,
    input lreq_kind_e       next_kind,
    input logic             next_marked,
    input logic       [2:0] next_line,
    input stamp_t           next_stamp,
    input logic       [1:0] next_mark,

    // Answers and timeouts of the write trackers
    input logic              answer_valid,
    input logic [PICK_W-1:0] answer_tracker,
    input logic              answer_ack,
    input logic              timeout_valid,
    input logic [PICK_W-1:0] timeout_tracker
);

  typedef enum logic [1:0] {
    TRACK_AHEAD,
    TRACK_HEAD,
    TRACK_ASIDE,
    TRACK_GONE
  } track_state_e;

  typedef enum logic [1:0] {
    WRITE_WAITING,
    WRITE_SENT,
    WRITE_ACKED,
    WRITE_FAILED
  } write_fate_e;

  logic started_q = 1'b0;
  logic checks_on;
  track_state_e first_state_q;
  track_state_e second_state_q;
  stamp_t now_q;

  // Reset in the first cycle, and with RESET_ANY in any later cycle as well
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else if (!RESET_ANY) begin
      assume (rst_n);
    end
  end
  assign checks_on = started_q && rst_n;

  // Every reset starts a new epoch, which each request carries in ctx[3]
  logic reset_epoch_q = 1'b0;
  logic rst_n_prev_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_prev_q <= rst_n;
    if (rst_n_prev_q && !rst_n) begin
      reset_epoch_q <= !reset_epoch_q;
    end
  end

  // Eight lines on address bits 0, 1 and 20, so that pairs such as 0 and 5
  // are different lines of one hash
  function automatic line_addr_t line_of(logic [2:0] line);
    line_addr_t address;
    address     = '0;
    address[0]  = line[0];
    address[1]  = line[1];
    address[20] = line[2];
    return address;
  endfunction

  // ---------------------------------------------------------------------------
  // Slice queue head
  // ---------------------------------------------------------------------------
  // The queue is proved in order on its own, so its head is modelled here as
  // a register that holds each request until the link takes it. Data fields
  // are cut to zero, and ctx carries the mark of a tracked request.
  logic            head_valid_q;
  slice_link_req_t head_q;
  stamp_t          head_stamp_q;
  logic      [2:0] head_line_q;
  logic      [1:0] head_mark_q;
  logic            head_load;
  logic            last_marked_q;
  logic            head_after_marked_q;
  logic            last_moved_q;
  logic      [2:0] last_line_q;
  logic      [1:0] last_mark_q;
  slice_link_req_t next_request;

  logic            lreq_valid         [1];
  slice_link_req_t lreq               [1];
  stamp_t          lreq_stamp         [1];
  logic            lreq_ready         [1];
  stamp_t          link_stamp;

  assign lreq_valid[0] = head_valid_q;
  assign lreq[0]       = head_q;
  assign lreq_stamp[0] = head_stamp_q;
  assign head_load     = !head_valid_q || lreq_ready[0];

  always_comb begin
    next_request           = '0;
    next_request.kind      = next_kind;
    next_request.line_addr = line_of(next_line);
    next_request.ctx       = ctx_t'(next_mark);
    next_request.ctx[3]    = RESET_ANY && reset_epoch_q;
    if (next_kind == LREQ_ATOMIC || (next_kind == LREQ_WRITE && next_marked)) begin
      next_request.atom_op = ATOM_ADD;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      head_q        <= '0;
      head_stamp_q  <= '0;
      head_line_q   <= '0;
      head_mark_q   <= '0;
      last_marked_q <= 1'b0;
      head_after_marked_q <= 1'b0;
      last_line_q   <= '0;
      last_mark_q   <= '0;
    end else if (head_load) begin
      head_valid_q <= next_valid;
      head_q       <= next_request;
      head_stamp_q <= next_stamp;
      head_line_q  <= next_line;
      head_mark_q  <= next_mark;
      head_after_marked_q <= last_marked_q;
      if (next_valid) begin
        last_marked_q <= next_kind == LREQ_WRITE && next_marked;
        last_line_q   <= next_line;
        last_mark_q   <= next_mark;
      end
    end
  end

  // Whether the last request taken from the slice queue stood aside
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_moved_q <= 1'b0;
    end else if (head_valid_q && lreq_ready[0]) begin
      last_moved_q <= u_issue.head_moved[0];
    end
  end

  // The slice pushes a marked writeback and its far atomic back to back.
  // Each tracked mark is given once, the first ahead of the second.
  always_comb begin
    if (checks_on && head_load && next_valid) begin
      assume (next_kind != 2'd3);
      if (last_marked_q) begin
        assume (next_kind == LREQ_ATOMIC && next_line == last_line_q);
      end
      assume (next_mark != 2'd3);
      if (next_mark == 2'd1) begin
        assume (first_state_q == TRACK_AHEAD);
      end
      if (next_mark == 2'd2) begin
        assume (first_state_q != TRACK_AHEAD && second_state_q == TRACK_AHEAD);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write trackers
  // ---------------------------------------------------------------------------
  // Four write trackers stand for the 128. A tracker is live from its
  // allocation to its answer, an answer comes only for a live tracker, and a
  // timeout marks a live tracker failed once while it stays live for its late
  // answer. Read trackers are not modelled: only their free signal is used.
  logic       [TRACKED_TRACKERS-1:0] tracker_live_q;
  logic       [TRACKED_TRACKERS-1:0] tracker_timed_out_q;
  line_hash_t                        tracker_hash_q       [TRACKED_TRACKERS];
  logic       [TRACKED_TRACKERS-1:0] release_small;
  logic       [TRACKED_TRACKERS-1:0] failed_small;
  logic       [        TRACKERS-1:0] write_release;
  logic       [        TRACKERS-1:0] write_failed;
  logic                              write_free;
  logic       [       TRACKER_W-1:0] write_index;
  line_hash_t                        head_hash            [2];
  logic       [        TRACKERS-1:0] head_match           [2];
  logic                              write_alloc;
  line_hash_t                        write_hash;

  assign write_free  = write_tracker_offered && tracker_live_q != '1;
  assign write_index = TRACKER_W'(write_pick);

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
      failed_small[answer_tracker]  = !answer_ack;
    end
    if (timeout_valid) begin
      failed_small[timeout_tracker] = 1'b1;
    end
  end

  assign write_release = TRACKERS'(release_small);
  assign write_failed  = TRACKERS'(failed_small);

  for (genvar row = 0; row < 2; row++) begin : g_match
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
  logic            read_sent;
  logic            write_sent;
  logic            discard_valid;
  requester_info_t discard;
  logic            write_discard_valid;
  requester_info_t write_discard;
  logic            rd_valid;
  link_msg_t       rd_msg;
  logic            wr_valid;
  link_msg_t       wr_msg;

  bth_link_issue #(
      .NUM_SLICES(1),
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
      .issue_read_sent              (read_sent),
      .issue_write_sent             (write_sent),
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
      .track_issue_write_index      (write_index),
      .issue_track_head_hash        (head_hash),
      .track_issue_head_match       (head_match),
      .track_issue_write_release    (write_release),
      .track_issue_write_failed     (write_failed),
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
  // Departures
  // ---------------------------------------------------------------------------
  // A request leaves the link's queues when it goes on the rd or wr channel or
  // into a discard slot. Standing aside is followed inside the unit.
  logic                    fill_discarded;
  logic                    write_discarded;
  logic                    head_moved;
  logic                    aside_left;
  logic      [ENTRY_W-1:0] aside_count_q;
  logic      [        2:0] first_leaves;
  logic      [        2:0] second_leaves;
  logic                    first_departs;
  logic                    second_departs;

  assign fill_discarded = discard_valid && discard_ready;
  assign write_discarded = write_discard_valid && write_discard_ready;
  assign head_moved = u_issue.head_moved[0];
  assign aside_left = u_issue.g_slice[0].u_aside.aside_left;

  function automatic logic [2:0] departures(logic [1:0] mark);
    return 3'(rd_valid && rd_msg.ctx[1:0] == mark) + 3'(wr_valid && wr_msg.ctx[1:0] == mark)
        + 3'(fill_discarded && discard.ctx[1:0] == mark)
        + 3'(write_discarded && write_discard.ctx[1:0] == mark);
  endfunction

  assign first_leaves  = departures(2'd1);
  assign second_leaves = departures(2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_count_q <= '0;
    end else begin
      aside_count_q <= aside_count_q + ENTRY_W'(head_moved) - ENTRY_W'(aside_left);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked requests
  // ---------------------------------------------------------------------------
  logic         [ENTRY_W-1:0] first_position_q;
  logic         [ENTRY_W-1:0] second_position_q;
  logic         [        2:0] first_line_q;
  logic         [        2:0] second_line_q;
  lreq_kind_e                 first_kind_q;
  lreq_kind_e                 second_kind_q;
  logic                       first_marked_q;
  logic                       first_from_head_q;
  logic                       first_follower_aside_q;
  logic                       second_after_first_q;
  logic                       second_after_marked_q;

  // Where the tracked request leaves from in this cycle
  assign first_departs = (first_state_q == TRACK_HEAD && lreq_ready[0] && !head_moved)
      || (first_state_q == TRACK_ASIDE && aside_left && first_position_q == '0);
  assign second_departs = (second_state_q == TRACK_HEAD && lreq_ready[0] && !head_moved)
      || (second_state_q == TRACK_ASIDE && aside_left && second_position_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_state_q    <= TRACK_AHEAD;
      first_position_q <= '0;
      first_line_q     <= '0;
      first_kind_q     <= LREQ_READ;
      first_marked_q   <= 1'b0;
      first_from_head_q <= 1'b0;
      first_follower_aside_q <= 1'b0;
    end else begin
      case (first_state_q)
        TRACK_AHEAD: begin
          if (head_load && next_valid && next_mark == 2'd1) begin
            first_state_q  <= TRACK_HEAD;
            first_line_q   <= next_line;
            first_kind_q   <= next_kind;
            first_marked_q <= next_kind == LREQ_WRITE && next_marked;
            first_from_head_q <= 1'b0;
            first_follower_aside_q <= 1'b0;
          end
        end
        TRACK_HEAD: begin
          if (lreq_ready[0] && head_moved) begin
            first_state_q    <= TRACK_ASIDE;
            first_position_q <= aside_count_q - ENTRY_W'(aside_left);
          end else if (lreq_ready[0]) begin
            first_state_q          <= TRACK_GONE;
            first_from_head_q      <= 1'b1;
            first_follower_aside_q <= 1'b0;
          end
        end
        TRACK_ASIDE: begin
          if (aside_left) begin
            if (first_position_q == '0) begin
              first_state_q          <= TRACK_GONE;
              first_follower_aside_q <= u_issue.g_slice[0].u_aside.atomic_follows_aside;
            end else begin
              first_position_q <= first_position_q - ENTRY_W'(1);
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_state_q        <= TRACK_AHEAD;
      second_position_q     <= '0;
      second_line_q         <= '0;
      second_kind_q         <= LREQ_READ;
      second_after_first_q  <= 1'b0;
      second_after_marked_q <= 1'b0;
    end else begin
      case (second_state_q)
        TRACK_AHEAD: begin
          if (head_load && next_valid && next_mark == 2'd2) begin
            second_state_q        <= TRACK_HEAD;
            second_line_q         <= next_line;
            second_kind_q         <= next_kind;
            second_after_first_q  <= last_mark_q == 2'd1;
            second_after_marked_q <= last_marked_q;
          end
        end
        TRACK_HEAD: begin
          if (lreq_ready[0] && head_moved) begin
            second_state_q    <= TRACK_ASIDE;
            second_position_q <= aside_count_q - ENTRY_W'(aside_left);
          end else if (lreq_ready[0]) begin
            second_state_q <= TRACK_GONE;
          end
        end
        TRACK_ASIDE: begin
          if (aside_left) begin
            if (second_position_q == '0) begin
              second_state_q <= TRACK_GONE;
            end else begin
              second_position_q <= second_position_q - ENTRY_W'(1);
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Fate of the first request when it is a marked writeback: sent and then
  // acknowledged, or failed by another answer, a timeout or an unsent expiry
  write_fate_e              first_fate_q;
  logic        [PICK_W-1:0] first_tracker_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_fate_q    <= WRITE_WAITING;
      first_tracker_q <= '0;
    end else begin
      case (first_fate_q)
        WRITE_WAITING: begin
          if (wr_valid && wr_msg.ctx == ctx_t'(1)) begin
            first_fate_q    <= WRITE_SENT;
            first_tracker_q <= write_pick;
          end else if (first_leaves != '0) begin
            first_fate_q <= WRITE_FAILED;
          end
        end
        WRITE_SENT: begin
          if (failed_small[first_tracker_q]) begin
            first_fate_q <= WRITE_FAILED;
          end else if (release_small[first_tracker_q]) begin
            first_fate_q <= WRITE_ACKED;
          end
        end
        default: ;
      endcase
    end
  end

  // Age of the second request by the timeout rule: ticks since its stamp,
  // from the stamp in its first cycle at the head, counted up to 64
  logic         second_fresh_q;
  stamp_t       second_stamp_q;
  logic   [6:0] second_elapsed_q;
  logic   [6:0] second_elapsed;
  logic         second_late;
  logic         second_fenced_by_first;
  logic         second_fence_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_fresh_q   <= 1'b0;
      second_stamp_q   <= '0;
      second_elapsed_q <= '0;
    end else begin
      second_fresh_q <= second_state_q == TRACK_AHEAD && head_load && next_valid
          && next_mark == 2'd2;
      if (second_state_q == TRACK_AHEAD && head_load && next_valid && next_mark == 2'd2) begin
        second_stamp_q <= next_stamp;
      end
      second_elapsed_q <= (tick && second_elapsed < 7'd64) ? second_elapsed + 7'd1 : second_elapsed;
    end
  end

  assign second_elapsed = second_fresh_q ? {1'b0, stamp_t'(now_q - second_stamp_q)} : second_elapsed_q;
  assign second_late = second_elapsed >= 7'(AGE_EXPIRED);
  assign second_fenced_by_first = second_after_first_q && first_marked_q;
  assign second_fence_known = !second_after_marked_q || second_fenced_by_first;

  // Tick count mirror
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (tick) begin
      now_q <= now_q + stamp_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on) begin
      // Model alignment
      assert (link_stamp == now_q);
      assert (aside_count_q == u_issue.g_slice[0].u_aside.u_queue.count_q);
      if (first_state_q == TRACK_ASIDE) begin
        assert (first_position_q < aside_count_q);
      end
      if (second_state_q == TRACK_ASIDE) begin
        assert (second_position_q < aside_count_q);
        if (first_state_q == TRACK_ASIDE) begin
          assert (first_position_q < second_position_q);
        end
      end

      // Nothing lost, duplicated or made up: each tracked request leaves
      // once, from the place it holds in the queues, and nothing else carries
      // its mark
      if (DEPARTURES) begin
        assert (first_leaves == 3'(first_departs));
        assert (second_leaves == 3'(second_departs));
      end

      // Requests of one line hash leave in the order they entered
      if (ORDER && second_leaves != '0
          && line_hash(line_of(second_line_q)) == line_hash(line_of(first_line_q))) begin
        assert (first_state_q == TRACK_GONE);
      end

      // Nothing is sent while a write of its line hash is outstanding
      if (rd_valid) begin
        assert (rd_msg.op == MSG_RD);
        for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
          assert (!(tracker_live_q[tracker] && tracker_hash_q[tracker] == line_hash(rd_msg.line_addr)));
        end
      end
      if (wr_valid) begin
        for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
          assert (!(tracker_live_q[tracker] && tracker_hash_q[tracker] == line_hash(wr_msg.line_addr)));
        end
      end

      // A far atomic behind its marked writeback is sent only once that
      // write has been acknowledged
      if (FENCES && wr_valid && wr_msg.ctx == ctx_t'(2) && second_fenced_by_first) begin
        assert (first_fate_q == WRITE_ACKED);
      end

      // A far atomic is refused only for its own failed writeback: otherwise
      // it is discarded only once it has expired
      if (FENCES && second_kind_q == LREQ_ATOMIC && second_fence_known
          && !(second_fenced_by_first && first_fate_q == WRITE_FAILED)
          && ((fill_discarded && discard.ctx == ctx_t'(2))
          || (write_discarded && write_discard.ctx == ctx_t'(2)))) begin
        assert (second_late);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // The fairness the bound rests on. The channels, their trackers and the
  // discard slots are all open at least once in every CHANNEL_GAP + 1
  // cycles. Each write tracker is answered at most ANSWER_BOUND + 1 cycles
  // after the cycle of its allocation, one answer a cycle. An expired aside
  // write yields its discard slot to at most EXPIRED_AHEAD expired slice heads.
  localparam int WAIT_W = $clog2(HEAD_WAIT + 2) + 1;
  localparam int AGE_W = $clog2(ANSWER_BOUND + 2);

  logic                          channel_open;
  logic [$clog2(CHANNEL_GAP+2)-1:0] closed_q;
  logic [AGE_W-1:0]              tracker_age_q [TRACKED_TRACKERS];
  logic                          aside_yield;
  logic [$clog2(EXPIRED_AHEAD+2)-1:0] yield_count_q;
  logic [WAIT_W-1:0]             aside_wait_q;
  logic                          aside_free;
  logic                          aside_blocked;
  logic [WAIT_W-1:0]             since_free_q;

  assign channel_open = link_running && read_credit_available && write_credit_available
      && read_tracker_free && write_free && discard_ready && write_discard_ready;
  assign aside_yield = u_issue.write_candidate_aside[0] && u_issue.discard_fill_pick[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q      <= '0;
      yield_count_q <= '0;
      aside_wait_q  <= '0;
    end else begin
      closed_q <= channel_open ? '0 : closed_q + 1'b1;
      if (aside_left || !u_issue.g_slice[0].u_aside.aside_valid) begin
        yield_count_q <= '0;
        aside_wait_q  <= '0;
      end else begin
        yield_count_q <= yield_count_q + aside_yield;
        aside_wait_q  <= aside_wait_q + 1'b1;
      end
    end
  end

  // Cycles the aside head has waited with its line free
  assign aside_blocked = u_issue.g_slice[0].aside_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_free_q <= '0;
    end else if (aside_left || !u_issue.g_slice[0].u_aside.aside_valid) begin
      since_free_q <= '0;
    end else if (!aside_blocked) begin
      since_free_q <= since_free_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
        tracker_age_q[tracker] <= '0;
      end
    end else begin
      for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
        if (write_alloc && write_pick == PICK_W'(tracker)) begin
          tracker_age_q[tracker] <= '0;
        end else if (tracker_live_q[tracker] && tracker_age_q[tracker] <= AGE_W'(ANSWER_BOUND)) begin
          tracker_age_q[tracker] <= tracker_age_q[tracker] + 1'b1;
        end
      end
    end
  end

  // The aside head is free to leave when its channel is open and its line
  // free, or when it has expired and its discard slot takes it
  assign aside_free = (u_issue.read_from_aside[0] && link_running && read_credit_available
      && read_tracker_free)
      || (u_issue.write_from_aside[0] && link_running && write_credit_available && write_free)
      || (u_issue.fill_candidate_aside[0] && discard_ready)
      || (u_issue.write_candidate_aside[0] && write_discard_ready && !u_issue.discard_fill_pick[0]);

  always_comb begin
    if (checks_on && PROGRESS) begin
      assume (channel_open || closed_q < CHANNEL_GAP);
      for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
        if (tracker_live_q[tracker] && tracker_age_q[tracker] >= AGE_W'(ANSWER_BOUND)) begin
          assume (answer_valid && answer_tracker == PICK_W'(tracker));
        end
      end
      if (aside_yield) begin
        assume (yield_count_q < EXPIRED_AHEAD);
      end

      // A free aside head leaves at once, and every aside head leaves
      // within HEAD_WAIT cycles
      if (aside_free) begin
        assert (aside_left);
      end
      if (u_issue.g_slice[0].u_aside.aside_valid) begin
        assert (aside_wait_q < WAIT_W'(HEAD_WAIT));
      end
      // Invariants for induction. A write of the aside head's hash was
      // allocated before the head came up, and none is allocated while it
      // waits, so it waits on its line for at most ANSWER_BOUND + 1 cycles,
      // and from then on only for closed channels and yields.
      if (PROGRESS_INVARIANTS) begin
        assert (closed_q <= CHANNEL_GAP);
        assert (yield_count_q <= EXPIRED_AHEAD);
        for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
          if (tracker_live_q[tracker]) begin
            assert (tracker_age_q[tracker] <= AGE_W'(ANSWER_BOUND));
            if (u_issue.g_slice[0].u_aside.aside_valid
                && tracker_hash_q[tracker] == head_hash[1]) begin
              assert (int'(tracker_age_q[tracker]) >= int'(aside_wait_q));
              assert (since_free_q == '0);
            end
          end
        end
        if (u_issue.g_slice[0].u_aside.aside_valid) begin
          assert (int'(aside_wait_q) <= int'(since_free_q) + ANSWER_BOUND + 1);
          assert (int'(since_free_q) <= int'(yield_count_q) * (CHANNEL_GAP + 1) + int'(closed_q));
        end else begin
          assert (aside_wait_q == '0 && since_free_q == '0 && yield_count_q == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  // Nothing that entered before a reset leaves after it, and the aside queue,
  // its line table, fences and ages come up empty
  logic aside_busy_prev_q = 1'b0;
  logic reset_hit_aside_q = 1'b0;

  always_ff @(posedge clk) begin
    aside_busy_prev_q <= rst_n && u_issue.g_slice[0].u_aside.aside_valid;
    if (started_q && !rst_n && aside_busy_prev_q) begin
      reset_hit_aside_q <= 1'b1;
    end
  end

  always_comb begin
    if (checks_on && RESET_ANY) begin
      cover (reset_hit_aside_q && aside_left);
      cover (reset_hit_aside_q && aside_left && first_state_q == TRACK_ASIDE
          && first_position_q == '0);
    end
  end

  always_comb begin
    if (checks_on && RESET_ANY) begin
      if (rd_valid) begin
        assert (rd_msg.ctx[3] == reset_epoch_q);
      end
      if (wr_valid) begin
        assert (wr_msg.ctx[3] == reset_epoch_q);
      end
      if (fill_discarded) begin
        assert (discard.ctx[3] == reset_epoch_q);
      end
      if (write_discarded) begin
        assert (write_discard.ctx[3] == reset_epoch_q);
      end
      if (!rst_n_prev_q) begin
        assert (!u_issue.g_slice[0].u_aside.aside_valid);
        assert (u_issue.g_slice[0].u_aside.u_queue.count_q == '0);
        assert (u_issue.g_slice[0].u_aside.slot_live == '0);
        assert (!u_issue.g_slice[0].u_aside.head_fence_q.valid);
        assert (!u_issue.g_slice[0].u_aside.aside_fence_q.valid);
        for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
          assert (!u_issue.g_slice[0].u_aside.slot_fence_q[slot].valid);
        end
        assert (!u_issue.g_slice[0].head_seen_q && !u_issue.g_slice[0].u_aside.aside_seen_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  // The aside queue read in its own order: the head register, then the rows
  // from the read base. These tie the queue, the line table and the tracked
  // requests together, so that the order and fence properties close by
  // k-induction. They hold only for rows in flops (ROWS up to 4 here).
  typedef struct packed {
    logic [ASIDE_SLOT_W-1:0] slot;
    stamp_t                  stamp;
    slice_link_req_t         request;
  } row_t;

  localparam int POINTER_W = $clog2(ROWS);

  logic                   queue_head_valid;
  row_t                   queue_head;
  logic [ ENTRY_W-1:0]    queue_stored;
  logic [POINTER_W-1:0]   queue_read_base;
  row_t                   queue_rows     [ROWS];
  row_t                   logical        [ROWS];
  logic [ ENTRY_W-1:0]    slot_count     [ASIDE_SLOTS];

  assign queue_head_valid = u_issue.g_slice[0].u_aside.u_queue.head_valid_q;
  assign queue_head = row_t'(u_issue.g_slice[0].u_aside.u_queue.head_data_q);
  assign queue_stored = ENTRY_W'(u_issue.g_slice[0].u_aside.u_queue.stored_count_q);
  assign queue_read_base = u_issue.g_slice[0].u_aside.u_queue.read_pointer_q
      + POINTER_W'(u_issue.g_slice[0].u_aside.u_queue.read_step_q);

  // The rows are read from the flop body, so the tasks that read them keep
  // the queue small enough for flops
  row_t queue_read_data;

  if (ORDER || FENCES || PROGRESS) begin : g_rows
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign queue_rows[row] = row_t'(u_issue.g_slice[0].u_aside.u_queue.u_ram.g_flop.storage_q[row]);
    end
    assign queue_read_data = row_t'(u_issue.g_slice[0].u_aside.u_queue.u_ram.g_flop.read_data_q);
  end else begin : g_no_rows
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign queue_rows[row] = '0;
    end
    assign queue_read_data = '0;
  end

  always_comb begin
    for (int index = 0; index < ROWS; index++) begin
      if (queue_head_valid) begin
        logical[index] = index == 0 ? queue_head
            : queue_rows[POINTER_W'(queue_read_base + POINTER_W'(index - 1))];
      end else begin
        logical[index] = queue_rows[POINTER_W'(queue_read_base + POINTER_W'(index))];
      end
    end
    for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
      slot_count[slot] = '0;
      for (int index = 0; index < ROWS; index++) begin
        if (ENTRY_W'(index) < aside_count_q && logical[index].slot == ASIDE_SLOT_W'(slot)) begin
          slot_count[slot] = slot_count[slot] + ENTRY_W'(1);
        end
      end
    end
  end

  always_comb begin
    if (checks_on && (ORDER || FENCES || PROGRESS)) begin
      // Queue bookkeeping
      assert (int'(aside_count_q) == int'(queue_head_valid) + int'(queue_stored));
      assert (aside_count_q <= ENTRY_W'(ROWS));
      assert (u_issue.g_slice[0].u_aside.u_queue.write_pointer_q
          == POINTER_W'(queue_read_base + POINTER_W'(queue_stored)));
      if (!u_issue.g_slice[0].u_aside.u_queue.active_q) begin
        assert (aside_count_q == '0 && !u_issue.g_slice[0].u_aside.u_queue.stored_ready_q);
      end
      assert (u_issue.g_slice[0].u_aside.u_queue.write_room_q == (aside_count_q != ENTRY_W'(ROWS)));
      if (u_issue.g_slice[0].u_aside.u_queue.stored_ready_q) begin
        assert (queue_stored != '0);
        assert (queue_read_data == queue_rows[queue_read_base]);
      end

      // Line table against the rows
      for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
        assert (u_issue.g_slice[0].u_aside.slot_entries_q[slot] == slot_count[slot]);
      end
      for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
        for (int other = slot + 1; other < ASIDE_SLOTS; other++) begin
          assert (!(u_issue.g_slice[0].u_aside.slot_live[slot]
              && u_issue.g_slice[0].u_aside.slot_live[other]
              && u_issue.g_slice[0].u_aside.slot_hash_q[slot]
              == u_issue.g_slice[0].u_aside.slot_hash_q[other]));
        end
      end
      for (int index = 0; index < ROWS; index++) begin
        if (ENTRY_W'(index) < aside_count_q) begin
          assert (u_issue.g_slice[0].u_aside.slot_hash_q[logical[index].slot]
              == line_hash(logical[index].request.line_addr));
        end
      end

      // Tracked requests: where each one is, and nowhere else
      for (int index = 0; index < ROWS; index++) begin
        if (ENTRY_W'(index) < aside_count_q) begin
          if (first_state_q == TRACK_ASIDE && ENTRY_W'(index) == first_position_q) begin
            assert (logical[index].request.ctx == ctx_t'(1));
            assert (logical[index].request.line_addr == line_of(first_line_q));
            assert (logical[index].request.kind == first_kind_q);
          end else begin
            assert (logical[index].request.ctx != ctx_t'(1));
          end
          if (second_state_q == TRACK_ASIDE && ENTRY_W'(index) == second_position_q) begin
            assert (logical[index].request.ctx == ctx_t'(2));
            assert (logical[index].request.line_addr == line_of(second_line_q));
            assert (logical[index].request.kind == second_kind_q);
          end else begin
            assert (logical[index].request.ctx != ctx_t'(2));
          end
        end
      end
      assert ((head_valid_q && head_mark_q == 2'd1) == (first_state_q == TRACK_HEAD));
      assert ((head_valid_q && head_mark_q == 2'd2) == (second_state_q == TRACK_HEAD));
      assert (head_q.ctx == ctx_t'(head_mark_q));
      assert (head_q.line_addr == line_of(head_line_q));
      if (first_state_q == TRACK_HEAD) begin
        assert (head_line_q == first_line_q && head_q.kind == first_kind_q);
      end
      if (second_state_q == TRACK_HEAD) begin
        assert (head_line_q == second_line_q && head_q.kind == second_kind_q);
      end
      if (second_state_q != TRACK_AHEAD) begin
        assert (first_state_q == TRACK_ASIDE || first_state_q == TRACK_GONE);
      end
    end
  end

  // Fences against the fate of the first request's write, and the rule that
  // a marked writeback is followed by its far atomic in the aside rows too
  function automatic logic row_marked(row_t row);
    return row.request.kind == LREQ_WRITE && row.request.atom_op != ATOM_NONE;
  endfunction

  function automatic logic fence_matches(fence_t fence);
    case (first_fate_q)
      WRITE_SENT:   return fence.valid && !fence.failed && fence.tracker == TRACKER_W'(first_tracker_q);
      WRITE_FAILED: return fence.valid && fence.failed;
      WRITE_ACKED:  return !fence.valid;
      default:      return 1'b1;
    endcase
  endfunction

  fence_t                  head_fence;
  fence_t                  aside_fence;
  fence_t                  slot_fence     [ASIDE_SLOTS];
  row_t                    second_row;
  logic                    second_first_in_slot;
  logic                    pair;

  assign head_fence  = u_issue.g_slice[0].u_aside.head_fence_q;
  assign aside_fence = u_issue.g_slice[0].u_aside.aside_fence_q;
  for (genvar slot = 0; slot < ASIDE_SLOTS; slot++) begin : g_slot_fence
    assign slot_fence[slot] = u_issue.g_slice[0].u_aside.slot_fence_q[slot];
  end
  assign second_row = logical[second_position_q[POINTER_W-1:0]];
  assign pair = second_after_first_q && first_marked_q;

  always_comb begin
    second_first_in_slot = 1'b1;
    for (int index = 0; index < ROWS; index++) begin
      if (ENTRY_W'(index) < second_position_q && logical[index].slot == second_row.slot) begin
        second_first_in_slot = 1'b0;
      end
    end
  end

  always_comb begin
    if (checks_on && FENCES) begin
      // Ticks and ages
      for (int stamp = 0; stamp < 2 ** STAMP_W; stamp++) begin
        assert (u_issue.stamp_expired_q[stamp] == (elapsed_age(now_q - stamp_t'(stamp)) == AGE_EXPIRED));
      end
      if (second_state_q == TRACK_HEAD || second_state_q == TRACK_ASIDE) begin
        if (!second_fresh_q && second_elapsed_q < 7'd64) begin
          assert (stamp_t'(now_q - second_stamp_q) == second_elapsed_q[STAMP_W-1:0]);
        end
      end
      if (second_state_q == TRACK_HEAD) begin
        assert (head_stamp_q == second_stamp_q);
        assert (u_issue.g_slice[0].head_seen_q == !second_fresh_q);
        if (!second_fresh_q) begin
          assert (7'(u_issue.g_slice[0].head_age_q)
              == (second_elapsed_q >= 7'(AGE_EXPIRED) ? 7'(AGE_EXPIRED) : second_elapsed_q));
        end
      end else begin
        assert (!second_fresh_q);
      end
      if (second_state_q == TRACK_ASIDE) begin
        assert (second_row.stamp == second_stamp_q);
        if (second_position_q == '0 && u_issue.g_slice[0].u_aside.aside_seen_q) begin
          assert (queue_head_valid);
          assert (7'(u_issue.g_slice[0].u_aside.aside_age_q)
              <= (second_elapsed_q >= 7'(AGE_EXPIRED) ? 7'(AGE_EXPIRED) : second_elapsed_q));
        end
      end
      if (u_issue.g_slice[0].u_aside.aside_seen_q) begin
        assert (queue_head_valid);
      end

      // The fate of the first request's write against the tracker model
      if (first_fate_q == WRITE_SENT) begin
        assert (first_state_q == TRACK_GONE && first_kind_q != LREQ_READ);
        assert (tracker_live_q[first_tracker_q] && !tracker_timed_out_q[first_tracker_q]);
        assert (tracker_hash_q[first_tracker_q] == line_hash(line_of(first_line_q)));
      end
      assert ((first_fate_q == WRITE_WAITING) == (first_state_q != TRACK_GONE));
      if (first_from_head_q) begin
        assert (first_state_q == TRACK_GONE && !first_follower_aside_q);
      end
      if (first_follower_aside_q) begin
        assert (first_state_q == TRACK_GONE);
      end
      if (first_state_q == TRACK_GONE) begin
        assert (first_fate_q != WRITE_WAITING);
      end

      // A marked writeback is followed by its far atomic
      for (int index = 0; index < ROWS; index++) begin
        if (ENTRY_W'(index) < aside_count_q && row_marked(logical[index])) begin
          if (ENTRY_W'(index + 1) < aside_count_q) begin
            assert (logical[index + 1].request.kind == LREQ_ATOMIC
                && logical[index + 1].request.line_addr == logical[index].request.line_addr);
          end else begin
            if (head_valid_q) begin
              assert (head_q.kind == LREQ_ATOMIC && head_after_marked_q
                  && head_q.line_addr == logical[index].request.line_addr);
            end else begin
              assert (last_moved_q && last_marked_q
                  && line_of(last_line_q) == logical[index].request.line_addr);
            end
          end
        end
      end
      if (head_valid_q && head_after_marked_q) begin
        assert (head_q.kind == LREQ_ATOMIC);
      end
      if (head_valid_q) begin
        assert (last_marked_q == (head_q.kind == LREQ_WRITE && head_q.atom_op != ATOM_NONE));
        assert (last_line_q == head_line_q && last_mark_q == head_mark_q);
      end
      if (head_q.kind == LREQ_ATOMIC) begin
        assert (head_q.atom_op != ATOM_NONE);
      end
      if (head_q.kind == LREQ_READ) begin
        assert (head_q.atom_op == ATOM_NONE);
      end
      if (first_marked_q) begin
        assert (first_kind_q == LREQ_WRITE);
      end
      if (first_state_q == TRACK_ASIDE) begin
        assert (row_marked(logical[first_position_q[POINTER_W-1:0]]) == first_marked_q);
      end
      if (first_state_q == TRACK_HEAD) begin
        assert ((head_q.atom_op != ATOM_NONE && head_q.kind == LREQ_WRITE) == first_marked_q);
      end
      if (second_state_q == TRACK_HEAD) begin
        assert (head_after_marked_q == second_after_marked_q);
        assert (last_mark_q == 2'd2);
      end
      if (second_state_q != TRACK_AHEAD && second_after_first_q) begin
        assert (first_state_q != TRACK_AHEAD && second_after_marked_q == first_marked_q);
        if (first_marked_q) begin
          assert (second_kind_q == LREQ_ATOMIC && second_line_q == first_line_q);
        end
      end
      if (last_mark_q == 2'd1) begin
        assert (first_state_q != TRACK_AHEAD && last_marked_q == first_marked_q
            && last_line_q == first_line_q && second_state_q == TRACK_AHEAD);
        if (!head_valid_q) begin
          assert (first_state_q != TRACK_HEAD
              && last_moved_q == !(first_state_q == TRACK_GONE && first_from_head_q));
        end
      end
      if (last_mark_q == 2'd2) begin
        assert (second_state_q != TRACK_AHEAD && last_line_q == second_line_q);
      end
      if (last_mark_q == 2'd1 && first_state_q == TRACK_ASIDE) begin
        assert (ENTRY_W'(first_position_q + 1) == aside_count_q);
      end
      if (last_mark_q == 2'd2 && second_state_q == TRACK_ASIDE) begin
        assert (ENTRY_W'(second_position_q + 1) == aside_count_q);
      end
      assert (last_mark_q != 2'd3);

      // The slice head's fence belongs to the atomic behind a marked write
      if (head_fence.valid) begin
        if (head_valid_q) begin
          assert (head_q.kind == LREQ_ATOMIC && head_after_marked_q);
        end else begin
          assert (last_marked_q);
        end
      end
      if (first_marked_q && first_state_q == TRACK_GONE && last_mark_q == 2'd1) begin
        assert (!first_follower_aside_q && fence_matches(head_fence));
      end
      if (first_marked_q && first_state_q != TRACK_AHEAD && last_mark_q == 2'd1) begin
        assert (!head_valid_q || first_state_q == TRACK_HEAD);
      end

      // A write sent from the slice head had no request of its hash aside,
      // and none stands aside before its atomic reaches the head
      if (first_state_q == TRACK_GONE && first_marked_q && !first_follower_aside_q
          && (last_mark_q == 2'd1 || (second_state_q == TRACK_HEAD && second_after_first_q))) begin
        for (int index = 0; index < ROWS; index++) begin
          if (ENTRY_W'(index) < aside_count_q) begin
            assert (line_hash(logical[index].request.line_addr) != line_hash(line_of(first_line_q)));
          end
        end
      end

      // Where the second request's fence is
      if (second_state_q == TRACK_HEAD && pair) begin
        assert (first_state_q == TRACK_ASIDE || first_state_q == TRACK_GONE);
        if (first_state_q == TRACK_GONE) begin
          assert (!first_follower_aside_q && fence_matches(head_fence));
        end else begin
          assert (ENTRY_W'(first_position_q + 1) == aside_count_q);
        end
      end
      if (second_state_q == TRACK_ASIDE && pair) begin
        if (first_state_q == TRACK_ASIDE) begin
          assert (ENTRY_W'(first_position_q + 1) == second_position_q);
          assert (logical[first_position_q[POINTER_W-1:0]].slot == second_row.slot);
        end else if (!first_follower_aside_q) begin
          assert (second_first_in_slot && fence_matches(slot_fence[second_row.slot]));
        end else begin
          assert (second_position_q == '0 && fence_matches(aside_fence));
        end
      end
      if (second_state_q == TRACK_ASIDE && second_position_q != '0) begin
        if (row_marked(logical[second_position_q[POINTER_W-1:0] - POINTER_W'(1)])) begin
          assert (second_after_marked_q);
          if (second_after_first_q) begin
            assert (first_state_q == TRACK_ASIDE
                && ENTRY_W'(first_position_q + 1) == second_position_q);
          end
        end
      end
      if (second_state_q == TRACK_ASIDE && second_position_q == '0 && aside_fence.valid) begin
        assert (second_after_marked_q);
        if (second_after_first_q) begin
          assert (first_follower_aside_q && first_state_q == TRACK_GONE);
        end
      end
      if (second_state_q == TRACK_ASIDE && second_first_in_slot && slot_fence[second_row.slot].valid) begin
        assert (second_after_marked_q);
        if (second_after_first_q) begin
          assert (!first_follower_aside_q && first_state_q == TRACK_GONE);
        end
      end
      if (aside_fence.valid) begin
        assert (aside_count_q != '0 && logical[0].request.kind == LREQ_ATOMIC);
      end
    end
  end

endmodule
