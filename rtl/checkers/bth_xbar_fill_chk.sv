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

    // Every fill a link hands over leaves toward its slice unchanged, and in
    // order among the fills of one link for this slice. A fill can pass
    // straight through in the cycle it is handed over.
    link_slice_rsp_t sent_q[NUM_LINKS][$];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int link = 0; link < NUM_LINKS; link++) begin
          sent_q[link].delete();
        end
      end else begin
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (link_xbar_fill_valid[link] && xbar_link_fill_ready[link]
              && (NUM_SLICES == 1 || int'(link_xbar_fill[link].slice) == slice)) begin
            sent_q[link].push_back(link_xbar_fill[link]);
          end
        end
        if (xbar_slice_fill_valid[slice] && slice_xbar_fill_ready[slice]) begin
          automatic bit found = 1'b0;
          for (int link = 0; link < NUM_LINKS; link++) begin
            if (!found && sent_q[link].size() != 0 && sent_q[link][0] == xbar_slice_fill[slice]) begin
              void'(sent_q[link].pop_front());
              found = 1'b1;
            end
          end
          a_taken_fill_passes :
          assert (found)
          else $error("slice %0d got a fill that no link handed over next", slice);
        end
      end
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
