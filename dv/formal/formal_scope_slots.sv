// bth_scope_slots at two contexts, with the command queue idle and tags cut
// to 3 bits. The release groups, the acquire and the range walk are free
// within the rules of their own modules.
module formal_scope_slots
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    localparam int NUM_CTX = 2,
    localparam int TAG_FREE_W = 3,
    localparam int TAGS = 1 << TAG_FREE_W,
    localparam int OPS_MAX = 3,
    localparam int OPS_W = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sop_valid,
    input scope_e                sop_scope,
    input scope_op_e             sop_op,
    input logic                  sop_all,
    input ctx_t                  sop_ctx,
    input logic [TAG_FREE_W-1:0] sop_tag,
    input logic                  cmpl_ready,
    input logic                  init_done,
    input logic [   NUM_CTX-1:0] ctx_start,
    input logic                  all_start,
    input logic                  done_valid,
    input logic                  done_all,
    input logic [           0:0] done_ctx,
    input logic                  bump,
    input logic                  range_idle,
    input logic                  pick_tracked,
    input logic                  pick_first,
    input logic                  pick_second,
    input logic                  pick_empty,
    input cmpl_status_e          done_status,
    input logic [   LINES_W-1:0] done_lines
);

  typedef enum logic [1:0] {
    OP_AHEAD,
    OP_INSIDE,
    OP_GONE
  } op_state_e;

  logic started_q = 1'b0;
  logic checks_on;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  scope_op_t          sop;
  logic               sop_ready;
  logic               cmpl_valid;
  cmpl_t              cmpl;
  logic               ctrl_cmd_ready;
  logic               ctrl_cmpl_valid;
  cmpl_t              ctrl_cmpl;
  logic [NUM_CTX-1:0] ctx_queued;
  logic               all_ready;
  logic               acquire_pending;
  logic               range_start;
  line_addr_t         range_base;
  logic [31:0]        range_len;

  always_comb begin
    sop = '0;
    sop.op = sop_op;
    sop.all = sop_all;
    sop.ctx = sop_ctx;
    sop.scope = sop_scope;
    sop.tag = CMD_TAG_W'(sop_tag);
  end

  bth_scope_slots #(
      .NUM_CTX(NUM_CTX)
  ) u_slots (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sop_bth_valid            (sop_valid),
      .sop_bth_op               (sop),
      .bth_sop_ready            (sop_ready),
      .bth_sop_cmpl_valid       (cmpl_valid),
      .bth_sop_cmpl             (cmpl),
      .sop_bth_cmpl_ready       (cmpl_ready),
      .ctrl_scope_cmd_valid     (1'b0),
      .ctrl_scope_cmd           ('0),
      .scope_ctrl_cmd_ready     (ctrl_cmd_ready),
      .scope_ctrl_cmpl_valid    (ctrl_cmpl_valid),
      .scope_ctrl_cmpl          (ctrl_cmpl),
      .ctrl_scope_cmpl_ready    (1'b1),
      .slice_scope_init_done_p1 (init_done),
      .slots_release_ctx_queued (ctx_queued),
      .slots_release_all_ready  (all_ready),
      .release_slots_ctx_start  (ctx_start),
      .release_slots_all_start  (all_start),
      .release_slots_done_valid (done_valid),
      .release_slots_done_all   (done_all),
      .release_slots_done_ctx   (ctx_t'(done_ctx)),
      .release_slots_done_status(done_status),
      .release_slots_done_lines (done_lines),
      .slots_acquire_pending    (acquire_pending),
      .acquire_slots_bump       (bump),
      .slots_range_start        (range_start),
      .slots_range_base         (range_base),
      .slots_range_len          (range_len),
      .range_slots_idle         (range_idle),
      .range_slots_done_valid   (1'b0),
      .range_slots_done_status  (CMPL_OK),
      .range_slots_done_lines   ('0)
  );

  logic accept;
  logic cmpl_fire;

  assign accept = sop_valid && sop_ready;
  assign cmpl_fire = cmpl_valid && cmpl_ready;

  // ---------------------------------------------------------------------------
  // Neighbours
  // ---------------------------------------------------------------------------
  // A group starts or takes a join only while a release of it is queued and
  // completes only after it started, never in its start cycle. A bump needs a
  // waiting acquire, and slices finish their init once and for all. At most
  // OPS_MAX operations are in flight, so only the lowest slots are used.
  logic [NUM_CTX-1:0] group_open_q;
  logic               all_open_q;
  logic               init_done_q;
  logic [OPS_W-1:0]   ops_q;
  logic [TAGS-1:0][OPS_W-1:0] tag_ops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q <= '0;
      all_open_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_start[c]) begin
          group_open_q[c] <= 1'b1;
        end else if (done_valid && !done_all && done_ctx == 1'(c)) begin
          group_open_q[c] <= 1'b0;
        end
      end
      if (all_start) begin
        all_open_q <= 1'b1;
      end else if (done_valid && done_all) begin
        all_open_q <= 1'b0;
      end
      init_done_q <= init_done;
    end
  end

  always_comb begin
    if (checks_on) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_start[c]) begin
          assume (ctx_queued[c]);
        end
      end
      if (all_start) begin
        assume (all_ready);
      end
      if (done_valid) begin
        if (done_all) begin
          assume (all_open_q && !all_start);
        end else begin
          assume (group_open_q[done_ctx] && !ctx_start[done_ctx]);
        end
      end
      if (bump) begin
        assume (acquire_pending);
      end
      if (init_done_q) begin
        assume (init_done);
      end
      if (ops_q >= OPS_W'(OPS_MAX)) begin
        assume (!sop_valid);
      end
      if (sop_valid) begin
        assume (sop_op != SOP_INV_RANGE);
        assume (sop_scope == SCOPE_DEV || sop_scope == SCOPE_SYS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operations in flight, in all and by tag
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_q <= '0;
      tag_ops_q <= '0;
    end else begin
      if (accept != cmpl_fire) begin
        ops_q <= accept ? ops_q + OPS_W'(1) : ops_q - OPS_W'(1);
      end
      for (int t = 0; t < TAGS; t++) begin
        logic up;
        logic down;
        up = accept && sop_tag == TAG_FREE_W'(t);
        down = cmpl_fire && cmpl.tag == CMD_TAG_W'(t);
        if (up && !down) begin
          tag_ops_q[t] <= tag_ops_q[t] + OPS_W'(1);
        end else if (down && !up) begin
          tag_ops_q[t] <= tag_ops_q[t] - OPS_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked operations
  // ---------------------------------------------------------------------------
  // Any one operation (tracked), two system-scope releases of one context or
  // of context ALL (first and second), either of them plain or a REL_ACQ,
  // and a release of a context accepted while no release of that context or
  // of ALL is held (empty). Acquires, device-scope operations and releases of
  // the other context may be in flight beside the empty release.
  // A tracked tag is used by no other operation while its own is in flight,
  // and the tag of the tracked operation is never used again.
  logic                  release_kind;
  logic                  release_all;
  logic                  tracked_pick;
  logic                  first_pick;
  logic                  second_pick;
  logic                  empty_pick;
  op_state_e             tracked_state_q;
  op_state_e             first_state_q;
  op_state_e             second_state_q;
  op_state_e             empty_state_q;
  logic [TAG_FREE_W-1:0] tracked_tag_q;
  logic [TAG_FREE_W-1:0] first_tag_q;
  logic [TAG_FREE_W-1:0] second_tag_q;
  logic [TAG_FREE_W-1:0] empty_tag_q;
  logic                  first_all_q;
  logic                  first_acquire_q;
  logic                  second_acquire_q;
  logic                  first_ctx_q;
  logic                  empty_ctx_q;
  logic                  empty_started_q;
  logic                  empty_done_q;
  logic [           1:0] empty_wait_q;
  logic                  tracked_done;
  logic                  first_done;
  logic                  second_done;
  logic                  empty_done;
  logic                  empty_ctx_held;

  always_comb begin
    empty_ctx_held = 1'b0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (u_slots.slot_q[i].state != SLOT_FREE && u_slots.slot_q[i].kind == SLOT_RELEASE
          && (u_slots.slot_q[i].all || u_slots.slot_q[i].ctx == sop_ctx)) begin
        empty_ctx_held = 1'b1;
      end
    end
  end

  assign release_kind = sop_scope == SCOPE_SYS && (sop_op == SOP_REL || sop_op == SOP_REL_ACQ);
  assign release_all = sop_all || sop_ctx >= ctx_t'(NUM_CTX);
  assign tracked_pick = accept && pick_tracked && tracked_state_q == OP_AHEAD
      && tag_ops_q[sop_tag] == '0;
  assign first_pick = accept && pick_first && release_kind && first_state_q == OP_AHEAD
      && tag_ops_q[sop_tag] == '0;
  assign second_pick = accept && pick_second && release_kind && first_state_q != OP_AHEAD
      && !first_pick && second_state_q == OP_AHEAD && tag_ops_q[sop_tag] == '0
      && (first_all_q || release_all || sop_ctx[0] == first_ctx_q);
  assign empty_pick = accept && pick_empty && sop_scope == SCOPE_SYS && sop_op == SOP_REL
      && !release_all && empty_state_q == OP_AHEAD && !empty_ctx_held && tag_ops_q[sop_tag] == '0;

  assign tracked_done = tracked_state_q == OP_INSIDE && cmpl_fire
      && cmpl.tag == CMD_TAG_W'(tracked_tag_q);
  assign first_done = first_state_q == OP_INSIDE && cmpl_fire
      && cmpl.tag == CMD_TAG_W'(first_tag_q);
  assign second_done = second_state_q == OP_INSIDE && cmpl_fire
      && cmpl.tag == CMD_TAG_W'(second_tag_q);
  assign empty_done = empty_state_q == OP_INSIDE && cmpl_fire
      && cmpl.tag == CMD_TAG_W'(empty_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_state_q <= OP_AHEAD;
      first_state_q <= OP_AHEAD;
      second_state_q <= OP_AHEAD;
      empty_state_q <= OP_AHEAD;
      tracked_tag_q <= '0;
      first_tag_q <= '0;
      second_tag_q <= '0;
      empty_tag_q <= '0;
      first_all_q <= 1'b0;
      first_acquire_q <= 1'b0;
      second_acquire_q <= 1'b0;
      first_ctx_q <= 1'b0;
      empty_ctx_q <= 1'b0;
    end else begin
      if (tracked_pick) begin
        tracked_state_q <= OP_INSIDE;
        tracked_tag_q <= sop_tag;
      end else if (tracked_done) begin
        tracked_state_q <= OP_GONE;
      end
      if (first_pick) begin
        first_state_q <= OP_INSIDE;
        first_tag_q <= sop_tag;
        first_all_q <= release_all;
        first_acquire_q <= sop_op == SOP_REL_ACQ;
        first_ctx_q <= sop_ctx[0];
      end else if (first_done) begin
        first_state_q <= OP_GONE;
      end
      if (second_pick) begin
        second_state_q <= OP_INSIDE;
        second_tag_q <= sop_tag;
        second_acquire_q <= sop_op == SOP_REL_ACQ;
      end else if (second_done) begin
        second_state_q <= OP_GONE;
      end
      if (empty_pick) begin
        empty_state_q <= OP_INSIDE;
        empty_tag_q <= sop_tag;
        empty_ctx_q <= sop_ctx[0];
      end else if (empty_done) begin
        empty_state_q <= OP_GONE;
      end
    end
  end

  always_comb begin
    if (checks_on && accept) begin
      if (!tracked_pick && tracked_state_q != OP_AHEAD) begin
        assume (sop_tag != tracked_tag_q);
      end
      if (!first_pick && first_state_q == OP_INSIDE) begin
        assume (sop_tag != first_tag_q);
      end
      if (!second_pick && second_state_q == OP_INSIDE) begin
        assume (sop_tag != second_tag_q);
      end
      if (!empty_pick && empty_state_q == OP_INSIDE) begin
        assume (sop_tag != empty_tag_q);
      end
    end
  end

  // The empty release: its group starts in the cycle after acceptance, and
  // once the group completes the completion leaves two cycles later while
  // the port is ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_started_q <= 1'b0;
      empty_done_q <= 1'b0;
      empty_wait_q <= '0;
    end else if (empty_pick) begin
      empty_started_q <= 1'b0;
      empty_done_q <= 1'b0;
      empty_wait_q <= '0;
    end else if (empty_state_q == OP_INSIDE) begin
      if (ctx_start[empty_ctx_q]) begin
        empty_started_q <= 1'b1;
      end
      if (empty_started_q && done_valid && !done_all && done_ctx == empty_ctx_q) begin
        empty_done_q <= 1'b1;
      end
      if (empty_done_q && empty_wait_q != 2'd3) begin
        empty_wait_q <= empty_wait_q + 2'd1;
      end
    end
  end

  always_comb begin
    if (checks_on && empty_state_q == OP_INSIDE) begin
      assume (cmpl_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Where the tracked operation is held
  // ---------------------------------------------------------------------------
  logic [OPS_W-1:0] tracked_places;

  always_comb begin
    tracked_places = '0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (u_slots.slot_q[i].state != SLOT_FREE
          && u_slots.slot_q[i].tag == CMD_TAG_W'(tracked_tag_q)) begin
        tracked_places = tracked_places + OPS_W'(1);
      end
    end
    if (cmpl_valid && cmpl.tag == CMD_TAG_W'(tracked_tag_q)) begin
      tracked_places = tracked_places + OPS_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // What the tracked operation's completion carries
  // ---------------------------------------------------------------------------
  // A system-scope release takes the status and lines of the group
  // completion that ends its slot's active state. Every other operation
  // completes ok with no lines.
  logic               tracked_release_q;
  logic               tracked_taken_q;
  cmpl_status_e       tracked_status_q;
  logic [LINES_W-1:0] tracked_lines_q;
  logic               tracked_group_done;
  logic               tracked_in_slot;
  slot_t              tracked_slot;

  always_comb begin
    tracked_group_done = 1'b0;
    tracked_in_slot = 1'b0;
    tracked_slot = '0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (u_slots.slot_q[i].state != SLOT_FREE
          && u_slots.slot_q[i].tag == CMD_TAG_W'(tracked_tag_q)) begin
        tracked_in_slot = 1'b1;
        tracked_slot = u_slots.slot_q[i];
      end
    end
    if (tracked_state_q == OP_INSIDE && tracked_release_q && !tracked_taken_q && tracked_in_slot
        && tracked_slot.state == SLOT_ACTIVE && done_valid && done_all == tracked_slot.all
        && (tracked_slot.all || ctx_t'(done_ctx) == tracked_slot.ctx)) begin
      tracked_group_done = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_release_q <= 1'b0;
      tracked_taken_q <= 1'b0;
      tracked_status_q <= CMPL_OK;
      tracked_lines_q <= '0;
    end else if (tracked_pick) begin
      tracked_release_q <= release_kind;
      tracked_taken_q <= 1'b0;
      tracked_status_q <= CMPL_OK;
      tracked_lines_q <= '0;
    end else if (tracked_group_done) begin
      tracked_taken_q <= 1'b1;
      tracked_status_q <= done_status;
      tracked_lines_q <= done_lines;
    end
  end

  always_comb begin
    if (checks_on && tracked_state_q == OP_INSIDE) begin
      // The completion carries what the group reported, or ok and no lines
      if (tracked_done) begin
        assert (cmpl.status == tracked_status_q && cmpl.lines == tracked_lines_q);
        assert (tracked_taken_q || !tracked_release_q);
      end

      // Induction: where the record is kept until the completion leaves
      if (tracked_in_slot) begin
        if (!tracked_release_q || tracked_taken_q) begin
          if (tracked_slot.state == SLOT_BUMP || tracked_slot.state == SLOT_DONE) begin
            assert (tracked_slot.status == tracked_status_q);
            assert (tracked_slot.lines == tracked_lines_q);
          end
        end
        if (tracked_release_q) begin
          assert (tracked_slot.kind == SLOT_RELEASE);
          assert (tracked_taken_q == (tracked_slot.state == SLOT_BUMP
                                      || tracked_slot.state == SLOT_DONE));
        end else begin
          assert (tracked_slot.kind != SLOT_RELEASE);
        end
      end
      if (cmpl_valid && cmpl.tag == CMD_TAG_W'(tracked_tag_q)) begin
        assert (tracked_taken_q || !tracked_release_q);
        assert (cmpl.status == tracked_status_q && cmpl.lines == tracked_lines_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // Every operation in flight holds one slot or the completion register, so
  // the counts by tag equal what the slots and the register hold
  logic [OPS_W-1:0]           held_total;
  logic [TAGS-1:0][OPS_W-1:0] held_by_tag;

  // A group is open exactly while releases of it are active
  logic               all_active;
  logic [NUM_CTX-1:0] ctx_active;

  always_comb begin
    all_active = 1'b0;
    ctx_active = '0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (u_slots.slot_q[i].state == SLOT_ACTIVE && u_slots.slot_q[i].kind == SLOT_RELEASE) begin
        if (u_slots.slot_q[i].all) begin
          all_active = 1'b1;
        end else begin
          for (int c = 0; c < NUM_CTX; c++) begin
            if (u_slots.slot_q[i].ctx == ctx_t'(c)) begin
              ctx_active[c] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    held_total = OPS_W'(cmpl_valid);
    held_by_tag = '0;
    for (int t = 0; t < TAGS; t++) begin
      if (cmpl_valid && cmpl.tag == CMD_TAG_W'(t)) begin
        held_by_tag[t] = OPS_W'(1);
      end
    end
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (u_slots.slot_q[i].state != SLOT_FREE) begin
        held_total = held_total + OPS_W'(1);
        for (int t = 0; t < TAGS; t++) begin
          if (u_slots.slot_q[i].tag == CMD_TAG_W'(t)) begin
            held_by_tag[t] = held_by_tag[t] + OPS_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      assert (held_total == ops_q);
      assert (held_by_tag == tag_ops_q);
      if (cmpl_valid) begin
        assert (cmpl.tag < CMD_TAG_W'(TAGS));
      end
      for (int i = 0; i < SCOPE_SLOTS; i++) begin
        assert (u_slots.slot_q[i].state <= SLOT_DONE);
        if (u_slots.slot_q[i].state != SLOT_FREE) begin
          assert (u_slots.slot_q[i].tag < CMD_TAG_W'(TAGS) && !u_slots.slot_q[i].from_ctrl);
          assert (u_slots.slot_q[i].kind != SLOT_RANGE);
          assert (u_slots.slot_q[i].all || u_slots.slot_q[i].ctx < ctx_t'(NUM_CTX));
          if (u_slots.slot_q[i].after_all) begin
            assert (!u_slots.slot_q[i].all && u_slots.slot_q[i].kind == SLOT_RELEASE);
            assert (u_slots.slot_q[i].state == SLOT_QUEUED && u_slots.all_outstanding);
          end
          if (u_slots.slot_q[i].kind == SLOT_IMMEDIATE) begin
            assert (u_slots.slot_q[i].state == SLOT_DONE);
          end
          if (u_slots.slot_q[i].kind == SLOT_ACQUIRE) begin
            assert (u_slots.slot_q[i].state == SLOT_BUMP || u_slots.slot_q[i].state == SLOT_DONE);
          end
          if (u_slots.slot_q[i].state == SLOT_BUMP) begin
            assert (u_slots.slot_q[i].kind == SLOT_ACQUIRE || u_slots.slot_q[i].then_acquire);
          end
        end
        if (i >= OPS_MAX) begin
          assert (u_slots.slot_q[i].state == SLOT_FREE);
        end
      end
      if (tracked_state_q == OP_INSIDE) begin
        assert (tag_ops_q[tracked_tag_q] == OPS_W'(1));
      end
      // Age is a strict order over the slots in use. A context release
      // accepted while a release of context ALL is outstanding waits behind
      // it, and one accepted before it goes first.
      for (int i = 0; i < SCOPE_SLOTS; i++) begin
        if (u_slots.slot_q[i].state != SLOT_FREE) begin
          assert (!u_slots.older_q[i][i]);
          for (int j = 0; j < SCOPE_SLOTS; j++) begin
            if (j != i && u_slots.slot_q[j].state != SLOT_FREE) begin
              assert (u_slots.older_q[i][j] != u_slots.older_q[j][i]);
              assert (!(u_slots.slot_q[i].kind == SLOT_RELEASE && u_slots.slot_q[i].all
                        && u_slots.slot_q[i].state == SLOT_ACTIVE
                        && u_slots.slot_q[j].kind == SLOT_RELEASE && u_slots.slot_q[j].all
                        && u_slots.slot_q[j].state == SLOT_QUEUED));
              if (u_slots.slot_q[i].kind == SLOT_RELEASE && u_slots.slot_q[i].all
                  && (u_slots.slot_q[i].state == SLOT_QUEUED
                      || u_slots.slot_q[i].state == SLOT_ACTIVE)
                  && u_slots.slot_q[j].kind == SLOT_RELEASE && !u_slots.slot_q[j].all
                  && (u_slots.slot_q[j].state == SLOT_QUEUED
                      || u_slots.slot_q[j].state == SLOT_ACTIVE)) begin
                if (u_slots.slot_q[j].after_all) begin
                  assert (u_slots.older_q[j][i]);
                end else begin
                  assert (u_slots.older_q[i][j] && u_slots.slot_q[i].state == SLOT_QUEUED);
                end
              end
            end
          end
        end
      end
      // Age is transitive over the slots that can be in use
      for (int i = 0; i < OPS_MAX; i++) begin
        for (int j = 0; j < OPS_MAX; j++) begin
          for (int k = 0; k < OPS_MAX; k++) begin
            if (u_slots.slot_q[i].state != SLOT_FREE && u_slots.slot_q[j].state != SLOT_FREE
                && u_slots.slot_q[k].state != SLOT_FREE && u_slots.older_q[i][j]
                && u_slots.older_q[j][k]) begin
              assert (u_slots.older_q[i][k]);
            end
          end
        end
      end
      assert (tracked_state_q <= OP_GONE && first_state_q <= OP_GONE);
      assert (second_state_q <= OP_GONE && empty_state_q <= OP_GONE);
      assert (all_open_q == all_active);
      for (int c = 0; c < NUM_CTX; c++) begin
        assert (group_open_q[c] == ctx_active[c]);
      end
      if (tracked_state_q == OP_GONE) begin
        assert (tag_ops_q[tracked_tag_q] == '0);
      end
    end
  end

  // Where the first, second and empty releases are held: a slot, the
  // completion register (HELD_OUT) or nowhere (HELD_NONE)
  localparam int HELD_OUT = SCOPE_SLOTS;
  localparam int HELD_NONE = SCOPE_SLOTS + 1;

  function automatic int held_at(logic [TAG_FREE_W-1:0] tag);
    held_at = HELD_NONE;
    if (cmpl_valid && cmpl.tag == CMD_TAG_W'(tag)) begin
      held_at = HELD_OUT;
    end
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (u_slots.slot_q[i].state != SLOT_FREE && u_slots.slot_q[i].tag == CMD_TAG_W'(tag)) begin
        held_at = i;
      end
    end
  endfunction

  // Progress of a release: queued, active, waiting for its acquire, done,
  // posted
  function automatic int rank_at(int place);
    if (place == HELD_OUT) return 4;
    case (u_slots.slot_q[place].state)
      SLOT_QUEUED: return 0;
      SLOT_ACTIVE: return 1;
      SLOT_BUMP:   return 2;
      default:     return 3;
    endcase
  endfunction

  int first_at;
  int second_at;
  int empty_at;

  assign first_at = held_at(first_tag_q);
  assign second_at = held_at(second_tag_q);
  assign empty_at = held_at(empty_tag_q);

  always_comb begin
    if (checks_on) begin
      if (first_state_q == OP_INSIDE) begin
        assert (tag_ops_q[first_tag_q] == OPS_W'(1));
        if (first_at < SCOPE_SLOTS) begin
          assert (u_slots.slot_q[first_at].kind == SLOT_RELEASE);
          assert (u_slots.slot_q[first_at].all == first_all_q);
          assert (first_all_q || u_slots.slot_q[first_at].ctx == ctx_t'(first_ctx_q));
          assert (u_slots.slot_q[first_at].then_acquire == first_acquire_q);
        end
      end
      if (second_state_q == OP_INSIDE) begin
        assert (first_state_q != OP_AHEAD);
        assert (tag_ops_q[second_tag_q] == OPS_W'(1));
        if (second_at < SCOPE_SLOTS) begin
          assert (u_slots.slot_q[second_at].kind == SLOT_RELEASE);
          assert (first_all_q || u_slots.slot_q[second_at].all
                  || u_slots.slot_q[second_at].ctx == ctx_t'(first_ctx_q));
          assert (u_slots.slot_q[second_at].then_acquire == second_acquire_q);
        end
      end
      // The second release is never further on than the first, except that it
      // may be done and held while the first, a REL_ACQ, waits for its acquire
      if (first_state_q == OP_INSIDE && second_state_q == OP_INSIDE) begin
        assert (first_at != second_at);
        assert (rank_at(second_at) <= rank_at(first_at)
                || (rank_at(first_at) == 2 && rank_at(second_at) == 3));
        if (first_at < SCOPE_SLOTS && second_at < SCOPE_SLOTS) begin
          assert (u_slots.older_q[second_at][first_at] && !u_slots.older_q[first_at][second_at]);
          if (u_slots.slot_q[first_at].state == SLOT_QUEUED) begin
            assert (!u_slots.slot_q[first_at].after_all || u_slots.slot_q[second_at].after_all);
            if (u_slots.slot_q[first_at].all) begin
              assert (u_slots.slot_q[second_at].all || u_slots.slot_q[second_at].after_all);
            end
          end
          if (u_slots.slot_q[first_at].state == SLOT_ACTIVE && u_slots.slot_q[first_at].all) begin
            assert (u_slots.slot_q[second_at].all || u_slots.slot_q[second_at].after_all);
          end
          if (u_slots.slot_q[second_at].all) begin
            assert (!u_slots.slot_q[first_at].after_all);
          end
        end
      end

      if (empty_state_q == OP_INSIDE) begin
        assert (tag_ops_q[empty_tag_q] == OPS_W'(1));
        if (empty_at < SCOPE_SLOTS) begin
          assert (u_slots.slot_q[empty_at].lead);
          assert (u_slots.slot_q[empty_at].kind == SLOT_RELEASE);
          assert (!u_slots.slot_q[empty_at].all && !u_slots.slot_q[empty_at].after_all);
          assert (!u_slots.slot_q[empty_at].then_acquire);
          assert (u_slots.slot_q[empty_at].ctx == ctx_t'(empty_ctx_q));
        end
        if (!empty_done_q) begin
          assert (empty_wait_q == '0);
        end
        if (!empty_started_q) begin
          assert (!empty_done_q && !group_open_q[empty_ctx_q]);
          assert (empty_at < SCOPE_SLOTS && u_slots.slot_q[empty_at].state == SLOT_QUEUED);
        end else if (!empty_done_q) begin
          assert (empty_at < SCOPE_SLOTS && u_slots.slot_q[empty_at].state == SLOT_ACTIVE);
        end else if (empty_wait_q == 2'd0) begin
          assert (empty_at < SCOPE_SLOTS && u_slots.slot_q[empty_at].state == SLOT_DONE);
        end else begin
          assert (empty_at == HELD_OUT);
        end
      end
    end
  end

  // The empty release and the first rank of posting. A lead release is older
  // than every other release of its contexts, so it never waits to post, and
  // at most one lead release of the other context is older than the empty
  // release, which is a lead release itself. Of the
  // older operations of the first rank, at most two are held while it is
  // queued and one is done while its group runs, and none is done once it is
  // done, so it posts in that cycle.
  logic [OPS_W-1:0] empty_ahead_done;
  logic [OPS_W-1:0] empty_ahead_running;

  always_comb begin
    empty_ahead_done = '0;
    empty_ahead_running = '0;
    if (empty_at < SCOPE_SLOTS) begin
      for (int j = 0; j < SCOPE_SLOTS; j++) begin
        if (j != empty_at && u_slots.slot_q[j].state != SLOT_FREE && u_slots.older_q[empty_at][j]
            && u_slots.rank_first[j]) begin
          if (u_slots.slot_q[j].state == SLOT_DONE) begin
            empty_ahead_done = empty_ahead_done + OPS_W'(1);
          end else begin
            empty_ahead_running = empty_ahead_running + OPS_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      assert (ops_q <= OPS_W'(OPS_MAX));
      for (int i = 0; i < SCOPE_SLOTS; i++) begin
        for (int j = 0; j < SCOPE_SLOTS; j++) begin
          if (i != j && u_slots.slot_q[i].state != SLOT_FREE && u_slots.slot_q[j].state != SLOT_FREE
              && u_slots.slot_q[i].kind == SLOT_RELEASE && u_slots.slot_q[j].kind == SLOT_RELEASE
              && u_slots.slot_q[i].lead && (u_slots.slot_q[i].all || u_slots.slot_q[j].all
                                            || u_slots.slot_q[i].ctx == u_slots.slot_q[j].ctx)) begin
            assert (!u_slots.slot_q[j].lead);
            assert (u_slots.older_q[j][i] && !u_slots.older_q[i][j]);
          end
        end
      end
      if (empty_state_q == OP_INSIDE && empty_at < SCOPE_SLOTS) begin
        for (int j = 0; j < SCOPE_SLOTS; j++) begin
          if (j != empty_at && u_slots.slot_q[j].state != SLOT_FREE
              && u_slots.slot_q[j].kind == SLOT_RELEASE
              && (u_slots.slot_q[j].all || u_slots.slot_q[j].ctx == ctx_t'(empty_ctx_q))) begin
            assert (u_slots.older_q[j][empty_at] && !u_slots.older_q[empty_at][j]);
          end
        end
        assert (empty_ahead_running <= OPS_W'(1));
        if (!empty_started_q) begin
          assert (empty_ahead_done + empty_ahead_running <= OPS_W'(2));
        end else if (!empty_done_q) begin
          assert (empty_ahead_done <= OPS_W'(1));
        end else begin
          assert (empty_ahead_done == '0);
        end
      end
    end
  end

  // The empty release done while two acquires that one bump finished wait to
  // post, which the cover run must reach
  logic       empty_beside_q;
  logic [1:0] acquires_done;

  always_comb begin
    acquires_done = '0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (u_slots.slot_q[i].kind == SLOT_ACQUIRE && u_slots.slot_q[i].state == SLOT_DONE
          && acquires_done != 2'd3) begin
        acquires_done = acquires_done + 2'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_beside_q <= 1'b0;
    end else if (empty_pick) begin
      empty_beside_q <= 1'b0;
    end else if (empty_at < SCOPE_SLOTS && u_slots.slot_q[empty_at].state == SLOT_DONE
                 && acquires_done >= 2'd2) begin
      empty_beside_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on) begin
      // Every completion belongs to an operation in flight
      if (cmpl_fire) begin
        assert (cmpl.tag < CMD_TAG_W'(TAGS) && tag_ops_q[cmpl.tag[TAG_FREE_W-1:0]] != '0);
      end

      // The tracked operation is held in exactly one place while in flight,
      // so it is neither lost nor duplicated, and completes once
      if (tracked_state_q == OP_INSIDE) begin
        assert (tracked_places == OPS_W'(1));
      end
      if (cmpl_fire && tracked_state_q == OP_GONE) begin
        assert (cmpl.tag != CMD_TAG_W'(tracked_tag_q));
      end

      // A group is open only while a release of it is active, so the empty
      // release's group and the group of ALL are closed
      if (empty_pick) begin
        assert (!group_open_q[sop_ctx[0]] && !all_open_q);
      end

      // Releases of one context complete in acceptance order, REL_ACQ
      // included
      if (second_done) begin
        assert (first_state_q == OP_GONE);
      end

      // The empty release starts its group at once and leaves two cycles
      // after the group completes
      if (empty_state_q == OP_INSIDE && !empty_started_q) begin
        assert (ctx_queued[empty_ctx_q]);
      end
      if (empty_done) begin
        assert (empty_done_q && empty_wait_q == 2'd1);
      end
      if (empty_state_q == OP_INSIDE && empty_done_q) begin
        assert (empty_wait_q < 2'd2);
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      cover (tracked_done);
      cover (tracked_done && tracked_release_q && cmpl.status == CMPL_LINK_ERR);
      cover (second_done);
      cover (second_done && first_acquire_q && !second_acquire_q);
      cover (empty_done);
      cover (empty_done && empty_beside_q);
    end
  end

  logic unused;
  assign unused = ^{ctrl_cmd_ready, ctrl_cmpl_valid, ctrl_cmpl, range_start, range_base, range_len};

endmodule
