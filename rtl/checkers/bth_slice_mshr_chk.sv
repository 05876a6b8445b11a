// MSHR table rules: one MSHR per frame, allocation of free entries only, fills
// and releases of live entries only, waiting lists within bounds, and the
// free and generation counts in step with the live MSHRs
module bth_slice_mshr_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic     [MSHRS-1:0]                     valid,
    input logic     [MSHRS-1:0]                     framed,
    input logic     [MSHRS-1:0]                     sys,
    input set_t     [MSHRS-1:0]                     entry_set,
    input way_t     [MSHRS-1:0]                     entry_way,
    input logic     [MSHRS-1:0][WAITER_COUNT_W-1:0] count,
    input logic     [ GENS-1:0][          MSHR_W:0] gen_count,
    input set_t                                     lookup_set,
    input logic                                     alloc_valid,
    input mshr_id_t                                 alloc_index,
    input logic                                     commit_append,
    input mshr_id_t                                 commit_index,
    input logic                                     payload_read_enable,
    input mshr_id_t                                 payload_read_index,
    input logic                                     filled_valid,
    input mshr_id_t                                 filled_index,
    input logic                                     release_valid,
    input mshr_id_t                                 release_index,
    input logic     [                   MSHR_W:0] free_count
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  a_free_count :
  assert property (@(posedge clk) disable iff (checks_off)
      int'(free_count) == MSHRS - $countones(valid))
  else $error("free MSHR count %0d, %0d entries free", free_count, MSHRS - $countones(valid));

  logic        [WAYS-1:0] frame_taken;
  logic                   frame_shared;
  int unsigned            live_device;
  int unsigned            counted;

  // Frames of the looked-up set, each held by at most one MSHR
  always_comb begin
    frame_taken  = '0;
    frame_shared = 1'b0;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (valid[entry] && framed[entry] && entry_set[entry] == lookup_set) begin
        if (frame_taken[entry_way[entry]]) begin
          frame_shared = 1'b1;
        end
        frame_taken[entry_way[entry]] = 1'b1;
      end
    end
  end

  always_comb begin
    live_device = 0;
    counted = 0;
    for (int entry = 0; entry < MSHRS; entry++) begin
      live_device = live_device + 32'(valid[entry] && !sys[entry]);
    end
    for (int index = 0; index < GENS; index++) begin
      counted = counted + 32'(gen_count[index]);
    end
  end

  a_one_mshr_per_frame :
  assert property (@(posedge clk) disable iff (checks_off) !frame_shared)
  else $error("two MSHRs hold one frame of set %0d", lookup_set);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (checks_off)
      alloc_valid |-> !valid[alloc_index] || (release_valid && release_index == alloc_index))
  else $error("MSHR %0d allocated while live", alloc_index);

  a_append_live :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_append |-> valid[commit_index] && count[commit_index] < WAITER_COUNT_W'(WAITERS))
  else $error("waiter appended to MSHR %0d, dead or full", commit_index);

  a_fill_live :
  assert property (@(posedge clk) disable iff (checks_off)
      payload_read_enable |-> valid[payload_read_index])
  else $error("fill for MSHR %0d, which is not live", payload_read_index);

  a_filled_live :
  assert property (@(posedge clk) disable iff (checks_off) filled_valid |-> valid[filled_index])
  else $error("MSHR %0d filled while not live", filled_index);

  a_release_live :
  assert property (@(posedge clk) disable iff (checks_off) release_valid |-> valid[release_index])
  else $error("MSHR %0d released twice", release_index);

  // A device MSHR is counted from its commit step, one cycle or more after
  // its allocation, and the commit stage holds one operation
  a_generation_count :
  assert property (@(posedge clk) disable iff (checks_off)
      counted <= live_device && live_device <= counted + 1)
  else $error("%0d live device MSHRs but %0d counted by generation", live_device, counted);


  // Cover points, MSHR occupancy and merges
  logic waiters_full;

  always_comb begin
    waiters_full = 1'b0;
    for (int i = 0; i < MSHRS; i++)
    waiters_full |= valid[i] && count[i] == WAITER_COUNT_W'(WAITERS);
  end

  c_all_busy :
  cover property (@(posedge clk) disable iff (checks_off) &valid);
  c_secondary_merge :
  cover property (@(posedge clk) disable iff (checks_off) commit_append);
  c_waiters_full :
  cover property (@(posedge clk) disable iff (checks_off) waiters_full);
  c_system_miss :
  cover property (@(posedge clk) disable iff (checks_off) |(valid & sys));

endmodule

bind bth_slice_mshr bth_slice_mshr_chk u_bth_slice_mshr_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .valid              (valid_q),
    .framed             (framed_q),
    .sys                (sys_q),
    .entry_set          (set_q),
    .entry_way          (way_q),
    .count              (count_q),
    .gen_count          (gen_count_q),
    .lookup_set         (lookup_set_s2),
    .alloc_valid        (alloc_valid),
    .alloc_index        (alloc_index),
    .commit_append      (commit_append_s3),
    .commit_index       (commit_index_s3),
    .payload_read_enable(payload_read_enable),
    .payload_read_index (payload_read_index),
    .filled_valid       (filled_valid),
    .filled_index       (filled_index),
    .release_valid      (release_valid),
    .release_index      (release_index),
    .free_count         (free_count_q)
);
