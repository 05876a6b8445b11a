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
    input logic                       bth_link_cmp_credit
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
