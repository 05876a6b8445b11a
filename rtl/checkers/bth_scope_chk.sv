// Scope engine rules: counter range, flip and drain order, completion status,
// per-context completion order, and the handshakes at its ports
module bth_scope_chk
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS = BUILD_LINKS,
    parameter int unsigned NUM_CTX = BUILD_CTX,
    localparam int unsigned NUM_COUNTERS = NUM_CTX + 1
) (
    input logic                           clk,
    input logic                           rst_n,
    // Ports
    input logic                           sop_bth_valid,
    input scope_op_t                      sop_bth_op,
    input logic                           bth_sop_ready,
    input logic                           bth_sop_cmpl_valid,
    input cmpl_t                          bth_sop_cmpl,
    input logic                           sop_bth_cmpl_ready,
    input logic                           ctrl_scope_cmd_valid,
    input scope_cmd_t                     ctrl_scope_cmd,
    input logic                           scope_ctrl_cmd_ready,
    input logic                           scope_ctrl_cmpl_valid,
    input cmpl_t                          scope_ctrl_cmpl,
    input logic                           ctrl_scope_cmpl_ready,
    input logic                           scope_slice_inv_valid      [  NUM_SLICES],
    input inv_op_t                        scope_slice_inv            [  NUM_SLICES],
    input logic                           slice_scope_inv_ready      [  NUM_SLICES],
    input logic                           pass_start,
    input ctx_vec_t                       pass_ctx,
    input logic                           pass_all,
    // Registered slice status
    input logic                           slice_scope_pass_done_p1   [  NUM_SLICES],
    input logic       [      NUM_CTX-1:0] slice_scope_ctx_clean_p1,
    input logic                           slice_scope_shared_clean_p1,
    // Counters
    input logic       [ NUM_COUNTERS-1:0] count_epoch,
    input logic       [SCOPE_COUNT_W-1:0] count_value                [NUM_COUNTERS][2],
    input logic                           slice_scope_inc_valid_p1   [  NUM_SLICES],
    input acct_inc_t                      slice_scope_inc_p1         [  NUM_SLICES],
    // Release groups
    input logic       [      NUM_CTX-1:0] release_slots_ctx_start,
    input logic                           release_slots_all_start,
    input logic       [      NUM_CTX-1:0] release_ctx_complete,
    input logic                           release_slots_done_valid,
    input logic                           release_slots_done_all,
    input ctx_t                           release_slots_done_ctx,
    input cmpl_status_e                   release_slots_done_status,
    input logic       [      LINES_W-1:0] release_slots_done_lines,
    // Acknowledgements, flips and drains
    input logic                           link_scope_ack_valid_p1    [   NUM_LINKS],
    input link_scope_ack_t                link_scope_ack_p1          [   NUM_LINKS],
    input logic       [ NUM_COUNTERS-1:0] count_flip,
    input logic       [ NUM_COUNTERS-1:0] count_drain_ready,
    // Command slots
    input slot_t                          slot                       [ SCOPE_SLOTS],
    // Range walk
    input logic                           slots_range_start,
    input line_addr_t                     slots_range_base,
    input logic       [             31:0] slots_range_len,
    input logic                           range_slots_idle,
    input logic                           range_slots_done_valid,
    input cmpl_status_e                   range_slots_done_status,
    input logic       [      LINES_W-1:0] range_slots_done_lines,
    input logic       [ NUM_COUNTERS-1:0] range_count_flip_request,
    input slice_scope_t                   slice_scope_stat           [  NUM_SLICES]
);

  localparam int unsigned SHARED_INDEX = NUM_CTX;
  localparam int unsigned RELEASE_GROUPS = NUM_CTX + 1;  // one per context, then context ALL
  localparam int unsigned ALL_GROUP = NUM_CTX;
  // A counter above this has wrapped below zero or is about to wrap past the top
  localparam int unsigned COUNT_LIMIT = (1 << SCOPE_COUNT_W) - 1 - NUM_SLICES - NUM_LINKS;
  localparam ctx_vec_t CTX_MASK = ctx_vec_t'((64'd1 << NUM_CTX) - 64'd1);
  localparam int unsigned SINCE_W = 8;
  localparam int unsigned SERIAL_W = 32;

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  // Handshakes
  bth_handshake_chk #(
      .WIDTH($bits(scope_op_t))
  ) u_sop_handshake_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sop_bth_valid),
      .ready  (bth_sop_ready),
      .payload(sop_bth_op)
  );

  bth_handshake_chk #(
      .WIDTH($bits(cmpl_t))
  ) u_sop_cmpl_handshake_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bth_sop_cmpl_valid),
      .ready  (sop_bth_cmpl_ready),
      .payload(bth_sop_cmpl)
  );

  bth_handshake_chk #(
      .WIDTH($bits(scope_cmd_t))
  ) u_cmd_handshake_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ctrl_scope_cmd_valid),
      .ready  (scope_ctrl_cmd_ready),
      .payload(ctrl_scope_cmd)
  );

  bth_handshake_chk #(
      .WIDTH($bits(cmpl_t))
  ) u_cmd_cmpl_handshake_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (scope_ctrl_cmpl_valid),
      .ready  (ctrl_scope_cmpl_ready),
      .payload(scope_ctrl_cmpl)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_inv
    bth_handshake_chk #(
        .WIDTH($bits(inv_op_t))
    ) u_inv_handshake_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (scope_slice_inv_valid[s]),
        .ready  (slice_scope_inv_ready[s]),
        .payload(scope_slice_inv[s])
    );
  end

  // Counter range, flips and drains. A counter's serial counts its flips, and
  // a flip is seen in the cycle its new epoch is broadcast.
  logic [NUM_COUNTERS-1:0] epoch_past_q;
  logic [     SINCE_W-1:0] since_flip_q [NUM_COUNTERS];
  logic [NUM_COUNTERS-1:0] drained_q;
  logic [    SERIAL_W-1:0] serial_q     [NUM_COUNTERS];
  logic [NUM_COUNTERS-1:0] flip_seen;
  logic [NUM_COUNTERS-1:0] drained_now;
  logic [    SERIAL_W-1:0] serial_now   [NUM_COUNTERS];

  for (genvar x = 0; x < NUM_COUNTERS; x++) begin : g_counter
    assign flip_seen[x] = count_epoch[x] != epoch_past_q[x];
    assign serial_now[x] = serial_q[x] + SERIAL_W'(flip_seen[x]);

    // The old epoch is the one that is not current
    assign drained_now[x] = !flip_seen[x] && (drained_q[x] ||
        (since_flip_q[x] >= SINCE_W'(FLIP_SETTLE) && count_value[x][!count_epoch[x]] == '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_past_q[x] <= 1'b0;
        since_flip_q[x] <= '1;
        drained_q[x] <= 1'b1;
        serial_q[x] <= '0;
      end else begin
        epoch_past_q[x] <= count_epoch[x];
        since_flip_q[x] <= flip_seen[x] ? SINCE_W'(1)
            : (since_flip_q[x] == '1) ? since_flip_q[x] : since_flip_q[x] + SINCE_W'(1);
        drained_q[x] <= drained_now[x];
        serial_q[x] <= serial_now[x];
      end
    end

    for (genvar e = 0; e < 2; e++) begin : g_epoch
      a_count_range :
      assert property (@(posedge clk) disable iff (checks_off)
          count_value[x][e] <= SCOPE_COUNT_W'(COUNT_LIMIT))
      else $error("counter %0d epoch %0d out of range: %0d", x, e, count_value[x][e]);
    end

    // A flip waits until the epoch about to become current again has
    // drained, tested no earlier than the settle time after the last flip
    a_flip_after_drain :
    assert property (@(posedge clk) disable iff (checks_off) flip_seen[x] |-> drained_q[x])
    else $error("counter %0d flipped before its old epoch drained", x);

    // An increment of the old epoch arrives only before that epoch drains
    logic late_increment;

    always_comb begin
      late_increment = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (slice_scope_inc_valid_p1[s]
            && (x == SHARED_INDEX ? slice_scope_inc_p1[s].acct.shared
                : !slice_scope_inc_p1[s].acct.shared && 32'(slice_scope_inc_p1[s].acct.ctx) == x)
            && slice_scope_inc_p1[s].acct.epoch != count_epoch[x]) begin
          late_increment = 1'b1;
        end
      end
    end

    a_no_late_increment :
    assert property (@(posedge clk) disable iff (checks_off) late_increment |-> !drained_now[x])
    else $error("counter %0d took an increment of its old epoch after it drained", x);
  end

  // Release groups. From its flush point (the start of a group that skips
  // the pass, else the end of its pass) a group needs a later flip of each of
  // its counters, and the old epoch of that flip drained, before it completes
  logic [    NUM_SLICES-1:0] pass_seen_q;
  logic                      pass_run_q;
  logic                      pass_end;
  logic [    NUM_SLICES-1:0] pass_seen_now;
  logic [RELEASE_GROUPS-1:0] group_open_q;
  logic [RELEASE_GROUPS-1:0] group_passing_q;
  logic [RELEASE_GROUPS-1:0] group_flushed_q;
  logic [RELEASE_GROUPS-1:0] group_mark_q;
  logic [      SERIAL_W-1:0] group_serial_q  [RELEASE_GROUPS] [NUM_COUNTERS];
  logic [RELEASE_GROUPS-1:0] group_complete;
  logic [RELEASE_GROUPS-1:0] group_start;
  logic [RELEASE_GROUPS-1:0] group_clean;
  logic [RELEASE_GROUPS-1:0] group_in_pass;
  logic [RELEASE_GROUPS-1:0] group_flush;
  logic [RELEASE_GROUPS-1:0] group_drained;
  logic [  NUM_COUNTERS-1:0] group_counters  [RELEASE_GROUPS];

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      pass_seen_now[s] = pass_seen_q[s] || slice_scope_pass_done_p1[s];
    end
  end

  assign pass_end = pass_run_q && (&pass_seen_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_run_q  <= 1'b0;
      pass_seen_q <= '0;
    end else if (pass_start) begin
      pass_run_q  <= 1'b1;
      pass_seen_q <= '0;
    end else if (pass_run_q) begin
      pass_run_q  <= !pass_end;
      pass_seen_q <= pass_seen_now;
    end
  end

  a_pass_contexts :
  assert property (@(posedge clk) disable iff (checks_off)
      pass_start |-> pass_ctx != '0 && (pass_ctx & ~CTX_MASK) == '0)
  else $error("pass over no context or a context beyond the build");

  a_one_pass :
  assert property (@(posedge clk) disable iff (checks_off) pass_start |-> !pass_run_q)
  else $error("pass started while another runs");

  for (genvar g = 0; g < RELEASE_GROUPS; g++) begin : g_group
    if (g == ALL_GROUP) begin : g_all
      assign group_start[g] = release_slots_all_start;
      assign group_clean[g] = (&slice_scope_ctx_clean_p1) && slice_scope_shared_clean_p1;
      assign group_in_pass[g] = pass_start && pass_all;
      assign group_complete[g] = release_slots_done_valid && release_slots_done_all;
      assign group_counters[g] = '1;
    end else begin : g_ctx
      assign group_start[g] = release_slots_ctx_start[g];
      assign group_clean[g] = slice_scope_ctx_clean_p1[g] && slice_scope_shared_clean_p1;
      assign group_in_pass[g] = pass_start && !pass_all && pass_ctx[g];
      assign group_complete[g] = release_slots_done_valid && !release_slots_done_all &&
          release_slots_done_ctx == CTX_W'(g);
      assign group_counters[g] = NUM_COUNTERS'(1) << g | NUM_COUNTERS'(1) << SHARED_INDEX;
    end

    assign group_flush[g] = (group_start[g] && !group_open_q[g] && group_clean[g]) ||
        (group_passing_q[g] && pass_end);

    always_comb begin
      group_drained[g] = 1'b1;
      for (int x = 0; x < NUM_COUNTERS; x++) begin
        if (group_counters[g][x]) begin
          group_drained[g] = group_drained[g] && serial_now[x] > group_serial_q[g][x] &&
              (serial_now[x] > group_serial_q[g][x] + SERIAL_W'(1) || drained_now[x]);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_open_q[g] <= 1'b0;
        group_passing_q[g] <= 1'b0;
        group_flushed_q[g] <= 1'b0;
        group_mark_q[g] <= 1'b0;
      end else begin
        if (group_complete[g]) begin
          group_open_q[g] <= 1'b0;
          group_flushed_q[g] <= 1'b0;
        end else if (group_start[g]) begin
          group_open_q[g] <= 1'b1;
        end
        if (group_in_pass[g]) begin
          group_passing_q[g] <= 1'b1;
        end else if (pass_end) begin
          group_passing_q[g] <= 1'b0;
        end
        if (group_flush[g]) begin
          group_flushed_q[g] <= 1'b1;
        end
        group_mark_q[g] <= group_flush[g];
      end
    end

    // Flips count from the cycle after the flush point, when the group's
    // request first reaches the counters
    for (genvar x = 0; x < NUM_COUNTERS; x++) begin : g_serial
      always_ff @(posedge clk) begin
        if (group_mark_q[g]) begin
          group_serial_q[g][x] <= serial_now[x];
        end
      end
    end

    a_complete_after_drain :
    assert property (@(posedge clk) disable iff (checks_off)
        group_complete[g] |-> group_flushed_q[g] && !group_mark_q[g] && group_drained[g])
    else $error("release group %0d completed before its epochs drained", g);

    a_pass_for_open_group :
    assert property (@(posedge clk) disable iff (checks_off)
        group_in_pass[g] |-> group_open_q[g] && !group_flushed_q[g])
    else $error("pass started for group %0d that is not waiting for one", g);
  end

  // Completion status. A failure of a context's own counter is owed by the
  // groups whose hold took the flip that ended its epoch, and when only the
  // range walk took that flip, by the next group of the context or of ALL to
  // complete after the epoch drains. A failure of a shared line is owed to
  // every context from the cycle after it arrives, until a group of the
  // context or of ALL completes.
  cmpl_status_e                    ack_worst         [NUM_CTX][2];
  cmpl_status_e                    shared_worst;
  cmpl_status_e                    epoch_worst_q     [NUM_CTX][2];
  logic         [NUM_COUNTERS-1:0] hold_waiting_q    [RELEASE_GROUPS];
  logic         [     NUM_CTX-1:0] took_own_q;
  logic         [     NUM_CTX-1:0] took_all_q;
  logic         [     NUM_CTX-1:0] draining_q;
  logic         [     NUM_CTX-1:0] drain_event;
  cmpl_status_e                    owed_group_q      [RELEASE_GROUPS];
  cmpl_status_e                    owed_next_q       [NUM_CTX];
  cmpl_status_e                    owed_shared_q     [NUM_CTX];
  cmpl_status_e                    owed_group_next   [RELEASE_GROUPS];
  cmpl_status_e                    owed_next_next    [NUM_CTX];
  cmpl_status_e                    owed_shared_next  [NUM_CTX];
  cmpl_status_e                    owed_done;

  always_comb begin
    shared_worst = CMPL_OK;
    for (int c = 0; c < NUM_CTX; c++) begin
      ack_worst[c][0] = CMPL_OK;
      ack_worst[c][1] = CMPL_OK;
    end
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (link_scope_ack_valid_p1[l] && link_scope_ack_p1[l].acct.shared) begin
        shared_worst = status_worst(shared_worst, link_scope_ack_p1[l].status);
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int e = 0; e < 2; e++) begin
          if (link_scope_ack_valid_p1[l] && !link_scope_ack_p1[l].acct.shared &&
              link_scope_ack_p1[l].acct.ctx == CTX_W'(c) && link_scope_ack_p1[l].acct.epoch == 1'(e))
          begin
            ack_worst[c][e] = status_worst(ack_worst[c][e], link_scope_ack_p1[l].status);
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_status
    assign drain_event[c] = draining_q[c] && count_drain_ready[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_worst_q[c][0] <= CMPL_OK;
        epoch_worst_q[c][1] <= CMPL_OK;
        draining_q[c] <= 1'b0;
        took_own_q[c] <= 1'b0;
        took_all_q[c] <= 1'b0;
      end else begin
        // The epoch that a flip makes current starts clean
        for (int e = 0; e < 2; e++) begin
          if (count_flip[c] && count_epoch[c] != 1'(e)) begin
            epoch_worst_q[c][e] <= ack_worst[c][e];
          end else begin
            epoch_worst_q[c][e] <= status_worst(epoch_worst_q[c][e], ack_worst[c][e]);
          end
        end
        if (count_flip[c]) begin
          draining_q[c] <= 1'b1;
          took_own_q[c] <= hold_waiting_q[c][c];
          took_all_q[c] <= hold_waiting_q[ALL_GROUP][c];
        end else if (drain_event[c]) begin
          draining_q[c] <= 1'b0;
        end
      end
    end
  end

  for (genvar g = 0; g < RELEASE_GROUPS; g++) begin : g_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_waiting_q[g] <= '0;
      end else begin
        for (int x = 0; x < NUM_COUNTERS; x++) begin
          if (group_flush[g] && group_counters[g][x]) begin
            hold_waiting_q[g][x] <= 1'b1;
          end else if (count_flip[x] || group_complete[g]) begin
            hold_waiting_q[g][x] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < RELEASE_GROUPS; g++) begin
      owed_group_next[g] = group_complete[g] ? CMPL_OK : owed_group_q[g];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      owed_next_next[c] = (group_complete[c] || group_complete[ALL_GROUP]) ? CMPL_OK
          : owed_next_q[c];
      owed_shared_next[c] = status_worst((group_complete[c] || group_complete[ALL_GROUP]) ? CMPL_OK
          : owed_shared_q[c], shared_worst);
      if (drain_event[c]) begin
        if (took_own_q[c]) begin
          owed_group_next[c] = status_worst(owed_group_next[c], epoch_worst_q[c][!count_epoch[c]]);
        end
        if (took_all_q[c]) begin
          owed_group_next[ALL_GROUP] =
              status_worst(owed_group_next[ALL_GROUP], epoch_worst_q[c][!count_epoch[c]]);
        end
        if (!took_own_q[c] && !took_all_q[c]) begin
          owed_next_next[c] = status_worst(owed_next_next[c], epoch_worst_q[c][!count_epoch[c]]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < RELEASE_GROUPS; g++) begin
        owed_group_q[g] <= CMPL_OK;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        owed_next_q[c]   <= CMPL_OK;
        owed_shared_q[c] <= CMPL_OK;
      end
    end else begin
      owed_group_q  <= owed_group_next;
      owed_next_q   <= owed_next_next;
      owed_shared_q <= owed_shared_next;
    end
  end

  always_comb begin
    if (release_slots_done_all) begin
      owed_done = owed_group_q[ALL_GROUP];
      for (int c = 0; c < NUM_CTX; c++) begin
        owed_done = status_worst(owed_done, status_worst(owed_next_q[c], owed_shared_q[c]));
      end
    end else if (32'(release_slots_done_ctx) < NUM_CTX) begin
      owed_done = status_worst(owed_group_q[32'(release_slots_done_ctx)],
                        status_worst(owed_next_q[32'(release_slots_done_ctx)],
                              owed_shared_q[32'(release_slots_done_ctx)]));
    end else begin
      owed_done = CMPL_OK;
    end
  end

  a_status_reports_owed :
  assert property (@(posedge clk) disable iff (checks_off)
      release_slots_done_valid |-> release_slots_done_status >= owed_done)
  else $error("release group (ctx %0d, all %0d) completed with status %0d below the %0d it owes",
              release_slots_done_ctx, release_slots_done_all, release_slots_done_status, owed_done);

  a_status_exact :
  assert property (@(posedge clk) disable iff (checks_off)
      release_slots_done_valid |-> release_slots_done_status == owed_done)
  else $error("release group (ctx %0d, all %0d) completed with status %0d where %0d is owed",
              release_slots_done_ctx, release_slots_done_all, release_slots_done_status, owed_done);

  // A system-scope release slot carries the status and lines of the group
  // completion that ends its active state, and every slot other than a range
  // invalidation completes ok with no lines otherwise
  cmpl_status_e               slot_status_q[SCOPE_SLOTS];
  logic         [LINES_W-1:0] slot_lines_q [SCOPE_SLOTS];

  for (genvar i = 0; i < SCOPE_SLOTS; i++) begin : g_slot_status
    logic group_done;

    assign group_done = slot[i].state == SLOT_ACTIVE && slot[i].kind == SLOT_RELEASE &&
        release_slots_done_valid && release_slots_done_all == slot[i].all &&
        (slot[i].all || release_slots_done_ctx == slot[i].ctx);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_status_q[i] <= CMPL_OK;
        slot_lines_q[i]  <= '0;
      end else if (group_done) begin
        slot_status_q[i] <= release_slots_done_status;
        slot_lines_q[i]  <= release_slots_done_lines;
      end else if (slot[i].state == SLOT_FREE) begin
        slot_status_q[i] <= CMPL_OK;
        slot_lines_q[i]  <= '0;
      end
    end

    a_slot_carries_group_status :
    assert property (@(posedge clk) disable iff (checks_off)
        (slot[i].state == SLOT_DONE || slot[i].state == SLOT_BUMP) && slot[i].kind != SLOT_RANGE
        |-> slot[i].status == slot_status_q[i] && slot[i].lines == slot_lines_q[i])
    else $error("slot %0d holds status %0d and %0d lines, not the %0d and %0d it was given", i,
                slot[i].status, slot[i].lines, slot_status_q[i], slot_lines_q[i]);
  end

  // Per-context completion order. No release completes while an older one of
  // the same context, or of context ALL, is still queued or running.
  logic        [SERIAL_W-1:0] accept_serial_q;
  logic        [SERIAL_W-1:0] slot_serial_q   [SCOPE_SLOTS];
  slot_state_e                slot_state_q    [SCOPE_SLOTS];
  logic                       order_violation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_serial_q <= '0;
      for (int i = 0; i < SCOPE_SLOTS; i++) begin
        slot_serial_q[i] <= '0;
        slot_state_q[i]  <= SLOT_FREE;
      end
    end else begin
      for (int i = 0; i < SCOPE_SLOTS; i++) begin
        slot_state_q[i] <= slot[i].state;
        if (slot_state_q[i] == SLOT_FREE && slot[i].state != SLOT_FREE) begin
          slot_serial_q[i] <= accept_serial_q;
        end
      end
      accept_serial_q <= accept_serial_q + SERIAL_W'(1);
    end
  end

  always_comb begin
    order_violation = 1'b0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (slot[i].kind == SLOT_RELEASE && slot_state_q[i] == SLOT_ACTIVE &&
          (slot[i].state == SLOT_DONE || slot[i].state == SLOT_BUMP)) begin
        for (int j = 0; j < SCOPE_SLOTS; j++) begin
          if (j != i && slot[j].kind == SLOT_RELEASE && slot[j].from_ctrl == slot[i].from_ctrl &&
              slot_state_q[j] != SLOT_FREE &&
              (slot[j].state == SLOT_QUEUED || slot[j].state == SLOT_ACTIVE) &&
              slot_serial_q[j] < slot_serial_q[i] &&
              (slot[i].all || slot[j].all || slot[i].ctx == slot[j].ctx)) begin
            order_violation = 1'b1;
          end
        end
      end
    end
  end

  a_context_order :
  assert property (@(posedge clk) disable iff (checks_off) !order_violation)
  else $error("release completed ahead of an older release of its context");

  // Completion order at each port. A slot is posted when it goes from done to
  // free, and then no older release of its context from the same source may
  // still hold a slot, REL_ACQ included. The two sources post on ports of their
  // own, so their completions are not ordered against each other. The check
  // runs in the cycle after the post, so it reads the other slots' states of
  // the post cycle from their registered copy.
  logic post_order_violation;

  always_comb begin
    post_order_violation = 1'b0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (slot[i].kind == SLOT_RELEASE && slot_state_q[i] == SLOT_DONE &&
          slot[i].state == SLOT_FREE) begin
        for (int j = 0; j < SCOPE_SLOTS; j++) begin
          if (j != i && slot[j].kind == SLOT_RELEASE && slot[j].from_ctrl == slot[i].from_ctrl &&
              slot_state_q[j] != SLOT_FREE &&
              slot[j].state != SLOT_FREE && slot_serial_q[j] < slot_serial_q[i] &&
              (slot[i].all || slot[j].all || slot[i].ctx == slot[j].ctx)) begin
            post_order_violation = 1'b1;
          end
        end
      end
    end
  end

  a_post_order :
  assert property (@(posedge clk) disable iff (checks_off) !post_order_violation)
  else $error("release posted ahead of an older release of its context");

  // Across both sources, a release posts only once every older REL_ACQ of its
  // contexts has finished its acquire. The order also runs through an older
  // release of context ALL that is still held, since that one waits for a
  // REL_ACQ of any context.
  logic [SCOPE_SLOTS-1:0] rel_acq_waiting;
  logic                   post_passes_rel_acq;
  logic                   release_waits_rel_acq;

  always_comb begin
    for (int k = 0; k < SCOPE_SLOTS; k++) begin
      rel_acq_waiting[k] = slot[k].kind == SLOT_RELEASE && slot[k].then_acquire &&
          (slot_state_q[k] == SLOT_QUEUED || slot_state_q[k] == SLOT_ACTIVE ||
           slot_state_q[k] == SLOT_BUMP);
    end
  end

  always_comb begin
    post_passes_rel_acq = 1'b0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (slot[i].kind == SLOT_RELEASE && slot_state_q[i] == SLOT_DONE &&
          slot[i].state == SLOT_FREE) begin
        for (int k = 0; k < SCOPE_SLOTS; k++) begin
          if (k != i && rel_acq_waiting[k] && slot_serial_q[k] < slot_serial_q[i]) begin
            if (slot[i].all || slot[k].all || slot[i].ctx == slot[k].ctx) begin
              post_passes_rel_acq = 1'b1;
            end
            for (int j = 0; j < SCOPE_SLOTS; j++) begin
              if (slot[j].kind == SLOT_RELEASE && slot[j].all && slot_state_q[j] != SLOT_FREE &&
                  slot_serial_q[k] < slot_serial_q[j] && slot_serial_q[j] < slot_serial_q[i]) begin
                post_passes_rel_acq = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  a_post_after_rel_acq :
  assert property (@(posedge clk) disable iff (checks_off) !post_passes_rel_acq)
  else $error("release posted while an older REL_ACQ of its context waits");

  // Cover: a completed release held behind a REL_ACQ that waits for its acquire
  always_comb begin
    release_waits_rel_acq = 1'b0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      for (int k = 0; k < SCOPE_SLOTS; k++) begin
        if (k != i && slot[i].kind == SLOT_RELEASE && !slot[i].then_acquire &&
            slot[i].state == SLOT_DONE && slot[k].kind == SLOT_RELEASE && slot[k].then_acquire &&
            slot[k].state == SLOT_BUMP && slot_serial_q[k] < slot_serial_q[i] &&
            (slot[i].all || slot[k].all || slot[i].ctx == slot[k].ctx)) begin
          release_waits_rel_acq = 1'b1;
        end
      end
    end
  end

  // The completion bus carries one context group per cycle, so the age order
  // must pick exactly one of the ready groups
  a_one_group_completes :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(release_ctx_complete))
  else $error("context groups %b complete in one cycle", release_ctx_complete);

  // Every operation accepted from a source and not yet completed holds
  // exactly one slot or that source's completion register
  localparam int unsigned HELD_W = SCOPE_SLOT_W + 2;

  logic [HELD_W-1:0] sop_open_q;
  logic [HELD_W-1:0] ctrl_open_q;
  logic [HELD_W-1:0] sop_held;
  logic [HELD_W-1:0] ctrl_held;
  logic              sop_accept;
  logic              ctrl_accept;
  logic              sop_post;
  logic              ctrl_post;

  assign sop_accept = sop_bth_valid && bth_sop_ready;
  assign ctrl_accept = ctrl_scope_cmd_valid && scope_ctrl_cmd_ready;
  assign sop_post = bth_sop_cmpl_valid && sop_bth_cmpl_ready;
  assign ctrl_post = scope_ctrl_cmpl_valid && ctrl_scope_cmpl_ready;

  always_comb begin
    sop_held = HELD_W'(bth_sop_cmpl_valid);
    ctrl_held = HELD_W'(scope_ctrl_cmpl_valid);
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (slot[i].state != SLOT_FREE) begin
        if (slot[i].from_ctrl) begin
          ctrl_held = ctrl_held + HELD_W'(1);
        end else begin
          sop_held = sop_held + HELD_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sop_open_q  <= '0;
      ctrl_open_q <= '0;
    end else begin
      sop_open_q  <= sop_open_q + HELD_W'(sop_accept) - HELD_W'(sop_post);
      ctrl_open_q <= ctrl_open_q + HELD_W'(ctrl_accept) - HELD_W'(ctrl_post);
    end
  end

  a_operations_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sop_held == sop_open_q && ctrl_held == ctrl_open_q)
  else $error("operations held %0d/%0d, accepted and not completed %0d/%0d", sop_held, ctrl_held,
              sop_open_q, ctrl_open_q);

  // Empty release. A release of one context accepted from the port while no
  // release of its context or of context ALL is held, from either source,
  // with its context and the shared lines clean and both counters empty,
  // completes within PROMPT_BOUND cycles of its acceptance. Acquires,
  // device-scope operations and releases or REL_ACQs of other contexts may
  // be in flight. Every context has a watch of its own, so every such release
  // is watched, except one accepted while the watch of its context's last
  // release still waits for that completion to leave the port. A watch is
  // dropped when a write of its counters arrives or the completion port
  // stalls, since the bound is then not owed.
  localparam int unsigned PROMPT_BOUND = 24;
  localparam int unsigned PROMPT_AGE_W = 5;

  logic                     empty_accept;
  logic [      NUM_CTX-1:0] empty_armed_q;
  logic [      NUM_CTX-1:0] empty_watch_q;
  logic [    CMD_TAG_W-1:0] empty_tag_q   [NUM_CTX];
  logic [ PROMPT_AGE_W-1:0] empty_age_q   [NUM_CTX];
  logic [      NUM_CTX-1:0] empty_quiet;
  logic [      NUM_CTX-1:0] empty_write;
  logic                     ctx_release_held;
  logic                     sop_stall;

  assign sop_stall = bth_sop_cmpl_valid && !sop_bth_cmpl_ready;

  always_comb begin
    ctx_release_held = 1'b0;
    for (int i = 0; i < SCOPE_SLOTS; i++) begin
      if (slot[i].state != SLOT_FREE && slot[i].kind == SLOT_RELEASE &&
          (slot[i].all || slot[i].ctx == sop_bth_op.ctx)) begin
        ctx_release_held = 1'b1;
      end
    end
  end

  assign empty_accept = sop_accept && sop_bth_op.scope == SCOPE_SYS && sop_bth_op.op == SOP_REL &&
      !sop_bth_op.all && 32'(sop_bth_op.ctx) < NUM_CTX && !ctx_release_held;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      empty_write[c] = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (slice_scope_inc_valid_p1[s] && (slice_scope_inc_p1[s].acct.shared ||
            slice_scope_inc_p1[s].acct.ctx == ctx_t'(c))) begin
          empty_write[c] = 1'b1;
        end
      end
      empty_quiet[c] = !empty_write[c] && slice_scope_shared_clean_p1 &&
          slice_scope_ctx_clean_p1[c] && count_value[c][0] == '0 && count_value[c][1] == '0 &&
          count_value[SHARED_INDEX][0] == '0 && count_value[SHARED_INDEX][1] == '0;
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_empty
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        empty_armed_q[c] <= 1'b0;
        empty_watch_q[c] <= 1'b0;
        empty_tag_q[c] <= '0;
        empty_age_q[c] <= '0;
      end else if (empty_accept && sop_bth_op.ctx == ctx_t'(c) && !empty_armed_q[c] &&
                   !empty_watch_q[c]) begin
        empty_armed_q[c] <= 1'b1;
        empty_tag_q[c] <= sop_bth_op.tag;
        empty_age_q[c] <= PROMPT_AGE_W'(1);
      end else begin
        if (empty_armed_q[c]) begin
          empty_armed_q[c] <= 1'b0;
          empty_watch_q[c] <= empty_quiet[c] && !sop_stall;
        end else if (empty_watch_q[c] && (empty_write[c] || sop_stall ||
                                          (sop_post && bth_sop_cmpl.tag == empty_tag_q[c]))) begin
          empty_watch_q[c] <= 1'b0;
        end
        if (empty_age_q[c] != '1) begin
          empty_age_q[c] <= empty_age_q[c] + PROMPT_AGE_W'(1);
        end
      end
    end

    a_empty_release_bound :
    assert property (@(posedge clk) disable iff (checks_off)
        empty_watch_q[c] |-> empty_age_q[c] <= PROMPT_AGE_W'(PROMPT_BOUND))
    else $error("empty release of context %0d not completed within %0d cycles", c, PROMPT_BOUND);
  end

  // Device scope. An operation with scope device, or an INV_RANGE, accepted
  // from the port completes within PROMPT_BOUND cycles, whatever else is in
  // flight. The watch is dropped when the completion port stalls. Another
  // operation in flight with the same tag ends the watch early, so the check
  // is looser where tags are reused.
  logic                     device_accept;
  logic                     device_watch_q;
  logic [    CMD_TAG_W-1:0] device_tag_q;
  logic [ PROMPT_AGE_W-1:0] device_age_q;

  assign device_accept = sop_accept &&
      (sop_bth_op.scope == SCOPE_DEV || sop_bth_op.op == SOP_INV_RANGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_watch_q <= 1'b0;
      device_tag_q <= '0;
      device_age_q <= '0;
    end else if (device_accept && !device_watch_q) begin
      device_watch_q <= 1'b1;
      device_tag_q <= sop_bth_op.tag;
      device_age_q <= PROMPT_AGE_W'(1);
    end else if (device_watch_q) begin
      if (sop_stall || (sop_post && bth_sop_cmpl.tag == device_tag_q)) begin
        device_watch_q <= 1'b0;
      end
      if (device_age_q != '1) begin
        device_age_q <= device_age_q + PROMPT_AGE_W'(1);
      end
    end
  end

  a_device_scope_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      device_watch_q |-> device_age_q <= PROMPT_AGE_W'(PROMPT_BOUND))
  else $error("device-scope operation with tag %0d not completed within %0d cycles", device_tag_q,
              PROMPT_BOUND);


  // Range walk. A line is in the range when it lies at or above the base and
  // fewer than the length lines above it. Line operations go out in address
  // order from the base and set operations in set order in each slice, so
  // every line of the range is visited exactly once when the walk completes.
  localparam int unsigned WALK_SLACK = 24;
  localparam longint unsigned WALK_SETS = longint'(SETS) * longint'(NUM_SLICES);
  localparam int unsigned WALK_AGE_W = 12;

  function automatic logic walk_in_range(line_addr_t line, line_addr_t range_base,
                                         logic [31:0] range_length);
    return line >= range_base && 64'(line - range_base) < 64'(range_length);
  endfunction

  logic                          walk_running_q;
  line_addr_t                    walk_base_q;
  logic       [            31:0] walk_length_q;
  line_addr_t                    walk_next_line_q;
  logic       [         SET_W:0] walk_next_set_q    [NUM_SLICES];
  logic       [  NUM_SLICES-1:0] walk_fire;
  logic                          walk_line_fire;
  logic                          walk_set_used_q;
  logic                          walk_wrapped_q;
  logic       [  NUM_SLICES-1:0] walk_owed_q;
  logic       [NUM_COUNTERS-1:0] walk_flipped_q;
  logic       [NUM_COUNTERS-1:0] walk_drained_q;
  logic       [     LINES_W-1:0] walk_lines_q;
  logic       [     LINES_W+1:0] walk_lines_sum;
  logic                          walk_last_in_range;
  cmpl_status_e                  walk_ack_now;
  cmpl_status_e                  walk_status_q;

  always_comb begin
    walk_line_fire = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      walk_fire[s] = scope_slice_inv_valid[s] && slice_scope_inv_ready[s];
      if (walk_fire[s] && !scope_slice_inv[s].by_set) begin
        walk_line_fire = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_running_q <= 1'b0;
      walk_base_q <= '0;
      walk_length_q <= '0;
      walk_next_line_q <= '0;
      walk_set_used_q <= 1'b0;
      walk_wrapped_q <= 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        walk_next_set_q[s] <= '0;
      end
    end else if (slots_range_start) begin
      walk_running_q <= 1'b1;
      walk_base_q <= slots_range_base;
      walk_length_q <= slots_range_len;
      walk_next_line_q <= slots_range_base;
      walk_set_used_q <= 1'b0;
      walk_wrapped_q <= 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        walk_next_set_q[s] <= '0;
      end
    end else begin
      if (range_slots_done_valid) begin
        walk_running_q <= 1'b0;
      end
      if (walk_line_fire) begin
        walk_next_line_q <= walk_next_line_q + LINE_ADDR_W'(1);
        if (walk_next_line_q == '1) begin
          walk_wrapped_q <= 1'b1;
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (walk_fire[s] && scope_slice_inv[s].by_set) begin
          walk_next_set_q[s] <= walk_next_set_q[s] + (SET_W + 1)'(1);
          walk_set_used_q <= 1'b1;
        end
      end
    end
  end

  // Slices owe the work of an operation until they show idle in a later cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_owed_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        walk_owed_q[s] <= walk_fire[s] || (walk_owed_q[s] && !slice_scope_stat[s].inv_idle);
      end
    end
  end

  // Flips made with nothing owed, and drains seen after them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_flipped_q <= '0;
      walk_drained_q <= '0;
    end else if (slots_range_start || walk_fire != '0) begin
      walk_flipped_q <= '0;
      walk_drained_q <= '0;
    end else begin
      for (int x = 0; x < NUM_COUNTERS; x++) begin
        if (walk_flipped_q[x] && count_drain_ready[x]) begin
          walk_drained_q[x] <= 1'b1;
        end
        if (count_flip[x] && walk_owed_q == '0) begin
          walk_flipped_q[x] <= 1'b1;
        end
      end
    end
  end

  // Lines written back by the walk
  always_comb begin
    walk_lines_sum = (LINES_W + 2)'(walk_lines_q);
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_scope_inc_valid_p1[s] && slice_scope_inc_p1[s].from_inv) begin
        walk_lines_sum = walk_lines_sum + (LINES_W + 2)'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_lines_q <= '0;
    end else if (slots_range_start) begin
      walk_lines_q <= '0;
    end else if (walk_running_q) begin
      walk_lines_q <= walk_lines_sum > (LINES_W + 2)'({LINES_W{1'b1}}) ? '1
          : LINES_W'(walk_lines_sum);
    end
  end

  // Worst acknowledgement of any counter from the start cycle on
  always_comb begin
    walk_ack_now = CMPL_OK;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (link_scope_ack_valid_p1[l]) begin
        walk_ack_now = status_worst(walk_ack_now, link_scope_ack_p1[l].status);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_status_q <= CMPL_OK;
    end else if (slots_range_start) begin
      walk_status_q <= walk_ack_now;
    end else if (walk_running_q) begin
      walk_status_q <= status_worst(walk_status_q, walk_ack_now);
    end
  end

  assign walk_last_in_range = walk_length_q == '0 || walk_wrapped_q || !walk_in_range(
      walk_next_line_q, walk_base_q, walk_length_q
  );

  a_walk_idle :
  assert property (@(posedge clk) disable iff (checks_off) range_slots_idle == !walk_running_q)
  else $error("range walk idle flag disagrees with its command");

  a_walk_quiet_when_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      !walk_running_q |-> !range_slots_done_valid && range_count_flip_request == '0)
  else $error("range walk completes or holds a counter with no command running");

  a_walk_lines :
  assert property (@(posedge clk) disable iff (checks_off)
      range_slots_done_valid |-> range_slots_done_lines == walk_lines_q)
  else $error("range walk reports %0d lines, counted %0d", range_slots_done_lines, walk_lines_q);

  a_walk_status :
  assert property (@(posedge clk) disable iff (checks_off)
      range_slots_done_valid |-> range_slots_done_status == walk_status_q)
  else
    $error(
        "range walk reports status %0d, its acknowledgements since the start give %0d",
        range_slots_done_status,
        walk_status_q
    );

  a_walk_done_after_drain :
  assert property (@(posedge clk) disable iff (checks_off)
      range_slots_done_valid |-> walk_owed_q == '0 && (&walk_flipped_q) && (&walk_drained_q))
  else $error("range walk completed before every slice went idle and every counter drained");

  a_walk_every_line :
  assert property (@(posedge clk) disable iff (checks_off)
      range_slots_done_valid |-> (walk_set_used_q ? 1'b1 : walk_last_in_range))
  else $error("range walk completed before line %0h of its range", walk_next_line_q);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_walk
    a_walk_idle_no_op :
    assert property (@(posedge clk) disable iff (checks_off)
        !walk_running_q |-> !scope_slice_inv_valid[s])
    else $error("range operation to slice %0d with no command running", s);

    a_walk_op_range :
    assert property (@(posedge clk) disable iff (checks_off)
        scope_slice_inv_valid[s] |-> scope_slice_inv[s].base == walk_base_q
        && walk_in_range(
        scope_slice_inv[s].limit, walk_base_q, walk_length_q
    ) && (scope_slice_inv[s].limit == '1 || !walk_in_range(
        scope_slice_inv[s].limit + LINE_ADDR_W'(1), walk_base_q, walk_length_q
    )))
    else $error("range operation to slice %0d carries another range", s);

    a_walk_line_order :
    assert property (@(posedge clk) disable iff (checks_off)
        scope_slice_inv_valid[s] && !scope_slice_inv[s].by_set |->
        scope_slice_inv[s].line_addr == walk_next_line_q && !walk_set_used_q
        && walk_in_range(
        walk_next_line_q, walk_base_q, walk_length_q
    ) && line_slice(
        walk_next_line_q
    ) == SLICE_ID_W'(s))
    else
      $error(
          "range operation to slice %0d for line %0h, expected %0h",
          s,
          scope_slice_inv[s].line_addr,
          walk_next_line_q
      );

    a_walk_set_order :
    assert property (@(posedge clk) disable iff (checks_off)
        scope_slice_inv_valid[s] && scope_slice_inv[s].by_set |->
        (SET_W + 1)'(scope_slice_inv[s].line_addr[SET_W-1:0]) == walk_next_set_q[s]
        && walk_next_line_q == walk_base_q)
    else
      $error(
          "range operation to slice %0d for set %0d, expected %0d",
          s,
          scope_slice_inv[s].line_addr[SET_W-1:0],
          walk_next_set_q[s]
      );

    a_walk_every_set :
    assert property (@(posedge clk) disable iff (checks_off)
        range_slots_done_valid && walk_set_used_q |-> walk_next_set_q[s] == (SET_W + 1)'(SETS))
    else $error("range walk completed with slice %0d at set %0d", s, walk_next_set_q[s]);
  end

  // Walk bound. A walk started while every counter is empty, through which no
  // write is counted or acknowledged, completes within one cycle per line of
  // its length, at most the sets of every slice, and WALK_SLACK more. Only
  // cycles in which every slice is idle and takes what it is offered count.
  logic                  walk_watch_q;
  logic [WALK_AGE_W-1:0] walk_age_q;
  logic [WALK_AGE_W-1:0] walk_steps;
  logic                  walk_answered;
  logic                  walk_writes;
  logic                  walk_counters_empty;

  always_comb begin
    walk_answered = 1'b1;
    walk_writes = 1'b0;
    walk_counters_empty = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if ((scope_slice_inv_valid[s] && !slice_scope_inv_ready[s]) || !slice_scope_stat[s].inv_idle) begin
        walk_answered = 1'b0;
      end
      if (slice_scope_inc_valid_p1[s]) begin
        walk_writes = 1'b1;
      end
    end
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (link_scope_ack_valid_p1[l]) begin
        walk_writes = 1'b1;
      end
    end
    for (int x = 0; x < NUM_COUNTERS; x++) begin
      if (count_value[x][0] != '0 || count_value[x][1] != '0) begin
        walk_counters_empty = 1'b0;
      end
    end
  end

  assign walk_steps = 64'(walk_length_q) < WALK_SETS ? WALK_AGE_W'(walk_length_q)
      : WALK_AGE_W'(WALK_SETS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_watch_q <= 1'b0;
      walk_age_q   <= '0;
    end else if (slots_range_start) begin
      walk_watch_q <= walk_counters_empty && !walk_writes;
      walk_age_q   <= '0;
    end else begin
      if (walk_writes || range_slots_done_valid) begin
        walk_watch_q <= 1'b0;
      end
      if (walk_running_q && walk_answered && walk_age_q != '1) begin
        walk_age_q <= walk_age_q + WALK_AGE_W'(1);
      end
    end
  end

  a_walk_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      walk_watch_q && walk_running_q |-> walk_age_q <= walk_steps + WALK_AGE_W'(WALK_SLACK))
  else
    $error(
        "range walk of %0d lines not completed within %0d answered cycles",
        walk_length_q,
        walk_age_q
    );

  c_walk_watched :
  cover property (@(posedge clk) disable iff (checks_off) walk_watch_q && range_slots_done_valid);
  c_walk_by_set :
  cover property (@(posedge clk) disable iff (checks_off)
      range_slots_done_valid && walk_set_used_q);


  // Cover points, release groups, passes and completions
  // A context's group is live from its start to its completion
  logic [NUM_CTX-1:0] group_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_live_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (release_slots_ctx_start[c]) begin
          group_live_q[c] <= 1'b1;
        end else if (release_slots_done_valid && !release_slots_done_all && release_slots_done_ctx == ctx_t'(c)) begin
          group_live_q[c] <= 1'b0;
        end
      end
    end
  end

  logic [NUM_CTX-1:0] empty_posted;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      empty_posted[c] = empty_watch_q[c] && sop_post && bth_sop_cmpl.tag == empty_tag_q[c];
    end
  end

  c_empty_release_watched :
  cover property (@(posedge clk) disable iff (checks_off) empty_posted != '0);
  c_empty_release_beside_others :
  cover property (@(posedge clk) disable iff (checks_off)
      empty_posted != '0 && sop_held > HELD_W'(1));
  c_empty_releases_overlap :
  cover property (@(posedge clk) disable iff (checks_off)
      empty_posted != '0 && !$onehot(empty_watch_q));
  c_device_scope_watched :
  cover property (@(posedge clk) disable iff (checks_off)
      device_watch_q && sop_post && bth_sop_cmpl.tag == device_tag_q);
  c_release_waits_rel_acq :
  cover property (@(posedge clk) disable iff (checks_off) release_waits_rel_acq);
  c_release_joins_group :
  cover property (@(posedge clk) disable iff (checks_off)
      |(release_slots_ctx_start & group_live_q));
  c_pass_several_contexts :
  cover property (@(posedge clk) disable iff (checks_off) pass_start && $countones(pass_ctx) > 1);
  c_release_all :
  cover property (@(posedge clk) disable iff (checks_off) release_slots_all_start);
  c_command_refused :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_scope_cmd_valid && !scope_ctrl_cmd_ready);
  c_inv_range :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_scope_cmd_valid && scope_ctrl_cmd_ready && ctrl_scope_cmd.op == SOP_INV_RANGE);
  c_completion_timeout :
  cover property (@(posedge clk) disable iff (checks_off)
      scope_ctrl_cmpl_valid && scope_ctrl_cmpl.status == CMPL_TIMEOUT);
  c_completion_poison :
  cover property (@(posedge clk) disable iff (checks_off)
      scope_ctrl_cmpl_valid && scope_ctrl_cmpl.status == CMPL_POISON);
  c_completion_link_error :
  cover property (@(posedge clk) disable iff (checks_off)
      scope_ctrl_cmpl_valid && scope_ctrl_cmpl.status == CMPL_LINK_ERR);
  c_lines_saturate :
  cover property (@(posedge clk) disable iff (checks_off)
      scope_ctrl_cmpl_valid && scope_ctrl_cmpl.lines == '1);
  c_port_acquire :
  cover property (@(posedge clk) disable iff (checks_off)
      sop_bth_valid && bth_sop_ready && sop_bth_op.op == SOP_ACQ);

endmodule

bind bth_scope bth_scope_chk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_LINKS (NUM_LINKS),
    .NUM_CTX   (NUM_CTX)
) u_bth_scope_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sop_bth_valid              (sop_bth_valid),
    .sop_bth_op                 (sop_bth_op),
    .bth_sop_ready              (bth_sop_ready),
    .bth_sop_cmpl_valid         (bth_sop_cmpl_valid),
    .bth_sop_cmpl               (bth_sop_cmpl),
    .sop_bth_cmpl_ready         (sop_bth_cmpl_ready),
    .ctrl_scope_cmd_valid       (ctrl_scope_cmd_valid),
    .ctrl_scope_cmd             (ctrl_scope_cmd),
    .scope_ctrl_cmd_ready       (scope_ctrl_cmd_ready),
    .scope_ctrl_cmpl_valid      (scope_ctrl_cmpl_valid),
    .scope_ctrl_cmpl            (scope_ctrl_cmpl),
    .ctrl_scope_cmpl_ready      (ctrl_scope_cmpl_ready),
    .scope_slice_inv_valid      (scope_slice_inv_valid),
    .scope_slice_inv            (scope_slice_inv),
    .slice_scope_inv_ready      (slice_scope_inv_ready),
    .pass_start                 (scope_slice_ctl.pass_start),
    .pass_ctx                   (scope_slice_ctl.pass_ctx),
    .pass_all                   (scope_slice_ctl.pass_all),
    .slice_scope_pass_done_p1   (slice_scope_pass_done_p1),
    .slice_scope_ctx_clean_p1   (slice_scope_ctx_clean_p1),
    .slice_scope_shared_clean_p1(slice_scope_shared_clean_p1),
    .count_epoch                (count_epoch),
    .count_value                (count_value),
    .slice_scope_inc_valid_p1   (slice_scope_inc_valid_p1),
    .slice_scope_inc_p1         (slice_scope_inc_p1),
    .release_slots_ctx_start    (release_slots_ctx_start),
    .release_slots_all_start    (release_slots_all_start),
    .release_ctx_complete       (u_release.ctx_complete),
    .release_slots_done_valid   (release_slots_done_valid),
    .release_slots_done_all     (release_slots_done_all),
    .release_slots_done_ctx     (release_slots_done_ctx),
    .release_slots_done_status  (release_slots_done_status),
    .release_slots_done_lines   (release_slots_done_lines),
    .link_scope_ack_valid_p1    (link_scope_ack_valid_p1),
    .link_scope_ack_p1          (link_scope_ack_p1),
    .count_flip                 (count_flip),
    .count_drain_ready          (count_drain_ready),
    .slot                       (u_slots.slot_q),
    .slots_range_start          (slots_range_start),
    .slots_range_base           (slots_range_base),
    .slots_range_len            (slots_range_len),
    .range_slots_idle           (range_slots_idle),
    .range_slots_done_valid     (range_slots_done_valid),
    .range_slots_done_status    (range_slots_done_status),
    .range_slots_done_lines     (range_slots_done_lines),
    .range_count_flip_request   (range_count_flip_request),
    .slice_scope_stat           (slice_scope_stat)
);
