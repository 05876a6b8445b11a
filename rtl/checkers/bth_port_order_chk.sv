// Per-ID order tables of the port: one active entry per ID, a list head is
// taken only once its response is in, and the cover points of the same-cycle
// cases that the tables must get right
module bth_port_order_chk #(
    parameter int unsigned IDS  = 16,
    parameter bit          READ = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
    input logic [IDS-1:0] lookup_match,
    input logic [IDS-1:0] occupied,
    input logic [IDS-1:0] head_ready,
    input logic           lookup_ok,
    input logic           issue_valid,
    input logic           take_valid,
    input logic           take_is_tail,
    input logic           take_link_read,
    input logic           append_same_id,
    input logic           advance_valid,
    input logic           write_back_with_response,
    input logic           read_stall_first,
    input logic           bypass_multi_beat
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  a_one_entry_per_id :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(lookup_match))
  else $error("%s ID table holds one ID twice", READ ? "read" : "write");

  a_match_occupied :
  assert property (@(posedge clk) disable iff (checks_off) (lookup_match & ~occupied) == '0)
  else $error("%s ID table matches an empty entry", READ ? "read" : "write");

  a_ready_occupied :
  assert property (@(posedge clk) disable iff (checks_off) (head_ready & ~occupied) == '0)
  else $error("%s ID table offers a head of an empty list", READ ? "read" : "write");

  a_link_read_not_tail :
  assert property (@(posedge clk) disable iff (checks_off)
      take_link_read |-> take_valid && !take_is_tail)
  else $error("%s list link read for the tail", READ ? "read" : "write");

  // Same-cycle cases
  c_table_full :
  cover property (@(posedge clk) disable iff (checks_off) !lookup_ok);
  c_append_as_last_taken :
  cover property (@(posedge clk) disable iff (checks_off)
      issue_valid && take_valid && take_is_tail && append_same_id);
  c_append_while_advancing :
  cover property (@(posedge clk) disable iff (checks_off)
      issue_valid && advance_valid && append_same_id);
  c_write_back_with_response :
  cover property (@(posedge clk) disable iff (checks_off) write_back_with_response);
  c_back_to_back_takes :
  cover property (@(posedge clk) disable iff (checks_off) take_link_read ##1 take_link_read);

  if (READ) begin : g_read
    c_read_stall_first :
    cover property (@(posedge clk) disable iff (checks_off) read_stall_first);
    c_bypass_multi_beat :
    cover property (@(posedge clk) disable iff (checks_off) bypass_multi_beat);
  end else begin : g_write
    logic unused_read;
    assign unused_read = read_stall_first ^ bypass_multi_beat;
  end

endmodule
