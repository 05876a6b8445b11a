// Response order of one direction. The slots of each AXI ID form a list in
// issue order, linked through a RAM, and only list heads are offered to the
// response engine. An ID-indexed RAM holds the last slot issued per ID; an
// issued slot is linked behind it two cycles later, once that slot is known
// to be still a live tail of the same ID, and becomes a head otherwise. Every
// ID of the 8-bit space can hold slots at once.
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
    // Slot taken by the response engine, always an offered head
    input  logic                port_order_take_valid,
    input  logic [  SLOT_W-1:0] port_order_take_slot,
    // Heads that may be taken
    output logic [   SLOTS-1:0] order_port_heads,
    // Successor of the slot taken in the previous cycle, now a head
    output logic                order_port_advance_valid,
    output logic [  SLOT_W-1:0] order_port_advance_slot
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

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
  logic     [  SLOT_W-1:0] tail_read_data;
  logic     [  SLOT_W-1:0] stage_a_previous;
  logic     [AXI_ID_W-1:0] owner_read_data;
  logic                    stage_b_owner_match;
  logic                    stage_b_linked;

  logic                    take_live_tail;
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

  bth_ram_1r1w #(
      .DEPTH        (IDS),
      .WIDTH        (SLOT_W),
      .FLOP_MAX_BITS(0)
  ) u_tail_ram (
      .clk          (clk),
      .read_enable  (port_order_issue_valid),
      .read_address (port_order_issue_id),
      .read_data    (tail_read_data),
      .write_enable (stage_b_q.valid),
      .write_address(stage_b_q.id),
      .write_data   (stage_b_q.slot),
      .write_mask   ({SLOT_W{1'b1}})
  );

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        (AXI_ID_W),
      .FLOP_MAX_BITS(0)
  ) u_owner_ram (
      .clk          (clk),
      .read_enable  (stage_a_q.valid),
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
  assign stage_a_previous = stage_a_q.forward ? stage_a_q.forward_slot : tail_read_data;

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

  assign stage_b_linked = stage_b_q.valid && stage_b_owner_match
      && live_tail_q[stage_b_q.previous] && stage_b_q.previous != stage_b_q.slot
      && !(port_order_take_valid && port_order_take_slot == stage_b_q.previous);

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        (SLOT_W),
      .FLOP_MAX_BITS(0)
  ) u_link_ram (
      .clk          (clk),
      .read_enable  (take_link_read),
      .read_address (port_order_take_slot),
      .read_data    (link_read_data),
      .write_enable (stage_b_linked),
      .write_address(stage_b_q.previous),
      .write_data   (stage_b_q.slot),
      .write_mask   ({SLOT_W{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Take and advance
  // ---------------------------------------------------------------------------
  // A taken slot that is no longer a tail has its successor in the link RAM,
  // which becomes a head in the next cycle
  assign take_live_tail = live_tail_q[port_order_take_slot];
  assign take_link_read = port_order_take_valid && !take_live_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_valid_q <= 1'b0;
    end else begin
      advance_valid_q <= take_link_read;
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
    if (advance_valid_q) begin
      heads_set[link_read_data] = 1'b1;
    end
    if (port_order_take_valid) begin
      heads_clear[port_order_take_slot] = 1'b1;
      live_tail_clear[port_order_take_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heads_q <= '0;
    end else if (heads_set != '0 || heads_clear != '0) begin
      heads_q <= (heads_q & ~heads_clear) | heads_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_tail_q <= '0;
    end else if (live_tail_set != '0 || live_tail_clear != '0) begin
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
  assign order_port_heads = heads_q & ~(live_tail_q & hold_q);
  assign order_port_advance_valid = advance_valid_q;
  assign order_port_advance_slot = link_read_data;

endmodule
