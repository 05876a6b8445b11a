// Order and integrity of an in-order queue, by two tracked data words
module formal_queue_track #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4,
    parameter int POP_LATENCY = 0,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   checks_on,
    input  logic                   push_valid,
    input  logic                   push_ready,
    input  logic [      WIDTH-1:0] push_data,
    input  logic                   pop_valid,
    input  logic                   pop_ready,
    input  logic [      WIDTH-1:0] pop_data,
    output logic [COUNT_WIDTH-1:0] model_count
);

  typedef enum logic [1:0] {
    WORD_AHEAD,
    WORD_INSIDE,
    WORD_GONE
  } word_state_e;

  localparam int WAIT_WIDTH = $clog2(POP_LATENCY + 2);

  logic        [      WIDTH-1:0] first_word;
  logic        [      WIDTH-1:0] second_word;

  logic                          push_fire;
  logic                          pop_fire;
  logic        [COUNT_WIDTH-1:0] count_q;
  word_state_e                   first_state_q;
  word_state_e                   second_state_q;
  logic        [COUNT_WIDTH-1:0] first_position_q;
  logic        [COUNT_WIDTH-1:0] second_position_q;
  logic        [ WAIT_WIDTH-1:0] wait_q;
  logic                          stalled_q;
  logic        [      WIDTH-1:0] stalled_data_q;

  assign push_fire   = push_valid && push_ready;
  assign pop_fire    = pop_valid && pop_ready;
  assign model_count = count_q;

  // Tracked words, free at the start and held after. A flop without reset or
  // enable stands in for an anyconst, which the reader does not take.
  always_ff @(posedge clk) begin
    first_word  <= first_word;
    second_word <= second_word;
  end

  // Each tracked word enters once, the first one ahead of the second
  always_comb begin
    assume (first_word != second_word);
    if (push_fire && push_data == first_word) begin
      assume (first_state_q == WORD_AHEAD);
    end
    if (push_fire && push_data == second_word) begin
      assume (second_state_q == WORD_AHEAD && first_state_q != WORD_AHEAD);
    end
  end

  // Entries held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + COUNT_WIDTH'(1) : count_q - COUNT_WIDTH'(1);
    end
  end

  // Tracked words and the entries ahead of each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_state_q <= WORD_AHEAD;
      first_position_q <= '0;
    end else if (first_state_q == WORD_AHEAD && push_fire && push_data == first_word) begin
      first_state_q <= WORD_INSIDE;
      first_position_q <= count_q - COUNT_WIDTH'(pop_fire);
    end else if (first_state_q == WORD_INSIDE && pop_fire) begin
      if (first_position_q == '0) begin
        first_state_q <= WORD_GONE;
      end else begin
        first_position_q <= first_position_q - COUNT_WIDTH'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_state_q <= WORD_AHEAD;
      second_position_q <= '0;
    end else if (second_state_q == WORD_AHEAD && push_fire && push_data == second_word) begin
      second_state_q <= WORD_INSIDE;
      second_position_q <= count_q - COUNT_WIDTH'(pop_fire);
    end else if (second_state_q == WORD_INSIDE && pop_fire) begin
      if (second_position_q == '0) begin
        second_state_q <= WORD_GONE;
      end else begin
        second_position_q <= second_position_q - COUNT_WIDTH'(1);
      end
    end
  end

  // Cycles that a held entry waits for pop_valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (count_q == '0 || pop_valid) begin
      wait_q <= '0;
    end else if (wait_q <= WAIT_WIDTH'(POP_LATENCY)) begin
      wait_q <= wait_q + WAIT_WIDTH'(1);
    end
  end

  // An offered entry stays until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      stalled_data_q <= '0;
    end else begin
      stalled_q <= pop_valid && !pop_ready;
      stalled_data_q <= pop_data;
    end
  end

  always_comb begin
    if (checks_on) begin
      // Bounds
      assert (!push_fire || count_q < COUNT_WIDTH'(DEPTH));
      assert (!pop_fire || count_q != '0);

      // Each tracked word leaves once, at its own place
      if (pop_fire && pop_data == first_word) begin
        assert (first_state_q == WORD_INSIDE && first_position_q == '0);
      end
      if (pop_fire && first_state_q == WORD_INSIDE && first_position_q == '0) begin
        assert (pop_data == first_word);
      end
      if (pop_fire && pop_data == second_word) begin
        assert (second_state_q == WORD_INSIDE && second_position_q == '0);
        assert (first_state_q == WORD_GONE);
      end
      if (pop_fire && second_state_q == WORD_INSIDE && second_position_q == '0) begin
        assert (pop_data == second_word);
      end

      // Progress and a stable head
      assert (wait_q <= WAIT_WIDTH'(POP_LATENCY));
      if (stalled_q) begin
        assert (pop_valid && pop_data == stalled_data_q);
      end
      assert (!pop_valid || count_q != '0);
    end
  end

endmodule
