// Outstanding-write counters of one context, or of the shared lines, one per
// epoch. Slice increments and link acknowledgements charged to this counter
// all count in the cycle they arrive, and each epoch keeps the worst status
// of its acknowledgements. A flip makes the other epoch current. The old epoch
// is tested for zero only after the settle time, once no increment stamped
// with it can still be on its way.
module bth_scope_counter
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS = BUILD_LINKS,
    parameter bit SHARED = 1'b0,
    parameter int unsigned CTX_ID = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Registered increments and acknowledgements
    input  logic                                slice_scope_inc_valid_p1[NUM_SLICES],
    input  acct_inc_t                           slice_scope_inc_p1      [NUM_SLICES],
    input  logic                                link_scope_ack_valid_p1 [ NUM_LINKS],
    input  link_scope_ack_t                     link_scope_ack_p1       [ NUM_LINKS],
    // Flip and drain
    input  logic                                flip_request,
    output logic                                epoch,
    output logic                                drain_ready,
    output logic                                flip,
    output cmpl_status_e                        drained_status,
    output logic            [SCOPE_COUNT_W-1:0] count                   [         2]
);

  localparam int unsigned INC_W = $clog2(NUM_SLICES + 1);
  localparam int unsigned DEC_W = $clog2(NUM_LINKS + 1);

  function automatic logic charged(logic shared, ctx_t ctx);
    if (SHARED) return shared;
    return !shared && ctx == CTX_W'(CTX_ID);
  endfunction

  logic         [ SCOPE_COUNT_W-1:0] count_q   [2];
  cmpl_status_e                      status_q  [2];
  logic                              epoch_q;
  logic         [SCOPE_SETTLE_W-1:0] settle_q;

  logic         [         INC_W-1:0] inc_amount[2];
  logic         [         DEC_W-1:0] dec_amount[2];
  cmpl_status_e                      ack_status[2];

  // Event decode
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      inc_amount[e] = '0;
      dec_amount[e] = '0;
      ack_status[e] = CMPL_OK;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (slice_scope_inc_valid_p1[s] && charged(
                slice_scope_inc_p1[s].acct.shared, slice_scope_inc_p1[s].acct.ctx
            ) && slice_scope_inc_p1[s].acct.epoch == 1'(e)) begin
          inc_amount[e] = inc_amount[e] + INC_W'(1);
        end
      end
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (link_scope_ack_valid_p1[l] && charged(
                link_scope_ack_p1[l].acct.shared, link_scope_ack_p1[l].acct.ctx
            ) && link_scope_ack_p1[l].acct.epoch == 1'(e)) begin
          dec_amount[e] = dec_amount[e] + DEC_W'(1);
          ack_status[e] = status_worst(ack_status[e], link_scope_ack_p1[l].status);
        end
      end
    end
  end

  // Drain test and flip
  assign drain_ready = settle_q == '0 && count_q[!epoch_q] == '0;
  assign flip = drain_ready && flip_request;
  assign epoch = epoch_q;
  assign drained_status = status_q[!epoch_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (flip) begin
      epoch_q <= !epoch_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (flip) begin
      settle_q <= SCOPE_SETTLE_W'(SCOPE_SETTLE);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - SCOPE_SETTLE_W'(1);
    end
  end

  // Counters and sticky status per epoch
  for (genvar e = 0; e < 2; e++) begin : g_epoch
    logic reopen;

    // The epoch that becomes current starts with a clean status
    assign reopen = flip && epoch_q != 1'(e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[e] <= '0;
      end else if (inc_amount[e] != '0 || dec_amount[e] != '0) begin
        count_q[e] <= count_q[e] + SCOPE_COUNT_W'(inc_amount[e]) - SCOPE_COUNT_W'(dec_amount[e]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        status_q[e] <= CMPL_OK;
      end else if (reopen || ack_status[e] > status_q[e]) begin
        status_q[e] <= reopen ? ack_status[e] : status_worst(status_q[e], ack_status[e]);
      end
    end

    assign count[e] = count_q[e];
  end

endmodule
