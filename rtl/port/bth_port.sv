// GPU port adapter: an AXI4 slave that turns bursts into 64-byte line requests
// for the slices and returns their responses in AXI order per ID. Every line
// takes a response slot before it leaves; read data waits in a 128-line buffer
// until its ID's turn on R, and a write burst gets its B once every line of it
// is answered. Read and write lines share one request per cycle, alternating
// when both are ready.
module bth_port
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  cfg_t                              cfg,
    input  logic                              init_done,
    // AW channel
    input  logic            [   AXI_ID_W-1:0] gpu_bth_awid,
    input  addr_t                             gpu_bth_awaddr,
    input  logic            [  AXI_LEN_W-1:0] gpu_bth_awlen,
    input  logic            [ AXI_SIZE_W-1:0] gpu_bth_awsize,
    input  logic            [AXI_BURST_W-1:0] gpu_bth_awburst,
    input  logic                              gpu_bth_awlock,
    input  logic            [            3:0] gpu_bth_awcache,
    input  logic            [            2:0] gpu_bth_awprot,
    input  logic            [            3:0] gpu_bth_awqos,
    input  axi_user_t                         gpu_bth_awuser,
    input  logic                              gpu_bth_awvalid,
    output logic                              bth_gpu_awready,
    // W channel
    input  logic            [ AXI_DATA_W-1:0] gpu_bth_wdata,
    input  logic            [ AXI_STRB_W-1:0] gpu_bth_wstrb,
    input  logic                              gpu_bth_wlast,
    input  logic                              gpu_bth_wvalid,
    output logic                              bth_gpu_wready,
    // B channel
    output logic            [   AXI_ID_W-1:0] bth_gpu_bid,
    output logic            [ AXI_RESP_W-1:0] bth_gpu_bresp,
    output logic                              bth_gpu_bvalid,
    input  logic                              gpu_bth_bready,
    // AR channel
    input  logic            [   AXI_ID_W-1:0] gpu_bth_arid,
    input  addr_t                             gpu_bth_araddr,
    input  logic            [  AXI_LEN_W-1:0] gpu_bth_arlen,
    input  logic            [ AXI_SIZE_W-1:0] gpu_bth_arsize,
    input  logic            [AXI_BURST_W-1:0] gpu_bth_arburst,
    input  logic                              gpu_bth_arlock,
    input  logic            [            3:0] gpu_bth_arcache,
    input  logic            [            2:0] gpu_bth_arprot,
    input  logic            [            3:0] gpu_bth_arqos,
    input  axi_user_t                         gpu_bth_aruser,
    input  logic                              gpu_bth_arvalid,
    output logic                              bth_gpu_arready,
    // R channel
    output logic            [   AXI_ID_W-1:0] bth_gpu_rid,
    output logic            [ AXI_DATA_W-1:0] bth_gpu_rdata,
    output logic            [ AXI_RESP_W-1:0] bth_gpu_rresp,
    output logic                              bth_gpu_rlast,
    output logic                              bth_gpu_rvalid,
    input  logic                              gpu_bth_rready,
    // Line requests to the slices
    output logic                              port_xbar_req_valid,
    output port_slice_req_t                   port_xbar_req,
    output logic            [ SLICE_ID_W-1:0] port_xbar_req_slice,
    input  logic                              xbar_port_req_ready,
    // Responses from the slices
    input  logic                              xbar_port_rsp_valid,
    input  slice_port_rsp_t                   xbar_port_rsp,
    output logic                              port_xbar_rsp_ready
);

  // Read lines
  logic                                 rd_line_valid;
  logic        [     AXI_ID_W-1:0]      rd_line_id;
  line_addr_t                           rd_line_addr;
  logic        [   SLICE_ID_W-1:0]      rd_line_slice;
  byte_mask_t                           rd_line_mask;
  ctx_t                                 rd_line_ctx;
  scope_e                               rd_line_scope;
  slot_state_e                          rd_line_state;
  rd_visit_t                            rd_line_visit;

  // Write lines
  logic                                 wr_line_valid;
  logic        [     AXI_ID_W-1:0]      wr_line_id;
  line_addr_t                           wr_line_addr;
  logic        [   SLICE_ID_W-1:0]      wr_line_slice;
  byte_mask_t                           wr_line_mask;
  line_data_t                           wr_line_data;
  ctx_t                                 wr_line_ctx;
  scope_e                               wr_line_scope;
  slot_state_e                          wr_line_state;
  logic                                 wr_line_last;
  logic                                 wr_line_atomic;
  atom_op_e                             wr_line_atom_op;
  logic                                 wr_line_atom_wide;
  logic        [LINE_OFFSET_W-1:0]      wr_line_atom_offset;

  // Issue
  logic                                 reserve_valid;
  logic        [       SLOT_W-1:0]      reserve_slot;
  logic                                 rd_issue_ready;
  logic                                 wr_issue_ready;
  logic                                 hold_valid_q;
  logic                                 hold_write_q;
  logic                                 turn_write_q;
  logic                                 choose_write;
  logic                                 chosen_ready;
  slot_state_e                          chosen_state;
  logic                                 chosen_local;
  logic                                 issue_fire;
  logic                                 rd_issue_fire;
  logic                                 wr_issue_fire;

  // Responses and slots
  logic                                 rsp_valid;
  logic        [       SLOT_W-1:0]      rsp_slot;
  slot_state_e                          rsp_state;
  logic        [        SLOTS-1:0][1:0] slots_state;
  logic                                 rd_free_valid;
  logic        [       SLOT_W-1:0]      rd_free_slot;
  logic                                 wr_free_valid;
  logic        [       SLOT_W-1:0]      wr_free_slot;
  logic                                 buffer_read_valid;
  logic        [       SLOT_W-1:0]      buffer_read_slot;
  line_data_t                           buffer_read_data;
  logic                                 atom_valid;
  atom_job_t                            atom_job;
  logic                                 atom_ready;
  logic                                 atom_sent;

  logic                                 rd_init_done;
  logic                                 wr_init_done;
  logic                                 accept_ready;

  axi_addr_t                            ar_request;
  axi_addr_t                            aw_request;

  // ---------------------------------------------------------------------------
  // Bursts to lines
  // ---------------------------------------------------------------------------
  // The order tables finish their walk inside the slices' init, but a longer
  // walk would still hold every ready low
  assign accept_ready = init_done && rd_init_done && wr_init_done;

  assign ar_request = '{
          id: gpu_bth_arid,
          addr: gpu_bth_araddr,
          len: gpu_bth_arlen,
          size: gpu_bth_arsize,
          burst: gpu_bth_arburst,
          user: gpu_bth_aruser
      };

  assign aw_request = '{
          id: gpu_bth_awid,
          addr: gpu_bth_awaddr,
          len: gpu_bth_awlen,
          size: gpu_bth_awsize,
          burst: gpu_bth_awburst,
          user: gpu_bth_awuser
      };

  bth_port_rd_req #(
      .NUM_CTX(NUM_CTX)
  ) u_rd_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (accept_ready),
      .cfg               (cfg),
      .gpu_bth_arvalid   (gpu_bth_arvalid),
      .bth_gpu_arready   (bth_gpu_arready),
      .gpu_bth_ar        (ar_request),
      .rd_port_line_valid(rd_line_valid),
      .rd_port_line_id   (rd_line_id),
      .rd_port_line_addr (rd_line_addr),
      .rd_port_line_slice(rd_line_slice),
      .rd_port_line_mask (rd_line_mask),
      .rd_port_line_ctx  (rd_line_ctx),
      .rd_port_line_scope(rd_line_scope),
      .rd_port_line_state(rd_line_state),
      .rd_port_line_visit(rd_line_visit),
      .port_rd_line_fire (rd_issue_fire)
  );

  bth_port_wr_req #(
      .NUM_CTX(NUM_CTX)
  ) u_wr_req (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_done               (accept_ready),
      .cfg                     (cfg),
      .gpu_bth_awvalid         (gpu_bth_awvalid),
      .bth_gpu_awready         (bth_gpu_awready),
      .gpu_bth_aw              (aw_request),
      .gpu_bth_wvalid          (gpu_bth_wvalid),
      .bth_gpu_wready          (bth_gpu_wready),
      .gpu_bth_wdata           (gpu_bth_wdata),
      .gpu_bth_wstrb           (gpu_bth_wstrb),
      .wr_port_line_valid      (wr_line_valid),
      .wr_port_line_id         (wr_line_id),
      .wr_port_line_addr       (wr_line_addr),
      .wr_port_line_slice      (wr_line_slice),
      .wr_port_line_mask       (wr_line_mask),
      .wr_port_line_data       (wr_line_data),
      .wr_port_line_ctx        (wr_line_ctx),
      .wr_port_line_scope      (wr_line_scope),
      .wr_port_line_state      (wr_line_state),
      .wr_port_line_last       (wr_line_last),
      .wr_port_line_atomic     (wr_line_atomic),
      .wr_port_line_atom_op    (wr_line_atom_op),
      .wr_port_line_atom_wide  (wr_line_atom_wide),
      .wr_port_line_atom_offset(wr_line_atom_offset),
      .port_wr_line_fire       (wr_issue_fire)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // A line issues with the reserved slot, either to the crossbar or, for an
  // error or a store without strobes, completed here. A request shown to the
  // crossbar is held until it is taken, so the choice of side is kept.
  assign rd_issue_ready = rd_line_valid && reserve_valid;
  assign wr_issue_ready = wr_line_valid && reserve_valid;

  always_comb begin
    if (hold_valid_q) begin
      choose_write = hold_write_q;
    end else begin
      choose_write = wr_issue_ready && (!rd_issue_ready || turn_write_q);
    end
  end

  assign chosen_ready = choose_write ? wr_issue_ready : rd_issue_ready;
  assign chosen_state = choose_write ? wr_line_state : rd_line_state;
  assign chosen_local = chosen_state != SLOT_PENDING;
  assign port_xbar_req_valid = chosen_ready && !chosen_local;
  assign issue_fire = chosen_ready && (chosen_local || xbar_port_req_ready);
  assign rd_issue_fire = issue_fire && !choose_write;
  assign wr_issue_fire = issue_fire && choose_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_write_q <= 1'b0;
    end else begin
      hold_valid_q <= port_xbar_req_valid && !xbar_port_req_ready;
      hold_write_q <= choose_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_write_q <= 1'b0;
    end else if (issue_fire) begin
      turn_write_q <= !choose_write;
    end
  end

  // Request
  always_comb begin
    port_xbar_req.op = REQ_LOAD;
    port_xbar_req.scope = rd_line_scope;
    port_xbar_req.ctx = rd_line_ctx;
    port_xbar_req.line_addr = rd_line_addr;
    port_xbar_req.mask = rd_line_mask;
    port_xbar_req.data = '0;
    port_xbar_req.atom_op = ATOM_NONE;
    port_xbar_req.atom_wide = 1'b0;
    port_xbar_req.atom_offset = '0;
    port_xbar_req.requester.port = PORT_W'(PORT_ID);
    port_xbar_req.requester.slot = reserve_slot;
    if (choose_write) begin
      port_xbar_req.op = wr_line_atomic ? REQ_ATOMIC : REQ_STORE;
      port_xbar_req.scope = wr_line_scope;
      port_xbar_req.ctx = wr_line_ctx;
      port_xbar_req.line_addr = wr_line_addr;
      port_xbar_req.mask = wr_line_mask;
      port_xbar_req.data = wr_line_data;
      if (wr_line_atomic) begin
        port_xbar_req.atom_op = wr_line_atom_op;
        port_xbar_req.atom_wide = wr_line_atom_wide;
        port_xbar_req.atom_offset = wr_line_atom_offset;
      end
    end
  end

  // The splitters hash their lines a cycle ahead
  assign port_xbar_req_slice = choose_write ? wr_line_slice : rd_line_slice;

  // ---------------------------------------------------------------------------
  // Slots and responses
  // ---------------------------------------------------------------------------
  // Every response has a reserved slot, so responses are never held off
  assign port_xbar_rsp_ready = 1'b1;
  assign rsp_valid = xbar_port_rsp_valid;
  assign rsp_slot = xbar_port_rsp.requester.slot;
  assign rsp_state = rsp_slot_state(xbar_port_rsp.status);

  bth_port_slots u_slots (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slots_port_reserve_valid(reserve_valid),
      .slots_port_reserve_slot (reserve_slot),
      .port_slots_issue_valid  (issue_fire),
      .port_slots_issue_state  (chosen_state),
      .port_slots_rsp_valid    (rsp_valid),
      .port_slots_rsp_slot     (rsp_slot),
      .port_slots_rsp_state    (rsp_state),
      .rd_slots_free_valid     (rd_free_valid),
      .rd_slots_free_slot      (rd_free_slot),
      .wr_slots_free_valid     (wr_free_valid),
      .wr_slots_free_slot      (wr_free_slot),
      .slots_state             (slots_state)
  );

  bth_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk          (clk),
      .read_enable  (buffer_read_valid),
      .read_address (buffer_read_slot),
      .read_data    (buffer_read_data),
      .write_enable (rsp_valid),
      .write_address(rsp_slot),
      .write_data   (xbar_port_rsp.data),
      .write_mask   ({LINE_W{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Response order
  // ---------------------------------------------------------------------------
  bth_port_rd_order u_rd_order (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_rd_issue_valid (rd_issue_fire),
      .port_rd_issue_id    (rd_line_id),
      .port_rd_issue_slot  (reserve_slot),
      .port_rd_issue_visit (rd_line_visit),
      .slots_state         (slots_state),
      .port_rd_rsp_valid   (rsp_valid),
      .port_rd_rsp_slot    (rsp_slot),
      .port_rd_rsp_state   (rsp_state),
      .port_rd_rsp_data    (xbar_port_rsp.data),
      .rd_buffer_read_valid(buffer_read_valid),
      .rd_buffer_read_slot (buffer_read_slot),
      .buffer_rd_read_data (buffer_read_data),
      .wr_rd_atom_valid    (atom_valid),
      .wr_rd_atom          (atom_job),
      .rd_wr_atom_ready    (atom_ready),
      .rd_wr_atom_sent     (atom_sent),
      .rd_slots_free_valid (rd_free_valid),
      .rd_slots_free_slot  (rd_free_slot),
      .bth_gpu_rvalid      (bth_gpu_rvalid),
      .bth_gpu_rid         (bth_gpu_rid),
      .bth_gpu_rdata       (bth_gpu_rdata),
      .bth_gpu_rresp       (bth_gpu_rresp),
      .bth_gpu_rlast       (bth_gpu_rlast),
      .gpu_bth_rready      (gpu_bth_rready),
      .rd_port_init_done   (rd_init_done)
  );

  bth_port_wr_order u_wr_order (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_wr_issue_valid (wr_issue_fire),
      .port_wr_issue_id    (wr_line_id),
      .port_wr_issue_slot  (reserve_slot),
      .port_wr_issue_last  (wr_line_last),
      .port_wr_issue_atomic(wr_line_atomic),
      .port_wr_issue_half  (wr_line_atom_offset[LINE_OFFSET_W-1]),
      .slots_state         (slots_state),
      .wr_rd_atom_valid    (atom_valid),
      .wr_rd_atom          (atom_job),
      .rd_wr_atom_ready    (atom_ready),
      .rd_wr_atom_sent     (atom_sent),
      .wr_slots_free_valid (wr_free_valid),
      .wr_slots_free_slot  (wr_free_slot),
      .bth_gpu_bvalid      (bth_gpu_bvalid),
      .bth_gpu_bid         (bth_gpu_bid),
      .bth_gpu_bresp       (bth_gpu_bresp),
      .gpu_bth_bready      (gpu_bth_bready),
      .wr_port_init_done   (wr_init_done)
  );

  // AxLOCK, AxCACHE, AxPROT and AxQOS change nothing here, and the W beat count
  // comes from AWLEN
  logic unused_axi;
  assign unused_axi = ^{gpu_bth_awlock, gpu_bth_awcache, gpu_bth_awprot, gpu_bth_awqos,
                        gpu_bth_arlock, gpu_bth_arcache, gpu_bth_arprot, gpu_bth_arqos,
                        gpu_bth_wlast, xbar_port_rsp.requester.port};

endmodule
