// Request crossbar: every request a port hands over leaves toward the slice
// it names exactly once and unchanged, in that port's order among requests of
// the same home link under the map of their acceptance, and outputs hold
// until taken. A load may pass older loads of the other link, and the oldest
// request of a port toward a slice is passed at most LINK_PATIENCE times in a
// row, because a younger request reaches the head or the output register only
// by a refill that passes it.
module bth_xbar_req_chk
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned LOAD_DEPTH = 15,
    parameter int unsigned LINK_PATIENCE = 2
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input cfg_t                                             cfg,
    input logic            [ NUM_PORTS-1:0]                 port_xbar_req_valid,
    input port_slice_req_t [ NUM_PORTS-1:0]                 port_xbar_req,
    input logic            [ NUM_PORTS-1:0][SLICE_ID_W-1:0] port_xbar_req_slice,
    input logic            [ NUM_PORTS-1:0]                 xbar_port_req_ready,
    input logic            [NUM_SLICES-1:0]                 xbar_slice_req_valid,
    input port_slice_req_t [NUM_SLICES-1:0]                 xbar_slice_req,
    input logic            [NUM_SLICES-1:0]                 slice_xbar_req_ready,
    // Internal state
    input logic            [NUM_SLICES-1:0][ NUM_PORTS-1:0] head_valid,
    input logic            [NUM_SLICES-1:0][ NUM_PORTS-1:0] pool_has_slice
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  // A load waits in the pool only behind a head of its slice
  a_pool_behind_head :
  assert property (@(posedge clk) disable iff (checks_off) (pool_has_slice & ~head_valid) == '0)
  else $error("request crossbar holds a load in its pool behind a free head");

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
    // Home link of each, under the map of its acceptance
    logic [LINK_ID_W-1:0] flight_link_q[NUM_PORTS][$];
    int unsigned passes_q[NUM_PORTS];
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
          flight_link_q[port].delete();
          passes_q[port] <= 0;
        end
      end else begin
        if (xbar_slice_req_valid[slice] && slice_xbar_req_ready[slice]) begin
          automatic int unsigned source = int'(xbar_slice_req[slice].requester.port);
          a_known_source :
          assert (source < NUM_PORTS && flight_q[source].size() != 0)
          else $error("slice %0d gets a request that no port sent", slice);
          if (source < NUM_PORTS && flight_q[source].size() != 0) begin
            automatic int found = -1;
            automatic int unsigned passes_now;
            for (int entry = 0; entry < flight_q[source].size(); entry++) begin
              if (found < 0 && flight_q[source][entry] == xbar_slice_req[slice]) begin
                found = entry;
              end
            end
            a_no_change :
            assert (found >= 0)
            else
              $error(
                  "slice %0d gets a request other than the next one of its link port %0d sent",
                  slice, source
              );
            // Only loads pass, only loads are passed, and nothing older of
            // its link is still in flight
            for (int entry = 0; entry < found; entry++) begin
              a_pass_loads :
              assert (xbar_slice_req[slice].op == REQ_LOAD && flight_q[source][entry].op == REQ_LOAD)
              else $error("slice %0d gets a request of port %0d past another that is not a load",
                          slice, source);
              a_link_order :
              assert (flight_link_q[source][entry] != flight_link_q[source][found])
              else $error("slice %0d gets a request of port %0d past an older one of its link",
                          slice, source);
            end
            passes_now = found > 0 ? passes_q[source] + 1 : 0;
            passes_q[source] <= passes_now;
            a_pass_bound :
            assert (passes_now <= LINK_PATIENCE)
            else $error("the oldest request of port %0d toward slice %0d is passed %0d times",
                        source, slice, passes_now);
            if (found >= 0) begin
              flight_q[source].delete(found);
              flight_link_q[source].delete(found);
            end
          end
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (taken[port]) begin
            flight_q[port].push_back(port_xbar_req[port]);
            flight_link_q[port].push_back(cfg_home_link(cfg, port_xbar_req[port].line_addr));
          end
        end
      end
    end

    // A head per port, the pool of each port, whose loads for one slice may
    // fill it, and one output register, so a slice never has more in flight,
    // and its output is idle only when nothing is in flight
    a_no_loss :
    assert property (@(posedge clk) disable iff (checks_off)
        in_flight <= (LOAD_DEPTH * NUM_SLICES + 1) * NUM_PORTS + 1
        && (in_flight != 0) == xbar_slice_req_valid[slice])
    else $error("slice %0d output does not match the requests in flight", slice);

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_depth
      a_parked_bound :
      assert property (@(posedge clk) disable iff (checks_off)
          flight_q[port].size() <= LOAD_DEPTH * NUM_SLICES + 2)
      else
        $error(
            "port %0d has more than %0d requests in flight toward slice %0d", port,
            LOAD_DEPTH * NUM_SLICES + 2,
            slice
        );

      // Behind the first parked request of a port only loads wait
      for (genvar entry = 2; entry < LOAD_DEPTH * NUM_SLICES + 2; entry++) begin : g_entry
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
          flight_q[port].size() == LOAD_DEPTH * NUM_SLICES + 2);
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
