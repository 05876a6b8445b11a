// Release groups and passes. Each context runs one group of coalesced
// releases at a time. The group skips the pass when its context and the
// shared lines are clean everywhere, or else joins the next pass, and then
// flips and drains its own counter and the shared counter before it
// completes. A context-ALL group runs alone over every context and counter,
// and one pass runs at a time, over every context waiting for one. Context
// groups complete one per cycle, oldest start first, with prompt groups
// ahead of the rest.
module bth_scope_release
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS = BUILD_LINKS,
    parameter int unsigned NUM_CTX = BUILD_CTX,
    localparam int unsigned NUM_COUNTERS = NUM_CTX + 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Command slots
    input  logic            [     NUM_CTX-1:0] slots_release_ctx_queued,
    input  logic            [     NUM_CTX-1:0] slots_release_ctx_lead,
    input  logic                               slots_release_all_ready,
    output logic            [     NUM_CTX-1:0] release_slots_ctx_start,
    output logic                               release_slots_all_start,
    output logic                               release_slots_done_valid,
    output logic                               release_slots_done_all,
    output ctx_t                               release_slots_done_ctx,
    output cmpl_status_e                       release_slots_done_status,
    output logic            [     LINES_W-1:0] release_slots_done_lines,
    // Slice status, increments and acknowledgements
    input  logic            [     NUM_CTX-1:0] slice_scope_ctx_clean_p1,
    input  logic                               slice_scope_shared_clean_p1,
    input  logic                               slice_scope_pass_done_p1    [  NUM_SLICES],
    input  logic                               slice_scope_inc_valid_p1    [  NUM_SLICES],
    input  acct_inc_t                          slice_scope_inc_p1          [  NUM_SLICES],
    input  logic                               link_scope_ack_valid_p1     [   NUM_LINKS],
    input  link_scope_ack_t                    link_scope_ack_p1           [   NUM_LINKS],
    // Counters
    input  logic            [NUM_COUNTERS-1:0] count_release_idle,
    input  logic            [NUM_COUNTERS-1:0] count_release_epoch,
    input  logic            [NUM_COUNTERS-1:0] count_release_drain_ready,
    input  logic            [NUM_COUNTERS-1:0] count_release_flip,
    input  cmpl_status_e                       count_release_drained_status[NUM_COUNTERS],
    output logic            [NUM_COUNTERS-1:0] release_count_flip_request,
    input  logic            [     NUM_CTX-1:0] range_release_flipped,
    // Pass broadcast
    output logic                               release_slice_pass_start,
    output ctx_vec_t                           release_slice_pass_ctx,
    output logic                               release_slice_pass_all
);

  localparam int unsigned SHARED_INDEX = NUM_CTX;
  localparam int unsigned CTX_INDEX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  typedef enum logic [1:0] {
    GROUP_IDLE      = 2'd0,
    GROUP_WAIT_PASS = 2'd1,
    GROUP_PASS      = 2'd2,
    GROUP_DRAIN     = 2'd3
  } group_phase_e;

  // Context groups
  group_phase_e                      phase_q             [     NUM_CTX];
  drain_e                            own_q               [     NUM_CTX];
  drain_e                            shared_q            [     NUM_CTX];
  cmpl_status_e                      status_q            [     NUM_CTX];
  logic         [       LINES_W-1:0] lines_q             [     NUM_CTX];
  cmpl_status_e                      sticky_q            [     NUM_CTX];
  logic         [       NUM_CTX-1:0] ctx_wait_pass;
  logic         [       NUM_CTX-1:0] ctx_start;
  logic         [       NUM_CTX-1:0] ctx_busy;
  logic         [       NUM_CTX-1:0] ctx_prompt_q;
  logic         [       NUM_CTX-1:0] ctx_prompt_lost;
  logic         [       NUM_CTX-1:0] ctx_older_q         [     NUM_CTX];
  logic         [       NUM_CTX-1:0] ctx_complete_ready;
  logic         [       NUM_CTX-1:0] ctx_complete_prompt;
  logic         [       NUM_CTX-1:0] ctx_complete_pick;
  logic         [       NUM_CTX-1:0] ctx_complete_grant;
  logic         [       NUM_CTX-1:0] ctx_complete;
  logic         [   CTX_INDEX_W-1:0] ctx_complete_index;
  logic                              ctx_complete_found;

  // Context-ALL group
  group_phase_e                      all_phase_q;
  drain_e                            all_drain_q         [NUM_COUNTERS];
  cmpl_status_e                      all_status_q;
  logic         [       LINES_W-1:0] all_lines_q;
  logic                              all_start;
  logic                              all_clean;
  logic                              all_flushed;
  logic                              all_complete;
  logic         [  NUM_COUNTERS-1:0] all_drained;
  cmpl_status_e                      all_capture;
  cmpl_status_e                      sticky_worst;

  // Pass
  logic                              pass_run_q;
  logic         [    NUM_SLICES-1:0] pass_seen_q;
  logic                              pass_start_q;
  ctx_vec_t                          pass_ctx_q;
  logic                              pass_all_q;
  logic         [    NUM_SLICES-1:0] pass_seen_now;
  logic                              pass_fire;
  logic                              pass_fire_all;
  logic                              pass_end;

  // Event decode
  logic         [SCOPE_AMOUNT_W-1:0] pass_inc_ctx        [     NUM_CTX];
  logic         [SCOPE_AMOUNT_W-1:0] pass_inc_shared;
  logic         [SCOPE_AMOUNT_W-1:0] pass_inc_total;
  cmpl_status_e                      shared_fail;
  logic         [       NUM_CTX-1:0] charge_ctx;
  logic         [       NUM_CTX-1:0] charge_ctx_old;
  logic                              charge_shared;
  logic                              charge_shared_old;

  // Pass increments and shared-line failures
  always_comb begin
    pass_inc_shared = '0;
    pass_inc_total  = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      pass_inc_ctx[c] = '0;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_scope_inc_valid_p1[s] && slice_scope_inc_p1[s].from_pass) begin
        pass_inc_total = pass_inc_total + SCOPE_AMOUNT_W'(1);
        if (slice_scope_inc_p1[s].acct.shared) begin
          pass_inc_shared = pass_inc_shared + SCOPE_AMOUNT_W'(1);
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          if (!slice_scope_inc_p1[s].acct.shared && slice_scope_inc_p1[s].acct.ctx == CTX_W'(c)) begin
            pass_inc_ctx[c] = pass_inc_ctx[c] + SCOPE_AMOUNT_W'(1);
          end
        end
      end
    end
  end

  // Increments charged to each counter, and those stamped with the epoch
  // that is no longer current
  always_comb begin
    charge_ctx = '0;
    charge_ctx_old = '0;
    charge_shared = 1'b0;
    charge_shared_old = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_scope_inc_valid_p1[s] && slice_scope_inc_p1[s].acct.shared) begin
        charge_shared = 1'b1;
        if (slice_scope_inc_p1[s].acct.epoch != count_release_epoch[SHARED_INDEX]) begin
          charge_shared_old = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (slice_scope_inc_valid_p1[s] && !slice_scope_inc_p1[s].acct.shared &&
            slice_scope_inc_p1[s].acct.ctx == CTX_W'(c)) begin
          charge_ctx[c] = 1'b1;
          if (slice_scope_inc_p1[s].acct.epoch != count_release_epoch[c]) begin
            charge_ctx_old[c] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    shared_fail = CMPL_OK;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (link_scope_ack_valid_p1[l] && link_scope_ack_p1[l].acct.shared) begin
        shared_fail = status_worst(shared_fail, link_scope_ack_p1[l].status);
      end
    end
  end

  // Pass control
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      pass_seen_now[s] = pass_seen_q[s] || slice_scope_pass_done_p1[s];
    end
  end

  assign pass_fire = !pass_run_q && (all_phase_q == GROUP_WAIT_PASS || ctx_wait_pass != '0);
  assign pass_fire_all = pass_fire && all_phase_q == GROUP_WAIT_PASS;
  assign pass_end = pass_run_q && (&pass_seen_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_run_q <= 1'b0;
    end else if (pass_fire || pass_end) begin
      pass_run_q <= pass_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_seen_q <= '0;
    end else if (pass_fire || pass_run_q) begin
      pass_seen_q <= pass_fire ? '0 : pass_seen_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start_q <= 1'b0;
    end else begin
      pass_start_q <= pass_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_ctx_q <= '0;
      pass_all_q <= 1'b0;
    end else if (pass_fire) begin
      pass_ctx_q <= pass_fire_all ? ctx_vec_t'({NUM_CTX{1'b1}}) : ctx_vec_t'(ctx_wait_pass);
      pass_all_q <= pass_fire_all;
    end
  end

  assign release_slice_pass_start = pass_start_q;
  assign release_slice_pass_ctx   = pass_ctx_q;
  assign release_slice_pass_all   = pass_all_q;

  // Context groups
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic         start;
    logic         join_group;
    logic         clean;
    logic         enter_pass;
    logic         leave_pass;
    logic         flushed;
    logic         own_drained;
    logic         fold;
    logic         own_waits;
    logic         shared_waits;
    cmpl_status_e sticky_next;

    assign clean = slice_scope_ctx_clean_p1[c] && slice_scope_shared_clean_p1;
    assign start = phase_q[c] == GROUP_IDLE && slots_release_ctx_queued[c];

    // Releases queued while the group still waits for its pass join it
    assign join_group = phase_q[c] == GROUP_WAIT_PASS && slots_release_ctx_queued[c];
    assign enter_pass = phase_q[c] == GROUP_WAIT_PASS && pass_fire && !pass_fire_all;
    assign leave_pass = phase_q[c] == GROUP_PASS && pass_end;
    assign flushed = (start && clean) || leave_pass;
    assign own_drained = own_q[c] == DRAIN_FLIPPED && count_release_drain_ready[c];

    // A write that a hold will drain. Before the flip that is any write of
    // the counter, since one of the current epoch is drained after the flip
    // and one of the other epoch holds the flip back. After the flip only a
    // write stamped with the old epoch counts.
    assign own_waits = ((start || own_q[c] == DRAIN_REQUEST) && charge_ctx[c]) ||
        (own_q[c] == DRAIN_FLIPPED && charge_ctx_old[c]);
    assign shared_waits = ((start || shared_q[c] == DRAIN_REQUEST) && charge_shared) ||
        (shared_q[c] == DRAIN_FLIPPED && charge_shared_old);
    assign ctx_prompt_lost[c] = own_waits || shared_waits;

    assign release_slots_ctx_start[c] = start || join_group;
    assign ctx_start[c] = start;
    assign ctx_busy[c] = phase_q[c] != GROUP_IDLE;
    assign ctx_wait_pass[c] = phase_q[c] == GROUP_WAIT_PASS;
    assign ctx_complete_ready[c] = phase_q[c] == GROUP_DRAIN && own_q[c] == DRAIN_DONE &&
        shared_q[c] == DRAIN_DONE;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q[c] <= GROUP_IDLE;
      end else if (start || enter_pass || leave_pass || ctx_complete[c]) begin
        unique case (phase_q[c])
          GROUP_IDLE:      phase_q[c] <= clean ? GROUP_DRAIN : GROUP_WAIT_PASS;
          GROUP_WAIT_PASS: phase_q[c] <= GROUP_PASS;
          GROUP_PASS:      phase_q[c] <= GROUP_DRAIN;
          default:         phase_q[c] <= GROUP_IDLE;
        endcase
      end
    end

    // Holds on the own and shared counters
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        own_q[c] <= DRAIN_NONE;
        shared_q[c] <= DRAIN_NONE;
      end else if (ctx_complete[c]) begin
        own_q[c] <= DRAIN_NONE;
        shared_q[c] <= DRAIN_NONE;
      end else if (flushed) begin
        own_q[c] <= DRAIN_REQUEST;
        shared_q[c] <= DRAIN_REQUEST;
      end else begin
        own_q[c] <= drain_next(own_q[c], count_release_flip[c], count_release_drain_ready[c]);
        shared_q[c] <= drain_next(
            shared_q[c], count_release_flip[SHARED_INDEX], count_release_drain_ready[SHARED_INDEX]
        );
      end
    end

    // Status of the drained own epoch. Shared-line failures reach the
    // release through the sticky status alone: the drained shared epoch would
    // report them a second time to a context whose sticky field was already
    // reported and cleared.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        status_q[c] <= CMPL_OK;
      end else if (start) begin
        status_q[c] <= CMPL_OK;
      end else if (own_drained) begin
        status_q[c] <= status_worst(status_q[c], count_release_drained_status[c]);
      end
    end

    // Lines flushed by the pass
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lines_q[c] <= '0;
      end else if (start) begin
        lines_q[c] <= '0;
      end else if (phase_q[c] == GROUP_PASS) begin
        lines_q[c] <= lines_add(lines_q[c], pass_inc_ctx[c] + pass_inc_shared);
      end
    end

    // Sticky failures for the next release. A range walk that drained this
    // counter alone folds the drained status in, because the context's next
    // release will drain the other epoch.
    assign fold = range_release_flipped[c] && count_release_drain_ready[c] &&
        own_q[c] != DRAIN_FLIPPED && all_drain_q[c] != DRAIN_FLIPPED;

    always_comb begin
      sticky_next = (ctx_complete[c] || all_complete) ? CMPL_OK : sticky_q[c];
      sticky_next = status_worst(sticky_next, shared_fail);
      if (fold) begin
        sticky_next = status_worst(sticky_next, count_release_drained_status[c]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sticky_q[c] <= CMPL_OK;
      end else begin
        sticky_q[c] <= sticky_next;
      end
    end
  end

  // A prompt group is one that a lead release started as an empty release,
  // with its context and the shared lines clean and no write of either
  // counter outstanding. It goes first, so that an empty release is never
  // held behind groups that merged releases, waited for a pass or wait for
  // writes. A store already on its way can still reach either counter from
  // the start cycle until the flip, or after it with the old epoch, and the
  // group then waits for its acknowledgement, so it is no longer prompt.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_prompt_q <= '0;
    end else if (ctx_start != '0 || ctx_prompt_lost != '0) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_start[c]) begin
          ctx_prompt_q[c] <= slots_release_ctx_lead[c] && slice_scope_ctx_clean_p1[c] &&
              slice_scope_shared_clean_p1 && count_release_idle[c] &&
              count_release_idle[SHARED_INDEX] && !ctx_prompt_lost[c];
        end else if (ctx_prompt_lost[c]) begin
          ctx_prompt_q[c] <= 1'b0;
        end
      end
    end
  end

  // Group age: a starting group is younger than every busy group, and of
  // groups starting together the lower context is older
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_age
    logic [NUM_CTX-1:0] below;

    assign below = NUM_CTX'((64'd1 << c) - 64'd1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_older_q[c] <= '0;
      end else if (ctx_start != '0) begin
        ctx_older_q[c] <= ctx_start[c] ? ((ctx_busy & ~ctx_start) | (ctx_start & below))
                                       : (ctx_older_q[c] & ~ctx_start);
      end
    end
  end

  // Context completion, one per cycle, oldest prompt group first, else the
  // oldest ready group. Age is a total order over busy groups, so exactly one
  // ready group has no older one ready.
  assign ctx_complete_prompt = ctx_complete_ready & ctx_prompt_q;
  assign ctx_complete_pick   = ctx_complete_prompt != '0 ? ctx_complete_prompt : ctx_complete_ready;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_complete_grant[c] = ctx_complete_pick[c] && (ctx_complete_pick & ctx_older_q[c]) == '0;
    end
  end

  assign ctx_complete = all_complete ? '0 : ctx_complete_grant;

  bth_ffs #(
      .N(NUM_CTX)
  ) u_complete_index (
      .vector(ctx_complete),
      .index (ctx_complete_index),
      .found (ctx_complete_found)
  );

  // Context-ALL group
  assign all_start = all_phase_q == GROUP_IDLE && slots_release_all_ready;
  assign all_clean = (&slice_scope_ctx_clean_p1) && slice_scope_shared_clean_p1;
  assign all_flushed = (all_start && all_clean) || (all_phase_q == GROUP_PASS && pass_end);
  assign all_complete = all_phase_q == GROUP_DRAIN && (&all_drained);
  assign release_slots_all_start = all_start;

  // The shared counter's drained status is left out, as for a context group
  always_comb begin
    all_capture = CMPL_OK;
    for (int x = 0; x < NUM_COUNTERS; x++) begin
      all_drained[x] = all_drain_q[x] == DRAIN_DONE;
      if (x != SHARED_INDEX && all_drain_q[x] == DRAIN_FLIPPED && count_release_drain_ready[x]) begin
        all_capture = status_worst(all_capture, count_release_drained_status[x]);
      end
    end
  end

  always_comb begin
    sticky_worst = CMPL_OK;
    for (int c = 0; c < NUM_CTX; c++) begin
      sticky_worst = status_worst(sticky_worst, sticky_q[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_phase_q <= GROUP_IDLE;
    end else if (all_start || pass_fire_all || (all_phase_q == GROUP_PASS && pass_end) ||
                 all_complete) begin
      unique case (all_phase_q)
        GROUP_IDLE:      all_phase_q <= all_clean ? GROUP_DRAIN : GROUP_WAIT_PASS;
        GROUP_WAIT_PASS: all_phase_q <= GROUP_PASS;
        GROUP_PASS:      all_phase_q <= GROUP_DRAIN;
        default:         all_phase_q <= GROUP_IDLE;
      endcase
    end
  end

  for (genvar x = 0; x < NUM_COUNTERS; x++) begin : g_all_drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        all_drain_q[x] <= DRAIN_NONE;
      end else if (all_complete) begin
        all_drain_q[x] <= DRAIN_NONE;
      end else if (all_flushed) begin
        all_drain_q[x] <= DRAIN_REQUEST;
      end else begin
        all_drain_q[x] <=
            drain_next(all_drain_q[x], count_release_flip[x], count_release_drain_ready[x]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_status_q <= CMPL_OK;
    end else if (all_start) begin
      all_status_q <= CMPL_OK;
    end else if (all_capture > all_status_q) begin
      all_status_q <= all_capture;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_lines_q <= '0;
    end else if (all_start) begin
      all_lines_q <= '0;
    end else if (all_phase_q == GROUP_PASS) begin
      all_lines_q <= lines_add(all_lines_q, pass_inc_total);
    end
  end

  // Flip requests
  always_comb begin
    release_count_flip_request = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      release_count_flip_request[c] = own_q[c] == DRAIN_REQUEST || all_drain_q[c] == DRAIN_REQUEST;
      if (shared_q[c] == DRAIN_REQUEST) begin
        release_count_flip_request[SHARED_INDEX] = 1'b1;
      end
    end
    if (all_drain_q[SHARED_INDEX] == DRAIN_REQUEST) begin
      release_count_flip_request[SHARED_INDEX] = 1'b1;
    end
  end

  // Completion bus
  always_comb begin
    release_slots_done_valid = all_complete || ctx_complete_found;
    release_slots_done_all   = all_complete;
    release_slots_done_ctx   = CTX_W'(ctx_complete_index);
    if (all_complete) begin
      release_slots_done_status = status_worst(all_status_q, sticky_worst);
      release_slots_done_lines  = all_lines_q;
    end else begin
      release_slots_done_status =
          status_worst(status_q[ctx_complete_index], sticky_q[ctx_complete_index]);
      release_slots_done_lines = lines_q[ctx_complete_index];
    end
  end

endmodule
