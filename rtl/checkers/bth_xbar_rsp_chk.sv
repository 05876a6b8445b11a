// Response crossbar: every response a slice hands over reaches the port it
// names exactly once, in order among those of one slice, and unchanged, and
// outputs hold until taken
module bth_xbar_rsp_chk
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic            [NUM_SLICES-1:0] slice_xbar_rsp_valid,
    input slice_port_rsp_t [NUM_SLICES-1:0] slice_xbar_rsp,
    input logic            [NUM_SLICES-1:0] xbar_slice_rsp_ready,
    input logic            [ NUM_PORTS-1:0] xbar_port_rsp_valid,
    input slice_port_rsp_t [ NUM_PORTS-1:0] xbar_port_rsp,
    input logic            [ NUM_PORTS-1:0] port_xbar_rsp_ready
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  a_ready_only_when_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      (xbar_slice_rsp_ready & ~slice_xbar_rsp_valid) == '0)
  else $error("response crossbar ready without a response");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_SLICES-1:0] taken;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign taken[slice] = slice_xbar_rsp_valid[slice] && xbar_slice_rsp_ready[slice]
          && slice_xbar_rsp[slice].requester.port == PORT_W'(port);
    end

    a_routed :
    assert property (@(posedge clk) disable iff (checks_off)
        xbar_port_rsp_valid[port] |-> xbar_port_rsp[port].requester.port == PORT_W'(port))
    else $error("port %0d gets another port's response", port);

    bth_handshake_chk #(
        .WIDTH($bits(slice_port_rsp_t))
    ) u_out_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (xbar_port_rsp_valid[port]),
        .ready  (port_xbar_rsp_ready[port]),
        .payload(xbar_port_rsp[port])
    );

    // Responses in flight toward this port, oldest first for each slice
    slice_port_rsp_t flight_q[NUM_SLICES][$];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          flight_q[slice].delete();
        end
      end else begin
        automatic int in_flight = 0;
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          in_flight += flight_q[slice].size();
        end
        a_no_loss :
        assert ((in_flight != 0) == xbar_port_rsp_valid[port] && in_flight <= 2 * NUM_SLICES)
        else $error("port %0d output does not match the responses in flight", port);
        if (xbar_port_rsp_valid[port] && port_xbar_rsp_ready[port]) begin
          automatic bit found = 1'b0;
          for (int slice = 0; slice < NUM_SLICES; slice++) begin
            if (!found && flight_q[slice].size() != 0 && flight_q[slice][0] == xbar_port_rsp[port]) begin
              void'(flight_q[slice].pop_front());
              found = 1'b1;
            end
          end
          a_no_change :
          assert (found)
          else $error("port %0d gets a response other than the next one of a slice", port);
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (taken[slice]) begin
            flight_q[slice].push_back(slice_xbar_rsp[slice]);
          end
        end
      end
    end
  end

endmodule
