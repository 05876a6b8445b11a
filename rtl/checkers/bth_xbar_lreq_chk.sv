// Slice-to-link queue rules: in-order, bounded, and a head that holds. The
// push side is checked at the slices, because each entry takes its link's
// tick count in the cycle it is pushed.
module bth_xbar_lreq_chk #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 32,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  a_count_bound :
  assert property (@(posedge clk) disable iff (checks_off) count_q <= COUNT_WIDTH'(DEPTH))
  else $error("queue count above depth");

  a_pop_with_entry :
  assert property (@(posedge clk) disable iff (checks_off) pop_valid |-> count_q != '0)
  else $error("queue head without an entry");

  a_head_follows :
  assert property (@(posedge clk) disable iff (checks_off)
      count_q != '0 && !(pop_valid && pop_ready) |-> ##[0:2] pop_valid)
  else $error("stored entry not presented");

  a_no_x_head :
  assert property (@(posedge clk) disable iff (checks_off) pop_valid |-> !$isunknown(pop_data))
  else $error("queue head unknown");

  // Entries leave in the order they came, checked against a model of the
  // last DEPTH pushes
  logic [WIDTH-1:0] model_q[DEPTH];
  logic [$clog2(DEPTH)-1:0] model_write_q;
  logic [$clog2(DEPTH)-1:0] model_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_q <= '0;
      model_read_q  <= '0;
    end else begin
      if (push_valid && push_ready) begin
        model_write_q <= model_write_q + 1'b1;
      end
      if (pop_valid && pop_ready) begin
        model_read_q <= model_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && push_ready) begin
      model_q[model_write_q] <= push_data;
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      pop_valid |-> pop_data == model_q[model_read_q])
  else $error("queue head out of order");

  // Room from the second cycle after reset, and a head within a cycle, as
  // proved at small sizes
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  a_push_ready_room :
  assert property (@(posedge clk) disable iff (checks_off)
      push_ready == (active_q && count_q < COUNT_WIDTH'(DEPTH)))
  else $error("queue push_ready disagrees with its room");

  a_head_within_one :
  assert property (@(posedge clk) disable iff (checks_off) count_q != '0 |-> ##[0:1] pop_valid)
  else $error("stored entry not presented within a cycle");

  a_count_step :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> count_q == $past(
      count_q
  ) + COUNT_WIDTH'($past(
      push_valid && push_ready
  )) - COUNT_WIDTH'($past(
      pop_valid && pop_ready
  )))
  else $error("queue count does not follow pushes and pops");

  bth_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_pop_handshake_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pop_valid),
      .ready  (pop_ready),
      .payload(pop_data)
  );


  // Cover points, slice-to-link queue
  c_queue_full :
  cover property (@(posedge clk) disable iff (checks_off) count_q == COUNT_WIDTH'(DEPTH));

endmodule
