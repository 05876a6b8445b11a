// Round-robin arbiter rules: one-hot grant to a requester, and a held request
// wins within N accepted grants
module bth_rr_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  localparam int WAIT_WIDTH = $clog2(N + 1);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(grant))
  else $error("grant not one-hot");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (checks_off) (grant & ~request) == '0)
  else $error("grant without request");

  a_grant_work_conserving :
  assert property (@(posedge clk) disable iff (checks_off) request != '0 |-> grant != '0)
  else $error("no grant while requested");

  // Accepted grants to others while each requester waits
  for (genvar i = 0; i < N; i++) begin : g_requester
    logic [WAIT_WIDTH-1:0] wait_count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count_q <= '0;
      end else if (!request[i] || (grant[i] && advance)) begin
        wait_count_q <= '0;
      end else if (advance && grant != '0) begin
        wait_count_q <= wait_count_q + WAIT_WIDTH'(1);
      end
    end

    a_no_starvation :
    assert property (@(posedge clk) disable iff (checks_off) wait_count_q < WAIT_WIDTH'(N))
    else $error("requester %0d passed over %0d times", i, N);
  end

endmodule
