// Valid/ready rules: valid and payload hold until ready
module bth_handshake_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  a_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (checks_off) valid && !ready |=> $stable(payload))
  else $error("payload changed before ready");

endmodule
