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
          $write(" %0.3f", real'(sum[index]) / 1000.0);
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

// MSHRs: occupancy, cycles full, allocations. An MSHR can be allocated again
// in the cycle of its release, so its mean life is the occupancy over the
// allocations rather than a count of its busy spans.
module probe_mshr (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] valid,
    input logic         alloc_valid
);
  logic [  2:0][31:0] value;
  assign value[0] = $countones(valid);
  assign value[1] = valid == '1;
  assign value[2] = 32'(alloc_valid);
  probe_window #(3) u_window (
      .clk,
      .rst_n,
      .value,
      .label("mshr occupancy full allocations")
  );
endmodule

bind bth_slice_mshr probe_mshr u_probe_mshr (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (valid_q),
    .alloc_valid(alloc_valid)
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

// Miss timeline: the time of each step of every load miss, keyed by line
// address, averaged over the misses that release an MSHR. The first miss is
// printed step by step. Steps before the MSHR allocation count from the
// load's last pass, so a load that went round the retry queue shows its wait
// between the crossbar and the allocation.
package probe_trace_pkg;
  localparam int STEPS = 14;
  const string step_name[STEPS] = '{
      "AR handshake",
      "port to crossbar",
      "crossbar to slice",
      "arbitration grant (last)",
      "MSHR allocation",
      "slice-to-link push",
      "link takes queue head",
      "read sent",
      "answer received",
      "fill leaves link",
      "fill taken by slice",
      "MSHR release",
      "response leaves slice",
      "response to port"
  };
  longint        stamp        [longint];
  longint        line_of_mshr [int];
  longint        line_of_req  [int];
  longint        release_at   [int];
  longint        sum          [STEPS];
  longint        count;
  longint        gap_sum;
  longint        gap_count;
  longint        retry_count;
  bit            first_done;
  longint        first_line = -1;

  longint cycle;

  function automatic longint cycle_now();
    return cycle;
  endfunction


  function automatic void mark(longint line, int step);
    longint now = cycle_now();
    stamp[line*16+step] = now;
    if (first_line == -1 && step == 0) first_line = line;
    if (line == first_line && !first_done) begin
      $display("trace %0d: %s (line %h)", now, step_name[step], line);
      if (step == STEPS - 1) first_done = 1;
    end
  endfunction

  // Sum the step intervals of a released miss
  function automatic void close(longint line);
    for (int step = 0; step <= 11; step++) begin
      if (!stamp.exists(line * 16 + step)) return;
    end
    for (int step = 1; step <= 11; step++) begin
      sum[step] += stamp[line*16+step] - stamp[line*16+step-1];
    end
    count++;
    if (count == 2000) begin
      $write("probe trace columns, cycles from the step before to:");
      for (int step = 1; step <= 11; step++) $write(" %s;", step_name[step]);
      $write("\n");
    end
    if (count % 2000 == 0) begin
      $write("probe trace over %0d misses:", count);
      for (int step = 1; step <= 11; step++) $write(" %0.2f", real'(sum[step]) / count);
      $write(" | release to next allocation %0.2f over %0d, retries per miss %0.3f\n",
             gap_count ? real'(gap_sum) / gap_count : 0.0, gap_count, real'(retry_count) / count);
    end
  endfunction
endpackage

module probe_trace_top #(
    parameter int P = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [P-1:0]                    arvalid,
    input logic [P-1:0]                    arready,
    input logic [P-1:0][bth_pkg::ADDR_W-1:0] araddr
);
  // One count per cycle, on the falling edge so that every probe reads the
  // same value at the rising edge
  always @(negedge clk) probe_trace_pkg::cycle++;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < P; port++) begin
        if (arvalid[port] && arready[port]) begin
          probe_trace_pkg::mark(longint'(araddr[port] >> bth_pkg::LINE_OFFSET_W), 0);
        end
      end
    end
  end
endmodule

bind bth_top probe_trace_top #(
    .P(NUM_PORTS)
) u_probe_trace_top (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .arvalid(gpu_bth_arvalid),
    .arready(bth_gpu_arready),
    .araddr (gpu_bth_araddr)
);

