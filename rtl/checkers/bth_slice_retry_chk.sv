// Retry queue rules: a push is never refused, the pipeline never fills the
// spare slot, a rotation pops the head it pushes, and the wait ring stays in
// step with the FIFO. Also measures how long a retry waits for a free MSHR.
module bth_slice_retry_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           push_valid,
    input logic                           pop_valid,
    input logic                           pop_ready,
    input logic                           rotate,
    input logic                           push_room,
    input logic       [RETRY_COUNT_W-1:0] count,
    input logic       [ RETRY_SLOT_W-1:0] head_q,
    input logic       [ RETRY_SLOT_W-1:0] tail_q,
    input logic                           push_wait_mshr,
    input logic                           commit_step,
    input logic                           commit_phase,
    input slice_op_e                      commit_kind,
    input requester_t                     commit_requester,
    input logic                           commit_alloc,
    input logic                           release_valid
);

  logic                  checks_off;
  logic [RETRY_SLOT_W:0] ring_count;

  assign checks_off = !rst_n;
  assign ring_count = (tail_q >= head_q) ? (RETRY_SLOT_W + 1)'(tail_q - head_q)
      : (RETRY_SLOT_W + 1)'(tail_q) + (RETRY_SLOT_W + 1)'(RETRY_SLOTS) - (RETRY_SLOT_W + 1)'(head_q);

  a_push_taken :
  assert property (@(posedge clk) disable iff (checks_off) (push_valid || rotate) |-> push_room)
  else $error("retry push refused with %0d entries", count);

  a_spare_slot :
  assert property (@(posedge clk) disable iff (checks_off) count <= RETRY_COUNT_W'(RETRY_DEPTH))
  else $error("retry queue holds %0d entries, over %0d", count, RETRY_DEPTH);

  a_rotate_pops :
  assert property (@(posedge clk) disable iff (checks_off)
      rotate |-> pop_valid && pop_ready && !push_valid)
  else $error("retry rotation without popping its head, or beside a push");

  a_ring_in_step :
  assert property (@(posedge clk) disable iff (checks_off) ring_count == (RETRY_SLOT_W + 1)'(count))
  else $error("retry wait ring holds %0d entries, the FIFO %0d", ring_count, count);

  // Wait for a free MSHR, measured at the commit stage
  // A request's wait opens when its operation is pushed to wait for a free
  // MSHR, and stays open while it comes back for the same reason. It closes
  // when the request's operation commits without waiting for an MSHR again,
  // whether it took an MSHR or found the line in another state. The requester
  // names one request while it is outstanding, so it keys the wait.
  localparam int unsigned REQUESTERS = 1 << $bits(requester_t);

  logic                                 first_step;
  logic                                 commit_request;
  logic                                 wait_again;
  logic                                 wait_open;
  logic                                 wait_close;
  logic        [$bits(requester_t)-1:0] commit_key;
  logic        [        REQUESTERS-1:0] waiting_q;
  logic        [        REQUESTERS-1:0] freed_q;
  int unsigned                          start_cycle_q           [REQUESTERS];
  int unsigned                          start_frees_q           [REQUESTERS];
  int unsigned                          first_free_q            [REQUESTERS];
  int unsigned                          overtaken_q             [REQUESTERS];
  // The figures run across resets of the slice, so they start from their
  // declarations and no reset clears them
  /* verilator lint_off PROCASSINIT */
  int unsigned                          cycle_q = 0;
  int unsigned                          frees_q = 0;
  int unsigned                          waits_q = 0;
  int unsigned                          allocated_q = 0;
  int unsigned                          max_cycles_q = 0;
  int unsigned                          max_cycles_end_q = 0;
  int unsigned                          max_frees_q = 0;
  int unsigned                          max_frees_end_q = 0;
  int unsigned                          max_overtaken_q = 0;
  int unsigned                          max_overtaken_end_q = 0;
  int unsigned                          max_wait_q = 0;
  /* verilator lint_on PROCASSINIT */

  assign first_step = commit_step && !commit_phase;
  assign commit_request = first_step && (commit_kind == OP_LOAD || commit_kind == OP_SYS_LOAD
      || commit_kind == OP_ATOMIC || commit_kind == OP_SYS_ATOMIC);
  assign commit_key = commit_requester;
  assign wait_again = push_valid && push_wait_mshr;
  assign wait_open = commit_request && wait_again && !waiting_q[commit_key];
  assign wait_close = commit_request && !wait_again && waiting_q[commit_key];

  always_ff @(posedge clk) begin
    cycle_q <= cycle_q + 1;
    if (release_valid) begin
      frees_q <= frees_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      freed_q   <= '0;
    end else begin
      // First free of each open wait
      if (release_valid) begin
        for (int key = 0; key < REQUESTERS; key++) begin
          if (waiting_q[key] && !freed_q[key]) begin
            freed_q[key]      <= 1'b1;
            first_free_q[key] <= cycle_q;
          end
        end
      end

      // An MSHR taken by an operation that began to wait later, or never
      // waited, overtakes every open wait
      if (commit_request && commit_alloc) begin
        for (int key = 0; key < REQUESTERS; key++) begin
          if (waiting_q[key] && key != int'(commit_key) && (!waiting_q[commit_key]
              || start_cycle_q[commit_key] > start_cycle_q[key])) begin
            overtaken_q[key] <= overtaken_q[key] + 1;
          end
        end
      end

      if (wait_open) begin
        waiting_q[commit_key]     <= 1'b1;
        freed_q[commit_key]       <= release_valid;
        start_cycle_q[commit_key] <= cycle_q;
        start_frees_q[commit_key] <= frees_q;
        first_free_q[commit_key]  <= cycle_q;
        overtaken_q[commit_key]   <= 0;
      end else if (wait_close) begin
        waiting_q[commit_key] <= 1'b0;
      end
    end
  end

  // Figures of each closed wait. Frees are counted from the push up to the
  // cycle before the commit, the first one included, so a request that took
  // the first freed MSHR counts 1.
  always_ff @(posedge clk) begin
    if (rst_n && wait_close) begin
      automatic int unsigned frees = freed_q[commit_key] ? frees_q - start_frees_q[commit_key] : 0;
      automatic int unsigned cycles = freed_q[commit_key] ? cycle_q - first_free_q[commit_key] : 0;
      automatic int unsigned overtaken = overtaken_q[commit_key];
      automatic int unsigned wait_cycles = cycle_q - start_cycle_q[commit_key];
      waits_q <= waits_q + 1;
      if (commit_alloc) begin
        allocated_q <= allocated_q + 1;
      end
      if (cycles > max_cycles_q) begin
        max_cycles_q     <= cycles;
        max_cycles_end_q <= cycle_q;
      end
      if (frees > max_frees_q) begin
        max_frees_q     <= frees;
        max_frees_end_q <= cycle_q;
      end
      if (overtaken > max_overtaken_q) begin
        max_overtaken_q     <= overtaken;
        max_overtaken_end_q <= cycle_q;
      end
      if (wait_cycles > max_wait_q) begin
        max_wait_q <= wait_cycles;
      end
    end
  end

  // One line for scripts: waits closed, those that took an MSHR, waits still
  // open, the largest cycles and frees from the first free on, the most
  // overtakes, each with the cycle its wait closed, and the longest wait from
  // the push
  final begin
    $write("retry_mshr_wait: %m waits=%0d allocated=%0d open=%0d", waits_q, allocated_q,
           $countones(waiting_q));
    $write(" max_cycles=%0d cycles_at=%0d max_frees=%0d frees_at=%0d", max_cycles_q,
           max_cycles_end_q, max_frees_q, max_frees_end_q);
    $display(" max_overtaken=%0d overtaken_at=%0d max_wait=%0d", max_overtaken_q,
             max_overtaken_end_q, max_wait_q);
  end

endmodule

bind bth_slice bth_slice_retry_chk u_bth_slice_retry_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .push_valid      (retry_push_valid),
    .pop_valid       (retry_pop_valid),
    .pop_ready       (retry_pop_ready),
    .rotate          (retry_rotate),
    .push_room       (retry_push_room),
    .count           (retry_count),
    .head_q          (u_retry.head_q),
    .tail_q          (u_retry.tail_q),
    .push_wait_mshr  (retry_push.wait_mshr),
    .commit_step     (commit_step_s3),
    .commit_phase    (commit_phase_s3),
    .commit_kind     (commit_cmd_s3.op.kind),
    .commit_requester(commit_cmd_s3.op.requester),
    .commit_alloc    (commit_alloc_s3),
    .release_valid   (release_valid)
);
