// The slice's retry queue, arbiter and MSHR table at a small size, under a
// tag pipeline of free stalls and outcomes: the wait of a retry for a free
// MSHR is bounded in MSHR releases
module formal_retry_bound
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4,
    parameter  int unsigned SLOTS   = 4,
    parameter  int unsigned STARVE  = 2,
    localparam int unsigned DEPTH   = SLOTS - 1,
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned FREE_W  = $clog2(ENTRIES + 1)
) (
    input logic            clk,
    input logic            rst_n,
    input scope_slice_t    scope_slice_ctl,
    input gen_t            gen,
    input logic            xbar_slice_req_valid,
    input port_slice_req_t xbar_slice_req,
    input logic            stage_release,
    input logic            scan_tag_flush_valid,
    input flush_op_t       scan_tag_flush,
    input logic            scan_tag_flush_replaced,
    input logic            inv_issue_valid,
    input inv_check_t      inv_issue,
    input logic            scrub_wrap,
    // Pipeline outcomes
    input logic            s2_go,
    input logic            s2_needs_mshr,
    input logic            s2_plain_retry,
    // Fill engine
    input logic            release_valid,
    input mshr_id_t        release_index,
    input logic            release_failed,
    input logic            take_release_enable,
    // Follow the next retry pushed to wait for a free MSHR
    input logic            track
);

  localparam int unsigned TRACK_W = 3;

  logic                      started_q = 1'b0;
  logic                      checks_on;

  // Retry queue
  logic                      push_valid;
  retry_entry_t              push_entry;
  retry_wait_t               push_wait;
  logic                      pop_valid;
  retry_entry_t              pop_entry;
  retry_wait_t               pop_wait;
  logic                      pop_ready;
  logic                      rotate;
  logic                      push_room;
  logic        [COUNT_W-1:0] count;
  logic        [COUNT_W-1:0] starved_count;
  logic                      head_starved;
  logic                      granted_retry;

  // Arbiter and pipeline
  logic                      arb_pipe_valid;
  slice_op_t                 arb_pipe_op;
  logic                      arb_pipe_mshr_reserved;
  logic                      pipe_arb_ready;
  logic        [        1:0] pipe_loads_inflight;
  logic                      s1_valid_q;
  logic                      s1_load_q;
  logic                      s1_reserved_q;
  logic                      s2_valid_q;
  logic                      s2_load_q;
  logic                      s2_reserved_q;
  logic                      s3_valid_q;
  logic                      s3_wait_q;
  logic                      s3_plain_q;
  logic                      s1_advance;
  logic                      s2_advance;
  logic                      s2_take;

  // MSHR table
  logic                      release_fire;
  logic                      take_found;
  mshr_id_t                  take_index;
  logic                      reserve_take_found;
  logic                      reserve_head_free;
  logic        [ENTRIES-1:0] busy_q;
  logic        [ FREE_W-1:0] free_count;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  bth_slice_retry #(
      .SLOTS       (SLOTS),
      .STARVE_FREES(STARVE)
  ) u_retry (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push_valid),
      .push_entry   (push_entry),
      .push_wait    (push_wait),
      .pop_valid    (pop_valid),
      .pop_entry    (pop_entry),
      .pop_wait     (pop_wait),
      .pop_ready    (pop_ready),
      .rotate       (rotate),
      .push_room    (push_room),
      .count        (count),
      .starved_count(starved_count),
      .release_valid (release_fire),
      .release_index (release_index),
      .release_failed(release_failed)
  );

  // The arbiter sees the small queue as the full one with RETRY_DEPTH - DEPTH
  // entries that never leave, so that its room rule keeps to DEPTH
  bth_slice_tag_arb u_arb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (1'b1),
      .scope_slice_ctl        (scope_slice_ctl),
      .gen                    (gen),
      .xbar_slice_req_valid   (xbar_slice_req_valid),
      .xbar_slice_req         (xbar_slice_req),
      .slice_xbar_req_ready   (),
      .stage_write_enable     (),
      .stage_write_slot       (),
      .stage_write_data       (),
      .stage_release          (stage_release),
      .scan_tag_flush_valid   (scan_tag_flush_valid),
      .scan_tag_flush         (scan_tag_flush),
      .scan_tag_flush_replaced(scan_tag_flush_replaced),
      .tag_scan_flush_ready   (),
      .inv_issue_valid        (inv_issue_valid),
      .inv_issue              (inv_issue),
      .inv_issue_ready        (),
      .retry_pop_valid        (pop_valid),
      .retry_pop_data         (pop_entry),
      .retry_pop_wait         (pop_wait),
      .retry_pop_ready        (pop_ready),
      .retry_rotate           (rotate),
      .retry_push_busy        (s3_valid_q),
      .retry_push_room        (push_room),
      .retry_count            (RETRY_COUNT_W'(count) + RETRY_COUNT_W'(RETRY_DEPTH - DEPTH)),
      .mshr_free_found        (reserve_head_free),
      .arb_pipe_valid         (arb_pipe_valid),
      .arb_pipe_op            (arb_pipe_op),
      .arb_pipe_flush_replaced(),
      .arb_pipe_mshr_reserved (arb_pipe_mshr_reserved),
      .pipe_arb_ready         (pipe_arb_ready),
      .pipe_loads_inflight    (pipe_loads_inflight),
      .scrub_wrap             (scrub_wrap),
      .stat_scrub_wrap        (),
      .stat_scrub_gen         ()
  );

  assign head_starved = pop_valid && pop_entry.wait_mshr && pop_wait.starved;
  assign granted_retry = pop_ready && !rotate;

  bth_slice_mshr #(
      .ENTRIES(ENTRIES)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .gen                   (gen),
      .lookup_set_s2         ('0),
      .lookup_pinned_s2      (),
      .lookup_pending_s2     (),
      .lookup_index_s2       (),
      .free_found            (),
      .take_release_enable   (take_release_enable),
      .take_found            (take_found),
      .take_index            (take_index),
      .reserve_starved       (RETRY_COUNT_W'(starved_count)),
      .reserve_head_starved  (head_starved),
      .reserve_claim         (arb_pipe_mshr_reserved),
      .reserve_s1            (s1_reserved_q),
      .reserve_s2            (s2_reserved_q),
      .reserve_take_found    (reserve_take_found),
      .reserve_head_free     (reserve_head_free),
      .alloc_valid           (s2_advance && s2_take),
      .alloc_index           (take_index),
      .alloc_set             ('0),
      .alloc_way             ('0),
      .alloc_sys             (1'b0),
      .alloc_framed          (1'b0),
      .count_index_s3        ('0),
      .count_s3              (),
      .commit_set_s3         ('0),
      .commit_way_s3         ('0),
      .commit_live_s3        (),
      .commit_alloc_s3       (1'b0),
      .commit_alloc_waiter_s3(1'b0),
      .commit_alloc_device_s3(1'b0),
      .commit_append_s3      (1'b0),
      .commit_index_s3       ('0),
      .payload_write_enable  (1'b0),
      .payload_write_index   ('0),
      .payload_write_data    ('0),
      .payload_write_mask    ('0),
      .fill_index            ('0),
      .fill_set              (),
      .fill_way              (),
      .fill_sys              (),
      .fill_framed           (),
      .fill_count            (),
      .payload_read_enable   (1'b0),
      .payload_read_index    ('0),
      .payload_read_data     (),
      .filled_valid          (1'b0),
      .filled_index          ('0),
      .release_valid         (release_fire),
      .release_index         (release_index),
      .release_gen           ('0),
      .release_failed        (release_failed),
      .probe_index           ('0),
      .probe_valid           (),
      .probe_set             (),
      .probe_way             (),
      .busy_s3               (),
      .failed_s3             (),
      .stat_live             (),
      .stat_oldest_gen       ()
  );

  // The fill engine releases live MSHRs only
  assign release_fire = release_valid && rst_n;

  always_comb begin
    if (release_valid) begin
      assume (release_index < mshr_id_t'(ENTRIES));
      assume (busy_q[release_index[$clog2(ENTRIES)-1:0]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (s2_advance && s2_take && take_index == mshr_id_t'(entry)) begin
          busy_q[entry] <= 1'b1;
        end else if (release_fire && release_index == mshr_id_t'(entry)) begin
          busy_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    free_count = FREE_W'(ENTRIES);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free_count = free_count - FREE_W'(busy_q[entry]);
    end
  end

  // Pipeline: read, compare and commit stages, as the tag pipeline moves
  // them and marks its reserved retries. Every load or atomic may need an
  // MSHR, and the commit stage pushes it back in its one cycle.
  assign s2_advance = s2_valid_q && s2_go;
  assign s1_advance = s1_valid_q && (!s2_valid_q || s2_advance);
  assign pipe_arb_ready = !s1_valid_q || s1_advance;
  assign pipe_loads_inflight = 2'(s1_load_q) + 2'(s2_load_q) + 2'(s3_valid_q);
  assign s2_take = s2_load_q && s2_needs_mshr && reserve_take_found;

  function automatic logic may_retry(slice_op_e kind);
    return kind == OP_LOAD || kind == OP_SYS_LOAD || kind == OP_ATOMIC || kind == OP_SYS_ATOMIC;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q    <= 1'b0;
      s1_load_q     <= 1'b0;
      s1_reserved_q <= 1'b0;
      s2_valid_q    <= 1'b0;
      s2_load_q     <= 1'b0;
      s2_reserved_q <= 1'b0;
      s3_valid_q    <= 1'b0;
      s3_wait_q     <= 1'b0;
      s3_plain_q    <= 1'b0;
    end else begin
      if (pipe_arb_ready) begin
        s1_valid_q    <= arb_pipe_valid;
        s1_load_q     <= arb_pipe_valid && may_retry(arb_pipe_op.kind);
        s1_reserved_q <= arb_pipe_valid && arb_pipe_mshr_reserved;
      end else if (s1_advance) begin
        s1_valid_q    <= 1'b0;
        s1_load_q     <= 1'b0;
        s1_reserved_q <= 1'b0;
      end
      if (s1_advance) begin
        s2_valid_q    <= 1'b1;
        s2_load_q     <= s1_load_q;
        s2_reserved_q <= s1_reserved_q;
      end else if (s2_advance) begin
        s2_valid_q    <= 1'b0;
        s2_load_q     <= 1'b0;
        s2_reserved_q <= 1'b0;
      end
      s3_valid_q <= s2_advance && s2_load_q;
      s3_wait_q  <= s2_advance && s2_load_q && s2_needs_mshr && !reserve_take_found;
      s3_plain_q <= s2_advance && s2_load_q && !s2_needs_mshr && s2_plain_retry;
    end
  end

  // Pushes. The followed retry carries requester 1, every other one 0.
  logic tracking_q;
  logic track_push;

  assign push_valid = s3_valid_q && (s3_wait_q || s3_plain_q);
  assign track_push = push_valid && s3_wait_q && track && !tracking_q;

  always_comb begin
    push_entry = '0;
    push_entry.wait_mshr = s3_wait_q;
    push_entry.requester = requester_t'(track_push);
    push_wait = '0;
  end

  // Order model: the followed retry's place, the entries ahead of it that
  // wait for an MSHR, the releases each has seen and which have starved
  logic [        SLOTS-1:0] model_wait_q;
  logic [        SLOTS-1:0] model_starved_q;
  logic [        SLOTS-1:0] model_starved_next;
  logic [        SLOTS-1:0] model_track_q;
  logic [SLOTS-1:0][TRACK_W-1:0] model_frees_q;
  logic [  COUNT_W-1:0] model_count_q;
  logic [        SLOTS-1:0] model_wait_next;
  logic [        SLOTS-1:0] model_track_next;
  logic [SLOTS-1:0][TRACK_W-1:0] model_frees_next;
  logic [  COUNT_W-1:0] model_count_next;

  always_comb begin
    logic [COUNT_W-1:0] size;
    logic starved_behind;
    model_wait_next  = model_wait_q;
    model_starved_next = model_starved_q;
    model_track_next = model_track_q;
    model_frees_next = model_frees_q;
    size = model_count_q;
    if (pop_valid && pop_ready) begin
      for (int slot = 0; slot < SLOTS - 1; slot++) begin
        model_wait_next[slot]  = model_wait_q[slot+1];
        model_starved_next[slot] = model_starved_q[slot+1];
        model_track_next[slot] = model_track_q[slot+1];
        model_frees_next[slot] = model_frees_q[slot+1];
      end
      model_wait_next[SLOTS-1]  = 1'b0;
      model_starved_next[SLOTS-1] = 1'b0;
      model_track_next[SLOTS-1] = 1'b0;
      model_frees_next[SLOTS-1] = '0;
      size = size - COUNT_W'(1);
    end
    if (rotate) begin
      model_wait_next[size]  = model_wait_q[0];
      model_starved_next[size] = model_starved_q[0];
      model_track_next[size] = model_track_q[0];
      model_frees_next[size] = model_frees_q[0];
      size = size + COUNT_W'(1);
    end else if (push_valid) begin
      model_wait_next[size]  = s3_wait_q;
      model_starved_next[size] = 1'b0;
      model_track_next[size] = track_push;
      model_frees_next[size] = '0;
      size = size + COUNT_W'(1);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (release_fire && model_wait_next[slot] && !model_starved_next[slot]) begin
        model_frees_next[slot] = model_frees_next[slot] + TRACK_W'(1);
        model_starved_next[slot] = model_frees_next[slot] == TRACK_W'(STARVE);
      end
    end
    // Every waiting entry ahead of a starved one starves with it
    starved_behind = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (model_wait_next[slot]) begin
        model_starved_next[slot] = model_starved_next[slot] || starved_behind;
        starved_behind = model_starved_next[slot];
      end
    end
    model_count_next = size;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wait_q  <= '0;
      model_starved_q <= '0;
      model_track_q <= '0;
      model_frees_q <= '0;
      model_count_q <= '0;
    end else begin
      model_wait_q  <= model_wait_next;
      model_starved_q <= model_starved_next;
      model_track_q <= model_track_next;
      model_frees_q <= model_frees_next;
      model_count_q <= model_count_next;
    end
  end

  // The followed retry: MSHRs it needs (the reserved retries in flight, the
  // entries ahead of it that wait for one and its own), what it was owed
  // when it starved (as many as it then needed), and the releases since
  logic               track_starved;
  logic [TRACK_W-1:0] need;
  logic [TRACK_W-1:0] owed_now;
  logic [TRACK_W-1:0] available;
  logic               kept_now;
  logic               owed_set_q;
  logic [TRACK_W-1:0] owed_q;
  logic [TRACK_W-1:0] owed_frees_q;
  logic [TRACK_W-1:0] owed;
  logic [TRACK_W-1:0] owed_frees;
  logic               track_granted;
  logic               release_held_q;

  always_comb begin
    logic ahead;
    need = TRACK_W'(s1_reserved_q) + TRACK_W'(s2_reserved_q) + TRACK_W'(1);
    track_starved = 1'b0;
    ahead = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (model_track_q[slot]) begin
        ahead = 1'b0;
        track_starved = model_starved_q[slot];
      end
      if (ahead && model_wait_q[slot]) begin
        need = need + TRACK_W'(1);
      end
    end
    owed_now = need;
  end

  assign available = TRACK_W'(free_count) + TRACK_W'(release_fire && take_release_enable);
  assign kept_now = track_starved && available >= need;
  assign owed = owed_set_q ? owed_q : owed_now;
  // A release that the compare stage may not take in its own cycle counts
  // from the next one, when it is free
  assign owed_frees = owed_frees_q + TRACK_W'(release_fire && take_release_enable)
      + TRACK_W'(release_held_q);
  assign track_granted = granted_retry && pop_entry.requester == requester_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_held_q <= 1'b0;
    end else begin
      release_held_q <= release_fire && !take_release_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q   <= 1'b0;
      owed_set_q   <= 1'b0;
      owed_q       <= '0;
      owed_frees_q <= '0;
    end else if (track_granted) begin
      tracking_q   <= 1'b0;
      owed_set_q   <= 1'b0;
      owed_frees_q <= '0;
    end else begin
      if (track_push) begin
        tracking_q <= 1'b1;
      end
      if (track_starved && !owed_set_q) begin
        owed_set_q <= 1'b1;
        owed_q     <= owed_now;
      end
      if (track_starved && owed_frees != '1) begin
        owed_frees_q <= owed_frees;
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      // The queue takes every push, and the model keeps up with it
      if (push_valid) begin
        assert (push_room);
      end
      assert (model_count_q == count);
      if (pop_valid && model_count_q != '0) begin
        assert (pop_wait.starved == (model_wait_q[0] && model_starved_q[0]));
        assert (pop_entry.wait_mshr == model_wait_q[0]);
      end

      // A reserved retry finds a free MSHR at the compare stage
      if (s2_reserved_q) begin
        assert (take_found);
      end

      // The followed retry, once it has seen the releases it was owed when
      // it starved, has enough free MSHRs in every cycle until granted
      if (tracking_q && track_starved && owed_frees >= owed) begin
        assert (kept_now);
      end
    end
  end

  logic unused;
  assign unused = ^{pop_wait, pop_entry, model_frees_q};

endmodule
