// Completion and answer side of one link. An arriving completion writes its
// data into a free row of the completion buffer and reads its tracker's table
// row, and in the next cycle it looks up its tracker and is answered: write
// answers go to the scope engine at once, fills queue in arrival order for the
// crossbar, and a read's fill that finds the queues and output registers empty
// is offered to the crossbar in its answer cycle.
// Timeout answers of trackers and of unsent requests take the cycles that
// completions of their class leave free. Error reports leave one per cycle,
// and one that meets another waits a cycle; a third in that cycle is merged.
// Each completion credit is returned when its message has left the buffer.
module bth_link_cmp
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter  int CMP_DEPTH = 16,
    localparam int ENTRY_W   = $clog2(CMP_DEPTH)
) (
    input logic        clk,
    input logic        rst_n,
    input link_state_e link_state,

    // Wire
    input  logic      link_bth_cmp_valid,
    input  link_msg_t link_bth_cmp_msg,
    output logic      bth_link_cmp_credit,

    // Link reset acknowledgement
    output logic        cmp_reset_ack_valid,
    output logic [23:0] cmp_reset_ack_grants,

    // Tracker table read on arrival, and lookup
    output logic                             cmp_track_fetch_valid,
    output logic            [LINK_TAG_W-1:0] cmp_track_fetch_tag,
    output logic                             cmp_track_lookup_valid,
    output logic            [LINK_TAG_W-1:0] cmp_track_lookup_tag,
    output logic                             cmp_track_lookup_ack,
    input  logic                             track_cmp_lookup_live,
    input  logic                             track_cmp_lookup_answered,
    input  requester_info_t                  track_cmp_lookup_info,

    // Timeout answers
    output logic            cmp_track_read_timeout_ready,
    input  logic            track_cmp_read_timeout_valid,
    input  requester_info_t track_cmp_read_timeout_info,
    input  logic            track_cmp_write_timeout_valid,
    input  requester_info_t track_cmp_write_timeout_info,
    input  logic            track_cmp_timeout_starved,
    input  logic            issue_cmp_discard_valid,
    input  requester_info_t issue_cmp_discard,
    output logic            cmp_issue_discard_ready,
    input  logic            issue_cmp_write_discard_valid,
    input  requester_info_t issue_cmp_write_discard,
    output logic            cmp_issue_write_discard_ready,

    // Fills
    output logic            link_xbar_fill_valid,
    output link_slice_rsp_t link_xbar_fill,
    input  logic            xbar_link_fill_ready,

    // Write answers
    output logic            link_scope_ack_valid,
    output link_scope_ack_t link_scope_ack,

    // Control
    output logic                         link_ctrl_err_valid,
    output link_err_t                    link_ctrl_err,
    output logic      [DROP_COUNT_W-1:0] link_ctrl_drop_count
);

  // What becomes of a message after its lookup
  typedef enum logic [2:0] {
    ACTION_ANSWER,
    ACTION_LATE,
    ACTION_FREE_TAG,
    ACTION_BEFORE_ACK,
    ACTION_OVERFLOW
  } action_e;

  typedef struct packed {
    logic [SLICE_ID_W-1:0] slice;
    mshr_id_t              mshr;
    cmpl_status_e          status;
    logic                  has_data;
    logic [ENTRY_W-1:0]    entry;
  } fill_desc_t;

  localparam int FILL_DESC_W = $bits(fill_desc_t);
  localparam int SIDE_DEPTH = 4;
  localparam int SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);
  localparam int FILL_COUNT_W = $clog2(CMP_DEPTH + 1);
  localparam int OWED_W = $clog2(CMP_DEPTH + 3);

  // Arrival
  link_op_e                           arrival_op;
  logic                               arrival_is_completion;
  logic                               arrival_has_data;
  logic                               arrival_needs_entry;
  logic            [   CMP_DEPTH-1:0] entry_free_q;
  logic            [     ENTRY_W-1:0] entry_free_index;
  logic                               entry_free_found;
  logic                               entry_alloc;

  // Lookup and answer stage
  logic                               lookup_valid_q;
  logic                               lookup_before_ack_q;
  logic                               lookup_completion_q;
  logic                               lookup_overflow_q;
  logic                               lookup_credit_q;
  link_op_e                           lookup_op_q;
  logic            [  LINK_TAG_W-1:0] lookup_tag_q;
  logic                               lookup_has_data_q;
  logic            [     ENTRY_W-1:0] lookup_entry_q;
  action_e                            lookup_action;
  requester_info_t                    answer_info;
  cmpl_status_e                       answer_status;
  logic                               answer_is_fill;
  logic                               answer_is_ack;
  logic                               answer_frees_entry;
  logic                               answer_returns_credit;

  // Fill queues and output registers
  fill_desc_t                         fill_push_desc;
  logic                               fill_push;
  logic                               fill_pop_valid;
  logic                               fill_pop;
  fill_desc_t                         fill_pop_desc;
  logic            [FILL_COUNT_W-1:0] fill_count;
  logic                               fill_push_ready;
  logic                               fill_full;
  logic                               fill_empty;
  logic                               side_full;
  logic                               side_empty;
  logic                               side_push;
  fill_desc_t                         side_push_desc;
  logic                               side_push_ready;
  logic                               side_pop_valid;
  logic                               side_pop;
  fill_desc_t                         side_pop_desc;
  logic            [SIDE_COUNT_W-1:0] side_count;
  logic                               stage_valid_q;
  fill_desc_t                         stage_q;
  logic                               stage_from_buffer_q;
  logic                               stage_accept;
  logic                               stage_load;
  logic                               skid_valid_q;
  fill_desc_t                         skid_q;
  logic                               skid_from_buffer_q;
  logic                               output_open;
  logic                               fill_direct;
  fill_desc_t                         incoming;
  logic                               incoming_valid;
  logic                               incoming_from_buffer;
  logic                               incoming_has_row;
  logic            [     ENTRY_W-1:0] offer_next_entry;
  logic                               offer_next_read;
  logic                               stage_read;
  logic            [     ENTRY_W-1:0] stage_read_entry;
  logic            [      LINE_W-1:0] buffer_read_data;
  line_data_t                         lookup_data_q;
  logic                               offer_direct;
  logic                               offer_taken;

  // Timeout and discard answers
  logic                               discard_fire;
  logic                               write_discard_fire;
  logic                               timeout_is_ack;
  logic                               timeout_is_fill;
  logic                               side_busy;

  // Credit return
  logic            [      OWED_W-1:0] credit_owed_q;
  logic            [      OWED_W-1:0] credit_total;
  logic                               credit_pulse_q;
  logic                               fill_left_q;

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------
  assign arrival_op = link_bth_cmp_msg.op;
  assign arrival_is_completion = arrival_op == MSG_ACK || arrival_op == MSG_DATA
      || arrival_op == MSG_ERR || arrival_op == MSG_POISON;
  assign arrival_has_data = arrival_op == MSG_DATA || arrival_op == MSG_POISON;

  // The acknowledgement of our link reset is taken here and goes no further.
  // One that arrives before the LRST is sent is dropped like a completion.
  assign cmp_reset_ack_valid = link_bth_cmp_valid && link_state == LINK_WAIT_ACK
      && arrival_op == MSG_LRST_ACK;
  assign cmp_reset_ack_grants = link_bth_cmp_msg.data[23:0];

  bth_ffs #(
      .N(CMP_DEPTH)
  ) u_entry_ffs (
      .vector(entry_free_q),
      .index (entry_free_index),
      .found (entry_free_found)
  );

  assign arrival_needs_entry = link_bth_cmp_valid && link_state == LINK_RUN && arrival_has_data;
  assign entry_alloc = arrival_needs_entry && entry_free_found;

  // The tracker table is read in the arrival cycle. A completion with data
  // that finds no buffer row is dropped, and it leaves its tracker alone.
  assign cmp_track_fetch_valid = link_bth_cmp_valid && link_state == LINK_RUN
      && arrival_is_completion && !(arrival_has_data && !entry_free_found);
  assign cmp_track_fetch_tag = link_bth_cmp_msg.tag;

  bth_ram_1r1w #(
      .DEPTH(CMP_DEPTH),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk          (clk),
      .read_enable  (stage_read),
      .read_address (stage_read_entry),
      .read_data    (buffer_read_data),
      .write_enable (entry_alloc),
      .write_address(entry_free_index),
      .write_data   (link_bth_cmp_msg.data),
      .write_mask   ({LINE_W{1'b1}})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= link_bth_cmp_valid && !cmp_reset_ack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link_bth_cmp_valid) begin
      lookup_before_ack_q <= link_state != LINK_RUN;
      lookup_completion_q <= arrival_is_completion;
      lookup_overflow_q   <= arrival_needs_entry && !entry_free_found;
      lookup_credit_q     <= link_state == LINK_RUN && arrival_op != MSG_LRST_ACK;
      lookup_op_q         <= arrival_op;
      lookup_tag_q        <= link_bth_cmp_msg.tag;
      lookup_has_data_q   <= entry_alloc;
      lookup_entry_q      <= entry_free_index;
    end
    if (entry_alloc) begin
      lookup_data_q <= link_bth_cmp_msg.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup and answer
  // ---------------------------------------------------------------------------
  assign cmp_track_lookup_valid = lookup_valid_q && !lookup_before_ack_q && lookup_completion_q
      && !lookup_overflow_q;
  assign cmp_track_lookup_tag = lookup_tag_q;
  assign cmp_track_lookup_ack = lookup_op_q == MSG_ACK;

  always_comb begin
    if (lookup_before_ack_q) begin
      lookup_action = ACTION_BEFORE_ACK;
    end else if (lookup_overflow_q) begin
      lookup_action = ACTION_OVERFLOW;
    end else if (!lookup_completion_q || !track_cmp_lookup_live) begin
      lookup_action = ACTION_FREE_TAG;
    end else if (track_cmp_lookup_answered) begin
      lookup_action = ACTION_LATE;
    end else begin
      lookup_action = ACTION_ANSWER;
    end
  end

  assign answer_info = track_cmp_lookup_info;

  // An answer of the wrong kind for its tracker still ends the request, as a
  // link error
  always_comb begin
    unique case (lookup_op_q)
      MSG_POISON: answer_status = CMPL_POISON;
      MSG_ERR:    answer_status = CMPL_LINK_ERR;
      MSG_ACK:    answer_status = answer_info.kind == LREQ_WRITE ? CMPL_OK : CMPL_LINK_ERR;
      MSG_DATA:   answer_status = answer_info.kind != LREQ_WRITE ? CMPL_OK : CMPL_LINK_ERR;
      default:    answer_status = CMPL_LINK_ERR;
    endcase
  end

  assign answer_is_fill = lookup_valid_q && lookup_action == ACTION_ANSWER
      && answer_info.kind != LREQ_WRITE;
  assign answer_is_ack = lookup_valid_q && lookup_action == ACTION_ANSWER
      && answer_info.kind == LREQ_WRITE;

  // A fill keeps its buffer row and its credit until it leaves
  assign answer_frees_entry = lookup_valid_q && lookup_has_data_q && !answer_is_fill;
  assign answer_returns_credit = lookup_valid_q && lookup_credit_q && !answer_is_fill;

  assign fill_push = answer_is_fill && !fill_direct;
  assign fill_push_desc = '{
          slice: answer_info.slice,
          mshr: answer_info.mshr,
          status: answer_status,
          has_data: lookup_has_data_q,
          entry: lookup_entry_q
      };

  bth_fifo #(
      .WIDTH(FILL_DESC_W),
      .DEPTH(CMP_DEPTH)
  ) u_fill_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fill_push),
      .push_ready(fill_push_ready),
      .push_data (fill_push_desc),
      .pop_valid (fill_pop_valid),
      .pop_ready (fill_pop),
      .pop_data  (fill_pop_desc),
      .count     (fill_count),
      .full      (fill_full),
      .empty     (fill_empty)
  );

  // ---------------------------------------------------------------------------
  // Timeout answers and discards
  // ---------------------------------------------------------------------------
  // An engine that answers as a fill starts only with room for two side
  // entries, one for it and one for a discard in between. Write answers of
  // the write engine meet no completion acknowledgement, because the engine
  // waits while a write completion reads the table.
  assign cmp_track_read_timeout_ready = side_count <= SIDE_COUNT_W'(SIDE_DEPTH - 2);

  assign timeout_is_ack = track_cmp_write_timeout_valid
      && track_cmp_write_timeout_info.kind == LREQ_WRITE;
  assign timeout_is_fill = track_cmp_write_timeout_valid
      && track_cmp_write_timeout_info.kind != LREQ_WRITE;
  assign side_busy = track_cmp_read_timeout_valid || timeout_is_fill;

  assign cmp_issue_discard_ready = !side_busy && side_push_ready;
  assign discard_fire = issue_cmp_discard_valid && cmp_issue_discard_ready;
  assign cmp_issue_write_discard_ready = !answer_is_ack && !timeout_is_ack;
  assign write_discard_fire = issue_cmp_write_discard_valid && cmp_issue_write_discard_ready;

  assign side_push = side_busy || discard_fire;

  always_comb begin
    side_push_desc        = '0;
    side_push_desc.status = CMPL_TIMEOUT;
    if (track_cmp_read_timeout_valid) begin
      side_push_desc.slice = track_cmp_read_timeout_info.slice;
      side_push_desc.mshr  = track_cmp_read_timeout_info.mshr;
    end else if (timeout_is_fill) begin
      side_push_desc.slice = track_cmp_write_timeout_info.slice;
      side_push_desc.mshr  = track_cmp_write_timeout_info.mshr;
    end else begin
      side_push_desc.slice = issue_cmp_discard.slice;
      side_push_desc.mshr  = issue_cmp_discard.mshr;
    end
  end

  bth_fifo #(
      .WIDTH(FILL_DESC_W),
      .DEPTH(SIDE_DEPTH)
  ) u_side_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(side_push),
      .push_ready(side_push_ready),
      .push_data (side_push_desc),
      .pop_valid (side_pop_valid),
      .pop_ready (side_pop),
      .pop_data  (side_pop_desc),
      .count     (side_count),
      .full      (side_full),
      .empty     (side_empty)
  );

  // ---------------------------------------------------------------------------
  // Fill output
  // ---------------------------------------------------------------------------
  // The stage is on offer to the crossbar, and the skid behind it takes a
  // fill that meets a held stage. A new fill is taken whenever the skid was
  // empty at the start of the cycle, so the crossbar's ready, which arrives
  // late from the slices, only moves the two registers and picks the buffer
  // row to read. Side answers go ahead of completion fills, because they run
  // against the timeout bound while a completion fill keeps its buffer row and
  // credit until it leaves.
  assign output_open = !skid_valid_q;
  assign side_pop = output_open && side_pop_valid;
  assign fill_pop = output_open && fill_pop_valid && !side_pop_valid;

  // Queue bypass. A fill that finds both queues and the skid empty is taken
  // in its answer cycle.
  assign fill_direct = output_open && !side_pop_valid && !fill_pop_valid && answer_is_fill;

  always_comb begin
    if (side_pop_valid) begin
      incoming             = side_pop_desc;
      incoming_from_buffer = 1'b0;
    end else if (fill_pop_valid) begin
      incoming             = fill_pop_desc;
      incoming_from_buffer = 1'b1;
    end else begin
      incoming             = fill_push_desc;
      incoming_from_buffer = 1'b1;
    end
  end

  assign incoming_valid = side_pop || fill_pop || (fill_direct && !offer_taken);

  assign stage_accept = stage_valid_q && xbar_link_fill_ready;
  assign stage_load = !stage_valid_q || xbar_link_fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q       <= 1'b0;
      stage_from_buffer_q <= 1'b0;
      skid_valid_q        <= 1'b0;
    end else begin
      if (stage_load) begin
        stage_valid_q       <= skid_valid_q || incoming_valid;
        stage_from_buffer_q <= skid_valid_q ? skid_from_buffer_q : incoming_from_buffer;
      end
      skid_valid_q <= !stage_load && (skid_valid_q || incoming_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage_q <= skid_valid_q ? skid_q : incoming;
    end
    if (output_open && !stage_load) begin
      skid_q             <= incoming;
      skid_from_buffer_q <= incoming_from_buffer;
    end
  end

  // The buffer row of the fill on offer is read every cycle, since the RAM
  // output holds for one cycle only. The bypass reads the row of any lookup
  // with data, which keeps the tracker state and table off the buffer's read
  // enable; a row read for nothing is not used.
  assign offer_next_entry = skid_valid_q ? skid_q.entry : incoming.entry;
  assign incoming_has_row = side_pop_valid ? 1'b0 : fill_pop_valid ? fill_pop_desc.has_data
      : lookup_valid_q && lookup_has_data_q;
  assign offer_next_read = skid_valid_q ? skid_q.has_data : incoming_has_row;
  assign stage_read = stage_load ? offer_next_read : stage_q.has_data;
  assign stage_read_entry = stage_load ? offer_next_entry : stage_q.entry;

  // Offer in the answer cycle. A read's fill that finds the stage empty as
  // well is offered to the crossbar at once, with its data from the arrival
  // register, and goes into the stage only if the crossbar leaves it. The
  // offer is decided from flops alone: far atomics, whose kind comes from the
  // write table, always go through the stage.
  assign offer_direct = fill_direct && !stage_valid_q && !lookup_tag_q[LINK_TAG_W-1];
  assign offer_taken = offer_direct && xbar_link_fill_ready;

  assign link_xbar_fill_valid = stage_valid_q || offer_direct;
  always_comb begin
    if (offer_direct) begin
      link_xbar_fill = '{
          slice: fill_push_desc.slice,
          mshr: fill_push_desc.mshr,
          status: fill_push_desc.status,
          data: lookup_has_data_q ? lookup_data_q : '0
      };
    end else begin
      link_xbar_fill = '{
          slice: stage_q.slice,
          mshr: stage_q.mshr,
          status: stage_q.status,
          data: stage_q.has_data ? buffer_read_data : '0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer rows and credits
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_free_q <= '1;
    end else begin
      for (int entry = 0; entry < CMP_DEPTH; entry++) begin
        if (entry_alloc && entry_free_index == ENTRY_W'(entry)) begin
          entry_free_q[entry] <= 1'b0;
        end else if ((answer_frees_entry && lookup_entry_q == ENTRY_W'(entry))
            || (offer_taken && lookup_has_data_q && lookup_entry_q == ENTRY_W'(entry))
            || (stage_accept && stage_q.has_data && stage_q.entry == ENTRY_W'(entry))) begin
          entry_free_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Up to two credits come back in a cycle and one pulse leaves per cycle.
  // Pulses wait while completions keep a timeout engine from its slot, or
  // timeout fills wait for the fill output, so the socket runs out of credit
  // and leaves them the cycles. The credit of a fill is counted in the cycle
  // after it leaves, which keeps the crossbar's ready off the adder.
  logic credit_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_left_q <= 1'b0;
    end else begin
      fill_left_q <= (stage_accept && stage_from_buffer_q) || offer_taken;
    end
  end

  assign credit_send  = credit_total != '0 && !track_cmp_timeout_starved && !side_pop_valid;
  assign credit_total = credit_owed_q + OWED_W'(answer_returns_credit) + OWED_W'(fill_left_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_owed_q  <= '0;
      credit_pulse_q <= 1'b0;
    end else begin
      credit_owed_q  <= credit_total - OWED_W'(credit_send);
      credit_pulse_q <= credit_send;
    end
  end

  assign bth_link_cmp_credit = credit_pulse_q;

  // ---------------------------------------------------------------------------
  // Write answers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_scope_ack_valid <= 1'b0;
    end else begin
      link_scope_ack_valid <= answer_is_ack || timeout_is_ack || write_discard_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_is_ack) begin
      link_scope_ack <= '{acct: answer_info.acct, status: answer_status};
    end else if (timeout_is_ack) begin
      link_scope_ack <= '{acct: track_cmp_write_timeout_info.acct, status: CMPL_TIMEOUT};
    end else if (write_discard_fire) begin
      link_scope_ack <= '{acct: issue_cmp_write_discard.acct, status: CMPL_TIMEOUT};
    end
  end

  // ---------------------------------------------------------------------------
  // Error reports and drop count
  // ---------------------------------------------------------------------------
  // Candidates in order: the completion being answered, a report held
  // from an earlier cycle, the write and read engines, the two discards. The first
  // is sent and the second held, so that a completion report is never lost
  // and two errors in one cycle always give two reports.
  localparam int ERR_SOURCES = 6;

  link_err_t                   answer_err;
  logic                        answer_err_valid;
  link_err_t                   err_candidate       [ERR_SOURCES];
  logic      [ERR_SOURCES-1:0] err_candidate_valid;
  link_err_t                   err_next;
  logic                        err_next_valid;
  link_err_t                   err_second;
  logic                        err_second_valid;
  logic                        err_held_valid_q;
  link_err_t                   err_held_q;

  always_comb begin
    answer_err_valid = 1'b0;
    answer_err       = '0;
    if (lookup_valid_q) begin
      unique case (lookup_action)
        ACTION_ANSWER: begin
          answer_err_valid = answer_status != CMPL_OK;
          answer_err = '{
              type_code: answer_status == CMPL_POISON ? LINK_ERR_POISON : LINK_ERR_ANSWER,
              status: answer_status,
              ctx: answer_info.ctx,
              line_addr: answer_info.line_addr
          };
        end
        ACTION_FREE_TAG, ACTION_OVERFLOW: begin
          answer_err_valid = 1'b1;
          answer_err = '{
              type_code: LINK_ERR_FREE_TAG,
              status: CMPL_LINK_ERR,
              ctx: '0,
              line_addr: '0
          };
        end
        ACTION_BEFORE_ACK: begin
          answer_err_valid = 1'b1;
          answer_err = '{
              type_code: LINK_ERR_BEFORE_ACK,
              status: CMPL_LINK_ERR,
              ctx: '0,
              line_addr: '0
          };
        end
        default: begin
          answer_err_valid = 1'b0;
        end
      endcase
    end
  end

  assign err_candidate_valid = {
    write_discard_fire,
    discard_fire,
    track_cmp_read_timeout_valid,
    track_cmp_write_timeout_valid,
    err_held_valid_q,
    answer_err_valid
  };
  assign err_candidate[0] = answer_err;
  assign err_candidate[1] = err_held_q;
  assign err_candidate[2] = '{
          type_code: LINK_ERR_TIMEOUT,
          status: CMPL_TIMEOUT,
          ctx: track_cmp_write_timeout_info.ctx,
          line_addr: track_cmp_write_timeout_info.line_addr
      };
  assign err_candidate[3] = '{
          type_code: LINK_ERR_TIMEOUT,
          status: CMPL_TIMEOUT,
          ctx: track_cmp_read_timeout_info.ctx,
          line_addr: track_cmp_read_timeout_info.line_addr
      };
  assign err_candidate[4] = '{
          type_code: LINK_ERR_TIMEOUT,
          status: CMPL_TIMEOUT,
          ctx: issue_cmp_discard.ctx,
          line_addr: issue_cmp_discard.line_addr
      };
  assign err_candidate[5] = '{
          type_code: LINK_ERR_TIMEOUT,
          status: CMPL_TIMEOUT,
          ctx: issue_cmp_write_discard.ctx,
          line_addr: issue_cmp_write_discard.line_addr
      };

  always_comb begin
    err_next_valid   = 1'b0;
    err_next         = '0;
    err_second_valid = 1'b0;
    err_second       = '0;
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (err_candidate_valid[source]) begin
        err_second_valid = err_next_valid;
        err_second       = err_next;
        err_next_valid   = 1'b1;
        err_next         = err_candidate[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_ctrl_err_valid <= 1'b0;
      err_held_valid_q    <= 1'b0;
    end else begin
      link_ctrl_err_valid <= err_next_valid;
      err_held_valid_q    <= err_second_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (err_next_valid) begin
      link_ctrl_err <= err_next;
    end
    if (err_second_valid) begin
      err_held_q <= err_second;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_ctrl_drop_count <= '0;
    end else if (lookup_valid_q && lookup_action == ACTION_BEFORE_ACK
        && link_ctrl_drop_count != '1) begin
      link_ctrl_drop_count <= link_ctrl_drop_count + DROP_COUNT_W'(1);
    end
  end

  // A completion names its request by tag alone
  logic unused_message_fields;
  assign unused_message_fields = ^{
          link_bth_cmp_msg.line_addr,
          link_bth_cmp_msg.mask,
          link_bth_cmp_msg.poison,
          link_bth_cmp_msg.ctx,
          link_bth_cmp_msg.atom_op,
          link_bth_cmp_msg.atom_wide,
          link_bth_cmp_msg.atom_offset
      };

  // A discard needs only the fields of its answer and report
  logic unused_discard_fields;
  assign unused_discard_fields = ^{issue_cmp_discard.kind, issue_cmp_discard.acct,
                                   issue_cmp_write_discard.kind, issue_cmp_write_discard.slice,
                                   issue_cmp_write_discard.mshr};

  // A read timeout needs only the requester of its fill and report
  logic unused_read_timeout_fields;
  assign unused_read_timeout_fields = ^{track_cmp_read_timeout_info.kind,
                                        track_cmp_read_timeout_info.acct};

  // The fill queue holds one entry per completion credit, so it never refuses
  // a push; its checker watches that
  logic unused_fifo_flags;
  assign unused_fifo_flags = ^{fill_push_ready, fill_count, fill_full, fill_empty, side_full,
                               side_empty};

endmodule
