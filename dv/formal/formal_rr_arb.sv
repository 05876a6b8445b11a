// bth_rr_arb grant rules and its bound on passed-over requests
module formal_rr_arb #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance
);

  localparam int WAIT_WIDTH = $clog2(N + 1);

  logic         started_q = 1'b0;
  logic         checks_on;
  logic [N-1:0] grant;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  bth_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  // Grant
  always_comb begin
    if (checks_on) begin
      assert ((grant & (grant - N'(1))) == '0);
      assert ((grant & ~request) == '0);
      assert (request == '0 || grant != '0);
    end
  end

  // Accepted grants to others while a request is held. Where every grant is
  // accepted this is also the number of cycles the requester waits.
  for (genvar i = 0; i < N; i++) begin : g_requester
    logic [WAIT_WIDTH-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!request[i] || (grant[i] && advance)) begin
        passed_q <= '0;
      end else if (advance && grant != '0 && passed_q < WAIT_WIDTH'(N)) begin
        passed_q <= passed_q + WAIT_WIDTH'(1);
      end
    end

    always_comb begin
      if (checks_on) begin
        assert (passed_q <= WAIT_WIDTH'(N - 1));
      end
    end
  end

endmodule
