// bth_port_order against a model of the per-ID lists, on a few slots and IDs
module formal_port_order
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int USED_SLOTS = 4,
    parameter int USED_IDS = 2,
    parameter int HEAD_LATENCY = 2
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

  localparam int WAIT_WIDTH = $clog2(HEAD_LATENCY + 2);

  logic                  started_q = 1'b0;
  logic                  checks_on;
  logic [     SLOTS-1:0] offered;
  logic                  pick_valid;
  logic [    SLOT_W-1:0] pick_slot;
  logic                  successor_valid;
  logic [    SLOT_W-1:0] successor_slot;
  logic                  advance_valid;
  logic [    SLOT_W-1:0] advance_slot;
  logic                  take_valid;
  logic [    SLOT_W-1:0] take_slot;

  // Model: live slots, their IDs and holds, and issue order between them
  logic [     SLOTS-1:0] live_q;
  logic [  AXI_ID_W-1:0] id_q              [USED_SLOTS];
  logic [USED_SLOTS-1:0] hold_q;
  logic [USED_SLOTS-1:0] older_q           [USED_SLOTS];
  logic [USED_SLOTS-1:0] first_of_id;
  logic [USED_SLOTS-1:0] has_younger;
  logic [  AXI_ID_W-1:0] taken_id_q;
  logic                  take_valid_q;
  logic                  successor_taken_q;
  logic [    SLOT_W-1:0] taken_slot_q;

  // Lists of the table
  logic [     SLOTS-1:0] waiting;
  logic [     SLOTS-1:0] listed;
  logic [     SLOTS-1:0] shown;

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
      .order_port_advance_slot   (advance_slot)
  );

  assign take_valid = take_pick || take_successor || take_head;

  always_comb begin
    take_slot = head_slot;
    if (take_pick) begin
      take_slot = pick_slot;
    end else if (take_successor) begin
      take_slot = successor_slot;
    end
  end

  // Neighbours of the table
  // The engine takes at most one slot a cycle, the pick or the successor
  // only while offered, and a head by name only while it is offered. A head
  // taken by name is the one whose answer arrives now, so it was not answered
  // when the pick was formed and is never the pick. A slot goes out again no
  // sooner than two cycles after its take, because it is released from the
  // read or retire stage and then reserved. Issues go to the first few slots
  // and IDs, and the table keeps its full slot and ID space, which the
  // package fixes. An answered live slot stays answered until it is taken.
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
      assume (!(pick_valid && pick_slot == head_slot));
    end
    if (issue_valid) begin
      assume (issue_slot < SLOT_W'(USED_SLOTS));
      assume (issue_id < AXI_ID_W'(USED_IDS));
      assume (!live_q[issue_slot]);
      assume (!(take_valid && take_slot == issue_slot));
      assume (!(take_valid_q && taken_slot_q == issue_slot));
    end
  end

  logic [SLOTS-1:0] done_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_live_q <= '0;
    end else begin
      done_live_q <= done & live_q & ~(take_valid ? SLOTS'(1) << take_slot : SLOTS'(0));
    end
  end

  always_comb begin
    if (checks_on) begin
      assume ((done_live_q & ~done) == '0);
    end
  end

  // The tail walk after reset takes 256 cycles, far past this proof's depth,
  // so the script cuts the walk's done flag free and we take the walk as done
  // from the first cycle out of reset. The walk proof shows that the walk
  // ends with every other register at its reset value and every tail row
  // empty, and here the tail RAM starts with any contents, which covers that.
  always_comb begin
    if (checks_on) begin
      assume (u_order.walk_done_q);
    end
  end

  // Model update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      hold_q <= '0;
      taken_id_q <= '0;
      take_valid_q <= 1'b0;
      successor_taken_q <= 1'b0;
      taken_slot_q <= '0;
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        id_q[slot] <= '0;
        older_q[slot] <= '0;
      end
    end else begin
      take_valid_q <= take_valid;
      successor_taken_q <= take_successor;
      if (take_valid) begin
        taken_slot_q <= take_slot;
      end
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (take_valid && take_slot == SLOT_W'(slot)) begin
          live_q[slot]  <= 1'b0;
          older_q[slot] <= '0;
          taken_id_q    <= id_q[slot];
        end else if (issue_valid && issue_slot == SLOT_W'(slot)) begin
          live_q[slot]  <= 1'b1;
          id_q[slot]    <= issue_id;
          hold_q[slot]  <= issue_hold;
          older_q[slot] <= '0;
        end else begin
          for (int other = 0; other < USED_SLOTS; other++) begin
            if (take_valid && take_slot == SLOT_W'(other)) begin
              older_q[slot][other] <= 1'b0;
            end else if (issue_valid && issue_slot == SLOT_W'(other)) begin
              older_q[slot][other] <= live_q[slot];
            end
          end
        end
      end
    end
  end

  // First live slot of its ID, and slots with a younger one of the same ID
  always_comb begin
    for (int slot = 0; slot < USED_SLOTS; slot++) begin
      first_of_id[slot] = live_q[slot];
      has_younger[slot] = 1'b0;
      for (int other = 0; other < USED_SLOTS; other++) begin
        if (live_q[other] && id_q[other] == id_q[slot]) begin
          if (older_q[other][slot]) begin
            first_of_id[slot] = 1'b0;
          end
          if (older_q[slot][other]) begin
            has_younger[slot] = 1'b1;
          end
        end
      end
    end
  end

  // A waiting successor counts as an offered head
  assign waiting = u_order.successor_valid_q ? SLOTS'(1) << u_order.successor_slot_q : '0;
  assign listed  = u_order.heads_q | waiting;
  assign shown   = offered | waiting;

  // Lines of one ID leave in issue order, and every head, waiting successor
  // and successor is the oldest live slot of its ID. An advanced successor
  // has the ID of the slot taken before it.
  always_comb begin
    if (checks_on) begin
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (take_valid && take_slot == SLOT_W'(slot)) begin
          assert (first_of_id[slot]);
        end
        if (listed[slot]) begin
          assert (first_of_id[slot]);
        end
        if (advance_valid && advance_slot == SLOT_W'(slot)) begin
          assert (first_of_id[slot]);
          assert (id_q[slot] == taken_id_q);
        end
      end
    end
  end

  // One list at a time: a waiting or advanced successor is not a head, and
  // an issued slot is in no list
  always_comb begin
    if (checks_on) begin
      assert ((u_order.heads_q & waiting) == '0);
      if (advance_valid) begin
        assert (!u_order.heads_q[advance_slot]);
      end
      if (successor_valid) begin
        assert (!u_order.heads_q[successor_slot]);
      end
      if (issue_valid) begin
        assert (!listed[issue_slot]);
        assert (!u_order.live_tail_q[issue_slot]);
      end
      if (u_order.stage_b_linked) begin
        assert (u_order.live_tail_q[u_order.stage_b_q.previous]);
      end
    end
  end

  // Nothing is lost on the way: the oldest slot of an ID that is not listed
  // is in the link pipeline, is the successor read in this cycle, or is about
  // to become a head after a link undone by a take
  always_comb begin
    if (checks_on) begin
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (first_of_id[slot] && !listed[slot]) begin
          assert ((u_order.stage_a_q.valid && u_order.stage_a_q.slot == SLOT_W'(slot))
              || (u_order.stage_b_q.valid && u_order.stage_b_q.slot == SLOT_W'(slot))
              || (advance_valid && advance_slot == SLOT_W'(slot))
              || (u_order.relink_q && u_order.relink_slot_q == SLOT_W'(slot)));
        end
      end
    end
  end

  // Only live slots are listed, offered or live tails. The live-tail flag of
  // a taken successor clears one cycle late.
  always_comb begin
    if (checks_on) begin
      assert ((listed & ~live_q) == '0);
      assert ((offered & ~live_q) == '0);
      assert ((u_order.live_tail_q & ~live_q
          & ~(successor_taken_q ? SLOTS'(1) << taken_slot_q : SLOTS'(0))) == '0);
      if (pick_valid) begin
        assert (offered[pick_slot] && done[pick_slot]);
      end
      if (successor_valid) begin
        assert (live_q[successor_slot] && done[successor_slot]);
      end
      if (advance_valid) begin
        assert (live_q[advance_slot]);
      end
    end
  end

  // The oldest slot of an ID is listed within HEAD_LATENCY cycles, and a held
  // one is shown within as many once a younger slot of its ID follows it
  for (genvar slot = 0; slot < USED_SLOTS; slot++) begin : g_progress
    logic [WAIT_WIDTH-1:0] head_wait_q;
    logic [WAIT_WIDTH-1:0] offer_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wait_q <= '0;
      end else if (!first_of_id[slot] || listed[slot]) begin
        head_wait_q <= '0;
      end else if (head_wait_q <= WAIT_WIDTH'(HEAD_LATENCY)) begin
        head_wait_q <= head_wait_q + WAIT_WIDTH'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_wait_q <= '0;
      end else if (!listed[slot] || shown[slot] || !(has_younger[slot] || !hold_q[slot])) begin
        offer_wait_q <= '0;
      end else if (offer_wait_q <= WAIT_WIDTH'(HEAD_LATENCY)) begin
        offer_wait_q <= offer_wait_q + WAIT_WIDTH'(1);
      end
    end

    always_comb begin
      if (checks_on) begin
        assert (head_wait_q <= WAIT_WIDTH'(HEAD_LATENCY));
        assert (offer_wait_q <= WAIT_WIDTH'(HEAD_LATENCY));
      end
    end
  end

  // Reach of the bounded proof: a successor taken at once and after waiting,
  // a waiting successor sent back to the heads, a link undone by a take in
  // the same cycle, and a taken slot issued again behind a live slot of its ID
  logic [USED_SLOTS-1:0] taken_once_q;
  logic                  issue_behind;

  always_comb begin
    issue_behind = 1'b0;
    for (int slot = 0; slot < USED_SLOTS; slot++) begin
      if (live_q[slot] && id_q[slot] == issue_id) begin
        issue_behind = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_once_q <= '0;
    end else begin
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (take_valid && take_slot == SLOT_W'(slot)) begin
          taken_once_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      cover (take_successor && advance_valid);
      cover (take_successor && !advance_valid);
      cover (u_order.successor_evict);
      cover (u_order.relink_q);
      cover (issue_valid && taken_once_q[issue_slot] && issue_behind);
    end
  end

endmodule
