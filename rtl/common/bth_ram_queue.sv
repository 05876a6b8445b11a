// In-order queue held in a 1R1W RAM, used for the slice-to-link queues and
// the link's host-request buffer. The head sits in a register, and the RAM
// port keeps the oldest stored row on its output, so that the head checks of
// the reader start from a flop and a macro's read data only ever reaches a
// register. A push into an empty queue goes straight to the head register and
// is presented in the next cycle.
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
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic                     read_step_q;
  logic [POINTER_WIDTH-1:0] read_base;
  logic [  COUNT_WIDTH-1:0] stored_count_q;
  logic [  COUNT_WIDTH-1:0] count_q;
  logic                     stored_ready_q;
  logic                     head_valid_q;
  logic [        WIDTH-1:0] head_data_q;

  logic                     push_fire;
  logic                     pop_fire;
  logic                     head_open;
  logic                     head_from_ram;
  logic                     head_from_push;
  logic                     ram_write;
  logic                     write_room_q;
  logic                     ram_write_enable;
  logic [POINTER_WIDTH-1:0] read_address;
  logic                     read_enable;
  logic                     ram_read_enable;
  logic [        WIDTH-1:0] read_data;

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
  assign pop_data = head_data_q;
  assign pop_fire = head_valid_q && pop_ready;

  // Head refill, from the RAM output or, with nothing stored, from the push
  assign head_open = !head_valid_q || pop_fire;
  assign head_from_ram = head_open && stored_ready_q;
  assign head_from_push = head_open && stored_count_q == '0 && push_fire;
  assign ram_write = push_fire && !head_from_push;

  // RAM read of the oldest stored row. stored_count_q holds only rows written
  // before this cycle, so a row that is read and used is never the one being
  // written.
  assign read_enable = stored_count_q > COUNT_WIDTH'(head_from_ram);

  // Macro pins. Each pin net reaches every column of the macro, so it is
  // driven by logic of its own and no flop input hangs on it. The write
  // enable takes every push, also one that goes straight to the head, with
  // the room held in a flop; such a row is not counted and the next push
  // writes over it. The read enable leaves out the pop, so the last stored
  // row may read the row under write, and stored_ready_q then drops that
  // read. The read pointer takes each head refill one cycle late, so that
  // the refill only selects the address and reaches no pointer flop.
  assign ram_write_enable = push_valid && write_room_q;
  assign ram_read_enable = stored_count_q != '0;
  assign read_base = read_pointer_q + POINTER_WIDTH'(read_step_q);
  assign read_address = head_from_ram ? read_base + POINTER_WIDTH'(1) : read_base;

  bth_ram_1r1w #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (ram_read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (ram_write_enable),
      .write_address(write_pointer_q),
      .write_data   (push_data),
      .write_mask   ({WIDTH{1'b1}})
  );

  // Head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_open) begin
      head_valid_q <= head_from_ram || head_from_push;
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_ram) begin
      head_data_q <= read_data;
    end else if (head_from_push) begin
      head_data_q <= push_data;
    end
  end

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (ram_write) begin
      write_pointer_q <= write_pointer_q + POINTER_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
      read_step_q    <= 1'b0;
    end else begin
      read_pointer_q <= read_base;
      read_step_q    <= head_from_ram;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_count_q <= '0;
    end else if (ram_write != head_from_ram) begin
      stored_count_q <= ram_write ? stored_count_q + COUNT_WIDTH'(1)
                                  : stored_count_q - COUNT_WIDTH'(1);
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
      write_room_q <= 1'b1;
    end else begin
      write_room_q <= !(count_q == COUNT_WIDTH'(DEPTH - 1) && push_fire && !pop_fire)
          && !(count_q == COUNT_WIDTH'(DEPTH) && !pop_fire);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_ready_q <= 1'b0;
    end else begin
      stored_ready_q <= read_enable;
    end
  end

endmodule
