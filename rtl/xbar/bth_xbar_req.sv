// Port-to-slice request crossbar. Every port has a head register toward each
// slice and one pool of load entries that its heads share, so a request for a
// busy slice waits there while the port goes on with the other slices. A
// head holds one request of any kind. The pool holds 22 loads per slice,
// any slice may fill it, and its rows stay in age order. A load carries no
// data, and the port forms its byte mask as one run of bytes, so a pool entry
// keeps the load's header with the first and last byte of the run, and the
// slice and home link of its line. A port is taken when its head toward the
// addressed slice is free, or for a load when its pool has room, which keeps
// slice ready out of port ready.
//
// When a head leaves, the oldest load of the pool for that slice moves up,
// unless the slice took fewer loads for one home link over the last
// LINK_WINDOW cycles and the pool holds a load of that link for the slice.
// Then the oldest such load moves up, at most LINK_PATIENCE times in a row
// past an older load of the slice. Loads of one line share slice and link
// while the address map stays, so they keep their order. Each slice has a
// round-robin arbiter over the heads, where a request into a free head may
// win in the cycle it arrives, and one output register.
module bth_xbar_req
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS  = BUILD_LINKS
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  cfg_t                                             cfg,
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

  // A pool entry: a load header with the slice and home link of its line
  typedef struct packed {
    logic [SLICE_ID_W-1:0] slice;
    logic [LINK_ID_W-1:0]  link;
    load_header_t          header;
  } pool_entry_t;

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

  // Load entries per port, twenty-two per slice, oldest at row 0
  localparam int unsigned LOAD_DEPTH = 22;
  localparam int unsigned POOL_DEPTH = LOAD_DEPTH * NUM_SLICES;
  localparam int unsigned POOL_COUNT_W = $clog2(POOL_DEPTH + 1);
  localparam int unsigned SHIFT_W = $clog2(NUM_SLICES + 1);
  // Link balance: the window of handed-over loads and the passes in a row
  localparam int unsigned LINK_WINDOW = 64;
  localparam int unsigned LINK_WINDOW_W = $clog2(LINK_WINDOW);
  localparam int unsigned LINK_DIFF_W = $clog2(LINK_WINDOW + 1) + 1;
  localparam int unsigned LINK_PATIENCE = 2;
  localparam int unsigned PATIENCE_W = $clog2(LINK_PATIENCE + 1);

  logic         [NUM_SLICES-1:0][NUM_PORTS-1:0] head_valid_q;
  logic         [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_request;
  logic         [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_grant;
  logic         [NUM_SLICES-1:0][NUM_PORTS-1:0] arriving;
  logic         [NUM_SLICES-1:0][NUM_PORTS-1:0] leave;
  logic         [NUM_SLICES-1:0][NUM_PORTS-1:0] promote;
  logic         [NUM_SLICES-1:0][NUM_PORTS-1:0] pool_has_slice_q;
  load_header_t [NUM_SLICES-1:0][NUM_PORTS-1:0] promote_header;
  logic         [NUM_SLICES-1:0]                slice_load;
  logic         [NUM_SLICES-1:0][LINK_ID_W-1:0] want_link_q;
  logic         [NUM_SLICES-1:0]                want_valid_q;
  logic         [ NUM_PORTS-1:0]                pool_full_q;
  logic         [ NUM_PORTS-1:0]                port_take;
  load_header_t [ NUM_PORTS-1:0]                port_header;

  // Port accept on pool room and head occupancy
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_take[port] = 1'b0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (port_xbar_req_slice[port] == SLICE_ID_W'(slice)) begin
          port_take[port] = port_xbar_req_valid[port] && (!head_valid_q[slice][port]
              || (port_xbar_req[port].op == REQ_LOAD && !pool_full_q[port]));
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

  // Pool of each port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pool
    pool_entry_t [POOL_DEPTH-1:0]                   pool_q;
    logic        [POOL_DEPTH-1:0]                   valid_q;
    logic        [POOL_COUNT_W-1:0]                 count_q;
    logic        [NUM_SLICES-1:0][PATIENCE_W-1:0]   passes_q;
    logic        [NUM_SLICES-1:0][POOL_DEPTH-1:0]   pick;
    logic        [NUM_SLICES-1:0]                   passed;
    pool_entry_t [POOL_DEPTH:0]                     extended;
    logic        [POOL_DEPTH:0]                     removed;
    logic        [POOL_DEPTH:0]                     extended_valid;
    logic        [NUM_SLICES-1:0][POOL_DEPTH:0]     beyond_pick;
    logic        [POOL_DEPTH:0][SHIFT_W-1:0]        removed_below;
    logic        [NUM_SLICES-1:0][POOL_COUNT_W-1:0] slice_count_q;
    logic        [NUM_SLICES-1:0][POOL_COUNT_W-1:0] slice_count_next;
    pool_entry_t [POOL_DEPTH-1:0]                   pool_next;
    logic        [POOL_DEPTH-1:0]                   valid_next;
    logic        [NUM_SLICES-1:0]                   has_slice_next;
    logic                                           push;
    logic                                           change;
    logic        [POOL_COUNT_W-1:0]                 count_next;
    pool_entry_t                                    push_entry;

    // The pick of each slice, from flops only: the oldest load of the slice,
    // or the oldest of the wanted link while passes are left
    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        logic [POOL_DEPTH-1:0] of_slice;
        logic [POOL_DEPTH-1:0] of_link;
        logic [POOL_DEPTH-1:0] oldest;
        logic [POOL_DEPTH-1:0] oldest_of_link;
        logic                  seen;
        logic                  seen_of_link;
        for (int row = 0; row < POOL_DEPTH; row++) begin
          of_slice[row] = valid_q[row] && pool_q[row].slice == SLICE_ID_W'(slice);
          of_link[row] = of_slice[row] && pool_q[row].link == want_link_q[slice];
        end
        oldest = '0;
        oldest_of_link = '0;
        seen = 1'b0;
        seen_of_link = 1'b0;
        for (int row = 0; row < POOL_DEPTH; row++) begin
          oldest[row] = of_slice[row] && !seen;
          oldest_of_link[row] = of_link[row] && !seen_of_link;
          seen |= of_slice[row];
          seen_of_link |= of_link[row];
        end
        if (want_valid_q[slice] && seen_of_link
            && passes_q[slice] != PATIENCE_W'(LINK_PATIENCE)) begin
          pick[slice] = oldest_of_link;
        end else begin
          pick[slice] = oldest;
        end
        passed[slice] = pick[slice] != oldest;
        promote_header[slice][port] = '0;
        for (int row = 0; row < POOL_DEPTH; row++) begin
          if (pick[slice][row]) begin
            promote_header[slice][port] = promote_header[slice][port] | pool_q[row].header;
          end
        end
      end
    end

    // A load is pushed when it cannot take its head in this cycle
    always_comb begin
      push = 1'b0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        push |= arriving[slice][port] && head_valid_q[slice][port]
            && (!leave[slice][port] || pool_has_slice_q[slice][port]);
      end
    end

    always_comb begin
      push_entry = '{
          slice: port_xbar_req_slice[port],
          link: cfg_home_link(cfg, port_xbar_req[port].line_addr),
          header: port_header[port]
      };
    end

    // The pushed load stands at row count behind the others, then the rows
    // that go to a head close up, by at most one row per slice. The late
    // promotes only gate masks that come from flops, so that slice ready
    // meets no long count on its way to the rows.
    always_comb begin
      for (int row = 0; row < POOL_DEPTH; row++) begin
        extended[row] = (count_q == POOL_COUNT_W'(row)) ? push_entry : pool_q[row];
        extended_valid[row] = valid_q[row] || (push && count_q == POOL_COUNT_W'(row));
      end
      extended[POOL_DEPTH] = push_entry;
      extended_valid[POOL_DEPTH] = push && count_q == POOL_COUNT_W'(POOL_DEPTH);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        logic seen;
        seen = 1'b0;
        for (int row = 0; row <= POOL_DEPTH; row++) begin
          beyond_pick[slice][row] = seen;
          seen |= row < POOL_DEPTH && pick[slice][row];
        end
      end
    end

    always_comb begin
      for (int row = 0; row <= POOL_DEPTH; row++) begin
        removed[row] = 1'b0;
        removed_below[row] = '0;
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (promote[slice][port]) begin
            removed[row] |= row < POOL_DEPTH && pick[slice][row];
            removed_below[row] = removed_below[row] + SHIFT_W'(beyond_pick[slice][row]);
          end
        end
      end
      for (int row = 0; row < POOL_DEPTH; row++) begin
        pool_next[row] = '0;
        valid_next[row] = 1'b0;
        for (int shift = 0; shift <= NUM_SLICES; shift++) begin
          if (row + shift <= POOL_DEPTH) begin
            if (!removed[row+shift] && removed_below[row+shift] == SHIFT_W'(shift)) begin
              pool_next[row] = pool_next[row] | extended[row+shift];
              valid_next[row] = valid_next[row] | extended_valid[row+shift];
            end
          end
        end
      end
    end

    always_comb begin
      count_next = count_q;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (promote[slice][port]) begin
          count_next = count_next - POOL_COUNT_W'(1);
        end
      end
      if (push) begin
        count_next = count_next + POOL_COUNT_W'(1);
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        has_slice_next[slice] = (push && push_entry.slice == SLICE_ID_W'(slice))
            || (promote[slice][port] ? slice_count_q[slice] > POOL_COUNT_W'(1)
                : pool_has_slice_q[slice][port]);
        slice_count_next[slice] = slice_count_q[slice];
        if (promote[slice][port]) begin
          slice_count_next[slice] = slice_count_next[slice] - POOL_COUNT_W'(1);
        end
        if (push && push_entry.slice == SLICE_ID_W'(slice)) begin
          slice_count_next[slice] = slice_count_next[slice] + POOL_COUNT_W'(1);
        end
      end
    end

    always_comb begin
      change = push;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        change |= promote[slice][port];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q           <= '0;
        count_q           <= '0;
        slice_count_q     <= '0;
        pool_full_q[port] <= 1'b0;
        passes_q          <= '0;
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          pool_has_slice_q[slice][port] <= 1'b0;
        end
      end else begin
        if (change) begin
          valid_q           <= valid_next;
          count_q           <= count_next;
          slice_count_q     <= slice_count_next;
          pool_full_q[port] <= count_next == POOL_COUNT_W'(POOL_DEPTH);
          for (int slice = 0; slice < NUM_SLICES; slice++) begin
            pool_has_slice_q[slice][port] <= has_slice_next[slice];
          end
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (promote[slice][port]) begin
            passes_q[slice] <= passed[slice] ? passes_q[slice] + PATIENCE_W'(1) : '0;
          end
        end
      end
    end

    // The rows are written and closed up in the same cycle, so they stay in
    // flops rather than share a macro
    always_ff @(posedge clk) begin
      if (change) begin
        pool_q <= pool_next;
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    port_slice_req_t                 selected;
    logic                            out_valid_q;
    port_slice_req_t                 out_req_q;
    port_slice_req_t [NUM_PORTS-1:0] candidate;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_head
      port_slice_req_t head_q;
      logic            head_write;

      assign arriving[slice][port] = port_take[port]
          && port_xbar_req_slice[port] == SLICE_ID_W'(slice);
      assign slice_request[slice][port] = head_valid_q[slice][port] || arriving[slice][port];
      assign leave[slice][port] = slice_load[slice] && slice_grant[slice][port];

      // A load of the pool moves up when the head leaves. An arriving request
      // takes the head only if it does not leave at once, the head is free or
      // leaves, and no load of this slice waits in the pool.
      assign promote[slice][port] = leave[slice][port] && pool_has_slice_q[slice][port];
      assign head_write = arriving[slice][port]
          && (head_valid_q[slice][port] ? leave[slice][port] && !pool_has_slice_q[slice][port]
              : !leave[slice][port]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid_q[slice][port] <= 1'b0;
        end else if (slice_request[slice][port]) begin
          head_valid_q[slice][port] <= !leave[slice][port] || pool_has_slice_q[slice][port]
              || (arriving[slice][port] && head_valid_q[slice][port]);
        end
      end

      always_ff @(posedge clk) begin
        if (promote[slice][port]) begin
          head_q <= load_request(promote_header[slice][port]);
        end else if (head_write) begin
          head_q <= port_xbar_req[port];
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

    // Link balance over the loads this slice took in the last LINK_WINDOW
    // cycles, as the count of link 0 less that of link 1. The wanted link is
    // the one with fewer, and none is wanted on a tie.
    if (NUM_LINKS > 1) begin : g_balance
      logic [LINK_WINDOW-1:0][1:0]       window_q;
      logic [LINK_WINDOW_W-1:0]          window_index_q;
      logic signed [LINK_DIFF_W-1:0]     diff_q;
      logic signed [LINK_DIFF_W-1:0]     diff_next;
      logic [1:0]                        handed;
      logic [1:0]                        expired;
      logic                              taken_load;
      logic [LINK_ID_W-1:0]              taken_link;

      assign taken_load = out_valid_q && slice_xbar_req_ready[slice] && out_req_q.op == REQ_LOAD;
      assign taken_link = cfg_home_link(cfg, out_req_q.line_addr);
      assign handed = {taken_load && taken_link != '0, taken_load && taken_link == '0};
      assign expired = window_q[window_index_q];

      always_comb begin
        diff_next = diff_q;
        if (handed[0]) diff_next = diff_next + LINK_DIFF_W'(1);
        if (handed[1]) diff_next = diff_next - LINK_DIFF_W'(1);
        if (expired[0]) diff_next = diff_next - LINK_DIFF_W'(1);
        if (expired[1]) diff_next = diff_next + LINK_DIFF_W'(1);
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q          <= '0;
          window_index_q    <= '0;
          diff_q            <= '0;
          want_link_q[slice] <= '0;
          want_valid_q[slice] <= 1'b0;
        end else begin
          window_q[window_index_q] <= handed;
          window_index_q <= window_index_q + LINK_WINDOW_W'(1);
          diff_q <= diff_next;
          want_link_q[slice] <= LINK_ID_W'(diff_next > 0);
          want_valid_q[slice] <= diff_next != '0;
        end
      end
    end else begin : g_one_link
      assign want_link_q[slice] = '0;
      assign want_valid_q[slice] = 1'b0;
    end
  end

endmodule
