// Port-to-slice request crossbar. Each slice has a round-robin arbiter over
// the ports that address it and one output register on its side, which takes
// a new request whenever it is empty or the slice accepts the one it holds.
module bth_xbar_req
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Ports
    input  logic            [ NUM_PORTS-1:0]                 port_xbar_req_valid,
    input  port_slice_req_t [ NUM_PORTS-1:0]                 port_xbar_req,
    input  logic            [ NUM_PORTS-1:0][SLICE_ID_W-1:0] port_xbar_req_slice,
    output logic            [ NUM_PORTS-1:0]                 xbar_port_req_ready,
    // Slices
    output logic            [NUM_SLICES-1:0]                 xbar_slice_req_valid,
    output port_slice_req_t [NUM_SLICES-1:0]                 xbar_slice_req,
    input  logic            [NUM_SLICES-1:0]                 slice_xbar_req_ready
);

  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_request;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_grant;
  logic [NUM_SLICES-1:0]                slice_load;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    port_slice_req_t selected;
    logic            out_valid_q;
    port_slice_req_t out_req_q;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_request
      assign slice_request[slice][port] = port_xbar_req_valid[port]
          && port_xbar_req_slice[port] == SLICE_ID_W'(slice);
    end

    bth_rr_arb #(
        .N(NUM_PORTS)
    ) u_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(slice_request[slice]),
        .advance(slice_load[slice]),
        .grant  (slice_grant[slice])
    );

    assign slice_load[slice] = slice_request[slice] != '0
        && (!out_valid_q || slice_xbar_req_ready[slice]);

    // One-hot select
    always_comb begin
      selected = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (slice_grant[slice][port]) begin
          selected = selected | port_xbar_req[port];
        end
      end
    end

    // Output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (slice_load[slice] || slice_xbar_req_ready[slice]) begin
        out_valid_q <= slice_load[slice];
      end
    end

    always_ff @(posedge clk) begin
      if (slice_load[slice]) begin
        out_req_q <= selected;
      end
    end

    assign xbar_slice_req_valid[slice] = out_valid_q;
    assign xbar_slice_req[slice] = out_req_q;
  end

  // A port is taken by the slice it addresses
  always_comb begin
    xbar_port_req_ready = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (slice_load[slice]) begin
        xbar_port_req_ready = xbar_port_req_ready | slice_grant[slice];
      end
    end
  end

endmodule
