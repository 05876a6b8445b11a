// bth_scope_range at two slices and two contexts, behind a copy of the
// engine's input register, with the slices and the counters free within the
// rules they keep
module formal_scope_walk
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    // 0: counters free, 1: counters without writes (bound), 2: counters with writes (status)
    parameter int MODE = 0,
    parameter int WALK_SLACK = 24,
    // A bounded search may leave the walk's own checks to the proof and take
    // ranges of at most two lines
    parameter bit WALK_CHECKS = 1'b1,
    parameter bit SHORT_RANGE = 1'b0,
    // Runs on planted faults leave out the induction's invariants, so that
    // the first failure is one of the rules
    parameter bit INVARIANTS = 1'b1,
    localparam int NUM_SLICES = BUILD_SLICES,
    localparam int NUM_CTX = 2,
    localparam int COUNTERS = NUM_CTX + 1,
    localparam int SHARED = NUM_CTX,
    localparam int OUT_MAX = 3,
    localparam int AGE_W = 12,
    localparam longint unsigned CACHE_SETS = longint'(SETS) * longint'(NUM_SLICES)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input line_addr_t                       base,
    input logic            [          31:0] length,
    input logic            [NUM_SLICES-1:0] slice_ready,
    input logic            [NUM_SLICES-1:0] slice_idle,
    input logic            [NUM_SLICES-1:0] inc_valid,
    input acct_inc_t       [NUM_SLICES-1:0] inc,
    input logic            [  COUNTERS-1:0] free_flip,
    input logic            [  COUNTERS-1:0] free_drain_ready,
    input logic            [  COUNTERS-1:0] release_flip_request,
    input logic                             ack_valid,
    input link_scope_ack_t                  ack,
    input logic                             pick_write
);

  logic started_q = 1'b0;
  logic checks_on;

  // Reset in the first cycle, then at any time
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end
  assign checks_on = started_q && rst_n;

  // ---------------------------------------------------------------------------
  // Input register of the engine
  // ---------------------------------------------------------------------------
  logic            idle_p1     [NUM_SLICES];
  logic            inc_valid_p1[NUM_SLICES];
  acct_inc_t       inc_p1      [NUM_SLICES];
  logic            ack_valid_p1[         1];
  link_scope_ack_t ack_p1      [         1];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_input
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_p1[s] <= 1'b0;
        inc_valid_p1[s] <= 1'b0;
      end else begin
        idle_p1[s] <= slice_idle[s];
        inc_valid_p1[s] <= inc_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (inc_valid[s]) begin
        inc_p1[s] <= inc[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_p1[0] <= 1'b0;
    end else begin
      ack_valid_p1[0] <= ack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_valid) begin
      ack_p1[0] <= ack;
    end
  end

  // ---------------------------------------------------------------------------
  // Range walk
  // ---------------------------------------------------------------------------
  logic                        idle;
  logic                        done_valid;
  cmpl_status_e                done_status;
  logic         [ LINES_W-1:0] done_lines;
  logic                        op_valid        [NUM_SLICES];
  inv_op_t                     op              [NUM_SLICES];
  logic                        ready           [NUM_SLICES];
  logic         [COUNTERS-1:0] drain_ready;
  logic         [COUNTERS-1:0] flip;
  cmpl_status_e                drained_status  [  COUNTERS];
  logic         [COUNTERS-1:0] flip_request;
  logic         [ NUM_CTX-1:0] release_flipped;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_ready
    assign ready[s] = slice_ready[s];
  end

  bth_scope_range #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (1),
      .NUM_CTX   (NUM_CTX)
  ) u_range (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slots_range_start       (start),
      .slots_range_base        (base),
      .slots_range_len         (length),
      .range_slots_idle        (idle),
      .range_slots_done_valid  (done_valid),
      .range_slots_done_status (done_status),
      .range_slots_done_lines  (done_lines),
      .scope_slice_inv_valid   (op_valid),
      .scope_slice_inv         (op),
      .slice_scope_inv_ready   (ready),
      .slice_scope_inv_idle_p1 (idle_p1),
      .slice_scope_inc_valid_p1(inc_valid_p1),
      .slice_scope_inc_p1      (inc_p1),
      .link_scope_ack_valid_p1 (ack_valid_p1),
      .link_scope_ack_p1       (ack_p1),
      .count_range_drain_ready (drain_ready),
      .count_range_flip        (flip),
      .range_count_flip_request(flip_request),
      .range_release_flipped   (release_flipped)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Free counters keep only the rule of their code that a flip needs the old
  // epoch drained. What drain ready means is the counters' own proof.
  logic [COUNTERS-1:0] epoch;
  logic [SCOPE_SETTLE_W-1:0] settle[COUNTERS];
  logic [COUNTERS-1:0] counter_empty;

  if (MODE == 0) begin : g_free_counters
    assign flip = free_flip;
    assign drain_ready = free_drain_ready;
    assign epoch = '0;
    assign counter_empty = '0;
    for (genvar x = 0; x < COUNTERS; x++) begin : g_settle
      assign settle[x] = '0;
    end

    always_comb begin
      if (checks_on) begin
        assume ((flip & ~drain_ready) == '0);
      end
    end
  end else begin : g_counters
    logic [SCOPE_COUNT_W-1:0] count[COUNTERS][2];

    for (genvar x = 0; x < COUNTERS; x++) begin : g_counter
      bth_scope_counter #(
          .NUM_SLICES(NUM_SLICES),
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
          .flip_request            (flip_request[x] || release_flip_request[x]),
          .epoch                   (epoch[x]),
          .drain_ready             (drain_ready[x]),
          .flip                    (flip[x]),
          .drained_status          (drained_status[x]),
          .count                   (count[x])
      );

      // Read by the bound's invariants
      assign settle[x] = u_counter.settle_q;
      assign counter_empty[x] = u_counter.count_q[0] == '0 && u_counter.count_q[1] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  // A line is in the range when it lies at or above the base and fewer than
  // the length lines above it. The address space ends the range early.
  logic                        running_q;
  line_addr_t                  command_base_q;
  logic       [          31:0] command_length_q;
  logic                        slices_fire;
  logic       [NUM_SLICES-1:0] fire;

  function automatic logic in_range(line_addr_t line, line_addr_t range_base,
                                    logic [31:0] range_length);
    return line >= range_base && 64'(line - range_base) < 64'(range_length);
  endfunction

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_fire
    assign fire[s] = op_valid[s] && ready[s];
  end

  assign slices_fire = fire != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
    end else if (done_valid) begin
      running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      command_base_q   <= base;
      command_length_q <= length;
    end
  end

  // The command slots start a walk only while it is idle
  always_comb begin
    if (checks_on && start) begin
      assume (idle);
      if (SHORT_RANGE) begin
        assume (length <= 32'd2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Visits of the tracked line
  // ---------------------------------------------------------------------------
  // A flop without reset or enable stands in for an anyconst. A line is
  // visited by an operation for it, or by an operation for its set in its own
  // slice.
  line_addr_t                  tracked_line;
  logic                        tracked_in_range;
  logic       [           1:0] visits_q;
  logic       [           1:0] visits_now;
  logic       [NUM_SLICES-1:0] visit;

  always_ff @(posedge clk) tracked_line <= tracked_line;

  assign tracked_in_range = in_range(tracked_line, command_base_q, command_length_q);

  always_comb begin
    visits_now = visits_q;
    for (int s = 0; s < NUM_SLICES; s++) begin
      visit[s] = fire[s] &&
          (op[s].by_set ? op[s].line_addr[SET_W-1:0] == line_set(tracked_line) &&
           line_slice(tracked_line) == SLICE_ID_W'(s) : op[s].line_addr == tracked_line);
      if (visit[s] && visits_now != 2'd3) begin
        visits_now = visits_now + 2'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visits_q <= '0;
    end else if (start) begin
      visits_q <= '0;
    end else begin
      visits_q <= visits_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------
  // A slice owes the work of an operation from its acceptance until it shows
  // idle in a later cycle. It counts a writeback of the walk only while it
  // owes work and is not idle.
  logic [NUM_SLICES-1:0] owed_q;
  logic [NUM_SLICES-1:0] fire_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      fire_last_q <= '0;
    end else begin
      fire_last_q <= fire;
      for (int s = 0; s < NUM_SLICES; s++) begin
        owed_q[s] <= fire[s] || (owed_q[s] && !slice_idle[s]);
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (inc_valid[s] && inc[s].from_inv) begin
          assume (owed_q[s] && !slice_idle[s]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flips and drains after the walk
  // ---------------------------------------------------------------------------
  // A flip counts once every slice has shown idle after its last operation and
  // no operation is taken in its cycle. Its old epoch has drained once drain
  // ready is seen in a later cycle (a second flip needs it too).
  logic [COUNTERS-1:0] after_flip_q;
  logic [COUNTERS-1:0] after_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_flip_q  <= '0;
      after_drain_q <= '0;
    end else if (start || slices_fire) begin
      after_flip_q  <= '0;
      after_drain_q <= '0;
    end else begin
      for (int x = 0; x < COUNTERS; x++) begin
        if (after_flip_q[x] && drain_ready[x]) begin
          after_drain_q[x] <= 1'b1;
        end
        if (flip[x] && owed_q == '0) begin
          after_flip_q[x] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lines written back
  // ---------------------------------------------------------------------------
  logic [LINES_W-1:0] lines_q;
  logic [LINES_W+1:0] lines_sum;

  always_comb begin
    lines_sum = (LINES_W + 2)'(lines_q);
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (inc_valid_p1[s] && inc_p1[s].from_inv) begin
        lines_sum = lines_sum + (LINES_W + 2)'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_q <= '0;
    end else if (start) begin
      lines_q <= '0;
    end else if (running_q) begin
      lines_q <= lines_sum > (LINES_W + 2)'({LINES_W{1'b1}}) ? '1 : LINES_W'(lines_sum);
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledgements while the walk runs
  // ---------------------------------------------------------------------------
  // The walk reports the worst acknowledgement of any counter that reaches it
  // from its start cycle to the cycle before its completion.
  cmpl_status_e ack_worst_q;
  cmpl_status_e ack_now;

  assign ack_now = ack_valid_p1[0] ? ack_p1[0].status : CMPL_OK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_worst_q <= CMPL_OK;
    end else if (start) begin
      ack_worst_q <= ack_now;
    end else if (running_q) begin
      ack_worst_q <= status_worst(ack_worst_q, ack_now);
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake to the slices
  // ---------------------------------------------------------------------------
  logic    [NUM_SLICES-1:0] waiting_q;
  inv_op_t                  waiting_op_q[NUM_SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        waiting_q[s] <= op_valid[s] && !ready[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      waiting_op_q[s] <= op[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on && WALK_CHECKS) begin
      // Only a running walk offers operations or holds counters, and it is
      // idle exactly while none runs
      assert (idle == !running_q);
      if (!running_q) begin
        assert (!done_valid);
        assert (flip_request == '0 && release_flipped == '0);
        for (int s = 0; s < NUM_SLICES; s++) begin
          assert (!op_valid[s]);
        end
      end

      for (int s = 0; s < NUM_SLICES; s++) begin
        // An operation waits with its payload until taken
        if (waiting_q[s]) begin
          assert (op_valid[s] && op[s] == waiting_op_q[s]);
        end

        // Every operation carries the range, and a line operation goes to
        // the line's slice and lies in the range
        if (op_valid[s]) begin
          assert ((op[s].base <= tracked_line && tracked_line <= op[s].limit) == tracked_in_range);
          if (!op[s].by_set) begin
            assert (line_slice(op[s].line_addr) == SLICE_ID_W'(s));
            assert (in_range(op[s].line_addr, command_base_q, command_length_q));
          end
        end
      end

      // No line is visited twice
      assert (visits_q <= 2'd1);

      // Completion: every line of the range visited, every slice idle since,
      // then a flip of every counter and its old epoch drained
      if (done_valid) begin
        assert (!tracked_in_range || visits_q == 2'd1);
        assert (owed_q == '0);
        assert (after_flip_q == '1 && after_drain_q == '1);
        assert (done_lines == lines_q);
        assert (done_status == ack_worst_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction, asserted as well
  // ---------------------------------------------------------------------------
  // The walk's stored range is the command's, so its limit is the last line
  // in range. A line walk has visited exactly the lines below its pointer, and
  // a set walk the sets below its pointer and the current set in the slices
  // that took it. After the walk every line of the range has been visited.
  logic walking;
  logic after_walk;
  logic limit_last;

  assign walking = u_range.state_q == 3'd1;
  assign after_walk = u_range.state_q == 3'd2 || u_range.state_q == 3'd3 || u_range.state_q == 3'd4;
  assign limit_last = in_range(
      u_range.limit_q, command_base_q, command_length_q
  ) && (u_range.limit_q == '1 || !in_range(
      u_range.limit_q + LINE_ADDR_W'(1), command_base_q, command_length_q
  ));

  always_comb begin
    if (checks_on && WALK_CHECKS && INVARIANTS) begin
      assert (u_range.state_q <= 3'd4);
      assert (u_range.lines_q == lines_q);
      if (running_q) begin
        assert (u_range.status_q == ack_worst_q);
      end
      if (running_q) begin
        assert (u_range.base_q == command_base_q);
        assert (u_range.by_set_q == (64'(command_length_q) >= CACHE_SETS));
      end
      if (walking) begin
        assert (command_length_q != '0 && limit_last);
        if (u_range.by_set_q) begin
          assert (u_range.line_q < LINE_ADDR_W'(SETS));
          assert (32'(visits_q) == 32'((line_set(
              tracked_line
          ) < u_range.line_q[SET_W-1:0]) || (line_set(
              tracked_line
          ) == u_range.line_q[SET_W-1:0] && u_range.sent_q[line_slice(
              tracked_line
          )])));
        end else begin
          assert (u_range.sent_q == '0);
          assert (command_base_q <= u_range.line_q && u_range.line_q <= u_range.limit_q);
          assert (32'(visits_q) == 32'(command_base_q <= tracked_line
              && tracked_line < u_range.line_q));
        end
      end
      if (after_walk) begin
        assert (32'(visits_q) == 32'(tracked_in_range) || u_range.by_set_q && visits_q == 2'd1);
      end
      if (!running_q) begin
        assert (visits_q <= 2'd1);
      end

      // Counter holds live only while draining, and follow the flips and
      // drains seen since the walk
      for (int x = 0; x < COUNTERS; x++) begin
        if (u_range.state_q != 3'd4) begin
          assert (u_range.drain_q[x] == DRAIN_NONE);
        end else begin
          assert (u_range.drain_q[x] != DRAIN_NONE);
        end
        if (u_range.drain_q[x] == DRAIN_FLIPPED) begin
          assert (after_flip_q[x]);
        end
        if (u_range.drain_q[x] == DRAIN_DONE) begin
          assert (after_flip_q[x] && after_drain_q[x]);
        end
      end

      // A slice that showed idle in the cycle after taking nothing owes no
      // work, and none owes work once the walk drains
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (idle_p1[s] && !fire_last_q[s]) begin
          assert (!owed_q[s]);
        end
      end
      if (u_range.state_q == 3'd3 || u_range.state_q == 3'd4) begin
        assert (fire_last_q == '0);
      end
      if (u_range.state_q == 3'd4) begin
        assert (owed_q == '0);
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Bound
  // ---------------------------------------------------------------------------
  // With no write anywhere, the walk completes within one cycle per line of
  // its length, at most the sets of every slice, and WALK_SLACK more. Only
  // cycles in which every slice is idle and takes what it is offered count.
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] steps;
  logic             answered;
  logic             answered_last_q;

  always_comb begin
    answered = slice_idle == '1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (op_valid[s] && !ready[s]) begin
        answered = 1'b0;
      end
    end
  end

  assign steps = 64'(command_length_q) < CACHE_SETS ? AGE_W'(command_length_q) : AGE_W'(CACHE_SETS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
      answered_last_q <= 1'b0;
    end else begin
      answered_last_q <= answered;
      if (start) begin
        age_q <= '0;
      end else if (running_q && answered && age_q != '1) begin
        age_q <= age_q + AGE_W'(1);
      end
    end
  end

  if (MODE == 1) begin : g_bound
    logic [AGE_W-1:0] budget;

    assign budget = steps + AGE_W'(WALK_SLACK);

    always_comb begin
      if (checks_on) begin
        assume (inc_valid == '0 && !ack_valid);
        if (running_q) begin
          assert (age_q <= budget);
        end
      end

      // Invariants: the age against the walk's pointer, the quiet count,
      // the wait for idle slices and each counter's settle time
      if (checks_on && WALK_CHECKS && INVARIANTS) begin
        if (answered_last_q) begin
          assert (&{idle_p1[0], idle_p1[NUM_SLICES-1]});
        end
        assert (u_range.quiet_q <= FLIP_SETTLE);
        if (walking) begin
          if (u_range.by_set_q) begin
            assert (age_q <= AGE_W'(u_range.line_q));
          end else begin
            assert (age_q <= AGE_W'(u_range.line_q - command_base_q));
            assert (64'(u_range.limit_q - command_base_q) < 64'(command_length_q));
          end
        end
        if (u_range.state_q == 3'd2) begin
          assert (age_q + AGE_W'(u_range.quiet_q) <= steps + AGE_W'(FLIP_SETTLE));
        end
        if (u_range.state_q == 3'd3) begin
          assert (age_q <= steps + AGE_W'(FLIP_SETTLE) + AGE_W'(answered_last_q));
        end
        for (int x = 0; x < COUNTERS; x++) begin
          assert (counter_empty[x] && settle[x] <= SCOPE_SETTLE);
          if (u_range.state_q == 3'd4) begin
            if (u_range.drain_q[x] == DRAIN_REQUEST) begin
              assert (age_q + AGE_W'(settle[x]) + AGE_W'(SCOPE_SETTLE + 2) <= budget);
            end
            if (u_range.drain_q[x] == DRAIN_FLIPPED) begin
              assert (age_q + AGE_W'(settle[x]) + AGE_W'(1) <= budget);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // One write is tracked by the counters' rules: it is stamped with an epoch
  // its counter showed within the settle time, and acknowledged once. The walk
  // drains it when it was outstanding at the start, or is one of the walk's
  // own writebacks, and then reports its status or a worse one.
  if (MODE == 2) begin : g_status
    logic        [COUNTERS-1:0]                       epoch_last_q;
    logic        [COUNTERS-1:0][FLIP_SETTLE-1:1]      epoch_history_q;
    logic        [COUNTERS-1:0][            1:0]      number_q;
    logic        [COUNTERS-1:0][            1:0]      number_now;
    logic        [COUNTERS-1:0]                       window_current;
    logic        [COUNTERS-1:0][            3:0][1:0] out_q;
    acct_inc_t                                        write;
    logic                                             write_valid;
    int unsigned                                      write_counter;
    int unsigned                                      ack_counter;
    logic        [         1:0]                       write_number;
    logic        [         1:0]                       ack_number;

    function automatic int unsigned counter_of(acct_t acct);
      return acct.shared ? SHARED : 32'(acct.ctx);
    endfunction

    always_comb begin
      for (int k = 0; k < COUNTERS; k++) begin
        number_now[k] = number_q[k] + 2'(epoch[k] != epoch_last_q[k]);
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

    // One write a cycle, from either slice
    assign write_valid = inc_valid != '0;
    assign write = inc_valid[0] ? inc[0] : inc[NUM_SLICES-1];
    assign write_counter = counter_of(write.acct);
    assign ack_counter = counter_of(ack.acct);
    assign write_number = number_now[write_counter] - 2'(write.acct.epoch != epoch[write_counter]);
    assign ack_number = number_now[ack_counter] - 2'(ack.acct.epoch != epoch[ack_counter]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_q <= '0;
      end else begin
        for (int k = 0; k < COUNTERS; k++) begin
          for (int n = 0; n < 4; n++) begin
            logic up;
            logic down;
            up   = write_valid && write_counter == k && write_number == 2'(n);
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

    // The tracked write
    typedef enum logic [1:0] {
      TRACK_NONE,
      TRACK_OUT,
      TRACK_ACKED
    } track_e;

    track_e             track_q;
    logic               track_drained_q;
    int unsigned        track_counter_q;
    logic         [1:0] track_number_q;
    cmpl_status_e       track_status_q;
    logic               track_ack;
    logic               track_pick;

    assign track_pick = pick_write && write_valid && track_q == TRACK_NONE;
    assign track_ack = pick_write && ack_valid && track_q == TRACK_OUT
        && ack_counter == track_counter_q && ack_number == track_number_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        track_q <= TRACK_NONE;
        track_drained_q <= 1'b0;
        track_counter_q <= '0;
        track_number_q <= '0;
        track_status_q <= CMPL_OK;
      end else begin
        if (track_pick) begin
          track_q <= TRACK_OUT;
          track_counter_q <= write_counter;
          track_number_q <= write_number;
          track_drained_q <= running_q && write.from_inv;
        end else if (track_ack) begin
          track_q <= TRACK_ACKED;
          track_status_q <= ack.status;
        end
        if (start && track_q == TRACK_OUT) begin
          track_drained_q <= 1'b1;
        end
        if (done_valid) begin
          track_drained_q <= 1'b0;
        end
      end
    end

    always_comb begin
      if (checks_on) begin
        assume ((inc_valid & (inc_valid - 1'b1)) == '0);
        if (write_valid) begin
          assume (write.acct.shared ? write.acct.ctx == '0 : write.acct.ctx < ctx_t'(NUM_CTX));
          assume (write.acct.epoch == epoch[write_counter] || !window_current[write_counter]);
          assume (out_q[write_counter][write_number] != 2'(OUT_MAX));
        end
        if (ack_valid) begin
          assume (ack.acct.shared ? ack.acct.ctx == '0 : ack.acct.ctx < ctx_t'(NUM_CTX));
          assume (out_q[ack_counter][ack_number] != '0);
          // The last write of the tracked write's counter and epoch is the
          // tracked one
          if (track_q == TRACK_OUT && ack_counter == track_counter_q
              && ack_number == track_number_q && out_q[ack_counter][ack_number] == 2'd1) begin
            assume (pick_write);
          end
        end
        if (done_valid && track_drained_q) begin
          assert (track_q == TRACK_ACKED);
          assert (done_status >= track_status_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  logic running_last_q;
  logic reset_in_walk_q;

  always_ff @(posedge clk) begin
    running_last_q <= running_q;
    if (!started_q) begin
      reset_in_walk_q <= 1'b0;
    end else if (!rst_n && running_last_q) begin
      reset_in_walk_q <= 1'b1;
    end
  end

  always_comb begin
    if (checks_on) begin
      cover (done_valid && tracked_in_range && command_length_q == 32'd3);
      cover (done_valid && command_length_q == '0);
      cover (done_valid && reset_in_walk_q);
      cover (done_valid && command_base_q + LINE_ADDR_W'(1) == '0 && command_length_q == 32'd4);
      cover (waiting_q != '0 && running_q && u_range.by_set_q);
    end
  end

endmodule
