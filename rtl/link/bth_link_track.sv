// Read and write trackers of one link. Free bitmaps, coarse ages and the
// write trackers' line hashes are flops; the requester of each tracker sits in
// a 1R1W table that is read once, when the tracker is answered. A completion
// frees its tracker in the cycle after it arrives, without waiting for the
// table, and a tracker that expires is answered by the timeout engine but
// stays held, with its hash, until its late answer arrives.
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
    input  line_hash_t                   issue_track_write_hash,
    input  write_entry_t                 issue_track_write_entry,
    output logic                         track_issue_write_free,
    output logic         [TRACKER_W-1:0] track_issue_write_index,

    // Same-line check of the slice queue heads
    input  line_hash_t                issue_track_head_hash    [NUM_SLICES],
    output logic       [TRACKERS-1:0] track_issue_head_match   [NUM_SLICES],
    output logic       [TRACKERS-1:0] track_issue_write_release,
    output logic       [TRACKERS-1:0] track_issue_write_failed,

    // Completion lookup, one stage after arrival
    input  logic                             cmp_track_lookup_valid,
    input  logic            [LINK_TAG_W-1:0] cmp_track_lookup_tag,
    input  logic                             cmp_track_lookup_ack,
    output logic                             track_cmp_lookup_live,
    output logic                             track_cmp_lookup_answered,
    output requester_info_t                  track_cmp_lookup_info,

    // Timeout answers
    input  logic            cmp_track_timeout_ready,
    output logic            track_cmp_timeout_valid,
    output requester_info_t track_cmp_timeout_info,
    output logic            track_cmp_timeout_starved
);

  localparam int READ_ENTRY_W = $bits(read_entry_t);
  localparam int WRITE_ENTRY_W = $bits(write_entry_t);

  // Tracker state
  logic            [ TRACKERS-1:0] read_free_q;
  logic            [ TRACKERS-1:0] write_free_q;
  age_t                            read_age_q                                   [TRACKERS];
  age_t                            write_age_q                                  [TRACKERS];
  line_hash_t                      write_hash_q                                 [TRACKERS];

  // Tick
  logic            [   TICK_W-1:0] tick_period_q;
  logic            [   TICK_W-1:0] tick_count_q;
  logic            [TIMEOUT_W-1:0] timeout_floor;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [TIMEOUT_W+3:0] timeout_scaled;  // low bits are the rounding
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            tick;

  // Lookup
  logic                            lookup_write;
  logic            [TRACKER_W-1:0] lookup_index;
  logic                            lookup_release;
  logic                            lookup_read_table;
  logic            [ TRACKERS-1:0] read_release;
  logic            [ TRACKERS-1:0] write_release;

  // Timeout engine
  logic            [ TRACKERS-1:0] read_expired;
  logic            [ TRACKERS-1:0] write_expired;
  logic            [TRACKER_W-1:0] read_expired_index;
  logic            [TRACKER_W-1:0] write_expired_index;
  logic                            read_expired_found;
  logic                            write_expired_found;
  logic                            engine_go;
  logic                            engine_write;
  logic            [TRACKER_W-1:0] engine_index;
  logic                            engine_prefer_read_q;
  logic                            timeout_valid_q;
  logic            [ TRACKERS-1:0] read_answered;
  logic            [ TRACKERS-1:0] write_answered;

  // Tables
  logic                            read_table_read;
  logic            [TRACKER_W-1:0] read_table_address;
  logic                            write_table_read;
  logic            [TRACKER_W-1:0] write_table_address;
  read_entry_t                     read_table_data;
  write_entry_t                    write_table_data;
  logic                            table_write_class_q;
  requester_info_t                 table_info;

  // ---------------------------------------------------------------------------
  // Age tick
  // ---------------------------------------------------------------------------
  // A request expires on the sixth tick after it enters, so the period is at
  // least a fifth of the timeout: 13/64 of it, rounded up, which keeps the
  // expiry within 1.22 timeouts plus six cycles.
  assign timeout_floor = (cfg_timeout < TIMEOUT_W'(TIMEOUT_MIN)) ? TIMEOUT_W'(TIMEOUT_MIN)
      : cfg_timeout;
  assign timeout_scaled = ((TIMEOUT_W + 4)'(timeout_floor) << 3)
      + ((TIMEOUT_W + 4)'(timeout_floor) << 2) + (TIMEOUT_W + 4)'(timeout_floor)
      + (TIMEOUT_W + 4)'(63);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_period_q <= TICK_W'(TIMEOUT_MIN * 13 / 64 + 1);
    end else begin
      tick_period_q <= timeout_scaled[TIMEOUT_W+3:6];
    end
  end

  assign tick = tick_count_q == '0;
  assign track_issue_tick = tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= TICK_W'(TIMEOUT_MIN * 13 / 64);
    end else begin
      tick_count_q <= tick ? tick_period_q - TICK_W'(1) : tick_count_q - TICK_W'(1);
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
  // Completion lookup
  // ---------------------------------------------------------------------------
  assign lookup_write = cmp_track_lookup_tag[LINK_TAG_W-1];
  assign lookup_index = cmp_track_lookup_tag[TRACKER_W-1:0];
  assign track_cmp_lookup_live = lookup_write ? !write_free_q[lookup_index]
      : !read_free_q[lookup_index];
  assign track_cmp_lookup_answered = lookup_write ? write_age_q[lookup_index] == AGE_ANSWERED
      : read_age_q[lookup_index] == AGE_ANSWERED;

  // Every answer to a live tracker frees it; only one not yet answered for
  // reads its table row
  assign lookup_release = cmp_track_lookup_valid && track_cmp_lookup_live;
  assign lookup_read_table = lookup_release && !track_cmp_lookup_answered;

  always_comb begin
    read_release  = '0;
    write_release = '0;
    if (lookup_release) begin
      if (lookup_write) begin
        write_release[lookup_index] = 1'b1;
      end else begin
        read_release[lookup_index] = 1'b1;
      end
    end
  end

  assign track_issue_write_release = write_release;

  // ---------------------------------------------------------------------------
  // Timeout engine
  // ---------------------------------------------------------------------------
  // It answers one expired tracker per cycle, in cycles with no completion
  // lookup, so that the table read port and the answer slot are free.
  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_expired
    assign read_expired[tracker]  = !read_free_q[tracker] && read_age_q[tracker] == AGE_EXPIRED;
    assign write_expired[tracker] = !write_free_q[tracker] && write_age_q[tracker] == AGE_EXPIRED;
  end

  bth_ffs #(
      .N(TRACKERS)
  ) u_read_expired_ffs (
      .vector(read_expired),
      .index (read_expired_index),
      .found (read_expired_found)
  );

  bth_ffs #(
      .N(TRACKERS)
  ) u_write_expired_ffs (
      .vector(write_expired),
      .index (write_expired_index),
      .found (write_expired_found)
  );

  assign engine_go = !cmp_track_lookup_valid && cmp_track_timeout_ready
      && (read_expired_found || write_expired_found);
  // Completions in every cycle would starve the engine, so the answer side
  // holds back completion credits while that happens
  assign track_cmp_timeout_starved = cmp_track_lookup_valid
      && (read_expired_found || write_expired_found);

  assign engine_write = write_expired_found && !(read_expired_found && engine_prefer_read_q);
  assign engine_index = engine_write ? write_expired_index : read_expired_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_prefer_read_q <= 1'b0;
    end else if (engine_go) begin
      engine_prefer_read_q <= engine_write;
    end
  end

  always_comb begin
    read_answered  = '0;
    write_answered = '0;
    if (engine_go) begin
      if (engine_write) begin
        write_answered[engine_index] = 1'b1;
      end else begin
        read_answered[engine_index] = 1'b1;
      end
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
      timeout_valid_q <= 1'b0;
    end else begin
      timeout_valid_q <= engine_go;
    end
  end

  assign track_cmp_timeout_valid = timeout_valid_q;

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
        read_age_q[tracker] <= age_advance(read_age_q[tracker], 1'b1);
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
        write_age_q[tracker] <= age_advance(write_age_q[tracker], 1'b1);
      end
    end

    // Compare hash, qualified by the free bit, so it needs no reset
    always_ff @(posedge clk) begin
      if (write_alloc_here) begin
        write_hash_q[tracker] <= issue_track_write_hash;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Same-line compare
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_head
    for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_compare
      assign track_issue_head_match[slice][tracker] = !write_free_q[tracker]
          && write_hash_q[tracker] == issue_track_head_hash[slice];
    end
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  assign read_table_read = (lookup_read_table && !lookup_write) || (engine_go && !engine_write);
  assign read_table_address = lookup_read_table ? lookup_index : engine_index;
  assign write_table_read = (lookup_read_table && lookup_write) || (engine_go && engine_write);
  assign write_table_address = lookup_read_table ? lookup_index : engine_index;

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

  // Lookups and the engine never read in the same cycle, so one class bit
  // tells which table answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_class_q <= 1'b0;
    end else if (read_table_read || write_table_read) begin
      table_write_class_q <= write_table_read;
    end
  end

  always_comb begin
    table_info = '0;
    if (table_write_class_q) begin
      table_info.kind      = write_table_data.atomic ? LREQ_ATOMIC : LREQ_WRITE;
      table_info.acct      = write_table_data.acct;
      table_info.slice     = write_table_data.slice;
      table_info.mshr      = write_table_data.mshr;
      table_info.ctx       = write_table_data.ctx;
      table_info.line_addr = write_table_data.line_addr;
    end else begin
      table_info.kind      = LREQ_READ;
      table_info.slice     = read_table_data.slice;
      table_info.mshr      = read_table_data.mshr;
      table_info.ctx       = read_table_data.ctx;
      table_info.line_addr = read_table_data.line_addr;
    end
  end

  assign track_cmp_lookup_info  = table_info;
  assign track_cmp_timeout_info = table_info;

endmodule
