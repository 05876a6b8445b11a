// FIFO occupancy rules
module bth_fifo_chk #(
    parameter int DEPTH = 8,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   full,
    input logic                   empty
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Flow
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (checks_off) push_fire |-> !full)
  else $error("push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (checks_off) pop_fire |-> !empty)
  else $error("pop while empty");

  // Only a count width with values above DEPTH can break the bound
  if (DEPTH < (1 << COUNT_WIDTH) - 1) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (checks_off) count <= COUNT_WIDTH'(DEPTH))
    else $error("count above depth");
  end

  // Flags
  a_full_flag :
  assert property (@(posedge clk) disable iff (checks_off) full == (count == COUNT_WIDTH'(DEPTH)))
  else $error("full flag disagrees with count");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (checks_off) empty == (count == '0))
  else $error("empty flag disagrees with count");

  a_count_step :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> count == $past(
      count
  ) + COUNT_WIDTH'($past(
      push_fire
  )) - COUNT_WIDTH'($past(
      pop_fire
  )))
  else $error("count does not follow pushes and pops");

  // An entry reaches the output within two cycles
  a_output_latency :
  assert property (@(posedge clk) disable iff (checks_off) !empty |-> ##[0:2] pop_valid)
  else $error("stored entry not presented");


  // Cover points, every FIFO together
  c_full :
  cover property (@(posedge clk) disable iff (checks_off) full);
  c_push_refused :
  cover property (@(posedge clk) disable iff (checks_off) push_valid && !push_ready);

endmodule
