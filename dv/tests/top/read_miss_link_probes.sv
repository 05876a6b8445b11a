// Link-side probes for the read-miss study on the large build, bound in with
// PORT_PROBES (dv/tests/top_port.mk). Each probe prints window averages over
// 1,000 cycles.

// Slice-to-link queue of one slice and link pair: entries, cycles with
// entries but no head, and pushes that land behind a waiting head
module probe_link_queue (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] count,
    input logic       head_valid,
    input logic       pop,
    input logic       push,
    input logic [5:0] stored
);
  logic [4:0][31:0] value;
  assign value[0] = 32'(count);
  assign value[1] = count != '0 && !head_valid;
  assign value[2] = push && head_valid && !pop && stored == '0;
  assign value[3] = pop;
  assign value[4] = head_valid && !pop;
  probe_window #(5) u_window (
      .clk,
      .rst_n,
      .value,
      .label("lreq queue: entries, entries without head, push behind waiting head, pops, head waits")
  );
endmodule

// Read channel of each link against the reads queued for it
module probe_link_rd #(
    parameter int L = 2,
    parameter int S = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [L-1:0]         read_go,
    input logic [L-1:0]         tracker_free,
    input logic [L-1:0]         credit,
    input logic [L-1:0][S-1:0]  read_request,
    input logic [L-1:0][S-1:0]  head_valid,
    input logic [L-1:0][S-1:0]  queue_busy
);
  logic [L*6-1:0][31:0] value;
  always_comb begin
    for (int link = 0; link < L; link++) begin
      logic waiting;
      waiting = queue_busy[link] != '0;
      value[link*6+0] = read_go[link];
      value[link*6+1] = !read_go[link] && waiting;
      value[link*6+2] = !read_go[link] && waiting && read_request[link] != '0 && !tracker_free[link];
      value[link*6+3] = !read_go[link] && waiting && read_request[link] != '0 && tracker_free[link]
          && !credit[link];
      value[link*6+4] = !read_go[link] && waiting && read_request[link] == '0
          && (queue_busy[link] & ~head_valid[link]) != '0;
      value[link*6+5] = !read_go[link] && waiting && read_request[link] == '0
          && (queue_busy[link] & ~head_valid[link]) == '0;
    end
  end
  probe_window #(L * 6) u_window (
      .clk,
      .rst_n,
      .value,
      .label({"rd per link: sent, idle with reads queued, of them no tracker, no credit, ",
              "a queue without head, heads not sendable"})
  );
endmodule

// Fill crossbar per slice: fills offered by the links, taken, and cycles a
// link's fill for the slice is left
module probe_link_fill #(
    parameter int L = 2,
    parameter int S = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic [L-1:0][S-1:0] offered,
    input logic [L-1:0][S-1:0] taken,
    input logic [S-1:0]        slice_valid,
    input logic [S-1:0]        slice_ready
);
  logic [S*4-1:0][31:0] value;
  always_comb begin
    for (int slice = 0; slice < S; slice++) begin
      value[slice*4+0] = 0;
      value[slice*4+1] = 0;
      for (int link = 0; link < L; link++) begin
        value[slice*4+0] += offered[link][slice];
        value[slice*4+1] += offered[link][slice] && !taken[link][slice];
      end
      value[slice*4+2] = slice_valid[slice] && slice_ready[slice];
      value[slice*4+3] = slice_valid[slice] && !slice_ready[slice];
    end
  end
  probe_window #(S * 4) u_window (
      .clk,
      .rst_n,
      .value,
      .label("fill per slice: offers from links, offers left, taken by slice, held by slice")
  );
endmodule

