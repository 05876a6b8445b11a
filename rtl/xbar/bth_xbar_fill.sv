// Link-to-slice crossbar for fills. Each slice takes one fill per cycle from
// the links that address it, round-robin, into its output register, which is
// the only register on the path. A link is ready when its slice grants it and
// the slice register is empty or draining.
module bth_xbar_fill
  import bth_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES,
    parameter int NUM_LINKS  = BUILD_LINKS
) (
    input logic clk,
    input logic rst_n,

    // Links
    input  logic            link_xbar_fill_valid[NUM_LINKS],
    input  link_slice_rsp_t link_xbar_fill      [NUM_LINKS],
    output logic            xbar_link_fill_ready[NUM_LINKS],

    // Slices
    output logic            xbar_slice_fill_valid[NUM_SLICES],
    output link_slice_rsp_t xbar_slice_fill      [NUM_SLICES],
    input  logic            slice_xbar_fill_ready[NUM_SLICES]
);

  logic                 active_q;
  logic [NUM_LINKS-1:0] link_grant   [NUM_SLICES];
  logic [NUM_LINKS-1:0] link_accepted[NUM_SLICES];

  // No fill is taken while in reset or in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic            [NUM_LINKS-1:0] request;
    logic                            take;
    logic                            out_valid_q;
    link_slice_rsp_t                 out_q;
    link_slice_rsp_t                 chosen;

    // Requests addressed to this slice
    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_request
      if (NUM_SLICES > 1) begin : g_by_slice
        assign request[link] = link_xbar_fill_valid[link]
            && link_xbar_fill[link].slice == SLICE_ID_W'(slice);
      end else begin : g_one_slice
        assign request[link] = link_xbar_fill_valid[link];
      end
    end

    assign take = active_q && (!out_valid_q || slice_xbar_fill_ready[slice]);

    bth_rr_arb #(
        .N(NUM_LINKS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(request),
        .advance(take),
        .grant  (link_grant[slice])
    );

    assign link_accepted[slice] = take ? link_grant[slice] : '0;

    // Granted fill
    always_comb begin
      chosen = '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link_grant[slice][link]) begin
          chosen = link_xbar_fill[link];
        end
      end
    end

    // Output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (take) begin
        out_valid_q <= request != '0;
      end
    end

    always_ff @(posedge clk) begin
      if (take && request != '0) begin
        out_q <= chosen;
      end
    end

    assign xbar_slice_fill_valid[slice] = out_valid_q;
    assign xbar_slice_fill[slice] = out_q;
  end

  // Link ready
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      xbar_link_fill_ready[link] = 1'b0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        xbar_link_fill_ready[link] = xbar_link_fill_ready[link] || link_accepted[slice][link];
      end
    end
  end

endmodule
