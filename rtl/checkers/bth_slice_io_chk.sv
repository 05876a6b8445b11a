// Slice boundary rules: handshakes, link requests only with room, response
// queue pushes only with room, no request before the init walk, and every
// flush operation finished exactly once
module bth_slice_io_chk
  import bth_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            xbar_slice_req_valid,
    input port_slice_req_t xbar_slice_req,
    input logic            slice_xbar_req_ready,
    input logic            slice_xbar_rsp_valid,
    input slice_port_rsp_t slice_xbar_rsp,
    input logic            xbar_slice_rsp_ready,
    input logic            slice_xbar_lreq_valid,
    input slice_link_req_t slice_xbar_lreq,
    input lreq_room_t      xbar_slice_lreq_room,
    input cfg_t            cfg,
    input logic            commit_valid_s3,
    input logic            commit_phase_s3,
    input logic            commit_link_s3,
    input logic            commit_through_s3,
    input logic            commit_rsp_valid,
    input logic            commit_rsp_room,
    input logic            commit_rsp_full,
    input logic            fill_rsp_valid,
    input logic            fill_rsp_room,
    input logic            fill_rsp_full,
    input logic            xbar_slice_fill_valid,
    input link_slice_rsp_t xbar_slice_fill,
    input logic            slice_xbar_fill_ready,
    input logic            scope_slice_inv_valid,
    input inv_op_t         scope_slice_inv,
    input logic            slice_scope_inv_ready,
    input logic            scan_tag_flush_valid,
    input flush_op_t       scan_tag_flush,
    input logic            tag_scan_flush_ready,
    input logic            tag_scan_flush_done_valid,
    input logic            init_done
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  // Flush operations in the tag pipeline: arbitration, tag read, compare,
  // commit and the done register
  localparam int unsigned FLUSH_INFLIGHT_MAX = 4;

  logic [2:0] flush_inflight_q;
  logic       flush_accept;

  assign flush_accept = scan_tag_flush_valid && tag_scan_flush_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_inflight_q <= '0;
    end else if (flush_accept && !tag_scan_flush_done_valid) begin
      flush_inflight_q <= flush_inflight_q + 3'd1;
    end else if (!flush_accept && tag_scan_flush_done_valid) begin
      flush_inflight_q <= flush_inflight_q - 3'd1;
    end
  end

  a_flush_done_once :
  assert property (@(posedge clk) disable iff (checks_off)
      tag_scan_flush_done_valid |-> flush_inflight_q != '0)
  else $error("flush done without a flush operation in the pipeline");

  a_flush_inflight_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      flush_inflight_q <= 3'(FLUSH_INFLIGHT_MAX))
  else $error("more flush operations in flight than pipeline stages");

  a_no_request_before_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !init_done |-> !slice_xbar_req_ready && !slice_scope_inv_ready)
  else $error("request taken before the init walk finished");

  // The commit stage sends a link request only with the room bits of its
  // home link and answer classes set, so the queue's backpressure shows as a
  // commit stage that waits. The request is shown whether sent or not.
  logic [LINK_ID_W-1:0] lreq_link;
  logic                 lreq_room_seen;
  logic                 commit_lreq_wait;

  assign lreq_link = cfg_home_link(cfg, slice_xbar_lreq.line_addr);
  assign lreq_room_seen = xbar_slice_lreq_room.queue_room[lreq_link]
      && (slice_xbar_lreq.kind == LREQ_WRITE || xbar_slice_lreq_room.fill_open[lreq_link])
      && (slice_xbar_lreq.kind == LREQ_READ || xbar_slice_lreq_room.ack_open[lreq_link]);
  assign commit_lreq_wait = commit_valid_s3 && !lreq_room_seen
      && (commit_phase_s3 || commit_link_s3 || commit_through_s3);

  a_lreq_only_with_room :
  assert property (@(posedge clk) disable iff (checks_off) slice_xbar_lreq_valid |-> lreq_room_seen)
  else $error("link request sent without room in the slice-to-link crossbar");

  a_no_x_lreq :
  assert property (@(posedge clk) disable iff (checks_off)
      slice_xbar_lreq_valid |-> !$isunknown(slice_xbar_lreq))
  else $error("link request unknown");

  // Each lane pushes into its response queue only while the queue has room
  a_commit_rsp_with_room :
  assert property (@(posedge clk) disable iff (checks_off) commit_rsp_valid |-> commit_rsp_room)
  else $error("commit lane response pushed into a full response queue");

  a_fill_rsp_with_room :
  assert property (@(posedge clk) disable iff (checks_off) fill_rsp_valid |-> fill_rsp_room)
  else $error("fill lane response pushed into a full response queue");

  // Handshakes
  bth_handshake_chk #(
      .WIDTH($bits(port_slice_req_t))
  ) u_req_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (xbar_slice_req_valid),
      .ready  (slice_xbar_req_ready),
      .payload(xbar_slice_req)
  );

  bth_handshake_chk #(
      .WIDTH($bits(slice_port_rsp_t))
  ) u_rsp_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (slice_xbar_rsp_valid),
      .ready  (xbar_slice_rsp_ready),
      .payload(slice_xbar_rsp)
  );

  bth_handshake_chk #(
      .WIDTH($bits(link_slice_rsp_t))
  ) u_fill_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (xbar_slice_fill_valid),
      .ready  (slice_xbar_fill_ready),
      .payload(xbar_slice_fill)
  );

  bth_handshake_chk #(
      .WIDTH($bits(inv_op_t))
  ) u_inv_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (scope_slice_inv_valid),
      .ready  (slice_scope_inv_ready),
      .payload(scope_slice_inv)
  );

  bth_handshake_chk #(
      .WIDTH($bits(flush_op_t))
  ) u_flush_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (scan_tag_flush_valid),
      .ready  (tag_scan_flush_ready),
      .payload(scan_tag_flush)
  );


  // Cover points, atomics by operation and width, fills by status
  c_atomic_add_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_ADD && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_add_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_ADD && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_smin_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_SMIN && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_smin_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_SMIN && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_smax_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_SMAX && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_smax_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_SMAX && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_umin_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_UMIN && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_umin_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_UMIN && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_umax_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_UMAX && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_umax_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_UMAX && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_and_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_AND && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_and_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_AND && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_or_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_OR && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_or_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_OR && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_xor_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_XOR && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_xor_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_XOR && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_xchg_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_XCHG && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_xchg_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_XCHG && xbar_slice_req.atom_wide == 1'b1);
  c_atomic_cas_32 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_CAS && xbar_slice_req.atom_wide == 1'b0);
  c_atomic_cas_64 :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_ATOMIC
      && xbar_slice_req.atom_op == ATOM_CAS && xbar_slice_req.atom_wide == 1'b1);
  c_far_atomic_sent :
  cover property (@(posedge clk) disable iff (checks_off)
      slice_xbar_lreq_valid && slice_xbar_lreq.kind == LREQ_ATOMIC);
  c_poisoned_writeback :
  cover property (@(posedge clk) disable iff (checks_off)
      slice_xbar_lreq_valid && slice_xbar_lreq.kind == LREQ_WRITE && slice_xbar_lreq.poison);
  c_fill_poison :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_fill_valid && slice_xbar_fill_ready && xbar_slice_fill.status == CMPL_POISON);
  c_fill_timeout :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_fill_valid && slice_xbar_fill_ready && xbar_slice_fill.status == CMPL_TIMEOUT);
  c_fill_link_error :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_fill_valid && slice_xbar_fill_ready && xbar_slice_fill.status == CMPL_LINK_ERR);
  c_system_load :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_LOAD && xbar_slice_req.scope == SCOPE_SYS);
  c_system_store :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && slice_xbar_req_ready && xbar_slice_req.op == REQ_STORE && xbar_slice_req.scope == SCOPE_SYS);
  c_request_stalled :
  cover property (@(posedge clk) disable iff (checks_off)
      xbar_slice_req_valid && !slice_xbar_req_ready);
  c_response_stalled :
  cover property (@(posedge clk) disable iff (checks_off)
      slice_xbar_rsp_valid && !xbar_slice_rsp_ready);
  c_link_request_stalled :
  cover property (@(posedge clk) disable iff (checks_off) commit_lreq_wait);
  c_response_queue_full :
  cover property (@(posedge clk) disable iff (checks_off) commit_rsp_full || fill_rsp_full);
  c_range_walk_by_set :
  cover property (@(posedge clk) disable iff (checks_off)
      scope_slice_inv_valid && slice_scope_inv_ready && scope_slice_inv.by_set);

