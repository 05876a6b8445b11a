// Slice side of the slice-to-link crossbar: a slice sends only with room, so
// every request is taken in the cycle it is sent, and the intake flags that
// the room bits carry follow their counts
module bth_xbar_lreq_slice_chk
  import bth_pkg::*;
#(
    parameter int NUM_SLICES = BUILD_SLICES,
    parameter int NUM_LINKS  = BUILD_LINKS,
    parameter int INTAKE_W   = 9
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             slice_xbar_lreq_valid[NUM_SLICES],
    input slice_link_req_t                  slice_xbar_lreq      [NUM_SLICES],
    input lreq_room_t                       xbar_slice_lreq_room [NUM_SLICES],
    input logic            [NUM_SLICES-1:0] lreq_accept,
    input logic            [  INTAKE_W-1:0] intake_count_q       [ NUM_LINKS][2],
    input logic                             intake_open_q        [ NUM_LINKS][2]
);

  logic checks_off;

  assign checks_off = !rst_n;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    for (genvar class_index = 0; class_index < 2; class_index++) begin : g_class
      a_intake_open_follows_count :
      assert property (@(posedge clk) disable iff (checks_off)
          intake_open_q[link][class_index] == (intake_count_q[link][class_index] >= INTAKE_W'(NUM_SLICES)))
      else $error("intake room flag disagrees with its count");
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    a_request_taken :
    assert property (@(posedge clk) disable iff (checks_off)
        slice_xbar_lreq_valid[slice] |-> lreq_accept[slice])
    else $error("slice-to-link request sent without room in its queue or intake");

    a_no_x_request :
    assert property (@(posedge clk) disable iff (checks_off)
        slice_xbar_lreq_valid[slice] |-> !$isunknown(slice_xbar_lreq[slice]))
    else $error("slice-to-link request unknown");

    a_no_x_room :
    assert property (@(posedge clk) disable iff (checks_off) !$isunknown(xbar_slice_lreq_room[slice]))
    else $error("slice-to-link room unknown");
  end

endmodule
