// Completion and answer side of one link. An arriving completion writes its
// data into a free row of the completion buffer, looks up its tracker one
// cycle later and is answered one cycle after that: write answers go to the
// scope engine at once, fills queue in arrival order for the crossbar and go
// straight to the output stage when the queues are empty. Timeout
// answers of trackers and of unsent requests take the cycles that completions
// of their class leave free. Error reports leave one per cycle, and one that
// meets another waits a cycle; a third in that cycle is merged.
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
    input logic  [7:0] link_reset_seq,

    // Wire
    input  logic      link_bth_cmp_valid,
    input  link_msg_t link_bth_cmp_msg,
    output logic      bth_link_cmp_credit,

    // Link reset acknowledgement
    output logic        cmp_reset_ack_valid,
    output logic [23:0] cmp_reset_ack_grants,

    // Tracker lookup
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

  // Lookup stage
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

  // Answer stage
  logic                               answer_valid_q;
  action_e                            answer_action_q;
  link_op_e                           answer_op_q;
  logic                               answer_credit_q;
  logic                               answer_has_data_q;
  logic            [     ENTRY_W-1:0] answer_entry_q;
  requester_info_t                    answer_info;
  cmpl_status_e                       answer_status;
  logic                               answer_is_fill;
  logic                               answer_is_ack;
  logic                               answer_frees_entry;
  logic                               answer_returns_credit;

  // Fill queues and output stage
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
  logic                               fill_direct;
  logic                               stage_read;
  logic                               take_side;
  fill_desc_t                         stage_next;
  logic                               stage_next_valid;
  logic            [      LINE_W-1:0] buffer_read_data;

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

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------
  assign arrival_op = link_bth_cmp_msg.op;
  assign arrival_is_completion = arrival_op == MSG_ACK || arrival_op == MSG_DATA
      || arrival_op == MSG_ERR || arrival_op == MSG_POISON;
  assign arrival_has_data = arrival_op == MSG_DATA || arrival_op == MSG_POISON;

  // The acknowledgement of our latest link reset is taken here and goes no
  // further. One with another sequence number is dropped like a completion.
  assign cmp_reset_ack_valid = link_bth_cmp_valid && link_state == LINK_WAIT_ACK
      && arrival_op == MSG_LRST_ACK && link_bth_cmp_msg.data[31:24] == link_reset_seq;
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

  bth_ram_1r1w #(
      .DEPTH(CMP_DEPTH),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk          (clk),
      .read_enable  (stage_read),
      .read_address (stage_next.entry),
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
  end

  // ---------------------------------------------------------------------------
  // Lookup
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      answer_action_q   <= lookup_action;
      answer_op_q       <= lookup_op_q;
      answer_credit_q   <= lookup_credit_q;
      answer_has_data_q <= lookup_has_data_q;
      answer_entry_q    <= lookup_entry_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  assign answer_info = track_cmp_lookup_info;

  // An answer of the wrong kind for its tracker still ends the request, as a
  // link error
  always_comb begin
    unique case (answer_op_q)
      MSG_POISON: answer_status = CMPL_POISON;
      MSG_ERR:    answer_status = CMPL_LINK_ERR;
      MSG_ACK:    answer_status = answer_info.kind == LREQ_WRITE ? CMPL_OK : CMPL_LINK_ERR;
      MSG_DATA:   answer_status = answer_info.kind != LREQ_WRITE ? CMPL_OK : CMPL_LINK_ERR;
      default:    answer_status = CMPL_LINK_ERR;
    endcase
  end

  assign answer_is_fill = answer_valid_q && answer_action_q == ACTION_ANSWER
      && answer_info.kind != LREQ_WRITE;
  assign answer_is_ack = answer_valid_q && answer_action_q == ACTION_ANSWER
      && answer_info.kind == LREQ_WRITE;

  // A fill keeps its buffer row and its credit until it leaves
  assign answer_frees_entry = answer_valid_q && answer_has_data_q && !answer_is_fill;
  assign answer_returns_credit = answer_valid_q && answer_credit_q && !answer_is_fill;

  assign fill_push = answer_is_fill && !fill_direct;
  assign fill_push_desc = '{
          slice: answer_info.slice,
          mshr: answer_info.mshr,
          status: answer_status,
          has_data: answer_has_data_q,
          entry: answer_entry_q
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
  // Side answers go ahead of completion fills, because they run against the
  // timeout bound while a completion fill keeps its buffer row and credit
  // until it leaves. The buffer row of the fill on offer is read every cycle,
  // since the RAM output holds for one cycle only.
  assign stage_accept = stage_valid_q && xbar_link_fill_ready;
  assign stage_load = !stage_valid_q || stage_accept;
  assign take_side = side_pop_valid;
  assign side_pop = stage_load && take_side;
  assign fill_pop = stage_load && fill_pop_valid && !take_side;

  // Queue bypass. A fill that finds both queues empty and the stage free is
  // loaded into the stage in its answer cycle.
  assign fill_direct = answer_is_fill && stage_load && fill_empty && side_empty;

  always_comb begin
    if (!stage_load) begin
      stage_next       = stage_q;
      stage_next_valid = stage_valid_q;
    end else if (take_side) begin
      stage_next       = side_pop_desc;
      stage_next_valid = 1'b1;
    end else if (fill_pop_valid) begin
      stage_next       = fill_pop_desc;
      stage_next_valid = 1'b1;
    end else begin
      stage_next       = fill_push_desc;
      stage_next_valid = answer_is_fill;
    end
  end

  // The bypass reads the row of any answer with data, which keeps the tracker
  // table's output off the buffer's read enable. A row read for nothing is
  // not used.
  assign stage_read = stage_next.has_data && (stage_next_valid || (stage_load && !take_side
      && !fill_pop_valid && answer_valid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q       <= 1'b0;
      stage_from_buffer_q <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q       <= stage_next_valid;
      stage_from_buffer_q <= fill_pop || fill_direct;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage_q <= stage_next;
    end
  end

  assign link_xbar_fill_valid = stage_valid_q;
  assign link_xbar_fill = '{
          slice: stage_q.slice,
          mshr: stage_q.mshr,
          status: stage_q.status,
          data: stage_q.has_data ? buffer_read_data : '0
      };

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
        end else if ((answer_frees_entry && answer_entry_q == ENTRY_W'(entry))
            || (stage_accept && stage_q.has_data && stage_q.entry == ENTRY_W'(entry))) begin
          entry_free_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Up to two credits come back in a cycle and one pulse leaves per cycle.
  // Pulses wait while completions keep a timeout engine from its slot, or
  // timeout fills wait for the fill output, so the socket runs out of credit
  // and leaves them the cycles.
  logic credit_send;

  assign credit_send = credit_total != '0 && !track_cmp_timeout_starved && !side_pop_valid;
  assign credit_total = credit_owed_q + OWED_W'(answer_returns_credit)
      + OWED_W'(stage_accept && stage_from_buffer_q);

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
  // Candidates in order: the completion in the answer stage, a report held
  // from an earlier cycle, the write and read engines, the two discards. The first
  // is sent and the second held, so that a completion report is never lost
  // and two errors in one cycle always give two reports.
  localparam int ERR_SOURCES = 6;

  link_err_t                   answer_err;
  logic                        answer_err_valid;
  link_err_t                   err_candidate      [ERR_SOURCES];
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
    if (answer_valid_q) begin
      unique case (answer_action_q)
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
    end else if (answer_valid_q && answer_action_q == ACTION_BEFORE_ACK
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
  assign unused_fifo_flags = ^{fill_push_ready, fill_count, fill_full, side_full};

endmodule
