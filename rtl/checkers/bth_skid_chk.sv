// Skid register rules: a push is taken only while empty, and lands either on
// the consumer in its own cycle or in the skid, which is offered next
module bth_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  a_full_offers :
  assert property (@(posedge clk) disable iff (checks_off) !push_ready |-> pop_valid)
  else $error("skid: parked entry not offered");

  a_push_passes :
  assert property (@(posedge clk) disable iff (checks_off)
      push_valid && push_ready |-> pop_valid && pop_data == push_data)
  else $error("skid: push into an empty skid not passed on");

  a_push_parks :
  assert property (@(posedge clk) disable iff (checks_off)
      push_valid && push_ready && !pop_ready |=> !push_ready && pop_data == $past(
      push_data
  ))
  else $error("skid: push refused by the consumer not parked");

  a_pass_leaves_empty :
  assert property (@(posedge clk) disable iff (checks_off)
      push_valid && push_ready && pop_ready |=> push_ready)
  else $error("skid: push passed on and parked as well");

  a_pop_empties :
  assert property (@(posedge clk) disable iff (checks_off) !push_ready && pop_ready |=> push_ready)
  else $error("skid: entry still parked after it left");

  c_park :
  cover property (@(posedge clk) disable iff (checks_off) push_valid && push_ready && !pop_ready);

endmodule
