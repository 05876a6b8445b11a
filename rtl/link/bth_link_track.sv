// Read and write trackers of one link. Free bitmaps, coarse ages and the
// write trackers' line keys are flops; the requester of each tracker sits in
// a 1R1W table. A completion reads its row in the cycle it arrives, by the tag
// on the wire, and in the next cycle its lookup takes the row. A tracker
// that expires is answered by the timeout engine but stays held, with its
// key, until its late answer arrives. Reads and writes have a timeout engine
// each, so that a mass expiry drains at two answers per cycle, as fast as
// trackers can be taken. Each engine answers its oldest expired
// tracker first, and gives way to an older unsent request of its answer path.
module bth_link_track
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIMEOUT_W-1:0] cfg_timeout,

    // Age tick for every request in the link
    output logic track_issue_tick,

    // Allocation
    input  logic                         issue_track_read_alloc,
    input  age_t                         issue_track_read_age,
    input  read_entry_t                  issue_track_read_entry,
    output logic                         track_issue_read_free,
    output logic         [TRACKER_W-1:0] track_issue_read_index,
    input  logic                         issue_track_write_alloc,
    input  age_t                         issue_track_write_age,
    input  line_key_t                    issue_track_write_key,
    input  write_entry_t                 issue_track_write_entry,
    output logic                         track_issue_write_free,
    output logic         [TRACKER_W-1:0] track_issue_write_index,

    // Same-line check of the slice queue heads
    input  line_key_t                 issue_track_head_key     [NUM_SLICES],
    output logic       [TRACKERS-1:0] track_issue_head_match   [NUM_SLICES],
    output logic       [TRACKERS-1:0] track_issue_write_release,
    output logic       [TRACKERS-1:0] track_issue_write_failed,

    // Table read of an arriving completion, and its lookup one cycle later
    input  logic                             cmp_track_fetch_valid,
    input  logic            [LINK_TAG_W-1:0] cmp_track_fetch_tag,
    input  logic                             cmp_track_lookup_valid,
    input  logic            [LINK_TAG_W-1:0] cmp_track_lookup_tag,
    input  logic                             cmp_track_lookup_ack,
    output logic                             track_cmp_lookup_live,
    output logic                             track_cmp_lookup_answered,
    output requester_info_t                  track_cmp_lookup_info,

    // Oldest unsent expired request of each answer path, by ticks since entry
    input logic   issue_track_discard_valid,
    input stamp_t issue_track_discard_elapsed,
    input logic   issue_track_write_discard_valid,
    input stamp_t issue_track_write_discard_elapsed,

    // Timeout answers
    input  logic            cmp_track_read_timeout_ready,
    output logic            track_cmp_read_timeout_valid,
    output requester_info_t track_cmp_read_timeout_info,
    output logic            track_cmp_write_timeout_valid,
    output requester_info_t track_cmp_write_timeout_info,
    output logic            track_cmp_timeout_starved
);

  localparam int READ_ENTRY_W = $bits(read_entry_t);
  localparam int WRITE_ENTRY_W = $bits(write_entry_t);

  // A fetch as its lookup sees it in the next cycle
  typedef struct packed {
    logic                 live;
    logic                 answered;
    logic                 read_table;
    logic                 write_table;
    logic [TRACKER_W-1:0] index;
  } fetch_state_t;

  // Tracker state
  logic            [ TRACKERS-1:0] read_free_q;
  logic            [ TRACKERS-1:0] write_free_q;
  logic            [ TRACKERS-1:0] write_atomic_q;
  age_t                            read_age_q            [TRACKERS];
  age_t                            write_age_q           [TRACKERS];
  line_key_t                       write_key_q           [TRACKERS];

  // Tick
  logic            [TIMEOUT_W-1:0] tick_phase_q;
  logic            [  TIMEOUT_W:0] tick_phase_next;
  logic            [  TIMEOUT_W:0] tick_phase_left;
  logic            [TIMEOUT_W-1:0] timeout_floor;
  logic                            tick;

  // Fetch and lookup
  logic                            fetch_write;
  logic            [TRACKER_W-1:0] fetch_index;
  logic                            fetch_read_table;
  logic                            fetch_write_table;
  logic                            fetch_live;
  logic                            fetch_answered;
  logic                            fetch_freed;
  fetch_state_t                    fetched_q;
  logic                            lookup_write;
  logic            [TRACKER_W-1:0] lookup_index;
  logic                            lookup_release;
  logic                            fetch_read_release;
  logic                            read_pick_looked_up;
  logic                            write_pick_looked_up;
  logic            [ TRACKERS-1:0] read_release;
  logic            [ TRACKERS-1:0] write_release;

  // Timeout engine
  logic            [ TRACKERS-1:0] read_expired;
  logic            [ TRACKERS-1:0] write_expired;
  logic            [ TRACKERS-1:0] read_at_level         [OVERDUE_LEVELS];
  logic            [ TRACKERS-1:0] write_at_level        [OVERDUE_LEVELS];
  logic            [ TRACKERS-1:0] read_oldest;
  logic            [ TRACKERS-1:0] write_oldest;
  age_t                            read_level;
  age_t                            write_level;
  logic                            write_timeout_fill_q;
  logic                            fill_slot_taken;
  logic                            ack_slot_taken;
  logic                            discard_waits;
  logic                            write_discard_waits;
  logic                            read_engine_yields;
  logic                            write_fill_yields;
  logic                            write_ack_yields;
  logic                            write_fill_older;
  logic                            read_fill_older;
  logic            [TRACKER_W-1:0] read_expired_index;
  logic            [TRACKER_W-1:0] write_expired_index;
  logic                            read_expired_found;
  logic                            write_expired_found;
  logic                            read_engine_wants;
  logic                            read_engine_go;
  logic                            write_engine_go;
  logic                            write_engine_atomic;
  logic                            write_engine_fill;
  logic                            prefer_write_fill_q;
  logic                            read_timeout_valid_q;
  logic                            write_timeout_valid_q;
  logic            [ TRACKERS-1:0] read_answered;
  logic            [ TRACKERS-1:0] write_answered;

  // Tables
  logic                            read_table_read;
  logic            [TRACKER_W-1:0] read_table_address;
  logic                            write_table_read;
  logic            [TRACKER_W-1:0] write_table_address;
  read_entry_t                     read_table_data;
  write_entry_t                    write_table_data;
  requester_info_t                 read_table_info;
  requester_info_t                 write_table_info;

  // ---------------------------------------------------------------------------
  // Age tick
  // ---------------------------------------------------------------------------
  // A phase that gains 16 a cycle and ticks each time it passes the timeout
  // gives exactly 16 ticks in every T cycles without a divider. A request
  // expires on its 17th tick, between T and T + T/16 + 2 cycles after entry.
  assign timeout_floor = (cfg_timeout < TIMEOUT_W'(TIMEOUT_MIN)) ? TIMEOUT_W'(TIMEOUT_MIN)
      : cfg_timeout;
  assign tick_phase_next = (TIMEOUT_W + 1)'(tick_phase_q) + (TIMEOUT_W + 1)'(TICKS_PER_TIMEOUT);
  assign tick = tick_phase_next >= (TIMEOUT_W + 1)'(timeout_floor);
  assign track_issue_tick = tick;
  assign tick_phase_left = tick_phase_next - (TIMEOUT_W + 1)'(timeout_floor);

  // A lowered TIMEOUT can leave the phase far above the new value. The phase
  // then starts again from zero, so that it never ticks on consecutive cycles
  // and every request sees the new period from its next tick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_phase_q <= '0;
    end else if (tick && tick_phase_left >= (TIMEOUT_W + 1)'(TICKS_PER_TIMEOUT)) begin
      tick_phase_q <= '0;
    end else if (tick) begin
      tick_phase_q <= TIMEOUT_W'(tick_phase_left);
    end else begin
      tick_phase_q <= TIMEOUT_W'(tick_phase_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  bth_ffs #(
      .N(TRACKERS)
  ) u_read_free_ffs (
      .vector(read_free_q),
      .index (track_issue_read_index),
      .found (track_issue_read_free)
  );

  bth_ffs #(
      .N(TRACKERS)
  ) u_write_free_ffs (
      .vector(write_free_q),
      .index (track_issue_write_index),
      .found (track_issue_write_free)
  );

  // ---------------------------------------------------------------------------
  // Completion fetch and lookup
  // ---------------------------------------------------------------------------
  // A completion reads its tracker's row in the cycle it arrives, by the tag
  // on the wire, and only when the tracker is live and not yet answered, so
  // that a stream of late answers does not hold the timeout engine up. The
  // tracker's state goes to the lookup in flops. Until the lookup the engine
  // of the class leaves the tracker alone. A live write tracker cannot be
  // taken in that time, so only the lookup of an earlier completion of the
  // same write tag, in the fetch cycle, can change what the lookup sees
  // (fetch_freed).
  assign fetch_write = cmp_track_fetch_tag[LINK_TAG_W-1];
  assign fetch_index = cmp_track_fetch_tag[TRACKER_W-1:0];
  assign fetch_live = fetch_write ? !write_free_q[fetch_index] : !read_free_q[fetch_index];
  assign fetch_answered = fetch_write ? write_age_q[fetch_index] == AGE_ANSWERED
      : read_age_q[fetch_index] == AGE_ANSWERED;
  assign fetch_freed = lookup_release && lookup_write
      && cmp_track_lookup_tag == cmp_track_fetch_tag;
  assign fetch_read_table = cmp_track_fetch_valid && !fetch_write && fetch_live && !fetch_answered;
  assign fetch_write_table = cmp_track_fetch_valid && fetch_write && fetch_live && !fetch_answered;

  // The table flags say which table the fetch read and last one cycle. The
  // rest holds until the next fetch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_q <= '0;
    end else begin
      fetched_q.read_table  <= fetch_read_table;
      fetched_q.write_table <= fetch_write_table;
      if (cmp_track_fetch_valid) begin
        fetched_q.live     <= fetch_live && !fetch_freed;
        fetched_q.answered <= fetch_answered;
        fetched_q.index    <= fetch_index;
      end
    end
  end

  assign lookup_write = cmp_track_lookup_tag[LINK_TAG_W-1];
  assign lookup_index = cmp_track_lookup_tag[TRACKER_W-1:0];
  assign track_cmp_lookup_live = fetched_q.live;
  assign track_cmp_lookup_answered = fetched_q.answered;

  // Every answer to a live tracker frees it, a late one included. A read
  // tracker is freed by its fetch, in the arrival cycle, so a read can take
  // it in the next cycle while the lookup still answers from the fetched row
  // and flags. A write tracker is freed by its lookup, because its line key
  // holds the same-line check until then and the lookup tells the fences
  // whether the write failed.
  assign lookup_release = cmp_track_lookup_valid && fetched_q.live;
  assign fetch_read_release = cmp_track_fetch_valid && !fetch_write && fetch_live;

  always_comb begin
    read_release  = '0;
    write_release = '0;
    if (fetch_read_release) begin
      read_release[fetch_index] = 1'b1;
    end
    if (lookup_release && lookup_write) begin
      write_release[lookup_index] = 1'b1;
    end
  end

  assign track_issue_write_release = write_release;

  // ---------------------------------------------------------------------------
  // Timeout engine
  // ---------------------------------------------------------------------------
  // Each engine answers one expired tracker of its class per cycle, in cycles
  // in which no completion of that class reads its table. Expired trackers
  // are grouped by age, and the engine takes the oldest group. Within a
  // group the order does not matter, since its trackers entered within one
  // tick of each other.
  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_expired
    assign read_expired[tracker]  = !read_free_q[tracker] && age_expired(read_age_q[tracker]);
    assign write_expired[tracker] = !write_free_q[tracker] && age_expired(write_age_q[tracker]);
    for (genvar level = 0; level < OVERDUE_LEVELS; level++) begin : g_level
      assign read_at_level[level][tracker] = !read_free_q[tracker]
          && read_age_q[tracker] == AGE_EXPIRED + age_t'(level);
      assign write_at_level[level][tracker] = !write_free_q[tracker]
          && write_age_q[tracker] == AGE_EXPIRED + age_t'(level);
    end
  end

  always_comb begin
    read_oldest  = read_at_level[0];
    read_level   = AGE_EXPIRED;
    write_oldest = write_at_level[0];
    write_level  = AGE_EXPIRED;
    for (int level = 1; level < OVERDUE_LEVELS; level++) begin
      if (read_at_level[level] != '0) begin
        read_oldest = read_at_level[level];
        read_level  = AGE_EXPIRED + age_t'(level);
      end
      if (write_at_level[level] != '0) begin
        write_oldest = write_at_level[level];
        write_level  = AGE_EXPIRED + age_t'(level);
      end
    end
  end

  bth_ffs #(
      .N(TRACKERS)
  ) u_read_expired_ffs (
      .vector(read_oldest),
      .index (read_expired_index),
      .found (read_expired_found)
  );

  bth_ffs #(
      .N(TRACKERS)
  ) u_write_expired_ffs (
      .vector(write_oldest),
      .index (write_expired_index),
      .found (write_expired_found)
  );

  // A live write tracker under lookup is answered by the lookup, so the write
  // engine waits a cycle when it picks it. A read tracker is already free by
  // its lookup, so the read compare never matches a pick the engine could
  // answer. The pick is compared rather than masked out of the search, which
  // keeps the high fan-out of a decoded tag off the search.
  assign read_pick_looked_up = fetched_q.read_table && read_expired_index == fetched_q.index;
  assign write_pick_looked_up = fetched_q.write_table && write_expired_index == fetched_q.index;

  // Unsent requests. An engine answer reaches its path a cycle after the
  // engine goes, so an unsent request meets it there and waits. When that
  // request is at least as old as the engine's group, the engine sits out
  // this cycle and the request takes the path in the next. The write path
  // counts a write completion under lookup as taken, which is the case
  // unless it answers a far atomic.
  assign fill_slot_taken = read_timeout_valid_q || (write_timeout_valid_q && write_timeout_fill_q);
  assign ack_slot_taken = (write_timeout_valid_q && !write_timeout_fill_q) || fetched_q.write_table;
  assign discard_waits = issue_track_discard_valid && fill_slot_taken;
  assign write_discard_waits = issue_track_write_discard_valid && ack_slot_taken;
  assign read_engine_yields = discard_waits
      && issue_track_discard_elapsed >= stamp_t'(read_level);
  assign write_fill_yields = discard_waits
      && issue_track_discard_elapsed >= stamp_t'(write_level);
  assign write_ack_yields = write_discard_waits
      && issue_track_write_discard_elapsed >= stamp_t'(write_level);

  // A far atomic is answered as a fill, like a read, so when both engines
  // want the fill path the older group goes, and equal groups take turns
  assign write_fill_older = write_level > read_level;
  assign read_fill_older = read_level > write_level;
  assign write_engine_atomic = write_atomic_q[write_expired_index];
  assign write_engine_fill = !fetch_write_table && !write_pick_looked_up && write_expired_found
      && write_engine_atomic && cmp_track_read_timeout_ready && !write_fill_yields;
  assign read_engine_wants = !fetch_read_table && !read_pick_looked_up
      && cmp_track_read_timeout_ready && read_expired_found && !read_engine_yields;
  assign read_engine_go = read_engine_wants && !(write_engine_fill
      && (write_fill_older || (!read_fill_older && prefer_write_fill_q)));
  assign write_engine_go = !fetch_write_table && !write_pick_looked_up && write_expired_found
      && (write_engine_atomic ? write_engine_fill && !read_engine_go : !write_ack_yields);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_write_fill_q <= 1'b0;
    end else if (read_engine_wants && write_engine_fill && !write_fill_older && !read_fill_older) begin
      prefer_write_fill_q <= read_engine_go;
    end
  end

  // Completions in every cycle would starve an engine or an unsent write, so
  // the answer side holds back completion credits while that happens
  assign track_cmp_timeout_starved = (fetch_read_table && read_expired_found)
      || (fetch_write_table && (write_expired_found || issue_track_write_discard_valid));

  always_comb begin
    read_answered  = '0;
    write_answered = '0;
    if (read_engine_go) begin
      read_answered[read_expired_index] = 1'b1;
    end
    if (write_engine_go) begin
      write_answered[write_expired_index] = 1'b1;
    end
  end

  // A write answered with anything but ACK, or timed out
  always_comb begin
    track_issue_write_failed = write_answered;
    if (lookup_release && lookup_write && !cmp_track_lookup_ack) begin
      track_issue_write_failed[lookup_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_timeout_valid_q  <= 1'b0;
      write_timeout_valid_q <= 1'b0;
      write_timeout_fill_q  <= 1'b0;
    end else begin
      read_timeout_valid_q  <= read_engine_go;
      write_timeout_valid_q <= write_engine_go;
      write_timeout_fill_q  <= write_engine_go && write_engine_atomic;
    end
  end

  assign track_cmp_read_timeout_valid  = read_timeout_valid_q;
  assign track_cmp_write_timeout_valid = write_timeout_valid_q;

  // ---------------------------------------------------------------------------
  // Tracker state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_free_q <= '1;
    end else begin
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        if (issue_track_read_alloc && track_issue_read_index == TRACKER_W'(tracker)) begin
          read_free_q[tracker] <= 1'b0;
        end else if (read_release[tracker]) begin
          read_free_q[tracker] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_free_q <= '1;
    end else begin
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        if (issue_track_write_alloc && track_issue_write_index == TRACKER_W'(tracker)) begin
          write_free_q[tracker] <= 1'b0;
        end else if (write_release[tracker]) begin
          write_free_q[tracker] <= 1'b1;
        end
      end
    end
  end

  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_tracker
    logic read_alloc_here;
    logic write_alloc_here;

    assign read_alloc_here = issue_track_read_alloc
        && track_issue_read_index == TRACKER_W'(tracker);
    assign write_alloc_here = issue_track_write_alloc
        && track_issue_write_index == TRACKER_W'(tracker);

    // Ages
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_age_q[tracker] <= AGE_NEW;
      end else if (read_alloc_here) begin
        read_age_q[tracker] <= issue_track_read_age;
      end else if (read_answered[tracker]) begin
        read_age_q[tracker] <= AGE_ANSWERED;
      end else if (tick && !read_free_q[tracker]) begin
        read_age_q[tracker] <= tracker_age_advance(read_age_q[tracker], 1'b1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_age_q[tracker] <= AGE_NEW;
      end else if (write_alloc_here) begin
        write_age_q[tracker] <= issue_track_write_age;
      end else if (write_answered[tracker]) begin
        write_age_q[tracker] <= AGE_ANSWERED;
      end else if (tick && !write_free_q[tracker]) begin
        write_age_q[tracker] <= tracker_age_advance(write_age_q[tracker], 1'b1);
      end
    end

    // Compare key and kind, qualified by the free bit, so they need no reset
    always_ff @(posedge clk) begin
      if (write_alloc_here) begin
        write_key_q[tracker]    <= issue_track_write_key;
        write_atomic_q[tracker] <= issue_track_write_entry.atomic;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Same-line compare
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_head
    for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_compare
      assign track_issue_head_match[slice][tracker] = !write_free_q[tracker]
          && write_key_q[tracker] == issue_track_head_key[slice];
    end
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  assign read_table_read = fetch_read_table || read_engine_go;
  assign read_table_address = fetch_read_table ? fetch_index : read_expired_index;
  assign write_table_read = fetch_write_table || write_engine_go;
  assign write_table_address = fetch_write_table ? fetch_index : write_expired_index;

  bth_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(READ_ENTRY_W)
  ) u_read_table (
      .clk          (clk),
      .read_enable  (read_table_read),
      .read_address (read_table_address),
      .read_data    (read_table_data),
      .write_enable (issue_track_read_alloc),
      .write_address(track_issue_read_index),
      .write_data   (issue_track_read_entry),
      .write_mask   ({READ_ENTRY_W{1'b1}})
  );

  bth_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(WRITE_ENTRY_W)
  ) u_write_table (
      .clk          (clk),
      .read_enable  (write_table_read),
      .read_address (write_table_address),
      .read_data    (write_table_data),
      .write_enable (issue_track_write_alloc),
      .write_address(track_issue_write_index),
      .write_data   (issue_track_write_entry),
      .write_mask   ({WRITE_ENTRY_W{1'b1}})
  );

  always_comb begin
    write_table_info           = '0;
    write_table_info.kind      = write_table_data.atomic ? LREQ_ATOMIC : LREQ_WRITE;
    write_table_info.acct      = write_table_data.acct;
    write_table_info.slice     = write_table_data.slice;
    write_table_info.mshr      = write_table_data.mshr;
    write_table_info.ctx       = write_table_data.ctx;
    write_table_info.line_addr = write_table_data.line_addr;
    read_table_info            = '0;
    read_table_info.kind       = LREQ_READ;
    read_table_info.slice      = read_table_data.slice;
    read_table_info.mshr       = read_table_data.mshr;
    read_table_info.ctx        = read_table_data.ctx;
    read_table_info.line_addr  = read_table_data.line_addr;
  end

  // A fetch and the engine of the other class may read in one cycle, so the
  // lookup's class picks the table that answers it
  assign track_cmp_lookup_info = lookup_write ? write_table_info : read_table_info;
  assign track_cmp_read_timeout_info = read_table_info;
  assign track_cmp_write_timeout_info = write_table_info;

endmodule
