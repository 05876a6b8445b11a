// Slice side of the slice-to-link crossbar: each request holds until taken
module bth_xbar_lreq_slice_chk
  import bth_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES
) (
    input logic            clk,
    input logic            rst_n,
    input logic            slice_xbar_lreq_valid[NUM_SLICES],
    input slice_link_req_t slice_xbar_lreq      [NUM_SLICES],
    input logic            xbar_slice_lreq_ready[NUM_SLICES]
);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    bth_handshake_chk #(
        .WIDTH($bits(slice_link_req_t))
    ) u_handshake_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (slice_xbar_lreq_valid[slice]),
        .ready  (xbar_slice_lreq_ready[slice]),
        .payload(slice_xbar_lreq[slice])
    );
  end

endmodule
