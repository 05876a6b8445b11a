// Slice-to-port response crossbar, routed by the requester's port. Each slice
// has an output register and a park register. A response that its port does
// not take moves to the park, so the slice can hand over its next response to
// another port, and a parked response goes before newer ones to its port. A
// port waiting with its ready low keeps the response it shows.
module bth_xbar_rsp
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Slices
    input  logic            [NUM_SLICES-1:0] slice_xbar_rsp_valid,
    input  slice_port_rsp_t [NUM_SLICES-1:0] slice_xbar_rsp,
    output logic            [NUM_SLICES-1:0] xbar_slice_rsp_ready,
    // Ports
    output logic            [ NUM_PORTS-1:0] xbar_port_rsp_valid,
    output slice_port_rsp_t [ NUM_PORTS-1:0] xbar_port_rsp,
    input  logic            [ NUM_PORTS-1:0] port_xbar_rsp_ready
);

  // Candidates of a port: the parks of the slices, then their output registers
  localparam int unsigned CANDIDATES = 2 * NUM_SLICES;

  logic            [NUM_SLICES-1:0]                 out_valid_q;
  slice_port_rsp_t [NUM_SLICES-1:0]                 out_q;
  logic            [NUM_SLICES-1:0]                 park_valid_q;
  slice_port_rsp_t [NUM_SLICES-1:0]                 park_q;
  slice_port_rsp_t [CANDIDATES-1:0]                 candidate;
  logic            [CANDIDATES-1:0]                 candidate_valid;
  logic            [CANDIDATES-1:0]                 candidate_taken;
  logic            [CANDIDATES-1:0]                 candidate_shown;
  logic            [ NUM_PORTS-1:0][CANDIDATES-1:0] port_grant;
  logic            [NUM_SLICES-1:0]                 out_taken;
  logic            [NUM_SLICES-1:0]                 park_taken;
  logic            [NUM_SLICES-1:0]                 out_parks;
  logic            [NUM_SLICES-1:0]                 out_free;
  logic            [NUM_SLICES-1:0][ NUM_PORTS-1:0] out_port_q;
  logic            [NUM_SLICES-1:0][ NUM_PORTS-1:0] park_port_q;
  logic            [CANDIDATES-1:0][ NUM_PORTS-1:0] candidate_port;

  assign candidate_valid = {out_valid_q, park_valid_q};
  assign candidate = {out_q, park_q};
  assign candidate_port = {out_port_q, park_port_q};

  // ---------------------------------------------------------------------------
  // Port side
  // ---------------------------------------------------------------------------
  always_comb begin
    candidate_taken = '0;
    candidate_shown = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (xbar_port_rsp_valid[port]) begin
        candidate_shown = candidate_shown | port_grant[port];
        if (port_xbar_rsp_ready[port]) begin
          candidate_taken = candidate_taken | port_grant[port];
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic            [CANDIDATES-1:0] request;
    logic            [CANDIDATES-1:0] park_request;
    logic            [CANDIDATES-1:0] arbiter_request;
    logic            [CANDIDATES-1:0] arbiter_grant;
    logic            [CANDIDATES-1:0] grant;
    logic            [CANDIDATES-1:0] held_grant_q;
    logic                             held_q;
    slice_port_rsp_t                  selected;

    for (genvar index = 0; index < CANDIDATES; index++) begin : g_request
      assign request[index] = candidate_valid[index] && candidate_port[index][port];
    end

    // Parks hold the older responses
    assign park_request = request & {{NUM_SLICES{1'b0}}, {NUM_SLICES{1'b1}}};
    assign arbiter_request = (park_request != '0) ? park_request : request;

    bth_rr_arb #(
        .N(CANDIDATES)
    ) u_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(arbiter_request),
        .advance(xbar_port_rsp_valid[port] && port_xbar_rsp_ready[port] && !held_q),
        .grant  (arbiter_grant)
    );

    assign grant = held_q ? held_grant_q : arbiter_grant;
    assign port_grant[port] = grant;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q       <= 1'b0;
        held_grant_q <= '0;
      end else begin
        held_q       <= xbar_port_rsp_valid[port] && !port_xbar_rsp_ready[port];
        held_grant_q <= grant;
      end
    end

    // One-hot select
    always_comb begin
      selected = '0;
      for (int index = 0; index < CANDIDATES; index++) begin
        if (grant[index]) begin
          selected = selected | candidate[index];
        end
      end
    end

    assign xbar_port_rsp_valid[port] = request != '0;
    assign xbar_port_rsp[port] = selected;
  end

  // ---------------------------------------------------------------------------
  // Slice side
  // ---------------------------------------------------------------------------
  assign park_taken = candidate_taken[NUM_SLICES-1:0];
  assign out_taken  = candidate_taken[CANDIDATES-1:NUM_SLICES];

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    // An output that no port takes moves to the park when it is empty or
    // leaving, unless a waiting port shows it
    assign out_parks[slice] = out_valid_q[slice] && !candidate_shown[NUM_SLICES+slice]
        && (!park_valid_q[slice] || park_taken[slice]);
    assign out_free[slice] = !out_valid_q[slice] || out_taken[slice] || out_parks[slice];
    assign xbar_slice_rsp_ready[slice] = slice_xbar_rsp_valid[slice] && out_free[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[slice]  <= 1'b0;
        park_valid_q[slice] <= 1'b0;
      end else begin
        if (out_free[slice]) begin
          out_valid_q[slice] <= slice_xbar_rsp_valid[slice];
        end
        if (out_parks[slice] || park_taken[slice]) begin
          park_valid_q[slice] <= out_parks[slice];
        end
      end
    end

    // The port of each register is also held decoded, so that a port's
    // requests start from flops
    always_ff @(posedge clk) begin
      if (xbar_slice_rsp_ready[slice]) begin
        out_q[slice] <= slice_xbar_rsp[slice];
        for (int port = 0; port < NUM_PORTS; port++) begin
          out_port_q[slice][port] <= slice_xbar_rsp[slice].requester.port == PORT_W'(port);
        end
      end
      if (out_parks[slice]) begin
        park_q[slice]      <= out_q[slice];
        park_port_q[slice] <= out_port_q[slice];
      end
    end
  end

endmodule
