// Slice-to-port response crossbar, routed by the requester's port. Each port
// has a round-robin arbiter over the slices and one output register on its
// side.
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

  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] port_request;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] port_grant;
  logic [NUM_PORTS-1:0]                 port_load;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    slice_port_rsp_t selected;
    logic            out_valid_q;
    slice_port_rsp_t out_rsp_q;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_request
      assign port_request[port][slice] = slice_xbar_rsp_valid[slice]
          && slice_xbar_rsp[slice].requester.port == PORT_W'(port);
    end

    bth_rr_arb #(
        .N(NUM_SLICES)
    ) u_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(port_request[port]),
        .advance(port_load[port]),
        .grant  (port_grant[port])
    );

    assign port_load[port] = port_request[port] != '0
        && (!out_valid_q || port_xbar_rsp_ready[port]);

    // One-hot select
    always_comb begin
      selected = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (port_grant[port][slice]) begin
          selected = selected | slice_xbar_rsp[slice];
        end
      end
    end

    // Output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (port_load[port] || port_xbar_rsp_ready[port]) begin
        out_valid_q <= port_load[port];
      end
    end

    always_ff @(posedge clk) begin
      if (port_load[port]) begin
        out_rsp_q <= selected;
      end
    end

    assign xbar_port_rsp_valid[port] = out_valid_q;
    assign xbar_port_rsp[port] = out_rsp_q;
  end

  // A slice is taken by the port its response names
  always_comb begin
    xbar_slice_rsp_ready = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_load[port]) begin
        xbar_slice_rsp_ready = xbar_slice_rsp_ready | port_grant[port];
      end
    end
  end

endmodule
