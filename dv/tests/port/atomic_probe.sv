// Atomic timing probe, bound into each port of the top-level builds when
// PORT_PROBES is set (dv/tests/top_port.mk). For every atomic line it follows
// the slot from its line request through the answer, the take of the write
// line ahead of it in its ID's order, its own take by the write walker and
// the old-value queue to its R beat. It prints every atomic whose R leaves
// more than 64 cycles after its answer, with the line ahead of it, and the
// worst of each step at the end.
module bth_port_atomic_probe
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                issue,
    input logic [AXI_ID_W-1:0] issue_id,
    input logic [  SLOT_W-1:0] issue_slot,
    input logic                retire,
    input logic [AXI_ID_W-1:0] retire_id,
    input logic                request,
    input logic                request_atomic,
    input logic [         1:0] request_op,
    input logic [         1:0] request_scope,
    input logic [  SLOT_W-1:0] request_slot,
    input logic                answer,
    input logic [  SLOT_W-1:0] answer_slot,
    input logic                take,
    input logic [  SLOT_W-1:0] take_slot,
    input logic                push,
    input logic [  SLOT_W-1:0] push_slot,
    input logic                pop,
    input logic [  SLOT_W-1:0] pop_slot,
    input logic                sent,
    input logic                r_valid,
    input logic                r_ready
);

  localparam int STEPS = 6;
  localparam int IDS = 1 << AXI_ID_W;

  longint now;
  longint requested [SLOTS];
  longint answered  [SLOTS];
  longint headed    [SLOTS];
  longint taken     [SLOTS];
  longint pushed    [SLOTS];
  longint popped    [SLOTS];
  int     ahead     [SLOTS];
  int     previous  [SLOTS];
  int     last_slot [  IDS];
  longint line_sent [SLOTS];
  longint line_back [SLOTS];
  int     line_kind [SLOTS];
  logic   atomic    [SLOTS];
  int     follower  [SLOTS];
  longint ahead_sent[SLOTS];
  longint ahead_back[SLOTS];
  int     ahead_kind[SLOTS];
  int     open_ids  [  IDS];
  longint worst     [STEPS];
  longint count;
  longint late;
  longint r_stalled;
  int     in_r      [    $];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        atomic[slot]   = 1'b0;
        follower[slot] = -1;
      end
      for (int id = 0; id < IDS; id++) open_ids[id] = 0;
      in_r.delete();
    end else begin
      now++;
      if (r_valid && !r_ready) r_stalled++;
      if (issue) begin
        ahead[issue_slot] = open_ids[issue_id];
        previous[issue_slot] = open_ids[issue_id] != 0 ? last_slot[issue_id] : -1;
        last_slot[issue_id] = int'(issue_slot);
        line_sent[issue_slot] = -1;
        line_back[issue_slot] = -1;
        open_ids[issue_id]++;
      end
      if (retire) open_ids[retire_id]--;
      if (take && follower[take_slot] >= 0) begin
        headed[follower[take_slot]] = now;
        ahead_sent[follower[take_slot]] = line_sent[take_slot];
        ahead_back[follower[take_slot]] = line_back[take_slot];
        ahead_kind[follower[take_slot]] = line_kind[take_slot];
        follower[take_slot] = -1;
      end
      if (request) begin
        atomic[request_slot] = request_atomic;
        line_sent[request_slot] = now;
        line_kind[request_slot] = int'({request_op, request_scope});
      end
      if (answer) line_back[answer_slot] = now;
      if (request && request_atomic) requested[request_slot] = now;
      if (answer && atomic[answer_slot]) answered[answer_slot] = now;
      if (take && atomic[take_slot]) taken[take_slot] = now;
      if (issue) begin
        headed[issue_slot] = 0;
        if (previous[issue_slot] >= 0) follower[previous[issue_slot]] = int'(issue_slot);
      end
      if (push) pushed[push_slot] = now;
      if (pop) begin
        popped[pop_slot] = now;
        in_r.push_back(int'(pop_slot));
      end
      if (sent && in_r.size() != 0) begin
        int     slot;
        longint ready_at;
        longint step     [STEPS];
        slot = in_r.pop_front();
        ready_at = headed[slot] > answered[slot] ? headed[slot] : answered[slot];
        step[0] = answered[slot] - requested[slot];
        step[1] = ready_at - answered[slot];
        step[2] = taken[slot] - ready_at;
        step[3] = pushed[slot] - taken[slot];
        step[4] = popped[slot] - pushed[slot];
        step[5] = now - popped[slot];
        for (int index = 0; index < STEPS; index++) begin
          if (step[index] > worst[index]) worst[index] = step[index];
        end
        count++;
        if (now - answered[slot] > 64) begin
          late++;
          if (headed[slot] != 0) begin
            $display(
                "probe atomic %m slot %0d: line ahead op %0d scope %0d, request %0d, answered after %0d",
                slot, ahead_kind[slot] >> 2, ahead_kind[slot] & 3, ahead_sent[slot],
                ahead_back[slot] - ahead_sent[slot]);
          end
          $display(
              "probe atomic %m slot %0d: %0d write lines of its ID ahead at issue, request %0d, answer +%0d, line ahead taken +%0d, take +%0d, queue +%0d, pop +%0d, R +%0d",
              slot, ahead[slot], requested[slot], step[0], step[1], step[2], step[3], step[4],
              step[5]);
        end
        atomic[slot] = 1'b0;
      end
    end
  end

  final begin
    if (count != 0) begin
      $display(
          "probe atomic %m: %0d atomics, %0d with R over 64 cycles after the answer; worst request to answer %0d, answer to the take of the line ahead %0d, then to its own take %0d, take to queue %0d, queue %0d, queue to R %0d; R stalled %0d of %0d cycles",
          count, late, worst[0], worst[1], worst[2], worst[3], worst[4], worst[5], r_stalled, now);
    end
  end

endmodule

bind bth_port bth_port_atomic_probe u_bth_port_atomic_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .issue         (u_wr_order.port_wr_issue_valid),
    .issue_id      (u_wr_order.port_wr_issue_id),
    .issue_slot    (u_wr_order.port_wr_issue_slot),
    .retire        (u_wr_order.retire_moves),
    .retire_id     (u_wr_order.retire_record.id),
    .request       (port_xbar_req_valid && xbar_port_req_ready),
    .request_atomic(port_xbar_req.op == REQ_ATOMIC),
    .request_op    (port_xbar_req.op),
    .request_scope (port_xbar_req.scope),
    .request_slot  (port_xbar_req.requester.slot),
    .answer        (xbar_port_rsp_valid && port_xbar_rsp_ready),
    .answer_slot   (xbar_port_rsp.requester.slot),
    .take          (u_wr_order.take_valid),
    .take_slot     (u_wr_order.take_slot),
    .push          (u_wr_order.retire_moves && u_wr_order.retire_record.atomic),
    .push_slot     (u_wr_order.retire_slot_q),
    .pop           (u_wr_order.wr_rd_atom_valid && u_wr_order.rd_wr_atom_ready),
    .pop_slot      (u_wr_order.wr_rd_atom.slot),
    .sent          (u_wr_order.rd_wr_atom_sent),
    .r_valid       (bth_gpu_rvalid),
    .r_ready       (gpu_bth_rready)
);
