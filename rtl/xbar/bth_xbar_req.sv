// Port-to-slice request crossbar. Every port has a queue toward each slice,
// so a request to a slice that is slow to take it waits there while the port
// goes on sending to the other slices. A queue holds one request of any kind
// and, behind it, up to fifteen loads. A load carries no data, and the port
// forms its byte mask as one run of bytes, so a load entry keeps its header
// with the first and last byte of the run. A port is taken whenever its queue toward the
// addressed slice has room for the request at the start of the cycle, which
// keeps slice ready out of port ready. Each slice has a round-robin arbiter
// over the queue heads, where a request into an empty queue may win in the
// cycle it arrives, and one output register.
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

  // Fields of a load
  typedef struct packed {
    scope_e                   scope;
    ctx_t                     ctx;
    line_addr_t               line_addr;
    logic [LINE_OFFSET_W-1:0] first;
    logic [LINE_OFFSET_W-1:0] last;
    requester_t               requester;
  } load_header_t;

  function automatic port_slice_req_t load_request(load_header_t header);
    port_slice_req_t request;
    request = '0;
    request.op = REQ_LOAD;
    request.scope = header.scope;
    request.ctx = header.ctx;
    request.line_addr = header.line_addr;
    for (int index = 0; index < MASK_W; index++) begin
      request.mask[index] = LINE_OFFSET_W'(index) >= header.first
          && LINE_OFFSET_W'(index) <= header.last;
    end
    request.atom_op = ATOM_NONE;
    request.requester = header.requester;
    return request;
  endfunction

  // Load entries behind the head of a queue
  localparam int unsigned LOAD_DEPTH = 15;
  localparam int unsigned LOAD_INDEX_W = $clog2(LOAD_DEPTH);
  localparam int unsigned LOAD_COUNT_W = $clog2(LOAD_DEPTH + 1);

  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] head_valid_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] tail_valid_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] tail_full_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_request;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_grant;
  logic [NUM_SLICES-1:0]                slice_load;
  logic [ NUM_PORTS-1:0]                port_take;
  load_header_t [NUM_PORTS-1:0]         port_header;

  // Port accept on queue occupancy
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_take[port] = 1'b0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (port_xbar_req_slice[port] == SLICE_ID_W'(slice)) begin
          port_take[port] = port_xbar_req_valid[port] && !tail_full_q[slice][port]
              && (!head_valid_q[slice][port] || port_xbar_req[port].op == REQ_LOAD);
        end
      end
    end
  end

  assign xbar_port_req_ready = port_take;

  // Load header of each port, with the ends of its byte run
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_header[port] = '{
          scope: port_xbar_req[port].scope,
          ctx: port_xbar_req[port].ctx,
          line_addr: port_xbar_req[port].line_addr,
          first: '0,
          last: '0,
          requester: port_xbar_req[port].requester
      };
      for (int index = MASK_W - 1; index >= 0; index--) begin
        if (port_xbar_req[port].mask[index]) begin
          port_header[port].first = LINE_OFFSET_W'(index);
        end
      end
      for (int index = 0; index < MASK_W; index++) begin
        if (port_xbar_req[port].mask[index]) begin
          port_header[port].last = LINE_OFFSET_W'(index);
        end
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    port_slice_req_t                 selected;
    logic                            out_valid_q;
    port_slice_req_t                 out_req_q;
    logic            [NUM_PORTS-1:0] arriving;
    port_slice_req_t [NUM_PORTS-1:0] candidate;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
      port_slice_req_t                    head_q;
      load_header_t    [LOAD_DEPTH-1:0]   tail_q;
      logic            [LOAD_COUNT_W-1:0] tail_count_q;
      logic            [LOAD_INDEX_W-1:0] tail_read_q;
      logic            [LOAD_INDEX_W-1:0] tail_write_q;
      load_header_t                       oldest_header;
      logic                               leave;
      logic                               promote;
      logic                               head_write;
      logic                               tail_push;
      logic                               tail_count_next;
      logic            [LOAD_COUNT_W-1:0] tail_count_after;

      assign arriving[port] = port_take[port] && port_xbar_req_slice[port] == SLICE_ID_W'(slice);
      assign slice_request[slice][port] = head_valid_q[slice][port] || arriving[port];
      assign leave = slice_load[slice] && slice_grant[slice][port];

      // The oldest load moves up when the head leaves. An arriving request is
      // parked only if it does not leave at once, at the head if that is free
      // and no load waits.
      assign promote = leave && tail_valid_q[slice][port];
      assign head_write = arriving[port]
          && (head_valid_q[slice][port] ? leave && !tail_valid_q[slice][port] : !leave);
      assign tail_push = arriving[port] && head_valid_q[slice][port]
          && (!leave || tail_valid_q[slice][port]);
      assign tail_count_next = tail_push || promote;

      // Oldest load, by a select over the rows that exist
      always_comb begin
        oldest_header = '0;
        for (int row = 0; row < LOAD_DEPTH; row++) begin
          if (tail_read_q == LOAD_INDEX_W'(row)) begin
            oldest_header = tail_q[row];
          end
        end
      end

      always_comb begin
        tail_count_after = tail_count_q;
        if (tail_push && !promote) begin
          tail_count_after = tail_count_q + LOAD_COUNT_W'(1);
        end else if (promote && !tail_push) begin
          tail_count_after = tail_count_q - LOAD_COUNT_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid_q[slice][port] <= 1'b0;
          tail_valid_q[slice][port] <= 1'b0;
          tail_full_q[slice][port]  <= 1'b0;
          tail_count_q              <= '0;
          tail_read_q               <= '0;
          tail_write_q              <= '0;
        end else begin
          if (slice_request[slice][port]) begin
            head_valid_q[slice][port] <= !leave || tail_valid_q[slice][port]
                || (arriving[port] && head_valid_q[slice][port]);
          end
          if (tail_count_next) begin
            tail_count_q              <= tail_count_after;
            tail_valid_q[slice][port] <= tail_count_after != '0;
            tail_full_q[slice][port]  <= tail_count_after == LOAD_COUNT_W'(LOAD_DEPTH);
          end
          if (tail_push) begin
            tail_write_q <= (tail_write_q == LOAD_INDEX_W'(LOAD_DEPTH - 1)) ? '0
                : tail_write_q + LOAD_INDEX_W'(1);
          end
          if (promote) begin
            tail_read_q <= (tail_read_q == LOAD_INDEX_W'(LOAD_DEPTH - 1)) ? '0
                : tail_read_q + LOAD_INDEX_W'(1);
          end
        end
      end

      // The queues are written and read independently in the same cycle, so
      // they stay in flops rather than share a macro
      always_ff @(posedge clk) begin
        if (promote) begin
          head_q <= load_request(oldest_header);
        end else if (head_write) begin
          head_q <= port_xbar_req[port];
        end
        // The row is written without the late leave, because a header that
        // goes to the head instead stays beyond the count
        if (arriving[port] && head_valid_q[slice][port]) begin
          tail_q[tail_write_q] <= port_header[port];
        end
      end

      assign candidate[port] = head_valid_q[slice][port] ? head_q : port_xbar_req[port];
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

    // One-hot select, the parked request ahead of an arriving one
    always_comb begin
      selected = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (slice_grant[slice][port]) begin
          selected = selected | candidate[port];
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

endmodule
