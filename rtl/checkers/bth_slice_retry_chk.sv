// Retry queue rules: a push is never refused, the pipeline never fills the
// spare slot, a rotation pops the head it pushes, and the wait ring stays in
// step with the FIFO. Also the bound of a retry's wait for a free MSHR.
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
    input logic                           pop_wait_mshr,
    input logic                           release_valid,
    input logic                           take_release,
    input logic                           alloc_valid,
    input logic                           grant_reserved,
    input logic                           reserved_s1,
    input logic                           reserved_s2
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

  // Wait for a free MSHR
  // A model of the queue order, kept from the handshakes alone, follows each
  // entry that waits for a free MSHR: the releases it sees, its starvation
  // after RETRY_STARVE_FREES of them or with a waiting entry behind it, and
  // whether enough MSHRs are free for it. Those are one for each reserved
  // retry in flight, one for each entry ahead of it that waits for one, and
  // its own, counting a release of the same cycle that the compare stage may
  // take (one it may not take counts from the next cycle). When it starves,
  // an entry is owed that many MSHRs. Checked: once it has seen that many
  // releases since it starved, and so within FREE_BOUND releases of its
  // push, enough MSHRs are free for it in every cycle until it is granted,
  // and a reserved retry finds a free MSHR at the compare stage.
  localparam int unsigned FREE_BOUND = RETRY_STARVE_FREES + RETRY_DEPTH;

  typedef struct packed {
    logic        wait_mshr;
    logic        starved;
    logic        kept;
    int unsigned frees;
    int unsigned owed;
    int unsigned owed_frees;
    int unsigned start_cycle;
    int unsigned kept_cycle;
  } entry_model_t;

  entry_model_t [RETRY_SLOTS-1:0] model_q;
  entry_model_t [RETRY_SLOTS-1:0] model_next;
  int unsigned                    model_count_q;
  int unsigned                    model_count_next;
  int unsigned                    free_q;
  int unsigned                    available;
  int unsigned                    inflight;
  logic                           push_fire;
  logic                           release_taken;
  logic                           release_held_q;
  logic                           pop_fire;
  logic                           waiter_granted;
  entry_model_t                   granted;
  logic                           reserved_short;
  logic                           owed_over;
  logic                           frees_over;
  // The figures run across resets of the slice, so they start from their
  // declarations and no reset clears them
  /* verilator lint_off PROCASSINIT */
  int unsigned                    cycle_q = 0;
  int unsigned                    waits_q = 0;
  int unsigned                    starved_waits_q = 0;
  int unsigned                    max_frees_q = 0;
  int unsigned                    max_owed_q = 0;
  int unsigned                    max_kept_cycles_q = 0;
  int unsigned                    max_wait_q = 0;
  /* verilator lint_on PROCASSINIT */

  assign push_fire = push_valid && push_room;
  assign pop_fire = pop_valid && pop_ready;
  assign available = free_q + (release_taken ? 1 : 0);
  assign release_taken = release_valid && take_release;
  assign inflight = (reserved_s1 ? 1 : 0) + (reserved_s2 ? 1 : 0);
  assign waiter_granted = pop_fire && !rotate && model_count_q != 0 && model_q[0].wait_mshr;
  assign granted = model_q[0];

  logic unused_granted_flag;
  assign unused_granted_flag = granted.wait_mshr;

  // Checks on the queue as it stands, and its order after this cycle
  always_comb begin
    int unsigned waiters_ahead;
    int unsigned size;
    logic covered;
    logic starved_behind;
    entry_model_t marked [RETRY_SLOTS];
    reserved_short = reserved_s2 && available == 0;
    covered = 1'b0;
    model_next = '0;
    owed_over = 1'b0;
    frees_over = 1'b0;

    // MSHRs free for each starved entry, with this cycle's release
    waiters_ahead = 0;
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      marked[slot] = model_q[slot];
      if (slot < int'(model_count_q) && model_q[slot].wait_mshr) begin
        if (model_q[slot].starved) begin
          marked[slot].owed_frees = model_q[slot].owed_frees + (release_taken ? 1 : 0)
              + (release_held_q ? 1 : 0);
        end
        if (model_q[slot].starved && model_q[slot].owed == 0) begin
          marked[slot].owed = inflight + waiters_ahead + 1;
        end
        if (model_q[slot].starved) begin
          covered = available >= inflight + waiters_ahead + 1;
          if (covered && !model_q[slot].kept) begin
            marked[slot].kept = 1'b1;
            marked[slot].kept_cycle = cycle_q;
          end
          if (!covered && marked[slot].owed_frees >= marked[slot].owed) begin
            owed_over = 1'b1;
          end
          if (!covered && model_q[slot].frees + marked[slot].owed_frees >= FREE_BOUND) begin
            frees_over = 1'b1;
          end
        end
        waiters_ahead = waiters_ahead + 1;
      end
    end

    // Pop, rotation and push
    size = model_count_q;
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      model_next[slot] = marked[slot];
    end
    if (pop_fire && size != 0) begin
      for (int slot = 0; slot < RETRY_SLOTS - 1; slot++) begin
        model_next[slot] = marked[slot+1];
      end
      size = size - 1;
    end
    if (rotate && size < RETRY_SLOTS) begin
      model_next[size] = marked[0];
      size = size + 1;
    end else if (push_fire && size < RETRY_SLOTS) begin
      model_next[size] = '{push_wait_mshr, 1'b0, 1'b0, 0, 0, 0, cycle_q, 0};
      size = size + 1;
    end
    model_count_next = size;

    // Releases counted towards starvation, and every waiting entry ahead of
    // a starved one starves with it. In its first cycle starved an entry is
    // owed the MSHRs it then needs, as the checks above set.
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      if (slot < int'(size) && model_next[slot].wait_mshr && release_valid
          && !model_next[slot].starved) begin
        model_next[slot].frees = model_next[slot].frees + 1;
        model_next[slot].starved = model_next[slot].frees == RETRY_STARVE_FREES;
      end
    end
    starved_behind = 1'b0;
    for (int slot = RETRY_SLOTS - 1; slot >= 0; slot--) begin
      if (slot < int'(size) && model_next[slot].wait_mshr) begin
        model_next[slot].starved = model_next[slot].starved || starved_behind;
        starved_behind = model_next[slot].starved;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_held_q <= 1'b0;
      model_count_q <= 0;
      free_q <= MSHRS;
      model_q <= '0;
    end else begin
      release_held_q <= release_valid && !take_release;
      model_count_q <= model_count_next;
      model_q <= model_next;
      free_q <= free_q + (release_valid ? 1 : 0) - (alloc_valid ? 1 : 0);
    end
  end

  always_ff @(posedge clk) begin
    cycle_q <= cycle_q + 1;
    if (rst_n && push_fire && push_wait_mshr) begin
      waits_q <= waits_q + 1;
    end
    if (rst_n && waiter_granted) begin
      automatic int unsigned frees = granted.frees + granted.owed_frees + (release_valid ? 1 : 0);
      automatic int unsigned wait_cycles = cycle_q - granted.start_cycle;
      if (granted.starved) begin
        starved_waits_q <= starved_waits_q + 1;
      end
      if (frees > max_frees_q) begin
        max_frees_q <= frees;
      end
      if (granted.owed > max_owed_q) begin
        max_owed_q <= granted.owed;
      end
      if (granted.kept && cycle_q - granted.kept_cycle > max_kept_cycles_q) begin
        max_kept_cycles_q <= cycle_q - granted.kept_cycle;
      end
      if (wait_cycles > max_wait_q) begin
        max_wait_q <= wait_cycles;
      end
    end
  end

  a_model_in_step :
  assert property (@(posedge clk) disable iff (checks_off) model_count_q == int'(count))
  else $error("retry order model holds %0d entries, the queue %0d", model_count_q, count);

  a_reserved_from_waits :
  assert property (@(posedge clk) disable iff (checks_off)
      grant_reserved |-> waiter_granted && pop_wait_mshr)
  else $error("reserved retry granted that is not a queue head waiting for a free MSHR");

  a_reserved_finds_mshr :
  assert property (@(posedge clk) disable iff (checks_off) !reserved_short)
  else $error("reserved retry at the compare stage with no free MSHR");

  a_starved_release_bound :
  assert property (@(posedge clk) disable iff (checks_off) !owed_over)
  else $error("starved retry has no free MSHR after the releases it was owed");

  a_release_bound :
  assert property (@(posedge clk) disable iff (checks_off) !frees_over)
  else $error("retry has no free MSHR after %0d releases", FREE_BOUND);

  // One line for scripts: waits opened, those granted starved, the most
  // releases a wait saw until its grant, the most MSHRs a starved wait was
  // owed, the most cycles from the first cycle with enough free MSHRs to the
  // grant, and the longest wait from the push to the grant
  final begin
    $write("retry_mshr_wait: %m waits=%0d starved=%0d open=%0d", waits_q, starved_waits_q,
           model_count_q);
    $display(" max_frees=%0d max_owed=%0d max_kept_cycles=%0d max_wait=%0d", max_frees_q,
             max_owed_q, max_kept_cycles_q, max_wait_q);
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
    .pop_wait_mshr   (retry_pop_data.wait_mshr),
    .release_valid   (release_valid),
    .take_release    (u_mshr.take_release_enable),
    .alloc_valid     (mshr_alloc_valid),
    .grant_reserved  (arb_pipe_mshr_reserved),
    .reserved_s1     (pipe_reserved_s1),
    .reserved_s2     (pipe_reserved_s2)
);
