// The scope engine takes releases, acquires and range invalidations from the
// scope-operation port and the command queue, and runs release passes in the
// slices. It counts every write charged to a context or to the shared lines
// until the links acknowledge it, and a release completes once the epochs that
// could hold its writes have drained. An acquire bumps the generation in every
// slice, within the window that the scrub keeps clear.
module bth_scope
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS = BUILD_LINKS,
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic            clk,
    input  logic            rst_n,
    input  cfg_t            cfg,
    // Scope-operation port
    input  logic            sop_bth_valid,
    input  scope_op_t       sop_bth_op,
    output logic            bth_sop_ready,
    output logic            bth_sop_cmpl_valid,
    output cmpl_t           bth_sop_cmpl,
    input  logic            sop_bth_cmpl_ready,
    // Command queue
    input  logic            ctrl_scope_cmd_valid,
    input  scope_cmd_t      ctrl_scope_cmd,
    output logic            scope_ctrl_cmd_ready,
    output logic            scope_ctrl_cmpl_valid,
    output cmpl_t           scope_ctrl_cmpl,
    input  logic            ctrl_scope_cmpl_ready,
    // Slices
    output scope_slice_t    scope_slice_ctl,
    output logic            scope_slice_inv_valid[NUM_SLICES],
    output inv_op_t         scope_slice_inv      [NUM_SLICES],
    input  logic            slice_scope_inv_ready[NUM_SLICES],
    input  logic            slice_scope_inc_valid[NUM_SLICES],
    input  acct_inc_t       slice_scope_inc      [NUM_SLICES],
    input  logic            slice_scope_pass_done[NUM_SLICES],
    input  slice_scope_t    slice_scope_stat     [NUM_SLICES],
    // Links
    input  logic            link_scope_ack_valid [ NUM_LINKS],
    input  link_scope_ack_t link_scope_ack       [ NUM_LINKS]
);

  localparam int unsigned NUM_COUNTERS = NUM_CTX + 1;
  localparam int unsigned SHARED_INDEX = NUM_CTX;

  // Input stage
  logic                                slots_sop_ready;
  logic                                slice_scope_inc_valid_p1      [  NUM_SLICES];
  acct_inc_t                           slice_scope_inc_p1            [  NUM_SLICES];
  logic                                link_scope_ack_valid_p1       [   NUM_LINKS];
  link_scope_ack_t                     link_scope_ack_p1             [   NUM_LINKS];
  logic                                slice_scope_pass_done_p1      [  NUM_SLICES];
  logic                                slice_scope_inv_idle_p1       [  NUM_SLICES];
  logic                                slice_scope_scrub_wrap_p1     [  NUM_SLICES];
  gen_t                                slice_scope_scrub_gen_p1      [  NUM_SLICES];
  logic                                slice_scope_mshr_live_p1      [  NUM_SLICES];
  gen_t                                slice_scope_mshr_oldest_gen_p1[  NUM_SLICES];
  logic            [      NUM_CTX-1:0] slice_scope_ctx_clean_p1;
  logic                                slice_scope_shared_clean_p1;
  logic                                slice_scope_init_done_p1;
  logic            [      NUM_CTX-1:0] ctx_clean_all;
  logic                                shared_clean_all;
  logic                                init_done_all;

  // Operation ready
  // A falling rst_n drops it at once, through one gate, because the clears
  // reach it through the slot grant and can leave it unsettled at the next
  // edge.
  assign bth_sop_ready = slots_sop_ready && rst_n;

  // Command slots
  logic            [      NUM_CTX-1:0] slots_release_ctx_queued;
  logic            [      NUM_CTX-1:0] slots_release_ctx_lead;
  logic                                slots_release_all_ready;
  logic                                slots_acquire_pending;
  logic                                slots_range_start;
  line_addr_t                          slots_range_base;
  logic            [             31:0] slots_range_len;

  // Release groups
  logic            [      NUM_CTX-1:0] release_slots_ctx_start;
  logic                                release_slots_all_start;
  logic                                release_slots_done_valid;
  logic                                release_slots_done_all;
  ctx_t                                release_slots_done_ctx;
  cmpl_status_e                        release_slots_done_status;
  logic            [      LINES_W-1:0] release_slots_done_lines;
  logic            [ NUM_COUNTERS-1:0] release_count_flip_request;
  logic                                release_slice_pass_start;
  ctx_vec_t                            release_slice_pass_ctx;
  logic                                release_slice_pass_all;

  // Range walk
  logic                                range_slots_idle;
  logic                                range_slots_done_valid;
  cmpl_status_e                        range_slots_done_status;
  logic            [      LINES_W-1:0] range_slots_done_lines;
  logic            [ NUM_COUNTERS-1:0] range_count_flip_request;
  logic            [      NUM_CTX-1:0] range_release_flipped;

  // Acquires
  logic                                acquire_slots_bump;
  logic                                acquire_slice_gen_bump;
  logic                                acquire_slice_scrub_due;
  logic                                acquire_slice_scrub_urgent;

  // Counters
  logic            [ NUM_COUNTERS-1:0] count_flip_request;
  logic            [ NUM_COUNTERS-1:0] count_epoch;
  logic            [ NUM_COUNTERS-1:0] count_drain_ready;
  logic            [ NUM_COUNTERS-1:0] count_idle;
  logic            [ NUM_COUNTERS-1:0] count_flip;
  cmpl_status_e                        count_drained_status          [NUM_COUNTERS];
  logic            [SCOPE_COUNT_W-1:0] count_value                   [NUM_COUNTERS] [2];

  // Slice summaries
  always_comb begin
    ctx_clean_all = '1;
    shared_clean_all = 1'b1;
    init_done_all = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      ctx_clean_all = ctx_clean_all & slice_scope_stat[s].ctx_clean[NUM_CTX-1:0];
      shared_clean_all = shared_clean_all && slice_scope_stat[s].shared_clean;
      init_done_all = init_done_all && slice_scope_stat[s].init_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_scope_ctx_clean_p1 <= '0;
      slice_scope_shared_clean_p1 <= 1'b0;
      slice_scope_init_done_p1 <= 1'b0;
    end else begin
      slice_scope_ctx_clean_p1 <= ctx_clean_all;
      slice_scope_shared_clean_p1 <= shared_clean_all;
      slice_scope_init_done_p1 <= init_done_all;
    end
  end

  // Input stage
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_in
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_scope_inc_valid_p1[s] <= 1'b0;
        slice_scope_pass_done_p1[s] <= 1'b0;
        slice_scope_inv_idle_p1[s] <= 1'b0;
        slice_scope_scrub_wrap_p1[s] <= 1'b0;
        slice_scope_scrub_gen_p1[s] <= '0;
        slice_scope_mshr_live_p1[s] <= 1'b0;
        slice_scope_mshr_oldest_gen_p1[s] <= '0;
      end else begin
        slice_scope_inc_valid_p1[s] <= slice_scope_inc_valid[s];
        slice_scope_pass_done_p1[s] <= slice_scope_pass_done[s];
        slice_scope_inv_idle_p1[s] <= slice_scope_stat[s].inv_idle;
        slice_scope_scrub_wrap_p1[s] <= slice_scope_stat[s].scrub_wrap;
        slice_scope_scrub_gen_p1[s] <= slice_scope_stat[s].scrub_gen;
        slice_scope_mshr_live_p1[s] <= slice_scope_stat[s].mshr_live;
        slice_scope_mshr_oldest_gen_p1[s] <= slice_scope_stat[s].mshr_oldest_gen;
      end
    end

    always_ff @(posedge clk) begin
      if (slice_scope_inc_valid[s]) begin
        slice_scope_inc_p1[s] <= slice_scope_inc[s];
      end
    end
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link_in
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_scope_ack_valid_p1[l] <= 1'b0;
      end else begin
        link_scope_ack_valid_p1[l] <= link_scope_ack_valid[l];
      end
    end

    always_ff @(posedge clk) begin
      if (link_scope_ack_valid[l]) begin
        link_scope_ack_p1[l] <= link_scope_ack[l];
      end
    end
  end

  // Command slots
  bth_scope_slots #(
      .NUM_CTX(NUM_CTX)
  ) u_slots (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sop_bth_valid            (sop_bth_valid),
      .sop_bth_op               (sop_bth_op),
      .bth_sop_ready            (slots_sop_ready),
      .bth_sop_cmpl_valid       (bth_sop_cmpl_valid),
      .bth_sop_cmpl             (bth_sop_cmpl),
      .sop_bth_cmpl_ready       (sop_bth_cmpl_ready),
      .ctrl_scope_cmd_valid     (ctrl_scope_cmd_valid),
      .ctrl_scope_cmd           (ctrl_scope_cmd),
      .scope_ctrl_cmd_ready     (scope_ctrl_cmd_ready),
      .scope_ctrl_cmpl_valid    (scope_ctrl_cmpl_valid),
      .scope_ctrl_cmpl          (scope_ctrl_cmpl),
      .ctrl_scope_cmpl_ready    (ctrl_scope_cmpl_ready),
      .slice_scope_init_done_p1 (slice_scope_init_done_p1),
      .slots_release_ctx_queued (slots_release_ctx_queued),
      .slots_release_ctx_lead   (slots_release_ctx_lead),
      .slots_release_all_ready  (slots_release_all_ready),
      .release_slots_ctx_start  (release_slots_ctx_start),
      .release_slots_all_start  (release_slots_all_start),
      .release_slots_done_valid (release_slots_done_valid),
      .release_slots_done_all   (release_slots_done_all),
      .release_slots_done_ctx   (release_slots_done_ctx),
      .release_slots_done_status(release_slots_done_status),
      .release_slots_done_lines (release_slots_done_lines),
      .slots_acquire_pending    (slots_acquire_pending),
      .acquire_slots_bump       (acquire_slots_bump),
      .slots_range_start        (slots_range_start),
      .slots_range_base         (slots_range_base),
      .slots_range_len          (slots_range_len),
      .range_slots_idle         (range_slots_idle),
      .range_slots_done_valid   (range_slots_done_valid),
      .range_slots_done_status  (range_slots_done_status),
      .range_slots_done_lines   (range_slots_done_lines)
  );

  // Release groups and passes
  bth_scope_release #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS),
      .NUM_CTX   (NUM_CTX)
  ) u_release (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .slots_release_ctx_queued    (slots_release_ctx_queued),
      .slots_release_ctx_lead      (slots_release_ctx_lead),
      .slots_release_all_ready     (slots_release_all_ready),
      .release_slots_ctx_start     (release_slots_ctx_start),
      .release_slots_all_start     (release_slots_all_start),
      .release_slots_done_valid    (release_slots_done_valid),
      .release_slots_done_all      (release_slots_done_all),
      .release_slots_done_ctx      (release_slots_done_ctx),
      .release_slots_done_status   (release_slots_done_status),
      .release_slots_done_lines    (release_slots_done_lines),
      .slice_scope_ctx_clean_p1    (slice_scope_ctx_clean_p1),
      .slice_scope_shared_clean_p1 (slice_scope_shared_clean_p1),
      .slice_scope_pass_done_p1    (slice_scope_pass_done_p1),
      .slice_scope_inc_valid_p1    (slice_scope_inc_valid_p1),
      .slice_scope_inc_p1          (slice_scope_inc_p1),
      .link_scope_ack_valid_p1     (link_scope_ack_valid_p1),
      .link_scope_ack_p1           (link_scope_ack_p1),
      .count_release_idle          (count_idle),
      .count_release_epoch         (count_epoch),
      .count_release_drain_ready   (count_drain_ready),
      .count_release_flip          (count_flip),
      .count_release_drained_status(count_drained_status),
      .release_count_flip_request  (release_count_flip_request),
      .range_release_flipped       (range_release_flipped),
      .release_slice_pass_start    (release_slice_pass_start),
      .release_slice_pass_ctx      (release_slice_pass_ctx),
      .release_slice_pass_all      (release_slice_pass_all)
  );

  // Range walk
  bth_scope_range #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS),
      .NUM_CTX   (NUM_CTX)
  ) u_range (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slots_range_start       (slots_range_start),
      .slots_range_base        (slots_range_base),
      .slots_range_len         (slots_range_len),
      .range_slots_idle        (range_slots_idle),
      .range_slots_done_valid  (range_slots_done_valid),
      .range_slots_done_status (range_slots_done_status),
      .range_slots_done_lines  (range_slots_done_lines),
      .scope_slice_inv_valid   (scope_slice_inv_valid),
      .scope_slice_inv         (scope_slice_inv),
      .slice_scope_inv_ready   (slice_scope_inv_ready),
      .slice_scope_inv_idle_p1 (slice_scope_inv_idle_p1),
      .slice_scope_inc_valid_p1(slice_scope_inc_valid_p1),
      .slice_scope_inc_p1      (slice_scope_inc_p1),
      .link_scope_ack_valid_p1 (link_scope_ack_valid_p1),
      .link_scope_ack_p1       (link_scope_ack_p1),
      .count_range_drain_ready (count_drain_ready),
      .count_range_flip        (count_flip),
      .range_count_flip_request(range_count_flip_request),
      .range_release_flipped   (range_release_flipped)
  );

  // Generation and scrub window
  bth_scope_acquire #(
      .NUM_SLICES(NUM_SLICES)
  ) u_acquire (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .slots_acquire_pending         (slots_acquire_pending),
      .acquire_slots_bump            (acquire_slots_bump),
      .slice_scope_scrub_wrap_p1     (slice_scope_scrub_wrap_p1),
      .slice_scope_scrub_gen_p1      (slice_scope_scrub_gen_p1),
      .slice_scope_mshr_live_p1      (slice_scope_mshr_live_p1),
      .slice_scope_mshr_oldest_gen_p1(slice_scope_mshr_oldest_gen_p1),
      .acquire_slice_gen_bump        (acquire_slice_gen_bump),
      .acquire_slice_scrub_due       (acquire_slice_scrub_due),
      .acquire_slice_scrub_urgent    (acquire_slice_scrub_urgent)
  );

  // Counters, one pair per context and one for the shared lines
  assign count_flip_request = release_count_flip_request | range_count_flip_request;

  for (genvar x = 0; x < NUM_COUNTERS; x++) begin : g_counter
    bth_scope_counter #(
        .NUM_SLICES(NUM_SLICES),
        .NUM_LINKS (NUM_LINKS),
        .SHARED    (x == SHARED_INDEX),
        .CTX_ID    ((x == SHARED_INDEX) ? 0 : x)
    ) u_counter (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .slice_scope_inc_valid_p1(slice_scope_inc_valid_p1),
        .slice_scope_inc_p1      (slice_scope_inc_p1),
        .link_scope_ack_valid_p1 (link_scope_ack_valid_p1),
        .link_scope_ack_p1       (link_scope_ack_p1),
        .flip_request            (count_flip_request[x]),
        .epoch                   (count_epoch[x]),
        .drain_ready             (count_drain_ready[x]),
        .flip                    (count_flip[x]),
        .drained_status          (count_drained_status[x]),
        .count                   (count_value[x])
    );
  end

  // Counters with no write outstanding
  always_comb begin
    for (int x = 0; x < NUM_COUNTERS; x++) begin
      count_idle[x] = count_value[x][0] == '0 && count_value[x][1] == '0;
    end
  end

  // Only the scrub share reaches the engine; the ports and links take the rest
  logic unused_cfg;
  assign unused_cfg = ^{cfg.host_base, cfg.host_limit, cfg.map_split, cfg.ilv_bit, cfg.split_page,
                        cfg.timeout};

  // Broadcast to the slices
  always_comb begin
    scope_slice_ctl = '0;
    scope_slice_ctl.scrub_share = cfg.scrub_share;
    scope_slice_ctl.pass_start = release_slice_pass_start;
    scope_slice_ctl.pass_ctx = release_slice_pass_ctx;
    scope_slice_ctl.pass_all = release_slice_pass_all;
    scope_slice_ctl.epoch = ctx_vec_t'(count_epoch[NUM_CTX-1:0]);
    scope_slice_ctl.epoch_shared = count_epoch[SHARED_INDEX];
    scope_slice_ctl.gen_bump = acquire_slice_gen_bump;
    scope_slice_ctl.scrub_due = acquire_slice_scrub_due;
    scope_slice_ctl.scrub_urgent = acquire_slice_scrub_urgent;
  end

endmodule
