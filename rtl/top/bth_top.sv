// bathurst-ccb top level. GPU ports feed the slices through the request
// crossbar and take their answers back through the response crossbar; the
// slices reach their home links through per-pair queues and get their fills
// back through the fill crossbar. The scope engine drives every slice, and
// the control unit holds the registers, the configuration and the command
// queue. The inbound host-access unit takes host requests from every link
// onto the host-access master.
module bth_top
  import bth_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS  = BUILD_LINKS,
    parameter int unsigned NUM_CTX    = BUILD_CTX
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // GPU ports, AW channel
    input  logic      [  NUM_PORTS-1:0][   AXI_ID_W-1:0] gpu_bth_awid,
    input  logic      [  NUM_PORTS-1:0][     ADDR_W-1:0] gpu_bth_awaddr,
    input  logic      [  NUM_PORTS-1:0][  AXI_LEN_W-1:0] gpu_bth_awlen,
    input  logic      [  NUM_PORTS-1:0][ AXI_SIZE_W-1:0] gpu_bth_awsize,
    input  logic      [  NUM_PORTS-1:0][AXI_BURST_W-1:0] gpu_bth_awburst,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_awlock,
    input  logic      [  NUM_PORTS-1:0][            3:0] gpu_bth_awcache,
    input  logic      [  NUM_PORTS-1:0][            2:0] gpu_bth_awprot,
    input  logic      [  NUM_PORTS-1:0][            3:0] gpu_bth_awqos,
    input  axi_user_t [  NUM_PORTS-1:0]                  gpu_bth_awuser,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_awvalid,
    output logic      [  NUM_PORTS-1:0]                  bth_gpu_awready,
    // GPU ports, W channel
    input  logic      [  NUM_PORTS-1:0][ AXI_DATA_W-1:0] gpu_bth_wdata,
    input  logic      [  NUM_PORTS-1:0][ AXI_STRB_W-1:0] gpu_bth_wstrb,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_wlast,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_wvalid,
    output logic      [  NUM_PORTS-1:0]                  bth_gpu_wready,
    // GPU ports, B channel
    output logic      [  NUM_PORTS-1:0][   AXI_ID_W-1:0] bth_gpu_bid,
    output logic      [  NUM_PORTS-1:0][ AXI_RESP_W-1:0] bth_gpu_bresp,
    output logic      [  NUM_PORTS-1:0]                  bth_gpu_bvalid,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_bready,
    // GPU ports, AR channel
    input  logic      [  NUM_PORTS-1:0][   AXI_ID_W-1:0] gpu_bth_arid,
    input  logic      [  NUM_PORTS-1:0][     ADDR_W-1:0] gpu_bth_araddr,
    input  logic      [  NUM_PORTS-1:0][  AXI_LEN_W-1:0] gpu_bth_arlen,
    input  logic      [  NUM_PORTS-1:0][ AXI_SIZE_W-1:0] gpu_bth_arsize,
    input  logic      [  NUM_PORTS-1:0][AXI_BURST_W-1:0] gpu_bth_arburst,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_arlock,
    input  logic      [  NUM_PORTS-1:0][            3:0] gpu_bth_arcache,
    input  logic      [  NUM_PORTS-1:0][            2:0] gpu_bth_arprot,
    input  logic      [  NUM_PORTS-1:0][            3:0] gpu_bth_arqos,
    input  axi_user_t [  NUM_PORTS-1:0]                  gpu_bth_aruser,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_arvalid,
    output logic      [  NUM_PORTS-1:0]                  bth_gpu_arready,
    // GPU ports, R channel
    output logic      [  NUM_PORTS-1:0][   AXI_ID_W-1:0] bth_gpu_rid,
    output logic      [  NUM_PORTS-1:0][ AXI_DATA_W-1:0] bth_gpu_rdata,
    output logic      [  NUM_PORTS-1:0][ AXI_RESP_W-1:0] bth_gpu_rresp,
    output logic      [  NUM_PORTS-1:0]                  bth_gpu_rlast,
    output logic      [  NUM_PORTS-1:0]                  bth_gpu_rvalid,
    input  logic      [  NUM_PORTS-1:0]                  gpu_bth_rready,
    // Scope-operation port
    input  logic                                         sop_bth_valid,
    input  scope_op_t                                    sop_bth_op,
    output logic                                         bth_sop_ready,
    output logic                                         bth_sop_cmpl_valid,
    output cmpl_t                                        bth_sop_cmpl,
    input  logic                                         sop_bth_cmpl_ready,
    // Links, outbound
    output logic      [  NUM_LINKS-1:0]                  bth_link_rd_valid,
    output link_msg_t [  NUM_LINKS-1:0]                  bth_link_rd_msg,
    output logic      [  NUM_LINKS-1:0]                  bth_link_wr_valid,
    output link_msg_t [  NUM_LINKS-1:0]                  bth_link_wr_msg,
    output logic      [  NUM_LINKS-1:0]                  bth_link_hcmp_valid,
    output link_msg_t [  NUM_LINKS-1:0]                  bth_link_hcmp_msg,
    input  logic      [  NUM_LINKS-1:0]                  link_bth_rd_credit,
    input  logic      [  NUM_LINKS-1:0]                  link_bth_wr_credit,
    input  logic      [  NUM_LINKS-1:0]                  link_bth_hcmp_credit,
    // Links, inbound
    input  logic      [  NUM_LINKS-1:0]                  link_bth_cmp_valid,
    input  link_msg_t [  NUM_LINKS-1:0]                  link_bth_cmp_msg,
    input  logic      [  NUM_LINKS-1:0]                  link_bth_hreq_valid,
    input  link_msg_t [  NUM_LINKS-1:0]                  link_bth_hreq_msg,
    output logic      [  NUM_LINKS-1:0]                  bth_link_cmp_credit,
    output logic      [  NUM_LINKS-1:0]                  bth_link_hreq_credit,
    // Host-access master, AW channel
    output logic      [   MEM_ID_W-1:0]                  bth_gmem_awid,
    output logic      [     ADDR_W-1:0]                  bth_gmem_awaddr,
    output logic      [  AXI_LEN_W-1:0]                  bth_gmem_awlen,
    output logic      [ AXI_SIZE_W-1:0]                  bth_gmem_awsize,
    output logic      [AXI_BURST_W-1:0]                  bth_gmem_awburst,
    output logic                                         bth_gmem_awlock,
    output logic      [            3:0]                  bth_gmem_awcache,
    output logic      [            2:0]                  bth_gmem_awprot,
    output logic      [            3:0]                  bth_gmem_awqos,
    output logic                                         bth_gmem_awvalid,
    input  logic                                         gmem_bth_awready,
    // Host-access master, W channel
    output logic      [ MEM_DATA_W-1:0]                  bth_gmem_wdata,
    output logic      [ MEM_STRB_W-1:0]                  bth_gmem_wstrb,
    output logic                                         bth_gmem_wlast,
    output logic                                         bth_gmem_wvalid,
    input  logic                                         gmem_bth_wready,
    // Host-access master, B channel
    input  logic      [   MEM_ID_W-1:0]                  gmem_bth_bid,
    input  logic      [ AXI_RESP_W-1:0]                  gmem_bth_bresp,
    input  logic                                         gmem_bth_bvalid,
    output logic                                         bth_gmem_bready,
    // Host-access master, AR channel
    output logic      [   MEM_ID_W-1:0]                  bth_gmem_arid,
    output logic      [     ADDR_W-1:0]                  bth_gmem_araddr,
    output logic      [  AXI_LEN_W-1:0]                  bth_gmem_arlen,
    output logic      [ AXI_SIZE_W-1:0]                  bth_gmem_arsize,
    output logic      [AXI_BURST_W-1:0]                  bth_gmem_arburst,
    output logic                                         bth_gmem_arlock,
    output logic      [            3:0]                  bth_gmem_arcache,
    output logic      [            2:0]                  bth_gmem_arprot,
    output logic      [            3:0]                  bth_gmem_arqos,
    output logic                                         bth_gmem_arvalid,
    input  logic                                         gmem_bth_arready,
    // Host-access master, R channel
    input  logic      [   MEM_ID_W-1:0]                  gmem_bth_rid,
    input  logic      [ MEM_DATA_W-1:0]                  gmem_bth_rdata,
    input  logic      [ AXI_RESP_W-1:0]                  gmem_bth_rresp,
    input  logic                                         gmem_bth_rlast,
    input  logic                                         gmem_bth_rvalid,
    output logic                                         bth_gmem_rready,
    // Register port
    input  logic                                         apb_bth_psel,
    input  logic                                         apb_bth_penable,
    input  logic                                         apb_bth_pwrite,
    input  logic      [ APB_ADDR_W-1:0]                  apb_bth_paddr,
    input  logic      [ APB_DATA_W-1:0]                  apb_bth_pwdata,
    input  logic      [            3:0]                  apb_bth_pstrb,
    input  logic      [            2:0]                  apb_bth_pprot,
    output logic                                         bth_apb_pready,
    output logic      [ APB_DATA_W-1:0]                  bth_apb_prdata,
    output logic                                         bth_apb_pslverr,
    // Interrupt
    output logic                                         bth_irq
);

  logic rst_sync_n;
  cfg_t cfg;
  logic init_done_q;
  logic [NUM_SLICES-1:0] slice_init_done;

  // Ports and the request and response crossbars
  logic [NUM_PORTS-1:0] port_xbar_req_valid;
  port_slice_req_t [NUM_PORTS-1:0] port_xbar_req;
  logic [NUM_PORTS-1:0][SLICE_ID_W-1:0] port_xbar_req_slice;
  logic [NUM_PORTS-1:0] xbar_port_req_ready;
  logic [NUM_PORTS-1:0] xbar_port_rsp_valid;
  slice_port_rsp_t [NUM_PORTS-1:0] xbar_port_rsp;
  logic [NUM_PORTS-1:0] port_xbar_rsp_ready;
  logic [NUM_SLICES-1:0] xbar_slice_req_valid;
  port_slice_req_t [NUM_SLICES-1:0] xbar_slice_req;
  logic [NUM_SLICES-1:0] slice_xbar_req_ready;
  logic [NUM_SLICES-1:0] slice_xbar_rsp_valid;
  slice_port_rsp_t [NUM_SLICES-1:0] slice_xbar_rsp;
  logic [NUM_SLICES-1:0] xbar_slice_rsp_ready;

  // Slices, links and their crossbars
  logic slice_xbar_lreq_valid[NUM_SLICES];
  slice_link_req_t slice_xbar_lreq[NUM_SLICES];
  lreq_room_t xbar_slice_lreq_room[NUM_SLICES];
  logic xbar_slice_fill_valid[NUM_SLICES];
  link_slice_rsp_t xbar_slice_fill[NUM_SLICES];
  logic slice_xbar_fill_ready[NUM_SLICES];
  logic xbar_link_lreq_valid[NUM_LINKS][NUM_SLICES];
  slice_link_req_t xbar_link_lreq[NUM_LINKS][NUM_SLICES];
  logic link_xbar_lreq_ready[NUM_LINKS][NUM_SLICES];
  bth_link_pkg::stamp_t xbar_link_lreq_stamp[NUM_LINKS][NUM_SLICES];
  bth_link_pkg::stamp_t link_xbar_lreq_stamp[NUM_LINKS];
  logic link_xbar_fill_valid[NUM_LINKS];
  link_slice_rsp_t link_xbar_fill[NUM_LINKS];
  logic xbar_link_fill_ready[NUM_LINKS];

  // Scope engine
  scope_slice_t scope_slice_ctl;
  logic scope_slice_inv_valid[NUM_SLICES];
  inv_op_t scope_slice_inv[NUM_SLICES];
  logic slice_scope_inv_ready[NUM_SLICES];
  logic slice_scope_inc_valid[NUM_SLICES];
  acct_inc_t slice_scope_inc[NUM_SLICES];
  logic slice_scope_pass_done[NUM_SLICES];
  slice_scope_t slice_scope_stat[NUM_SLICES];
  logic link_scope_ack_valid[NUM_LINKS];
  link_scope_ack_t link_scope_ack[NUM_LINKS];
  logic scope_ctrl_cmd_ready;
  logic scope_ctrl_cmpl_valid;
  cmpl_t scope_ctrl_cmpl;

  // Control unit
  logic ctrl_scope_cmd_valid;
  scope_cmd_t ctrl_scope_cmd;
  logic ctrl_scope_cmpl_ready;
  logic [NUM_LINKS-1:0] link_ctrl_up;
  logic [NUM_LINKS-1:0] link_ctrl_err_valid;
  link_err_t [NUM_LINKS-1:0] link_ctrl_err;
  logic [NUM_LINKS-1:0][bth_link_pkg::DROP_COUNT_W-1:0] link_ctrl_drop_count;

  // Links and the inbound unit
  logic inb_ready;
  logic link_inb_hreq_valid[NUM_LINKS];
  link_msg_t link_inb_hreq[NUM_LINKS];
  logic inb_link_hreq_ready[NUM_LINKS];
  logic inb_link_hcmp_valid[NUM_LINKS];
  link_msg_t inb_link_hcmp[NUM_LINKS];
  logic link_inb_hcmp_ready[NUM_LINKS];
  logic inb_ctrl_err_valid;
  link_err_t inb_ctrl_err;

  // ---------------------------------------------------------------------------
  // Reset, configuration and start-up
  // ---------------------------------------------------------------------------
  bth_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Ports and links start once every slice has cleared its arrays
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_init
    assign slice_init_done[slice] = slice_scope_stat[slice].init_done;
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &slice_init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // GPU ports
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    bth_port #(
        .PORT_ID(port),
        .NUM_CTX(NUM_CTX)
    ) u_port (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .cfg                (cfg),
        .init_done          (init_done_q),
        .gpu_bth_awid       (gpu_bth_awid[port]),
        .gpu_bth_awaddr     (gpu_bth_awaddr[port]),
        .gpu_bth_awlen      (gpu_bth_awlen[port]),
        .gpu_bth_awsize     (gpu_bth_awsize[port]),
        .gpu_bth_awburst    (gpu_bth_awburst[port]),
        .gpu_bth_awlock     (gpu_bth_awlock[port]),
        .gpu_bth_awcache    (gpu_bth_awcache[port]),
        .gpu_bth_awprot     (gpu_bth_awprot[port]),
        .gpu_bth_awqos      (gpu_bth_awqos[port]),
        .gpu_bth_awuser     (gpu_bth_awuser[port]),
        .gpu_bth_awvalid    (gpu_bth_awvalid[port]),
        .bth_gpu_awready    (bth_gpu_awready[port]),
        .gpu_bth_wdata      (gpu_bth_wdata[port]),
        .gpu_bth_wstrb      (gpu_bth_wstrb[port]),
        .gpu_bth_wlast      (gpu_bth_wlast[port]),
        .gpu_bth_wvalid     (gpu_bth_wvalid[port]),
        .bth_gpu_wready     (bth_gpu_wready[port]),
        .bth_gpu_bid        (bth_gpu_bid[port]),
        .bth_gpu_bresp      (bth_gpu_bresp[port]),
        .bth_gpu_bvalid     (bth_gpu_bvalid[port]),
        .gpu_bth_bready     (gpu_bth_bready[port]),
        .gpu_bth_arid       (gpu_bth_arid[port]),
        .gpu_bth_araddr     (gpu_bth_araddr[port]),
        .gpu_bth_arlen      (gpu_bth_arlen[port]),
        .gpu_bth_arsize     (gpu_bth_arsize[port]),
        .gpu_bth_arburst    (gpu_bth_arburst[port]),
        .gpu_bth_arlock     (gpu_bth_arlock[port]),
        .gpu_bth_arcache    (gpu_bth_arcache[port]),
        .gpu_bth_arprot     (gpu_bth_arprot[port]),
        .gpu_bth_arqos      (gpu_bth_arqos[port]),
        .gpu_bth_aruser     (gpu_bth_aruser[port]),
        .gpu_bth_arvalid    (gpu_bth_arvalid[port]),
        .bth_gpu_arready    (bth_gpu_arready[port]),
        .bth_gpu_rid        (bth_gpu_rid[port]),
        .bth_gpu_rdata      (bth_gpu_rdata[port]),
        .bth_gpu_rresp      (bth_gpu_rresp[port]),
        .bth_gpu_rlast      (bth_gpu_rlast[port]),
        .bth_gpu_rvalid     (bth_gpu_rvalid[port]),
        .gpu_bth_rready     (gpu_bth_rready[port]),
        .port_xbar_req_valid(port_xbar_req_valid[port]),
        .port_xbar_req      (port_xbar_req[port]),
        .port_xbar_req_slice(port_xbar_req_slice[port]),
        .xbar_port_req_ready(xbar_port_req_ready[port]),
        .xbar_port_rsp_valid(xbar_port_rsp_valid[port]),
        .xbar_port_rsp      (xbar_port_rsp[port]),
        .port_xbar_rsp_ready(port_xbar_rsp_ready[port])
    );
  end

  bth_xbar_req #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_req (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg                 (cfg),
      .port_xbar_req_valid (port_xbar_req_valid),
      .port_xbar_req       (port_xbar_req),
      .port_xbar_req_slice (port_xbar_req_slice),
      .xbar_port_req_ready (xbar_port_req_ready),
      .xbar_slice_req_valid(xbar_slice_req_valid),
      .xbar_slice_req      (xbar_slice_req),
      .slice_xbar_req_ready(slice_xbar_req_ready)
  );

  bth_xbar_rsp #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_rsp (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .slice_xbar_rsp_valid(slice_xbar_rsp_valid),
      .slice_xbar_rsp      (slice_xbar_rsp),
      .xbar_slice_rsp_ready(xbar_slice_rsp_ready),
      .xbar_port_rsp_valid (xbar_port_rsp_valid),
      .xbar_port_rsp       (xbar_port_rsp),
      .port_xbar_rsp_ready (port_xbar_rsp_ready)
  );

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    bth_slice #(
        .SLICE_ID(slice),
        .NUM_CTX (NUM_CTX)
    ) u_slice (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .xbar_slice_req_valid (xbar_slice_req_valid[slice]),
        .xbar_slice_req       (xbar_slice_req[slice]),
        .slice_xbar_req_ready (slice_xbar_req_ready[slice]),
        .slice_xbar_rsp_valid (slice_xbar_rsp_valid[slice]),
        .slice_xbar_rsp       (slice_xbar_rsp[slice]),
        .xbar_slice_rsp_ready (xbar_slice_rsp_ready[slice]),
        .slice_xbar_lreq_valid(slice_xbar_lreq_valid[slice]),
        .slice_xbar_lreq      (slice_xbar_lreq[slice]),
        .xbar_slice_lreq_room (xbar_slice_lreq_room[slice]),
        .xbar_slice_fill_valid(xbar_slice_fill_valid[slice]),
        .xbar_slice_fill      (xbar_slice_fill[slice]),
        .slice_xbar_fill_ready(slice_xbar_fill_ready[slice]),
        .cfg                  (cfg),
        .scope_slice_ctl      (scope_slice_ctl),
        .scope_slice_inv_valid(scope_slice_inv_valid[slice]),
        .scope_slice_inv      (scope_slice_inv[slice]),
        .slice_scope_inv_ready(slice_scope_inv_ready[slice]),
        .slice_scope_inc_valid(slice_scope_inc_valid[slice]),
        .slice_scope_inc      (slice_scope_inc[slice]),
        .slice_scope_pass_done(slice_scope_pass_done[slice]),
        .slice_scope_stat     (slice_scope_stat[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Links and their crossbars
  // ---------------------------------------------------------------------------
  bth_xbar_lreq #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS)
  ) u_xbar_lreq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cfg                  (cfg),
      .slice_xbar_lreq_valid(slice_xbar_lreq_valid),
      .slice_xbar_lreq      (slice_xbar_lreq),
      .xbar_slice_lreq_room (xbar_slice_lreq_room),
      .xbar_link_lreq_valid (xbar_link_lreq_valid),
      .xbar_link_lreq       (xbar_link_lreq),
      .xbar_link_lreq_stamp (xbar_link_lreq_stamp),
      .link_xbar_lreq_ready (link_xbar_lreq_ready),
      .link_xbar_lreq_stamp (link_xbar_lreq_stamp)
  );

  bth_xbar_fill #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS)
  ) u_xbar_fill (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .link_xbar_fill_valid (link_xbar_fill_valid),
      .link_xbar_fill       (link_xbar_fill),
      .xbar_link_fill_ready (xbar_link_fill_ready),
      .xbar_slice_fill_valid(xbar_slice_fill_valid),
      .xbar_slice_fill      (xbar_slice_fill),
      .slice_xbar_fill_ready(slice_xbar_fill_ready)
  );

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    bth_link #(
        .LINK_ID   (link),
        .NUM_SLICES(NUM_SLICES)
    ) u_link (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .cfg                 (cfg),
        .init_done           (init_done_q && inb_ready),
        .xbar_link_lreq_valid(xbar_link_lreq_valid[link]),
        .xbar_link_lreq      (xbar_link_lreq[link]),
        .xbar_link_lreq_stamp(xbar_link_lreq_stamp[link]),
        .link_xbar_lreq_ready(link_xbar_lreq_ready[link]),
        .link_xbar_lreq_stamp(link_xbar_lreq_stamp[link]),
        .link_xbar_fill_valid(link_xbar_fill_valid[link]),
        .link_xbar_fill      (link_xbar_fill[link]),
        .xbar_link_fill_ready(xbar_link_fill_ready[link]),
        .link_scope_ack_valid(link_scope_ack_valid[link]),
        .link_scope_ack      (link_scope_ack[link]),
        .link_inb_hreq_valid (link_inb_hreq_valid[link]),
        .link_inb_hreq       (link_inb_hreq[link]),
        .inb_link_hreq_ready (inb_link_hreq_ready[link]),
        .inb_link_hcmp_valid (inb_link_hcmp_valid[link]),
        .inb_link_hcmp       (inb_link_hcmp[link]),
        .link_inb_hcmp_ready (link_inb_hcmp_ready[link]),
        .bth_link_rd_valid   (bth_link_rd_valid[link]),
        .bth_link_rd_msg     (bth_link_rd_msg[link]),
        .bth_link_wr_valid   (bth_link_wr_valid[link]),
        .bth_link_wr_msg     (bth_link_wr_msg[link]),
        .bth_link_hcmp_valid (bth_link_hcmp_valid[link]),
        .bth_link_hcmp_msg   (bth_link_hcmp_msg[link]),
        .link_bth_rd_credit  (link_bth_rd_credit[link]),
        .link_bth_wr_credit  (link_bth_wr_credit[link]),
        .link_bth_hcmp_credit(link_bth_hcmp_credit[link]),
        .link_bth_cmp_valid  (link_bth_cmp_valid[link]),
        .link_bth_cmp_msg    (link_bth_cmp_msg[link]),
        .link_bth_hreq_valid (link_bth_hreq_valid[link]),
        .link_bth_hreq_msg   (link_bth_hreq_msg[link]),
        .bth_link_cmp_credit (bth_link_cmp_credit[link]),
        .bth_link_hreq_credit(bth_link_hreq_credit[link]),
        .link_ctrl_up        (link_ctrl_up[link]),
        .link_ctrl_err_valid (link_ctrl_err_valid[link]),
        .link_ctrl_err       (link_ctrl_err[link]),
        .link_ctrl_drop_count(link_ctrl_drop_count[link])
    );

  end

  // ---------------------------------------------------------------------------
  // Inbound host access
  // ---------------------------------------------------------------------------
  bth_inbound #(
      .NUM_LINKS(NUM_LINKS)
  ) u_inbound (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .inb_ready          (inb_ready),
      .link_inb_hreq_valid(link_inb_hreq_valid),
      .link_inb_hreq      (link_inb_hreq),
      .inb_link_hreq_ready(inb_link_hreq_ready),
      .inb_link_hcmp_valid(inb_link_hcmp_valid),
      .inb_link_hcmp      (inb_link_hcmp),
      .link_inb_hcmp_ready(link_inb_hcmp_ready),
      .bth_gmem_awid      (bth_gmem_awid),
      .bth_gmem_awaddr    (bth_gmem_awaddr),
      .bth_gmem_awlen     (bth_gmem_awlen),
      .bth_gmem_awsize    (bth_gmem_awsize),
      .bth_gmem_awburst   (bth_gmem_awburst),
      .bth_gmem_awlock    (bth_gmem_awlock),
      .bth_gmem_awcache   (bth_gmem_awcache),
      .bth_gmem_awprot    (bth_gmem_awprot),
      .bth_gmem_awqos     (bth_gmem_awqos),
      .bth_gmem_awvalid   (bth_gmem_awvalid),
      .gmem_bth_awready   (gmem_bth_awready),
      .bth_gmem_wdata     (bth_gmem_wdata),
      .bth_gmem_wstrb     (bth_gmem_wstrb),
      .bth_gmem_wlast     (bth_gmem_wlast),
      .bth_gmem_wvalid    (bth_gmem_wvalid),
      .gmem_bth_wready    (gmem_bth_wready),
      .gmem_bth_bid       (gmem_bth_bid),
      .gmem_bth_bresp     (gmem_bth_bresp),
      .gmem_bth_bvalid    (gmem_bth_bvalid),
      .bth_gmem_bready    (bth_gmem_bready),
      .bth_gmem_arid      (bth_gmem_arid),
      .bth_gmem_araddr    (bth_gmem_araddr),
      .bth_gmem_arlen     (bth_gmem_arlen),
      .bth_gmem_arsize    (bth_gmem_arsize),
      .bth_gmem_arburst   (bth_gmem_arburst),
      .bth_gmem_arlock    (bth_gmem_arlock),
      .bth_gmem_arcache   (bth_gmem_arcache),
      .bth_gmem_arprot    (bth_gmem_arprot),
      .bth_gmem_arqos     (bth_gmem_arqos),
      .bth_gmem_arvalid   (bth_gmem_arvalid),
      .gmem_bth_arready   (gmem_bth_arready),
      .gmem_bth_rid       (gmem_bth_rid),
      .gmem_bth_rdata     (gmem_bth_rdata),
      .gmem_bth_rresp     (gmem_bth_rresp),
      .gmem_bth_rlast     (gmem_bth_rlast),
      .gmem_bth_rvalid    (gmem_bth_rvalid),
      .bth_gmem_rready    (bth_gmem_rready),
      .inb_ctrl_err_valid (inb_ctrl_err_valid),
      .inb_ctrl_err       (inb_ctrl_err)
  );

  // ---------------------------------------------------------------------------
  // Scope engine
  // ---------------------------------------------------------------------------
  bth_scope #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS),
      .NUM_CTX   (NUM_CTX)
  ) u_scope (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cfg                  (cfg),
      .sop_bth_valid        (sop_bth_valid),
      .sop_bth_op           (sop_bth_op),
      .bth_sop_ready        (bth_sop_ready),
      .bth_sop_cmpl_valid   (bth_sop_cmpl_valid),
      .bth_sop_cmpl         (bth_sop_cmpl),
      .sop_bth_cmpl_ready   (sop_bth_cmpl_ready),
      .ctrl_scope_cmd_valid (ctrl_scope_cmd_valid),
      .ctrl_scope_cmd       (ctrl_scope_cmd),
      .scope_ctrl_cmd_ready (scope_ctrl_cmd_ready),
      .scope_ctrl_cmpl_valid(scope_ctrl_cmpl_valid),
      .scope_ctrl_cmpl      (scope_ctrl_cmpl),
      .ctrl_scope_cmpl_ready(ctrl_scope_cmpl_ready),
      .scope_slice_ctl      (scope_slice_ctl),
      .scope_slice_inv_valid(scope_slice_inv_valid),
      .scope_slice_inv      (scope_slice_inv),
      .slice_scope_inv_ready(slice_scope_inv_ready),
      .slice_scope_inc_valid(slice_scope_inc_valid),
      .slice_scope_inc      (slice_scope_inc),
      .slice_scope_pass_done(slice_scope_pass_done),
      .slice_scope_stat     (slice_scope_stat),
      .link_scope_ack_valid (link_scope_ack_valid),
      .link_scope_ack       (link_scope_ack)
  );

  // ---------------------------------------------------------------------------
  // Control unit
  // ---------------------------------------------------------------------------
  bth_ctrl #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS),
      .NUM_CTX   (NUM_CTX)
  ) u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .apb_bth_psel         (apb_bth_psel),
      .apb_bth_penable      (apb_bth_penable),
      .apb_bth_pwrite       (apb_bth_pwrite),
      .apb_bth_paddr        (apb_bth_paddr),
      .apb_bth_pwdata       (apb_bth_pwdata),
      .apb_bth_pstrb        (apb_bth_pstrb),
      .apb_bth_pprot        (apb_bth_pprot),
      .bth_apb_pready       (bth_apb_pready),
      .bth_apb_prdata       (bth_apb_prdata),
      .bth_apb_pslverr      (bth_apb_pslverr),
      .bth_irq              (bth_irq),
      .cfg                  (cfg),
      .init_done            (init_done_q),
      .link_ctrl_up         (link_ctrl_up),
      .link_ctrl_err_valid  (link_ctrl_err_valid),
      .link_ctrl_err        (link_ctrl_err),
      .link_ctrl_drop_count (link_ctrl_drop_count),
      .inb_ctrl_err_valid   (inb_ctrl_err_valid),
      .inb_ctrl_err         (inb_ctrl_err),
      .ctrl_scope_cmd_valid (ctrl_scope_cmd_valid),
      .ctrl_scope_cmd       (ctrl_scope_cmd),
      .scope_ctrl_cmd_ready (scope_ctrl_cmd_ready),
      .scope_ctrl_cmpl_valid(scope_ctrl_cmpl_valid),
      .scope_ctrl_cmpl      (scope_ctrl_cmpl),
      .ctrl_scope_cmpl_ready(ctrl_scope_cmpl_ready)
  );

endmodule
