// Response slots: each slot is exactly one of free, held in reserve or in use,
// a line takes only the reserved slot, and a slot is answered and released
// only while in use
module bth_port_slots_chk
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic        [ SLOTS-1:0]      free_q,
    input logic                          reserve_valid,
    input logic        [SLOT_W-1:0]      reserve_slot,
    input logic                          issue_valid,
    input slot_state_e                   issue_state,
    input logic                          rsp_valid,
    input logic        [SLOT_W-1:0]      rsp_slot,
    input logic                          rd_free_valid,
    input logic        [SLOT_W-1:0]      rd_free_slot,
    input logic                          wr_free_valid,
    input logic        [SLOT_W-1:0]      wr_free_slot,
    input logic        [ SLOTS-1:0][1:0] state
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  logic [SLOTS-1:0] in_use_q;
  logic [SLOTS-1:0] reserved;
  logic [SLOTS-1:0] issue_set;
  logic [SLOTS-1:0] release_clear;

  always_comb begin
    reserved = '0;
    issue_set = '0;
    release_clear = '0;
    if (reserve_valid) begin
      reserved[reserve_slot] = 1'b1;
    end
    if (issue_valid) begin
      issue_set[reserve_slot] = 1'b1;
    end
    if (rd_free_valid) begin
      release_clear[rd_free_slot] = 1'b1;
    end
    if (wr_free_valid) begin
      release_clear[wr_free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= (in_use_q & ~release_clear) | issue_set;
    end
  end

  a_slot_partition :
  assert property (@(posedge clk) disable iff (checks_off)
      (free_q & in_use_q) == '0 && (free_q & reserved) == '0 && (in_use_q & reserved) == '0
      && (free_q | in_use_q | reserved) == '1)
  else $error("a slot is lost or counted twice");

  a_issue_reserved :
  assert property (@(posedge clk) disable iff (checks_off) issue_valid |-> reserve_valid)
  else $error("line issued without a reserved slot");

  a_release_in_use :
  assert property (@(posedge clk) disable iff (checks_off)
      (!rd_free_valid || in_use_q[rd_free_slot]) && (!wr_free_valid || in_use_q[wr_free_slot]))
  else $error("release of a slot not in use");

  a_one_release_per_slot :
  assert property (@(posedge clk) disable iff (checks_off)
      rd_free_valid && wr_free_valid |-> rd_free_slot != wr_free_slot)
  else $error("one slot released twice in a cycle");

  // A response can leave on R in the cycle it arrives
  a_release_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      (!rd_free_valid || slot_state_e'(state[rd_free_slot]) != SLOT_PENDING
       || (rsp_valid && rsp_slot == rd_free_slot))
      && (!wr_free_valid || slot_state_e'(state[wr_free_slot]) != SLOT_PENDING))
  else $error("release of a slot that has no response");

  a_response_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      rsp_valid |-> in_use_q[rsp_slot] && slot_state_e'(state[rsp_slot]) == SLOT_PENDING)
  else $error("response for slot %0d, which waits for none", rsp_slot);

  c_slots_exhausted :
  cover property (@(posedge clk) disable iff (checks_off) !reserve_valid);

  logic unused_issue;
  assign unused_issue = ^issue_state;

endmodule
