// Link request layer of one socket link. It runs the link reset handshake,
// keeps the outbound credit counters, and joins the request side, the
// trackers and the completion side. Host requests wait in a buffer covered by
// the link's host-request grant, and host completions from the inbound unit
// pass straight to the wire under the socket's hcmp credits.
module bth_link
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    // Names the instance in checker messages
    /* verilator lint_off UNUSEDPARAM */
    parameter int LINK_ID = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int NUM_SLICES = BUILD_SLICES,
    parameter int CMP_DEPTH = 16,
    // The host-request buffer fills the 32 rows of its RAM macros
    parameter int HREQ_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic init_done,

    // Slice queue heads, and the stamp that new entries take
    input  logic            xbar_link_lreq_valid[NUM_SLICES],
    input  slice_link_req_t xbar_link_lreq      [NUM_SLICES],
    input  stamp_t          xbar_link_lreq_stamp[NUM_SLICES],
    output logic            link_xbar_lreq_ready[NUM_SLICES],
    output stamp_t          link_xbar_lreq_stamp,

    // Fills
    output logic            link_xbar_fill_valid,
    output link_slice_rsp_t link_xbar_fill,
    input  logic            xbar_link_fill_ready,

    // Write answers
    output logic            link_scope_ack_valid,
    output link_scope_ack_t link_scope_ack,

    // Inbound unit
    output logic      link_inb_hreq_valid,
    output link_msg_t link_inb_hreq,
    input  logic      inb_link_hreq_ready,
    input  logic      inb_link_hcmp_valid,
    input  link_msg_t inb_link_hcmp,
    output logic      link_inb_hcmp_ready,

    // Wire, outbound
    output logic      bth_link_rd_valid,
    output link_msg_t bth_link_rd_msg,
    output logic      bth_link_wr_valid,
    output link_msg_t bth_link_wr_msg,
    output logic      bth_link_hcmp_valid,
    output link_msg_t bth_link_hcmp_msg,
    input  logic      link_bth_rd_credit,
    input  logic      link_bth_wr_credit,
    input  logic      link_bth_hcmp_credit,

    // Wire, inbound
    input  logic      link_bth_cmp_valid,
    input  link_msg_t link_bth_cmp_msg,
    input  logic      link_bth_hreq_valid,
    input  link_msg_t link_bth_hreq_msg,
    output logic      bth_link_cmp_credit,
    output logic      bth_link_hreq_credit,

    // Control
    output logic                         link_ctrl_up,
    output logic                         link_ctrl_err_valid,
    output link_err_t                    link_ctrl_err,
    output logic      [DROP_COUNT_W-1:0] link_ctrl_drop_count
);

  localparam logic [7:0] CMP_GRANT = 8'(CMP_DEPTH);
  localparam logic [7:0] HREQ_GRANT = 8'(HREQ_DEPTH);

  link_state_e                      link_state_q;
  logic            [   QUIET_W-1:0] quiet_count_q;
  logic                             quiet_done;
  logic                             link_running;
  logic                             issue_reset_sent;
  logic                             cmp_reset_ack_valid;
  logic            [          23:0] cmp_reset_ack_grants;

  // Credits
  logic            [  CREDIT_W-1:0] read_credit_q;
  logic            [  CREDIT_W-1:0] write_credit_q;
  logic            [  CREDIT_W-1:0] hcmp_credit_q;
  logic                             issue_rd_valid;
  logic                             issue_wr_valid;
  logic                             issue_read_sent;
  logic                             issue_write_sent;
  logic                             hcmp_sent;

  // Request side to trackers
  logic                             track_issue_tick;
  logic                             issue_track_read_alloc;
  age_t                             issue_track_read_age;
  read_entry_t                      issue_track_read_entry;
  logic                             track_issue_read_free;
  logic            [ TRACKER_W-1:0] track_issue_read_index;
  logic                             issue_track_write_alloc;
  age_t                             issue_track_write_age;
  line_key_t                        issue_track_write_key;
  write_entry_t                     issue_track_write_entry;
  logic                             track_issue_write_free;
  logic            [ TRACKER_W-1:0] track_issue_write_index;
  line_key_t                        issue_track_head_key      [2*NUM_SLICES];
  logic            [  TRACKERS-1:0] track_issue_head_match    [2*NUM_SLICES];
  logic            [  TRACKERS-1:0] track_issue_write_release;
  logic            [  TRACKERS-1:0] track_issue_write_failed;
  logic                             cmp_track_lookup_ack;

  // Answers
  logic                             issue_cmp_discard_valid;
  requester_info_t                  issue_cmp_discard;
  logic                             cmp_issue_discard_ready;
  logic                             issue_cmp_write_discard_valid;
  requester_info_t                  issue_cmp_write_discard;
  logic                             cmp_issue_write_discard_ready;
  stamp_t                           issue_track_discard_elapsed;
  stamp_t                           issue_track_write_discard_elapsed;
  logic                             cmp_track_fetch_valid;
  logic            [LINK_TAG_W-1:0] cmp_track_fetch_tag;
  logic                             cmp_track_lookup_valid;
  logic            [LINK_TAG_W-1:0] cmp_track_lookup_tag;
  logic                             track_cmp_lookup_live;
  logic                             track_cmp_lookup_answered;
  requester_info_t                  track_cmp_lookup_info;
  logic                             cmp_track_read_timeout_ready;
  logic                             track_cmp_read_timeout_valid;
  requester_info_t                  track_cmp_read_timeout_info;
  logic                             track_cmp_write_timeout_valid;
  requester_info_t                  track_cmp_write_timeout_info;
  logic                             track_cmp_timeout_starved;

  // ---------------------------------------------------------------------------
  // Link reset handshake
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state_q <= LINK_INIT;
    end else begin
      unique case (link_state_q)
        LINK_INIT: begin
          if (init_done && quiet_done) begin
            link_state_q <= LINK_SEND_RST;
          end
        end
        LINK_SEND_RST: begin
          if (issue_reset_sent) begin
            link_state_q <= LINK_WAIT_ACK;
          end
        end
        LINK_WAIT_ACK: begin
          if (cmp_reset_ack_valid) begin
            link_state_q <= LINK_RUN;
          end
        end
        default: begin
          link_state_q <= LINK_RUN;
        end
      endcase
    end
  end

  // Quiet period
  // The LRST waits until the answer bound has passed since reset, so an
  // LRST_ACK of an LRST sent before the reset has arrived by then and has
  // been dropped like a completion.
  assign quiet_done = quiet_count_q == QUIET_W'(LRST_ANSWER_BOUND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count_q <= '0;
    end else if (!quiet_done) begin
      quiet_count_q <= quiet_count_q + QUIET_W'(1);
    end
  end

  assign link_running = link_state_q == LINK_RUN;
  assign link_ctrl_up = link_running;

  // ---------------------------------------------------------------------------
  // Outbound credits
  // ---------------------------------------------------------------------------
  // Zero until the reset acknowledgement loads the socket's grants, then up
  // by each returned credit and down by each message sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_credit_q  <= '0;
      write_credit_q <= '0;
      hcmp_credit_q  <= '0;
    end else if (cmp_reset_ack_valid) begin
      read_credit_q  <= cmp_reset_ack_grants[7:0];
      write_credit_q <= cmp_reset_ack_grants[15:8];
      hcmp_credit_q  <= cmp_reset_ack_grants[23:16];
    end else if (link_running) begin
      read_credit_q <= read_credit_q + CREDIT_W'(link_bth_rd_credit) - CREDIT_W'(issue_read_sent);
      write_credit_q <= write_credit_q + CREDIT_W'(link_bth_wr_credit)
          - CREDIT_W'(issue_write_sent);
      hcmp_credit_q <= hcmp_credit_q + CREDIT_W'(link_bth_hcmp_credit) - CREDIT_W'(hcmp_sent);
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  bth_link_issue #(
      .NUM_SLICES(NUM_SLICES)
  ) u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .link_running             (link_running),
      .link_reset_due           (link_state_q == LINK_SEND_RST),
      .link_reset_grants        ({HREQ_GRANT, CMP_GRANT}),
      .issue_reset_sent         (issue_reset_sent),
      .read_credit_available    (read_credit_q != '0),
      .write_credit_available   (write_credit_q != '0),
      .issue_read_sent          (issue_read_sent),
      .issue_write_sent         (issue_write_sent),
      .xbar_link_lreq_valid     (xbar_link_lreq_valid),
      .xbar_link_lreq           (xbar_link_lreq),
      .xbar_link_lreq_stamp     (xbar_link_lreq_stamp),
      .link_xbar_lreq_ready     (link_xbar_lreq_ready),
      .link_xbar_lreq_stamp     (link_xbar_lreq_stamp),
      .track_issue_tick         (track_issue_tick),
      .issue_track_read_alloc   (issue_track_read_alloc),
      .issue_track_read_age     (issue_track_read_age),
      .issue_track_read_entry   (issue_track_read_entry),
      .track_issue_read_free    (track_issue_read_free),
      .track_issue_read_index   (track_issue_read_index),
      .issue_track_write_alloc  (issue_track_write_alloc),
      .issue_track_write_age    (issue_track_write_age),
      .issue_track_write_key    (issue_track_write_key),
      .issue_track_write_entry  (issue_track_write_entry),
      .track_issue_write_free   (track_issue_write_free),
      .track_issue_write_index  (track_issue_write_index),
      .issue_track_head_key     (issue_track_head_key),
      .track_issue_head_match   (track_issue_head_match),
      .track_issue_write_release(track_issue_write_release),
      .track_issue_write_failed (track_issue_write_failed),
      .issue_cmp_discard_valid  (issue_cmp_discard_valid),
      .issue_cmp_discard        (issue_cmp_discard),
      .cmp_issue_discard_ready  (cmp_issue_discard_ready),
      .issue_cmp_write_discard_valid(issue_cmp_write_discard_valid),
      .issue_cmp_write_discard      (issue_cmp_write_discard),
      .cmp_issue_write_discard_ready(cmp_issue_write_discard_ready),
      .issue_track_discard_elapsed      (issue_track_discard_elapsed),
      .issue_track_write_discard_elapsed(issue_track_write_discard_elapsed),
      .bth_link_rd_valid        (issue_rd_valid),
      .bth_link_rd_msg          (bth_link_rd_msg),
      .bth_link_wr_valid        (issue_wr_valid),
      .bth_link_wr_msg          (bth_link_wr_msg)
  );

  bth_link_track #(
      .NUM_SLICES(2 * NUM_SLICES)
  ) u_track (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_timeout              (cfg.timeout),
      .track_issue_tick         (track_issue_tick),
      .issue_track_read_alloc   (issue_track_read_alloc),
      .issue_track_read_age     (issue_track_read_age),
      .issue_track_read_entry   (issue_track_read_entry),
      .track_issue_read_free    (track_issue_read_free),
      .track_issue_read_index   (track_issue_read_index),
      .issue_track_write_alloc  (issue_track_write_alloc),
      .issue_track_write_age    (issue_track_write_age),
      .issue_track_write_key    (issue_track_write_key),
      .issue_track_write_entry  (issue_track_write_entry),
      .track_issue_write_free   (track_issue_write_free),
      .track_issue_write_index  (track_issue_write_index),
      .issue_track_head_key     (issue_track_head_key),
      .track_issue_head_match   (track_issue_head_match),
      .track_issue_write_release(track_issue_write_release),
      .track_issue_write_failed (track_issue_write_failed),
      .cmp_track_fetch_valid    (cmp_track_fetch_valid),
      .cmp_track_fetch_tag      (cmp_track_fetch_tag),
      .cmp_track_lookup_valid   (cmp_track_lookup_valid),
      .cmp_track_lookup_tag     (cmp_track_lookup_tag),
      .cmp_track_lookup_ack     (cmp_track_lookup_ack),
      .track_cmp_lookup_live    (track_cmp_lookup_live),
      .track_cmp_lookup_answered(track_cmp_lookup_answered),
      .track_cmp_lookup_info    (track_cmp_lookup_info),
      .issue_track_discard_valid        (issue_cmp_discard_valid),
      .issue_track_discard_elapsed      (issue_track_discard_elapsed),
      .issue_track_write_discard_valid  (issue_cmp_write_discard_valid),
      .issue_track_write_discard_elapsed(issue_track_write_discard_elapsed),
      .cmp_track_read_timeout_ready (cmp_track_read_timeout_ready),
      .track_cmp_read_timeout_valid (track_cmp_read_timeout_valid),
      .track_cmp_read_timeout_info  (track_cmp_read_timeout_info),
      .track_cmp_write_timeout_valid(track_cmp_write_timeout_valid),
      .track_cmp_write_timeout_info (track_cmp_write_timeout_info),
      .track_cmp_timeout_starved    (track_cmp_timeout_starved)
  );

  bth_link_cmp #(
      .CMP_DEPTH(CMP_DEPTH)
  ) u_cmp (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .link_state               (link_state_q),
      .link_bth_cmp_valid       (link_bth_cmp_valid),
      .link_bth_cmp_msg         (link_bth_cmp_msg),
      .bth_link_cmp_credit      (bth_link_cmp_credit),
      .cmp_reset_ack_valid      (cmp_reset_ack_valid),
      .cmp_reset_ack_grants     (cmp_reset_ack_grants),
      .cmp_track_fetch_valid    (cmp_track_fetch_valid),
      .cmp_track_fetch_tag      (cmp_track_fetch_tag),
      .cmp_track_lookup_valid   (cmp_track_lookup_valid),
      .cmp_track_lookup_tag     (cmp_track_lookup_tag),
      .cmp_track_lookup_ack     (cmp_track_lookup_ack),
      .track_cmp_lookup_live    (track_cmp_lookup_live),
      .track_cmp_lookup_answered(track_cmp_lookup_answered),
      .track_cmp_lookup_info    (track_cmp_lookup_info),
      .cmp_track_read_timeout_ready (cmp_track_read_timeout_ready),
      .track_cmp_read_timeout_valid (track_cmp_read_timeout_valid),
      .track_cmp_read_timeout_info  (track_cmp_read_timeout_info),
      .track_cmp_write_timeout_valid(track_cmp_write_timeout_valid),
      .track_cmp_write_timeout_info (track_cmp_write_timeout_info),
      .track_cmp_timeout_starved    (track_cmp_timeout_starved),
      .issue_cmp_discard_valid  (issue_cmp_discard_valid),
      .issue_cmp_discard        (issue_cmp_discard),
      .cmp_issue_discard_ready  (cmp_issue_discard_ready),
      .issue_cmp_write_discard_valid(issue_cmp_write_discard_valid),
      .issue_cmp_write_discard      (issue_cmp_write_discard),
      .cmp_issue_write_discard_ready(cmp_issue_write_discard_ready),
      .link_xbar_fill_valid     (link_xbar_fill_valid),
      .link_xbar_fill           (link_xbar_fill),
      .xbar_link_fill_ready     (xbar_link_fill_ready),
      .link_scope_ack_valid     (link_scope_ack_valid),
      .link_scope_ack           (link_scope_ack),
      .link_ctrl_err_valid      (link_ctrl_err_valid),
      .link_ctrl_err            (link_ctrl_err),
      .link_ctrl_drop_count     (link_ctrl_drop_count)
  );

  // ---------------------------------------------------------------------------
  // Host channels
  // ---------------------------------------------------------------------------
  logic hreq_push_ready;
  logic hreq_pop;

  bth_ram_queue #(
      .WIDTH        ($bits(link_msg_t)),
      .DEPTH        (HREQ_DEPTH),
      .FLOP_MAX_BITS(0)
  ) u_hreq_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(link_bth_hreq_valid && link_running),
      .push_ready(hreq_push_ready),
      .push_data (link_bth_hreq_msg),
      .pop_valid (link_inb_hreq_valid),
      .pop_ready (inb_link_hreq_ready),
      .pop_data  (link_inb_hreq)
  );

  assign hreq_pop = link_inb_hreq_valid && inb_link_hreq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bth_link_hreq_credit <= 1'b0;
    end else begin
      bth_link_hreq_credit <= hreq_pop;
    end
  end

  assign link_inb_hcmp_ready = link_running && hcmp_credit_q != '0;
  assign hcmp_sent = inb_link_hcmp_valid && link_inb_hcmp_ready;
  assign bth_link_hcmp_msg = inb_link_hcmp;

  // Outbound valids
  // A falling rst_n drops them at once, through one gate, because the clears
  // reach the messages through the whole grant and can leave them unsettled
  // at the next edge. The socket takes a message only with its valid.
  assign bth_link_rd_valid = issue_rd_valid && rst_n;
  assign bth_link_wr_valid = issue_wr_valid && rst_n;
  assign bth_link_hcmp_valid = hcmp_sent && rst_n;

  // The buffer holds every message the grant allows. A socket that sends past
  // its credits loses the extra messages.
  logic unused_hreq_push_ready;
  assign unused_hreq_push_ready = hreq_push_ready;

  logic unused_cfg;
  assign unused_cfg = ^{cfg.scrub_share, cfg.host_base, cfg.host_limit, cfg.map_split, cfg.ilv_bit, cfg.split_page};

endmodule
