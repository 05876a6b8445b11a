// One-entry skid register: a push is taken only while the skid is empty and
// goes straight on when the consumer is ready, or parks until it is. The
// producer's ready is a flop, so the consumer's ready never reaches it.
module bth_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  logic             valid_q;
  logic [WIDTH-1:0] data_q;
  logic             push_fire;
  logic             park;

  assign push_ready = !valid_q;
  assign push_fire = push_valid && push_ready;
  assign park = push_fire && !pop_ready;

  // A parked entry leaves ahead of any new push
  assign pop_valid = valid_q || push_fire;
  assign pop_data = valid_q ? data_q : push_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (park) begin
      valid_q <= 1'b1;
    end else if (pop_ready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (park) begin
      data_q <= push_data;
    end
  end

endmodule
