// Feed probes for the read-miss study: how the ports keep the slices' tag
// pipelines fed, and where a response slot spends its life. Bound into the
// top builds only when FEED_PROBES is set (dv/tests/top_port.mk). The unit
// probes write their state into the package at the rising edge, and the top
// probe correlates them at the falling edge. Counts are taken from the 600th to the
// 5,400th MSHR allocation of the run, and printed at the end of the run.

package probe_feed_pkg;
  localparam int MAX_PORTS = 4;
  localparam int MAX_SLICES = 2;

  // Port state of the cycle
  typedef struct {
    bit     line;           // AR queue presents a line
    bit     slot;           // a slot is reserved
    bit     request;        // request shown to the crossbar
    bit     taken;          // and taken
    int     target;         // slice of the line shown
    bit     gpu_valid;      // GPU shows an AR
    int     gpu_outstanding;
    int     slots_busy;
    int     slots_pending;
    bit     r_valid;
    bit     r_ready;
    bit     rsp;            // a response arrives
    bit     freed;          // a read slot is freed
  } port_t;

  // Crossbar queue state of the cycle, per slice
  typedef struct {
    bit head[MAX_PORTS];
    bit full[MAX_PORTS];
    bit out_valid;
    bit out_ready;
  } xbar_t;

  typedef struct {
    int free;
    bit arb_ready;
    bit grant_any;
    bit grant_port;
    bit grant_retry;
    bit port_present;
    bit retry_request;
    bit retry_valid;
    bit s2_valid;
    bit alloc;
  } slice_t;

  port_t  port[MAX_PORTS];
  port_t  port_before[MAX_PORTS];
  xbar_t  xbar[MAX_SLICES];
  xbar_t  xbar_before[MAX_SLICES];
  slice_t slice[MAX_SLICES];
  int     rsp_wait[MAX_SLICES];
  int     ports = 0;
  int     slices = 0;
endpackage

module probe_feed_port #(
    parameter int PORT = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         line_valid,
    input logic         reserve_valid,
    input logic         req_valid,
    input logic         req_ready,
    input logic         req_slice,
    input logic         gpu_arvalid,
    input logic         gpu_arready,
    input logic         r_valid,
    input logic         r_ready,
    input logic         r_last,
    input logic         rsp_valid,
    input logic         free_valid,
    input logic [127:0] free,
    input logic [127:0][1:0] state
);
  logic [127:0] pending;
  always_comb for (int slot = 0; slot < 128; slot++) pending[slot] = state[slot] == 2'd0;

  int outstanding;

  initial if (PORT + 1 > probe_feed_pkg::ports) probe_feed_pkg::ports = PORT + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding = 0;
    end else begin
      probe_feed_pkg::port[PORT] = '{
          line: line_valid,
          slot: reserve_valid,
          request: req_valid,
          taken: req_valid && req_ready,
          target: int'(req_slice),
          gpu_valid: gpu_arvalid,
          gpu_outstanding: outstanding,
          slots_busy: 128 - $countones(free) - int'(reserve_valid),
          slots_pending: $countones(pending & ~free),
          r_valid: r_valid,
          r_ready: r_ready,
          rsp: rsp_valid,
          freed: free_valid
      };
      if (gpu_arvalid && gpu_arready) outstanding++;
      if (r_valid && r_ready && r_last) outstanding--;
    end
  end
endmodule

bind bth_port probe_feed_port #(
    .PORT(PORT_ID)
) u_probe_feed_port (
    .clk          (clk),
    .rst_n        (rst_n),
    .line_valid   (rd_line_valid),
    .reserve_valid(reserve_valid),
    .req_valid    (port_xbar_req_valid),
    .req_ready    (xbar_port_req_ready),
    .req_slice    (port_xbar_req_slice[0]),
    .gpu_arvalid  (gpu_bth_arvalid),
    .gpu_arready  (bth_gpu_arready),
    .r_valid      (bth_gpu_rvalid),
    .r_ready      (gpu_bth_rready),
    .r_last       (bth_gpu_rlast),
    .rsp_valid    (rsp_valid),
    .free_valid   (rd_free_valid),
    .free         (u_slots.free_q),
    .state        (slots_state)
);

