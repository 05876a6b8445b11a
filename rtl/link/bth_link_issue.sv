// Request side of one link. Each slice queue head is checked against the
// write trackers' line hashes; a blocked head moves to its slice's aside slot,
// where it waits for the trackers it matched, so that requests to other lines
// can pass it, while a later head of the same hash waits behind it. Aside
// requests and heads go round-robin over the slices onto the rd and wr
// channels, each taking a tracker and a credit, and an expired request that
// was never sent is handed to the answer side instead.
module bth_link_issue
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES
) (
    input logic clk,
    input logic rst_n,

    // Link state and credits
    input  logic        link_running,
    input  logic        link_reset_due,
    input  logic [15:0] link_reset_grants,
    input  logic [ 7:0] link_reset_seq,
    output logic        issue_reset_sent,
    input  logic        read_credit_available,
    input  logic        write_credit_available,
    output logic        issue_read_sent,
    output logic        issue_write_sent,

    // Slice queue heads
    input  logic            xbar_link_lreq_valid[NUM_SLICES],
    input  slice_link_req_t xbar_link_lreq      [NUM_SLICES],
    output logic            link_xbar_lreq_ready[NUM_SLICES],

    // Trackers
    input  logic                         track_issue_tick,
    output logic                         issue_track_read_alloc,
    output age_t                         issue_track_read_age,
    output read_entry_t                  issue_track_read_entry,
    input  logic                         track_issue_read_free,
    input  logic         [TRACKER_W-1:0] track_issue_read_index,
    output logic                         issue_track_write_alloc,
    output age_t                         issue_track_write_age,
    output line_hash_t                   issue_track_write_hash,
    output write_entry_t                 issue_track_write_entry,
    input  logic                         track_issue_write_free,
    input  logic         [TRACKER_W-1:0] track_issue_write_index,
    output line_hash_t                   issue_track_head_hash    [NUM_SLICES],
    input  logic         [ TRACKERS-1:0] track_issue_head_match   [NUM_SLICES],
    input  logic         [ TRACKERS-1:0] track_issue_write_release,
    input  logic         [ TRACKERS-1:0] track_issue_write_failed,

    // Unsent expired requests
    output logic            issue_cmp_discard_valid,
    output requester_info_t issue_cmp_discard,
    input  logic            cmp_issue_discard_ready,

    // Wire
    output logic      bth_link_rd_valid,
    output link_msg_t bth_link_rd_msg,
    output logic      bth_link_wr_valid,
    output link_msg_t bth_link_wr_msg
);

  // Per-slice candidates
  logic            [NUM_SLICES-1:0] head_valid;
  logic            [NUM_SLICES-1:0] head_expired;
  logic            [NUM_SLICES-1:0] head_send_ok;
  logic            [NUM_SLICES-1:0] head_blocked;
  age_t                             head_age_next      [NUM_SLICES];
  logic            [NUM_SLICES-1:0] aside_expired;
  logic            [NUM_SLICES-1:0] aside_send_ok;
  age_t                             aside_age_next     [NUM_SLICES];
  slice_link_req_t                  aside_request      [NUM_SLICES];

  logic            [NUM_SLICES-1:0] read_request;
  logic            [NUM_SLICES-1:0] read_from_aside;
  logic            [NUM_SLICES-1:0] write_request;
  logic            [NUM_SLICES-1:0] write_from_aside;
  logic            [NUM_SLICES-1:0] read_grant;
  logic            [NUM_SLICES-1:0] write_grant;
  logic                             read_go;
  logic                             write_go;

  logic            [NUM_SLICES-1:0] head_sent;
  logic            [NUM_SLICES-1:0] aside_sent;
  logic            [NUM_SLICES-1:0] head_discarded;
  logic            [NUM_SLICES-1:0] aside_discarded;
  logic            [NUM_SLICES-1:0] head_moved;

  // Chosen requests. A read leaves without its data, and both channels take
  // the slice from the queue index rather than the request.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_link_req_t                  read_chosen;
  age_t                             read_chosen_age;
  logic            [SLICE_ID_W-1:0] read_chosen_slice;
  slice_link_req_t                  write_chosen;
  age_t                             write_chosen_age;
  logic            [SLICE_ID_W-1:0] write_chosen_slice;
  /* verilator lint_on UNUSEDSIGNAL */

  // Discard choice
  logic            [NUM_SLICES-1:0] discard_head_pick;
  logic            [NUM_SLICES-1:0] discard_aside_pick;

  // Wire registers
  logic                             rd_valid_q;
  link_op_e                         rd_op_q;
  logic            [LINK_TAG_W-1:0] rd_tag_q;
  line_addr_t                       rd_line_addr_q;
  ctx_t                             rd_ctx_q;
  logic            [          15:0] rd_grants_q;
  logic            [           7:0] rd_seq_q;
  logic                             wr_valid_q;
  link_msg_t                        wr_msg_q;
  link_msg_t                        wr_msg_next;

  // ---------------------------------------------------------------------------
  // Heads and aside slots
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    slice_link_req_t                head;
    line_hash_t                     head_hash;
    logic                           head_seen_q;
    age_t                           head_age_q;
    age_t                           head_age;
    logic                           head_match_tracker;
    logic                           head_match_aside;
    logic                           aside_valid_q;
    slice_link_req_t                aside_q;
    age_t                           aside_age_q;
    logic            [TRACKERS-1:0] aside_blocker_q;
    logic                           aside_leaving;

    assign head = xbar_link_lreq[slice];
    assign head_valid[slice] = xbar_link_lreq_valid[slice];
    assign head_hash = line_hash(head.line_addr);
    assign issue_track_head_hash[slice] = head_hash;

    // A head is new in its first cycle at the queue output, which is its
    // entry into the link, and starts its age there
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_seen_q <= 1'b0;
      end else begin
        head_seen_q <= head_valid[slice] && !link_xbar_lreq_ready[slice];
      end
    end

    assign head_age = head_seen_q ? head_age_q : AGE_NEW;
    assign head_age_next[slice] = age_advance(head_age, track_issue_tick);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_age_q <= AGE_NEW;
      end else if (head_valid[slice]) begin
        head_age_q <= head_age_next[slice];
      end
    end

    logic                       fence_valid_q;
    logic                       fence_failed_q;
    line_hash_t                 fence_hash_q;
    logic       [TRACKER_W-1:0] fence_tracker_q;
    logic                       head_guard;
    logic                       aside_guard;
    logic                       guard_sent;
    logic                       guard_discarded;
    logic                       head_fenced;
    logic                       aside_fenced;
    logic                       fenced_atomic_left;
    line_hash_t                 aside_hash;

    // Same-line check
    assign head_match_tracker = track_issue_head_match[slice] != '0;
    assign head_match_aside = aside_valid_q && line_hash(aside_q.line_addr) == head_hash;
    assign head_expired[slice] = head_valid[slice] && (head_age == AGE_EXPIRED || head_fenced);
    assign head_blocked[slice] = head_match_tracker || head_match_aside;
    assign head_send_ok[slice] = head_valid[slice] && !head_expired[slice] && !head_blocked[slice];

    // Aside slot
    assign aside_request[slice] = aside_q;
    assign aside_expired[slice] = aside_valid_q && (aside_age_q == AGE_EXPIRED || aside_fenced);
    assign aside_send_ok[slice] = aside_valid_q && !aside_expired[slice] && aside_blocker_q == '0;
    assign aside_age_next[slice] = age_advance(aside_age_q, track_issue_tick);
    assign aside_leaving = aside_sent[slice] || aside_discarded[slice];

    // A head blocked only by trackers takes the slot, also in the cycle the
    // slot empties. One blocked by the aside request itself must wait.
    assign head_moved[slice] = head_valid[slice] && !head_expired[slice] && head_match_tracker
        && !head_match_aside && (!aside_valid_q || aside_leaving);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_valid_q <= 1'b0;
      end else if (head_moved[slice] || aside_leaving) begin
        aside_valid_q <= head_moved[slice];
      end
    end

    always_ff @(posedge clk) begin
      if (head_moved[slice]) begin
        aside_q <= head;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_age_q <= AGE_NEW;
      end else if (head_moved[slice]) begin
        aside_age_q <= head_age_next[slice];
      end else if (aside_valid_q) begin
        aside_age_q <= aside_age_next[slice];
      end
    end

    // The slot waits for exactly the trackers it matched on entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_blocker_q <= '0;
      end else if (head_moved[slice]) begin
        aside_blocker_q <= track_issue_head_match[slice] & ~track_issue_write_release;
      end else if (aside_valid_q) begin
        aside_blocker_q <= aside_blocker_q & ~track_issue_write_release;
      end
    end

    // Far-atomic fence. The slice marks the writeback ahead of a far atomic
    // with the atomic's op. We watch that write until it is acknowledged; if
    // it is answered otherwise, times out or expires unsent, the far atomic
    // behind it is handed to the answer side as expired instead of being sent.
    assign aside_hash = line_hash(aside_q.line_addr);
    assign head_guard = head.kind == LREQ_WRITE && head.atom_op != ATOM_NONE;
    assign aside_guard = aside_q.kind == LREQ_WRITE && aside_q.atom_op != ATOM_NONE;
    assign guard_sent = (head_sent[slice] && head_guard) || (aside_sent[slice] && aside_guard);
    assign guard_discarded = (head_discarded[slice] && head_guard)
        || (aside_discarded[slice] && aside_guard);
    assign head_fenced = fence_valid_q && fence_failed_q && head.kind == LREQ_ATOMIC
        && head_hash == fence_hash_q;
    assign aside_fenced = fence_valid_q && fence_failed_q && aside_q.kind == LREQ_ATOMIC
        && aside_hash == fence_hash_q;
    assign fenced_atomic_left = ((head_sent[slice] || head_discarded[slice])
        && head.kind == LREQ_ATOMIC && head_hash == fence_hash_q)
        || ((aside_sent[slice] || aside_discarded[slice]) && aside_q.kind == LREQ_ATOMIC
        && aside_hash == fence_hash_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fence_valid_q   <= 1'b0;
        fence_failed_q  <= 1'b0;
        fence_hash_q    <= '0;
        fence_tracker_q <= '0;
      end else if (guard_sent || guard_discarded) begin
        fence_valid_q <= 1'b1;
        fence_failed_q <= guard_discarded;
        fence_hash_q    <= (head_guard && (head_sent[slice] || head_discarded[slice])) ? head_hash : aside_hash;
        fence_tracker_q <= track_issue_write_index;
      end else if (fence_valid_q) begin
        if (fenced_atomic_left) begin
          fence_valid_q <= 1'b0;
        end else if (!fence_failed_q && track_issue_write_failed[fence_tracker_q]) begin
          fence_failed_q <= 1'b1;
        end else if (!fence_failed_q && track_issue_write_release[fence_tracker_q]) begin
          fence_valid_q <= 1'b0;
        end
      end
    end

    // Channel candidates, the older aside request first
    assign read_from_aside[slice] = aside_send_ok[slice] && aside_q.kind == LREQ_READ;
    assign write_from_aside[slice] = aside_send_ok[slice] && aside_q.kind != LREQ_READ;
    assign read_request[slice] = read_from_aside[slice]
        || (head_send_ok[slice] && head.kind == LREQ_READ);
    assign write_request[slice] = write_from_aside[slice]
        || (head_send_ok[slice] && head.kind != LREQ_READ);

    assign aside_sent[slice] = (read_go && read_grant[slice] && read_from_aside[slice])
        || (write_go && write_grant[slice] && write_from_aside[slice]);
    assign head_sent[slice] = (read_go && read_grant[slice] && !read_from_aside[slice])
        || (write_go && write_grant[slice] && !write_from_aside[slice]);

    assign head_discarded[slice] = discard_head_pick[slice] && cmp_issue_discard_ready;
    assign aside_discarded[slice] = discard_aside_pick[slice] && cmp_issue_discard_ready;

    assign link_xbar_lreq_ready[slice] = head_sent[slice] || head_moved[slice]
        || head_discarded[slice];
  end

  // ---------------------------------------------------------------------------
  // Channel arbitration
  // ---------------------------------------------------------------------------
  assign read_go = link_running && read_credit_available && track_issue_read_free
      && read_request != '0;
  assign write_go = link_running && write_credit_available && track_issue_write_free
      && write_request != '0;

  bth_rr_arb #(
      .N(NUM_SLICES)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(read_request),
      .advance(read_go),
      .grant  (read_grant)
  );

  bth_rr_arb #(
      .N(NUM_SLICES)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(write_request),
      .advance(write_go),
      .grant  (write_grant)
  );

  // Granted request of each channel
  always_comb begin
    read_chosen        = '0;
    read_chosen_age    = AGE_NEW;
    read_chosen_slice  = '0;
    write_chosen       = '0;
    write_chosen_age   = AGE_NEW;
    write_chosen_slice = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (read_grant[slice]) begin
        read_chosen_slice = SLICE_ID_W'(slice);
        if (read_from_aside[slice]) begin
          read_chosen     = aside_request[slice];
          read_chosen_age = aside_age_next[slice];
        end else begin
          read_chosen     = xbar_link_lreq[slice];
          read_chosen_age = head_age_next[slice];
        end
      end
      if (write_grant[slice]) begin
        write_chosen_slice = SLICE_ID_W'(slice);
        if (write_from_aside[slice]) begin
          write_chosen     = aside_request[slice];
          write_chosen_age = aside_age_next[slice];
        end else begin
          write_chosen     = xbar_link_lreq[slice];
          write_chosen_age = head_age_next[slice];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker allocation
  // ---------------------------------------------------------------------------
  assign issue_track_read_alloc = read_go;
  assign issue_track_read_age = read_chosen_age;
  assign issue_track_read_entry = '{
          slice: read_chosen_slice,
          mshr: read_chosen.mshr,
          ctx: read_chosen.ctx,
          line_addr: read_chosen.line_addr
      };

  assign issue_track_write_alloc = write_go;
  assign issue_track_write_age = write_chosen_age;
  assign issue_track_write_hash = line_hash(write_chosen.line_addr);
  assign issue_track_write_entry = '{
          atomic: write_chosen.kind == LREQ_ATOMIC,
          acct: write_chosen.acct,
          slice: write_chosen_slice,
          mshr: write_chosen.mshr,
          ctx: write_chosen.ctx,
          line_addr: write_chosen.line_addr
      };

  assign issue_read_sent = read_go;
  assign issue_write_sent = write_go;

  // ---------------------------------------------------------------------------
  // Unsent expired requests
  // ---------------------------------------------------------------------------
  // One per cycle, aside slots before heads and lower slices first; expiry is
  // rare enough that a fixed order serves.
  always_comb begin
    discard_head_pick       = '0;
    discard_aside_pick      = '0;
    issue_cmp_discard_valid = 1'b0;
    issue_cmp_discard       = '0;
    for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
      if (head_expired[slice]) begin
        discard_head_pick = '0;
        discard_aside_pick = '0;
        discard_head_pick[slice] = 1'b1;
        issue_cmp_discard_valid = 1'b1;
        issue_cmp_discard = '{
            kind: xbar_link_lreq[slice].kind,
            acct: xbar_link_lreq[slice].acct,
            slice: SLICE_ID_W'(slice),
            mshr: xbar_link_lreq[slice].mshr,
            ctx: xbar_link_lreq[slice].ctx,
            line_addr: xbar_link_lreq[slice].line_addr
        };
      end
      if (aside_expired[slice]) begin
        discard_head_pick = '0;
        discard_aside_pick = '0;
        discard_aside_pick[slice] = 1'b1;
        issue_cmp_discard_valid = 1'b1;
        issue_cmp_discard = '{
            kind: aside_request[slice].kind,
            acct: aside_request[slice].acct,
            slice: SLICE_ID_W'(slice),
            mshr: aside_request[slice].mshr,
            ctx: aside_request[slice].ctx,
            line_addr: aside_request[slice].line_addr
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wire registers
  // ---------------------------------------------------------------------------
  // The rd channel carries only the fields a read or a link reset uses
  assign issue_reset_sent = link_reset_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= read_go || link_reset_due;
    end
  end

  always_ff @(posedge clk) begin
    if (link_reset_due) begin
      rd_op_q        <= MSG_LRST;
      rd_tag_q       <= '0;
      rd_line_addr_q <= '0;
      rd_ctx_q       <= '0;
      rd_grants_q    <= link_reset_grants;
      rd_seq_q       <= link_reset_seq;
    end else if (read_go) begin
      rd_op_q        <= MSG_RD;
      rd_tag_q       <= {1'b0, track_issue_read_index};
      rd_line_addr_q <= read_chosen.line_addr;
      rd_ctx_q       <= read_chosen.ctx;
      rd_grants_q    <= '0;
      rd_seq_q       <= '0;
    end
  end

  assign bth_link_rd_valid = rd_valid_q;

  always_comb begin
    bth_link_rd_msg            = '0;
    bth_link_rd_msg.op         = rd_op_q;
    bth_link_rd_msg.tag        = rd_tag_q;
    bth_link_rd_msg.line_addr  = rd_line_addr_q;
    bth_link_rd_msg.ctx        = rd_ctx_q;
    bth_link_rd_msg.data[15:0] = rd_grants_q;
    bth_link_rd_msg.data[31:24] = rd_seq_q;
  end

  always_comb begin
    wr_msg_next           = '0;
    wr_msg_next.tag       = {1'b1, track_issue_write_index};
    wr_msg_next.line_addr = write_chosen.line_addr;
    wr_msg_next.mask      = write_chosen.mask;
    wr_msg_next.data      = write_chosen.data;
    wr_msg_next.ctx       = write_chosen.ctx;
    if (write_chosen.kind == LREQ_ATOMIC) begin
      wr_msg_next.op          = MSG_ATOM;
      wr_msg_next.atom_op     = write_chosen.atom_op;
      wr_msg_next.atom_wide   = write_chosen.atom_wide;
      wr_msg_next.atom_offset = write_chosen.atom_offset;
    end else begin
      wr_msg_next.op     = MSG_WR;
      wr_msg_next.poison = write_chosen.poison;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= write_go;
    end
  end

  always_ff @(posedge clk) begin
    if (write_go) begin
      wr_msg_q <= wr_msg_next;
    end
  end

  assign bth_link_wr_valid = wr_valid_q;
  assign bth_link_wr_msg   = wr_msg_q;

endmodule