module probe_trace_xbar_req #(
    parameter int P = 4,
    parameter int S = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic            [P-1:0]             port_valid,
    input logic            [P-1:0]             port_ready,
    input bth_pkg::port_slice_req_t [P-1:0]    port_req,
    input logic            [S-1:0]             slice_valid,
    input logic            [S-1:0]             slice_ready,
    input bth_pkg::port_slice_req_t [S-1:0]    slice_req
);
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < P; port++) begin
        if (port_valid[port] && port_ready[port] && port_req[port].op == bth_pkg::REQ_LOAD) begin
          probe_trace_pkg::mark(longint'(port_req[port].line_addr), 1);
        end
      end
      for (int slice = 0; slice < S; slice++) begin
        if (slice_valid[slice] && slice_ready[slice] && slice_req[slice].op == bth_pkg::REQ_LOAD) begin
          probe_trace_pkg::mark(longint'(slice_req[slice].line_addr), 2);
          probe_trace_pkg::line_of_req[int'(slice_req[slice].requester)] =
              longint'(slice_req[slice].line_addr);
        end
      end
    end
  end
endmodule

bind bth_xbar_req probe_trace_xbar_req #(
    .P(NUM_PORTS),
    .S(NUM_SLICES)
) u_probe_trace_xbar_req (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_valid (port_xbar_req_valid),
    .port_ready (xbar_port_req_ready),
    .port_req   (port_xbar_req),
    .slice_valid(xbar_slice_req_valid),
    .slice_ready(slice_xbar_req_ready),
    .slice_req  (xbar_slice_req)
);

module probe_trace_slice #(
    parameter int SLICE = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             grant,
    input bth_slice_pkg::slice_op_t         grant_op,
    input logic                             grant_retry,
    input logic                             alloc_valid,
    input bth_pkg::mshr_id_t                alloc_index,
    input bth_pkg::line_addr_t              alloc_line,
    input logic                             lreq_valid,
    input logic                             lreq_ready,
    input bth_pkg::slice_link_req_t         lreq,
    input logic                             fill_valid,
    input logic                             fill_ready,
    input bth_pkg::link_slice_rsp_t         fill,
    input logic                             release_valid,
    input bth_pkg::mshr_id_t                release_index,
    input logic                             rsp_taken,
    input bth_pkg::slice_port_rsp_t         rsp
);
  always @(posedge clk) begin
    if (rst_n) begin
      int key;
      if (grant && grant_op.kind == bth_slice_pkg::OP_LOAD) begin
        probe_trace_pkg::mark(longint'(grant_op.line_addr), 3);
        if (grant_retry) probe_trace_pkg::retry_count++;
      end
      // A release goes first, because its MSHR can be allocated again in
      // the same cycle
      if (release_valid) begin
        key = SLICE * 1024 + int'(release_index);
        probe_trace_pkg::release_at[key] = probe_trace_pkg::cycle_now();
        if (probe_trace_pkg::line_of_mshr.exists(key)) begin
          probe_trace_pkg::mark(probe_trace_pkg::line_of_mshr[key], 11);
          probe_trace_pkg::close(probe_trace_pkg::line_of_mshr[key]);
        end
      end
      if (alloc_valid) begin
        key = SLICE * 1024 + int'(alloc_index);
        probe_trace_pkg::mark(longint'(alloc_line), 4);
        probe_trace_pkg::line_of_mshr[key] = longint'(alloc_line);
        if (probe_trace_pkg::release_at.exists(key)) begin
          probe_trace_pkg::gap_sum += probe_trace_pkg::cycle_now() - probe_trace_pkg::release_at[key];
          probe_trace_pkg::gap_count++;
        end
      end
      if (lreq_valid && lreq_ready && lreq.kind == bth_pkg::LREQ_READ) begin
        probe_trace_pkg::mark(longint'(lreq.line_addr), 5);
      end
      if (fill_valid && fill_ready) begin
        key = SLICE * 1024 + int'(fill.mshr);
        if (probe_trace_pkg::line_of_mshr.exists(key)) begin
          probe_trace_pkg::mark(probe_trace_pkg::line_of_mshr[key], 10);
        end
      end
      if (rsp_taken && probe_trace_pkg::line_of_req.exists(int'(rsp.requester))) begin
        probe_trace_pkg::mark(probe_trace_pkg::line_of_req[int'(rsp.requester)], 12);
      end
    end
  end
endmodule

bind bth_slice probe_trace_slice #(
    .SLICE(SLICE_ID)
) u_probe_trace_slice (
    .clk          (clk),
    .rst_n        (rst_n),
    .grant        (arb_pipe_valid && pipe_arb_ready),
    .grant_op     (arb_pipe_op),
    .grant_retry  (retry_pop_ready && !retry_rotate),
    .alloc_valid  (mshr_alloc_valid),
    .alloc_index  (mshr_alloc_index),
    .alloc_line   (u_pipe.s2_op_q.line_addr),
    .lreq_valid   (slice_xbar_lreq_valid),
    .lreq_ready   (1'b1),
    .lreq         (slice_xbar_lreq),
    .fill_valid   (xbar_slice_fill_valid),
    .fill_ready   (slice_xbar_fill_ready),
    .fill         (xbar_slice_fill),
    .release_valid(release_valid),
    .release_index(release_index),
    .rsp_taken    (fill_rsp_taken),
    .rsp          (fill_head)
);

module probe_trace_link #(
    parameter int S = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          lreq_valid[S],
    input logic                          lreq_ready[S],
    input bth_pkg::slice_link_req_t      lreq      [S],
    input logic                          rd_valid,
    input bth_pkg::link_msg_t            rd_msg,
    input logic                          cmp_valid,
    input bth_pkg::link_msg_t            cmp_msg,
    input logic                          fill_valid,
    input logic                          fill_ready,
    input bth_pkg::link_slice_rsp_t      fill
);
  longint line_of_tag[int];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < S; slice++) begin
        if (lreq_valid[slice] && lreq_ready[slice] && lreq[slice].kind == bth_pkg::LREQ_READ) begin
          probe_trace_pkg::mark(longint'(lreq[slice].line_addr), 6);
        end
      end
      if (rd_valid && rd_msg.op == bth_pkg::MSG_RD) begin
        probe_trace_pkg::mark(longint'(rd_msg.line_addr), 7);
        line_of_tag[int'(rd_msg.tag)] = longint'(rd_msg.line_addr);
      end
      if (cmp_valid && cmp_msg.op == bth_pkg::MSG_DATA && line_of_tag.exists(int'(cmp_msg.tag))) begin
        probe_trace_pkg::mark(line_of_tag[int'(cmp_msg.tag)], 8);
      end
      if (fill_valid && fill_ready) begin
        int key;
        key = int'(fill.slice) * 1024 + int'(fill.mshr);
        if (probe_trace_pkg::line_of_mshr.exists(key)) begin
          probe_trace_pkg::mark(probe_trace_pkg::line_of_mshr[key], 9);
        end
      end
    end
  end
endmodule

bind bth_link probe_trace_link #(
    .S(NUM_SLICES)
) u_probe_trace_link (
    .clk       (clk),
    .rst_n     (rst_n),
    .lreq_valid(xbar_link_lreq_valid),
    .lreq_ready(link_xbar_lreq_ready),
    .lreq      (xbar_link_lreq),
    .rd_valid  (bth_link_rd_valid),
    .rd_msg    (bth_link_rd_msg),
    .cmp_valid (link_bth_cmp_valid),
    .cmp_msg   (link_bth_cmp_msg),
    .fill_valid(link_xbar_fill_valid),
    .fill_ready(xbar_link_fill_ready),
    .fill      (link_xbar_fill)
);

module probe_trace_rsp #(
    parameter int P = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [P-1:0]                     valid,
    input logic [P-1:0]                     ready,
    input bth_pkg::slice_port_rsp_t [P-1:0] rsp
);
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < P; port++) begin
        if (valid[port] && ready[port] && probe_trace_pkg::line_of_req.exists(int'(rsp[port].requester))) begin
          probe_trace_pkg::mark(probe_trace_pkg::line_of_req[int'(rsp[port].requester)], 13);
        end
      end
    end
  end
endmodule

bind bth_xbar_rsp probe_trace_rsp #(
    .P(NUM_PORTS)
) u_probe_trace_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(xbar_port_rsp_valid),
    .ready(port_xbar_rsp_ready),
    .rsp  (xbar_port_rsp)
);

// Free MSHRs of a slice by what the front of the slice holds
module probe_free (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] valid,
    input logic         offer,
    input logic         offer_taken,
    input logic         skid,
    input logic         s1_load,
    input logic         s2_load,
    input logic         retry_waiting,
    input logic         alloc
);
  logic [5:0][31:0] value;
  logic [31:0] free;
  assign free = 128 - $countones(valid);
  assign value[0] = free;
  assign value[1] = (!offer && !skid && !s1_load && !s2_load) ? free : 0;
  assign value[2] = offer;
  assign value[3] = offer && !offer_taken;
  assign value[4] = retry_waiting ? free : 0;
  assign value[5] = (s2_load && !alloc) ? free : 0;
  probe_window #(6) u_window (
      .clk,
      .rst_n,
      .value,
      .label("free MSHRs: all, nothing in front, offer, offer held, retry waiting, s2 load not allocating")
  );
endmodule

bind bth_slice probe_free u_probe_free (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (u_mshr.valid_q),
    .offer        (xbar_slice_req_valid),
    .offer_taken  (slice_xbar_req_ready),
    .skid         (u_arb.skid_count_q != 0),
    .s1_load      (u_pipe.s1_valid_q),
    .s2_load      (u_pipe.s2_valid_q),
    .retry_waiting(retry_pop_valid),
    .alloc        (mshr_alloc_valid)
);

// Tag pipeline slots of a slice
module probe_pipe (
    input logic clk,
    input logic rst_n,
    input logic grant_port,
    input logic grant_retry,
    input logic grant_other,
    input logic arb_ready,
    input logic s2_valid,
    input logic s2_advance,
    input logic s3_free_next,
    input logic s2_hold,
    input logic s2_bank_ok,
    input logic retry_push
);
  logic [8:0][31:0] value;
  assign value[0] = grant_port;
  assign value[1] = grant_retry;
  assign value[2] = grant_other;
  assign value[3] = !arb_ready;
  assign value[4] = s2_valid && !s2_advance;
  assign value[5] = s2_valid && !s3_free_next;
  assign value[6] = s2_valid && s2_hold;
  assign value[7] = s2_valid && s3_free_next && !s2_hold && !s2_bank_ok;
  assign value[8] = retry_push;
  probe_window #(9) u_window (
      .clk,
      .rst_n,
      .value,
      .label("pipe: port, retry, other grants, arb stalled, s2 held, by s3, by hold, by bank, retry pushes")
  );
endmodule

bind bth_slice probe_pipe u_probe_pipe (
    .clk         (clk),
    .rst_n       (rst_n),
    .grant_port  (u_arb.grant_port),
    .grant_retry (u_arb.grant_retry),
    .grant_other (u_arb.grant_scrub || u_arb.grant_flush || u_arb.grant_inv),
    .arb_ready   (pipe_arb_ready),
    .s2_valid    (u_pipe.s2_valid_q),
    .s2_advance  (u_pipe.s2_advance),
    .s3_free_next(u_pipe.s3_free_next),
    .s2_hold     (u_pipe.s2_hold),
    .s2_bank_ok  (u_pipe.s2_bank_ok),
    .retry_push  (retry_push_valid)
);

// Allocation slots of a slice: what the compare stage does while an MSHR is
// free, the loads that find none, and why the arbitration grants no load
module probe_alloc (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      free_found,
    input logic                      grant_retry,
    input logic                      grant_any,
    input logic                      arb_ready,
    input logic                      port_present,
    input logic                      port_request,
    input logic                      retry_request,
    input logic                      retry_valid,
    input bth_slice_pkg::retry_wait_t retry_wait,
    input logic                      s1_advance,
    input logic                      s2_valid,
    input logic                      s2_advance,
    input logic                      alloc,
    input logic                      s2_retry,
    input logic                      s2_wait_mshr
);
  logic from_retry_s1;
  logic from_retry_s2;
  logic [11:0][31:0] value;

  always @(posedge clk) begin
    if (arb_ready) from_retry_s1 <= grant_retry;
    if (s1_advance) from_retry_s2 <= from_retry_s1;
  end

  assign value[0]  = free_found;
  assign value[1]  = free_found && alloc;
  assign value[2]  = free_found && !s2_valid;
  assign value[3]  = free_found && s2_valid && !s2_advance;
  assign value[4]  = free_found && s2_advance && !alloc;
  assign value[5]  = !free_found && s2_advance && s2_retry && s2_wait_mshr && !from_retry_s2;
  assign value[6]  = !free_found && s2_advance && s2_retry && s2_wait_mshr && from_retry_s2;
  assign value[7]  = free_found && arb_ready && !grant_any;
  assign value[8]  = free_found && arb_ready && !grant_any && port_present && !port_request;
  assign value[9]  = retry_request && !grant_retry;
  assign value[10] = retry_valid && retry_wait.wait_release && retry_wait.released && !grant_retry;
  assign value[11] = free_found && arb_ready && !grant_any && !port_present && retry_valid;
  probe_window #(12) u_window (
      .clk,
      .rst_n,
      .value,
      .label({"alloc: free, free+alloc, free+s2 empty, free+s2 held, free+s2 no alloc, ",
              "full port->retry, full retry->retry, free+arb idle, free+idle port held by room, ",
              "retry ready not granted, released head waits, free+idle retry not ready"})
  );
endmodule

bind bth_slice probe_alloc u_probe_alloc (
    .clk          (clk),
    .rst_n        (rst_n),
    .free_found   (u_mshr.free_found),
    .grant_retry  (u_arb.grant_retry),
    .grant_any    (u_arb.grant_any),
    .arb_ready    (pipe_arb_ready),
    .port_present (u_arb.port_present),
    .port_request (u_arb.port_request),
    .retry_request(u_arb.retry_request),
    .retry_valid  (retry_pop_valid),
    .retry_wait   (retry_pop_wait),
    .s1_advance   (u_pipe.s1_advance),
    .s2_valid     (u_pipe.s2_valid_q),
    .s2_advance   (u_pipe.s2_advance),
    .alloc        (mshr_alloc_valid),
    .s2_retry     (u_pipe.cmd_s2.retry),
    .s2_wait_mshr (u_pipe.cmd_s2.retry_wait_mshr)
);

// Read channel of a link: cycles it sends, and cycles a slice head or aside
// head waits although a read could leave, by cause
module probe_issue #(
    parameter int S = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic [S-1:0] head_valid,
    input logic [S-1:0] read_request,
    input logic         read_go,
    input logic         credit,
    input logic         tracker
);
  logic [5:0][31:0] value;
  assign value[0] = read_go;
  assign value[1] = read_request != '0 && !credit;
  assign value[2] = read_request != '0 && credit && !tracker;
  assign value[3] = $countones(read_request);
  assign value[4] = $countones(head_valid);
  assign value[5] = read_go && $countones(read_request) > 1;
  probe_window #(6) u_window (
      .clk,
      .rst_n,
      .value,
      .label("read channel: sent, no credit, no tracker, requests, heads, sent with two")
  );
endmodule

bind bth_link_issue probe_issue #(
    .S(NUM_SLICES)
) u_probe_issue (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_valid  (head_valid),
    .read_request(read_request),
    .read_go     (read_go),
    .credit      (read_credit_available),
    .tracker     (track_issue_read_free)
);

// Fill crossbar: cycles a slice holds its fill back, fills parked, fills
// offered to each slice
module probe_xbar_fill #(
    parameter int S = 2,
    parameter int L = 2
) (
    input logic clk,
    input logic rst_n,
    input logic slice_valid[S],
    input logic slice_ready[S],
    input logic park_valid [L],
    input logic link_valid [L],
    input logic link_ready [L]
);
  logic [S+3-1:0][31:0] value;
  always_comb begin
    for (int slice = 0; slice < S; slice++) value[slice] = slice_valid[slice] && !slice_ready[slice];
    value[S] = 0;
    value[S+1] = 0;
    value[S+2] = 0;
    for (int link = 0; link < L; link++) begin
      value[S] += park_valid[link];
      value[S+1] += link_valid[link];
      value[S+2] += link_valid[link] && !link_ready[link];
    end
  end
  probe_window #(S + 3) u_window (
      .clk,
      .rst_n,
      .value,
      .label("fill crossbar: slice holds, parked, link offers, link waits")
  );
endmodule

bind bth_xbar_fill probe_xbar_fill #(
    .S(NUM_SLICES),
    .L(NUM_LINKS)
) u_probe_xbar_fill (
    .clk        (clk),
    .rst_n      (rst_n),
    .slice_valid(xbar_slice_fill_valid),
    .slice_ready(slice_xbar_fill_ready),
    .park_valid (park_valid_q),
    .link_valid (link_xbar_fill_valid),
    .link_ready (xbar_link_fill_ready)
);

// Turn of a freed MSHR: free-MSHR histogram, what the compare stage does in
// the cycles an MSHR idles (weighted by the idle MSHRs) and in the cycles of
// a release, reservations and the retry queue
module probe_turn (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] valid,
    input logic         release_valid,
    input logic         s2_valid,
    input logic         s2_advance,
    input logic         s2_load,
    input logic         s2_alloc,
    input logic         s2_wait_mshr,
    input logic         s2_reserved,
    input logic         s1_valid,
    input logic         s1_reserved,
    input logic         take_found,
    input logic         usable,
    input logic [4:0]   starved,
    input logic [4:0]   retry_count,
    input logic         retry_valid,
    input logic         retry_for_mshr,
    input logic         arb_ready,
    input logic         grant_any,
    input logic         grant_retry,
    input logic         port_present,
    input logic         fill_accept
);
  logic [25:0][31:0] value;
  logic [31:0] free;
  logic blocked;
  assign free = 128 - $countones(valid);
  assign blocked = s2_advance && s2_load && s2_wait_mshr;
  assign value[0]  = free;
  assign value[1]  = free == 0;
  assign value[2]  = free == 1;
  assign value[3]  = free == 2;
  assign value[4]  = free == 3;
  assign value[5]  = free >= 4;
  assign value[6]  = !s2_valid ? free : 0;
  assign value[7]  = (s2_valid && !s2_advance) ? free : 0;
  assign value[8]  = (s2_advance && s2_alloc) ? free : 0;
  assign value[9]  = blocked ? free : 0;
  assign value[10] = (s2_advance && !s2_alloc && !blocked) ? free : 0;
  assign value[11] = s2_advance && s2_alloc && s2_reserved;
  assign value[12] = 32'(starved) + 32'(s1_reserved) + 32'(s2_reserved);
  assign value[13] = 32'(retry_count);
  assign value[14] = release_valid;
  assign value[15] = release_valid && s2_advance && s2_alloc && !s2_reserved;
  assign value[16] = release_valid && blocked;
  assign value[17] = release_valid && !s2_valid;
  assign value[18] = release_valid && s2_advance && s2_reserved;
  assign value[19] = release_valid && s2_advance && !s2_alloc && !blocked;
  assign value[20] = blocked && take_found && !usable;
  assign value[21] = (free != 0) && arb_ready && !grant_any;
  assign value[22] = (free != 0) && arb_ready && !grant_any && !port_present && retry_valid;
  assign value[23] = (free != 0) && arb_ready && !grant_any && !port_present && !retry_valid;
  assign value[24] = retry_valid && retry_for_mshr;
  assign value[25] = fill_accept;
  probe_window #(26) u_window (
      .clk,
      .rst_n,
      .value,
      .label({"turn: free, free=0, =1, =2, =3, >=4, idle by s2 empty, held, alloc, blocked, other, ",
              "reserved alloc, kept, retry count, releases, at release: alloc, blocked, empty, ",
              "reserved, other, blocked by reservation, free+arb idle, idle retry waits, idle nothing, ",
              "retry head waits mshr, fill accepts"})
  );
