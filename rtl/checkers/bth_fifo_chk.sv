// FIFO occupancy rules
module bth_fifo_chk #(
    parameter int DEPTH = 8,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter int WIDTH = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   full,
    input logic                   empty,
    input logic [      WIDTH-1:0] push_data,
    input logic [      WIDTH-1:0] pop_data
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

  // Room and a prompt head, as proved at small sizes
  a_push_ready_room :
  assert property (@(posedge clk) disable iff (checks_off) push_ready == !full)
  else $error("push_ready disagrees with full");

  a_valid_with_entry :
  assert property (@(posedge clk) disable iff (checks_off) pop_valid |-> !empty)
  else $error("head shown while empty");

  a_output_latency_one :
  assert property (@(posedge clk) disable iff (checks_off) !empty |-> ##[0:1] pop_valid)
  else $error("stored entry not presented within a cycle");

  // Entries leave once each and in the order they came, against a model
  localparam int MODEL_POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [              WIDTH-1:0] model_q       [DEPTH];
  logic [MODEL_POINTER_WIDTH-1:0] model_write_q;
  logic [MODEL_POINTER_WIDTH-1:0] model_read_q;

  function automatic logic [MODEL_POINTER_WIDTH-1:0] model_next(
      logic [MODEL_POINTER_WIDTH-1:0] pointer);
    return (pointer == MODEL_POINTER_WIDTH'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_q <= '0;
      model_read_q  <= '0;
    end else begin
      if (push_fire) begin
        model_write_q <= model_next(model_write_q);
      end
      if (pop_fire) begin
        model_read_q <= model_next(model_read_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      model_q[model_write_q] <= push_data;
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      pop_valid |-> pop_data == model_q[model_read_q])
  else $error("FIFO head out of order");

  // Cover points, every FIFO together
  c_full :
  cover property (@(posedge clk) disable iff (checks_off) full);
  c_push_refused :
  cover property (@(posedge clk) disable iff (checks_off) push_valid && !push_ready);

endmodule