module probe_feed_xbar #(
    parameter int P = 4,
    parameter int S = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [S-1:0][P-1:0]   head,
    input logic [S-1:0][P-1:0]   full,
    input logic [S-1:0]          out_valid,
    input logic [S-1:0]          out_ready
);
  initial probe_feed_pkg::slices = S;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < S; slice++) begin
        for (int port = 0; port < P; port++) begin
          probe_feed_pkg::xbar[slice].head[port] = head[slice][port];
          probe_feed_pkg::xbar[slice].full[port] = full[slice][port];
        end
        probe_feed_pkg::xbar[slice].out_valid = out_valid[slice];
        probe_feed_pkg::xbar[slice].out_ready = out_ready[slice];
      end
    end
  end
endmodule

bind bth_xbar_req probe_feed_xbar #(
    .P(NUM_PORTS),
    .S(NUM_SLICES)
) u_probe_feed_xbar (
    .clk      (clk),
    .rst_n    (rst_n),
    .head     (head_valid_q),
    .full     ({NUM_SLICES{pool_full_q}}),
    .out_valid(xbar_slice_req_valid),
    .out_ready(slice_xbar_req_ready)
);

module probe_feed_rsp #(
    parameter int S = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic [S-1:0] valid,
    input logic [S-1:0] ready
);
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < S; slice++) probe_feed_pkg::rsp_wait[slice] = valid[slice] && !ready[slice];
    end
  end
endmodule

bind bth_xbar_rsp probe_feed_rsp #(
    .S(NUM_SLICES)
) u_probe_feed_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(slice_xbar_rsp_valid),
    .ready(xbar_slice_rsp_ready)
);

module probe_feed_slice #(
    parameter int SLICE = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] valid,
    input logic         arb_ready,
    input logic         grant_any,
    input logic         grant_port,
    input logic         grant_retry,
    input logic         port_present,
    input logic         retry_request,
    input logic         retry_valid,
    input logic         s2_valid,
    input logic         alloc
);
  always @(posedge clk) begin
    if (rst_n) begin
      probe_feed_pkg::slice[SLICE] = '{
          free: 128 - $countones(valid),
          arb_ready: arb_ready,
          grant_any: grant_any,
          grant_port: grant_port,
          grant_retry: grant_retry,
          port_present: port_present,
          retry_request: retry_request,
          retry_valid: retry_valid,
          s2_valid: s2_valid,
          alloc: alloc
      };
    end
  end
endmodule

bind bth_slice probe_feed_slice #(
    .SLICE(SLICE_ID)
) u_probe_feed_slice (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (u_mshr.valid_q),
    .arb_ready    (pipe_arb_ready),
    .grant_any    (u_arb.grant_any),
    .grant_port   (u_arb.grant_port),
    .grant_retry  (u_arb.grant_retry),
    .port_present (u_arb.port_present),
    .retry_request(u_arb.retry_request),
    .retry_valid  (retry_pop_valid),
    .s2_valid     (u_pipe.s2_valid_q),
    .alloc        (mshr_alloc_valid)
);

