// Synchronous FIFO of DEPTH entries with valid/ready on both sides. Up to
// FLOP_MAX_BITS it is a flop ring, and an entry pushed in cycle N is at the
// output in cycle N+1. Larger FIFOs keep the body in a bth_ram_1r1w behind a
// two-entry output stage, which a push into an empty FIFO reaches in the same
// one cycle and an entry from the RAM reaches by cycle N+3.
module bth_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    output logic                   push_ready,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   pop_valid,
    input  logic                   pop_ready,
    output logic [      WIDTH-1:0] pop_data,
    output logic [COUNT_WIDTH-1:0] count,
    output logic                   full,
    output logic                   empty
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = WIDTH * DEPTH > FLOP_MAX_BITS;

  function automatic logic [POINTER_WIDTH-1:0] next_pointer(logic [POINTER_WIDTH-1:0] pointer);
    return (pointer == POINTER_WIDTH'(DEPTH - 1)) ? '0 : pointer + POINTER_WIDTH'(1);
  endfunction

  logic                   push_fire;
  logic                   pop_fire;
  logic [COUNT_WIDTH-1:0] count_q;

  // Occupancy
  assign full = count_q == COUNT_WIDTH'(DEPTH);
  assign empty = count_q == '0;
  assign count = count_q;

  // push_ready ignores pop_ready to keep it off the consumer path, so a full
  // FIFO takes no push in the cycle it pops
  assign push_ready = !full;
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + COUNT_WIDTH'(1) : count_q - COUNT_WIDTH'(1);
    end
  end

  if (!USE_RAM) begin : g_flop
    logic [        WIDTH-1:0] storage_q       [DEPTH];
    logic [POINTER_WIDTH-1:0] write_pointer_q;
    logic [POINTER_WIDTH-1:0] read_pointer_q;

    always_ff @(posedge clk) begin
      if (push_fire) begin
        storage_q[write_pointer_q] <= push_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
      end else if (push_fire) begin
        write_pointer_q <= next_pointer(write_pointer_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pointer_q <= '0;
      end else if (pop_fire) begin
        read_pointer_q <= next_pointer(read_pointer_q);
      end
    end

    assign pop_valid = !empty;
    assign pop_data  = storage_q[read_pointer_q];

  end else begin : g_ram
    localparam int STAGE_DEPTH = 2;

    logic [POINTER_WIDTH-1:0] ram_write_pointer_q;
    logic [POINTER_WIDTH-1:0] ram_read_pointer_q;
    logic [  COUNT_WIDTH-1:0] ram_count_q;
    logic                     ram_read_pending_q;
    logic [              1:0] stage_count_q;
    logic [        WIDTH-1:0] stage_data_q        [STAGE_DEPTH];

    logic                     stage_room;
    logic                     bypass;
    logic                     ram_push;
    logic                     ram_read;
    logic [        WIDTH-1:0] ram_read_data;
    logic                     fill_valid;
    logic [        WIDTH-1:0] fill_data;
    logic [              1:0] stage_count_popped;

    // A stage slot is free for the next fill when the stage and the read in
    // flight hold fewer than two entries, or when the head leaves now. Counting
    // the leaving head puts pop_ready on the RAM read enable, but lets two
    // stage entries sustain one pop per cycle.
    assign stage_room = (stage_count_q + 2'(ram_read_pending_q) < 2'(STAGE_DEPTH)) || pop_fire;
    assign bypass = push_fire && ram_count_q == '0 && !ram_read_pending_q && stage_room;
    assign ram_push = push_fire && !bypass;
    assign ram_read = ram_count_q != '0 && stage_room;

    // Body
    bth_ram_1r1w #(
        .DEPTH        (DEPTH),
        .WIDTH        (WIDTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk          (clk),
        .read_enable  (ram_read),
        .read_address (ram_read_pointer_q),
        .read_data    (ram_read_data),
        .write_enable (ram_push),
        .write_address(ram_write_pointer_q),
        .write_data   (push_data),
        .write_mask   ({WIDTH{1'b1}})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_write_pointer_q <= '0;
      end else if (ram_push) begin
        ram_write_pointer_q <= next_pointer(ram_write_pointer_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_pointer_q <= '0;
      end else if (ram_read) begin
        ram_read_pointer_q <= next_pointer(ram_read_pointer_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (ram_push != ram_read) begin
        ram_count_q <= ram_push ? ram_count_q + COUNT_WIDTH'(1) : ram_count_q - COUNT_WIDTH'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_pending_q <= 1'b0;
      end else begin
        ram_read_pending_q <= ram_read;
      end
    end

    // Output stage
    assign fill_valid = bypass || ram_read_pending_q;
    assign fill_data = ram_read_pending_q ? ram_read_data : push_data;
    assign stage_count_popped = stage_count_q - 2'(pop_fire);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_count_q <= '0;
      end else if (fill_valid || pop_fire) begin
        stage_count_q <= stage_count_popped + 2'(fill_valid);
      end
    end

    always_ff @(posedge clk) begin
      if (pop_fire && stage_count_q == 2'd2) begin
        stage_data_q[0] <= stage_data_q[1];
      end else if (fill_valid && stage_count_popped == 2'd0) begin
        stage_data_q[0] <= fill_data;
      end
    end

    always_ff @(posedge clk) begin
      if (fill_valid && stage_count_popped == 2'd1) begin
        stage_data_q[1] <= fill_data;
      end
    end

    assign pop_valid = stage_count_q != 2'd0;
    assign pop_data  = stage_data_q[0];
  end

endmodule
