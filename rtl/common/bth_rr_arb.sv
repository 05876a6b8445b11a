// Round-robin arbiter with a combinational grant; the priority moves past the
// granted requester only when advance accepts the grant.
module bth_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant
);

  function automatic logic [N-1:0] lowest_set(logic [N-1:0] bits);
    logic [N-1:0] below;
    below[0] = 1'b0;
    for (int i = 1; i < N; i++) begin
      below[i] = below[i-1] | bits[i-1];
    end
    return bits & ~below;
  endfunction

  function automatic logic [N-1:0] above_set(logic [N-1:0] bits);
    logic [N-1:0] above;
    above[0] = 1'b0;
    for (int i = 1; i < N; i++) begin
      above[i] = above[i-1] | bits[i-1];
    end
    return above;
  endfunction

  logic [N-1:0] priority_mask_q;
  logic [N-1:0] masked_request;

  // Requesters above the last accepted grant go first, then the rest wrap
  assign masked_request = request & priority_mask_q;
  assign grant = (masked_request != '0) ? lowest_set(masked_request) : lowest_set(request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '0;
    end else if (advance && request != '0) begin
      priority_mask_q <= above_set(grant);
    end
  end

endmodule