endmodule

bind bth_slice probe_turn u_probe_turn (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid         (u_mshr.valid_q),
    .release_valid (release_valid),
    .s2_valid      (u_pipe.s2_valid_q),
    .s2_advance    (u_pipe.s2_advance),
    .s2_load       (u_pipe.s2_op_q.kind == bth_slice_pkg::OP_LOAD),
    .s2_alloc      (mshr_alloc_valid),
    .s2_wait_mshr  (u_pipe.cmd_s2.retry_wait_mshr),
    .s2_reserved   (pipe_reserved_s2),
    .s1_valid      (u_pipe.s1_valid_q),
    .s1_reserved   (pipe_reserved_s1),
    .take_found    (u_mshr.take_found),
    .usable        (mshr_usable),
    .starved       (5'(retry_starved_count)),
    .retry_count   (5'(retry_count)),
    .retry_valid   (retry_pop_valid),
    .retry_for_mshr(retry_pop_data.wait_mshr),
    .arb_ready     (pipe_arb_ready),
    .grant_any     (u_arb.grant_any),
    .grant_retry   (u_arb.grant_retry),
    .port_present  (u_arb.port_present),
    .fill_accept   (u_fill.accept)
);

// Cycle trace of a slice's MSHR turn, from +turn_trace=FIRST for 60 cycles
module probe_turn_trace (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] valid,
    input logic         release_valid,
    input logic         s1_valid,
    input logic         s2_valid,
    input logic         s2_advance,
    input logic         s2_alloc,
    input logic         s2_wait_mshr,
    input logic         s1_reserved,
    input logic         s2_reserved,
    input logic         grant_port,
    input logic         grant_retry,
    input logic         retry_valid,
    input logic         head_free,
    input logic [4:0]   retry_count,
    input logic [4:0]   starved,
    input logic         fill_accept,
    input logic         fill_bank_want,
    input logic         fill_bank_grant
);
  longint cycle;
  longint first = -1;
  initial void'($value$plusargs("turn_trace=%d", first));
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (first >= 0 && cycle >= first && cycle < first + 60) begin
        $display("turn %0d %m: free %0d rel %0d | s1 %0d%s | s2 %0d adv %0d alloc %0d bounce %0d%s | grant %s%s | head %0d free %0d q %0d starved %0d | fill acc %0d want %0d grant %0d",
                 cycle, 128 - $countones(valid), release_valid, s1_valid, s1_reserved ? "R" : "",
                 s2_valid, s2_advance, s2_alloc, s2_advance && s2_wait_mshr, s2_reserved ? " R" : "",
                 grant_port ? "port" : "", grant_retry ? "retry" : "", retry_valid, head_free,
                 retry_count, starved, fill_accept, fill_bank_want, fill_bank_grant);
      end
    end
  end
endmodule

bind bth_slice probe_turn_trace u_probe_turn_trace (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (u_mshr.valid_q),
    .release_valid  (release_valid),
    .s1_valid       (u_pipe.s1_valid_q),
    .s2_valid       (u_pipe.s2_valid_q),
    .s2_advance     (u_pipe.s2_advance),
    .s2_alloc       (mshr_alloc_valid),
    .s2_wait_mshr   (u_pipe.cmd_s2.retry_wait_mshr),
    .s1_reserved    (pipe_reserved_s1),
    .s2_reserved    (pipe_reserved_s2),
    .grant_port     (u_arb.grant_port),
    .grant_retry    (u_arb.grant_retry),
    .retry_valid    (retry_pop_valid),
    .head_free      (mshr_head_free),
    .retry_count    (5'(retry_count)),
    .starved        (5'(retry_starved_count)),
    .fill_accept    (u_fill.accept),
    .fill_bank_want (fill_bank_want),
    .fill_bank_grant(fill_bank_grant)
);
