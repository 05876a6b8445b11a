// Response order of one direction. The slots of each AXI ID form a list in
// issue order, linked through a RAM, and only list heads may be taken. An
// ID-indexed RAM holds the last slot issued per ID; an issued slot is linked
// behind it two cycles later, once that slot is known to be still a live tail
// of the same ID, and becomes a head otherwise. Every ID of the 8-bit space
// can hold slots at once. Answered heads are offered two ways: a registered
// round-robin pick over every head, and the successor of a slot just taken,
// which comes straight from the link RAM so that one ID's lines can leave on
// consecutive cycles. After reset we walk the tail RAM once and mark every
// row empty, and the port takes no transfer until the walk is done, because a
// never-written row is unknown in a four-state simulation of the netlist.
module bth_port_order
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Issued slot
    input  logic                port_order_issue_valid,
    input  logic [AXI_ID_W-1:0] port_order_issue_id,
    input  logic [  SLOT_W-1:0] port_order_issue_slot,
    input  logic                port_order_issue_hold,
    // Answered slots
    input  logic [   SLOTS-1:0] port_order_done,
    // Slot taken by the response engine: the pick, the successor, or a head
    // named by the engine, whose answer bypasses the buffer
    input  logic                port_order_take_pick,
    input  logic                port_order_take_successor,
    input  logic                port_order_take_head,
    input  logic [  SLOT_W-1:0] port_order_head_slot,
    // Heads not held back, answered or not
    output logic [   SLOTS-1:0] order_port_heads,
    // Answered head picked round robin in the previous cycle
    output logic                order_port_pick_valid,
    output logic [  SLOT_W-1:0] order_port_pick_slot,
    // Answered successor of a slot taken earlier
    output logic                order_port_successor_valid,
    output logic [  SLOT_W-1:0] order_port_successor_slot,
    // Successor of the slot taken in the previous cycle, as read from the RAM
    output logic                order_port_advance_valid,
    output logic [  SLOT_W-1:0] order_port_advance_slot,
    // Tail RAM walk finished
    output logic                order_port_init_done
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Tail RAM row, empty until the ID first issues
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } tail_t;

  // Link pipeline: stage A reads the owner of the previous tail, stage B
  // links or starts a list
  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    logic [SLOT_W-1:0]   slot;
    logic                forward;       // previous tail taken from an older issue in flight
    logic [SLOT_W-1:0]   forward_slot;
  } stage_a_t;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    logic [SLOT_W-1:0]   slot;
    logic [SLOT_W-1:0]   previous;
    logic                listed;       // the ID has a previous tail
    logic                owner_known;  // previous tail known to be of this ID
    logic                reissued;     // previous slot issued again, after this one
  } stage_b_t;

  logic     [   SLOTS-1:0] heads_q;
  logic     [   SLOTS-1:0] live_tail_q;
  logic     [   SLOTS-1:0] hold_q;
  logic     [   SLOTS-1:0] heads_set;
  logic     [   SLOTS-1:0] heads_clear;
  logic     [   SLOTS-1:0] live_tail_set;
  logic     [   SLOTS-1:0] live_tail_clear;

  stage_a_t                stage_a_q;
  stage_b_t                stage_b_q;
  logic                    walk_done_q;
  logic     [AXI_ID_W-1:0] walk_row_q;
  tail_t                   tail_read_data;
  tail_t                   tail_write_data;
  logic                    tail_write_enable;
  logic     [AXI_ID_W-1:0] tail_write_address;
  logic     [  SLOT_W-1:0] stage_a_previous;
  logic                    stage_a_listed;
  logic     [AXI_ID_W-1:0] owner_read_data;
  logic                    stage_b_owner_match;
  logic                    stage_b_linked;

  logic     [   SLOTS-1:0] offered;
  logic     [   SLOTS-1:0] ready;
  logic     [   SLOTS-1:0] ready_rest;
  logic     [   SLOTS-1:0] ready_above;
  logic     [  SLOT_W-1:0] ready_above_index;
  logic                    ready_above_found;
  logic     [  SLOT_W-1:0] ready_rest_index;
  logic                    ready_rest_found;
  logic                    pick_update;
  logic                    pick_valid_q;
  logic     [  SLOT_W-1:0] pick_slot_q;

  logic                    successor_valid;
  logic     [  SLOT_W-1:0] successor_slot;
  logic                    successor_valid_q;
  logic     [  SLOT_W-1:0] successor_slot_q;
  logic                    successor_evict;

  logic                    successor_done;
  logic                    successor_held;
  logic                    successor_live_tail;
  logic                    passed_q;
  logic                    successor_taken_q;
  logic     [  SLOT_W-1:0] successor_taken_slot_q;
  logic                    relink_q;
  logic     [  SLOT_W-1:0] relink_slot_q;

  logic                    take_valid;
  logic     [  SLOT_W-1:0] take_slot;
  logic     [   SLOTS-1:0] take_select;
  logic                    take_live_tail;
  logic                    take_previous;
  logic                    take_link_read;
  logic                    advance_valid_q;
  logic     [  SLOT_W-1:0] link_read_data;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // An older issue of the same ID still in the pipeline has not written the
  // tail RAM yet, so the youngest of them is the previous tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_a_q <= '0;
    end else begin
      stage_a_q.valid <= port_order_issue_valid;
      if (port_order_issue_valid) begin
        stage_a_q.id <= port_order_issue_id;
        stage_a_q.slot <= port_order_issue_slot;
        stage_a_q.forward <= 1'b0;
        stage_a_q.forward_slot <= stage_b_q.slot;
        if (stage_a_q.valid && stage_a_q.id == port_order_issue_id) begin
          stage_a_q.forward <= 1'b1;
          stage_a_q.forward_slot <= stage_a_q.slot;
        end else if (stage_b_q.valid && stage_b_q.id == port_order_issue_id) begin
          stage_a_q.forward <= 1'b1;
        end
      end
    end
  end

  // Tail RAM walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done_q <= 1'b0;
      walk_row_q  <= '0;
    end else if (!walk_done_q) begin
      walk_done_q <= walk_row_q == AXI_ID_W'(IDS - 1);
      walk_row_q  <= walk_row_q + AXI_ID_W'(1);
    end
  end

  assign order_port_init_done = walk_done_q;

  assign tail_write_enable = stage_b_q.valid || !walk_done_q;
  assign tail_write_address = walk_done_q ? stage_b_q.id : walk_row_q;
  assign tail_write_data = '{valid: walk_done_q, slot: walk_done_q ? stage_b_q.slot : '0};

  bth_ram_1r1w #(
      .DEPTH        (IDS),
      .WIDTH        ($bits(tail_t)),
      .FLOP_MAX_BITS(0)
  ) u_tail_ram (
      .clk          (clk),
      .read_enable  (port_order_issue_valid),
      .read_address (port_order_issue_id),
      .read_data    (tail_read_data),
      .write_enable (tail_write_enable),
      .write_address(tail_write_address),
      .write_data   (tail_write_data),
      .write_mask   ({$bits(tail_t) {1'b1}})
  );

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        (AXI_ID_W),
      .FLOP_MAX_BITS(0)
  ) u_owner_ram (
      .clk          (clk),
      .read_enable  (stage_a_q.valid && stage_a_listed),
      .read_address (stage_a_previous),
      .read_data    (owner_read_data),
      .write_enable (port_order_issue_valid),
      .write_address(port_order_issue_slot),
      .write_data   (port_order_issue_id),
      .write_mask   ({AXI_ID_W{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Stage A
  // ---------------------------------------------------------------------------
  assign stage_a_previous = stage_a_q.forward ? stage_a_q.forward_slot : tail_read_data.slot;
  assign stage_a_listed   = stage_a_q.forward || tail_read_data.valid;

  // A previous slot issued again in this cycle is younger than this issue,
  // and its owner is written too late for the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_b_q <= '0;
    end else begin
      stage_b_q.valid <= stage_a_q.valid;
      if (stage_a_q.valid) begin
        stage_b_q.id <= stage_a_q.id;
        stage_b_q.slot <= stage_a_q.slot;
        stage_b_q.previous <= stage_a_previous;
        stage_b_q.listed <= stage_a_listed;
        stage_b_q.owner_known <= stage_a_q.forward;
        stage_b_q.reissued <= port_order_issue_valid && port_order_issue_slot == stage_a_previous;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B
  // ---------------------------------------------------------------------------
  // The previous slot is linked to only while it is a live tail of this ID,
  // never the slot itself, which can be named by a tail entry of its last use
  assign stage_b_owner_match = stage_b_q.owner_known
      || (!stage_b_q.reissued && owner_read_data == stage_b_q.id);

  assign stage_b_linked = stage_b_q.valid && stage_b_q.listed && stage_b_owner_match
      && live_tail_q[stage_b_q.previous] && stage_b_q.previous != stage_b_q.slot
      && !take_previous;

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        (SLOT_W),
      .FLOP_MAX_BITS(0)
  ) u_link_ram (
      .clk          (clk),
      .read_enable  (take_link_read),
      .read_address (take_slot),
      .read_data    (link_read_data),
      .write_enable (stage_b_linked),
      .write_address(stage_b_q.previous),
      .write_data   (stage_b_q.slot),
      .write_mask   ({SLOT_W{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Take and advance
  // ---------------------------------------------------------------------------
  // The successor comes late, from the link RAM, so every lookup of the taken
  // slot is made for each source apart and only then selected by the take.
  assign take_valid = port_order_take_pick || port_order_take_successor || port_order_take_head;

  always_comb begin
    take_slot = port_order_head_slot;
    take_select = SLOTS'(1) << port_order_head_slot;
    take_live_tail = live_tail_q[port_order_head_slot];
    if (port_order_take_pick) begin
      take_slot = pick_slot_q;
      take_select = SLOTS'(1) << pick_slot_q;
      take_live_tail = live_tail_q[pick_slot_q];
    end else if (port_order_take_successor) begin
      take_slot = successor_slot;
      take_live_tail = successor_live_tail;
    end
  end

  // A taken slot that is no longer a tail has its successor in the link RAM,
  // which is offered in the next cycle
  assign take_link_read = take_valid && !take_live_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_valid_q <= 1'b0;
    end else begin
      advance_valid_q <= take_link_read;
    end
  end

  // A taken successor is never a head, and its live-tail flag is cleared one
  // cycle late, from this register, to keep the late take off the 128 flags.
  // Until then a link behind it is refused by the compare below, and a link
  // made in the cycle of the take is undone by making the new slot a head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      successor_taken_q <= 1'b0;
      successor_taken_slot_q <= '0;
      relink_q <= 1'b0;
      relink_slot_q <= '0;
    end else begin
      successor_taken_q <= port_order_take_successor;
      relink_q <= stage_b_linked && port_order_take_successor
          && successor_slot == stage_b_q.previous;
      if (port_order_take_successor) begin
        successor_taken_slot_q <= successor_slot;
      end
      if (stage_b_q.valid) begin
        relink_slot_q <= stage_b_q.slot;
      end
    end
  end

  assign take_previous = (port_order_take_pick && pick_slot_q == stage_b_q.previous)
      || (port_order_take_head && port_order_head_slot == stage_b_q.previous)
      || (successor_taken_q && successor_taken_slot_q == stage_b_q.previous);

  // ---------------------------------------------------------------------------
  // Successor
  // ---------------------------------------------------------------------------
  // A successor not taken at once waits in a register, so that the next line
  // of a multi-beat visit still follows without a gap. The pick goes first,
  // and a waiting successor passed over by it, or followed by a newer one,
  // goes to the heads, where the pick finds it in turn.
  assign successor_valid = advance_valid_q || (successor_valid_q && !passed_q);
  assign successor_slot = advance_valid_q ? link_read_data : successor_slot_q;
  assign successor_evict = successor_valid_q && (advance_valid_q || passed_q);

  always_comb begin
    if (advance_valid_q) begin
      successor_done = port_order_done[link_read_data];
      successor_live_tail = live_tail_q[link_read_data];
      successor_held = live_tail_q[link_read_data] && hold_q[link_read_data];
    end else begin
      successor_done = port_order_done[successor_slot_q];
      successor_live_tail = live_tail_q[successor_slot_q];
      successor_held = live_tail_q[successor_slot_q] && hold_q[successor_slot_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      successor_valid_q <= 1'b0;
      successor_slot_q  <= '0;
      passed_q          <= 1'b0;
    end else begin
      passed_q <= port_order_take_pick && successor_valid_q;
      if (advance_valid_q || port_order_take_successor || successor_evict) begin
        successor_valid_q <= successor_valid && !port_order_take_successor;
        successor_slot_q  <= successor_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------
  // The pick is registered to keep the 128-slot search off the take path. It
  // stays offered until taken, because an answered head leaves the heads only
  // when it is taken, and the next pick starts above it.
  assign offered = heads_q & ~(live_tail_q & hold_q);
  // A head taken by the engine is still a head in this cycle
  assign ready = offered & port_order_done
      & ~(port_order_take_head ? SLOTS'(1) << port_order_head_slot : SLOTS'(0));
  assign ready_rest = pick_valid_q ? ready & ~(SLOTS'(1) << pick_slot_q) : ready;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ready_above[slot] = ready[slot] && SLOT_W'(slot) > pick_slot_q;
    end
  end

  bth_ffs #(
      .N(SLOTS)
  ) u_ready_above (
      .vector(ready_above),
      .index (ready_above_index),
      .found (ready_above_found)
  );

  bth_ffs #(
      .N(SLOTS)
  ) u_ready_rest (
      .vector(ready_rest),
      .index (ready_rest_index),
      .found (ready_rest_found)
  );

  assign pick_update = !pick_valid_q || port_order_take_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else if (pick_update) begin
      pick_valid_q <= ready_rest_found;
      if (ready_rest_found) begin
        pick_slot_q <= ready_above_found ? ready_above_index : ready_rest_index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot flags
  // ---------------------------------------------------------------------------
  always_comb begin
    heads_set = '0;
    heads_clear = '0;
    live_tail_set = '0;
    live_tail_clear = '0;
    if (port_order_issue_valid) begin
      live_tail_set[port_order_issue_slot] = 1'b1;
    end
    if (stage_b_q.valid && !stage_b_linked) begin
      heads_set[stage_b_q.slot] = 1'b1;
    end
    if (stage_b_linked) begin
      live_tail_clear[stage_b_q.previous] = 1'b1;
    end
    if (successor_evict) begin
      heads_set[successor_slot_q] = 1'b1;
    end
    if (relink_q) begin
      heads_set[relink_slot_q] = 1'b1;
    end
    if (port_order_take_pick || port_order_take_head) begin
      heads_clear = take_select;
      live_tail_clear = live_tail_clear | take_select;
    end
    if (successor_taken_q) begin
      live_tail_clear[successor_taken_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heads_q <= '0;
    end else begin
      heads_q <= (heads_q & ~heads_clear) | heads_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_tail_q <= '0;
    end else begin
      live_tail_q <= (live_tail_q & ~live_tail_clear) | live_tail_set;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[slot] <= 1'b0;
      end else if (port_order_issue_valid && port_order_issue_slot == SLOT_W'(slot)) begin
        hold_q[slot] <= port_order_issue_hold;
      end
    end
  end

  // A held slot waits while it is the tail, until its successor is linked
  assign order_port_heads = offered;
  assign order_port_pick_valid = pick_valid_q;
  assign order_port_pick_slot = pick_slot_q;
  assign order_port_successor_valid = successor_valid && successor_done && !successor_held;
  assign order_port_successor_slot = successor_slot;
  assign order_port_advance_valid = advance_valid_q;
  assign order_port_advance_slot = link_read_data;

endmodule
