// Bring-up top for one slice, with the structs flattened for test_slice_smoke.cpp
module tb_slice_smoke
  import bth_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Port request
    input  logic                   req_valid,
    input  logic [            1:0] req_op,
    input  logic [            1:0] req_scope,
    input  logic [      CTX_W-1:0] req_ctx,
    input  logic [LINE_ADDR_W-1:0] req_line,
    input  logic [     MASK_W-1:0] req_mask,
    input  logic [     LINE_W-1:0] req_data,
    input  logic [     PORT_W-1:0] req_port,
    input  logic [ RSP_SLOT_W-1:0] req_slot,
    output logic                   req_ready,
    // Response
    output logic                   rsp_valid,
    output logic [     PORT_W-1:0] rsp_port,
    output logic [ RSP_SLOT_W-1:0] rsp_slot,
    output logic [            1:0] rsp_status,
    output logic [     LINE_W-1:0] rsp_data,
    input  logic                   rsp_ready,
    // Link request
    output logic                   lreq_valid,
    output logic [            1:0] lreq_kind,
    output logic [LINE_ADDR_W-1:0] lreq_line,
    output logic [     MASK_W-1:0] lreq_mask,
    output logic [     LINE_W-1:0] lreq_data,
    output logic                   lreq_poison,
    output logic                   lreq_acct_shared,
    output logic [      CTX_W-1:0] lreq_acct_ctx,
    output logic                   lreq_acct_epoch,
    output logic [     MSHR_W-1:0] lreq_mshr,
    input  logic                   lreq_room,
    // Fill
    input  logic                   fill_valid,
    input  logic [     MSHR_W-1:0] fill_mshr,
    input  logic [            1:0] fill_status,
    input  logic [     LINE_W-1:0] fill_data,
    output logic                   fill_ready,
    // Engine broadcast
    input  logic                   ctl_pass_start,
    input  logic [    MAX_CTX-1:0] ctl_pass_ctx,
    input  logic                   ctl_pass_all,
    input  logic [    MAX_CTX-1:0] ctl_epoch,
    input  logic                   ctl_epoch_shared,
    input  logic                   ctl_gen_bump,
    input  logic                   ctl_scrub_due,
    input  logic                   ctl_scrub_urgent,
    // Range walk
    input  logic                   inv_valid,
    input  logic                   inv_by_set,
    input  logic [LINE_ADDR_W-1:0] inv_line,
    input  logic [LINE_ADDR_W-1:0] inv_base,
    input  logic [LINE_ADDR_W-1:0] inv_limit,
    output logic                   inv_ready,
    // Increments, pass and status
    output logic                   inc_valid,
    output logic                   inc_shared,
    output logic [      CTX_W-1:0] inc_ctx,
    output logic                   inc_epoch,
    output logic                   inc_from_pass,
    output logic                   inc_from_inv,
    output logic                   pass_done,
    output logic                   stat_init_done,
    output logic [      GEN_W-1:0] stat_gen,
    output logic [    MAX_CTX-1:0] stat_ctx_clean,
    output logic                   stat_shared_clean,
    output logic                   stat_inv_idle,
    output logic                   stat_mshr_live,
    output logic                   stat_scrub_wrap,
    output logic [            1:0] build_slices
);

  port_slice_req_t req;
  slice_port_rsp_t rsp;
  slice_link_req_t lreq;
  link_slice_rsp_t fill;
  scope_slice_t    ctl;
  inv_op_t         inv;
  acct_inc_t       inc;
  slice_scope_t    stat;
  lreq_room_t      lreq_room_bits;

  always_comb begin
    req = '0;
    req.op = req_op_e'(req_op);
    req.scope = scope_e'(req_scope);
    req.ctx = req_ctx;
    req.line_addr = req_line;
    req.mask = req_mask;
    req.data = req_data;
    req.requester.port = req_port;
    req.requester.slot = req_slot;

    fill = '0;
    fill.mshr = fill_mshr;
    fill.status = cmpl_status_e'(fill_status);
    fill.data = fill_data;

    ctl = '0;
    ctl.pass_start = ctl_pass_start;
    ctl.pass_ctx = ctl_pass_ctx;
    ctl.pass_all = ctl_pass_all;
    ctl.epoch = ctl_epoch;
    ctl.epoch_shared = ctl_epoch_shared;
    ctl.gen_bump = ctl_gen_bump;
    ctl.scrub_due = ctl_scrub_due;
    ctl.scrub_urgent = ctl_scrub_urgent;

    inv.by_set = inv_by_set;
    inv.line_addr = inv_line;
    inv.base = inv_base;
    inv.limit = inv_limit;

    // One room bit for every link and answer class
    lreq_room_bits = lreq_room ? '1 : '0;
  end

  bth_slice #(
      .SLICE_ID(0)
  ) u_slice (
      .clk                  (clk),
      .rst_n                (rst_n),
      .xbar_slice_req_valid (req_valid),
      .xbar_slice_req       (req),
      .slice_xbar_req_ready (req_ready),
      .slice_xbar_rsp_valid (rsp_valid),
      .slice_xbar_rsp       (rsp),
      .xbar_slice_rsp_ready (rsp_ready),
      .slice_xbar_lreq_valid(lreq_valid),
      .slice_xbar_lreq      (lreq),
      .xbar_slice_lreq_room (lreq_room_bits),
      .xbar_slice_fill_valid(fill_valid),
      .xbar_slice_fill      (fill),
      .slice_xbar_fill_ready(fill_ready),
      .cfg                  (CFG_RESET),
      .scope_slice_ctl      (ctl),
      .scope_slice_inv_valid(inv_valid),
      .scope_slice_inv      (inv),
      .slice_scope_inv_ready(inv_ready),
      .slice_scope_inc_valid(inc_valid),
      .slice_scope_inc      (inc),
      .slice_scope_pass_done(pass_done),
      .slice_scope_stat     (stat)
  );

  assign rsp_port = rsp.requester.port;
  assign rsp_slot = rsp.requester.slot;
  assign rsp_status = rsp.status;
  assign rsp_data = rsp.data;
  assign lreq_kind = lreq.kind;
  assign lreq_line = lreq.line_addr;
  assign lreq_mask = lreq.mask;
  assign lreq_data = lreq.data;
  assign lreq_poison = lreq.poison;
  assign lreq_acct_shared = lreq.acct.shared;
  assign lreq_acct_ctx = lreq.acct.ctx;
  assign lreq_acct_epoch = lreq.acct.epoch;
  assign lreq_mshr = lreq.mshr;
  assign inc_shared = inc.acct.shared;
  assign inc_ctx = inc.acct.ctx;
  assign inc_epoch = inc.acct.epoch;
  assign inc_from_pass = inc.from_pass;
  assign inc_from_inv = inc.from_inv;
  assign stat_init_done = stat.init_done;
  assign stat_gen = stat.gen;
  assign stat_ctx_clean = stat.ctx_clean;
  assign stat_shared_clean = stat.shared_clean;
  assign stat_inv_idle = stat.inv_idle;
  assign stat_mshr_live = stat.mshr_live;
  assign stat_scrub_wrap = stat.scrub_wrap;
  assign build_slices = 2'(BUILD_SLICES);

endmodule