module probe_link_top;
  logic [1:0]      read_go;
  logic [1:0]      tracker_free;
  logic [1:0]      credit;
  logic [1:0][1:0] read_request;
  logic [1:0][1:0] head_valid;
  logic [1:0][1:0] queue_busy;
  logic [1:0][1:0] fill_offered;
  logic [1:0][1:0] fill_taken;
  logic [1:0]      slice_fill_valid;
  logic [1:0]      slice_fill_ready;

  assign read_go[0] = bth_top.g_link[0].u_link.u_issue.read_go;
  assign read_go[1] = bth_top.g_link[1].u_link.u_issue.read_go;
  assign tracker_free[0] = bth_top.g_link[0].u_link.u_issue.track_issue_read_free;
  assign tracker_free[1] = bth_top.g_link[1].u_link.u_issue.track_issue_read_free;
  assign credit[0] = bth_top.g_link[0].u_link.u_issue.read_credit_available;
  assign credit[1] = bth_top.g_link[1].u_link.u_issue.read_credit_available;
  assign read_request[0] = bth_top.g_link[0].u_link.u_issue.read_request;
  assign read_request[1] = bth_top.g_link[1].u_link.u_issue.read_request;
  assign head_valid[0] = bth_top.g_link[0].u_link.u_issue.head_valid;
  assign head_valid[1] = bth_top.g_link[1].u_link.u_issue.head_valid;
  assign queue_busy[0][0] = bth_top.u_xbar_lreq.g_slice[0].g_link[0].u_queue.count_q != '0;
  assign queue_busy[0][1] = bth_top.u_xbar_lreq.g_slice[1].g_link[0].u_queue.count_q != '0;
  assign queue_busy[1][0] = bth_top.u_xbar_lreq.g_slice[0].g_link[1].u_queue.count_q != '0;
  assign queue_busy[1][1] = bth_top.u_xbar_lreq.g_slice[1].g_link[1].u_queue.count_q != '0;
  assign fill_offered[0] = {bth_top.u_xbar_fill.g_slice[1].head_request[0],
                            bth_top.u_xbar_fill.g_slice[0].head_request[0]};
  assign fill_offered[1] = {bth_top.u_xbar_fill.g_slice[1].head_request[1],
                            bth_top.u_xbar_fill.g_slice[0].head_request[1]};
  assign fill_taken[0] = bth_top.u_xbar_fill.head_taken[0];
  assign fill_taken[1] = bth_top.u_xbar_fill.head_taken[1];
  assign slice_fill_valid = {bth_top.u_xbar_fill.xbar_slice_fill_valid[1],
                             bth_top.u_xbar_fill.xbar_slice_fill_valid[0]};
  assign slice_fill_ready = {bth_top.u_xbar_fill.slice_xbar_fill_ready[1],
                             bth_top.u_xbar_fill.slice_xbar_fill_ready[0]};

  probe_link_rd u_rd (
      .clk         (bth_top.clk),
      .rst_n       (bth_top.rst_sync_n),
      .read_go     (read_go),
      .tracker_free(tracker_free),
      .credit      (credit),
      .read_request(read_request),
      .head_valid  (head_valid),
      .queue_busy  (queue_busy)
  );

  probe_link_fill u_fill (
      .clk        (bth_top.clk),
      .rst_n      (bth_top.rst_sync_n),
      .offered    (fill_offered),
      .taken      (fill_taken),
      .slice_valid(slice_fill_valid),
      .slice_ready(slice_fill_ready)
  );
endmodule

bind bth_top probe_link_top u_probe_link_top ();

bind bth_xbar_lreq probe_link_queue u_probe_queue_0_0 (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (6'(g_slice[0].g_link[0].u_queue.count_q)),
    .head_valid(g_slice[0].g_link[0].u_queue.head_valid_q),
    .pop       (g_slice[0].g_link[0].u_queue.pop_fire),
    .push      (g_slice[0].g_link[0].u_queue.push_fire),
    .stored    (6'(g_slice[0].g_link[0].u_queue.stored_count_q))
);
bind bth_xbar_lreq probe_link_queue u_probe_queue_1_0 (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (6'(g_slice[1].g_link[0].u_queue.count_q)),
    .head_valid(g_slice[1].g_link[0].u_queue.head_valid_q),
    .pop       (g_slice[1].g_link[0].u_queue.pop_fire),
    .push      (g_slice[1].g_link[0].u_queue.push_fire),
    .stored    (6'(g_slice[1].g_link[0].u_queue.stored_count_q))
);
bind bth_xbar_lreq probe_link_queue u_probe_queue_0_1 (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (6'(g_slice[0].g_link[1].u_queue.count_q)),
    .head_valid(g_slice[0].g_link[1].u_queue.head_valid_q),
    .pop       (g_slice[0].g_link[1].u_queue.pop_fire),
    .push      (g_slice[0].g_link[1].u_queue.push_fire),
    .stored    (6'(g_slice[0].g_link[1].u_queue.stored_count_q))
);
bind bth_xbar_lreq probe_link_queue u_probe_queue_1_1 (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (6'(g_slice[1].g_link[1].u_queue.count_q)),
    .head_valid(g_slice[1].g_link[1].u_queue.head_valid_q),
    .pop       (g_slice[1].g_link[1].u_queue.pop_fire),
    .push      (g_slice[1].g_link[1].u_queue.push_fire),
    .stored    (6'(g_slice[1].g_link[1].u_queue.stored_count_q))
);
