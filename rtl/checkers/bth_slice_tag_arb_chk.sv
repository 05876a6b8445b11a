// Tag-pipeline arbitration: the skid and the retry's patience, and cover
// points of the scrub and the port share
module bth_slice_tag_arb_chk
  import bth_slice_pkg::*;
#(
    parameter int unsigned RETRY_PATIENCE = 3,
    parameter int unsigned RETRY_GRANT_BOUND = 23
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] skid_count,
    input logic accept,
    input logic grant_port,
    input logic grant_retry,
    input logic retry_request,
    input logic retry_yield,
    input logic retry_for_mshr,
    input logic pipe_arb_ready,
    input logic [1:0] retry_passed,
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

  a_skid_bound :
  assert property (@(posedge clk) disable iff (checks_off) skid_count <= 2'd2)
  else $error("arbitration skid holds %0d requests", skid_count);

  a_no_accept_when_full :
  assert property (@(posedge clk) disable iff (checks_off) skid_count == 2'd2 |-> !accept)
  else $error("arbitration accepts a request with both skid entries taken");

  // A retry waiting for an MSHR is passed over at most RETRY_PATIENCE times
  // in a row
  a_retry_patience :
  assert property (@(posedge clk) disable iff (checks_off)
      retry_request && retry_passed == 2'(RETRY_PATIENCE) |-> !retry_yield)
  else $error("retry passed over more than %0d times", RETRY_PATIENCE);

  // A retry that waits for a free MSHR and sees one is granted within
  // RETRY_GRANT_BOUND cycles in which the pipeline takes an operation
  logic [4:0] retry_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_wait_q <= '0;
    end else if (!(retry_request && retry_for_mshr) || grant_retry) begin
      retry_wait_q <= '0;
    end else if (pipe_arb_ready && retry_wait_q != '1) begin
      retry_wait_q <= retry_wait_q + 5'd1;
    end
  end

  a_retry_grant_bound :
  assert property (@(posedge clk) disable iff (checks_off) retry_wait_q < 5'(RETRY_GRANT_BOUND))
  else $error("retry with a free MSHR passed over in %0d ready cycles", retry_wait_q);

  c_retry_yields :
  cover property (@(posedge clk) disable iff (checks_off) retry_yield && grant_port);
  c_retry_after_patience :
  cover property (@(posedge clk) disable iff (checks_off)
      grant_retry && retry_passed == 2'(RETRY_PATIENCE));
  c_skid_full :
  cover property (@(posedge clk) disable iff (checks_off) skid_count == 2'd2);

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

bind bth_slice_tag_arb bth_slice_tag_arb_chk #(
    .RETRY_PATIENCE(RETRY_PATIENCE)
) u_bth_slice_tag_arb_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .skid_count          (skid_count_q),
    .accept              (accept),
    .grant_port          (grant_port),
    .grant_retry         (grant_retry),
    .retry_request       (retry_request),
    .retry_yield         (retry_yield),
    .retry_for_mshr      (retry_for_mshr),
    .pipe_arb_ready      (pipe_arb_ready),
    .retry_passed        (retry_passed_q),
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
