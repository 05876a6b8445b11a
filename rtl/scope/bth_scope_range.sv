// Range invalidation. A short range is walked line by line, each line going
// to its own slice, and a range of 512 lines per slice or more is walked set
// by set in every slice at once, with the range in every operation. Once every
// slice is idle again we flip and drain every counter, so the command also
// waits for writes to the range that were already in flight. Its status is the
// worst acknowledgement of any counter seen from the start to the completion.
module bth_scope_range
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
    input  logic                               slots_range_start,
    input  line_addr_t                         slots_range_base,
    input  logic            [            31:0] slots_range_len,
    output logic                               range_slots_idle,
    output logic                               range_slots_done_valid,
    output cmpl_status_e                       range_slots_done_status,
    output logic            [     LINES_W-1:0] range_slots_done_lines,
    // Slices
    output logic                               scope_slice_inv_valid   [NUM_SLICES],
    output inv_op_t                            scope_slice_inv         [NUM_SLICES],
    input  logic                               slice_scope_inv_ready   [NUM_SLICES],
    input  logic                               slice_scope_inv_idle_p1 [NUM_SLICES],
    input  logic                               slice_scope_inc_valid_p1[NUM_SLICES],
    input  acct_inc_t                          slice_scope_inc_p1      [NUM_SLICES],
    // Links
    input  logic                               link_scope_ack_valid_p1 [ NUM_LINKS],
    input  link_scope_ack_t                    link_scope_ack_p1       [ NUM_LINKS],
    // Counters
    input  logic            [NUM_COUNTERS-1:0] count_range_drain_ready,
    input  logic            [NUM_COUNTERS-1:0] count_range_flip,
    output logic            [NUM_COUNTERS-1:0] range_count_flip_request,
    output logic            [     NUM_CTX-1:0] range_release_flipped
);

  // A range with at least this many lines is walked by set
  localparam longint unsigned SET_WALK_LINES = longint'(SETS) * longint'(NUM_SLICES);
  localparam int unsigned ADDR_SUM_W = LINE_ADDR_W + 1;
  localparam int unsigned QUIET_W = $clog2(FLIP_SETTLE + 1);

  typedef enum logic [2:0] {
    RANGE_IDLE  = 3'd0,
    RANGE_WALK  = 3'd1,
    RANGE_QUIET = 3'd2,  // last operation reaching the slices
    RANGE_WAIT  = 3'd3,  // every slice idle again
    RANGE_DRAIN = 3'd4
  } range_state_e;

  range_state_e                      state_q;
  logic                              by_set_q;
  line_addr_t                        base_q;
  line_addr_t                        limit_q;
  line_addr_t                        line_q;
  logic         [    NUM_SLICES-1:0] sent_q;
  logic         [       QUIET_W-1:0] quiet_q;
  drain_e                            drain_q      [NUM_COUNTERS];
  cmpl_status_e                      status_q;
  logic         [       LINES_W-1:0] lines_q;

  logic         [    ADDR_SUM_W-1:0] last_line;
  logic                              start_empty;
  logic                              start_by_set;
  logic         [    NUM_SLICES-1:0] op_fire;
  logic         [    NUM_SLICES-1:0] sent_now;
  logic                              walk_last;
  logic                              walk_step;
  logic                              walk_end;
  logic                              slices_idle;
  logic         [  NUM_COUNTERS-1:0] drained;
  logic                              complete;
  cmpl_status_e                      ack_worst;
  logic         [SCOPE_AMOUNT_W-1:0] inv_inc;
  inv_op_t                           op;

  // Range decode. A range that runs past the top of the address space stops
  // there.
  assign last_line = ADDR_SUM_W'(slots_range_base) + ADDR_SUM_W'(slots_range_len) - ADDR_SUM_W'(1);
  assign start_empty = slots_range_len == '0;
  assign start_by_set = 64'(slots_range_len) >= SET_WALK_LINES;

  always_ff @(posedge clk) begin
    if (slots_range_start) begin
      base_q  <= slots_range_base;
      limit_q <= last_line[LINE_ADDR_W] ? '1 : last_line[LINE_ADDR_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      by_set_q <= 1'b0;
    end else if (slots_range_start) begin
      by_set_q <= start_by_set;
    end
  end

  // Walk
  assign op = '{by_set: by_set_q, line_addr: line_q, base: base_q, limit: limit_q};

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic mine;

    assign mine = by_set_q ? !sent_q[s] : line_slice(line_q) == SLICE_ID_W'(s);
    assign scope_slice_inv_valid[s] = state_q == RANGE_WALK && mine;
    assign scope_slice_inv[s] = op;
    assign op_fire[s] = scope_slice_inv_valid[s] && slice_scope_inv_ready[s];
    assign sent_now[s] = sent_q[s] || op_fire[s];
  end

  // By address one line goes out at a time. By set, the next set goes out once
  // every slice has taken the current one.
  assign walk_step = by_set_q ? &sent_now : op_fire != '0;
  assign walk_last = by_set_q ? line_q[SET_W-1:0] == SET_W'(SETS - 1) : line_q == limit_q;
  assign walk_end  = state_q == RANGE_WALK && walk_step && walk_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (slots_range_start) begin
      line_q <= start_by_set ? '0 : slots_range_base;
    end else if (state_q == RANGE_WALK && walk_step) begin
      line_q <= line_q + LINE_ADDR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (slots_range_start || (state_q == RANGE_WALK && by_set_q)) begin
      sent_q <= (slots_range_start || walk_step) ? '0 : sent_now;
    end
  end

  // Quiet time, then every slice idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (slots_range_start || walk_end) begin
      quiet_q <= QUIET_W'(FLIP_SETTLE);
    end else if (quiet_q != '0) begin
      quiet_q <= quiet_q - QUIET_W'(1);
    end
  end

  always_comb begin
    slices_idle = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      slices_idle = slices_idle && slice_scope_inv_idle_p1[s];
    end
  end

  // Flip and drain every counter
  always_comb begin
    for (int x = 0; x < NUM_COUNTERS; x++) begin
      drained[x] = drain_q[x] == DRAIN_DONE;
      range_count_flip_request[x] = drain_q[x] == DRAIN_REQUEST;
    end
  end

  assign complete = state_q == RANGE_DRAIN && (&drained);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_flipped
    assign range_release_flipped[c] = drain_q[c] == DRAIN_FLIPPED;
  end

  for (genvar x = 0; x < NUM_COUNTERS; x++) begin : g_drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_q[x] <= DRAIN_NONE;
      end else if (complete) begin
        drain_q[x] <= DRAIN_NONE;
      end else if (state_q == RANGE_WAIT && slices_idle) begin
        drain_q[x] <= DRAIN_REQUEST;
      end else begin
        drain_q[x] <= drain_next(drain_q[x], count_range_flip[x], count_range_drain_ready[x]);
      end
    end
  end

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RANGE_IDLE;
    end else begin
      unique case (state_q)
        RANGE_IDLE: begin
          if (slots_range_start) begin
            state_q <= start_empty ? RANGE_QUIET : RANGE_WALK;
          end
        end
        RANGE_WALK: begin
          if (walk_end) begin
            state_q <= RANGE_QUIET;
          end
        end
        RANGE_QUIET: begin
          if (quiet_q == '0) begin
            state_q <= RANGE_WAIT;
          end
        end
        RANGE_WAIT: begin
          if (slices_idle) begin
            state_q <= RANGE_DRAIN;
          end
        end
        default: begin
          if (complete) begin
            state_q <= RANGE_IDLE;
          end
        end
      endcase
    end
  end

  // Status and writebacks of the walk. We take the status from the
  // acknowledgements themselves, because an epoch's own status can be cleared
  // by a release's flip before the walk drains it, and can hold failures
  // answered before the walk started.
  always_comb begin
    ack_worst = CMPL_OK;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (link_scope_ack_valid_p1[l]) begin
        ack_worst = status_worst(ack_worst, link_scope_ack_p1[l].status);
      end
    end
  end

  always_comb begin
    inv_inc = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_scope_inc_valid_p1[s] && slice_scope_inc_p1[s].from_inv) begin
        inv_inc = inv_inc + SCOPE_AMOUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= CMPL_OK;
    end else if (slots_range_start) begin
      status_q <= ack_worst;
    end else if (state_q != RANGE_IDLE && ack_worst > status_q) begin
      status_q <= ack_worst;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_q <= '0;
    end else if (slots_range_start) begin
      lines_q <= '0;
    end else if (state_q != RANGE_IDLE) begin
      lines_q <= lines_add(lines_q, inv_inc);
    end
  end

  assign range_slots_idle = state_q == RANGE_IDLE;
  assign range_slots_done_valid = complete;
  assign range_slots_done_status = status_q;
  assign range_slots_done_lines = lines_q;

endmodule
