// Tag-pipeline arbitration: cover points of the scrub and the port share
module bth_slice_tag_arb_chk
  import bth_slice_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scrub_urgent,
    input logic xbar_slice_req_valid,
    input logic scan_tag_flush_valid,
    input logic grant_scrub,
    input logic scrub_force,
    input logic port_force,
    input logic side_advance,
    input logic [RETRY_COUNT_W-1:0] retry_count,
    input logic mshr_free_found
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Cover points, the scrub and the port share
  c_scrub_forced_over_port :
  cover property (@(posedge clk) disable iff (checks_off)
      grant_scrub && scrub_force && xbar_slice_req_valid);
  c_urgent_scrub_over_port :
  cover property (@(posedge clk) disable iff (checks_off)
      grant_scrub && !scrub_force && scrub_urgent && xbar_slice_req_valid);
  c_port_share_over_flush :
  cover property (@(posedge clk) disable iff (checks_off)
      side_advance && port_force && scan_tag_flush_valid);
  c_retry_queue_full :
  cover property (@(posedge clk) disable iff (checks_off) retry_count == RETRY_COUNT_W'(RETRY_DEPTH));
  c_no_free_mshr :
  cover property (@(posedge clk) disable iff (checks_off) xbar_slice_req_valid && !mshr_free_found);

endmodule

bind bth_slice_tag_arb bth_slice_tag_arb_chk u_bth_slice_tag_arb_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .scrub_urgent        (scope_slice_ctl.scrub_urgent),
    .xbar_slice_req_valid(xbar_slice_req_valid),
    .scan_tag_flush_valid(scan_tag_flush_valid),
    .grant_scrub         (grant_scrub),
    .scrub_force         (scrub_force),
    .port_force          (port_force),
    .side_advance        (side_advance),
    .retry_count         (retry_count),
    .mshr_free_found     (mshr_free_found)
);
