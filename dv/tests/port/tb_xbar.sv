// Port-side crossbar unit test top: the request and the response crossbar
// side by side, driven by the C++ harness
module tb_xbar
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Requests
    input  logic            [ NUM_PORTS-1:0]                 port_xbar_req_valid,
    input  port_slice_req_t [ NUM_PORTS-1:0]                 port_xbar_req,
    input  logic            [ NUM_PORTS-1:0][SLICE_ID_W-1:0] port_xbar_req_slice,
    output logic            [ NUM_PORTS-1:0]                 xbar_port_req_ready,
    output logic            [NUM_SLICES-1:0]                 xbar_slice_req_valid,
    output port_slice_req_t [NUM_SLICES-1:0]                 xbar_slice_req,
    input  logic            [NUM_SLICES-1:0]                 slice_xbar_req_ready,
    // Responses
    input  logic            [NUM_SLICES-1:0]                 slice_xbar_rsp_valid,
    input  slice_port_rsp_t [NUM_SLICES-1:0]                 slice_xbar_rsp,
    output logic            [NUM_SLICES-1:0]                 xbar_slice_rsp_ready,
    output logic            [ NUM_PORTS-1:0]                 xbar_port_rsp_valid,
    output slice_port_rsp_t [ NUM_PORTS-1:0]                 xbar_port_rsp,
    input  logic            [ NUM_PORTS-1:0]                 port_xbar_rsp_ready
);

  bth_xbar_req #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_req (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (CFG_RESET),
      .port_xbar_req_valid (port_xbar_req_valid),
      .port_xbar_req       (port_xbar_req),
      .port_xbar_req_slice (port_xbar_req_slice),
      .xbar_port_req_ready (xbar_port_req_ready),
      .xbar_slice_req_valid(xbar_slice_req_valid),
      .xbar_slice_req      (xbar_slice_req),
      .slice_xbar_req_ready(slice_xbar_req_ready)
  );

  bth_xbar_rsp #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_rsp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_xbar_rsp_valid(slice_xbar_rsp_valid),
      .slice_xbar_rsp      (slice_xbar_rsp),
      .xbar_slice_rsp_ready(xbar_slice_rsp_ready),
      .xbar_port_rsp_valid (xbar_port_rsp_valid),
      .xbar_port_rsp       (xbar_port_rsp),
      .port_xbar_rsp_ready (port_xbar_rsp_ready)
  );

endmodule
