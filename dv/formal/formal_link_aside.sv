// Request side of one link with its slice queues and aside queues, against a
// model of the write trackers, with two tracked requests of one slice
module formal_link_aside
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int SLICES = 1,
    parameter int ROWS = 4,
    parameter bit ORDER = 1'b1,
    parameter bit FENCES = 1'b1,
    parameter bit DEPARTURES = 1'b1,
    parameter bit ROUNDS = 1'b0,
    parameter bit ROUND_INVARIANTS = 1'b1,
    parameter bit PROGRESS = 1'b0,
    parameter bit PROGRESS_INVARIANTS = 1'b1,
    parameter bit BEHIND = 1'b0,
    parameter bit RESET_ANY = 1'b0,
    parameter int ANSWER_BOUND = 4,
    parameter int CHANNEL_GAP = 1,
    parameter int EXPIRED_AHEAD = SLICES > 1 ? 1 : 0,
    parameter int HEAD_WAIT = ANSWER_BOUND + 2 + (EXPIRED_AHEAD + 1) * CHANNEL_GAP + EXPIRED_AHEAD
        + (SLICES - 1) * (CHANNEL_GAP + 1),
    localparam int TRACKED_TRACKERS = 4,
    localparam int PICK_W = $clog2(TRACKED_TRACKERS),
    localparam int ENTRY_W = $clog2(ROWS + 1),
    localparam int SLICE_W = SLICES > 1 ? $clog2(SLICES) : 1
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

    // Next request of each slice queue, the mark for the tracked slice and
    // the choice of that slice
    input logic       [ SLICES-1:0]      next_valid,
    input lreq_kind_e [ SLICES-1:0]      next_kind,
    input logic       [ SLICES-1:0]      next_marked,
    input logic       [ SLICES-1:0][2:0] next_line,
    input stamp_t     [ SLICES-1:0]      next_stamp,
    input logic       [        1:0]      next_mark,
    input logic       [SLICE_W-1:0]      tracked_pick,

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

  typedef struct packed {
    logic [ASIDE_SLOT_W-1:0] slot;
    stamp_t                  stamp;
    slice_link_req_t         request;
  } row_t;

  localparam int POINTER_W = $clog2(ROWS);

  if ((RESET_ANY || BEHIND) && SLICES != 1) begin : g_slices_check
    $error("formal_link_aside: the reset and behind tasks run at one slice");
  end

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

  // The slice whose requests carry the marks, picked in the reset cycle and
  // held from then on
  logic [SLICE_W-1:0] tracked_q = '0;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      tracked_q <= tracked_pick;
    end
  end

  always_comb begin
    assume (int'(tracked_pick) < SLICES);
    assume (int'(tracked_q) < SLICES);
  end

  // Eight lines on address bits 0, 1 and 20, so that pairs such as 0 and 5
  // are different lines of one hash. Each line belongs to one slice. Slice 1
  // sets address bits 12 and 32, which cancel in the hash and leave the key,
  // so every line of slice 1 shares its key with a line of slice 0.
  function automatic line_addr_t line_of(int slice, logic [2:0] line);
    line_addr_t address;
    address     = '0;
    address[0]  = line[0];
    address[1]  = line[1];
    address[20] = line[2];
    if (slice == 1) begin
      address[12] = 1'b1;
      address[32] = 1'b1;
    end
    return address;
  endfunction

  // ---------------------------------------------------------------------------
  // Slice queue heads
  // ---------------------------------------------------------------------------
  // Each slice queue is proved in order on its own, so its head is modelled
  // here as a register that holds each request until the link takes it. Data
  // fields are cut to zero, and ctx carries the mark of a tracked request.
  logic            head_valid_q       [SLICES];
  slice_link_req_t head_q             [SLICES];
  stamp_t          head_stamp_q       [SLICES];
  logic      [2:0] head_line_q        [SLICES];
  logic      [1:0] head_mark_q        [SLICES];
  logic            head_load          [SLICES];
  logic            last_marked_q      [SLICES];
  logic            head_after_marked_q[SLICES];
  logic            last_moved_q       [SLICES];
  logic      [2:0] last_line_q        [SLICES];
  logic      [1:0] last_mark_q        [SLICES];

  logic            lreq_valid         [SLICES];
  slice_link_req_t lreq               [SLICES];
  stamp_t          lreq_stamp         [SLICES];
  logic            lreq_ready         [SLICES];
  stamp_t          link_stamp;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_head
    slice_link_req_t next_request;
    slice_link_req_t idle_request;
    logic      [1:0] mark;

    assign lreq_valid[slice] = head_valid_q[slice];
    assign lreq[slice]       = head_q[slice];
    assign lreq_stamp[slice] = head_stamp_q[slice];
    assign head_load[slice]  = !head_valid_q[slice] || lreq_ready[slice];
    assign mark = int'(tracked_q) == slice ? next_mark : 2'd0;

    always_comb begin
      idle_request           = '0;
      idle_request.line_addr = line_of(slice, 3'd0);
      idle_request.slice     = SLICE_ID_W'(slice);
    end

    always_comb begin
      next_request           = '0;
      next_request.kind      = next_kind[slice];
      next_request.line_addr = line_of(slice, next_line[slice]);
      next_request.slice     = SLICE_ID_W'(slice);
      next_request.ctx       = ctx_t'(mark);
      next_request.ctx[3]    = RESET_ANY && reset_epoch_q;
      if (next_kind[slice] == LREQ_ATOMIC || (next_kind[slice] == LREQ_WRITE && next_marked[slice])) begin
        next_request.atom_op = ATOM_ADD;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[slice]        <= 1'b0;
        head_q[slice]              <= idle_request;
        head_stamp_q[slice]        <= '0;
        head_line_q[slice]         <= '0;
        head_mark_q[slice]         <= '0;
        last_marked_q[slice]       <= 1'b0;
        head_after_marked_q[slice] <= 1'b0;
        last_line_q[slice]         <= '0;
        last_mark_q[slice]         <= '0;
      end else if (head_load[slice]) begin
        head_valid_q[slice]        <= next_valid[slice];
        head_q[slice]              <= next_request;
        head_stamp_q[slice]        <= next_stamp[slice];
        head_line_q[slice]         <= next_line[slice];
        head_mark_q[slice]         <= mark;
        head_after_marked_q[slice] <= last_marked_q[slice];
        if (next_valid[slice]) begin
          last_marked_q[slice] <= next_kind[slice] == LREQ_WRITE && next_marked[slice];
          last_line_q[slice]   <= next_line[slice];
          last_mark_q[slice]   <= mark;
        end
      end
    end

    // Whether the last request taken from the slice queue stood aside
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_moved_q[slice] <= 1'b0;
      end else if (head_valid_q[slice] && lreq_ready[slice]) begin
        last_moved_q[slice] <= u_issue.head_moved[slice];
      end
    end

    // The slice pushes a marked writeback and its far atomic back to back
    always_comb begin
      if (checks_on && head_load[slice] && next_valid[slice]) begin
        assume (next_kind[slice] != 2'd3);
        if (last_marked_q[slice]) begin
          assume (next_kind[slice] == LREQ_ATOMIC && next_line[slice] == last_line_q[slice]);
        end
      end
    end
  end

  // Each tracked mark is given once, the first ahead of the second
  always_comb begin
    if (checks_on && head_load[tracked_q] && next_valid[tracked_q]) begin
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
  line_key_t                         tracker_key_q        [TRACKED_TRACKERS];
  logic       [TRACKED_TRACKERS-1:0] release_small;
  logic       [TRACKED_TRACKERS-1:0] failed_small;
  logic       [        TRACKERS-1:0] write_release;
  logic       [        TRACKERS-1:0] write_failed;
  logic                              write_free;
  logic       [       TRACKER_W-1:0] write_index;
  line_key_t                         head_key             [2*SLICES];
  logic       [        TRACKERS-1:0] head_match           [2*SLICES];
  logic                              write_alloc;
  line_key_t                         write_key;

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

  for (genvar row = 0; row < 2 * SLICES; row++) begin : g_match
    for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_tracker
      if (tracker < TRACKED_TRACKERS) begin : g_live
        assign head_match[row][tracker] = tracker_live_q[tracker]
            && tracker_key_q[tracker] == head_key[row];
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
        tracker_key_q[tracker] <= write_key;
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
      .issue_track_write_key        (write_key),
      .issue_track_write_entry      (),
      .track_issue_write_free       (write_free),
      .track_issue_write_index      (write_index),
      .issue_track_head_key         (head_key),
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
  // Aside queues
  // ---------------------------------------------------------------------------
  // Each aside queue is read in its own order: the head register, then the
  // rows from the read base. Only a queue of flops has rows to read, so the
  // tasks that read them keep the queue small.
  localparam bit READ_ROWS = ORDER || FENCES || PROGRESS || ROUNDS;

  logic                        aside_valid      [SLICES];
  logic                        aside_left       [SLICES];
  logic                        aside_seen       [SLICES];
  logic       [SLICES-1:0]     aside_blocked_all;
  age_t                        aside_age        [SLICES];
  logic                        head_seen        [SLICES];
  age_t                        head_age         [SLICES];
  logic                        follows_aside    [SLICES];
  logic       [ ENTRY_W-1:0]   aside_count_q    [SLICES];
  row_t       [    ROWS-1:0]   logical          [SLICES];
  fence_t                      head_fence       [SLICES];
  fence_t                      aside_fence      [SLICES];
  fence_t     [ASIDE_SLOTS-1:0] slot_fence      [SLICES];

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_view
    logic                 queue_head_valid;
    row_t                 queue_head;
    logic [  ENTRY_W-1:0] queue_stored;
    logic [POINTER_W-1:0] queue_read_base;
    row_t                 queue_rows     [ROWS];
    row_t                 queue_read_data;
    row_t [    ROWS-1:0]  rows;
    logic [  ENTRY_W-1:0] slot_count     [ASIDE_SLOTS];

    assign aside_valid[slice]   = u_issue.g_slice[slice].u_aside.aside_valid;
    assign aside_left[slice]    = u_issue.g_slice[slice].u_aside.aside_left;
    assign aside_seen[slice]    = u_issue.g_slice[slice].u_aside.aside_seen_q;
    assign aside_blocked_all[slice] = u_issue.g_slice[slice].aside_blocked;
    assign aside_age[slice]     = u_issue.g_slice[slice].u_aside.aside_age_q;
    assign head_seen[slice]     = u_issue.g_slice[slice].head_seen_q;
    assign head_age[slice]      = u_issue.g_slice[slice].head_age_q;
    assign follows_aside[slice] = u_issue.g_slice[slice].u_aside.atomic_follows_aside;
    assign head_fence[slice]    = u_issue.g_slice[slice].u_aside.head_fence_q;
    assign aside_fence[slice]   = u_issue.g_slice[slice].u_aside.aside_fence_q;
    for (genvar slot = 0; slot < ASIDE_SLOTS; slot++) begin : g_slot_fence
      assign slot_fence[slice][slot] = u_issue.g_slice[slice].u_aside.slot_fence_q[slot];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_count_q[slice] <= '0;
      end else begin
        aside_count_q[slice] <= aside_count_q[slice] + ENTRY_W'(u_issue.head_moved[slice])
            - ENTRY_W'(aside_left[slice]);
      end
    end

    assign queue_head_valid = u_issue.g_slice[slice].u_aside.u_queue.head_valid_q;
    assign queue_head = row_t'(u_issue.g_slice[slice].u_aside.u_queue.head_data_q);
    assign queue_stored = ENTRY_W'(u_issue.g_slice[slice].u_aside.u_queue.stored_count_q);
    assign queue_read_base = u_issue.g_slice[slice].u_aside.u_queue.read_pointer_q
        + POINTER_W'(u_issue.g_slice[slice].u_aside.u_queue.read_step_q);

    if (READ_ROWS) begin : g_rows
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign queue_rows[row] =
            row_t'(u_issue.g_slice[slice].u_aside.u_queue.u_ram.g_flop.storage_q[row]);
      end
      assign queue_read_data = row_t'(u_issue.g_slice[slice].u_aside.u_queue.u_ram.g_flop.read_data_q);
    end else begin : g_no_rows
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign queue_rows[row] = '0;
      end
      assign queue_read_data = '0;
    end

    always_comb begin
      for (int index = 0; index < ROWS; index++) begin
        if (queue_head_valid) begin
          rows[index] = index == 0 ? queue_head
              : queue_rows[POINTER_W'(queue_read_base + POINTER_W'(index - 1))];
        end else begin
          rows[index] = queue_rows[POINTER_W'(queue_read_base + POINTER_W'(index))];
        end
      end
      for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
        slot_count[slot] = '0;
        for (int index = 0; index < ROWS; index++) begin
          if (ENTRY_W'(index) < aside_count_q[slice] && rows[index].slot == ASIDE_SLOT_W'(slot)) begin
            slot_count[slot] = slot_count[slot] + ENTRY_W'(1);
          end
        end
      end
    end

    assign logical[slice] = rows;

    always_comb begin
      if (checks_on) begin
        assert (aside_count_q[slice] == u_issue.g_slice[slice].u_aside.u_queue.count_q);
      end
    end

    // Invariants for induction. These tie each queue, its line table and the
    // marks together. They hold only for rows in flops (ROWS up to 4 here).
    always_comb begin
      if (checks_on && READ_ROWS) begin
        // Queue bookkeeping
        assert (int'(aside_count_q[slice]) == int'(queue_head_valid) + int'(queue_stored));
        assert (aside_count_q[slice] <= ENTRY_W'(ROWS));
        assert (u_issue.g_slice[slice].u_aside.u_queue.write_pointer_q
            == POINTER_W'(queue_read_base + POINTER_W'(queue_stored)));
        if (!u_issue.g_slice[slice].u_aside.u_queue.active_q) begin
          assert (aside_count_q[slice] == '0 && !u_issue.g_slice[slice].u_aside.u_queue.stored_ready_q);
        end
        assert (u_issue.g_slice[slice].u_aside.u_queue.write_room_q
            == (aside_count_q[slice] != ENTRY_W'(ROWS)));
        if (u_issue.g_slice[slice].u_aside.u_queue.stored_ready_q) begin
          assert (queue_stored != '0);
          assert (queue_read_data == queue_rows[queue_read_base]);
        end

        // Line table against the rows
        for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
          assert (u_issue.g_slice[slice].u_aside.slot_entries_q[slot] == slot_count[slot]);
        end
        for (int slot = 0; slot < ASIDE_SLOTS; slot++) begin
          for (int other = slot + 1; other < ASIDE_SLOTS; other++) begin
            assert (!(u_issue.g_slice[slice].u_aside.slot_live[slot]
                && u_issue.g_slice[slice].u_aside.slot_live[other]
                && u_issue.g_slice[slice].u_aside.slot_hash_q[slot]
                == u_issue.g_slice[slice].u_aside.slot_hash_q[other]));
          end
        end
        for (int index = 0; index < ROWS; index++) begin
          if (ENTRY_W'(index) < aside_count_q[slice]) begin
            assert (u_issue.g_slice[slice].u_aside.slot_hash_q[rows[index].slot]
                == line_hash(rows[index].request.line_addr));
            assert (rows[index].request.slice == SLICE_ID_W'(slice));
          end
        end
        assert (head_q[slice].ctx == ctx_t'(head_mark_q[slice]));
        assert (head_q[slice].line_addr == line_of(slice, head_line_q[slice]));
        assert (head_q[slice].slice == SLICE_ID_W'(slice));

        // Only the tracked slice carries marks
        if (int'(tracked_q) != slice) begin
          assert (head_mark_q[slice] == '0 && last_mark_q[slice] == '0);
          for (int index = 0; index < ROWS; index++) begin
            if (ENTRY_W'(index) < aside_count_q[slice]) begin
              assert (rows[index].request.ctx[1:0] == 2'd0);
            end
          end
        end
        if (aside_seen[slice]) begin
          assert (queue_head_valid);
        end
      end
    end

    // A marked writeback is followed by its far atomic, in the rows too
    always_comb begin
      if (checks_on && FENCES) begin
        for (int index = 0; index < ROWS; index++) begin
          if (ENTRY_W'(index) < aside_count_q[slice] && row_marked(rows[index])) begin
            if (ENTRY_W'(index + 1) < aside_count_q[slice]) begin
              assert (rows[index+1].request.kind == LREQ_ATOMIC
                  && rows[index+1].request.line_addr == rows[index].request.line_addr);
            end else begin
              if (head_valid_q[slice]) begin
                assert (head_q[slice].kind == LREQ_ATOMIC && head_after_marked_q[slice]
                    && head_q[slice].line_addr == rows[index].request.line_addr);
              end else begin
                assert (last_moved_q[slice] && last_marked_q[slice]
                    && line_of(slice, last_line_q[slice]) == rows[index].request.line_addr);
              end
            end
          end
        end
        if (head_valid_q[slice] && head_after_marked_q[slice]) begin
          assert (head_q[slice].kind == LREQ_ATOMIC);
        end
        if (head_valid_q[slice]) begin
          assert (last_marked_q[slice]
              == (head_q[slice].kind == LREQ_WRITE && head_q[slice].atom_op != ATOM_NONE));
          assert (last_line_q[slice] == head_line_q[slice]
              && last_mark_q[slice] == head_mark_q[slice]);
        end
        if (head_q[slice].kind == LREQ_ATOMIC) begin
          assert (head_q[slice].atom_op != ATOM_NONE);
        end
        if (head_q[slice].kind == LREQ_READ) begin
          assert (head_q[slice].atom_op == ATOM_NONE);
        end
        // The slice head's fence belongs to the atomic behind a marked write
        if (head_fence[slice].valid) begin
          if (head_valid_q[slice]) begin
            assert (head_q[slice].kind == LREQ_ATOMIC && head_after_marked_q[slice]);
          end else begin
            assert (last_marked_q[slice]);
          end
        end
        if (aside_fence[slice].valid) begin
          assert (aside_count_q[slice] != '0 && rows[0].request.kind == LREQ_ATOMIC);
        end
      end
    end
  end

  function automatic logic row_marked(row_t row);
    return row.request.kind == LREQ_WRITE && row.request.atom_op != ATOM_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Departures
  // ---------------------------------------------------------------------------
  // A request leaves the link's queues when it goes on the rd or wr channel or
  // into a discard slot. Standing aside is followed inside the unit.
  logic                    fill_discarded;
  logic                    write_discarded;
  logic      [        2:0] first_leaves;
  logic      [        2:0] second_leaves;
  logic                    first_departs;
  logic                    second_departs;

  assign fill_discarded  = discard_valid && discard_ready;
  assign write_discarded = write_discard_valid && write_discard_ready;

  function automatic logic [2:0] departures(logic [1:0] mark);
    return 3'(rd_valid && rd_msg.ctx[1:0] == mark) + 3'(wr_valid && wr_msg.ctx[1:0] == mark)
        + 3'(fill_discarded && discard.ctx[1:0] == mark)
        + 3'(write_discarded && write_discard.ctx[1:0] == mark);
  endfunction

  assign first_leaves  = departures(2'd1);
  assign second_leaves = departures(2'd2);

  // ---------------------------------------------------------------------------
  // Tracked requests
  // ---------------------------------------------------------------------------
  // The tracked slice's head, its aside queue and its rows
  logic                       track_load;
  logic                       track_ready;
  logic                       track_moved;
  logic                       track_left;
  logic                       track_head_valid;
  slice_link_req_t            track_head;
  logic         [        2:0] track_head_line;
  logic         [        1:0] track_head_mark;
  logic         [ENTRY_W-1:0] track_count;
  row_t         [   ROWS-1:0] track_rows;
  logic                       track_last_marked;
  logic         [        2:0] track_last_line;
  logic         [        1:0] track_last_mark;

  assign track_load        = head_load[tracked_q] && next_valid[tracked_q];
  assign track_ready       = lreq_ready[tracked_q];
  assign track_moved       = u_issue.head_moved[tracked_q];
  assign track_left        = aside_left[tracked_q];
  assign track_head_valid  = head_valid_q[tracked_q];
  assign track_head        = head_q[tracked_q];
  assign track_head_line   = head_line_q[tracked_q];
  assign track_head_mark   = head_mark_q[tracked_q];
  assign track_count       = aside_count_q[tracked_q];
  assign track_rows        = logical[tracked_q];
  assign track_last_marked = last_marked_q[tracked_q];
  assign track_last_line   = last_line_q[tracked_q];
  assign track_last_mark   = last_mark_q[tracked_q];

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
  assign first_departs = (first_state_q == TRACK_HEAD && track_ready && !track_moved)
      || (first_state_q == TRACK_ASIDE && track_left && first_position_q == '0);
  assign second_departs = (second_state_q == TRACK_HEAD && track_ready && !track_moved)
      || (second_state_q == TRACK_ASIDE && track_left && second_position_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_state_q          <= TRACK_AHEAD;
      first_position_q       <= '0;
      first_line_q           <= '0;
      first_kind_q           <= LREQ_READ;
      first_marked_q         <= 1'b0;
      first_from_head_q      <= 1'b0;
      first_follower_aside_q <= 1'b0;
    end else begin
      case (first_state_q)
        TRACK_AHEAD: begin
          if (track_load && next_mark == 2'd1) begin
            first_state_q          <= TRACK_HEAD;
            first_line_q           <= next_line[tracked_q];
            first_kind_q           <= next_kind[tracked_q];
            first_marked_q         <= next_kind[tracked_q] == LREQ_WRITE && next_marked[tracked_q];
            first_from_head_q      <= 1'b0;
            first_follower_aside_q <= 1'b0;
          end
        end
        TRACK_HEAD: begin
          if (track_ready && track_moved) begin
            first_state_q    <= TRACK_ASIDE;
            first_position_q <= track_count - ENTRY_W'(track_left);
          end else if (track_ready) begin
            first_state_q          <= TRACK_GONE;
            first_from_head_q      <= 1'b1;
            first_follower_aside_q <= 1'b0;
          end
        end
        TRACK_ASIDE: begin
          if (track_left) begin
            if (first_position_q == '0) begin
              first_state_q          <= TRACK_GONE;
              first_follower_aside_q <= follows_aside[tracked_q];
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
          if (track_load && next_mark == 2'd2) begin
            second_state_q        <= TRACK_HEAD;
            second_line_q         <= next_line[tracked_q];
            second_kind_q         <= next_kind[tracked_q];
            second_after_first_q  <= track_last_mark == 2'd1;
            second_after_marked_q <= track_last_marked;
          end
        end
        TRACK_HEAD: begin
          if (track_ready && track_moved) begin
            second_state_q    <= TRACK_ASIDE;
            second_position_q <= track_count - ENTRY_W'(track_left);
          end else if (track_ready) begin
            second_state_q <= TRACK_GONE;
          end
        end
        TRACK_ASIDE: begin
          if (track_left) begin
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
      second_fresh_q <= second_state_q == TRACK_AHEAD && track_load && next_mark == 2'd2;
      if (second_state_q == TRACK_AHEAD && track_load && next_mark == 2'd2) begin
        second_stamp_q <= next_stamp[tracked_q];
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
      if (first_state_q == TRACK_ASIDE) begin
        assert (first_position_q < track_count);
      end
      if (second_state_q == TRACK_ASIDE) begin
        assert (second_position_q < track_count);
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
      if (ORDER && second_leaves != '0 && line_hash(line_of(int'(tracked_q), second_line_q))
          == line_hash(line_of(int'(tracked_q), first_line_q))) begin
        assert (first_state_q == TRACK_GONE);
      end

      // The trackers take the key of the write on the wire
      assert (wr_valid == write_alloc);
      if (write_alloc) begin
        assert (write_key == line_key(wr_msg.line_addr));
      end

      // Nothing is sent while a write of its line key is outstanding, from
      // any slice
      if (rd_valid) begin
        assert (rd_msg.op == MSG_RD);
        for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
          assert (!(tracker_live_q[tracker] && tracker_key_q[tracker] == line_key(rd_msg.line_addr)));
        end
      end
      if (wr_valid) begin
        for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
          assert (!(tracker_live_q[tracker] && tracker_key_q[tracker] == line_key(wr_msg.line_addr)));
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
  // Slices against each other
  // ---------------------------------------------------------------------------
  // Expired requests of one class are discarded oldest first across the
  // slices: no other slice offers an older one of that class in the cycle a
  // discard slot takes a request. A slice whose expired write stands aside
  // while its expired read or far atomic is at the slice head offers only
  // the write, which entered first. The write slot leaves out the slice that
  // the fill slot took.
  logic [SLICES-1:0] write_aside_first;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_write_first
    assign write_aside_first[slice] = u_issue.write_candidate_aside[slice]
        && u_issue.fill_candidate[slice] && !u_issue.fill_candidate_aside[slice];
  end

  always_comb begin
    if (checks_on && ROUNDS) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (write_aside_first[slice]) begin
          assert (!u_issue.discard_fill_pick[slice]);
        end
        for (int other = 0; other < SLICES; other++) begin
          if (other != slice && fill_discarded && u_issue.discard_fill_pick[slice]
              && u_issue.fill_candidate[other] && !write_aside_first[other]) begin
            assert (u_issue.fill_elapsed[other] <= u_issue.fill_elapsed[slice]);
          end
          if (other != slice && write_discarded && u_issue.discard_write_pick[slice]
              && u_issue.write_candidate[other] && !u_issue.discard_fill_pick[other]) begin
            assert (u_issue.write_elapsed[other] <= u_issue.write_elapsed[slice]);
          end
        end
        if (fill_discarded && u_issue.discard_fill_pick[slice]) begin
          assert (discard.slice == SLICE_ID_W'(slice));
        end
        if (write_discarded && u_issue.discard_write_pick[slice]) begin
          assert (write_discard.slice == SLICE_ID_W'(slice));
        end
      end
    end
  end

  // An aside head that is free to leave is passed over at most once by the
  // round robin between the slices, and a free expired one leaves at once
  logic [SLICES-1:0] aside_passed_q;
  logic [SLICES-1:0] free_send_all;
  logic [SLICES-1:0] free_discard_all;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_free
    logic aside_free_send;
    logic aside_free_discard;
    logic fill_taken_elsewhere;
    logic write_taken_elsewhere;
    logic aside_expired;
    logic aside_read;
    logic favoured;
    logic [1:0] passes_q;
    logic       passes_open_q;
    logic       aside_stopped;

    always_comb begin
      fill_taken_elsewhere  = 1'b0;
      write_taken_elsewhere = 1'b0;
      for (int other = 0; other < SLICES; other++) begin
        if (other != slice) begin
          fill_taken_elsewhere  = fill_taken_elsewhere || u_issue.discard_fill_pick[other];
          write_taken_elsewhere = write_taken_elsewhere || u_issue.discard_write_pick[other];
        end
      end
    end

    assign aside_free_send = (u_issue.read_from_aside[slice] && link_running
        && read_credit_available && read_tracker_free)
        || (u_issue.write_from_aside[slice] && link_running && write_credit_available
        && write_free);
    assign aside_free_discard = (u_issue.fill_candidate_aside[slice] && discard_ready
        && !fill_taken_elsewhere)
        || (u_issue.write_candidate_aside[slice] && write_discard_ready
        && !u_issue.discard_fill_pick[slice] && !write_taken_elsewhere);
    assign free_send_all[slice] = aside_free_send;
    assign free_discard_all[slice] = aside_free_discard;

    // Blocked on its line, or a live write held for an older request of its
    // line key at the front of another slice
    assign aside_stopped = u_issue.g_slice[slice].aside_blocked
        || (u_issue.aside_held[slice] && !aside_read && !aside_expired);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_passed_q[slice] <= 1'b0;
      end else if (aside_left[slice] || aside_stopped) begin
        aside_passed_q[slice] <= 1'b0;
      end else if (aside_free_send || aside_free_discard) begin
        aside_passed_q[slice] <= 1'b1;
      end
    end

    always_comb begin
      if (checks_on && ROUNDS) begin
        if (aside_free_discard) begin
          assert (aside_left[slice]);
        end
        if (aside_free_send && aside_passed_q[slice]) begin
          assert (aside_left[slice]);
        end
        cover (aside_free_send && !aside_left[slice]);
        cover (aside_free_send && aside_passed_q[slice] && aside_left[slice]);
        cover (aside_free_send && !aside_left[slice] && passes_q == 2'd2 && passes_open_q);
      end
    end

    // The same aside head passed over again each time a write of the other
    // slice took its line key in between
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passes_q      <= '0;
        passes_open_q <= 1'b1;
      end else if (aside_left[slice] || !aside_valid[slice]) begin
        passes_q      <= '0;
        passes_open_q <= 1'b1;
      end else if (aside_free_send && passes_open_q) begin
        passes_q      <= passes_q + (passes_q != 2'd3);
        passes_open_q <= 1'b0;
      end else if (aside_stopped) begin
        passes_open_q <= 1'b1;
      end
    end

    // Invariants for induction. A passed-over aside head stays at the head
    // of its queue, and the arbiter of its channel turns to its slice next
    // unless it has expired since. Expiry lasts until the head leaves, by
    // its held age, the expiry map of the stamps and its fences.
    assign aside_expired = u_issue.aside_expired[slice];
    assign aside_read = u_issue.g_slice[slice].aside_head.kind == LREQ_READ;
    if (SLICES == 2) begin : g_favoured
      assign favoured = (aside_read ? u_issue.u_read_arb.priority_mask_q[1]
          : u_issue.u_write_arb.priority_mask_q[1]) == (slice == 1);
    end else begin : g_favoured
      assign favoured = 1'b1;
    end

    always_comb begin
      if (checks_on && ROUNDS && ROUND_INVARIANTS) begin
        if (aside_passed_q[slice]) begin
          assert (aside_valid[slice]);
          if (!aside_expired) begin
            assert (favoured);
          end
        end
        if (aside_seen[slice] && aside_valid[slice]) begin
          assert (u_issue.g_slice[slice].u_aside.aside_age_q <= AGE_EXPIRED);
        end
        if (aside_valid[slice]) begin
          assert (u_issue.g_slice[slice].u_aside.slot_live[logical[slice][0].slot]);
        end
      end
    end
  end

  always_comb begin
    if (checks_on && ROUNDS && ROUND_INVARIANTS) begin
      assert (!u_issue.u_read_arb.priority_mask_q[0] && !u_issue.u_write_arb.priority_mask_q[0]);
    end
  end

  // Cases the proof must reach: a slice's aside head held by a write of its
  // line key while the other slice sends a write, both discard slots taking one
  // request each from different slices, the fill slot taking a younger
  // request while an older one waits behind its slice's expired aside write,
  // and a free write of slice 1 held for an older aside head of slice 0
  if (SLICES == 2) begin : g_two_covers
    always_comb begin
      if (checks_on && ROUNDS) begin
        cover (aside_valid[0] && u_issue.g_slice[0].aside_blocked && wr_valid
            && wr_msg.line_addr[12]);
        cover (fill_discarded && write_discarded && discard.slice != write_discard.slice);
        cover (fill_discarded && u_issue.discard_fill_pick[1] && write_aside_first[0]
            && u_issue.fill_elapsed[0] > u_issue.fill_elapsed[1]);
        cover (u_issue.head_send_ok[1] && head_q[1].kind != LREQ_READ && u_issue.head_held[1]
            && aside_valid[0] && !u_issue.aside_expired[0]);
      end
    end

    // Tracked requests of slice 1: the second leaves the aside queue behind
    // the first of its hash, and a far atomic is sent behind its
    // acknowledged writeback
    always_comb begin
      if (checks_on && tracked_q == SLICE_W'(1)) begin
        cover (second_departs && second_state_q == TRACK_ASIDE && first_state_q == TRACK_GONE
            && line_hash(line_of(1, second_line_q)) == line_hash(line_of(1, first_line_q)));
        cover (wr_valid && wr_msg.ctx == ctx_t'(2) && second_fenced_by_first
            && first_fate_q == WRITE_ACKED);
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
  // head yields its discard slot to at most EXPIRED_AHEAD expired requests
  // of other slices. With two slices, no live request of its line key that
  // is as old as it or older stands at the front of another slice while it
  // waits unexpired, and no write of its line key leaves another slice once
  // it has expired. The aside head watched is that of the tracked slice.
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
  logic                          watched_valid;
  logic                          watched_left;
  line_key_t                     watched_key;
  logic                          other_fill_pick;
  logic                          other_write_pick;
  logic                          aside_pass;
  logic [1:0]                    pass_count_q;
  logic                          watched_expired;
  logic                          older_front;

  assign watched_valid = aside_valid[tracked_q];
  assign watched_left  = aside_left[tracked_q];
  assign watched_key   = head_key[SLICES+int'(tracked_q)];
  assign aside_blocked = aside_blocked_all[tracked_q];
  assign aside_pass    = free_send_all[tracked_q] && !watched_left;
  assign watched_expired = u_issue.aside_expired[tracked_q];

  // A live request of the watched key at the front of another slice, as old
  // as the watched aside head or older by its stamp
  always_comb begin
    older_front = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      if (slice != int'(tracked_q)) begin
        if (aside_valid[slice] && !u_issue.aside_expired[slice]
            && head_key[SLICES+slice] == watched_key
            && u_issue.aside_elapsed[slice] >= u_issue.aside_elapsed[tracked_q]) begin
          older_front = 1'b1;
        end
        if (head_valid_q[slice] && !u_issue.head_expired[slice]
            && head_key[slice] == watched_key
            && u_issue.head_elapsed[slice] >= u_issue.aside_elapsed[tracked_q]) begin
          older_front = 1'b1;
        end
      end
    end
  end

  always_comb begin
    other_fill_pick  = 1'b0;
    other_write_pick = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      if (slice != int'(tracked_q)) begin
        other_fill_pick  = other_fill_pick || u_issue.discard_fill_pick[slice];
        other_write_pick = other_write_pick || u_issue.discard_write_pick[slice];
      end
    end
  end

  assign channel_open = link_running && read_credit_available && write_credit_available
      && read_tracker_free && write_free && discard_ready && write_discard_ready;
  assign aside_yield = (u_issue.write_candidate_aside[tracked_q] && other_write_pick)
      || (u_issue.fill_candidate_aside[tracked_q] && other_fill_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q      <= '0;
      yield_count_q <= '0;
      aside_wait_q  <= '0;
      pass_count_q  <= '0;
    end else begin
      closed_q <= channel_open ? '0 : closed_q + 1'b1;
      if (watched_left || !watched_valid) begin
        yield_count_q <= '0;
        aside_wait_q  <= '0;
        pass_count_q  <= '0;
      end else begin
        yield_count_q <= yield_count_q + aside_yield;
        aside_wait_q  <= aside_wait_q + 1'b1;
        pass_count_q  <= pass_count_q + (aside_pass && pass_count_q != 2'd3);
      end
    end
  end

  // Cycles the aside head has waited with its line free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_free_q <= '0;
    end else if (watched_left || !watched_valid) begin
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

  // The aside head is free to leave when it has expired and its discard slot
  // takes it, or when its channel is open and its line free. With two slices
  // the round robin may pass it over once.
  assign aside_free = free_discard_all[tracked_q]
      || (free_send_all[tracked_q] && int'(pass_count_q) == SLICES - 1);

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
      if (SLICES > 1 && watched_valid && !watched_expired) begin
        assume (!older_front);
      end
      if (SLICES > 1 && watched_valid && watched_expired && write_alloc) begin
        assume (write_key != watched_key);
      end

      // Writes of another slice that share the line key of a live aside
      // head wait until it has left
      if (watched_valid && !watched_expired && write_alloc && !u_issue.aside_sent[tracked_q]) begin
        assert (write_key != watched_key);
      end

      // An expired aside write never gives its slice's discard to the slice
      // head, so only other slices take its slot first. A free aside head
      // leaves at once, and every aside head leaves within HEAD_WAIT cycles.
      assert (!(u_issue.write_candidate_aside[tracked_q] && u_issue.discard_fill_pick[tracked_q]));
      if (aside_free) begin
        assert (watched_left);
      end
      if (watched_valid) begin
        assert (aside_wait_q < WAIT_W'(HEAD_WAIT));
      end
      // Invariants for induction. A write of the aside head's line key was
      // allocated before the head came up, and none is allocated while it
      // waits, so it waits on its line for at most ANSWER_BOUND + 1 cycles,
      // and from then on only for closed channels and yields.
      if (PROGRESS_INVARIANTS) begin
        assert (closed_q <= CHANNEL_GAP);
        assert (yield_count_q <= EXPIRED_AHEAD);
        for (int tracker = 0; tracker < TRACKED_TRACKERS; tracker++) begin
          if (tracker_live_q[tracker]) begin
            assert (tracker_age_q[tracker] <= AGE_W'(ANSWER_BOUND));
            if (watched_valid && tracker_key_q[tracker] == head_key[SLICES+int'(tracked_q)]) begin
              assert (int'(tracker_age_q[tracker]) >= int'(aside_wait_q));
              assert (since_free_q == '0);
            end
          end
        end
        assert (int'(pass_count_q) < SLICES);
        if (watched_valid) begin
          assert (int'(aside_wait_q) <= int'(since_free_q) + ANSWER_BOUND + 1);
          assert (int'(since_free_q) <= (int'(yield_count_q) + int'(pass_count_q)) * (CHANNEL_GAP + 1)
              + int'(closed_q));
          if (pass_count_q != '0) begin
            assert (aside_passed_q[tracked_q] && since_free_q != '0);
          end
        end else begin
          assert (aside_wait_q == '0 && since_free_q == '0 && yield_count_q == '0
              && pass_count_q == '0);
        end
      end
    end
  end

  // A request that stands aside behind others waits for each of them to
  // leave the aside head. The queue shows its next row in the cycle after a
  // pop, except when its only stored row was written in the cycle before,
  // which costs one cycle at most once for each request, just after it
  // stands aside. The second tracked request is followed from the cycle
  // after it stands aside, behind the rows counted at that point.
  localparam int BEHIND_W = $clog2((ROWS + 1) * (HEAD_WAIT + 1) + 2) + 1;

  logic [BEHIND_W-1:0] second_aside_wait_q;
  logic [ ENTRY_W-1:0] second_entry_q;
  int                  behind_bound;
  logic                behind_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_aside_wait_q <= '0;
      second_entry_q      <= '0;
    end else if (second_state_q == TRACK_HEAD && track_ready && track_moved) begin
      second_aside_wait_q <= '0;
      second_entry_q      <= track_count - ENTRY_W'(track_left);
    end else if (second_state_q == TRACK_ASIDE && second_aside_wait_q != '1) begin
      second_aside_wait_q <= second_aside_wait_q + 1'b1;
    end
  end

  assign behind_bound = (int'(second_entry_q) + 1) * HEAD_WAIT + 1;
  assign behind_gap = !u_issue.g_slice[0].u_aside.u_queue.stored_ready_q
      && u_issue.g_slice[0].u_aside.u_queue.stored_count_q != '0 && second_position_q != '0;

  always_comb begin
    if (checks_on && PROGRESS && BEHIND && second_state_q == TRACK_ASIDE) begin
      assert (int'(second_aside_wait_q) < behind_bound);
      if (PROGRESS_INVARIANTS) begin
        assert (second_position_q <= second_entry_q);
        if (aside_valid[0]) begin
          assert (int'(second_aside_wait_q) + HEAD_WAIT - 1 - int'(aside_wait_q)
              + int'(second_position_q) * HEAD_WAIT + int'(behind_gap) < behind_bound);
        end else begin
          assert (int'(second_aside_wait_q) + HEAD_WAIT
              + int'(second_position_q) * HEAD_WAIT < behind_bound);
        end
      end
    end
    if (checks_on && PROGRESS && BEHIND && PROGRESS_INVARIANTS) begin
      if (!u_issue.g_slice[0].u_aside.u_queue.head_valid_q
          && u_issue.g_slice[0].u_aside.u_queue.stored_count_q != '0) begin
        assert (u_issue.g_slice[0].u_aside.u_queue.stored_ready_q);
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
    aside_busy_prev_q <= rst_n && aside_valid[0];
    if (started_q && !rst_n && aside_busy_prev_q) begin
      reset_hit_aside_q <= 1'b1;
    end
  end

  always_comb begin
    if (checks_on && RESET_ANY) begin
      cover (reset_hit_aside_q && aside_left[0]);
      cover (reset_hit_aside_q && aside_left[0] && first_state_q == TRACK_ASIDE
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
        assert (!aside_valid[0]);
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

  // Where each tracked request is, and nowhere else
  always_comb begin
    if (checks_on && READ_ROWS) begin
      for (int index = 0; index < ROWS; index++) begin
        if (ENTRY_W'(index) < track_count) begin
          if (first_state_q == TRACK_ASIDE && ENTRY_W'(index) == first_position_q) begin
            assert (track_rows[index].request.ctx == ctx_t'(1));
            assert (track_rows[index].request.line_addr == line_of(int'(tracked_q), first_line_q));
            assert (track_rows[index].request.kind == first_kind_q);
          end else begin
            assert (track_rows[index].request.ctx != ctx_t'(1));
          end
          if (second_state_q == TRACK_ASIDE && ENTRY_W'(index) == second_position_q) begin
            assert (track_rows[index].request.ctx == ctx_t'(2));
            assert (track_rows[index].request.line_addr == line_of(int'(tracked_q), second_line_q));
            assert (track_rows[index].request.kind == second_kind_q);
          end else begin
            assert (track_rows[index].request.ctx != ctx_t'(2));
          end
        end
      end
      assert ((track_head_valid && track_head_mark == 2'd1) == (first_state_q == TRACK_HEAD));
      assert ((track_head_valid && track_head_mark == 2'd2) == (second_state_q == TRACK_HEAD));
      if (first_state_q == TRACK_HEAD) begin
        assert (track_head_line == first_line_q && track_head.kind == first_kind_q);
      end
      if (second_state_q == TRACK_HEAD) begin
        assert (track_head_line == second_line_q && track_head.kind == second_kind_q);
      end
      if (second_state_q != TRACK_AHEAD) begin
        assert (first_state_q == TRACK_ASIDE || first_state_q == TRACK_GONE);
      end
    end
  end

  // Fences against the fate of the first request's write
  function automatic logic fence_matches(fence_t fence);
    case (first_fate_q)
      WRITE_SENT:   return fence.valid && !fence.failed && fence.tracker == TRACKER_W'(first_tracker_q);
      WRITE_FAILED: return fence.valid && fence.failed;
      WRITE_ACKED:  return !fence.valid;
      default:      return 1'b1;
    endcase
  endfunction

  fence_t                  track_head_fence;
  fence_t                  track_aside_fence;
  fence_t [ASIDE_SLOTS-1:0] track_slot_fence;
  row_t                    second_row;
  logic                    second_first_in_slot;
  logic                    pair;

  assign track_head_fence  = head_fence[tracked_q];
  assign track_aside_fence = aside_fence[tracked_q];
  assign track_slot_fence  = slot_fence[tracked_q];
  assign second_row = track_rows[second_position_q[POINTER_W-1:0]];
  assign pair = second_after_first_q && first_marked_q;

  always_comb begin
    second_first_in_slot = 1'b1;
    for (int index = 0; index < ROWS; index++) begin
      if (ENTRY_W'(index) < second_position_q && track_rows[index].slot == second_row.slot) begin
        second_first_in_slot = 1'b0;
      end
    end
  end

  // Ticks and the expiry map of the stamps
  always_comb begin
    if (checks_on && (FENCES || ROUNDS)) begin
      for (int stamp = 0; stamp < 2 ** STAMP_W; stamp++) begin
        assert (u_issue.stamp_expired_q[stamp] == (elapsed_age(now_q - stamp_t'(stamp)) == AGE_EXPIRED));
      end
    end
  end

  always_comb begin
    if (checks_on && FENCES) begin
      if (second_state_q == TRACK_HEAD || second_state_q == TRACK_ASIDE) begin
        if (!second_fresh_q && second_elapsed_q < 7'd64) begin
          assert (stamp_t'(now_q - second_stamp_q) == second_elapsed_q[STAMP_W-1:0]);
        end
      end
      if (second_state_q == TRACK_HEAD) begin
        assert (head_stamp_q[tracked_q] == second_stamp_q);
        assert (head_seen[tracked_q] == !second_fresh_q);
        if (!second_fresh_q) begin
          assert (7'(head_age[tracked_q])
              == (second_elapsed_q >= 7'(AGE_EXPIRED) ? 7'(AGE_EXPIRED) : second_elapsed_q));
        end
      end else begin
        assert (!second_fresh_q);
      end
      if (second_state_q == TRACK_ASIDE) begin
        assert (second_row.stamp == second_stamp_q);
        if (second_position_q == '0 && aside_seen[tracked_q]) begin
          assert (7'(aside_age[tracked_q])
              <= (second_elapsed_q >= 7'(AGE_EXPIRED) ? 7'(AGE_EXPIRED) : second_elapsed_q));
        end
      end

      // The fate of the first request's write against the tracker model
      if (first_fate_q == WRITE_SENT) begin
        assert (first_state_q == TRACK_GONE && first_kind_q != LREQ_READ);
        assert (tracker_live_q[first_tracker_q] && !tracker_timed_out_q[first_tracker_q]);
        assert (tracker_key_q[first_tracker_q] == line_key(line_of(int'(tracked_q), first_line_q)));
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

      if (first_marked_q) begin
        assert (first_kind_q == LREQ_WRITE);
      end
      if (first_state_q == TRACK_ASIDE) begin
        assert (row_marked(track_rows[first_position_q[POINTER_W-1:0]]) == first_marked_q);
      end
      if (first_state_q == TRACK_HEAD) begin
        assert ((track_head.atom_op != ATOM_NONE && track_head.kind == LREQ_WRITE) == first_marked_q);
      end
      if (second_state_q == TRACK_HEAD) begin
        assert (head_after_marked_q[tracked_q] == second_after_marked_q);
        assert (track_last_mark == 2'd2);
      end
      if (second_state_q != TRACK_AHEAD && second_after_first_q) begin
        assert (first_state_q != TRACK_AHEAD && second_after_marked_q == first_marked_q);
        if (first_marked_q) begin
          assert (second_kind_q == LREQ_ATOMIC && second_line_q == first_line_q);
        end
      end
      if (track_last_mark == 2'd1) begin
        assert (first_state_q != TRACK_AHEAD && track_last_marked == first_marked_q
            && track_last_line == first_line_q && second_state_q == TRACK_AHEAD);
        if (!track_head_valid) begin
          assert (first_state_q != TRACK_HEAD
              && last_moved_q[tracked_q] == !(first_state_q == TRACK_GONE && first_from_head_q));
        end
      end
      if (track_last_mark == 2'd2) begin
        assert (second_state_q != TRACK_AHEAD && track_last_line == second_line_q);
      end
      if (track_last_mark == 2'd1 && first_state_q == TRACK_ASIDE) begin
        assert (ENTRY_W'(first_position_q + 1) == track_count);
      end
      if (track_last_mark == 2'd2 && second_state_q == TRACK_ASIDE) begin
        assert (ENTRY_W'(second_position_q + 1) == track_count);
      end
      assert (track_last_mark != 2'd3);

      if (first_marked_q && first_state_q == TRACK_GONE && track_last_mark == 2'd1) begin
        assert (!first_follower_aside_q && fence_matches(track_head_fence));
      end
      if (first_marked_q && first_state_q != TRACK_AHEAD && track_last_mark == 2'd1) begin
        assert (!track_head_valid || first_state_q == TRACK_HEAD);
      end

      // A write sent from the slice head had no request of its hash aside,
      // and none stands aside before its atomic reaches the head
      if (first_state_q == TRACK_GONE && first_marked_q && !first_follower_aside_q
          && (track_last_mark == 2'd1 || (second_state_q == TRACK_HEAD && second_after_first_q))) begin
        for (int index = 0; index < ROWS; index++) begin
          if (ENTRY_W'(index) < track_count) begin
            assert (line_hash(track_rows[index].request.line_addr) != line_hash(line_of(int'(tracked_q), first_line_q)));
          end
        end
      end

      // Where the second request's fence is
      if (second_state_q == TRACK_HEAD && pair) begin
        assert (first_state_q == TRACK_ASIDE || first_state_q == TRACK_GONE);
        if (first_state_q == TRACK_GONE) begin
          assert (!first_follower_aside_q && fence_matches(track_head_fence));
        end else begin
          assert (ENTRY_W'(first_position_q + 1) == track_count);
        end
      end
      if (second_state_q == TRACK_ASIDE && pair) begin
        if (first_state_q == TRACK_ASIDE) begin
          assert (ENTRY_W'(first_position_q + 1) == second_position_q);
          assert (track_rows[first_position_q[POINTER_W-1:0]].slot == second_row.slot);
        end else if (!first_follower_aside_q) begin
          assert (second_first_in_slot && fence_matches(track_slot_fence[second_row.slot]));
        end else begin
          assert (second_position_q == '0 && fence_matches(track_aside_fence));
        end
      end
      if (second_state_q == TRACK_ASIDE && second_position_q != '0) begin
        if (row_marked(track_rows[second_position_q[POINTER_W-1:0] - POINTER_W'(1)])) begin
          assert (second_after_marked_q);
          if (second_after_first_q) begin
            assert (first_state_q == TRACK_ASIDE
                && ENTRY_W'(first_position_q + 1) == second_position_q);
          end
        end
      end
      if (second_state_q == TRACK_ASIDE && second_position_q == '0 && track_aside_fence.valid) begin
        assert (second_after_marked_q);
        if (second_after_first_q) begin
          assert (first_follower_aside_q && first_state_q == TRACK_GONE);
        end
      end
      if (second_state_q == TRACK_ASIDE && second_first_in_slot && track_slot_fence[second_row.slot].valid) begin
        assert (second_after_marked_q);
        if (second_after_first_q) begin
          assert (!first_follower_aside_q && first_state_q == TRACK_GONE);
        end
      end
    end
  end

endmodule
