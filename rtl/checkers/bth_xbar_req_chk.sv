// Request crossbar: every request a port hands over leaves toward the slice
// it names exactly once, unchanged and in that port's order, and outputs hold
// until taken
module bth_xbar_req_chk
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned LOAD_DEPTH = 15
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

  // Requests are matched to their port by the requester field
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_requester
    // A queue keeps only the header of a load behind its first entry
    a_load_without_data :
    assert property (@(posedge clk) disable iff (checks_off)
        port_xbar_req_valid[port] && port_xbar_req[port].op == REQ_LOAD
        |-> port_xbar_req[port].data == '0 && port_xbar_req[port].atom_op == ATOM_NONE
            && !port_xbar_req[port].atom_wide && port_xbar_req[port].atom_offset == '0)
    else $error("port %0d sends a load with data or atomic fields", port);

    // The load entries keep a load's bytes as the ends of one run
    a_load_mask_run :
    assert property (@(posedge clk) disable iff (checks_off)
        port_xbar_req_valid[port] && port_xbar_req[port].op == REQ_LOAD
        |-> port_xbar_req[port].mask != '0
            && ((port_xbar_req[port].mask + (port_xbar_req[port].mask & (~port_xbar_req[port].mask
                 + MASK_W'(1)))) & port_xbar_req[port].mask) == '0)
    else $error("port %0d sends a load whose bytes are not one run", port);

    a_requester_is_port :
    assert property (@(posedge clk) disable iff (checks_off)
        port_xbar_req_valid[port] |-> port_xbar_req[port].requester.port == PORT_W'(port))
    else $error("port %0d names another port as requester", port);
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [NUM_PORTS-1:0] taken;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign taken[port] = port_xbar_req_valid[port] && xbar_port_req_ready[port]
          && port_xbar_req_slice[port] == SLICE_ID_W'(slice);
    end

    bth_handshake_chk #(
        .WIDTH($bits(port_slice_req_t))
    ) u_out_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (xbar_slice_req_valid[slice]),
        .ready  (slice_xbar_req_ready[slice]),
        .payload(xbar_slice_req[slice])
    );

    // Requests in flight from each port toward this slice, oldest first. Each
    // port keeps its own order, and ports may pass one another.
    port_slice_req_t flight_q[NUM_PORTS][$];
    int unsigned in_flight;

    always_comb begin
      in_flight = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        in_flight += flight_q[port].size();
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          flight_q[port].delete();
        end
      end else begin
        if (xbar_slice_req_valid[slice] && slice_xbar_req_ready[slice]) begin
          automatic int unsigned source = int'(xbar_slice_req[slice].requester.port);
          a_known_source :
          assert (source < NUM_PORTS && flight_q[source].size() != 0)
          else $error("slice %0d gets a request that no port sent", slice);
          if (source < NUM_PORTS && flight_q[source].size() != 0) begin
            a_no_change :
            assert (flight_q[source][0] == xbar_slice_req[slice])
            else
              $error(
                  "slice %0d gets a request other than the next one port %0d sent", slice, source
              );
            void'(flight_q[source].pop_front());
          end
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (taken[port]) begin
            flight_q[port].push_back(port_xbar_req[port]);
          end
        end
      end
    end

    // A head and the load entries per port and one output register, so a
    // slice never has more in flight, and its output is idle only when nothing
    // is in flight
    a_no_loss :
    assert property (@(posedge clk) disable iff (checks_off)
        in_flight <= (LOAD_DEPTH + 1) * NUM_PORTS + 1
        && (in_flight != 0) == xbar_slice_req_valid[slice])
    else $error("slice %0d output does not match the requests in flight", slice);

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_depth
      a_parked_bound :
      assert property (@(posedge clk) disable iff (checks_off)
          flight_q[port].size() <= LOAD_DEPTH + 2)
      else
        $error(
            "port %0d has more than %0d requests in flight toward slice %0d", port, LOAD_DEPTH + 2,
            slice
        );

      // Behind the first parked request of a port only loads wait
      for (genvar entry = 2; entry < LOAD_DEPTH + 2; entry++) begin : g_entry
        a_later_is_load :
        assert property (@(posedge clk) disable iff (checks_off)
            flight_q[port].size() > entry |-> flight_q[port][entry].op == REQ_LOAD)
        else
          $error(
              "port %0d parks a request other than a load behind its first toward slice %0d", port,
              slice
          );
      end

      c_load_parked_second :
      cover property (@(posedge clk) disable iff (checks_off) flight_q[port].size() == 3);

      c_loads_parked_all :
      cover property (@(posedge clk) disable iff (checks_off)
          flight_q[port].size() == LOAD_DEPTH + 2);
    end
  end


  // Cover points, slice contention
  logic contended;

  always_comb begin
    contended = 1'b0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      for (int b = a + 1; b < NUM_PORTS; b++) begin
        contended |= port_xbar_req_valid[a] && port_xbar_req_valid[b] && port_xbar_req_slice[a] == port_xbar_req_slice[b];
      end
    end
  end

  c_ports_contend :
  cover property (@(posedge clk) disable iff (checks_off) contended);

endmodule
