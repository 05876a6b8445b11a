// bth_slice_tag_arb: a retry that waits at the queue head for a free MSHR,
// and finds one, is granted within a bound of the cycles the pipeline takes
module formal_tag_arb
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter  int RETRY_BOUND = 23,
    localparam int WAIT_W      = 6
) (
    input logic                                clk,
    input logic                                rst_n,
    input scope_slice_t                        scope_slice_ctl,
    input gen_t                                gen,
    input logic                                xbar_slice_req_valid,
    input port_slice_req_t                     xbar_slice_req,
    input logic                                stage_release,
    input logic                                scan_tag_flush_valid,
    input flush_op_t                           scan_tag_flush,
    input logic                                scan_tag_flush_replaced,
    input logic                                inv_issue_valid,
    input inv_check_t                          inv_issue,
    input logic                                retry_pop_valid,
    input retry_entry_t                        retry_pop_data,
    input retry_wait_t                         retry_pop_wait,
    input logic                                retry_push_busy,
    input logic                                retry_push_room,
    input logic            [RETRY_COUNT_W-1:0] retry_count,
    input logic                                mshr_free_found,
    input logic                                pipe_arb_ready,
    input logic            [              1:0] pipe_loads_inflight,
    input logic                                scrub_wrap
);

  logic                   started_q = 1'b0;
  logic                   checks_on;
  logic                   slice_xbar_req_ready;
  logic                   retry_pop_ready;
  logic                   retry_rotate;
  logic                   arb_pipe_valid;
  slice_op_t              arb_pipe_op;
  logic                   retry_ready;
  logic                   retry_granted;
  logic      [WAIT_W-1:0] wait_q;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  bth_slice_tag_arb u_arb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (1'b1),
      .scope_slice_ctl        (scope_slice_ctl),
      .gen                    (gen),
      .xbar_slice_req_valid   (xbar_slice_req_valid),
      .xbar_slice_req         (xbar_slice_req),
      .slice_xbar_req_ready   (slice_xbar_req_ready),
      .stage_write_enable     (),
      .stage_write_slot       (),
      .stage_write_data       (),
      .stage_release          (stage_release),
      .scan_tag_flush_valid   (scan_tag_flush_valid),
      .scan_tag_flush         (scan_tag_flush),
      .scan_tag_flush_replaced(scan_tag_flush_replaced),
      .tag_scan_flush_ready   (),
      .inv_issue_valid        (inv_issue_valid),
      .inv_issue              (inv_issue),
      .inv_issue_ready        (),
      .retry_pop_valid        (retry_pop_valid),
      .retry_pop_data         (retry_pop_data),
      .retry_pop_wait         (retry_pop_wait),
      .retry_pop_ready        (retry_pop_ready),
      .retry_rotate           (retry_rotate),
      .retry_push_busy        (retry_push_busy),
      .retry_push_room        (retry_push_room),
      .retry_count            (retry_count),
      .mshr_free_found        (mshr_free_found),
      .arb_pipe_valid         (arb_pipe_valid),
      .arb_pipe_op            (arb_pipe_op),
      .arb_pipe_flush_replaced(),
      .pipe_arb_ready         (pipe_arb_ready),
      .pipe_loads_inflight    (pipe_loads_inflight),
      .scrub_wrap             (scrub_wrap),
      .stat_scrub_wrap        (),
      .stat_scrub_gen         ()
  );

  // Retry queue head: it stays until popped, as the queue's FIFO shows it
  logic         head_valid_q;
  retry_entry_t head_data_q;
  retry_wait_t  head_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= retry_pop_valid && !retry_pop_ready;
    end
  end

  always_ff @(posedge clk) begin
    head_data_q <= retry_pop_data;
    head_wait_q <= retry_pop_wait;
  end

  always_comb begin
    if (checks_on && head_valid_q) begin
      assume (retry_pop_valid && retry_pop_data == head_data_q);
      assume (retry_pop_wait.wait_release == head_wait_q.wait_release);
      assume (retry_pop_wait.release_index == head_wait_q.release_index);
      assume (!head_wait_q.released || retry_pop_wait.released);
      assume (!head_wait_q.starved || retry_pop_wait.starved);
    end
  end

  // Cycles the pipeline was ready while the retry waited with a free MSHR
  assign retry_ready   = u_arb.retry_request && retry_pop_data.wait_mshr;
  assign retry_granted = retry_pop_ready && !retry_rotate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!retry_ready || retry_granted) begin
      wait_q <= '0;
    end else if (pipe_arb_ready && wait_q != '1) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  always_comb begin
    if (checks_on) begin
      assert (wait_q < WAIT_W'(RETRY_BOUND));
      if (retry_granted) begin
        assert (retry_pop_valid && arb_pipe_valid && arb_pipe_op.requester == retry_pop_data.requester);
      end
    end
  end

  logic unused;
  assign unused = ^{slice_xbar_req_ready, arb_pipe_op};

endmodule
