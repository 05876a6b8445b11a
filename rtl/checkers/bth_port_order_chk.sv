// Order table of one port direction: only offered heads, the pick and the
// successor are taken, an issued slot is free of the lists, a link goes behind
// a live tail, and the cover points of the same-cycle cases that the table
// must get right
module bth_port_order_chk
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              issue_valid,
    input logic [SLOT_W-1:0] issue_slot,
    input logic              take_valid,
    input logic [SLOT_W-1:0] take_slot,
    input logic              take_pick,
    input logic              take_successor,
    input logic              take_head,
    input logic [ SLOTS-1:0] done,
    input logic              pick_valid,
    input logic [SLOT_W-1:0] pick_slot,
    input logic              successor_valid,
    input logic [SLOT_W-1:0] successor_slot,
    input logic              successor_waiting,
    input logic [SLOT_W-1:0] successor_waiting_slot,
    input logic              successor_evict,
    input logic              successor_passed,
    input logic              relink,
    input logic [ SLOTS-1:0] offered,
    input logic [ SLOTS-1:0] heads,
    input logic [ SLOTS-1:0] live_tail,
    input logic              linked,
    input logic [SLOT_W-1:0] link_previous,
    input logic              advance_valid,
    input logic [SLOT_W-1:0] advance_slot,
    input logic              stage_b_valid,
    input logic              forward_from_a,
    input logic              forward_from_b,
    input logic              previous_taken,
    input logic              stale_owner
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  a_take_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      take_valid && !take_successor |-> offered[take_slot])
  else $error("order table: slot %0d taken while not an offered head", take_slot);

  a_take_one_way :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {take_pick, take_successor, take_head}
  ))
  else $error("order table: more than one slot taken in a cycle");

  a_take_pick :
  assert property (@(posedge clk) disable iff (checks_off)
      take_pick |-> pick_valid && take_slot == pick_slot)
  else $error("order table: pick taken as slot %0d, offered %0d", take_slot, pick_slot);

  a_take_successor :
  assert property (@(posedge clk) disable iff (checks_off)
      take_successor |-> successor_valid && take_slot == successor_slot)
  else $error("order table: successor taken as slot %0d, offered %0d", take_slot, successor_slot);

  // The pick is registered, so it must still be an answered head when used
  a_pick_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      pick_valid |-> offered[pick_slot] && done[pick_slot])
  else $error("order table: pick %0d is no longer an answered head", pick_slot);

  a_successor_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      successor_valid |-> done[successor_slot] && !heads[successor_slot])
  else $error("order table: successor %0d unanswered or a head already", successor_slot);

  a_waiting_not_head :
  assert property (@(posedge clk) disable iff (checks_off)
      successor_waiting |-> !heads[successor_waiting_slot])
  else $error("order table: waiting successor %0d is a head too", successor_waiting_slot);

  a_issue_unlisted :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_valid |-> !heads[issue_slot] && !live_tail[issue_slot]
      && !(successor_waiting && successor_waiting_slot == issue_slot))
  else $error("order table: slot %0d issued while still in a list", issue_slot);

  a_link_live_tail :
  assert property (@(posedge clk) disable iff (checks_off) linked |-> live_tail[link_previous])
  else $error("order table: link behind slot %0d, not a live tail", link_previous);

  a_advance_new_head :
  assert property (@(posedge clk) disable iff (checks_off) advance_valid |-> !heads[advance_slot])
  else $error("order table: successor %0d is a head already", advance_slot);

  // Same-cycle cases
  c_forward_from_a :
  cover property (@(posedge clk) disable iff (checks_off) issue_valid && forward_from_a);
  c_forward_from_b :
  cover property (@(posedge clk) disable iff (checks_off) issue_valid && forward_from_b);
  c_previous_taken_at_link :
  cover property (@(posedge clk) disable iff (checks_off) stage_b_valid && previous_taken);
  c_stale_tail_other_owner :
  cover property (@(posedge clk) disable iff (checks_off) stage_b_valid && stale_owner);
  c_held_head :
  cover property (@(posedge clk) disable iff (checks_off) (heads & ~offered) != '0);
  c_back_to_back_advance :
  cover property (@(posedge clk) disable iff (checks_off) advance_valid ##1 advance_valid);
  c_back_to_back_successor :
  cover property (@(posedge clk) disable iff (checks_off) take_successor ##1 take_successor);
  c_successor_evicted :
  cover property (@(posedge clk) disable iff (checks_off) successor_evict);
  c_successor_passed :
  cover property (@(posedge clk) disable iff (checks_off) successor_passed && successor_waiting);
  c_relink :
  cover property (@(posedge clk) disable iff (checks_off) relink);
  c_successor_taken_late :
  cover property (@(posedge clk) disable iff (checks_off) take_successor && !advance_valid);

endmodule