endmodule

bind bth_slice bth_slice_io_chk u_bth_slice_io_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .xbar_slice_req_valid     (xbar_slice_req_valid),
    .xbar_slice_req           (xbar_slice_req),
    .slice_xbar_req_ready     (slice_xbar_req_ready),
    .slice_xbar_rsp_valid     (slice_xbar_rsp_valid),
    .slice_xbar_rsp           (slice_xbar_rsp),
    .xbar_slice_rsp_ready     (xbar_slice_rsp_ready),
    .slice_xbar_lreq_valid    (slice_xbar_lreq_valid),
    .slice_xbar_lreq          (slice_xbar_lreq),
    .xbar_slice_lreq_room     (xbar_slice_lreq_room),
    .cfg                      (cfg),
    .commit_valid_s3          (commit_valid_s3),
    .commit_phase_s3          (commit_phase_s3),
    .commit_link_s3           (commit_cmd_s3.writeback || commit_cmd_s3.read_request),
    .commit_through_s3        (commit_cmd_s3.write_through),
    .commit_rsp_valid         (commit_rsp_valid),
    .commit_rsp_room          (commit_rsp_room),
    .commit_rsp_full          (commit_rsp_full),
    .fill_rsp_valid           (fill_rsp_valid),
    .fill_rsp_room            (fill_rsp_room),
    .fill_rsp_full            (fill_rsp_full),
    .xbar_slice_fill_valid    (xbar_slice_fill_valid),
    .xbar_slice_fill          (xbar_slice_fill),
    .slice_xbar_fill_ready    (slice_xbar_fill_ready),
    .scope_slice_inv_valid    (scope_slice_inv_valid),
    .scope_slice_inv          (scope_slice_inv),
    .slice_scope_inv_ready    (slice_scope_inv_ready),
    .scan_tag_flush_valid     (scan_tag_flush_valid),
    .scan_tag_flush           (scan_tag_flush),
    .tag_scan_flush_ready     (tag_scan_flush_ready),
    .tag_scan_flush_done_valid(tag_scan_flush_done_valid),
    .init_done                (init_done)
);
