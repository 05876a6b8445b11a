// Retry queue rules: a push is never refused, the pipeline never fills the
// spare slot, a rotation pops the head it pushes, and the wait ring stays in
// step with the FIFO
module bth_slice_retry_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     push_valid,
    input logic                     pop_valid,
    input logic                     pop_ready,
    input logic                     rotate,
    input logic                     push_room,
    input logic [RETRY_COUNT_W-1:0] count,
    input logic [ RETRY_SLOT_W-1:0] head_q,
    input logic [ RETRY_SLOT_W-1:0] tail_q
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

endmodule

bind bth_slice_retry bth_slice_retry_chk u_bth_slice_retry_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .rotate    (rotate),
    .push_room (push_room),
    .count     (count),
    .head_q    (head_q),
    .tail_q    (tail_q)
);
