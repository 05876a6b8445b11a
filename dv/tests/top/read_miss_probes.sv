// Occupancy and lifetime probes for the read-miss study, bound into the
// top-level build only when PORT_PROBES is set (dv/tests/top_port.mk). Each
// probe prints its averages over windows of 1,000 cycles.

// Window averages of a few counts
module probe_window #(
    parameter int N = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [N-1:0] [31:0] value,
    input string               label
);
  longint sum[N];
  longint cycles;
  longint total_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      total_cycles++;
      for (int index = 0; index < N; index++) sum[index] += value[index];
      if (cycles == 1000) begin
        $write("probe %0d %s %m:", total_cycles, label);
        for (int index = 0; index < N; index++) begin
          $write(" %0.1f", real'(sum[index]) / 1000.0);
          sum[index] = 0;
        end
        $write("\n");
        cycles = 0;
      end
    end
  end
endmodule

// Mean life of the entries of a busy vector
module probe_life #(
    parameter int N = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] busy,
    input string        label
);
  longint       born  [N];
  longint       now;
  longint       sum;
  longint       count;
  longint       window;
  logic [N-1:0] previous;

  always @(posedge clk) begin
    if (rst_n) begin
      now++;
      window++;
      for (int index = 0; index < N; index++) begin
        if (busy[index] && !previous[index]) born[index] = now;
        if (!busy[index] && previous[index]) begin
          sum += now - born[index];
          count++;
        end
      end
      previous <= busy;
      if (window == 1000) begin
        $display("probe %0d %s %m: life %0.1f over %0d", now, label, count ? real'(sum) / count : 0.0,
                 count);
        sum = 0;
        count = 0;
        window = 0;
      end
    end
  end
endmodule

// MSHRs: occupancy, cycles full, allocations
module probe_mshr (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] valid
);
  logic [  2:0][31:0] value;
  logic [127:0]       previous;
  always @(posedge clk) previous <= valid;
  assign value[0] = $countones(valid);
  assign value[1] = valid == '1;
  assign value[2] = $countones(valid & ~previous);
  probe_window #(3) u_window (
      .clk,
      .rst_n,
      .value,
      .label("mshr occupancy full allocations")
  );
  probe_life #(128) u_life (
      .clk,
      .rst_n,
      .busy (valid),
      .label("mshr")
  );
endmodule

bind bth_slice_mshr probe_mshr u_probe_mshr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid_q)
);

// Read trackers: occupancy and life
module probe_track (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] read_free
);
  logic [0:0][31:0] value;
  assign value[0] = 128 - $countones(read_free);
  probe_window #(1) u_window (
      .clk,
      .rst_n,
      .value,
      .label("read tracker occupancy")
  );
  probe_life #(128) u_life (
      .clk,
      .rst_n,
      .busy (~read_free),
      .label("read tracker")
  );
endmodule

bind bth_link_track probe_track u_probe_track (
    .clk      (clk),
    .rst_n    (rst_n),
    .read_free(read_free_q)
);

// Completion buffer: rows used, cycles the fill waits, arrivals
module probe_cmp (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] free,
    input logic        fill_valid,
    input logic        fill_ready,
    input logic        arrival
);
  logic [2:0][31:0] value;
  assign value[0] = 16 - $countones(free);
  assign value[1] = fill_valid && !fill_ready;
  assign value[2] = arrival;
  probe_window #(3) u_window (
      .clk,
      .rst_n,
      .value,
      .label("completion rows, fill waits, arrivals")
  );
endmodule

bind bth_link_cmp probe_cmp u_probe_cmp (
    .clk       (clk),
    .rst_n     (rst_n),
    .free      (entry_free_q),
    .fill_valid(link_xbar_fill_valid),
    .fill_ready(xbar_link_fill_ready),
    .arrival   (link_bth_cmp_valid)
);

// Request crossbar: cycles each port and each slice output waits
module probe_xbar_req #(
    parameter int P = 4,
    parameter int S = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic [P-1:0] port_valid,
    input logic [P-1:0] port_ready,
    input logic [S-1:0] slice_valid,
    input logic [S-1:0] slice_ready
);
  logic [P+S-1:0][31:0] value;
  always_comb begin
    for (int port = 0; port < P; port++) value[port] = port_valid[port] && !port_ready[port];
    for (int slice = 0; slice < S; slice++) begin
      value[P+slice] = slice_valid[slice] && !slice_ready[slice];
    end
  end
  probe_window #(P + S) u_window (
      .clk,
      .rst_n,
      .value,
      .label("request crossbar waits, ports then slices")
  );
endmodule

bind bth_xbar_req probe_xbar_req #(
    .P(NUM_PORTS),
    .S(NUM_SLICES)
) u_probe_xbar_req (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_valid (port_xbar_req_valid),
    .port_ready (xbar_port_req_ready),
    .slice_valid(xbar_slice_req_valid),
    .slice_ready(slice_xbar_req_ready)
);

// Response crossbar: cycles each slice waits
module probe_xbar_rsp #(
    parameter int S = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic [S-1:0] slice_valid,
    input logic [S-1:0] slice_ready
);
  logic [S-1:0][31:0] value;
  always_comb begin
    for (int slice = 0; slice < S; slice++) value[slice] = slice_valid[slice] && !slice_ready[slice];
  end
  probe_window #(S) u_window (
      .clk,
      .rst_n,
      .value,
      .label("response crossbar slice waits")
  );
endmodule

bind bth_xbar_rsp probe_xbar_rsp #(
    .S(NUM_SLICES)
) u_probe_xbar_rsp (
    .clk        (clk),
    .rst_n      (rst_n),
    .slice_valid(slice_xbar_rsp_valid),
    .slice_ready(xbar_slice_rsp_ready)
);
