// Command slots of the scope engine. Every accepted operation, from the
// scope-operation port or the command queue, holds one slot from acceptance
// until its completion is posted, so each command keeps its own tag, source
// and result while releases of a context are grouped and completed together.
// A release accepted behind a context-ALL release waits for it. Each source
// posts one ready completion per cycle through an output register, ranked so
// that a burst of acquires or of merged releases never holds up a lone release
// or a device-scope operation.
module bth_scope_slots
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Scope-operation port
    input  logic                       sop_bth_valid,
    input  scope_op_t                  sop_bth_op,
    output logic                       bth_sop_ready,
    output logic                       bth_sop_cmpl_valid,
    output cmpl_t                      bth_sop_cmpl,
    input  logic                       sop_bth_cmpl_ready,
    // Command queue
    input  logic                       ctrl_scope_cmd_valid,
    input  scope_cmd_t                 ctrl_scope_cmd,
    output logic                       scope_ctrl_cmd_ready,
    output logic                       scope_ctrl_cmpl_valid,
    output cmpl_t                      scope_ctrl_cmpl,
    input  logic                       ctrl_scope_cmpl_ready,
    // Every slice initialized
    input  logic                       slice_scope_init_done_p1,
    // Release groups
    output logic         [NUM_CTX-1:0] slots_release_ctx_queued,
    output logic         [NUM_CTX-1:0] slots_release_ctx_lead,
    output logic                       slots_release_all_ready,
    input  logic         [NUM_CTX-1:0] release_slots_ctx_start,
    input  logic                       release_slots_all_start,
    input  logic                       release_slots_done_valid,
    input  logic                       release_slots_done_all,
    input  ctx_t                       release_slots_done_ctx,
    input  cmpl_status_e               release_slots_done_status,
    input  logic         [LINES_W-1:0] release_slots_done_lines,
    // Acquires
    output logic                       slots_acquire_pending,
    input  logic                       acquire_slots_bump,
    // Range walk
    output logic                       slots_range_start,
    output line_addr_t                 slots_range_base,
    output logic         [       31:0] slots_range_len,
    input  logic                       range_slots_idle,
    input  logic                       range_slots_done_valid,
    input  cmpl_status_e               range_slots_done_status,
    input  logic         [LINES_W-1:0] range_slots_done_lines
);

  localparam int unsigned SOURCES = 2;
  localparam int unsigned SOURCE_SOP = 0;
  localparam int unsigned SOURCE_CTRL = 1;
  localparam int unsigned CTX_INDEX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  slot_t                        slot_q            [SCOPE_SLOTS];
  slot_t                        slot_next         [SCOPE_SLOTS];
  logic      [ SCOPE_SLOTS-1:0] slot_enable;
  logic      [ SCOPE_SLOTS-1:0] slot_free;
  logic      [ SCOPE_SLOTS-1:0] older_q           [SCOPE_SLOTS];

  // Acceptance
  logic                         all_open_q;
  logic                         all_outstanding;
  logic                         all_queued;
  logic                         older_outstanding;
  logic      [     NUM_CTX-1:0] ctx_queued;
  logic      [     NUM_CTX-1:0] ctx_lead;
  logic                         all_accept_ok;
  logic                         after_all_new;
  scope_op_t                    ctrl_op;
  slot_t                        source_entry      [    SOURCES];
  logic      [     SOURCES-1:0] source_request;
  logic      [     SOURCES-1:0] source_grant;
  slot_t                        accept_entry;
  logic                         accept;
  logic      [SCOPE_SLOT_W-1:0] alloc_index;
  logic                         alloc_found;
  ctx_vec_t                     ctx_start_vec;
  logic                         all_done;

  // Posting
  logic      [ SCOPE_SLOTS-1:0] release_held;
  logic      [ SCOPE_SLOTS-1:0] rel_acq_open;
  logic      [ SCOPE_SLOTS-1:0] all_held;
  logic      [     SOURCES-1:0] source_lead;
  logic      [ SCOPE_SLOTS-1:0] post_request      [    SOURCES];
  logic      [ SCOPE_SLOTS-1:0] rank_first;
  logic      [ SCOPE_SLOTS-1:0] rank_second;
  logic      [ SCOPE_SLOTS-1:0] post_rank         [    SOURCES];
  logic      [ SCOPE_SLOTS-1:0] post_grant        [    SOURCES];
  logic      [     SOURCES-1:0] post_load;
  logic      [     SOURCES-1:0] out_ready;
  logic      [     SOURCES-1:0] out_valid_q;
  cmpl_t                        out_q             [    SOURCES];
  cmpl_t                        post_cmpl         [    SOURCES];

  // First state of an accepted operation
  function automatic slot_t slot_entry(scope_op_t op, logic from_ctrl, logic after_all);
    slot_t entry;
    entry = '0;
    entry.from_ctrl = from_ctrl;
    entry.tag = op.tag;
    entry.ctx = op.ctx;
    entry.all = op.all || 32'(op.ctx) >= NUM_CTX;
    entry.then_acquire = op.op == SOP_REL_ACQ;
    entry.status = CMPL_OK;
    // A range invalidation ignores the scope field. One on the scope-operation
    // port has no range and completes at once.
    if (op.op == SOP_INV_RANGE) begin
      entry.kind  = from_ctrl ? SLOT_RANGE : SLOT_IMMEDIATE;
      entry.state = from_ctrl ? SLOT_ACTIVE : SLOT_DONE;
    end else if (op.scope == SCOPE_DEV) begin
      entry.kind  = SLOT_IMMEDIATE;
      entry.state = SLOT_DONE;
    end else if (op.op == SOP_ACQ) begin
      entry.kind  = SLOT_ACQUIRE;
      entry.state = SLOT_BUMP;
    end else begin
      entry.kind = SLOT_RELEASE;
      entry.state = SLOT_QUEUED;
      entry.after_all = !entry.all && after_all;
    end
    return entry;
  endfunction

  // Context-ALL ordering
  always_comb begin
    all_outstanding = 1'b0;
    all_queued = 1'b0;
    older_outstanding = 1'b0;
    slots_acquire_pending = 1'b0;
    ctx_queued = '0;
    ctx_lead = '0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      slot_free[i] = slot_q[i].state == SLOT_FREE;
      if (slot_q[i].state == SLOT_BUMP) begin
        slots_acquire_pending = 1'b1;
      end
      if (slot_q[i].kind == SLOT_RELEASE &&
          (slot_q[i].state == SLOT_QUEUED || slot_q[i].state == SLOT_ACTIVE)) begin
        if (slot_q[i].all) begin
          all_outstanding = 1'b1;
          all_queued = all_queued || slot_q[i].state == SLOT_QUEUED;
        end else if (!slot_q[i].after_all) begin
          older_outstanding = 1'b1;
          if (slot_q[i].state == SLOT_QUEUED) begin
            ctx_queued[slot_q[i].ctx[CTX_INDEX_W-1:0]] = 1'b1;
            // A lead REL_ACQ is left out, as in the posting ranks
            if (slot_q[i].lead && !slot_q[i].then_acquire) begin
              ctx_lead[slot_q[i].ctx[CTX_INDEX_W-1:0]] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign slots_release_ctx_queued = ctx_queued;
  assign slots_release_ctx_lead = ctx_lead;

  // A new context-ALL release joins a queued one only while no context
  // release has come in between, and not in the cycle the queued one starts
  assign slots_release_all_ready = all_queued && !older_outstanding;
  assign all_accept_ok = !all_outstanding || (all_queued && all_open_q && !slots_release_all_ready);
  assign all_done = release_slots_done_valid && release_slots_done_all;
  assign after_all_new = all_outstanding && !all_done;

  // Sources
  assign ctrl_op = '{
          op: ctrl_scope_cmd.op,
          all: ctrl_scope_cmd.all,
          ctx: ctrl_scope_cmd.ctx,
          scope: ctrl_scope_cmd.scope,
          tag: ctrl_scope_cmd.tag
      };

  always_comb begin
    source_entry[SOURCE_SOP] = slot_entry(sop_bth_op, 1'b0, after_all_new);
    source_entry[SOURCE_CTRL] = slot_entry(ctrl_op, 1'b1, after_all_new);
    source_entry[SOURCE_SOP].lead =
        source_lead[SOURCE_SOP] && source_entry[SOURCE_SOP].kind == SLOT_RELEASE;
    source_entry[SOURCE_CTRL].lead =
        source_lead[SOURCE_CTRL] && source_entry[SOURCE_CTRL].kind == SLOT_RELEASE;
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic entry_ok;
    ctx_t op_ctx;
    logic op_all;
    logic [SCOPE_SLOTS-1:0] op_ctx_held;

    // A lead release finds no release of its contexts held, so its group
    // holds no other slot of the first rank
    assign op_ctx = source == SOURCE_SOP ? sop_bth_op.ctx : ctrl_op.ctx;
    assign op_all = (source == SOURCE_SOP ? sop_bth_op.all : ctrl_op.all) || 32'(op_ctx) >= NUM_CTX;

    always_comb begin
      for (int j = 0; j < SCOPE_SLOTS; j++) begin
        op_ctx_held[j] = release_held[j] && (op_all || slot_q[j].all || slot_q[j].ctx == op_ctx);
      end
    end

    assign source_lead[source] = op_ctx_held == '0;

    assign entry_ok = source_entry[source].kind == SLOT_RANGE ? range_slots_idle
        : (source_entry[source].kind == SLOT_RELEASE && source_entry[source].all) ? all_accept_ok
        : 1'b1;
    assign source_request[source] = entry_ok && alloc_found && slice_scope_init_done_p1 &&
        (source == SOURCE_SOP ? sop_bth_valid : ctrl_scope_cmd_valid);
  end

  bth_ffs #(
      .N(SCOPE_SLOTS)
  ) u_alloc (
      .vector(slot_free),
      .index (alloc_index),
      .found (alloc_found)
  );

  bth_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(source_request),
      .advance(1'b1),
      .grant  (source_grant)
  );

  assign bth_sop_ready = source_grant[SOURCE_SOP];
  assign scope_ctrl_cmd_ready = source_grant[SOURCE_CTRL];
  assign accept = source_grant != '0;
  assign accept_entry = source_grant[SOURCE_CTRL] ? source_entry[SOURCE_CTRL]
      : source_entry[SOURCE_SOP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_open_q <= 1'b0;
    end else if (accept && accept_entry.kind == SLOT_RELEASE) begin
      all_open_q <= accept_entry.all;
    end
  end

  assign slots_range_start = source_grant[SOURCE_CTRL] && accept_entry.kind == SLOT_RANGE;
  assign slots_range_base = ctrl_scope_cmd.base;
  assign slots_range_len = ctrl_scope_cmd.len_lines;

  // Slot table
  assign ctx_start_vec = ctx_vec_t'(release_slots_ctx_start);

  for (genvar i = 0; i < SCOPE_SLOTS; i++) begin : g_slot
    logic start_hit;
    logic release_hit;
    logic range_hit;
    logic bump_hit;
    logic post_hit;
    logic allocate;
    logic unblock;

    assign allocate = accept && alloc_index == SCOPE_SLOT_W'(i);
    assign start_hit = slot_q[i].kind == SLOT_RELEASE && slot_q[i].state == SLOT_QUEUED &&
        (slot_q[i].all ? release_slots_all_start
                       : !slot_q[i].after_all && ctx_start_vec[slot_q[i].ctx]);
    assign release_hit = slot_q[i].kind == SLOT_RELEASE && slot_q[i].state == SLOT_ACTIVE &&
        release_slots_done_valid && release_slots_done_all == slot_q[i].all &&
        (slot_q[i].all || release_slots_done_ctx == slot_q[i].ctx);
    assign range_hit = slot_q[i].kind == SLOT_RANGE && slot_q[i].state == SLOT_ACTIVE &&
        range_slots_done_valid;
    assign bump_hit = slot_q[i].state == SLOT_BUMP && acquire_slots_bump;
    assign post_hit = (post_grant[SOURCE_SOP][i] && post_load[SOURCE_SOP]) ||
        (post_grant[SOURCE_CTRL][i] && post_load[SOURCE_CTRL]);
    assign unblock = all_done && slot_q[i].after_all;

    always_comb begin
      slot_next[i] = slot_q[i];
      if (allocate) begin
        slot_next[i] = accept_entry;
      end else begin
        if (start_hit) begin
          slot_next[i].state = SLOT_ACTIVE;
        end
        if (release_hit) begin
          slot_next[i].state  = slot_q[i].then_acquire ? SLOT_BUMP : SLOT_DONE;
          slot_next[i].status = release_slots_done_status;
          slot_next[i].lines  = release_slots_done_lines;
        end
        if (range_hit) begin
          slot_next[i].state  = SLOT_DONE;
          slot_next[i].status = range_slots_done_status;
          slot_next[i].lines  = range_slots_done_lines;
        end
        if (bump_hit) begin
          slot_next[i].state = SLOT_DONE;
        end
        if (post_hit) begin
          slot_next[i].state = SLOT_FREE;
        end
        if (unblock) begin
          slot_next[i].after_all = 1'b0;
        end
      end
    end

    assign slot_enable[i] = allocate || start_hit || release_hit || range_hit || bump_hit ||
        post_hit || unblock;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[i] <= '0;
      end else if (slot_enable[i]) begin
        slot_q[i] <= slot_next[i];
      end
    end

    // Age: a new slot is younger than every slot in use
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[i] <= '0;
      end else if (accept) begin
        older_q[i] <= allocate ? ~slot_free : older_q[i] & ~(SCOPE_SLOTS'(1) << alloc_index);
      end
    end

    // A release posts only after every older release of its contexts from
    // its own source, and after every older REL_ACQ of its contexts from
    // either source. The REL_ACQ's release may have taken a failure and
    // cleared the sticky status, so this one must not be seen to complete
    // ahead of that report. The same holds through an older release of ALL
    // that waits for a REL_ACQ of any context, and one such step covers every
    // chain between contexts.
    logic [SCOPE_SLOTS-1:0] same_ctx;
    logic [SCOPE_SLOTS-1:0] same_source;
    logic                   wait_older;
    logic                   post_ready;

    assign release_held[i] = slot_q[i].kind == SLOT_RELEASE && slot_q[i].state != SLOT_FREE;
    assign rel_acq_open[i] = slot_q[i].kind == SLOT_RELEASE && slot_q[i].then_acquire &&
        slot_q[i].state != SLOT_DONE && slot_q[i].state != SLOT_FREE;
    assign all_held[i] = slot_q[i].kind == SLOT_RELEASE && slot_q[i].all &&
        slot_q[i].state != SLOT_FREE && (older_q[i] & rel_acq_open) != '0;

    always_comb begin
      for (int j = 0; j < SCOPE_SLOTS; j++) begin
        same_ctx[j] = slot_q[i].all || slot_q[j].all || slot_q[j].ctx == slot_q[i].ctx;
        same_source[j] = slot_q[j].from_ctrl == slot_q[i].from_ctrl;
      end
    end

    assign wait_older = slot_q[i].kind == SLOT_RELEASE &&
        (older_q[i] & same_ctx & ((release_held & same_source) | rel_acq_open | all_held)) != '0;
    assign post_ready = slot_q[i].state == SLOT_DONE && !wait_older;
    assign post_request[SOURCE_SOP][i] = post_ready && !slot_q[i].from_ctrl;
    assign post_request[SOURCE_CTRL][i] = post_ready && slot_q[i].from_ctrl;

    // Ranks: device-scope operations and lead releases, other releases, then
    // acquires and range walks. A lead REL_ACQ ranks second, because REL_ACQs
    // of several contexts can finish together on one generation bump.
    assign rank_first[i] = slot_q[i].kind == SLOT_IMMEDIATE ||
        (slot_q[i].kind == SLOT_RELEASE && slot_q[i].lead && !slot_q[i].then_acquire);
    assign rank_second[i] = slot_q[i].kind == SLOT_RELEASE && !rank_first[i];
  end

  // Completion posting, one output register per source
  assign out_ready[SOURCE_SOP]  = sop_bth_cmpl_ready;
  assign out_ready[SOURCE_CTRL] = ctrl_scope_cmpl_ready;

  for (genvar source = 0; source < SOURCES; source++) begin : g_post
    // Highest rank first, and oldest first within it. One grant per cycle
    // frees at most one slot per source.
    logic [SCOPE_SLOTS-1:0] post_first;
    logic [SCOPE_SLOTS-1:0] post_second;

    assign post_first = post_request[source] & rank_first;
    assign post_second = post_request[source] & rank_second;
    assign post_rank[source] = post_first != '0 ? post_first
        : post_second != '0 ? post_second : post_request[source];

    always_comb begin
      for (int i = 0; i < SCOPE_SLOTS; i++) begin
        post_grant[source][i] = post_rank[source][i] && (post_rank[source] & older_q[i]) == '0;
      end
    end

    logic [SCOPE_SLOT_W-1:0] post_index;
    logic                    post_found;

    assign post_load[source] = post_found && (!out_valid_q[source] || out_ready[source]);

    bth_ffs #(
        .N(SCOPE_SLOTS)
    ) u_post_index (
        .vector(post_grant[source]),
        .index (post_index),
        .found (post_found)
    );

    assign post_cmpl[source] = '{
            tag: slot_q[post_index].tag,
            status: slot_q[post_index].status,
            lines: slot_q[post_index].lines
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[source] <= 1'b0;
      end else if (post_load[source] || out_ready[source]) begin
        out_valid_q[source] <= post_load[source];
      end
    end

    always_ff @(posedge clk) begin
      if (post_load[source]) begin
        out_q[source] <= post_cmpl[source];
      end
    end
  end

  assign bth_sop_cmpl_valid = out_valid_q[SOURCE_SOP];
  assign bth_sop_cmpl = out_q[SOURCE_SOP];
  assign scope_ctrl_cmpl_valid = out_valid_q[SOURCE_CTRL];
  assign scope_ctrl_cmpl = out_q[SOURCE_CTRL];

endmodule
