// Request crossbar: every request a port hands over leaves toward the slice
// it names exactly once, in order, and unchanged, and outputs hold until taken
module bth_xbar_req_chk
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic            [ NUM_PORTS-1:0]                 port_xbar_req_valid,
    input port_slice_req_t [ NUM_PORTS-1:0]                 port_xbar_req,
    input logic            [ NUM_PORTS-1:0][SLICE_ID_W-1:0] port_xbar_req_slice,
    input logic            [ NUM_PORTS-1:0]                 xbar_port_req_ready,
    input logic            [NUM_SLICES-1:0]                 xbar_slice_req_valid,
    input port_slice_req_t [NUM_SLICES-1:0]                 xbar_slice_req,
    input logic            [NUM_SLICES-1:0]                 slice_xbar_req_ready
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  a_ready_only_when_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      (xbar_port_req_ready & ~port_xbar_req_valid) == '0)
  else $error("request crossbar ready without a request");

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [NUM_PORTS-1:0] taken;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign taken[port] = port_xbar_req_valid[port] && xbar_port_req_ready[port]
          && port_xbar_req_slice[port] == SLICE_ID_W'(slice);
    end

    a_one_port_per_slice :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(taken))
    else $error("slice %0d takes two requests in a cycle", slice);

    bth_handshake_chk #(
        .WIDTH($bits(port_slice_req_t))
    ) u_out_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (xbar_slice_req_valid[slice]),
        .ready  (slice_xbar_req_ready[slice]),
        .payload(xbar_slice_req[slice])
    );

    // Requests in flight toward this slice, oldest first
    port_slice_req_t flight_q[$];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q.delete();
      end else begin
        if (xbar_slice_req_valid[slice] && slice_xbar_req_ready[slice]) begin
          a_no_duplicate :
          assert (flight_q.size() != 0)
          else $error("slice %0d gets a request that no port sent", slice);
          if (flight_q.size() != 0) begin
            a_no_change :
            assert (flight_q[0] == xbar_slice_req[slice])
            else $error("slice %0d gets a request other than the next one sent", slice);
            void'(flight_q.pop_front());
          end
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (taken[port]) begin
            flight_q.push_back(port_xbar_req[port]);
          end
        end
      end
    end

    // One output register, so a request is never held back behind another
    a_no_loss :
    assert property (@(posedge clk) disable iff (checks_off)
        flight_q.size() <= 1 && (flight_q.size() == 1) == xbar_slice_req_valid[slice])
    else $error("slice %0d output does not match the requests in flight", slice);
  end

endmodule
