// Two-entry request queue whose head is a register, so that the burst logic
// behind it starts at a flop and not at a read multiplexer. A push goes
// straight to the head when the head is empty or leaves in that cycle, so an
// entry pushed in cycle N is at the output in cycle N+1.
module bth_port_queue #(
    parameter int unsigned WIDTH = 8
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

  logic             head_valid_q;
  logic [WIDTH-1:0] head_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_q;
  logic             push_fire;
  logic             head_free;
  logic             head_load;

  assign push_ready = !spare_valid_q;
  assign push_fire  = push_valid && push_ready;
  assign head_free  = !head_valid_q || pop_ready;
  assign head_load  = head_free && (spare_valid_q || push_fire);

  // Head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= spare_valid_q || push_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= spare_valid_q ? spare_q : push_data;
    end
  end

  // Spare, filled only while the head stays
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else if (head_free || push_fire) begin
      spare_valid_q <= !head_free && push_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire && !head_free) begin
      spare_q <= push_data;
    end
  end

  assign pop_valid = head_valid_q;
  assign pop_data  = head_q;

endmodule
