// Control unit rules: the APB handshake, the command and completion queues,
// first-error capture, poison accounting and the interrupt
module bth_ctrl_chk
  import bth_pkg::*;
  import bth_ctrl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = BUILD_LINKS + 1
) (
    input logic                             clk,
    input logic                             rst_n,
    // Register port
    input logic                             apb_bth_psel,
    input logic                             apb_bth_penable,
    input logic                             apb_bth_pwrite,
    input logic                             bth_apb_pready,
    input logic         [   APB_DATA_W-1:0] bth_apb_prdata,
    input logic                             bth_apb_pslverr,
    input logic                             bth_irq,
    input logic         [    TIMEOUT_W-1:0] cfg_timeout,
    // Queues
    input logic                             doorbell,
    input logic         [QUEUE_COUNT_W-1:0] cmd_count,
    input logic                             cmd_full,
    input logic                             ctrl_scope_cmd_valid,
    input logic                             scope_ctrl_cmd_ready,
    input logic                             cmpl_pop,
    input logic         [QUEUE_COUNT_W-1:0] cmpl_count,
    input logic                             cmpl_full,
    input logic                             cmpl_empty,
    input logic                             scope_ctrl_cmpl_valid,
    input logic                             ctrl_scope_cmpl_ready,
    input logic         [QUEUE_COUNT_W-1:0] cmpl_room_q,
    // Errors and interrupt
    input logic         [  NUM_SOURCES-1:0] err_report_valid,
    input logic                             err_clear_captured,
    input logic                             err_clear_more,
    input logic                             err_captured,
    input logic                             err_more,
    input err_capture_t                     err_info,
    input err_capture_t                     first_report,
    input logic         [             31:0] poison_count,
    input line_addr_t                       poison_line_addr,
    input logic                             dropped_q,
    input logic         [        IRQ_W-1:0] irq_status,
    input logic         [        IRQ_W-1:0] irq_mask_q
);

  localparam int unsigned HITS_W = $clog2(NUM_SOURCES + 1);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  logic access;
  logic cmd_pop;
  logic cmpl_push;
  logic report_any;
  logic [HITS_W-1:0] report_hits;
  logic captured_kept;

  assign access = apb_bth_psel && apb_bth_penable && bth_apb_pready;
  assign cmd_pop = ctrl_scope_cmd_valid && scope_ctrl_cmd_ready;
  assign cmpl_push = scope_ctrl_cmpl_valid && ctrl_scope_cmpl_ready;
  assign report_any = err_report_valid != '0;
  assign captured_kept = err_captured && !err_clear_captured;

  always_comb begin
    report_hits = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      report_hits = report_hits + HITS_W'(err_report_valid[source]);
    end
  end

  // APB handshake
  a_ready_held :
  assert property (@(posedge clk) disable iff (checks_off) bth_apb_pready |=> bth_apb_pready)
  else $error("PREADY fell outside reset");

  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (checks_off) bth_apb_pslverr |-> access)
  else $error("PSLVERR outside an access phase");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (checks_off) bth_apb_pslverr |-> bth_apb_prdata == '0)
  else $error("refused access returned data");

  a_rdata_only_on_read :
  assert property (@(posedge clk) disable iff (checks_off)
      !(access && !apb_bth_pwrite) |-> bth_apb_prdata == '0)
  else $error("PRDATA driven outside a read access");

  // Command queue
  a_doorbell_full_refused :
  assert property (@(posedge clk) disable iff (checks_off) doorbell && cmd_full |-> bth_apb_pslverr)
  else $error("doorbell on a full queue not answered PSLVERR");

  a_doorbell_full_dropped :
  assert property (@(posedge clk) disable iff (checks_off)
      doorbell && cmd_full |=> dropped_q && cmd_count == $past(
      cmd_count
  ) - QUEUE_COUNT_W'($past(
      cmd_pop
  )))
  else $error("doorbell on a full queue pushed or was not recorded");

  a_doorbell_pushed :
  assert property (@(posedge clk) disable iff (checks_off)
      doorbell && !cmd_full |=> cmd_count == $past(
      cmd_count
  ) + 1'b1 - QUEUE_COUNT_W'($past(
      cmd_pop
  )))
  else $error("doorbell with room did not push");

  a_cmd_valid_when_stored :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd_count != '0 && cmpl_room_q != '0 |-> ##[0:2] ctrl_scope_cmd_valid)
  else $error("stored command not offered to the scope engine");

  // Completion reservation
  a_cmd_issue_reserved :
  assert property (@(posedge clk) disable iff (checks_off) ctrl_scope_cmd_valid |-> cmpl_room_q != '0)
  else $error("command offered without a reserved completion entry");

  a_cmpl_room_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      {1'b0, cmpl_room_q} + {1'b0, cmpl_count} <= (QUEUE_COUNT_W + 1)'(CMPL_QUEUE_DEPTH))
  else $error("reserved completion entries exceed the queue");

  a_cmpl_never_waits :
  assert property (@(posedge clk) disable iff (checks_off) scope_ctrl_cmpl_valid |-> ctrl_scope_cmpl_ready)
  else $error("a command completion waited for the completion queue");

  // Completion queue
  a_cmpl_ready_is_room :
  assert property (@(posedge clk) disable iff (checks_off) ctrl_scope_cmpl_ready == !cmpl_full)
  else $error("completion ready disagrees with the queue's room");

  a_cmpl_held_when_full :
  assert property (@(posedge clk) disable iff (checks_off) cmpl_full |-> !cmpl_push)
  else $error("completion taken by a full queue");

  a_cmpl_pop_valid_bit :
  assert property (@(posedge clk) disable iff (checks_off)
      cmpl_pop |-> bth_apb_prdata[31] == !cmpl_empty)
  else $error("CMPL_DATA valid bit disagrees with the queue");

  a_cmpl_pop_count :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> cmpl_count == $past(
      cmpl_count
  ) + QUEUE_COUNT_W'($past(
      cmpl_push
  )) - QUEUE_COUNT_W'($past(
      cmpl_pop && !cmpl_empty
  )))
  else $error("completion queue count does not follow posts and reads");

  // First error
  a_first_captured :
  assert property (@(posedge clk) disable iff (checks_off)
      report_any && !captured_kept |=> err_captured && err_info == $past(
      first_report
  ))
  else $error("first error not captured whole");

  a_capture_held :
  assert property (@(posedge clk) disable iff (checks_off)
      !(report_any && !captured_kept) |=> $stable(
      err_info
  ))
  else $error("captured error changed without a new capture");

  a_more_after_first :
  assert property (@(posedge clk) disable iff (checks_off) report_any && captured_kept |=> err_more)
  else $error("report after the first did not set the more-errors bit");

  a_more_same_cycle :
  assert property (@(posedge clk) disable iff (checks_off) report_hits > HITS_W'(1) |=> err_more)
  else $error("reports in one cycle did not set the more-errors bit");

  a_more_cleared :
  assert property (@(posedge clk) disable iff (checks_off)
      err_clear_more && !report_any |=> !err_more)
  else $error("more-errors bit not cleared");

  a_captured_cleared :
  assert property (@(posedge clk) disable iff (checks_off)
      err_clear_captured && !report_any |=> !err_captured)
  else $error("captured bit not cleared");

  // Poison accounting
  a_poison_count_grows :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> poison_count >= $past(
      poison_count
  ))
  else $error("poison count fell");

  a_poison_line_kept :
  assert property (@(posedge clk) disable iff (checks_off) poison_count != '0 |=> $stable(
      poison_line_addr
  ))
  else $error("first poisoned line changed");

  // Interrupt and configuration
  a_irq_level :
  assert property (@(posedge clk) disable iff (checks_off) bth_irq == |(irq_status & irq_mask_q))
  else $error("interrupt disagrees with IRQ_STATUS and IRQ_MASK");

  a_cmpl_irq_level :
  assert property (@(posedge clk) disable iff (checks_off) irq_status[IRQ_CMPL] == !cmpl_empty)
  else $error("completion interrupt bit disagrees with the queue");

  a_timeout_floor :
  assert property (@(posedge clk) disable iff (checks_off)
      cfg_timeout >= TIMEOUT_W'(bth_link_pkg::TIMEOUT_MIN))
  else $error("configured timeout below its floor");


  // Cover points, queues, errors and interrupt
  c_command_queue_full :
  cover property (@(posedge clk) disable iff (checks_off) cmd_full);
  c_completion_queue_full :
  cover property (@(posedge clk) disable iff (checks_off) cmpl_full);
  c_interrupt :
  cover property (@(posedge clk) disable iff (checks_off) bth_irq);
  c_apb_slverr :
  cover property (@(posedge clk) disable iff (checks_off)
      apb_bth_psel && apb_bth_penable && bth_apb_pready && bth_apb_pslverr);
  c_second_error_kept :
  cover property (@(posedge clk) disable iff (checks_off) err_more);
  c_reports_same_cycle :
  cover property (@(posedge clk) disable iff (checks_off) $countones(err_report_valid) > 1);
  c_drop :
  cover property (@(posedge clk) disable iff (checks_off) dropped_q);

endmodule

bind bth_ctrl bth_ctrl_chk #(
    .NUM_SOURCES(NUM_SOURCES)
) u_bth_ctrl_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_bth_psel         (apb_bth_psel),
    .apb_bth_penable      (apb_bth_penable),
    .apb_bth_pwrite       (apb_bth_pwrite),
    .bth_apb_pready       (bth_apb_pready),
    .bth_apb_prdata       (bth_apb_prdata),
    .bth_apb_pslverr      (bth_apb_pslverr),
    .bth_irq              (bth_irq),
    .cfg_timeout          (cfg.timeout),
    .doorbell             (doorbell),
    .cmd_count            (cmd_count),
    .cmd_full             (cmd_full),
    .ctrl_scope_cmd_valid (ctrl_scope_cmd_valid),
    .scope_ctrl_cmd_ready (scope_ctrl_cmd_ready),
    .cmpl_pop             (cmpl_pop),
    .cmpl_count           (cmpl_count),
    .cmpl_full            (cmpl_full),
    .cmpl_empty           (cmpl_empty),
    .scope_ctrl_cmpl_valid(scope_ctrl_cmpl_valid),
    .ctrl_scope_cmpl_ready(ctrl_scope_cmpl_ready),
    .cmpl_room_q          (cmpl_room_q),
    .err_report_valid     (err_report_valid),
    .err_clear_captured   (err_clear_captured),
    .err_clear_more       (err_clear_more),
    .err_captured         (err_captured),
    .err_more             (err_more),
    .err_info             (err_info),
    .first_report         (u_err.first_report),
    .poison_count         (poison_count),
    .poison_line_addr     (poison_line_addr),
    .dropped_q            (dropped_q),
    .irq_status           (irq_status),
    .irq_mask_q           (irq_mask_q)
);
