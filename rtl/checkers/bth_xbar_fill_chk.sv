// Fill crossbar rules: a fill reaches the slice it names, once
module bth_xbar_fill_chk
  import bth_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES,
    parameter int NUM_LINKS  = BUILD_LINKS
) (
    input logic            clk,
    input logic            rst_n,
    input logic            link_xbar_fill_valid [ NUM_LINKS],
    input link_slice_rsp_t link_xbar_fill       [ NUM_LINKS],
    input logic            xbar_link_fill_ready [ NUM_LINKS],
    input logic            xbar_slice_fill_valid[NUM_SLICES],
    input link_slice_rsp_t xbar_slice_fill      [NUM_SLICES],
    input logic            slice_xbar_fill_ready[NUM_SLICES]
);

  logic checks_off;

  assign checks_off = !rst_n;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    a_ready_with_valid :
    assert property (@(posedge clk) disable iff (checks_off)
        xbar_link_fill_ready[link] |-> link_xbar_fill_valid[link])
    else $error("link %0d fill taken while not valid", link);

    a_slice_exists :
    assert property (@(posedge clk) disable iff (checks_off)
        link_xbar_fill_valid[link] |-> int'(link_xbar_fill[link].slice) < NUM_SLICES)
    else $error("link %0d fill names slice %0d", link, link_xbar_fill[link].slice);
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    a_slice_field :
    assert property (@(posedge clk) disable iff (checks_off)
        xbar_slice_fill_valid[slice] |-> xbar_slice_fill[slice].slice == SLICE_ID_W'(slice))
    else $error("slice %0d got a fill for another slice", slice);

    // The fill taken by the slice register is the one the granted link
    // offered. The offer is registered here, because it comes from a RAM
    // read port and changes right after the edge.
    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_taken
      logic            taken_q;
      link_slice_rsp_t taken_fill_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          taken_q <= 1'b0;
        end else begin
          taken_q <= xbar_link_fill_ready[link]
              && (NUM_SLICES == 1 || int'(link_xbar_fill[link].slice) == slice);
        end
      end

      always_ff @(posedge clk) begin
        taken_fill_q <= link_xbar_fill[link];
      end

      a_taken_fill_passes :
      assert property (@(posedge clk) disable iff (checks_off)
          taken_q |-> xbar_slice_fill_valid[slice] && xbar_slice_fill[slice] == taken_fill_q)
      else $error("slice %0d fill register lost the fill of link %0d", slice, link);
    end

    bth_handshake_chk #(
        .WIDTH($bits(link_slice_rsp_t))
    ) u_fill_handshake_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (xbar_slice_fill_valid[slice]),
        .ready  (slice_xbar_fill_ready[slice]),
        .payload(xbar_slice_fill[slice])
    );
  end

endmodule
