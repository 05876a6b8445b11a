// Link-to-slice crossbar for fills. Each slice takes one fill per cycle,
// straight from the links when its output register is empty and the slice is
// ready, and through the register otherwise. A link whose fill loses its
// slice to the other link parks it in a register of its own and goes on with
// its next fill, so one busy slice does not hold up the link's fills for the
// other slice. A parked fill goes before new fills to its slice.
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

  logic                             active_q;
  logic                             park_valid_q[ NUM_LINKS];
  link_slice_rsp_t                  park_q      [ NUM_LINKS];
  logic                             park_free   [ NUM_LINKS];
  logic            [NUM_SLICES-1:0] park_taken  [ NUM_LINKS];
  logic            [NUM_SLICES-1:0] head_taken  [ NUM_LINKS];
  logic            [ NUM_LINKS-1:0] park_grant  [NUM_SLICES];
  logic            [ NUM_LINKS-1:0] head_grant  [NUM_SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice registers
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic            [NUM_LINKS-1:0] park_request;
    logic            [NUM_LINKS-1:0] head_request;
    logic                            take;
    logic                            use_park;
    logic                            offered;
    logic                            direct;
    logic                            out_valid_q;
    link_slice_rsp_t                 out_q;
    link_slice_rsp_t                 chosen;

    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_request
      if (NUM_SLICES > 1) begin : g_by_slice
        assign park_request[link] = park_valid_q[link] && park_q[link].slice == SLICE_ID_W'(slice);
        assign head_request[link] = link_xbar_fill_valid[link]
            && link_xbar_fill[link].slice == SLICE_ID_W'(slice);
      end else begin : g_one_slice
        assign park_request[link] = park_valid_q[link];
        assign head_request[link] = link_xbar_fill_valid[link];
      end
    end

    assign take = active_q && (!out_valid_q || slice_xbar_fill_ready[slice]);
    assign use_park = park_request != '0;

    bth_rr_arb #(
        .N(NUM_LINKS)
    ) u_park_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(park_request),
        .advance(take && use_park),
        .grant  (park_grant[slice])
    );

    bth_rr_arb #(
        .N(NUM_LINKS)
    ) u_head_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(head_request),
        .advance(take && !use_park),
        .grant  (head_grant[slice])
    );

    always_comb begin
      chosen = '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (use_park && park_grant[slice][link]) begin
          chosen = park_q[link];
        end
        if (!use_park && head_grant[slice][link]) begin
          chosen = link_xbar_fill[link];
        end
      end
    end

    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_taken
      assign park_taken[link][slice] = take && use_park && park_grant[slice][link];
      assign head_taken[link][slice] = take && !use_park && head_grant[slice][link];
    end

    // Register bypass. A fill offered straight from the links and not taken
    // is loaded into the register, so the slice sees it unchanged next cycle.
    // The register also loads a fill that passes straight, so that the
    // bypass decision stays off its wide enable.
    assign offered = use_park || head_request != '0;
    assign direct  = active_q && !out_valid_q && offered && slice_xbar_fill_ready[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (take) begin
        out_valid_q <= offered && !direct;
      end
    end

    always_ff @(posedge clk) begin
      if (take && offered) begin
        out_q <= chosen;
      end
    end

    assign xbar_slice_fill_valid[slice] = out_valid_q || (active_q && offered);
    assign xbar_slice_fill[slice] = out_valid_q ? out_q : chosen;
  end

  // ---------------------------------------------------------------------------
  // Parking
  // ---------------------------------------------------------------------------
  // A fill that its slice did not take this cycle parks if the register is
  // empty or leaving, and the link is then ready for its next fill
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic park_load;

    assign park_free[link] = !park_valid_q[link] || park_taken[link] != '0;
    assign park_load = active_q && link_xbar_fill_valid[link] && head_taken[link] == '0
        && park_free[link];
    assign xbar_link_fill_ready[link] = head_taken[link] != '0 || park_load;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        park_valid_q[link] <= 1'b0;
      end else if (park_load || park_taken[link] != '0) begin
        park_valid_q[link] <= park_load;
      end
    end

    always_ff @(posedge clk) begin
      if (park_load) begin
        park_q[link] <= link_xbar_fill[link];
      end
    end
  end

endmodule
