// bth_xbar_rsp at two slices and two ports, with two tracked responses
module formal_xbar_rsp
  import bth_pkg::*;
#(
    localparam int NUM_PORTS = 2,
    localparam int NUM_SLICES = 2,
    localparam int TAG_W = 2,
    localparam int COUNT_W = 2,
    localparam int WORD_W = TAG_W + 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_SLICES-1:0]             slice_valid,
    input logic [NUM_SLICES-1:0]             slice_port,
    input logic [NUM_SLICES-1:0][TAG_W-1:0]  slice_tag,
    input logic [NUM_SLICES-1:0][1:0]        slice_status,
    input logic [ NUM_PORTS-1:0]             port_ready
);

  typedef enum logic [1:0] {
    WORD_AHEAD,
    WORD_INSIDE,
    WORD_GONE
  } word_state_e;

  typedef struct packed {
    logic [1:0] port;
    logic [1:0] status;
    logic [TAG_W-1:0] tag;
    logic slice;
  } view_t;

  logic                                       started_q = 1'b0;
  logic                                       checks_on;
  slice_port_rsp_t [NUM_SLICES-1:0]           slice_rsp;
  logic            [NUM_SLICES-1:0]           slice_ready;
  logic            [ NUM_PORTS-1:0]           port_valid;
  slice_port_rsp_t [ NUM_PORTS-1:0]           port_rsp;
  view_t           [NUM_SLICES-1:0]           push_view;
  view_t           [ NUM_PORTS-1:0]           pop_view;
  logic            [NUM_SLICES-1:0]           push_fire;
  logic            [ NUM_PORTS-1:0]           pop_fire;
  logic            [NUM_SLICES-1:0][NUM_PORTS-1:0][COUNT_W-1:0] count_q;
  logic            [ NUM_PORTS-1:0]           stalled_q;
  view_t           [ NUM_PORTS-1:0]           stalled_view_q;

  // Tracked stream and words, free at the start and held after
  logic                                       track_slice;
  logic                                       track_port;
  logic            [    WORD_W-1:0]           first_word;
  logic            [    WORD_W-1:0]           second_word;
  logic            [    WORD_W-1:0]           push_word;
  logic            [    WORD_W-1:0]           pop_word;
  word_state_e                                first_state_q;
  word_state_e                                second_state_q;
  logic            [   COUNT_W-1:0]           first_position_q;
  logic            [   COUNT_W-1:0]           second_position_q;
  logic                                       track_push;
  logic                                       track_pop;
  logic            [   COUNT_W-1:0]           track_count;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  // Responses carry their slice and a tag in the slot, and name a real port
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      slice_rsp[slice] = '0;
      slice_rsp[slice].requester.port = PORT_W'(slice_port[slice]);
      slice_rsp[slice].requester.slot = RSP_SLOT_W'({slice_tag[slice], 1'(slice)});
      slice_rsp[slice].status = rsp_status_e'(slice_status[slice]);
      push_view[slice] = '{
          port: slice_rsp[slice].requester.port,
          status: slice_status[slice],
          tag: slice_tag[slice],
          slice: 1'(slice)
      };
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      pop_view[port] = '{
          port: port_rsp[port].requester.port,
          status: port_rsp[port].status,
          tag: port_rsp[port].requester.slot[TAG_W:1],
          slice: port_rsp[port].requester.slot[0]
      };
    end
  end

  bth_xbar_rsp #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_xbar_rsp_valid(slice_valid),
      .slice_xbar_rsp      (slice_rsp),
      .xbar_slice_rsp_ready(slice_ready),
      .xbar_port_rsp_valid (port_valid),
      .xbar_port_rsp       (port_rsp),
      .port_xbar_rsp_ready (port_ready)
  );

  assign push_fire = slice_valid & slice_ready;
  assign pop_fire  = port_valid & port_ready;

  // Responses in flight from each slice to each port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          logic up;
          logic down;
          up = push_fire[slice] && slice_port[slice] == 1'(port);
          down = pop_fire[port] && pop_view[port].slice == 1'(slice);
          if (up && !down) begin
            count_q[slice][port] <= count_q[slice][port] + COUNT_W'(1);
          end else if (down && !up) begin
            count_q[slice][port] <= count_q[slice][port] - COUNT_W'(1);
          end
        end
      end
    end
  end

  // A port left waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= '0;
      stalled_view_q <= '0;
    end else begin
      stalled_q <= port_valid & ~port_ready;
      stalled_view_q <= pop_view;
    end
  end

  // Tracked words. A flop without reset or enable stands in for an anyconst.
  always_ff @(posedge clk) begin
    track_slice <= track_slice;
    track_port  <= track_port;
    first_word  <= first_word;
    second_word <= second_word;
  end

  assign track_push = push_fire[track_slice] && slice_port[track_slice] == track_port;
  assign track_pop = pop_fire[track_port] && pop_view[track_port].slice == track_slice;
  assign track_count = count_q[track_slice][track_port];
  assign push_word = {slice_status[track_slice], slice_tag[track_slice]};
  assign pop_word = {pop_view[track_port].status, pop_view[track_port].tag};

  // Each tracked word enters once, the first one ahead of the second
  always_comb begin
    assume (first_word != second_word);
    if (track_push && push_word == first_word) begin
      assume (first_state_q == WORD_AHEAD);
    end
    if (track_push && push_word == second_word) begin
      assume (second_state_q == WORD_AHEAD && first_state_q != WORD_AHEAD);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_state_q <= WORD_AHEAD;
      first_position_q <= '0;
    end else if (first_state_q == WORD_AHEAD && track_push && push_word == first_word) begin
      first_state_q <= WORD_INSIDE;
      first_position_q <= track_count - COUNT_W'(track_pop);
    end else if (first_state_q == WORD_INSIDE && track_pop) begin
      if (first_position_q == '0) begin
        first_state_q <= WORD_GONE;
      end else begin
        first_position_q <= first_position_q - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_state_q <= WORD_AHEAD;
      second_position_q <= '0;
    end else if (second_state_q == WORD_AHEAD && track_push && push_word == second_word) begin
      second_state_q <= WORD_INSIDE;
      second_position_q <= track_count - COUNT_W'(track_pop);
    end else if (second_state_q == WORD_INSIDE && track_pop) begin
      if (second_position_q == '0) begin
        second_state_q <= WORD_GONE;
      end else begin
        second_position_q <= second_position_q - COUNT_W'(1);
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        // Ready only with a response, and at most two held per slice
        assert (!slice_ready[slice] || slice_valid[slice]);
        assert (32'(count_q[slice][0]) + 32'(count_q[slice][1]) <= 2);
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        // Routed, shown exactly while one is in flight, and taken from a
        // slice that has one in flight
        assert (!port_valid[port] || pop_view[port].port == 2'(port));
        assert (port_valid[port] == (count_q[0][port] != '0 || count_q[1][port] != '0));
        assert (!pop_fire[port] || count_q[pop_view[port].slice][port] != '0);

        // A waiting port keeps what it shows
        if (stalled_q[port]) begin
          assert (port_valid[port] && pop_view[port] == stalled_view_q[port]);
        end
      end

      // Each tracked word leaves once, at its own place
      if (track_pop && pop_word == first_word) begin
        assert (first_state_q == WORD_INSIDE && first_position_q == '0);
      end
      if (track_pop && first_state_q == WORD_INSIDE && first_position_q == '0) begin
        assert (pop_word == first_word);
      end
      if (track_pop && pop_word == second_word) begin
        assert (second_state_q == WORD_INSIDE && second_position_q == '0);
        assert (first_state_q == WORD_GONE);
      end
      if (track_pop && second_state_q == WORD_INSIDE && second_position_q == '0) begin
        assert (pop_word == second_word);
      end
    end
  end

endmodule
