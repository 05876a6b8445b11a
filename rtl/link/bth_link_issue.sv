// Request side of one link. Each slice queue head is checked against the
// write trackers' line keys. A head that must wait stands aside into its
// slice's aside queue, with every later head of the same line hash, so that
// requests to other lines can pass. Aside heads and slice heads go
// round-robin over the slices onto the rd and wr channels, each taking a
// tracker and a credit, and an expired request that was never sent is handed
// to the answer side instead.
module bth_link_issue
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES,
    parameter int ASIDE_ROWS = ASIDE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Link state and credits
    input  logic        link_running,
    input  logic        link_reset_due,
    input  logic [15:0] link_reset_grants,
    output logic        issue_reset_sent,
    input  logic        read_credit_available,
    input  logic        write_credit_available,
    output logic        issue_read_sent,
    output logic        issue_write_sent,

    // Slice queue heads and the stamp of new entries
    input  logic            xbar_link_lreq_valid[NUM_SLICES],
    input  slice_link_req_t xbar_link_lreq      [NUM_SLICES],
    input  stamp_t          xbar_link_lreq_stamp[NUM_SLICES],
    output logic            link_xbar_lreq_ready[NUM_SLICES],
    output stamp_t          link_xbar_lreq_stamp,

    // Trackers
    input  logic                         track_issue_tick,
    output logic                         issue_track_read_alloc,
    output age_t                         issue_track_read_age,
    output read_entry_t                  issue_track_read_entry,
    input  logic                         track_issue_read_free,
    input  logic         [TRACKER_W-1:0] track_issue_read_index,
    output logic                         issue_track_write_alloc,
    output age_t                         issue_track_write_age,
    output line_key_t                    issue_track_write_key,
    output write_entry_t                 issue_track_write_entry,
    input  logic                         track_issue_write_free,
    input  logic         [TRACKER_W-1:0] track_issue_write_index,
    output line_key_t                    issue_track_head_key     [2*NUM_SLICES],
    input  logic         [ TRACKERS-1:0] track_issue_head_match   [2*NUM_SLICES],
    input  logic         [ TRACKERS-1:0] track_issue_write_release,
    input  logic         [ TRACKERS-1:0] track_issue_write_failed,

    // Unsent expired requests, reads and far atomics, and writes
    output logic            issue_cmp_discard_valid,
    output requester_info_t issue_cmp_discard,
    input  logic            cmp_issue_discard_ready,
    output logic            issue_cmp_write_discard_valid,
    output requester_info_t issue_cmp_write_discard,
    input  logic            cmp_issue_write_discard_ready,
    output stamp_t          issue_track_discard_elapsed,
    output stamp_t          issue_track_write_discard_elapsed,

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
  age_t                             head_age_next         [NUM_SLICES];
  logic            [NUM_SLICES-1:0] head_discardable;
  logic            [NUM_SLICES-1:0] aside_expired;
  logic            [NUM_SLICES-1:0] aside_send_ok;
  age_t                             aside_age_next        [NUM_SLICES];
  slice_link_req_t                  aside_request         [NUM_SLICES];
  stamp_t                           aside_stamp           [NUM_SLICES];

  logic            [NUM_SLICES-1:0] aside_live;
  logic            [NUM_SLICES-1:0] head_live;
  logic            [NUM_SLICES-1:0] aside_held;
  logic            [NUM_SLICES-1:0] head_held;
  logic            [NUM_SLICES-1:0] aside_present;
  logic            [NUM_SLICES-1:0] aside_stays_q;
  logic            [NUM_SLICES-1:0] head_new;
  logic            [NUM_SLICES-1:0] aside_new;
  logic            [NUM_SLICES-1:0] head_before_head_q  [NUM_SLICES];
  logic            [NUM_SLICES-1:0] head_before_aside_q [NUM_SLICES];
  logic            [NUM_SLICES-1:0] aside_before_head_q [NUM_SLICES];
  logic            [NUM_SLICES-1:0] aside_before_aside_q[NUM_SLICES];
  logic            [NUM_SLICES-1:0] head_before_head    [NUM_SLICES];
  logic            [NUM_SLICES-1:0] head_before_aside   [NUM_SLICES];
  logic            [NUM_SLICES-1:0] aside_before_head   [NUM_SLICES];
  logic            [NUM_SLICES-1:0] aside_before_aside  [NUM_SLICES];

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
  stamp_t          [NUM_SLICES-1:0] head_elapsed;
  stamp_t          [NUM_SLICES-1:0] aside_elapsed;
  logic            [NUM_SLICES-1:0] fill_candidate;
  logic            [NUM_SLICES-1:0] fill_candidate_aside;
  stamp_t          [NUM_SLICES-1:0] fill_elapsed;
  logic            [NUM_SLICES-1:0] write_candidate;
  logic            [NUM_SLICES-1:0] write_candidate_aside;
  logic            [NUM_SLICES-1:0] write_older;
  logic            [NUM_SLICES-1:0] fill_eligible;
  logic            [NUM_SLICES-1:0] write_eligible;
  stamp_t          [NUM_SLICES-1:0] write_elapsed;
  logic            [NUM_SLICES-1:0] discard_fill_pick;
  logic            [NUM_SLICES-1:0] discard_write_pick;

  // A discard answers from the requester fields alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic requester_info_t requester(slice_link_req_t request,
                                                logic [SLICE_ID_W-1:0] slice);
    requester_info_t info;
    info.kind      = request.kind;
    info.acct      = request.acct;
    info.slice     = slice;
    info.mshr      = request.mshr;
    info.ctx       = request.ctx;
    info.line_addr = request.line_addr;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tick count, and which stamps it has left expired
  localparam int STAMPS = 2 ** STAMP_W;

  stamp_t              stamp_q;
  logic   [STAMPS-1:0] stamp_expired_q;

  function automatic logic [STAMPS-1:0] expired_stamps(stamp_t now);
    logic [STAMPS-1:0] expired;
    for (int stamp = 0; stamp < STAMPS; stamp++) begin
      expired[stamp] = stamp_age(now, stamp_t'(stamp)) == AGE_EXPIRED;
    end
    return expired;
  endfunction

  // ---------------------------------------------------------------------------
  // Heads and aside queues
  // ---------------------------------------------------------------------------
  // The expiry of a new head is looked up by its stamp rather than computed
  // from it, to keep the stamp arithmetic off the queue pop. A tick moves
  // every stamp one step older, so the map rotates by one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q         <= '0;
      stamp_expired_q <= expired_stamps('0);
    end else if (track_issue_tick) begin
      stamp_q         <= stamp_q + stamp_t'(1);
      stamp_expired_q <= {stamp_expired_q[STAMPS-2:0], stamp_expired_q[STAMPS-1]};
    end
  end

  assign link_xbar_lreq_stamp = stamp_q;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    slice_link_req_t head;
    line_hash_t      head_hash;
    logic            head_seen_q;
    age_t            head_age_q;
    age_t            head_age;
    logic            head_late;
    logic            head_match_tracker;
    logic            head_slot_hit;
    logic            head_room;
    logic            head_fenced;
    logic            head_left;
    logic            aside_valid;
    slice_link_req_t aside_head;
    logic            aside_late;
    logic            aside_fenced;
    logic            aside_blocked;
    logic            aside_fill;
    logic            head_fill;

    assign head = xbar_link_lreq[slice];
    assign head_valid[slice] = xbar_link_lreq_valid[slice];
    assign head_hash = line_hash(head.line_addr);
    assign issue_track_head_key[slice] = line_key(head.line_addr);

    // A request is aged from its entry into the slice queue. In its first
    // cycle at the queue output the age comes from its stamp, and from then
    // on it is held here.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_seen_q <= 1'b0;
      end else begin
        head_seen_q <= head_valid[slice] && !link_xbar_lreq_ready[slice];
      end
    end

    assign head_elapsed[slice] = stamp_q - xbar_link_lreq_stamp[slice];
    assign head_age = head_seen_q ? head_age_q : elapsed_age(head_elapsed[slice]);
    assign head_age_next[slice] = age_advance(head_age, track_issue_tick);
    assign head_late = head_seen_q ? head_age_q == AGE_EXPIRED
        : stamp_expired_q[xbar_link_lreq_stamp[slice]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_age_q <= AGE_NEW;
      end else if (head_valid[slice]) begin
        head_age_q <= head_age_next[slice];
      end
    end

    // Same-line check. A head whose hash has requests aside follows them,
    // expired or not, so that one line's requests leave in order. Otherwise
    // an expired head is discarded, and one that matches a live write
    // tracker claims a line slot.
    assign head_match_tracker = track_issue_head_match[slice] != '0;
    assign head_expired[slice] = head_valid[slice] && (head_late || head_fenced);
    assign head_blocked[slice] = head_match_tracker || head_slot_hit;
    assign head_send_ok[slice] = head_valid[slice] && !head_expired[slice] && !head_blocked[slice];
    assign head_discardable[slice] = head_expired[slice] && !head_slot_hit;
    assign head_moved[slice] = head_valid[slice] && head_room
        && (head_slot_hit || (!head_expired[slice] && head_match_tracker));
    assign head_left = head_sent[slice] || head_moved[slice] || head_discarded[slice];

    bth_link_aside #(
        .ROWS(ASIDE_ROWS)
    ) u_aside (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .issue_aside_stamp         (stamp_q),
        .issue_aside_stamp_expired (stamp_expired_q),
        .issue_aside_tick          (track_issue_tick),
        .issue_aside_head_valid    (head_valid[slice]),
        .issue_aside_head          (head),
        .issue_aside_head_stamp    (xbar_link_lreq_stamp[slice]),
        .issue_aside_head_hash     (head_hash),
        .aside_issue_head_slot_hit (head_slot_hit),
        .aside_issue_head_room     (head_room),
        .aside_issue_head_fenced   (head_fenced),
        .issue_aside_head_moved    (head_moved[slice]),
        .issue_aside_head_left     (head_left),
        .aside_issue_valid         (aside_valid),
        .aside_issue_request       (aside_head),
        .aside_issue_stamp         (aside_stamp[slice]),
        .aside_issue_age_next      (aside_age_next[slice]),
        .aside_issue_late          (aside_late),
        .aside_issue_fenced        (aside_fenced),
        .aside_issue_blocked       (aside_blocked),
        .issue_aside_sent          (aside_sent[slice]),
        .issue_aside_discarded     (aside_discarded[slice]),
        .issue_aside_head_sent     (head_sent[slice]),
        .issue_aside_head_discarded(head_discarded[slice]),
        .issue_aside_match         (track_issue_head_match[NUM_SLICES+slice]),
        .issue_aside_write_index   (track_issue_write_index),
        .issue_aside_write_release (track_issue_write_release),
        .issue_aside_write_failed  (track_issue_write_failed)
    );

    // Aside head
    assign aside_request[slice] = aside_head;
    assign issue_track_head_key[NUM_SLICES+slice] = line_key(aside_head.line_addr);
    assign aside_elapsed[slice] = stamp_q - aside_stamp[slice];
    assign aside_expired[slice] = aside_valid && (aside_late || aside_fenced);
    assign aside_send_ok[slice] = aside_valid && !aside_expired[slice] && !aside_blocked;
    assign aside_live[slice] = aside_valid && !aside_expired[slice];
    assign aside_present[slice] = aside_valid;
    assign head_new[slice] = head_valid[slice] && !head_seen_q;
    assign aside_new[slice] = aside_valid && !aside_stays_q[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_stays_q[slice] <= 1'b0;
      end else begin
        aside_stays_q[slice] <= aside_valid && !aside_sent[slice] && !aside_discarded[slice];
      end
    end
    assign head_live[slice] = head_valid[slice] && !head_expired[slice];

    // Channel candidates, the older aside request first. A write or far
    // atomic also waits for older requests of its line key at the front of
    // another slice.
    assign read_from_aside[slice] = aside_send_ok[slice] && aside_head.kind == LREQ_READ;
    assign write_from_aside[slice] = aside_send_ok[slice] && aside_head.kind != LREQ_READ
        && !aside_held[slice];
    assign read_request[slice] = read_from_aside[slice]
        || (head_send_ok[slice] && head.kind == LREQ_READ);
    assign write_request[slice] = write_from_aside[slice]
        || (head_send_ok[slice] && head.kind != LREQ_READ && !head_held[slice]);

    assign aside_sent[slice] = (read_go && read_grant[slice] && read_from_aside[slice])
        || (write_go && write_grant[slice] && write_from_aside[slice]);
    assign head_sent[slice] = (read_go && read_grant[slice] && !read_from_aside[slice])
        || (write_go && write_grant[slice] && !write_from_aside[slice]);

    // Discard candidates, the older aside request first within a class
    assign aside_fill = aside_head.kind != LREQ_WRITE;
    assign head_fill = head.kind != LREQ_WRITE;
    assign fill_candidate_aside[slice] = aside_expired[slice] && aside_fill;
    assign fill_candidate[slice] = fill_candidate_aside[slice]
        || (head_discardable[slice] && head_fill);
    assign fill_elapsed[slice] = fill_candidate_aside[slice] ? aside_elapsed[slice]
        : head_elapsed[slice];
    assign write_candidate_aside[slice] = aside_expired[slice] && !aside_fill;
    assign write_candidate[slice] = write_candidate_aside[slice]
        || (head_discardable[slice] && !head_fill);
    assign write_elapsed[slice] = write_candidate_aside[slice] ? aside_elapsed[slice]
        : head_elapsed[slice];
    assign write_older[slice] = write_candidate_aside[slice] && !fill_candidate_aside[slice];

    assign head_discarded[slice] = (discard_fill_pick[slice] && !fill_candidate_aside[slice]
        && cmp_issue_discard_ready) || (discard_write_pick[slice] && !write_candidate_aside[slice]
        && cmp_issue_write_discard_ready);
    assign aside_discarded[slice] = (discard_fill_pick[slice] && fill_candidate_aside[slice]
        && cmp_issue_discard_ready) || (discard_write_pick[slice] && write_candidate_aside[slice]
        && cmp_issue_write_discard_ready);

    assign link_xbar_lreq_ready[slice] = head_sent[slice] || head_moved[slice]
        || head_discarded[slice];
  end

  // ---------------------------------------------------------------------------
  // Line key order between slices
  // ---------------------------------------------------------------------------
  // A write sent by one slice holds every request of its line key for a
  // round trip, so without this rule the round robin could let a stream of
  // another slice's writes pass an aside head of the same key indefinitely.
  // A write-channel candidate therefore waits while another slice has an
  // older live request of its key at its aside head or slice head. The
  // order is total, so two candidates never wait for each other. Only keys,
  // stamps and the arrival flops are compared, not the tracker match.
  //
  // The order takes the tracker's key and not the shorter line hash. A
  // candidate held here stays at its slice head, so a hash compare would stop
  // the slice queue behind another line for as long as the other slice has
  // older requests of the hash aside, a chain of far atomics to a hot line
  // for instance.
  //
  // Stamps only count ticks of T/16, and at a large T many requests share
  // one, so equal stamps are ordered by which request reached its slice's
  // head or aside head first, and by slice within one cycle. Each pair of
  // heads of different slices keeps that order in a flop.
  function automatic logic arrived_first(logic first_new, logic first_present,
                                         logic second_new, int first_slice, int second_slice,
                                         logic held);
    if (first_new && second_new) return first_slice < second_slice;
    if (second_new) return first_present;
    if (first_new) return 1'b0;
    return held;
  endfunction

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int other = 0; other < NUM_SLICES; other++) begin
        head_before_head[other][slice] = arrived_first(head_new[other], head_valid[other],
            head_new[slice], other, slice, head_before_head_q[other][slice]);
        head_before_aside[other][slice] = arrived_first(head_new[other], head_valid[other],
            aside_new[slice], other, slice, head_before_aside_q[other][slice]);
        aside_before_head[other][slice] = arrived_first(aside_new[other], aside_present[other],
            head_new[slice], other, slice, aside_before_head_q[other][slice]);
        aside_before_aside[other][slice] = arrived_first(aside_new[other], aside_present[other],
            aside_new[slice], other, slice, aside_before_aside_q[other][slice]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int other = 0; other < NUM_SLICES; other++) begin
        head_before_head_q[other]   <= '0;
        head_before_aside_q[other]  <= '0;
        aside_before_head_q[other]  <= '0;
        aside_before_aside_q[other] <= '0;
      end
    end else begin
      head_before_head_q   <= head_before_head;
      head_before_aside_q  <= head_before_aside;
      aside_before_head_q  <= aside_before_head;
      aside_before_aside_q <= aside_before_aside;
    end
  end

  function automatic logic older_front(stamp_t elapsed, stamp_t other_elapsed, logic arrived);
    return elapsed > other_elapsed || (elapsed == other_elapsed && arrived);
  endfunction

  always_comb begin
    aside_held = '0;
    head_held  = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int other = 0; other < NUM_SLICES; other++) begin
        if (other != slice) begin
          if (aside_live[other]
              && issue_track_head_key[NUM_SLICES+other] == issue_track_head_key[NUM_SLICES+slice]
              && older_front(aside_elapsed[other], aside_elapsed[slice],
              aside_before_aside[other][slice])) begin
            aside_held[slice] = 1'b1;
          end
          if (head_live[other]
              && issue_track_head_key[other] == issue_track_head_key[NUM_SLICES+slice]
              && older_front(head_elapsed[other], aside_elapsed[slice],
              head_before_aside[other][slice])) begin
            aside_held[slice] = 1'b1;
          end
          if (aside_live[other]
              && issue_track_head_key[NUM_SLICES+other] == issue_track_head_key[slice]
              && older_front(aside_elapsed[other], head_elapsed[slice],
              aside_before_head[other][slice])) begin
            head_held[slice] = 1'b1;
          end
          if (head_live[other]
              && issue_track_head_key[other] == issue_track_head_key[slice]
              && older_front(head_elapsed[other], head_elapsed[slice],
              head_before_head[other][slice])) begin
            head_held[slice] = 1'b1;
          end
        end
      end
    end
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
  assign issue_track_write_key = line_key(write_chosen.line_addr);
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
  // Reads and far atomics are answered as fills and writes as write answers,
  // so each class has a discard slot of its own. Each slot takes the oldest
  // expired request of its class by stamp, so that two slice queues that
  // expire together drain in entry order. A slice gives up one request per
  // cycle, so that its far-atomic fence sees one departure. The write slot
  // skips the slice the fill slot took, and the fill slot skips a slice whose
  // write candidate stands aside while its fill candidate is at the slice
  // head. The aside head entered first, so no stamps are compared here.
  function automatic logic [NUM_SLICES-1:0] oldest_pick(logic [NUM_SLICES-1:0] candidate,
                                                        stamp_t [NUM_SLICES-1:0] elapsed);
    logic   [NUM_SLICES-1:0] pick;
    stamp_t                  oldest;
    pick   = '0;
    oldest = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (candidate[slice] && (pick == '0 || elapsed[slice] > oldest)) begin
        pick        = '0;
        pick[slice] = 1'b1;
        oldest      = elapsed[slice];
      end
    end
    return pick;
  endfunction

  assign fill_eligible = fill_candidate & ~write_older;
  assign discard_fill_pick = oldest_pick(fill_eligible, fill_elapsed);
  assign issue_cmp_discard_valid = fill_eligible != '0;
  assign write_eligible = write_candidate & ~discard_fill_pick;
  assign discard_write_pick = oldest_pick(write_eligible, write_elapsed);
  assign issue_cmp_write_discard_valid = write_eligible != '0;

  // The ticks since entry of each pick go to the timeout engines, which let
  // an older unsent request ahead of their trackers
  always_comb begin
    issue_cmp_discard                 = '0;
    issue_cmp_write_discard           = '0;
    issue_track_discard_elapsed       = '0;
    issue_track_write_discard_elapsed = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (discard_fill_pick[slice]) begin
        issue_track_discard_elapsed = fill_elapsed[slice];
        issue_cmp_discard = requester(
          fill_candidate_aside[slice] ? aside_request[slice] : xbar_link_lreq[slice],
          SLICE_ID_W'(slice)
        );
      end
      if (discard_write_pick[slice]) begin
        issue_track_write_discard_elapsed = write_elapsed[slice];
        issue_cmp_write_discard = requester(
          write_candidate_aside[slice] ? aside_request[slice] : xbar_link_lreq[slice],
          SLICE_ID_W'(slice)
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wire
  // ---------------------------------------------------------------------------
  // A request goes on the wire in the cycle its head check passes, with no
  // send register, which takes a cycle off every miss. Both channels are
  // driven from flops through the check and the grant, and from no input of
  // the bridge. The rd channel carries only the fields a read or a link reset
  // uses.
  assign issue_reset_sent  = link_reset_due;
  assign bth_link_rd_valid = read_go || link_reset_due;

  always_comb begin
    bth_link_rd_msg = '0;
    if (link_reset_due) begin
      bth_link_rd_msg.op         = MSG_LRST;
      bth_link_rd_msg.data[15:0] = link_reset_grants;
    end else begin
      bth_link_rd_msg.op        = MSG_RD;
      bth_link_rd_msg.tag       = {1'b0, track_issue_read_index};
      bth_link_rd_msg.line_addr = read_chosen.line_addr;
      bth_link_rd_msg.ctx       = read_chosen.ctx;
    end
  end

  assign bth_link_wr_valid = write_go;

  always_comb begin
    bth_link_wr_msg           = '0;
    bth_link_wr_msg.tag       = {1'b1, track_issue_write_index};
    bth_link_wr_msg.line_addr = write_chosen.line_addr;
    bth_link_wr_msg.mask      = write_chosen.mask;
    bth_link_wr_msg.data      = write_chosen.data;
    bth_link_wr_msg.ctx       = write_chosen.ctx;
    if (write_chosen.kind == LREQ_ATOMIC) begin
      bth_link_wr_msg.op          = MSG_ATOM;
      bth_link_wr_msg.atom_op     = write_chosen.atom_op;
      bth_link_wr_msg.atom_wide   = write_chosen.atom_wide;
      bth_link_wr_msg.atom_offset = write_chosen.atom_offset;
    end else begin
      bth_link_wr_msg.op     = MSG_WR;
      bth_link_wr_msg.poison = write_chosen.poison;
    end
  end

endmodule