// Correlation of the unit states, once per cycle
module probe_feed_top (
    input logic clk,
    input logic rst_n
);
  import probe_feed_pkg::*;

  // Why a port sent nothing toward a slice in the cycle before
  localparam int CAUSES = 7;
  const string cause_name[CAUSES] = '{
      "held at the other slice's queue",
      "held at this slice's queue",
      "sent to the other slice",
      "out of response slots",
      "AR queue empty, GPU at its 128 limit",
      "AR queue empty, GPU below its limit",
      "sent to this slice"
  };

  longint cycles;
  longint allocations;
  longint port_sum[MAX_PORTS][16];
  longint queue_sum[MAX_SLICES][MAX_PORTS][3];
  longint slice_sum[MAX_SLICES][12];
  longint cause_sum[MAX_SLICES][CAUSES];
  longint idle_any_stalled_other[MAX_SLICES];
  longint idle_all_slots[MAX_SLICES];
  longint rsp_wait_sum[MAX_SLICES];
  longint free_hist[MAX_SLICES][8];

  function automatic int port_cause(port_t state, int slice);
    if (state.request && !state.taken) return state.target == slice ? 1 : 0;
    if (state.taken) return state.target == slice ? 6 : 2;
    if (state.line && !state.slot) return 3;
    if (!state.line && state.gpu_outstanding >= 128) return 4;
    if (!state.line) return 5;
    return 5;
  endfunction

  always @(negedge clk) begin
    bit steady;
    if (rst_n && slices > 0) begin
      for (int s = 0; s < slices; s++) allocations += slice[s].alloc;
      steady = allocations >= 600 && allocations < 5400;
      if (steady) begin
        cycles++;
        for (int p = 0; p < ports; p++) begin
          port_sum[p][0] += port[p].gpu_outstanding;
          port_sum[p][1] += port[p].slots_busy;
          port_sum[p][2] += port[p].slots_pending;
          port_sum[p][3] += !port[p].slot;
          port_sum[p][4] += !port[p].line;
          port_sum[p][5] += port[p].request && !port[p].taken;
          port_sum[p][6] += port[p].r_valid;
          port_sum[p][7] += port[p].r_valid && !port[p].r_ready;
          port_sum[p][8] += port[p].taken;
          port_sum[p][9] += port[p].freed;
          port_sum[p][10] += port[p].rsp;
          port_sum[p][11] += !port[p].line && port[p].gpu_outstanding >= 128;
          port_sum[p][12] += port[p].slots_busy - port[p].slots_pending;
        end
        for (int s = 0; s < slices; s++) begin
          bit idle;
          bit any_other;
          bit all_slots;
          for (int p = 0; p < ports; p++) begin
            queue_sum[s][p][0] += !xbar[s].head[p];
            queue_sum[s][p][1] += xbar[s].full[p];
            queue_sum[s][p][2] += port[p].request && !port[p].taken && port[p].target == s;
          end
          slice_sum[s][0] += slice[s].free;
          slice_sum[s][1] += slice[s].free == 0;
          slice_sum[s][2] += slice[s].alloc;
          slice_sum[s][3] += !slice[s].s2_valid;
          slice_sum[s][4] += !slice[s].s2_valid && slice[s].free > 0;
          slice_sum[s][5] += slice[s].grant_port;
          slice_sum[s][6] += slice[s].grant_retry;
          idle = slice[s].arb_ready && !slice[s].port_present && !slice[s].retry_request;
          slice_sum[s][7] += idle;
          slice_sum[s][8] += idle && slice[s].free > 0;
          slice_sum[s][9] += idle && slice[s].retry_valid;
          slice_sum[s][10] += !xbar[s].out_valid;
          rsp_wait_sum[s] += rsp_wait[s];
          free_hist[s][slice[s].free < 7 ? slice[s].free : 7]++;
          // Port causes, from the cycle before, when the arbitration had
          // nothing to take and an MSHR was free
          if (idle && slice[s].free > 0) begin
            any_other = 0;
            all_slots = 1;
            for (int p = 0; p < ports; p++) begin
              int cause;
              cause = port_cause(port_before[p], s);
              cause_sum[s][cause]++;
              any_other |= cause == 0;
              all_slots &= cause == 3;
            end
            idle_any_stalled_other[s] += any_other;
            idle_all_slots[s] += all_slots;
          end
        end
      end
      port_before = port;
    end
  end

  final begin
    if (cycles > 0) begin
      $display("feed probe: %0d steady cycles (allocations 600 to 5,400)", cycles);
      for (int p = 0; p < ports; p++) begin
        real lines;
        lines = real'(port_sum[p][9]);
        $display("feed probe port %0d: GPU outstanding %0.1f, slots busy %0.1f (awaiting response %0.1f, answered %0.1f), out of slots %0.3f, AR line absent %0.3f (GPU at limit %0.3f), held at crossbar %0.3f, lines sent %0.3f, R valid %0.3f, R held %0.3f, responses %0.3f, frees %0.3f",
                 p, port_sum[p][0] / real'(cycles), port_sum[p][1] / real'(cycles),
                 port_sum[p][2] / real'(cycles), port_sum[p][12] / real'(cycles),
                 port_sum[p][3] / real'(cycles), port_sum[p][4] / real'(cycles),
                 port_sum[p][11] / real'(cycles), port_sum[p][5] / real'(cycles),
                 port_sum[p][8] / real'(cycles), port_sum[p][6] / real'(cycles),
                 port_sum[p][7] / real'(cycles), port_sum[p][10] / real'(cycles),
                 port_sum[p][9] / real'(cycles));
        if (lines > 0) begin
          $display("feed probe port %0d slot life %0.1f: issue to response %0.1f, response to free %0.1f, AR accept to issue %0.1f",
                   p, port_sum[p][1] / lines, port_sum[p][2] / lines, port_sum[p][12] / lines,
                   (port_sum[p][0] - port_sum[p][1]) / lines);
        end
      end
      for (int s = 0; s < slices; s++) begin
        $write("feed probe slice %0d queues (empty, full, port held for it):", s);
        for (int p = 0; p < ports; p++) begin
          $write(" port %0d %0.3f %0.3f %0.3f;", p, queue_sum[s][p][0] / real'(cycles),
                 queue_sum[s][p][1] / real'(cycles), queue_sum[s][p][2] / real'(cycles));
        end
        $write("\n");
        $display("feed probe slice %0d: free MSHRs %0.2f, full %0.3f, allocations %0.3f, compare empty %0.3f (with a free MSHR %0.3f), port grants %0.3f, retry grants %0.3f, arbitration without request %0.3f (with a free MSHR %0.3f, with a retry waiting %0.3f), crossbar output empty %0.3f, response crossbar waits %0.3f",
                 s, slice_sum[s][0] / real'(cycles), slice_sum[s][1] / real'(cycles),
                 slice_sum[s][2] / real'(cycles), slice_sum[s][3] / real'(cycles),
                 slice_sum[s][4] / real'(cycles), slice_sum[s][5] / real'(cycles),
                 slice_sum[s][6] / real'(cycles), slice_sum[s][7] / real'(cycles),
                 slice_sum[s][8] / real'(cycles), slice_sum[s][9] / real'(cycles),
                 slice_sum[s][10] / real'(cycles), rsp_wait_sum[s] / real'(cycles));
        $write("feed probe slice %0d free MSHR histogram 0..7+:", s);
        for (int n = 0; n < 8; n++) $write(" %0.3f", free_hist[s][n] / real'(cycles));
        $write("\n");
        if (slice_sum[s][8] > 0) begin
          $write("feed probe slice %0d, idle arbitration with a free MSHR (%0d cycles), ports per cycle by state the cycle before:",
                 s, slice_sum[s][8]);
          for (int c = 0; c < CAUSES; c++) $write(" %s %0.3f;", cause_name[c], cause_sum[s][c] / real'(slice_sum[s][8]));
          $write(" any port stalled on the other slice %0.3f, every port out of slots %0.3f\n",
                 idle_any_stalled_other[s] / real'(slice_sum[s][8]), idle_all_slots[s] / real'(slice_sum[s][8]));
        end
      end
    end
  end
endmodule

bind bth_top probe_feed_top u_probe_feed_top (
    .clk  (clk),
    .rst_n(rst_sync_n)
);
