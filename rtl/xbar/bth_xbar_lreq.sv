// Slice-to-link crossbar. Each slice request is routed by the address map to
// its home link and queued in the in-order queue of its slice and link pair,
// so that every request for one line follows one path. Each queue head is
// offered to its link on its own, and a slice stalls only when the queue of
// its current request's link is full.
module bth_xbar_lreq
  import bth_pkg::*;
#(
    parameter int NUM_SLICES  = BUILD_SLICES,
    parameter int NUM_LINKS   = BUILD_LINKS,
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Slices
    input  logic            slice_xbar_lreq_valid[NUM_SLICES],
    input  slice_link_req_t slice_xbar_lreq      [NUM_SLICES],
    output logic            xbar_slice_lreq_ready[NUM_SLICES],

    // Links, one queue head per slice
    output logic            xbar_link_lreq_valid[NUM_LINKS][NUM_SLICES],
    output slice_link_req_t xbar_link_lreq      [NUM_LINKS][NUM_SLICES],
    input  logic            link_xbar_lreq_ready[NUM_LINKS][NUM_SLICES]
);

  localparam int REQ_W = $bits(slice_link_req_t);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [LINK_ID_W-1:0] home_link;
    logic [NUM_LINKS-1:0] queue_push_ready;

    // Address map
    assign home_link = cfg_home_link(cfg, slice_xbar_lreq[slice].line_addr);

    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
      logic             push_valid;
      logic [REQ_W-1:0] head_data;

      assign push_valid = slice_xbar_lreq_valid[slice] && home_link == LINK_ID_W'(link);

      bth_ram_queue #(
          .WIDTH(REQ_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(push_valid),
          .push_ready(queue_push_ready[link]),
          .push_data (slice_xbar_lreq[slice]),
          .pop_valid (xbar_link_lreq_valid[link][slice]),
          .pop_ready (link_xbar_lreq_ready[link][slice]),
          .pop_data  (head_data)
      );

      assign xbar_link_lreq[link][slice] = slice_link_req_t'(head_data);
    end

    // Ready of the routed queue
    if (NUM_LINKS > 1) begin : g_route_ready
      assign xbar_slice_lreq_ready[slice] = queue_push_ready[home_link];
    end else begin : g_one_link
      logic unused_home_link;

      assign unused_home_link = ^home_link;
      assign xbar_slice_lreq_ready[slice] = queue_push_ready[0];
    end
  end

endmodule
