// Unit test top for the dirty bitmap and release scan, driven by test_scan.cpp
module tb_scan
  import bth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Build and interleave bit of the address map
    output logic [4:0] build_ctx,
    input  logic [4:0] ilv_bit,

    // Dirty-state update
    input logic             upd_valid,
    input logic [SET_W-1:0] upd_set,
    input logic [WAY_W-1:0] upd_way,
    input logic             upd_old_dirty,
    input logic [CTX_W-1:0] upd_old_owner,
    input logic             upd_old_shared,
    input logic             upd_new_dirty,
    input logic [CTX_W-1:0] upd_new_owner,
    input logic             upd_new_shared,

    // Summary mark
    input logic               mark_valid,
    input logic [  CTX_W-1:0] mark_ctx,
    input logic [GROUP_W-1:0] mark_group,

    // Flush operations
    output logic               flush_valid,
    output logic [  SET_W-1:0] flush_set,
    output logic [  WAY_W-1:0] flush_way,
    output logic [MAX_CTX-1:0] flush_pass_ctx,
    output logic               flush_pass_all,
    output logic               flush_replaced,
    input  logic               flush_ready,
    input  logic               flush_done,

    // Engine
    input  logic               pass_start,
    input  logic [MAX_CTX-1:0] pass_ctx,
    input  logic               pass_all,
    output logic               pass_done,
    output logic [MAX_CTX-1:0] ctx_clean,
    output logic               shared_clean,
    output logic               init_done,

    // Summaries and row reads, seen from inside the scan
    output logic [BUILD_CTX*GROUPS-1:0] summary,
    output logic                        row_read_valid,
    output logic [         GROUP_W-1:0] row_read_group
);

  dirty_upd_t    upd;
  summary_mark_t mark;
  flush_op_t     flush;
  scope_slice_t  control;
  cfg_t          cfg;

  assign build_ctx = 5'(BUILD_CTX);

  always_comb begin
    cfg = CFG_RESET;
    cfg.ilv_bit = ilv_bit;
  end

  assign upd = '{
          set: upd_set,
          way: upd_way,
          old_dirty: upd_old_dirty,
          old_owner: upd_old_owner,
          old_shared: upd_old_shared,
          new_dirty: upd_new_dirty,
          new_owner: upd_new_owner,
          new_shared: upd_new_shared
      };
  assign mark = '{ctx: mark_ctx, group: mark_group};

  // Engine fields the scan ignores carry a changing pattern
  assign control = '{
          scrub_share: {mark_valid, flush_ready},
          pass_start: pass_start,
          pass_ctx: pass_ctx,
          pass_all: pass_all,
          epoch: pass_ctx ^ {MAX_CTX{upd_valid}},
          epoch_shared: mark_valid,
          gen_bump: upd_new_dirty,
          scrub_due: flush_ready,
          scrub_urgent: flush_done
      };

  bth_slice_scan u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .tag_scan_upd_valid       (upd_valid),
      .tag_scan_upd             (upd),
      .tag_scan_mark_valid      (mark_valid),
      .tag_scan_mark            (mark),
      .tag_scan_replace_valid   (1'b0),
      .tag_scan_replace_set     ('0),
      .tag_scan_replace_way     ('0),
      .scan_tag_flush_valid     (flush_valid),
      .scan_tag_flush           (flush),
      .scan_tag_flush_replaced  (flush_replaced),
      .tag_scan_flush_ready     (flush_ready),
      .tag_scan_flush_done_valid(flush_done),
      .scope_slice_ctl          (control),
      .slice_scope_pass_done    (pass_done),
      .scan_stat_ctx_clean      (ctx_clean),
      .scan_stat_shared_clean   (shared_clean),
      .scan_init_done           (init_done)
  );

  assign flush_set = flush.set;
  assign flush_way = flush.way;
  assign flush_pass_ctx = flush.pass_ctx;
  assign flush_pass_all = flush.pass_all;

  assign summary = u_dut.group_summary;
  assign row_read_valid = u_dut.issue_ram_read_valid_p0;
  assign row_read_group = u_dut.issue_ram_read_group_p0;

endmodule
