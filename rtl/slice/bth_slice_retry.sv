// Retry queue of one slice. The entries sit in a RAM FIFO, and a flop ring
// beside it holds the MSHR release each entry waits for, in the same order.
// Every release is matched against the whole ring, so an entry learns of the
// release of its own fill, and whether that fill failed, however long it
// waits. The queue has one slot more than the pipeline ever fills, so a
// waiting head can always go to the back, also with every entry waiting. An
// entry that waits for a free MSHR counts the releases it sees, and after
// STARVE_FREES of them it starves, and so does every waiting entry ahead of
// it. A starved entry no longer goes to the back, and the slice keeps a free
// MSHR for each starved entry.
module bth_slice_retry
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter  int unsigned SLOTS        = RETRY_SLOTS,
    parameter  int unsigned STARVE_FREES = RETRY_STARVE_FREES,
    localparam int unsigned SLOT_W       = $clog2(SLOTS),
    localparam int unsigned COUNT_W      = $clog2(SLOTS + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Commit stage
    input  logic                             push_valid,
    input  retry_entry_t                     push_entry,
    input  retry_wait_t                      push_wait,
    // Head
    output logic                             pop_valid,
    output retry_entry_t                     pop_entry,
    output retry_wait_t                      pop_wait,
    input  logic                             pop_ready,
    input  logic                             rotate,
    output logic                             push_room,
    output logic         [      COUNT_W-1:0] count,
    output logic         [      COUNT_W-1:0] starved_count,
    // MSHR releases
    input  logic                             release_valid,
    input  mshr_id_t                         release_index,
    input  logic                             release_failed
);

  retry_wait_t [ SLOTS-1:0] wait_q;
  logic        [SLOT_W-1:0] head_q;
  logic        [SLOT_W-1:0] tail_q;

  logic                            fifo_push_valid;
  retry_entry_t                    fifo_push_entry;
  logic                            push_fire;
  logic                            pop_fire;
  retry_wait_t                     wait_in;
  logic                            fifo_full;
  logic                            fifo_empty;
  logic         [ SLOTS-1:0]       from_head;
  retry_wait_t  [ SLOTS-1:0]       wait_next;

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + SLOT_W'(1);
  endfunction

  // An entry waiting on the MSHR released this cycle takes its fill status,
  // and one waiting for any free MSHR counts the release
  function automatic retry_wait_t heard(retry_wait_t entry, logic valid, mshr_id_t index,
                                        logic failed);
    retry_wait_t result;
    result = entry;
    if (valid && entry.wait_release && !entry.released && entry.release_index == index) begin
      result.released = 1'b1;
      result.failed   = failed;
    end
    if (valid && entry.wait_mshr && !entry.starved) begin
      result.frees   = entry.frees + RETRY_FREES_W'(1);
      result.starved = entry.frees == RETRY_FREES_W'(STARVE_FREES - 1);
    end
    return result;
  endfunction

  // A rotating head is pushed back with its wait state and count
  assign fifo_push_valid = push_valid || rotate;
  assign fifo_push_entry = push_valid ? push_entry : pop_entry;

  always_comb begin
    retry_wait_t pushed;
    pushed = pop_wait;
    if (push_valid) begin
      pushed = push_wait;
      pushed.wait_mshr = push_entry.wait_mshr;
      pushed.frees = '0;
      pushed.starved = 1'b0;
    end
    wait_in = heard(pushed, release_valid, release_index, release_failed);
  end

  bth_fifo #(
      .WIDTH        ($bits(retry_entry_t)),
      .DEPTH        (SLOTS),
      .FLOP_MAX_BITS(0)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push_valid),
      .push_ready(push_room),
      .push_data (fifo_push_entry),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_entry),
      .count     (count),
      .full      (fifo_full),
      .empty     (fifo_empty)
  );

  logic unused_fifo_flags;
  assign unused_fifo_flags = ^{fifo_full, fifo_empty};

  assign push_fire = fifo_push_valid && push_room;
  assign pop_fire = pop_valid && pop_ready;

  // Wait ring, in step with the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (push_fire) begin
        tail_q <= next_slot(tail_q);
      end
      if (pop_fire) begin
        head_q <= next_slot(head_q);
      end
    end
  end

  // Entries starve in queue order, so that the MSHRs kept for a starved
  // entry are never taken by an entry ahead of it that starves later. Slot
  // other is behind slot when the head stands in the part of the ring that
  // reaches slot first, which needs only the compare of the head with each
  // slot number. The current head serves for next cycle's order as well,
  // because a popped head's slot is emptied and a rotated head is written
  // at the tail, and it keeps the grant off this path.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      from_head[slot] = head_q <= SLOT_W'(slot);
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (push_fire && tail_q == SLOT_W'(slot)) begin
        wait_next[slot] = wait_in;
      end else if (pop_fire && head_q == SLOT_W'(slot)) begin
        wait_next[slot] = '0;
      end else begin
        wait_next[slot] = heard(wait_q[slot], release_valid, release_index, release_failed);
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        if (other != slot && wait_next[other].starved && wait_next[slot].wait_mshr
            && ((other > slot) ? (from_head[slot] || !from_head[other])
                               : (from_head[slot] && !from_head[other]))) begin
          wait_next[slot].starved = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_next;
    end
  end

  // The ring is not a power of two long, so the head is picked by compare
  always_comb begin
    pop_wait = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (head_q == SLOT_W'(slot)) begin
        pop_wait = wait_q[slot];
      end
    end
  end

  // Starved entries. Slots are cleared when popped, so only queued entries
  // count.
  always_comb begin
    starved_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      starved_count = starved_count + COUNT_W'(wait_q[slot].starved);
    end
  end

endmodule
