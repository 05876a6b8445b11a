// Order table of one port direction: only offered heads, the pick and the
// successor are taken, an issued slot is free of the lists, a link goes behind
// a live tail, no tail row is read before the init walk, and the cover points
// of the same-cycle cases that the table must get right
module bth_port_order_chk
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                issue_valid,
    input logic [  SLOT_W-1:0] issue_slot,
    input logic                take_valid,
    input logic [  SLOT_W-1:0] take_slot,
    input logic                take_pick,
    input logic                take_successor,
    input logic                take_head,
    input logic [   SLOTS-1:0] done,
    input logic                pick_valid,
    input logic [  SLOT_W-1:0] pick_slot,
    input logic                successor_valid,
    input logic [  SLOT_W-1:0] successor_slot,
    input logic                successor_waiting,
    input logic [  SLOT_W-1:0] successor_waiting_slot,
    input logic                successor_evict,
    input logic                successor_passed,
    input logic                relink,
    input logic [   SLOTS-1:0] offered,
    input logic [   SLOTS-1:0] heads,
    input logic [   SLOTS-1:0] live_tail,
    input logic                linked,
    input logic [  SLOT_W-1:0] link_previous,
    input logic                advance_valid,
    input logic [  SLOT_W-1:0] advance_slot,
    input logic                stage_b_valid,
    input logic                forward_from_a,
    input logic                forward_from_b,
    input logic                previous_taken,
    input logic                stale_owner,
    input logic [AXI_ID_W-1:0] issue_id,
    input logic                issue_hold,
    input logic                walk_done,
    input logic                tail_write_enable,
    input logic [AXI_ID_W-1:0] tail_write_address,
    input logic                tail_write_valid
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned WALK_CYCLE_W = AXI_ID_W + 1;

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  a_take_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      take_valid && !take_successor |-> offered[take_slot])
  else $error("order table: slot %0d taken while not an offered head", take_slot);

  a_take_one_way :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {take_pick, take_successor, take_head}
  ))
  else $error("order table: more than one slot taken in a cycle");

  a_take_pick :
  assert property (@(posedge clk) disable iff (checks_off)
      take_pick |-> pick_valid && take_slot == pick_slot)
  else $error("order table: pick taken as slot %0d, offered %0d", take_slot, pick_slot);

  a_take_successor :
  assert property (@(posedge clk) disable iff (checks_off)
      take_successor |-> successor_valid && take_slot == successor_slot)
  else $error("order table: successor taken as slot %0d, offered %0d", take_slot, successor_slot);

  // The pick is registered, so it must still be an answered head when used
  a_pick_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      pick_valid |-> offered[pick_slot] && done[pick_slot])
  else $error("order table: pick %0d is no longer an answered head", pick_slot);

  a_successor_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      successor_valid |-> done[successor_slot] && !heads[successor_slot])
  else $error("order table: successor %0d unanswered or a head already", successor_slot);

  a_waiting_not_head :
  assert property (@(posedge clk) disable iff (checks_off)
      successor_waiting |-> !heads[successor_waiting_slot])
  else $error("order table: waiting successor %0d is a head too", successor_waiting_slot);

  a_issue_unlisted :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_valid |-> !heads[issue_slot] && !live_tail[issue_slot]
      && !(successor_waiting && successor_waiting_slot == issue_slot))
  else $error("order table: slot %0d issued while still in a list", issue_slot);

  a_link_live_tail :
  assert property (@(posedge clk) disable iff (checks_off) linked |-> live_tail[link_previous])
  else $error("order table: link behind slot %0d, not a live tail", link_previous);

  a_advance_new_head :
  assert property (@(posedge clk) disable iff (checks_off) advance_valid |-> !heads[advance_slot])
  else $error("order table: successor %0d is a head already", advance_slot);

  // An issue reads its ID's tail row, which is unknown until the walk
  a_tail_read_after_walk :
  assert property (@(posedge clk) disable iff (checks_off) issue_valid |-> walk_done)
  else $error("order table: tail row %0d read before the init walk is done", issue_id);

  a_walk_once :
  assert property (@(posedge clk) disable iff (checks_off) walk_done |=> walk_done)
  else $error("order table: init walk started again without a reset");

  // Walk: row N written empty in cycle N after reset, and nothing listed
  logic [WALK_CYCLE_W-1:0] walk_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_cycle_q <= '0;
    end else if (!walk_cycle_q[AXI_ID_W]) begin
      walk_cycle_q <= walk_cycle_q + WALK_CYCLE_W'(1);
    end
  end

  a_walk_length :
  assert property (@(posedge clk) disable iff (checks_off)
      walk_done == (walk_cycle_q >= WALK_CYCLE_W'(IDS)))
  else $error("order table: init walk done after %0d cycles, not %0d", walk_cycle_q, IDS);

  a_walk_rows :
  assert property (@(posedge clk) disable iff (checks_off)
      !walk_done |-> tail_write_enable && !tail_write_valid
      && tail_write_address == walk_cycle_q[AXI_ID_W-1:0])
  else $error("order table: init walk cycle %0d does not write its tail row empty", walk_cycle_q);

  a_walk_quiet :
  assert property (@(posedge clk) disable iff (checks_off)
      !walk_done |-> heads == '0 && live_tail == '0 && !stage_b_valid && !pick_valid
      && !successor_waiting && !advance_valid && offered == '0)
  else $error("order table: slots listed during the init walk");

  // Same-cycle cases
  c_forward_from_a :
  cover property (@(posedge clk) disable iff (checks_off) issue_valid && forward_from_a);
  c_forward_from_b :
  cover property (@(posedge clk) disable iff (checks_off) issue_valid && forward_from_b);
  c_previous_taken_at_link :
  cover property (@(posedge clk) disable iff (checks_off) stage_b_valid && previous_taken);
  c_stale_tail_other_owner :
  cover property (@(posedge clk) disable iff (checks_off) stage_b_valid && stale_owner);
  c_held_head :
  cover property (@(posedge clk) disable iff (checks_off) (heads & ~offered) != '0);
  c_back_to_back_advance :
  cover property (@(posedge clk) disable iff (checks_off) advance_valid ##1 advance_valid);
  c_back_to_back_successor :
  cover property (@(posedge clk) disable iff (checks_off) take_successor ##1 take_successor);
  c_successor_evicted :
  cover property (@(posedge clk) disable iff (checks_off) successor_evict);
  c_successor_passed :
  cover property (@(posedge clk) disable iff (checks_off) successor_passed && successor_waiting);
  c_relink :
  cover property (@(posedge clk) disable iff (checks_off) relink);
  c_successor_taken_late :
  cover property (@(posedge clk) disable iff (checks_off) take_successor && !advance_valid);

  // Lists in issue order, against a model that numbers the slots of each ID
  // as they are issued and counts those taken. The next slot of an ID to
  // leave is the live one whose number equals that count.
  localparam int ORDINAL_W = 16;
  localparam int HEAD_LATENCY = 2;
  localparam int WAIT_W = $clog2(HEAD_LATENCY + 2);

  logic [    SLOTS-1:0] model_live_q;
  logic [ AXI_ID_W-1:0] model_id_q       [SLOTS];
  logic [    SLOTS-1:0] model_hold_q;
  logic [ORDINAL_W-1:0] model_ordinal_q  [SLOTS];
  logic [ORDINAL_W-1:0] model_issued_q   [  IDS];
  logic [ORDINAL_W-1:0] model_taken_q    [  IDS];
  logic [ AXI_ID_W-1:0] model_taken_id_q;
  logic [    SLOTS-1:0] next_in_line;
  logic [    SLOTS-1:0] has_younger;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_live_q <= '0;
      model_taken_id_q <= '0;
      for (int id = 0; id < IDS; id++) begin
        model_issued_q[id] <= '0;
        model_taken_q[id]  <= '0;
      end
    end else begin
      if (take_valid) begin
        model_live_q[take_slot] <= 1'b0;
        model_taken_q[model_id_q[take_slot]] <= model_taken_q[model_id_q[take_slot]] + 1'b1;
        model_taken_id_q <= model_id_q[take_slot];
      end
      if (issue_valid) begin
        model_live_q[issue_slot] <= 1'b1;
        model_issued_q[issue_id] <= model_issued_q[issue_id] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      model_id_q[issue_slot] <= issue_id;
      model_hold_q[issue_slot] <= issue_hold;
      model_ordinal_q[issue_slot] <= model_issued_q[issue_id];
    end
  end

  // Slots of one ID leave in issue order, so every younger slot of a next
  // slot is still live
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      next_in_line[slot] = model_live_q[slot]
          && model_ordinal_q[slot] == model_taken_q[model_id_q[slot]];
      has_younger[slot] = model_issued_q[model_id_q[slot]] != model_ordinal_q[slot] + 1'b1;
    end
  end

  a_take_in_order :
  assert property (@(posedge clk) disable iff (checks_off) take_valid |-> next_in_line[take_slot])
  else $error("order table: slot %0d taken out of issue order", take_slot);

  a_heads_next_in_line :
  assert property (@(posedge clk) disable iff (checks_off) (heads & ~next_in_line) == '0)
  else $error("order table: a head is not the oldest live slot of its ID");

  // A taken slot's live-tail flag clears one cycle late
  logic [SLOTS-1:0] taken_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_last_q <= '0;
    end else begin
      taken_last_q <= take_valid ? SLOTS'(1) << take_slot : '0;
    end
  end

  a_lists_live :
  assert property (@(posedge clk) disable iff (checks_off)
      (offered & ~model_live_q) == '0 && (live_tail & ~(model_live_q | taken_last_q)) == '0)
  else $error("order table: a slot that is not live is in a list");

  a_advance_successor :
  assert property (@(posedge clk) disable iff (checks_off)
      advance_valid |-> next_in_line[advance_slot] && model_id_q[advance_slot] == model_taken_id_q)
  else $error("order table: successor %0d is not the next slot of its ID", advance_slot);

  // The next slot of an ID is a head within HEAD_LATENCY cycles, and a held
  // head is offered within as many cycles once a younger slot follows it. A
  // successor waiting in its register counts as an offered head.
  logic [SLOTS-1:0] waiting_slot;
  logic [SLOTS-1:0] listed;
  logic [SLOTS-1:0] shown;

  assign waiting_slot = successor_waiting ? SLOTS'(1) << successor_waiting_slot : '0;
  assign listed = heads | waiting_slot;
  assign shown = offered | waiting_slot;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_model_progress
    logic [WAIT_W-1:0] head_wait_q;
    logic [WAIT_W-1:0] offer_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wait_q <= '0;
      end else if (!next_in_line[slot] || listed[slot]) begin
        head_wait_q <= '0;
      end else if (head_wait_q <= WAIT_W'(HEAD_LATENCY)) begin
        head_wait_q <= head_wait_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_wait_q <= '0;
      end else if (!listed[slot] || shown[slot] || !(has_younger[slot] || !model_hold_q[slot])) begin
        offer_wait_q <= '0;
      end else if (offer_wait_q <= WAIT_W'(HEAD_LATENCY)) begin
        offer_wait_q <= offer_wait_q + 1'b1;
      end
    end

    a_head_progress :
    assert property (@(posedge clk) disable iff (checks_off)
        head_wait_q <= WAIT_W'(HEAD_LATENCY) && offer_wait_q <= WAIT_W'(HEAD_LATENCY))
    else $error("order table: slot %0d waits too long to be offered", slot);
  end

endmodule
