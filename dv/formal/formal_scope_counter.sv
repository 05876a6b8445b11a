// bth_scope_counter behind the engine's input register, one slice and one
// link, against a model of the writes outstanding in each epoch
module formal_scope_counter
  import bth_pkg::*;
  import bth_scope_pkg::*;
#(
    parameter bit SHARED = 1'b0,
    localparam int CTX_ID = 1,
    localparam int OUT_MAX = 3
) (
    input logic            clk,
    input logic            rst_n,
    input logic            inc_valid,
    input acct_inc_t       inc,
    input logic            ack_valid,
    input link_scope_ack_t ack,
    input logic            flip_request
);

  logic            started_q = 1'b0;
  logic            checks_on;
  logic            inc_valid_p1   [1];
  acct_inc_t       inc_p1         [1];
  logic            ack_valid_p1   [1];
  link_scope_ack_t ack_p1         [1];
  logic            epoch;
  logic            drain_ready;
  logic            flip;
  cmpl_status_e    drained_status;
  logic [SCOPE_COUNT_W-1:0] count[2];

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  // Input register of the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_p1[0] <= 1'b0;
      ack_valid_p1[0] <= 1'b0;
    end else begin
      inc_valid_p1[0] <= inc_valid;
      ack_valid_p1[0] <= ack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (inc_valid) begin
      inc_p1[0] <= inc;
    end
    if (ack_valid) begin
      ack_p1[0] <= ack;
    end
  end

  bth_scope_counter #(
      .NUM_SLICES(1),
      .NUM_LINKS (1),
      .SHARED    (SHARED),
      .CTX_ID    (CTX_ID)
  ) u_counter (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slice_scope_inc_valid_p1(inc_valid_p1),
      .slice_scope_inc_p1      (inc_p1),
      .link_scope_ack_valid_p1 (ack_valid_p1),
      .link_scope_ack_p1       (ack_p1),
      .flip_request            (flip_request),
      .epoch                   (epoch),
      .drain_ready             (drain_ready),
      .flip                    (flip),
      .drained_status          (drained_status),
      .count                   (count)
  );

  // Epoch numbers as broadcast, and the epochs shown within the settle time
  logic                   epoch_last_q;
  logic [FLIP_SETTLE-1:1] epoch_history_q;
  logic [1:0]             number_q;
  logic [1:0]             number_now;
  logic                   window_current;

  assign number_now = number_q + 2'(epoch != epoch_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_last_q <= 1'b0;
      epoch_history_q <= '0;
      number_q <= '0;
    end else begin
      epoch_last_q <= epoch;
      number_q <= number_now;
      epoch_history_q <= {epoch_history_q[FLIP_SETTLE-2:1], epoch};
    end
  end

  assign window_current = epoch_history_q == {(FLIP_SETTLE - 1) {epoch}};

  // Writes outstanding per epoch number
  function automatic logic charged(acct_t acct);
    if (SHARED) return acct.shared;
    return !acct.shared && acct.ctx == CTX_W'(CTX_ID);
  endfunction

  logic [3:0][1:0] out_q;
  logic      [1:0] inc_number;
  logic      [1:0] ack_number;
  logic            inc_here;
  logic            ack_here;

  assign inc_here = inc_valid && charged(inc.acct);
  assign ack_here = ack_valid && charged(ack.acct);
  assign inc_number = number_now - 2'(inc.acct.epoch != epoch);
  assign ack_number = number_now - 2'(ack.acct.epoch != epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      for (int n = 0; n < 4; n++) begin
        logic up;
        logic down;
        up = inc_here && inc_number == 2'(n);
        down = ack_here && ack_number == 2'(n);
        if (up && !down) begin
          out_q[n] <= out_q[n] + 2'd1;
        end else if (down && !up) begin
          out_q[n] <= out_q[n] - 2'd1;
        end
      end
    end
  end

  // A write is stamped with an epoch shown within the settle time and
  // acknowledged once
  always_comb begin
    if (checks_on) begin
      if (inc_here) begin
        assume (inc.acct.epoch == epoch || inc.acct.epoch != epoch && !window_current);
        assume (out_q[inc_number] != 2'(OUT_MAX));
      end
      if (ack_here) begin
        assume (out_q[ack_number] != '0);
      end
    end
  end

  // Invariants for the induction: the epoch number follows the epoch, the
  // settle count tells how far the window has moved on, and each epoch's
  // count with the event in the input register equals the model
  logic [SCOPE_COUNT_W-1:0] expected[2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [1:0] number;
      number = (epoch == 1'(e)) ? number_now : number_now - 2'd1;
      expected[e] = u_counter.count_q[e];
      if (inc_valid_p1[0] && charged(inc_p1[0].acct) && inc_p1[0].acct.epoch == 1'(e)) begin
        expected[e] = expected[e] + SCOPE_COUNT_W'(1);
      end
      if (ack_valid_p1[0] && charged(ack_p1[0].acct) && ack_p1[0].acct.epoch == 1'(e)) begin
        expected[e] = expected[e] - SCOPE_COUNT_W'(1);
      end
      if (checks_on) begin
        assert (expected[e] == SCOPE_COUNT_W'(out_q[number]));
      end
    end
    if (checks_on) begin
      assert (number_now[0] == epoch);
      for (int d = 1; d < FLIP_SETTLE; d++) begin
        if (32'(u_counter.settle_q) + d <= SCOPE_SETTLE) begin
          assert (epoch_history_q[d] == epoch);
        end
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      // Only the current epoch and the one before hold writes
      assert (out_q[number_now+2'd1] == '0 && out_q[number_now+2'd2] == '0);

      // A drained epoch holds no write, and none can still arrive in it
      if (drain_ready) begin
        assert (out_q[number_now-2'd1] == '0 && window_current);
      end
    end
  end

  logic unused;
  assign unused = ^{drained_status, count[0], count[1], flip};

endmodule
