// In-order queue held in a 1R1W RAM, used for the slice-to-link queues and
// the link's host-request buffer. The head is presented straight from the RAM
// read port: the RAM output is
// valid for one cycle after a read only, so we read the head row again every
// cycle that it waits, and read the next row in the cycle the head leaves.
// An entry pushed in cycle N reaches the head in cycle N+2.
module bth_ram_queue #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 32,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int POINTER_WIDTH = $clog2(DEPTH),
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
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

  if ((1 << POINTER_WIDTH) != DEPTH) begin : g_depth_check
    $error("bth_ram_queue: DEPTH must be a power of two");
  end

  logic                     active_q;
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] head_pointer_q;
  logic [  COUNT_WIDTH-1:0] count_q;
  logic                     head_valid_q;

  logic                     push_fire;
  logic                     pop_fire;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic                     read_enable;

  // Ready only from the second cycle after reset, so that nothing is taken
  // while the queue is held in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Handshakes
  assign push_ready = active_q && count_q < COUNT_WIDTH'(DEPTH);
  assign push_fire = push_valid && push_ready;
  assign pop_valid = head_valid_q;
  assign pop_fire = head_valid_q && pop_ready;

  // Head read. count_q holds only rows written before this cycle, so the
  // row read is never the one being written.
  assign read_pointer = head_pointer_q + POINTER_WIDTH'(pop_fire);
  assign read_enable = count_q > COUNT_WIDTH'(pop_fire);

  bth_ram_1r1w #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_pointer),
      .read_data    (pop_data),
      .write_enable (push_fire),
      .write_address(write_pointer_q),
      .write_data   (push_data),
      .write_mask   ({WIDTH{1'b1}})
  );

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_fire) begin
      write_pointer_q <= write_pointer_q + POINTER_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_pointer_q <= '0;
    end else if (pop_fire) begin
      head_pointer_q <= head_pointer_q + POINTER_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + COUNT_WIDTH'(1) : count_q - COUNT_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= read_enable;
    end
  end

endmodule
