// Port adapter unit test top: one bth_port with its line requests and
// responses opened into plain fields for the C++ harness
module tb_port
  import bth_pkg::*;
#(
    parameter int unsigned PORT_ID = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   init_done,
    input  logic [     PAGE_W-1:0] host_base,
    input  logic [     PAGE_W-1:0] host_limit,
    // AXI slave
    input  logic [   AXI_ID_W-1:0] awid,
    input  logic [     ADDR_W-1:0] awaddr,
    input  logic [  AXI_LEN_W-1:0] awlen,
    input  logic [ AXI_SIZE_W-1:0] awsize,
    input  logic [AXI_BURST_W-1:0] awburst,
    input  logic                   awlock,
    input  logic [ AXI_USER_W-1:0] awuser,
    input  logic                   awvalid,
    output logic                   awready,
    input  logic [ AXI_DATA_W-1:0] wdata,
    input  logic [ AXI_STRB_W-1:0] wstrb,
    input  logic                   wlast,
    input  logic                   wvalid,
    output logic                   wready,
    output logic [   AXI_ID_W-1:0] bid,
    output logic [ AXI_RESP_W-1:0] bresp,
    output logic                   bvalid,
    input  logic                   bready,
    input  logic [   AXI_ID_W-1:0] arid,
    input  logic [     ADDR_W-1:0] araddr,
    input  logic [  AXI_LEN_W-1:0] arlen,
    input  logic [ AXI_SIZE_W-1:0] arsize,
    input  logic [AXI_BURST_W-1:0] arburst,
    input  logic                   arlock,
    input  logic [ AXI_USER_W-1:0] aruser,
    input  logic                   arvalid,
    output logic                   arready,
    output logic [   AXI_ID_W-1:0] rid,
    output logic [ AXI_DATA_W-1:0] rdata,
    output logic [ AXI_RESP_W-1:0] rresp,
    output logic                   rlast,
    output logic                   rvalid,
    input  logic                   rready,
    // Line requests
    output logic                   req_valid,
    input  logic                   req_ready,
    output logic [            1:0] req_op,
    output logic [            1:0] req_scope,
    output logic [      CTX_W-1:0] req_ctx,
    output logic [LINE_ADDR_W-1:0] req_line_addr,
    output logic [     MASK_W-1:0] req_mask,
    output logic [     LINE_W-1:0] req_data,
    output logic [            3:0] req_atom_op,
    output logic                   req_atom_wide,
    output logic [            5:0] req_atom_offset,
    output logic [     PORT_W-1:0] req_port,
    output logic [ RSP_SLOT_W-1:0] req_slot,
    output logic [ SLICE_ID_W-1:0] req_slice,
    // Responses
    input  logic                   rsp_valid,
    output logic                   rsp_ready,
    input  logic [ RSP_SLOT_W-1:0] rsp_slot,
    input  logic [            1:0] rsp_status,
    input  logic [     LINE_W-1:0] rsp_data,
    // Idle state, for the end of each phase
    output logic [            7:0] idle_free_slots,
    output logic                   idle_tables_empty
);

  cfg_t            cfg;
  port_slice_req_t request;
  slice_port_rsp_t response;

  always_comb begin
    cfg = CFG_RESET;
    cfg.host_base = host_base;
    cfg.host_limit = host_limit;
  end

  assign response.requester.port = PORT_W'(PORT_ID);
  assign response.requester.slot = rsp_slot;
  assign response.status = rsp_status_e'(rsp_status);
  assign response.data = rsp_data;

  assign req_op = request.op;
  assign req_scope = request.scope;
  assign req_ctx = request.ctx;
  assign req_line_addr = request.line_addr;
  assign req_mask = request.mask;
  assign req_data = request.data;
  assign req_atom_op = request.atom_op;
  assign req_atom_wide = request.atom_wide;
  assign req_atom_offset = request.atom_offset;
  assign req_port = request.requester.port;
  assign req_slot = request.requester.slot;

  // Slots free or in reserve, and ID tables, read through the hierarchy
  assign idle_free_slots = 8'($countones(
      u_port.u_slots.free_q
  )) + 8'(u_port.u_slots.reserve_valid_q);
  assign idle_tables_empty = u_port.u_rd_order.u_order.heads_q == '0
      && u_port.u_rd_order.u_order.live_tail_q == '0 && u_port.u_wr_order.u_order.heads_q == '0
      && u_port.u_wr_order.u_order.live_tail_q == '0;

  bth_port #(
      .PORT_ID(PORT_ID)
  ) u_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .init_done          (init_done),
      .gpu_bth_awid       (awid),
      .gpu_bth_awaddr     (awaddr),
      .gpu_bth_awlen      (awlen),
      .gpu_bth_awsize     (awsize),
      .gpu_bth_awburst    (awburst),
      .gpu_bth_awlock     (awlock),
      .gpu_bth_awcache    (4'd0),
      .gpu_bth_awprot     (3'd0),
      .gpu_bth_awqos      (4'd0),
      .gpu_bth_awuser     (axi_user_t'(awuser)),
      .gpu_bth_awvalid    (awvalid),
      .bth_gpu_awready    (awready),
      .gpu_bth_wdata      (wdata),
      .gpu_bth_wstrb      (wstrb),
      .gpu_bth_wlast      (wlast),
      .gpu_bth_wvalid     (wvalid),
      .bth_gpu_wready     (wready),
      .bth_gpu_bid        (bid),
      .bth_gpu_bresp      (bresp),
      .bth_gpu_bvalid     (bvalid),
      .gpu_bth_bready     (bready),
      .gpu_bth_arid       (arid),
      .gpu_bth_araddr     (araddr),
      .gpu_bth_arlen      (arlen),
      .gpu_bth_arsize     (arsize),
      .gpu_bth_arburst    (arburst),
      .gpu_bth_arlock     (arlock),
      .gpu_bth_arcache    (4'd0),
      .gpu_bth_arprot     (3'd0),
      .gpu_bth_arqos      (4'd0),
      .gpu_bth_aruser     (axi_user_t'(aruser)),
      .gpu_bth_arvalid    (arvalid),
      .bth_gpu_arready    (arready),
      .bth_gpu_rid        (rid),
      .bth_gpu_rdata      (rdata),
      .bth_gpu_rresp      (rresp),
      .bth_gpu_rlast      (rlast),
      .bth_gpu_rvalid     (rvalid),
      .gpu_bth_rready     (rready),
      .port_xbar_req_valid(req_valid),
      .port_xbar_req      (request),
      .port_xbar_req_slice(req_slice),
      .xbar_port_req_ready(req_ready),
      .xbar_port_rsp_valid(rsp_valid),
      .xbar_port_rsp      (response),
      .port_xbar_rsp_ready(rsp_ready)
  );

endmodule
