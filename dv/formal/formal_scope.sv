// bth_scope at two contexts, one slice and one link, against a model of the
// outstanding writes of each counter epoch
module formal_scope
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    localparam int NUM_CTX = 2,
    localparam int COUNTERS = NUM_CTX + 1,
    localparam int SHARED = NUM_CTX,
    localparam int TAG_FREE_W = 3,
    localparam int OUT_MAX = 2,
    localparam int EMPTY_BOUND = 24,
    localparam int AGE_W = 5,
    localparam int OPS_W = 5,
    localparam int OPS_LIMIT = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input cfg_t                  cfg,
    input logic                  sop_valid,
    input scope_e                sop_scope,
    input scope_op_e             sop_op,
    input logic                  sop_all,
    input ctx_t                  sop_ctx,
    input logic [TAG_FREE_W-1:0] sop_tag,
    input logic                  cmpl_ready,
    input logic                  ctrl_cmpl_ready,
    input logic                  inv_ready,
    input logic                  inc_valid,
    input acct_inc_t             inc,
    input logic                  pass_done,
    input slice_scope_t          stat,
    input logic                  ack_valid,
    input link_scope_ack_t       ack,
    input logic                  pick_first,
    input logic                  pick_second,
    input logic                  pick_empty
);

  typedef enum logic [1:0] {
    OP_AHEAD,
    OP_INSIDE,
    OP_GONE
  } op_state_e;

  logic            started_q = 1'b0;
  logic            checks_on;
  scope_op_t       sop;
  logic            sop_ready;
  logic            cmpl_valid;
  cmpl_t           cmpl;
  logic            ctrl_cmd_ready;
  logic            ctrl_cmpl_valid;
  cmpl_t           ctrl_cmpl;
  scope_slice_t    ctl;
  logic            slice_inv_valid   [1];
  inv_op_t         slice_inv         [1];
  logic            slice_inv_ready   [1];
  logic            slice_inc_valid   [1];
  acct_inc_t       slice_inc         [1];
  logic            slice_pass_done   [1];
  slice_scope_t    slice_stat        [1];
  logic            link_ack_valid    [1];
  link_scope_ack_t link_ack          [1];

  logic            accept;
  logic            cmpl_fire;
  logic            tracked_kind;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  always_comb begin
    sop = '0;
    sop.op = sop_op;
    sop.all = sop_all;
    sop.ctx = sop_ctx;
    sop.scope = sop_scope;
    sop.tag = CMD_TAG_W'(sop_tag);
    slice_inv_ready[0] = inv_ready;
    slice_inc_valid[0] = inc_valid;
    slice_inc[0] = inc;
    slice_pass_done[0] = pass_done;
    slice_stat[0] = stat;
    link_ack_valid[0] = ack_valid;
    link_ack[0] = ack;
  end

  bth_scope #(
      .NUM_SLICES(1),
      .NUM_LINKS (1),
      .NUM_CTX   (NUM_CTX)
  ) u_scope (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .sop_bth_valid        (sop_valid),
      .sop_bth_op           (sop),
      .bth_sop_ready        (sop_ready),
      .bth_sop_cmpl_valid   (cmpl_valid),
      .bth_sop_cmpl         (cmpl),
      .sop_bth_cmpl_ready   (cmpl_ready),
      .ctrl_scope_cmd_valid (1'b0),
      .ctrl_scope_cmd       ('0),
      .scope_ctrl_cmd_ready (ctrl_cmd_ready),
      .scope_ctrl_cmpl_valid(ctrl_cmpl_valid),
      .scope_ctrl_cmpl      (ctrl_cmpl),
      .ctrl_scope_cmpl_ready(ctrl_cmpl_ready),
      .scope_slice_ctl      (ctl),
      .scope_slice_inv_valid(slice_inv_valid),
      .scope_slice_inv      (slice_inv),
      .slice_scope_inv_ready(slice_inv_ready),
      .slice_scope_inc_valid(slice_inc_valid),
      .slice_scope_inc      (slice_inc),
      .slice_scope_pass_done(slice_pass_done),
      .slice_scope_stat     (slice_stat),
      .link_scope_ack_valid (link_ack_valid),
      .link_scope_ack       (link_ack)
  );

  assign accept = sop_valid && sop_ready;
  assign cmpl_fire = cmpl_valid && cmpl_ready;

  // ---------------------------------------------------------------------------
  // Epochs of each counter as broadcast to the slices
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0]                       epoch_now;
  logic [COUNTERS-1:0]                       epoch_last_q;
  logic [COUNTERS-1:0][FLIP_SETTLE-1:1]      epoch_history_q;
  logic [COUNTERS-1:0][1:0]                  number_q;
  logic [COUNTERS-1:0][1:0]                  number_now;
  logic [COUNTERS-1:0]                       flipped;

  assign epoch_now = {ctl.epoch_shared, ctl.epoch[NUM_CTX-1:0]};

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      flipped[k] = epoch_now[k] != epoch_last_q[k];
      number_now[k] = number_q[k] + 2'(flipped[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_last_q <= '0;
      epoch_history_q <= '0;
      number_q <= '0;
    end else begin
      epoch_last_q <= epoch_now;
      number_q <= number_now;
      for (int k = 0; k < COUNTERS; k++) begin
        epoch_history_q[k][1] <= epoch_now[k];
        for (int d = 2; d < FLIP_SETTLE; d++) begin
          epoch_history_q[k][d] <= epoch_history_q[k][d-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding writes per counter and epoch number
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0][3:0][1:0] out_q;
  logic [         1:0]          out_total        [COUNTERS];
  int unsigned                  inc_counter;
  int unsigned                  ack_counter;
  logic [         1:0]          inc_number;
  logic [         1:0]          ack_number;
  logic                         inc_stamp_recent;

  function automatic int unsigned counter_of(acct_t acct);
    return acct.shared ? SHARED : 32'(acct.ctx);
  endfunction

  assign inc_counter = counter_of(inc.acct);
  assign ack_counter = counter_of(ack.acct);
  assign inc_number = number_now[inc_counter] - 2'(inc.acct.epoch != epoch_now[inc_counter]);
  assign ack_number = number_now[ack_counter] - 2'(ack.acct.epoch != epoch_now[ack_counter]);

  always_comb begin
    inc_stamp_recent = inc.acct.epoch == epoch_now[inc_counter];
    for (int d = 1; d < FLIP_SETTLE; d++) begin
      inc_stamp_recent = inc_stamp_recent || inc.acct.epoch == epoch_history_q[inc_counter][d];
    end
    for (int k = 0; k < COUNTERS; k++) begin
      out_total[k] = out_q[k][0] + out_q[k][1] + out_q[k][2] + out_q[k][3];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        for (int n = 0; n < 4; n++) begin
          logic up;
          logic down;
          up = inc_valid && inc_counter == k && inc_number == 2'(n);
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

  // ---------------------------------------------------------------------------
  // Slice and link
  // ---------------------------------------------------------------------------
  // A write is stamped with an epoch that its counter showed within the
  // settle time, and is acknowledged once. A pass reports done once, after
  // its start. Slices finish their init once and for all.
  logic pass_running_q;
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_running_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      pass_running_q <= (pass_running_q && !pass_done) || ctl.pass_start;
      init_done_q <= stat.init_done;
    end
  end

  always_comb begin
    if (checks_on) begin
      if (inc_valid) begin
        assume (inc.acct.shared ? inc.acct.ctx == '0 : inc.acct.ctx < ctx_t'(NUM_CTX));
        assume (inc_stamp_recent);
        assume (out_total[inc_counter] < 2'(OUT_MAX));
      end
      if (ack_valid) begin
        assume (ack.acct.shared ? ack.acct.ctx == '0 : ack.acct.ctx < ctx_t'(NUM_CTX));
        assume (out_q[ack_counter][ack_number] != '0);
      end
      if (pass_done) begin
        assume (pass_running_q);
      end
      if (init_done_q) begin
        assume (stat.init_done);
      end
      if (sop_valid) begin
        assume (sop_op != SOP_INV_RANGE);
        assume (sop_scope == SCOPE_DEV || sop_scope == SCOPE_SYS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked releases
  // ---------------------------------------------------------------------------
  // Two system-scope releases of one context, the second accepted after the
  // first, and a third release accepted while the engine is empty. Each tag
  // is used by no other operation once its release is accepted.
  op_state_e                 first_state_q;
  op_state_e                 second_state_q;
  op_state_e                 empty_state_q;
  logic [TAG_FREE_W-1:0]     first_tag_q;
  logic [TAG_FREE_W-1:0]     second_tag_q;
  logic [TAG_FREE_W-1:0]     empty_tag_q;
  logic                      first_ctx_q;
  logic                      empty_ctx_q;
  logic [           1:0]     reference_q      [2];
  logic [           1:0]     flips_q          [2];
  logic                      pass_joined_q;
  logic                      pass_owned_q;
  logic [     AGE_W-1:0]     empty_age_q;
  logic [     OPS_W-1:0]     ops_q;
  logic [(1<<TAG_FREE_W)-1:0][OPS_W-1:0] tag_ops_q;
  logic                      first_pick;
  logic                      second_pick;
  logic                      empty_pick;
  logic                      first_done;
  logic                      second_done;
  logic                      empty_done;
  logic                      clean_q;
  logic                      clean_now;
  int unsigned               first_counter    [2];

  assign tracked_kind = sop_scope == SCOPE_SYS && (sop_op == SOP_REL || sop_op == SOP_REL_ACQ)
      && !sop_all && sop_ctx < ctx_t'(NUM_CTX);
  assign first_pick = accept && pick_first && tracked_kind && first_state_q == OP_AHEAD
      && tag_ops_q[sop_tag] == '0;
  assign second_pick = accept && pick_second && tracked_kind && first_state_q == OP_INSIDE
      && second_state_q == OP_AHEAD && sop_ctx[0] == first_ctx_q && tag_ops_q[sop_tag] == '0;
  assign empty_pick = accept && pick_empty && tracked_kind && sop_op == SOP_REL
      && empty_state_q == OP_AHEAD && ops_q == '0
      && out_total[sop_ctx[0]] == '0 && out_total[SHARED] == '0
      && clean_q && stat.ctx_clean[sop_ctx[0]] && stat.shared_clean;
  assign first_done = first_state_q == OP_INSIDE && cmpl_fire && cmpl.tag == CMD_TAG_W'(first_tag_q);
  assign second_done = second_state_q == OP_INSIDE && cmpl_fire
      && cmpl.tag == CMD_TAG_W'(second_tag_q);
  assign empty_done = empty_state_q == OP_INSIDE && cmpl_fire && cmpl.tag == CMD_TAG_W'(empty_tag_q);
  assign first_counter[0] = 32'(first_ctx_q);
  assign first_counter[1] = SHARED;

  // Both clean flags of the context and the shared lines, in the cycle before
  assign clean_now = stat.ctx_clean[0] && stat.ctx_clean[1] && stat.shared_clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_q <= 1'b0;
    end else begin
      clean_q <= clean_now;
    end
  end

  // Operations accepted and not completed, in all and by tag

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_q <= '0;
      tag_ops_q <= '0;
    end else begin
      if (accept != cmpl_fire) begin
        ops_q <= accept ? ops_q + OPS_W'(1) : ops_q - OPS_W'(1);
      end
      for (int t = 0; t < (1 << TAG_FREE_W); t++) begin
        logic up;
        logic down;
        up = accept && sop_tag == TAG_FREE_W'(t);
        down = cmpl_fire && cmpl.tag == CMD_TAG_W'(t);
        if (up && !down) begin
          tag_ops_q[t] <= tag_ops_q[t] + OPS_W'(1);
        end else if (down && !up) begin
          tag_ops_q[t] <= tag_ops_q[t] - OPS_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_state_q <= OP_AHEAD;
      second_state_q <= OP_AHEAD;
      empty_state_q <= OP_AHEAD;
      first_tag_q <= '0;
      second_tag_q <= '0;
      empty_tag_q <= '0;
      first_ctx_q <= 1'b0;
      empty_ctx_q <= 1'b0;
      empty_age_q <= '0;
    end else begin
      if (first_pick) begin
        first_state_q <= OP_INSIDE;
        first_tag_q <= sop_tag;
        first_ctx_q <= sop_ctx[0];
      end else if (first_done) begin
        first_state_q <= OP_GONE;
      end
      if (second_pick) begin
        second_state_q <= OP_INSIDE;
        second_tag_q <= sop_tag;
      end else if (second_done) begin
        second_state_q <= OP_GONE;
      end
      if (empty_pick) begin
        empty_state_q <= OP_INSIDE;
        empty_tag_q <= sop_tag;
        empty_ctx_q <= sop_ctx[0];
        empty_age_q <= AGE_W'(1);
      end else if (empty_done) begin
        empty_state_q <= OP_GONE;
      end else if (empty_state_q == OP_INSIDE && empty_age_q <= AGE_W'(EMPTY_BOUND)) begin
        empty_age_q <= empty_age_q + AGE_W'(1);
      end
    end
  end

  // Epoch numbers of the first release's counters at its reference point:
  // its acceptance, or the end of the first pass of its context that starts
  // after it, and the flips since
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_joined_q <= 1'b0;
      pass_owned_q <= 1'b0;
      for (int j = 0; j < 2; j++) begin
        reference_q[j] <= '0;
        flips_q[j] <= '0;
      end
    end else if (first_pick) begin
      pass_joined_q <= 1'b0;
      pass_owned_q <= 1'b0;
      reference_q[0] <= number_now[sop_ctx[0]];
      reference_q[1] <= number_now[SHARED];
      flips_q[0] <= '0;
      flips_q[1] <= '0;
    end else if (first_state_q == OP_INSIDE) begin
      if (ctl.pass_start && ctl.pass_ctx[first_ctx_q] && !ctl.pass_all && !pass_joined_q) begin
        pass_joined_q <= 1'b1;
        pass_owned_q <= 1'b1;
      end
      if (pass_owned_q && pass_done) begin
        pass_owned_q <= 1'b0;
        for (int j = 0; j < 2; j++) begin
          reference_q[j] <= number_now[first_counter[j]];
          flips_q[j] <= '0;
        end
      end else begin
        for (int j = 0; j < 2; j++) begin
          if (flipped[first_counter[j]] && flips_q[j] != 2'd3) begin
            flips_q[j] <= flips_q[j] + 2'd1;
          end
        end
      end
    end
  end

  // Tags stay with their tracked releases, and the empty release meets an
  // idle, clean engine and a ready completion port
  always_comb begin
    if (checks_on) begin
      if (accept && !first_pick && first_state_q != OP_AHEAD) begin
        assume (sop_tag != first_tag_q);
      end
      if (accept && !second_pick && second_state_q != OP_AHEAD) begin
        assume (sop_tag != second_tag_q);
      end
      if (accept && !empty_pick && empty_state_q != OP_AHEAD) begin
        assume (sop_tag != empty_tag_q);
      end
      if (empty_state_q == OP_INSIDE) begin
        assume (cmpl_ready);
        assume (stat.ctx_clean[empty_ctx_q] && stat.shared_clean);
        if (inc_valid) begin
          assume (inc_counter != 32'(empty_ctx_q) && inc_counter != SHARED);
        end
      end
    end
  end

  // At most three operations in flight, as in the slots proof. We limit it
  // here because the solver's time per step roughly halves.
  always_comb begin
    if (checks_on && sop_valid) begin
      assume (ops_q < OPS_W'(OPS_LIMIT));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (checks_on) begin
      // Writes are counted in at most two epochs of a counter, the current
      // one and the one before
      for (int k = 0; k < COUNTERS; k++) begin
        assert (out_q[k][number_now[k]+2'd1] == '0 && out_q[k][number_now[k]+2'd2] == '0);
      end

      // Every completion belongs to an operation in flight, and a tracked
      // tag completes once, while its release is in flight
      if (cmpl_fire) begin
        assert (cmpl.tag < CMD_TAG_W'(1 << TAG_FREE_W) && tag_ops_q[cmpl.tag[TAG_FREE_W-1:0]] != '0);
      end
      if (cmpl_fire && first_state_q != OP_AHEAD && cmpl.tag == CMD_TAG_W'(first_tag_q)) begin
        assert (first_state_q == OP_INSIDE);
      end
      if (cmpl_fire && second_state_q != OP_AHEAD && cmpl.tag == CMD_TAG_W'(second_tag_q)) begin
        assert (second_state_q == OP_INSIDE);
      end
      if (cmpl_fire && empty_state_q != OP_AHEAD && cmpl.tag == CMD_TAG_W'(empty_tag_q)) begin
        assert (empty_state_q == OP_INSIDE);
      end

      // Releases of one context complete in acceptance order
      if (second_done) begin
        assert (first_state_q == OP_GONE);
      end

      // At its completion the first release has no write outstanding in an
      // epoch of its context or of the shared lines up to its reference
      if (first_done) begin
        for (int j = 0; j < 2; j++) begin
          if (flips_q[j] == 2'd0) begin
            assert (out_total[first_counter[j]] == '0);
          end else if (flips_q[j] == 2'd1) begin
            assert (out_q[first_counter[j]][reference_q[j]] == '0);
          end
        end
      end

      // An empty release completes within its bound
      if (empty_state_q == OP_INSIDE && empty_age_q >= AGE_W'(EMPTY_BOUND)) begin
        assert (empty_done);
      end
    end
  end

  // What the bounded depth reaches
  always_comb begin
    if (checks_on) begin
      cover (first_done);
      cover (first_done && flips_q[0] != '0);
      cover (second_done);
      cover (empty_done);
    end
  end

  logic unused;
  assign unused = ^{ctrl_cmd_ready, ctrl_cmpl_valid, ctrl_cmpl, slice_inv_valid[0], slice_inv[0]};

endmodule
