// Link reset handshake and outbound credit rules of one link
module bth_link_chk
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int LINK_ID   = 0,
    parameter int CMP_DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input link_state_e                link_state_q,
    input logic                       init_done,
    input logic        [CREDIT_W-1:0] read_credit_q,
    input logic        [CREDIT_W-1:0] write_credit_q,
    input logic        [CREDIT_W-1:0] hcmp_credit_q,
    input logic                       issue_read_sent,
    input logic                       issue_write_sent,
    input logic                       hcmp_sent,
    input logic                       link_bth_rd_credit,
    input logic                       link_bth_wr_credit,
    input logic                       link_bth_hcmp_credit,
    input logic                       cmp_reset_ack_valid,
    // Only the opcode, tag and grant fields of the messages are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       bth_link_rd_valid,
    input link_msg_t                  bth_link_rd_msg,
    input logic                       bth_link_wr_valid,
    input link_msg_t                  bth_link_wr_msg,
    input logic                       link_bth_cmp_valid,
    input link_msg_t                  link_bth_cmp_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       bth_link_cmp_credit,

    // Timeout answers, for their bound
    input logic          [  TIMEOUT_W-1:0] cfg_timeout,
    input logic                            tick,
    input stamp_t                          stamp,
    input logic                            read_alloc,
    input logic          [  TRACKER_W-1:0] read_alloc_index,
    input age_t                            read_alloc_age,
    input logic                            write_alloc,
    input logic          [  TRACKER_W-1:0] write_alloc_index,
    input age_t                            write_alloc_age,
    input logic                            read_engine_go,
    input logic          [  TRACKER_W-1:0] read_engine_index,
    input logic                            write_engine_go,
    input logic          [  TRACKER_W-1:0] write_engine_index,
    input logic                            write_engine_atomic,
    input logic                            discard_fire,
    input stamp_t                          discard_elapsed,
    input logic                            write_discard_fire,
    input stamp_t                          write_discard_elapsed,
    input logic                            side_push,
    input logic                            link_xbar_fill_valid,
    input logic                            xbar_link_fill_ready,
    input cmpl_status_e                    link_xbar_fill_status
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  // Handshake order
  a_reset_waits_for_init :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_INIT && !init_done |=> link_state_q == LINK_INIT)
  else $error("link %0d: link reset started before the init walk ended", LINK_ID);

  a_reset_message :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_SEND_RST |-> bth_link_rd_valid && bth_link_rd_msg.op == MSG_LRST
      && bth_link_rd_msg.data[7:0] == 8'(CMP_DEPTH))
  else $error("link %0d: link reset message missing or with a wrong grant", LINK_ID);

  a_reset_sent_once :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_link_rd_valid && bth_link_rd_msg.op == MSG_LRST |-> link_state_q == LINK_SEND_RST)
  else $error("link %0d: link reset message outside its handshake", LINK_ID);

  a_no_request_before_ack :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q != LINK_RUN |-> !bth_link_wr_valid
      && !(bth_link_rd_valid && bth_link_rd_msg.op != MSG_LRST))
  else $error("link %0d: request sent before the reset acknowledgement", LINK_ID);

  // The LRST waits out the answer bound after reset
  logic [QUIET_W-1:0] since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != QUIET_W'(LRST_ANSWER_BOUND)) begin
      since_reset_q <= since_reset_q + QUIET_W'(1);
    end
  end

  a_reset_after_quiet :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_link_rd_valid && bth_link_rd_msg.op == MSG_LRST
      |-> since_reset_q == QUIET_W'(LRST_ANSWER_BOUND))
  else $error("link %0d: link reset message sent inside the answer bound after reset", LINK_ID);

  a_ack_only_when_waiting :
  assert property (@(posedge clk) disable iff (checks_off)
      cmp_reset_ack_valid |-> link_state_q == LINK_WAIT_ACK)
  else $error("link %0d: reset acknowledgement taken outside the handshake", LINK_ID);

  a_no_credit_before_run :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q != LINK_RUN |-> read_credit_q == '0 && write_credit_q == '0
      && hcmp_credit_q == '0)
  else $error("link %0d: outbound credit held before the reset acknowledgement", LINK_ID);

  a_no_cmp_credit_before_run :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      link_state_q
  ) != LINK_RUN && link_state_q != LINK_RUN |-> !bth_link_cmp_credit)
  else $error("link %0d: completion credit returned before the link ran", LINK_ID);

  // Outbound credits never go below zero or wrap
  a_read_credit_held :
  assert property (@(posedge clk) disable iff (checks_off) issue_read_sent |-> read_credit_q != '0)
  else $error("link %0d: read sent without a credit", LINK_ID);

  a_write_credit_held :
  assert property (@(posedge clk) disable iff (checks_off) issue_write_sent |-> write_credit_q != '0)
  else $error("link %0d: write sent without a credit", LINK_ID);

  a_hcmp_credit_held :
  assert property (@(posedge clk) disable iff (checks_off) hcmp_sent |-> hcmp_credit_q != '0)
  else $error("link %0d: host completion sent without a credit", LINK_ID);

  a_read_credit_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_RUN && link_bth_rd_credit && !issue_read_sent |-> read_credit_q != '1)
  else $error("link %0d: read credit counter overflow", LINK_ID);

  a_write_credit_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_RUN && link_bth_wr_credit && !issue_write_sent |-> write_credit_q != '1)
  else $error("link %0d: write credit counter overflow", LINK_ID);

  a_hcmp_credit_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_RUN && link_bth_hcmp_credit && !hcmp_sent |-> hcmp_credit_q != '1)
  else $error("link %0d: host completion credit counter overflow", LINK_ID);

  // Wire messages
  a_rd_channel_ops :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_link_rd_valid |-> bth_link_rd_msg.op inside {MSG_RD, MSG_LRST})
  else $error("link %0d: wrong message on the rd channel", LINK_ID);

  a_wr_channel_ops :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_link_wr_valid |-> bth_link_wr_msg.op inside {MSG_WR, MSG_ATOM}
      && bth_link_wr_msg.tag[LINK_TAG_W-1])
  else $error("link %0d: wrong message on the wr channel", LINK_ID);

  a_read_tag_class :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_link_rd_valid && bth_link_rd_msg.op == MSG_RD |-> !bth_link_rd_msg.tag[LINK_TAG_W-1])
  else $error("link %0d: read sent with a write tag", LINK_ID);

  // Completion credits held by the socket: the grant, less each message
  // that takes one, plus each credit returned. It never goes below zero,
  // which would be the socket overrunning the buffer, nor above the grant.
  logic [CREDIT_W:0] socket_credit_q;
  logic              message_takes_credit;

  assign message_takes_credit = link_bth_cmp_valid && link_state_q == LINK_RUN
      && link_bth_cmp_msg.op != MSG_LRST_ACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      socket_credit_q <= '0;
    end else if (cmp_reset_ack_valid) begin
      socket_credit_q <= (CREDIT_W + 1)'(CMP_DEPTH);
    end else if (link_state_q == LINK_RUN) begin
      socket_credit_q <= socket_credit_q + (CREDIT_W + 1)'(bth_link_cmp_credit)
          - (CREDIT_W + 1)'(message_takes_credit);
    end
  end

  a_socket_within_credit :
  assert property (@(posedge clk) disable iff (checks_off)
      message_takes_credit |-> socket_credit_q != '0)
  else $error("link %0d: completion arrived without a credit", LINK_ID);

  a_credit_not_over_returned :
  assert property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_RUN |-> socket_credit_q <= (CREDIT_W + 1)'(CMP_DEPTH))
  else $error("link %0d: more completion credits returned than taken", LINK_ID);

  // Timeout answer bound. Every timeout answer leaves the link within
  // 1.25 T + 16 cycles of its request's entry. The link sees only the tick
  // count a request entered under, so each request is taken to have entered
  // in the last cycle of that tick; an overrun shorter than one tick can
  // pass. Requests that entered before the last change of TIMEOUT are not
  // checked. Write answers leave two cycles after their engine goes and one
  // after their discard; timeout fills leave in the order of the side queue.
  localparam int CYCLE_W = 32;
  localparam int STAMPS = 2 ** STAMP_W;
  localparam int SHADOW_DEPTH = 8;
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);

  typedef struct packed {
    logic               watched;
    logic [CYCLE_W-1:0] deadline;
  } due_t;

  logic   [  CYCLE_W-1:0] now_q;
  logic   [  CYCLE_W-1:0] tick_cycle_q      [STAMPS];
  logic   [  CYCLE_W-1:0] retimed_q;
  logic   [TIMEOUT_W-1:0] timeout_seen_q;
  logic   [  CYCLE_W-1:0] bound_cycles;
  stamp_t                 read_stamp_q      [TRACKERS];
  stamp_t                 write_stamp_q     [TRACKERS];
  due_t                   engine_fill_due_q;
  logic                   engine_fill_q;
  due_t                   side_due;
  due_t                   shadow_q          [SHADOW_DEPTH];
  logic   [ SHADOW_W-1:0] shadow_head_q;
  logic   [   SHADOW_W:0] shadow_count_q;
  logic                   timeout_fill_left;
  due_t                   read_due;
  due_t                   write_due;
  due_t                   discard_due;
  due_t                   write_discard_due;

  assign bound_cycles = CYCLE_W'((5 * ((cfg_timeout < TIMEOUT_W'(TIMEOUT_MIN))
      ? TIMEOUT_MIN : int'(cfg_timeout))) / 4 + 16);

  function automatic due_t due(stamp_t entry_stamp);
    due_t                 result;
    logic [CYCLE_W-1:0] latest_entry;
    latest_entry = (stamp == entry_stamp) ? now_q
        : tick_cycle_q[entry_stamp + stamp_t'(1)] - CYCLE_W'(1);
    result.deadline = latest_entry + bound_cycles;
    result.watched  = tick_cycle_q[entry_stamp] > retimed_q;
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q          <= '0;
      retimed_q      <= '0;
      timeout_seen_q <= cfg_timeout;
      for (int entry = 0; entry < STAMPS; entry++) begin
        tick_cycle_q[entry] <= '0;
      end
    end else begin
      now_q          <= now_q + CYCLE_W'(1);
      timeout_seen_q <= cfg_timeout;
      if (cfg_timeout != timeout_seen_q) begin
        retimed_q <= now_q;
      end
      if (tick) begin
        tick_cycle_q[stamp+stamp_t'(1)] <= now_q + CYCLE_W'(1);
      end
    end
  end

  // The stamp of a tracker is the tick count its age was counted from
  always_ff @(posedge clk) begin
    if (read_alloc) begin
      read_stamp_q[read_alloc_index] <= stamp + stamp_t'(tick) - stamp_t'(read_alloc_age);
    end
    if (write_alloc) begin
      write_stamp_q[write_alloc_index] <= stamp + stamp_t'(tick) - stamp_t'(write_alloc_age);
    end
  end

  assign read_due = due(read_stamp_q[read_engine_index]);
  assign write_due = due(write_stamp_q[write_engine_index]);
  assign discard_due = due(stamp - discard_elapsed);
  assign write_discard_due = due(stamp - write_discard_elapsed);

  a_write_timeout_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      write_engine_go && !write_engine_atomic && write_due.watched
      |-> now_q + CYCLE_W'(2) <= write_due.deadline)
  else $error("link %0d: write tracker %0d timeout answer leaves %0d cycles past its bound", LINK_ID,
              write_engine_index, now_q + CYCLE_W'(2) - write_due.deadline);

  a_write_discard_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      write_discard_fire && write_discard_due.watched
      |-> now_q + CYCLE_W'(1) <= write_discard_due.deadline)
  else $error("link %0d: unsent write timeout answer leaves %0d cycles past its bound", LINK_ID,
              now_q + CYCLE_W'(1) - write_discard_due.deadline);

  // Fill answers queue in the side queue, so their deadlines follow them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_fill_q <= 1'b0;
    end else begin
      engine_fill_q <= read_engine_go || (write_engine_go && write_engine_atomic);
    end
  end

  always_ff @(posedge clk) begin
    engine_fill_due_q <= read_engine_go ? read_due : write_due;
  end

  assign side_due = engine_fill_q ? engine_fill_due_q : discard_due;
  assign timeout_fill_left = link_xbar_fill_valid && xbar_link_fill_ready
      && link_xbar_fill_status == CMPL_TIMEOUT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (side_push) begin
        shadow_q[shadow_head_q+SHADOW_W'(shadow_count_q)] <= side_due;
      end
      if (timeout_fill_left) begin
        shadow_head_q <= shadow_head_q + SHADOW_W'(1);
      end
      shadow_count_q <= shadow_count_q + (SHADOW_W + 1)'(side_push)
          - (SHADOW_W + 1)'(timeout_fill_left);
    end
  end

  a_side_push_source :
  assert property (@(posedge clk) disable iff (checks_off)
      side_push |-> engine_fill_q != discard_fire)
  else $error("link %0d: side queue push from no timeout engine or discard, or from both", LINK_ID);

  a_timeout_fill_known :
  assert property (@(posedge clk) disable iff (checks_off)
      timeout_fill_left |-> shadow_count_q != '0)
  else $error("link %0d: timeout fill that no timeout engine or discard gave", LINK_ID);

  a_timeout_fill_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      timeout_fill_left && shadow_count_q != '0 && shadow_q[shadow_head_q].watched
      |-> now_q <= shadow_q[shadow_head_q].deadline)
  else $error("link %0d: timeout fill leaves %0d cycles past its bound", LINK_ID,
              now_q - shadow_q[shadow_head_q].deadline);

  // Link state encoding
  a_state_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(link_state_q))
  else $error("link %0d: link state unknown", LINK_ID);


  // Cover points, link reset, credits and answers
  c_answer_before_reset_ack :
  cover property (@(posedge clk) disable iff (checks_off)
      link_bth_cmp_valid && link_state_q != LINK_RUN);
  c_read_credits_out :
  cover property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_RUN && read_credit_q == '0);
  c_write_credits_out :
  cover property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_RUN && write_credit_q == '0);
  c_hcmp_credits_out :
  cover property (@(posedge clk) disable iff (checks_off)
      link_state_q == LINK_RUN && hcmp_credit_q == '0);
  c_poisoned_write :
  cover property (@(posedge clk) disable iff (checks_off)
      bth_link_wr_valid && bth_link_wr_msg.poison);
  c_poison_answer :
  cover property (@(posedge clk) disable iff (checks_off)
      link_bth_cmp_valid && link_bth_cmp_msg.op == MSG_POISON);
  c_error_answer :
  cover property (@(posedge clk) disable iff (checks_off)
      link_bth_cmp_valid && link_bth_cmp_msg.op == MSG_ERR);

endmodule
