// bth_scope_release with the three counters of two contexts, one slice and
// one link, behind a copy of the engine's input register. The command slots
// and the range walk are free: they may offer releases and request flips in
// any cycle. The status task holds the range walk to its own drain rules.
module formal_scope_release
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    parameter bit BOUND = 1'b0,
    parameter bit BOUND_WRITES = 1'b0,
    parameter bit STATUS = 1'b0,
    parameter bit STATUS_OK_ONLY = 1'b0,
    localparam int NUM_CTX = 2,
    localparam int COUNTERS = NUM_CTX + 1,
    localparam int SHARED = NUM_CTX,
    localparam int GROUPS = NUM_CTX + 1,
    localparam int ALL_GROUP = NUM_CTX,
    localparam int OUT_MAX = 3,
    localparam int EMPTY_BOUND = 19,
    localparam int AGE_W = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   NUM_CTX-1:0] ctx_queued,
    input logic [   NUM_CTX-1:0] ctx_lead,
    input logic                  all_ready,
    input logic [  COUNTERS-1:0] range_flip_request,
    input logic [   NUM_CTX-1:0] range_flipped,
    input logic [   NUM_CTX-1:0] ctx_clean_p1,
    input logic                  shared_clean_p1,
    input logic                  pass_done_p1,
    input logic                  inc_valid,
    input acct_inc_t             inc,
    input logic                  ack_valid,
    input link_scope_ack_t       ack,
    input logic                  pick_empty,
    input logic [           0:0] pick_ctx,
    input logic                  range_go,
    input logic                  pick_fail
);

  logic            started_q = 1'b0;
  logic            checks_on;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  // Input register of the engine
  logic            inc_valid_p1        [1];
  acct_inc_t       inc_p1              [1];
  logic            ack_valid_p1        [1];
  link_scope_ack_t ack_p1              [1];
  logic            pass_done_p1_array  [1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_p1[0] <= 1'b0;
      ack_valid_p1[0] <= 1'b0;
    end else begin
      inc_valid_p1[0] <= inc_valid;
      ack_valid_p1[0] <= ack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (inc_valid) begin
      inc_p1[0] <= inc;
    end
    if (ack_valid) begin
      ack_p1[0] <= ack;
    end
  end

  assign pass_done_p1_array[0] = pass_done_p1;

  // Release groups and counters
  logic         [COUNTERS-1:0] flip_request;
  logic         [COUNTERS-1:0] release_flip_request;
  logic         [COUNTERS-1:0] epoch;
  logic         [COUNTERS-1:0] drain_ready;
  logic         [COUNTERS-1:0] flip;
  cmpl_status_e                drained_status[COUNTERS];
  logic [SCOPE_COUNT_W-1:0]    count         [COUNTERS] [2];
  logic         [COUNTERS-1:0] count_idle;
  logic         [ NUM_CTX-1:0] ctx_start;
  logic                        all_start;
  logic                        done_valid;
  logic                        done_all;
  ctx_t                        done_ctx;
  cmpl_status_e                done_status;
  logic         [ LINES_W-1:0] done_lines;
  logic                        pass_start;
  ctx_vec_t                    pass_ctx;
  logic                        pass_all;

  // Range walk as the release sees it
  drain_e              range_hold_q[COUNTERS];
  logic [COUNTERS-1:0] range_request_model;
  logic [ NUM_CTX-1:0] range_flipped_model;
  logic [COUNTERS-1:0] range_request_used;
  logic [ NUM_CTX-1:0] range_flipped_used;
  logic                range_idle;
  logic                range_complete;

  bth_scope_release #(
      .NUM_SLICES(1),
      .NUM_LINKS (1),
      .NUM_CTX   (NUM_CTX)
  ) u_release (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .slots_release_ctx_queued    (ctx_queued),
      .slots_release_ctx_lead      (ctx_lead),
      .slots_release_all_ready     (all_ready),
      .release_slots_ctx_start     (ctx_start),
      .release_slots_all_start     (all_start),
      .release_slots_done_valid    (done_valid),
      .release_slots_done_all      (done_all),
      .release_slots_done_ctx      (done_ctx),
      .release_slots_done_status   (done_status),
      .release_slots_done_lines    (done_lines),
      .slice_scope_ctx_clean_p1    (ctx_clean_p1),
      .slice_scope_shared_clean_p1 (shared_clean_p1),
      .slice_scope_pass_done_p1    (pass_done_p1_array),
      .slice_scope_inc_valid_p1    (inc_valid_p1),
      .slice_scope_inc_p1          (inc_p1),
      .link_scope_ack_valid_p1     (ack_valid_p1),
      .link_scope_ack_p1           (ack_p1),
      .count_release_idle          (count_idle),
      .count_release_epoch         (epoch),
      .count_release_drain_ready   (drain_ready),
      .count_release_flip          (flip),
      .count_release_drained_status(drained_status),
      .release_count_flip_request  (release_flip_request),
      .range_release_flipped       (range_flipped_used),
      .release_slice_pass_start    (pass_start),
      .release_slice_pass_ctx      (pass_ctx),
      .release_slice_pass_all      (pass_all)
  );

  // The status task holds the range walk to its rules, since a flip of the
  // walk that the release did not hear of would lose a failure
  always_comb begin
    range_idle = 1'b1;
    range_complete = 1'b1;
    for (int k = 0; k < COUNTERS; k++) begin
      range_idle = range_idle && range_hold_q[k] == DRAIN_NONE;
      range_complete = range_complete && range_hold_q[k] == DRAIN_DONE;
      range_request_model[k] = range_hold_q[k] == DRAIN_REQUEST;
      if (k < NUM_CTX) begin
        range_flipped_model[k] = range_hold_q[k] == DRAIN_FLIPPED;
      end
    end
  end

  for (genvar x = 0; x < COUNTERS; x++) begin : g_range_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        range_hold_q[x] <= DRAIN_NONE;
      end else if (range_complete) begin
        range_hold_q[x] <= DRAIN_NONE;
      end else if (range_idle && range_go) begin
        range_hold_q[x] <= DRAIN_REQUEST;
      end else begin
        range_hold_q[x] <= drain_next(range_hold_q[x], flip[x], drain_ready[x]);
      end
    end
  end

  assign range_request_used = STATUS ? range_request_model : range_flip_request;
  assign range_flipped_used = STATUS ? range_flipped_model : range_flipped;
  assign flip_request = release_flip_request | range_request_used;

  for (genvar x = 0; x < COUNTERS; x++) begin : g_counter
    bth_scope_counter #(
        .NUM_SLICES(1),
        .NUM_LINKS (1),
        .SHARED    (x == SHARED),
        .CTX_ID    ((x == SHARED) ? 0 : x)
    ) u_counter (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .slice_scope_inc_valid_p1(inc_valid_p1),
        .slice_scope_inc_p1      (inc_p1),
        .link_scope_ack_valid_p1 (ack_valid_p1),
        .link_scope_ack_p1       (ack_p1),
        .flip_request            (flip_request[x]),
        .epoch                   (epoch[x]),
        .drain_ready             (drain_ready[x]),
        .flip                    (flip[x]),
        .drained_status          (drained_status[x]),
        .count                   (count[x])
    );

    assign count_idle[x] = count[x][0] == '0 && count[x][1] == '0;
  end

  // ---------------------------------------------------------------------------
  // Epoch numbers as broadcast, and the epochs shown within the settle time
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0]                  epoch_last_q;
  logic [COUNTERS-1:0][FLIP_SETTLE-1:1] epoch_history_q;
  logic [COUNTERS-1:0][1:0]             number_q;
  logic [COUNTERS-1:0][1:0]             number_now;
  logic [COUNTERS-1:0]                  flipped;
  logic [COUNTERS-1:0]                  window_current;

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      flipped[k] = epoch[k] != epoch_last_q[k];
      number_now[k] = number_q[k] + 2'(flipped[k]);
      window_current[k] = epoch_history_q[k] == {(FLIP_SETTLE - 1) {epoch[k]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_last_q <= '0;
      epoch_history_q <= '0;
      number_q <= '0;
    end else begin
      epoch_last_q <= epoch;
      number_q <= number_now;
      for (int k = 0; k < COUNTERS; k++) begin
        epoch_history_q[k] <= {epoch_history_q[k][FLIP_SETTLE-2:1], epoch[k]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes outstanding per counter and epoch number
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0][3:0][1:0] out_q;
  logic [COUNTERS-1:0][2:0]      out_total;
  int unsigned                   inc_counter;
  int unsigned                   ack_counter;
  logic [1:0]                    inc_number;
  logic [1:0]                    ack_number;

  function automatic int unsigned counter_of(acct_t acct);
    return acct.shared ? SHARED : 32'(acct.ctx);
  endfunction

  assign inc_counter = counter_of(inc.acct);
  assign ack_counter = counter_of(ack.acct);
  assign inc_number = number_now[inc_counter] - 2'(inc.acct.epoch != epoch[inc_counter]);
  assign ack_number = number_now[ack_counter] - 2'(ack.acct.epoch != epoch[ack_counter]);

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      out_total[k] = 3'(out_q[k][0]) + 3'(out_q[k][1]) + 3'(out_q[k][2]) + 3'(out_q[k][3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        for (int n = 0; n < 4; n++) begin
          logic up;
          logic down;
          up = inc_valid && inc_counter == k && inc_number == 2'(n);
          down = ack_valid && ack_counter == k && ack_number == 2'(n);
          if (up && !down) begin
            out_q[k][n] <= out_q[k][n] + 2'd1;
          end else if (down && !up) begin
            out_q[k][n] <= out_q[k][n] - 2'd1;
          end
        end
      end
    end
  end

  // A write is charged to a counter of the build, stamped with an epoch that
  // its counter showed within the settle time, and acknowledged once. A pass
  // reports done once, after its start.
  logic pass_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_running_q <= 1'b0;
    end else begin
      pass_running_q <= (pass_running_q && !pass_done_p1) || pass_start;
    end
  end

  always_comb begin
    if (checks_on) begin
      if (inc_valid) begin
        assume (inc.acct.shared ? inc.acct.ctx == '0 : inc.acct.ctx < ctx_t'(NUM_CTX));
        assume (inc.acct.epoch == epoch[inc_counter] || !window_current[inc_counter]);
        assume (out_q[inc_counter][inc_number] != 2'(OUT_MAX));
      end
      if (ack_valid) begin
        assume (ack.acct.shared ? ack.acct.ctx == '0 : ack.acct.ctx < ctx_t'(NUM_CTX));
        assume (out_q[ack_counter][ack_number] != '0);
      end
      if (pass_done_p1) begin
        assume (pass_running_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group instances, from their start to their completion
  // ---------------------------------------------------------------------------
  // The flush point is the start of a group that skips the pass, else the end
  // of its pass. The reference of each counter is its epoch number there.
  logic [ GROUPS-1:0]                    group_start;
  logic [ GROUPS-1:0]                    group_clean;
  logic [ GROUPS-1:0]                    group_in_pass;
  logic [ GROUPS-1:0]                    group_complete;
  logic [ GROUPS-1:0][COUNTERS-1:0]      group_counters;
  logic [ GROUPS-1:0]                    group_flush;
  logic [ GROUPS-1:0]                    group_open_q;
  logic [ GROUPS-1:0]                    group_passing_q;
  logic [ GROUPS-1:0]                    group_flushed_q;
  logic [ GROUPS-1:0][COUNTERS-1:0][1:0] reference_q;
  logic [ GROUPS-1:0][COUNTERS-1:0][1:0] flips_q;
  logic                                  pass_run_q;
  logic                                  pass_end;

  assign pass_end = pass_run_q && pass_done_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_run_q <= 1'b0;
    end else if (pass_start) begin
      pass_run_q <= 1'b1;
    end else if (pass_end) begin
      pass_run_q <= 1'b0;
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (g == ALL_GROUP) begin
        group_start[g] = all_start;
        group_clean[g] = (&ctx_clean_p1) && shared_clean_p1;
        group_in_pass[g] = pass_start && pass_all;
        group_complete[g] = done_valid && done_all;
        group_counters[g] = '1;
      end else begin
        group_start[g] = ctx_start[g];
        group_clean[g] = ctx_clean_p1[g] && shared_clean_p1;
        group_in_pass[g] = pass_start && !pass_all && pass_ctx[g];
        group_complete[g] = done_valid && !done_all && done_ctx == ctx_t'(g);
        group_counters[g] = COUNTERS'(1) << g | COUNTERS'(1) << SHARED;
      end
      group_flush[g] = (group_start[g] && !group_open_q[g] && group_clean[g]) ||
          (group_passing_q[g] && pass_end);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q <= '0;
      group_passing_q <= '0;
      group_flushed_q <= '0;
      reference_q <= '0;
      flips_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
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
        for (int k = 0; k < COUNTERS; k++) begin
          if (group_flush[g]) begin
            reference_q[g][k] <= number_now[k];
            flips_q[g][k] <= '0;
          end else if (flipped[k] && flips_q[g][k] != 2'd3) begin
            flips_q[g][k] <= flips_q[g][k] + 2'd1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Empty release
  // ---------------------------------------------------------------------------
  // A context group that starts clean while its counter and the shared
  // counter hold no write, and takes no write until it completes. Its age is
  // 0 in the cycle after the start, so it completes at most EMPTY_BOUND
  // cycles after the start.
  logic             empty_pick;
  logic             empty_q;
  logic             empty_ctx_q;
  logic [AGE_W-1:0] empty_age_q;

  assign empty_pick = pick_empty && !empty_q && ctx_start[pick_ctx] && !group_open_q[pick_ctx]
      && group_clean[pick_ctx] && out_total[pick_ctx] == '0 && out_total[SHARED] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= 1'b0;
      empty_ctx_q <= 1'b0;
      empty_age_q <= '0;
    end else if (empty_pick) begin
      empty_q <= 1'b1;
      empty_ctx_q <= pick_ctx;
      empty_age_q <= '0;
    end else if (empty_q && group_complete[empty_ctx_q]) begin
      empty_q <= 1'b0;
    end else if (empty_q && empty_age_q != '1) begin
      empty_age_q <= empty_age_q + AGE_W'(1);
    end
  end

  // The bound task takes no write at all, which keeps abc pdr within
  // minutes. The bound_writes task lets writes of the other context's
  // counter arrive and be acknowledged in any cycle, so that its groups can
  // start clean and then wait for a write.
  always_comb begin
    if (checks_on && BOUND && !BOUND_WRITES) begin
      assume (!inc_valid && !ack_valid);
    end
  end

  always_comb begin
    if (checks_on && (empty_q || empty_pick) && inc_valid) begin
      assume (inc_counter != 32'(empty_q ? empty_ctx_q : pick_ctx) && inc_counter != SHARED);
    end
  end

  // ---------------------------------------------------------------------------
  // Completion status
  // ---------------------------------------------------------------------------
  // A group's hold on a counter waits from the cycle after its flush for the
  // next flip, and the groups waiting at a flip take it. We keep who took
  // each counter's last flip.
  logic [GROUPS-1:0][COUNTERS-1:0] hold_waiting_q;
  logic [NUM_CTX-1:0]              took_own_q;
  logic [NUM_CTX-1:0]              took_all_q;
  logic [GROUPS-1:0]               group_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_waiting_q <= '0;
      took_own_q <= '0;
      took_all_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int k = 0; k < COUNTERS; k++) begin
          if (group_flush[g] && group_counters[g][k]) begin
            hold_waiting_q[g][k] <= 1'b1;
          end else if (flip[k] || group_complete[g]) begin
            hold_waiting_q[g][k] <= 1'b0;
          end
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flip[c]) begin
          took_own_q[c] <= hold_waiting_q[c][c];
          took_all_q[c] <= hold_waiting_q[ALL_GROUP][c];
        end
      end
    end
  end

  // One failed write, picked at its acknowledgement. A failure of a context's
  // own counter is owed by the groups that took the flip ending its epoch, or,
  // when only the range walk took it, by the next group of the context or of
  // ALL to complete after the epoch drains. A failure of a shared line is owed
  // to every context from the cycle after it passes the input register, to
  // the next group of the context or of ALL to complete.
  typedef enum logic [1:0] {
    WATCH_IDLE = 2'd0,
    WATCH_FLIP = 2'd1,  // epoch still current
    WATCH_DRAIN = 2'd2,  // epoch flipped, not yet drained
    WATCH_OWED = 2'd3
  } watch_e;

  watch_e                 watch_q;
  logic                   watch_shared_q;
  logic                   watch_ctx_q;
  cmpl_status_e           watch_status_q;
  logic                   watch_arrive_q;
  logic                   owe_own_q;
  logic                   owe_all_q;
  logic                   owe_next_q;
  logic [NUM_CTX-1:0]     owe_shared_q;
  logic [1:0]             failures_q;
  logic                   watch_pick;
  logic                   pick_current;
  logic                   complete_ctx;
  logic                   complete_all;
  logic                   report_due;
  cmpl_status_e           report_expected;

  assign watch_pick = pick_fail && ack_valid && ack.status != CMPL_OK && watch_q == WATCH_IDLE;
  assign pick_current = ack.acct.epoch == epoch[ack_counter];
  assign complete_all = group_complete[ALL_GROUP];
  assign complete_ctx = group_complete[watch_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failures_q <= '0;
    end else if (ack_valid && ack.status != CMPL_OK && failures_q != 2'd2) begin
      failures_q <= failures_q + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= WATCH_IDLE;
      watch_shared_q <= 1'b0;
      watch_ctx_q <= 1'b0;
      watch_status_q <= CMPL_OK;
      watch_arrive_q <= 1'b0;
      owe_own_q <= 1'b0;
      owe_all_q <= 1'b0;
      owe_next_q <= 1'b0;
      owe_shared_q <= '0;
    end else begin
      watch_arrive_q <= watch_pick && ack.acct.shared;

      // Pick
      if (watch_pick) begin
        watch_shared_q <= ack.acct.shared;
        watch_ctx_q <= ack.acct.ctx[0];
        watch_status_q <= ack.status;
        if (ack.acct.shared) begin
          watch_q <= WATCH_OWED;
        end else if (pick_current && !flip[ack_counter]) begin
          watch_q <= WATCH_FLIP;
        end else begin
          watch_q <= WATCH_DRAIN;
          owe_own_q <= pick_current ? hold_waiting_q[ack.acct.ctx[0]][ack_counter]
              : took_own_q[ack.acct.ctx[0]];
          owe_all_q <= pick_current ? hold_waiting_q[ALL_GROUP][ack_counter]
              : took_all_q[ack.acct.ctx[0]];
        end
      end

      // Own counter: the flip, then the drain
      if (watch_q == WATCH_FLIP && flip[watch_ctx_q]) begin
        watch_q <= WATCH_DRAIN;
        owe_own_q <= hold_waiting_q[watch_ctx_q][watch_ctx_q];
        owe_all_q <= hold_waiting_q[ALL_GROUP][watch_ctx_q];
      end
      if (watch_q == WATCH_DRAIN && drain_ready[watch_ctx_q]) begin
        watch_q <= WATCH_OWED;
        owe_next_q <= !owe_own_q && !owe_all_q;
      end

      // Completions that report it
      if (watch_q == WATCH_OWED && !watch_shared_q) begin
        if (complete_ctx) begin
          owe_own_q <= 1'b0;
        end
        if (complete_all) begin
          owe_all_q <= 1'b0;
        end
        if (complete_ctx || complete_all) begin
          owe_next_q <= 1'b0;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (watch_arrive_q) begin
          owe_shared_q[c] <= 1'b1;
        end else if (group_complete[c] || complete_all) begin
          owe_shared_q[c] <= 1'b0;
        end
      end
    end
  end

  // What a completion owes
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_report[g] = 1'b0;
      if (watch_q == WATCH_OWED && watch_shared_q) begin
        group_report[g] = (g == ALL_GROUP) ? owe_shared_q != '0 : owe_shared_q[g];
      end else if (watch_q == WATCH_OWED) begin
        if (g == ALL_GROUP) begin
          group_report[g] = owe_all_q || owe_next_q;
        end else if (g == 32'(watch_ctx_q)) begin
          group_report[g] = owe_own_q || owe_next_q;
        end
      end
    end
    report_due = done_all ? group_report[ALL_GROUP] : group_report[done_ctx[0]];
    report_expected = report_due ? watch_status_q : CMPL_OK;
  end

  // Every completion that owes the picked failure reports it, or worse.
  // With no failure at all, or with the picked one the only failure so far,
  // every completion reports exactly what it owes.
  always_comb begin
    if (checks_on && STATUS && done_valid) begin
      if (report_due && !STATUS_OK_ONLY) begin
        assert (done_status >= watch_status_q);
      end
      if (failures_q == '0) begin
        assert (done_status == CMPL_OK);
      end
      if (failures_q == 2'd1 && watch_q != WATCH_IDLE && !STATUS_OK_ONLY) begin
        assert (done_status == report_expected);
      end
    end
  end

  always_comb begin
    if (checks_on && STATUS) begin
      cover (done_valid && report_due && watch_shared_q);
      cover (done_valid && done_all && report_due && !watch_shared_q);
      cover (done_valid && !done_all && report_due && !watch_shared_q && owe_own_q);
      cover (done_valid && report_due && owe_next_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // Each counter with the event in the input register equals the model, the
  // epoch number follows the epoch, and the settle count tells how far the
  // window has moved on
  always_comb begin
    if (checks_on) begin
      for (int k = 0; k < COUNTERS; k++) begin
        for (int e = 0; e < 2; e++) begin
          logic [1:0] number;
          logic [SCOPE_COUNT_W-1:0] expected;
          number = (epoch[k] == 1'(e)) ? number_now[k] : number_now[k] - 2'd1;
          expected = count[k][e];
          if (inc_valid_p1[0] && counter_of(inc_p1[0].acct) == k && inc_p1[0].acct.epoch == 1'(e))
          begin
            expected = expected + SCOPE_COUNT_W'(1);
          end
          if (ack_valid_p1[0] && counter_of(ack_p1[0].acct) == k && ack_p1[0].acct.epoch == 1'(e))
          begin
            expected = expected - SCOPE_COUNT_W'(1);
          end
          assert (expected == SCOPE_COUNT_W'(out_q[k][number]));
        end
        assert (number_now[k][0] == epoch[k]);
        assert (out_q[k][number_now[k]+2'd1] == '0 && out_q[k][number_now[k]+2'd2] == '0);
      end
      if (inc_valid_p1[0]) begin
        assert (inc_p1[0].acct.shared ? inc_p1[0].acct.ctx == '0
                : inc_p1[0].acct.ctx < ctx_t'(NUM_CTX));
      end
      if (ack_valid_p1[0]) begin
        assert (ack_p1[0].acct.shared ? ack_p1[0].acct.ctx == '0
                : ack_p1[0].acct.ctx < ctx_t'(NUM_CTX));
      end
    end
  end

  for (genvar x = 0; x < COUNTERS; x++) begin : g_window
    always_comb begin
      if (checks_on) begin
        for (int d = 1; d < FLIP_SETTLE; d++) begin
          if (32'(g_counter[x].u_counter.settle_q) + d <= SCOPE_SETTLE) begin
            assert (epoch_history_q[x][d] == epoch[x]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The drain and start rules, or the bound of the empty release, one task
  // each
  always_comb begin
    if (checks_on && !BOUND && !STATUS) begin
      for (int g = 0; g < GROUPS; g++) begin
        // A group completes only once flushed, and then only when no write
        // of its counters is outstanding in an epoch up to its reference
        if (group_complete[g]) begin
          assert (group_open_q[g] && group_flushed_q[g]);
          for (int k = 0; k < COUNTERS; k++) begin
            if (group_counters[g][k]) begin
              assert (flips_q[g][k] != '0);
              if (flips_q[g][k] == 2'd1) begin
                assert (out_q[k][reference_q[g][k]] == '0);
              end
            end
          end
        end

        // A pass starts only for an open group that has not flushed
        if (group_in_pass[g]) begin
          assert (group_open_q[g] && !group_flushed_q[g]);
        end
      end

      // A context group that is not open starts in the cycle a release of
      // it is queued. Releases join an open group only before it flushes,
      // and a group of context ALL takes no join.
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_queued[c] && !group_open_q[c]) begin
          assert (ctx_start[c]);
        end
        if (ctx_start[c] && group_open_q[c]) begin
          assert (!group_flushed_q[c] && !group_flush[c]);
        end
      end
      if (all_start) begin
        assert (!group_open_q[ALL_GROUP]);
      end

      // One pass at a time
      if (pass_start) begin
        assert (!pass_run_q);
      end
    end

    // An empty release completes within its bound
    if (checks_on && BOUND && empty_q) begin
      assert (empty_age_q < AGE_W'(EMPTY_BOUND));
    end
  end

  // Reachable cases, the empty release also at its bound
  always_comb begin
    if (checks_on) begin
      cover (empty_q && group_complete[empty_ctx_q]);
      cover (empty_q && group_complete[empty_ctx_q] && empty_age_q == AGE_W'(EMPTY_BOUND - 1));
      cover (group_complete[0] && flips_q[0][0] == 2'd1);
      cover (group_complete[ALL_GROUP]);
    end
  end

  logic unused;
  assign unused = ^{done_lines, count[0][0]};

endmodule
