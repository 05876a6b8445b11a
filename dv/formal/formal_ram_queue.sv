// bth_ram_queue under the queue tracker, with push_ready against the model
module formal_ram_queue #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 4,
    parameter int FLOP_MAX_BITS = 4096,
    parameter int POP_LATENCY = 0,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready
);

  logic                   started_q = 1'b0;
  logic                   active_q;
  logic                   checks_on;
  logic                   push_ready;
  logic                   pop_valid;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] model_count;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  bth_ram_queue #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data)
  );

  formal_queue_track #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .POP_LATENCY(POP_LATENCY)
  ) u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .checks_on  (checks_on),
      .push_valid (push_valid),
      .push_ready (push_ready),
      .push_data  (push_data),
      .pop_valid  (pop_valid),
      .pop_ready  (pop_ready),
      .pop_data   (pop_data),
      .model_count(model_count)
  );

  // Room, from the second cycle after reset
  always_comb begin
    if (checks_on) begin
      assert (push_ready == (active_q && model_count < COUNT_WIDTH'(DEPTH)));
    end
  end

endmodule
