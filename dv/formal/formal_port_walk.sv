// bth_port_order from reset through its tail walk, at the full ID space
module formal_port_walk
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    localparam int IDS = 1 << AXI_ID_W,
    localparam int CYCLE_W = AXI_ID_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                issue_valid,
    input logic [AXI_ID_W-1:0] issue_id,
    input logic [  SLOT_W-1:0] issue_slot,
    input logic                issue_hold,
    input logic [   SLOTS-1:0] done,
    input logic                take_pick,
    input logic                take_successor,
    input logic                take_head,
    input logic [  SLOT_W-1:0] head_slot
);

  logic                started_q = 1'b0;
  logic                checks_on;
  logic [   SLOTS-1:0] offered;
  logic                pick_valid;
  logic [  SLOT_W-1:0] pick_slot;
  logic                successor_valid;
  logic [  SLOT_W-1:0] successor_slot;
  logic                advance_valid;
  logic [  SLOT_W-1:0] advance_slot;
  logic                init_done;
  logic [ CYCLE_W-1:0] cycle_q;
  logic                walk_seen_q;
  logic                quiet;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  bth_port_order u_order (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .port_order_issue_valid    (issue_valid),
      .port_order_issue_id       (issue_id),
      .port_order_issue_slot     (issue_slot),
      .port_order_issue_hold     (issue_hold),
      .port_order_done           (done),
      .port_order_take_pick      (take_pick),
      .port_order_take_successor (take_successor),
      .port_order_take_head      (take_head),
      .port_order_head_slot      (head_slot),
      .order_port_heads          (offered),
      .order_port_pick_valid     (pick_valid),
      .order_port_pick_slot      (pick_slot),
      .order_port_successor_valid(successor_valid),
      .order_port_successor_slot (successor_slot),
      .order_port_advance_valid  (advance_valid),
      .order_port_advance_slot   (advance_slot),
      .order_port_init_done      (init_done)
  );

  // Neighbours of the table
  // The port issues nothing until the walk is done, and the engine takes
  // only what is offered. Answers are left free.
  always_comb begin
    assume (32'(take_pick) + 32'(take_successor) + 32'(take_head) <= 1);
    if (take_pick) begin
      assume (pick_valid);
    end
    if (take_successor) begin
      assume (successor_valid);
    end
    if (take_head) begin
      assume (offered[head_slot]);
    end
    if (!init_done) begin
      assume (!issue_valid);
    end
  end

  // Cycles since reset, held once past the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (!cycle_q[AXI_ID_W]) begin
      cycle_q <= cycle_q + CYCLE_W'(1);
    end
  end

  // Walk seen done in an earlier cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_seen_q <= 1'b0;
    end else begin
      walk_seen_q <= init_done;
    end
  end

  // Every register but the RAMs as at reset
  assign quiet = u_order.stage_a_q == '0 && u_order.stage_b_q == '0
      && !u_order.advance_valid_q && !u_order.successor_taken_q
      && u_order.successor_taken_slot_q == '0 && !u_order.relink_q
      && u_order.relink_slot_q == '0 && !u_order.successor_valid_q
      && u_order.successor_slot_q == '0 && !u_order.passed_q
      && !u_order.pick_valid_q && u_order.pick_slot_q == '0
      && u_order.heads_q == '0 && u_order.live_tail_q == '0 && u_order.hold_q == '0;

  always_comb begin
    if (checks_on) begin
      // The walk ends IDS cycles after reset and stays ended
      assert (init_done == (cycle_q >= CYCLE_W'(IDS)));
      assert (!walk_seen_q || init_done);

      // In cycle N of the walk row N of the tail RAM is written empty, and
      // nothing else writes it
      if (!init_done) begin
        assert (u_order.tail_write_enable);
        assert (u_order.tail_write_address == cycle_q[AXI_ID_W-1:0]);
        assert (!u_order.tail_write_data.valid);
      end

      // The table leaves the walk in its reset state, offering nothing
      if (!walk_seen_q) begin
        assert (quiet);
        assert (offered == '0 && !pick_valid && !successor_valid && !advance_valid);
      end
    end
  end

endmodule
