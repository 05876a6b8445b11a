// MSHR table of one slice. The set, way and state of every MSHR sit in flops
// so that the compare stage sees the pinned and pending ways of its set in
// the same cycle; line address, generation, waiting list and keep mask sit in
// a 1R1W payload RAM. It reports whether any MSHR is live, keeps free MSHRs
// for the retries that wait for one, and counts live device-scope MSHRs per
// generation to report the oldest one.
module bth_slice_mshr
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter  int unsigned ENTRIES = MSHRS,
    localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned FREE_W  = $clog2(ENTRIES + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  gen_t                           gen,
    // Compare-stage view of one set
    input  set_t                           lookup_set_s2,
    output logic      [          WAYS-1:0] lookup_pinned_s2,
    output logic      [          WAYS-1:0] lookup_pending_s2,
    output mshr_id_t  [          WAYS-1:0] lookup_index_s2,
    output logic                           free_found,
    input  logic                           take_release_enable,
    output logic                           take_found,
    output mshr_id_t                       take_index,
    // Reservation for the retries that wait for a free MSHR
    input  logic      [ RETRY_COUNT_W-1:0] reserve_starved,
    input  logic                           reserve_head_starved,
    input  logic                           reserve_claim,
    input  logic                           reserve_s1,
    input  logic                           reserve_s2,
    output logic                           reserve_take_found,
    output logic                           reserve_head_free,
    // Allocation, when the compare stage commits
    input  logic                           alloc_valid,
    input  mshr_id_t                       alloc_index,
    input  set_t                           alloc_set,
    input  way_t                           alloc_way,
    input  logic                           alloc_sys,
    input  logic                           alloc_framed,
    // Commit stage
    input  mshr_id_t                       count_index_s3,
    output logic      [WAITER_COUNT_W-1:0] count_s3,
    input  set_t                           commit_set_s3,
    input  way_t                           commit_way_s3,
    output logic                           commit_live_s3,
    input  logic                           commit_alloc_s3,
    input  logic                           commit_alloc_waiter_s3,
    input  logic                           commit_alloc_device_s3,
    input  logic                           commit_append_s3,
    input  mshr_id_t                       commit_index_s3,
    input  logic                           payload_write_enable,
    input  mshr_id_t                       payload_write_index,
    input  mshr_row_t                      payload_write_data,
    input  mshr_row_t                      payload_write_mask,
    // Fill engine
    input  mshr_id_t                       fill_index,
    output set_t                           fill_set,
    output way_t                           fill_way,
    output logic                           fill_sys,
    output logic                           fill_framed,
    output logic      [WAITER_COUNT_W-1:0] fill_count,
    input  logic                           payload_read_enable,
    input  mshr_id_t                       payload_read_index,
    output mshr_row_t                      payload_read_data,
    input  logic                           filled_valid,
    input  mshr_id_t                       filled_index,
    input  logic                           release_valid,
    input  mshr_id_t                       release_index,
    input  gen_t                           release_gen,
    input  logic                           release_failed,
    // Range-walk revisit
    input  mshr_id_t                       probe_index,
    output logic                           probe_valid,
    output set_t                           probe_set,
    output way_t                           probe_way,
    // Retry push
    output logic                           busy_s3,
    output logic                           failed_s3,
    // Status
    output logic                           stat_live,
    output gen_t                           stat_oldest_gen
);

  localparam int unsigned GEN_COUNT_W = MSHR_W + 1;

  logic     [ENTRIES-1:0]                     valid_q;
  logic     [ENTRIES-1:0]                     framed_q;
  logic     [ENTRIES-1:0]                     sys_q;
  logic     [ENTRIES-1:0]                     filled_q;
  logic     [ENTRIES-1:0]                     failed_q;
  set_t     [ENTRIES-1:0]                     set_q;
  way_t     [ENTRIES-1:0]                     way_q;
  logic     [ENTRIES-1:0][WAITER_COUNT_W-1:0] count_q;
  logic     [   GENS-1:0][   GEN_COUNT_W-1:0] gen_count_q;
  logic                                       stat_live_q;
  gen_t                                       stat_oldest_gen_q;
  localparam int unsigned RESERVE_W = ((FREE_W > RETRY_COUNT_W) ? FREE_W : RETRY_COUNT_W) + 2;

  logic     [ FREE_W-1:0]                     free_count_q;
  logic     [RESERVE_W-1:0]                   available;
  logic     [RESERVE_W-1:0]                   inflight_reserved;
  logic     [RESERVE_W-1:0]                   kept_for_others;
  logic     [RESERVE_W-1:0]                   kept_before_head;
  logic     [ENTRIES-1:0]                     set_match;
  logic     [ENTRY_W-1:0]                     free_entry;
  mshr_id_t                                   free_index;
  logic     [   GENS-1:0]                     gen_live;
  logic     [   GENS-1:0]                     gen_live_rotated;
  logic     [  GEN_W-1:0]                     oldest_offset;
  logic                                       oldest_found;
  logic                                       release_device;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      framed_q <= '0;
      sys_q    <= '0;
      filled_q <= '0;
      set_q    <= '0;
      way_q    <= '0;
    end else begin
      if (filled_valid) begin
        filled_q[filled_index] <= 1'b1;
      end
      if (release_valid) begin
        valid_q[release_index] <= 1'b0;
      end
      if (alloc_valid) begin
        valid_q[alloc_index]  <= 1'b1;
        framed_q[alloc_index] <= alloc_framed;
        sys_q[alloc_index]    <= alloc_sys;
        filled_q[alloc_index] <= 1'b0;
        set_q[alloc_index]    <= alloc_set;
        way_q[alloc_index]    <= alloc_way;
      end
    end
  end

  // Waiter counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (commit_alloc_s3) begin
      count_q[commit_index_s3] <= WAITER_COUNT_W'(commit_alloc_waiter_s3);
    end else if (commit_append_s3) begin
      count_q[commit_index_s3] <= count_q[commit_index_s3] + WAITER_COUNT_W'(1);
    end
  end

  assign count_s3 = count_q[count_index_s3];

  // The commit stage's MSHR still holds the frame the operation saw
  assign commit_live_s3 = valid_q[count_index_s3] && framed_q[count_index_s3]
      && set_q[count_index_s3] == commit_set_s3 && way_q[count_index_s3] == commit_way_s3;

  // Set view for the compare stage
  always_comb begin
    lookup_pinned_s2  = '0;
    lookup_pending_s2 = '0;
    lookup_index_s2   = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      set_match[entry] = valid_q[entry] && framed_q[entry] && (set_q[entry] == lookup_set_s2);
      for (int way = 0; way < WAYS; way++) begin
        if (set_match[entry] && way_q[entry] == way_t'(way)) begin
          lookup_pinned_s2[way]  = 1'b1;
          lookup_pending_s2[way] = lookup_pending_s2[way] || (!sys_q[entry] && !filled_q[entry]);
          lookup_index_s2[way]   = lookup_index_s2[way] | mshr_id_t'(entry);
        end
      end
    end
  end

  bth_ffs #(
      .N(ENTRIES)
  ) u_free_ffs (
      .vector(~valid_q),
      .index (free_entry),
      .found (free_found)
  );

  // Free MSHRs, without the one released in this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= FREE_W'(ENTRIES);
    end else if (release_valid && !alloc_valid) begin
      free_count_q <= free_count_q + FREE_W'(1);
    end else if (alloc_valid && !release_valid) begin
      free_count_q <= free_count_q - FREE_W'(1);
    end
  end

  // Reservation. Every retry that the arbiter grants from the waits for a
  // free MSHR is reserved, and a free MSHR is kept for each reserved retry
  // in flight and each starved retry in the queue. Other operations take an
  // MSHR only while more are free, counting the one released in this cycle
  // where the compare stage may take it. A starved head goes in when an MSHR
  // is left for it after the reserved retries in flight, and any other
  // waiting head only when one is left after the starved retries too. A
  // reserved retry therefore always finds an MSHR at the compare stage, and
  // the starved retries take them in queue order.
  assign available = RESERVE_W'(free_count_q) + RESERVE_W'(release_valid && take_release_enable);
  assign inflight_reserved = RESERVE_W'(reserve_s1) + RESERVE_W'(reserve_s2);
  assign kept_for_others = RESERVE_W'(reserve_starved) + RESERVE_W'(reserve_s1)
      + RESERVE_W'(reserve_claim && !reserve_head_starved);
  assign kept_before_head = inflight_reserved
      + (reserve_head_starved ? '0 : RESERVE_W'(reserve_starved));
  assign reserve_take_found = take_found && (reserve_s2 || available > kept_for_others);
  assign reserve_head_free = available > kept_before_head;

  // The compare stage may also take the MSHR that the fill engine releases in
  // this cycle. Its last fill write is ordered by the bank grant of that cycle
  // and the new owner's writes come later, so the allocation goes last above.
  assign free_index = mshr_id_t'(free_entry);
  assign take_found = free_found || (release_valid && take_release_enable);
  assign take_index = free_found ? free_index : release_index;

  // Fill engine and revisit probe views
  assign fill_set = set_q[fill_index];
  assign fill_way = way_q[fill_index];
  assign fill_sys = sys_q[fill_index];
  assign fill_framed = framed_q[fill_index];
  assign fill_count = count_q[fill_index];

  assign probe_valid = valid_q[probe_index] && framed_q[probe_index];
  assign probe_set = set_q[probe_index];
  assign probe_way = way_q[probe_index];
  // A retry entry is pushed after the compare stage saw its MSHR live. No
  // allocation can take that MSHR in between, so a released MSHR here was
  // released by the fill the entry waits for, and failed_q holds its status.
  assign busy_s3 = valid_q[count_index_s3];
  assign failed_s3 = failed_q[count_index_s3];

  // Fill status of each released MSHR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else if (release_valid) begin
      failed_q[release_index] <= release_failed;
    end
  end

  // Payload
  bth_ram_1r1w #(
      .DEPTH        (ENTRIES),
      .WIDTH        ($bits(mshr_row_t)),
      .FLOP_MAX_BITS(0)
  ) u_payload_ram (
      .clk          (clk),
      .read_enable  (payload_read_enable),
      .read_address (payload_read_index[ENTRY_W-1:0]),
      .read_data    (payload_read_data),
      .write_enable (payload_write_enable),
      .write_address(payload_write_index[ENTRY_W-1:0]),
      .write_data   (payload_write_data),
      .write_mask   (payload_write_mask)
  );

  // Live device MSHRs per generation
  assign release_device = release_valid && !sys_q[release_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_count_q <= '0;
    end else begin
      for (int index = 0; index < GENS; index++) begin
        logic up;
        logic down;
        up   = commit_alloc_s3 && commit_alloc_device_s3 && (gen == gen_t'(index));
        down = release_device && (release_gen == gen_t'(index));
        if (up && !down) begin
          gen_count_q[index] <= gen_count_q[index] + GEN_COUNT_W'(1);
        end else if (down && !up) begin
          gen_count_q[index] <= gen_count_q[index] - GEN_COUNT_W'(1);
        end
      end
    end
  end

  // Oldest live generation: the first live one after the current, going round.
  // System-scope MSHRs are left out because they never write a frame. With
  // only those live we report the current generation, which never holds back
  // a bump.
  always_comb begin
    for (int index = 0; index < GENS; index++) begin
      gen_live[index] = gen_count_q[index] != '0;
    end
    for (int index = 0; index < GENS; index++) begin
      gen_live_rotated[index] = gen_live[GEN_W'(gen+GEN_W'(1)+GEN_W'(index))];
    end
  end

  bth_ffs #(
      .N(GENS)
  ) u_oldest_ffs (
      .vector(gen_live_rotated),
      .index (oldest_offset),
      .found (oldest_found)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_live_q       <= 1'b0;
      stat_oldest_gen_q <= '0;
    end else begin
      stat_live_q       <= valid_q != '0;
      stat_oldest_gen_q <= oldest_found ? gen + GEN_W'(1) + oldest_offset : gen;
    end
  end

  assign stat_live = stat_live_q;
  assign stat_oldest_gen = stat_oldest_gen_q;

endmodule
