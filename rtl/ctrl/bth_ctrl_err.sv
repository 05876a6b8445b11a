// First-error capture and poison accounting. Each source (every link, then
// the host-access master) reports at most one error per cycle. The first
// report after software clears the captured bit is kept whole, later ones
// only set the more-errors bit, and every poisoned answer is counted.
module bth_ctrl_err
  import bth_pkg::*;
  import bth_ctrl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = BUILD_LINKS + 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Reports, lowest index first
    input  logic         [NUM_SOURCES-1:0] err_report_valid,
    input  link_err_t    [NUM_SOURCES-1:0] err_report,
    input  logic         [NUM_SOURCES-1:0] err_report_link,
    // Software clears of ERR_STATUS bits 0 and 1
    input  logic                           reg_err_clear_captured,
    input  logic                           reg_err_clear_more,
    // Register view
    output logic                           err_captured,
    output logic                           err_more,
    output err_capture_t                   err_info,
    output logic         [           31:0] poison_count,
    output line_addr_t                     poison_line_addr,
    // Interrupt events
    output logic                           err_irq_error,
    output logic                           err_irq_poison
);

  localparam int unsigned HITS_W = $clog2(NUM_SOURCES + 1);

  logic                           captured_q;
  logic                           more_q;
  err_capture_t                   info_q;
  logic         [           31:0] poison_count_q;
  line_addr_t                     poison_line_q;

  err_capture_t                   first_report;
  line_addr_t                     first_poison_line;
  logic                           first_found;
  logic         [NUM_SOURCES-1:0] poison_valid;
  logic                           poison_found;
  logic         [     HITS_W-1:0] report_hits;
  logic         [     HITS_W-1:0] poison_hits;
  logic                           captured_kept;
  logic                           capture;
  logic         [           32:0] poison_sum;

  // Report decode, the lowest source first
  always_comb begin
    report_hits = '0;
    poison_hits = '0;
    first_report = '0;
    first_poison_line = '0;
    for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
      poison_valid[source] = err_report_valid[source] &&
          err_report[source].type_code == LINK_ERR_POISON;
      report_hits = report_hits + HITS_W'(err_report_valid[source]);
      poison_hits = poison_hits + HITS_W'(poison_valid[source]);
      if (err_report_valid[source]) begin
        first_report = '{
            type_code: err_report[source].type_code,
            link: err_report_link[source],
            ctx: err_report[source].ctx,
            status: err_report[source].status,
            line_addr: err_report[source].line_addr
        };
      end
      if (poison_valid[source]) begin
        first_poison_line = err_report[source].line_addr;
      end
    end
  end

  assign first_found = err_report_valid != '0;
  assign poison_found = poison_valid != '0;

  // First error and the more-errors bit. A report in the cycle that clears
  // the captured bit is taken as the new first error.
  assign captured_kept = captured_q && !reg_err_clear_captured;
  assign capture = first_found && !captured_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
    end else if (capture || reg_err_clear_captured) begin
      captured_q <= capture;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q <= 1'b0;
    end else if (first_found || reg_err_clear_more) begin
      more_q <= (more_q && !reg_err_clear_more) || (first_found && captured_kept) ||
          (capture && report_hits > HITS_W'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else if (capture) begin
      info_q <= first_report;
    end
  end

  // Poisoned answers. The count never wraps, so a nonzero count also says
  // that the first poisoned line is held.
  assign poison_sum = {1'b0, poison_count_q} + 33'(poison_hits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_count_q <= '0;
    end else if (poison_found) begin
      poison_count_q <= poison_sum[32] ? '1 : poison_sum[31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_line_q <= '0;
    end else if (poison_found && poison_count_q == '0) begin
      poison_line_q <= first_poison_line;
    end
  end

  assign err_captured = captured_q;
  assign err_more = more_q;
  assign err_info = info_q;
  assign poison_count = poison_count_q;
  assign poison_line_addr = poison_line_q;
  assign err_irq_error = first_found;
  assign err_irq_poison = poison_found;

endmodule
